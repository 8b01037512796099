// ============================================================================
// mps_reset_sync.sv : reset synchronizer
// ============================================================================

module mps_reset_sync (
  input  logic clk,
  input  logic rst_n_in,
  output logic rst_n_out
);

  logic stage_q;

  // The block's only asynchronous reset: assertion is immediate, release is synchronized
  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      stage_q   <= 1'b0;
      rst_n_out <= 1'b0;
    end else begin
      stage_q   <= 1'b1;
      rst_n_out <= stage_q;
    end
  end

endmodule
