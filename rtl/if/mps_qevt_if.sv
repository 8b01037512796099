// ============================================================================
// mps_qevt_if.sv : per-input queue events to the scheduler
// ============================================================================

// The events are valid in phase 6 only. The head timestamps are the edge's
// oldest head cell over the four classes after the event. A flush event names
// an edge whose four unicast queues have been spliced onto the free list. Reset clears every
// field, and the fields change only at the start of phase 6, whether or not an
// event is valid. elig holds the eligible count e of every edge of the input,
// formed from the queues after the slot's events and the blocked matrix of the
// same phase 6.
interface mps_qevt_if #(
  parameter int NUM_PORTS = 16
);
  import mps_pkg::*;
  localparam int PORT_W = $clog2(NUM_PORTS);

  logic              enq_valid;
  logic [PORT_W-1:0] enq_output;
  logic [  TS_W-1:0] enq_head_ts;

  logic              deq_valid;
  logic              deq_null;
  logic [PORT_W-1:0] deq_output;
  logic [  TS_W-1:0] deq_head_ts;

  logic              flush_valid;
  logic [PORT_W-1:0] flush_output;

  logic [NUM_PORTS-1:0][ELIG_W-1:0] elig;

  modport vbm(
    output enq_valid,
    output enq_output,
    output enq_head_ts,
    output deq_valid,
    output deq_null,
    output deq_output,
    output deq_head_ts,
    output flush_valid,
    output flush_output,
    output elig
  );
  modport sched(
    input enq_valid,
    input enq_output,
    input enq_head_ts,
    input deq_valid,
    input deq_null,
    input deq_output,
    input deq_head_ts,
    input flush_valid,
    input flush_output,
    input elig
  );
endinterface
