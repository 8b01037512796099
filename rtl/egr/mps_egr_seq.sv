// ============================================================================
// mps_egr_seq.sv : egress context store and beat sequencer
// ============================================================================

module mps_egr_seq
  import mps_pkg::*;
  import mps_egr_pkg::*;
#(
  parameter  int NUM_PORTS = 16,
  localparam int PORT_W    = $clog2(NUM_PORTS)
) (
  input logic clk,
  input logic rst_n,

  // Output disable and source termination
  input  logic                 out_active,
  input  logic [NUM_PORTS-1:0] term_request,
  input  logic [NUM_PORTS-1:0] source_clear,
  output logic [NUM_PORTS-1:0] term_open,
  output logic                 start_count,
  output logic [   PORT_W-1:0] start_source,
  input  logic [   HELD_W-1:0] out_held,
  input  logic                 out_pop,
  output logic [NUM_PORTS-1:0] term_pending,
  output logic                 ends_done,

  // Next cell in the buffers
  input  logic               next_hdr_ok,
  input  logic               next_loaded,
  // The egress never reads the reserved fields or the destination
  /* verilator lint_off UNUSEDSIGNAL */
  input  cell_header_t       next_hdr,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic               next_buffer,
  output logic               next_take,
  output logic               release_now,
  output logic               release_buffer,
  input  logic         [1:0] fin_pending,

  // Operations to the realigner
  input  logic                    issue_ok,
  output logic                    beat_issue,
  output logic                    op_valid,
  output egr_op_t                 op,
  output logic    [RESIDUE_W-1:0] ctx_residue,

  // Context write from the realigner
  input logic                  ctx_wen,
  // Indices are carried at the widest build and cut to this one
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [ CTX_MAX_W-1:0] ctx_widx,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [CTX_DATA_W-1:0] ctx_wdata
);

  localparam int NUM_CTX = NUM_PORTS * 2 * NUM_CLASSES;
  localparam int CTX_W = $clog2(NUM_CTX);
  localparam int CTX_DATA = CTX_DATA_W;
  localparam int LIM_W = 9;

  typedef enum logic [1:0] {
    MODE_DATA    = 2'd0,
    MODE_NULL    = 2'd1,
    MODE_DISCARD = 2'd2
  } mode_e;

  typedef enum logic [1:0] {
    PREF_IDLE = 2'd0,
    PREF_WAIT = 2'd1,
    PREF_DONE = 2'd2
  } pref_e;

  // Termination scan
  logic                    need_all;
  logic    [NUM_PORTS-1:0] due;
  logic                    term_due;
  logic    [   PORT_W-1:0] due_source;
  logic                    scan_begin;
  logic                    scan_done;
  logic                    ended_q;
  logic    [NUM_PORTS-1:0] pending_q;
  logic    [NUM_PORTS-1:0] scanned_q;
  logic    [   HELD_W-1:0] drain_q        [NUM_PORTS];
  logic    [   HELD_W-1:0] held_after;
  logic    [ PREFIX_W-1:0] scan_count;
  egr_op_t                 scan_op;
  logic                    hold_start;
  logic                    scan_busy_q;
  logic                    scan_all_q;
  logic                    scan_wait_q;
  logic    [   PORT_W-1:0] scan_source_q;
  logic    [    CTX_W-1:0] scan_index_q;
  logic    [    CTX_W-1:0] scan_ctx;
  logic                    scan_read;
  logic                    scan_fire;
  logic                    scan_last;
  logic                    scan_step;

  // --------------------------------------------------------------------------
  // Context store
  // --------------------------------------------------------------------------
  logic    [  NUM_CTX-1:0] inpkt_q;
  logic                    ram_en;
  logic                    ram_we;
  logic    [    CTX_W-1:0] ram_addr;
  logic    [ CTX_DATA-1:0] ram_rdata;

  logic    [CTX_MAX_W-1:0] next_ctx;
  pref_e                   pref_state_q;
  logic                    pref_inpkt_q;
  logic    [ PREFIX_W-1:0] pref_count_q;
  logic                    pref_ce_q;
  logic                    pref_started_q;
  logic                    pref_read;

  logic                    active_q;
  logic                    first_q;

  assign next_ctx = CTX_MAX_W'({next_hdr.cell_type[1], next_hdr.cls, next_hdr.source[PORT_W-1:0]});

  // The prefetch waits until the previous user of this buffer has written its
  // context, and until the current cell has taken its residue from rdata.
  assign pref_read = next_hdr_ok && (pref_state_q == PREF_IDLE) && !scan_busy_q &&
                     !fin_pending[next_buffer] && !ctx_wen && !(active_q && first_q);

  assign ram_en = ctx_wen || pref_read || scan_read;
  assign ram_we = ctx_wen;
  assign ram_addr = ctx_wen ? ctx_widx[CTX_W-1:0] : (scan_read ? scan_ctx : next_ctx[CTX_W-1:0]);

  mps_ram_sp #(
    .WIDTH(CTX_DATA),
    .DEPTH(NUM_CTX)
  ) u_ctx_ram (
    .clk  (clk),
    .en   (ram_en),
    .we   (ram_we),
    .addr (ram_addr),
    .wdata(ctx_wdata),
    .rdata(ram_rdata)
  );

  assign ctx_residue = ram_rdata[RESIDUE_W-1:0];

  // --------------------------------------------------------------------------
  // Current cell
  // --------------------------------------------------------------------------
  mode_e                         mode_q;
  logic                          buffer_q;
  logic                          term_q;
  logic                          empty_q;
  logic                          bypass_q;
  logic                          open_q;
  logic  [BYTE_COUNT_W-1:0]      count_q;
  logic  [       LIM_W-1:0]      lim_q;
  logic  [    PREFIX_W-1:0]      prefix_q;
  logic  [ END_COUNT_W-1:0]      ends_left_q;
  logic  [    MAX_ENDS-1:0][7:0] end_offset_q;
  logic  [    MAX_ENDS-1:0]      end_error_q;
  logic  [       TID_W-1:0]      tid_q;
  logic  [   CTX_MAX_W-1:0]      ctx_q;

  // Congestion mark of the cell, of the packet open in its context, and the
  // state of the packet being sent
  logic                          cell_ce_q;
  logic                          ctx_ce_q;
  logic                          new_packet_q;
  logic                          started_q;

  logic                          last_valid_q;
  logic  [   CTX_MAX_W-1:0]      last_ctx_q;
  logic                          last_inpkt_q;
  logic  [    PREFIX_W-1:0]      last_count_q;
  logic                          last_ce_q;
  logic                          last_started_q;

  // Step decision
  logic  [       LIM_W-1:0]      offset;
  logic  [       LIM_W-1:0]      bytes;
  logic  [       LIM_W-1:0]      lim_end;
  logic  [       LIM_W-1:0]      lim_full;
  logic  [       LIM_W-1:0]      lim_next;
  logic                          end_beat;
  logic                          full_beat;
  logic                          data_beat;
  logic                          fin_after;
  logic                          open_after_end;
  // Byte counts below are at most 32, so their high bits are never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [       LIM_W-1:0]      end_count_bytes;
  logic  [       LIM_W-1:0]      fin_only_count;
  logic  [       LIM_W-1:0]      fin_tail_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // An error end cell carries no bytes, and its single end at offset 0 closes
  // the packet after the residue alone, so its end lies one byte lower.
  assign offset = LIM_W'(end_offset_q[0]);
  assign bytes = LIM_W'(count_q);
  assign lim_end = offset + (empty_q ? LIM_W'(32) : LIM_W'(33));
  assign lim_full = lim_q + LIM_W'(32);
  assign end_beat = (ends_left_q != '0) && (offset < lim_q);
  assign full_beat = !end_beat && (bytes >= lim_q);
  assign data_beat = end_beat || full_beat;
  assign lim_next = end_beat ? lim_end : lim_full;
  assign fin_after       = end_beat ? ((ends_left_q == END_COUNT_W'(1)) && (bytes < lim_end))
                                    : ((ends_left_q == '0) && (bytes < lim_full));
  assign open_after_end = (offset + LIM_W'(1)) < bytes;
  assign end_count_bytes = lim_end - lim_q;
  assign fin_only_count = bytes + LIM_W'(32) - lim_q;
  assign fin_tail_count = bytes + LIM_W'(32) - lim_next;

  // Operation of this cycle
  egr_op_t                op_next;
  logic                   op_fire;
  logic                   cell_done;
  logic                   fin_inpkt;
  logic    [PREFIX_W-1:0] fin_count;
  logic                   packet_ce;
  logic                   fin_ce;
  logic                   fin_started;

  assign op_fire = active_q && issue_ok;

  // A packet that begins in this cell takes the cell's ce bit, and one that
  // continues keeps the mark of its first cell. The context keeps the mark
  // and the sent-a-beat flag of an open packet only, so both read 0 in an
  // idle context.
  assign packet_ce = (new_packet_q && !term_q) ? cell_ce_q : ctx_ce_q;
  assign fin_ce = op_next.fin_ce;
  assign fin_started = op_next.fin_started;

  always_comb begin
    op_next            = '0;
    op_next.buffer     = buffer_q;
    op_next.window     = lim_q + LIM_W'(16);
    op_next.prefix     = prefix_q;
    op_next.res_bypass = bypass_q;
    op_next.tid        = tid_q;
    op_next.ce         = packet_ce;
    op_next.first      = !started_q;
    op_next.ctx        = ctx_q;
    cell_done          = 1'b0;
    fin_inpkt          = 1'b0;
    fin_count          = '0;

    unique case (mode_q)
      MODE_NULL: begin
        op_next.release_cell = 1'b1;
        cell_done            = 1'b1;
      end

      MODE_DISCARD: begin
        op_next.release_cell = 1'b1;
        op_next.fin          = 1'b1;
        cell_done            = 1'b1;
      end

      default: begin
        if (term_q) begin
          op_next.beat  = 1'b1;
          op_next.count = COUNT_W'(prefix_q);
          op_next.last  = 1'b1;
          op_next.error = 1'b1;
        end else if (data_beat) begin
          op_next.beat  = 1'b1;
          op_next.count = end_beat ? COUNT_W'(end_count_bytes) : COUNT_W'(BEAT_BYTES);
          op_next.last  = end_beat;
          op_next.error = end_beat && end_error_q[0];
          if (fin_after) begin
            op_next.release_cell = 1'b1;
            op_next.fin          = 1'b1;
            op_next.fin_tail     = 1'b1;
            op_next.tail_window  = lim_next + LIM_W'(16);
            fin_count            = PREFIX_W'(fin_tail_count);
            fin_inpkt            = end_beat ? open_after_end : open_q;
            cell_done            = 1'b1;
          end
        end else begin
          op_next.release_cell = 1'b1;
          op_next.fin          = 1'b1;
          fin_count            = PREFIX_W'(fin_only_count);
          fin_inpkt            = open_q;
          cell_done            = 1'b1;
        end
      end
    endcase

    op_next.fin_count   = fin_count;
    op_next.fin_ce      = fin_inpkt && (end_beat ? cell_ce_q : packet_ce);
    op_next.fin_started = fin_inpkt && !end_beat && (full_beat || started_q);
  end

  // --------------------------------------------------------------------------
  // Start of the next cell
  // --------------------------------------------------------------------------
  logic                done_now;
  logic                writes_now;
  logic                next_ready;
  logic                start;
  logic                bypass;
  logic                eff_inpkt;
  logic [PREFIX_W-1:0] eff_count;
  logic                eff_ce;
  logic                eff_started;

  assign done_now = op_fire && cell_done;
  assign writes_now = done_now && (mode_q != MODE_NULL);
  assign next_ready = next_loaded && (!out_active || (pref_state_q == PREF_DONE));
  assign start = next_ready && (!active_q || done_now) && !hold_start;
  assign next_take = start;
  assign start_count = start;
  assign start_source = next_hdr.source[PORT_W-1:0];

  // Back-to-back cells of one context take the state of the cell before, which
  // has not reached the RAM yet. Any older writer has, by the prefetch rule.
  assign bypass = writes_now ? (next_ctx == ctx_q) : (last_valid_q && (next_ctx == last_ctx_q));
  assign eff_inpkt = bypass ? (writes_now ? fin_inpkt : last_inpkt_q) : pref_inpkt_q;
  assign eff_count = bypass ? (writes_now ? fin_count : last_count_q) : pref_count_q;
  assign eff_ce = bypass ? (writes_now ? fin_ce : last_ce_q) : pref_ce_q;
  assign eff_started = bypass ? (writes_now ? fin_started : last_started_q) : pref_started_q;

  // --------------------------------------------------------------------------
  // Sequencer registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      first_q        <= 1'b0;
      mode_q         <= MODE_NULL;
      term_q         <= 1'b0;
      empty_q        <= 1'b0;
      next_buffer    <= 1'b0;
      buffer_q       <= 1'b0;
      bypass_q       <= 1'b0;
      open_q         <= 1'b0;
      count_q        <= '0;
      lim_q          <= '0;
      prefix_q       <= '0;
      ends_left_q    <= '0;
      end_offset_q   <= '0;
      end_error_q    <= '0;
      tid_q          <= '0;
      ctx_q          <= '0;
      cell_ce_q      <= 1'b0;
      ctx_ce_q       <= 1'b0;
      new_packet_q   <= 1'b0;
      started_q      <= 1'b0;
      last_valid_q   <= 1'b0;
      last_ctx_q     <= '0;
      last_inpkt_q   <= 1'b0;
      last_count_q   <= '0;
      last_ce_q      <= 1'b0;
      last_started_q <= 1'b0;
      op_valid       <= 1'b0;
    end else begin
      op_valid <= op_fire || scan_fire;

      if (op_fire) begin
        first_q <= 1'b0;
        if (term_q) begin
          term_q    <= 1'b0;
          prefix_q  <= '0;
          started_q <= 1'b0;
        end else if ((mode_q == MODE_DATA) && data_beat && !fin_after) begin
          lim_q     <= lim_next;
          prefix_q  <= '0;
          started_q <= !end_beat;
          if (end_beat) begin
            ends_left_q  <= ends_left_q - END_COUNT_W'(1);
            end_offset_q <= {8'd0, end_offset_q[MAX_ENDS-1:1]};
            end_error_q  <= {1'b0, end_error_q[MAX_ENDS-1:1]};
            open_q       <= open_after_end;
            new_packet_q <= 1'b1;
          end
        end
      end

      if (writes_now) begin
        last_valid_q   <= 1'b1;
        last_ctx_q     <= ctx_q;
        last_inpkt_q   <= fin_inpkt;
        last_count_q   <= fin_count;
        last_ce_q      <= fin_ce;
        last_started_q <= fin_started;
      end
      if (scan_fire) begin
        last_valid_q <= 1'b0;
      end

      if (done_now && !start) begin
        active_q <= 1'b0;
      end

      if (start) begin
        active_q     <= 1'b1;
        first_q      <= 1'b1;
        next_buffer  <= !next_buffer;
        buffer_q     <= next_buffer;
        bypass_q     <= bypass;
        count_q      <= next_hdr.byte_count;
        tid_q        <= {next_hdr.cell_type[1], next_hdr.cls, next_hdr.source[5:0]};
        ctx_q        <= next_ctx;
        cell_ce_q    <= next_hdr.ce;
        ctx_ce_q     <= eff_ce;
        new_packet_q <= !(next_hdr.cont && eff_inpkt);
        started_q    <= eff_started;
        term_q       <= 1'b0;
        empty_q      <= (next_hdr.byte_count == '0);
        open_q       <= 1'b1;
        lim_q        <= LIM_W'(BEAT_BYTES);
        prefix_q     <= '0;
        ends_left_q  <= next_hdr.end_count;
        end_offset_q <= next_hdr.end_offset;
        end_error_q  <= next_hdr.end_error;

        // Cells that start while the output is inactive are removed unread
        if (!out_active) begin
          mode_q <= MODE_NULL;
        end else if (next_hdr.cont && !eff_inpkt) begin
          // Orphan: skip through the first packet end, or the whole cell
          if (next_hdr.end_count == '0) begin
            mode_q <= MODE_DISCARD;
          end else begin
            mode_q <= MODE_DATA;
            lim_q <= LIM_W'(next_hdr.end_offset[0])
                     + ((next_hdr.byte_count == '0) ? LIM_W'(32) : LIM_W'(33));
            open_q <= (LIM_W'(next_hdr.end_offset[0]) + LIM_W'(1)) < LIM_W'(next_hdr.byte_count);
            ends_left_q <= next_hdr.end_count - END_COUNT_W'(1);
            end_offset_q <= {8'd0, next_hdr.end_offset[MAX_ENDS-1:1]};
            end_error_q <= {1'b0, next_hdr.end_error[MAX_ENDS-1:1]};
          end
        end else if (next_hdr.cont) begin
          mode_q   <= MODE_DATA;
          lim_q    <= LIM_W'(BEAT_BYTES) - LIM_W'(eff_count);
          prefix_q <= eff_count;
        end else begin
          mode_q   <= MODE_DATA;
          term_q   <= eff_inpkt;
          prefix_q <= eff_inpkt ? eff_count : '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scan_fire) begin
      op <= scan_op;
    end else if (op_fire) begin
      op <= op_next;
    end
  end

  assign beat_issue     = (op_fire && op_next.beat) || scan_fire;
  assign release_now    = op_fire && op_next.release_cell;
  assign release_buffer = buffer_q;

  // --------------------------------------------------------------------------
  // Context prefetch and in-packet flags
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inpkt_q        <= '0;
      pref_state_q   <= PREF_IDLE;
      pref_inpkt_q   <= 1'b0;
      pref_count_q   <= '0;
      pref_ce_q      <= 1'b0;
      pref_started_q <= 1'b0;
    end else begin
      if (writes_now) begin
        inpkt_q[ctx_q[CTX_W-1:0]] <= fin_inpkt;
      end
      if (scan_fire) begin
        inpkt_q[scan_ctx] <= 1'b0;
      end

      unique case (pref_state_q)
        PREF_IDLE: begin
          if (pref_read) begin
            pref_state_q <= PREF_WAIT;
            pref_inpkt_q <= inpkt_q[next_ctx[CTX_W-1:0]];
          end
        end
        PREF_WAIT: begin
          pref_state_q   <= PREF_DONE;
          pref_count_q   <= ram_rdata[CTX_CE_BIT-1:RESIDUE_W];
          pref_ce_q      <= pref_inpkt_q && ram_rdata[CTX_CE_BIT];
          pref_started_q <= pref_inpkt_q && ram_rdata[CTX_STARTED_BIT];
        end
        default: begin
        end
      endcase

      // A termination can change the context that was prefetched
      if (start || scan_fire) begin
        pref_state_q <= PREF_IDLE;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Termination scan
  // --------------------------------------------------------------------------
  // The scan runs between cells, with the sequencer idle. It visits every
  // context after an output disable, and the eight contexts of one source
  // once no cell of that source is left to start. A context in a packet is read
  // from the RAM once no context write is in flight, and its termination
  // beat is issued as an operation that carries the residue and writes the
  // context idle. The operation names the next buffer, so the prefetch of the
  // next cell waits for that write.
  assign need_all = !out_active && !ended_q;

  always_comb begin
    due_source = '0;
    for (int source = NUM_PORTS - 1; source >= 0; source--) begin
      due[source] = pending_q[source] && !scanned_q[source] && source_clear[source];
      if (due[source]) begin
        due_source = PORT_W'(source);
      end
    end
  end

  assign term_due = |due;
  assign hold_start = scan_busy_q || need_all || term_due;
  assign scan_begin = !scan_busy_q && !active_q && (need_all || term_due);

  assign scan_ctx = scan_all_q ? scan_index_q : CTX_W'({scan_index_q[2:0], scan_source_q});
  assign scan_last  = scan_all_q ? (scan_index_q == CTX_W'(NUM_CTX - 1)) : (scan_index_q[2:0] == 3'd7);
  assign scan_read  = scan_busy_q && !scan_wait_q && inpkt_q[scan_ctx] && (fin_pending == '0) && !ctx_wen;
  assign scan_fire = scan_busy_q && scan_wait_q && issue_ok;
  assign scan_step = scan_busy_q && ((!scan_wait_q && !inpkt_q[scan_ctx]) || scan_fire);
  assign scan_done = scan_step && scan_last;
  assign scan_count = ram_rdata[CTX_CE_BIT-1:RESIDUE_W];

  always_comb begin
    scan_op        = '0;
    scan_op.buffer = next_buffer;
    scan_op.beat   = 1'b1;
    scan_op.prefix = scan_count;
    scan_op.count  = COUNT_W'(scan_count);
    scan_op.last   = 1'b1;
    scan_op.error  = 1'b1;
    scan_op.ce     = ram_rdata[CTX_CE_BIT];
    scan_op.first  = !ram_rdata[CTX_STARTED_BIT];
    scan_op.tid    = {scan_ctx[CTX_W-1], scan_ctx[CTX_W-2-:CLASS_W], 6'(scan_ctx[PORT_W-1:0])};
    scan_op.fin    = 1'b1;
    scan_op.ctx    = CTX_MAX_W'(scan_ctx);
  end

  // Beats still to leave the output once the scan ends, this cycle included
  assign held_after = out_held + HELD_W'(beat_issue) - HELD_W'(out_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_busy_q   <= 1'b0;
      scan_all_q    <= 1'b0;
      scan_wait_q   <= 1'b0;
      scan_source_q <= '0;
      scan_index_q  <= '0;
      ended_q       <= 1'b0;
      pending_q     <= '0;
      scanned_q     <= '0;
      for (int source = 0; source < NUM_PORTS; source++) begin
        drain_q[source] <= '0;
      end
    end else begin
      if (scan_begin) begin
        scan_busy_q   <= 1'b1;
        scan_all_q    <= need_all;
        scan_source_q <= due_source;
        scan_index_q  <= '0;
      end
      if (scan_read) begin
        scan_wait_q <= 1'b1;
      end
      if (scan_fire) begin
        scan_wait_q <= 1'b0;
      end
      if (scan_step) begin
        scan_index_q <= scan_index_q + CTX_W'(1);
      end
      if (scan_done) begin
        scan_busy_q <= 1'b0;
      end

      if (out_active) begin
        ended_q <= 1'b0;
      end else if (scan_done && scan_all_q) begin
        ended_q <= 1'b1;
      end

      for (int source = 0; source < NUM_PORTS; source++) begin
        if (scanned_q[source]) begin
          if (drain_q[source] == '0) begin
            pending_q[source] <= 1'b0;
            scanned_q[source] <= 1'b0;
          end else if (out_pop) begin
            drain_q[source] <= drain_q[source] - HELD_W'(1);
          end
        end
        if (scan_done && pending_q[source] && (scan_all_q || (PORT_W'(source) == scan_source_q))) begin
          scanned_q[source] <= 1'b1;
          drain_q[source]   <= held_after;
        end

        // After the disable scan every context is idle, so a request only
        // waits for the beats already queued.
        if (term_request[source]) begin
          if (ended_q && !out_active) begin
            pending_q[source] <= held_after != '0;
            scanned_q[source] <= 1'b1;
            drain_q[source]   <= held_after;
          end else begin
            pending_q[source] <= 1'b1;
            scanned_q[source] <= 1'b0;
          end
        end
      end
    end
  end

  assign term_pending = pending_q;
  assign term_open    = pending_q & ~scanned_q;
  assign ends_done    = ended_q && !out_active;

endmodule
