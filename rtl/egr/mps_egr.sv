// ============================================================================
// mps_egr.sv : per-output cell FIFO and packet reassembly
// ============================================================================

module mps_egr
  import mps_pkg::*;
  import mps_egr_pkg::*;
#(
  parameter int NUM_PORTS = 16,
  localparam int PORT_W = $clog2(NUM_PORTS)
) (
  input  logic                               clk,
  input  logic                               rst_n,
         mps_slot_if.unit                    slot,
         mps_cfg_if.unit                     cfg,
  input  logic             [     PORT_W-1:0] port_id,
         mps_lane_if.dst                     lane,
         mps_credit_if.egr                   credit,
         mps_stat_if.egr                     stat,
         mps_port_if.egr                     port,
         mps_pfc_if.egr                      pfc,
  input  logic             [  NUM_PORTS-1:0] term_request,
  output logic                               m_axis_tvalid,
  input  logic                               m_axis_tready,
  output logic             [     BEAT_W-1:0] m_axis_tdata,
  output logic             [     KEEP_W-1:0] m_axis_tkeep,
  output logic                               m_axis_tlast,
  output logic             [      TID_W-1:0] m_axis_tid,
  output logic             [TUSER_OUT_W-1:0] m_axis_tuser
);

  localparam int FIFO_W = $clog2(EGR_FIFO_CELLS);
  localparam int COUNT_DOG_W = WATCHDOG_W + 1;
  localparam int WORDS = BEATS_PER_CELL / 2;
  localparam int WORD_W = $clog2(WORDS);
  localparam int RAM_DEPTH = EGR_FIFO_CELLS * WORDS;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int OUT_DEPTH = 6;
  localparam int OUT_W = $clog2(OUT_DEPTH);

  // The egress reads its own enables, the class limit and the watchdog time
  logic unused;
  assign unused = ^{slot.slot, cfg.input_enable, cfg.class_weight, cfg.weight_mode,
                    cfg.age_threshold, cfg.age_boost, cfg.mc_age_threshold, cfg.pack_timeout,
                    cfg.rnd_seed, cfg.search_seed, cfg.seed_load, cfg.mark_enable,
                    cfg.mark_seed, cfg.mark_queue_min, cfg.mark_queue_max,
                    cfg.mark_queue_slope, cfg.mark_class_min, cfg.mark_class_max,
                    cfg.mark_class_slope};

  logic out_active;

  assign out_active = cfg.output_enable[port_id];

  // --------------------------------------------------------------------------
  // Lane input
  // --------------------------------------------------------------------------
  logic                          in_valid_q;
  logic                          in_sop_q;
  logic         [    BEAT_W-1:0] in_data_q;
  logic         [BEAT_IDX_W-1:0] in_next_beat_q;
  logic         [BEAT_IDX_W-1:0] in_beat;
  logic         [    BEAT_W-1:0] even_beat_q;
  logic                          in_null;
  logic                          in_skip_q;
  logic                          lane_counted;
  // Only the type, class and source of a header are read here
  /* verilator lint_off UNUSEDSIGNAL */
  cell_header_t                  in_header;
  cell_header_t                  lane_header;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_sop_q   <= 1'b0;
    end else begin
      in_valid_q <= lane.valid;
      in_sop_q   <= lane.valid && lane.sop;
    end
  end

  always_ff @(posedge clk) begin
    if (lane.valid) begin
      in_data_q <= lane.data;
    end
  end

  assign in_beat      = in_sop_q ? '0 : in_next_beat_q;

  // Null cells are removed at their sop and never take a slot
  assign in_header    = cell_header_t'(in_data_q[HEADER_W-1:0]);
  assign in_null      = in_header.cell_type == CELL_NULL;
  assign lane_header  = cell_header_t'(lane.data[HEADER_W-1:0]);
  assign lane_counted = lane.valid && lane.sop && (lane_header.cell_type != CELL_NULL);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_skip_q <= 1'b0;
    end else if (in_valid_q && in_sop_q) begin
      in_skip_q <= in_null;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_next_beat_q <= '0;
    end else if (in_valid_q) begin
      in_next_beat_q <= in_beat + BEAT_IDX_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_q && !in_beat[0]) begin
      even_beat_q <= in_data_q;
    end
  end

  // --------------------------------------------------------------------------
  // Cell buffer RAM
  // --------------------------------------------------------------------------
  // Two beats form one word, written with every odd beat. A cell write thus
  // takes every other cycle, and reads use the cycles in between.
  logic                                      wr_now;
  logic [      FIFO_W-1:0]                   wr_cell_q;
  logic [        FIFO_W:0]                   fill_q;
  logic                                      rd_now;
  logic [      FIFO_W-1:0]                   rd_cell_q;
  logic [      FIFO_W-1:0]                   rd_cell;
  logic [      WORD_W-1:0]                   rd_word;
  logic                                      ram_en;
  logic [  RAM_ADDR_W-1:0]                   ram_addr;
  logic [    2*BEAT_W-1:0]                   ram_rdata;
  logic                                      cell_written;
  logic                                      cell_left;
  logic                                      cell_arrives;
  logic                                      cell_kept;
  logic                                      null_removed;
  logic                                      discard_free;

  logic [      FIFO_W-1:0]                   alloc_slot;
  logic [   NUM_PORTS-1:0]                   source_clear;
  logic [   NUM_PORTS-1:0]                   discard_source;
  logic [ NUM_CLASSES-1:0]                   paused_q;
  logic [ NUM_CLASSES-1:0]                   hold_class;
  logic [ NUM_CLASSES-1:0][FIFO_COUNT_W-1:0] class_count;
  logic [FIFO_COUNT_W-1:0]                   free_count;
  logic                                      start_count;
  logic [      PORT_W-1:0]                   start_source;

  assign wr_now       = in_valid_q && in_beat[0] && !in_skip_q;
  assign cell_written = wr_now && (in_beat == BEAT_IDX_W'(BEATS_PER_CELL - 1));
  assign cell_arrives = in_valid_q && in_sop_q;
  assign cell_kept    = cell_arrives && !in_null;
  assign null_removed = cell_arrives && in_null;
  assign ram_en       = wr_now || rd_now;
  assign ram_addr     = wr_now ? {wr_cell_q, in_beat[BEAT_IDX_W-1:1]} : {rd_cell, rd_word};

  mps_ram_sp #(
    .WIDTH(2 * BEAT_W),
    .DEPTH(RAM_DEPTH)
  ) u_cell_ram (
    .clk  (clk),
    .en   (ram_en),
    .we   (wr_now),
    .addr (ram_addr),
    .wdata({in_data_q, even_beat_q}),
    .rdata(ram_rdata)
  );

  // Sequencer and realigner links
  egr_op_t                                                  op;
  logic                                                     op_valid;
  logic                                                     release_buffer;
  logic                                                     release_now;
  logic                                                     next_buffer;
  logic                                                     next_take;
  logic    [           1:0]                                 fin_pending;
  logic                                                     issue_ok;
  logic                                                     beat_issue;
  logic    [ RESIDUE_W-1:0]                                 ctx_residue;
  logic                                                     ctx_wen;
  logic    [ CTX_MAX_W-1:0]                                 ctx_widx;
  logic    [CTX_DATA_W-1:0]                                 ctx_wdata;
  logic                                                     beat_valid;
  logic    [    BEAT_W-1:0]                                 beat_data;
  logic    [    KEEP_W-1:0]                                 beat_keep;
  logic                                                     beat_last;
  logic                                                     beat_error;
  logic                                                     beat_ce;
  logic                                                     beat_first;
  logic    [     TID_W-1:0]                                 beat_tid;

  // --------------------------------------------------------------------------
  // Cell loader
  // --------------------------------------------------------------------------
  logic                                                     load_busy_q;
  logic    [    WORD_W-1:0]                                 load_word_q;
  logic                                                     load_buffer_q;
  logic                                                     load_start;
  logic                                                     buf_free;
  logic                                                     load_want;
  logic                                                     cap_valid_q;
  logic    [    WORD_W-1:0]                                 cap_word_q;
  logic                                                     cap_buffer_q;
  logic    [           1:0]                                 buf_used_q;
  logic    [           1:0]                                 buf_hdr_q;
  logic    [           1:0]                                 buf_full_q;
  logic    [           1:0][BEATS_PER_CELL-1:0][BEAT_W-1:0] cells_q;
  logic                                                     pick_valid;
  logic    [    FIFO_W-1:0]                                 pick_slot;
  logic                                                     pick_mark;
  logic    [    PORT_W-1:0]                                 pick_source;
  logic    [           1:0]                                 buf_mark_q;
  logic    [           1:0][        PORT_W-1:0]             buf_source_q;

  // A buffer is refilled from the cycle its last operation issues. That
  // operation reads the buffer in the next cycle, before the first word lands.
  assign buf_free   = !buf_used_q[load_buffer_q] ||
                      (release_now && (release_buffer == load_buffer_q));
  assign load_start = !load_busy_q && pick_valid && buf_free;
  assign load_want = load_busy_q || load_start;
  assign rd_now = load_want && !wr_now;
  assign rd_word = load_busy_q ? load_word_q : '0;
  assign rd_cell = load_busy_q ? rd_cell_q : pick_slot;
  assign cell_left = rd_now && (rd_word == WORD_W'(WORDS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_cell_q     <= '0;
      fill_q        <= '0;
      rd_cell_q     <= '0;
      load_busy_q   <= 1'b0;
      load_word_q   <= '0;
      load_buffer_q <= 1'b0;
      cap_valid_q   <= 1'b0;
      cap_word_q    <= '0;
      cap_buffer_q  <= 1'b0;
      buf_used_q    <= '0;
      buf_hdr_q     <= '0;
      buf_full_q    <= '0;
      buf_mark_q    <= '0;
      buf_source_q  <= '0;
    end else begin
      if (cell_kept) begin
        wr_cell_q <= alloc_slot;
      end
      fill_q <= fill_q + (FIFO_W + 1)'(cell_kept) - (FIFO_W + 1)'(cell_left) -
                (FIFO_W + 1)'(discard_free);

      // Cells held for a termination request, loaded or not
      for (int b = 0; b < 2; b++) begin
        if (term_request[buf_source_q[b]]) begin
          buf_mark_q[b] <= 1'b1;
        end
      end

      if (load_start) begin
        buf_mark_q[load_buffer_q]   <= pick_mark;
        buf_source_q[load_buffer_q] <= pick_source;
        load_busy_q                 <= 1'b1;
        load_word_q                 <= '0;
        rd_cell_q                   <= pick_slot;
        buf_used_q[load_buffer_q]   <= 1'b1;
      end
      if (rd_now) begin
        load_word_q <= rd_word + WORD_W'(1);
      end
      if (cell_left) begin
        load_busy_q   <= 1'b0;
        load_buffer_q <= !load_buffer_q;
      end

      cap_valid_q <= rd_now;
      if (rd_now) begin
        cap_word_q   <= rd_word;
        cap_buffer_q <= load_buffer_q;
      end

      if (cap_valid_q && (cap_word_q == '0)) begin
        buf_hdr_q[cap_buffer_q] <= 1'b1;
      end
      if (cap_valid_q && (cap_word_q == WORD_W'(WORDS - 1))) begin
        buf_full_q[cap_buffer_q] <= 1'b1;
      end

      // Taken by the sequencer, then free once its last operation has read it
      if (next_take) begin
        buf_hdr_q[next_buffer]  <= 1'b0;
        buf_full_q[next_buffer] <= 1'b0;
      end
      if (release_now && !(load_start && (release_buffer == load_buffer_q))) begin
        buf_used_q[release_buffer] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cap_valid_q) begin
      cells_q[cap_buffer_q][2*cap_word_q]   <= ram_rdata[BEAT_W-1:0];
      cells_q[cap_buffer_q][2*cap_word_q+1] <= ram_rdata[2*BEAT_W-1:BEAT_W];
    end
  end

  // --------------------------------------------------------------------------
  // Class lists
  // --------------------------------------------------------------------------
  // An inactive output drains every class whatever the pause
  assign hold_class = out_active ? paused_q : '0;

  mps_egr_list #(
    .NUM_PORTS(NUM_PORTS)
  ) u_list (
    .clk           (clk),
    .rst_n         (rst_n),
    .alloc         (cell_kept),
    .alloc_class   (in_header.cls),
    .alloc_source  (in_header.source[PORT_W-1:0]),
    .alloc_slot    (alloc_slot),
    .append        (cell_written),
    .append_slot   (wr_cell_q),
    .lane_count    (lane_counted),
    .lane_source   (lane_header.source[PORT_W-1:0]),
    .start_count   (start_count),
    .start_marked  (buf_mark_q[next_buffer]),
    .start_source  (start_source),
    .term_request  (term_request),
    .source_clear  (source_clear),
    .hold_class    (hold_class),
    .pick_valid    (pick_valid),
    .pick_slot     (pick_slot),
    .pick_mark     (pick_mark),
    .pick_source   (pick_source),
    .pop           (load_start),
    .release_slot  (cell_left),
    .released_slot (rd_cell_q),
    .paused        (paused_q),
    .discard_source(discard_source),
    .discard_free  (discard_free),
    .class_count   (class_count),
    .free_count    (free_count)
  );

  // --------------------------------------------------------------------------
  // Credit return
  // --------------------------------------------------------------------------
  // A null cell, a read cell and a discarded cell can free space in one cycle,
  // so returns wait in a counter and leave one a cycle.
  logic [             1:0] returns_now;
  logic [FIFO_COUNT_W-1:0] returns_q;
  logic [FIFO_COUNT_W-1:0] returns_due;
  logic                    credit_q;

  assign returns_now = 2'(null_removed) + 2'(cell_left) + 2'(discard_free);
  assign returns_due = returns_q + FIFO_COUNT_W'(returns_now);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      returns_q <= '0;
      credit_q  <= 1'b0;
    end else begin
      credit_q  <= returns_due != '0;
      returns_q <= returns_due - FIFO_COUNT_W'(returns_due != '0);
    end
  end

  assign credit.ret = credit_q;

  // --------------------------------------------------------------------------
  // Sequencer and realigner
  // --------------------------------------------------------------------------
  logic [HELD_W-1:0] out_held;
  logic              out_pop;
  logic              ends_done;

  mps_egr_seq #(
    .NUM_PORTS(NUM_PORTS)
  ) u_seq (
    .clk           (clk),
    .rst_n         (rst_n),
    .out_active    (out_active),
    .term_request  (term_request),
    .source_clear  (source_clear),
    .term_open     (discard_source),
    .start_count   (start_count),
    .start_source  (start_source),
    .out_held      (out_held),
    .out_pop       (out_pop),
    .term_pending  (port.term_pending),
    .ends_done     (ends_done),
    .next_hdr_ok   (buf_hdr_q[next_buffer]),
    .next_loaded   (buf_full_q[next_buffer]),
    .next_hdr      (cell_header_t'(cells_q[next_buffer][0][HEADER_W-1:0])),
    .next_buffer   (next_buffer),
    .next_take     (next_take),
    .release_now   (release_now),
    .release_buffer(release_buffer),
    .fin_pending   (fin_pending),
    .issue_ok      (issue_ok),
    .beat_issue    (beat_issue),
    .op_valid      (op_valid),
    .op            (op),
    .ctx_residue   (ctx_residue),
    .ctx_wen       (ctx_wen),
    .ctx_widx      (ctx_widx),
    .ctx_wdata     (ctx_wdata)
  );

  mps_egr_align u_align (
    .clk        (clk),
    .rst_n      (rst_n),
    .op_valid   (op_valid),
    .op         (op),
    .cells      (cells_q),
    .ctx_residue(ctx_residue),
    .fin_pending(fin_pending),
    .beat_valid (beat_valid),
    .beat_data  (beat_data),
    .beat_keep  (beat_keep),
    .beat_last  (beat_last),
    .beat_error (beat_error),
    .beat_ce    (beat_ce),
    .beat_first (beat_first),
    .beat_tid   (beat_tid),
    .ctx_wen    (ctx_wen),
    .ctx_widx   (ctx_widx),
    .ctx_wdata  (ctx_wdata)
  );

  // --------------------------------------------------------------------------
  // Output queue
  // --------------------------------------------------------------------------
  // Operations are issued only against free entries, counting beats still in
  // the realigner, so tready never reaches the sequencer. From issue to the
  // entry being popped and counted free again takes five cycles, so six
  // entries keep one beat a cycle going.
  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              error;
    logic              ce;
    logic              first;
    logic [TID_W-1:0]  tid;
  } out_entry_t;

  out_entry_t [OUT_DEPTH-1:0] out_q;
  logic       [    OUT_W-1:0] out_wr_q;
  logic       [    OUT_W-1:0] out_rd_q;
  logic       [      OUT_W:0] out_count_q;
  logic       [      OUT_W:0] out_free_q;

  assign out_pop  = m_axis_tvalid && m_axis_tready;
  assign issue_ok = (out_free_q != '0);
  assign out_held = HELD_W'((OUT_W + 1)'(OUT_DEPTH) - out_free_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_wr_q    <= '0;
      out_rd_q    <= '0;
      out_count_q <= '0;
      out_free_q  <= (OUT_W+1)'(OUT_DEPTH);
    end else begin
      if (beat_valid) begin
        out_wr_q <= (out_wr_q == OUT_W'(OUT_DEPTH - 1)) ? '0 : out_wr_q + OUT_W'(1);
      end
      if (out_pop) begin
        out_rd_q <= (out_rd_q == OUT_W'(OUT_DEPTH - 1)) ? '0 : out_rd_q + OUT_W'(1);
      end
      out_count_q <= out_count_q + (OUT_W + 1)'(beat_valid) - (OUT_W + 1)'(out_pop);
      out_free_q  <= out_free_q + (OUT_W + 1)'(out_pop) - (OUT_W + 1)'(beat_issue);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      out_q[out_wr_q] <= '{
        data: beat_data,
        keep: beat_keep,
        last: beat_last,
        error: beat_error,
        ce: beat_ce,
        first: beat_first,
        tid: beat_tid
      };
    end
  end

  // The output entries are not reset, so tlast and tuser are held low without
  // tvalid to keep them known from reset on.
  assign m_axis_tvalid                 = (out_count_q != '0);
  assign m_axis_tdata                  = out_q[out_rd_q].data;
  assign m_axis_tkeep                  = out_q[out_rd_q].keep;
  assign m_axis_tlast                  = m_axis_tvalid && out_q[out_rd_q].last;
  assign m_axis_tid                    = out_q[out_rd_q].tid;
  assign m_axis_tuser[TUSER_ERROR_BIT] = m_axis_tvalid && out_q[out_rd_q].error;
  assign m_axis_tuser[TUSER_MARK_BIT]  = m_axis_tvalid && out_q[out_rd_q].ce;

  // --------------------------------------------------------------------------
  // Statistics
  // --------------------------------------------------------------------------
  logic                    tx_packet_q;
  logic                    tx_error_q;
  logic                    tx_multicast_q;
  logic [STAT_BYTES_W-1:0] tx_bytes_q;
  logic [STAT_BYTES_W-1:0] keep_ones;
  logic                    null_cell_q;
  logic                    tx_marked_q;

  always_comb begin
    keep_ones = '0;
    for (int b = 0; b < KEEP_W; b++) begin
      keep_ones += STAT_BYTES_W'(m_axis_tkeep[b]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_packet_q    <= 1'b0;
      tx_error_q     <= 1'b0;
      tx_multicast_q <= 1'b0;
      tx_bytes_q     <= '0;
      null_cell_q    <= 1'b0;
      tx_marked_q    <= 1'b0;
    end else begin
      tx_packet_q    <= out_pop && m_axis_tlast && !m_axis_tuser[TUSER_ERROR_BIT];
      tx_error_q     <= out_pop && m_axis_tlast && m_axis_tuser[TUSER_ERROR_BIT];
      tx_multicast_q <= out_pop && m_axis_tlast && m_axis_tid[TID_W-1];
      tx_bytes_q     <= out_pop ? keep_ones : '0;
      null_cell_q    <= null_removed;
      tx_marked_q    <= out_pop && out_q[out_rd_q].first && m_axis_tuser[TUSER_MARK_BIT];
    end
  end

  assign stat.tx_packet    = tx_packet_q;
  assign stat.tx_error     = tx_error_q;
  assign stat.tx_multicast = tx_multicast_q;
  assign stat.tx_bytes     = tx_bytes_q;
  assign stat.null_cell    = null_cell_q;
  assign stat.fifo_level   = fill_q;
  assign stat.tx_marked    = tx_marked_q;

  // --------------------------------------------------------------------------
  // Disable status
  // --------------------------------------------------------------------------
  logic quiet_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_q <= 1'b0;
    end else begin
      quiet_q <= ends_done && (out_held == '0) && (fill_q == '0) && !in_valid_q && !lane.valid &&
                 (buf_used_q == '0) && !load_busy_q && (returns_q == '0);
    end
  end

  assign port.egr_quiet = quiet_q && !out_active;

  // --------------------------------------------------------------------------
  // Pause, blocked classes and watchdog
  // --------------------------------------------------------------------------
  logic [NUM_CLASSES-1:0]                  blocked_q;
  logic [NUM_CLASSES-1:0]                  fired_q;
  logic [NUM_CLASSES-1:0]                  watchdog_due;
  logic [NUM_CLASSES-1:0][COUNT_DOG_W-1:0] paused_slots_q;
  logic [NUM_CLASSES-1:0]                  paused_next;
  logic                                    paused_slot_q;
  logic                                    slot_start;

  assign slot_start  = (slot.phase == PHASE_CELL_START);
  assign paused_next = pfc.pause & {NUM_CLASSES{cfg.pause_enable[port_id]}};

  // The pulse is not registered, so that it comes in the cycle after a
  // WATCHDOG_SLOTS write as it does after a phase-0 step. The register block
  // registers it before any other logic.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      watchdog_due[c] = paused_q[c] && !fired_q[c] && (cfg.watchdog_slots != '0) &&
                        (paused_slots_q[c] > COUNT_DOG_W'(cfg.watchdog_slots));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      paused_q       <= '0;
      blocked_q      <= '0;
      fired_q        <= '0;
      paused_slots_q <= '0;
      paused_slot_q  <= 1'b0;
    end else begin
      paused_q      <= paused_next;
      paused_slot_q <= (slot.phase == PHASE_CELL_START - PHASE_W'(1)) && (paused_next != '0);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        blocked_q[c] <= paused_next[c] || (class_count[c] >= FIFO_COUNT_W'(cfg.class_limit));

        // Slots of unbroken pause, held once the top bit is set at 2^16
        if (!paused_q[c]) begin
          paused_slots_q[c] <= '0;
          fired_q[c]        <= 1'b0;
        end else begin
          if (slot_start && !paused_slots_q[c][COUNT_DOG_W-1]) begin
            paused_slots_q[c] <= paused_slots_q[c] + COUNT_DOG_W'(1);
          end
          if (watchdog_due[c]) begin
            fired_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  assign pfc.blocked      = blocked_q;
  assign pfc.paused       = paused_q;
  assign pfc.watchdog     = watchdog_due;
  assign stat.paused_slot = paused_slot_q;

endmodule
