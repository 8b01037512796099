// ============================================================================
// mps_srch.sv : pairwise swap searchers from the held matching
// ============================================================================

module mps_srch #(
  parameter int NUM_PORTS     = 16,
  parameter int NUM_SEARCHERS = 4
) (
  input  logic                                                                      clk,
  input  logic                                                                      rst_n,
         mps_slot_if.unit                                                           slot,
         mps_cfg_if.unit                                                            cfg,
         mps_snap_if.sel                                                            snap,
         mps_match_if.dst                                                           start,
  output logic            [NUM_SEARCHERS-1:0][NUM_PORTS-1:0][$clog2(NUM_PORTS)-1:0] result_perm,
  output logic            [NUM_SEARCHERS-1:0][NUM_PORTS-1:0][mps_pkg::WEIGHT_W-1:0] result_weight
);
  import mps_pkg::*;

  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int LFSR_W = 31;
  localparam int NUM_DRAWS = 3;

  localparam logic [PHASE_W-1:0] PHASE_FIRST = 3'd0;
  localparam logic [PHASE_W-1:0] PHASE_LAST_STEP = 3'd5;
  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(SLOT_CYCLES - 1);
  localparam logic [PHASE_W-1:0] PHASE_RESET = '0;

  localparam logic [SEED_W-1:0] SEARCH_SEED_RESET = 32'h9E37_79B9;
  localparam logic [SEED_W-1:0] SEED_SPREAD = 32'h9E37_79B9;

  typedef logic [NUM_PORTS-1:0][PORT_W-1:0] perm_t;
  typedef logic [NUM_PORTS-1:0][WEIGHT_W-1:0] row_t;
  typedef logic [LFSR_W-1:0] lfsr_t;
  typedef logic [PORT_W-1:0] pairing_t;
  typedef pairing_t [NUM_DRAWS-1:0] draws_t;

  // --------------------------------------------------------------------------
  // LFSR functions
  // --------------------------------------------------------------------------

  // Taps 31 and 28
  function automatic lfsr_t advance(input lfsr_t state, input int steps);
    advance = state;
    for (int step = 0; step < steps; step++) begin
      advance = {advance[LFSR_W-2:0], advance[30] ^ advance[27]};
    end
  endfunction

  function automatic draws_t draws_of(input lfsr_t state);
    lfsr_t walk;
    walk = state;
    for (int draw = 0; draw < NUM_DRAWS; draw++) begin
      walk = advance(walk, PORT_W);
      draws_of[draw] = (walk[PORT_W-1:0] == '0) ? pairing_t'(NUM_PORTS - 1) : walk[PORT_W-1:0];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Build checks
  // --------------------------------------------------------------------------

  if (NUM_PORTS < 4 || NUM_PORTS > MAX_PORTS || NUM_PORTS != (1 << PORT_W)) begin : g_bad_ports
    $error("mps_srch needs a power of two from 4 to %0d ports, not %0d", MAX_PORTS, NUM_PORTS);
  end

  if (NUM_SEARCHERS < 1) begin : g_bad_searchers
    $error("mps_srch needs at least one searcher");
  end

  // --------------------------------------------------------------------------
  // Slot phase
  // --------------------------------------------------------------------------

  // Cycles 0, 2 and 4 look up the swapped edges, cycles 1, 3 and 5 decide.
  // The flags are decoded from the next phase into flops of this unit, one
  // set per searcher, so no phase decode fans out to the searcher registers.
  // Each flag equals its decode of slot.phase in every cycle once both have
  // restarted with the shared reset. The copies are kept, or synthesis would
  // join them.
  logic [      PHASE_W-1:0] phase_next;
  (* keep *)
  logic                     slot_end;
  (* keep *)
  logic [NUM_SEARCHERS-1:0] first;
  (* keep *)
  logic [NUM_SEARCHERS-1:0] lookup;
  (* keep *)
  logic [NUM_SEARCHERS-1:0] decide;

  // The start select of the lookup has a copy per lane, because one flag per
  // searcher drove all 64 lane selects through two buffer stages and set the
  // latest path of the large scheduler
  (* keep *)
  logic [NUM_SEARCHERS-1:0][NUM_PORTS-1:0] start_select;

  assign phase_next = slot.phase + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_end     <= (PHASE_RESET == PHASE_LAST);
      first        <= {NUM_SEARCHERS{PHASE_RESET == PHASE_FIRST}};
      start_select <= {(NUM_SEARCHERS * NUM_PORTS){PHASE_RESET == PHASE_FIRST}};
      lookup       <= {NUM_SEARCHERS{(PHASE_RESET <= PHASE_LAST_STEP) && !PHASE_RESET[0]}};
      decide       <= {NUM_SEARCHERS{(PHASE_RESET <= PHASE_LAST_STEP) && PHASE_RESET[0]}};
    end else begin
      slot_end     <= (phase_next == PHASE_LAST);
      first        <= {NUM_SEARCHERS{phase_next == PHASE_FIRST}};
      start_select <= {(NUM_SEARCHERS * NUM_PORTS){phase_next == PHASE_FIRST}};
      lookup       <= {NUM_SEARCHERS{(phase_next <= PHASE_LAST_STEP) && !phase_next[0]}};
      decide       <= {NUM_SEARCHERS{(phase_next <= PHASE_LAST_STEP) && phase_next[0]}};
    end
  end

  // --------------------------------------------------------------------------
  // Seed load request
  // --------------------------------------------------------------------------

  logic seed_pending_q;
  logic reload;

  assign reload = seed_pending_q || cfg.seed_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seed_pending_q <= 1'b0;
    end else if (slot_end) begin
      seed_pending_q <= 1'b0;
    end else if (cfg.seed_load) begin
      seed_pending_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Start weights, shared by every searcher
  // --------------------------------------------------------------------------

  row_t start_weight;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      start_weight[port] = snap.weight[port][start.perm[port]];
    end
  end

  // --------------------------------------------------------------------------
  // Searchers
  // --------------------------------------------------------------------------

  for (genvar searcher = 0; searcher < NUM_SEARCHERS; searcher++) begin : g_searcher
    localparam logic [SEED_W-1:0] SPREAD = SEED_SPREAD * unsigned'(searcher + 1);

    // Only the low 31 bits of the seed register reach the state
    function automatic lfsr_t seed_of(input lfsr_t seed);
      seed_of = seed ^ SPREAD[LFSR_W-1:0];
      if (seed_of == '0) begin
        seed_of[0] = 1'b1;
      end
    endfunction

    // Pairing LFSR
    lfsr_t    state_q;
    draws_t   draws_q;
    pairing_t pairing;

    // The pairings of the reset slot come from the reset state, as if it
    // were held in the slot before. Snapshot 0 is zero, so no pair swaps.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state_q <= seed_of(SEARCH_SEED_RESET[LFSR_W-1:0]);
        draws_q <= draws_of(seed_of(SEARCH_SEED_RESET[LFSR_W-1:0]));
      end else if (slot_end) begin
        state_q <= reload ? seed_of(
          cfg.search_seed[LFSR_W-1:0]
        ) : advance(
          state_q, NUM_DRAWS * PORT_W
        );
        draws_q <= draws_of(state_q);
      end else if (decide[searcher]) begin
        draws_q <= {draws_q[NUM_DRAWS-1], draws_q[NUM_DRAWS-1:1]};
      end
    end

    assign pairing = draws_q[0];

    // Lookup of the swapped edges
    perm_t perm_q;
    row_t  weight_q;
    perm_t source_perm;
    perm_t partner_output;
    row_t  swap_weight;

    always_comb begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        source_perm[port] = start_select[searcher][port] ? start.perm[port] : perm_q[port];
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        partner_output[port] = source_perm[PORT_W'(port) ^ pairing];
        swap_weight[port]    = snap.weight[port][partner_output[port]];
      end
    end

    // Swap decision, made alike by both members of a pair
    perm_t                 partner_output_q;
    row_t                  swap_weight_q;
    logic  [NUM_PORTS-1:0] exchange;

    always_comb begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        exchange[port] = ({1'b0, swap_weight_q[port]} + {1'b0, swap_weight_q[PORT_W'(port) ^ pairing]})
                       > ({1'b0, weight_q[port]} + {1'b0, weight_q[PORT_W'(port) ^ pairing]});
      end
    end

    always_ff @(posedge clk) begin
      if (lookup[searcher]) begin
        partner_output_q <= partner_output;
        swap_weight_q    <= swap_weight;
      end

      if (first[searcher]) begin
        perm_q   <= start.perm;
        weight_q <= start_weight;
      end else if (decide[searcher]) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (exchange[port]) begin
            perm_q[port]   <= partner_output_q[port];
            weight_q[port] <= swap_weight_q[port];
          end
        end
      end
    end

    assign result_perm[searcher]   = perm_q;
    assign result_weight[searcher] = weight_q;
  end

endmodule
