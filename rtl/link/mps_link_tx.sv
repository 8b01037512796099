// ============================================================================
// mps_link_tx.sv : link transmitter with replay buffer
// ============================================================================

module mps_link_tx
  import mps_link_pkg::*;
#(
  parameter int REPLAY_CELLS = 128,
  parameter int SEQ_BITS     = LINK_SEQ_W
) (
  input logic clk,
  input logic rst_n,

  mps_link_cfg_if.unit   cfg,
  mps_link_state_if.unit link_state,
  mps_link_cell_if.dst   cell_in,
  mps_link_beat_if.src   phy_tx,
  mps_link_ack_if.tx     ack,
  mps_link_event_if.tx   events
);

  localparam int SLOT_W = $clog2(REPLAY_CELLS);
  localparam int ADDR_W = SLOT_W + LINK_BEAT_IDX_W;
  localparam int DEPTH = REPLAY_CELLS * LINK_BEATS;
  localparam int RETRY_W = LINK_LIMIT_W + 1;

  typedef logic [SEQ_BITS-1:0] seq_t;
  typedef logic [LINK_BEAT_IDX_W-1:0] beat_t;

  localparam seq_t CAPACITY = seq_t'(REPLAY_CELLS);
  localparam seq_t SEQ_ONE = seq_t'(1);
  localparam beat_t LAST_BEAT = beat_t'(LINK_BEATS - 1);
  localparam logic [RETRY_W-1:0] RETRY_MAX = '1;
  localparam link_seq_t SEQ_HIGH = ~link_seq_t'((1 << SEQ_BITS) - 1);

  if ((REPLAY_CELLS < 4) || (REPLAY_CELLS != (1 << SLOT_W))) begin : g_cells_check
    $error("mps_link_tx needs REPLAY_CELLS a power of 2 from 4");
  end

  if ((SEQ_BITS > LINK_SEQ_W) || (REPLAY_CELLS > (1 << (SEQ_BITS - 1)))) begin : g_seq_check
    $error("mps_link_tx needs SEQ_BITS of at most 10 and REPLAY_CELLS of at most 2^(SEQ_BITS-1)");
  end

  // --------------------------------------------------------------------------
  // Link state
  // --------------------------------------------------------------------------
  logic link_down;
  logic link_active;
  logic link_reset;

  assign link_down   = link_state.state == LINK_DOWN;
  assign link_active = link_state.state == LINK_ACTIVE;
  assign link_reset  = link_state.enter_init || link_state.leave_active;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  // Pointers and credits
  seq_t                            una_q;
  seq_t                            rd_q;
  seq_t                            nxt_q;
  seq_t                            fill_q;
  link_credit_t                    sent_q;
  link_credit_t                    credit_q;

  // Rewind, timer and retries
  logic                            rewind_pending_q;
  logic                            replay_held_q;
  logic                            timer_running_q;
  logic         [LINK_TIMER_W-1:0] timer_q;
  logic         [     RETRY_W-1:0] retry_count_q;
  logic                            retry_over_q;

  // Cell input
  beat_t                           in_beat_q;
  logic                            in_drop_q;
  logic                            in_ready_q;

  // Read stage
  logic                            read_valid_q;
  link_frame_t                     read_kind_q;
  logic         [      SLOT_W-1:0] read_slot_q;
  beat_t                           read_beat_q;
  link_fields_t                    read_fields_q;

  // RAM data stage
  logic                            data_valid_q;
  logic                            data_cell_q;
  beat_t                           data_beat_q;
  logic         [ LINK_SIDE_W-1:0] data_side_q;

  // Output register
  logic                            out_valid_q;
  logic                            out_start_q;
  logic                            out_end_q;
  logic         [ LINK_DATA_W-1:0] out_data_q;
  logic         [ LINK_SIDE_W-1:0] out_side_q;
  logic         [  LINK_CRC_W-1:0] crc_q;

  // --------------------------------------------------------------------------
  // Frame choice
  // --------------------------------------------------------------------------
  // Every stage moves together and holds while the PHY holds a beat.
  logic                            step;
  logic                            boundary;
  logic                            choose;
  logic                            start_replay;
  logic                            resend;
  logic                            first_send;
  link_frame_t                     choice_kind;
  seq_t                            choice_seq;
  seq_t                            rd_choice;
  link_fields_t                    choice_fields;

  assign step     = phy_tx.ready || !out_valid_q;
  assign boundary = !read_valid_q || (read_beat_q == LAST_BEAT);
  assign choose   = step && boundary && !link_down;

  always_comb begin
    start_replay = 1'b0;
    resend       = 1'b0;
    first_send   = 1'b0;
    choice_kind  = link_active ? FRAME_IDLE : FRAME_INIT;
    choice_seq   = nxt_q;
    rd_choice    = rd_q;

    if (choose && link_active) begin
      if (rewind_pending_q && (una_q != nxt_q)) begin
        start_replay = 1'b1;
        choice_kind  = FRAME_DATA;
        choice_seq   = una_q;
        rd_choice    = una_q + SEQ_ONE;
      end else if (rd_q != nxt_q) begin
        resend      = 1'b1;
        choice_kind = FRAME_DATA;
        choice_seq  = rd_q;
        rd_choice   = rd_q + SEQ_ONE;
      end else if ((fill_q != nxt_q) && (credit_q != sent_q)) begin
        first_send  = 1'b1;
        choice_kind = FRAME_DATA;
        choice_seq  = nxt_q;
        rd_choice   = rd_q + SEQ_ONE;
      end
    end
  end

  // Header fields
  always_comb begin
    choice_fields        = '0;
    choice_fields.kind   = choice_kind;
    choice_fields.epoch  = link_state.epoch;
    choice_fields.credit = ack.adv_credit;
    if (choice_kind == FRAME_INIT) begin
      choice_fields.seen = link_state.seen;
      choice_fields.echo = link_state.seen && link_state.peer_epoch;
    end else begin
      choice_fields.ack  = ack.adv_ack;
      choice_fields.nak  = ack.adv_nak;
      choice_fields.echo = link_state.peer_epoch;
    end
    if (choice_kind == FRAME_DATA) begin
      choice_fields.seq = LINK_SEQ_W'(choice_seq);
    end
  end

  // --------------------------------------------------------------------------
  // Acknowledgements and NAKs
  // --------------------------------------------------------------------------
  // A reply in a cycle of link reset is dropped, so the discard count and the
  // pointers agree.
  seq_t reply_seq;
  seq_t reply_offset;
  seq_t outstanding;
  logic reply_in_range;
  logic advance;
  logic nak;
  logic nak_ignored;
  logic nak_rewind;
  logic expire;
  logic rewind_request;
  seq_t una_next;

  assign reply_seq = seq_t'(ack.reply_ack);
  assign reply_in_range = (ack.reply_ack & SEQ_HIGH) == '0;
  assign reply_offset = reply_seq - una_q;
  assign outstanding = nxt_q - una_q;

  assign advance = ack.reply_valid && !link_reset && reply_in_range && (reply_offset != '0) &&
                   (reply_offset <= outstanding);
  assign una_next = advance ? reply_seq : una_q;

  assign nak = ack.reply_valid && ack.reply_nak && !link_reset;
  assign nak_ignored = nak && !advance && (rewind_pending_q || replay_held_q);
  assign nak_rewind = nak && !nak_ignored && (una_next != nxt_q);

  assign expire = timer_running_q && (timer_q == '0) && !rewind_pending_q && !advance &&
                  !link_reset;
  assign rewind_request = nak_rewind || expire;

  // --------------------------------------------------------------------------
  // Pointer stage
  // --------------------------------------------------------------------------
  seq_t                    rd_next;
  seq_t                    nxt_next;
  seq_t                    fill_next;
  logic                    held_next;
  logic                    timer_load;
  logic [LINK_TIMER_W-1:0] timer_period;
  logic [     RETRY_W-1:0] retry_count_next;
  logic                    retry_exceeded;
  logic                    in_kept;

  assign timer_period = (cfg.replay_timer < LINK_REPLAY_TIMER_MIN) ? LINK_REPLAY_TIMER_MIN :
                        cfg.replay_timer;

  // An acknowledgement past rd raises it, so a freed slot is never chosen
  always_comb begin
    rd_next = rd_choice;
    if (advance && ((rd_choice - una_q) < reply_offset)) begin
      rd_next = una_next;
    end

    nxt_next  = first_send ? nxt_q + SEQ_ONE : nxt_q;
    fill_next = in_kept ? fill_q + SEQ_ONE : fill_q;

    held_next = replay_held_q;
    if (choose && link_active) begin
      held_next = start_replay || (replay_held_q && resend);
    end
    if (advance) begin
      held_next = 1'b0;
    end

    timer_load = advance || start_replay || (first_send && (una_q == nxt_q));

    retry_count_next = retry_count_q;
    if (advance) begin
      retry_count_next = RETRY_W'(start_replay);
    end else if (start_replay && (retry_count_q != RETRY_MAX)) begin
      retry_count_next = retry_count_q + RETRY_W'(1);
    end
    retry_exceeded = start_replay && (retry_count_next > RETRY_W'(cfg.retry_limit));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      una_q            <= '0;
      rd_q             <= '0;
      nxt_q            <= '0;
      fill_q           <= '0;
      sent_q           <= '0;
      credit_q         <= '0;
      rewind_pending_q <= 1'b0;
      replay_held_q    <= 1'b0;
      timer_running_q  <= 1'b0;
      timer_q          <= '0;
      retry_count_q    <= '0;
      retry_over_q     <= 1'b0;
    end else if (link_reset) begin
      una_q            <= '0;
      rd_q             <= '0;
      nxt_q            <= '0;
      fill_q           <= '0;
      sent_q           <= '0;
      credit_q         <= ack.credit_valid ? ack.reply_credit : '0;
      rewind_pending_q <= 1'b0;
      replay_held_q    <= 1'b0;
      timer_running_q  <= 1'b0;
      timer_q          <= '0;
      retry_count_q    <= '0;
      retry_over_q     <= 1'b0;
    end else begin
      una_q            <= una_next;
      rd_q             <= rd_next;
      nxt_q            <= nxt_next;
      fill_q           <= fill_next;
      // A rewind asked for at a choice waits for the next one
      rewind_pending_q <= (rewind_pending_q && !choose) || rewind_request;
      replay_held_q    <= held_next;
      retry_count_q    <= retry_count_next;
      retry_over_q     <= retry_exceeded || (retry_over_q && !advance);

      if (first_send) begin
        sent_q <= sent_q + LINK_CREDIT_W'(1);
      end
      if (ack.credit_valid) begin
        credit_q <= ack.reply_credit;
      end

      // Replay timer
      if (una_next == nxt_next) begin
        timer_running_q <= 1'b0;
        timer_q         <= '0;
      end else if (timer_load) begin
        timer_running_q <= 1'b1;
        timer_q         <= timer_period - LINK_TIMER_W'(1);
      end else if (timer_q != '0) begin
        timer_q <= timer_q - LINK_TIMER_W'(1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Cell input
  // --------------------------------------------------------------------------
  // A cell is dropped when the link is not ACTIVE in any cycle from its beat
  // 0 to its beat 7, and nothing of it is written. The beat count realigns
  // to sop: a beat without sop outside a cell is dropped, and a beat with sop
  // inside a cell starts a new cell over the partial one.
  logic               in_taken;
  logic               in_stray;
  logic               in_restart;
  beat_t              in_beat;
  logic               in_last;
  logic               in_drop;
  logic               in_dropped;
  logic               ram_wen;
  logic               read_cell_next;
  logic  [SLOT_W-1:0] read_slot_next;
  beat_t              in_beat_next;
  logic               free_next;
  logic               ready_next;
  logic  [ADDR_W-1:0] ram_waddr;

  // The reset gates only the port. Inside, every register it reaches is reset
  // in the same cycle, so the long path from the synchronizer is left out.
  assign in_taken   = cell_in.valid && in_ready_q && ((in_beat_q != '0) || link_active);
  assign in_stray   = in_taken && (in_beat_q == '0) && !cell_in.sop;
  assign in_restart = in_taken && (in_beat_q != '0) && cell_in.sop;
  assign in_beat    = in_restart ? '0 : in_beat_q;
  assign in_last    = in_taken && !in_stray && (in_beat == LAST_BEAT);
  assign in_drop    = (in_drop_q && !in_restart) || !link_active;
  assign in_kept    = in_last && !in_drop;
  assign in_dropped = in_last && in_drop;

  assign ram_wen   = in_taken && !in_stray && !in_drop;
  assign ram_waddr = {fill_q[SLOT_W-1:0], in_beat};

  always_comb begin
    in_beat_next = in_beat_q;
    if (in_stray) begin
      in_beat_next = '0;
    end else if (in_taken) begin
      in_beat_next = in_beat + beat_t'(1);
    end
  end

  // Ready for the next cycle, from the values the registers take at this
  // edge. A new cell is held off the slot of the data frame being read,
  // because an acknowledgement can free that slot before its last beat is read.
  always_comb begin
    read_cell_next = read_valid_q && (read_kind_q == FRAME_DATA);
    read_slot_next = read_slot_q;
    if (link_down) begin
      read_cell_next = 1'b0;
    end else if (choose) begin
      read_cell_next = choice_kind == FRAME_DATA;
      read_slot_next = choice_seq[SLOT_W-1:0];
    end

    free_next = (fill_next - una_next) < CAPACITY;
    ready_next = (in_beat_next != '0) ||
                 (link_active && free_next &&
                  !(read_cell_next && (read_slot_next == fill_next[SLOT_W-1:0])));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_beat_q  <= '0;
      in_drop_q  <= 1'b0;
      in_ready_q <= 1'b0;
    end else begin
      in_beat_q  <= in_beat_next;
      in_drop_q  <= (in_beat_next != '0) && in_drop;
      in_ready_q <= ready_next;
    end
  end

  // The state masks the registered ready, so no new cell starts in the first
  // cycle after ACTIVE.
  assign cell_in.ready = in_ready_q && rst_n && ((in_beat_q != '0) || link_active);

  // --------------------------------------------------------------------------
  // Replay buffer
  // --------------------------------------------------------------------------
  logic                   ram_ren;
  logic [     ADDR_W-1:0] ram_raddr;
  logic [LINK_DATA_W-1:0] ram_rdata;

  assign ram_ren   = step && read_valid_q && (read_kind_q == FRAME_DATA);
  assign ram_raddr = {read_slot_q, read_beat_q};

  mps_ram_1r1w #(
    .WIDTH(LINK_DATA_W),
    .DEPTH(DEPTH)
  ) u_replay_ram (
    .clk  (clk),
    .wen  (ram_wen),
    .waddr(ram_waddr),
    .wdata(cell_in.data),
    .ren  (ram_ren),
    .raddr(ram_raddr),
    .rdata(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Read stage
  // --------------------------------------------------------------------------
  // DOWN cuts the frame under way, so the peer sees it as bad.
  logic [LINK_SIDE_W-1:0] read_side;

  always_comb begin
    read_side = '0;
    if (read_beat_q == beat_t'(0)) begin
      read_side = side_of_header(read_fields_q);
    end else if (read_beat_q == beat_t'(1)) begin
      read_side = side_of_credit(read_fields_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q  <= 1'b0;
      read_kind_q   <= FRAME_IDLE;
      read_slot_q   <= '0;
      read_beat_q   <= '0;
      read_fields_q <= '0;
    end else if (link_down) begin
      read_valid_q <= 1'b0;
    end else if (step) begin
      if (boundary) begin
        read_valid_q  <= 1'b1;
        read_kind_q   <= choice_kind;
        read_slot_q   <= choice_seq[SLOT_W-1:0];
        read_beat_q   <= '0;
        read_fields_q <= choice_fields;
      end else begin
        read_beat_q <= read_beat_q + beat_t'(1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // RAM data stage
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_valid_q <= 1'b0;
      data_cell_q  <= 1'b0;
      data_beat_q  <= '0;
      data_side_q  <= '0;
    end else if (link_down) begin
      data_valid_q <= 1'b0;
    end else if (step) begin
      data_valid_q <= read_valid_q;
      data_cell_q  <= read_kind_q == FRAME_DATA;
      data_beat_q  <= read_beat_q;
      data_side_q  <= read_side;
    end
  end

  // --------------------------------------------------------------------------
  // Output register and CRC
  // --------------------------------------------------------------------------
  // Beat 7 goes into the CRC with its sideband at zero, and the inverted
  // remainder then becomes that sideband.
  logic [LINK_DATA_W-1:0] beat_data;
  logic [ LINK_CRC_W-1:0] crc_in;
  logic [ LINK_CRC_W-1:0] crc_out;

  assign beat_data = data_cell_q ? ram_rdata : '0;
  assign crc_in    = (data_beat_q == beat_t'(0)) ? LINK_CRC_INIT : crc_q;

  mps_link_crc u_crc (
    .crc_in (crc_in),
    .word   ({data_side_q, beat_data}),
    .crc_out(crc_out)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_start_q <= 1'b0;
      out_end_q   <= 1'b0;
      out_side_q  <= '0;
      crc_q       <= LINK_CRC_INIT;
    end else if (link_down) begin
      out_valid_q <= 1'b0;
      out_start_q <= 1'b0;
      out_end_q   <= 1'b0;
    end else if (step) begin
      out_valid_q <= data_valid_q;
      out_start_q <= data_valid_q && (data_beat_q == beat_t'(0));
      out_end_q   <= data_valid_q && (data_beat_q == LAST_BEAT);
      out_side_q  <= (data_beat_q == LAST_BEAT) ? (crc_out ^ LINK_CRC_XOR) : data_side_q;
      if (data_valid_q) begin
        crc_q <= crc_out;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      out_data_q <= beat_data;
    end
  end

  // No beat leaves in DOWN, from its first cycle on
  assign phy_tx.valid = out_valid_q && !link_down && rst_n;
  assign phy_tx.start = out_start_q;
  assign phy_tx.data  = out_data_q;
  assign phy_tx.side  = out_side_q;

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  logic                nak_carried;
  seq_t                held_cells;
  logic [LINK_SEQ_W:0] reset_discards;
  logic [LINK_SEQ_W:0] discard_cells;

  assign nak_carried          = choose && (choice_kind != FRAME_INIT) && ack.adv_nak;
  assign ack.nak_sent         = nak_carried;

  // Both sums come from registers, so the late cell input only selects one
  assign held_cells           = fill_q - una_q;
  assign reset_discards       = link_state.leave_active ? (LINK_SEQ_W + 1)'(held_cells) : '0;
  assign discard_cells        = in_dropped ? reset_discards + (LINK_SEQ_W + 1)'(1) : reset_discards;

  assign events.frame_sent    = phy_tx.valid && phy_tx.ready && out_end_q;
  assign events.data_sent     = first_send;
  assign events.data_replayed = start_replay || resend;
  assign events.nak_sent      = nak_carried;
  assign events.timer_expiry  = expire;
  assign events.cell_accepted = in_kept;
  assign events.discard_valid = in_dropped || (reset_discards != '0);
  assign events.discard_count = discard_cells;
  assign events.retry_error   = retry_exceeded && !(retry_over_q && !advance);
  assign events.retry_over    = retry_over_q;
  assign events.cell_error    = in_stray || in_restart;

endmodule
