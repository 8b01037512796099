// ============================================================================
// fv_ram_cut.sv : one-port RAM with free read data, proofs only
// ============================================================================

// The proved properties never read cell bytes or context residues, so the
// RAMs are cut: rdata is left undriven and the proof script makes it a free
// value in every cycle. This keeps the 512-bit cell RAM out of the model and
// lets the solver pick any header for a loaded cell.
module mps_ram_sp #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 256
) (
  input  logic                     clk,
  input  logic                     en,
  input  logic                     we,
  input  logic [$clog2(DEPTH)-1:0] addr,
  input  logic [        WIDTH-1:0] wdata,
  output logic [        WIDTH-1:0] rdata
);

  logic unused;

  assign unused = ^{clk, en, we, addr, wdata};

endmodule
