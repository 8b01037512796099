// ============================================================================
// mps_sel.sv : candidate sums on corrected weights and argmax
// ============================================================================

module mps_sel #(
  parameter int NUM_PORTS     = 16,
  parameter int NUM_SEARCHERS = 4
) (
  input logic clk,
  input logic rst_n,
  mps_slot_if.unit slot,
  mps_snap_if.sel snap,
  input logic [NUM_SEARCHERS-1:0][NUM_PORTS-1:0][$clog2(NUM_PORTS)-1:0] search_perm,
  input logic [NUM_SEARCHERS-1:0][NUM_PORTS-1:0][mps_pkg::WEIGHT_W-1:0] search_weight,
  mps_match_if.dst rnd,
  mps_match_if.dst greedy,
  mps_issue_if.sel issue,
  mps_match_if.src chosen,
  mps_match_if.src start,
  mps_sched_obs_if.sched obs
);
  import mps_pkg::*;

  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int SUM_W = WEIGHT_W + PORT_W;
  localparam int NUM_CANDIDATES = NUM_SEARCHERS + 3;
  localparam int CAND_W = (NUM_CANDIDATES > 1) ? $clog2(NUM_CANDIDATES) : 1;
  localparam int HELD = 0;
  localparam int FIRST_SEARCHER = 1;
  localparam int RANDOM = NUM_SEARCHERS + 1;
  localparam int GREEDY = NUM_SEARCHERS + 2;
  localparam int LOW_LEVELS = (PORT_W + 1) / 2;
  localparam int NUM_PARTIALS = NUM_PORTS >> LOW_LEVELS;

  // In slot k, phases 0 to 3 finish computation k - 1 and phases 4 to 7
  // gather computation k
  localparam logic [PHASE_W-1:0] PHASE_CORRECT = 3'd0;
  localparam logic [PHASE_W-1:0] PHASE_SUM_LOW = 3'd1;
  localparam logic [PHASE_W-1:0] PHASE_SUM = 3'd2;
  localparam logic [PHASE_W-1:0] PHASE_ARGMAX = 3'd3;
  localparam logic [PHASE_W-1:0] PHASE_HELD = 3'd4;
  localparam logic [PHASE_W-1:0] PHASE_RANDOM = 3'd5;
  localparam logic [PHASE_W-1:0] PHASE_SEARCH = 3'd6;
  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(SLOT_CYCLES - 1);
  localparam logic [PHASE_W-1:0] PHASE_RESET = '0;

  typedef logic [NUM_PORTS-1:0][PORT_W-1:0] perm_t;
  typedef logic [NUM_PORTS-1:0][WEIGHT_W-1:0] row_t;
  typedef logic [SUM_W-1:0] sum_t;

  function automatic perm_t identity();
    for (int port = 0; port < NUM_PORTS; port++) begin
      identity[port] = PORT_W'(unsigned'(port));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Slot phase
  // --------------------------------------------------------------------------

  // Each phase strobe is decoded from the next phase into flops of this
  // unit, one per input where it selects or loads that input's lanes and one
  // per candidate for the partial sums. Each copy equals its decode of
  // slot.phase in every cycle once both have restarted with the shared
  // reset. The copies are kept, or synthesis would join them.
  logic [       PHASE_W-1:0] phase_next;
  (* keep *)
  logic                      last_q;
  (* keep *)
  logic                      argmax_q;
  (* keep *)
  logic                      sum_load_q;
  (* keep *)
  logic                      start_valid_q;
  (* keep *)
  logic [NUM_CANDIDATES-1:0] sum_low_q;
  (* keep *)
  logic [     NUM_PORTS-1:0] correct_row_q;
  (* keep *)
  logic [     NUM_PORTS-1:0] held_row_q;
  (* keep *)
  logic [     NUM_PORTS-1:0] random_row_q;
  (* keep *)
  logic [     NUM_PORTS-1:0] search_row_q;
  (* keep *)
  logic [     NUM_PORTS-1:0] last_row_q;
  (* keep *)
  logic [     NUM_PORTS-1:0] event_row_q;
  (* keep *)
  logic [     NUM_PORTS-1:0] argmax_row_q;

  assign phase_next = slot.phase + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_q        <= (PHASE_RESET == PHASE_LAST);
      argmax_q      <= (PHASE_RESET == PHASE_ARGMAX);
      sum_load_q    <= (PHASE_RESET == PHASE_SUM);
      start_valid_q <= (PHASE_RESET == PHASE_CELL_START);
      sum_low_q     <= {NUM_CANDIDATES{PHASE_RESET == PHASE_SUM_LOW}};
      correct_row_q <= {NUM_PORTS{PHASE_RESET == PHASE_CORRECT}};
      held_row_q    <= {NUM_PORTS{PHASE_RESET == PHASE_HELD}};
      random_row_q  <= {NUM_PORTS{PHASE_RESET == PHASE_RANDOM}};
      search_row_q  <= {NUM_PORTS{PHASE_RESET == PHASE_SEARCH}};
      last_row_q    <= {NUM_PORTS{PHASE_RESET == PHASE_LAST}};
      event_row_q   <= {NUM_PORTS{PHASE_RESET == PHASE_EVENT}};
      argmax_row_q  <= {NUM_PORTS{PHASE_RESET == PHASE_ARGMAX}};
    end else begin
      last_q        <= (phase_next == PHASE_LAST);
      argmax_q      <= (phase_next == PHASE_ARGMAX);
      sum_load_q    <= (phase_next == PHASE_SUM);
      start_valid_q <= (phase_next == PHASE_CELL_START);
      sum_low_q     <= {NUM_CANDIDATES{phase_next == PHASE_SUM_LOW}};
      correct_row_q <= {NUM_PORTS{phase_next == PHASE_CORRECT}};
      held_row_q    <= {NUM_PORTS{phase_next == PHASE_HELD}};
      random_row_q  <= {NUM_PORTS{phase_next == PHASE_RANDOM}};
      search_row_q  <= {NUM_PORTS{phase_next == PHASE_SEARCH}};
      last_row_q    <= {NUM_PORTS{phase_next == PHASE_LAST}};
      event_row_q   <= {NUM_PORTS{phase_next == PHASE_EVENT}};
      argmax_row_q  <= {NUM_PORTS{phase_next == PHASE_ARGMAX}};
    end
  end

  // --------------------------------------------------------------------------
  // Computation tracking
  // --------------------------------------------------------------------------

  // Slot 0 has no computation k - 1, so running_q holds off the first
  // choice, the first result and any correction until slot 1.
  logic running_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (last_q) begin
      running_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Grants of the previous computation
  // --------------------------------------------------------------------------

  logic  [NUM_PORTS-1:0] grant_valid_q;
  perm_t                 grant_output_q;

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!rst_n) begin
        grant_valid_q[port]  <= 1'b0;
        grant_output_q[port] <= '0;
      end else if (event_row_q[port]) begin
        grant_valid_q[port] <= issue.grant_valid[port] && running_q;
        grant_output_q[port] <= issue.grant_valid[port] && running_q
                              ? issue.grant_output[port] : '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Weight gather
  // --------------------------------------------------------------------------

  // One row multiplexer per input serves four reads per slot: the granted
  // edges of the previous computation against the new snapshot in phase 0,
  // the held candidate once it is chosen (phase 4), the random one and the
  // greedy one.
  perm_t chosen_q;
  perm_t gather_index;
  row_t  gather_weight;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (correct_row_q[port]) begin
        gather_index[port] = grant_output_q[port];
      end else if (random_row_q[port]) begin
        gather_index[port] = rnd.perm[port];
      end else if (last_row_q[port]) begin
        gather_index[port] = greedy.perm[port];
      end else begin
        gather_index[port] = chosen_q[port];
      end
      gather_weight[port] = snap.weight[port][gather_index[port]];
    end
  end

  row_t                       corrected_weight_q;
  perm_t [NUM_CANDIDATES-1:0] candidate_q;
  row_t  [NUM_CANDIDATES-1:0] candidate_weight_q;

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (correct_row_q[port]) begin
        corrected_weight_q[port] <= grant_valid_q[port] ? gather_weight[port] : '0;
      end

      if (held_row_q[port]) begin
        candidate_q[HELD][port]        <= chosen_q[port];
        candidate_weight_q[HELD][port] <= gather_weight[port];
      end

      if (random_row_q[port]) begin
        candidate_q[RANDOM][port]        <= rnd.perm[port];
        candidate_weight_q[RANDOM][port] <= gather_weight[port];
      end

      // The searchers hand over their own weights under the same snapshot
      if (search_row_q[port]) begin
        for (int searcher = 0; searcher < NUM_SEARCHERS; searcher++) begin
          candidate_q[FIRST_SEARCHER+searcher][port]        <= search_perm[searcher][port];
          candidate_weight_q[FIRST_SEARCHER+searcher][port] <= search_weight[searcher][port];
        end
      end

      // Phase 7 is the last cycle of the snapshot that the greedy candidate
      // was formed from
      if (last_row_q[port]) begin
        candidate_q[GREEDY][port]        <= greedy.perm[port];
        candidate_weight_q[GREEDY][port] <= gather_weight[port];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Corrected candidate weights and lower adder levels
  // --------------------------------------------------------------------------

  sum_t [NUM_CANDIDATES-1:0][NUM_PARTIALS-1:0] partial_d;
  sum_t [NUM_CANDIDATES-1:0][NUM_PARTIALS-1:0] partial_q;
  sum_t [     NUM_PORTS-1:0]                   low_tree  [NUM_CANDIDATES];

  always_comb begin
    for (int cand = 0; cand < NUM_CANDIDATES; cand++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (grant_valid_q[port] && grant_output_q[port] == candidate_q[cand][port]) begin
          low_tree[cand][port] = SUM_W'(corrected_weight_q[port]);
        end else begin
          low_tree[cand][port] = SUM_W'(candidate_weight_q[cand][port]);
        end
      end

      for (int level = 0; level < LOW_LEVELS; level++) begin
        for (int node = 0; node < (NUM_PORTS >> (level + 1)); node++) begin
          low_tree[cand][node] = low_tree[cand][2*node] + low_tree[cand][2*node+1];
        end
      end

      for (int node = 0; node < NUM_PARTIALS; node++) begin
        partial_d[cand][node] = low_tree[cand][node];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int cand = 0; cand < NUM_CANDIDATES; cand++) begin
      if (sum_low_q[cand]) begin
        partial_q[cand] <= partial_d[cand];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Upper adder levels
  // --------------------------------------------------------------------------

  sum_t [NUM_CANDIDATES-1:0] sum_d;
  sum_t [NUM_CANDIDATES-1:0] sum_q;
  sum_t [  NUM_PARTIALS-1:0] high_tree[NUM_CANDIDATES];

  always_comb begin
    for (int cand = 0; cand < NUM_CANDIDATES; cand++) begin
      high_tree[cand] = partial_q[cand];
      for (int level = 0; level < PORT_W - LOW_LEVELS; level++) begin
        for (int node = 0; node < (NUM_PARTIALS >> (level + 1)); node++) begin
          high_tree[cand][node] = high_tree[cand][2*node] + high_tree[cand][2*node+1];
        end
      end
      sum_d[cand] = high_tree[cand][0];
    end
  end

  always_ff @(posedge clk) begin
    if (sum_load_q) begin
      sum_q <= sum_d;
    end
  end

  // --------------------------------------------------------------------------
  // Argmax
  // --------------------------------------------------------------------------

  // A candidate wins when it beats every lower index and is not beaten by
  // any higher one, so exactly one wins and ties go to the lower index.
  logic  [NUM_CANDIDATES-1:0] wins;
  perm_t                      chosen_d;
  logic  [        CAND_W-1:0] chosen_index_d;

  always_comb begin
    for (int cand = 0; cand < NUM_CANDIDATES; cand++) begin
      wins[cand] = 1'b1;
      for (int other = 0; other < NUM_CANDIDATES; other++) begin
        if (other < cand && sum_q[cand] <= sum_q[other]) begin
          wins[cand] = 1'b0;
        end
        if (other > cand && sum_q[cand] < sum_q[other]) begin
          wins[cand] = 1'b0;
        end
      end
    end

    chosen_d       = '0;
    chosen_index_d = '0;
    for (int cand = 0; cand < NUM_CANDIDATES; cand++) begin
      if (wins[cand]) begin
        chosen_d       = chosen_d | candidate_q[cand];
        chosen_index_d = chosen_index_d | CAND_W'(unsigned'(cand));
      end
    end
  end

  logic              chosen_valid_q;
  logic [CAND_W-1:0] chosen_index_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chosen_index_q <= '0;
      chosen_valid_q <= 1'b0;
    end else begin
      chosen_valid_q <= argmax_q && running_q;
      if (argmax_q && running_q) begin
        chosen_index_q <= chosen_index_d;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chosen_q <= identity();
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (argmax_row_q[port] && running_q) begin
          chosen_q[port] <= chosen_d[port];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  assign chosen.valid         = chosen_valid_q;
  assign chosen.perm          = chosen_q;

  assign start.valid          = start_valid_q;
  assign start.perm           = chosen_q;

  assign obs.snapshot         = snap.weight;
  assign obs.result_valid     = chosen_valid_q;
  assign obs.candidate        = candidate_q;
  assign obs.candidate_sum    = sum_q;
  assign obs.corrected_valid  = grant_valid_q;
  assign obs.corrected_output = grant_output_q;
  assign obs.corrected_weight = corrected_weight_q;
  assign obs.chosen_index     = chosen_index_q;
  assign obs.chosen           = chosen_q;

endmodule
