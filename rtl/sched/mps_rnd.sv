// ============================================================================
// mps_rnd.sv : random candidate from an LFSR-driven Benes network
// ============================================================================

module mps_rnd #(
  parameter int NUM_PORTS = 16
) (
  input logic            clk,
  input logic            rst_n,
        mps_slot_if.unit slot,
        mps_cfg_if.unit  cfg,
        mps_match_if.src perm
);
  import mps_pkg::*;

  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int HALF_PORTS = NUM_PORTS / 2;
  localparam int NUM_STAGES = 2 * PORT_W - 1;
  localparam int STAGES_PER_CYCLE = 4;
  localparam int MAX_LFSR_W = 79;
  localparam int NUM_PRIMES = 21;

  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(SLOT_CYCLES - 1);
  localparam logic [SEED_W-1:0] RND_SEED_RESET = 32'h2545_F491;
  localparam logic [SEED_W-1:0] SEED_SPREAD = 32'h9E37_79B9;

  typedef logic [NUM_PORTS-1:0][PORT_W-1:0] perm_t;
  typedef logic [MAX_LFSR_W-1:0] lfsr_mask_t;

  // --------------------------------------------------------------------------
  // LFSR tables
  // --------------------------------------------------------------------------

  function automatic int prime_at(input int index);
    case (index)
      0:       prime_at = 3;
      1:       prime_at = 5;
      2:       prime_at = 7;
      3:       prime_at = 11;
      4:       prime_at = 13;
      5:       prime_at = 17;
      6:       prime_at = 19;
      7:       prime_at = 23;
      8:       prime_at = 29;
      9:       prime_at = 31;
      10:      prime_at = 37;
      11:      prime_at = 41;
      12:      prime_at = 43;
      13:      prime_at = 47;
      14:      prime_at = 53;
      15:      prime_at = 59;
      16:      prime_at = 61;
      17:      prime_at = 67;
      18:      prime_at = 71;
      19:      prime_at = 73;
      20:      prime_at = 79;
      default: prime_at = 0;
    endcase
  endfunction

  // The lengths are the first 2n - 1 primes above N / 2.
  function automatic int lfsr_length(input int ports, input int stage);
    int first;
    first = NUM_PRIMES;
    for (int index = NUM_PRIMES - 1; index >= 0; index--) begin
      if (prime_at(index) > ports / 2) begin
        first = index;
      end
    end
    lfsr_length = prime_at(first + stage);
  endfunction

  function automatic lfsr_mask_t tap_bit(input int tap);
    tap_bit = lfsr_mask_t'(1) << (tap - 1);
  endfunction

  function automatic lfsr_mask_t tap_mask(input int length);
    case (length)
      3: tap_mask = tap_bit(3) | tap_bit(2);
      5: tap_mask = tap_bit(5) | tap_bit(3);
      7: tap_mask = tap_bit(7) | tap_bit(6);
      11: tap_mask = tap_bit(11) | tap_bit(9);
      13: tap_mask = tap_bit(13) | tap_bit(4) | tap_bit(3) | tap_bit(1);
      17: tap_mask = tap_bit(17) | tap_bit(14);
      19: tap_mask = tap_bit(19) | tap_bit(6) | tap_bit(2) | tap_bit(1);
      23: tap_mask = tap_bit(23) | tap_bit(18);
      29: tap_mask = tap_bit(29) | tap_bit(27);
      31: tap_mask = tap_bit(31) | tap_bit(28);
      37: tap_mask = tap_bit(37) | tap_bit(5) | tap_bit(4) | tap_bit(3) | tap_bit(2) | tap_bit(1);
      41: tap_mask = tap_bit(41) | tap_bit(38);
      43: tap_mask = tap_bit(43) | tap_bit(42) | tap_bit(38) | tap_bit(37);
      47: tap_mask = tap_bit(47) | tap_bit(42);
      53: tap_mask = tap_bit(53) | tap_bit(52) | tap_bit(38) | tap_bit(37);
      59: tap_mask = tap_bit(59) | tap_bit(58) | tap_bit(38) | tap_bit(37);
      61: tap_mask = tap_bit(61) | tap_bit(60) | tap_bit(46) | tap_bit(45);
      67: tap_mask = tap_bit(67) | tap_bit(66) | tap_bit(58) | tap_bit(57);
      71: tap_mask = tap_bit(71) | tap_bit(65);
      73: tap_mask = tap_bit(73) | tap_bit(48);
      79: tap_mask = tap_bit(79) | tap_bit(70);
      default: tap_mask = '0;
    endcase
  endfunction

  // Bound on log2(N!) rounded up, for the state width check
  function automatic int min_state_bits(input int ports);
    case (ports)
      4:       min_state_bits = 5;
      8:       min_state_bits = 16;
      16:      min_state_bits = 45;
      32:      min_state_bits = 118;
      64:      min_state_bits = 296;
      default: min_state_bits = 0;
    endcase
  endfunction

  function automatic int total_state_bits(input int ports);
    total_state_bits = 0;
    for (int stage = 0; stage < 2 * $clog2(ports) - 1; stage++) begin
      total_state_bits += lfsr_length(ports, stage);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Build checks
  // --------------------------------------------------------------------------

  if (NUM_PORTS != 4 && NUM_PORTS != 8 && NUM_PORTS != 16 && NUM_PORTS != 32
      && NUM_PORTS != 64) begin : g_bad_ports
    $error("mps_rnd supports 4, 8, 16, 32 and 64 ports, not %0d", NUM_PORTS);
  end

  if (total_state_bits(NUM_PORTS) < min_state_bits(NUM_PORTS)) begin : g_bad_state
    $error("mps_rnd state of %0d bits is below log2(N!)", total_state_bits(NUM_PORTS));
  end

  // --------------------------------------------------------------------------
  // Slot end and seed load request
  // --------------------------------------------------------------------------

  (* keep *)
  logic slot_end;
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

  // The slot end and the candidate valid are decoded from the next phase
  // into flops of this unit, so no path from the slot timer fans out to the
  // stage LFSRs. Each equals its decode of slot.phase in every cycle once
  // both have restarted with the shared reset. They are kept, or synthesis
  // would join them with the other units' copies.
  localparam logic [PHASE_W-1:0] PHASE_RESET = '0;

  logic [PHASE_W-1:0] phase_next;
  (* keep *)
  logic               perm_valid_q;

  assign phase_next = slot.phase + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_end     <= (PHASE_RESET == PHASE_LAST);
      perm_valid_q <= (PHASE_RESET == PHASE_CELL_START);
    end else begin
      slot_end     <= (phase_next == PHASE_LAST);
      perm_valid_q <= (phase_next == PHASE_CELL_START);
    end
  end

  // --------------------------------------------------------------------------
  // Stage LFSRs
  // --------------------------------------------------------------------------

  logic [HALF_PORTS-1:0] control[NUM_STAGES];

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_lfsr
    localparam int LENGTH = lfsr_length(NUM_PORTS, stage);
    localparam logic [LENGTH-1:0] TAPS = LENGTH'(tap_mask(LENGTH));
    localparam logic [SEED_W-1:0] SPREAD = SEED_SPREAD * unsigned'(stage + 1);

    logic [LENGTH-1:0] state_q;
    logic [LENGTH-1:0] state_next;
    logic [LENGTH-1:0] seed_state;
    logic [LENGTH-1:0] reset_state;

    function automatic logic [LENGTH-1:0] seed_of(input logic [SEED_W-1:0] seed);
      logic [SEED_W-1:0] spread;
      spread = seed ^ SPREAD;
      for (int index = 0; index < LENGTH; index++) begin
        seed_of[index] = spread[index%SEED_W];
      end
      if (seed_of == '0) begin
        seed_of[0] = 1'b1;
      end
    endfunction

    // N/2 steps unrolled; every new bit is an XOR of current state bits
    always_comb begin
      state_next = state_q;
      for (int step = 0; step < HALF_PORTS; step++) begin
        state_next = {state_next[LENGTH-2:0], ^(state_next & TAPS)};
      end
    end

    assign seed_state  = seed_of(cfg.rnd_seed);
    assign reset_state = seed_of(RND_SEED_RESET);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state_q <= reset_state;
      end else if (slot_end) begin
        state_q <= reload ? seed_state : state_next;
      end
    end

    assign control[stage] = state_q[HALF_PORTS-1:0];
  end

  // --------------------------------------------------------------------------
  // Benes network
  // --------------------------------------------------------------------------

  // The stages run in reverse order on the identity, so the network yields
  // the output of every input directly instead of the input at every output.
  // Stage t and stage 2n - 2 - t work on the same bit.

  function automatic int stage_bit(input int stage);
    stage_bit = (stage < PORT_W) ? stage : 2 * PORT_W - 2 - stage;
  endfunction

  function automatic perm_t exchange(input perm_t values, input int bit_index,
                                     input logic [HALF_PORTS-1:0] swap);
    int low;
    int high;
    exchange = values;
    for (int pair = 0; pair < HALF_PORTS; pair++) begin
      low  = ((pair >>> bit_index) <<< (bit_index + 1)) | (pair & ((1 << bit_index) - 1));
      high = low + (1 << bit_index);
      if (swap[pair]) begin
        exchange[low]  = values[high];
        exchange[high] = values[low];
      end
    end
  endfunction

  function automatic perm_t identity();
    for (int port = 0; port < NUM_PORTS; port++) begin
      identity[port] = PORT_W'(unsigned'(port));
    end
  endfunction

  // The control words hold for the whole slot, so the stage groups settle
  // within NUM_STAGES / STAGES_PER_CYCLE cycles and need no valid tracking.
  for (genvar step = 0; step < NUM_STAGES; step++) begin : g_benes
    perm_t step_in;
    perm_t step_out;

    if (step == 0) begin : g_first
      assign step_in = identity();
    end else if (step % STAGES_PER_CYCLE == 0) begin : g_pipe
      perm_t pipe_q;

      always_ff @(posedge clk) begin
        pipe_q <= g_benes[step-1].step_out;
      end

      assign step_in = pipe_q;
    end else begin : g_wire
      assign step_in = g_benes[step-1].step_out;
    end

    assign step_out = exchange(step_in, stage_bit(step), control[NUM_STAGES-1-step]);
  end

  // --------------------------------------------------------------------------
  // Candidate register
  // --------------------------------------------------------------------------

  perm_t perm_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      perm_q <= identity();
    end else if (slot_end) begin
      perm_q <= g_benes[NUM_STAGES-1].step_out;
    end
  end

  assign perm.perm  = perm_q;
  assign perm.valid = perm_valid_q;

endmodule
