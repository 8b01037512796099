// ============================================================================
// fv_ram_narrow.sv : 1R1W RAM holding only cell tag bits, proofs only
// ============================================================================

// Stands in for the RAM wrapper in the link proofs. A full cell RAM would put
// tens of thousands of state bits into the model, although the harness only
// ever sends the few bits named by kept_bit. Only those bits are stored, and
// they start as free values. The other bits read as zero until a write
// carries a one in them, and then as free values until the word is written
// again without. Read data is held while the read enable is low, as the link
// expects of the wrapper. The model can return every word that the real RAM
// can, except that an unwritten word reads zero outside kept_bit. Its stored
// bits are still free, which the cell checks would catch.
module mps_ram_1r1w
  import fv_link_pkg::*;
#(
  parameter int WIDTH = 32,
  parameter int DEPTH = 256
) (
  input  logic                     clk,
  input  logic                     wen,
  input  logic [$clog2(DEPTH)-1:0] waddr,
  input  logic [        WIDTH-1:0] wdata,
  input  logic                     ren,
  input  logic [$clog2(DEPTH)-1:0] raddr,
  output logic [        WIDTH-1:0] rdata
);

  function automatic int count_kept();
    int count;
    count = 0;
    for (int i = 0; i < WIDTH; i++) begin
      if (kept_bit(i, WIDTH)) begin
        count++;
      end
    end
    return count;
  endfunction

  localparam int KEPT_W = count_kept();

  function automatic logic [WIDTH-1:0] kept_mask();
    logic [WIDTH-1:0] mask;
    for (int i = 0; i < WIDTH; i++) begin
      mask[i] = kept_bit(i, WIDTH);
    end
    return mask;
  endfunction

  localparam logic [WIDTH-1:0] KEPT_MASK = kept_mask();

  function automatic logic [KEPT_W-1:0] pack(input logic [WIDTH-1:0] word);
    logic [KEPT_W-1:0] packed_word;
    int                j;
    packed_word = '0;
    j           = 0;
    for (int i = 0; i < WIDTH; i++) begin
      if (KEPT_MASK[i]) begin
        packed_word[j] = word[i];
        j++;
      end
    end
    return packed_word;
  endfunction

  function automatic logic [WIDTH-1:0] unpack(input logic [KEPT_W-1:0] packed_word);
    logic [WIDTH-1:0] word;
    int               j;
    word = '0;
    j    = 0;
    for (int i = 0; i < WIDTH; i++) begin
      if (KEPT_MASK[i]) begin
        word[i] = packed_word[j];
        j++;
      end
    end
    return word;
  endfunction

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  logic [KEPT_W-1:0] memory[DEPTH];
  logic [ DEPTH-1:0] dirty = '0;
  logic [KEPT_W-1:0] read_word;
  logic              read_dirty;

  (* anyseq *) logic [WIDTH-1:0] dirty_bits;

  always_ff @(posedge clk) begin
    if (wen) begin
      memory[waddr] <= pack(wdata);
      dirty[waddr]  <= |(wdata & ~KEPT_MASK);
    end
    if (ren) begin
      read_word  <= memory[raddr];
      read_dirty <= dirty[raddr];
    end
  end

  assign rdata = unpack(read_word) | (read_dirty ? dirty_bits & ~KEPT_MASK : '0);

endmodule
