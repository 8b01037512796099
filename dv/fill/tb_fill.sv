// ============================================================================
// tb_fill.sv : fill round and multicast test against a reference fill
// ============================================================================

module tb_fill;
  import mps_pkg::*;

  parameter int NUM_PORTS = 16;

  localparam int PORT_W      = $clog2(NUM_PORTS);
  localparam int QUEUE_CELLS = 3;
  localparam int CONFIG_SLOTS = 150;
  localparam int WATCHDOG    = 4_000_000;

  // Held age after an input disable
  localparam int AGED_INPUT    = 0;
  localparam int AGED_OUTPUT   = 1;
  localparam int AGED_CLASS    = 2;
  localparam int AGED_QUEUE    = AGED_INPUT * NUM_CLASSES + AGED_CLASS;
  localparam int RIVAL_INPUT   = 2;
  localparam int AGE_THRESHOLD = 24;
  localparam int DISABLE_SLOTS = 8;

  // --------------------------------------------------------------------------
  // Clock, reset and design
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  mps_slot_if                            slot ();
  mps_cfg_if    #(.NUM_PORTS(NUM_PORTS)) cfg ();
  mps_snap_if   #(.NUM_PORTS(NUM_PORTS)) snap ();
  mps_match_if  #(.NUM_PORTS(NUM_PORTS)) chosen ();
  mps_issue_if  #(.NUM_PORTS(NUM_PORTS)) issue ();
  mps_grant_if  #(.NUM_PORTS(NUM_PORTS)) grant  [NUM_PORTS] ();
  mps_mchead_if #(.NUM_PORTS(NUM_PORTS)) mchead [NUM_PORTS] ();
  mps_xsel_if   #(.NUM_PORTS(NUM_PORTS)) xsel ();
  mps_credit_if                          credit [NUM_PORTS] ();
  mps_stat_if                            stat   [NUM_PORTS] ();
  mps_port_if #(.NUM_PORTS(NUM_PORTS)) port_state [NUM_PORTS] ();
  mps_block_if  #(.NUM_PORTS(NUM_PORTS)) block ();
  logic [NUM_PORTS-1:0]                credit_full;

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_credit_full
    assign credit_full[j] = port_state[j].credit_full;
  end

  mps_slot_timer u_timer (
    .clk  (clk),
    .rst_n(rst_n),
    .slot (slot)
  );

  mps_fill #(
    .NUM_PORTS(NUM_PORTS)
  ) u_fill (
    .clk   (clk),
    .rst_n (rst_n),
    .slot  (slot),
    .cfg   (cfg),
    .snap  (snap),
    .ledger_elig(elig_d),
    .ledger_gif(gif_d),
    .block (block),
    .chosen(chosen),
    .issue (issue),
    .grant (grant),
    .mchead(mchead),
    .xsel  (xsel),
    .credit(credit),
    .stat  (stat),
    .port  (port_state)
  );

  // --------------------------------------------------------------------------
  // Port signals as arrays
  // --------------------------------------------------------------------------
  typedef logic [NUM_PORTS-1:0] port_set_t;

  grant_kind_e                      grant_kind  [NUM_PORTS];
  logic        [PORT_W-1:0]         grant_output[NUM_PORTS];
  logic                             grant_free  [NUM_PORTS];
  logic        [CLASS_W-1:0]        grant_class [NUM_PORTS];
  logic                             no_credit   [NUM_PORTS];
  port_set_t                        credit_ret;

  logic        [NUM_CLASSES-1:0]                head_valid_d [NUM_PORTS];
  logic        [NUM_CLASSES-1:0][NUM_PORTS-1:0] head_fanout_d[NUM_PORTS];
  logic        [NUM_CLASSES-1:0][     TS_W-1:0] head_ts_d    [NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign grant_kind[p]         = grant[p].kind;
    assign grant_output[p]       = grant[p].output_port;
    assign grant_free[p]         = grant[p].free;
    assign grant_class[p]        = grant[p].mc_class;
    assign no_credit[p]          = stat[p].no_credit;
    assign credit[p].ret         = credit_ret[p];
    assign mchead[p].valid       = head_valid_d[p];
    assign mchead[p].fanout      = head_fanout_d[p];
    assign mchead[p].ts          = head_ts_d[p];
  end

  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] avail_d;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] avail_next;

  // Eligible counts and grants in flight of the ledger, and the blocked
  // matrix, which changes at the start of phase 6
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][ELIG_W-1:0] elig_d;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][ELIG_W-1:0] elig_next;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][1:0]        gif_d;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][1:0]        gif_next;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]           blocked_d;

  assign snap.weight        = '0;
  assign snap.avail_nonzero = avail_d;
  assign block.blocked      = blocked_d;

  // --------------------------------------------------------------------------
  // Buffer manager and egress state of the testbench
  // --------------------------------------------------------------------------
  // One multicast queue per input and class, at index i * NUM_CLASSES + c
  localparam int NUM_QUEUES = NUM_PORTS * NUM_CLASSES;

  port_set_t queue_fanout[NUM_QUEUES][$];
  int        queue_ts    [NUM_QUEUES][$];
  int        owed        [NUM_PORTS];
  int        return_percent[NUM_PORTS];
  int        returns_seen[NUM_PORTS];

  // --------------------------------------------------------------------------
  // Reference fill state (specification section 8.4)
  // --------------------------------------------------------------------------
  port_set_t ref_residual[NUM_PORTS][NUM_CLASSES];
  bit        ref_loaded  [NUM_PORTS][NUM_CLASSES];
  bit        ref_held_max[NUM_PORTS][NUM_CLASSES];
  int        ref_class_ptr [NUM_PORTS];
  int        ref_grant_ptr [NUM_PORTS];
  int        ref_accept_ptr[NUM_PORTS];
  int        ref_mcast_ptr [NUM_PORTS];
  int        ref_credit  [NUM_PORTS];

  // Ledger k as the fill sees it
  port_set_t ledger_input_enable;
  port_set_t ledger_output_enable;
  port_set_t ledger_avail[NUM_PORTS];
  int        ledger_threshold;

  // Expected grants of the pending computation
  bit          expect_valid;
  grant_kind_e expect_kind  [NUM_PORTS];
  int          expect_output[NUM_PORTS];
  bit          expect_free  [NUM_PORTS];
  int          expect_class [NUM_PORTS];
  int          expect_source[NUM_PORTS];
  int          select_history[2][NUM_PORTS];

  int chosen_ref[NUM_PORTS];

  // Counts
  int errors;
  int seed;
  int run_slots;
  int reset_slot;
  bit seeded;
  bit wrap_period;
  longint cycles;
  int count_kept, count_round, count_multicast, count_copies, count_free, count_partial;
  int count_release, count_reserved, count_held_max, count_aged_max, count_dropped, count_no_credit;
  int count_inactive_clears, count_credit_full;
  int count_disabled_input;
  int count_ineligible_drop, count_ineligible_request, count_blocked_partial, count_blocked_wait;
  int count_blocked_unreserved;
  int count_passed_over, count_nominate_turn, count_class_release;
  int count_oldest_first, count_equal_ages, count_aged_stay;
  bit turn_watch_valid[NUM_PORTS];
  int turn_watch_class[NUM_PORTS];
  int block_percent;

  // Held age after an input disable
  bit age_disable_run;
  bit age_watch;
  int age_stamp;
  int age_grant_slot;
  int age_early_grants;

  // --------------------------------------------------------------------------
  // Reference computation
  // --------------------------------------------------------------------------
  function automatic int first_from(port_set_t candidates, int start);
    for (int n = 0; n < NUM_PORTS; n++) begin
      int p = (start + n) % NUM_PORTS;
      if (candidates[p]) return p;
    end
    return -1;
  endfunction

  function automatic void compute_fill(int slot_t);
    bit        nominated    [NUM_PORTS];
    int        nominee      [NUM_PORTS];
    port_set_t residual     [NUM_PORTS];
    bit        release_input[NUM_PORTS];
    bit        aged         [NUM_PORTS];
    bit        reserving    [NUM_PORTS];
    bit        kept         [NUM_PORTS];
    bit        input_free   [NUM_PORTS];
    bit        unicast_input[NUM_PORTS];
    bit        leaves       [NUM_PORTS];
    port_set_t reserved;
    port_set_t has_credit;
    port_set_t output_free;
    port_set_t kept_output;
    port_set_t unicast_output;
    port_set_t copies       [NUM_PORTS];
    int        output_grant [NUM_PORTS];
    int        accepted     [NUM_PORTS];
    port_set_t eligible     [NUM_PORTS];
    port_set_t class_blocked[NUM_CLASSES];
    port_set_t head_blocked [NUM_PORTS];
    int        age          [NUM_PORTS][NUM_CLASSES];

    for (int j = 0; j < NUM_PORTS; j++) has_credit[j] = ref_credit[j] > 0;

    // An edge is eligible while e exceeds its grants in flight, and output j
    // is blocked for class c when B(j, c) is set
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        eligible[i][j] = int'(elig_d[i][j]) > int'(gif_d[i][j]);
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int j = 0; j < NUM_PORTS; j++) class_blocked[c][j] = blocked_d[j][c];
    end

    // 1. Residuals and ages
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        age[i][c] = (slot_t - int'(head_ts_d[i][c])) & 16'hFFFF;
        if (head_valid_d[i][c] && ref_held_max[i][c]) begin
          if (age[i][c] != 16'hFFFF) count_held_max++;
          age[i][c] = 16'hFFFF;
        end
        ref_held_max[i][c] = ledger_input_enable[i] && head_valid_d[i][c]
                          && age[i][c] == 16'hFFFF;
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (ledger_input_enable[i] && head_valid_d[i][c] && !ref_loaded[i][c]) begin
          ref_residual[i][c] = head_fanout_d[i][c];
          ref_loaded[i][c]   = 1'b1;
        end
        if ((ref_residual[i][c] & ~ledger_output_enable) != '0) count_dropped++;
        ref_residual[i][c] &= ledger_output_enable;
      end
    end

    // 2. Nomination
    for (int i = 0; i < NUM_PORTS; i++) begin
      bit ready[NUM_CLASSES];
      int first_ready;
      int oldest_age;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        ready[c] = ledger_input_enable[i] && head_valid_d[i][c]
                && (ref_residual[i][c] == '0
                    || (ref_residual[i][c] & has_credit & ~class_blocked[c]) != '0);
      end
      nominated[i] = 1'b0;
      nominee[i]   = 0;
      first_ready  = -1;
      oldest_age   = -1;
      for (int n = 0; n < NUM_CLASSES; n++) begin
        int c = (ref_class_ptr[i] + n) % NUM_CLASSES;
        if (ready[c] && first_ready < 0) first_ready = c;
        if (ready[c] && age[i][c] >= ledger_threshold) begin
          if (age[i][c] == oldest_age) count_equal_ages++;
          if (age[i][c] > oldest_age) begin
            oldest_age = age[i][c];
            nominee[i] = c;
          end
        end
      end
      if (first_ready >= 0) begin
        nominated[i] = 1'b1;
        if (oldest_age < 0) nominee[i] = first_ready;
        else if (nominee[i] != first_ready) count_oldest_first++;
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (nominated[i] && c != nominee[i] && ledger_input_enable[i] && head_valid_d[i][c]
            && !ready[c])
          count_passed_over++;
      end
      // A turn: another class nominated while an earlier nominated head waits
      if (nominated[i]) begin
        if (turn_watch_valid[i] && turn_watch_class[i] != nominee[i]
            && head_valid_d[i][turn_watch_class[i]])
          count_nominate_turn++;
        turn_watch_valid[i] = 1'b1;
        turn_watch_class[i] = nominee[i];
      end
      residual[i]     = nominated[i] ? ref_residual[i][nominee[i]] : '0;
      head_blocked[i] = class_blocked[nominee[i]];
      if (head_valid_d[i] != '0 && !ledger_input_enable[i]) count_disabled_input++;
    end

    // 3. Release
    for (int i = 0; i < NUM_PORTS; i++) begin
      release_input[i] = nominated[i] && residual[i] == '0;
    end

    // 4. Aged heads
    reserved = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      aged[i] = nominated[i] && residual[i] != '0 && age[i][nominee[i]] >= ledger_threshold;
      reserving[i] = aged[i] && (residual[i] & has_credit & ~head_blocked[i]) != '0;
      if (aged[i] && !reserving[i]) begin
        $error("slot %0d input %0d: aged nominated head of class %0d reserves nothing", slot_t,
               i, nominee[i]);
        errors++;
      end
      if (reserving[i]) reserved |= residual[i] & has_credit & ~head_blocked[i];
      if (aged[i] && (residual[i] & has_credit & head_blocked[i]) != '0)
        count_blocked_unreserved++;
      if (aged[i] && ledger_threshold == 16'hFFFF) count_aged_max++;
    end
    if (reserved != '0) count_reserved++;

    // 5. Edge drop
    kept_output = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      int j = chosen_ref[i];
      kept[i] = ledger_input_enable[i] && !release_input[i] && !reserving[i]
             && ledger_output_enable[j] && has_credit[j] && !reserved[j] && ledger_avail[i][j]
             && eligible[i][j];
      if (kept[i]) kept_output[j] = 1'b1;
      if (ledger_input_enable[i] && ledger_avail[i][j] && !eligible[i][j])
        count_ineligible_drop++;
    end

    // 6. Round
    for (int i = 0; i < NUM_PORTS; i++) begin
      input_free[i] = ledger_input_enable[i] && !kept[i] && !release_input[i] && !reserving[i];
      accepted[i]   = -1;
    end
    output_free = ledger_output_enable & has_credit & ~kept_output & ~reserved;
    for (int j = 0; j < NUM_PORTS; j++) begin
      port_set_t requests = '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        requests[i] = input_free[i] && output_free[j] && ledger_avail[i][j] && eligible[i][j];
        if (input_free[i] && output_free[j] && ledger_avail[i][j] && !eligible[i][j])
          count_ineligible_request++;
      end
      output_grant[j] = first_from(requests, ref_grant_ptr[j]);
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      port_set_t offers = '0;
      for (int j = 0; j < NUM_PORTS; j++) offers[j] = output_grant[j] == i;
      accepted[i] = first_from(offers, ref_accept_ptr[i]);
      if (accepted[i] >= 0) begin
        ref_grant_ptr[accepted[i]] = (i + 1) % NUM_PORTS;
        ref_accept_ptr[i]          = (accepted[i] + 1) % NUM_PORTS;
      end
    end

    unicast_output = kept_output;
    for (int i = 0; i < NUM_PORTS; i++) begin
      unicast_input[i] = kept[i] || accepted[i] >= 0;
      if (accepted[i] >= 0) unicast_output[accepted[i]] = 1'b1;
      copies[i] = '0;
    end

    // 7. Multicast
    for (int j = 0; j < NUM_PORTS; j++) begin
      port_set_t candidates = '0;
      port_set_t aged_candidates = '0;
      int winner;
      if (!ledger_output_enable[j] || !has_credit[j] || unicast_output[j]) continue;
      for (int i = 0; i < NUM_PORTS; i++) begin
        candidates[i] = nominated[i] && residual[i] != '0 && !release_input[i]
                     && !unicast_input[i] && residual[i][j] && !head_blocked[i][j];
        aged_candidates[i] = candidates[i] && aged[i];
      end
      winner = first_from(aged_candidates, ref_mcast_ptr[j]);
      if (winner < 0) winner = first_from(candidates, ref_mcast_ptr[j]);
      if (winner >= 0) begin
        copies[winner][j] = 1'b1;
        ref_mcast_ptr[j]  = (winner + 1) % NUM_PORTS;
      end
    end

    // 8. Residual update, pointer and the expected grants
    for (int j = 0; j < NUM_PORTS; j++) expect_source[j] = -1;
    for (int i = 0; i < NUM_PORTS; i++) begin
      expect_output[i] = -1;
      expect_free[i]   = 1'b0;
      expect_class[i]  = 0;
      leaves[i]        = 1'b0;
      if (release_input[i]) begin
        expect_kind[i]  = GRANT_RELEASE;
        expect_class[i] = nominee[i];
        leaves[i]       = 1'b1;
        count_release++;
        if (nominee[i] != 0) count_class_release++;
      end else if (kept[i]) begin
        expect_kind[i]   = GRANT_UNICAST;
        expect_output[i] = chosen_ref[i];
        count_kept++;
      end else if (accepted[i] >= 0) begin
        expect_kind[i]   = GRANT_UNICAST;
        expect_output[i] = accepted[i];
        count_round++;
      end else if (copies[i] != '0) begin
        expect_kind[i]  = GRANT_MULTICAST;
        expect_class[i] = nominee[i];
        ref_residual[i][nominee[i]] &= ~copies[i];
        expect_free[i]  = ref_residual[i][nominee[i]] == '0;
        if (expect_free[i]) begin
          leaves[i] = 1'b1;
          count_free++;
        end else begin
          count_partial++;
          if ((ref_residual[i][nominee[i]] & head_blocked[i]) != '0) count_blocked_partial++;
        end
        count_multicast++;
        count_copies += $countones(copies[i]);
      end else begin
        expect_kind[i] = GRANT_NONE;
      end
      if (!nominated[i] && ledger_input_enable[i] && head_valid_d[i] != '0)
        count_blocked_wait++;
      if (leaves[i]) begin
        ref_loaded[i][nominee[i]]   = 1'b0;
        ref_held_max[i][nominee[i]] = 1'b0;
        turn_watch_valid[i]         = 1'b0;
      end
      // The pointer passes a head that leaves or that is not aged and got no
      // grant, and stays on a partly served or aged one
      if (nominated[i]) begin
        bit passes;
        passes = leaves[i] || (!aged[i] && copies[i] == '0);
        if (aged[i] && !passes && copies[i] == '0) count_aged_stay++;
        ref_class_ptr[i] = (nominee[i] + int'(passes)) % NUM_CLASSES;
      end
      if (!ledger_input_enable[i]) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          ref_residual[i][c] = '0;
          ref_loaded[i][c]   = 1'b0;
          ref_held_max[i][c] = 1'b0;
        end
        turn_watch_valid[i] = 1'b0;
      end
      if (expect_output[i] >= 0) expect_source[expect_output[i]] = i;
      for (int j = 0; j < NUM_PORTS; j++) if (copies[i][j]) expect_source[j] = i;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic port_set_t random_set(int percent);
    port_set_t value;
    for (int p = 0; p < NUM_PORTS; p++) value[p] = chance(percent);
    return value;
  endfunction

  // Every fourth period runs at a threshold of 65,535 with every port enabled
  // and light unicast load, while output 0 gets no credit back. Heads for
  // output 0 stamped just below a wrap of the age then stay current until
  // their age reaches 65,535 and holds.
  function automatic void new_config(int period);
    int choice;
    wrap_period = (period % 4) == 3;
    choice = $urandom_range(5, 0);
    case (choice)
      0: cfg.mc_age_threshold <= 16'd0;
      1: cfg.mc_age_threshold <= 16'd3;
      2: cfg.mc_age_threshold <= 16'd12;
      3: cfg.mc_age_threshold <= 16'hFFFF;
      4: cfg.mc_age_threshold <= 16'h0400;
      default: cfg.mc_age_threshold <= 16'd40;
    endcase
    cfg.output_enable <= chance(50) ? '1 : ~random_set(15);
    block_percent = chance(30) ? 0 : (chance(30) ? 60 : 15);
    cfg.input_enable  <= chance(60) ? '1 : ~random_set(15);
    for (int j = 0; j < NUM_PORTS; j++) begin
      return_percent[j] = chance(20) ? $urandom_range(3, 0) : $urandom_range(90, 30);
    end
    if (wrap_period) begin
      block_percent = 0;
      cfg.mc_age_threshold <= 16'hFFFF;
      cfg.output_enable    <= '1;
      cfg.input_enable     <= '1;
      return_percent[0] = 0;
    end
  endfunction

  function automatic void random_perm();
    int perm[NUM_PORTS];
    for (int p = 0; p < NUM_PORTS; p++) perm[p] = p;
    for (int p = NUM_PORTS - 1; p > 0; p--) begin
      int k = $urandom_range(p, 0);
      int swap = perm[p];
      perm[p] = perm[k];
      perm[k] = swap;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      chosen_ref[p] = perm[p];
      chosen.perm[p] <= PORT_W'(perm[p]);
    end
  endfunction

  // Heads after the update: pop the class of a free or release grant, then
  // at most one arrival per input
  function automatic void update_heads(int slot_t);
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (expect_valid && (expect_kind[i] == GRANT_RELEASE || expect_free[i])) begin
        int q = i * NUM_CLASSES + expect_class[i];
        if (queue_ts[q].size() == 0) begin
          $error("slot %0d input %0d: head of class %0d leaves an empty queue", slot_t, i,
                 expect_class[i]);
          errors++;
        end else begin
          void'(queue_fanout[q].pop_front());
          void'(queue_ts[q].pop_front());
        end
      end
      if (chance(35) && !age_disable_run) begin
        port_set_t fanout;
        int        stamp;
        int        q;
        q = i * NUM_CLASSES + $urandom_range(NUM_CLASSES - 1, 0);
        if (wrap_period && chance(30)) fanout = port_set_t'(1);
        else if (chance(4)) fanout = '0;
        else if (chance(15)) fanout = port_set_t'(1) << $urandom_range(NUM_PORTS - 1, 0);
        else fanout = random_set(35);
        if (wrap_period && fanout == port_set_t'(1)) begin
          stamp = (slot_t + $urandom_range(40, 2)) & 16'hFFFF;
        end else if (chance(8)) begin
          stamp = (slot_t + $urandom_range(600, 2)) & 16'hFFFF;
        end else begin
          stamp = slot_t;
        end
        if (queue_ts[q].size() < QUEUE_CELLS) begin
          queue_fanout[q].push_back(fanout);
          queue_ts[q].push_back(stamp);
        end
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int q = i * NUM_CLASSES + c;
        head_valid_d[i][c]  <= queue_ts[q].size() > 0;
        head_fanout_d[i][c] <= (queue_ts[q].size() > 0) ? queue_fanout[q][0] : '0;
        head_ts_d[i][c]     <= (queue_ts[q].size() > 0) ? TS_W'(queue_ts[q][0]) : '0;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Checks and drive, at every rising edge
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    int phase;
    int slot_t;
    phase  = int'(slot.phase);
    slot_t = int'(slot.slot);
    if (rst_n) begin
      if (!seeded) process::self().srandom(seed);
      seeded = 1'b1;
      cycles++;

      // Credit state, every cycle
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (issue.credit_nonzero[j] != (ref_credit[j] > 0)) begin
          $error("slot %0d phase %0d output %0d: credit_nonzero %0d, credit %0d", slot_t, phase,
                 j, issue.credit_nonzero[j], ref_credit[j]);
          errors++;
        end
        if (no_credit[j] != (phase == int'(PHASE_SNAPSHOT) && ref_credit[j] == 0 && cycles > 1))
        begin
          $error("slot %0d phase %0d output %0d: no_credit %0d, credit %0d", slot_t, phase, j,
                 no_credit[j], ref_credit[j]);
          errors++;
        end
        if (no_credit[j]) count_no_credit++;
        if (credit_full[j] !== (!cfg.output_enable[j] && !ledger_output_enable[j]
                                           && ref_credit[j] == EGR_FIFO_CELLS)) begin
          $error("slot %0d phase %0d output %0d: credit_full %0d, credit %0d", slot_t, phase, j,
                 credit_full[j], ref_credit[j]);
          errors++;
        end
        if (credit_full[j] === 1'b1) count_credit_full++;
        returns_seen[j] += int'(credit_ret[j]);
      end

      // Grants, phase 6 only
      for (int i = 0; i < NUM_PORTS; i++) begin
        grant_kind_e want;
        want = (phase == int'(PHASE_EVENT) && expect_valid) ? expect_kind[i] : GRANT_NONE;
        if (grant_kind[i] != want) begin
          $error("slot %0d phase %0d input %0d: grant %s, expected %s", slot_t, phase, i,
                 grant_kind[i].name(), want.name());
          errors++;
        end else if (want == GRANT_UNICAST && int'(grant_output[i]) != expect_output[i]) begin
          $error("slot %0d input %0d: unicast grant to %0d, expected %0d", slot_t, i,
                 grant_output[i], expect_output[i]);
          errors++;
        end else if (want == GRANT_MULTICAST && grant_free[i] != expect_free[i]) begin
          $error("slot %0d input %0d: free %0d, expected %0d", slot_t, i, grant_free[i],
                 expect_free[i]);
          errors++;
        end else if (int'(grant_class[i]) != ((want == GRANT_MULTICAST || want == GRANT_RELEASE)
                                              ? expect_class[i] : 0)) begin
          $error("slot %0d phase %0d input %0d: %s grant of class %0d, expected %0d", slot_t,
                 phase, i, grant_kind[i].name(), grant_class[i], expect_class[i]);
          errors++;
        end
        if (issue.grant_valid[i] != (want == GRANT_UNICAST)
            || (want == GRANT_UNICAST && int'(issue.grant_output[i]) != expect_output[i])) begin
          $error("slot %0d phase %0d input %0d: issued grant differs", slot_t, phase, i);
          errors++;
        end
      end

      // The fresh head after the enable may take its output only once aged
      if (age_watch && phase == int'(PHASE_EVENT) && grant_kind[AGED_INPUT] == GRANT_MULTICAST
          && int'(grant_class[AGED_INPUT]) == AGED_CLASS) begin
        if (slot_t < age_stamp + AGE_THRESHOLD) age_early_grants++;
        if (age_grant_slot < 0) age_grant_slot = slot_t;
      end

      // Crossbar selects of the grants two updates back
      for (int j = 0; j < NUM_PORTS; j++) begin
        bit want_valid;
        want_valid = (phase == int'(PHASE_SELECT)) && select_history[1][j] >= 0;
        if (xsel.valid[j] != want_valid
            || (want_valid && int'(xsel.input_port[j]) != select_history[1][j])) begin
          $error("slot %0d phase %0d output %0d: select %0d/%0d, expected input %0d", slot_t,
                 phase, j, xsel.valid[j], xsel.input_port[j], select_history[1][j]);
          errors++;
        end
      end

      // Chosen matching in phase 4, from slot 1 on
      if (phase == 3 && slot_t >= 1) begin
        chosen.valid <= 1'b1;
        random_perm();
      end else begin
        chosen.valid <= 1'b0;
      end
      if (phase == 4 && chosen.valid) begin
        compute_fill(slot_t);
        expect_valid = 1'b1;
      end

      // Ledger update
      if (phase == int'(PHASE_EVENT)) begin
        select_history[1] = select_history[0];
        for (int j = 0; j < NUM_PORTS; j++) begin
          select_history[0][j] = expect_valid ? expect_source[j] : -1;
          if (select_history[0][j] >= 0) begin
            ref_credit[j]--;
            owed[j]++;
          end
          ref_credit[j] += returns_seen[j];
          returns_seen[j] = 0;
        end
        ledger_input_enable  = cfg.input_enable;
        ledger_output_enable = cfg.output_enable;
        ledger_threshold     = int'(cfg.mc_age_threshold);

        // An inactive input loses its residual, loaded flag and held age at
        // every update
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (!ledger_input_enable[i]) begin
            for (int c = 0; c < NUM_CLASSES; c++) begin
              if (ref_loaded[i][c] || ref_residual[i][c] != '0) count_inactive_clears++;
              ref_residual[i][c] = '0;
              ref_loaded[i][c]   = 1'b0;
              ref_held_max[i][c] = 1'b0;
            end
            turn_watch_valid[i] = 1'b0;
          end
        end
        update_heads(slot_t);
        expect_valid = 1'b0;
        for (int i = 0; i < NUM_PORTS; i++) begin
          ledger_avail[i] = random_set((wrap_period || slot_t % 7 == 0) ? 10 : 45);
          if (age_disable_run) begin
            ledger_avail[i] = (i == RIVAL_INPUT) ? port_set_t'(1) << AGED_OUTPUT : '0;
          end
          avail_next[i] = ledger_avail[i];
          for (int j = 0; j < NUM_PORTS; j++) begin
            int gif_draw;
            int elig_draw;
            gif_draw = chance(30) ? 1 : (chance(3) ? $urandom_range(3, 2) : 0);
            if (ledger_avail[i][j]) begin
              elig_draw = chance(80) ? $urandom_range(3, (gif_draw < 3) ? gif_draw + 1 : 3)
                                     : $urandom_range(gif_draw, 0);
            end else begin
              elig_draw = $urandom_range(gif_draw, 0);
            end
            if (age_disable_run) begin
              gif_draw  = 0;
              elig_draw = ledger_avail[i][j] ? 3 : 0;
            end
            gif_next[i][j]  = 2'(gif_draw);
            elig_next[i][j] = ELIG_W'(elig_draw);
          end
        end
        avail_d <= avail_next;
        elig_d  <= elig_next;
        gif_d   <= gif_next;
      end

      // Blocked matrix, changing at the start of phase 6
      if (phase == int'(PHASE_EVENT) - 1) begin
        for (int o = 0; o < NUM_PORTS; o++) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            blocked_d[o][c] <= !age_disable_run && chance(block_percent);
          end
        end
      end

      // Configuration, away from the update
      if (phase == 2 && slot_t % CONFIG_SLOTS == 0 && !age_disable_run) begin
        new_config(slot_t / CONFIG_SLOTS);
      end

      // Egress returns
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (owed[j] > 0 && chance(return_percent[j])) begin
          credit_ret[j] <= 1'b1;
          owed[j]--;
        end else begin
          credit_ret[j] <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  task automatic reset_state();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_fanout[q].delete();
      queue_ts[q].delete();
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      owed[p]              = 0;
      returns_seen[p]      = 0;
      return_percent[p]    = 60;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        ref_residual[p][c] = '0;
        ref_loaded[p][c]   = 1'b0;
        ref_held_max[p][c] = 1'b0;
      end
      ref_class_ptr[p]     = 0;
      turn_watch_valid[p]  = 1'b0;
      turn_watch_class[p]  = 0;
      ref_grant_ptr[p]     = 0;
      ref_accept_ptr[p]    = 0;
      ref_mcast_ptr[p]     = 0;
      ref_credit[p]        = EGR_FIFO_CELLS;
      select_history[0][p] = -1;
      select_history[1][p] = -1;
      head_valid_d[p]      = '0;
      head_fanout_d[p]     = '0;
      head_ts_d[p]         = '0;
      ledger_avail[p]      = '0;
    end
    credit_ret           = '0;
    wrap_period          = 1'b0;
    expect_valid         = 1'b0;
    ledger_input_enable  = '0;
    ledger_output_enable = '0;
    ledger_threshold     = 0;
    avail_d              = '0;
    elig_d               = '0;
    gif_d                = '0;
    blocked_d            = '0;
    block_percent        = 0;
    chosen.valid         = 1'b0;
    chosen.perm          = '0;
  endtask

  // Waits for phase 2 of the next slot, away from the update
  task automatic next_slot_phase2();
    @(negedge clk);
    while (int'(slot.phase) != 2) @(negedge clk);
  endtask

  // An input whose head has held its age at 65,535 is disabled and enabled
  // again. The head is still presented while the input is inactive, and the
  // flush then replaces it with a fresh head for the same output. That head
  // must wait for AGE_THRESHOLD slots of its own age before it reserves the
  // output from the rival input's unicast edge.
  task automatic age_after_disable();
    int drain_slots;
    cfg.mc_age_threshold = 16'(AGE_THRESHOLD);
    for (int j = 0; j < NUM_PORTS; j++) return_percent[j] = 60;
    return_percent[AGED_OUTPUT] = 0;

    // Output drained by the rival's unicast grants
    drain_slots = 0;
    while (ref_credit[AGED_OUTPUT] != 0) begin
      next_slot_phase2();
      drain_slots++;
      if (drain_slots > 4 * EGR_FIFO_CELLS) begin
        $error("output %0d keeps its credit", AGED_OUTPUT);
        errors++;
        return;
      end
    end

    // A head stamped two slots ahead is 65,535 slots old at once
    next_slot_phase2();
    queue_fanout[AGED_QUEUE].push_back(port_set_t'(1) << AGED_OUTPUT);
    queue_ts[AGED_QUEUE].push_back((int'(slot.slot) + 2) & 16'hFFFF);
    repeat (6) next_slot_phase2();
    if (!ref_held_max[AGED_INPUT][AGED_CLASS] || queue_ts[AGED_QUEUE].size() != 1) begin
      $error("input %0d holds no head at 65,535", AGED_INPUT);
      errors++;
    end

    next_slot_phase2();
    cfg.input_enable[AGED_INPUT] = 1'b0;
    repeat (DISABLE_SLOTS) next_slot_phase2();

    // Flush, enable and a fresh head in one slot
    cfg.input_enable[AGED_INPUT] = 1'b1;
    queue_fanout[AGED_QUEUE].delete();
    queue_ts[AGED_QUEUE].delete();
    age_stamp = int'(slot.slot);
    queue_fanout[AGED_QUEUE].push_back(port_set_t'(1) << AGED_OUTPUT);
    queue_ts[AGED_QUEUE].push_back(age_stamp);
    return_percent[AGED_OUTPUT] = 100;
    age_grant_slot   = -1;
    age_early_grants = 0;
    age_watch        = 1'b1;
    repeat (AGE_THRESHOLD + 8) next_slot_phase2();
    age_watch = 1'b0;

    $display("fresh head stamped %0d: first multicast grant in slot %0d, expected %0d",
             age_stamp, age_grant_slot, age_stamp + AGE_THRESHOLD);
    if (age_early_grants != 0 || age_grant_slot != age_stamp + AGE_THRESHOLD) begin
      $error("head after the enable granted %0d times before its age reached %0d",
             age_early_grants, AGE_THRESHOLD);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    cycles = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("slots=%d", run_slots)) run_slots = 3000;
    if (!$value$plusargs("reset_slot=%d", reset_slot)) reset_slot = -1;
    age_disable_run = $test$plusargs("age_disable");
    age_watch       = 1'b0;
    age_grant_slot  = -1;
    process::self().srandom(seed);

    cfg.input_enable     = '1;
    cfg.output_enable    = '1;
    cfg.class_weight     = 16'h1111;
    cfg.weight_mode      = WEIGHT_QUEUE_LENGTH;
    cfg.age_threshold    = 16'h0400;
    cfg.age_boost        = 8'h40;
    cfg.mc_age_threshold = 16'd12;
    cfg.pack_timeout     = 16'h0040;
    cfg.rnd_seed         = 32'h2545F491;
    cfg.search_seed      = 32'h9E3779B9;
    cfg.seed_load        = 1'b0;
    cfg.group_mask       = '0;
    reset_state();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Reset in mid-traffic, with multicast heads and credits outstanding
    if (reset_slot > 0) begin
      wait (int'(slot.slot) == reset_slot && int'(slot.phase) == 5);
      @(negedge clk);
      rst_n = 1'b0;
      reset_state();
      repeat (5) @(negedge clk);
      rst_n = 1'b1;
      cycles = 0;
    end

    if (age_disable_run) begin
      wait (int'(slot.slot) == 4);
      age_after_disable();
    end

    wait (int'(slot.slot) == run_slots);
    $display("grants: kept %0d, round %0d, multicast %0d (%0d copies, %0d free, %0d partial)",
             count_kept, count_round, count_multicast, count_copies, count_free, count_partial);
    $display("releases %0d, reservations %0d, held ages %0d, aged at 65,535 %0d", count_release,
             count_reserved, count_held_max, count_aged_max);
    $display("disable drops %0d, inactive input clears %0d, cycles with a full inactive output %0d",
             count_dropped, count_inactive_clears, count_credit_full);
    $display("no-credit events %0d, heads at disabled inputs %0d", count_no_credit,
             count_disabled_input);
    $display("ineligible chosen edges %0d, ineligible round requests %0d", count_ineligible_drop,
             count_ineligible_request);
    $display("partial grants with blocked outputs left %0d, heads waiting on blocked outputs %0d",
             count_blocked_partial, count_blocked_wait);
    $display("aged heads with blocked outputs left unreserved %0d", count_blocked_unreserved);
    $display("heads passed over %0d, nominations in turn %0d, releases of classes 1 to 3 %0d",
             count_passed_over, count_nominate_turn, count_class_release);
    $display("old heads nominated ahead of the pointer %0d, equal old ages %0d, aged heads kept %0d",
             count_oldest_first, count_equal_ages, count_aged_stay);
    if (age_disable_run) begin
      if (age_grant_slot < 0) begin
        $error("the fresh head was never granted");
        errors++;
      end
    end else if (count_kept == 0 || count_round == 0 || count_free == 0 || count_partial == 0
        || count_release == 0 || count_reserved == 0 || count_held_max == 0
        || count_aged_max == 0
        || count_dropped == 0 || count_no_credit == 0 || count_disabled_input == 0
        || count_inactive_clears == 0 || count_credit_full == 0 || count_ineligible_drop == 0
        || count_ineligible_request == 0 || count_blocked_partial == 0 || count_blocked_wait == 0
        || count_blocked_unreserved == 0 || count_passed_over == 0 || count_nominate_turn == 0
        || count_class_release == 0 || count_oldest_first == 0 || count_equal_ages == 0
        || count_aged_stay == 0) begin
      $error("stimulus missed a case");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

  always @(posedge clk) begin
    if (cycles > WATCHDOG) $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycles);
    if (errors > 20) $fatal(1, "TEST FAILED with %0d errors", errors);
  end

endmodule
