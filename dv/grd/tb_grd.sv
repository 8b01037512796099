// ============================================================================
// tb_grd.sv : greedy candidate against a reference of the round
// ============================================================================

module tb_grd #(
  parameter int NUM_PORTS = 16
);
  import mps_pkg::*;

  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int HALF_PERIOD = 5;
  localparam int MAX_REPORTS = 20;

  localparam logic [PHASE_W-1:0] PHASE_RESULT = 3'd7;
  localparam logic [PHASE_W-1:0] PHASE_LAST = 3'd7;

  // Snapshot kinds, one per slot in turn, the last ones at random
  typedef enum int {
    KIND_ZERO,
    KIND_WIDE,
    KIND_SPARSE,
    KIND_TIES,
    KIND_HEAVY_COLUMN,
    KIND_FULL_ROWS,
    KIND_EQUAL,
    KIND_ONE_ROW,
    KIND_DIAGONAL,
    KIND_PERMUTATION,
    NUM_KINDS
  } kind_e;

  typedef int unsigned matrix_t[NUM_PORTS][NUM_PORTS];
  typedef int perm_t[NUM_PORTS];

  // --------------------------------------------------------------------------
  // Clock, slot timer and the unit under test
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;

  always #HALF_PERIOD clk = ~clk;

  mps_slot_if slot_if ();
  mps_snap_if #(.NUM_PORTS(NUM_PORTS)) snap_if ();
  mps_match_if #(.NUM_PORTS(NUM_PORTS)) greedy_if ();

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_if.phase <= '0;
      slot_if.slot  <= '0;
    end else begin
      slot_if.phase <= slot_if.phase + 3'd1;
      if (slot_if.phase == PHASE_LAST) begin
        slot_if.slot <= slot_if.slot + 1'b1;
      end
    end
  end

  assign snap_if.avail_nonzero = '0;

  mps_grd #(
    .NUM_PORTS(NUM_PORTS)
  ) dut (
    .clk   (clk),
    .rst_n (rst_n),
    .slot  (slot_if),
    .snap  (snap_if),
    .greedy(greedy_if)
  );

  // --------------------------------------------------------------------------
  // Reference of the request-grant round and the completion
  // --------------------------------------------------------------------------
  int tie_requests;
  int tie_grants;
  int conflicts;
  int completions;
  int full_matches;

  function automatic void reference(input matrix_t weight, output perm_t result);
    int request[NUM_PORTS];
    int grant[NUM_PORTS];
    int matched_to[NUM_PORTS];
    bit output_taken[NUM_PORTS];
    int unmatched;
    int next_output;

    // Request: heaviest edge, lowest output first
    for (int i = 0; i < NUM_PORTS; i++) begin
      int unsigned best;
      int count;
      best       = 0;
      request[i] = -1;
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (weight[i][j] > best) begin
          best       = weight[i][j];
          request[i] = j;
        end
      end
      count = 0;
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (best > 0 && weight[i][j] == best) count++;
      end
      if (count > 1) tie_requests++;
    end

    // Grant: heaviest requester, lowest input first
    for (int j = 0; j < NUM_PORTS; j++) begin
      int unsigned best;
      int count;
      int heaviest;
      best     = 0;
      grant[j] = -1;
      count    = 0;
      heaviest = 0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (request[i] == j) begin
          count++;
          if (weight[i][j] > best) begin
            best     = weight[i][j];
            grant[j] = i;
          end
        end
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (request[i] == j && weight[i][j] == best) heaviest++;
      end
      if (count > 1) conflicts++;
      if (heaviest > 1) tie_grants++;
    end

    for (int i = 0; i < NUM_PORTS; i++) matched_to[i] = -1;
    for (int j = 0; j < NUM_PORTS; j++) begin
      output_taken[j] = (grant[j] >= 0);
      if (grant[j] >= 0) matched_to[grant[j]] = j;
    end

    // Completion: unmatched inputs and free outputs paired in index order
    unmatched   = 0;
    next_output = 0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (matched_to[i] < 0) begin
        while (output_taken[next_output]) next_output++;
        matched_to[i] = next_output;
        next_output++;
        unmatched++;
      end
    end
    if (unmatched > 0 && unmatched < NUM_PORTS) completions++;
    if (unmatched == 0) full_matches++;
    result = matched_to;
  endfunction

  // --------------------------------------------------------------------------
  // Snapshots
  // --------------------------------------------------------------------------
  function automatic int unsigned draw(input int unsigned low, input int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic void make_snapshot(input kind_e kind, output matrix_t weight);
    int column;
    int row;
    int unsigned level;
    int shuffle[NUM_PORTS];
    for (int i = 0; i < NUM_PORTS; i++) shuffle[i] = i;
    shuffle.shuffle();
    column = int'(draw(0, NUM_PORTS - 1));
    row    = int'(draw(0, NUM_PORTS - 1));
    level  = draw(1, 255);
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        case (kind)
          KIND_ZERO:         weight[i][j] = 0;
          KIND_WIDE:         weight[i][j] = draw(0, 255);
          KIND_SPARSE:       weight[i][j] = (draw(0, 7) == 0) ? draw(1, 255) : 0;
          KIND_TIES:         weight[i][j] = draw(0, 2);
          KIND_HEAVY_COLUMN: weight[i][j] = (j == column) ? draw(200, 201) : draw(0, 199);
          KIND_FULL_ROWS:    weight[i][j] = draw(1, 255);
          KIND_EQUAL:        weight[i][j] = level;
          KIND_ONE_ROW:      weight[i][j] = (i == row) ? draw(0, 255) : 0;
          KIND_PERMUTATION:  weight[i][j] = (j == shuffle[i]) ? draw(64, 255) : draw(0, 63);
          KIND_DIAGONAL: begin
            if (j == i) weight[i][j] = draw(100, 255);
            else if (j == (i + 1) % NUM_PORTS) weight[i][j] = draw(100, 255);
            else weight[i][j] = draw(0, 3);
          end
          default: weight[i][j] = 0;
        endcase
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus and checks
  // --------------------------------------------------------------------------
  matrix_t snapshot;
  perm_t   expected;
  perm_t   held;
  int      errors;
  int      checks;
  int      hold_checks;
  int      kind_count[NUM_KINDS];
  int      slots;
  int      reset_slot;
  int      seed;
  int      slot_count;
  bit      held_valid;

  task automatic fail(input string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR: %s", text);
  endtask

  task automatic drive_snapshot(input matrix_t weight);
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        snap_if.weight[i][j] = WEIGHT_W'(weight[i][j]);
      end
    end
  endtask

  task automatic check_result(input int slot_index);
    perm_t model;
    reference(snapshot, model);
    checks++;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (int'(greedy_if.perm[i]) != model[i]) begin
        fail($sformatf("slot %0d input %0d: output %0d, expected %0d", slot_index, i,
                       greedy_if.perm[i], model[i]));
      end
    end
    held       = model;
    held_valid = 1'b1;
  endtask

  // Runs until count slots have ended, with a new snapshot loaded at the end
  // of every slot as the weight unit loads it
  task automatic run_slots(input int count);
    int ended;
    int phase;
    ended = 0;
    while (ended < count) begin
      @(negedge clk);
      phase = int'(slot_if.phase);
      if (greedy_if.valid != (phase == int'(PHASE_RESULT))) begin
        fail($sformatf("slot %0d phase %0d: valid %0b", slot_if.slot, phase, greedy_if.valid));
      end
      if (phase == int'(PHASE_RESULT)) begin
        check_result(int'(slot_if.slot));
      end else if (held_valid) begin
        hold_checks++;
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (int'(greedy_if.perm[i]) != held[i]) begin
            fail($sformatf("slot %0d phase %0d input %0d: output %0d changed from %0d",
                           slot_if.slot, phase, i, greedy_if.perm[i], held[i]));
          end
        end
      end
      if (phase == int'(PHASE_LAST)) begin
        kind_e kind;
        kind = (slot_count % 2 == 0) ? kind_e'((slot_count / 2) % NUM_KINDS)
                                     : kind_e'(draw(0, NUM_KINDS - 1));
        kind_count[kind]++;
        slot_count++;
        make_snapshot(kind, snapshot);
        @(posedge clk);
        #1;
        drive_snapshot(snapshot);
        ended++;
      end
    end
  endtask

  // Reset with a zero snapshot, as snapshot 0 is zero
  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        snapshot[i][j] = 0;
      end
    end
    drive_snapshot(snapshot);
    repeat (3) @(negedge clk);
    held_valid = 1'b0;
    rst_n      = 1'b1;
  endtask

  // The reset lands in the middle of a slot, with a snapshot that is not zero
  task automatic run_to_mid_slot();
    matrix_t weight;
    make_snapshot(KIND_WIDE, weight);
    repeat (3) @(negedge clk);
    drive_snapshot(weight);
  endtask

  initial begin
    errors      = 0;
    checks      = 0;
    hold_checks = 0;
    held_valid  = 1'b0;
    for (int kind = 0; kind < NUM_KINDS; kind++) kind_count[kind] = 0;
    slot_count  = 0;
    tie_requests = 0;
    tie_grants   = 0;
    conflicts    = 0;
    completions  = 0;
    full_matches = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("slots=%d", slots)) slots = 400;
    if (!$value$plusargs("reset_slot=%d", reset_slot)) reset_slot = 0;
    void'($urandom(seed));

    rst_n = 1'b0;
    apply_reset();
    if (reset_slot > 0 && reset_slot < slots) begin
      run_slots(reset_slot);
      run_to_mid_slot();
      apply_reset();
      $display("reset in phase 3 of slot %0d", reset_slot);
    end
    run_slots(slots);

    $display("ports %0d: %0d results and %0d held cycles checked", NUM_PORTS, checks, hold_checks);
    $display("request ties %0d, grant ties %0d, conflicts %0d, completions %0d, full matches %0d",
             tie_requests, tie_grants, conflicts, completions, full_matches);
    for (int kind = 0; kind < NUM_KINDS; kind++) begin
      if (kind_count[kind] == 0) fail($sformatf("snapshot kind %0d never driven", kind));
    end
    if (checks < slots - 1) fail($sformatf("%0d results checked in %0d slots", checks, slots));
    if (tie_requests == 0 || tie_grants == 0 || conflicts == 0 || completions == 0
        || full_matches == 0) begin
      fail("a case of the round was never reached");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
