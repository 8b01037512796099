// ============================================================================
// mps_link_tx_chk.sv : assertions of the link transmitter
// ============================================================================

module mps_link_tx_chk
  import mps_link_pkg::*;
#(
  parameter  int REPLAY_CELLS = 128,
  parameter  int SEQ_BITS     = LINK_SEQ_W,
  localparam int SLOT_W       = $clog2(REPLAY_CELLS)
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic                     link_down,
  input logic                     link_active,
  input logic                     link_reset,
  input logic                     step,
  input logic                     choose,
  input logic                     first_send,
  input logic                     start_replay,
  input logic                     advance,
  input logic                     expire,
  input logic                     nak,
  input logic                     nak_ignored,
  input logic                     rewind_pending,
  input logic                     cell_taken,
  input logic                     cell_realigned,
  input logic [     SEQ_BITS-1:0] una,
  input logic [     SEQ_BITS-1:0] rd,
  input logic [     SEQ_BITS-1:0] nxt,
  input logic [     SEQ_BITS-1:0] fill,
  input logic [LINK_CREDIT_W-1:0] sent,
  input logic [LINK_CREDIT_W-1:0] credit,
  input logic                     timer_running,
  input logic                     ram_wen,
  input logic [       SLOT_W-1:0] write_slot,
  input logic                     read_cell,
  input logic [       SLOT_W-1:0] read_slot,
  input logic                     cell_in_ready,
  input logic                     phy_valid,
  input logic                     phy_ready,
  input logic                     phy_start,
  input logic [  LINK_DATA_W-1:0] phy_data,
  input logic [  LINK_SIDE_W-1:0] phy_side
);

  typedef logic [SEQ_BITS-1:0] seq_t;

  localparam seq_t CAPACITY = seq_t'(REPLAY_CELLS);

  // --------------------------------------------------------------------------
  // Reference counts
  // --------------------------------------------------------------------------
  // First transmissions since the last link reset, and the beat of the frame
  // on the PHY, both counted here from the ports of the choice and the PHY.
  logic [  LINK_CREDIT_W-1:0] first_count_q;
  logic [LINK_BEAT_IDX_W-1:0] phy_beat_q;
  logic                       phy_fire;

  assign phy_fire = phy_valid && phy_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      first_count_q <= '0;
    end else if (first_send) begin
      first_count_q <= first_count_q + LINK_CREDIT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || link_down) begin
      phy_beat_q <= '0;
    end else if (phy_fire) begin
      phy_beat_q <= phy_beat_q + LINK_BEAT_IDX_W'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------
  seq_t rd_offset;
  seq_t nxt_offset;
  seq_t fill_offset;

  assign rd_offset   = rd - una;
  assign nxt_offset  = nxt - una;
  assign fill_offset = fill - una;

  a_pointer_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_offset <= nxt_offset) && (nxt_offset <= fill_offset) && (fill_offset <= CAPACITY))
  else $error("pointers out of order: una %0d rd %0d nxt %0d fill %0d", una, rd, nxt, fill);

  a_timer_running :
  assert property (@(posedge clk) disable iff (!rst_n) timer_running == (una != nxt))
  else $error("replay timer running %0d with una %0d nxt %0d", timer_running, una, nxt);

  // --------------------------------------------------------------------------
  // Replay in progress and ignored NAKs
  // --------------------------------------------------------------------------
  logic replaying_q;
  logic replaying_next;

  always_comb begin
    replaying_next = replaying_q;
    if (choose && link_active && start_replay) begin
      replaying_next = 1'b1;
    end else if (choose && link_active && (rd == nxt)) begin
      replaying_next = 1'b0;
    end
    if (advance) begin
      replaying_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || link_reset) begin
      replaying_q <= 1'b0;
    end else begin
      replaying_q <= replaying_next;
    end
  end

  a_nak_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
    nak_ignored == (nak && !advance && (rewind_pending || replaying_q)))
  else $error("NAK ignored %0d, rewind %0d, replay %0d", nak_ignored, rewind_pending, replaying_q);

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------
  a_first_send_credit :
  assert property (@(posedge clk) disable iff (!rst_n) first_send |-> (credit != first_count_q))
  else $error("first transmission without a credit");

  // R is at most 1,022, so a count one past the credit reads as 1,023 ahead
  a_credit_not_exceeded :
  assert property (@(posedge clk) disable iff (!rst_n) (credit - first_count_q) != '1)
  else $error("first transmissions past the credit count %0d", credit);

  a_sent_count :
  assert property (@(posedge clk) disable iff (!rst_n) sent == first_count_q)
  else $error("sent count %0d after %0d first transmissions", sent, first_count_q);

  a_replay_no_credit :
  assert property (@(posedge clk) disable iff (!rst_n) nxt == seq_t'(first_count_q))
  else $error("nxt %0d after %0d first transmissions", nxt, first_count_q);

  // --------------------------------------------------------------------------
  // Replay buffer writes
  // --------------------------------------------------------------------------
  // Slot s holds an unacknowledged cell when some number from una up to fill
  // maps to it.
  logic [SLOT_W-1:0] write_slot_offset;
  seq_t              write_offset;

  assign write_slot_offset = write_slot - una[SLOT_W-1:0];
  assign write_offset      = seq_t'(write_slot_offset);

  a_write_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ram_wen |-> (write_offset >= fill_offset))
  else $error("cell written into slot %0d of an unacknowledged cell", write_slot);

  a_write_not_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    ram_wen && read_cell |-> (write_slot != read_slot))
  else $error("cell written into slot %0d while it is read", write_slot);

  // --------------------------------------------------------------------------
  // PHY stream
  // --------------------------------------------------------------------------
  // A DOWN state cuts the frame under way, so the hold and the beat count
  // start again there.
  a_phy_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_valid && !phy_ready |=> link_down || (phy_valid && $stable(
    phy_start
  ) && $stable(
    phy_data
  ) && $stable(
    phy_side
  )))
  else $error("PHY beat changed while stalled");

  a_start_on_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n) phy_fire |-> (phy_start == (phy_beat_q == '0)))
  else $error("start flag %0d on frame beat %0d", phy_start, phy_beat_q);

  a_silent_down :
  assert property (@(posedge clk) disable iff (!rst_n) link_down |-> !phy_valid)
  else $error("beat sent in DOWN");

  a_frame_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    choose ##1 step [* 2] |=> link_down || (phy_valid && phy_start))
  else $error("beat 0 not on the PHY three cycles after its choice");

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !cell_in_ready)
  else $error("cell input ready in reset");

  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !phy_valid)
  else $error("PHY beat valid in reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    {phy_valid, cell_in_ready}
  ) && (!phy_valid || !$isunknown(
    {phy_start, phy_side}
  )))
  else $error("unknown PHY or cell input control");

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  cov_replay_meets_cell :
  cover property (@(posedge clk) disable iff (!rst_n) start_replay && cell_taken);

  cov_replay_meets_advance :
  cover property (@(posedge clk) disable iff (!rst_n) start_replay && advance);

  cov_expiry :
  cover property (@(posedge clk) disable iff (!rst_n) expire);

  cov_nak_ignored :
  cover property (@(posedge clk) disable iff (!rst_n) nak_ignored);

  cov_replay_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) fill_offset == CAPACITY);

  cov_no_credit :
  cover property (@(posedge clk) disable iff (!rst_n)
    choose && !link_down && (credit == sent) && (fill != nxt));

  cov_sop_realigned :
  cover property (@(posedge clk) disable iff (!rst_n) cell_realigned);

