// ============================================================================
// miter_m55.sv : link receiver against its M55 mutant
// ============================================================================

// Both copies of the receiver run at their smallest size on the same inputs.
// Two input rules hold, both from the reset of mps_link: in the first cycle
// after a reset the link state is DOWN (the state register resets to DOWN)
// and rx_up is low (its boundary register resets to low). Every other input
// is free in every cycle.
module miter_m55
  import mps_link_pkg::*;
#(
  parameter int RX_CREDITS = 2,
  parameter int SEQ_BITS   = 3
) (
  input logic                   clk,
  input logic                   rst_n,
  input link_state_t            state,
  input logic                   epoch,
  input logic                   peer_epoch,
  input logic                   seen,
  input logic                   enter_init,
  input logic                   leave_active,
  input logic                   rx_valid,
  input logic                   rx_start,
  input logic [LINK_DATA_W-1:0] rx_data,
  input logic [LINK_SIDE_W-1:0] rx_side,
  input logic                   rx_up,
  input logic                   nak_sent,
  input logic                   cell_out_ready,
  input logic [LINK_DATA_W-1:0] ram_rdata
);

  // --------------------------------------------------------------------------
  // Shared link state
  // --------------------------------------------------------------------------
  mps_link_state_if link_state ();

  assign link_state.state        = state;
  assign link_state.epoch        = epoch;
  assign link_state.peer_epoch   = peer_epoch;
  assign link_state.seen         = seen;
  assign link_state.enter_init   = enter_init;
  assign link_state.leave_active = leave_active;

  // --------------------------------------------------------------------------
  // Both copies on the same inputs
  // --------------------------------------------------------------------------
  mps_link_beat_if  gold_phy_rx ();
  mps_link_frame_if gold_rx_frame ();
  mps_link_ack_if   gold_ack ();
  mps_link_cell_if  gold_cell_out ();
  mps_link_event_if gold_events ();

  mps_link_beat_if  gate_phy_rx ();
  mps_link_frame_if gate_rx_frame ();
  mps_link_ack_if   gate_ack ();
  mps_link_cell_if  gate_cell_out ();
  mps_link_event_if gate_events ();

  assign gold_phy_rx.valid    = rx_valid;
  assign gold_phy_rx.start    = rx_start;
  assign gold_phy_rx.data     = rx_data;
  assign gold_phy_rx.side     = rx_side;
  assign gold_ack.nak_sent    = nak_sent;
  assign gold_cell_out.ready  = cell_out_ready;

  assign gate_phy_rx.valid    = rx_valid;
  assign gate_phy_rx.start    = rx_start;
  assign gate_phy_rx.data     = rx_data;
  assign gate_phy_rx.side     = rx_side;
  assign gate_ack.nak_sent    = nak_sent;
  assign gate_cell_out.ready  = cell_out_ready;

  mps_link_rx #(
    .RX_CREDITS(RX_CREDITS),
    .SEQ_BITS  (SEQ_BITS)
  ) gold (
    .clk       (clk),
    .rst_n     (rst_n),
    .link_state(link_state),
    .phy_rx    (gold_phy_rx),
    .rx_up     (rx_up),
    .rx_frame  (gold_rx_frame),
    .ack       (gold_ack),
    .cell_out  (gold_cell_out),
    .events    (gold_events)
  );

  mps_link_rx_mutant #(
    .RX_CREDITS(RX_CREDITS),
    .SEQ_BITS  (SEQ_BITS)
  ) gate (
    .clk       (clk),
    .rst_n     (rst_n),
    .link_state(link_state),
    .phy_rx    (gate_phy_rx),
    .rx_up     (rx_up),
    .rx_frame  (gate_rx_frame),
    .ack       (gate_ack),
    .cell_out  (gate_cell_out),
    .events    (gate_events)
  );

  // --------------------------------------------------------------------------
  // Common start
  // --------------------------------------------------------------------------
  // Reset is held in the first cycle, and the flops without reset are made
  // equal in the cycle after it.
  logic [1:0] step = 2'd0;
  logic       after_reset_q;

  always_ff @(posedge clk) begin
    if (step != 2'd2) begin
      step <= step + 2'd1;
    end
    after_reset_q <= !rst_n;
  end

  always_comb begin
    if (step == 2'd0) begin
      assume (!rst_n);
    end
    if (step == 2'd1) begin
      assume (gold.crc_q          == gate.crc_q);
      assume (gold.reply_ack_q    == gate.reply_ack_q);
      assume (gold.reply_nak_q    == gate.reply_nak_q);
      assume (gold.reply_credit_q == gate.reply_credit_q);
      assume (gold.out_data_q     == gate.out_data_q);
    end
  end

  // --------------------------------------------------------------------------
  // Input rules
  // --------------------------------------------------------------------------
  always_comb begin
    if (after_reset_q) begin
      assume (state == LINK_DOWN);
      assume (!rx_up);
    end
  end

  // --------------------------------------------------------------------------
  // Receive buffer cut
  // --------------------------------------------------------------------------
  assign gold.u_buffer.read_data = ram_rdata;
  assign gate.u_buffer.read_data = ram_rdata;

  always_comb begin
    if (step != 2'd0) begin
      assert (gold.u_buffer.wen == gate.u_buffer.wen);
      assert (gold.u_buffer.ren == gate.u_buffer.ren);
      if (gold.u_buffer.wen) begin
        assert (gold.u_buffer.waddr == gate.u_buffer.waddr);
        assert (gold.u_buffer.wdata == gate.u_buffer.wdata);
      end
      if (gold.u_buffer.ren) begin
        assert (gold.u_buffer.raddr == gate.u_buffer.raddr);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Every output equal in every cycle
  // --------------------------------------------------------------------------
  always_comb begin
    if (step != 2'd0) begin
      assert (gold_phy_rx.ready            == gate_phy_rx.ready);
      assert (gold_rx_frame.good           == gate_rx_frame.good);
      assert (gold_rx_frame.fields         == gate_rx_frame.fields);
      assert (gold_rx_frame.beat           == gate_rx_frame.beat);
      assert (gold_ack.reply_valid         == gate_ack.reply_valid);
      assert (gold_ack.reply_ack           == gate_ack.reply_ack);
      assert (gold_ack.reply_nak           == gate_ack.reply_nak);
      assert (gold_ack.credit_valid        == gate_ack.credit_valid);
      assert (gold_ack.reply_credit        == gate_ack.reply_credit);
      assert (gold_ack.adv_ack             == gate_ack.adv_ack);
      assert (gold_ack.adv_nak             == gate_ack.adv_nak);
      assert (gold_ack.adv_credit          == gate_ack.adv_credit);
      assert (gold_cell_out.valid          == gate_cell_out.valid);
      assert (gold_cell_out.sop            == gate_cell_out.sop);
      assert (gold_cell_out.data           == gate_cell_out.data);
      assert (gold_events.frame_received   == gate_events.frame_received);
      assert (gold_events.crc_error        == gate_events.crc_error);
      assert (gold_events.frame_error      == gate_events.frame_error);
      assert (gold_events.seq_error        == gate_events.seq_error);
      assert (gold_events.duplicate        == gate_events.duplicate);
      assert (gold_events.nak_received     == gate_events.nak_received);
      assert (gold_events.stale_frame      == gate_events.stale_frame);
      assert (gold_events.cell_delivered   == gate_events.cell_delivered);
    end
  end

  // --------------------------------------------------------------------------
  // State equal but for the open flag after reset (strengthens the induction)
  // --------------------------------------------------------------------------
  // The mutant leaves reset with a frame open. The low rx_up of that cycle
  // cuts the frame short, and DOWN keeps the cut from being judged, so the
  // flag is clear in both copies one cycle later.
  always_comb begin
    if (step != 2'd0) begin
      assert (gold.down_q           == gate.down_q);
      assert (gold.beat_q           == gate.beat_q);
      assert (gold.stray_q          == gate.stray_q);
      assert (gold.crc_q            == gate.crc_q);
      assert (gold.side0_q          == gate.side0_q);
      assert (gold.side1_q          == gate.side1_q);
      assert (gold.expected_q       == gate.expected_q);
      assert (gold.nak_armed_q      == gate.nak_armed_q);
      assert (gold.nak_waiting_q    == gate.nak_waiting_q);
      assert (gold.reply_valid_q    == gate.reply_valid_q);
      assert (gold.credit_valid_q   == gate.credit_valid_q);
      assert (gold.reply_ack_q      == gate.reply_ack_q);
      assert (gold.reply_nak_q      == gate.reply_nak_q);
      assert (gold.reply_credit_q   == gate.reply_credit_q);
      assert (gold.head_q           == gate.head_q);
      assert (gold.tail_q           == gate.tail_q);
      assert (gold.held_q           == gate.held_q);
      assert (gold.credit_q         == gate.credit_q);
      assert (gold.read_slot_q      == gate.read_slot_q);
      assert (gold.read_beat_q      == gate.read_beat_q);
      assert (gold.ram_valid_q      == gate.ram_valid_q);
      assert (gold.ram_first_q      == gate.ram_first_q);
      assert (gold.ram_last_q       == gate.ram_last_q);
      assert (gold.out_valid_q      == gate.out_valid_q);
      assert (gold.out_sop_q        == gate.out_sop_q);
      assert (gold.out_last_q       == gate.out_last_q);
      assert (gold.out_data_q       == gate.out_data_q);
      assert (gold.frame_received_q == gate.frame_received_q);
      assert (gold.crc_error_q      == gate.crc_error_q);
      assert (gold.frame_error_q    == gate.frame_error_q);
      assert (gold.seq_error_q      == gate.seq_error_q);
      assert (gold.duplicate_q      == gate.duplicate_q);
      assert (gold.nak_received_q   == gate.nak_received_q);
      assert (gold.stale_frame_q    == gate.stale_frame_q);
      assert (gold.cell_delivered_q == gate.cell_delivered_q);
      if (!after_reset_q) begin
        assert (gold.frame_open_q == gate.frame_open_q);
      end
    end
  end

endmodule
