// ============================================================================
// mps_vbm.sv : per-input virtual output queue buffer manager
// ============================================================================

module mps_vbm
  import mps_pkg::*;
#(
  parameter int NUM_PORTS = 16,
  parameter int NUM_CELLS = 512
) (
  input logic                                     clk,
  input logic                                     rst_n,
        mps_slot_if.unit                          slot,
        mps_cfg_if.unit                           cfg,
  input logic             [$clog2(NUM_PORTS)-1:0] port_id,
        mps_cell_if.vbm                           cell_in,
        mps_qevt_if.vbm                           qevt,
        mps_grant_if.vbm                          grant,
        mps_mchead_if.vbm                         mchead,
        mps_stat_if.vbm                           stat,
        mps_port_if.vbm                           port,
        mps_pfc_if.vbm                            pfc,
        mps_block_if.unit                         block,
        mps_lane_if.src                           lane
);

  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int NUM_UC_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam int NUM_MC_QUEUES = NUM_CLASSES;
  localparam int NUM_QUEUES = NUM_UC_QUEUES + NUM_MC_QUEUES;
  localparam int QUEUE_W = $clog2(NUM_QUEUES);
  localparam int CELL_W = $clog2(NUM_CELLS);
  localparam int COUNT_W = CELL_W + 1;

  localparam int WINDOW = 2;

  localparam logic [PHASE_W-1:0] PHASE_EVENT_LOAD = 3'd5;
  localparam logic [PHASE_W-1:0] PHASE_MC_INSERT = 3'd1;
  localparam logic [PHASE_W-1:0] PHASE_RETIRE = 3'd5;
  localparam logic [PHASE_W-1:0] PHASE_PICK = 3'd7;
  localparam logic [PHASE_W-1:0] PHASE_FLUSH_PICK = 3'd5;

  // Slots from the first ledger update that sees the input inactive to the
  // termination request. Grants end in the slot after that update, their
  // lane cells two slots later, and the last beat is written at every egress
  // in phase 2 of the slot after the lane.
  localparam int TERM_SLOTS = 5;
  localparam int DRAIN_W = 3;

  typedef struct packed {
    logic [CELL_W-1:0]  pointer;
    logic [TS_W-1:0]    ts;
    logic [GROUP_W-1:0] group;
    logic               cont;
  } mc_entry_t;

  // --------------------------------------------------------------------------
  // Slot phase and count
  // --------------------------------------------------------------------------
  // The broadcast is registered here and advanced by one cycle, so the copies
  // equal slot.phase and slot.slot in every cycle once both have restarted
  // with the shared reset. No path from the slot timer then reaches a macro
  // pin of this unit. The copies are kept, or synthesis would join them with
  // the timer's own registers.
  (* keep *)
  logic [PHASE_W-1:0] phase;
  (* keep *)
  logic [TS_W-1:0]    stamp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
      stamp <= '0;
    end else begin
      phase <= slot.phase + 1'b1;
      stamp <= slot.slot + TS_W'(slot.phase == PHASE_W'(SLOT_CYCLES - 1));
    end
  end

  // --------------------------------------------------------------------------
  // Cell handshake
  // --------------------------------------------------------------------------
  // Only the routing fields of the header are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  cell_header_t                 header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         alloc_ready;
  logic         [   CELL_W-1:0] alloc_cell;
  logic                         accept;
  logic                         arrival_multicast;
  logic         [  QUEUE_W-1:0] arrival_queue;
  logic         [  GROUP_W-1:0] arrival_group;
  logic         [    GROUP_W:0] arrival_info;

  logic                         input_gone;
  logic         [NUM_PORTS-1:0] output_gone;
  logic                         discard;
  logic                         take;

  assign input_gone = !cfg.input_enable[port_id];
  assign output_gone = ~cfg.output_enable;
  assign header = cell_header_t'(cell_in.data[HEADER_W-1:0]);
  assign cell_in.ready = (phase == PHASE_CELL_START) && (alloc_ready || input_gone);
  assign accept = cell_in.valid && cell_in.ready;
  assign arrival_multicast = (header.cell_type == CELL_MULTICAST);
  assign arrival_group = header.dest[GROUP_W-1:0];
  assign arrival_info = {header.cont, arrival_group};

  // A discarded cell keeps the preallocated cell, so nothing is written.
  assign discard = input_gone || (!arrival_multicast && output_gone[header.dest[PORT_W-1:0]]);
  assign take = accept && !discard;

  // Multicast cells map to the class queues above the unicast range.
  always_comb begin
    if (arrival_multicast) begin
      arrival_queue = QUEUE_W'(NUM_UC_QUEUES) + QUEUE_W'(header.cls);
    end else begin
      arrival_queue = QUEUE_W'({header.dest[PORT_W-1:0], header.cls});
    end
  end

  logic                    enq_slot;
  logic      [ PORT_W-1:0] enq_edge;
  mc_entry_t               mc_arrival;
  logic                    mc_arrival_valid;
  logic      [CLASS_W-1:0] mc_arrival_class;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enq_slot         <= 1'b0;
      enq_edge         <= '0;
      mc_arrival_valid <= 1'b0;
      mc_arrival_class <= '0;
      mc_arrival       <= '0;
    end else if (phase == PHASE_CELL_START) begin
      enq_slot         <= take && !arrival_multicast;
      mc_arrival_valid <= take && arrival_multicast;
      if (take) begin
        enq_edge <= header.dest[PORT_W-1:0];
        mc_arrival_class <= header.cls;
        mc_arrival <= '{
          pointer: alloc_cell,
          ts: stamp,
          group: arrival_group,
          cont: header.cont
        };
      end
    end
  end

  // --------------------------------------------------------------------------
  // Class pick
  // --------------------------------------------------------------------------
  // Multicast flags and stamps of the list are not read, the window below
  // keeps its own copy of the multicast queue fronts.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_QUEUES-1:0]                  nonempty;
  logic [NUM_QUEUES-1:0][       TS_W-1:0] head_ts;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ NUM_PORTS-1:0][NUM_CLASSES-1:0] class_nonempty;
  logic                                   grant_valid;
  logic                                   pick_valid;
  logic                                   pick_null;
  logic [    PORT_W-1:0]                  pick_output;
  logic [   CLASS_W-1:0]                  pick_class;

  assign class_nonempty = nonempty[NUM_UC_QUEUES-1:0];
  assign grant_valid    = (phase == PHASE_EVENT) && (grant.kind == GRANT_UNICAST);

  mps_vbm_wrr #(
    .NUM_PORTS(NUM_PORTS)
  ) u_wrr (
    .clk           (clk),
    .rst_n         (rst_n),
    .phase         (phase),
    .grant_valid   (grant_valid),
    .grant_output  (grant.output_port),
    .class_nonempty(class_nonempty),
    .class_blocked (block.blocked),
    .class_weight  (cfg.class_weight),
    .pick_valid    (pick_valid),
    .pick_null     (pick_null),
    .pick_output   (pick_output),
    .pick_class    (pick_class)
  );

  // --------------------------------------------------------------------------
  // Multicast grant
  // --------------------------------------------------------------------------
  // The grant names the head of its class as presented in its slot, which the
  // head update at the end of the same phase may replace, so its cell and
  // class are taken in phase 6 and handed on with the class pick in phase 7.
  logic                   mc_leave;
  logic                   mc_live;
  logic                   mc_grant_null;
  logic                   mc_null;
  logic                   mc_grant_read;
  logic                   mc_grant_mark;
  logic                   mc_grant_dequeue;
  logic [    CLASS_W-1:0] mc_grant_class;
  logic [     CELL_W-1:0] mc_grant_cell;
  logic                   mc_read;
  logic                   mc_mark;
  logic                   mc_dequeue;
  logic [    CLASS_W-1:0] mc_class;
  logic [     CELL_W-1:0] mc_cell;
  logic [     CELL_W-1:0] grant_head_cell;
  logic [NUM_CLASSES-1:0] head_mark;
  logic                   uc_mark;

  assign mc_leave = (phase == PHASE_EVENT)
                    && ((grant.kind == GRANT_RELEASE)
                        || ((grant.kind == GRANT_MULTICAST) && grant.free));

  // A head whose queue has been spliced is gone, so its grant reads a null
  // cell and dequeues nothing.
  assign mc_live = mchead.valid[grant.mc_class] && nonempty[NUM_UC_QUEUES+int'(grant.mc_class)];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mc_grant_read    <= 1'b0;
      mc_grant_mark    <= 1'b0;
      mc_grant_null    <= 1'b0;
      mc_null          <= 1'b0;
      mc_grant_dequeue <= 1'b0;
      mc_grant_class   <= '0;
      mc_grant_cell    <= '0;
      mc_read          <= 1'b0;
      mc_mark          <= 1'b0;
      mc_dequeue       <= 1'b0;
      mc_class         <= '0;
      mc_cell          <= '0;
    end else begin
      if (phase == PHASE_EVENT) begin
        mc_grant_read    <= (grant.kind == GRANT_MULTICAST);
        mc_grant_mark    <= head_mark[grant.mc_class];
        mc_grant_null    <= !mc_live;
        mc_grant_dequeue <= mc_leave && mc_live;
        mc_grant_class   <= grant.mc_class;
        mc_grant_cell    <= grant_head_cell;
      end
      if (phase == PHASE_PICK) begin
        mc_read    <= mc_grant_read;
        mc_mark    <= mc_grant_mark;
        mc_null    <= mc_grant_null;
        mc_dequeue <= mc_grant_dequeue;
        mc_class   <= mc_grant_class;
        mc_cell    <= mc_grant_cell;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Flush control
  // --------------------------------------------------------------------------
  // The port state is sampled with the cell handshake, so a slot either
  // enqueues to an edge or flushes it, never both.
  logic [NUM_QUEUES-1:0]                  flush_mask;
  logic                                   splice_valid;
  logic [   QUEUE_W-1:0]                  splice_queue;
  logic                                   splice_land;
  logic [   COUNT_W-1:0]                  splice_length;
  logic                                   input_flush;
  logic [ NUM_PORTS-1:0]                  output_flush;
  logic [ NUM_PORTS-1:0]                  edge_flush;
  logic [ NUM_PORTS-1:0]                  splice_hit;
  logic [ NUM_PORTS-1:0][NUM_CLASSES-1:0] edge_left;
  logic [ NUM_PORTS-1:0]                  event_ready;
  logic [ NUM_PORTS-1:0]                  owed;
  logic [ NUM_PORTS-1:0]                  owed_next;
  logic [ NUM_PORTS-1:0]                  clean_next;
  logic [ NUM_PORTS-1:0]                  edge_clean;
  logic [ NUM_PORTS-1:0]                  flush_done;
  logic [ NUM_PORTS-1:0]                  output_gone_q;
  logic                                   event_found;
  logic [    PORT_W-1:0]                  event_output;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_flush  <= 1'b0;
      output_flush <= '0;
    end else if (phase == PHASE_CELL_START) begin
      input_flush  <= input_gone;
      output_flush <= output_gone;
    end
  end

  assign edge_flush = output_flush | {NUM_PORTS{input_flush}};

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        flush_mask[NUM_CLASSES*j+c] = edge_flush[j];
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      flush_mask[NUM_UC_QUEUES+c] = input_flush;
    end
  end

  // An edge owes its flush event from its first splice until its four class
  // queues are empty, which a grant in flight can also bring about. The event
  // is picked in phase 5 from the splice registered in phase 4, while the flag
  // of the spliced queue is still set, so the queue is masked here.
  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      splice_hit[j] = splice_valid && (splice_queue < QUEUE_W'(NUM_UC_QUEUES))
                      && (splice_queue[QUEUE_W-1:CLASS_W] == (QUEUE_W - CLASS_W)'(j));
      edge_left[j] = class_nonempty[j];
      if (splice_hit[j]) begin
        edge_left[j][splice_queue[CLASS_W-1:0]] = 1'b0;
      end
      event_ready[j] = (owed[j] || splice_hit[j]) && (edge_left[j] == '0);
    end

    event_found  = 1'b0;
    event_output = '0;
    for (int j = NUM_PORTS - 1; j >= 0; j--) begin
      if (event_ready[j]) begin
        event_found  = 1'b1;
        event_output = PORT_W'(j);
      end
    end

    for (int j = 0; j < NUM_PORTS; j++) begin
      owed_next[j]  = (owed[j] || splice_hit[j]) && !(event_found && (event_output == PORT_W'(j)));
      clean_next[j] = (edge_left[j] == '0) && !owed_next[j];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed       <= '0;
      edge_clean <= '0;
    end else if (phase == PHASE_FLUSH_PICK) begin
      owed       <= owed_next;
      edge_clean <= clean_next;
    end
  end

  // The flush of an output is done once its edge is clean after a whole
  // slot of flushing, and its flush event, if any, has been presented.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_done    <= '0;
      output_gone_q <= '0;
    end else begin
      output_gone_q <= output_gone;
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (!output_gone[j]) begin
          flush_done[j] <= 1'b0;
        end else if ((phase == PHASE_EVENT) && output_flush[j] && edge_clean[j]) begin
          flush_done[j] <= 1'b1;
        end
      end
    end
  end

  assign port.output_flushing = |(output_gone_q & ~flush_done);

  // Input drain and termination request
  logic               ledger_seen;
  logic [DRAIN_W-1:0] drain_slots;
  logic               input_clean;
  logic               term_sent;
  logic               flushed;

  assign input_clean = (nonempty == '0) && (owed == '0) && !splice_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || !input_gone) begin
      ledger_seen       <= 1'b0;
      drain_slots       <= '0;
      term_sent         <= 1'b0;
      flushed           <= 1'b0;
      port.term_request <= 1'b0;
    end else begin
      port.term_request <= 1'b0;
      if (phase == PHASE_EVENT) begin
        ledger_seen <= 1'b1;
      end
      if ((phase == PHASE_PICK) && ledger_seen && (drain_slots != DRAIN_W'(TERM_SLOTS))) begin
        drain_slots <= drain_slots + DRAIN_W'(1);
      end
      if ((phase == PHASE_CELL_START) && (drain_slots == DRAIN_W'(TERM_SLOTS)) && input_clean
          && !term_sent) begin
        term_sent         <= 1'b1;
        port.term_request <= 1'b1;
      end
      flushed <= term_sent;
    end
  end

  assign port.vbm_flushed = flushed && input_gone;

  // --------------------------------------------------------------------------
  // Queue lists
  // --------------------------------------------------------------------------
  logic                               deq_valid;
  logic                               list_deq_valid;
  logic [   QUEUE_W-1:0]              list_deq_queue;
  logic [    CELL_W-1:0]              deq_cell;
  logic                               peek_valid;
  logic [    CELL_W-1:0]              peek_cell;
  logic [    CELL_W-1:0]              peek_next;
  logic [      TS_W-1:0]              peek_ts;
  logic [     GROUP_W:0]              peek_info;

  logic [NUM_QUEUES-1:0][COUNT_W-1:0] queue_lengths;

  // List and store observation, read by the bound checker and, for the
  // enqueue step, by the class cell counts
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               obs_enq_active;
  logic [   QUEUE_W-1:0]              obs_enq_queue;
  logic [    CELL_W-1:0]              obs_enq_cell;
  logic                               obs_deq_pending;
  logic                               obs_retire_valid;
  logic [    CELL_W-1:0]              obs_retire_cell;
  logic [   COUNT_W-1:0]              obs_free_length;
  logic [    CELL_W-1:0]              obs_free_head;
  logic [   COUNT_W-1:0]              obs_high_water;
  logic                               obs_pop_list;
  logic [           3:0]              obs_head_access;
  logic [           3:0]              obs_tail_access;
  logic [           5:0]              obs_link_access;
  logic [           1:0]              obs_even_access;
  logic [           1:0]              obs_odd_access;
  /* verilator lint_on UNUSEDSIGNAL */

  // A grant is unicast, multicast or release, never two at once, so the
  // dequeue step of the list is shared.
  assign deq_valid = pick_valid && !pick_null;
  assign list_deq_valid = deq_valid || mc_dequeue;
  assign list_deq_queue = mc_dequeue ? QUEUE_W'(NUM_UC_QUEUES) + QUEUE_W'(mc_class)
                                     : QUEUE_W'({pick_output, pick_class});

  mps_vbm_list #(
    .NUM_QUEUES(NUM_QUEUES),
    .NUM_CELLS (NUM_CELLS),
    .INFO_W    (GROUP_W + 1)
  ) u_list (
    .clk             (clk),
    .rst_n           (rst_n),
    .phase           (phase),
    .stamp           (stamp),
    .alloc_ready     (alloc_ready),
    .alloc_cell      (alloc_cell),
    .alloc_take      (take),
    .alloc_queue     (arrival_queue),
    .alloc_info      (arrival_info),
    .deq_valid       (list_deq_valid),
    .deq_queue       (list_deq_queue),
    .deq_cell        (deq_cell),
    .nonempty        (nonempty),
    .head_ts         (head_ts),
    .queue_lengths   (queue_lengths),
    .flush_mask      (flush_mask),
    .splice_valid    (splice_valid),
    .splice_queue    (splice_queue),
    .splice_land     (splice_land),
    .splice_length   (splice_length),
    .peek_valid      (peek_valid),
    .peek_cell       (peek_cell),
    .peek_next       (peek_next),
    .peek_ts         (peek_ts),
    .peek_info       (peek_info),
    .obs_enq_active  (obs_enq_active),
    .obs_enq_queue   (obs_enq_queue),
    .obs_enq_cell    (obs_enq_cell),
    .obs_deq_pending (obs_deq_pending),
    .obs_retire_valid(obs_retire_valid),
    .obs_retire_cell (obs_retire_cell),
    .obs_free_length (obs_free_length),
    .obs_free_head   (obs_free_head),
    .obs_high_water  (obs_high_water),
    .obs_pop_list    (obs_pop_list),
    .obs_head_access (obs_head_access),
    .obs_tail_access (obs_tail_access),
    .obs_link_access (obs_link_access)
  );

  // --------------------------------------------------------------------------
  // Multicast window
  // --------------------------------------------------------------------------
  // The first two cells of every multicast queue are kept in flops, so the
  // head of a class can advance at every update. A multicast enqueue enters
  // the window in phase 1. After the head of a class leaves, the second
  // entry is refilled from the link word of the new head, peeked in phase 7
  // and taken in phase 0.
  mc_entry_t [NUM_CLASSES-1:0][ WINDOW-1:0] window;
  logic      [NUM_CLASSES-1:0][COUNT_W-1:0] mc_length;
  logic                                     refill_valid;
  logic      [    CLASS_W-1:0]              refill_class;

  logic      [NUM_CLASSES-1:0]              leave;
  logic      [NUM_CLASSES-1:0]              promote;
  logic      [NUM_CLASSES-1:0]              opening;
  logic      [NUM_CLASSES-1:0][COUNT_W-1:0] leave_length;

  assign peek_valid      = refill_valid;
  assign peek_cell       = window[refill_class][WINDOW-2].pointer;
  assign grant_head_cell = window[grant.mc_class][0].pointer;

  // A class whose head leaves promotes its second cell. A class whose head is
  // not valid and whose queue holds a cell was opened by the enqueue of this
  // slot, as the update leaves every nonempty class with a valid head.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      leave[c]        = mc_leave && (grant.mc_class == CLASS_W'(c)) && mchead.valid[c];
      leave_length[c] = mc_length[c] - COUNT_W'(leave[c]);
      promote[c]      = leave[c] && (mc_length[c] >= COUNT_W'(2));
      opening[c]      = !mchead.valid[c] && (mc_length[c] != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mc_length    <= '0;
      refill_valid <= 1'b0;
      refill_class <= '0;
    end else begin
      if ((phase == PHASE_CELL_START) && refill_valid) begin
        refill_valid <= 1'b0;
      end
      if ((phase == PHASE_MC_INSERT) && mc_arrival_valid) begin
        mc_length[mc_arrival_class] <= mc_length[mc_arrival_class] + COUNT_W'(1);
      end
      if (phase == PHASE_EVENT) begin
        mc_length    <= leave_length;
        refill_valid <= (leave != '0) && (leave_length[grant.mc_class] >= COUNT_W'(WINDOW));
        refill_class <= grant.mc_class;
        if (input_flush) begin
          mc_length    <= '0;
          refill_valid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((phase == PHASE_CELL_START) && refill_valid) begin
      window[refill_class][WINDOW-1] <= '{
        pointer: peek_next,
        ts: peek_ts,
        group: peek_info[GROUP_W-1:0],
        cont: peek_info[GROUP_W]
      };
    end
    if ((phase == PHASE_MC_INSERT) && mc_arrival_valid) begin
      for (int e = 0; e < WINDOW; e++) begin
        if (mc_length[mc_arrival_class] == COUNT_W'(e)) begin
          window[mc_arrival_class][e] <= mc_arrival;
        end
      end
    end
    if (phase == PHASE_EVENT) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (leave[c]) begin
          for (int e = 0; e < WINDOW - 1; e++) begin
            window[c][e] <= window[c][e+1];
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Head update and fanout latch
  // --------------------------------------------------------------------------
  // At most one class promotes, the one of the grant, and at most one opens,
  // the one of the enqueue, so two reads of the group table serve every
  // update. The table is read in phase 6 only, so a write up to phase 5 is
  // seen by the update.
  logic                                  promote_cont;
  logic [    GROUP_W-1:0]                promote_group;
  logic [NUM_CLASSES-1:0][NUM_PORTS-1:0] last_fanout;
  logic [  NUM_PORTS-1:0]                promote_fanout;
  logic [  NUM_PORTS-1:0]                open_fanout;

  assign promote_cont  = window[grant.mc_class][1].cont;
  assign promote_group = window[grant.mc_class][1].group;

  // A cell with cont set takes the fanout of the previous head of its class
  always_comb begin
    if (promote_cont) begin
      promote_fanout = last_fanout[grant.mc_class];
    end else begin
      promote_fanout = cfg.group_mask[promote_group];
    end
    if (mc_arrival.cont) begin
      open_fanout = last_fanout[mc_arrival_class];
    end else begin
      open_fanout = cfg.group_mask[mc_arrival.group];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_fanout   <= '0;
      mchead.valid  <= '0;
      mchead.fanout <= '0;
      mchead.ts     <= '0;
    end else if ((phase == PHASE_EVENT) && input_flush) begin
      mchead.valid  <= '0;
      mchead.fanout <= '0;
      mchead.ts     <= '0;
    end else if (phase == PHASE_EVENT) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        mchead.valid[c] <= (leave_length[c] != '0);
        if (promote[c]) begin
          last_fanout[c]   <= promote_fanout;
          mchead.fanout[c] <= promote_fanout;
          mchead.ts[c]     <= window[c][1].ts;
        end else if (opening[c]) begin
          last_fanout[c]   <= open_fanout;
          mchead.fanout[c] <= open_fanout;
          mchead.ts[c]     <= window[c][0].ts;
        end else if (leave[c]) begin
          mchead.fanout[c] <= '0;
          mchead.ts[c]     <= '0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Queue events
  // --------------------------------------------------------------------------
  logic [TS_W-1:0] enq_oldest_ts;
  logic [TS_W-1:0] deq_oldest_ts;

  mps_vbm_oldest #(
    .NUM_PORTS(NUM_PORTS)
  ) u_enq_oldest (
    .clk           (clk),
    .stamp         (stamp),
    .edge_output   (enq_edge),
    .class_nonempty(class_nonempty),
    .class_head_ts (head_ts[NUM_UC_QUEUES-1:0]),
    .oldest_ts     (enq_oldest_ts)
  );

  mps_vbm_oldest #(
    .NUM_PORTS(NUM_PORTS)
  ) u_deq_oldest (
    .clk           (clk),
    .stamp         (stamp),
    .edge_output   (pick_output),
    .class_nonempty(class_nonempty),
    .class_head_ts (head_ts[NUM_UC_QUEUES-1:0]),
    .oldest_ts     (deq_oldest_ts)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qevt.enq_valid   <= 1'b0;
      qevt.enq_output  <= '0;
      qevt.enq_head_ts <= '0;
      qevt.deq_valid   <= 1'b0;
      qevt.deq_null    <= 1'b0;
      qevt.deq_output  <= '0;
      qevt.deq_head_ts <= '0;
      qevt.flush_valid <= 1'b0;
      qevt.flush_output <= '0;
    end else begin
      qevt.enq_valid   <= (phase == PHASE_EVENT_LOAD) && enq_slot;
      qevt.deq_valid   <= (phase == PHASE_EVENT_LOAD) && pick_valid;
      qevt.flush_valid <= (phase == PHASE_EVENT_LOAD) && event_found;
      if (phase == PHASE_EVENT_LOAD) begin
        qevt.flush_output <= event_output;
        qevt.enq_output  <= enq_edge;
        qevt.enq_head_ts <= enq_oldest_ts;
        qevt.deq_null    <= pick_null;
        qevt.deq_output  <= pick_output;
        qevt.deq_head_ts <= deq_oldest_ts;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Cell store
  // --------------------------------------------------------------------------
  mps_vbm_store #(
    .NUM_CELLS(NUM_CELLS)
  ) u_store (
    .clk            (clk),
    .rst_n          (rst_n),
    .phase          (phase),
    .write_start    (take),
    .write_cell     (alloc_cell),
    .write_data     (cell_in.data),
    .read_start     (pick_valid || mc_read),
    .read_null      (mc_read ? mc_null : pick_null),
    .read_mark      (mc_read ? mc_mark : uc_mark),
    .read_cell      (mc_read ? mc_cell : deq_cell),
    .lane_valid     (lane.valid),
    .lane_sop       (lane.sop),
    .lane_data      (lane.data),
    .obs_even_access(obs_even_access),
    .obs_odd_access (obs_odd_access)
  );

  // --------------------------------------------------------------------------
  // Statistics
  // --------------------------------------------------------------------------
  // A cell is held from its transfer until it is back on the free list.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.cell_enqueued <= 1'b0;
      stat.cells_held    <= '0;
    end else begin
      stat.cell_enqueued <= take;
      stat.cells_held    <= stat.cells_held + BUF_COUNT_W'(take)
                            - BUF_COUNT_W'((phase == PHASE_RETIRE) && obs_retire_valid)
                            - (splice_land ? BUF_COUNT_W'(splice_length) : '0);
    end
  end

  // --------------------------------------------------------------------------
  // Priority flow control
  // --------------------------------------------------------------------------
  logic [NUM_CLASSES-1:0][COUNT_W-1:0] class_counts;

  mps_vbm_pfc #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_CELLS(NUM_CELLS)
  ) u_pfc (
    .clk           (clk),
    .rst_n         (rst_n),
    .phase         (phase),
    .input_gone    (input_gone),
    .queue_lengths (queue_lengths),
    .enq_active    (obs_enq_active),
    .enq_class     (obs_enq_queue[CLASS_W-1:0]),
    .deq_valid     (deq_valid),
    .deq_class     (pick_class),
    .mc_leave      (mc_leave && mc_live),
    .mc_leave_class(grant.mc_class),
    .splice_valid  (splice_valid),
    .splice_queue  (splice_queue),
    .splice_length (splice_length),
    .blocked       (block.blocked),
    .xoff_threshold(cfg.xoff_threshold),
    .xon_threshold (cfg.xon_threshold),
    .elig          (qevt.elig),
    .xoff          (pfc.xoff),
    .xoff_slot     (stat.xoff_slot),
    .class_counts  (class_counts)
  );

  // --------------------------------------------------------------------------
  // Congestion marking
  // --------------------------------------------------------------------------
  // A unicast decision takes the picked queue, a multicast decision the class
  // queue after the update. A head of a flushed input is cleared at the update
  // and decides nothing.
  logic [COUNT_W-1:0] uc_depth;
  logic               promote_valid;
  logic               open_valid;

  assign uc_depth      = queue_lengths[{pick_output, pick_class}];
  assign promote_valid = (promote != '0) && !input_flush;
  assign open_valid    = (opening != '0) && !input_flush;

  mps_vbm_mark #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_CELLS(NUM_CELLS)
  ) u_mark (
    .clk          (clk),
    .rst_n        (rst_n),
    .phase        (phase),
    .port_id      (port_id),
    .mark_enable  (cfg.mark_enable),
    .mark_seed    (cfg.mark_seed),
    .seed_load    (cfg.seed_load),
    .queue_min    (cfg.mark_queue_min),
    .queue_max    (cfg.mark_queue_max),
    .queue_slope  (cfg.mark_queue_slope),
    .class_min    (cfg.mark_class_min),
    .class_max    (cfg.mark_class_max),
    .class_slope  (cfg.mark_class_slope),
    .class_depth  (class_counts),
    .mc_depth     (mc_length),
    .uc_depth     (uc_depth),
    .uc_valid     (deq_valid),
    .uc_class     (pick_class),
    .promote_valid(promote_valid),
    .promote_class(grant.mc_class),
    .open_valid   (open_valid),
    .open_class   (mc_arrival_class),
    .uc_mark      (uc_mark),
    .head_mark    (head_mark),
    .marked       (stat.cell_marked)
  );

endmodule
