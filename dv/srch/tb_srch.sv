// ============================================================================
// tb_srch.sv : swap searchers of three builds against a reference model
// ============================================================================

module tb_srch;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam int NUM_BUILDS      = 3;
  localparam int CYCLES_PER_SLOT = 8;

  int     seed        = 1;
  int     num_slots   = 400;
  int     reset_slot  = 0;
  longint cycle_count = 0;

  logic clk   = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Builds
  // --------------------------------------------------------------------------

  int errors  [NUM_BUILDS];
  int checks  [NUM_BUILDS];
  int swaps   [NUM_BUILDS];
  int reloads [NUM_BUILDS];

  tb_srch_build #(.NUM_PORTS(4),  .NUM_SEARCHERS(2)) u_build_4 (
    .clk (clk), .rst_n (rst_n), .seed (seed),
    .errors (errors[0]), .checks (checks[0]), .swaps (swaps[0]), .reloads (reloads[0])
  );

  tb_srch_build #(.NUM_PORTS(16), .NUM_SEARCHERS(4)) u_build_16 (
    .clk (clk), .rst_n (rst_n), .seed (seed),
    .errors (errors[1]), .checks (checks[1]), .swaps (swaps[1]), .reloads (reloads[1])
  );

  tb_srch_build #(.NUM_PORTS(64), .NUM_SEARCHERS(8)) u_build_64 (
    .clk (clk), .rst_n (rst_n), .seed (seed),
    .errors (errors[2]), .checks (checks[2]), .swaps (swaps[2]), .reloads (reloads[2])
  );

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  // A second reset in the middle of a slot checks the reset state again.
  initial begin
    int total_errors;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("slots=%d", num_slots));
    void'($value$plusargs("reset_slot=%d", reset_slot));

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    if (reset_slot > 0) begin
      repeat (reset_slot * CYCLES_PER_SLOT + 3) @(posedge clk);
      rst_n <= 1'b0;
      repeat (2) @(posedge clk);
      rst_n <= 1'b1;
    end

    repeat (num_slots * CYCLES_PER_SLOT) @(posedge clk);

    total_errors = 0;
    for (int build = 0; build < NUM_BUILDS; build++) begin
      $display("build %0d: %0d results checked, %0d swaps, %0d seed loads, %0d errors",
               build, checks[build], swaps[build], reloads[build], errors[build]);
      total_errors += errors[build];
      if (checks[build] < num_slots || swaps[build] == 0 || reloads[build] == 0) begin
        $error("build %0d exercised too little", build);
        total_errors++;
      end
    end

    if (total_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", total_errors);
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > 64'(num_slots + reset_slot + 20) * CYCLES_PER_SLOT) begin
      $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycle_count);
    end
  end

endmodule
