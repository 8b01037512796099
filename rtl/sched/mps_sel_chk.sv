// ============================================================================
// mps_sel_chk.sv : assertions on candidate selection
// ============================================================================

module mps_sel_chk #(
  parameter int NUM_PORTS      = 16,
  parameter int NUM_SEARCHERS  = 4,
  parameter int NUM_CANDIDATES = 2,
  parameter int HELD           = 0,
  parameter int FIRST_SEARCHER = 1,
  parameter int RANDOM         = 1,
  parameter int GREEDY         = 2
) (
  input logic clk,
  input logic rst_n,
  input logic [mps_pkg::PHASE_W-1:0] phase,
  input logic last,
  input logic argmax,
  input logic sum_load,
  input logic start_valid,
  input logic [NUM_CANDIDATES-1:0] sum_low,
  input logic [NUM_PORTS-1:0] correct_row,
  input logic [NUM_PORTS-1:0] held_row,
  input logic [NUM_PORTS-1:0] random_row,
  input logic [NUM_PORTS-1:0] search_row,
  input logic [NUM_PORTS-1:0] last_row,
  input logic [NUM_PORTS-1:0] event_row,
  input logic [NUM_PORTS-1:0] argmax_row,
  input logic result_valid,
  input logic [NUM_CANDIDATES-1:0][NUM_PORTS-1:0][$clog2(NUM_PORTS)-1:0] candidate,
  input logic [NUM_CANDIDATES-1:0][mps_pkg::WEIGHT_W+$clog2(NUM_PORTS)-1:0] candidate_sum,
  input logic [$clog2(NUM_CANDIDATES)-1:0] chosen_index,
  input logic [NUM_PORTS-1:0][$clog2(NUM_PORTS)-1:0] chosen,
  input logic [NUM_PORTS-1:0][NUM_PORTS-1:0][mps_pkg::WEIGHT_W-1:0] weight,
  input logic [NUM_PORTS-1:0][$clog2(NUM_PORTS)-1:0] random_perm,
  input logic [NUM_PORTS-1:0][$clog2(NUM_PORTS)-1:0] greedy_perm,
  input logic [NUM_SEARCHERS-1:0][NUM_PORTS-1:0][$clog2(NUM_PORTS)-1:0] search_perm,
  input logic [NUM_SEARCHERS-1:0][NUM_PORTS-1:0][mps_pkg::WEIGHT_W-1:0] search_weight,
  input logic [NUM_PORTS-1:0] grant_valid,
  input logic [NUM_PORTS-1:0][$clog2(NUM_PORTS)-1:0] grant_output,
  input logic [NUM_PORTS-1:0] corrected_valid,
  input logic [NUM_PORTS-1:0][$clog2(NUM_PORTS)-1:0] corrected_output,
  input logic [NUM_PORTS-1:0][mps_pkg::WEIGHT_W-1:0] corrected_weight
);
  import mps_pkg::*;

  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int SUM_W = WEIGHT_W + PORT_W;

  localparam logic [PHASE_W-1:0] PHASE_RESULT = 3'd4;

  typedef logic [NUM_PORTS-1:0][PORT_W-1:0] perm_t;

  // --------------------------------------------------------------------------
  // Local copies of the slot timer
  // --------------------------------------------------------------------------

  // Decode of every phase, then each copy against its own phase
  logic [SLOT_CYCLES-1:0] in_phase;

  always_comb begin
    for (int index = 0; index < SLOT_CYCLES; index++) begin
      in_phase[index] = (phase == PHASE_W'(index));
    end
  end

  a_phase_copies :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (start_valid == in_phase[0])
    && (correct_row == {NUM_PORTS{in_phase[0]}})
    && (sum_low == {NUM_CANDIDATES{in_phase[1]}})
    && (sum_load == in_phase[2])
    && (argmax == in_phase[3])
    && (argmax_row == {NUM_PORTS{in_phase[3]}})
    && (held_row == {NUM_PORTS{in_phase[4]}})
    && (random_row == {NUM_PORTS{in_phase[5]}})
    && (search_row == {NUM_PORTS{in_phase[6]}})
    && (event_row == {NUM_PORTS{in_phase[6]}})
    && (last == in_phase[7])
    && (last_row == {NUM_PORTS{in_phase[7]}})
  )
  else $error("phase strobe copy differs from slot phase %0d", phase);
  typedef logic [NUM_CANDIDATES-1:0][SUM_W-1:0] sums_t;
  typedef logic [NUM_PORTS-1:0][WEIGHT_W-1:0] row_t;
  typedef logic [NUM_PORTS-1:0][NUM_PORTS-1:0][WEIGHT_W-1:0] matrix_t;

  function automatic perm_t identity();
    for (int port = 0; port < NUM_PORTS; port++) begin
      identity[port] = PORT_W'(unsigned'(port));
    end
  endfunction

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

  // --------------------------------------------------------------------------
  // Reference of the computation
  // --------------------------------------------------------------------------
  // Candidates are gathered in phases 4 to 6 under the snapshot of their slot,
  // and the grants of that slot are weighed again under the next snapshot.
  logic                                running_q;
  matrix_t                             snapshot_q;
  perm_t                               held_q;
  perm_t                               random_q;
  perm_t                               greedy_q;
  perm_t   [NUM_SEARCHERS-1:0]         searched_q;
  row_t    [NUM_SEARCHERS-1:0]         searched_weight_q;
  logic    [NUM_PORTS-1:0]             granted_q;
  perm_t                               granted_output_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      held_q    <= identity();
      granted_q <= '0;
    end else begin
      if (phase == PHASE_SNAPSHOT) begin
        running_q  <= 1'b1;
        snapshot_q <= weight;
        random_q   <= random_perm;
        greedy_q   <= greedy_perm;
      end
      if (phase == PHASE_EVENT) begin
        granted_q         <= grant_valid & {NUM_PORTS{running_q}};
        granted_output_q  <= grant_output;
        searched_q        <= search_perm;
        searched_weight_q <= search_weight;
      end
      if (result_valid) begin
        held_q <= chosen;
      end
    end
  end

  function automatic perm_t expected_candidate(input int index);
    if (index == HELD) begin
      return held_q;
    end
    if (index == RANDOM) begin
      return random_q;
    end
    if (index == GREEDY) begin
      return greedy_q;
    end
    return searched_q[index-FIRST_SEARCHER];
  endfunction

  function automatic bit candidates_match();
    for (int cand = 0; cand < NUM_CANDIDATES; cand++) begin
      if (candidate[cand] != expected_candidate(cand)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Searchers bring their own weights, the others are looked up
  function automatic logic [SUM_W-1:0] expected_sum(input int index);
    perm_t matching;
    matching     = expected_candidate(index);
    expected_sum = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (granted_q[port] && granted_output_q[port] == matching[port]) begin
        expected_sum = expected_sum + SUM_W'(weight[port][granted_output_q[port]]);
      end else if (index != HELD && index != RANDOM && index != GREEDY) begin
        expected_sum = expected_sum + SUM_W'(searched_weight_q[index-FIRST_SEARCHER][port]);
      end else begin
        expected_sum = expected_sum + SUM_W'(snapshot_q[port][matching[port]]);
      end
    end
  endfunction

  function automatic bit sums_match();
    for (int cand = 0; cand < NUM_CANDIDATES; cand++) begin
      if (candidate_sum[cand] != expected_sum(cand)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit corrections_match();
    if (corrected_valid != granted_q) begin
      return 1'b0;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (granted_q[port] && (corrected_output[port] != granted_output_q[port]
                              || corrected_weight[port] != weight[port][granted_output_q[port]])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Candidates sharing the largest sum
  function automatic int top_count(input sums_t sums);
    logic [SUM_W-1:0] best;
    best      = '0;
    top_count = 0;
    for (int cand = 0; cand < NUM_CANDIDATES; cand++) begin
      if (sums[cand] > best) begin
        best = sums[cand];
      end
    end
    for (int cand = 0; cand < NUM_CANDIDATES; cand++) begin
      if (sums[cand] == best) begin
        top_count++;
      end
    end
  endfunction

  // The functions read checker state that changes at the edge of a result,
  // so an assertion takes their results as sampled signals, never as calls.
  logic candidates_ok;
  logic corrections_ok;
  logic sums_ok;

  always_comb begin
    candidates_ok  = candidates_match();
    corrections_ok = corrections_match();
    sums_ok        = sums_match();
  end

  // --------------------------------------------------------------------------
  // Candidates and sums of every computation
  // --------------------------------------------------------------------------
  a_result_every_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    phase == PHASE_RESULT && running_q |-> result_valid);

  a_candidates :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> candidates_ok);

  a_corrections :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> corrections_ok);

  a_sums :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> sums_ok);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  cov_tie :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid && top_count(
    candidate_sum
  ) > 1);

  cov_greedy_wins :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid && int'(chosen_index) == GREEDY);

  // The simulator's own covergroup members are never read
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup cg_winner @(posedge clk iff (rst_n && result_valid));
    cp_winner : coverpoint chosen_index {
      bins held = {HELD};
      bins searcher[] = {[FIRST_SEARCHER : FIRST_SEARCHER + NUM_SEARCHERS - 1]};
      bins random = {RANDOM};
      bins greedy = {GREEDY};
    }
  endgroup

  /* verilator lint_on UNUSEDSIGNAL */

  cg_winner winner_cov = new();

