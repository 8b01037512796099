// ============================================================================
// mps_link_rx.sv : cell link receiver and receive buffer
// ============================================================================

module mps_link_rx
  import mps_link_pkg::*;
#(
  parameter int RX_CREDITS = 128,
  parameter int SEQ_BITS   = LINK_SEQ_W
) (
  input logic clk,
  input logic rst_n,

  mps_link_state_if.unit link_state,

  // Beats after the boundary register, and rx_up registered with them
        mps_link_beat_if.dst phy_rx,
  input logic                rx_up,

  mps_link_frame_if.rx rx_frame,
  mps_link_ack_if.rx   ack,
  mps_link_cell_if.src cell_out,
  mps_link_event_if.rx events
);

  localparam int SLOTS = RX_CREDITS + 1;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int HELD_W = $clog2(RX_CREDITS + 2);
  localparam int RAM_DEPTH = LINK_BEATS * SLOTS;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);

  localparam logic [LINK_BEAT_IDX_W-1:0] LAST_BEAT = LINK_BEAT_IDX_W'(LINK_BEATS - 1);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(SLOTS - 1);
  localparam logic [LINK_CREDIT_W-1:0] CREDITS = LINK_CREDIT_W'(RX_CREDITS);

  if ((RX_CREDITS < 2) || (RX_CREDITS > 1022)) begin : g_credits_check
    $error("mps_link_rx needs RX_CREDITS from 2 to 1022");
  end

  if ((SEQ_BITS < 3) || (SEQ_BITS > LINK_SEQ_W)) begin : g_seq_check
    $error("mps_link_rx needs SEQ_BITS from 3 to 10");
  end

  function automatic logic [SLOT_W-1:0] next_slot(input logic [SLOT_W-1:0] slot);
    return (slot == LAST_SLOT) ? '0 : slot + SLOT_W'(1);
  endfunction

  assign phy_rx.ready = 1'b1;

  // --------------------------------------------------------------------------
  // Link state
  // --------------------------------------------------------------------------
  logic state_down;
  logic state_init;
  logic state_active;
  logic judged;
  logic down_q;
  logic enter_down;

  assign state_down   = (link_state.state == LINK_DOWN);
  assign state_init   = (link_state.state == LINK_INIT);
  assign state_active = (link_state.state == LINK_ACTIVE);
  assign judged       = state_init || state_active;
  assign enter_down   = state_down && !down_q;

  // --------------------------------------------------------------------------
  // Frame delimiting
  // --------------------------------------------------------------------------
  logic                       frame_open_q;
  logic [LINK_BEAT_IDX_W-1:0] beat_q;
  logic                       stray_q;
  logic                       frame_open;
  logic                       stray_open;
  logic                       beat_live;
  logic                       beat_start;
  logic                       beat_in_frame;
  logic                       beat_stray;
  logic                       beat_last;
  logic [LINK_BEAT_IDX_W-1:0] beat_index;
  logic                       cut_short;
  logic                       stray_first;

  // Entering DOWN closes an open frame without judging it and ends a stray run
  assign frame_open    = frame_open_q && !enter_down;
  assign stray_open    = stray_q && !enter_down;

  // A beat with rx_up low is dropped, and the low level itself ends an open
  // frame and a stray run
  assign beat_live     = phy_rx.valid && rx_up;
  assign beat_start    = beat_live && phy_rx.start;
  assign beat_in_frame = beat_live && !phy_rx.start && frame_open;
  assign beat_stray    = beat_live && !phy_rx.start && !frame_open;
  assign beat_last     = beat_in_frame && (beat_q == LAST_BEAT);
  assign beat_index    = beat_start ? '0 : beat_q;
  assign cut_short     = frame_open && (beat_start || !rx_up);
  assign stray_first   = beat_stray && !stray_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      down_q       <= 1'b1;
      frame_open_q <= 1'b0;
      beat_q       <= '0;
      stray_q      <= 1'b0;
    end else begin
      down_q <= state_down;

      if (beat_start) begin
        frame_open_q <= 1'b1;
        beat_q       <= LINK_BEAT_IDX_W'(1);
      end else if (beat_in_frame) begin
        frame_open_q <= !beat_last;
        beat_q       <= beat_q + LINK_BEAT_IDX_W'(1);
      end else begin
        frame_open_q <= frame_open && !cut_short;
      end

      stray_q <= rx_up && !beat_start && (beat_stray || stray_open);
    end
  end

  // --------------------------------------------------------------------------
  // CRC and header capture
  // --------------------------------------------------------------------------
  logic         [ LINK_CRC_W-1:0] crc_q;
  logic         [ LINK_CRC_W-1:0] crc_in;
  logic         [LINK_BEAT_W-1:0] crc_word;
  logic         [ LINK_CRC_W-1:0] crc_out;
  logic                           crc_match;
  logic         [LINK_SIDE_W-1:0] side0_q;
  logic         [LINK_SIDE_W-1:0] side1_q;
  link_fields_t                   fields;

  // The eighth beat is fed with its sideband at zero, which holds the CRC
  assign crc_in    = beat_start ? LINK_CRC_INIT : crc_q;
  assign crc_word  = {beat_last ? LINK_SIDE_W'(0) : phy_rx.side, phy_rx.data};
  assign crc_match = (phy_rx.side == (crc_out ^ LINK_CRC_XOR));

  mps_link_crc u_crc (
    .crc_in (crc_in),
    .word   (crc_word),
    .crc_out(crc_out)
  );

  always_ff @(posedge clk) begin
    if (beat_start || beat_in_frame) begin
      crc_q <= crc_out;
    end
  end

  // Reset keeps the fields known on rx_frame between frames
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side0_q <= '0;
      side1_q <= '0;
    end else begin
      if (beat_start) begin
        side0_q <= phy_rx.side;
      end
      if (beat_in_frame && (beat_q == LINK_BEAT_IDX_W'(1))) begin
        side1_q <= phy_rx.side;
      end
    end
  end

  assign fields = fields_of_sides(side0_q, side1_q);

  // --------------------------------------------------------------------------
  // Frame judgement
  // --------------------------------------------------------------------------
  logic kind_reserved;
  logic frame_good;
  logic crc_bad;
  logic kind_bad;
  logic frame_bad;

  assign kind_reserved = (fields.kind == FRAME_RESERVED);
  assign frame_good    = beat_last && crc_match && !kind_reserved;
  assign crc_bad       = beat_last && !crc_match;
  assign kind_bad      = beat_last && crc_match && kind_reserved;
  assign frame_bad     = crc_bad || kind_bad || cut_short || stray_first;

  // --------------------------------------------------------------------------
  // Good frames by state and epoch
  // --------------------------------------------------------------------------
  logic accepted;
  logic kind_init;
  logic kind_data;
  logic kind_traffic;
  logic echo_own;
  logic epoch_recorded;
  logic handled;
  logic stale;
  logic credit_take;

  assign accepted        = frame_good && judged;
  assign kind_init       = (fields.kind == FRAME_INIT);
  assign kind_data       = (fields.kind == FRAME_DATA);
  assign kind_traffic    = kind_data || (fields.kind == FRAME_IDLE);
  assign echo_own        = (fields.echo == link_state.epoch);
  assign epoch_recorded  = (fields.epoch == link_state.peer_epoch);

  // In INIT a frame echoing the own epoch completes the handshake, whatever
  // its epoch, and is handled as in ACTIVE
  assign handled         = accepted && kind_traffic && echo_own && (state_init || epoch_recorded);
  assign stale           = accepted && kind_traffic && !handled;
  assign credit_take     = accepted && kind_init && (state_init || !epoch_recorded);

  assign rx_frame.good   = accepted;
  assign rx_frame.fields = fields;
  assign rx_frame.beat   = beat_live;

  // --------------------------------------------------------------------------
  // Sequence check and NAK
  // --------------------------------------------------------------------------
  logic [SEQ_BITS-1:0] expected_q;
  logic [SEQ_BITS-1:0] expected;
  logic [SEQ_BITS-1:0] offset;
  logic                nak_armed_q;
  logic                nak_waiting_q;
  logic                nak_armed;
  logic                nak_waiting;
  logic                nak_cause;
  logic                data_handled;
  logic                commit;
  logic                ahead;
  logic                behind;

  // Entering INIT clears the expected number and arms the NAK in the same
  // cycle that a frame completing the handshake may be checked against them
  assign expected     = link_state.enter_init ? '0 : expected_q;
  assign nak_armed    = link_state.enter_init || nak_armed_q;
  assign nak_waiting  = !link_state.enter_init && nak_waiting_q;

  assign offset       = fields.seq[SEQ_BITS-1:0] - expected;
  assign data_handled = handled && kind_data;
  assign commit       = data_handled && (offset == '0);
  assign ahead        = data_handled && (offset != '0) && !offset[SEQ_BITS-1];
  assign behind       = data_handled && offset[SEQ_BITS-1];
  assign nak_cause    = (state_active && frame_bad) || ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_q    <= '0;
      nak_armed_q   <= 1'b1;
      nak_waiting_q <= 1'b0;
    end else begin
      expected_q <= commit ? expected + SEQ_BITS'(1) : expected;
      if (commit) begin
        nak_armed_q   <= 1'b1;
        nak_waiting_q <= 1'b0;
      end else if (nak_cause && nak_armed) begin
        nak_armed_q   <= 1'b0;
        nak_waiting_q <= 1'b1;
      end else begin
        nak_armed_q   <= nak_armed;
        nak_waiting_q <= nak_waiting && !ack.nak_sent;
      end
    end
  end

  assign ack.adv_ack = LINK_SEQ_W'(expected_q);
  assign ack.adv_nak = nak_waiting_q;

  // --------------------------------------------------------------------------
  // Replies to the transmitter
  // --------------------------------------------------------------------------
  logic         reply_valid_q;
  logic         credit_valid_q;
  link_seq_t    reply_ack_q;
  logic         reply_nak_q;
  link_credit_t reply_credit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reply_valid_q  <= 1'b0;
      credit_valid_q <= 1'b0;
    end else begin
      reply_valid_q  <= handled;
      credit_valid_q <= handled || credit_take;
    end
  end

  always_ff @(posedge clk) begin
    if (handled || credit_take) begin
      reply_ack_q    <= fields.ack;
      reply_nak_q    <= fields.nak;
      reply_credit_q <= fields.credit;
    end
  end

  assign ack.reply_valid  = reply_valid_q;
  assign ack.reply_ack    = reply_ack_q;
  assign ack.reply_nak    = reply_nak_q;
  assign ack.credit_valid = credit_valid_q;
  assign ack.reply_credit = reply_credit_q;

  // --------------------------------------------------------------------------
  // Receive buffer ring
  // --------------------------------------------------------------------------
  logic [     SLOT_W-1:0] head_q;
  logic [     SLOT_W-1:0] tail_q;
  logic [     HELD_W-1:0] held_q;
  logic                   deliver;
  logic                   ram_wen;
  logic [ RAM_ADDR_W-1:0] ram_waddr;
  logic                   ram_ren;
  logic [ RAM_ADDR_W-1:0] ram_raddr;
  logic [LINK_DATA_W-1:0] ram_rdata;

  // Every frame is written into the slot after the last held cell, and a
  // commit makes it held
  assign ram_wen   = beat_start || beat_in_frame;
  assign ram_waddr = {tail_q, beat_index};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      held_q <= '0;
    end else begin
      if (commit) begin
        tail_q <= next_slot(tail_q);
      end
      if (deliver) begin
        head_q <= next_slot(head_q);
      end
      held_q <= held_q + HELD_W'(commit) - HELD_W'(deliver);
    end
  end

  mps_ram_1r1w #(
    .WIDTH(LINK_DATA_W),
    .DEPTH(RAM_DEPTH)
  ) u_buffer (
    .clk  (clk),
    .wen  (ram_wen),
    .waddr(ram_waddr),
    .wdata(phy_rx.data),
    .ren  (ram_ren),
    .raddr(ram_raddr),
    .rdata(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Credit count
  // --------------------------------------------------------------------------
  // A cell delivered in the cycle of entering INIT is already free space
  link_credit_t credit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_q <= CREDITS;
    end else if (link_state.enter_init) begin
      credit_q <= CREDITS - LINK_CREDIT_W'(held_q) + LINK_CREDIT_W'(deliver);
    end else begin
      credit_q <= credit_q + LINK_CREDIT_W'(deliver);
    end
  end

  // A frame chosen in the first cycle of INIT already carries the free space
  assign ack.adv_credit = link_state.enter_init ? CREDITS - LINK_CREDIT_W'(held_q) : credit_q;

  // --------------------------------------------------------------------------
  // Cell output
  // --------------------------------------------------------------------------
  logic [         SLOT_W-1:0] read_slot_q;
  logic [LINK_BEAT_IDX_W-1:0] read_beat_q;
  logic                       ram_valid_q;
  logic                       ram_first_q;
  logic                       ram_last_q;
  logic                       out_valid_q;
  logic                       out_sop_q;
  logic                       out_last_q;
  logic [    LINK_DATA_W-1:0] out_data_q;
  logic                       out_load;

  // The read slot trails the write slot, and they meet only when every held
  // cell has been read
  assign out_load  = !out_valid_q || cell_out.ready;
  assign ram_ren   = (read_slot_q != tail_q) && (!ram_valid_q || out_load);
  assign ram_raddr = {read_slot_q, read_beat_q};
  assign deliver   = out_valid_q && cell_out.ready && out_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_slot_q <= '0;
      read_beat_q <= '0;
      ram_valid_q <= 1'b0;
      ram_first_q <= 1'b0;
      ram_last_q  <= 1'b0;
      out_valid_q <= 1'b0;
      out_sop_q   <= 1'b0;
      out_last_q  <= 1'b0;
    end else begin
      if (ram_ren) begin
        read_beat_q <= read_beat_q + LINK_BEAT_IDX_W'(1);
        if (read_beat_q == LAST_BEAT) begin
          read_slot_q <= next_slot(read_slot_q);
        end
        ram_first_q <= (read_beat_q == '0);
        ram_last_q  <= (read_beat_q == LAST_BEAT);
      end
      ram_valid_q <= ram_ren || (ram_valid_q && !out_load);

      if (out_load) begin
        out_valid_q <= ram_valid_q;
        out_sop_q   <= ram_valid_q && ram_first_q;
        out_last_q  <= ram_valid_q && ram_last_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_load && ram_valid_q) begin
      out_data_q <= ram_rdata;
    end
  end

  assign cell_out.valid = out_valid_q;
  assign cell_out.sop   = out_sop_q;
  assign cell_out.data  = out_data_q;

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  logic frame_received_q;
  logic crc_error_q;
  logic frame_error_q;
  logic seq_error_q;
  logic duplicate_q;
  logic nak_received_q;
  logic stale_frame_q;
  logic cell_delivered_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_received_q <= 1'b0;
      crc_error_q      <= 1'b0;
      frame_error_q    <= 1'b0;
      seq_error_q      <= 1'b0;
      duplicate_q      <= 1'b0;
      nak_received_q   <= 1'b0;
      stale_frame_q    <= 1'b0;
      cell_delivered_q <= 1'b0;
    end else begin
      frame_received_q <= accepted;
      crc_error_q      <= judged && crc_bad;
      frame_error_q    <= judged && (kind_bad || cut_short || stray_first);
      seq_error_q      <= ahead;
      duplicate_q      <= behind;
      nak_received_q   <= handled && fields.nak;
      stale_frame_q    <= stale;
      cell_delivered_q <= deliver;
    end
  end

  assign events.frame_received = frame_received_q;
  assign events.crc_error      = crc_error_q;
  assign events.frame_error    = frame_error_q;
  assign events.seq_error      = seq_error_q;
  assign events.duplicate      = duplicate_q;
  assign events.nak_received   = nak_received_q;
  assign events.stale_frame    = stale_frame_q;
  assign events.cell_delivered = cell_delivered_q;

  // --------------------------------------------------------------------------
  // Unused inputs
  // --------------------------------------------------------------------------
  logic unused;

  assign unused = ^{link_state.seen, link_state.leave_active, fields.seq, fields.seen};

endmodule
