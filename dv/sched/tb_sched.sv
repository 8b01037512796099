// ============================================================================
// tb_sched.sv : mps_sched testbench against model vectors
// ============================================================================


module tb_sched #(
  parameter int NUM_PORTS     = 16,
  parameter int NUM_SEARCHERS = 4,
  parameter int MAX_SLOTS     = (NUM_PORTS > 16) ? 2048 : 8192
);
  import mps_pkg::*;

  localparam int PORT_W         = $clog2(NUM_PORTS);
  localparam int NUM_CANDIDATES = NUM_SEARCHERS + 3;
  localparam int RANDOM_INDEX   = NUM_SEARCHERS + 1;
  localparam int GREEDY_INDEX   = NUM_SEARCHERS + 2;
  localparam int SUM_W          = WEIGHT_W + PORT_W;
  localparam int ROWS           = MAX_SLOTS * NUM_PORTS;
  localparam int ROW_W          = NUM_PORTS * WEIGHT_W;
  localparam int HALF_PERIOD    = 5;
  localparam int MAX_REPORTS    = 30;
  localparam int ELIGIBLE_W     = 2;
  localparam int ELIGIBLE_MAX   = 3;

  // --------------------------------------------------------------------------
  // Clock, reset and the unit under test
  // --------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  mps_slot_if                                                         slot_if ();
  mps_cfg_if       #(.NUM_PORTS(NUM_PORTS))                           cfg_if ();
  mps_qevt_if      #(.NUM_PORTS(NUM_PORTS))                           qevt_if [NUM_PORTS] ();
  mps_grant_if     #(.NUM_PORTS(NUM_PORTS))                           grant_if [NUM_PORTS] ();
  mps_credit_if                                                       credit_if [NUM_PORTS] ();
  mps_mchead_if    #(.NUM_PORTS(NUM_PORTS))                           mchead_if [NUM_PORTS] ();
  mps_stat_if                                                         stat_if [NUM_PORTS] ();
  mps_port_if #(.NUM_PORTS(NUM_PORTS)) port_if [NUM_PORTS] ();
  mps_block_if     #(.NUM_PORTS(NUM_PORTS))                           block_if ();
  mps_xsel_if      #(.NUM_PORTS(NUM_PORTS))                           xsel_if ();
  mps_sched_obs_if #(.NUM_PORTS(NUM_PORTS), .NUM_CANDIDATES(NUM_CANDIDATES)) obs_if ();

  mps_sched #(
    .NUM_PORTS     (NUM_PORTS),
    .NUM_SEARCHERS (NUM_SEARCHERS)
  ) dut (
    .clk    (clk),
    .rst_n  (rst_n),
    .slot   (slot_if),
    .cfg    (cfg_if),
    .qevt   (qevt_if),
    .grant  (grant_if),
    .mchead (mchead_if),
    .credit (credit_if),
    .block  (block_if),
    .stat   (stat_if),
    .port   (port_if),
    .xsel   (xsel_if),
    .obs    (obs_if)
  );

  // Copies B_s, B_(s-1) and B_(s-2) of the blocked matrix, and the eligible
  // counts, all changed at the start of phase 6
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] blocked_now;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] blocked_before;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] blocked_older;
  logic [NUM_PORTS-1:0][ELIGIBLE_W-1:0]      elig_now [NUM_PORTS];

  assign block_if.blocked = blocked_now;

  // Multicast heads as the model's buffer managers present them
  // One 128-bit field per class: valid in bit 0, ts in 31:16, fanout from 64
  logic [511:0] head_word [NUM_PORTS];

  for (genvar h = 0; h < NUM_PORTS; h++) begin : g_mchead
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      assign mchead_if[h].valid[c]  = head_word[h][128*c];
      assign mchead_if[h].ts[c]     = head_word[h][128*c+16+:TS_W];
      assign mchead_if[h].fanout[c] = head_word[h][128*c+64+:NUM_PORTS];
    end
  end

  // --------------------------------------------------------------------------
  // Per-port wiring of the interface arrays
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0]             enq_valid;
  logic [NUM_PORTS-1:0][PORT_W-1:0] enq_output;
  logic [NUM_PORTS-1:0][TS_W-1:0]   enq_head_ts;
  logic [NUM_PORTS-1:0]             deq_valid;
  logic [NUM_PORTS-1:0]             deq_null;
  logic [NUM_PORTS-1:0][PORT_W-1:0] deq_output;
  logic [NUM_PORTS-1:0][TS_W-1:0]   deq_head_ts;
  logic [NUM_PORTS-1:0]             flush_valid;
  logic [NUM_PORTS-1:0][PORT_W-1:0] flush_output;
  logic [NUM_PORTS-1:0]             credit_ret;
  grant_kind_e                      grant_kind   [NUM_PORTS];
  logic [PORT_W-1:0]                grant_output [NUM_PORTS];
  logic                             grant_free   [NUM_PORTS];
  logic [CLASS_W-1:0]               grant_class  [NUM_PORTS];
  logic [NUM_PORTS-1:0]             no_credit;

  for (genvar g = 0; g < NUM_PORTS; g++) begin : g_port
    assign qevt_if[g].enq_valid   = enq_valid[g];
    assign qevt_if[g].enq_output  = enq_output[g];
    assign qevt_if[g].enq_head_ts = enq_head_ts[g];
    assign qevt_if[g].deq_valid   = deq_valid[g];
    assign qevt_if[g].deq_null    = deq_null[g];
    assign qevt_if[g].deq_output  = deq_output[g];
    assign qevt_if[g].deq_head_ts = deq_head_ts[g];
    assign qevt_if[g].flush_valid  = flush_valid[g];
    assign qevt_if[g].flush_output = flush_output[g];
    assign qevt_if[g].elig         = elig_now[g];
    assign credit_if[g].ret       = credit_ret[g];
    assign grant_kind[g]          = grant_if[g].kind;
    assign grant_output[g]        = grant_if[g].output_port;
    assign grant_free[g]          = grant_if[g].free;
    assign grant_class[g]         = grant_if[g].mc_class;
    assign no_credit[g]           = stat_if[g].no_credit;
  end

  // --------------------------------------------------------------------------
  // Model vectors
  // --------------------------------------------------------------------------
  logic [31:0]      meta_mem        [0:2];
  logic [255:0]     config_mem      [0:MAX_SLOTS-1];
  logic [15:0]      arrival_mem     [0:ROWS-1];
  logic [79:0]      qevt_mem        [0:ROWS-1];
  logic [7:0]       egress_mem      [0:ROWS-1];
  logic [15:0]      grant_mem       [0:ROWS-1];
  logic [15:0]      xsel_mem        [0:ROWS-1];
  logic [511:0]     mchead_mem      [0:ROWS-1];
  logic [ROW_W-1:0] snapshot_mem    [0:ROWS-1];
  logic [255:0]     compute_mem     [0:MAX_SLOTS-1];
  logic [127:0]     compute_row_mem [0:ROWS-1];
  logic [255:0]     block_mem       [0:MAX_SLOTS-1];
  logic [127:0]     elig_mem        [0:ROWS-1];
  logic [3:0]       pick_mem        [0:ROWS-1];

  // --------------------------------------------------------------------------
  // Buffer manager and egress state
  // --------------------------------------------------------------------------
  logic [TS_W-1:0] stamp_q [NUM_PORTS][NUM_PORTS][NUM_CLASSES][$];
  int              class_pointer [NUM_PORTS][NUM_PORTS];
  int              class_count   [NUM_PORTS][NUM_PORTS];
  bit              pick_valid    [NUM_PORTS];
  int              pick_output   [NUM_PORTS];
  int              pick_class    [NUM_PORTS];
  int              egress_count  [NUM_PORTS];
  bit              egress_arrival[NUM_PORTS];

  // --------------------------------------------------------------------------
  // Run state and results
  // --------------------------------------------------------------------------
  int          slots;
  int          reset_at;
  bit          valid_noise;
  int          reset_phase;
  int unsigned tb_seed;
  int          errors;
  int          env_errors;
  int          result_count;
  int          results_this_slot;
  int          checked_results;
  int          checked_grants;
  int          multicast_grants;
  int          release_grants;
  int          flush_events;
  int          null_dequeues;
  int          blocked_nulls;
  int          blocked_grants;
  int          min_blocked_nulls;
  int          no_credit_seen   [NUM_PORTS];
  int          no_credit_model  [NUM_PORTS];
  int          no_credit_last   [NUM_PORTS];
  int          latency_min;
  int          latency_max;
  int          latency_count;
  int          wins [NUM_CANDIDATES];
  int          min_searcher_wins;
  int          min_null_dequeues;
  int          min_release_grants;
  int          searcher_wins;
  longint      cycle_total;
  longint      snap_seen [0:MAX_SLOTS-1];
  string       vector_dir;

  // --------------------------------------------------------------------------
  // Reporting
  // --------------------------------------------------------------------------
  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_REPORTS) $error("%s", text);
  endfunction

  function automatic void env_fail(string text);
    env_errors++;
    errors++;
    if (errors <= MAX_REPORTS) $error("environment disagrees with model: %s", text);
  endfunction

  // --------------------------------------------------------------------------
  // Buffer manager rules
  // --------------------------------------------------------------------------
  function automatic logic [TS_W-1:0] head_ts(int i, int j, int slot);
    logic [TS_W-1:0] best;
    logic [TS_W-1:0] best_age;
    logic [TS_W-1:0] age;
    bit              found;
    best     = '0;
    best_age = '0;
    found    = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (stamp_q[i][j][c].size() != 0) begin
        age = TS_W'(slot) - stamp_q[i][j][c][0];
        if (!found || age > best_age) begin
          best     = stamp_q[i][j][c][0];
          best_age = age;
          found    = 1;
        end
      end
    end
    return best;
  endfunction

  function automatic bit class_ready(int i, int j, int c);
    return stamp_q[i][j][c].size() != 0 && !blocked_now[j][c];
  endfunction

  function automatic int edge_cells(int i, int j);
    int cells;
    cells = 0;
    for (int c = 0; c < NUM_CLASSES; c++) cells += stamp_q[i][j][c].size();
    return cells;
  endfunction

  // Counted with the copy of the slot before
  function automatic int eligible_count(int i, int j);
    int cells;
    cells = 0;
    for (int c = 0; c < NUM_CLASSES; c++)
      if (!blocked_before[j][c]) cells += stamp_q[i][j][c].size();
    return (cells > ELIGIBLE_MAX) ? ELIGIBLE_MAX : cells;
  endfunction

  // Nonempty unblocked classes only, and -1 for a null cell with the pointer unchanged
  function automatic int pick(int i, int j, logic [15:0] weights);
    int current;
    int weight;
    int candidate;
    current = class_pointer[i][j];
    weight  = int'(weights[4*current +: 4]);
    if (weight == 0) weight = 1;
    if (class_ready(i, j, current) && class_count[i][j] < weight) begin
      class_count[i][j]++;
      return current;
    end
    for (int step = 1; step <= NUM_CLASSES; step++) begin
      candidate = (current + step) % NUM_CLASSES;
      if (class_ready(i, j, candidate)) begin
        class_pointer[i][j] = candidate;
        class_count[i][j]   = 1;
        return candidate;
      end
    end
    return -1;
  endfunction

  function automatic void environment_reset();
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        for (int c = 0; c < NUM_CLASSES; c++) stamp_q[i][j][c].delete();
        class_pointer[i][j] = 0;
        class_count[i][j]   = 0;
      end
      pick_valid[i]     = 0;
      pick_output[i]    = 0;
      pick_class[i]     = 0;
      egress_count[i]   = 0;
      egress_arrival[i] = 0;
      elig_now[i]       = '0;
      no_credit_seen[i]  = 0;
      no_credit_model[i] = 0;
      no_credit_last[i]  = 0;
    end
    blocked_now    = '0;
    blocked_before = '0;
    blocked_older  = '0;
    for (int k = 0; k < MAX_SLOTS; k++) snap_seen[k] = -1;
    result_count      = 0;
    results_this_slot = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Inputs of one cycle, driven just after its rising edge
  // --------------------------------------------------------------------------
  task automatic drive_reset_values();
    slot_if.phase            = '0;
    slot_if.slot             = '0;
    cfg_if.input_enable      = '1;
    cfg_if.output_enable     = '1;
    cfg_if.class_weight      = 16'h1111;
    cfg_if.weight_mode       = WEIGHT_QUEUE_LENGTH;
    cfg_if.age_threshold     = 16'h0400;
    cfg_if.age_boost         = 8'h40;
    cfg_if.mc_age_threshold  = 16'h0400;
    cfg_if.group_mask        = '0;
    cfg_if.pack_timeout      = 16'h0040;
    cfg_if.rnd_seed          = 32'h2545F491;
    cfg_if.search_seed       = 32'h9E3779B9;
    cfg_if.seed_load         = 1'b0;
    enq_valid                = '0;
    deq_valid                = '0;
    deq_null                 = '0;
    flush_valid              = '0;
    credit_ret               = '0;
    blocked_now              = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      head_word[i]    = '0;
      elig_now[i]     = '0;
      enq_output[i]   = PORT_W'($urandom);
      enq_head_ts[i]  = TS_W'($urandom);
      deq_output[i]   = PORT_W'($urandom);
      deq_head_ts[i]  = TS_W'($urandom);
      flush_output[i] = PORT_W'($urandom);
    end
  endtask

  task automatic drive_cycle(int cycle);
    int          phase;
    int          slot;
    int          row;
    logic [255:0] line;
    logic [15:0] arrival;
    logic [79:0] expected_event;
    int          cells;
    logic [7:0]  egress;
    int          j;
    int          c;

    phase = cycle % SLOT_CYCLES;
    slot  = cycle / SLOT_CYCLES;
    line  = config_mem[slot];
    slot_if.phase = PHASE_W'(phase);
    slot_if.slot  = TS_W'(slot);

    // Configuration and seed load
    if (phase == int'(line[171:169])) begin
      cfg_if.input_enable  = NUM_PORTS'(line[63:0]);
      cfg_if.output_enable = NUM_PORTS'(line[127:64]);
      cfg_if.class_weight  = line[143:128];
      cfg_if.age_threshold = line[159:144];
      cfg_if.age_boost     = line[167:160];
      cfg_if.weight_mode   = weight_mode_e'(line[168]);
      cfg_if.rnd_seed      = line[207:176];
      cfg_if.search_seed   = line[239:208];
      cfg_if.mc_age_threshold = line[255:240];
    end
    cfg_if.seed_load = line[172] && (phase == int'(line[175:173]));

    // Multicast heads after the update of the slot, from phase 7 on
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (phase == SLOT_CYCLES - 1) head_word[i] = mchead_mem[slot * NUM_PORTS + i];
      else if (slot == 0) head_word[i] = '0;
      else head_word[i] = mchead_mem[(slot - 1) * NUM_PORTS + i];
    end

    // Egress drain and credit return
    for (int o = 0; o < NUM_PORTS; o++) begin
      egress = egress_mem[slot * NUM_PORTS + o];
      credit_ret[o] = 1'b0;
      if (phase == int'(egress[2:0])) begin
        if (egress[3] && egress_count[o] > 0) begin
          egress_count[o]--;
          credit_ret[o] = 1'b1;
        end
        if (credit_ret[o] != egress[4])
          env_fail($sformatf("slot %0d output %0d credit return %0b, model %0b",
                             slot, o, credit_ret[o], egress[4]));
      end
      if (phase == int'(PHASE_EVENT)) begin
        no_credit_last[o] = no_credit_model[o];
        no_credit_model[o] += int'(egress[5]);
      end
    end

    // Queue events in phase 6, noise on the idle fields otherwise
    enq_valid   = '0;
    deq_valid   = '0;
    deq_null    = '0;
    flush_valid = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      enq_output[i]   = PORT_W'($urandom);
      enq_head_ts[i]  = TS_W'($urandom);
      deq_output[i]   = PORT_W'($urandom);
      deq_head_ts[i]  = TS_W'($urandom);
      flush_output[i] = PORT_W'($urandom);
    end
    if (valid_noise && phase != int'(PHASE_EVENT)) begin
      enq_valid   = NUM_PORTS'({$urandom, $urandom});
      deq_valid   = NUM_PORTS'({$urandom, $urandom});
      deq_null    = NUM_PORTS'({$urandom, $urandom});
      flush_valid = NUM_PORTS'({$urandom, $urandom});
    end
    if (phase == int'(PHASE_EVENT)) begin
      blocked_older  = blocked_before;
      blocked_before = blocked_now;
      blocked_now    = block_mem[slot][NUM_PORTS*NUM_CLASSES-1:0];
      for (int i = 0; i < NUM_PORTS; i++) begin
        row     = slot * NUM_PORTS + i;
        arrival = arrival_mem[row];
        if (arrival[0] && !arrival[3]) begin
          j = int'(arrival[15:8]);
          c = int'(arrival[2:1]);
          stamp_q[i][j][c].push_back(TS_W'(slot));
          enq_valid[i]  = 1'b1;
          enq_output[i] = PORT_W'(j);
        end
        if (pick_valid[i]) begin
          deq_valid[i]  = 1'b1;
          deq_output[i] = PORT_W'(pick_output[i]);
          // A flush after the class pick leaves the grant without its cell
          if (pick_class[i] < 0 || stamp_q[i][pick_output[i]][pick_class[i]].size() == 0) begin
            deq_null[i] = 1'b1;
            null_dequeues++;
          end else begin
            void'(stamp_q[i][pick_output[i]][pick_class[i]].pop_front());
          end
          pick_valid[i] = 0;
        end
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (enq_valid[i]) enq_head_ts[i] = head_ts(i, int'(enq_output[i]), slot);
        if (deq_valid[i]) deq_head_ts[i] = head_ts(i, int'(deq_output[i]), slot);
        expected_event = qevt_mem[slot * NUM_PORTS + i];
        if (enq_valid[i] != expected_event[0] || deq_valid[i] != expected_event[32]
            || (enq_valid[i] && ({enq_output[i], enq_head_ts[i]}
                                 != {PORT_W'(expected_event[15:8]), expected_event[31:16]}))
            || (deq_valid[i] && ({deq_null[i], deq_output[i], deq_head_ts[i]}
                                 != {expected_event[33], PORT_W'(expected_event[47:40]),
                                     expected_event[63:48]})))
          env_fail($sformatf("slot %0d input %0d queue event %h %h %h / %h %h %h %h, model %h",
                             slot, i, enq_valid[i], enq_output[i], enq_head_ts[i], deq_valid[i],
                             deq_null[i], deq_output[i], deq_head_ts[i], expected_event));
      end

      // Flushes from the vectors, after the head timestamps of the slot
      for (int i = 0; i < NUM_PORTS; i++) begin
        expected_event = qevt_mem[slot * NUM_PORTS + i];
        if (expected_event[64]) begin
          j     = int'(expected_event[79:72]);
          cells = 0;
          for (c = 0; c < NUM_CLASSES; c++) begin
            cells += stamp_q[i][j][c].size();
            stamp_q[i][j][c].delete();
          end
          if (cells == 0)
            env_fail($sformatf("slot %0d input %0d flush of empty edge to %0d", slot, i, j));
          flush_valid[i]  = 1'b1;
          flush_output[i] = PORT_W'(j);
          flush_events++;
        end
      end

      // Eligible counts after the events and flushes
      for (int i = 0; i < NUM_PORTS; i++) begin
        elig_now[i] = elig_mem[slot * NUM_PORTS + i][NUM_PORTS*ELIGIBLE_W-1:0];
        for (int o = 0; o < NUM_PORTS; o++)
          if (int'(elig_now[i][o]) != eligible_count(i, o))
            env_fail($sformatf("slot %0d edge (%0d, %0d) eligible count %0d, model %0d", slot, i,
                               o, eligible_count(i, o), elig_now[i][o]));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Outputs of one cycle, checked in its second half
  // --------------------------------------------------------------------------
  task automatic check_cycle(int cycle);
    int          phase;
    int          slot;
    int          row;
    logic [15:0] expected;
    logic [255:0] summary;
    logic [127:0] detail;
    logic [15:0]  expected_sum;
    logic [7:0]   expected_output;
    bit          match_now;
    bit          match_next;
    bit          select_ok;
    bit          select_any;
    grant_kind_e expected_kind;
    int          k;
    int          j;
    bit          rising;
    logic [3:0]  picked;

    phase = cycle % SLOT_CYCLES;
    slot  = cycle / SLOT_CYCLES;

    for (int o = 0; o < NUM_PORTS; o++) if (no_credit[o]) no_credit_seen[o]++;

    // Snapshot k throughout slot k
    match_now  = 1;
    match_next = (slot + 1 < slots);
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (obs_if.snapshot[i] != snapshot_mem[slot * NUM_PORTS + i]) match_now = 0;
      if (match_next && obs_if.snapshot[i] != snapshot_mem[(slot + 1) * NUM_PORTS + i])
        match_next = 0;
    end
    if (!match_now) begin
      for (int i = 0; i < NUM_PORTS; i++)
        if (obs_if.snapshot[i] != snapshot_mem[slot * NUM_PORTS + i])
          fail($sformatf("slot %0d phase %0d snapshot row %0d: %h, expected %h", slot, phase, i,
                         obs_if.snapshot[i], snapshot_mem[slot * NUM_PORTS + i]));
      if (match_next && snap_seen[slot + 1] < 0) snap_seen[slot + 1] = cycle_total;
    end else if (snap_seen[slot] < 0) begin
      snap_seen[slot] = cycle_total;
    end

    // Computation results
    if (obs_if.result_valid) begin
      k = result_count;
      result_count++;
      results_this_slot++;
      if (k > slot) fail($sformatf("slot %0d: result of computation %0d before its snapshot",
                                   slot, k));
      if (k < slots) begin
        summary = compute_mem[k];
        checked_results++;
        for (int c = 0; c < NUM_CANDIDATES; c++) begin
          expected_sum = summary[16*c+16 +: 16];
          if (obs_if.candidate_sum[c] != SUM_W'(expected_sum))
            fail($sformatf("computation %0d sum of candidate %0d: %0d, expected %0d", k, c,
                           obs_if.candidate_sum[c], expected_sum));
        end
        if (obs_if.chosen_index != summary[7:0])
          fail($sformatf("computation %0d chosen index %0d, expected %0d", k,
                         obs_if.chosen_index, summary[7:0]));
        if (int'(summary[7:0]) < NUM_CANDIDATES && obs_if.chosen_index == summary[7:0]) begin
          wins[int'(summary[7:0])]++;
          if (summary[7:0] != 0 && int'(summary[7:0]) < RANDOM_INDEX) searcher_wins++;
        end
        for (int i = 0; i < NUM_PORTS; i++) begin
          detail = compute_row_mem[k * NUM_PORTS + i];
          for (int c = 0; c < NUM_CANDIDATES; c++) begin
            expected_output = detail[8*c+32 +: 8];
            if (obs_if.candidate[c][i] != PORT_W'(expected_output))
              fail($sformatf("computation %0d candidate %0d input %0d: %0d, expected %0d", k, c,
                             i, obs_if.candidate[c][i], expected_output));
          end
          if (obs_if.chosen[i] != PORT_W'(detail[7:0]))
            fail($sformatf("computation %0d chosen input %0d: %0d, expected %0d", k, i,
                           obs_if.chosen[i], detail[7:0]));
          if (obs_if.corrected_valid[i] != detail[8])
            fail($sformatf("computation %0d corrected valid input %0d: %0b, expected %0b", k, i,
                           obs_if.corrected_valid[i], detail[8]));
          else if ((obs_if.corrected_output[i] != PORT_W'(detail[23:16])
                                 || obs_if.corrected_weight[i] != detail[31:24]))
            fail($sformatf("computation %0d corrected edge input %0d: %0d weight %0d, expected %0d weight %0d",
                           k, i, obs_if.corrected_output[i], obs_if.corrected_weight[i],
                           detail[23:16], detail[31:24]));
        end
      end
    end

    // Grants in phase 6, then the class pick
    if (phase == int'(PHASE_EVENT)) begin
      if (slot >= 1 && result_count < slot)
        fail($sformatf("slot %0d: grants presented before the result of computation %0d",
                       slot, slot - 1));
      checked_grants++;
      for (int i = 0; i < NUM_PORTS; i++) begin
        row           = slot * NUM_PORTS + i;
        expected      = grant_mem[row];
        expected_kind = grant_kind_e'(expected[9:8]);
        if (grant_kind[i] != expected_kind
            || (expected_kind == GRANT_UNICAST && grant_output[i] != PORT_W'(expected[7:0]))
            || (expected_kind == GRANT_MULTICAST && grant_free[i] != expected[12])
            || grant_class[i] != expected[14:13])
          fail($sformatf({"slot %0d input %0d grant %s to %0d free %0b class %0d, ",
                          "expected %s to %0d free %0b class %0d"},
                         slot, i, grant_kind[i].name(), grant_output[i], grant_free[i],
                         grant_class[i], expected_kind.name(), expected[7:0], expected[12],
                         expected[14:13]));
        if (expected_kind == GRANT_MULTICAST) multicast_grants++;
        if (expected_kind == GRANT_RELEASE) release_grants++;
        if (grant_kind[i] == GRANT_UNICAST) begin
          j              = int'(grant_output[i]);
          pick_valid[i]  = 1;
          pick_output[i] = j;
          pick_class[i]  = pick(i, j, cfg_if.class_weight);
          if (blocked_now[j] != '0) blocked_grants++;
          if (pick_class[i] < 0 && edge_cells(i, j) != 0) begin
            blocked_nulls++;
            rising = 0;
            for (int c = 0; c < NUM_CLASSES; c++)
              if (blocked_now[j][c] && !blocked_older[j][c] && stamp_q[i][j][c].size() != 0)
                rising = 1;
            if (!rising)
              fail($sformatf("slot %0d input %0d: grant to %0d finds only classes blocked two slots before",
                             slot, i, j));
          end
          picked = pick_mem[row];
          if (expected_kind == GRANT_UNICAST && grant_output[i] == PORT_W'(expected[7:0])
              && (!picked[0] || picked[3] != (pick_class[i] < 0)
                  || (pick_class[i] >= 0 && int'(picked[2:1]) != pick_class[i])))
            env_fail($sformatf("slot %0d input %0d class pick %0d, model %h", slot, i,
                               pick_class[i], picked));
        end
      end
    end

    // Crossbar selects in phase 0
    if (phase == int'(PHASE_SELECT)) begin
      select_ok  = 1;
      select_any = 0;
      for (int o = 0; o < NUM_PORTS; o++) begin
        expected = xsel_mem[slot * NUM_PORTS + o];
        egress_arrival[o] = xsel_if.valid[o];
        if (xsel_if.valid[o] != expected[8]
            || (expected[8] && xsel_if.input_port[o] != PORT_W'(expected[7:0]))) begin
          select_ok = 0;
          fail($sformatf("slot %0d output %0d select %0b from %0d, expected %0b from %0d", slot,
                         o, xsel_if.valid[o], xsel_if.input_port[o], expected[8],
                         expected[7:0]));
        end
        if (expected[8]) select_any = 1;
      end
      if (slot >= 3 && select_ok && select_any && snap_seen[slot - 3] >= 0) begin
        latency_count++;
        if (int'(cycle_total - snap_seen[slot - 3]) < latency_min)
          latency_min = int'(cycle_total - snap_seen[slot - 3]);
        if (int'(cycle_total - snap_seen[slot - 3]) > latency_max)
          latency_max = int'(cycle_total - snap_seen[slot - 3]);
      end
    end

    // End of slot: rate check and egress arrivals
    if (phase == SLOT_CYCLES - 1) begin
      if (slot >= 1 && results_this_slot != 1)
        fail($sformatf("slot %0d: %0d results, expected one", slot, results_this_slot));
      results_this_slot = 0;
      for (int o = 0; o < NUM_PORTS; o++) begin
        if (egress_arrival[o]) egress_count[o]++;
        egress_arrival[o] = 0;
        if (egress_count[o] > EGR_FIFO_CELLS)
          fail($sformatf("slot %0d output %0d egress FIFO holds %0d cells", slot, o,
                         egress_count[o]));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Clock and watchdog
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  always @(posedge clk) begin
    cycle_total <= cycle_total + 1;
    if (cycle_total > longint'(2 * (slots + 64) * SLOT_CYCLES + 1000))
      $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycle_total);
  end

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  task automatic apply_reset();
    int length;
    length = 2 + int'($urandom_range(0, 8));
    rst_n  = 1'b0;
    drive_reset_values();
    repeat (length) @(posedge clk);
    #1;
    environment_reset();
  endtask

  task automatic run_from_reset(int cycles);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      rst_n = 1'b1;
      drive_cycle(cycle);
      @(negedge clk);
      check_cycle(cycle);
      @(posedge clk);
      #1;
    end
  endtask

  initial begin
    int limit;
    rst_n       = 1'b0;
    cycle_total = 0;
    errors      = 0;
    env_errors  = 0;
    checked_results = 0;
    checked_grants  = 0;
    multicast_grants = 0;
    release_grants   = 0;
    flush_events     = 0;
    null_dequeues    = 0;
    blocked_nulls    = 0;
    blocked_grants   = 0;
    latency_min   = 1 << 30;
    latency_max   = -1;
    latency_count = 0;
    searcher_wins = 0;
    for (int c = 0; c < NUM_CANDIDATES; c++) wins[c] = 0;
    begin
      if (!$value$plusargs("seed=%d", tb_seed)) tb_seed = 1;
      void'($urandom(tb_seed));
      if (!$value$plusargs("vecdir=%s", vector_dir))
        $fatal(1, "TEST FAILED: no +vecdir given");
      meta_mem[0] = 'x;
      $readmemh({vector_dir, "/meta.hex"}, meta_mem);
      if ($isunknown(meta_mem[0]) || meta_mem[0] != NUM_PORTS)
        $fatal(1, "TEST FAILED: vectors %s are not for %0d ports", vector_dir, NUM_PORTS);
      if ($isunknown(meta_mem[2]) || meta_mem[2] != NUM_CANDIDATES)
        $fatal(1, "TEST FAILED: vectors %s carry %0d candidates, the testbench %0d", vector_dir,
               meta_mem[2], NUM_CANDIDATES);
      if (!$value$plusargs("min_searcher_wins=%d", min_searcher_wins)) min_searcher_wins = 0;
      if (!$value$plusargs("min_null_dequeues=%d", min_null_dequeues)) min_null_dequeues = 0;
      if (!$value$plusargs("min_release_grants=%d", min_release_grants)) min_release_grants = 0;
      if (!$value$plusargs("min_blocked_nulls=%d", min_blocked_nulls)) min_blocked_nulls = 0;
      slots = int'(meta_mem[1]);
      if (slots > MAX_SLOTS || slots < 8)
        $fatal(1, "TEST FAILED: %0d slots outside the testbench range", slots);
      if ($value$plusargs("slots=%d", limit) && limit < slots) slots = limit;
      if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
      valid_noise = $test$plusargs("valid_noise");
      if (!$value$plusargs("reset_phase=%d", reset_phase)) reset_phase = 0;
      reset_phase = reset_phase % SLOT_CYCLES;
      compute_row_mem[slots * NUM_PORTS - 1] = '1;
      grant_mem[slots * NUM_PORTS - 1]       = '1;
      mchead_mem[slots * NUM_PORTS - 1]      = '1;
      elig_mem[slots * NUM_PORTS - 1]        = '1;
      pick_mem[slots * NUM_PORTS - 1]        = '1;
      block_mem[slots - 1]                   = '1;
      $readmemh({vector_dir, "/config.hex"}, config_mem);
      $readmemh({vector_dir, "/arrivals.hex"}, arrival_mem);
      $readmemh({vector_dir, "/qevt.hex"}, qevt_mem);
      $readmemh({vector_dir, "/egress.hex"}, egress_mem);
      $readmemh({vector_dir, "/grant.hex"}, grant_mem);
      $readmemh({vector_dir, "/xsel.hex"}, xsel_mem);
      $readmemh({vector_dir, "/mchead.hex"}, mchead_mem);
      $readmemh({vector_dir, "/snapshot.hex"}, snapshot_mem);
      $readmemh({vector_dir, "/compute.hex"}, compute_mem);
      $readmemh({vector_dir, "/compute_row.hex"}, compute_row_mem);
      $readmemh({vector_dir, "/block.hex"}, block_mem);
      $readmemh({vector_dir, "/elig.hex"}, elig_mem);
      $readmemh({vector_dir, "/pick.hex"}, pick_mem);
      // Below 64 ports a line of eligible counts never fills its word
      if (compute_row_mem[slots * NUM_PORTS - 1] == '1 || grant_mem[slots * NUM_PORTS - 1] == '1
          || mchead_mem[slots * NUM_PORTS - 1] == '1 || pick_mem[slots * NUM_PORTS - 1] == '1
          || block_mem[slots - 1] == '1
          || (NUM_PORTS < 64 && elig_mem[slots * NUM_PORTS - 1] == '1))
        $fatal(1, "TEST FAILED: vector files of %s are short", vector_dir);

      drive_reset_values();
      @(posedge clk);
      #1;
      apply_reset();
      if (reset_at > 0 && reset_at < slots) begin
        run_from_reset(reset_at * SLOT_CYCLES + reset_phase);
        $display("reset in phase %0d of slot %0d", reset_phase, reset_at);
        apply_reset();
      end
      run_from_reset(slots * SLOT_CYCLES);

      if (result_count < slots - 1)
        fail($sformatf("%0d results in %0d slots", result_count, slots));
      if (latency_count == 0) fail("no computation reached a crossbar select");
      $display("ports %0d slots %0d: %0d results and %0d grant sets checked", NUM_PORTS, slots,
               checked_results, checked_grants);
      $display("snapshot to crossbar select: %0d to %0d cycles over %0d computations",
               latency_min, latency_max, latency_count);
      $display("computations won: held %0d, searchers %0d, random %0d, greedy %0d", wins[0],
               searcher_wins, wins[RANDOM_INDEX], wins[GREEDY_INDEX]);
      $display("multicast grants %0d, release grants %0d", multicast_grants, release_grants);
      $display("flush events %0d, null dequeues %0d", flush_events, null_dequeues);
      $display("grants to outputs with a blocked class %0d, null cells of blocked classes %0d",
               blocked_grants, blocked_nulls);
      for (int o = 0; o < NUM_PORTS; o++)
        if (no_credit_seen[o] < no_credit_last[o] || no_credit_seen[o] > no_credit_model[o])
          fail($sformatf("output %0d: %0d no-credit events, expected %0d to %0d", o,
                         no_credit_seen[o], no_credit_last[o], no_credit_model[o]));
      if (searcher_wins < min_searcher_wins)
        fail($sformatf("%0d computations won by a searcher, the run needs %0d", searcher_wins,
                       min_searcher_wins));
      if (null_dequeues < min_null_dequeues)
        fail($sformatf("%0d null dequeues, the run needs %0d", null_dequeues, min_null_dequeues));
      if (blocked_nulls < min_blocked_nulls)
        fail($sformatf("%0d null cells of blocked classes, the run needs %0d", blocked_nulls,
                       min_blocked_nulls));
      if (release_grants < min_release_grants)
        fail($sformatf("%0d release grants, the run needs %0d", release_grants,
                       min_release_grants));
      if (latency_count > 0 && (latency_min != 24 || latency_max != 24))
        fail($sformatf("snapshot to select latency %0d to %0d cycles, expected 24",
                       latency_min, latency_max));
      if (errors == 0) begin
        $display("TEST PASSED");
        $finish;
      end else begin
        $fatal(1, "TEST FAILED with %0d errors (%0d in the environment)", errors, env_errors);
      end
    end
  end

endmodule
