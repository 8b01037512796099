// ============================================================================
// mps_vbm_list_chk.sv : queue list enable copy assertions
// ============================================================================

module mps_vbm_list_chk
  import mps_pkg::*;
#(
  parameter int NUM_COPIES = 17
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic [   PHASE_W-1:0] phase,
  input logic [NUM_COPIES-1:0] update_copy,
  input logic [NUM_COPIES-1:0] retire_copy
);

  localparam logic [PHASE_W-1:0] PHASE_UPDATE = 3'd2;
  localparam logic [PHASE_W-1:0] PHASE_RETIRE = 3'd5;

  // --------------------------------------------------------------------------
  // Enable copies
  // --------------------------------------------------------------------------
  // Every copy equals the decode of the current phase, also in the first
  // cycle after reset
  for (genvar g = 0; g < NUM_COPIES; g++) begin : g_copy
    a_update_copy :
    assert property (@(posedge clk) disable iff (!rst_n) update_copy[g] == (phase == PHASE_UPDATE));
    a_retire_copy :
    assert property (@(posedge clk) disable iff (!rst_n) retire_copy[g] == (phase == PHASE_RETIRE));
  end

endmodule

bind mps_vbm_list mps_vbm_list_chk #(
  .NUM_COPIES(NUM_COPIES)
) u_list_chk (
  .clk(clk),
  .rst_n(rst_n),
  .phase(phase),
  .update_copy(update_copy),
  .retire_copy(retire_copy)
);
