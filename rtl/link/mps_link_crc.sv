// ============================================================================
// mps_link_crc.sv : CRC-32 over one 288-bit beat
// ============================================================================

module mps_link_crc
  import mps_link_pkg::*;
(
  input  logic [ LINK_CRC_W-1:0] crc_in,
  input  logic [LINK_BEAT_W-1:0] word,
  output logic [ LINK_CRC_W-1:0] crc_out
);

  // --------------------------------------------------------------------------
  // Parity matrix
  // --------------------------------------------------------------------------
  // The CRC is linear, and crc_in enters exactly as the top 32 bits of the
  // word do. Column k is the remainder left by a single one at word bit k.
  // Each result bit is then one XOR reduction, which synthesis builds as a
  // balanced tree, where the bit-serial function would unroll into a chain.
  typedef logic [LINK_CRC_W-1:0][LINK_BEAT_W-1:0] rows_t;

  function automatic rows_t parity_rows();
    rows_t                  rows;
    logic  [LINK_CRC_W-1:0] column;
    column = LINK_CRC_POLY;
    for (int word_bit = 0; word_bit < LINK_BEAT_W; word_bit++) begin
      for (int crc_bit = 0; crc_bit < LINK_CRC_W; crc_bit++) begin
        rows[crc_bit][word_bit] = column[crc_bit];
      end
      column = {column[LINK_CRC_W-2:0], 1'b0} ^ (column[LINK_CRC_W-1] ? LINK_CRC_POLY : '0);
    end
    return rows;
  endfunction

  localparam rows_t ROWS = parity_rows();

  logic [LINK_BEAT_W-1:0] folded;

  assign folded = word ^ {crc_in, {LINK_DATA_W{1'b0}}};

  for (genvar crc_bit = 0; crc_bit < LINK_CRC_W; crc_bit++) begin : g_bit
    assign crc_out[crc_bit] = ^(folded & ROWS[crc_bit]);
  end

endmodule
