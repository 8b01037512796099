// ============================================================================
// tb_vbm_env.sv : buffer manager stimulus, reference and checks
// ============================================================================

module tb_vbm_env
  import mps_pkg::*;
#(
  parameter int NUM_PORTS = 16,
  parameter int NUM_CELLS = 512
) (
  input  logic clk,
  input  logic enable,
  output logic done,
  output int   errors
);

  localparam int PORT_W      = $clog2(NUM_PORTS);
  localparam int LANE_DELAY  = 2;
  localparam int FREE_DELAY  = 3;
  localparam int SPLICE_DELAY = 2;
  localparam int TERM_SLOTS  = 5;

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------
  logic              rst_n;
  logic [PORT_W-1:0] port_id;

  mps_slot_if                          slot_bus ();
  mps_cfg_if   #(.NUM_PORTS(NUM_PORTS)) cfg ();
  mps_cell_if                          cell_bus ();
  mps_qevt_if  #(.NUM_PORTS(NUM_PORTS)) qevt ();
  mps_grant_if #(.NUM_PORTS(NUM_PORTS)) grant ();
  mps_mchead_if #(.NUM_PORTS(NUM_PORTS)) mchead ();
  mps_stat_if                          stat ();
  mps_port_if #(.NUM_PORTS(NUM_PORTS)) port_state ();
  mps_lane_if                          lane ();
  mps_pfc_if                           pfc ();
  mps_block_if #(.NUM_PORTS(NUM_PORTS)) block ();

  mps_vbm #(
    .NUM_PORTS (NUM_PORTS),
    .NUM_CELLS (NUM_CELLS)
  ) u_dut (
    .clk     (clk),
    .rst_n   (rst_n),
    .slot    (slot_bus),
    .cfg     (cfg),
    .port_id (port_id),
    .cell_in  (cell_bus),
    .qevt    (qevt),
    .grant   (grant),
    .mchead  (mchead),
    .stat    (stat),
    .port    (port_state),
    .pfc     (pfc),
    .block   (block),
    .lane    (lane)
  );

  // --------------------------------------------------------------------------
  // Reference state
  // --------------------------------------------------------------------------
  typedef struct {
    int unsigned tag;
    int unsigned stamp;
    bit          multicast;
    int          dest;
    int          cls;
    int          group;
    bit          cont;
  } ref_cell_t;

  typedef struct {
    bit                   valid;
    logic [NUM_PORTS-1:0] fanout;
    int unsigned          stamp;
    int unsigned          tag;
    bit                   mark;
    int                   copies;
  } ref_head_t;

  typedef struct {
    bit          valid;
    bit          is_null;
    bit          mark;
    ref_cell_t   entry;
  } lane_expect_t;

  // Marking decision of the slot, evaluated with the registers of phase 7
  typedef struct {
    bit          head;
    int          cls;
    int          queue_depth;
    int          class_depth;
    int          lane_slot;
    bit          enqueued_here;
  } decision_t;

  ref_cell_t    queues [NUM_PORTS][NUM_CLASSES][$];
  ref_cell_t    mc_queues [NUM_CLASSES][$];
  ref_head_t    heads [NUM_CLASSES];
  logic [NUM_PORTS-1:0] last_fanout [NUM_CLASSES];
  int           rr_pointer [NUM_PORTS];
  int           rr_count [NUM_PORTS];
  lane_expect_t lane_plan [int];
  int           return_slots [$];
  int           held;

  bit           deq_expected;
  bit           deq_expected_null;
  int           deq_expected_output;
  bit           enq_expected;
  int           enq_expected_output;

  // Stimulus settings
  int           total_slots;
  int           cell_percent;
  int           grant_percent;
  int           empty_grant_percent;
  int           hot_percent;
  int           mc_percent;
  int           mc_grant_percent;
  int           free_percent;
  int           release_percent;
  int           cont_percent;
  int           group_write_percent;
  int           group_span;
  int           class_span;
  string        mode;
  int           seed;

  int unsigned  next_tag;
  bit           presenting;
  ref_cell_t    presented;
  bit           accepted_now;
  bit           transferring;
  ref_cell_t    transfer;
  int           enqueued;
  int           dequeued;
  int           null_grants;
  int           full_slots;
  int           both_slots;
  int           refused;
  int           mc_enqueued;
  int           mc_reads;
  int           mc_frees;
  int           mc_releases;
  int           head_changes;
  int           inherited_stale;
  int           group_writes;
  int           head_bubbles;
  int           crowded_grants;
  int           opened_beside_leave;
  int           classes_granted;
  int           enqueue_pulses;
  bit           accepted_slot;

  // Disable sequences
  int           input_disable_permille;
  int           output_disable_permille;
  int           enable_percent;
  int           doomed_grant_percent;
  int           term_requests;
  bit           input_flush;
  bit           output_flush [NUM_PORTS];
  bit           owed [NUM_PORTS];
  bit           flush_done [NUM_PORTS];
  bit           output_gone_prev [NUM_PORTS];
  int           output_seen_slot [NUM_PORTS];
  int           input_seen_slot;
  int           last_splice_slot;
  bit           term_due;
  bit           term_sent;
  int           term_cycle;
  int           enable_wait;
  bit           flush_expected;
  int           flush_expected_output;
  int           discarded;
  int           flushed;
  int           flush_events;
  int           input_disables;
  int           output_disables;
  int           null_mc_grants;
  int           window_grants;
  int           enqueue_meets;
  int           dequeue_meets;
  int           last_deq_slot;
  int           last_enq_slot;
  int           last_enq_output;
  int           last_enq_class;
  int           last_deq_output;
  int           last_deq_class;

  // Blocked classes and XOFF
  int           block_toggle_percent;
  int           block_span;
  int           threshold_write_percent;
  int           xoff_base;
  int           xon_base;
  int           blocked_nulls;
  int           blocked_picks;
  int           elig_masked;
  int           elig_full;
  int           xoff_rises;
  int           class_rises [NUM_CLASSES];
  int           hold_slots;
  bit           holding;
  int           grants_beside_hold;
  int           xoff_falls;
  int           xoff_slot_pulses;
  int           xoff_inactive_drops;
  int           xoff_cells [NUM_CLASSES];
  logic [NUM_CLASSES-1:0] xoff_expected;
  int           fill_slots;
  int           loaded_cells [NUM_CLASSES];
  logic [NUM_CLASSES-1:0] steady_due;
  logic [NUM_CLASSES-1:0] steady_level;
  int           steady_high_slots;
  int           steady_low_slots;
  logic [NUM_PORTS-1:0][ELIG_W-1:0] elig_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] blocked_before;

  // Congestion marking
  logic [15:0]  random_state;
  bit           seed_pending;
  decision_t    decisions [$];
  int           marks_due;
  int           pulses_seen;
  int           mark_write_percent;
  bit           mark_write_near;
  int           seed_load_percent;
  int           seed_write_percent;
  int           same_slot_percent;
  int           reset_period;
  int           mark_decisions;
  int           marks;
  int           mc_decisions;
  int           mc_marks;
  int           class_decisions [NUM_CLASSES];
  int           class_marks [NUM_CLASSES];
  int           ramp_marks;
  int           ramp_decisions;
  int           queue_only_marks;
  int           class_only_marks;
  int           inverted_marks;
  int           enqueue_dependent;
  int           same_slot_grants;
  int           marked_copies;
  int           repeated_marked_heads;
  int           seed_loads;
  int           mark_writes_near;
  int           resets;
  int           marks_after_reset;
  int           dropped_by_reset;
  int           band_decisions [4];
  int           band_marks [4];

  // --------------------------------------------------------------------------
  // Cell content
  // --------------------------------------------------------------------------
  function automatic int unsigned mix(int unsigned tag, int beat, int word);
    int unsigned x;
    x = tag * 32'h9E3779B1 + beat * 32'h85EBCA77 + word * 32'hC2B2AE3D + 32'h165667B1;
    x = x ^ (x >> 15);
    x = x * 32'h2C1B3C6D;
    x = x ^ (x >> 12);
    x = x * 32'h297A2D39;
    x = x ^ (x >> 15);
    return x;
  endfunction

  function automatic logic [BEAT_W-1:0] beat_data(ref_cell_t c, int beat);
    logic [BEAT_W-1:0] data;
    cell_header_t      header;
    for (int w = 0; w < BEAT_W / 32; w++) begin
      data[32*w+:32] = mix(c.tag, beat, w);
    end
    if (beat == 0) begin
      header            = '0;
      header.cell_type  = c.multicast ? CELL_MULTICAST : CELL_UNICAST;
      header.cls        = CLASS_W'(c.cls);
      header.cont       = c.multicast ? c.cont : data[4];
      header.source     = PORT_FIELD_W'(port_id);
      header.dest       = PORT_FIELD_W'(c.multicast ? c.group : c.dest);
      header.byte_count = 8'(1 + (c.tag % 240));
      data[HEADER_W-1:0] = header;
    end
    return data;
  endfunction

  // --------------------------------------------------------------------------
  // Reference helpers
  // --------------------------------------------------------------------------
  function automatic bit edge_nonempty(int edge_output);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (queues[edge_output][c].size() != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Oldest head stamp of an edge, the current slot when the edge is empty
  function automatic int unsigned oldest_stamp(int edge_output, int unsigned now);
    int unsigned best_age;
    int unsigned best_stamp;
    bit          found;
    found      = 1'b0;
    best_age   = 0;
    best_stamp = now;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (queues[edge_output][c].size() != 0) begin
        int unsigned age;
        age = (now - queues[edge_output][c][0].stamp) & 32'hFFFF;
        if (!found || (age > best_age)) begin
          found      = 1'b1;
          best_age   = age;
          best_stamp = queues[edge_output][c][0].stamp;
        end
      end
    end
    return best_stamp & 32'hFFFF;
  endfunction

  function automatic int weight_of(int c);
    int w;
    w = int'(cfg.class_weight[c]);
    return (w == 0) ? 1 : w;
  endfunction

  // A class can be served when it holds a cell and the slot copy of the
  // blocked matrix leaves it open
  function automatic bit class_open(int edge_output, int c);
    return (queues[edge_output][c].size() != 0) && !block.blocked[edge_output][c];
  endfunction

  // Weighted round robin of the specification over the open classes, -1 when
  // there is none
  function automatic int pick_class(int edge_output);
    int c;
    c = rr_pointer[edge_output];
    if (class_open(edge_output, c) && (rr_count[edge_output] < weight_of(c))) begin
      rr_count[edge_output]++;
      return c;
    end
    for (int step = 1; step <= NUM_CLASSES; step++) begin
      int candidate;
      candidate = (c + step) % NUM_CLASSES;
      if (class_open(edge_output, candidate)) begin
        rr_pointer[edge_output] = candidate;
        rr_count[edge_output]   = 1;
        return candidate;
      end
    end
    return -1;
  endfunction

  // Head update at the end of phase 6. A head that leaves is popped, and every
  // class without a valid head takes the front of its queue, latching its
  // fanout from the group table or, with cont set, from the previous head of
  // its class.
  function automatic void update_heads(bit leave, int leave_class);
    int opened;
    opened = 0;
    if (leave) begin
      void'(mc_queues[leave_class].pop_front());
      heads[leave_class].valid = 1'b0;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (!heads[c].valid && (mc_queues[c].size() != 0)) begin
        ref_cell_t front;
        front               = mc_queues[c][0];
        heads[c].valid      = 1'b1;
        heads[c].stamp      = front.stamp;
        heads[c].tag        = front.tag;
        heads[c].fanout     = front.cont ? last_fanout[c] : cfg.group_mask[front.group];
        heads[c].mark       = 1'b0;
        heads[c].copies     = 0;
        last_fanout[c]      = heads[c].fanout;
        add_head_decision(c);
        head_changes++;
        opened++;
        if (front.cont && (heads[c].fanout != cfg.group_mask[front.group])) inherited_stale++;
      end
    end
    if (opened >= 2) opened_beside_leave++;
  endfunction

  function automatic void clear_heads();
    for (int c = 0; c < NUM_CLASSES; c++) heads[c].valid = 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Marking reference
  // --------------------------------------------------------------------------
  // The LFSR is stepped one bit at a time with the taps of the polynomial
  // x^16 + x^15 + x^13 + x^4 + 1.
  function automatic logic [15:0] lfsr_step(logic [15:0] state);
    logic feedback;
    feedback = state[15] ^ state[14] ^ state[12] ^ state[3];
    return {state[14:0], feedback};
  endfunction

  function automatic logic [15:0] mark_seed_state(int unsigned seed);
    int unsigned value;
    value = (seed ^ ((32'h9E37 * (int'(port_id) + 1)) & 32'hFFFF)) & 32'hFFFF;
    if (value == 0) value = 1;
    return 16'(value);
  endfunction

  function automatic bit depth_trigger(int depth, int low, int high, int slope, int r);
    if (depth >= high) return 1'b1;
    if (depth < low) return 1'b0;
    return longint'(r) < longint'(depth - low) * longint'(slope);
  endfunction

  function automatic bit mark_rule(int c, int queue_depth, int class_depth, int r);
    return cfg.mark_enable[c]
           && (depth_trigger(queue_depth, int'(cfg.mark_queue_min[c]), int'(cfg.mark_queue_max[c]),
                             int'(cfg.mark_queue_slope[c]), r)
               || depth_trigger(class_depth, int'(cfg.mark_class_min[c]),
                                int'(cfg.mark_class_max[c]), int'(cfg.mark_class_slope[c]), r));
  endfunction

  function automatic void add_head_decision(int c);
    decision_t decision;
    decision.head          = 1'b1;
    decision.cls           = c;
    decision.queue_depth   = mc_queues[c].size();
    decision.class_depth   = 0;
    decision.lane_slot     = -1;
    decision.enqueued_here = 1'b0;
    decisions.push_back(decision);
  endfunction

  // Phase 7: every decision of the slot with the registers and r of this
  // cycle, then the LFSR step or seed load at the end of the slot
  task automatic decide_slot();
    int r;
    int made;
    r    = int'(random_state);
    made = 0;
    foreach (decisions[k]) begin
      decision_t d;
      bit        mark;
      bit        queue_trigger;
      bit        class_trigger;
      int        c;
      d    = decisions[k];
      c    = d.cls;
      mark = mark_rule(c, d.queue_depth, d.class_depth, r);
      queue_trigger = depth_trigger(d.queue_depth, int'(cfg.mark_queue_min[c]),
                                    int'(cfg.mark_queue_max[c]), int'(cfg.mark_queue_slope[c]), r);
      class_trigger = depth_trigger(d.class_depth, int'(cfg.mark_class_min[c]),
                                    int'(cfg.mark_class_max[c]), int'(cfg.mark_class_slope[c]), r);
      mark_decisions++;
      class_decisions[c]++;
      if (cfg.mark_enable[c]) begin
        int band;
        band = (d.queue_depth < int'(cfg.mark_queue_min[c])) ? 0
             : (d.queue_depth < int'(cfg.mark_queue_max[c])) ? 1 : 2;
        if ((band == 1) && (int'(cfg.mark_queue_max[c]) - int'(cfg.mark_queue_min[c]) >= 4)
            && (d.queue_depth >= (int'(cfg.mark_queue_min[c]) + int'(cfg.mark_queue_max[c])) / 2)) begin
          band = 3;
        end
        band_decisions[band]++;
        if (mark) band_marks[band]++;
      end
      if (mark) begin
        made++;
        marks++;
        class_marks[c]++;
        if (resets != 0) marks_after_reset++;
        if (queue_trigger && !class_trigger) queue_only_marks++;
        if (!queue_trigger && class_trigger) class_only_marks++;
        if ((int'(cfg.mark_queue_max[c]) < int'(cfg.mark_queue_min[c]))
            && (d.queue_depth < int'(cfg.mark_queue_min[c]))) begin
          inverted_marks++;
        end
      end
      if ((d.queue_depth < int'(cfg.mark_queue_max[c])) && (d.class_depth < int'(cfg.mark_class_max[c]))
          && ((d.queue_depth >= int'(cfg.mark_queue_min[c]))
              || (d.class_depth >= int'(cfg.mark_class_min[c])))
          && cfg.mark_enable[c]) begin
        ramp_decisions++;
        if (mark) ramp_marks++;
      end
      if (d.enqueued_here && (mark != mark_rule(c, d.queue_depth - 1, d.class_depth - 1, r))) begin
        enqueue_dependent++;
      end
      if (d.head) begin
        heads[c].mark   = mark;
        heads[c].copies = 0;
        mc_decisions++;
        if (mark) mc_marks++;
      end else begin
        lane_plan[d.lane_slot].mark = mark;
      end
    end
    decisions.delete();

    check(pulses_seen == marks_due,
          $sformatf("%0d marked-cell pulses in the slot, expected %0d", pulses_seen, marks_due));
    marks_due   = made;
    pulses_seen = 0;

    if (seed_pending || cfg.seed_load) begin
      random_state = mark_seed_state(int'(cfg.mark_seed));
      seed_loads++;
    end else begin
      for (int step = 0; step < 16; step++) random_state = lfsr_step(random_state);
    end
    seed_pending = 1'b0;
  endtask

  function automatic int valid_heads();
    int count;
    count = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (heads[c].valid) count++;
    end
    return count;
  endfunction

  task automatic check_heads();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      check(mchead.valid[c] == heads[c].valid,
            $sformatf("head of class %0d valid %0b, expected %0b", c, mchead.valid[c],
                      heads[c].valid));
      if (mchead.valid[c] && heads[c].valid) begin
        check(mchead.fanout[c] == heads[c].fanout,
              $sformatf("head of class %0d fanout %0h, expected %0h", c, mchead.fanout[c],
                        heads[c].fanout));
        check(int'(mchead.ts[c]) == (heads[c].stamp & 32'hFFFF),
              $sformatf("head of class %0d stamp %0d, expected %0d", c, mchead.ts[c],
                        heads[c].stamp & 32'hFFFF));
      end
    end
  endtask

  // Eligible count of an edge over its open classes
  function automatic int eligible_count(int edge_output);
    int total;
    total = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (!blocked_before[edge_output][c]) total += queues[edge_output][c].size();
    end
    return (total > ELIG_MAX) ? ELIG_MAX : total;
  endfunction

  // Queued cells of one class, unicast and multicast
  function automatic int class_cells(int c);
    int total;
    total = mc_queues[c].size();
    for (int j = 0; j < NUM_PORTS; j++) begin
      total += queues[j][c].size();
    end
    return total;
  endfunction

  function automatic logic [NUM_CLASSES-1:0] xoff_rule(logic [NUM_CLASSES-1:0] level);
    logic [NUM_CLASSES-1:0] result;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int off;
      int on;
      off       = int'(cfg.xoff_threshold[c]);
      on        = int'(cfg.xon_threshold[c]);
      result[c] = (off != 0) && ((xoff_cells[c] >= off) || (level[c] && (xoff_cells[c] > on)));
    end
    return result;
  endfunction

  function automatic int random_nonempty_edge();
    int candidates [$];
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (edge_nonempty(j)) candidates.push_back(j);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  function automatic bit input_active();
    return cfg.input_enable[port_id];
  endfunction

  // Grants keep coming to an inactive port up to phase 6 of the slot after the
  // first ledger update that sees it.
  function automatic bit input_grantable();
    return input_active() || ((input_seen_slot >= 0) && (slot_index <= input_seen_slot + 1))
           || (input_seen_slot < 0);
  endfunction

  function automatic bit output_grantable(int j);
    return cfg.output_enable[j] || (output_seen_slot[j] < 0)
           || (slot_index <= output_seen_slot[j] + 1);
  endfunction

  // Splice of the slot, taken on the queues after its enqueue and dequeue: the
  // lowest nonempty queue of an inactive port, unicast queue 4j + c first,
  // then the multicast classes. An edge owes its flush event from its first
  // splice until its four queues are empty, and the lowest such edge presents
  // it.
  function automatic void splice_slot();
    int  pick_output;
    int  pick_class_index;
    bit  found;
    bit  left [NUM_PORTS];
    bit  hit;
    found            = 1'b0;
    pick_output      = -1;
    pick_class_index = -1;
    for (int j = 0; j < NUM_PORTS && !found; j++) begin
      if (output_flush[j] || input_flush) begin
        for (int c = 0; c < NUM_CLASSES && !found; c++) begin
          if (queues[j][c].size() != 0) begin
            found            = 1'b1;
            pick_output      = j;
            pick_class_index = c;
          end
        end
      end
    end
    if (!found && input_flush) begin
      for (int c = 0; c < NUM_CLASSES && !found; c++) begin
        if (mc_queues[c].size() != 0) begin
          found            = 1'b1;
          pick_class_index = c;
        end
      end
    end

    flush_expected = 1'b0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      hit     = found && (pick_output == j);
      left[j] = 1'b0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if ((queues[j][c].size() != 0) && !(hit && (c == pick_class_index))) left[j] = 1'b1;
      end
      if ((owed[j] || hit) && !left[j] && !flush_expected) begin
        flush_expected        = 1'b1;
        flush_expected_output = j;
        owed[j]               = 1'b0;
      end else if (hit) begin
        owed[j] = 1'b1;
      end
    end

    // Flush done once the edge is clean after a slot of flushing
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (output_flush[j] && !left[j] && !owed[j] && !cfg.output_enable[j]) begin
        flush_done[j] = 1'b1;
      end
    end

    if (found) begin
      ref_cell_t gone [$];
      if (pick_output >= 0) begin
        gone = queues[pick_output][pick_class_index];
        queues[pick_output][pick_class_index].delete();
      end else begin
        gone = mc_queues[pick_class_index];
        mc_queues[pick_class_index].delete();
      end
      foreach (gone[k]) begin
        return_slots.push_back(slot_index + SPLICE_DELAY);
        flushed++;
      end
      // A queue that took a cell in the slot before, when its port was
      // still active at the handshake
      if ((pick_output >= 0) && (last_enq_slot == slot_index - 1)
          && (last_enq_output == pick_output) && (last_enq_class == pick_class_index)) begin
        enqueue_meets++;
      end
      if ((pick_output >= 0) && (last_deq_slot == slot_index - 1)
          && (last_deq_output == pick_output) && (last_deq_class == pick_class_index)) begin
        dequeue_meets++;
      end
      last_splice_slot = slot_index;
    end
  endfunction

  function automatic bit input_clean();
    if (queued_cells() != 0) return 1'b0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (owed[j]) return 1'b0;
    end
    return last_splice_slot != slot_index - 1;
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // --------------------------------------------------------------------------
  // Settings per mode
  // --------------------------------------------------------------------------
  function automatic void apply_mode(int slot_index);
    case (mode)
      "sustained": begin
        cell_percent        = 100;
        grant_percent       = 100;
        empty_grant_percent = 0;
      end
      "deep": begin
        // Half fill, then one enqueue and one dequeue per slot
        cell_percent        = 100;
        grant_percent       = (slot_index < NUM_CELLS / 2) ? 0 : 100;
        empty_grant_percent = 0;
      end
      "mc_sustained": begin
        // Multicast only: a backlog, then one cell in and one head out per slot
        cell_percent        = 100;
        mc_percent          = 100;
        grant_percent       = 100;
        empty_grant_percent = 0;
        mc_grant_percent    = (slot_index < NUM_CELLS / 8) ? 0 : 100;
        free_percent        = 100;
        release_percent     = 0;
      end
      "mc_stream": begin
        // Multicast only, one cell in and one head out per slot from the start
        cell_percent        = 100;
        mc_percent          = 100;
        grant_percent       = 100;
        empty_grant_percent = 0;
        mc_grant_percent    = 100;
        free_percent        = 100;
        release_percent     = 0;
      end
      "plateau": begin
        // A few cells, then neither cells nor grants, so every count stays put
        cell_percent        = (slot_index < fill_slots) ? 100 : 0;
        grant_percent       = 0;
        empty_grant_percent = 0;
        mc_grant_percent    = 0;
      end
      "full": begin
        // Fill past capacity, drain, and repeat
        if ((slot_index % (3 * NUM_CELLS)) < (3 * NUM_CELLS / 2)) begin
          cell_percent  = 100;
          grant_percent = 15;
        end else begin
          cell_percent  = 25;
          grant_percent = 100;
        end
        empty_grant_percent = 3;
      end
      default: begin
      end
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Slot loop
  // --------------------------------------------------------------------------
  int unsigned now;
  int          phase;
  int          slot_index;
  int          cycles;

  // Event fields as last loaded, zero from reset
  localparam int EVENT_FIELDS_W = 2 * PORT_W + 2 * TS_W + 1;

  logic [EVENT_FIELDS_W-1:0] event_fields_q;

  function automatic logic [EVENT_FIELDS_W-1:0] event_fields();
    return {qevt.enq_output, qevt.enq_head_ts, qevt.deq_null, qevt.deq_output, qevt.deq_head_ts};
  endfunction

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      if (errors <= 20) begin
        $error("[%0dx%0d] slot %0d phase %0d: %s", NUM_PORTS, NUM_CELLS, slot_index, phase, what);
      end
    end
  endtask

  // Observe cycle outputs, then advance the reference
  task automatic observe();
    if (stat.cell_marked) pulses_seen++;

    // XOFF level and its slot pulse
    check(pfc.xoff == xoff_expected,
          $sformatf("xoff %0b, expected %0b", pfc.xoff, xoff_expected));
    check(stat.xoff_slot == ((phase == 0) && (xoff_expected != '0)),
          $sformatf("xoff slot pulse %0b", stat.xoff_slot));
    if (stat.xoff_slot) xoff_slot_pulses++;

    // With XON at or above XOFF the level is the count against XOFF alone
    if (phase == 0) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (steady_due[c]) begin
          check(pfc.xoff[c] == steady_level[c],
                $sformatf("class %0d xoff %0b with the count steady at %0d, XOFF %0d, XON %0d",
                          c, pfc.xoff[c], loaded_cells[c], cfg.xoff_threshold[c],
                          cfg.xon_threshold[c]));
          if (steady_level[c]) steady_high_slots++;
          else steady_low_slots++;
        end
      end
      steady_due = '0;
    end

    // Eligible counts change only at the start of phase 6
    if (phase != int'(PHASE_EVENT)) begin
      check(qevt.elig == elig_q, $sformatf("eligible counts %0h changed outside phase 6, held %0h",
                                           qevt.elig, elig_q));
    end

    // Cell handshake in phase 0
    if (phase == 0) begin
      while ((return_slots.size() != 0) && (return_slots[0] <= slot_index)) begin
        void'(return_slots.pop_front());
        held--;
      end
      check(cell_bus.ready == ((held < NUM_CELLS) || !input_active()),
            $sformatf("ready %0b with %0d cells held", cell_bus.ready, held));
      check(int'(stat.cells_held) == held,
            $sformatf("cells held %0d, expected %0d", stat.cells_held, held));
      if (!cell_bus.ready) full_slots++;

      // Port state of the slot, taken with the handshake
      input_flush = !input_active();
      for (int j = 0; j < NUM_PORTS; j++) output_flush[j] = !cfg.output_enable[j];
      term_due = input_flush && (input_seen_slot >= 0)
                 && (slot_index >= input_seen_slot + TERM_SLOTS)
                 && !term_sent && input_clean();

      accepted_now  = presenting && cell_bus.ready;
      transferring  = accepted_now;
      if (accepted_now && (input_flush || (!presented.multicast && output_flush[presented.dest])))
      begin
        discarded++;
        transfer     = presented;
        accepted_now = 1'b0;
        presenting   = 1'b0;
      end
      accepted_slot = accepted_now;
      enq_expected  = accepted_now && !presented.multicast;
      if (accepted_now) begin
        presented.stamp = now;
        if (presented.multicast) begin
          mc_queues[presented.cls].push_back(presented);
          mc_enqueued++;
        end else begin
          queues[presented.dest][presented.cls].push_back(presented);
          last_enq_slot   = slot_index;
          last_enq_output = presented.dest;
          last_enq_class  = presented.cls;
        end
        transfer = presented;
        enq_expected_output = presented.dest;
        held++;
        enqueued++;
        presenting = 1'b0;
      end else if (presenting) begin
        refused++;
      end
    end else begin
      check(!cell_bus.ready, "ready outside phase 0");
    end

    // One enqueue pulse in the cycle after each transfer
    check(stat.cell_enqueued == ((phase == 1) && accepted_slot),
          $sformatf("cell enqueued pulse %0b", stat.cell_enqueued));
    if (stat.cell_enqueued) enqueue_pulses++;

    // Multicast heads, as left by the last update
    check_heads();

    // Reset clears the event fields, and they change only at the start of
    // phase 6, whether or not an event is valid.
    if (phase == int'(PHASE_EVENT)) begin
      event_fields_q = event_fields();
    end else begin
      check(event_fields() == event_fields_q,
            $sformatf("queue event fields %0h, expected %0h held since phase 6 or reset",
                      event_fields(), event_fields_q));
    end

    // Disable status
    begin
      bit flushing;
      flushing = 1'b0;
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (output_gone_prev[j] && !flush_done[j]) flushing = 1'b1;
      end
      check(port_state.output_flushing == flushing,
            $sformatf("output flushing %0b, expected %0b", port_state.output_flushing, flushing));
      check(port_state.term_request == ((phase == 1) && term_due),
            $sformatf("term request %0b, expected %0b", port_state.term_request,
                      (phase == 1) && term_due));
      if ((phase == 1) && term_due) begin
        term_sent  = 1'b1;
        term_cycle = cycles;
        term_requests++;
      end
      check(port_state.vbm_flushed == (!input_active() && term_sent && (cycles > term_cycle)),
            $sformatf("vbm flushed %0b", port_state.vbm_flushed));
    end
    if (phase != int'(PHASE_EVENT)) begin
      check(!qevt.flush_valid, "flush event outside phase 6");
    end

    // Queue events in phase 6, then the grant of this slot
    if (phase == int'(PHASE_EVENT)) begin
      check(qevt.enq_valid == enq_expected, "enqueue event valid");
      if (enq_expected && qevt.enq_valid) begin
        check(int'(qevt.enq_output) == enq_expected_output,
              $sformatf("enqueue output %0d, expected %0d", qevt.enq_output, enq_expected_output));
        check(int'(qevt.enq_head_ts) == oldest_stamp(enq_expected_output, now),
              $sformatf("enqueue head stamp %0d, expected %0d", qevt.enq_head_ts,
                        oldest_stamp(enq_expected_output, now)));
      end
      check(qevt.deq_valid == deq_expected, "dequeue event valid");
      if (deq_expected && qevt.deq_valid) begin
        check(qevt.deq_null == deq_expected_null,
              $sformatf("dequeue null %0b, expected %0b", qevt.deq_null, deq_expected_null));
        check(int'(qevt.deq_output) == deq_expected_output,
              $sformatf("dequeue output %0d, expected %0d", qevt.deq_output, deq_expected_output));
        check(int'(qevt.deq_head_ts) == oldest_stamp(deq_expected_output, now),
              $sformatf("dequeue head stamp %0d, expected %0d", qevt.deq_head_ts,
                        oldest_stamp(deq_expected_output, now)));
      end
      if (enq_expected && deq_expected && !deq_expected_null) both_slots++;

      // The enqueue and dequeue events describe the queues before the splice
      splice_slot();
      check(qevt.flush_valid == flush_expected,
            $sformatf("flush event valid %0b, expected %0b", qevt.flush_valid, flush_expected));
      if (flush_expected && qevt.flush_valid) begin
        check(int'(qevt.flush_output) == flush_expected_output,
              $sformatf("flush output %0d, expected %0d", qevt.flush_output,
                        flush_expected_output));
        flush_events++;
      end

      // Eligible counts and class counts on the queues after the events and
      // the splice of the slot, ahead of its grant
      for (int j = 0; j < NUM_PORTS; j++) begin
        int expected;
        int all_classes;
        expected    = eligible_count(j);
        all_classes = 0;
        for (int c = 0; c < NUM_CLASSES; c++) all_classes += queues[j][c].size();
        if (all_classes > ELIG_MAX) all_classes = ELIG_MAX;
        if (expected != all_classes) elig_masked++;
        if (expected == ELIG_MAX) elig_full++;
        check(int'(qevt.elig[j]) == expected,
              $sformatf("eligible count of output %0d is %0d, expected %0d", j, qevt.elig[j],
                        expected));
      end
      elig_q = qevt.elig;

      if ((mode == "mc_stream") || (mode == "mc_sustained")) begin
        if ((slot_index >= 1) && (slot_index < total_slots) && (valid_heads() == 0)) head_bubbles++;
      end

      // Ledger view of the port for the grant windows
      if (!input_active() && (input_seen_slot < 0)) input_seen_slot = slot_index;
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (!cfg.output_enable[j] && (output_seen_slot[j] < 0)) output_seen_slot[j] = slot_index;
      end

      // Multicast and release grants act on the head of their class as
      // presented in this slot. A head whose queue is flushed reads a null
      // cell.
      if ((grant.kind == GRANT_MULTICAST) || (grant.kind == GRANT_RELEASE)) begin
        ref_cell_t head_cell;
        bit        leave;
        bit        live;
        int        c;
        c = int'(grant.mc_class);
        check(heads[c].valid, $sformatf("multicast grant of class %0d driven without a head", c));
        if (valid_heads() >= 2) crowded_grants++;
        if (holding && heads[NUM_CLASSES-1].valid) grants_beside_hold++;
        classes_granted |= 1 << c;
        live      = heads[c].valid && (mc_queues[c].size() != 0);
        if (live) head_cell = mc_queues[c][0];
        leave     = (grant.kind == GRANT_RELEASE) || grant.free;
        if (grant.kind == GRANT_MULTICAST) begin
          lane_expect_t plan;
          plan.valid   = 1'b1;
          plan.is_null = !live;
          plan.mark    = live && heads[c].mark;
          plan.entry   = head_cell;
          lane_plan[slot_index + LANE_DELAY] = plan;
          if (live) begin
            heads[c].copies++;
            if (heads[c].mark) marked_copies++;
            if (heads[c].mark && (heads[c].copies == 2)) repeated_marked_heads++;
          end
          mc_reads++;
          if (!live) null_mc_grants++;
        end
        if (leave && live) begin
          return_slots.push_back(slot_index + FREE_DELAY);
          dequeued++;
          if (grant.kind == GRANT_RELEASE) mc_releases++;
          else mc_frees++;
        end
        if (input_flush) begin
          if (leave && live) void'(mc_queues[c].pop_front());
          clear_heads();
        end else begin
          update_heads(leave && live, c);
        end
      end else if (input_flush) begin
        clear_heads();
      end else begin
        update_heads(1'b0, 0);
      end

      // Class counts after the update: a multicast head that left is gone,
      // a unicast cell granted in this slot counts until its dequeue event
      for (int c = 0; c < NUM_CLASSES; c++) xoff_cells[c] = class_cells(c);
      foreach (decisions[k]) decisions[k].class_depth = xoff_cells[decisions[k].cls];

      deq_expected = (grant.kind == GRANT_UNICAST);
      if (deq_expected) begin
        int j;
        int c;
        lane_expect_t plan;
        j = int'(grant.output_port);
        c = pick_class(j);
        deq_expected_output = j;
        deq_expected_null   = (c < 0);
        plan.valid   = 1'b1;
        plan.is_null = (c < 0);
        plan.mark    = 1'b0;
        if (c >= 0) begin
          decision_t decision;
          decision.head          = 1'b0;
          decision.cls           = c;
          decision.queue_depth   = queues[j][c].size();
          decision.class_depth   = xoff_cells[c];
          decision.lane_slot     = slot_index + LANE_DELAY;
          decision.enqueued_here = (last_enq_slot == slot_index) && (last_enq_output == j)
                                   && (last_enq_class == c);
          decisions.push_back(decision);
          last_deq_slot   = slot_index;
          last_deq_output = j;
          last_deq_class  = c;
          plan.entry = queues[j][c].pop_front();
          return_slots.push_back(slot_index + FREE_DELAY);
          dequeued++;
        end else begin
          null_grants++;
          if (edge_nonempty(j)) blocked_nulls++;
        end
        if ((c >= 0) && (block.blocked[j] != '0)) blocked_picks++;
        lane_plan[slot_index + LANE_DELAY] = plan;
      end
    end else begin
      check(!qevt.enq_valid && !qevt.deq_valid, "queue event outside phase 6");
    end

    // Lane
    if (lane_plan.exists(slot_index)) begin
      lane_expect_t plan;
      plan = lane_plan[slot_index];
      check(lane.valid, "lane valid missing");
      check(lane.sop == (phase == 0), "lane sop");
      if (plan.is_null) begin
        check(lane.data == '0, $sformatf("null cell beat %0d not zero", phase));
      end else begin
        logic [BEAT_W-1:0] expected;
        cell_header_t      header;
        expected = beat_data(plan.entry, phase);
        if (phase == 0) begin
          header    = cell_header_t'(expected[HEADER_W-1:0]);
          header.ce = plan.mark;
          expected[HEADER_W-1:0] = header;
          header = cell_header_t'(lane.data[HEADER_W-1:0]);
          check(header.ce == plan.mark,
                $sformatf("ce %0b of cell tag %0d, expected %0b", header.ce, plan.entry.tag,
                          plan.mark));
        end
        check(lane.data == expected,
              $sformatf("lane beat %0d of cell tag %0d (multicast %0b dest %0d group %0d class %0d) differs",
                        phase, plan.entry.tag, plan.entry.multicast, plan.entry.dest,
                        plan.entry.group, plan.entry.cls));
      end
      if (phase == 7) lane_plan.delete(slot_index);
    end else begin
      check(!lane.valid && !lane.sop, "unexpected lane beat");
    end

    // An active port clears its sequence state
    for (int j = 0; j < NUM_PORTS; j++) begin
      output_gone_prev[j] = !cfg.output_enable[j];
      if (cfg.output_enable[j]) begin
        flush_done[j]       = 1'b0;
        output_seen_slot[j] = -1;
      end
    end
    if (input_active()) begin
      input_seen_slot = -1;
      term_sent       = 1'b0;
    end

    // Marking decisions of the slot and the LFSR
    if (phase == 7) begin
      decide_slot();
    end else if (cfg.seed_load) begin
      seed_pending = 1'b1;
    end

    // XOFF of the next cycle: the rule at the end of phase 7, low after any
    // cycle with the input inactive
    begin
      logic [NUM_CLASSES-1:0] level;
      level = xoff_expected;
      if (!input_active()) begin
        if (level != '0) xoff_inactive_drops++;
        level = '0;
      end else if (phase == 7) begin
        level = xoff_rule(xoff_expected);
        for (int c = 0; c < NUM_CLASSES; c++) begin
          steady_due[c] = (cfg.xoff_threshold[c] != 0)
                          && (cfg.xon_threshold[c] >= cfg.xoff_threshold[c])
                          && (xoff_cells[c] == loaded_cells[c]);
          steady_level[c] = xoff_cells[c] >= int'(cfg.xoff_threshold[c]);
          loaded_cells[c] = xoff_cells[c];
        end
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (level[c] && !xoff_expected[c]) begin
          xoff_rises++;
          class_rises[c]++;
        end
        if (!level[c] && xoff_expected[c]) xoff_falls++;
      end
      xoff_expected = level;
    end
  endtask

  // Drive the inputs of the next cycle
  task automatic drive(int next_phase, bit stopping);
    cfg.class_weight <= cfg.class_weight;

    // Port disables, and enables once the sequence is complete
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (cfg.output_enable[j]) begin
        if (!stopping && ($urandom_range(999) < output_disable_permille)) begin
          cfg.output_enable[j] <= 1'b0;
          output_disables++;
        end
      end else if (flush_done[j] && (slot_index > output_seen_slot[j] + 2)
                   && (stopping || chance(enable_percent))) begin
        cfg.output_enable[j] <= 1'b1;
      end
    end
    if (input_active()) begin
      if (!stopping && ($urandom_range(999) < input_disable_permille)) begin
        cfg.input_enable <= '0;
        input_disables++;
      end
    end else if (term_sent && (cycles > term_cycle + 8) && (stopping || chance(enable_percent))) begin
      cfg.input_enable <= '1;
    end

    if (next_phase == 0) begin
      apply_mode(slot_index);
      if (stopping) begin
        cell_percent        = 0;
        grant_percent       = 100;
        empty_grant_percent = 0;
        mc_grant_percent    = 50;
        free_percent        = 100;
      end

      // The head of the last class stands for a head whose outputs are all
      // paused: it gets no grant in every other period of hold_slots slots
      holding = (hold_slots != 0) && !stopping && (((slot_index / hold_slots) % 2) == 0);
      if (chance(2)) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          cfg.class_weight[c] <= CLASS_WEIGHT_W'($urandom_range(15));
        end
      end
      if (!presenting && chance(cell_percent)) begin
        presenting    = 1'b1;
        presented.tag       = next_tag++;
        presented.multicast = chance(mc_percent);
        presented.group     = 0;
        presented.cont      = 1'b0;
        presented.dest      = 0;
        if (presented.multicast) begin
          presented.cls   = $urandom_range(class_span - 1);
          presented.group = $urandom_range(group_span - 1);
          presented.cont  = chance(cont_percent);
        end else begin
          presented.cls = $urandom_range(NUM_CLASSES - 1);
          if (chance(hot_percent)) begin
            presented.dest = $urandom_range(2);
          end else begin
            presented.dest = $urandom_range(NUM_PORTS - 1);
          end
        end
      end
    end
    cell_bus.valid <= presenting && (next_phase == 0);
    if ((next_phase != 0) && transferring) begin
      cell_bus.data <= beat_data(transfer, next_phase);
    end else if (presenting) begin
      cell_bus.data <= beat_data(presented, next_phase);
    end else begin
      cell_bus.data <= BEAT_W'({8{mix(slot_index, next_phase, 7)}});
    end

    // Slot copy of the blocked matrix, new at the start of phase 6. The
    // drain at the end of a run opens every class. The eligible counts take
    // the copy that the new one replaces.
    if (next_phase == int'(PHASE_EVENT)) blocked_before <= block.blocked;
    if ((next_phase == int'(PHASE_EVENT)) && (block_toggle_percent != 0)) begin
      if (stopping) begin
        block.blocked <= '0;
      end else begin
        for (int o = 0; o < block_span; o++) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            if (chance(block_toggle_percent)) block.blocked[o][c] <= !block.blocked[o][c];
          end
        end
      end
    end

    // Thresholds rewritten in any phase
    if ((threshold_write_percent != 0) && chance(threshold_write_percent)) begin
      int c;
      int rise;
      c    = $urandom_range(NUM_CLASSES - 1);
      rise = $urandom_range(2 * xoff_base);
      cfg.xoff_threshold[c] <= THRESHOLD_W'(rise);
      cfg.xon_threshold[c]  <= THRESHOLD_W'($urandom_range(rise + 4));
    end

    // Group table writes in any phase, the head update reads the table of
    // its own cycle
    if (chance(group_write_percent)) begin
      cfg.group_mask[$urandom_range(group_span - 1)] <= NUM_PORTS'({$urandom, $urandom});
      group_writes++;
    end

    // Marking registers rewritten in any cycle, or only in the cycles whose
    // value is or is just not seen by the decisions of phase 7
    if ((mark_write_percent != 0) && chance(mark_write_percent)
        && (!mark_write_near || (next_phase inside {6, 7, 0}))) begin
      write_mark_register();
      if (next_phase inside {7, 0}) mark_writes_near++;
    end
    cfg.seed_load <= (seed_load_percent != 0) && !cfg.seed_load && chance(seed_load_percent);
    if ((seed_write_percent != 0) && chance(seed_write_percent)) begin
      if (chance(10)) begin
        cfg.mark_seed <= 16'((32'h9E37 * (int'(port_id) + 1)) & 32'hFFFF);
      end else begin
        cfg.mark_seed <= 16'($urandom);
      end
    end

    grant.kind        <= GRANT_NONE;
    grant.output_port <= PORT_W'($urandom_range(NUM_PORTS - 1));
    grant.free        <= 1'($urandom_range(1));
    grant.mc_class    <= CLASS_W'($urandom_range(NUM_CLASSES - 1));
    if ((next_phase == int'(PHASE_EVENT)) && !input_grantable()) begin
      grant.kind <= GRANT_NONE;
    end else if (next_phase == int'(PHASE_EVENT)) begin
      if ((valid_heads() != 0) && chance(mc_grant_percent)) begin
        int candidates [$];
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (heads[c].valid && !(holding && (c == NUM_CLASSES - 1))) candidates.push_back(c);
        end
        if (candidates.size() == 0) begin
          grant.kind <= GRANT_NONE;
        end else begin
          grant.mc_class <= CLASS_W'(candidates[$urandom_range(candidates.size() - 1)]);
          if (chance(release_percent)) begin
            grant.kind <= GRANT_RELEASE;
          end else begin
            grant.kind <= GRANT_MULTICAST;
            grant.free <= chance(free_percent);
          end
        end
      end else if (chance(grant_percent)) begin
        int j;
        j = random_nonempty_edge();
        if (chance(empty_grant_percent) || (j < 0 && chance(empty_grant_percent * 4))) begin
          j = $urandom_range(NUM_PORTS - 1);
        end

        // Grant to the queue of the cell enqueued in this slot
        if (enq_expected && chance(same_slot_percent)) begin
          j = enq_expected_output;
          same_slot_grants++;
        end

        // Grants in flight to a port being disabled
        if (chance(doomed_grant_percent)) begin
          int doomed [$];
          for (int k = 0; k < NUM_PORTS; k++) begin
            if ((!cfg.output_enable[k] || !input_active()) && output_grantable(k)) doomed.push_back(k);
          end
          if (doomed.size() != 0) begin
            j = doomed[$urandom_range(doomed.size() - 1)];
            window_grants++;
          end
        end
        if ((j >= 0) && !output_grantable(j)) begin
          j = -1;
        end
        if (j >= 0) begin
          grant.kind        <= GRANT_UNICAST;
          grant.output_port <= PORT_W'(j);
        end
      end
    end else if (chance(5)) begin
      grant.kind <= grant_kind_e'($urandom_range(3));
    end
  endtask

  // Base values of the marking registers, from the run's settings
  int mark_mask;
  int base_queue_min;
  int base_queue_max;
  int base_queue_slope;
  int base_class_min;
  int base_class_max;
  int base_class_slope;

  function automatic void write_mark_register();
    int c;
    c = $urandom_range(NUM_CLASSES - 1);
    case ($urandom_range(6))
      0: cfg.mark_enable[c] <= !cfg.mark_enable[c];
      1: cfg.mark_queue_min[c] <= MARK_DEPTH_W'($urandom_range(2 * base_queue_min + 2));
      2: cfg.mark_queue_max[c] <= MARK_DEPTH_W'($urandom_range(2 * base_queue_max + 2));
      3: cfg.mark_queue_slope[c] <= chance(50) ? MARK_SLOPE_W'(base_queue_slope)
                                                : MARK_SLOPE_W'($urandom);
      4: cfg.mark_class_min[c] <= MARK_DEPTH_W'($urandom_range(2 * base_class_min + 2));
      5: cfg.mark_class_max[c] <= MARK_DEPTH_W'($urandom_range(2 * base_class_max + 2));
      default: cfg.mark_class_slope[c] <= chance(50) ? MARK_SLOPE_W'(base_class_slope)
                                                      : MARK_SLOPE_W'($urandom);
    endcase
  endfunction

  // Reset in mid-traffic: the unit and the reference start again from slot 0,
  // and every queued cell is lost
  int next_reset;
  int unseen_pulses;

  task automatic reset_unit();
    // The enqueue pulse of a transfer in the last phase 0 falls in the first
    // cycle of reset, which is not observed
    if ((phase == 1) && accepted_slot) unseen_pulses++;
    dropped_by_reset += queued_cells();
    resets++;
    rst_n = 1'b0;
    cfg.seed_load <= 1'b0;
    grant.kind <= GRANT_NONE;
    cell_bus.valid <= 1'b0;
    slot_bus.phase <= '0;
    slot_bus.slot  <= '0;
    repeat (3) @(negedge clk);
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) queues[j][c].delete();
      rr_pointer[j]       = 0;
      rr_count[j]         = 0;
      owed[j]             = 1'b0;
      flush_done[j]       = 1'b0;
      output_gone_prev[j] = 1'b0;
      output_seen_slot[j] = -1;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      mc_queues[c].delete();
      heads[c]       = '{valid: 1'b0, fanout: '0, stamp: 0, tag: 0, mark: 1'b0, copies: 0};
      last_fanout[c] = '0;
      xoff_cells[c]  = 0;
    end
    lane_plan.delete();
    return_slots.delete();
    decisions.delete();
    held             = 0;
    deq_expected     = 1'b0;
    enq_expected     = 1'b0;
    accepted_slot    = 1'b0;
    transferring     = 1'b0;
    xoff_expected    = '0;
    steady_due       = '0;
    elig_q           = '0;
    event_fields_q   = '0;
    input_seen_slot  = -1;
    term_sent        = 1'b0;
    term_due         = 1'b0;
    flush_expected   = 1'b0;
    random_state     = mark_seed_state(int'(MARK_SEED_RESET));
    seed_pending     = 1'b0;
    marks_due        = 0;
    pulses_seen      = 0;
    last_enq_slot    = -10;
    last_deq_slot    = -10;
    last_splice_slot = -10;
    now              = 0;
    phase            = 0;
    slot_index++;
    rst_n = 1'b1;
  endtask

  // Run requirements and figures of the marking runs
  task automatic check_marking();
    if ($test$plusargs("expect_marks")) begin
      check((marks != 0) && (marks < mark_decisions),
            $sformatf("%0d of %0d decisions marked, expected some but not all", marks,
                      mark_decisions));
    end
    if ($test$plusargs("expect_ramp")) begin
      check((ramp_marks != 0) && (ramp_marks < ramp_decisions),
            $sformatf("%0d of %0d ramp decisions marked", ramp_marks, ramp_decisions));
    end
    if ($test$plusargs("expect_queue_only")) begin
      check(queue_only_marks != 0, "no mark by the queue depth alone");
    end
    if ($test$plusargs("expect_class_only")) begin
      check(class_only_marks != 0, "no mark by the class depth alone");
    end
    if ($test$plusargs("expect_inverted")) begin
      check(inverted_marks != 0, "no mark between MAX and MIN with MAX below MIN");
    end
    if ($test$plusargs("expect_same_slot")) begin
      check(enqueue_dependent != 0, "no decision that depends on the cell enqueued in its slot");
    end
    if ($test$plusargs("expect_mc_marks")) begin
      check((mc_marks != 0) && (mc_marks < mc_decisions) && (repeated_marked_heads != 0),
            $sformatf("%0d of %0d multicast decisions marked, %0d marked heads sent twice or more",
                      mc_marks, mc_decisions, repeated_marked_heads));
    end
    if ($test$plusargs("expect_disabled")) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (!mark_mask[c]) begin
          check((class_marks[c] == 0) && (class_decisions[c] != 0),
                $sformatf("disabled class %0d: %0d of %0d decisions marked", c, class_marks[c],
                          class_decisions[c]));
        end else begin
          check(class_marks[c] != 0, $sformatf("enabled class %0d never marked", c));
        end
      end
    end
    if (seed_load_percent != 0) check(seed_loads != 0, "no marking LFSR seed load");
    if (mark_write_near) check(mark_writes_near != 0, "no marking register write near phase 7");
    if (reset_period != 0) begin
      check(resets != 0, "no reset in a reset run");
      if (mark_mask != 0) check(marks_after_reset != 0, "no mark after a reset");
    end
    if ((mark_mask != 0) || (mark_write_percent != 0)) begin
      $display("[%0dx%0d] marking: %0d decisions, %0d marked (%0d multicast of %0d, %0d copies), ramp %0d of %0d, queue only %0d, class only %0d, MAX below MIN %0d, enqueue dependent %0d of %0d same-slot grants, %0d seed loads, %0d writes near phase 7, %0d resets",
               NUM_PORTS, NUM_CELLS, mark_decisions, marks, mc_marks, mc_decisions, marked_copies,
               ramp_marks, ramp_decisions, queue_only_marks, class_only_marks, inverted_marks,
               enqueue_dependent, same_slot_grants, seed_loads, mark_writes_near, resets);
      $display("[%0dx%0d] marking by queue depth: below MIN %0d of %0d, lower ramp %0d of %0d, upper ramp %0d of %0d, at MAX %0d of %0d",
               NUM_PORTS, NUM_CELLS, band_marks[0], band_decisions[0], band_marks[1],
               band_decisions[1], band_marks[3], band_decisions[3], band_marks[2],
               band_decisions[2]);
    end
  endtask

  function automatic int queued_cells();
    int total;
    total = 0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        total += queues[j][c].size();
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      total += mc_queues[c].size();
    end
    return total;
  endfunction

  initial begin
    done   = 1'b0;
    errors = 0;
    rst_n  = 1'b0;
    port_id = '0;
    slot_bus.phase = '0;
    slot_bus.slot  = '0;
    cell_bus.valid = 1'b0;
    cell_bus.data  = '0;
    grant.kind        = GRANT_NONE;
    grant.output_port = '0;
    grant.free        = 1'b0;
    grant.mc_class    = '0;
    cfg.input_enable  = '1;
    cfg.output_enable = '1;
    cfg.class_weight  = 16'h1111;
    cfg.weight_mode   = WEIGHT_QUEUE_LENGTH;
    cfg.age_threshold = 16'h0400;
    cfg.age_boost     = 8'h40;
    cfg.mc_age_threshold = 16'h0400;
    cfg.pack_timeout  = 16'h0040;
    cfg.rnd_seed      = 32'h2545F491;
    cfg.search_seed   = 32'h9E3779B9;
    cfg.seed_load     = 1'b0;
    cfg.group_mask    = '0;
    cfg.pause_enable  = '0;
    cfg.class_limit   = CLASS_LIMIT_W'(64);
    cfg.watchdog_slots = '0;
    cfg.xoff_threshold = '1;
    cfg.xon_threshold  = '1;
    cfg.mark_enable    = '0;
    cfg.mark_seed      = MARK_SEED_RESET;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cfg.mark_queue_min[c]   = MARK_DEPTH_W'(16'h0010);
      cfg.mark_queue_max[c]   = MARK_DEPTH_W'(16'h0040);
      cfg.mark_queue_slope[c] = MARK_SLOPE_W'(16'h0555);
      cfg.mark_class_min[c]   = MARK_DEPTH_W'(16'h0040);
      cfg.mark_class_max[c]   = MARK_DEPTH_W'(16'h0100);
      cfg.mark_class_slope[c] = MARK_SLOPE_W'(16'h0155);
    end
    block.blocked     = '0;
    blocked_before    = '0;

    wait (enable);

    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end

    if (!$value$plusargs("slots=%d", total_slots)) total_slots = 3000;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("cell_pct=%d", cell_percent)) cell_percent = 70;
    if (!$value$plusargs("grant_pct=%d", grant_percent)) grant_percent = 70;
    if (!$value$plusargs("empty_pct=%d", empty_grant_percent)) empty_grant_percent = 10;
    if (!$value$plusargs("hot_pct=%d", hot_percent)) hot_percent = 30;
    if (!$value$plusargs("mc_pct=%d", mc_percent)) mc_percent = 0;
    if (!$value$plusargs("mc_grant_pct=%d", mc_grant_percent)) mc_grant_percent = 0;
    if (!$value$plusargs("free_pct=%d", free_percent)) free_percent = 50;
    if (!$value$plusargs("release_pct=%d", release_percent)) release_percent = 10;
    if (!$value$plusargs("cont_pct=%d", cont_percent)) cont_percent = 30;
    if (!$value$plusargs("group_write_pct=%d", group_write_percent)) group_write_percent = 0;
    if (!$value$plusargs("groups=%d", group_span)) group_span = NUM_GROUPS;
    if (!$value$plusargs("classes=%d", class_span)) class_span = NUM_CLASSES;
    if (!$value$plusargs("mc_hold=%d", hold_slots)) hold_slots = 0;
    holding = 1'b0;
    if (!$value$plusargs("input_disable_pml=%d", input_disable_permille)) input_disable_permille = 0;
    if (!$value$plusargs("output_disable_pml=%d", output_disable_permille)) begin
      output_disable_permille = 0;
    end
    if (!$value$plusargs("enable_pct=%d", enable_percent)) enable_percent = 2;
    if (!$value$plusargs("doomed_grant_pct=%d", doomed_grant_percent)) doomed_grant_percent = 0;
    if (!$value$plusargs("block_pct=%d", block_toggle_percent)) block_toggle_percent = 0;
    if (!$value$plusargs("block_outputs=%d", block_span)) block_span = NUM_PORTS;
    if (block_span > NUM_PORTS) block_span = NUM_PORTS;
    if (!$value$plusargs("threshold_write_pct=%d", threshold_write_percent)) begin
      threshold_write_percent = 0;
    end
    if ($value$plusargs("xoff=%d", xoff_base)) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        cfg.xoff_threshold[c] = THRESHOLD_W'(xoff_base + 8 * c);
        cfg.xon_threshold[c]  = THRESHOLD_W'(xoff_base / 2);
      end
    end else begin
      xoff_base = NUM_CELLS / 4;
    end
    if ($value$plusargs("xon=%d", xon_base)) begin
      for (int c = 0; c < NUM_CLASSES; c++) cfg.xon_threshold[c] = THRESHOLD_W'(xon_base);
    end
    if (!$value$plusargs("fill=%d", fill_slots)) fill_slots = 16;
    if (!$value$plusargs("mark_enable=%h", mark_mask)) mark_mask = 0;
    if (!$value$plusargs("queue_min=%d", base_queue_min)) base_queue_min = 16;
    if (!$value$plusargs("queue_max=%d", base_queue_max)) base_queue_max = 64;
    if (!$value$plusargs("queue_slope=%d", base_queue_slope)) base_queue_slope = 16'h0555;
    if (!$value$plusargs("class_min=%d", base_class_min)) base_class_min = 64;
    if (!$value$plusargs("class_max=%d", base_class_max)) base_class_max = 256;
    if (!$value$plusargs("class_slope=%d", base_class_slope)) base_class_slope = 16'h0155;
    if (!$value$plusargs("mark_write_pct=%d", mark_write_percent)) mark_write_percent = 0;
    mark_write_near = $test$plusargs("mark_write_near");
    if (!$value$plusargs("seed_load_pct=%d", seed_load_percent)) seed_load_percent = 0;
    if (!$value$plusargs("seed_write_pct=%d", seed_write_percent)) seed_write_percent = 0;
    if (!$value$plusargs("same_slot_pct=%d", same_slot_percent)) same_slot_percent = 0;
    if (!$value$plusargs("reset_slots=%d", reset_period)) reset_period = 0;
    cfg.mark_enable = NUM_CLASSES'(mark_mask);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cfg.mark_queue_min[c]   = MARK_DEPTH_W'(base_queue_min);
      cfg.mark_queue_max[c]   = MARK_DEPTH_W'(base_queue_max);
      cfg.mark_queue_slope[c] = MARK_SLOPE_W'(base_queue_slope);
      cfg.mark_class_min[c]   = MARK_DEPTH_W'(base_class_min);
      cfg.mark_class_max[c]   = MARK_DEPTH_W'(base_class_max);
      cfg.mark_class_slope[c] = MARK_SLOPE_W'(base_class_slope);
    end
    marks_due    = 0;
    pulses_seen  = 0;
    seed_pending = 1'b0;

    xoff_expected = '0;
    elig_q        = '0;
    steady_due    = '0;
    for (int c = 0; c < NUM_CLASSES; c++) loaded_cells[c] = -1;
    steady_high_slots = 0;
    steady_low_slots  = 0;
    input_seen_slot  = -1;
    last_deq_slot    = -10;
    last_enq_slot    = -10;
    last_splice_slot = -10;
    term_sent        = 1'b0;
    term_due         = 1'b0;
    term_cycle       = 0;
    flush_expected   = 1'b0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      output_seen_slot[j] = -1;
      owed[j]             = 1'b0;
      flush_done[j]       = 1'b0;
      output_gone_prev[j] = 1'b0;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      cfg.group_mask[g] = NUM_PORTS'({$urandom, $urandom});
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      last_fanout[c] = '0;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      heads[c] = '{valid: 1'b0, fanout: '0, stamp: 0, tag: 0, mark: 1'b0, copies: 0};
    end
    accepted_slot = 1'b0;
    port_id = PORT_W'($urandom_range(NUM_PORTS - 1));
    random_state = mark_seed_state(int'(MARK_SEED_RESET));
    next_reset   = 8 * reset_period + $urandom_range(7);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cfg.class_weight[c] = CLASS_WEIGHT_W'($urandom_range(15));
    end

    for (int j = 0; j < NUM_PORTS; j++) begin
      rr_pointer[j] = 0;
      rr_count[j]   = 0;
    end
    held         = 0;
    next_tag     = 1;
    presenting   = 1'b0;
    transferring = 1'b0;
    deq_expected = 1'b0;
    enq_expected = 1'b0;

    repeat (5) @(negedge clk);

    event_fields_q = '0;

    // Inputs change at the falling edge and outputs are read one time unit
    // later, both ahead of the rising edge that ends the cycle. Slot 0 starts
    // in the first cycle after reset.
    rst_n      = 1'b1;
    now        = 0;
    phase      = 0;
    slot_index = 0;
    cycles     = 0;

    forever begin
      bit stopping;
      bit finished;
      stopping = (slot_index >= total_slots);
      slot_bus.phase <= PHASE_W'(phase);
      slot_bus.slot  <= TS_W'(now);
      drive(phase, stopping);
      #1;
      observe();
      finished = stopping && (queued_cells() == 0) && (lane_plan.size() == 0)
                 && !deq_expected && (phase == 7) && (held == return_slots.size());
      if (finished) break;
      if (phase == 7) begin
        slot_index++;
        now = (now + 1) & 32'hFFFF;
      end
      phase = (phase + 1) % 8;
      cycles++;
      if (cycles > 8 * (total_slots + 4 * NUM_CELLS + 100)) begin
        $fatal(1, "TEST FAILED [%0dx%0d]: watchdog after %0d cycles", NUM_PORTS, NUM_CELLS, cycles);
      end
      @(negedge clk);
      if ((reset_period != 0) && !stopping && (cycles == next_reset)) begin
        reset_unit();
        next_reset = cycles + 8 * reset_period + $urandom_range(7);
      end
    end

    check(enqueued == dequeued + flushed + dropped_by_reset,
          $sformatf("%0d cells in, %0d out, %0d flushed, %0d lost to resets", enqueued, dequeued,
                    flushed, dropped_by_reset));
    check((marks_due == 0) && (pulses_seen == 0), "marked-cell pulses left after the last slot");
    check_marking();
    if (output_disable_permille != 0) begin
      check(flush_events != 0, "no flush event in a run with output disables");
    end
    if (input_disable_permille != 0) begin
      check(term_requests != 0, "no termination request in a run with input disables");
    end
    if ((input_disable_permille != 0) || (output_disable_permille != 0)) begin
      $display("[%0dx%0d] disable: %0d input and %0d output disables, %0d termination requests, %0d flush events, %0d cells flushed, %0d discarded, %0d grants to inactive ports, %0d null multicast grants, %0d splices meeting an enqueue, %0d meeting a dequeue",
               NUM_PORTS, NUM_CELLS, input_disables, output_disables, term_requests, flush_events,
               flushed, discarded, window_grants, null_mc_grants, enqueue_meets, dequeue_meets);
    end
    if (block_toggle_percent != 0) begin
      check(blocked_nulls != 0, "no null cell from blocked classes in a run with blocking");
      check(elig_masked != 0, "no eligible count reduced by blocking in a run with blocking");
      $display("[%0dx%0d] blocking: %0d null cells with only blocked classes, %0d picks beside a blocked class, %0d eligible counts reduced by blocking, %0d at the cap",
               NUM_PORTS, NUM_CELLS, blocked_nulls, blocked_picks, elig_masked, elig_full);
    end
    if ($test$plusargs("xoff=")) begin
      check((xoff_rises != 0) && (xoff_falls != 0), "XOFF neither rose nor fell in an XOFF run");
      $display("[%0dx%0d] XOFF: %0d rises, %0d falls, %0d slots with XOFF, %0d drops by an inactive input",
               NUM_PORTS, NUM_CELLS, xoff_rises, xoff_falls, xoff_slot_pulses, xoff_inactive_drops);
    end
    if (mode == "plateau") begin
      check(steady_high_slots >= total_slots / 2,
            $sformatf("only %0d slots of a steady count at or above XOFF with XON at or above it",
                      steady_high_slots));
      $display("[%0dx%0d] plateau: %0d steady slots with XOFF expected high, %0d low, last counts %0d %0d %0d %0d",
               NUM_PORTS, NUM_CELLS, steady_high_slots, steady_low_slots, loaded_cells[0],
               loaded_cells[1], loaded_cells[2], loaded_cells[3]);
    end
    if (hold_slots != 0) begin
      check(grants_beside_hold != 0, "no multicast grant while the held head was valid");
      if ($test$plusargs("xoff=")) begin
        check(class_rises[NUM_CLASSES-1] != 0, "XOFF of the held class never rose");
        for (int c = 0; c < NUM_CLASSES - 1; c++) begin
          check(class_rises[c] == 0, $sformatf("XOFF of class %0d rose beside the held head", c));
        end
      end
      $display("[%0dx%0d] held head: %0d grants of other classes while it was valid, XOFF rises per class %0d %0d %0d %0d",
               NUM_PORTS, NUM_CELLS, grants_beside_hold, class_rises[0], class_rises[1],
               class_rises[2], class_rises[3]);
    end
    check(enqueue_pulses + unseen_pulses == enqueued,
          $sformatf("%0d enqueue pulses and %0d cut by a reset for %0d cells", enqueue_pulses,
                    unseen_pulses, enqueued));
    check(head_bubbles == 0,
          $sformatf("%0d slots without a multicast head in a multicast stream", head_bubbles));
    // A stream keeps one cell per class queue at most, so only the other
    // multicast runs must grant among several heads
    if ((class_span > 1) && (mc_reads + mc_releases > 20)) begin
      check($countones(classes_granted) >= 2, "multicast grants named a single class");
      if (mode != "mc_stream") begin
        check(crowded_grants != 0, "no multicast grant chose among two or more valid heads");
      end
    end
    if (mc_percent != 0) begin
      $display("[%0dx%0d] multicast: %0d cells, %0d heads, %0d reads, %0d freed, %0d released, %0d inherited fanouts differing from the table, %0d group writes, %0d grants among several heads, class mask %0b, %0d updates opening two heads",
               NUM_PORTS, NUM_CELLS, mc_enqueued, head_changes, mc_reads, mc_frees, mc_releases,
               inherited_stale, group_writes, crowded_grants, classes_granted, opened_beside_leave);
    end
    $display("[%0dx%0d] seed %0d mode %s: %0d slots, %0d cells in, %0d out, %0d null grants, %0d slots with enqueue and dequeue, %0d slots not ready, %0d refusals, %0d errors",
             NUM_PORTS, NUM_CELLS, seed, mode, slot_index, enqueued, dequeued, null_grants, both_slots,
             full_slots, refused, errors);
    done = 1'b1;
  end

endmodule
