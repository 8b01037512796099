// ============================================================================
// macro_box_m39.sv : cell RAM macro as a black box for the M39 proof
// ============================================================================

(* blackbox *)
module fakeram7_256x256 (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [  7:0] addr_in,
  input  logic [255:0] wd_in,
  output logic [255:0] rd_out
);
endmodule
