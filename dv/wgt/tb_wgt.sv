// ============================================================================
// tb_wgt.sv : ledger, weight, grant, credit and select test of wgt and fill
// ============================================================================

module tb_wgt;
  import mps_pkg::*;

  localparam int NUM_PORTS  = 4;
  localparam int PORT_W     = $clog2(NUM_PORTS);
  localparam int NUM_CELLS  = 1024;
  localparam int WATCHDOG   = 2_000_000;
  localparam int FILL_SLOTS = 1000;

  // --------------------------------------------------------------------------
  // Clock, reset and design
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  mps_slot_if                              slot ();
  mps_cfg_if    #(.NUM_PORTS(NUM_PORTS))   cfg ();
  mps_qevt_if   #(.NUM_PORTS(NUM_PORTS))   qevt   [NUM_PORTS] ();
  mps_issue_if  #(.NUM_PORTS(NUM_PORTS))   issue ();
  mps_snap_if   #(.NUM_PORTS(NUM_PORTS))   snap ();
  mps_match_if  #(.NUM_PORTS(NUM_PORTS))   chosen ();
  mps_grant_if  #(.NUM_PORTS(NUM_PORTS))   grant  [NUM_PORTS] ();
  mps_xsel_if   #(.NUM_PORTS(NUM_PORTS))   xsel ();
  mps_credit_if                            credit [NUM_PORTS] ();
  mps_mchead_if #(.NUM_PORTS(NUM_PORTS)) mchead [NUM_PORTS] ();
  mps_stat_if                            stat   [NUM_PORTS] ();
  mps_port_if #(.NUM_PORTS(NUM_PORTS)) port_state [NUM_PORTS] ();
  mps_block_if  #(.NUM_PORTS(NUM_PORTS)) block ();

  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][ELIG_W-1:0] ledger_elig;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][1:0]        ledger_gif;

  mps_slot_timer u_timer (
    .clk   (clk),
    .rst_n (rst_n),
    .slot  (slot)
  );

  mps_wgt #(
    .NUM_PORTS (NUM_PORTS),
    .NUM_CELLS (NUM_CELLS)
  ) u_wgt (
    .clk   (clk),
    .rst_n (rst_n),
    .slot  (slot),
    .cfg   (cfg),
    .qevt  (qevt),
    .issue (issue),
    .snap  (snap),
    .ledger_elig (ledger_elig),
    .ledger_gif  (ledger_gif)
  );

  mps_fill #(
    .NUM_PORTS (NUM_PORTS)
  ) u_fill (
    .clk    (clk),
    .rst_n  (rst_n),
    .slot   (slot),
    .cfg    (cfg),
    .snap   (snap),
    .ledger_elig (ledger_elig),
    .ledger_gif  (ledger_gif),
    .block  (block),
    .chosen (chosen),
    .issue  (issue),
    .grant  (grant),
    .mchead (mchead),
    .xsel   (xsel),
    .credit (credit),
    .stat   (stat),
    .port   (port_state)
  );

  // No multicast heads in this harness
  for (genvar h = 0; h < NUM_PORTS; h++) begin : g_mchead
    assign mchead[h].valid  = '0;
    assign mchead[h].fanout = '0;
    assign mchead[h].ts     = '0;
  end

  // --------------------------------------------------------------------------
  // Stimulus signals
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0]             enq_valid;
  logic [NUM_PORTS-1:0][PORT_W-1:0] enq_output;
  logic [NUM_PORTS-1:0][TS_W-1:0]   enq_head_ts;
  logic [NUM_PORTS-1:0]             deq_valid;
  logic [NUM_PORTS-1:0]             deq_null;
  logic [NUM_PORTS-1:0]             flush_valid;
  logic [NUM_PORTS-1:0][PORT_W-1:0] flush_output;
  logic [NUM_PORTS-1:0][PORT_W-1:0] deq_output;
  logic [NUM_PORTS-1:0][TS_W-1:0]   deq_head_ts;
  logic [NUM_PORTS-1:0]             credit_ret;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][ELIG_W-1:0] elig;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]           blocked;
  grant_kind_e [NUM_PORTS-1:0]      grant_kind;
  logic [NUM_PORTS-1:0][PORT_W-1:0] grant_port;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign qevt[p].enq_valid   = enq_valid[p];
    assign qevt[p].enq_output  = enq_output[p];
    assign qevt[p].enq_head_ts = enq_head_ts[p];
    assign qevt[p].deq_valid   = deq_valid[p];
    assign qevt[p].deq_null    = deq_null[p];
    assign qevt[p].deq_output  = deq_output[p];
    assign qevt[p].deq_head_ts = deq_head_ts[p];
    assign qevt[p].flush_valid  = flush_valid[p];
    assign qevt[p].flush_output = flush_output[p];
    assign qevt[p].elig         = elig[p];
    assign credit[p].ret       = credit_ret[p];
    assign grant_kind[p]       = grant[p].kind;
    assign grant_port[p]       = grant[p].output_port;
  end

  // No multicast here, so the blocked matrix must not change a unicast grant
  assign block.blocked = blocked;

  // --------------------------------------------------------------------------
  // Reference ledger, written from the specification
  // --------------------------------------------------------------------------
  int                   occ      [NUM_PORTS][NUM_PORTS];
  int                   gif      [NUM_PORTS][NUM_PORTS];
  int                   elig_s   [NUM_PORTS][NUM_PORTS];
  logic [TS_W-1:0]      ts       [NUM_PORTS][NUM_PORTS];
  logic [TS_W-1:0]      ts_before[NUM_PORTS][NUM_PORTS];
  bit                   saturated[NUM_PORTS][NUM_PORTS];
  int                   credits  [NUM_PORTS];
  int                   returned [NUM_PORTS];
  int                   owed     [NUM_PORTS];
  logic [NUM_PORTS-1:0] input_enable_s;
  logic [NUM_PORTS-1:0] output_enable_s;
  weight_mode_e         weight_mode_s;
  logic [TS_W-1:0]      age_threshold_s;
  logic [WEIGHT_W-1:0]  age_boost_s;
  logic [WEIGHT_W-1:0]  snapshot      [NUM_PORTS][NUM_PORTS];
  logic [WEIGHT_W-1:0]  snapshot_next [NUM_PORTS][NUM_PORTS];

  // Pipeline of the expected grants and selects
  int                   chosen_perm  [NUM_PORTS];
  bit                   chosen_seen;
  bit                   grant_exp    [NUM_PORTS];
  bit                   kept_exp     [NUM_PORTS];
  int                   grant_to     [NUM_PORTS];
  longint               round_grants;
  bit                   deq_due      [NUM_PORTS];
  int                   deq_port     [NUM_PORTS];
  bit                   select_valid [2][NUM_PORTS];
  int                   select_input [2][NUM_PORTS];

  int                   phase;
  int                   slot_count;
  int                   slot_total;
  int                   errors;
  int                   cycles;
  longint               grants_seen;
  longint               zero_credit_cycles;
  longint               boosted_weights;
  longint               age_mode_weights;
  longint               saturated_weights;
  longint               held_ages;
  longint               saturations_cleared;
  longint               flushes;
  longint               flushes_below_gif;
  longint               ineligible_empty;
  longint               ineligible_in_flight;
  longint               eligible_partial;
  longint               ineligible_chosen;

  function automatic int compress_ref(int x);
    if (x < 64) return x;
    if (x < 192) return 64 + (x - 64) / 2;
    if (x < 448) return 128 + (x - 192) / 4;
    if (x < 960) return 192 + (x - 448) / 8;
    return 255;
  endfunction

  function automatic int saturate_ref(int x);
    return (x > 255) ? 255 : x;
  endfunction

  // An edge is eligible while its eligible count e exceeds its grants in
  // flight
  function automatic bit edge_open(int i, int j);
    return input_enable_s[i] && output_enable_s[j] && (occ[i][j] - gif[i][j] > 0)
        && (elig_s[i][j] > gif[i][j]) && (credits[j] > 0);
  endfunction

  function automatic logic [WEIGHT_W-1:0] weight_ref(int i, int j);
    int avail;
    int age;
    avail = occ[i][j] - gif[i][j];
    age   = (slot_count - int'(ts[i][j])) & 32'hFFFF;
    if (avail <= 0 || !input_enable_s[i] || !output_enable_s[j] || credits[j] == 0) begin
      return '0;
    end
    if (elig_s[i][j] <= gif[i][j]) begin
      if (elig_s[i][j] == 0) ineligible_empty++;
      else ineligible_in_flight++;
      return '0;
    end
    if (elig_s[i][j] < 3 && elig_s[i][j] < occ[i][j]) eligible_partial++;
    if (saturated[i][j]) begin
      if (age != 32'hFFFF) held_ages++;
      age = 32'hFFFF;
    end
    if (weight_mode_s == WEIGHT_AGE) begin
      age_mode_weights++;
      return WEIGHT_W'(saturate_ref(1 + compress_ref(age)));
    end
    if (age >= int'(age_threshold_s) && age_boost_s != 0) boosted_weights++;
    return WEIGHT_W'(saturate_ref(compress_ref(avail)
                                  + ((age >= int'(age_threshold_s)) ? int'(age_boost_s) : 0)));
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        occ[i][j]           = 0;
        gif[i][j]           = 0;
        elig_s[i][j]        = 0;
        ts[i][j]            = '0;
        saturated[i][j]     = 1'b0;
        snapshot[i][j]      = '0;
        snapshot_next[i][j] = '0;
      end
      credits[i]         = EGR_FIFO_CELLS;
      returned[i]        = 0;
      owed[i]            = 0;
      grant_exp[i]       = 1'b0;
      deq_due[i]         = 1'b0;
      deq_port[i]        = 0;
      chosen_perm[i]     = i;
      select_valid[0][i] = 1'b0;
      select_valid[1][i] = 1'b0;
      select_input[0][i] = 0;
      select_input[1][i] = 0;
    end
    chosen_seen     = 1'b0;
    input_enable_s  = '0;
    output_enable_s = '0;
    weight_mode_s   = WEIGHT_QUEUE_LENGTH;
    age_threshold_s = '0;
    age_boost_s     = '0;
    phase           = 0;
    slot_count      = 0;
    slot_total      = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Model updates on the clock
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      if (phase == int'(PHASE_EVENT)) begin
        ts_before = ts;
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (enq_valid[i]) begin
            occ[i][enq_output[i]]++;
            ts[i][enq_output[i]] = enq_head_ts[i];
          end
        end
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (deq_valid[i]) begin
            gif[i][deq_output[i]]--;
            if (!deq_null[i]) occ[i][deq_output[i]]--;
            ts[i][deq_output[i]] = deq_head_ts[i];
          end
          deq_due[i] = 1'b0;
        end
        for (int j = 0; j < NUM_PORTS; j++) begin
          select_valid[1][j] = select_valid[0][j];
          select_input[1][j] = select_input[0][j];
          select_valid[0][j] = 1'b0;
          select_input[0][j] = 0;
          credits[j] += returned[j];
          returned[j] = 0;
        end
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (grant_exp[i]) begin
            gif[i][grant_to[i]]++;
            credits[grant_to[i]]--;
            owed[grant_to[i]]++;
            select_valid[0][grant_to[i]] = 1'b1;
            select_input[0][grant_to[i]] = i;
            deq_due[i]  = 1'b1;
            deq_port[i] = grant_to[i];
          end
          grant_exp[i] = 1'b0;
        end

        // Flushes empty occ after every other event of the slot
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (flush_valid[i]) begin
            occ[i][flush_output[i]] = 0;
            flushes++;
            if (gif[i][flush_output[i]] > 0) flushes_below_gif++;
          end
        end
        for (int i = 0; i < NUM_PORTS; i++) begin
          for (int j = 0; j < NUM_PORTS; j++) elig_s[i][j] = int'(elig[i][j]);
        end
        chosen_seen     = 1'b0;
        input_enable_s  = cfg.input_enable;
        output_enable_s = cfg.output_enable;
        weight_mode_s   = cfg.weight_mode;
        age_threshold_s = cfg.age_threshold;
        age_boost_s     = cfg.age_boost;

        // Age saturation: held until ts changes or avail is 0
        for (int i = 0; i < NUM_PORTS; i++) begin
          for (int j = 0; j < NUM_PORTS; j++) begin
            bit reached;
            bit held;
            reached = ((slot_count - int'(ts[i][j])) & 32'hFFFF) == 32'hFFFF;
            held    = saturated[i][j] && ts[i][j] == ts_before[i][j];
            if (saturated[i][j] && !held && occ[i][j] > gif[i][j]) saturations_cleared++;
            saturated[i][j] = (held || reached) && occ[i][j] > gif[i][j];
          end
        end

        for (int i = 0; i < NUM_PORTS; i++) begin
          for (int j = 0; j < NUM_PORTS; j++) begin
            snapshot_next[i][j] = weight_ref(i, j);
          end
        end
      end

      if (phase == int'(PHASE_SNAPSHOT)) begin
        snapshot = snapshot_next;
      end

      if (chosen.valid) begin
        for (int i = 0; i < NUM_PORTS; i++) chosen_perm[i] = int'(chosen.perm[i]);
        chosen_seen = 1'b1;
      end

      phase = (phase + 1) % SLOT_CYCLES;
      if (phase == 0) begin
        slot_count = (slot_count + 1) & 32'hFFFF;
        slot_total++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Checks before each rising edge
  // --------------------------------------------------------------------------
  always @(negedge clk) begin
    if (rst_n) begin
      if (int'(slot.phase) != phase || int'(slot.slot) != slot_count) begin
        $error("slot timer at phase %0d slot %0d, model at %0d %0d", slot.phase, slot.slot,
               phase, slot_count);
        errors++;
      end

      // Grants under the current ledger. Every open edge of the chosen
      // matching is kept. The fill's round may add grants between the ports
      // that the matching leaves open, so those are taken as observed and only
      // checked to lie on open edges of free ports.
      if (phase == int'(PHASE_EVENT)) begin
        bit output_taken[NUM_PORTS];
        for (int j = 0; j < NUM_PORTS; j++) output_taken[j] = 0;
        for (int i = 0; i < NUM_PORTS; i++) begin
          int j;
          j = chosen_perm[i];
          kept_exp[i] = chosen_seen && edge_open(i, j);
          if (chosen_seen && input_enable_s[i] && occ[i][j] - gif[i][j] > 0
              && elig_s[i][j] <= gif[i][j])
            ineligible_chosen++;
          if (kept_exp[i]) output_taken[j] = 1;
        end
        for (int i = 0; i < NUM_PORTS; i++) begin
          grant_exp[i] = (grant_kind[i] == GRANT_UNICAST);
          grant_to[i]  = int'(grant_port[i]);
          if (kept_exp[i]) begin
            if (!grant_exp[i] || grant_to[i] != chosen_perm[i]) begin
              $error("slot %0d input %0d: kept edge to %0d not granted", slot_count, i,
                     chosen_perm[i]);
              errors++;
            end
          end else if (grant_exp[i]) begin
            round_grants++;
            if (!chosen_seen || !edge_open(i, grant_to[i]) || output_taken[grant_to[i]]) begin
              $error("slot %0d input %0d: round grant to %0d on a closed or taken edge",
                     slot_count, i, grant_to[i]);
              errors++;
            end
            output_taken[grant_to[i]] = 1;
          end
        end
      end

      for (int i = 0; i < NUM_PORTS; i++) begin
        bit valid_exp;
        valid_exp = (phase == int'(PHASE_EVENT)) && grant_exp[i];
        if ((grant_kind[i] == GRANT_UNICAST) != valid_exp
            || (grant_kind[i] != GRANT_UNICAST && grant_kind[i] != GRANT_NONE)) begin
          $error("slot %0d phase %0d input %0d: grant kind %s, expected %0d", slot_count,
                 phase, i, grant_kind[i].name(), valid_exp);
          errors++;
        end
        if (issue.grant_valid[i] != valid_exp
            || (valid_exp && int'(issue.grant_output[i]) != grant_to[i])) begin
          $error("slot %0d phase %0d input %0d: issued grant differs", slot_count, phase, i);
          errors++;
        end
        if (valid_exp) grants_seen++;
      end

      // Ledger state seen by fill
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (issue.credit_nonzero[j] != (credits[j] > 0)) begin
          $error("slot %0d phase %0d output %0d: credit_nonzero %0d, credit %0d", slot_count,
                 phase, j, issue.credit_nonzero[j], credits[j]);
          errors++;
        end
        if (credits[j] == 0) zero_credit_cycles++;
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int j = 0; j < NUM_PORTS; j++) begin
          if (snap.avail_nonzero[i][j] != (occ[i][j] - gif[i][j] > 0)) begin
            $error("slot %0d phase %0d edge (%0d, %0d): avail_nonzero %0d, avail %0d",
                   slot_count, phase, i, j, snap.avail_nonzero[i][j], occ[i][j] - gif[i][j]);
            errors++;
          end
          if (snap.weight[i][j] != snapshot[i][j]) begin
            $error("slot %0d phase %0d edge (%0d, %0d): weight %0d, expected %0d", slot_count,
                   phase, i, j, snap.weight[i][j], snapshot[i][j]);
            errors++;
          end
          if (phase == 0 && snapshot[i][j] == 8'd255) saturated_weights++;
        end
      end

      // Crossbar selects of the grants two slots back
      for (int j = 0; j < NUM_PORTS; j++) begin
        bit valid_exp;
        valid_exp = (phase == int'(PHASE_SELECT)) && select_valid[1][j];
        if (xsel.valid[j] != valid_exp
            || (valid_exp && int'(xsel.input_port[j]) != select_input[1][j])) begin
          $error("slot %0d phase %0d output %0d: select %0d/%0d, expected %0d/%0d", slot_count,
                 phase, j, xsel.valid[j], xsel.input_port[j], valid_exp, select_input[1][j]);
          errors++;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus, driven on the falling edge after the checks
  // --------------------------------------------------------------------------
  int          run_slots;
  int unsigned seed;
  int          reset_slot;
  bit          park;
  bit          parked;
  int          release_slot;
  int          return_percent [NUM_PORTS];

  // Timestamps: random, close below the wrap of the age, fresh, kept or moved
  function automatic logic [TS_W-1:0] head_ts(int i, int j, bit was_empty);
    int pick;
    pick = $urandom_range(0, 9);
    if (pick < 2) return TS_W'($urandom());
    if (pick == 2) return TS_W'(slot_count + 1 + $urandom_range(0, 15));
    if (was_empty) return TS_W'(slot_count);
    if (pick < 7) return ts[i][j];
    return TS_W'(int'(ts[i][j]) + $urandom_range(1, 3));
  endfunction

  task automatic drive_events();
    for (int i = 0; i < NUM_PORTS; i++) begin
      int cells;
      int j;
      cells = 0;
      for (int k = 0; k < NUM_PORTS; k++) cells += occ[i][k];

      // Enqueue, with input 0 filling edge (0, 0) while output 0 is off, then
      // leaving it alone while parked
      j = (slot_total < FILL_SLOTS && i == 0) ? 0 : $urandom_range(0, NUM_PORTS - 1);
      if (parked && i == 0 && j == 0) j = $urandom_range(1, NUM_PORTS - 1);
      enq_valid[i]   = (cells < NUM_CELLS) && ((slot_total < FILL_SLOTS && i == 0)
                                               || ($urandom_range(0, 99) < 45));
      enq_output[i]  = PORT_W'(j);
      enq_head_ts[i] = head_ts(i, j, occ[i][j] == 0);

      // Dequeue of last slot's grant, null when a flush has taken the cell
      deq_valid[i]   = deq_due[i];
      deq_output[i]  = PORT_W'(deq_port[i]);
      deq_null[i]    = deq_due[i] && ($urandom_range(0, 99) < 10 || occ[i][deq_port[i]] == 0);
      deq_head_ts[i] = head_ts(i, deq_port[i], 1'b0);

      // Flush of an edge, often the one granted in this slot
      // Edge (0, 0) is never flushed, because the fill and the park need its cells
      flush_valid[i]  = $urandom_range(0, 99) < 2;
      flush_output[i] = ($urandom_range(0, 1) == 0) ? PORT_W'(chosen_perm[i])
                                                     : PORT_W'($urandom_range(0, NUM_PORTS - 1));
      if (i == 0 && flush_output[i] == 0) flush_valid[i] = 1'b0;
    end

    // Eligible counts after the events: min(3, cells) unless some cells sit
    // in blocked classes, never above the cells of the edge
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        int cells;
        int full;
        cells = occ[i][j] + int'(enq_valid[i] && enq_output[i] == PORT_W'(j))
              - int'(deq_valid[i] && !deq_null[i] && deq_output[i] == PORT_W'(j));
        if (flush_valid[i] && flush_output[i] == PORT_W'(j)) cells = 0;
        full = (cells < 3) ? cells : 3;
        elig[i][j] = ELIG_W'(($urandom_range(0, 99) < 25) ? $urandom_range(0, full) : full);
      end
    end
    for (int o = 0; o < NUM_PORTS; o++) blocked[o] = NUM_CLASSES'($urandom());
  endtask

  task automatic drive_noise();
    for (int i = 0; i < NUM_PORTS; i++) begin
      enq_valid[i]   = 1'($urandom());
      enq_output[i]  = PORT_W'($urandom());
      enq_head_ts[i] = TS_W'($urandom());
      deq_valid[i]   = 1'($urandom());
      deq_null[i]    = 1'($urandom());
      deq_output[i]  = PORT_W'($urandom());
      deq_head_ts[i] = TS_W'($urandom());
      flush_valid[i]  = 1'($urandom());
      flush_output[i] = PORT_W'($urandom());
      for (int j = 0; j < NUM_PORTS; j++) elig[i][j] = ELIG_W'($urandom());
    end
  endtask

  task automatic drive_config();
    int pick;
    if ($urandom_range(0, 299) != 0) return;
    pick = $urandom_range(0, 5);
    case (pick)
      0: cfg.input_enable  = ($urandom_range(0, 2) == 0) ? NUM_PORTS'($urandom()) : '1;
      1: cfg.output_enable = (slot_total < FILL_SLOTS || parked) ? NUM_PORTS'({$urandom()} & ~1)
                           : ($urandom_range(0, 2) == 0) ? NUM_PORTS'($urandom()) : '1;
      2: cfg.weight_mode   = weight_mode_e'($urandom_range(0, 1));
      3: cfg.age_threshold = ($urandom_range(0, 1) == 0) ? TS_W'($urandom_range(0, 40))
                                                         : TS_W'($urandom());
      4: cfg.age_boost     = WEIGHT_W'($urandom());
      default: cfg.class_weight = 16'($urandom());
    endcase
  endtask

  task automatic drive_returns();
    for (int j = 0; j < NUM_PORTS; j++) begin
      credit_ret[j] = 1'b0;
      if (owed[j] > 0 && $urandom_range(0, 99) < return_percent[j]) begin
        credit_ret[j] = 1'b1;
        owed[j]--;
        returned[j]++;
      end
    end
  endtask

  task automatic drive_chosen();
    chosen.valid = 1'b0;
    if (phase == 4 && !(slot_count == 0)) begin
      int order [NUM_PORTS];
      for (int i = 0; i < NUM_PORTS; i++) order[i] = i;
      order.shuffle();
      chosen.valid = 1'b1;
      for (int i = 0; i < NUM_PORTS; i++) chosen.perm[i] = PORT_W'(order[i]);
    end
  endtask

  // The stimulus process draws from its own generator, seeded here
  bit stimulus_seeded = 1'b0;

  always @(negedge clk) begin
    if (!stimulus_seeded) begin
      process::self().srandom(seed);
      stimulus_seeded = 1'b1;
    end
    if (cycles > 0) begin
      if (phase == int'(PHASE_EVENT)) drive_events();
      else drive_noise();
      drive_config();
      drive_returns();
      drive_chosen();
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    errors = 0;
    cycles = 0;
    grants_seen = 0;
    zero_credit_cycles = 0;
    boosted_weights = 0;
    age_mode_weights = 0;
    saturated_weights = 0;
    held_ages = 0;
    saturations_cleared = 0;
    flushes = 0;
    flushes_below_gif = 0;
    ineligible_empty = 0;
    ineligible_in_flight = 0;
    eligible_partial = 0;
    ineligible_chosen = 0;
    round_grants = 0;
    parked = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("slots=%d", run_slots)) run_slots = 3000;
    if (!$value$plusargs("reset_slot=%d", reset_slot)) reset_slot = -1;
    park = $test$plusargs("park");
    process::self().srandom(seed);

    // Spec table values of the compression
    if (compress_ref(63) != 63 || compress_ref(64) != 64 || compress_ref(191) != 127
        || compress_ref(192) != 128 || compress_ref(447) != 191 || compress_ref(448) != 192
        || compress_ref(959) != 255 || compress_ref(960) != 255 || compress_ref(70) != 67) begin
      $error("reference compression disagrees with the table");
      errors++;
    end

    for (int j = 0; j < NUM_PORTS; j++) return_percent[j] = (j == 3) ? 2 : 30;
    cfg.input_enable     = '1;
    cfg.output_enable    = NUM_PORTS'(~1);
    cfg.class_weight     = 16'h1111;
    cfg.weight_mode      = WEIGHT_QUEUE_LENGTH;
    cfg.age_threshold    = 16'h0400;
    cfg.age_boost        = 8'h40;
    cfg.mc_age_threshold = 16'h0400;
    cfg.pack_timeout     = 16'h0040;
    cfg.rnd_seed         = 32'h2545F491;
    cfg.search_seed      = 32'h9E3779B9;
    cfg.seed_load        = 1'b0;
    chosen.valid         = 1'b0;
    chosen.perm          = '0;
    credit_ret           = '0;
    blocked              = '0;
    drive_noise();
    model_reset();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Output 0 comes back once edge (0, 0) has filled past the last range. In
    // a park it stays off until the age of the edge has saturated and its
    // timestamp difference has wrapped to 100, and comes back in age mode,
    // where the edge must weigh 255 and not 1 + C(100).
    wait (slot_total == FILL_SLOTS);
    release_slot = FILL_SLOTS;
    if (park) begin
      parked = 1'b1;
      wait (slot_total == FILL_SLOTS + 200);
      wait (saturated[0][0] && ((slot_count - int'(ts[0][0])) & 32'hFFFF) == 100);
      @(negedge clk);
      cfg.weight_mode  = WEIGHT_AGE;
      cfg.input_enable = '1;
      parked           = 1'b0;
      release_slot     = slot_total;
      $display("edge (0, 0) released in slot %0d", release_slot);
    end
    @(negedge clk);
    cfg.output_enable = '1;

    if (reset_slot > 0) begin
      wait (slot_total == reset_slot && phase == 3);
      @(negedge clk);
      rst_n = 1'b0;
      for (int j = 0; j < NUM_PORTS; j++) owed[j] = 0;
      repeat (5) @(negedge clk);
      rst_n = 1'b1;
      wait (slot_total == FILL_SLOTS);
      @(negedge clk);
      cfg.output_enable = '1;
    end

    // Credits of output 3 stall, then recover
    wait (slot_total == release_slot + 200);
    return_percent[3] = 0;
    wait (slot_total == release_slot + 400);
    return_percent[3] = 40;

    wait (slot_total == run_slots + release_slot - FILL_SLOTS);
    $display("grants %0d, cycles with an output out of credit %0d, saturated weights %0d",
             grants_seen, zero_credit_cycles, saturated_weights);
    $display("boosted weights %0d, weights in age mode %0d", boosted_weights, age_mode_weights);
    $display("weights with a held age %0d, saturations cleared %0d", held_ages,
             saturations_cleared);
    $display("flushes %0d, with grants in flight %0d, round grants %0d", flushes,
             flushes_below_gif, round_grants);
    $display("ineligible weights: e of 0 %0d, e at gif %0d; eligible below min(3, occ) %0d",
             ineligible_empty, ineligible_in_flight, eligible_partial);
    $display("chosen edges dropped as ineligible %0d", ineligible_chosen);
    if (grants_seen == 0 || zero_credit_cycles == 0 || saturated_weights == 0
        || boosted_weights == 0 || age_mode_weights == 0 || held_ages == 0
        || saturations_cleared == 0 || flushes_below_gif == 0 || ineligible_empty == 0
        || ineligible_in_flight == 0 || eligible_partial == 0 || ineligible_chosen == 0) begin
      $error("stimulus missed a case: grants, credit, saturation, boost, age mode, held age, flush or eligibility");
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
    cycles++;
    if (cycles > WATCHDOG) $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycles);
    if (errors > 20) $fatal(1, "TEST FAILED with %0d errors", errors);
  end

endmodule
