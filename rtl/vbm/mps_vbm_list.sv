// ============================================================================
// mps_vbm_list.sv : queue lists, free list and head stamps
// ============================================================================

module mps_vbm_list
  import mps_pkg::*;
#(
  parameter  int NUM_QUEUES = 68,
  parameter  int NUM_CELLS  = 512,
  parameter  int INFO_W     = GROUP_W + 1,
  localparam int QUEUE_W    = $clog2(NUM_QUEUES),
  localparam int CELL_W     = $clog2(NUM_CELLS),
  localparam int COUNT_W    = CELL_W + 1
) (
  input logic               clk,
  input logic               rst_n,
  input logic [PHASE_W-1:0] phase,
  input logic [   TS_W-1:0] stamp,

  output logic               alloc_ready,
  output logic [ CELL_W-1:0] alloc_cell,
  input  logic               alloc_take,
  input  logic [QUEUE_W-1:0] alloc_queue,
  input  logic [ INFO_W-1:0] alloc_info,

  input  logic               deq_valid,
  input  logic [QUEUE_W-1:0] deq_queue,
  output logic [ CELL_W-1:0] deq_cell,

  output logic [NUM_QUEUES-1:0]              nonempty,
  output logic [NUM_QUEUES-1:0][   TS_W-1:0] head_ts,
  output logic [NUM_QUEUES-1:0][COUNT_W-1:0] queue_lengths,

  input  logic [NUM_QUEUES-1:0] flush_mask,
  output logic                  splice_valid,
  output logic [   QUEUE_W-1:0] splice_queue,
  output logic                  splice_land,
  output logic [   COUNT_W-1:0] splice_length,

  input  logic              peek_valid,
  input  logic [CELL_W-1:0] peek_cell,
  output logic [CELL_W-1:0] peek_next,
  output logic [  TS_W-1:0] peek_ts,
  output logic [INFO_W-1:0] peek_info,

  output logic               obs_enq_active,
  output logic [QUEUE_W-1:0] obs_enq_queue,
  output logic [ CELL_W-1:0] obs_enq_cell,
  output logic               obs_deq_pending,
  output logic               obs_retire_valid,
  output logic [ CELL_W-1:0] obs_retire_cell,
  output logic [COUNT_W-1:0] obs_free_length,
  output logic [ CELL_W-1:0] obs_free_head,
  output logic [COUNT_W-1:0] obs_high_water,
  output logic               obs_pop_list,
  output logic [        3:0] obs_head_access,
  output logic [        3:0] obs_tail_access,
  output logic [        5:0] obs_link_access
);

  localparam int LINK_W = CELL_W + TS_W + INFO_W;

  localparam logic [PHASE_W-1:0] PHASE_HEAD_READ = 3'd0;
  localparam logic [PHASE_W-1:0] PHASE_LINK_READ = 3'd1;
  localparam logic [PHASE_W-1:0] PHASE_UPDATE = 3'd2;
  localparam logic [PHASE_W-1:0] PHASE_APPEND = 3'd3;
  localparam logic [PHASE_W-1:0] PHASE_HEAD_FILL = 3'd4;
  localparam logic [PHASE_W-1:0] PHASE_RETIRE = 3'd5;
  localparam logic [PHASE_W-1:0] PHASE_REFILL = 3'd6;
  localparam logic [PHASE_W-1:0] PHASE_POP = 3'd7;

  localparam logic [COUNT_W-1:0] CELL_COUNT = COUNT_W'(NUM_CELLS);

  typedef struct packed {
    logic [CELL_W-1:0] next;
    logic [TS_W-1:0]   ts;
    logic [INFO_W-1:0] info;
  } link_t;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  logic                                next_valid;
  logic  [    CELL_W-1:0]              next_cell;
  logic  [   COUNT_W-1:0]              high_water;
  logic  [    CELL_W-1:0]              free_head;
  logic  [   COUNT_W-1:0]              free_length;
  logic                                pop_list;

  logic                                enq_active;
  logic  [   QUEUE_W-1:0]              enq_queue;
  logic  [    CELL_W-1:0]              enq_cell;
  logic  [    INFO_W-1:0]              enq_info;
  logic                                enq_empty;
  logic  [    CELL_W-1:0]              enq_tail;

  logic                                deq_single;
  logic  [    CELL_W-1:0]              deq_next;
  logic                                deq_pending;
  logic                                retire_valid;
  logic  [    CELL_W-1:0]              retire_cell;

  logic                                splice_found;
  logic  [   QUEUE_W-1:0]              splice_pick;
  logic  [    CELL_W-1:0]              splice_head;
  logic  [    CELL_W-1:0]              splice_tail;

  logic  [NUM_QUEUES-1:0][COUNT_W-1:0] queue_length;

  logic  [    CELL_W-1:0]              head_rdata;
  logic  [    CELL_W-1:0]              tail_rdata;
  link_t                               link_rdata;
  logic                                enq_finds_empty;

  // --------------------------------------------------------------------------
  // Access plan
  // --------------------------------------------------------------------------
  logic                                head_read_deq;
  logic                                head_write_deq;
  logic                                head_write_enq;
  logic                                tail_read_deq;
  logic                                tail_read_enq;
  logic                                tail_write_enq;
  logic                                link_read_deq;
  logic                                link_write_enq;
  logic                                link_write_retire;
  logic                                link_read_pop;
  logic                                link_read_peek;
  logic                                head_read_splice;
  logic                                tail_read_splice;
  logic                                link_write_splice;

  assign head_read_deq = (phase == PHASE_HEAD_READ) && deq_valid;
  assign head_write_deq = (phase == PHASE_APPEND) && deq_valid && !deq_single;
  assign head_write_enq = (phase == PHASE_HEAD_FILL) && enq_active && enq_empty;
  assign tail_read_deq = (phase == PHASE_HEAD_READ) && deq_valid;
  assign tail_read_enq = (phase == PHASE_LINK_READ) && enq_active;
  assign tail_write_enq = (phase == PHASE_APPEND) && enq_active;
  assign link_read_deq = (phase == PHASE_LINK_READ) && deq_valid;
  assign link_write_enq = (phase == PHASE_APPEND) && enq_active && !enq_empty;
  assign link_write_retire = (phase == PHASE_RETIRE) && retire_valid;
  assign link_read_pop     = (phase == PHASE_REFILL) && !next_valid && (high_water == CELL_COUNT)
                             && (free_length != '0);
  assign link_read_peek = (phase == PHASE_POP) && peek_valid;
  assign head_read_splice = (phase == PHASE_RETIRE) && splice_valid;
  assign tail_read_splice = (phase == PHASE_RETIRE) && splice_valid;
  assign link_write_splice = (phase == PHASE_HEAD_READ) && splice_valid;

  assign obs_head_access = {head_read_splice, head_write_enq, head_write_deq, head_read_deq};
  assign obs_tail_access = {tail_read_splice, tail_write_enq, tail_read_enq, tail_read_deq};
  assign obs_link_access = {
    link_write_splice,
    link_read_peek,
    link_read_pop,
    link_write_retire,
    link_write_enq,
    link_read_deq
  };

  // Head and tail address selects depend on the phase alone and are decoded
  // one cycle ahead into flops. The phase decode would otherwise sit in front
  // of the read mux of the flop arrays, which is the longest path of the list.
  logic select_deq_tail;
  logic select_enq_head;
  logic select_splice;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_deq_tail <= 1'b0;
      select_enq_head <= 1'b0;
      select_splice   <= 1'b0;
    end else begin
      select_deq_tail <= (phase == PHASE_POP);
      select_enq_head <= (phase == PHASE_APPEND);
      select_splice   <= (phase == PHASE_HEAD_FILL);
    end
  end

  // --------------------------------------------------------------------------
  // Head RAM
  // --------------------------------------------------------------------------
  logic               head_en;
  logic               head_we;
  logic [QUEUE_W-1:0] head_addr;
  logic [ CELL_W-1:0] head_wdata;

  assign head_en = head_read_deq || head_write_deq || head_write_enq || head_read_splice;
  assign head_we = head_write_deq || head_write_enq;

  always_comb begin
    head_addr = deq_queue;
    if (select_enq_head) begin
      head_addr = enq_queue;
    end else if (select_splice) begin
      head_addr = splice_queue;
    end
  end

  assign head_wdata = select_enq_head ? enq_cell : deq_next;

  mps_ram_sp #(
    .WIDTH(CELL_W),
    .DEPTH(NUM_QUEUES)
  ) u_head_ram (
    .clk  (clk),
    .en   (head_en),
    .we   (head_we),
    .addr (head_addr),
    .wdata(head_wdata),
    .rdata(head_rdata)
  );

  // --------------------------------------------------------------------------
  // Tail RAM
  // --------------------------------------------------------------------------
  logic               tail_en;
  logic               tail_we;
  logic [QUEUE_W-1:0] tail_addr;

  assign tail_en = tail_read_deq || tail_read_enq || tail_write_enq || tail_read_splice;
  assign tail_we = tail_write_enq;

  always_comb begin
    tail_addr = enq_queue;
    if (select_deq_tail) begin
      tail_addr = deq_queue;
    end else if (select_splice) begin
      tail_addr = splice_queue;
    end
  end

  mps_ram_sp #(
    .WIDTH(CELL_W),
    .DEPTH(NUM_QUEUES)
  ) u_tail_ram (
    .clk  (clk),
    .en   (tail_en),
    .we   (tail_we),
    .addr (tail_addr),
    .wdata(enq_cell),
    .rdata(tail_rdata)
  );

  // --------------------------------------------------------------------------
  // Link RAM
  // --------------------------------------------------------------------------
  logic               link_en;
  logic               link_we;
  logic  [CELL_W-1:0] link_addr;
  link_t              link_wdata;

  assign link_en = link_read_deq || link_write_enq || link_write_retire || link_read_pop
                 || link_read_peek || link_write_splice;
  assign link_we = link_write_enq || link_write_retire || link_write_splice;

  always_comb begin
    link_addr  = free_head;
    link_wdata = '{next: enq_cell, ts: stamp, info: enq_info};
    if (link_read_deq) begin
      link_addr = head_rdata;
    end else if (link_write_enq) begin
      link_addr = enq_tail;
    end else if (link_write_retire) begin
      link_addr  = retire_cell;
      link_wdata = '{next: free_head, ts: '0, info: '0};
    end else if (link_read_peek) begin
      link_addr = peek_cell;
    end else if (link_write_splice) begin
      link_addr  = splice_tail;
      link_wdata = '{next: free_head, ts: '0, info: '0};
    end
  end

  mps_ram_sp #(
    .WIDTH(LINK_W),
    .DEPTH(NUM_CELLS)
  ) u_link_ram (
    .clk  (clk),
    .en   (link_en),
    .we   (link_we),
    .addr (link_addr),
    .wdata(link_wdata),
    .rdata(link_rdata)
  );

  // --------------------------------------------------------------------------
  // Enqueue
  // --------------------------------------------------------------------------
  // A dequeue of the last cell of the same queue in this slot counts as
  // emptying it, so the new cell becomes the head rather than a successor.
  assign enq_finds_empty = !nonempty[enq_queue]
                           || (deq_valid && (deq_queue == enq_queue) && deq_single);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enq_active <= 1'b0;
      enq_queue  <= '0;
      enq_cell   <= '0;
      enq_info   <= '0;
      enq_empty  <= 1'b0;
      enq_tail   <= '0;
    end else begin
      if (phase == PHASE_HEAD_READ) begin
        enq_active <= alloc_take;
        if (alloc_take) begin
          enq_queue <= alloc_queue;
          enq_cell  <= next_cell;
          enq_info  <= alloc_info;
        end
      end
      if (phase == PHASE_UPDATE) begin
        enq_empty <= enq_finds_empty;
        enq_tail  <= tail_rdata;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Dequeue
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deq_cell     <= '0;
      deq_single   <= 1'b0;
      deq_next     <= '0;
      deq_pending  <= 1'b0;
      retire_valid <= 1'b0;
      retire_cell  <= '0;
    end else begin
      if ((phase == PHASE_LINK_READ) && deq_valid) begin
        deq_cell   <= head_rdata;
        deq_single <= (head_rdata == tail_rdata);
      end
      if (phase == PHASE_UPDATE) begin
        deq_pending <= deq_valid;
        deq_next    <= link_rdata.next;
      end
      if (phase == PHASE_RETIRE) begin
        retire_valid <= deq_pending;
        retire_cell  <= deq_cell;
        deq_pending  <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Queue flags and head stamps
  // --------------------------------------------------------------------------
  // The update and splice-clear enables of the per-queue state are decoded
  // from the next phase into one kept flop per group of queues, so no single
  // decode fans out to the flags, lengths and stamps of every queue. Without
  // the keep attribute synthesis would join the copies into one flop.
  localparam int COPY_QUEUES = NUM_CLASSES;
  localparam int NUM_COPIES = (NUM_QUEUES + COPY_QUEUES - 1) / COPY_QUEUES;
  localparam logic [PHASE_W-1:0] PHASE_RESET = '0;

  logic [PHASE_W-1:0] phase_next;
  (* keep *)
  logic [NUM_COPIES-1:0] update_copy;
  (* keep *)
  logic [NUM_COPIES-1:0] retire_copy;

  assign phase_next = phase + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_copy <= {NUM_COPIES{PHASE_RESET == PHASE_UPDATE}};
      retire_copy <= {NUM_COPIES{PHASE_RESET == PHASE_RETIRE}};
    end else begin
      update_copy <= {NUM_COPIES{phase_next == PHASE_UPDATE}};
      retire_copy <= {NUM_COPIES{phase_next == PHASE_RETIRE}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nonempty     <= '0;
      queue_length <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (update_copy[q/COPY_QUEUES]) begin
          if (deq_valid && (deq_queue == QUEUE_W'(q)) && deq_single) begin
            nonempty[q] <= 1'b0;
          end
          if (enq_active && (enq_queue == QUEUE_W'(q)) && enq_finds_empty) begin
            nonempty[q] <= 1'b1;
          end
          queue_length[q] <= queue_length[q]
                             + COUNT_W'(enq_active && (enq_queue == QUEUE_W'(q)))
                             - COUNT_W'(deq_valid && (deq_queue == QUEUE_W'(q)));
        end else if (retire_copy[q/COPY_QUEUES] && splice_valid
                     && (splice_queue == QUEUE_W'(q))) begin
          nonempty[q]     <= 1'b0;
          queue_length[q] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (update_copy[q/COPY_QUEUES]) begin
        if (deq_valid && (deq_queue == QUEUE_W'(q)) && !deq_single) begin
          head_ts[q] <= link_rdata.ts;
        end
        if (enq_active && (enq_queue == QUEUE_W'(q)) && enq_finds_empty) begin
          head_ts[q] <= stamp;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Splice
  // --------------------------------------------------------------------------
  // The lowest nonempty queue of the mask is taken in phase 4, once both list
  // operations of the slot are written. Its head, tail and length are read in
  // phase 5, when its flag clears, and its tail is linked to the free head in
  // phase 0 of the next slot, the first cycle in which the link RAM is idle.
  always_comb begin
    splice_found = 1'b0;
    splice_pick  = '0;
    for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
      if (nonempty[q] && flush_mask[q]) begin
        splice_found = 1'b1;
        splice_pick  = QUEUE_W'(q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      splice_valid  <= 1'b0;
      splice_queue  <= '0;
      splice_length <= '0;
      splice_head   <= '0;
      splice_tail   <= '0;
    end else begin
      if (phase == PHASE_HEAD_FILL) begin
        splice_valid <= splice_found;
        splice_queue <= splice_pick;
      end
      if ((phase == PHASE_RETIRE) && splice_valid) begin
        splice_length <= queue_length[splice_queue];
      end
      if ((phase == PHASE_REFILL) && splice_valid) begin
        splice_head <= head_rdata;
        splice_tail <= tail_rdata;
      end
      if (link_write_splice) begin
        splice_valid <= 1'b0;
      end
    end
  end

  assign splice_land = link_write_splice;

  // --------------------------------------------------------------------------
  // Free list
  // --------------------------------------------------------------------------
  // Cells above the high-water mark have never been used, so reset needs no
  // sweep. A retired cell goes onto the head of the list.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_valid  <= 1'b1;
      next_cell   <= '0;
      high_water  <= COUNT_W'(1);
      free_head   <= '0;
      free_length <= '0;
      pop_list    <= 1'b0;
    end else begin
      if ((phase == PHASE_HEAD_READ) && alloc_take) begin
        next_valid <= 1'b0;
      end

      if (link_write_retire) begin
        free_head   <= retire_cell;
        free_length <= free_length + COUNT_W'(1);
      end

      if (link_write_splice) begin
        free_head   <= splice_head;
        free_length <= free_length + splice_length;
      end

      pop_list <= link_read_pop;
      if ((phase == PHASE_REFILL) && !next_valid && (high_water != CELL_COUNT)) begin
        next_valid <= 1'b1;
        next_cell  <= high_water[CELL_W-1:0];
        high_water <= high_water + COUNT_W'(1);
      end
      if ((phase == PHASE_POP) && pop_list) begin
        next_valid  <= 1'b1;
        next_cell   <= free_head;
        free_head   <= link_rdata.next;
        free_length <= free_length - COUNT_W'(1);
      end
    end
  end

  // Successor of a peeked cell, valid in the cycle after the peek
  assign peek_next        = link_rdata.next;
  assign peek_ts          = link_rdata.ts;
  assign peek_info        = link_rdata.info;

  assign queue_lengths    = queue_length;
  assign alloc_ready      = next_valid;
  assign alloc_cell       = next_cell;

  assign obs_enq_active   = enq_active;
  assign obs_enq_queue    = enq_queue;
  assign obs_enq_cell     = enq_cell;
  assign obs_deq_pending  = deq_pending;
  assign obs_retire_valid = retire_valid;
  assign obs_retire_cell  = retire_cell;
  assign obs_free_length  = free_length;
  assign obs_free_head    = free_head;
  assign obs_high_water   = high_water;
  assign obs_pop_list     = pop_list;

endmodule
