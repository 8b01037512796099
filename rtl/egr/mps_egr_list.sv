// ============================================================================
// mps_egr_list.sv : egress class lists and cell slot free list
// ============================================================================

module mps_egr_list
  import mps_pkg::*;
#(
  parameter  int NUM_PORTS = 16,
  parameter  int NUM_SLOTS = EGR_FIFO_CELLS,
  localparam int PORT_W    = $clog2(NUM_PORTS),
  localparam int SLOT_W    = $clog2(NUM_SLOTS)
) (
  input logic clk,
  input logic rst_n,

  // Arrival at the lane register
  input  logic               alloc,
  input  logic [CLASS_W-1:0] alloc_class,
  input  logic [ PORT_W-1:0] alloc_source,
  output logic [ SLOT_W-1:0] alloc_slot,
  input  logic               append,
  input  logic [ SLOT_W-1:0] append_slot,

  // Cells of each source not yet started, counted from the sop on the lane
  input  logic                 lane_count,
  input  logic [   PORT_W-1:0] lane_source,
  input  logic                 start_count,
  input  logic                 start_marked,
  input  logic [   PORT_W-1:0] start_source,
  input  logic [NUM_PORTS-1:0] term_request,
  output logic [NUM_PORTS-1:0] source_clear,

  // Loader
  input  logic [NUM_CLASSES-1:0] hold_class,
  output logic                   pick_valid,
  output logic [     SLOT_W-1:0] pick_slot,
  output logic                   pick_mark,
  output logic [     PORT_W-1:0] pick_source,
  input  logic                   pop,
  input  logic                   release_slot,
  input  logic [     SLOT_W-1:0] released_slot,

  // Discard of terminated sources in paused classes
  input  logic [NUM_CLASSES-1:0] paused,
  input  logic [  NUM_PORTS-1:0] discard_source,
  output logic                   discard_free,

  // Occupancy
  output logic [ NUM_CLASSES-1:0][FIFO_COUNT_W-1:0] class_count,
  output logic [FIFO_COUNT_W-1:0]                   free_count
);

  localparam int SEQ_W = 8;
  localparam int SOURCE_COUNT_W = 7;

  // --------------------------------------------------------------------------
  // Slot table
  // --------------------------------------------------------------------------
  logic [NUM_SLOTS-1:0][SLOT_W-1:0] link_q;
  logic [NUM_SLOTS-1:0][CLASS_W-1:0] slot_class_q;
  logic [NUM_SLOTS-1:0][PORT_W-1:0] slot_source_q;
  logic [NUM_SLOTS-1:0][SEQ_W-1:0] slot_seq_q;
  logic [NUM_SLOTS-1:0] stale_q;
  logic [NUM_SLOTS-1:0] listed_q;
  logic [NUM_SLOTS-1:0] drop_q;
  logic [NUM_SLOTS-1:0] used_q;
  logic [NUM_SLOTS-1:0] mark_q;
  logic [NUM_PORTS-1:0] request_q;
  logic [SEQ_W-1:0] seq_q;

  // Free list
  logic [SLOT_W-1:0] free_head_q;
  logic [SLOT_W-1:0] free_tail_q;
  logic [FIFO_COUNT_W-1:0] free_count_q;

  // Class lists
  logic [NUM_CLASSES-1:0][SLOT_W-1:0] head_q;
  logic [NUM_CLASSES-1:0][SEQ_W-1:0] head_seq_q;
  logic [NUM_CLASSES-1:0][SEQ_W-1:0] next_seq;
  logic [NUM_CLASSES-1:0][SLOT_W-1:0] tail_q;
  logic [NUM_CLASSES-1:0][FIFO_COUNT_W-1:0] length_q;
  logic [NUM_CLASSES-1:0][FIFO_COUNT_W-1:0] class_count_q;

  assign alloc_slot  = free_head_q;
  assign free_count  = free_count_q;
  assign class_count = class_count_q;

  // --------------------------------------------------------------------------
  // Oldest eligible head
  // --------------------------------------------------------------------------
  // The arrival number of every head sits in a register, loaded from the
  // successor's slot when the head leaves, so the pick compares registers.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      next_seq[c] = slot_seq_q[link_q[head_q[c]]];
    end
  end

  // A head older than 128 allocations is stale, which happens only behind a
  // pause. Stale heads go first, among themselves by class, because their
  // sequence numbers may have wrapped.
  logic [NUM_CLASSES-1:0] eligible;
  logic [NUM_CLASSES-1:0] winner;
  logic [CLASS_W-1:0] pick_class;

  function automatic logic older(input logic [CLASS_W-1:0] a, input logic [CLASS_W-1:0] b);
    logic [SLOT_W-1:0] slot_a;
    logic [SLOT_W-1:0] slot_b;
    logic [ SEQ_W-1:0] diff;
    slot_a = head_q[a];
    slot_b = head_q[b];
    diff   = head_seq_q[a] - head_seq_q[b];
    if (stale_q[slot_a] != stale_q[slot_b]) begin
      older = stale_q[slot_a];
    end else if (stale_q[slot_a]) begin
      older = (a < b);
    end else begin
      older = diff[SEQ_W-1];
    end
  endfunction

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      eligible[c] = (length_q[c] != '0) && !hold_class[c] && !drop_q[head_q[c]];
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      winner[c] = eligible[c];
      for (int d = 0; d < NUM_CLASSES; d++) begin
        if ((d != c) && eligible[d] && !older(CLASS_W'(c), CLASS_W'(d))) begin
          winner[c] = 1'b0;
        end
      end
    end
    pick_class = '0;
    for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
      if (winner[c]) begin
        pick_class = CLASS_W'(c);
      end
    end
  end

  assign pick_valid  = |eligible;
  assign pick_slot   = head_q[pick_class];
  assign pick_source = slot_source_q[pick_slot];
  assign pick_mark   = mark_q[pick_slot] || term_request[pick_source];

  // --------------------------------------------------------------------------
  // Discard walk
  // --------------------------------------------------------------------------
  // Cells of a terminated source in a paused class are marked, and a walk of
  // their class list unlinks them one per cycle. The walk pauses in any cycle
  // in which the loader pops, a cell is appended or a loaded cell frees its
  // slot, so it never meets another list or free list update.
  logic [NUM_SLOTS-1:0] drop_set;
  logic [NUM_CLASSES-1:0] class_drops;
  logic walk_busy_q;
  logic [CLASS_W-1:0] walk_class_q;
  logic walk_at_head_q;
  logic [SLOT_W-1:0] walk_prev_q;
  logic [SLOT_W-1:0] walk_cur;
  logic walk_step;
  logic walk_unlink;
  logic walk_end;
  logic [CLASS_W-1:0] walk_first;

  always_comb begin
    class_drops = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      drop_set[s] = listed_q[s] && mark_q[s] && discard_source[slot_source_q[s]] &&
                    paused[slot_class_q[s]];
      if (drop_q[s] && listed_q[s]) begin
        class_drops[slot_class_q[s]] = 1'b1;
      end
    end
    walk_first = '0;
    for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
      if (class_drops[c]) begin
        walk_first = CLASS_W'(c);
      end
    end
  end

  assign walk_cur = walk_at_head_q ? head_q[walk_class_q] : link_q[walk_prev_q];
  assign walk_step   = walk_busy_q && !pop && !append && !release_slot &&
                       (length_q[walk_class_q] != '0);
  assign walk_unlink = walk_step && drop_q[walk_cur];
  assign walk_end    = walk_busy_q && ((length_q[walk_class_q] == '0) ||
                                       (walk_step && (walk_cur == tail_q[walk_class_q])));
  assign discard_free = walk_unlink;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_busy_q    <= 1'b0;
      walk_class_q   <= '0;
      walk_at_head_q <= 1'b1;
      walk_prev_q    <= '0;
    end else begin
      if (!walk_busy_q) begin
        walk_busy_q    <= |class_drops;
        walk_class_q   <= walk_first;
        walk_at_head_q <= 1'b1;
      end else if (walk_end) begin
        walk_busy_q <= 1'b0;
      end else if (walk_step && !walk_unlink) begin
        walk_prev_q    <= walk_cur;
        walk_at_head_q <= 1'b0;
      end

      // A pop of the cell behind the walk makes the new head the next to visit
      if (walk_busy_q && pop && (pick_class == walk_class_q) && !walk_at_head_q &&
          (walk_prev_q == head_q[walk_class_q])) begin
        walk_at_head_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // List and free list updates
  // --------------------------------------------------------------------------
  logic [CLASS_W-1:0] append_class;
  logic free_push;
  logic [SLOT_W-1:0] free_slot;
  logic [CLASS_W-1:0] free_class;

  assign append_class = slot_class_q[append_slot];
  assign free_push    = release_slot || walk_unlink;
  assign free_slot    = release_slot ? released_slot : walk_cur;
  assign free_class   = slot_class_q[free_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        link_q[s] <= SLOT_W'(s + 1);
      end
      free_head_q   <= '0;
      free_tail_q   <= SLOT_W'(NUM_SLOTS - 1);
      free_count_q  <= FIFO_COUNT_W'(NUM_SLOTS);
      head_q        <= '0;
      head_seq_q    <= '0;
      tail_q        <= '0;
      length_q      <= '0;
      class_count_q <= '0;
      listed_q      <= '0;
      drop_q        <= '0;
      used_q        <= '0;
      mark_q        <= '0;
      request_q     <= '0;
      stale_q       <= '0;
      seq_q         <= '0;
    end else begin
      // Stale marks, one sequence value a cycle at most
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slot_seq_q[s] == (seq_q ^ SEQ_W'(1 << (SEQ_W - 1)))) begin
          stale_q[s] <= 1'b1;
        end
        if (drop_set[s]) begin
          drop_q[s] <= 1'b1;
        end

        // A termination request marks every cell of its source held here
        if (used_q[s] && term_request[slot_source_q[s]]) begin
          mark_q[s] <= 1'b1;
        end
      end
      request_q <= term_request;

      // Free list
      if (alloc && free_push && (free_count_q == FIFO_COUNT_W'(1))) begin
        free_head_q <= free_slot;
        free_tail_q <= free_slot;
      end else begin
        if (alloc) begin
          free_head_q <= link_q[free_head_q];
        end
        if (free_push) begin
          if (free_count_q == '0) begin
            free_head_q <= free_slot;
          end else begin
            link_q[free_tail_q] <= free_slot;
          end
          free_tail_q <= free_slot;
        end
      end
      free_count_q <= free_count_q - FIFO_COUNT_W'(alloc) + FIFO_COUNT_W'(free_push);

      if (free_push) begin
        used_q[free_slot] <= 1'b0;
      end

      // The sop of a cell allocated now was on the lane one cycle earlier
      if (alloc) begin
        used_q[free_head_q] <= 1'b1;
        mark_q[free_head_q] <= term_request[alloc_source] || request_q[alloc_source];
        seq_q <= seq_q + SEQ_W'(1);
        stale_q[free_head_q] <= 1'b0;
        slot_seq_q[free_head_q] <= seq_q;
        slot_class_q[free_head_q] <= alloc_class;
        slot_source_q[free_head_q] <= alloc_source;
      end

      // Class lists
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic popped;
        logic appended;
        popped   = pop && (pick_class == CLASS_W'(c));
        appended = append && (append_class == CLASS_W'(c));

        if (appended) begin
          tail_q[c] <= append_slot;
          if ((length_q[c] == '0) || (popped && (length_q[c] == FIFO_COUNT_W'(1)))) begin
            head_q[c]     <= append_slot;
            head_seq_q[c] <= slot_seq_q[append_slot];
          end else begin
            link_q[tail_q[c]] <= append_slot;
            if (popped) begin
              head_q[c]     <= link_q[head_q[c]];
              head_seq_q[c] <= next_seq[c];
            end
          end
        end else if (popped) begin
          head_q[c]     <= link_q[head_q[c]];
          head_seq_q[c] <= next_seq[c];
        end
        length_q[c] <= length_q[c] + FIFO_COUNT_W'(appended) - FIFO_COUNT_W'(popped) -
                       FIFO_COUNT_W'(walk_unlink && (walk_class_q == CLASS_W'(c)));

        class_count_q[c] <= class_count_q[c] + FIFO_COUNT_W'(alloc && (alloc_class == CLASS_W'(c)))
                            - FIFO_COUNT_W'(free_push && (free_class == CLASS_W'(c)));
      end

      if (append) begin
        listed_q[append_slot] <= 1'b1;
        drop_q[append_slot]   <= 1'b0;
      end
      if (pop) begin
        listed_q[pick_slot] <= 1'b0;
        drop_q[pick_slot]   <= 1'b0;
      end

      // Unlink of a discarded cell
      if (walk_unlink) begin
        listed_q[walk_cur] <= 1'b0;
        drop_q[walk_cur]   <= 1'b0;
        if (walk_at_head_q) begin
          head_q[walk_class_q]     <= link_q[walk_cur];
          head_seq_q[walk_class_q] <= next_seq[walk_class_q];
        end else begin
          link_q[walk_prev_q] <= link_q[walk_cur];
        end
        if (walk_cur == tail_q[walk_class_q]) begin
          tail_q[walk_class_q] <= walk_prev_q;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Cells of each source
  // --------------------------------------------------------------------------
  // Cells are counted from their sop on the lane until they start or are
  // discarded. A request copies the count of its source into a wait count,
  // which only marked cells decrement, so cells that arrive later never hold
  // the termination back.
  logic [NUM_PORTS-1:0][SOURCE_COUNT_W-1:0] source_count_q;
  logic [NUM_PORTS-1:0][SOURCE_COUNT_W-1:0] source_count;
  logic [NUM_PORTS-1:0][SOURCE_COUNT_W-1:0] wait_count_q;
  logic [PORT_W-1:0] discard_source_id;

  assign discard_source_id = slot_source_q[walk_cur];

  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      source_count[source] = source_count_q[source]
        + SOURCE_COUNT_W'(lane_count && (lane_source == PORT_W'(source)))
        - SOURCE_COUNT_W'(start_count && (start_source == PORT_W'(source)))
        - SOURCE_COUNT_W'(walk_unlink && (discard_source_id == PORT_W'(source)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      source_count_q <= '0;
      wait_count_q   <= '0;
    end else begin
      source_count_q <= source_count;
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (term_request[source]) begin
          wait_count_q[source] <= source_count[source];
        end else begin
          wait_count_q[source] <= wait_count_q[source]
            - SOURCE_COUNT_W'(start_count && start_marked && (start_source == PORT_W'(source)))
            - SOURCE_COUNT_W'(walk_unlink && (discard_source_id == PORT_W'(source)));
        end
      end
    end
  end

  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      source_clear[source] = (wait_count_q[source] == '0);
    end
  end

endmodule
