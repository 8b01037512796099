// ============================================================================
// vbm_list_formal.sv : cell conservation and queue order proof harness
// ============================================================================

module vbm_list_formal
  import mps_pkg::*;
#(
  parameter  int NUM_QUEUES = 20,
  parameter  int NUM_CELLS  = 16,
  parameter  bit FLUSH      = 1'b1,
  localparam int QUEUE_W    = $clog2(NUM_QUEUES),
  localparam int CELL_W     = $clog2(NUM_CELLS),
  localparam int COUNT_W    = CELL_W + 1,
  localparam int INFO_W     = GROUP_W + 1
) (
  input logic               clk,
  input logic               take_request,
  input logic [QUEUE_W-1:0] take_queue,
  input logic [ INFO_W-1:0] take_info,
  input logic               peek_request,
  input logic [ CELL_W-1:0] peek_request_cell,
  input logic               deq_request,
  input logic [QUEUE_W-1:0] deq_request_queue,
  input logic [NUM_QUEUES-1:0] flush_request
);

  localparam logic [COUNT_W-1:0] CELL_COUNT = COUNT_W'(NUM_CELLS);
  localparam logic [1:0] CELL_UNUSED = 2'd0;
  localparam logic [1:0] CELL_FREE   = 2'd1;
  localparam logic [1:0] CELL_HELD   = 2'd2;
  localparam logic [1:0] CELL_QUEUED = 2'd3;

  // --------------------------------------------------------------------------
  // Reset, phase and slot count
  // --------------------------------------------------------------------------
  // The stamp is held at zero because no property here reads it, which keeps
  // the head stamps and link stamps constant for the solver.
  logic                 rst_n = 1'b0;
  logic [PHASE_W-1:0]   phase = '0;
  logic [TS_W-1:0]      stamp;

  assign stamp = '0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    if (rst_n) begin
      phase <= phase + PHASE_W'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Device
  // --------------------------------------------------------------------------
  logic                            alloc_ready;
  logic [CELL_W-1:0]               alloc_cell;
  logic                            alloc_take;
  logic                            deq_valid = 1'b0;
  logic [QUEUE_W-1:0]              deq_queue = '0;
  logic [CELL_W-1:0]               deq_cell;
  logic [NUM_QUEUES-1:0]           nonempty;
  logic [NUM_QUEUES-1:0][TS_W-1:0] head_ts;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] queue_lengths;
  logic                            enq_active;
  logic [QUEUE_W-1:0]              enq_queue;
  logic [CELL_W-1:0]               enq_cell;
  logic                            deq_pending;
  logic                            retire_valid;
  logic [CELL_W-1:0]               retire_cell;
  logic [COUNT_W-1:0]              free_length;
  logic [CELL_W-1:0]               free_head;
  logic [COUNT_W-1:0]              high_water;
  logic                            pop_list;
  logic [3:0]                      head_access;
  logic [3:0]                      tail_access;
  logic [5:0]                      link_access;
  logic                            splice_valid;
  logic [QUEUE_W-1:0]              splice_queue;
  logic [COUNT_W-1:0]              splice_length;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            splice_land;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            peek_valid;
  logic [CELL_W-1:0]               peek_next;
  logic [INFO_W-1:0]               peek_info;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TS_W-1:0]                 peek_ts;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [NUM_QUEUES-1:0] flush_mask;

  // Splices are left out of the deep tasks, which keep their original depth.
  assign flush_mask = FLUSH ? flush_request : '0;

  assign alloc_take = (phase == 3'd0) && take_request && alloc_ready
                      && (int'(take_queue) < NUM_QUEUES);

  // The multicast window peeks any cell in phase 7, queued or not.
  assign peek_valid = peek_request;

  // The class pick is replaced by a free choice among nonempty queues, made
  // in phase 7 and held for the next slot.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deq_valid <= 1'b0;
    end else if (phase == 3'd7) begin
      deq_valid <= deq_request && (int'(deq_request_queue) < NUM_QUEUES)
                   && nonempty[deq_request_queue];
      deq_queue <= deq_request_queue;
    end
  end

  mps_vbm_list #(
    .NUM_QUEUES (NUM_QUEUES),
    .NUM_CELLS  (NUM_CELLS)
  ) u_list (
    .clk              (clk),
    .rst_n            (rst_n),
    .phase            (phase),
    .stamp            (stamp),
    .alloc_ready      (alloc_ready),
    .alloc_cell       (alloc_cell),
    .alloc_take       (alloc_take),
    .alloc_queue      (take_queue),
    .alloc_info       (take_info),
    .deq_valid        (deq_valid),
    .deq_queue        (deq_queue),
    .deq_cell         (deq_cell),
    .nonempty         (nonempty),
    .head_ts          (head_ts),
    .queue_lengths    (queue_lengths),
    .flush_mask       (flush_mask),
    .splice_valid     (splice_valid),
    .splice_queue     (splice_queue),
    .splice_land      (splice_land),
    .splice_length    (splice_length),
    .peek_valid       (peek_valid),
    .peek_cell        (peek_request_cell),
    .peek_next        (peek_next),
    .peek_ts          (peek_ts),
    .peek_info        (peek_info),
    .obs_enq_active   (enq_active),
    .obs_enq_queue    (enq_queue),
    .obs_enq_cell     (enq_cell),
    .obs_deq_pending  (deq_pending),
    .obs_retire_valid (retire_valid),
    .obs_retire_cell  (retire_cell),
    .obs_free_length  (free_length),
    .obs_free_head    (free_head),
    .obs_high_water   (high_water),
    .obs_pop_list     (pop_list),
    .obs_head_access  (head_access),
    .obs_tail_access  (tail_access),
    .obs_link_access  (link_access)
  );

  // --------------------------------------------------------------------------
  // Shadow lengths and cell ownership
  // --------------------------------------------------------------------------
  logic [COUNT_W-1:0]                 queued = '0;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] length = '0;
  logic [NUM_CELLS-1:0][1:0]          state;
  logic                               enq_update;
  logic                               deq_update;
  logic                               refill_unused;
  logic [COUNT_W+2:0]                 total;
  logic [NUM_QUEUES-1:0]              length_nonzero;
  logic                               ownership_ok;
  logic [NUM_CELLS-1:0][QUEUE_W-1:0]  cell_queue = '0;
  logic                               splice_update;
  logic                               splice_moving;
  logic [NUM_CELLS-1:0]               spliced_cell = '0;
  logic [COUNT_W-1:0]                 spliced_length = '0;

  initial begin
    for (int c = 0; c < NUM_CELLS; c++) begin
      state[c] = (c == 0) ? CELL_HELD : CELL_UNUSED;
    end
  end

  assign enq_update    = (phase == 3'd2) && enq_active;
  assign deq_update    = (phase == 3'd2) && deq_valid;
  assign refill_unused = (phase == 3'd6) && !alloc_ready && (high_water != CELL_COUNT);

  // A spliced queue leaves its list in phase 5 and joins the free list in
  // phase 0 of the next slot.
  assign splice_update = (phase == 3'd5) && splice_valid;
  assign splice_moving = splice_valid && ((phase == 3'd6) || (phase == 3'd7) || (phase == 3'd0));

  assign total = (COUNT_W+3)'(queued) + (COUNT_W+3)'(free_length)
               + (COUNT_W+3)'(CELL_COUNT - high_water) + (COUNT_W+3)'(alloc_ready)
               + (COUNT_W+3)'(retire_valid) + (COUNT_W+3)'(deq_pending)
               + (splice_moving ? (COUNT_W+3)'(splice_length) : '0);

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      length_nonzero[q] = (length[q] != '0);
    end
    ownership_ok = 1'b1;
    if (refill_unused && (state[high_water[CELL_W-1:0]] != CELL_UNUSED)) ownership_ok = 1'b0;
    if ((phase == 3'd7) && pop_list && (state[free_head] != CELL_FREE)) ownership_ok = 1'b0;
    if (enq_update && (state[enq_cell] != CELL_HELD)) ownership_ok = 1'b0;
    if (deq_update && (state[deq_cell] != CELL_QUEUED)) ownership_ok = 1'b0;
    if ((phase == 3'd5) && retire_valid && (state[retire_cell] != CELL_HELD)) ownership_ok = 1'b0;
    if ((phase == 3'd6) && splice_valid
        && ((splice_length != spliced_length) || (splice_length == '0))) begin
      ownership_ok = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      queued <= queued + COUNT_W'(alloc_take) - COUNT_W'(deq_update)
                - (splice_update ? length[splice_queue] : '0);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        length[q] <= length[q] + COUNT_W'(enq_update && (enq_queue == QUEUE_W'(q)))
                               - COUNT_W'(deq_update && (deq_queue == QUEUE_W'(q)));
        if (splice_update && (splice_queue == QUEUE_W'(q))) length[q] <= '0;
      end
      if (splice_update) spliced_length <= length[splice_queue];
      if (refill_unused) state[high_water[CELL_W-1:0]] <= CELL_HELD;
      if ((phase == 3'd7) && pop_list) state[free_head] <= CELL_HELD;
      if (deq_update) state[deq_cell] <= CELL_HELD;
      if (enq_update) state[enq_cell] <= CELL_QUEUED;
      if ((phase == 3'd5) && retire_valid) state[retire_cell] <= CELL_FREE;
      if (enq_update) cell_queue[enq_cell] <= enq_queue;
      if ((phase == 3'd5) && retire_valid) spliced_cell[retire_cell] <= 1'b0;
      if (splice_update) begin
        for (int c = 0; c < NUM_CELLS; c++) begin
          if ((state[c] == CELL_QUEUED) && (cell_queue[c] == splice_queue)) begin
            state[c]        <= CELL_FREE;
            spliced_cell[c] <= 1'b1;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tagged cell
  // --------------------------------------------------------------------------
  // The solver picks any enqueue as the tagged one. It must leave its queue
  // after exactly the cells ahead of it, never from another queue, and no
  // other queue entry may be the same cell meanwhile.
  (* anyseq *) logic tag_request;
  logic               tag_active = 1'b0;
  logic [QUEUE_W-1:0] tag_queue  = '0;
  logic [CELL_W-1:0]  tag_cell   = '0;
  logic [COUNT_W-1:0] tag_ahead  = '0;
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
    if (tag_active && enq_update && (enq_cell == tag_cell)) begin
      order_ok = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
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
      if (!tag_active && enq_update && tag_request) begin
        tag_active <= 1'b1;
        tag_queue  <= enq_queue;
        tag_cell   <= enq_cell;
        tag_ahead  <= enq_ahead;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Link word of the tagged cell's predecessor
  // --------------------------------------------------------------------------
  // A tagged cell enqueued behind another cell must be named, with its own
  // group and cont bits, by the link word of that cell until that cell
  // leaves its queue, so a peek in phase 7 returns them in phase 0.
  logic [NUM_QUEUES-1:0][CELL_W-1:0] tail_cell = '0;
  logic [INFO_W-1:0]                 take_info_q = '0;
  logic                              pred_valid = 1'b0;
  logic [CELL_W-1:0]                 pred_cell = '0;
  logic [INFO_W-1:0]                 tag_info = '0;
  logic                              peek_check = 1'b0;
  logic                              link_ok;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (alloc_take) begin
        take_info_q  <= take_info;
      end
      if (enq_update) begin
        tail_cell[enq_queue] <= enq_cell;
      end
      if (deq_update && (deq_cell == pred_cell)) begin
        pred_valid <= 1'b0;
      end
      if (!tag_active && enq_update && tag_request) begin
        pred_valid <= (enq_ahead != '0);
        pred_cell  <= tail_cell[enq_queue];
        tag_info   <= take_info_q;
      end
      peek_check <= (phase == 3'd7) && peek_valid && tag_active && pred_valid
                    && (peek_request_cell == pred_cell);
    end
  end

  assign link_ok = !peek_check || ((peek_next == tag_cell) && (peek_info == tag_info));

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      a_count     : assert (total == (COUNT_W+3)'(NUM_CELLS));
      a_ownership : assert (ownership_ok);
      a_order     : assert (order_ok);
      a_nonempty  : assert (nonempty == length_nonzero);
      a_length    : assert (queue_lengths == length);
      a_head_port : assert ((head_access & (head_access - 4'd1)) == 4'd0);
      a_tail_port : assert ((tail_access & (tail_access - 4'd1)) == 4'd0);
      a_link_port : assert ((link_access & (link_access - 6'd1)) == 6'd0);
      a_link_word : assert (link_ok);
    end
  end

  // Reach a state where the free list hands a cell back out
  always @(posedge clk) begin
    if (rst_n) begin
      c_reuse : cover ((phase == 3'd7) && pop_list);
      c_splice_reuse : cover ((phase == 3'd7) && pop_list && spliced_cell[free_head]);
      c_link  : cover (peek_check);
      c_order : cover (tag_active && deq_update && (deq_queue == tag_queue) && (tag_ahead == '0)
                       && (enq_ahead != '0));
    end
  end

endmodule
