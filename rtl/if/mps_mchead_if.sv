// ============================================================================
// mps_mchead_if.sv : multicast heads from buffer manager to fill
// ============================================================================

// The fields change only at the end of phase 6. cur is the head that the
// next multicast or release grant applies to, and next is the head that
// follows it. A grant with free set or a release grant moves next into cur
// at the end of the same phase 6, unless a cell enqueued in that slot opens
// an earlier class. cur_fanout was latched when the cell became the current
// head; next_fanout is the value that the latch rule gives at this update.
interface mps_mchead_if #(
  parameter int NUM_PORTS = 16
);
  import mps_pkg::*;

  logic                     cur_valid;
  logic     [  CLASS_W-1:0] cur_class;
  logic     [NUM_PORTS-1:0] cur_fanout;
  logic     [     TS_W-1:0] cur_ts;

  logic                     next_valid;
  logic     [  CLASS_W-1:0] next_class;
  logic     [NUM_PORTS-1:0] next_fanout;
  logic     [     TS_W-1:0] next_ts;

  modport vbm(
    output cur_valid,
    output cur_class,
    output cur_fanout,
    output cur_ts,
    output next_valid,
    output next_class,
    output next_fanout,
    output next_ts
  );
  modport sched(
    input cur_valid,
    input cur_class,
    input cur_fanout,
    input cur_ts,
    input next_valid,
    input next_class,
    input next_fanout,
    input next_ts
  );
endinterface
