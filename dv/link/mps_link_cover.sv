// ============================================================================
// mps_link_cover.sv : cover points of the cell link testbench
// ============================================================================

module mps_link_cover
  import mps_link_tb_pkg::*;
#(
  parameter int RX_CREDITS = 128
) (
  input logic       clk,

  // Channel events, A to B and B to A
  input logic [1:0] fault_event,
  input logic [1:0] fault_kind[2],
  input logic [1:0] fault_nak,
  input logic [2:0] fault_action[2],
  input logic [1:0] nak_event,
  input logic [1:0] replay_event,
  input logic [1:0] commit_event,
  input logic [9:0] commit_seq[2],
  input logic [1:0] up_event,
  input logic [1:0] good_nak,

  // Cell ports, end A then end B
  input logic [1:0] cell_in_taken,
  input logic [1:0] cell_out_valid,
  input logic [1:0] cell_out_ready,
  input int         held[2],

  // Cause of the last restart of each end: 0 none, 1 reset, 2 disable,
  // 3 loss of rx_up, 4 restart of the peer
  input int         restart_cause[2],
  input int         timer_expiries
);

  localparam int NUM_POINTS  = 17;

  localparam string POINT_NAME[NUM_POINTS] = '{
    "cov_corrupt_idle", "cov_corrupt_data", "cov_corrupt_init", "cov_corrupt_nak",
    "cov_nak_sent", "cov_timer_expiry", "cov_replay_no_nak", "cov_rx_buffer_full",
    "cov_rewind_meets_cell", "cov_up_after_reset", "cov_up_after_disable",
    "cov_up_after_rx_up_loss", "cov_up_after_peer_restart", "cov_sequence_wrap",
    "cov_replay_full_buffer", "cov_fault_full_buffer", "cov_ready_toggle_full"
  };

  logic [NUM_POINTS-1:0] point;
  int                    hits[NUM_POINTS];
  logic [9:0]            last_commit[2];
  int                    since_nak[2];
  bit                    full_seen[2];

  initial begin
    hits        = '{default: 0};
    since_nak   = '{default: 1 << 20};
    last_commit = '{default: 10'h0};
    full_seen   = '{default: 1'b0};
  end

  function automatic bit corrupted(input int direction, input logic [1:0] kind, input bit nak);
    return fault_event[direction] && fault_action[direction] == 3'(ACT_CORRUPT)
           && fault_kind[direction] == kind && fault_nak[direction] == nak;
  endfunction

  // Receive buffer of end e full: the core stalled with R cells held
  function automatic bit full(input int e);
    return held[e] >= RX_CREDITS && cell_out_valid[e] && !cell_out_ready[e];
  endfunction

  always_comb begin
    point[0]  = corrupted(0, KIND_IDLE, 1'b0) || corrupted(1, KIND_IDLE, 1'b0);
    point[1]  = corrupted(0, KIND_DATA, 1'b0) || corrupted(1, KIND_DATA, 1'b0);
    point[2]  = corrupted(0, KIND_INIT, 1'b0) || corrupted(1, KIND_INIT, 1'b0);
    point[3]  = corrupted(0, KIND_IDLE, 1'b1) || corrupted(1, KIND_IDLE, 1'b1)
                || corrupted(0, KIND_DATA, 1'b1) || corrupted(1, KIND_DATA, 1'b1);
    point[4]  = |nak_event;
    point[5]  = timer_expiries > 0;
    // A replay from an end that has had no good NAK for 4,096 cycles
    point[6]  = (replay_event[0] && since_nak[0] > 4096) || (replay_event[1] && since_nak[1] > 4096);
    point[7]  = full(0) || full(1);
    // Replay frame leaves end A (B) while its core hands in a beat
    point[8]  = (replay_event[0] && cell_in_taken[0]) || (replay_event[1] && cell_in_taken[1]);
    point[9]  = (up_event[0] && restart_cause[0] == 1) || (up_event[1] && restart_cause[1] == 1);
    point[10] = (up_event[0] && restart_cause[0] == 2) || (up_event[1] && restart_cause[1] == 2);
    point[11] = (up_event[0] && restart_cause[0] == 3) || (up_event[1] && restart_cause[1] == 3);
    point[12] = (up_event[0] && restart_cause[0] == 4) || (up_event[1] && restart_cause[1] == 4);
    point[13] = (commit_event[0] && commit_seq[0] == 10'd0 && last_commit[0] == 10'd1023)
                || (commit_event[1] && commit_seq[1] == 10'd0 && last_commit[1] == 10'd1023);
    // Replays toward a full receive buffer, A to B reaches end B
    point[14] = (replay_event[0] && full_seen[1]) || (replay_event[1] && full_seen[0]);
    point[15] = fault_event[0] && fault_action[0] >= 3'd2 && full_seen[1];
    point[16] = (held[1] >= RX_CREDITS && cell_out_valid[1] && cell_out_ready[1])
                || (held[0] >= RX_CREDITS && cell_out_valid[0] && cell_out_ready[0]);
  end

  always @(posedge clk) begin
    for (int i = 0; i < NUM_POINTS; i++) if (point[i]) hits[i]++;
    for (int d = 0; d < 2; d++) begin
      if (commit_event[d]) last_commit[d] <= commit_seq[d];
      since_nak[d] <= good_nak[d] ? 0 : since_nak[d] + 1;
      full_seen[d] <= held[d] >= RX_CREDITS;
    end
  end

  // --------------------------------------------------------------------------
  // Cover properties
  // --------------------------------------------------------------------------
  cov_corrupt_idle:          cover property (@(posedge clk) point[0]);
  cov_corrupt_data:          cover property (@(posedge clk) point[1]);
  cov_corrupt_init:          cover property (@(posedge clk) point[2]);
  cov_corrupt_nak:           cover property (@(posedge clk) point[3]);
  cov_nak_sent:              cover property (@(posedge clk) point[4]);
  cov_timer_expiry:          cover property (@(posedge clk) point[5]);
  cov_replay_no_nak:         cover property (@(posedge clk) point[6]);
  cov_rx_buffer_full:        cover property (@(posedge clk) point[7]);
  cov_rewind_meets_cell:     cover property (@(posedge clk) point[8]);
  cov_up_after_reset:        cover property (@(posedge clk) point[9]);
  cov_up_after_disable:      cover property (@(posedge clk) point[10]);
  cov_up_after_rx_up_loss:   cover property (@(posedge clk) point[11]);
  cov_up_after_peer_restart: cover property (@(posedge clk) point[12]);
  cov_sequence_wrap:         cover property (@(posedge clk) point[13]);
  cov_replay_full_buffer:    cover property (@(posedge clk) point[14]);
  cov_fault_full_buffer:     cover property (@(posedge clk) point[15]);
  cov_ready_toggle_full:     cover property (@(posedge clk) point[16]);

  function automatic void report();
    string text;
    text = "cover:";
    for (int i = 0; i < NUM_POINTS; i++) text = {text, $sformatf(" %s=%0d", POINT_NAME[i], hits[i])};
    $display("%s", text);
  endfunction

endmodule