endmodule

bind mps_sel mps_sel_chk #(
  .NUM_PORTS     (NUM_PORTS),
  .NUM_SEARCHERS (NUM_SEARCHERS),
  .NUM_CANDIDATES(NUM_CANDIDATES),
  .HELD          (HELD),
  .FIRST_SEARCHER(FIRST_SEARCHER),
  .RANDOM        (RANDOM),
  .GREEDY        (GREEDY)
) u_sel_chk (
  .clk             (clk),
  .rst_n           (rst_n),
  .phase           (slot.phase),
  .last            (last_q),
  .argmax          (argmax_q),
  .sum_load        (sum_load_q),
  .start_valid     (start_valid_q),
  .sum_low         (sum_low_q),
  .correct_row     (correct_row_q),
  .held_row        (held_row_q),
  .random_row      (random_row_q),
  .search_row      (search_row_q),
  .last_row        (last_row_q),
  .event_row       (event_row_q),
  .argmax_row      (argmax_row_q),
  .result_valid    (chosen_valid_q),
  .candidate       (candidate_q),
  .candidate_sum   (sum_q),
  .chosen_index    (chosen_index_q),
  .chosen          (chosen_q),
  .weight          (snap.weight),
  .random_perm     (rnd.perm),
  .greedy_perm     (greedy.perm),
  .search_perm     (search_perm),
  .search_weight   (search_weight),
  .grant_valid     (issue.grant_valid),
  .grant_output    (issue.grant_output),
  .corrected_valid (grant_valid_q),
  .corrected_output(grant_output_q),
  .corrected_weight(corrected_weight_q)
);
