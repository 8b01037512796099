// ============================================================================
// mps_syn_wgt.sv : mps_wgt with flat ports for synthesis
// ============================================================================

module mps_syn_wgt
  import mps_pkg::*;
  import mps_syn_pkg::*;
#(
  parameter  int NUM_PORTS = 16,
  parameter  int NUM_CELLS = 1024,
  localparam int PORT_W    = $clog2(NUM_PORTS)
) (
  input  logic                                                         clk,
  input  logic                                                         rst_n,
  input  logic [             PHASE_W-1:0]                              slot_phase,
  input  logic [                TS_W-1:0]                              slot_slot,
  input  logic [cfg_width(NUM_PORTS)-1:0]                              cfg_bits,
  input  logic [           NUM_PORTS-1:0]                              enq_valid,
  input  logic [           NUM_PORTS-1:0][   PORT_W-1:0]               enq_output,
  input  logic [           NUM_PORTS-1:0][     TS_W-1:0]               enq_head_ts,
  input  logic [           NUM_PORTS-1:0]                              deq_valid,
  input  logic [           NUM_PORTS-1:0]                              deq_null,
  input  logic [           NUM_PORTS-1:0][   PORT_W-1:0]               deq_output,
  input  logic [           NUM_PORTS-1:0][     TS_W-1:0]               deq_head_ts,
  input  logic [           NUM_PORTS-1:0]                              flush_valid,
  input  logic [           NUM_PORTS-1:0][   PORT_W-1:0]               flush_output,
  input  logic [           NUM_PORTS-1:0][NUM_PORTS-1:0][  ELIG_W-1:0] elig,
  input  logic [           NUM_PORTS-1:0]                              grant_valid,
  input  logic [           NUM_PORTS-1:0][   PORT_W-1:0]               grant_output,
  input  logic [           NUM_PORTS-1:0]                              credit_nonzero,
  output logic [           NUM_PORTS-1:0][NUM_PORTS-1:0][WEIGHT_W-1:0] weight,
  output logic [           NUM_PORTS-1:0][NUM_PORTS-1:0]               avail_nonzero,
  output logic [           NUM_PORTS-1:0][NUM_PORTS-1:0][  ELIG_W-1:0] ledger_elig,
  output logic [           NUM_PORTS-1:0][NUM_PORTS-1:0][         1:0] ledger_gif
);

  mps_slot_if slot ();
  mps_cfg_if #(.NUM_PORTS(NUM_PORTS)) cfg ();
  mps_qevt_if #(.NUM_PORTS(NUM_PORTS)) qevt[NUM_PORTS] ();
  mps_issue_if #(.NUM_PORTS(NUM_PORTS)) issue ();
  mps_snap_if #(.NUM_PORTS(NUM_PORTS)) snap ();

  assign slot.phase = slot_phase;
  assign slot.slot  = slot_slot;

  mps_syn_cfg #(
    .NUM_PORTS(NUM_PORTS)
  ) u_cfg (
    .bits(cfg_bits),
    .cfg (cfg)
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign qevt[port].enq_valid    = enq_valid[port];
    assign qevt[port].enq_output   = enq_output[port];
    assign qevt[port].enq_head_ts  = enq_head_ts[port];
    assign qevt[port].deq_valid    = deq_valid[port];
    assign qevt[port].deq_null     = deq_null[port];
    assign qevt[port].deq_output   = deq_output[port];
    assign qevt[port].deq_head_ts  = deq_head_ts[port];
    assign qevt[port].flush_valid  = flush_valid[port];
    assign qevt[port].flush_output = flush_output[port];
    assign qevt[port].elig         = elig[port];
  end

  assign issue.grant_valid    = grant_valid;
  assign issue.grant_output   = grant_output;
  assign issue.credit_nonzero = credit_nonzero;
  assign weight               = snap.weight;
  assign avail_nonzero        = snap.avail_nonzero;

  mps_wgt #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_CELLS(NUM_CELLS)
  ) u_wgt (
    .clk(clk),
    .rst_n(rst_n),
    .slot(slot),
    .cfg(cfg),
    .qevt(qevt),
    .issue(issue),
    .snap(snap),
    .ledger_elig(ledger_elig),
    .ledger_gif(ledger_gif)
  );

endmodule
