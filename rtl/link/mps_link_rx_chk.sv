// ============================================================================
// mps_link_rx_chk.sv : assertions of the link receiver
// ============================================================================

module mps_link_rx_chk
  import mps_link_pkg::*;
#(
  parameter  int RX_CREDITS = 128,
  parameter  int SEQ_BITS   = LINK_SEQ_W,
  localparam int SLOT_W     = $clog2(RX_CREDITS + 1),
  localparam int HELD_W     = $clog2(RX_CREDITS + 2)
) (
  input logic clk,
  input logic rst_n,
  input logic enter_init,

  // Frame judgement
  input logic frame_good,
  input logic crc_bad,
  input logic kind_bad,
  input logic cut_short,
  input logic stray_first,
  input logic commit,

  // Receive buffer
  input logic [HELD_W-1:0] held,
  input logic [SLOT_W-1:0] head,
  input logic [SLOT_W-1:0] tail,
  input logic              ram_wen,
  input logic [SLOT_W-1:0] write_slot,
  input logic              ram_ren,
  input logic [SLOT_W-1:0] read_slot,
  input logic              deliver,

  // Sequence, NAK and credits
  input logic [     SEQ_BITS-1:0] expected,
  input logic                     nak_armed,
  input logic                     adv_nak,
  input logic                     nak_sent,
  input logic [LINK_CREDIT_W-1:0] adv_credit,
  input logic                     reply_valid,
  input logic                     credit_valid,

  // Cell output
  input logic                   cell_out_valid,
  input logic                   cell_out_ready,
  input logic                   cell_out_sop,
  input logic [LINK_DATA_W-1:0] cell_out_data
);

  localparam int SLOTS = RX_CREDITS + 1;

  // Ring distances from the head
  int tail_distance;
  int write_distance;
  int read_distance;

  function automatic int from_head(input logic [SLOT_W-1:0] slot, input logic [SLOT_W-1:0] first);
    if (slot >= first) begin
      return int'(slot) - int'(first);
    end
    return int'(slot) + SLOTS - int'(first);
  endfunction

  assign tail_distance  = from_head(tail, head);
  assign write_distance = from_head(write_slot, head);
  assign read_distance  = from_head(read_slot, head);

  // --------------------------------------------------------------------------
  // Frame judgement
  // --------------------------------------------------------------------------
  a_one_judgement :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
    {frame_good, crc_bad, kind_bad, cut_short, stray_first}
  ))
  else $error("more than one frame outcome in a cycle");

  a_commit_good :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> frame_good)
  else $error("commit without a good frame");

  // --------------------------------------------------------------------------
  // Receive buffer
  // --------------------------------------------------------------------------
  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held <= HELD_W'(RX_CREDITS))
  else $error("%0d cells held against %0d credits", held, RX_CREDITS);

  a_ring_count :
  assert property (@(posedge clk) disable iff (!rst_n) tail_distance == int'(held))
  else $error("write slot %0d is not %0d slots past head %0d", tail, held, head);

  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) ram_wen |-> (write_distance >= int'(held)))
  else $error("beat written into slot %0d, which holds a committed cell", write_slot);

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) ram_ren |-> (read_distance < int'(held)))
  else $error("slot %0d read without a held cell", read_slot);

  a_deliver_held :
  assert property (@(posedge clk) disable iff (!rst_n) deliver |-> (held != '0))
  else $error("cell delivered with none held");

  // --------------------------------------------------------------------------
  // Cell output
  // --------------------------------------------------------------------------
  logic [LINK_BEAT_IDX_W-1:0] out_beat_q;
  logic                       out_fire;

  assign out_fire = cell_out_valid && cell_out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_beat_q <= '0;
    end else if (out_fire) begin
      out_beat_q <= out_beat_q + LINK_BEAT_IDX_W'(1);
    end
  end

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    cell_out_valid && !cell_out_ready |=>
      cell_out_valid && $stable(
    cell_out_sop
  ) && $stable(
    cell_out_data
  ))
  else $error("cell_out beat changed while stalled");

  // sop marks every eighth beat and no other, so every cell is eight beats
  a_out_sop :
  assert property (@(posedge clk) disable iff (!rst_n)
    cell_out_valid |-> (cell_out_sop == (out_beat_q == '0)))
  else $error("cell_out_sop %0b on beat %0d", cell_out_sop, out_beat_q);

  a_out_deliver :
  assert property (@(posedge clk) disable iff (!rst_n)
    deliver == (out_fire && (out_beat_q == LINK_BEAT_IDX_W'(LINK_BEATS - 1))))
  else $error("slot freed other than at beat 7 taken");

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    {cell_out_valid, adv_nak, reply_valid, credit_valid}
  ) && (!cell_out_valid || !$isunknown(
    cell_out_sop
  )))
  else $error("unknown receiver control");

  // --------------------------------------------------------------------------
  // Expected number and NAK
  // --------------------------------------------------------------------------
  a_expected_commit :
  assert property (@(posedge clk) disable iff (!rst_n) (expected != $past(
    expected
  )) |-> $past(
    commit || enter_init
  ))
  else $error("expected number moved without a commit");

  a_commit_step :
  assert property (@(posedge clk) disable iff (!rst_n) commit |=> (expected == $past(
    (enter_init ? '0 : expected) + SEQ_BITS'(1)
  )))
  else $error("commit did not advance the expected number by one");

  // NAKs sent for the current expected number, restarted with every new
  // number and every entry into INIT
  logic naks_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      naks_q <= 1'b0;
    end else if (enter_init || commit) begin
      naks_q <= 1'b0;
    end else if (nak_sent) begin
      naks_q <= 1'b1;
    end
  end

  a_nak_once :
  assert property (@(posedge clk) disable iff (!rst_n) nak_sent |-> !naks_q)
  else $error("second NAK for expected number %0d", expected);

  a_nak_sent_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) nak_sent |-> adv_nak)
  else $error("NAK sent with none waiting");

  a_nak_disarmed :
  assert property (@(posedge clk) disable iff (!rst_n) adv_nak |-> !nak_armed)
  else $error("NAK waiting while still armed");

  a_reply_credit :
  assert property (@(posedge clk) disable iff (!rst_n) reply_valid |-> credit_valid)
  else $error("handled frame without its credit count");

  // --------------------------------------------------------------------------
  // Credit count
  // --------------------------------------------------------------------------
  // The peer's first transmissions since this end entered INIT are not seen
  // here. Every one that commits takes a credit, so the count less the commits
  // since entering INIT must equal the free space, which is never negative.
  // In the first cycle of INIT the count sent is already the free space.
  logic [LINK_CREDIT_W-1:0] commits_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commits_q <= '0;
    end else if (enter_init) begin
      commits_q <= LINK_CREDIT_W'(commit);
    end else begin
      commits_q <= commits_q + LINK_CREDIT_W'(commit);
    end
  end

  a_credit_account :
  assert property (@(posedge clk) disable iff (!rst_n)
    (adv_credit - (enter_init ? '0 : commits_q)) ==
    (LINK_CREDIT_W'(RX_CREDITS) - LINK_CREDIT_W'(held)))
  else
    $error(
      "credit count %0d less %0d commits differs from free space %0d",
      adv_credit,
      commits_q,
      RX_CREDITS - int'(held)
    );

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  cov_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) held == HELD_W'(RX_CREDITS));

  cov_commit_deliver :
  cover property (@(posedge clk) disable iff (!rst_n) commit && deliver);

  cov_stray_run :
  cover property (@(posedge clk) disable iff (!rst_n) stray_first);

  cov_cut_short :
  cover property (@(posedge clk) disable iff (!rst_n) cut_short);

  cov_nak_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n) commit && adv_nak);

  cov_enter_init_held :
  cover property (@(posedge clk) disable iff (!rst_n) enter_init && (held != '0));

endmodule

bind mps_link_rx mps_link_rx_chk #(
  .RX_CREDITS(RX_CREDITS),
  .SEQ_BITS  (SEQ_BITS)
) u_mps_link_rx_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .enter_init    (link_state.enter_init),
  .frame_good    (frame_good),
  .crc_bad       (crc_bad),
  .kind_bad      (kind_bad),
  .cut_short     (cut_short),
  .stray_first   (stray_first),
  .commit        (commit),
  .held          (held_q),
  .head          (head_q),
  .tail          (tail_q),
  .ram_wen       (ram_wen),
  .write_slot    (ram_waddr[RAM_ADDR_W-1:LINK_BEAT_IDX_W]),
  .ram_ren       (ram_ren),
  .read_slot     (read_slot_q),
  .deliver       (deliver),
  .expected      (expected_q),
  .nak_armed     (nak_armed_q),
  .adv_nak       (ack.adv_nak),
  .nak_sent      (ack.nak_sent),
  .adv_credit    (ack.adv_credit),
  .reply_valid   (ack.reply_valid),
  .credit_valid  (ack.credit_valid),
  .cell_out_valid(cell_out.valid),
  .cell_out_ready(cell_out.ready),
  .cell_out_sop  (cell_out.sop),
  .cell_out_data (cell_out.data)
);
