// ============================================================================
// mps_sched_obs_if.sv : scheduler observation for the slot-level harness
// ============================================================================

// snapshot holds the weights of computation k throughout slot k. result_valid
// pulses once per computation, in order, with that computation's candidates,
// corrected weights and choice.
interface mps_sched_obs_if #(
  parameter int NUM_PORTS      = 16,
  parameter int NUM_CANDIDATES = 2
);
  import mps_pkg::*;
  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int SUM_W = WEIGHT_W + PORT_W;
  localparam int CAND_W = (NUM_CANDIDATES > 1) ? $clog2(NUM_CANDIDATES) : 1;

  logic [     NUM_PORTS-1:0][NUM_PORTS-1:0][WEIGHT_W-1:0] snapshot;

  logic                                                   result_valid;
  logic [NUM_CANDIDATES-1:0][NUM_PORTS-1:0][  PORT_W-1:0] candidate;
  logic [NUM_CANDIDATES-1:0][    SUM_W-1:0]               candidate_sum;
  logic [     NUM_PORTS-1:0]                              corrected_valid;
  logic [     NUM_PORTS-1:0][   PORT_W-1:0]               corrected_output;
  logic [     NUM_PORTS-1:0][ WEIGHT_W-1:0]               corrected_weight;
  logic [        CAND_W-1:0]                              chosen_index;
  logic [     NUM_PORTS-1:0][   PORT_W-1:0]               chosen;

  modport sched(
    output snapshot,
    output result_valid,
    output candidate,
    output candidate_sum,
    output corrected_valid,
    output corrected_output,
    output corrected_weight,
    output chosen_index,
    output chosen
  );
  modport monitor(
    input snapshot,
    input result_valid,
    input candidate,
    input candidate_sum,
    input corrected_valid,
    input corrected_output,
    input corrected_weight,
    input chosen_index,
    input chosen
  );
endinterface
