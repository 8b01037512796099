// ============================================================================
// mps_ing.sv : ingress segmenter and cell FIFO
// ============================================================================

module mps_ing
  import mps_pkg::*;
#(
  parameter int NUM_PORTS = 16,
  localparam int PORT_W = $clog2(NUM_PORTS)
) (
  input  logic                             clk,
  input  logic                             rst_n,
         mps_slot_if.unit                  slot,
         mps_cfg_if.unit                   cfg,
  input  logic            [    PORT_W-1:0] port_id,
  input  logic                             s_axis_tvalid,
  output logic                             s_axis_tready,
  input  logic            [    BEAT_W-1:0] s_axis_tdata,
  input  logic            [    KEEP_W-1:0] s_axis_tkeep,
  input  logic                             s_axis_tlast,
  input  logic            [TUSER_IN_W-1:0] s_axis_tuser,
         mps_cell_if.ing                   cell_out,
         mps_stat_if.ing                   stat,
         mps_port_if.ing                   port
);

  // --------------------------------------------------------------------------
  // Local sizes
  // --------------------------------------------------------------------------
  localparam int FILL_W = BYTE_COUNT_W;
  localparam int NBYTES_W = $clog2(BEAT_BYTES) + 1;
  localparam int LANE_W = $clog2(BEAT_BYTES);
  localparam int DEST_W = GROUP_W;
  localparam int FIFO_CELLS = 4;
  localparam int FIFO_PTR_W = $clog2(FIFO_CELLS);
  localparam int ENTRY_COUNT_W = FIFO_PTR_W + 1;
  localparam int SLOT_W = FIFO_PTR_W + 1;
  localparam int ROW_SLOTS = 2 * FIFO_CELLS;
  localparam int ROW_W = BEAT_IDX_W;
  localparam int POS_W = FILL_W + 1;
  localparam int END_IDX_W = $clog2(MAX_ENDS);
  localparam logic [FILL_W-1:0] FULL_FILL = FILL_W'(PAYLOAD_BYTES);
  localparam logic [PHASE_W-1:0] PHASE_LATCH = 3'd5;
  localparam logic [PHASE_W-1:0] PHASE_OFFER = 3'd6;
  localparam logic [PHASE_W-1:0] PHASE_VALID = 3'd7;
  localparam logic [PHASE_W-1:0] PHASE_FREE = 3'd4;
  localparam logic [TIMEOUT_W-1:0] ELAPSED_MAX = '1;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  logic                          ready_q;
  logic                          in_packet_q;
  logic                          discard_q;
  logic                          packet_mcast_q;
  logic [       DEST_W-1:0]      packet_dest_q;
  logic [      CLASS_W-1:0]      packet_cls_q;

  logic [HEADER_BYTES-1:0][7:0]  open_head_q;
  logic [  BEAT_BYTES-1:0][7:0]  open_row_q;
  logic [       FILL_W-1:0]      open_fill_q;
  logic [  END_COUNT_W-1:0]      open_ends_q;
  logic [     MAX_ENDS-1:0][7:0] open_offset_q;
  logic [     MAX_ENDS-1:0]      open_error_q;
  logic                          open_cont_q;
  logic                          open_mcast_q;
  logic                          seal_q;
  logic [       DEST_W-1:0]      open_dest_q;
  logic [      CLASS_W-1:0]      open_cls_q;
  logic [    TIMEOUT_W-1:0]      elapsed_q;
  logic                          expire_q;

  logic [       SLOT_W-1:0]      tail_q;
  logic [       SLOT_W-1:0]      head_q;
  logic [       SLOT_W-1:0]      read_entry_q;
  logic [       FILL_W-1:0]      read_count_q;
  logic [ ENTRY_COUNT_W-1:0]      closed_count_q;
  logic [ ENTRY_COUNT_W-1:0]      used_count_q;
  logic                          sent_q;
  logic                          offer_q;
  logic                          valid_q;
  logic [       BEAT_W-1:0]      data_q;

  logic                          stat_rx_packet_q;
  logic                          stat_rx_multicast_q;
  logic [ STAT_BYTES_W-1:0]      stat_rx_bytes_q;
  logic                          stat_drop_dest_q;
  logic                          stat_drop_format_q;
  logic                          stat_drop_disabled_q;
  logic                          stat_drop_group_q;

  logic                          streaming_q;
  logic                          quiet_q;

  // --------------------------------------------------------------------------
  // Input slice
  // --------------------------------------------------------------------------
  // The beat is registered before any decision on it, so no path runs from
  // the port into the close decision, and the slice's own tready register
  // keeps the reset timing of the port.
  logic                          in_valid;
  logic                          in_ready;
  logic [       BEAT_W-1:0]      in_data;
  logic [       KEEP_W-1:0]      in_keep;
  logic                          in_last;
  logic [   TUSER_IN_W-1:0]      in_user;

  mps_axis_slice #(
    .DATA_W(BEAT_W),
    .USER_W(TUSER_IN_W)
  ) u_slice (
    .clk     (clk),
    .rst_n   (rst_n),
    .s_tvalid(s_axis_tvalid),
    .s_tready(s_axis_tready),
    .s_tdata (s_axis_tdata),
    .s_tkeep (s_axis_tkeep),
    .s_tlast (s_axis_tlast),
    .s_tuser (s_axis_tuser),
    .m_tvalid(in_valid),
    .m_tready(in_ready),
    .m_tdata (in_data),
    .m_tkeep (in_keep),
    .m_tlast (in_last),
    .m_tuser (in_user)
  );

  // --------------------------------------------------------------------------
  // Beat decode
  // --------------------------------------------------------------------------
  logic                 beat;
  logic                 first;
  logic                 keep_full;
  logic                 keep_last_ok;
  logic                 format_error;
  logic [ NBYTES_W-1:0] beat_bytes;
  logic [   DEST_W-1:0] user_dest;
  logic [  CLASS_W-1:0] user_cls;
  logic                 user_mcast;
  logic                 dest_missing;
  logic                 dest_disabled;
  logic                 group_empty;
  logic [MAX_PORTS-1:0] enable_all;
  logic                 inactive;
  logic                 abort;
  logic                 drop_first;
  logic                 take;
  logic                 truncate;
  logic                 error_end;
  logic                 key_mcast;
  logic [   DEST_W-1:0] key_dest;
  logic [  CLASS_W-1:0] key_cls;

  assign beat         = in_valid && in_ready;
  assign first        = !in_packet_q;
  assign keep_full    = &in_keep;
  assign keep_last_ok = in_keep[0] && ((in_keep & (in_keep + 1'b1)) == '0);
  assign format_error = in_last ? !keep_last_ok : !keep_full;

  // A beat that is placed has tkeep of the form 2^m - 1, so its byte count is
  // decoded as a thermometer code: bit j is the parity of the lanes
  // 2^j (i + 1) - 1. The count of a beat with a format error is never used.
  always_comb begin
    beat_bytes = '0;
    for (int bit_index = 0; bit_index < NBYTES_W; bit_index++) begin
      for (int lane = (1 << bit_index) - 1; lane < KEEP_W; lane += 1 << bit_index) begin
        beat_bytes[bit_index] ^= in_keep[lane];
      end
    end
  end

  assign user_dest     = in_user[TUSER_DEST_LSB+:DEST_W];
  assign user_cls      = in_user[TUSER_CLASS_LSB+:CLASS_W];
  assign user_mcast    = in_user[TUSER_MCAST_BIT];
  assign dest_missing  = {1'b0, user_dest} >= (DEST_W + 1)'(NUM_PORTS);
  assign enable_all    = MAX_PORTS'(cfg.output_enable);
  assign dest_disabled = !enable_all[user_dest];
  assign group_empty   = cfg.group_mask[user_dest] == '0;
  assign drop_first    = inactive || format_error || (user_mcast ? group_empty : (dest_missing || dest_disabled));

  // An inactive input discards every beat, and a packet it had started is
  // dropped here once, whether or not a beat arrives in this cycle.
  assign inactive      = !cfg.input_enable[port_id];
  assign abort         = inactive && in_packet_q && !discard_q;

  assign take          = beat && !discard_q && !inactive && (first ? !drop_first : !format_error);
  assign truncate      = beat && !discard_q && !inactive && !first && format_error;
  assign key_mcast     = first ? user_mcast : packet_mcast_q;
  assign key_dest      = first ? user_dest : packet_dest_q;
  assign key_cls       = first ? user_cls : packet_cls_q;

  // --------------------------------------------------------------------------
  // Close decision
  // --------------------------------------------------------------------------
  // A fourth end placed by a beat seals the cell rather than closing it,
  // because that beat can complete one row and start the next, and the row
  // RAM takes one write per cycle.
  //
  // A full cell whose last byte is not a packet end stays open until the next
  // beat of its packet, so a format error on that beat can still mark the end.
  // That beat then overflows the cell with no byte left for it. A multicast
  // cell that continues a packet is sealed at that packet's end and closes in
  // the next cycle with a free FIFO entry, like an expired cell.
  logic                open_busy;
  logic                fifo_space;
  logic                key_differs;
  logic                key_change;
  logic                close_ahead;
  logic                close_before;
  logic [    FILL_W:0] fill_sum;
  logic                straddle;
  logic                exact_full;
  logic                append;
  logic                start_open;
  logic                new_bytes;
  logic [NBYTES_W-1:0] new_count;
  logic [  FILL_W-1:0] old_end;
  logic                mark_old;
  logic [          7:0] mark_position;
  logic [ END_IDX_W-1:0] end_slot;
  logic                cell_cont;
  logic                new_cont;
  logic                seal_end;
  logic                seal_next;
  logic                close_now;

  assign open_busy = open_fill_q != '0;
  assign fifo_space = used_count_q != ENTRY_COUNT_W'(FIFO_CELLS);
  assign key_differs  = (user_mcast != open_mcast_q) || (user_dest != open_dest_q) || (user_cls != open_cls_q);
  assign key_change   = take && first && open_busy && key_differs;
  assign close_before = !inactive && open_busy && (((expire_q || seal_q) && fifo_space) || key_change);

  // Equal to close_before whenever a beat is taken, and free of tkeep, so the
  // rotator does not wait for the format check.
  assign close_ahead  = open_busy && (((expire_q || seal_q) && fifo_space) || (first && key_differs));

  assign fill_sum = {1'b0, open_fill_q} + (FILL_W + 1)'(beat_bytes);
  assign append = take && !close_before;
  assign straddle = append && (fill_sum > (FILL_W + 1)'(PAYLOAD_BYTES));
  assign exact_full = fill_sum == (FILL_W + 1)'(PAYLOAD_BYTES);
  assign start_open = append && !open_busy;
  assign new_bytes = take && (close_before || straddle);
  assign new_count = close_before ? beat_bytes : NBYTES_W'(fill_sum - (FILL_W + 1)'(PAYLOAD_BYTES));
  assign old_end = straddle ? FULL_FILL : fill_sum[FILL_W-1:0];

  assign mark_old = (append && !straddle && in_last) || (truncate && open_busy);
  assign mark_position = truncate ? open_fill_q - 1'b1 : fill_sum[7:0] - 1'b1;
  assign end_slot = open_ends_q[END_IDX_W-1:0];

  assign error_end = truncate && !open_busy;
  assign cell_cont = start_open ? !first : open_cont_q;
  assign new_cont  = close_before ? !first : 1'b1;
  assign seal_end  = (key_mcast && ((append && in_last && cell_cont) || (truncate && open_busy && open_cont_q))) ||
                     (append && in_last && (open_ends_q == 3'd3));
  assign seal_next = new_bytes && in_last && key_mcast && new_cont;

  assign close_now = close_before ||
                     straddle ||
                     error_end ||
                     (append && in_last && exact_full) ||
                     (truncate && open_busy && ((open_ends_q == 3'd3) || (open_fill_q == FULL_FILL)));

  // --------------------------------------------------------------------------
  // Byte realignment
  // --------------------------------------------------------------------------
  // Payload byte p sits in lane (16 + p) mod 32. The beat is rotated so that
  // its byte k lands in the lane of payload byte fill + k. The remainder of a
  // straddling beat starts the next cell 240 bytes later, which is the same
  // rotation with its halves exchanged.
  logic [BEAT_BYTES-1:0][7:0] beat_in;
  logic [BEAT_BYTES-1:0][7:0] rotated;
  logic [    LANE_W-1:0]      rotate;
  logic [BEAT_BYTES-1:0][7:0] new_lanes;

  assign beat_in = in_data;
  assign rotate  = close_ahead ? LANE_W'(HEADER_BYTES) : open_fill_q[LANE_W-1:0] + LANE_W'(HEADER_BYTES);

  always_comb begin
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      rotated[lane] = beat_in[LANE_W'(lane)-rotate];
    end
  end

  // --------------------------------------------------------------------------
  // Open cell rows
  // --------------------------------------------------------------------------
  // Row r of a cell is its beat r, payload bytes 32r - 16 to 32r + 15. The
  // open cell keeps payload bytes 0 to 15 and the row being filled in flops,
  // and writes every other row to the row RAM, a completed row when it
  // completes and a partial last row when the cell closes. At most one row is
  // written per cycle. Bytes past the fill are held at zero, and the first
  // byte of a cell starts from an empty row.
  logic [     POS_W-1:0]      fill_pos;
  logic [   LANE_W:0]         lane_sum;
  logic [   ROW_W:0]          fill_row;
  logic [    LANE_W-1:0]      fill_lane;
  logic [    LANE_W-1:0]      end_lane;
  logic                       row_done;
  logic [BEAT_BYTES-1:0][7:0] row_base;
  logic [BEAT_BYTES-1:0][7:0] row_merged;
  logic [BEAT_BYTES-1:0][7:0] row_next;
  logic [    LANE_W-1:0]      new_end_lane;
  logic                       new_head_done;
  logic [BEAT_BYTES-1:0][7:0] new_row;

  assign fill_pos = POS_W'(open_fill_q) + POS_W'(HEADER_BYTES);
  assign fill_row = fill_pos[POS_W-1:LANE_W];
  assign fill_lane = fill_pos[LANE_W-1:0];
  assign lane_sum = {1'b0, fill_lane} + (LANE_W + 1)'(beat_bytes);
  assign end_lane = straddle ? '0 : lane_sum[LANE_W-1:0];
  assign row_done = append && (straddle ? (open_fill_q != FULL_FILL) : lane_sum[LANE_W]);
  assign row_base = start_open ? '0 : open_row_q;

  always_comb begin
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      if (append && (LANE_W'(lane) >= fill_lane) && (row_done || (LANE_W'(lane) < end_lane))) begin
        row_merged[lane] = rotated[lane];
      end else begin
        row_merged[lane] = row_base[lane];
      end
      row_next[lane] = (LANE_W'(lane) < end_lane) ? rotated[lane] : '0;
    end
  end

  // Bytes of a new cell, from payload byte 0 in lane 16
  assign new_end_lane = LANE_W'(new_count) + LANE_W'(HEADER_BYTES);
  assign new_head_done = new_count >= NBYTES_W'(HEADER_BYTES);

  always_comb begin
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      new_lanes[lane] = close_ahead ? rotated[lane] : rotated[(lane+HEADER_BYTES)%BEAT_BYTES];
      if ((LANE_W'(lane) < new_end_lane) && (new_head_done || (lane >= HEADER_BYTES))) begin
        new_row[lane] = new_lanes[lane];
      end else begin
        new_row[lane] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (close_now) begin
      if (new_bytes) begin
        open_row_q <= new_row;
        if (new_head_done) begin
          open_head_q <= new_lanes[BEAT_BYTES-1:HEADER_BYTES];
        end
      end
    end else if (append) begin
      if (row_done) begin
        open_row_q <= row_next;
        if (fill_row == '0) begin
          open_head_q <= row_merged[BEAT_BYTES-1:HEADER_BYTES];
        end
      end else begin
        open_row_q <= row_merged;
      end
    end
  end

  // Row writes
  logic                       complete_write;
  logic                       partial_write;
  logic [   ROW_W:0]          last_row;
  logic [BEAT_BYTES-1:0][7:0] last_row_data;
  logic                       last_row_used;
  logic                       row_wen;
  logic [ SLOT_W+ROW_W-1:0]   row_waddr;
  logic [    BEAT_W-1:0]      row_wdata;

  assign last_row      = fill_row + (ROW_W + 1)'(row_done);
  assign last_row_data = append ? (row_done ? row_next : row_merged) : open_row_q;
  assign last_row_used = row_done ? (end_lane != '0) : (append || (open_busy && (fill_lane != '0)));

  assign complete_write = row_done && (fill_row != '0);
  assign partial_write  = close_now && last_row_used && (last_row != '0) && !last_row[ROW_W];
  assign row_wen        = complete_write || partial_write;
  assign row_waddr      = {tail_q, complete_write ? fill_row[ROW_W-1:0] : last_row[ROW_W-1:0]};
  assign row_wdata      = complete_write ? row_merged : last_row_data;

  // --------------------------------------------------------------------------
  // Closed cell header
  // --------------------------------------------------------------------------
  cell_header_t                     header;
  logic         [MAX_ENDS-1:0][7:0] close_offset;
  logic         [MAX_ENDS-1:0]      close_error;

  always_comb begin
    close_offset = open_offset_q;
    close_error  = open_error_q;
    if (mark_old) begin
      close_offset[end_slot] = mark_position;
      close_error[end_slot]  = truncate;
    end
  end

  // The error end cell takes its key from the packet, because the open cell
  // is empty when it closes.
  always_comb begin
    header        = '0;
    header.source = PORT_FIELD_W'(port_id);
    if (error_end) begin
      header.cell_type  = packet_mcast_q ? CELL_MULTICAST : CELL_UNICAST;
      header.cls        = packet_cls_q;
      header.cont       = 1'b1;
      header.dest       = PORT_FIELD_W'(packet_dest_q);
      header.end_count  = END_COUNT_W'(1);
      header.end_error  = MAX_ENDS'(1);
    end else begin
      header.cell_type  = open_mcast_q ? CELL_MULTICAST : CELL_UNICAST;
      header.cls        = open_cls_q;
      header.cont       = open_cont_q;
      header.dest       = PORT_FIELD_W'(open_dest_q);
      header.byte_count = append ? old_end : open_fill_q;
      header.end_count  = END_COUNT_W'(open_ends_q) + END_COUNT_W'(mark_old);
      header.end_error  = close_error;
      header.end_offset = close_offset;
    end
  end

  // --------------------------------------------------------------------------
  // Open cell control
  // --------------------------------------------------------------------------
  logic [TIMEOUT_W-1:0] timeout;
  logic                 cell_start;
  logic                 busy_next;

  assign timeout    = (cfg.pack_timeout == '0) ? TIMEOUT_W'(1) : cfg.pack_timeout;
  assign cell_start = start_open || new_bytes;
  assign busy_next  = close_now ? new_bytes : (open_busy || append);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_fill_q   <= '0;
      open_ends_q   <= '0;
      open_offset_q <= '0;
      open_error_q  <= '0;
      open_cont_q   <= 1'b0;
      open_mcast_q  <= 1'b0;
      seal_q        <= 1'b0;
      open_dest_q   <= '0;
      open_cls_q    <= '0;
      elapsed_q     <= '0;
      expire_q      <= 1'b0;
    end else if (inactive) begin
      open_fill_q   <= '0;
      open_ends_q   <= '0;
      open_offset_q <= '0;
      open_error_q  <= '0;
      seal_q        <= 1'b0;
      elapsed_q     <= '0;
      expire_q      <= 1'b0;
    end else begin
      if (close_now) begin
        open_fill_q   <= new_bytes ? FILL_W'(new_count) : '0;
        open_ends_q   <= '0;
        open_offset_q <= '0;
        open_error_q  <= '0;
        seal_q        <= seal_next;
        if (new_bytes) begin
          open_cont_q  <= new_cont;
          open_mcast_q <= key_mcast;
          open_dest_q  <= key_dest;
          open_cls_q   <= key_cls;
          if (in_last) begin
            open_ends_q      <= 3'd1;
            open_offset_q[0] <= 8'(new_count) - 1'b1;
          end
        end
      end else if (append) begin
        seal_q      <= seal_end;
        open_fill_q <= fill_sum[FILL_W-1:0];
        if (start_open) begin
          open_cont_q  <= !first;
          open_mcast_q <= key_mcast;
          open_dest_q  <= key_dest;
          open_cls_q   <= key_cls;
        end
        if (in_last) begin
          open_ends_q             <= open_ends_q + 1'b1;
          open_offset_q[end_slot] <= mark_position;
        end
      end else if (truncate && open_busy) begin
        seal_q                     <= seal_end;
        open_ends_q             <= open_ends_q + 1'b1;
        open_offset_q[end_slot] <= mark_position;
        open_error_q[end_slot]  <= 1'b1;
      end

      // Timeout count, in cycles since the first byte
      if (cell_start) begin
        elapsed_q <= TIMEOUT_W'(1);
        expire_q  <= timeout == TIMEOUT_W'(1);
      end else if (busy_next) begin
        if (elapsed_q != ELAPSED_MAX) begin
          elapsed_q <= elapsed_q + 1'b1;
        end
        expire_q <= (elapsed_q >= timeout - 1'b1);
      end else begin
        elapsed_q <= '0;
        expire_q  <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Packet state
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet_q    <= 1'b0;
      discard_q      <= 1'b0;
      packet_mcast_q <= 1'b0;
      packet_dest_q  <= '0;
      packet_cls_q  <= '0;
    end else if (beat) begin
      in_packet_q <= !in_last;
      if (in_last) begin
        discard_q <= 1'b0;
      end else if ((first && drop_first) || truncate || abort) begin
        discard_q <= 1'b1;
      end
      if (first) begin
        packet_mcast_q <= user_mcast;
        packet_dest_q  <= user_dest;
        packet_cls_q   <= user_cls;
      end
    end else if (abort) begin
      discard_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Statistics
  // --------------------------------------------------------------------------
  // One packet is counted once, with a format error ahead of the other kinds
  // and an inactive input last.
  logic drop_now;
  logic drop_group;
  logic drop_dest;

  assign drop_now   = beat && first && drop_first;
  assign drop_group = user_mcast && group_empty;
  assign drop_dest  = !user_mcast && dest_missing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_rx_packet_q     <= 1'b0;
      stat_rx_multicast_q  <= 1'b0;
      stat_rx_bytes_q      <= '0;
      stat_drop_dest_q     <= 1'b0;
      stat_drop_format_q   <= 1'b0;
      stat_drop_disabled_q <= 1'b0;
      stat_drop_group_q    <= 1'b0;
    end else begin
      stat_rx_packet_q     <= take && in_last;
      stat_rx_multicast_q  <= take && in_last && key_mcast;
      stat_rx_bytes_q      <= take ? STAT_BYTES_W'(beat_bytes) : '0;
      stat_drop_format_q   <= (drop_now && format_error) || truncate;
      stat_drop_group_q    <= drop_now && !format_error && drop_group;
      stat_drop_dest_q     <= drop_now && !format_error && drop_dest;
      stat_drop_disabled_q <= (drop_now && !format_error && !drop_group && !drop_dest) || abort;
    end
  end

  assign stat.rx_packet     = stat_rx_packet_q;
  assign stat.rx_multicast  = stat_rx_multicast_q;
  assign stat.rx_bytes      = stat_rx_bytes_q;
  assign stat.drop_dest     = stat_drop_dest_q;
  assign stat.drop_format   = stat_drop_format_q;
  assign stat.drop_disabled = stat_drop_disabled_q;
  assign stat.drop_group    = stat_drop_group_q;

  // --------------------------------------------------------------------------
  // Slot phase
  // --------------------------------------------------------------------------
  // The broadcast phase is registered here and advanced by one cycle, so
  // phase_q equals slot.phase in every cycle once both have restarted with the
  // shared reset. The RAM read controls are decoded from the next phase into
  // flops of their own, so no path from the slot timer reaches a RAM pin.
  // The flops are kept, or synthesis would join them with the timer's.
  localparam logic [PHASE_W-1:0] PHASE_RESET = '0;

  logic [PHASE_W-1:0] phase_next;
  (* keep *)
  logic [PHASE_W-1:0] phase_q;
  (* keep *)
  logic               head_read_q;
  (* keep *)
  logic               row_read_q;
  (* keep *)
  logic [  ROW_W-1:0] read_row_q;

  assign phase_next = slot.phase + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q     <= PHASE_RESET;
      head_read_q <= (PHASE_RESET == PHASE_OFFER);
      row_read_q  <= (PHASE_RESET != PHASE_OFFER);
      read_row_q  <= ROW_W'(PHASE_RESET + 3'd2);
    end else begin
      phase_q     <= phase_next;
      head_read_q <= (phase_next == PHASE_OFFER);
      row_read_q  <= (phase_next != PHASE_OFFER);
      read_row_q  <= ROW_W'(phase_next + 3'd2);
    end
  end

  // --------------------------------------------------------------------------
  // Cell FIFO
  // --------------------------------------------------------------------------
  // An entry stays in use after its handshake until beat 7 has been read in
  // phase 5. It is released at the end of phase 4, because a cell closed in
  // phase 5 writes only its beat 0 and the rows of its own slot, and the
  // next cell writes no row of the released slot before phase 6.
  //
  // Beat 0 of the closed cells is held in four entries indexed by the low
  // bits of the slot. The rows of the open cell and of the closed cells are
  // held in eight slots of the row RAM, so the open cell always has a slot
  // apart from the four closed cells.
  logic                            transfer;
  logic                            release_entry;
  logic [ENTRY_COUNT_W-1:0]        used_next;
  logic [ HEADER_BYTES-1:0][7:0]   close_head;
  logic [       BEAT_W-1:0]        close_word;
  logic [       BEAT_W-1:0]        head_word;
  logic [       BEAT_W-1:0]        row_word;
  logic [        ROW_W-1:0]        read_row;
  logic [        POS_W-1:0]        read_row_start;
  // Only the byte count is read back from the header.
  /* verilator lint_off UNUSEDSIGNAL */
  cell_header_t                    read_header;
  /* verilator lint_on UNUSEDSIGNAL */

  assign transfer      = cell_out.valid && cell_out.ready && (phase_q == PHASE_CELL_START);
  assign release_entry = sent_q && (phase_q == PHASE_FREE);
  assign used_next     = used_count_q + ENTRY_COUNT_W'(close_now) - ENTRY_COUNT_W'(release_entry);

  // Beat 0 of the closing cell, from the flops of the open cell
  always_comb begin
    if (error_end) begin
      close_head = '0;
    end else if (last_row == '0) begin
      close_head = last_row_data[BEAT_BYTES-1:HEADER_BYTES];
    end else if (row_done && (fill_row == '0)) begin
      close_head = row_merged[BEAT_BYTES-1:HEADER_BYTES];
    end else begin
      close_head = open_head_q;
    end
  end

  assign close_word = {close_head, HEADER_W'(header)};

  mps_ram_1r1w #(
    .WIDTH(BEAT_W),
    .DEPTH(FIFO_CELLS)
  ) u_head_ram (
    .clk  (clk),
    .wen  (close_now),
    .waddr(tail_q[FIFO_PTR_W-1:0]),
    .wdata(close_word),
    .ren  (head_read_q),
    .raddr(read_entry_q[FIFO_PTR_W-1:0]),
    .rdata(head_word)
  );

  // Row r is read in phase r + 6
  assign read_row = read_row_q;

  mps_ram_1r1w #(
    .WIDTH(BEAT_W),
    .DEPTH(ROW_SLOTS * BEATS_PER_CELL)
  ) u_row_ram (
    .clk  (clk),
    .wen  (row_wen),
    .waddr(row_waddr),
    .wdata(row_wdata),
    .ren  (row_read_q),
    .raddr({read_entry_q, read_row}),
    .rdata(row_word)
  );

  // An inactive input drops its closed cells by moving the head to the tail.
  // Nothing closes while it is inactive, and the entry of a cell already
  // handed over stays in use until its release, so its rows are still read.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q        <= 1'b0;
      tail_q         <= '0;
      head_q         <= '0;
      read_entry_q   <= '0;
      closed_count_q <= '0;
      used_count_q   <= '0;
      sent_q         <= 1'b0;
      offer_q        <= 1'b0;
      valid_q        <= 1'b0;
      streaming_q    <= 1'b0;
      quiet_q        <= 1'b0;
    end else begin
      ready_q        <= used_next != ENTRY_COUNT_W'(FIFO_CELLS);
      used_count_q   <= used_next;
      closed_count_q <= closed_count_q + ENTRY_COUNT_W'(close_now) - ENTRY_COUNT_W'(transfer);
      if (close_now) begin
        tail_q <= tail_q + 1'b1;
      end
      if (transfer) begin
        head_q <= head_q + 1'b1;
        sent_q <= 1'b1;
      end else if (release_entry) begin
        sent_q <= 1'b0;
      end
      if (phase_q == PHASE_LATCH) begin
        read_entry_q <= head_q;
      end
      if (phase_q == PHASE_OFFER) begin
        offer_q <= closed_count_q != '0;
      end
      valid_q <= (phase_q == PHASE_VALID) && offer_q;

      if (inactive) begin
        head_q         <= tail_q;
        closed_count_q <= '0;
        used_count_q   <= ENTRY_COUNT_W'(sent_q && !release_entry);
        offer_q        <= 1'b0;
        valid_q        <= 1'b0;
      end

      // Quiet once the open cell, the closed cells and the beats of a cell
      // handed over before the disable are all gone
      if (transfer) begin
        streaming_q <= 1'b1;
      end else if (phase_q == PHASE_VALID) begin
        streaming_q <= 1'b0;
      end
      quiet_q <= inactive && !open_busy && (closed_count_q == '0) && !streaming_q;
    end
  end

  // Beat b is read in phase b + 6 and registered for phase b. Rows past the
  // byte count of the cell were not written for it and are sent as zeros.
  assign read_header    = cell_header_t'(head_word[HEADER_W-1:0]);
  assign read_row_start = {ROW_W'(phase_q + 3'd1), LANE_W'(0)} - POS_W'(HEADER_BYTES);

  always_ff @(posedge clk) begin
    if (phase_q == PHASE_VALID) begin
      data_q       <= head_word;
      read_count_q <= read_header.byte_count;
    end else if (read_row_start < POS_W'(read_count_q)) begin
      data_q <= row_word;
    end else begin
      data_q <= '0;
    end
  end

  // The ACTIVE bit gates valid directly, so no cell is handed over in the
  // cycle in which the input becomes inactive.
  assign in_ready       = (ready_q || inactive) && rst_n;
  assign cell_out.valid = valid_q && !inactive;
  assign cell_out.data  = data_q;

  assign port.ing_quiet = quiet_q && inactive;

endmodule
