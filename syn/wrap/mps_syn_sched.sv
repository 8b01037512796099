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
  input  logic                                                                clk,
  input  logic                                                                rst_n,
  input  logic        [             PHASE_W-1:0]                              slot_phase,
  input  logic        [                TS_W-1:0]                              slot_slot,
  input  logic        [cfg_width(NUM_PORTS)-1:0]                              cfg_bits,
  input  logic        [           NUM_PORTS-1:0]                              enq_valid,
  input  logic        [           NUM_PORTS-1:0][     PORT_W-1:0]             enq_output,
  input  logic        [           NUM_PORTS-1:0][       TS_W-1:0]             enq_head_ts,
  input  logic        [           NUM_PORTS-1:0]                              deq_valid,
  input  logic        [           NUM_PORTS-1:0]                              deq_null,
  input  logic        [           NUM_PORTS-1:0][     PORT_W-1:0]             deq_output,
  input  logic        [           NUM_PORTS-1:0][       TS_W-1:0]             deq_head_ts,
  input  logic        [           NUM_PORTS-1:0]                              flush_valid,
  input  logic        [           NUM_PORTS-1:0][     PORT_W-1:0]             flush_output,
  input  logic        [           NUM_PORTS-1:0][  NUM_PORTS-1:0][ELIG_W-1:0] elig,
  input  logic        [           NUM_PORTS-1:0][NUM_CLASSES-1:0]             blocked,
  output grant_kind_e [           NUM_PORTS-1:0]                              grant_kind,
  output logic        [           NUM_PORTS-1:0][     PORT_W-1:0]             grant_output,
  output logic        [           NUM_PORTS-1:0]                              grant_free,
  output logic        [           NUM_PORTS-1:0][    CLASS_W-1:0]             grant_class,
  input  logic        [           NUM_PORTS-1:0][NUM_CLASSES-1:0]             mchead_valid,
  input  logic        [           NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] mchead_fanout,
  input  logic        [           NUM_PORTS-1:0][NUM_CLASSES-1:0][     TS_W-1:0] mchead_ts,
  input  logic        [           NUM_PORTS-1:0]                              credit_ret,
  output logic        [           NUM_PORTS-1:0]                              stat_no_credit,
  output logic        [           NUM_PORTS-1:0]                              credit_full,
  output logic        [           NUM_PORTS-1:0]                              select_valid,
  output logic        [           NUM_PORTS-1:0][     PORT_W-1:0]             select_input
);

  localparam int NUM_CANDIDATES = NUM_SEARCHERS + 3;

  mps_slot_if slot ();
  mps_cfg_if #(.NUM_PORTS(NUM_PORTS)) cfg ();
  mps_qevt_if #(.NUM_PORTS(NUM_PORTS)) qevt[NUM_PORTS] ();
  mps_grant_if #(.NUM_PORTS(NUM_PORTS)) grant[NUM_PORTS] ();
  mps_mchead_if #(.NUM_PORTS(NUM_PORTS)) mchead[NUM_PORTS] ();
  mps_credit_if credit[NUM_PORTS] ();
  mps_stat_if stat[NUM_PORTS] ();
  mps_port_if #(.NUM_PORTS(NUM_PORTS)) port[NUM_PORTS] ();
  mps_block_if #(.NUM_PORTS(NUM_PORTS)) block ();

  assign block.blocked = blocked;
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

  for (genvar port_index = 0; port_index < NUM_PORTS; port_index++) begin : g_port
    assign qevt[port_index].enq_valid     = enq_valid[port_index];
    assign qevt[port_index].enq_output    = enq_output[port_index];
    assign qevt[port_index].enq_head_ts   = enq_head_ts[port_index];
    assign qevt[port_index].deq_valid     = deq_valid[port_index];
    assign qevt[port_index].deq_null      = deq_null[port_index];
    assign qevt[port_index].deq_output    = deq_output[port_index];
    assign qevt[port_index].deq_head_ts   = deq_head_ts[port_index];
    assign qevt[port_index].flush_valid   = flush_valid[port_index];
    assign qevt[port_index].flush_output  = flush_output[port_index];
    assign qevt[port_index].elig          = elig[port_index];
    assign grant_kind[port_index]         = grant[port_index].kind;
    assign grant_output[port_index]       = grant[port_index].output_port;
    assign grant_free[port_index]         = grant[port_index].free;
    assign grant_class[port_index]        = grant[port_index].mc_class;
    assign mchead[port_index].valid       = mchead_valid[port_index];
    assign mchead[port_index].fanout      = mchead_fanout[port_index];
    assign mchead[port_index].ts          = mchead_ts[port_index];
    assign credit[port_index].ret         = credit_ret[port_index];
    assign stat_no_credit[port_index]     = stat[port_index].no_credit;
    assign credit_full[port_index]        = port[port_index].credit_full;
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
    .mchead(mchead),
    .credit(credit),
    .block (block),
    .stat  (stat),
    .port  (port),
    .xsel  (xsel),
    .obs   (obs)
  );

endmodule
