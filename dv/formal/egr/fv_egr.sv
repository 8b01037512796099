// ============================================================================
// fv_egr.sv : formal harness of the egress credit invariant
// ============================================================================

module fv_egr
  import mps_pkg::*;
(
  input logic                                   clk,
  input logic                                   rst_n,
  input logic                                   grant,
  input logic                                   lane_start,
  input logic [                     BEAT_W-1:0] lane_data,
  input logic                                   tready,
  input logic [                            3:0] output_enable,
  input logic [                            3:0] pause_enable,
  input logic [              CLASS_LIMIT_W-1:0] class_limit,
  input logic [                 WATCHDOG_W-1:0] watchdog_slots,
  input logic [                NUM_CLASSES-1:0] pause,
  input logic [                            3:0] term_request,
  input logic [     $clog2(EGR_FIFO_CELLS)-1:0] probe_slot,
  input logic [     $clog2(EGR_FIFO_CELLS)-1:0] probe_other
);

  localparam int NUM_PORTS = 4;
  localparam int PORT_W    = 2;
  localparam int SLOTS     = EGR_FIFO_CELLS;
  localparam int SLOT_W    = $clog2(SLOTS);
  localparam int COUNT_W   = FIFO_COUNT_W;
  localparam int ENV_W     = 8;
  localparam int SEQ_W     = 8;

  localparam logic [PORT_W-1:0] PORT_ID = 2'd1;

  // --------------------------------------------------------------------------
  // Reset and slot timer
  // --------------------------------------------------------------------------
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
  end

  always_comb begin
    if (initial_cycle) begin
      assume (!rst_n);
    end
  end

  mps_slot_if slot ();

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot.phase <= '0;
      slot.slot  <= '0;
    end else begin
      slot.phase <= slot.phase + 3'd1;
      if (slot.phase == 3'd7) begin
        slot.slot <= slot.slot + 16'd1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  mps_cfg_if #(.NUM_PORTS(NUM_PORTS)) cfg ();
  mps_lane_if                          lane ();
  mps_credit_if                        credit ();
  mps_stat_if                          stat ();
  mps_port_if #(.NUM_PORTS(NUM_PORTS)) port_state ();
  mps_pfc_if                           pfc ();

  assign cfg.input_enable     = '1;
  assign cfg.output_enable    = output_enable;
  assign cfg.class_weight     = '0;
  assign cfg.weight_mode      = WEIGHT_QUEUE_LENGTH;
  assign cfg.age_threshold    = '0;
  assign cfg.age_boost        = '0;
  assign cfg.mc_age_threshold = '0;
  assign cfg.pack_timeout     = '0;
  assign cfg.rnd_seed         = '0;
  assign cfg.search_seed      = '0;
  assign cfg.seed_load        = 1'b0;
  assign cfg.group_mask       = '0;
  assign cfg.pause_enable     = pause_enable;
  assign cfg.class_limit      = class_limit;
  assign cfg.xoff_threshold   = '0;
  assign cfg.xon_threshold    = '0;
  assign cfg.watchdog_slots   = watchdog_slots;

  assign pfc.pause = pause;
  assign pfc.xoff  = '0;

  logic                   m_axis_tvalid;
  logic [     BEAT_W-1:0] m_axis_tdata;
  logic [     KEEP_W-1:0] m_axis_tkeep;
  logic                   m_axis_tlast;
  logic [      TID_W-1:0] m_axis_tid;
  logic [TUSER_OUT_W-1:0] m_axis_tuser;

  mps_egr #(
    .NUM_PORTS(NUM_PORTS)
  ) u_egr (
    .clk          (clk),
    .rst_n        (rst_n),
    .slot         (slot),
    .cfg          (cfg),
    .port_id      (PORT_ID),
    .lane         (lane),
    .credit       (credit),
    .stat         (stat),
    .port         (port_state),
    .pfc          (pfc),
    .term_request (term_request),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tkeep (m_axis_tkeep),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tid   (m_axis_tid),
    .m_axis_tuser (m_axis_tuser)
  );

  // --------------------------------------------------------------------------
  // Rest of the switch
  // --------------------------------------------------------------------------
  // The fill takes a credit for every grant and gets one back for every
  // credit.ret pulse. A granted cell comes as eight consecutive beats, at any
  // time after its grant and back to back with the cell before.
  logic [ENV_W-1:0]      credit_q;
  logic [ENV_W-1:0]      in_flight_q;
  logic                  sending_q;
  logic [BEAT_IDX_W-1:0] send_beat_q;
  logic [BEAT_IDX_W-1:0] lane_beat;
  cell_header_t          lane_header;

  assign lane.valid  = sending_q || lane_start;
  assign lane.sop    = !sending_q && lane_start;
  assign lane.data   = lane_data;
  assign lane_beat   = sending_q ? send_beat_q : '0;
  assign lane_header = cell_header_t'(lane_data[HEADER_W-1:0]);

  always_comb begin
    if (!rst_n) begin
      assume (!grant && !lane_start && (term_request == '0));
    end
    if (grant) begin
      assume (credit_q != '0);
    end
    if (lane_start && !sending_q) begin
      assume (in_flight_q != '0);
    end

    // A source is requested once per disable, never while still pending
    assume ((term_request & port_state.term_pending) == '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_q    <= ENV_W'(EGR_FIFO_CELLS);
      in_flight_q <= '0;
      sending_q   <= 1'b0;
      send_beat_q <= '0;
    end else begin
      credit_q    <= credit_q - ENV_W'(grant) + ENV_W'(credit.ret);
      in_flight_q <= in_flight_q + ENV_W'(grant) - ENV_W'(lane.valid && lane.sop);
      if (lane.valid) begin
        sending_q   <= lane_beat != BEAT_IDX_W'(BEATS_PER_CELL - 1);
        send_beat_q <= lane_beat + BEAT_IDX_W'(1);
      end
    end
  end

  // The beat held in the egress input register
  logic                  reg_valid_q;
  logic [BEAT_IDX_W-1:0] reg_beat_q;
  logic                  reg_null_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_valid_q <= 1'b0;
    end else begin
      reg_valid_q <= lane.valid;
    end
    if (lane.valid) begin
      reg_beat_q <= lane_beat;
      if (lane.sop) begin
        reg_null_q <= lane_header.cell_type == CELL_NULL;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Design state
  // --------------------------------------------------------------------------
  logic                                  in_valid;
  logic                                  in_sop;
  logic                                  writing;
  logic                                  load_busy;
  logic [SLOT_W-1:0]                     wr_cell;
  logic [SLOT_W-1:0]                     rd_cell;
  logic [COUNT_W-1:0]                    fill;
  logic [SLOTS-1:0][SLOT_W-1:0]          link;
  logic [SLOTS-1:0][CLASS_W-1:0]         slot_class;
  logic [SLOTS-1:0][SEQ_W-1:0]           slot_seq;
  logic [SLOTS-1:0]                      used;
  logic [SLOTS-1:0]                      listed;
  logic [SLOTS-1:0]                      drop;
  logic [SLOTS-1:0]                      stale;
  logic [SEQ_W-1:0]                      seq;
  logic [SLOT_W-1:0]                     free_head;
  logic [SLOT_W-1:0]                     free_tail;
  logic [COUNT_W-1:0]                    free_count;
  logic [NUM_CLASSES-1:0][SLOT_W-1:0]    head;
  logic [NUM_CLASSES-1:0][SLOT_W-1:0]    tail;
  logic [NUM_CLASSES-1:0][SEQ_W-1:0]     head_seq;
  logic [NUM_CLASSES-1:0][COUNT_W-1:0]   length;
  logic                                  walk_busy;
  logic                                  walk_at_head;
  logic [CLASS_W-1:0]                    walk_class;
  logic [SLOT_W-1:0]                     walk_prev;
  logic [SLOT_W-1:0]                     walk_cur;

  assign in_valid     = u_egr.in_valid_q;
  assign in_sop       = u_egr.in_sop_q;
  assign writing      = in_valid && !in_sop && !u_egr.in_skip_q;
  assign load_busy    = u_egr.load_busy_q;
  assign wr_cell      = u_egr.wr_cell_q;
  assign rd_cell      = u_egr.rd_cell_q;
  assign fill         = u_egr.fill_q;
  assign link         = u_egr.u_list.link_q;
  assign slot_class   = u_egr.u_list.slot_class_q;
  assign slot_seq     = u_egr.u_list.slot_seq_q;
  assign used         = u_egr.u_list.used_q;
  assign listed       = u_egr.u_list.listed_q;
  assign drop         = u_egr.u_list.drop_q;
  assign stale        = u_egr.u_list.stale_q;
  assign seq          = u_egr.u_list.seq_q;
  assign free_head    = u_egr.u_list.free_head_q;
  assign free_tail    = u_egr.u_list.free_tail_q;
  assign free_count   = u_egr.u_list.free_count_q;
  assign head         = u_egr.u_list.head_q;
  assign tail         = u_egr.u_list.tail_q;
  assign head_seq     = u_egr.u_list.head_seq_q;
  assign length       = u_egr.u_list.length_q;
  assign walk_busy    = u_egr.u_list.walk_busy_q;
  assign walk_at_head = u_egr.u_list.walk_at_head_q;
  assign walk_class   = u_egr.u_list.walk_class_q;
  assign walk_prev    = u_egr.u_list.walk_prev_q;
  assign walk_cur     = u_egr.u_list.walk_cur;

  // List events
  logic               alloc;
  logic               append;
  logic [CLASS_W-1:0] append_class;
  logic               pop;
  logic [CLASS_W-1:0] pick_class;
  logic               unlink;
  logic               free_push;
  logic [SLOT_W-1:0]  free_slot;

  assign alloc        = u_egr.cell_kept;
  assign append       = u_egr.cell_written;
  assign append_class = u_egr.u_list.append_class;
  assign pop          = u_egr.load_start;
  assign pick_class   = u_egr.u_list.pick_class;
  assign unlink       = u_egr.u_list.walk_unlink;
  assign free_push    = u_egr.u_list.free_push;
  assign free_slot    = u_egr.u_list.free_slot;

  // --------------------------------------------------------------------------
  // Positions of every slot in its list
  // --------------------------------------------------------------------------
  // position_q is the place of a listed slot in its class list and
  // free_position_q that of an unused slot in the free list, both counted
  // from the head. They follow the list operations that the design makes.
  logic [SLOTS-1:0][COUNT_W-1:0] position_q;
  logic [SLOTS-1:0][COUNT_W-1:0] free_position_q;
  logic [COUNT_W-1:0]            unlinked_position;

  assign unlinked_position = position_q[walk_cur];

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (!rst_n) begin
        free_position_q[s] <= COUNT_W'(s);
      end else if (free_push && (free_slot == SLOT_W'(s))) begin
        free_position_q[s] <= free_count - COUNT_W'(alloc);
      end else begin
        free_position_q[s] <= free_position_q[s] - COUNT_W'(alloc);
      end

      if (append && (wr_cell == SLOT_W'(s))) begin
        position_q[s] <= length[append_class] - COUNT_W'(pop && (pick_class == append_class));
      end else if (pop && (slot_class[s] == pick_class)) begin
        position_q[s] <= position_q[s] - COUNT_W'(1);
      end else if (unlink && (slot_class[s] == walk_class)
                   && (position_q[s] > unlinked_position)) begin
        position_q[s] <= position_q[s] - COUNT_W'(1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Credit invariant
  // --------------------------------------------------------------------------
  // Held cells: beat 0 in the input register, stored or being written, and
  // returns still pending or on the credit line
  int held;
  int list_total;

  always_comb begin
    held = int'(fill) + int'(u_egr.returns_q) + int'(u_egr.credit_q) + int'(in_valid && in_sop);
    list_total = int'(writing) + int'(load_busy);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      list_total += int'(length[c]);
    end
  end

  // --------------------------------------------------------------------------
  // Helper invariants
  // --------------------------------------------------------------------------
  // Input register against the lane
  logic lane_ok;

  always_comb begin
    lane_ok = (in_valid == reg_valid_q) && (!in_sop || in_valid);
    if (in_valid) begin
      lane_ok &= in_sop == (reg_beat_q == '0);
    end
    if (in_valid && in_sop) begin
      lane_ok &= u_egr.in_null == reg_null_q;
    end
    if (in_valid && !in_sop) begin
      lane_ok &= (u_egr.in_next_beat_q == reg_beat_q) && (u_egr.in_skip_q == reg_null_q);
    end
    if (sending_q) begin
      lane_ok &= reg_valid_q && (send_beat_q == reg_beat_q + BEAT_IDX_W'(1))
              && (reg_beat_q != BEAT_IDX_W'(BEATS_PER_CELL - 1));
    end else if (reg_valid_q) begin
      lane_ok &= reg_beat_q == BEAT_IDX_W'(BEATS_PER_CELL - 1);
    end
  end

  // Counters
  logic count_ok;

  assign count_ok = (int'(fill) == list_total)
                 && (int'(fill) + int'(free_count) == EGR_FIFO_CELLS);

  // Slots: listed slots form the class lists, unused ones the free list, and
  // the only other used slots are the one being written and the one loaded
  function automatic logic slot_check(input logic [SLOT_W-1:0] s);
    logic [CLASS_W-1:0] c;
    logic [ SLOT_W-1:0] next;
    c          = slot_class[s];
    next       = link[s];
    slot_check = !drop[s] || listed[s];
    if (listed[s]) begin
      slot_check &= used[s] && (position_q[s] < length[c]);
      if (position_q[s] == '0) begin
        slot_check &= head[c] == s;
      end
      if (position_q[s] == length[c] - COUNT_W'(1)) begin
        slot_check &= tail[c] == s;
      end else begin
        slot_check &= listed[next] && (slot_class[next] == c)
                   && (position_q[next] == position_q[s] + COUNT_W'(1));
      end
    end else if (used[s]) begin
      slot_check &= (writing && (wr_cell == s)) || (load_busy && (rd_cell == s));
    end else begin
      slot_check &= free_position_q[s] < free_count;
      if (free_position_q[s] == '0) begin
        slot_check &= free_head == s;
      end
      if (free_position_q[s] == free_count - COUNT_W'(1)) begin
        slot_check &= free_tail == s;
      end else begin
        slot_check &= !used[next] && (free_position_q[next] == free_position_q[s] + COUNT_W'(1));
      end
    end
  endfunction

  // Two slots never share a list position
  function automatic logic pair_check(input logic [SLOT_W-1:0] s, input logic [SLOT_W-1:0] t);
    pair_check = 1'b1;
    if (s != t) begin
      if (listed[s] && listed[t] && (slot_class[s] == slot_class[t])) begin
        pair_check &= position_q[s] != position_q[t];
      end
      if (!used[s] && !used[t]) begin
        pair_check &= free_position_q[s] != free_position_q[t];
      end
    end
  endfunction

  // Live arrival numbers lie within 128 and are distinct, because each names
  // its own slot in a table of the slot that took every number last. The
  // table is a memory, so the solver reads it as an array.
  logic [SLOT_W-1:0] owner_q[1 << SEQ_W];

  always_ff @(posedge clk) begin
    if (alloc) begin
      owner_q[seq] <= free_head;
    end
  end

  function automatic logic seq_check(input logic [SLOT_W-1:0] s);
    logic [SEQ_W-1:0] age;
    age       = seq - slot_seq[s];
    seq_check = !used[s] || stale[s]
             || ((age != '0) && (age <= SEQ_W'(128)) && (owner_q[slot_seq[s]] == s));
  endfunction

  logic [SLOTS-1:0] slot_ok;
  logic [SLOTS-1:0] pair_ok;
  logic [SLOTS-1:0] seq_ok;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_ok[s] = slot_check(SLOT_W'(s));
      seq_ok[s]  = seq_check(SLOT_W'(s));
      pair_ok[s] = 1'b1;
      for (int t = s + 1; t < SLOTS; t++) begin
        pair_ok[s] &= pair_check(SLOT_W'(s), SLOT_W'(t));
      end
    end
  end

  // Heads, tails, the free list ends, the cells written and loaded, the walk
  logic [3:0] ends_part;
  logic       ends_ok;

  always_comb begin
    ends_part = '1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (length[c] != '0) begin
        ends_part[0] &= listed[head[c]] && (slot_class[head[c]] == CLASS_W'(c))
                     && (position_q[head[c]] == '0) && (head_seq[c] == slot_seq[head[c]]);
        ends_part[1] &= listed[tail[c]] && (slot_class[tail[c]] == CLASS_W'(c))
                     && (position_q[tail[c]] == length[c] - COUNT_W'(1));
      end
    end
    if (free_count != '0) begin
      ends_part[2] &= !used[free_head] && (free_position_q[free_head] == '0);
      ends_part[2] &= !used[free_tail] && (free_position_q[free_tail] == free_count - COUNT_W'(1));
    end
    if (writing) begin
      ends_part[3] &= used[wr_cell] && !listed[wr_cell];
    end
    if (load_busy) begin
      ends_part[3] &= used[rd_cell] && !listed[rd_cell];
    end
    if (writing && load_busy) begin
      ends_part[3] &= wr_cell != rd_cell;
    end
    if (walk_busy && !walk_at_head) begin
      ends_part[3] &= listed[walk_prev] && (slot_class[walk_prev] == walk_class)
                   && (position_q[walk_prev] < length[walk_class] - COUNT_W'(1));
    end
  end

  assign ends_ok = ends_part == '1;

  // The loader pops only a class that is eligible
  logic pick_ok;

  assign pick_ok = !u_egr.u_list.pick_valid || u_egr.u_list.eligible[pick_class];

  // --------------------------------------------------------------------------
  // Instances at the slots of this cycle's operations
  // --------------------------------------------------------------------------
  // The slot and pair groups hold for every slot, so they hold in particular
  // at the slots that the list operations of a cycle touch and at the probes
  // checked in the next cycle. The induction assumes only these instances of
  // the two groups, which is weaker than assuming them at every slot and far
  // easier to solve.
  localparam int TERMS  = 25;
  localparam int ACTORS = 6;

  logic [ TERMS-1:0][SLOT_W-1:0] term;
  logic [ TERMS-1:0]             term_ok;
  logic [ACTORS-1:0][TERMS-1:0]  term_pair_ok;
  logic [NUM_CLASSES-1:0]        head_seq_ok;
  logic                          instance_ok;

  assign term = {probe_slot, link[probe_slot], probe_other, link[probe_other], walk_prev,
                 walk_cur, link[walk_cur], head, tail, free_head, free_tail, wr_cell, rd_cell,
                 free_slot, link[free_head], link[head[0]], link[head[1]], link[head[2]],
                 link[head[3]]};

  always_comb begin
    for (int i = 0; i < TERMS; i++) begin
      term_ok[i] = slot_check(term[i]);
    end
    for (int a = 0; a < ACTORS; a++) begin
      for (int i = 0; i < TERMS; i++) begin
        term_pair_ok[a][i] = pair_check(term[TERMS-1-a], term[i]);
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      head_seq_ok[c] = seq_check(head[c]);
    end
  end

  assign instance_ok = (term_ok == '1) && (term_pair_ok == '1);

  // --------------------------------------------------------------------------
  // Pause watchdog
  // --------------------------------------------------------------------------
  // The pause time steps at the end of every phase-0 cycle of a pause and is
  // cleared after a cycle outside it, and the pulse comes in the cycle of the
  // fire. The unit's pause counts and fired flags are compared with the
  // registered pause times and flags, and no time is above its saturation
  // value, which makes the comparison inductive.
  localparam int PAUSE_TIME_W = WATCHDOG_W + 1;
  localparam logic [PAUSE_TIME_W-1:0] PAUSE_TIME_MAX = PAUSE_TIME_W'(1) << WATCHDOG_W;

  logic [NUM_CLASSES-1:0]                   paused_ref_q;
  logic [NUM_CLASSES-1:0][PAUSE_TIME_W-1:0] pause_time_q;
  logic [NUM_CLASSES-1:0][PAUSE_TIME_W-1:0] pause_time;
  logic [NUM_CLASSES-1:0]                   fired_ref_q;
  logic [NUM_CLASSES-1:0]                   fire;
  logic [NUM_CLASSES-1:0]                   time_ok;
  logic                                     watchdog_ok;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (!paused_ref_q[c]) begin
        pause_time[c] = '0;
      end else if ((slot.phase == 3'd0) && (pause_time_q[c] != PAUSE_TIME_MAX)) begin
        pause_time[c] = pause_time_q[c] + PAUSE_TIME_W'(1);
      end else begin
        pause_time[c] = pause_time_q[c];
      end
      fire[c] = paused_ref_q[c] && (watchdog_slots != '0) && !fired_ref_q[c] &&
                (pause_time_q[c] > PAUSE_TIME_W'(watchdog_slots));
      time_ok[c] = pause_time_q[c] <= PAUSE_TIME_MAX;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      paused_ref_q <= '0;
      pause_time_q <= '0;
      fired_ref_q  <= '0;
    end else begin
      paused_ref_q <= pause & {NUM_CLASSES{pause_enable[PORT_ID]}};
      pause_time_q <= pause_time;
      fired_ref_q  <= paused_ref_q & (fired_ref_q | fire);
    end
  end

  assign watchdog_ok = (time_ok == '1) && (pfc.paused == paused_ref_q) &&
                       (pfc.watchdog == fire) && (u_egr.paused_slots_q == pause_time_q) &&
                       (u_egr.fired_q == fired_ref_q);

  // --------------------------------------------------------------------------
  // Proof tasks
  // --------------------------------------------------------------------------
  // The input register and the arrival numbers hold on their own. The pick
  // follows from the lists and the arrival numbers of the same cycle. Every
  // other group is proved in tasks of its own, assuming that the credit
  // count, the ends and the pick held one cycle earlier and the slot and pair
  // groups at the instances above, which together make one induction over
  // all of them. A group of slots is asserted for one slot or pair of slots
  // that the solver chose freely one cycle earlier, which covers them all.
  logic              credit_ok;
  logic [5:0]        group_ok;
  logic [5:0]        group_past_q;
  logic              instance_past_q;
  logic              checked;
  logic              checked_past_q;
  logic [SLOT_W-1:0] probe_q;
  logic [SLOT_W-1:0] other_q;
  logic              probe_ok;

  assign credit_ok = (int'(credit_q) + int'(in_flight_q) + held == EGR_FIFO_CELLS) && count_ok
                  && (!alloc || (free_count != '0));
  assign group_ok  = {seq_ok == '1, pick_ok, ends_ok, pair_ok == '1, slot_ok == '1, credit_ok};
  assign checked   = rst_n && !initial_cycle;

  always_ff @(posedge clk) begin
    group_past_q    <= group_ok;
    instance_past_q <= instance_ok;
    checked_past_q  <= checked;
    probe_q         <= probe_slot;
    other_q         <= probe_other;
  end

`ifdef PROVE_LANE
  localparam int GOAL = -1;
`elsif PROVE_SLOTS
  localparam int GOAL = 1;
`elsif PROVE_PAIRS
  localparam int GOAL = 2;
`elsif PROVE_ENDS
  localparam int GOAL = 3;
`elsif PROVE_PICK
  localparam int GOAL = 4;
`elsif PROVE_SEQ
  localparam int GOAL = 5;
`elsif PROVE_WATCHDOG
  localparam int GOAL = 6;
`else
  localparam int GOAL = 0;
`endif

  // The slot and end groups may be split further by the kind of slot and by
  // the end checked
`ifdef PART
  localparam int PART = `PART;
`else
  localparam int PART = -1;
`endif

  logic probe_listed;
  logic probe_used;

  assign probe_listed = listed[probe_q];
  assign probe_used   = used[probe_q];

  always_comb begin
    case (GOAL)
      1: begin
        case (PART)
          0:       probe_ok = !probe_listed || slot_check(probe_q);
          1:       probe_ok = probe_listed || !probe_used || slot_check(probe_q);
          2:       probe_ok = probe_listed || probe_used || slot_check(probe_q);
          default: probe_ok = slot_check(probe_q);
        endcase
      end
      2:       probe_ok = pair_check(probe_q, other_q);
      3:       probe_ok = (PART < 0) ? ends_ok : ends_part[(PART < 0) ? 0 : PART];
      5:       probe_ok = seq_check(probe_slot);
      default: probe_ok = group_ok[((GOAL < 0) || (GOAL > 5)) ? 0 : GOAL];
    endcase
  end

  always_comb begin
    if (checked) begin
      if (GOAL == -1) begin
        assert (lane_ok);
      end else if (GOAL == 6) begin
        assert (watchdog_ok);
      end else if (GOAL == 4) begin
        assume (lane_ok);
        assume (group_ok[3:0] == '1);
        assume (group_ok[5]);
        assume (head_seq_ok == '1);
        assert (pick_ok);
      end else begin
        assume (lane_ok);
        assert (probe_ok);
        if (checked_past_q && (GOAL == 5)) begin
          assume (group_past_q[5]);
        end else if (checked_past_q) begin
          assume (group_past_q[0] && group_past_q[3] && group_past_q[4]);
          assume (instance_past_q);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reachability
  // --------------------------------------------------------------------------
  always_comb begin
    if (rst_n && !initial_cycle) begin
      cover (u_egr.discard_free);
      cover (u_egr.null_removed && u_egr.cell_left);
      cover ((length[0] != '0) && (length[2] != '0) && pop && (pick_class == 2'd2));
    end
  end

endmodule
