// ============================================================================
// mps_sel_chk.sv : assertions on candidate selection
// ============================================================================

module mps_sel_chk #(
  parameter int NUM_PORTS      = 16,
  parameter int NUM_CANDIDATES = 2
) (
  input logic clk,
  input logic rst_n,
  input logic [mps_pkg::PHASE_W-1:0] phase,
  input logic result_valid,
  input logic [NUM_CANDIDATES-1:0][NUM_PORTS-1:0][$clog2(NUM_PORTS)-1:0] candidate,
  input logic [NUM_CANDIDATES-1:0][mps_pkg::WEIGHT_W+$clog2(NUM_PORTS)-1:0] candidate_sum,
  input logic [$clog2(NUM_CANDIDATES)-1:0] chosen_index,
  input logic [NUM_PORTS-1:0][$clog2(NUM_PORTS)-1:0] chosen
);
  import mps_pkg::*;

  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int SUM_W = WEIGHT_W + PORT_W;

  localparam logic [PHASE_W-1:0] PHASE_RESULT = 3'd4;

  typedef logic [NUM_PORTS-1:0][PORT_W-1:0] perm_t;
  typedef logic [NUM_CANDIDATES-1:0][SUM_W-1:0] sums_t;

  function automatic bit is_permutation(input perm_t value);
    logic [NUM_PORTS-1:0] hit;
    hit = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      hit[value[port]] = 1'b1;
    end
    return &hit;
  endfunction

  // Largest sum, and lowest index among equal sums
  function automatic bit is_argmax(input sums_t sums, input int index);
    for (int cand = 0; cand < NUM_CANDIDATES; cand++) begin
      if (cand < index && sums[cand] >= sums[index]) begin
        return 1'b0;
      end
      if (cand > index && sums[cand] > sums[index]) begin
        return 1'b0;
      end
    end
    return index < NUM_CANDIDATES;
  endfunction

  function automatic bit all_permutations(
    input logic [NUM_CANDIDATES-1:0][NUM_PORTS-1:0][PORT_W-1:0] value);
    for (int cand = 0; cand < NUM_CANDIDATES; cand++) begin
      if (!is_permutation(value[cand])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Choice
  a_not_below_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid |-> candidate_sum[chosen_index] >= candidate_sum[0]);

  a_argmax :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> is_argmax(
    candidate_sum, int'(chosen_index)
  ));

  a_chosen_is_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid |-> chosen == candidate[chosen_index]);

  // Matchings
  a_chosen_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) is_permutation(chosen));

  a_candidates_permutations :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> all_permutations(
    candidate
  ));

  // Timing
  a_result_phase :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> phase == PHASE_RESULT);

  a_chosen_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !result_valid |-> $stable(chosen));

endmodule

bind mps_sel mps_sel_chk #(
  .NUM_PORTS     (NUM_PORTS),
  .NUM_CANDIDATES(NUM_CANDIDATES)
) u_sel_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .phase        (slot.phase),
  .result_valid (chosen_valid_q),
  .candidate    (candidate_q),
  .candidate_sum(sum_q),
  .chosen_index (chosen_index_q),
  .chosen       (chosen_q)
);
