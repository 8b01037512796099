// ============================================================================
// mps_fill_arb.sv : programmable-priority arbiter of logarithmic depth
// ============================================================================

module mps_fill_arb #(
  parameter  int WIDTH   = 16,
  localparam int POINT_W = $clog2(WIDTH)
) (
  input  logic [  WIDTH-1:0] request,
  input  logic [POINT_W-1:0] pointer,
  output logic [  WIDTH-1:0] grant,
  output logic [POINT_W-1:0] index
);

  // Lowest set bit through a parallel prefix OR, log2(WIDTH) levels deep
  function automatic logic [WIDTH-1:0] lowest(input logic [WIDTH-1:0] value);
    logic [WIDTH-1:0] below;
    below = value << 1;
    for (int span = 1; span < WIDTH; span = span * 2) begin
      below = below | (below << span);
    end
    return value & ~below;
  endfunction

  logic [WIDTH-1:0] upper;
  logic [WIDTH-1:0] upper_request;

  // Thermometer mask of the positions at or above the pointer
  assign upper         = {WIDTH{1'b1}} << pointer;
  assign upper_request = request & upper;

  assign grant         = (upper_request != '0) ? lowest(upper_request) : lowest(request);

  // Index of the grant, one OR tree per bit
  always_comb begin
    for (int b = 0; b < POINT_W; b++) begin
      logic [WIDTH-1:0] bit_set;
      for (int k = 0; k < WIDTH; k++) begin
        bit_set[k] = k[b];
      end
      index[b] = |(grant & bit_set);
    end
  end

endmodule
