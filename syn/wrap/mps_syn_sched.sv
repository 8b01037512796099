// ============================================================================
// mps_syn_sched.sv : mps_sched with flat ports for synthesis
// ============================================================================

module mps_syn_sched
  import mps_pkg::*;
  import mps_syn_pkg::*;
#(
  parameter  int NUM_PORTS     = 16,
  parameter  int NUM_SEARCHERS = 4,
  localparam int PORT_W        = $clog2(NUM_PORTS)
) (
  input  logic                                               clk,
  input  logic                                               rst_n,
  input  logic        [             PHASE_W-1:0]             slot_phase,
  input  logic        [                TS_W-1:0]             slot_slot,
  input  logic        [cfg_width(NUM_PORTS)-1:0]             cfg_bits,
  input  logic        [           NUM_PORTS-1:0]             enq_valid,
  input  logic        [           NUM_PORTS-1:0][PORT_W-1:0] enq_output,
  input  logic        [           NUM_PORTS-1:0][  TS_W-1:0] enq_head_ts,
  input  logic        [           NUM_PORTS-1:0]             deq_valid,
  input  logic        [           NUM_PORTS-1:0]             deq_null,
  input  logic        [           NUM_PORTS-1:0][PORT_W-1:0] deq_output,
  input  logic        [           NUM_PORTS-1:0][  TS_W-1:0] deq_head_ts,
  output grant_kind_e [           NUM_PORTS-1:0]             grant_kind,
  output logic        [           NUM_PORTS-1:0][PORT_W-1:0] grant_output,
  input  logic        [           NUM_PORTS-1:0]             credit_ret,
  output logic        [           NUM_PORTS-1:0]             select_valid,
  output logic        [           NUM_PORTS-1:0][PORT_W-1:0] select_input
);

  localparam int NUM_CANDIDATES = NUM_SEARCHERS + 2;

  mps_slot_if slot ();
  mps_cfg_if #(.NUM_PORTS(NUM_PORTS)) cfg ();
  mps_qevt_if #(.NUM_PORTS(NUM_PORTS)) qevt[NUM_PORTS] ();
  mps_grant_if #(.NUM_PORTS(NUM_PORTS)) grant[NUM_PORTS] ();
  mps_credit_if credit[NUM_PORTS] ();
  mps_xsel_if #(.NUM_PORTS(NUM_PORTS)) xsel ();
  mps_sched_obs_if #(
    .NUM_PORTS     (NUM_PORTS),
    .NUM_CANDIDATES(NUM_CANDIDATES)
  ) obs ();

  assign slot.phase = slot_phase;
  assign slot.slot  = slot_slot;

  mps_syn_cfg #(
    .NUM_PORTS(NUM_PORTS)
  ) u_cfg (
    .bits(cfg_bits),
    .cfg (cfg)
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign qevt[port].enq_valid   = enq_valid[port];
    assign qevt[port].enq_output  = enq_output[port];
    assign qevt[port].enq_head_ts = enq_head_ts[port];
    assign qevt[port].deq_valid   = deq_valid[port];
    assign qevt[port].deq_null    = deq_null[port];
    assign qevt[port].deq_output  = deq_output[port];
    assign qevt[port].deq_head_ts = deq_head_ts[port];
    assign grant_kind[port]       = grant[port].kind;
    assign grant_output[port]     = grant[port].output_port;
    assign credit[port].ret       = credit_ret[port];
  end

  assign select_valid = xsel.valid;
  assign select_input = xsel.input_port;

  mps_sched #(
    .NUM_PORTS    (NUM_PORTS),
    .NUM_SEARCHERS(NUM_SEARCHERS)
  ) u_sched (
    .clk   (clk),
    .rst_n (rst_n),
    .slot  (slot),
    .cfg   (cfg),
    .qevt  (qevt),
    .grant (grant),
    .credit(credit),
    .xsel  (xsel),
    .obs   (obs)
  );

endmodule