endmodule

bind mps_link_tx mps_link_tx_chk #(
  .REPLAY_CELLS(REPLAY_CELLS),
  .SEQ_BITS    (SEQ_BITS)
) u_mps_link_tx_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .link_down     (link_down),
  .link_active   (link_active),
  .link_reset    (link_reset),
  .step          (step),
  .choose        (choose),
  .first_send    (first_send),
  .start_replay  (start_replay),
  .advance       (advance),
  .expire        (expire),
  .nak           (nak),
  .nak_ignored   (nak_ignored),
  .rewind_pending(rewind_pending_q),
  .cell_taken    (in_taken),
  .cell_realigned(in_stray || in_restart),
  .una           (una_q),
  .rd            (rd_q),
  .nxt           (nxt_q),
  .fill          (fill_q),
  .sent          (sent_q),
  .credit        (credit_q),
  .timer_running (timer_running_q),
  .ram_wen       (ram_wen),
  .write_slot    (ram_waddr[ADDR_W-1:LINK_BEAT_IDX_W]),
  .read_cell     (read_valid_q && (read_kind_q == FRAME_DATA)),
  .read_slot     (read_slot_q),
  .cell_in_ready (cell_in.ready),
  .phy_valid     (phy_tx.valid),
  .phy_ready     (phy_tx.ready),
  .phy_start     (phy_tx.start),
  .phy_data      (phy_tx.data),
  .phy_side      (phy_tx.side)
);
