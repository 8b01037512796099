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

  // The bit loop unrolls into one XOR tree per output bit
  assign crc_out = crc_beat(crc_in, word);

endmodule
