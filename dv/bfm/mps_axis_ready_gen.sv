// ============================================================================
// mps_axis_ready_gen.sv : random downstream tready with long stalls
// ============================================================================

module mps_axis_ready_gen
  import mps_bfm_pkg::*;
#(
  parameter int PORT = 0
) (
  input  logic clk,
  input  logic hold,
  output logic tready
);

  int unsigned ready_percent;
  int unsigned stall_permille;
  int unsigned stall_max;
  int unsigned random_state;
  int unsigned stall_left;

  function automatic int unsigned next_random();
    random_state = random_step(random_state);
    return random_state;
  endfunction

  initial begin
    ready_percent  = 100;
    stall_permille = 0;
    stall_max      = 1;
    random_state   = random_seed(1, 2000 + PORT);
    stall_left     = 0;
  end

  task automatic configure(input int unsigned percent, input int unsigned permille,
                           input int unsigned longest, input int unsigned seed);
    ready_percent  = percent;
    stall_permille = permille;
    stall_max      = (longest == 0) ? 1 : longest;
    random_state   = random_seed(seed, 2000 + PORT);
  endtask

  always @(posedge clk) begin
    if (hold) begin
      tready <= 1'b0;
    end else if (stall_left != 0) begin
      stall_left--;
      tready <= 1'b0;
    end else if (stall_permille != 0 && (next_random() % 1000) < stall_permille) begin
      stall_left = next_random() % stall_max;
      tready <= 1'b0;
    end else begin
      tready <= (next_random() % 100) < ready_percent;
    end
  end

endmodule
