// ============================================================================
// tb_rnd.sv : random candidate against a reference model
// ============================================================================

module tb_rnd;
  import mps_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam int  NUM_BUILDS          = 3;
  localparam int  BUILD_PORTS [NUM_BUILDS] = '{4, 16, 64};
  localparam bit [31:0] RESET_SEED    = 32'h2545_F491;

  // From the reset seed all 24 permutations of 4 ports are first complete
  // 97 slots after reset. The bound leaves a margin of five.
  localparam int  COVER_BOUND         = 500;
  localparam int  CYCLES_PER_SLOT     = 8;

  int unsigned seed        = 1;
  int          num_slots   = 600;
  int          reset_slot  = 0;
  int          errors      = 0;
  longint      cycle_count = 0;

  // --------------------------------------------------------------------------
  // Reference model of the stage LFSRs and the Benes network
  // --------------------------------------------------------------------------

  class rnd_ref;
    int          ports;
    int          levels;
    int          stages;
    int          length [11];
    bit [127:0]  state [11];
    bit          pending;
    int          current [64];

    function new(int ports);
      int table_4  [3]  = '{3, 5, 7};
      int table_8  [5]  = '{5, 7, 11, 13, 17};
      int table_16 [7]  = '{11, 13, 17, 19, 23, 29, 31};
      int table_32 [9]  = '{17, 19, 23, 29, 31, 37, 41, 43, 47};
      int table_64 [11] = '{37, 41, 43, 47, 53, 59, 61, 67, 71, 73, 79};
      this.ports  = ports;
      this.levels = $clog2(ports);
      this.stages = 2 * levels - 1;
      for (int t = 0; t < stages; t++) begin
        case (ports)
          4:       length[t] = table_4[t];
          8:       length[t] = table_8[t];
          16:      length[t] = table_16[t];
          32:      length[t] = table_32[t];
          default: length[t] = table_64[t];
        endcase
      end
    endfunction

    function bit feedback(bit [127:0] s, int len);
      case (len)
        3:  return s[3-1]  ^ s[2-1];
        5:  return s[5-1]  ^ s[3-1];
        7:  return s[7-1]  ^ s[6-1];
        11: return s[11-1] ^ s[9-1];
        13: return s[13-1] ^ s[4-1]  ^ s[3-1]  ^ s[1-1];
        17: return s[17-1] ^ s[14-1];
        19: return s[19-1] ^ s[6-1]  ^ s[2-1]  ^ s[1-1];
        23: return s[23-1] ^ s[18-1];
        29: return s[29-1] ^ s[27-1];
        31: return s[31-1] ^ s[28-1];
        37: return s[37-1] ^ s[5-1]  ^ s[4-1]  ^ s[3-1]  ^ s[2-1] ^ s[1-1];
        41: return s[41-1] ^ s[38-1];
        43: return s[43-1] ^ s[42-1] ^ s[38-1] ^ s[37-1];
        47: return s[47-1] ^ s[42-1];
        53: return s[53-1] ^ s[52-1] ^ s[38-1] ^ s[37-1];
        59: return s[59-1] ^ s[58-1] ^ s[38-1] ^ s[37-1];
        61: return s[61-1] ^ s[60-1] ^ s[46-1] ^ s[45-1];
        67: return s[67-1] ^ s[66-1] ^ s[58-1] ^ s[57-1];
        71: return s[71-1] ^ s[65-1];
        73: return s[73-1] ^ s[48-1];
        79: return s[79-1] ^ s[70-1];
        default: $fatal(1, "no taps for length %0d", len);
      endcase
      return 1'b0;
    endfunction

    function bit [127:0] seed_state(bit [31:0] seed, int t);
      bit [63:0]  product;
      bit [31:0]  u;
      bit [95:0]  repeated;
      bit [127:0] s;
      product  = 64'h9E37_79B9 * 64'(t + 1);
      u        = seed ^ product[31:0];
      repeated = {u, u, u};
      s        = '0;
      for (int b = 0; b < length[t]; b++) s[b] = repeated[b];
      if (s == '0) s[0] = 1'b1;
      return s;
    endfunction

    function void load(bit [31:0] seed);
      for (int t = 0; t < stages; t++) state[t] = seed_state(seed, t);
    endfunction

    function void step_once();
      for (int t = 0; t < stages; t++) begin
        bit f;
        f        = feedback(state[t], length[t]);
        state[t] = (state[t] << 1) | 128'(f);
        state[t] = state[t] & ((128'd1 << length[t]) - 1);
      end
    endfunction

    function void reset();
      load(RESET_SEED);
      pending = 1'b0;
      for (int p = 0; p < ports; p++) current[p] = p;
    endfunction

    // Forward network on x[p] = p, then input x[o] goes to output o
    function void draw(output int result [64]);
      int x [64];
      int b;
      int p0;
      int p1;
      int tmp;
      for (int p = 0; p < ports; p++) x[p] = p;
      for (int t = 0; t < stages; t++) begin
        b = (t < levels) ? t : 2 * levels - 2 - t;
        for (int q = 0; q < ports / 2; q++) begin
          p0 = ((q >> b) << (b + 1)) | (q & ((1 << b) - 1));
          p1 = p0 + (1 << b);
          if (state[t][q]) begin
            tmp   = x[p0];
            x[p0] = x[p1];
            x[p1] = tmp;
          end
        end
      end
      result = '{default: 0};
      for (int o = 0; o < ports; o++) result[x[o]] = o;
    endfunction

    // End of a slot with the seed register as it is in the last cycle
    function void end_slot(bit [31:0] seed);
      int next [64];
      draw(next);
      current = next;
      if (pending) begin
        load(seed);
      end else begin
        for (int s = 0; s < ports / 2; s++) step_once();
      end
      pending = 1'b0;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Clock, reset and slot timer
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n;
  logic [31:0] rnd_seed;
  logic seed_load;

  always #5 clk = ~clk;

  mps_slot_if slot ();

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot.phase <= '0;
      slot.slot  <= '0;
    end else begin
      slot.phase <= slot.phase + 1'b1;
      if (slot.phase == 3'd7) slot.slot <= slot.slot + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Builds under test
  // --------------------------------------------------------------------------

  int slots_since_reset;
  bit cover_checked;
  bit cover_reported;

  for (genvar build = 0; build < NUM_BUILDS; build++) begin : g_build
    localparam int N      = BUILD_PORTS[build];
    localparam int PORT_W = $clog2(N);

    mps_cfg_if   #(.NUM_PORTS(N)) cfg ();
    mps_match_if #(.NUM_PORTS(N)) perm ();

    assign cfg.input_enable     = '1;
    assign cfg.output_enable    = '1;
    assign cfg.class_weight     = '0;
    assign cfg.weight_mode      = WEIGHT_QUEUE_LENGTH;
    assign cfg.age_threshold    = '0;
    assign cfg.age_boost        = '0;
    assign cfg.mc_age_threshold = '0;
    assign cfg.pack_timeout     = '0;
    assign cfg.search_seed      = '0;
    // The 4-port build keeps its reset seed for the coverage count.
    assign cfg.rnd_seed  = (N == 4) ? RESET_SEED : rnd_seed;
    assign cfg.seed_load = (N == 4) ? 1'b0 : seed_load;

    mps_rnd #(.NUM_PORTS(N)) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .slot  (slot),
      .cfg   (cfg),
      .perm  (perm)
    );

    logic                      valid;
    logic [N-1:0][PORT_W-1:0]  value;
    logic                      load;
    logic [31:0]               load_seed;

    assign valid     = perm.valid;
    assign value     = perm.perm;
    assign load      = cfg.seed_load;
    assign load_seed = cfg.rnd_seed;

    rnd_ref model = new(N);
    bit     ready = 1'b0;
    int     compared_slots = 0;
    int     applied_loads  = 0;
    bit     seen [bit [N*PORT_W-1:0]];

    function automatic bit is_permutation(logic [N-1:0][PORT_W-1:0] value);
      bit [N-1:0] hit = '0;
      for (int i = 0; i < N; i++) begin
        if ($isunknown(value[i])) return 1'b0;
        hit[value[i]] = 1'b1;
      end
      return &hit;
    endfunction

    // Compare the held candidate in every cycle of the slot
    task automatic check_cycle();
      if (!ready) return;
      if (valid !== (slot.phase == 3'd0)) begin
        $error("N=%0d slot %0d phase %0d: valid %b", N, slot.slot, slot.phase, valid);
        errors++;
      end
      if (!is_permutation(value)) begin
        $error("N=%0d slot %0d: candidate is not a permutation", N, slot.slot);
        errors++;
      end
      for (int i = 0; i < N; i++) begin
        if (value[i] !== PORT_W'(model.current[i])) begin
          $error("N=%0d slot %0d phase %0d input %0d: output %0d, expected %0d",
                 N, slot.slot, slot.phase, i, value[i], model.current[i]);
          errors++;
          break;
        end
      end
      if (slot.phase == 3'd0) begin
        compared_slots++;
        if (N == 4) seen[value] = 1'b1;
      end
    endtask

    task automatic end_cycle();
      if (!rst_n) begin
        model.reset();
        ready = 1'b1;
        seen.delete();
      end else if (ready) begin
        if (load) model.pending = 1'b1;
        if (slot.phase == 3'd7) begin
          if (model.pending) applied_loads++;
          model.end_slot(load_seed);
        end
      end
    endtask

    always @(negedge clk) begin
      check_cycle();
      #3;
      end_cycle();
    end
  end

  // --------------------------------------------------------------------------
  // Coverage of every 4-port permutation
  // --------------------------------------------------------------------------

  always @(negedge clk) begin
    if (!rst_n) begin
      slots_since_reset = 0;
      cover_reported    = 1'b0;
    end else if (slot.phase == 3'd0) begin
      #2;
      slots_since_reset++;
      if (g_build[0].seen.num() == 24 && !cover_reported) begin
        cover_reported = 1'b1;
        $display("all 24 permutations of 4 ports seen in the first %0d slots after reset",
                 slots_since_reset);
      end
      if (slots_since_reset == COVER_BOUND) begin
        cover_checked = 1'b1;
        if (g_build[0].seen.num() != 24) begin
          $error("only %0d of 24 permutations of 4 ports in %0d slots",
                 g_build[0].seen.num(), COVER_BOUND);
          errors++;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  task automatic wait_cycle();
    @(negedge clk);
    #1;
  endtask

  initial begin
    int slot_index;
    int load_phase;
    int second_phase;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("slots=%d", num_slots));
    reset_slot = (num_slots > COVER_BOUND + 50) ? COVER_BOUND + 20 : 0;
    void'($urandom(seed));

    rst_n     = 1'b0;
    rnd_seed  = RESET_SEED;
    seed_load = 1'b0;
    repeat (4) wait_cycle();
    rst_n = 1'b1;

    for (slot_index = 0; slot_index < num_slots; slot_index++) begin
      // Seed loads: forced at slot end, at slot start, twice in one slot,
      // with the seed changed after the request, and at random
      load_phase   = -1;
      second_phase = -1;
      if (slot_index == 37)  load_phase = 7;
      if (slot_index == 90)  load_phase = 0;
      if (slot_index == 131) begin
        load_phase   = 2;
        second_phase = 5;
      end
      if (slot_index > 150 && $urandom_range(0, 24) == 0) load_phase = $urandom_range(0, 7);

      for (int phase = 0; phase < CYCLES_PER_SLOT; phase++) begin
        if (slot.phase != 3'(phase)) $fatal(1, "stimulus lost slot alignment");
        seed_load = (phase == load_phase) || (phase == second_phase);
        if (phase == load_phase) rnd_seed = $urandom();
        if (slot_index == 131 && phase == 6) rnd_seed = $urandom();
        if (slot_index == 60 && phase == 3) rnd_seed = $urandom();
        wait_cycle();
      end
      seed_load = 1'b0;

      if (reset_slot != 0 && slot_index == reset_slot) begin
        rst_n = 1'b0;
        repeat (3) wait_cycle();
        rst_n = 1'b1;
      end
    end

    if (num_slots > COVER_BOUND && !cover_checked) begin
      $error("permutation coverage was never evaluated");
      errors++;
    end
    if (num_slots <= COVER_BOUND) begin
      $error("run of %0d slots is shorter than the coverage bound of %0d", num_slots,
             COVER_BOUND);
      errors++;
    end

    for (int build = 0; build < NUM_BUILDS; build++) begin
      int compared;
      int loads;
      case (build)
        0:       begin compared = g_build[0].compared_slots; loads = g_build[0].applied_loads; end
        1:       begin compared = g_build[1].compared_slots; loads = g_build[1].applied_loads; end
        default: begin compared = g_build[2].compared_slots; loads = g_build[2].applied_loads; end
      endcase
      $display("%0d ports: %0d slots compared, %0d seed loads", BUILD_PORTS[build], compared,
               loads);
      if (compared < num_slots) begin
        $error("%0d ports: only %0d of %0d slots compared", BUILD_PORTS[build], compared,
               num_slots);
        errors++;
      end
      if (build > 0 && loads < 4) begin
        $error("%0d ports: only %0d seed loads applied", BUILD_PORTS[build], loads);
        errors++;
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > (longint'(num_slots) + 100) * CYCLES_PER_SLOT) begin
      $fatal(1, "TEST FAILED watchdog after %0d cycles", cycle_count);
    end
  end

endmodule
