// ============================================================================
// ram_stand_in.sv : RAM wrapper with free read data
// ============================================================================

// Replaces the RAM wrapper in the miter. The miter drives read_data of both
// copies from one free input, and it asserts their write and read ports
// equal. Both RAMs leave reset with one arbitrary content and then see the
// same writes and reads, so they return the same data, and a free value in
// every cycle covers every content.
module mps_ram_1r1w #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 64
) (
  input  logic                     clk,
  input  logic                     wen,
  input  logic [$clog2(DEPTH)-1:0] waddr,
  input  logic [        WIDTH-1:0] wdata,
  input  logic                     ren,
  input  logic [$clog2(DEPTH)-1:0] raddr,
  output logic [        WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] read_data;

  assign rdata = read_data;

endmodule
