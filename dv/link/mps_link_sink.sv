// ============================================================================
// mps_link_sink.sv : cell sink backpressure for one link end
// ============================================================================

module mps_link_sink (
  input  logic clk,
  output logic ready
);

  // Settings
  int ready_pct  = 100;
  int stall_rate = 0;  // long stalls per 100,000 cycles
  int stall_max  = 2000;
  bit hold       = 1'b0;

  int stall_left = 0;
  int stalls     = 0;

  initial ready = 1'b1;

  always @(negedge clk) begin
    if (stall_left > 0) stall_left--;
    else if (stall_rate > 0 && $urandom_range(99_999) < stall_rate) begin
      stall_left = 1 + $urandom_range(stall_max - 1);
      stalls++;
    end
    if (hold || stall_left > 0) ready = 1'b0;
    else if (ready_pct >= 100) ready = 1'b1;
    else ready = ($urandom_range(99) < ready_pct);
  end

endmodule
