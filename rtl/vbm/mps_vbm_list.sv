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

  output logic [NUM_QUEUES-1:0]           nonempty,
  output logic [NUM_QUEUES-1:0][TS_W-1:0] head_ts,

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
  output logic [        2:0] obs_head_access,
  output logic [        2:0] obs_tail_access,
  output logic [        4:0] obs_link_access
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
  logic                next_valid;
  logic  [ CELL_W-1:0] next_cell;
  logic  [COUNT_W-1:0] high_water;
  logic  [ CELL_W-1:0] free_head;
  logic  [COUNT_W-1:0] free_length;
  logic                pop_list;

  logic                enq_active;
  logic  [QUEUE_W-1:0] enq_queue;
  logic  [ CELL_W-1:0] enq_cell;
  logic  [ INFO_W-1:0] enq_info;
  logic                enq_empty;
  logic  [ CELL_W-1:0] enq_tail;

  logic                deq_single;
  logic  [ CELL_W-1:0] deq_next;
  logic                deq_pending;
  logic                retire_valid;
  logic  [ CELL_W-1:0] retire_cell;

  logic  [ CELL_W-1:0] head_rdata;
  logic  [ CELL_W-1:0] tail_rdata;
  link_t               link_rdata;
  logic                enq_finds_empty;

  // --------------------------------------------------------------------------
  // Access plan
  // --------------------------------------------------------------------------
  logic                head_read_deq;
  logic                head_write_deq;
  logic                head_write_enq;
  logic                tail_read_deq;
  logic                tail_read_enq;
  logic                tail_write_enq;
  logic                link_read_deq;
  logic                link_write_enq;
  logic                link_write_retire;
  logic                link_read_pop;
  logic                link_read_peek;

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

  assign obs_head_access = {head_write_enq, head_write_deq, head_read_deq};
  assign obs_tail_access = {tail_write_enq, tail_read_enq, tail_read_deq};
  assign obs_link_access = {
    link_read_peek, link_read_pop, link_write_retire, link_write_enq, link_read_deq
  };

  // --------------------------------------------------------------------------
  // Head RAM
  // --------------------------------------------------------------------------
  logic               head_en;
  logic               head_we;
  logic [QUEUE_W-1:0] head_addr;
  logic [ CELL_W-1:0] head_wdata;

  assign head_en    = head_read_deq || head_write_deq || head_write_enq;
  assign head_we    = head_write_deq || head_write_enq;
  assign head_addr  = head_write_enq ? enq_queue : deq_queue;
  assign head_wdata = head_write_enq ? enq_cell : deq_next;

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

  assign tail_en   = tail_read_deq || tail_read_enq || tail_write_enq;
  assign tail_we   = tail_write_enq;
  assign tail_addr = tail_read_deq ? deq_queue : enq_queue;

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
                 || link_read_peek;
  assign link_we = link_write_enq || link_write_retire;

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
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nonempty <= '0;
    end else if (phase == PHASE_UPDATE) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (deq_valid && (deq_queue == QUEUE_W'(q)) && deq_single) begin
          nonempty[q] <= 1'b0;
        end
        if (enq_active && (enq_queue == QUEUE_W'(q)) && enq_finds_empty) begin
          nonempty[q] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (phase == PHASE_UPDATE) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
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
