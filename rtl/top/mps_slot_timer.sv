// ============================================================================
// mps_slot_timer.sv : slot phase and slot counter
// ============================================================================

module mps_slot_timer
  import mps_pkg::*;
(
  input logic clk,
  input logic rst_n,
  mps_slot_if.timer slot
);

  logic [PHASE_W-1:0] phase_q;
  logic [TS_W-1:0]    slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= '0;
      slot_q  <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
      if (phase_q == PHASE_W'(SLOT_CYCLES - 1)) begin
        slot_q <= slot_q + 1'b1;
      end
    end
  end

  assign slot.phase = phase_q;
  assign slot.slot  = slot_q;

endmodule
