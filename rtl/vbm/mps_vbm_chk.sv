// ============================================================================
// mps_vbm_chk.sv : buffer manager assertions
// ============================================================================

module mps_vbm_chk
  import mps_pkg::*;
#(
  parameter  int NUM_PORTS     = 16,
  parameter  int NUM_CELLS     = 512,
  localparam int PORT_W        = $clog2(NUM_PORTS),
  localparam int NUM_QUEUES    = NUM_PORTS * NUM_CLASSES + NUM_CLASSES,
  localparam int QUEUE_W       = $clog2(NUM_QUEUES),
  localparam int CELL_W        = $clog2(NUM_CELLS),
  localparam int COUNT_W       = CELL_W + 1,
  localparam int HEAD_FIELDS_W = NUM_CLASSES * (1 + NUM_PORTS + TS_W)
) (
  input logic               clk,
  input logic               rst_n,
  input logic [PHASE_W-1:0] phase,
  input logic [   TS_W-1:0] stamp,
  input logic [PHASE_W-1:0] slot_phase,
  input logic [   TS_W-1:0] slot_count,
  input logic [ PORT_W-1:0] port_id,

  input logic                        cell_valid,
  input logic                        cell_ready,
  input logic        [ HEADER_W-1:0] cell_header,
  input logic                        accept,
  input logic                        take,
  input logic                        input_active,
  input logic        [NUM_PORTS-1:0] output_active,
  input logic                        input_flush,
  input grant_kind_e                 grant_kind,
  input logic        [   PORT_W-1:0] grant_output,
  input logic                        grant_free,
  input logic        [  CLASS_W-1:0] grant_class,

  input logic enq_event,
  input logic deq_event,
  input logic flush_event,
  input logic [PORT_W-1:0] flush_output,
  input logic lane_valid,
  input logic lane_sop,

  input logic                  alloc_ready,
  input logic                  deq_valid,
  input logic [   QUEUE_W-1:0] deq_queue,
  input logic [    CELL_W-1:0] deq_cell,
  input logic [NUM_QUEUES-1:0] nonempty,

  input logic               enq_active,
  input logic [QUEUE_W-1:0] enq_queue,
  input logic [ CELL_W-1:0] enq_cell,
  input logic               deq_pending,
  input logic               retire_valid,
  input logic [ CELL_W-1:0] retire_cell,
  input logic [COUNT_W-1:0] free_length,
  input logic [ CELL_W-1:0] free_head,
  input logic [COUNT_W-1:0] high_water,
  input logic               pop_list,
  input logic               splice_valid,
  input logic [QUEUE_W-1:0] splice_queue,
  input logic [COUNT_W-1:0] splice_length,
  input logic [        3:0] head_access,
  input logic [        3:0] tail_access,
  input logic [        5:0] link_access,
  input logic [        1:0] even_access,
  input logic [        1:0] odd_access,

  input logic                                      pick_valid,
  input logic                                      pick_null,
  input logic [       PORT_W-1:0]                  pick_output,
  input logic [      CLASS_W-1:0]                  pick_class,
  input logic [    NUM_PORTS-1:0][NUM_CLASSES-1:0] class_blocked,
  input logic                                      mc_read,
  input logic                                      mc_dequeue,
  input logic [       CELL_W-1:0]                  mc_cell,
  input logic [HEAD_FIELDS_W-1:0]                  head_fields,
  input logic [  NUM_CLASSES-1:0]                  head_valid,
  input logic [  BUF_COUNT_W-1:0]                  cells_held,

  input logic              peek_valid,
  input logic [CELL_W-1:0] peek_cell,
  input logic [CELL_W-1:0] peek_next,
  input logic [ GROUP_W:0] peek_info
);

  localparam logic [COUNT_W-1:0] CELL_COUNT = COUNT_W'(NUM_CELLS);

  typedef enum logic [1:0] {
    CELL_UNUSED = 2'd0,
    CELL_FREE   = 2'd1,
    CELL_HELD   = 2'd2,
    CELL_QUEUED = 2'd3
  } cell_state_e;

  // Only type, dest and source are checked here.
  /* verilator lint_off UNUSEDSIGNAL */
  cell_header_t header;
  /* verilator lint_on UNUSEDSIGNAL */
  assign header = cell_header_t'(cell_header);

  // --------------------------------------------------------------------------
  // Shadow counts
  // --------------------------------------------------------------------------
  logic [   COUNT_W-1:0]              queued;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] length;
  logic [   COUNT_W+2:0]              total;
  logic                               enq_update;
  logic                               deq_update;
  logic                               refill_unused;
  logic [NUM_QUEUES-1:0]              length_nonzero;
  logic                               splice_update;
  logic                               splice_moving;
  logic [   COUNT_W-1:0]              spliced_length;

  assign enq_update    = (phase == 3'd2) && enq_active;
  assign deq_update    = (phase == 3'd2) && deq_valid;
  assign refill_unused = (phase == 3'd6) && !alloc_ready && (high_water != CELL_COUNT);
  assign splice_update = (phase == 3'd5) && splice_valid;

  // Spliced cells have left their queue and are not yet on the free list
  assign splice_moving = splice_valid && ((phase == 3'd6) || (phase == 3'd7) || (phase == 3'd0));

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      length_nonzero[q] = (length[q] != '0);
    end
  end

  assign total = (COUNT_W+3)'(queued) + (COUNT_W+3)'(free_length)
               + (COUNT_W+3)'(CELL_COUNT - high_water) + (COUNT_W+3)'(alloc_ready)
               + (COUNT_W+3)'(retire_valid) + (COUNT_W+3)'(deq_pending)
               + (splice_moving ? (COUNT_W+3)'(splice_length) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued         <= '0;
      length         <= '0;
      spliced_length <= '0;
    end else begin
      queued <= queued + COUNT_W'(take) - COUNT_W'(deq_update)
                - (splice_update ? length[splice_queue] : '0);
      if (splice_update) begin
        spliced_length <= length[splice_queue];
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        length[q] <= length[q] + COUNT_W'(enq_update && (enq_queue == QUEUE_W'(q)))
                               - COUNT_W'(deq_update && (deq_queue == QUEUE_W'(q)));
        if (splice_update && (splice_queue == QUEUE_W'(q))) begin
          length[q] <= '0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Shadow cell ownership
  // --------------------------------------------------------------------------
  cell_state_e               state        [NUM_CELLS];
  logic        [QUEUE_W-1:0] cell_queue   [NUM_CELLS];
  logic                      ownership_ok;

  always_comb begin
    ownership_ok = 1'b1;
    if (refill_unused && (state[high_water[CELL_W-1:0]] != CELL_UNUSED)) begin
      ownership_ok = 1'b0;
    end
    if ((phase == 3'd7) && pop_list && (state[free_head] != CELL_FREE)) begin
      ownership_ok = 1'b0;
    end
    if (enq_update && (state[enq_cell] != CELL_HELD)) begin
      ownership_ok = 1'b0;
    end
    if (deq_update && (state[deq_cell] != CELL_QUEUED)) begin
      ownership_ok = 1'b0;
    end
    if ((phase == 3'd5) && retire_valid && (state[retire_cell] != CELL_HELD)) begin
      ownership_ok = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        state[c] <= (c == 0) ? CELL_HELD : CELL_UNUSED;
      end
    end else begin
      if (refill_unused) begin
        state[high_water[CELL_W-1:0]] <= CELL_HELD;
      end
      if ((phase == 3'd7) && pop_list) begin
        state[free_head] <= CELL_HELD;
      end
      if (deq_update) begin
        state[deq_cell] <= CELL_HELD;
      end
      if (enq_update) begin
        state[enq_cell] <= CELL_QUEUED;
      end
      if ((phase == 3'd5) && retire_valid) begin
        state[retire_cell] <= CELL_FREE;
      end
      if (enq_update) begin
        cell_queue[enq_cell] <= enq_queue;
      end
      if (splice_update) begin
        for (int c = 0; c < NUM_CELLS; c++) begin
          if ((state[c] == CELL_QUEUED) && (cell_queue[c] == splice_queue)) begin
            state[c] <= CELL_FREE;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tagged cell order
  // --------------------------------------------------------------------------
  // One enqueued cell at a time is followed. It must leave its queue after
  // exactly the cells that were ahead of it, and never from another queue.
  logic               tag_active;
  logic [QUEUE_W-1:0] tag_queue;
  logic [ CELL_W-1:0] tag_cell;
  logic [COUNT_W-1:0] tag_ahead;
  logic               order_ok;
  logic [COUNT_W-1:0] enq_ahead;

  assign enq_ahead = length[enq_queue] - COUNT_W'(deq_update && (deq_queue == enq_queue));

  always_comb begin
    order_ok = 1'b1;
    if (tag_active && deq_update) begin
      if ((deq_queue == tag_queue) && (tag_ahead == '0)) begin
        order_ok = (deq_cell == tag_cell);
      end else begin
        order_ok = (deq_cell != tag_cell);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_active <= 1'b0;
      tag_queue  <= '0;
      tag_cell   <= '0;
      tag_ahead  <= '0;
    end else begin
      if (tag_active && deq_update && (deq_queue == tag_queue)) begin
        if (tag_ahead == '0) begin
          tag_active <= 1'b0;
        end else begin
          tag_ahead <= tag_ahead - COUNT_W'(1);
        end
      end
      if (tag_active && splice_update && (splice_queue == tag_queue)) begin
        tag_active <= 1'b0;
      end
      if (!tag_active && enq_update) begin
        tag_active <= 1'b1;
        tag_queue  <= enq_queue;
        tag_cell   <= enq_cell;
        tag_ahead  <= enq_ahead;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Multicast cells as the heads see them
  // --------------------------------------------------------------------------
  // Enqueues and leaving heads both count at the head update of phase 6.
  logic                                    mc_arrival;
  logic [    CLASS_W-1:0]                  mc_arrival_class;
  logic                                    mc_leave;
  logic [NUM_CLASSES-1:0][    COUNT_W-1:0] mc_cells;
  logic [NUM_CLASSES-1:0]                  mc_nonempty;

  assign mc_leave = (phase == PHASE_EVENT)
                    && ((grant_kind == GRANT_RELEASE)
                        || ((grant_kind == GRANT_MULTICAST) && grant_free));

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      mc_nonempty[c] = (mc_cells[c] != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mc_arrival       <= 1'b0;
      mc_arrival_class <= '0;
      mc_cells         <= '0;
    end else begin
      if (phase == PHASE_CELL_START) begin
        mc_arrival       <= take && (header.cell_type == CELL_MULTICAST);
        mc_arrival_class <= header.cls;
      end
      if (phase == PHASE_EVENT) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          mc_cells[c] <= input_flush ? '0
                         : mc_cells[c] + COUNT_W'(mc_arrival && (mc_arrival_class == CLASS_W'(c)))
                           - COUNT_W'(mc_leave && (grant_class == CLASS_W'(c)));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // RAM accesses per slot
  // --------------------------------------------------------------------------
  logic [3:0] head_slot;
  logic [3:0] tail_slot;
  logic [3:0] link_slot;
  logic [3:0] even_slot;
  logic [3:0] odd_slot;

  always_ff @(posedge clk) begin
    if (!rst_n || (phase == 3'd7)) begin
      head_slot <= '0;
      tail_slot <= '0;
      link_slot <= '0;
      even_slot <= '0;
      odd_slot  <= '0;
    end else begin
      head_slot <= head_slot + 4'($countones(head_access));
      tail_slot <= tail_slot + 4'($countones(tail_access));
      link_slot <= link_slot + 4'($countones(link_access));
      even_slot <= even_slot + 4'($countones(even_access));
      odd_slot  <= odd_slot + 4'($countones(odd_access));
    end
  end

  // --------------------------------------------------------------------------
  // Link word of the tagged cell's predecessor
  // --------------------------------------------------------------------------
  // While the cell ahead of the tagged cell is queued, its link word names
  // the tagged cell with the tagged cell's group and cont bit.
  logic [NUM_QUEUES-1:0][CELL_W-1:0] tail_cell;
  logic [     GROUP_W:0]             arrival_info;
  logic                              pred_valid;
  logic [    CELL_W-1:0]             pred_cell;
  logic [     GROUP_W:0]             tag_info;
  logic                              peek_check;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_cell    <= '0;
      arrival_info <= '0;
      pred_valid   <= 1'b0;
      pred_cell    <= '0;
      tag_info     <= '0;
      peek_check   <= 1'b0;
    end else begin
      if (accept) begin
        arrival_info <= {header.cont, header.dest[GROUP_W-1:0]};
      end
      if (enq_update) begin
        tail_cell[enq_queue] <= enq_cell;
      end
      if (deq_update && (deq_cell == pred_cell)) begin
        pred_valid <= 1'b0;
      end
      if (!tag_active && enq_update) begin
        pred_valid <= (enq_ahead != '0);
        pred_cell  <= tail_cell[enq_queue];
        tag_info   <= arrival_info;
      end
      peek_check <= (phase == 3'd7) && peek_valid && tag_active && pred_valid
                    && (peek_cell == pred_cell);
    end
  end

  // --------------------------------------------------------------------------
  // Lane beat count
  // --------------------------------------------------------------------------
  logic [3:0] beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats <= '0;
    end else if (lane_sop) begin
      beats <= 4'd1;
    end else if (lane_valid) begin
      beats <= beats + 4'd1;
    end else begin
      beats <= '0;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // One access per RAM port and cycle, so at most eight per slot
  a_head_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(head_access));
  a_tail_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tail_access));
  a_link_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(link_access));
  a_even_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(even_access));
  a_odd_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(odd_access));

  // Eight accesses per RAM and slot, counted over phases 0 to 7
  a_slot_accesses :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  (phase == 3'd7)
                                  |-> (head_slot + 4'($countones(
    head_access
  )) <= 4'd8) && (tail_slot + 4'($countones(
    tail_access
  )) <= 4'd8) && (link_slot + 4'($countones(
    link_access
  )) <= 4'd8) && (even_slot + 4'($countones(
    even_access
  )) <= 4'd8) && (odd_slot + 4'($countones(
    odd_access
  )) <= 4'd8));

  // Cell conservation, ownership and queue order
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) total == (COUNT_W + 3)'(NUM_CELLS));
  a_ownership :
  assert property (@(posedge clk) disable iff (!rst_n) ownership_ok);
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);
  a_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) nonempty == length_nonzero);
  a_deq_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
                                 (phase == 3'd0) && deq_valid |-> nonempty[deq_queue]);

  // Cell handshake
  a_ready_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
                                   cell_ready
                                   |-> (phase == PHASE_CELL_START) && (alloc_ready || !input_active));
  a_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                                   (phase == PHASE_CELL_START)
                                   && ((free_length != '0) || (high_water != CELL_COUNT))
                                   |-> cell_ready);
  a_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
                                   (phase == PHASE_CELL_START) && cell_valid && !cell_ready
                                   |=> !enq_active);
  a_header :
  assert property (@(posedge clk) disable iff (!rst_n)
                                   accept
                                   |-> (((header.cell_type == CELL_UNICAST)
                                         && (header.dest < PORT_FIELD_W'(NUM_PORTS)))
                                        || ((header.cell_type == CELL_MULTICAST)
                                            && (header.dest < PORT_FIELD_W'(NUM_GROUPS))))
                                       && (header.source == PORT_FIELD_W'(port_id)));

  // Grants and events
  a_mc_grant_head :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  (phase == PHASE_EVENT)
                                  && ((grant_kind == GRANT_MULTICAST)
                                      || (grant_kind == GRANT_RELEASE))
                                  |-> head_valid[grant_class]);
  // A unicast pick, stable from phase 0, serves a nonempty class that the
  // slot copy of the blocked matrix leaves open, or finds none
  a_pick_open :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  (phase == 3'd0) && pick_valid && !pick_null
                                  |-> nonempty[QUEUE_W'({pick_output, pick_class})]
                                      && !class_blocked[pick_output][pick_class]);
  a_pick_null :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  (phase == 3'd0) && pick_valid && pick_null
                                  |-> (nonempty[NUM_CLASSES*pick_output+:NUM_CLASSES]
                                       & ~class_blocked[pick_output]) == '0);
  a_one_dequeue :
  assert property (@(posedge clk) disable iff (!rst_n) !(pick_valid && (mc_read || mc_dequeue)));
  a_mc_head_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  (phase == 3'd2) && mc_dequeue |-> (deq_cell == mc_cell));
  a_enq_phase :
  assert property (@(posedge clk) disable iff (!rst_n) enq_event |-> (phase == PHASE_EVENT));
  a_deq_phase :
  assert property (@(posedge clk) disable iff (!rst_n) deq_event |-> (phase == PHASE_EVENT));

  // Flushes
  a_flush_phase :
  assert property (@(posedge clk) disable iff (!rst_n) flush_event |-> (phase == PHASE_EVENT));
  a_flush_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  flush_event |-> !input_active || !output_active[flush_output]);
  a_flush_edge_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  flush_event
                                  |-> (length[NUM_CLASSES*flush_output+:NUM_CLASSES] == '0));
  a_splice_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  splice_update |=> (splice_length == spliced_length)
                                                    && (splice_length != '0));

  a_link_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  peek_check |-> (peek_next == tag_cell) && (peek_info == tag_info));

  // No cell enters a queue while the tagged cell is still queued as itself
  a_tag_single :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  tag_active && enq_update |-> (enq_cell != tag_cell));

  // Multicast heads
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (phase != PHASE_EVENT) |=> $stable(
    head_fields
  ));
  a_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid == mc_nonempty);

  // Held cells are those taken and not yet back on the free list
  a_cells_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  cells_held
                                  == BUF_COUNT_W'(high_water) - BUF_COUNT_W'(free_length)
                                     - BUF_COUNT_W'(alloc_ready));

  // Lane cells of exactly eight beats
  a_lane_start :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  lane_valid && !lane_sop |-> (beats != '0) && (beats < 4'd8));
  a_lane_sop :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  lane_sop |-> lane_valid && ((beats == '0) || (beats == 4'd8)));
  a_lane_end :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  (beats != '0) && (beats < 4'd8) |-> lane_valid && !lane_sop);

  // Local copies of the slot timer
  a_phase_copy :
  assert property (@(posedge clk) disable iff (!rst_n) phase == slot_phase);
  a_stamp_copy :
  assert property (@(posedge clk) disable iff (!rst_n) stamp == slot_count);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  logic unicast_grant;

  assign unicast_grant = (phase == PHASE_EVENT) && (grant_kind == GRANT_UNICAST);

  cov_flush_enqueue :
  cover property (@(posedge clk) disable iff (!rst_n) flush_event && enq_event);

  cov_flush_dequeue :
  cover property (@(posedge clk) disable iff (!rst_n) flush_event && deq_event);

  cov_flush_grant :
  cover property (@(posedge clk) disable iff (!rst_n)
    flush_event && unicast_grant && (grant_output == flush_output));

  // A grant issued before the disable reaches a queue that is being flushed
  cov_grant_input_off :
  cover property (@(posedge clk) disable iff (!rst_n) unicast_grant && !input_active);

  cov_grant_output_off :
  cover property (@(posedge clk) disable iff (!rst_n)
    unicast_grant && input_active && !output_active[grant_output]);

endmodule

bind mps_vbm mps_vbm_chk #(
  .NUM_PORTS(NUM_PORTS),
  .NUM_CELLS(NUM_CELLS)
) u_chk (
  .clk(clk),
  .rst_n(rst_n),
  .phase(phase),
  .stamp(stamp),
  .slot_phase(slot.phase),
  .slot_count(slot.slot),
  .port_id(port_id),
  .cell_valid(cell_in.valid),
  .cell_ready(cell_in.ready),
  .cell_header(cell_in.data[HEADER_W-1:0]),
  .accept(accept),
  .take(take),
  .input_active(cfg.input_enable[port_id]),
  .output_active(cfg.output_enable),
  .input_flush(input_flush),
  .grant_kind(grant.kind),
  .grant_output(grant.output_port),
  .grant_free(grant.free),
  .grant_class(grant.mc_class),
  .enq_event(qevt.enq_valid),
  .deq_event(qevt.deq_valid),
  .flush_event(qevt.flush_valid),
  .flush_output(qevt.flush_output),
  .lane_valid(lane.valid),
  .lane_sop(lane.sop),
  .alloc_ready(alloc_ready),
  .deq_valid(list_deq_valid),
  .deq_queue(list_deq_queue),
  .deq_cell(deq_cell),
  .nonempty(nonempty),
  .enq_active(obs_enq_active),
  .enq_queue(obs_enq_queue),
  .enq_cell(obs_enq_cell),
  .deq_pending(obs_deq_pending),
  .retire_valid(obs_retire_valid),
  .retire_cell(obs_retire_cell),
  .free_length(obs_free_length),
  .free_head(obs_free_head),
  .high_water(obs_high_water),
  .pop_list(obs_pop_list),
  .splice_valid(splice_valid),
  .splice_queue(splice_queue),
  .splice_length(splice_length),
  .head_access(obs_head_access),
  .tail_access(obs_tail_access),
  .link_access(obs_link_access),
  .even_access(obs_even_access),
  .odd_access(obs_odd_access),
  .pick_valid(pick_valid),
  .pick_null(pick_null),
  .pick_output(pick_output),
  .pick_class(pick_class),
  .class_blocked(block.blocked),
  .mc_read(mc_read),
  .mc_dequeue(mc_dequeue),
  .mc_cell(mc_cell),
  .head_fields({mchead.valid, mchead.fanout, mchead.ts}),
  .head_valid(mchead.valid),
  .cells_held(stat.cells_held),
  .peek_valid(peek_valid),
  .peek_cell(peek_cell),
  .peek_next(peek_next),
  .peek_info(peek_info)
);
