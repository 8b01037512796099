// ============================================================================
// miter_m57.sv : link transmitter against its M57 mutant
// ============================================================================

// Both copies of the transmitter run at their smallest size on the same
// inputs, and every input is free in every cycle.
module miter_m57
  import mps_link_pkg::*;
#(
  parameter int REPLAY_CELLS = 4,
  parameter int SEQ_BITS     = 3
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic                    enable,
  input logic [LINK_TIMER_W-1:0] replay_timer,
  input logic [LINK_LIMIT_W-1:0] retry_limit,
  input logic [LINK_TIMER_W-1:0] loss_time,
  input logic [LINK_TIMER_W-1:0] holdoff,
  input link_state_t             state,
  input logic                    epoch,
  input logic                    peer_epoch,
  input logic                    seen,
  input logic                    enter_init,
  input logic                    leave_active,
  input logic                    cell_valid,
  input logic                    cell_sop,
  input logic [ LINK_DATA_W-1:0] cell_data,
  input logic                    phy_tx_ready,
  input logic                    reply_valid,
  input link_seq_t               reply_ack,
  input logic                    reply_nak,
  input logic                    credit_valid,
  input link_credit_t            reply_credit,
  input link_seq_t               adv_ack,
  input logic                    adv_nak,
  input link_credit_t            adv_credit,
  input logic [ LINK_DATA_W-1:0] ram_rdata
);

  // --------------------------------------------------------------------------
  // Shared configuration and link state
  // --------------------------------------------------------------------------
  mps_link_cfg_if   cfg ();
  mps_link_state_if link_state ();

  assign cfg.enable              = enable;
  assign cfg.replay_timer        = replay_timer;
  assign cfg.retry_limit         = retry_limit;
  assign cfg.loss_time           = loss_time;
  assign cfg.holdoff             = holdoff;

  assign link_state.state        = state;
  assign link_state.epoch        = epoch;
  assign link_state.peer_epoch   = peer_epoch;
  assign link_state.seen         = seen;
  assign link_state.enter_init   = enter_init;
  assign link_state.leave_active = leave_active;

  // --------------------------------------------------------------------------
  // Both copies on the same inputs
  // --------------------------------------------------------------------------
  mps_link_cell_if  gold_cell_in ();
  mps_link_beat_if  gold_phy_tx ();
  mps_link_ack_if   gold_ack ();
  mps_link_event_if gold_events ();

  mps_link_cell_if  gate_cell_in ();
  mps_link_beat_if  gate_phy_tx ();
  mps_link_ack_if   gate_ack ();
  mps_link_event_if gate_events ();

  assign gold_cell_in.valid    = cell_valid;
  assign gold_cell_in.sop      = cell_sop;
  assign gold_cell_in.data     = cell_data;
  assign gold_phy_tx.ready     = phy_tx_ready;
  assign gold_ack.reply_valid  = reply_valid;
  assign gold_ack.reply_ack    = reply_ack;
  assign gold_ack.reply_nak    = reply_nak;
  assign gold_ack.credit_valid = credit_valid;
  assign gold_ack.reply_credit = reply_credit;
  assign gold_ack.adv_ack      = adv_ack;
  assign gold_ack.adv_nak      = adv_nak;
  assign gold_ack.adv_credit   = adv_credit;

  assign gate_cell_in.valid    = cell_valid;
  assign gate_cell_in.sop      = cell_sop;
  assign gate_cell_in.data     = cell_data;
  assign gate_phy_tx.ready     = phy_tx_ready;
  assign gate_ack.reply_valid  = reply_valid;
  assign gate_ack.reply_ack    = reply_ack;
  assign gate_ack.reply_nak    = reply_nak;
  assign gate_ack.credit_valid = credit_valid;
  assign gate_ack.reply_credit = reply_credit;
  assign gate_ack.adv_ack      = adv_ack;
  assign gate_ack.adv_nak      = adv_nak;
  assign gate_ack.adv_credit   = adv_credit;

  mps_link_tx #(
    .REPLAY_CELLS(REPLAY_CELLS),
    .SEQ_BITS    (SEQ_BITS)
  ) gold (
    .clk       (clk),
    .rst_n     (rst_n),
    .cfg       (cfg),
    .link_state(link_state),
    .cell_in   (gold_cell_in),
    .phy_tx    (gold_phy_tx),
    .ack       (gold_ack),
    .events    (gold_events)
  );

  mps_link_tx_mutant #(
    .REPLAY_CELLS(REPLAY_CELLS),
    .SEQ_BITS    (SEQ_BITS)
  ) gate (
    .clk       (clk),
    .rst_n     (rst_n),
    .cfg       (cfg),
    .link_state(link_state),
    .cell_in   (gate_cell_in),
    .phy_tx    (gate_phy_tx),
    .ack       (gate_ack),
    .events    (gate_events)
  );

  // --------------------------------------------------------------------------
  // Common start
  // --------------------------------------------------------------------------
  // Reset is held in the first cycle, and the output data register, the only
  // flop without reset, is made equal in the cycle after it.
  logic [1:0] step = 2'd0;

  always_ff @(posedge clk) begin
    if (step != 2'd2) begin
      step <= step + 2'd1;
    end
  end

  always_comb begin
    if (step == 2'd0) begin
      assume (!rst_n);
    end
    if (step == 2'd1) begin
      assume (gold.out_data_q == gate.out_data_q);
    end
  end

  // --------------------------------------------------------------------------
  // Replay buffer cut
  // --------------------------------------------------------------------------
  assign gold.u_replay_ram.read_data = ram_rdata;
  assign gate.u_replay_ram.read_data = ram_rdata;

  always_comb begin
    if (step != 2'd0) begin
      assert (gold.u_replay_ram.wen == gate.u_replay_ram.wen);
      assert (gold.u_replay_ram.ren == gate.u_replay_ram.ren);
      if (gold.u_replay_ram.wen) begin
        assert (gold.u_replay_ram.waddr == gate.u_replay_ram.waddr);
        assert (gold.u_replay_ram.wdata == gate.u_replay_ram.wdata);
      end
      if (gold.u_replay_ram.ren) begin
        assert (gold.u_replay_ram.raddr == gate.u_replay_ram.raddr);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Every output equal in every cycle
  // --------------------------------------------------------------------------
  always_comb begin
    if (step != 2'd0) begin
      assert (gold_cell_in.ready         == gate_cell_in.ready);
      assert (gold_phy_tx.valid          == gate_phy_tx.valid);
      assert (gold_phy_tx.start          == gate_phy_tx.start);
      assert (gold_phy_tx.data           == gate_phy_tx.data);
      assert (gold_phy_tx.side           == gate_phy_tx.side);
      assert (gold_ack.nak_sent          == gate_ack.nak_sent);
      assert (gold_events.frame_sent     == gate_events.frame_sent);
      assert (gold_events.data_sent      == gate_events.data_sent);
      assert (gold_events.data_replayed  == gate_events.data_replayed);
      assert (gold_events.nak_sent       == gate_events.nak_sent);
      assert (gold_events.timer_expiry   == gate_events.timer_expiry);
      assert (gold_events.cell_accepted  == gate_events.cell_accepted);
      assert (gold_events.discard_valid  == gate_events.discard_valid);
      assert (gold_events.discard_count  == gate_events.discard_count);
      assert (gold_events.retry_error    == gate_events.retry_error);
      assert (gold_events.retry_over     == gate_events.retry_over);
      assert (gold_events.cell_error     == gate_events.cell_error);
    end
  end

  // --------------------------------------------------------------------------
  // State equal but for a stopped timer (strengthens the induction)
  // --------------------------------------------------------------------------
  // The mutant stops the timer at all ones. A stopped timer is read only by
  // the expiry, which needs the timer running, and every start loads it.
  always_comb begin
    if (step != 2'd0) begin
      assert (gold.una_q            == gate.una_q);
      assert (gold.rd_q             == gate.rd_q);
      assert (gold.nxt_q            == gate.nxt_q);
      assert (gold.fill_q           == gate.fill_q);
      assert (gold.sent_q           == gate.sent_q);
      assert (gold.credit_q         == gate.credit_q);
      assert (gold.rewind_pending_q == gate.rewind_pending_q);
      assert (gold.replay_held_q    == gate.replay_held_q);
      assert (gold.timer_running_q  == gate.timer_running_q);
      assert (gold.retry_count_q    == gate.retry_count_q);
      assert (gold.retry_over_q     == gate.retry_over_q);
      assert (gold.in_beat_q        == gate.in_beat_q);
      assert (gold.in_drop_q        == gate.in_drop_q);
      assert (gold.in_ready_q       == gate.in_ready_q);
      assert (gold.read_valid_q     == gate.read_valid_q);
      assert (gold.read_kind_q      == gate.read_kind_q);
      assert (gold.read_slot_q      == gate.read_slot_q);
      assert (gold.read_beat_q      == gate.read_beat_q);
      assert (gold.read_fields_q    == gate.read_fields_q);
      assert (gold.data_valid_q     == gate.data_valid_q);
      assert (gold.data_cell_q      == gate.data_cell_q);
      assert (gold.data_beat_q      == gate.data_beat_q);
      assert (gold.data_side_q      == gate.data_side_q);
      assert (gold.out_valid_q      == gate.out_valid_q);
      assert (gold.out_start_q      == gate.out_start_q);
      assert (gold.out_end_q        == gate.out_end_q);
      assert (gold.out_data_q       == gate.out_data_q);
      assert (gold.out_side_q       == gate.out_side_q);
      assert (gold.crc_q            == gate.crc_q);
      if (gold.timer_running_q) begin
        assert (gold.timer_q == gate.timer_q);
      end
    end
  end

endmodule
