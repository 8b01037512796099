// ============================================================================
// tb_ram.sv : random test of the RAM wrappers
// ============================================================================

module tb_ram;

  localparam int NUM_AGENTS = 11;

  logic   clk;
  longint seed;
  int     cycles;
  longint cycle_count;

  logic [NUM_AGENTS-1:0] done;
  int                    errors        [NUM_AGENTS];
  int                    reads_checked [NUM_AGENTS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
  end

  // --------------------------------------------------------------------------
  // Wrappers under test
  // --------------------------------------------------------------------------
  // Two flop arrays, then sizes that pick each macro in turn, with padded
  // columns and short last rows among them.
  tb_ram_sp_agent #(
    .WIDTH (32),
    .DEPTH (64)
  ) u_sp_flops (
    .clk           (clk),
    .seed          (seed),
    .cycles        (cycles),
    .done          (done[0]),
    .errors        (errors[0]),
    .reads_checked (reads_checked[0])
  );

  tb_ram_sp_agent #(
    .WIDTH (72),
    .DEPTH (600)
  ) u_sp_narrow (
    .clk           (clk),
    .seed          (seed),
    .cycles        (cycles),
    .done          (done[1]),
    .errors        (errors[1]),
    .reads_checked (reads_checked[1])
  );

  tb_ram_sp_agent #(
    .WIDTH (256),
    .DEPTH (1024)
  ) u_sp_wide (
    .clk           (clk),
    .seed          (seed),
    .cycles        (cycles),
    .done          (done[2]),
    .errors        (errors[2]),
    .reads_checked (reads_checked[2])
  );

  tb_ram_1r1w_agent #(
    .WIDTH (16),
    .DEPTH (128)
  ) u_1r1w_flops (
    .clk           (clk),
    .seed          (seed),
    .cycles        (cycles),
    .done          (done[3]),
    .errors        (errors[3]),
    .reads_checked (reads_checked[3])
  );

  tb_ram_1r1w_agent #(
    .WIDTH (100),
    .DEPTH (200)
  ) u_1r1w_padded (
    .clk           (clk),
    .seed          (seed),
    .cycles        (cycles),
    .done          (done[4]),
    .errors        (errors[4]),
    .reads_checked (reads_checked[4])
  );

  tb_ram_1r1w_agent #(
    .WIDTH (40),
    .DEPTH (512)
  ) u_1r1w_deep (
    .clk           (clk),
    .seed          (seed),
    .cycles        (cycles),
    .done          (done[5]),
    .errors        (errors[5]),
    .reads_checked (reads_checked[5])
  );

  tb_ram_sp_agent #(
    .WIDTH (39),
    .DEPTH (4096)
  ) u_sp_deep (
    .clk           (clk),
    .seed          (seed),
    .cycles        (cycles),
    .done          (done[6]),
    .errors        (errors[6]),
    .reads_checked (reads_checked[6])
  );

  tb_ram_sp_agent #(
    .WIDTH (256),
    .DEPTH (64)
  ) u_sp_shallow (
    .clk           (clk),
    .seed          (seed),
    .cycles        (cycles),
    .done          (done[7]),
    .errors        (errors[7]),
    .reads_checked (reads_checked[7])
  );

  tb_ram_sp_agent #(
    .WIDTH (64),
    .DEPTH (128)
  ) u_sp_square (
    .clk           (clk),
    .seed          (seed),
    .cycles        (cycles),
    .done          (done[8]),
    .errors        (errors[8]),
    .reads_checked (reads_checked[8])
  );

  tb_ram_1r1w_agent #(
    .WIDTH (128),
    .DEPTH (64)
  ) u_1r1w_wide (
    .clk           (clk),
    .seed          (seed),
    .cycles        (cycles),
    .done          (done[9]),
    .errors        (errors[9]),
    .reads_checked (reads_checked[9])
  );

  tb_ram_1r1w_agent #(
    .WIDTH (138),
    .DEPTH (32)
  ) u_1r1w_short (
    .clk           (clk),
    .seed          (seed),
    .cycles        (cycles),
    .done          (done[10]),
    .errors        (errors[10]),
    .reads_checked (reads_checked[10])
  );

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------
  initial begin
    int total_errors;
    wait (&done);
    @(posedge clk);
    total_errors = 0;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      $display("agent %0d: %0d reads checked, %0d errors", a, reads_checked[a], errors[a]);
      total_errors += errors[a];
      if (reads_checked[a] < cycles / 8) begin
        total_errors++;
        $error("agent %0d checked only %0d reads", a, reads_checked[a]);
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
  initial begin
    cycle_count = 0;
    forever begin
      @(posedge clk);
      cycle_count++;
      if (cycle_count > longint'(cycles) + 10000) begin
        $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycle_count);
      end
    end
  end

endmodule
