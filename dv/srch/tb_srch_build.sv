// ============================================================================
// tb_srch_build.sv : searchers of one build against a reference model
// ============================================================================

module tb_srch_build #(
  parameter int NUM_PORTS     = 16,
  parameter int NUM_SEARCHERS = 4
) (
  input  logic clk,
  input  logic rst_n,
  input  int   seed,
  output int   errors,
  output int   checks,
  output int   swaps,
  output int   reloads
);
  import mps_pkg::*;

  localparam int PORT_W = $clog2(NUM_PORTS);

  typedef int unsigned perm_t [NUM_PORTS];
  typedef int unsigned snapshot_t [NUM_PORTS][NUM_PORTS];

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------

  mps_slot_if                           slot ();
  mps_cfg_if   #(.NUM_PORTS(NUM_PORTS)) cfg ();
  mps_snap_if  #(.NUM_PORTS(NUM_PORTS)) snap ();
  mps_match_if #(.NUM_PORTS(NUM_PORTS)) start ();

  logic [NUM_SEARCHERS-1:0][NUM_PORTS-1:0][PORT_W-1:0]   result_perm;
  logic [NUM_SEARCHERS-1:0][NUM_PORTS-1:0][WEIGHT_W-1:0] result_weight;

  mps_srch #(
    .NUM_PORTS     (NUM_PORTS),
    .NUM_SEARCHERS (NUM_SEARCHERS)
  ) u_srch (
    .clk           (clk),
    .rst_n         (rst_n),
    .slot          (slot),
    .cfg           (cfg),
    .snap          (snap),
    .start         (start),
    .result_perm   (result_perm),
    .result_weight (result_weight)
  );

  // Slot timer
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

  assign cfg.input_enable     = '1;
  assign cfg.output_enable    = '1;
  assign cfg.class_weight     = '0;
  assign cfg.weight_mode      = WEIGHT_QUEUE_LENGTH;
  assign cfg.age_threshold    = '0;
  assign cfg.age_boost        = '0;
  assign cfg.mc_age_threshold = '0;
  assign cfg.pack_timeout     = '0;
  assign cfg.rnd_seed         = '0;
  assign snap.avail_nonzero   = '0;
  assign start.valid          = (slot.phase == 3'd0);

  // --------------------------------------------------------------------------
  // Reference model of the searchers, written from the specification
  // --------------------------------------------------------------------------

  function automatic int unsigned lfsr_step(int unsigned state);
    int unsigned feedback;
    feedback = ((state >> 30) ^ (state >> 27)) & 1;
    return ((state << 1) | feedback) & 32'h7FFF_FFFF;
  endfunction

  function automatic int unsigned seed_state(int unsigned seed_value, int searcher);
    int unsigned spread;
    spread = (seed_value ^ (32'h9E37_79B9 * (searcher + 1))) & 32'h7FFF_FFFF;
    return (spread == 0) ? 1 : spread;
  endfunction

  // Pairing i is the low log2 N bits after (i + 1) log2 N steps from the state
  function automatic int unsigned pairing_of(int unsigned state, int draw);
    int unsigned walk;
    int unsigned value;
    walk = state;
    for (int step = 0; step < (draw + 1) * PORT_W; step++) begin
      walk = lfsr_step(walk);
    end
    value = walk % NUM_PORTS;
    return (value == 0) ? NUM_PORTS - 1 : value;
  endfunction

  int unsigned model_state   [NUM_SEARCHERS];
  int unsigned model_draw    [NUM_SEARCHERS][3];
  bit          model_pending;
  bit          expect_valid;
  perm_t       expect_perm   [NUM_SEARCHERS];
  perm_t       expect_weight [NUM_SEARCHERS];
  snapshot_t   snapshot;
  int          model_swaps;

  function automatic void run_search(input perm_t from, input int searcher);
    perm_t current;
    perm_t next;
    int    a;
    int    b;
    int    gain;
    current = from;
    for (int iteration = 0; iteration < 3; iteration++) begin
      next = current;
      for (a = 0; a < NUM_PORTS; a++) begin
        b    = a ^ model_draw[searcher][iteration];
        gain = int'(snapshot[a][current[b]]) + int'(snapshot[b][current[a]])
             - int'(snapshot[a][current[a]]) - int'(snapshot[b][current[b]]);
        if (gain > 0) begin
          next[a] = current[b];
          model_swaps++;
        end
      end
      current = next;
    end
    expect_perm[searcher] = current;
    for (a = 0; a < NUM_PORTS; a++) begin
      expect_weight[searcher][a] = snapshot[a][current[a]];
    end
  endfunction

  always @(posedge clk) begin
    perm_t from;
    if (!rst_n) begin
      for (int searcher = 0; searcher < NUM_SEARCHERS; searcher++) begin
        model_state[searcher] = seed_state(32'h9E37_79B9, searcher);
        for (int draw = 0; draw < 3; draw++) begin
          model_draw[searcher][draw] = pairing_of(model_state[searcher], draw);
        end
      end
      model_pending = 1'b0;
      expect_valid  = 1'b0;
    end else begin
      if (slot.phase == 3'd0) begin
        for (int a = 0; a < NUM_PORTS; a++) begin
          from[a] = int'(start.perm[a]);
          for (int b = 0; b < NUM_PORTS; b++) begin
            snapshot[a][b] = int'(snap.weight[a][b]);
          end
        end
        for (int searcher = 0; searcher < NUM_SEARCHERS; searcher++) begin
          run_search(from, searcher);
        end
        expect_valid = 1'b1;
      end

      if (cfg.seed_load) begin
        model_pending = 1'b1;
      end

      if (slot.phase == 3'd7) begin
        for (int searcher = 0; searcher < NUM_SEARCHERS; searcher++) begin
          for (int draw = 0; draw < 3; draw++) begin
            model_draw[searcher][draw] = pairing_of(model_state[searcher], draw);
          end
          if (model_pending) begin
            model_state[searcher] = seed_state(cfg.search_seed, searcher);
          end else begin
            for (int step = 0; step < 3 * PORT_W; step++) begin
              model_state[searcher] = lfsr_step(model_state[searcher]);
            end
          end
        end
        if (model_pending) begin
          reloads++;
        end
        model_pending = 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Result check, in the phase in which the selector takes the results
  // --------------------------------------------------------------------------

  initial begin
    errors  = 0;
    checks  = 0;
    swaps   = 0;
    reloads = 0;
    model_swaps = 0;
  end

  always @(negedge clk) begin
    if (rst_n && expect_valid && slot.phase == 3'd6) begin
      for (int searcher = 0; searcher < NUM_SEARCHERS; searcher++) begin
        for (int a = 0; a < NUM_PORTS; a++) begin
          if (result_perm[searcher][a] != PORT_W'(expect_perm[searcher][a])
              || result_weight[searcher][a] != WEIGHT_W'(expect_weight[searcher][a])) begin
            errors++;
            if (errors <= 10) begin
              $error("%0d ports, slot %0d, searcher %0d, input %0d: output %0d weight %0d, expected %0d weight %0d",
                     NUM_PORTS, slot.slot, searcher, a, result_perm[searcher][a],
                     result_weight[searcher][a], expect_perm[searcher][a],
                     expect_weight[searcher][a]);
            end
          end
        end
        checks++;
      end
      swaps = model_swaps;
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus, changed on the falling edge
  // --------------------------------------------------------------------------

  function automatic void random_permutation(output logic [NUM_PORTS-1:0][PORT_W-1:0] perm);
    int unsigned order [NUM_PORTS];
    int          other;
    int unsigned held;
    for (int a = 0; a < NUM_PORTS; a++) begin
      order[a] = a;
    end
    for (int a = NUM_PORTS - 1; a > 0; a--) begin
      other        = $urandom_range(a, 0);
      held         = order[a];
      order[a]     = order[other];
      order[other] = held;
    end
    for (int a = 0; a < NUM_PORTS; a++) begin
      perm[a] = PORT_W'(order[a]);
    end
  endfunction

  // Weight styles: wide values, ties among small values, sparse heavy edges
  function automatic void random_snapshot(input bit zero);
    int style;
    style = $urandom_range(2, 0);
    for (int a = 0; a < NUM_PORTS; a++) begin
      for (int b = 0; b < NUM_PORTS; b++) begin
        if (zero) begin
          snap.weight[a][b] = '0;
        end else begin
          case (style)
            0:       snap.weight[a][b] = WEIGHT_W'($urandom_range(255, 0));
            1:       snap.weight[a][b] = WEIGHT_W'($urandom_range(3, 0));
            default: snap.weight[a][b] = ($urandom_range(7, 0) == 0)
                                       ? WEIGHT_W'($urandom_range(255, 128)) : '0;
          endcase
        end
      end
    end
  endfunction

  bit seeded = 1'b0;

  always @(negedge clk) begin
    logic [NUM_PORTS-1:0][PORT_W-1:0] perm;
    if (!seeded) begin
      void'($urandom(seed * 131 + NUM_PORTS));
      seeded = 1'b1;
    end

    if (!rst_n) begin
      random_snapshot(1'b1);
      cfg.search_seed = $urandom();
      cfg.seed_load   = 1'b0;
    end else begin
      // Snapshot k holds through slot k, and snapshot 0 is zero
      if (slot.phase == 3'd0) begin
        random_snapshot(slot.slot == 0);
      end

      random_permutation(perm);
      start.perm = perm;

      if ($urandom_range(19, 0) == 0) begin
        cfg.search_seed = ($urandom_range(9, 0) == 0) ? 32'h9E37_79B9 : $urandom();
      end
      cfg.seed_load = ($urandom_range(39, 0) == 0);
    end
  end

endmodule
