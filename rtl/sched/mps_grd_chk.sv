// ============================================================================
// mps_grd_chk.sv : assertions on the greedy candidate
// ============================================================================

// Bound into the scheduler, because the cover points need the selector's sums
module mps_grd_chk #(
  parameter int NUM_PORTS     = 16,
  parameter int NUM_SEARCHERS = 4
) (
  input logic clk,
  input logic rst_n,
  input logic [mps_pkg::PHASE_W-1:0] phase,
  input logic result_load,
  input logic [NUM_PORTS-1:0][NUM_PORTS-1:0][mps_pkg::WEIGHT_W-1:0] weight,
  input logic greedy_valid,
  input logic [NUM_PORTS-1:0][$clog2(NUM_PORTS)-1:0] greedy_perm,
  input logic [NUM_PORTS-1:0][$clog2(NUM_PORTS)-1:0] request_output,
  input logic [NUM_PORTS-1:0][mps_pkg::WEIGHT_W-1:0] request_weight,
  input logic [NUM_PORTS-1:0][$clog2(NUM_PORTS)-1:0] grant_input,
  input logic [NUM_PORTS-1:0] granted,
  input logic [NUM_PORTS-1:0] matched,
  input logic result_valid,
  input logic [$clog2(NUM_SEARCHERS+3)-1:0] chosen_index,
  input logic [NUM_SEARCHERS+2:0][mps_pkg::WEIGHT_W+$clog2(NUM_PORTS)-1:0] candidate_sum
);
  import mps_pkg::*;

  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int HELD = 0;
  localparam int GREEDY = NUM_SEARCHERS + 2;

  // Every stage holds values of the current snapshot from phase 6 on, and
  // the result register in phase 7
  localparam logic [PHASE_W-1:0] PHASE_CHECK = 3'd7;

  typedef logic [NUM_PORTS-1:0][PORT_W-1:0] perm_t;

  function automatic bit is_permutation(input perm_t value);
    logic [NUM_PORTS-1:0] hit;
    hit = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      hit[value[port]] = 1'b1;
    end
    return &hit;
  endfunction

  // --------------------------------------------------------------------------
  // Reference checks, taken as sampled signals
  // --------------------------------------------------------------------------

  // Requests: v(i) is the row maximum at the lowest output holding it
  logic requests_ok;

  always_comb begin
    requests_ok = 1'b1;
    for (int row = 0; row < NUM_PORTS; row++) begin
      for (int column = 0; column < NUM_PORTS; column++) begin
        if (weight[row][column] > request_weight[row]) begin
          requests_ok = 1'b0;
        end
        if (column < int'(request_output[row]) && weight[row][column] == request_weight[row]
            && request_weight[row] != '0) begin
          requests_ok = 1'b0;
        end
      end
      if (weight[row][request_output[row]] != request_weight[row]) begin
        requests_ok = 1'b0;
      end
    end
  end

  // Grants: a granted edge is a nonzero request and the heaviest one on its
  // output, and an output without a grant has no request
  logic grants_ok;

  always_comb begin
    grants_ok = 1'b1;
    for (int column = 0; column < NUM_PORTS; column++) begin
      for (int row = 0; row < NUM_PORTS; row++) begin
        if (request_weight[row] != '0 && int'(request_output[row]) == column) begin
          if (!granted[column]) begin
            grants_ok = 1'b0;
          end else if (request_weight[row] > request_weight[grant_input[column]]
                       || (request_weight[row] == request_weight[grant_input[column]]
                           && row < int'(grant_input[column]))) begin
            grants_ok = 1'b0;
          end
        end
      end
      if (granted[column] && (request_weight[grant_input[column]] == '0
                              || int'(request_output[grant_input[column]]) != column)) begin
        grants_ok = 1'b0;
      end
    end
  end

  // Result: granted edges kept, unmatched inputs take ascending outputs
  logic result_ok;

  always_comb begin
    result_ok = 1'b1;
    for (int column = 0; column < NUM_PORTS; column++) begin
      if (granted[column] && int'(greedy_perm[grant_input[column]]) != column) begin
        result_ok = 1'b0;
      end
    end
    for (int row = 0; row < NUM_PORTS; row++) begin
      if (matched[row] != (granted[request_output[row]]
                           && int'(grant_input[request_output[row]]) == row)) begin
        result_ok = 1'b0;
      end
      for (int later = row + 1; later < NUM_PORTS; later++) begin
        if (!matched[row] && !matched[later] && greedy_perm[later] <= greedy_perm[row]) begin
          result_ok = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  a_greedy_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) is_permutation(greedy_perm));

  a_valid_phase :
  assert property (@(posedge clk) disable iff (!rst_n) greedy_valid == (phase == PHASE_CHECK));

  a_result_load_phase :
  assert property (@(posedge clk) disable iff (!rst_n) result_load == (phase == PHASE_CHECK - 1'b1));

  a_request_row_maximum :
  assert property (@(posedge clk) disable iff (!rst_n) phase == PHASE_CHECK |-> requests_ok);

  a_grant_nonzero_request :
  assert property (@(posedge clk) disable iff (!rst_n) phase == PHASE_CHECK |-> grants_ok);

  a_result_order :
  assert property (@(posedge clk) disable iff (!rst_n) phase == PHASE_CHECK |-> result_ok);

  a_greedy_holds :
  assert property (@(posedge clk) disable iff (!rst_n) phase != PHASE_CHECK |-> $stable(
    greedy_perm
  ));

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  cov_greedy_wins :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid && int'(chosen_index) == GREEDY);

  cov_greedy_ties_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    result_valid && candidate_sum[GREEDY] == candidate_sum[HELD] && candidate_sum[HELD] != '0);

  cov_completion_used :
  cover property (@(posedge clk) disable iff (!rst_n)
    phase == PHASE_CHECK && |matched && !(&matched));

endmodule

bind mps_sched mps_grd_chk #(
  .NUM_PORTS    (NUM_PORTS),
  .NUM_SEARCHERS(NUM_SEARCHERS)
) u_grd_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .phase         (slot.phase),
  .result_load   (u_grd.result_load_q),
  .weight        (snap.weight),
  .greedy_valid  (greedy_perm.valid),
  .greedy_perm   (greedy_perm.perm),
  .request_output(u_grd.request_output_q),
  .request_weight(u_grd.request_weight_q),
  .grant_input   (u_grd.grant_input_q),
  .granted       (u_grd.granted_q),
  .matched       (u_grd.matched_q),
  .result_valid  (obs.result_valid),
  .chosen_index  (obs.chosen_index),
  .candidate_sum (obs.candidate_sum)
);
