// ============================================================================
// tb_vbm.sv : buffer manager unit testbench
// ============================================================================

module tb_vbm;

  logic clk;
  logic small_enable;
  logic large_enable;
  logic small_done;
  logic large_done;
  int   small_errors;
  int   large_errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Build selection
  tb_vbm_env #(
    .NUM_PORTS (16),
    .NUM_CELLS (512)
  ) u_small (
    .clk    (clk),
    .enable (small_enable),
    .done   (small_done),
    .errors (small_errors)
  );

  tb_vbm_env #(
    .NUM_PORTS (64),
    .NUM_CELLS (1024)
  ) u_large (
    .clk    (clk),
    .enable (large_enable),
    .done   (large_done),
    .errors (large_errors)
  );

  initial begin
    small_enable = !$test$plusargs("large");
    large_enable = $test$plusargs("large");
    @(negedge clk);
    wait ((small_enable && small_done) || (large_enable && large_done));
    if ((small_errors + large_errors) == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", small_errors + large_errors);
    end
  end

endmodule
