// ============================================================================
// mps_srch_chk.sv : assertions on the swap searchers
// ============================================================================

module mps_srch_chk #(
  parameter int NUM_PORTS     = 16,
  parameter int NUM_SEARCHERS = 4
) (
  input logic                                                                      clk,
  input logic                                                                      rst_n,
  input logic [mps_pkg::PHASE_W-1:0]                                               phase,
  input logic                                                                      slot_end,
  input logic [   NUM_SEARCHERS-1:0]                                               first,
  input logic [   NUM_SEARCHERS-1:0]                                               lookup,
  input logic [   NUM_SEARCHERS-1:0]                                               decide,
  input logic [       NUM_PORTS-1:0][        NUM_PORTS-1:0][mps_pkg::WEIGHT_W-1:0] weight,
  input logic [       NUM_PORTS-1:0][$clog2(NUM_PORTS)-1:0]                        start_perm,
  input logic [   NUM_SEARCHERS-1:0][        NUM_PORTS-1:0][$clog2(NUM_PORTS)-1:0] result_perm,
  input logic [   NUM_SEARCHERS-1:0][        NUM_PORTS-1:0][mps_pkg::WEIGHT_W-1:0] result_weight
);
  import mps_pkg::*;

  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int SUM_W = WEIGHT_W + PORT_W;

  localparam logic [PHASE_W-1:0] PHASE_FIRST = 3'd0;
  localparam logic [PHASE_W-1:0] PHASE_RESULT = 3'd6;

  typedef logic [NUM_PORTS-1:0][PORT_W-1:0] perm_t;
  typedef logic [NUM_PORTS-1:0][WEIGHT_W-1:0] row_t;

  function automatic bit is_permutation(input perm_t value);
    logic [NUM_PORTS-1:0] hit;
    hit = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      hit[value[port]] = 1'b1;
    end
    return &hit;
  endfunction

  function automatic logic [SUM_W-1:0] matching_sum(input perm_t value);
    matching_sum = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      matching_sum = matching_sum + SUM_W'(weight[port][value[port]]);
    end
  endfunction

  function automatic bit weights_track(input perm_t value, input row_t tracked);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (tracked[port] != weight[port][value[port]]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic [SUM_W-1:0] tracked_sum(input row_t tracked);
    tracked_sum = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      tracked_sum = tracked_sum + SUM_W'(tracked[port]);
    end
  endfunction

  // Start sum of the computation in progress
  logic [SUM_W-1:0] start_sum_q;

  always_ff @(posedge clk) begin
    if (phase == PHASE_FIRST) begin
      start_sum_q <= matching_sum(start_perm);
    end
  end

  // Control flags decoded ahead
  a_flags_follow_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_end == (phase == PHASE_W'(SLOT_CYCLES - 1))
    && first == {NUM_SEARCHERS{phase == PHASE_FIRST}}
    && lookup == {NUM_SEARCHERS{phase < PHASE_RESULT && !phase[0]}}
    && decide == {NUM_SEARCHERS{phase < PHASE_RESULT && phase[0]}});

  for (genvar searcher = 0; searcher < NUM_SEARCHERS; searcher++) begin : g_searcher
    a_result_permutation :
    assert property (@(posedge clk) disable iff (!rst_n) phase == PHASE_RESULT |-> is_permutation(
      result_perm[searcher]
    ));

    a_result_weights :
    assert property (@(posedge clk) disable iff (!rst_n) phase == PHASE_RESULT |-> weights_track(
      result_perm[searcher], result_weight[searcher]
    ));

    // Every swap strictly raises the sum, so a result never falls below its start
    a_not_below_start :
    assert property (@(posedge clk) disable iff (!rst_n) phase == PHASE_RESULT && $past(
      phase, 6
    ) == PHASE_FIRST |-> tracked_sum(
      result_weight[searcher]
    ) >= start_sum_q);
  end

endmodule

bind mps_srch mps_srch_chk #(
  .NUM_PORTS    (NUM_PORTS),
  .NUM_SEARCHERS(NUM_SEARCHERS)
) u_srch_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .phase        (slot.phase),
  .slot_end     (slot_end),
  .first        (first),
  .lookup       (lookup),
  .decide       (decide),
  .weight       (snap.weight),
  .start_perm   (start.perm),
  .result_perm  (result_perm),
  .result_weight(result_weight)
);
