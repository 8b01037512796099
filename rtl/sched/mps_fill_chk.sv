// ============================================================================
// mps_fill_chk.sv : grant, credit and select assertions of mps_fill
// ============================================================================

module mps_fill_chk
  import mps_pkg::*;
#(
  parameter int NUM_PORTS = 16,
  parameter int RETURN_W = 3,
  parameter int GIF_W = 2,
  localparam int PORT_W = $clog2(NUM_PORTS)
) (
  input logic                                                     clk,
  input logic                                                     rst_n,
  input logic        [  PHASE_W-1:0]                              phase,
  input logic        [     TS_W-1:0]                              slot_count,
  input logic                                                     ledger_update,
  input logic        [NUM_PORTS-1:0]                              age_row,
  input logic        [NUM_PORTS-1:0]                              nominate_row,
  input logic        [NUM_PORTS-1:0]                              load_row,
  input logic        [NUM_PORTS-1:0]                              reserve_row,
  input logic        [NUM_PORTS-1:0]                              request_row,
  input logic        [NUM_PORTS-1:0]                              round_row,
  input logic        [NUM_PORTS-1:0]                              accept_row,
  input logic        [NUM_PORTS-1:0]                              ledger_row,
  input logic        [     TS_W-1:0]                              stamp,
  input logic        [NUM_PORTS-1:0]                              input_enable,
  input logic        [NUM_PORTS-1:0]                              output_enable,
  input logic        [     TS_W-1:0]                              mc_age_threshold,
  input logic        [NUM_PORTS-1:0][  NUM_PORTS-1:0]             avail_nonzero,
  input logic        [NUM_PORTS-1:0][  NUM_PORTS-1:0][ELIG_W-1:0] elig,
  input logic        [NUM_PORTS-1:0][  NUM_PORTS-1:0][ GIF_W-1:0] gif,
  input logic        [NUM_PORTS-1:0][NUM_CLASSES-1:0]             blocked,
  input logic                                                     chosen_valid,
  input logic        [NUM_PORTS-1:0][     PORT_W-1:0]             chosen_perm,
  input logic        [NUM_PORTS-1:0][NUM_CLASSES-1:0]             head_valid,
  input logic        [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] head_fanout,
  input logic        [NUM_PORTS-1:0][NUM_CLASSES-1:0][     TS_W-1:0] head_ts,
  input logic        [NUM_PORTS-1:0]                              nominated,
  input logic        [NUM_PORTS-1:0][    CLASS_W-1:0]             nominee_class,
  input logic        [NUM_PORTS-1:0][    CLASS_W-1:0]             pointer_class,
  input logic        [NUM_PORTS-1:0][  NUM_PORTS-1:0]             residual,
  input logic        [NUM_PORTS-1:0]                              aged,
  input logic        [NUM_PORTS-1:0][  NUM_PORTS-1:0]             source_set,
  input grant_kind_e [NUM_PORTS-1:0]                              grant_kind,
  input logic        [NUM_PORTS-1:0][     PORT_W-1:0]             grant_output,
  input logic        [NUM_PORTS-1:0]                              grant_free,
  input logic        [NUM_PORTS-1:0][    CLASS_W-1:0]             grant_class,
  input logic        [NUM_PORTS-1:0]                              output_granted,
  input logic        [NUM_PORTS-1:0][     PORT_W-1:0]             output_source,
  input logic        [NUM_PORTS-1:0]                              issue_valid,
  input logic        [NUM_PORTS-1:0][     PORT_W-1:0]             issue_output,
  input logic        [NUM_PORTS-1:0]                              credit_nonzero,
  input logic        [NUM_PORTS-1:0][   CREDIT_W-1:0]             credit_q,
  input logic        [NUM_PORTS-1:0][   RETURN_W-1:0]             return_count_q,
  input logic        [NUM_PORTS-1:0]                              credit_return,
  input logic        [NUM_PORTS-1:0]                              no_credit,
  input logic        [NUM_PORTS-1:0]                              xsel_valid,
  input logic        [NUM_PORTS-1:0][     PORT_W-1:0]             xsel_input,
  input logic        [NUM_PORTS-1:0]                              credit_full,
  input logic        [NUM_PORTS-1:0][NUM_CLASSES-1:0]             loaded,
  input logic        [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] held_residual
);

  localparam int CREDIT_MAX = EGR_FIFO_CELLS;
  localparam logic [PHASE_W-1:0] PHASE_NOMINATE = 3'd0;
  localparam logic [PHASE_W-1:0] PHASE_LOAD = 3'd1;
  localparam logic [PHASE_W-1:0] PHASE_RESERVE = 3'd2;
  localparam logic [PHASE_W-1:0] PHASE_REQUEST = 3'd3;
  localparam logic [PHASE_W-1:0] PHASE_ROUND = 3'd4;
  localparam logic [PHASE_W-1:0] PHASE_ACCEPT = PHASE_EVENT - 1'b1;

  // --------------------------------------------------------------------------
  // Local copies of the slot timer
  // --------------------------------------------------------------------------
  logic event_phase;

  assign event_phase = (phase == PHASE_EVENT);

  phase_copies :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (ledger_update == event_phase)
    && (age_row == {NUM_PORTS{phase == PHASE_SNAPSHOT}})
    && (nominate_row == {NUM_PORTS{phase == PHASE_NOMINATE}})
    && (load_row == {NUM_PORTS{phase == PHASE_LOAD}})
    && (reserve_row == {NUM_PORTS{phase == PHASE_RESERVE}})
    && (request_row == {NUM_PORTS{phase == PHASE_REQUEST}})
    && (round_row == {NUM_PORTS{phase == PHASE_ROUND}})
    && (accept_row == {NUM_PORTS{phase == PHASE_ACCEPT}})
    && (ledger_row == {NUM_PORTS{event_phase}})
  )
  else $error("phase strobe copy differs from slot phase %0d", phase);

  stamp_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    stamp == slot_count + TS_W'(phase == PHASE_SNAPSHOT))
  else $error("slot count copy %0d differs from the slot timer's %0d", stamp, slot_count);

  // --------------------------------------------------------------------------
  // Reference state of the checker
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0]                  input_enable_s;
  logic [NUM_PORTS-1:0]                  output_enable_s;
  logic [     TS_W-1:0]                  mc_age_threshold_s;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] blocked_s;
  logic [NUM_PORTS-1:0][     PORT_W-1:0] chosen_s;
  logic [NUM_PORTS-1:0]                  select_valid_s  [2];
  logic [NUM_PORTS-1:0][     PORT_W-1:0] select_source_s [2];

  // The blocked matrix is taken as it stands in phase 6, beside the ledger
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_enable_s     <= '0;
      output_enable_s    <= '0;
      mc_age_threshold_s <= '0;
      blocked_s          <= '0;
      select_valid_s[0]  <= '0;
      select_valid_s[1]  <= '0;
      select_source_s[0] <= '0;
      select_source_s[1] <= '0;
    end else if (event_phase) begin
      input_enable_s     <= input_enable;
      output_enable_s    <= output_enable;
      mc_age_threshold_s <= mc_age_threshold;
      blocked_s          <= blocked;
      select_valid_s[0]  <= output_granted;
      select_valid_s[1]  <= select_valid_s[0];
      select_source_s[0] <= output_source;
      select_source_s[1] <= select_source_s[0];
    end
  end

  always_ff @(posedge clk) begin
    if (chosen_valid) begin
      chosen_s <= chosen_perm;
    end
  end

  // --------------------------------------------------------------------------
  // Release, reservations and open edges of the computation
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0]                releasing;
  logic [NUM_PORTS-1:0]                reserving;
  logic [NUM_PORTS-1:0]                reserved;
  logic [NUM_PORTS-1:0]                chosen_open;
  logic [NUM_PORTS-1:0][   PORT_W-1:0] chosen_source;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] copy;
  logic [NUM_PORTS-1:0]                copied;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] eligible;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] head_blocked;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] grant_blocked;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] open_residual;

  always_comb begin
    reserved = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        eligible[i][j]     = int'(elig[i][j]) > int'(gif[i][j]);
        head_blocked[i][j] = blocked_s[j][nominee_class[i]];
        grant_blocked[i][j] = blocked_s[j][grant_class[i]];
      end
      open_residual[i] = residual[i] & ~head_blocked[i];
      releasing[i] = input_enable_s[i] && nominated[i] && (residual[i] == '0);
      reserving[i] = aged[i] && ((open_residual[i] & credit_nonzero) != '0);
      if (reserving[i]) begin
        reserved = reserved | (open_residual[i] & credit_nonzero);
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      chosen_open[i] = input_enable_s[i] && !releasing[i] && !reserving[i]
                    && output_enable_s[chosen_s[i]] && credit_nonzero[chosen_s[i]]
                    && !reserved[chosen_s[i]] && avail_nonzero[i][chosen_s[i]]
                    && eligible[i][chosen_s[i]];
      chosen_source[chosen_s[i]] = PORT_W'(unsigned'(i));
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        copy[i][j] = (grant_kind[i] == GRANT_MULTICAST) && output_granted[j]
                  && (output_source[j] == PORT_W'(unsigned'(i)));
      end
      copied[i] = (copy[i] != '0);
    end
  end

  // --------------------------------------------------------------------------
  // Readiness of every head, from the state held between computations
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] class_residual;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]                class_ready;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]                passed_over;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic [NUM_PORTS-1:0] open_credit;
        class_residual[i][c] = (head_valid[i][c] && !loaded[i][c]) ? head_fanout[i][c]
                                                                     : held_residual[i][c];
        class_residual[i][c] &= output_enable_s;
        for (int j = 0; j < NUM_PORTS; j++) begin
          open_credit[j] = class_residual[i][c][j] && credit_nonzero[j] && !blocked_s[j][c];
        end
        class_ready[i][c] = input_enable_s[i] && head_valid[i][c]
                         && ((class_residual[i][c] == '0) || (open_credit != '0));
      end
      // Classes that come before the nominated one in the order from p(i)
      passed_over[i] = '0;
      for (int n = 0; n < NUM_CLASSES; n++) begin
        int c;
        c = (int'(pointer_class[i]) + n) % NUM_CLASSES;
        if (c == int'(nominee_class[i])) break;
        passed_over[i][c] = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Head ages of the computation, phases 1 and 2
  // --------------------------------------------------------------------------
  // The checker keeps its own held age flags. A flag is set when phase 1
  // finds the age at 65,535 and cleared by a free or release grant of its
  // class.
  localparam logic [TS_W-1:0] AGE_MAX = '1;

  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]           held_age_s;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]           age_held;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][TS_W-1:0] head_age;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]           head_old;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]           old_ready;
  logic [NUM_PORTS-1:0]                            nominee_old;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic [TS_W-1:0] elapsed;
        elapsed        = slot_count - head_ts[i][c];
        age_held[i][c] = input_enable_s[i] && head_valid[i][c]
                      && (held_age_s[i][c] || (elapsed == AGE_MAX));
        head_age[i][c] = age_held[i][c] ? AGE_MAX : elapsed;
        head_old[i][c] = head_valid[i][c] && (head_age[i][c] >= mc_age_threshold_s);
      end
      old_ready[i]   = class_ready[i] & head_old[i];
      nominee_old[i] = head_old[i][nominee_class[i]];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (!rst_n) begin
        held_age_s[i] <= '0;
      end else if (phase == PHASE_LOAD) begin
        held_age_s[i] <= age_held[i];
      end else if (event_phase && ((grant_kind[i] == GRANT_RELEASE)
                                   || ((grant_kind[i] == GRANT_MULTICAST) && grant_free[i]))) begin
        held_age_s[i][grant_class[i]] <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Grants
  // --------------------------------------------------------------------------
  chosen_phase :
  assert property (@(posedge clk) disable iff (!rst_n) chosen_valid |-> (phase == 3'd4))
  else $error("chosen matching arrived outside phase 4");

  // One grant register per input, live in phase 6 only, so every input makes
  // at most one grant per slot
  grant_phase :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (phase != PHASE_EVENT) |-> (grant_kind == {NUM_PORTS{GRANT_NONE}}) && (output_granted == '0)
  )
  else $error("grant outside phase 6");

  grant_source :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    ((grant_kind != {NUM_PORTS{GRANT_NONE}}) || (output_granted != '0)) |-> $past(
    chosen_valid, 2
  ))
  else $error("grant without a chosen matching");

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
    kept_complete :
    assert property (@(posedge clk) disable iff (!rst_n) ((phase == PHASE_EVENT) && $past(
      chosen_valid, 2
    ) && chosen_open[i]) |-> (grant_kind[i] == GRANT_UNICAST) && (grant_output[i] == chosen_s[i]))
    else $error("open chosen edge of input %0d not granted", i);

    unicast_legal :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      (grant_kind[i] == GRANT_UNICAST) |->
        input_enable_s[i] && output_enable_s[grant_output[i]]
        && avail_nonzero[i][grant_output[i]] && credit_nonzero[grant_output[i]]
        && output_granted[grant_output[i]]
        && (output_source[grant_output[i]] == PORT_W'(unsigned'(i)))
        && !releasing[i] && !reserving[i] && !reserved[grant_output[i]]
    )
    else $error("illegal unicast grant at input %0d to output %0d", i, grant_output[i]);

    unicast_eligible :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      (grant_kind[i] == GRANT_UNICAST) |-> eligible[i][grant_output[i]]
    )
    else
      $error("unicast grant of input %0d to output %0d with e at or below gif", i, grant_output[i]);

    multicast_unblocked :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      (grant_kind[i] == GRANT_MULTICAST) |-> (copy[i] & grant_blocked[i]) == '0
    )
    else
      $error("multicast grant of input %0d to an output blocked for class %0d", i, grant_class[i]);

    grant_class_valid :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      (grant_kind[i] inside {GRANT_MULTICAST, GRANT_RELEASE}) |->
        head_valid[i][grant_class[i]] && nominated[i] && (grant_class[i] == nominee_class[i])
    )
    else $error("multicast or release grant of input %0d names class %0d without a head", i,
                grant_class[i]);

    grant_class_zero :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      !(grant_kind[i] inside {GRANT_MULTICAST, GRANT_RELEASE}) |-> (grant_class[i] == '0)
    )
    else $error("grant of input %0d carries class %0d", i, grant_class[i]);

    one_grant :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      (grant_kind[i] != GRANT_NONE) |=> (grant_kind[i] == GRANT_NONE) [* (SLOT_CYCLES - 1)]
    )
    else $error("input %0d granted twice in one slot", i);

    nominee_ready :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      (phase == PHASE_LOAD) |->
        (nominated[i] == (class_ready[i] != '0))
        && (!nominated[i] || class_ready[i][nominee_class[i]])
        && ((old_ready[i] != '0) || ((class_ready[i] & passed_over[i]) == '0))
    )
    else $error("input %0d nominated class %0d of ready set %b from pointer %0d", i,
                nominee_class[i], class_ready[i], pointer_class[i]);

    // An old ready head is never passed over for a younger one, and equal
    // ages go by the order from p(i)
    nominee_oldest :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      ((phase == PHASE_LOAD) && (old_ready[i] != '0)) |->
        old_ready[i][nominee_class[i]]
        && (old_ready[i][0] -> (head_age[i][0] < head_age[i][nominee_class[i]])
            || ((head_age[i][0] == head_age[i][nominee_class[i]]) && !passed_over[i][0]))
        && (old_ready[i][1] -> (head_age[i][1] < head_age[i][nominee_class[i]])
            || ((head_age[i][1] == head_age[i][nominee_class[i]]) && !passed_over[i][1]))
        && (old_ready[i][2] -> (head_age[i][2] < head_age[i][nominee_class[i]])
            || ((head_age[i][2] == head_age[i][nominee_class[i]]) && !passed_over[i][2]))
        && (old_ready[i][3] -> (head_age[i][3] < head_age[i][nominee_class[i]])
            || ((head_age[i][3] == head_age[i][nominee_class[i]]) && !passed_over[i][3]))
    )
    else $error("input %0d nominated class %0d, age %0d, over an older ready head (ages %h)", i,
                nominee_class[i], head_age[i][nominee_class[i]], head_age[i]);

    aged_exact :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      (phase == PHASE_RESERVE) |->
        (aged[i] == (nominated[i] && (residual[i] != '0) && nominee_old[i]))
    )
    else $error("aged flag of input %0d differs from the age of its nominated head", i);

    // The pointer passes a head that leaves, or that is not aged and got no
    // grant, stays on a partly served or aged head, and holds without a
    // nomination
    pointer_update :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      ((phase == PHASE_EVENT) && $past(chosen_valid, 2)) |->
        pointer_class[i] == (!nominated[i] ? $past(pointer_class[i])
                             : ((grant_kind[i] == GRANT_RELEASE)
                                || ((grant_kind[i] == GRANT_MULTICAST) && grant_free[i])
                                || (!aged[i] && (grant_kind[i] != GRANT_MULTICAST)))
                               ? CLASS_W'(nominee_class[i] + 1'b1) : nominee_class[i])
    )
    else $error("nomination pointer of input %0d is %0d after class %0d", i, pointer_class[i],
                nominee_class[i]);

    nominee_residual :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      (phase == PHASE_RESERVE) |->
        (residual[i] == (nominated[i] ? class_residual[i][nominee_class[i]] : '0))
    )
    else $error("input %0d loaded a residual other than that of its nominated head", i);

    round_between_free :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      ((grant_kind[i] == GRANT_UNICAST) && (grant_output[i] != chosen_s[i])) |->
        !chosen_open[i] && !chosen_open[chosen_source[grant_output[i]]]
    )
    else $error("round grant of input %0d to output %0d meets a kept edge", i, grant_output[i]);

    release_empty :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      (grant_kind[i] == GRANT_RELEASE) |-> releasing[i]
    )
    else $error("release of input %0d with a nonempty residual", i);

    release_complete :
    assert property (@(posedge clk) disable iff (!rst_n) ((phase == PHASE_EVENT) && $past(
      chosen_valid, 2
    ) && releasing[i]) |-> (grant_kind[i] == GRANT_RELEASE))
    else $error("input %0d with an empty residual not released", i);

    multicast_legal :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      (grant_kind[i] == GRANT_MULTICAST) |->
        copied[i] && ((copy[i] & ~residual[i]) == '0) && input_enable_s[i]
        && head_valid[i][grant_class[i]]
    )
    else $error("multicast grant of input %0d outside its residual", i);

    free_exact :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      grant_free[i] == ((grant_kind[i] == GRANT_MULTICAST) && ((residual[i] & ~copy[i]) == '0))
    )
    else $error("free bit of input %0d differs from the emptied residual", i);

    issue_match :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      (issue_valid[i] == (grant_kind[i] == GRANT_UNICAST))
      && (!issue_valid[i] || (issue_output[i] == grant_output[i]))
    )
    else $error("issued grant of input %0d differs from its grant port", i);
  end

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_output
    int credit_after;

    assign credit_after = int'(credit_q[j]) - int'(output_granted[j]) + int'(return_count_q[j])
                        + int'(credit_return[j]);

    one_source :
    assert property (@(posedge clk) disable iff (!rst_n) (phase == PHASE_ACCEPT) |-> $onehot0(
      source_set[j]
    ))
    else $error("output %0d taken by two inputs", j);

    output_legal :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      output_granted[j] |->
        output_enable_s[j] && credit_nonzero[j]
        && (grant_kind[output_source[j]] inside {GRANT_UNICAST, GRANT_MULTICAST})
    )
    else $error("output %0d granted without credit or source grant", j);

    reserved_to_aged :
    assert property (@(posedge clk) disable iff (!rst_n) ((phase == PHASE_EVENT) && $past(
      chosen_valid, 2
    ) && reserved[j]) |-> output_granted[j] && aged[output_source[j]] &&
      (grant_kind[output_source[j]] == GRANT_MULTICAST))
    else $error("reserved output %0d not taken by an aged head", j);

    // ------------------------------------------------------------------------
    // Credits
    // ------------------------------------------------------------------------
    credit_range :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      (int'(credit_q[j]) <= CREDIT_MAX)
      && (!event_phase || ((credit_after >= 0) && (credit_after <= CREDIT_MAX)))
    )
    else $error("credit of output %0d leaves 0 to 64", j);

    credit_flag :
    assert property (@(posedge clk) disable iff (!rst_n) credit_nonzero[j] == (credit_q[j] != '0))
    else $error("credit_nonzero of output %0d is wrong", j);

    no_credit_event :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      no_credit[j] == ((phase == PHASE_SNAPSHOT) && (credit_q[j] == '0) && $past(
      rst_n
    )))
    else $error("no-credit event of output %0d is wrong", j);

    // ------------------------------------------------------------------------
    // Crossbar selects
    // ------------------------------------------------------------------------
    select_phase :
    assert property (@(posedge clk) disable iff (!rst_n) (phase != PHASE_SELECT) |-> !xsel_valid[j])
    else $error("select of output %0d outside phase 0", j);

    select_match :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      (phase == PHASE_SELECT) |->
        (xsel_valid[j] == select_valid_s[1][j])
        && (!xsel_valid[j] || (xsel_input[j] == select_source_s[1][j]))
    )
    else $error("select of output %0d differs from the grants two slots earlier", j);
  end

  // --------------------------------------------------------------------------
  // Blocked matrix
  // --------------------------------------------------------------------------
  blocked_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (phase != PHASE_BLOCK) |-> $stable(blocked))
  else $error("blocked matrix changed outside the start of phase 6");

  // --------------------------------------------------------------------------
  // Disable sequences
  // --------------------------------------------------------------------------
  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_full
    full_no_grant :
    assert property (@(posedge clk) disable iff (!rst_n) credit_full[j] |->
      !output_granted[j] && credit_q[j] == CREDIT_W'(CREDIT_MAX))
    else $error("output %0d reported full with a grant or a missing credit", j);

    full_holds :
    assert property (@(posedge clk) disable iff (!rst_n) credit_full[j] && !output_enable[j] |=>
      credit_full[j] || output_enable[j])
    else $error("inactive output %0d lost its full credit", j);
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_inactive
    inactive_cleared :
    assert property (@(posedge clk) disable iff (!rst_n) event_phase && !input_enable[i] |=>
      (loaded[i] == '0) && (held_residual[i] == '0))
    else $error("inactive input %0d kept its residual past a ledger update", i);
  end

  // --------------------------------------------------------------------------
  // Credit conservation
  // --------------------------------------------------------------------------
  // Cells granted and not yet returned, counted apart from the unit's own
  // counters, so counter, pending returns and cells owed always add up to 64
  logic [NUM_PORTS-1:0][CREDIT_W:0] owed_q;

  always_ff @(posedge clk) begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (!rst_n) begin
        owed_q[j] <= '0;
      end else begin
        owed_q[j] <= owed_q[j] + (CREDIT_W + 1)'(output_granted[j])
                   - (CREDIT_W + 1)'(credit_return[j]);
      end
    end
  end

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_owed
    credit_conserved :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(credit_q[j]) + int'(return_count_q[j]) + int'(owed_q[j]) == CREDIT_MAX)
    else
      $error(
        "credits of output %0d not conserved: %0d + %0d + %0d owed",
        j,
        credit_q[j],
        return_count_q[j],
        owed_q[j]
      );

    full_nothing_owed :
    assert property (@(posedge clk) disable iff (!rst_n) credit_full[j] |-> owed_q[j] == '0)
    else $error("output %0d reported full with cells owed", j);
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0] kept_grant;
  logic [NUM_PORTS-1:0] round_grant;
  logic [NUM_PORTS-1:0] release_grant;
  logic [NUM_PORTS-1:0] incast_no_credit;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      kept_grant[i]    = (grant_kind[i] == GRANT_UNICAST) && (grant_output[i] == chosen_s[i]);
      round_grant[i]   = (grant_kind[i] == GRANT_UNICAST) && (grant_output[i] != chosen_s[i]);
      release_grant[i] = (grant_kind[i] == GRANT_RELEASE);
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      incast_no_credit[j] = !credit_nonzero[j];
      for (int i = 0; i < NUM_PORTS; i++) begin
        incast_no_credit[j] &= avail_nonzero[i][j];
      end
    end
  end

  cov_round_with_kept :
  cover property (@(posedge clk) disable iff (!rst_n) (round_grant != '0) && (kept_grant != '0));

  cov_copy_with_unicast :
  cover property (@(posedge clk) disable iff (!rst_n) (copied != '0) && (issue_valid != '0));

  cov_reserved_with_unicast :
  cover property (@(posedge clk) disable iff (!rst_n) (phase == PHASE_EVENT) && $past(
    chosen_valid, 2
  ) && (reserved != '0) && (issue_valid != '0));

  cov_release_with_unicast :
  cover property (@(posedge clk) disable iff (!rst_n) (release_grant != '0) && (issue_valid != '0));

  logic [NUM_PORTS-1:0] blocked_partial;
  logic [NUM_PORTS-1:0] blocked_waiting;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      blocked_partial[i] = (grant_kind[i] == GRANT_MULTICAST) && !grant_free[i]
                        && ((residual[i] & ~copy[i] & grant_blocked[i]) != '0);
      blocked_waiting[i] = (phase == PHASE_LOAD) && input_enable_s[i]
                        && ((head_valid[i] & ~class_ready[i]) != '0);
    end
  end

  cov_blocked_partial :
  cover property (@(posedge clk) disable iff (!rst_n) blocked_partial != '0);

  cov_blocked_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) blocked_waiting != '0);

  // An input nominates class c and, while that head is still valid and has
  // not left, nominates another class in a later computation
  logic [NUM_PORTS-1:0]              watch_valid;
  logic [NUM_PORTS-1:0][CLASS_W-1:0] watch_class;
  logic [NUM_PORTS-1:0]              nominate_turn;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      nominate_turn[i] = (phase == PHASE_LOAD) && nominated[i] && watch_valid[i]
                      && head_valid[i][watch_class[i]] && (nominee_class[i] != watch_class[i]);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (!rst_n) begin
        watch_valid[i] <= 1'b0;
        watch_class[i] <= '0;
      end else if ((phase == PHASE_LOAD) && nominated[i]) begin
        watch_valid[i] <= 1'b1;
        watch_class[i] <= nominee_class[i];
      end else if (event_phase && (!input_enable[i]
                   || (grant_kind[i] == GRANT_RELEASE)
                   || ((grant_kind[i] == GRANT_MULTICAST) && grant_free[i]))) begin
        watch_valid[i] <= 1'b0;
      end
    end
  end

  cov_nominate_turn :
  cover property (@(posedge clk) disable iff (!rst_n) nominate_turn != '0);

  cov_ineligible_chosen :
  cover property (@(posedge clk) disable iff (!rst_n) (phase == PHASE_EVENT) && $past(
    chosen_valid, 2
  ) && input_enable_s[0] && avail_nonzero[0][chosen_s[0]] && !eligible[0][chosen_s[0]]);

  cov_credit_zero :
  cover property (@(posedge clk) disable iff (!rst_n) credit_nonzero != '1);

  cov_incast_no_credit :
  cover property (@(posedge clk) disable iff (!rst_n) incast_no_credit != '0);

endmodule

bind mps_fill mps_fill_chk #(
  .NUM_PORTS(NUM_PORTS),
  .RETURN_W (RETURN_W),
  .GIF_W    (GIF_W)
) u_fill_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .phase         (slot.phase),
  .slot_count    (slot.slot),
  .ledger_update (ledger_update),
  .age_row       (age_row_q),
  .nominate_row  (nominate_row_q),
  .load_row      (load_row_q),
  .reserve_row   (reserve_row_q),
  .request_row   (request_row_q),
  .round_row     (round_row_q),
  .accept_row    (accept_row_q),
  .ledger_row    (ledger_row_q),
  .stamp         (stamp),
  .input_enable  (cfg.input_enable),
  .output_enable (cfg.output_enable),
  .mc_age_threshold(cfg.mc_age_threshold),
  .avail_nonzero (snap.avail_nonzero),
  .elig          (ledger_elig),
  .gif           (ledger_gif),
  .blocked       (block.blocked),
  .chosen_valid  (chosen.valid),
  .chosen_perm   (chosen.perm),
  .head_valid    (head_valid),
  .head_fanout   (head_fanout),
  .head_ts       (head_ts),
  .nominated     (nominated_q),
  .nominee_class (nominee_class_q),
  .pointer_class (u_mcast.pointer_class_q),
  .residual      (residual_q),
  .aged          (aged_q),
  .source_set    (output_source_set),
  .grant_kind    (grant_kind_q),
  .grant_output  (grant_output_q),
  .grant_free    (grant_free_q),
  .grant_class   (grant_class_q),
  .output_granted(output_granted_q),
  .output_source (output_source_q),
  .issue_valid   (issue.grant_valid),
  .issue_output  (issue.grant_output),
  .credit_nonzero(issue.credit_nonzero),
  .credit_q      (credit_q),
  .return_count_q(return_count_q),
  .credit_return (credit_return),
  .no_credit     (no_credit_q),
  .xsel_valid    (xsel.valid),
  .xsel_input    (xsel.input_port),
  .credit_full   (credit_full),
  .loaded        (u_mcast.loaded_q),
  .held_residual (u_mcast.held_residual_q)
);
