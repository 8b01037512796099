// ============================================================================
// fv_link_flow.sv : cell source, lossy channel and checks of one direction
// ============================================================================

module fv_link_flow
  import fv_link_pkg::*;
#(
  parameter int REPLAY_CELLS = 4,
  parameter int RX_CREDITS   = 4,
  parameter int SEQ_BITS     = 3,
  parameter bit DATA_ERRORS  = 1'b1,
  parameter bit CRC_CHECK    = 1'b1
) (
  input logic clk,
  input logic rst_n,

  // --------------------------------------------------------------------------
  // Free choices
  // --------------------------------------------------------------------------
  input logic             offer,
  input logic [TAG_W-1:0] offer_tag,
  input logic             watch,
  input logic             drop,
  input logic             flip,
  input logic             flip_start,
  input logic [      5:0] flip_select,

  // --------------------------------------------------------------------------
  // Sending end
  // --------------------------------------------------------------------------
  output logic              cell_in_valid,
  input  logic              cell_in_ready,
  output logic              cell_in_sop,
  output logic [DATA_W-1:0] cell_in_data,
  input  logic              phy_tx_valid,
  input  logic              phy_tx_ready,
  input  logic              phy_tx_start,
  input  logic [DATA_W-1:0] phy_tx_data,
  input  logic [SIDE_W-1:0] phy_tx_side,

  // --------------------------------------------------------------------------
  // Receiving end
  // --------------------------------------------------------------------------
  output logic              phy_rx_valid,
  output logic              phy_rx_start,
  output logic [DATA_W-1:0] phy_rx_data,
  output logic [SIDE_W-1:0] phy_rx_side,
  input  logic              cell_out_valid,
  input  logic              cell_out_ready,
  input  logic              cell_out_sop,
  input  logic [DATA_W-1:0] cell_out_data,

  // --------------------------------------------------------------------------
  // Events for the covers
  // --------------------------------------------------------------------------
  output logic              active_seen,
  output logic              nak_seen,
  output logic              replay_after_error,
  output logic [       7:0] cells_delivered,
  output logic              stray_seen,
  output logic              truncate_seen,
  output logic [BEAT_W-1:0] tx_beat
);

  localparam int COUNT_W   = 8;
  localparam int FLIGHT_W  = 5;
  localparam int SEQ_SPACE = 1 << SEQ_BITS;
  localparam int HELD_MAX  = REPLAY_CELLS + RX_CREDITS;

  localparam logic [9:0] SEQ_MASK = 10'(SEQ_SPACE - 1);

  // ==========================================================================
  // Cell source
  // ==========================================================================
  // A beat offered and not taken stays offered unchanged, and the tag of a
  // cell is free at its beat 0
  logic [BEAT_W-1:0] in_beat_q;
  logic [ TAG_W-1:0] in_tag_q;
  logic [ TAG_W-1:0] offered_tag_q;
  logic              in_hold_q;
  logic [ TAG_W-1:0] in_tag;
  logic              in_fire;

  assign in_tag        = (in_beat_q != '0) ? in_tag_q : (in_hold_q ? offered_tag_q : offer_tag);
  assign cell_in_valid = offer || in_hold_q;
  assign cell_in_sop   = in_beat_q == '0;
  assign cell_in_data  = cell_beat(in_beat_q, in_tag);
  assign in_fire       = cell_in_valid && cell_in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_beat_q     <= '0;
      in_tag_q      <= '0;
      offered_tag_q <= '0;
      in_hold_q     <= 1'b0;
    end else begin
      in_hold_q     <= cell_in_valid && !cell_in_ready;
      offered_tag_q <= in_tag;
      if (in_fire) begin
        in_beat_q <= in_beat_q + 1'b1;
        if (in_beat_q == '0) begin
          in_tag_q <= in_tag;
        end
      end
    end
  end

  // ==========================================================================
  // Frames on the sending PHY
  // ==========================================================================
  logic              tx_fire;
  logic [BEAT_W-1:0] tx_beat_q;
  logic [       1:0] tx_kind_q;
  logic [ TAG_W-1:0] tx_tag_q;
  logic [       1:0] tx_kind;
  logic [ TAG_W-1:0] tx_tag;

  assign tx_fire = phy_tx_valid && phy_tx_ready;
  assign tx_kind = (tx_beat_q == '0) ? side_kind(phy_tx_side) : tx_kind_q;
  assign tx_tag  = (tx_beat_q == '0) ? beat_tag(phy_tx_data) : tx_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_beat_q <= '0;
      tx_kind_q <= KIND_IDLE;
      tx_tag_q  <= '0;
    end else if (tx_fire) begin
      tx_beat_q <= tx_beat_q + 1'b1;
      tx_kind_q <= tx_kind;
      tx_tag_q  <= tx_tag;
    end
  end

  // --------------------------------------------------------------------------
  // Frame format
  // --------------------------------------------------------------------------
  logic [9:0] tx_seq;
  logic [9:0] tx_ack;
  logic       tx_header;
  logic       format_ok;

  assign tx_seq    = side_seq(phy_tx_side);
  assign tx_ack    = side_ack(phy_tx_side);
  assign tx_header = tx_fire && tx_beat_q == '0;

  always_comb begin
    format_ok = 1'b1;
    unique case (tx_beat_q)
      3'd0: begin
        if (phy_tx_side[5:0] != '0 || tx_kind == KIND_RSVD) begin
          format_ok = 1'b0;
        end
        if (tx_kind != KIND_DATA && tx_seq != '0) begin
          format_ok = 1'b0;
        end
        if ((tx_seq & ~SEQ_MASK) != '0 || (tx_ack & ~SEQ_MASK) != '0) begin
          format_ok = 1'b0;
        end
        if (tx_kind == KIND_INIT && (tx_ack != '0 || side_nak(phy_tx_side))) begin
          format_ok = 1'b0;
        end
        if (tx_kind == KIND_INIT && !side_seen(phy_tx_side) && side_echo(phy_tx_side)) begin
          format_ok = 1'b0;
        end
        if (tx_kind != KIND_INIT && side_seen(phy_tx_side)) begin
          format_ok = 1'b0;
        end
      end
      3'd1: begin
        if (phy_tx_side[21:0] != '0) begin
          format_ok = 1'b0;
        end
      end
      3'd7: ;
      default: begin
        if (phy_tx_side != '0) begin
          format_ok = 1'b0;
        end
      end
    endcase
    if (tx_kind == KIND_DATA) begin
      if (phy_tx_data != cell_beat(tx_beat_q, tx_tag)) begin
        format_ok = 1'b0;
      end
    end else if (phy_tx_data != '0) begin
      format_ok = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && tx_fire) begin
      tx_framing : assert (phy_tx_start == (tx_beat_q == '0));
      tx_format : assert (format_ok);
    end
  end

  // --------------------------------------------------------------------------
  // Frame CRC
  // --------------------------------------------------------------------------
  logic [             31:0] tx_crc_q;
  logic [SIDE_W+DATA_W-1:0] tx_word;
  logic [             31:0] tx_crc;

  assign tx_word = (tx_beat_q == 3'd7) ? {SIDE_W'(0), phy_tx_data} : {phy_tx_side, phy_tx_data};
  assign tx_crc  = crc_beat(tx_crc_q, tx_word);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_crc_q <= CRC_INIT;
    end else if (tx_fire) begin
      tx_crc_q <= (tx_beat_q == 3'd7) ? CRC_INIT : tx_crc;
    end
  end

  if (CRC_CHECK) begin : g_crc_check
    always_ff @(posedge clk) begin
      if (rst_n && tx_fire && tx_beat_q == 3'd7) begin
        tx_crc_field : assert (phy_tx_side == ~tx_crc);
      end
    end
  end

  // ==========================================================================
  // Lossy channel
  // ==========================================================================
  // Per frame the channel may drop every beat from some beat on, and it may
  // make one error: a flipped data or sideband bit, or a flipped start flag.
  // Without DATA_ERRORS a flipped bit lies in the CRC field, which fails the
  // frame as surely but leaves its contents intact, so that the solver never
  // has to show that the CRC catches the error.
  // A start flag cleared on beat 0 is allowed only while the receiver has no
  // frame open. Every other run of received beats then begins at a start
  // flag, so the receiver never joins beats of two frames into eight beats,
  // whose CRC could match by chance.
  logic              drop_q;
  logic              flipped_q;
  logic [       3:0] rx_count_q;
  logic              rx_open;
  logic              drop_now;
  logic              flip_now;
  logic              start_flip;
  logic [SIDE_W-1:0] side_mask;
  logic [DATA_W-1:0] data_mask;

  assign rx_open    = rx_count_q != 4'd0 && rx_count_q != 4'd8;
  assign drop_now   = drop || (tx_beat_q != '0 && drop_q);
  assign start_flip = flip_start && (tx_beat_q != '0 || !rx_open);
  assign flip_now   = flip && !flipped_q && !drop_now
                      && (flip_start ? start_flip : (DATA_ERRORS || tx_beat_q == 3'd7));

  always_comb begin
    side_mask = '0;
    data_mask = '0;
    if (flip_now && !flip_start) begin
      if (!DATA_ERRORS) begin
        side_mask[flip_select[4:0]] = 1'b1;
      end else if (flip_select < 6'd32) begin
        side_mask[flip_select[4:0]] = 1'b1;
      end else if (flip_select < 6'(32 + KEEP_LOW)) begin
        data_mask[flip_select-6'd32] = 1'b1;
      end else begin
        data_mask[DATA_W-1] = 1'b1;
      end
    end
  end

  assign phy_rx_valid = tx_fire && !drop_now;
  assign phy_rx_start = phy_tx_start ^ (flip_now && flip_start);
  assign phy_rx_data  = phy_tx_data ^ data_mask;
  assign phy_rx_side  = phy_tx_side ^ side_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_q     <= 1'b0;
      flipped_q  <= 1'b0;
      rx_count_q <= '0;
    end else begin
      if (tx_fire) begin
        drop_q    <= (tx_beat_q == 3'd7) ? 1'b0 : drop_now;
        flipped_q <= (tx_beat_q == 3'd7) ? 1'b0 : (flipped_q || flip_now);
      end
      if (phy_rx_valid) begin
        if (phy_rx_start) begin
          rx_count_q <= 4'd1;
        end else if (rx_open) begin
          rx_count_q <= rx_count_q + 4'd1;
        end
      end
    end
  end

  // ==========================================================================
  // Credits and the replay window
  // ==========================================================================
  // A data frame whose number follows the last new one is a first
  // transmission. Any other data frame is a replay of one of the last
  // REPLAY_CELLS new frames.
  logic [ COUNT_W-1:0] first_count_q;
  logic [ COUNT_W-1:0] delivered_q;
  logic [SEQ_BITS-1:0] replay_distance;
  logic                tx_data_header;
  logic                tx_first;
  logic [ COUNT_W-1:0] credit_used;

  assign tx_data_header  = tx_header && tx_kind == KIND_DATA;
  assign replay_distance = first_count_q[SEQ_BITS-1:0] - tx_seq[SEQ_BITS-1:0];
  assign tx_first        = tx_data_header && replay_distance == '0;
  assign credit_used     = first_count_q - delivered_q;

  logic [   TAG_W-1:0] seq_tag_q[SEQ_SPACE];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_count_q <= '0;
    end else if (tx_first) begin
      first_count_q <= first_count_q + 1'b1;
    end
    if (tx_first) begin
      seq_tag_q[tx_seq[SEQ_BITS-1:0]] <= tx_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      credit_limit : assert (credit_used <= COUNT_W'(RX_CREDITS));
      if (tx_data_header && !tx_first) begin
        replay_window : assert (replay_distance <= SEQ_BITS'(REPLAY_CELLS)
                                && COUNT_W'(replay_distance) <= first_count_q);
        replay_same_cell : assert (tx_tag == seq_tag_q[tx_seq[SEQ_BITS-1:0]]);
      end
    end
  end

  // ==========================================================================
  // Cell delivery
  // ==========================================================================
  // One accepted cell may be watched, chosen freely at its beat 0. The cells
  // ahead of it are counted down as they are delivered, and the next cell
  // delivered after them must carry its tag. Every delivered beat must have
  // the beat format, and all beats of a cell one tag.
  logic [  BEAT_W-1:0] out_beat_q;
  logic [   TAG_W-1:0] out_tag_q;
  logic [FLIGHT_W-1:0] in_flight_q;
  logic                watching_q;
  logic                watch_done_q;
  logic [FLIGHT_W-1:0] watch_ahead_q;
  logic [   TAG_W-1:0] watch_tag_q;
  logic                out_fire;
  logic                out_last;
  logic                in_last;
  logic                watch_start;
  logic [   TAG_W-1:0] out_tag;

  assign out_fire    = cell_out_valid && cell_out_ready;
  assign out_last    = out_fire && out_beat_q == 3'd7;
  assign in_last     = in_fire && in_beat_q == 3'd7;
  assign watch_start = watch && !watching_q && !watch_done_q && in_fire && in_beat_q == '0;
  assign out_tag     = (out_beat_q == '0) ? beat_tag(cell_out_data) : out_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_beat_q    <= '0;
      out_tag_q     <= '0;
      in_flight_q   <= '0;
      delivered_q   <= '0;
      watching_q    <= 1'b0;
      watch_done_q  <= 1'b0;
      watch_ahead_q <= '0;
      watch_tag_q   <= '0;
    end else begin
      if (out_fire) begin
        out_beat_q <= out_beat_q + 1'b1;
        out_tag_q  <= out_tag;
      end
      in_flight_q <= in_flight_q + FLIGHT_W'(in_last) - FLIGHT_W'(out_last);
      if (out_last) begin
        delivered_q <= delivered_q + 1'b1;
      end
      if (watch_start) begin
        watching_q    <= 1'b1;
        watch_tag_q   <= in_tag;
        watch_ahead_q <= in_flight_q - FLIGHT_W'(out_last);
      end else if (watching_q && out_last) begin
        if (watch_ahead_q == '0) begin
          watching_q   <= 1'b0;
          watch_done_q <= 1'b1;
        end else begin
          watch_ahead_q <= watch_ahead_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      in_flight_bound : assert (in_flight_q <= FLIGHT_W'(HELD_MAX));
      if (out_fire) begin
        out_from_accepted : assert (in_flight_q != '0);
        out_format : assert (cell_out_sop == (out_beat_q == '0)
                             && cell_out_data == cell_beat(out_beat_q, out_tag));
        if (watching_q && watch_ahead_q == '0) begin
          out_in_order : assert (out_tag == watch_tag_q);
        end
      end
    end
  end

  // ==========================================================================
  // Port stability
  // ==========================================================================
  // Only the cell bits and a flag for any other bit are held for the
  // compare, because the format checks already require the rest to be zero
  logic              out_hold_q;
  logic              out_sop_q;
  logic [KEEP_W-1:0] out_bits_q;
  logic              tx_hold_q;
  logic              tx_start_q;
  logic [KEEP_W-1:0] tx_bits_q;
  logic [SIDE_W-1:0] tx_side_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_hold_q <= 1'b0;
      tx_hold_q  <= 1'b0;
    end else begin
      out_hold_q <= cell_out_valid && !cell_out_ready;
      tx_hold_q  <= phy_tx_valid && !phy_tx_ready;
    end
    out_sop_q  <= cell_out_sop;
    out_bits_q <= beat_bits(cell_out_data);
    tx_start_q <= phy_tx_start;
    tx_bits_q  <= beat_bits(phy_tx_data);
    tx_side_q  <= phy_tx_side;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (out_hold_q) begin
        out_stable : assert (cell_out_valid && cell_out_sop == out_sop_q
                             && beat_bits(cell_out_data) == out_bits_q);
      end
      if (tx_hold_q) begin
        tx_stable : assert (phy_tx_valid && phy_tx_start == tx_start_q
                            && beat_bits(phy_tx_data) == tx_bits_q && phy_tx_side == tx_side_q);
      end
    end
  end

  // ==========================================================================
  // Cover events
  // ==========================================================================
  logic data_error_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_seen        <= 1'b0;
      nak_seen           <= 1'b0;
      data_error_q       <= 1'b0;
      replay_after_error <= 1'b0;
      stray_seen         <= 1'b0;
      truncate_seen      <= 1'b0;
    end else begin
      if (tx_header && tx_kind != KIND_INIT) begin
        active_seen <= 1'b1;
      end
      if (tx_header && tx_kind != KIND_INIT && side_nak(phy_tx_side)) begin
        nak_seen <= 1'b1;
      end
      if (tx_fire && tx_kind == KIND_DATA && flip_now) begin
        data_error_q <= 1'b1;
      end
      if (data_error_q && tx_data_header && !tx_first) begin
        replay_after_error <= 1'b1;
      end
      if (tx_fire && tx_beat_q == '0 && flip_now && flip_start) begin
        stray_seen <= 1'b1;
      end
      if (tx_fire && tx_beat_q != '0 && drop_now && !drop_q) begin
        truncate_seen <= 1'b1;
      end
    end
  end

  assign cells_delivered = delivered_q;
  assign tx_beat         = tx_beat_q;

endmodule
