// ============================================================================
// mps_syn_fill.sv : mps_fill with flat ports for synthesis
// ============================================================================

module mps_syn_fill
  import mps_pkg::*;
  import mps_syn_pkg::*;
#(
  parameter  int NUM_PORTS = 16,
  localparam int PORT_W    = $clog2(NUM_PORTS)
) (
  input  logic                                                                clk,
  input  logic                                                                rst_n,
  input  logic        [             PHASE_W-1:0]                              slot_phase,
  input  logic        [                TS_W-1:0]                              slot_slot,
  input  logic        [cfg_width(NUM_PORTS)-1:0]                              cfg_bits,
  input  logic        [           NUM_PORTS-1:0][  NUM_PORTS-1:0]             avail_nonzero,
  input  logic        [           NUM_PORTS-1:0][  NUM_PORTS-1:0][ELIG_W-1:0] ledger_elig,
  input  logic        [           NUM_PORTS-1:0][  NUM_PORTS-1:0][       1:0] ledger_gif,
  input  logic        [           NUM_PORTS-1:0][NUM_CLASSES-1:0]             blocked,
  input  logic                                                                chosen_valid,
  input  logic        [           NUM_PORTS-1:0][     PORT_W-1:0]             chosen_perm,
  output logic        [           NUM_PORTS-1:0]                              issue_grant_valid,
  output logic        [           NUM_PORTS-1:0][     PORT_W-1:0]             issue_grant_output,
  output logic        [           NUM_PORTS-1:0]                              issue_credit_nonzero,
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

  mps_slot_if slot ();
  mps_cfg_if #(.NUM_PORTS(NUM_PORTS)) cfg ();
  mps_snap_if #(.NUM_PORTS(NUM_PORTS)) snap ();
  mps_match_if #(.NUM_PORTS(NUM_PORTS)) chosen ();
  mps_issue_if #(.NUM_PORTS(NUM_PORTS)) issue ();
  mps_grant_if #(.NUM_PORTS(NUM_PORTS)) grant[NUM_PORTS] ();
  mps_mchead_if #(.NUM_PORTS(NUM_PORTS)) mchead[NUM_PORTS] ();
  mps_xsel_if #(.NUM_PORTS(NUM_PORTS)) xsel ();
  mps_credit_if credit[NUM_PORTS] ();
  mps_stat_if stat[NUM_PORTS] ();
  mps_port_if #(.NUM_PORTS(NUM_PORTS)) port[NUM_PORTS] ();
  mps_block_if #(.NUM_PORTS(NUM_PORTS)) block ();

  assign slot.phase           = slot_phase;
  assign slot.slot            = slot_slot;
  assign snap.weight          = '0;
  assign snap.avail_nonzero   = avail_nonzero;
  assign block.blocked        = blocked;
  assign chosen.valid         = chosen_valid;
  assign chosen.perm          = chosen_perm;
  assign issue_grant_valid    = issue.grant_valid;
  assign issue_grant_output   = issue.grant_output;
  assign issue_credit_nonzero = issue.credit_nonzero;
  assign select_valid         = xsel.valid;
  assign select_input         = xsel.input_port;

  mps_syn_cfg #(
    .NUM_PORTS(NUM_PORTS)
  ) u_cfg (
    .bits(cfg_bits),
    .cfg (cfg)
  );

  for (genvar port_index = 0; port_index < NUM_PORTS; port_index++) begin : g_port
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

  mps_fill #(
    .NUM_PORTS(NUM_PORTS)
  ) u_fill (
    .clk   (clk),
    .rst_n (rst_n),
    .slot  (slot),
    .cfg   (cfg),
    .snap  (snap),
    .ledger_elig(ledger_elig),
    .ledger_gif(ledger_gif),
    .block(block),
    .chosen(chosen),
    .issue (issue),
    .grant (grant),
    .mchead(mchead),
    .xsel  (xsel),
    .credit(credit),
    .stat  (stat),
    .port  (port)
  );

endmodule
