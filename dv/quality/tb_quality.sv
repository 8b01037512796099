// ============================================================================
// tb_quality.sv : slot-level throughput and matching quality harness
// ============================================================================

module tb_quality #(
  parameter int NUM_PORTS     = 64,
  parameter int NUM_SEARCHERS = 8,
  parameter int NUM_CELLS     = 1024
);
  import mps_pkg::*;

  localparam int PORT_W         = $clog2(NUM_PORTS);
  localparam int NUM_CANDIDATES = NUM_SEARCHERS + 3;
  localparam int HALF_PERIOD    = 5;
  localparam int CREDIT_PHASE   = 2;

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

  assign block_if.blocked = '0;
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

  // No multicast heads in this harness
  for (genvar h = 0; h < NUM_PORTS; h++) begin : g_mchead
    assign mchead_if[h].valid  = '0;
    assign mchead_if[h].fanout = '0;
    assign mchead_if[h].ts     = '0;
  end

  logic [NUM_PORTS-1:0]             enq_valid;
  logic [NUM_PORTS-1:0][PORT_W-1:0] enq_output;
  logic [NUM_PORTS-1:0][TS_W-1:0]   enq_head_ts;
  logic [NUM_PORTS-1:0]             deq_valid;
  logic [NUM_PORTS-1:0][PORT_W-1:0] deq_output;
  logic [NUM_PORTS-1:0][TS_W-1:0]   deq_head_ts;
  logic [NUM_PORTS-1:0]             credit_ret;
  grant_kind_e                      grant_kind   [NUM_PORTS];
  logic [PORT_W-1:0]                grant_output [NUM_PORTS];
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][ELIG_W-1:0] elig;

  for (genvar g = 0; g < NUM_PORTS; g++) begin : g_port
    assign qevt_if[g].enq_valid   = enq_valid[g];
    assign qevt_if[g].enq_output  = enq_output[g];
    assign qevt_if[g].enq_head_ts = enq_head_ts[g];
    assign qevt_if[g].deq_valid   = deq_valid[g];
    assign qevt_if[g].deq_null    = 1'b0;
    assign qevt_if[g].deq_output  = deq_output[g];
    assign qevt_if[g].deq_head_ts = deq_head_ts[g];
    assign qevt_if[g].flush_valid  = 1'b0;
    assign qevt_if[g].flush_output = '0;
    assign qevt_if[g].elig        = elig[g];
    assign credit_if[g].ret       = credit_ret[g];
    assign grant_kind[g]          = grant_if[g].kind;
    assign grant_output[g]        = grant_if[g].output_port;
  end

  // --------------------------------------------------------------------------
  // Queues and counters
  // --------------------------------------------------------------------------
  logic [TS_W-1:0] stamp_q [NUM_PORTS][NUM_PORTS][$];
  int              stored         [NUM_PORTS];
  bit              pending_valid  [NUM_PORTS];
  int              pending_output [NUM_PORTS];
  bit              arrived        [NUM_PORTS];
  bit              returning      [NUM_PORTS];

  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][WEIGHT_W-1:0] snapshot_ring [4];

  longint unsigned rng_state;
  longint          arrival_threshold;
  longint          diagonal_threshold;
  real             load;
  string           traffic;
  string           out_dir;
  int              slots;
  int unsigned     seed;
  int              result_count;
  int              offered_slot;
  int              accepted_slot;
  int              served_slot;
  int              grants_slot;
  int              matrix_fd;
  int              compute_fd;
  int              slot_fd;
  longint          cycle_total;

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic logic [TS_W-1:0] head_ts(int i, int j);
    return stamp_q[i][j].size() != 0 ? stamp_q[i][j][0] : '0;
  endfunction

  // --------------------------------------------------------------------------
  // One cycle
  // --------------------------------------------------------------------------
  task automatic drive_cycle(int cycle);
    int phase;
    int slot;
    int j;
    phase = cycle % SLOT_CYCLES;
    slot  = cycle / SLOT_CYCLES;
    slot_if.phase = PHASE_W'(phase);
    slot_if.slot  = TS_W'(slot);

    for (int o = 0; o < NUM_PORTS; o++) credit_ret[o] = (phase == CREDIT_PHASE) && returning[o];

    enq_valid = '0;
    deq_valid = '0;
    if (phase == int'(PHASE_EVENT)) begin
      offered_slot  = 0;
      accepted_slot = 0;
      served_slot   = 0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (longint'(next_random()) < arrival_threshold) begin
          if (traffic == "diagonal")
            j = (longint'(next_random()) < diagonal_threshold) ? i : (i + 1) % NUM_PORTS;
          else
            j = int'(next_random() % NUM_PORTS);
          offered_slot++;
          if (stored[i] < NUM_CELLS) begin
            accepted_slot++;
            stored[i]++;
            stamp_q[i][j].push_back(TS_W'(slot));
            enq_valid[i]  = 1'b1;
            enq_output[i] = PORT_W'(j);
          end
        end
        if (pending_valid[i]) begin
          void'(stamp_q[i][pending_output[i]].pop_front());
          stored[i]--;
          served_slot++;
          deq_valid[i]     = 1'b1;
          deq_output[i]    = PORT_W'(pending_output[i]);
          pending_valid[i] = 0;
        end
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        enq_head_ts[i] = head_ts(i, int'(enq_output[i]));
        deq_head_ts[i] = head_ts(i, int'(deq_output[i]));
      end

      // Eligible counts after the events, with no class blocked
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int o = 0; o < NUM_PORTS; o++) begin
          elig[i][o] = ELIG_W'((stamp_q[i][o].size() < ELIG_MAX) ? stamp_q[i][o].size() : ELIG_MAX);
        end
      end
    end
  endtask

  task automatic dump_result();
    logic [NUM_PORTS-1:0][NUM_PORTS-1:0][WEIGHT_W-1:0] matrix;
    logic [31:0] word;
    int k;
    k = result_count;
    result_count++;
    if (k >= slots) return;
    matrix = snapshot_ring[k % 4];
    for (int i = 0; i < NUM_PORTS; i++)
      if (obs_if.corrected_valid[i]) matrix[i][obs_if.corrected_output[i]] = obs_if.corrected_weight[i];
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int w = 0; w < NUM_PORTS / 4; w++) begin
        word = {matrix[i][4*w+3], matrix[i][4*w+2], matrix[i][4*w+1], matrix[i][4*w]};
        $fwrite(matrix_fd, "%u", word);
      end
    end
    $fwrite(compute_fd, "%0d", k);
    for (int c = 0; c < NUM_CANDIDATES; c++) $fwrite(compute_fd, " %0d", obs_if.candidate_sum[c]);
    $fwrite(compute_fd, " %0d", obs_if.chosen_index);
    for (int i = 0; i < NUM_PORTS; i++) $fwrite(compute_fd, " %0d", obs_if.chosen[i]);
    $fwrite(compute_fd, "\n");
  endtask

  task automatic check_cycle(int cycle);
    int phase;
    int slot;
    int occupancy;
    phase = cycle % SLOT_CYCLES;
    slot  = cycle / SLOT_CYCLES;

    if (phase == 0) begin
      snapshot_ring[slot % 4] = obs_if.snapshot;
      for (int o = 0; o < NUM_PORTS; o++) begin
        returning[o] = arrived[o];
        arrived[o]   = xsel_if.valid[o];
      end
    end
    if (obs_if.result_valid) dump_result();
    if (phase == int'(PHASE_EVENT)) begin
      grants_slot = 0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (grant_kind[i] == GRANT_UNICAST) begin
          pending_valid[i]  = 1;
          pending_output[i] = int'(grant_output[i]);
          grants_slot++;
        end
      end
    end
    if (phase == SLOT_CYCLES - 1) begin
      occupancy = 0;
      for (int i = 0; i < NUM_PORTS; i++) occupancy += stored[i];
      $fwrite(slot_fd, "%0d %0d %0d %0d %0d %0d\n", slot, offered_slot, accepted_slot,
              served_slot, grants_slot, occupancy);
    end
  endtask

  // --------------------------------------------------------------------------
  // Clock, watchdog and run
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  always @(posedge clk) begin
    cycle_total <= cycle_total + 1;
    if (cycle_total > longint'(slots + 100) * SLOT_CYCLES)
      $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycle_total);
  end

  initial begin
    cycle_total  = 0;
    result_count = 0;
    slots        = 20000;
    if (!$value$plusargs("traffic=%s", traffic)) traffic = "diagonal";
    if (!$value$plusargs("load=%f", load)) load = 0.95;
    if (!$value$plusargs("slots=%d", slots)) slots = 20000;
    if (!$value$plusargs("seed=%d", seed)) seed = 7;
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    if (traffic != "diagonal" && traffic != "uniform")
      $fatal(1, "TEST FAILED: traffic %s is neither uniform nor diagonal", traffic);
    rng_state          = {32'h6A09E667, seed} ^ 64'h9E3779B97F4A7C15;
    arrival_threshold  = longint'(load * 4294967296.0);
    diagonal_threshold = longint'(4294967296.0 * 2.0 / 3.0);
    for (int i = 0; i < NUM_PORTS; i++) begin
      stored[i]        = 0;
      pending_valid[i] = 0;
      pending_output[i] = 0;
      arrived[i]       = 0;
      returning[i]     = 0;
      enq_output[i]    = '0;
      deq_output[i]    = '0;
    end

    matrix_fd  = $fopen({out_dir, "/matrices.bin"}, "wb");
    compute_fd = $fopen({out_dir, "/compute.txt"}, "w");
    slot_fd    = $fopen({out_dir, "/slots.txt"}, "w");
    if (matrix_fd == 0 || compute_fd == 0 || slot_fd == 0)
      $fatal(1, "TEST FAILED: cannot write to %s", out_dir);
    $fwrite(compute_fd, "# ports %0d slots %0d load %f traffic %s seed %0d candidates %0d\n",
            NUM_PORTS, slots, load, traffic, seed, NUM_CANDIDATES);

    rst_n                   = 1'b0;
    slot_if.phase           = '0;
    slot_if.slot            = '0;
    cfg_if.input_enable     = '1;
    cfg_if.output_enable    = '1;
    cfg_if.class_weight     = 16'h1111;
    cfg_if.weight_mode      = WEIGHT_QUEUE_LENGTH;
    cfg_if.age_threshold    = 16'h0400;
    cfg_if.age_boost        = 8'h40;
    cfg_if.mc_age_threshold = 16'h0400;
    cfg_if.pack_timeout     = 16'h0040;
    cfg_if.rnd_seed         = 32'h2545F491;
    cfg_if.search_seed      = 32'h9E3779B9;
    cfg_if.seed_load        = 1'b0;
    enq_valid               = '0;
    deq_valid               = '0;
    elig                    = '0;
    credit_ret              = '0;
    repeat (4) @(posedge clk);
    #1;

    for (int cycle = 0; cycle < slots * SLOT_CYCLES; cycle++) begin
      rst_n = 1'b1;
      drive_cycle(cycle);
      @(negedge clk);
      check_cycle(cycle);
      @(posedge clk);
      #1;
    end

    $fclose(matrix_fd);
    $fclose(compute_fd);
    $fclose(slot_fd);
    $display("%0d slots, %0d computations dumped to %s", slots, result_count, out_dir);
    $display("TEST PASSED");
    $finish;
  end

endmodule
