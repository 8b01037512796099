// ============================================================================
// fv_sel.sv : formal harness of the selector at four ports
// ============================================================================

module fv_sel (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic [3:0][3:0][7:0]  weight,
  input  logic [3:0][1:0]       rnd_perm,
  input  logic [3:0][1:0]       greedy_perm,
  input  logic [1:0][3:0][1:0]  search_perm,
  input  logic [1:0][3:0][7:0]  search_weight,
  input  logic [3:0]            grant_valid,
  input  logic [3:0][1:0]       grant_output
);
  import mps_pkg::*;

  localparam int NUM_PORTS      = 4;
  localparam int PORT_W         = 2;
  localparam int NUM_SEARCHERS  = 2;
  localparam int NUM_CANDIDATES = NUM_SEARCHERS + 3;
  localparam int SUM_W          = WEIGHT_W + PORT_W;

  typedef logic [NUM_PORTS-1:0][PORT_W-1:0] perm_t;

  function automatic logic is_permutation(input perm_t value);
    logic [NUM_PORTS-1:0] hit;
    hit = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      hit[value[port]] = 1'b1;
    end
    return &hit;
  endfunction

  // --------------------------------------------------------------------------
  // Reset and slot timer
  // --------------------------------------------------------------------------

  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
  end

  always_comb begin
    if (initial_cycle) begin
      assume (!rst_n);
    end
  end

  mps_slot_if slot ();

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot.phase <= '0;
      slot.slot  <= '0;
    end else begin
      slot.phase <= slot.phase + 3'd1;
      if (slot.phase == 3'd7) begin
        slot.slot <= slot.slot + 16'd1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Selector
  // --------------------------------------------------------------------------

  mps_snap_if      #(.NUM_PORTS(NUM_PORTS))                            snap ();
  mps_match_if     #(.NUM_PORTS(NUM_PORTS))                            rnd ();
  mps_match_if     #(.NUM_PORTS(NUM_PORTS))                            greedy ();
  mps_issue_if     #(.NUM_PORTS(NUM_PORTS))                            issue ();
  mps_match_if     #(.NUM_PORTS(NUM_PORTS))                            chosen ();
  mps_match_if     #(.NUM_PORTS(NUM_PORTS))                            start ();
  mps_sched_obs_if #(.NUM_PORTS(NUM_PORTS), .NUM_CANDIDATES(NUM_CANDIDATES)) obs ();

  assign snap.weight          = weight;
  assign snap.avail_nonzero   = '0;
  assign rnd.perm             = rnd_perm;
  assign rnd.valid            = (slot.phase == 3'd0);
  assign greedy.perm          = greedy_perm;
  assign greedy.valid         = (slot.phase == 3'd7);
  assign issue.grant_valid    = grant_valid;
  assign issue.grant_output   = grant_output;
  assign issue.credit_nonzero = '0;

  mps_sel #(
    .NUM_PORTS     (NUM_PORTS),
    .NUM_SEARCHERS (NUM_SEARCHERS)
  ) u_sel (
    .clk           (clk),
    .rst_n         (rst_n),
    .slot          (slot),
    .snap          (snap),
    .search_perm   (search_perm),
    .search_weight (search_weight),
    .rnd           (rnd),
    .greedy        (greedy),
    .issue         (issue),
    .chosen        (chosen),
    .start         (start),
    .obs           (obs)
  );

  // --------------------------------------------------------------------------
  // Argmax and held candidate
  // --------------------------------------------------------------------------

  logic [SUM_W-1:0] chosen_sum;

  assign chosen_sum = obs.candidate_sum[obs.chosen_index];

  always_comb begin
    if (rst_n && obs.result_valid) begin
      assert (obs.chosen_index < NUM_CANDIDATES);
      assert (chosen_sum >= obs.candidate_sum[0]);
      for (int cand = 0; cand < NUM_CANDIDATES; cand++) begin
        if (cand < obs.chosen_index) begin
          assert (obs.candidate_sum[cand] < chosen_sum);
        end
        if (cand > obs.chosen_index) begin
          assert (obs.candidate_sum[cand] <= chosen_sum);
        end
      end
      assert (obs.chosen == obs.candidate[obs.chosen_index]);
    end
  end

`ifdef FV_SUMS
  // --------------------------------------------------------------------------
  // Inputs held through the slot, every candidate a permutation
  // --------------------------------------------------------------------------

  logic [3:0][3:0][7:0] weight_last_q;
  perm_t                rnd_last_q;

  always_ff @(posedge clk) begin
    weight_last_q <= weight;
    rnd_last_q    <= rnd_perm;
  end

  always_comb begin
    assume (is_permutation(rnd_perm));
    assume (is_permutation(greedy_perm));
    for (int searcher = 0; searcher < NUM_SEARCHERS; searcher++) begin
      assume (is_permutation(search_perm[searcher]));
    end
    if (!initial_cycle && slot.phase != 3'd0) begin
      assume (weight == weight_last_q);
      assume (rnd_perm == rnd_last_q);
    end
  end

  // --------------------------------------------------------------------------
  // Reference of candidates, corrections and sums
  // --------------------------------------------------------------------------

  logic [3:0][3:0][7:0] snapshot_q;
  perm_t                random_q;
  perm_t                greedy_q;
  perm_t                held_q;
  logic                 running_q;
  logic [3:0]           granted_q;
  perm_t                granted_output_q;
  perm_t                searched_q [NUM_SEARCHERS];
  logic [3:0][7:0]      searched_weight_q [NUM_SEARCHERS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q       <= {2'd3, 2'd2, 2'd1, 2'd0};
      running_q    <= 1'b0;
      granted_q    <= '0;
    end else begin
      if (slot.phase == 3'd7) begin
        snapshot_q   <= weight;
        random_q     <= rnd_perm;
        greedy_q     <= greedy_perm;
        running_q    <= 1'b1;
      end
      if (slot.phase == 3'd6) begin
        granted_q        <= grant_valid & {4{running_q}};
        granted_output_q <= grant_output;
        for (int searcher = 0; searcher < NUM_SEARCHERS; searcher++) begin
          searched_q[searcher]        <= search_perm[searcher];
          searched_weight_q[searcher] <= search_weight[searcher];
        end
      end
      if (obs.result_valid) begin
        held_q <= obs.chosen;
      end
    end
  end

  logic [NUM_CANDIDATES-1:0][SUM_W-1:0] expected_sum;
  perm_t                                expected_candidate [NUM_CANDIDATES];

  always_comb begin
    expected_candidate[0] = held_q;
    for (int searcher = 0; searcher < NUM_SEARCHERS; searcher++) begin
      expected_candidate[1+searcher] = searched_q[searcher];
    end
    expected_candidate[NUM_SEARCHERS+1] = random_q;
    expected_candidate[NUM_SEARCHERS+2] = greedy_q;

    // Searchers bring their own weights, the others are looked up
    for (int cand = 0; cand < NUM_CANDIDATES; cand++) begin
      expected_sum[cand] = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (granted_q[port] && granted_output_q[port] == expected_candidate[cand][port]) begin
          expected_sum[cand] = expected_sum[cand] + SUM_W'(weight[port][granted_output_q[port]]);
        end else if (cand >= 1 && cand <= NUM_SEARCHERS) begin
          expected_sum[cand] = expected_sum[cand] + SUM_W'(searched_weight_q[cand-1][port]);
        end else begin
          expected_sum[cand] = expected_sum[cand]
                             + SUM_W'(snapshot_q[port][expected_candidate[cand][port]]);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (is_permutation(obs.chosen));
      assert (obs.result_valid == (slot.phase == 3'd4 && running_q));
    end
    if (rst_n && obs.result_valid) begin
      for (int cand = 0; cand < NUM_CANDIDATES; cand++) begin
        assert (obs.candidate[cand] == expected_candidate[cand]);
      end
      assert (obs.corrected_valid == granted_q);
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (granted_q[port]) begin
          assert (obs.corrected_output[port] == granted_output_q[port]);
          assert (obs.corrected_weight[port] == weight[port][granted_output_q[port]]);
        end
      end
      for (int cand = 0; cand < NUM_CANDIDATES; cand++) begin
        assert (obs.candidate_sum[cand] == expected_sum[cand]);
      end
    end
  end
`endif

endmodule
