// ============================================================================
// fv_link.sv : two cell link ends joined by lossy channels
// ============================================================================

module fv_link
  import fv_link_pkg::*;
#(
  parameter int REPLAY_CELLS = 4,
  parameter int RX_CREDITS   = 4,
  parameter int SEQ_BITS     = 3,
  parameter bit PHY_STALLS   = 1'b1,
  parameter bit SINK_STALLS  = 1'b1,
  parameter bit SOURCE_GAPS  = 1'b1,
  parameter bit DATA_ERRORS  = 1'b1,
  parameter bit CRC_CHECK    = 1'b1,
  parameter bit SCRIPTED     = 1'b0,
  parameter bit DEEP_COVERS  = 1'b0
) (
  input logic clk,

  // --------------------------------------------------------------------------
  // Free choices of end A and of the channel from A to B
  // --------------------------------------------------------------------------
  input logic             a_offer,
  input logic [TAG_W-1:0] a_offer_tag,
  input logic             a_watch,
  input logic             a_cell_out_ready,
  input logic             a_phy_tx_ready,
  input logic             ab_drop,
  input logic             ab_flip,
  input logic             ab_flip_start,
  input logic [      5:0] ab_flip_select,

  // --------------------------------------------------------------------------
  // Free choices of end B and of the channel from B to A
  // --------------------------------------------------------------------------
  input logic             b_offer,
  input logic [TAG_W-1:0] b_offer_tag,
  input logic             b_watch,
  input logic             b_cell_out_ready,
  input logic             b_phy_tx_ready,
  input logic             ba_drop,
  input logic             ba_flip,
  input logic             ba_flip_start,
  input logic [      5:0] ba_flip_select,

  // --------------------------------------------------------------------------
  // Free choices of the scripted channel, taken in reset
  // --------------------------------------------------------------------------
  input logic [      4:0] script_frame_in,
  input logic [      1:0] script_error_in
);

  // --------------------------------------------------------------------------
  // Register reset values
  // --------------------------------------------------------------------------
  // The replay timer is at its smallest period, which exceeds the round trip
  // of the zero-delay channel, so an expiry comes only after a loss or a
  // stall. The loss time lies beyond every proof depth, so the
  // peer is never taken as lost and no link reset can discard a cell. Both
  // ends leave reset together with empty channels, so no frame of an older
  // link-up period exists and a short hold-off protects nothing that a long
  // one would. The two hold-offs differ to let the ends enter INIT apart.
  localparam logic [15:0] REPLAY_TIMER = 16'd64;
  localparam logic [15:0] LOSS_TIME    = 16'hFFFF;
  localparam logic [15:0] HOLDOFF_A    = 16'd2;
  localparam logic [15:0] HOLDOFF_B    = 16'd5;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  logic [1:0] reset_count = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (reset_count != 2'd3) begin
      reset_count <= reset_count + 2'd1;
    end
  end

  assign rst_n = reset_count == 2'd3;

  // --------------------------------------------------------------------------
  // Environment options
  // --------------------------------------------------------------------------
  // An option turned off fixes that choice (always ready, always offering),
  // which lets a run reach deeper
  logic a_tx_ready;
  logic b_tx_ready;
  logic a_out_ready;
  logic b_out_ready;
  logic a_offer_cell;
  logic b_offer_cell;

  assign a_tx_ready   = a_phy_tx_ready || !PHY_STALLS;
  assign b_tx_ready   = b_phy_tx_ready || !PHY_STALLS;
  assign a_out_ready  = a_cell_out_ready || !SINK_STALLS;
  assign b_out_ready  = b_cell_out_ready || !SINK_STALLS;
  assign a_offer_cell = a_offer || !SOURCE_GAPS;
  assign b_offer_cell = b_offer || !SOURCE_GAPS;

  // --------------------------------------------------------------------------
  // Link ends
  // --------------------------------------------------------------------------
  logic              a_cell_in_valid;
  logic              a_cell_in_ready;
  logic              a_cell_in_sop;
  logic [DATA_W-1:0] a_cell_in_data;
  logic              a_cell_out_valid;
  logic              a_cell_out_sop;
  logic [DATA_W-1:0] a_cell_out_data;
  logic              a_phy_tx_valid;
  logic              a_phy_tx_start;
  logic [DATA_W-1:0] a_phy_tx_data;
  logic [SIDE_W-1:0] a_phy_tx_side;
  logic              a_phy_rx_valid;
  logic              a_phy_rx_start;
  logic [DATA_W-1:0] a_phy_rx_data;
  logic [SIDE_W-1:0] a_phy_rx_side;
  logic [      31:0] a_prdata;
  logic              a_pready;
  logic              a_pslverr;
  logic              a_irq;

  logic              b_cell_in_valid;
  logic              b_cell_in_ready;
  logic              b_cell_in_sop;
  logic [DATA_W-1:0] b_cell_in_data;
  logic              b_cell_out_valid;
  logic              b_cell_out_sop;
  logic [DATA_W-1:0] b_cell_out_data;
  logic              b_phy_tx_valid;
  logic              b_phy_tx_start;
  logic [DATA_W-1:0] b_phy_tx_data;
  logic [SIDE_W-1:0] b_phy_tx_side;
  logic              b_phy_rx_valid;
  logic              b_phy_rx_start;
  logic [DATA_W-1:0] b_phy_rx_data;
  logic [SIDE_W-1:0] b_phy_rx_side;
  logic [      31:0] b_prdata;
  logic              b_pready;
  logic              b_pslverr;
  logic              b_irq;

  mps_link #(
    .REPLAY_CELLS      (REPLAY_CELLS),
    .RX_CREDITS        (RX_CREDITS),
    .SEQ_BITS          (SEQ_BITS),
    .REPLAY_TIMER_RESET(REPLAY_TIMER),
    .LOSS_TIME_RESET   (LOSS_TIME),
    .HOLDOFF_RESET     (HOLDOFF_A)
  ) u_link_a (
    .clk           (clk),
    .rst_n         (rst_n),
    .cell_in_valid (a_cell_in_valid),
    .cell_in_ready (a_cell_in_ready),
    .cell_in_sop   (a_cell_in_sop),
    .cell_in_data  (a_cell_in_data),
    .cell_out_valid(a_cell_out_valid),
    .cell_out_ready(a_out_ready),
    .cell_out_sop  (a_cell_out_sop),
    .cell_out_data (a_cell_out_data),
    .phy_tx_valid  (a_phy_tx_valid),
    .phy_tx_ready  (a_tx_ready),
    .phy_tx_start  (a_phy_tx_start),
    .phy_tx_data   (a_phy_tx_data),
    .phy_tx_side   (a_phy_tx_side),
    .phy_rx_valid  (a_phy_rx_valid),
    .phy_rx_start  (a_phy_rx_start),
    .phy_rx_data   (a_phy_rx_data),
    .phy_rx_side   (a_phy_rx_side),
    .phy_rx_up     (1'b1),
    .psel          (1'b0),
    .penable       (1'b0),
    .pwrite        (1'b0),
    .paddr         ('0),
    .pwdata        ('0),
    .pstrb         ('0),
    .pprot         ('0),
    .prdata        (a_prdata),
    .pready        (a_pready),
    .pslverr       (a_pslverr),
    .irq           (a_irq)
  );

  mps_link #(
    .REPLAY_CELLS      (REPLAY_CELLS),
    .RX_CREDITS        (RX_CREDITS),
    .SEQ_BITS          (SEQ_BITS),
    .REPLAY_TIMER_RESET(REPLAY_TIMER),
    .LOSS_TIME_RESET   (LOSS_TIME),
    .HOLDOFF_RESET     (HOLDOFF_B)
  ) u_link_b (
    .clk           (clk),
    .rst_n         (rst_n),
    .cell_in_valid (b_cell_in_valid),
    .cell_in_ready (b_cell_in_ready),
    .cell_in_sop   (b_cell_in_sop),
    .cell_in_data  (b_cell_in_data),
    .cell_out_valid(b_cell_out_valid),
    .cell_out_ready(b_out_ready),
    .cell_out_sop  (b_cell_out_sop),
    .cell_out_data (b_cell_out_data),
    .phy_tx_valid  (b_phy_tx_valid),
    .phy_tx_ready  (b_tx_ready),
    .phy_tx_start  (b_phy_tx_start),
    .phy_tx_data   (b_phy_tx_data),
    .phy_tx_side   (b_phy_tx_side),
    .phy_rx_valid  (b_phy_rx_valid),
    .phy_rx_start  (b_phy_rx_start),
    .phy_rx_data   (b_phy_rx_data),
    .phy_rx_side   (b_phy_rx_side),
    .phy_rx_up     (1'b1),
    .psel          (1'b0),
    .penable       (1'b0),
    .pwrite        (1'b0),
    .paddr         ('0),
    .pwdata        ('0),
    .pstrb         ('0),
    .pprot         ('0),
    .prdata        (b_prdata),
    .pready        (b_pready),
    .pslverr       (b_pslverr),
    .irq           (b_irq)
  );

  // --------------------------------------------------------------------------
  // Scripted channel for the covers
  // --------------------------------------------------------------------------
  // The covers run far faster with no free input in any cycle. The channel
  // from A then makes one error in one frame, both picked by free constants:
  // a failed CRC, a frame cut after beat 3, or a start flag lost on beat 0.
  // Both are taken from the inputs in reset and then held. Tags are zero and
  // every other choice is fixed.
  localparam logic [1:0] SCRIPT_CRC      = 2'd0;
  localparam logic [1:0] SCRIPT_TRUNCATE = 2'd1;
  localparam logic [1:0] SCRIPT_STRAY    = 2'd2;

  logic [       4:0] script_frame;
  logic [       1:0] script_error;
  logic [       4:0] a_frames_q;
  logic [BEAT_W-1:0] ab_beat;
  logic [       4:0] ab_frame;
  logic              script_hit;
  logic              ab_drop_in;
  logic              ab_flip_in;
  logic              ab_flip_start_in;
  logic [       5:0] ab_flip_select_in;
  logic              ba_drop_in;
  logic              ba_flip_in;
  logic              ba_flip_start_in;
  logic              a_watch_in;
  logic              b_watch_in;
  logic [ TAG_W-1:0] a_tag_in;
  logic [ TAG_W-1:0] b_tag_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      script_frame <= script_frame_in;
      script_error <= script_error_in;
      a_frames_q   <= '0;
    end else if (a_phy_tx_valid && a_tx_ready && a_phy_tx_start && a_frames_q != '1) begin
      a_frames_q <= a_frames_q + 5'd1;
    end
  end

  assign ab_frame   = (ab_beat == '0) ? a_frames_q : a_frames_q - 5'd1;
  assign script_hit = SCRIPTED && ab_frame == script_frame;

  always_comb begin
    if (SCRIPTED) begin
      ab_drop_in        = script_hit && script_error == SCRIPT_TRUNCATE && ab_beat == 3'd4;
      ab_flip_in        = script_hit && (script_error == SCRIPT_CRC
                                         || (script_error == SCRIPT_STRAY && ab_beat == '0));
      ab_flip_start_in  = script_error == SCRIPT_STRAY;
      ab_flip_select_in = '0;
      ba_drop_in        = 1'b0;
      ba_flip_in        = 1'b0;
      ba_flip_start_in  = 1'b0;
      a_watch_in        = 1'b0;
      b_watch_in        = 1'b0;
      a_tag_in          = '0;
      b_tag_in          = '0;
    end else begin
      ab_drop_in        = ab_drop;
      ab_flip_in        = ab_flip;
      ab_flip_start_in  = ab_flip_start;
      ab_flip_select_in = ab_flip_select;
      ba_drop_in        = ba_drop;
      ba_flip_in        = ba_flip;
      ba_flip_start_in  = ba_flip_start;
      a_watch_in        = a_watch;
      b_watch_in        = b_watch;
      a_tag_in          = a_offer_tag;
      b_tag_in          = b_offer_tag;
    end
  end

  // --------------------------------------------------------------------------
  // Directions
  // --------------------------------------------------------------------------
  logic       ab_active;
  logic       ab_nak;
  logic       ab_replay;
  logic [7:0] ab_cells;
  logic       ab_stray;
  logic       ab_truncate;
  logic       ba_active;
  logic       ba_nak;
  logic       ba_replay;
  logic [7:0] ba_cells;
  logic       ba_stray;
  logic       ba_truncate;

  fv_link_flow #(
    .REPLAY_CELLS(REPLAY_CELLS),
    .RX_CREDITS  (RX_CREDITS),
    .SEQ_BITS    (SEQ_BITS),
    .DATA_ERRORS (DATA_ERRORS),
    .CRC_CHECK   (CRC_CHECK)
  ) u_flow_ab (
    .clk               (clk),
    .rst_n             (rst_n),
    .offer             (a_offer_cell),
    .offer_tag         (a_tag_in),
    .watch             (a_watch_in),
    .drop              (ab_drop_in),
    .flip              (ab_flip_in),
    .flip_start        (ab_flip_start_in),
    .flip_select       (ab_flip_select_in),
    .cell_in_valid     (a_cell_in_valid),
    .cell_in_ready     (a_cell_in_ready),
    .cell_in_sop       (a_cell_in_sop),
    .cell_in_data      (a_cell_in_data),
    .phy_tx_valid      (a_phy_tx_valid),
    .phy_tx_ready      (a_tx_ready),
    .phy_tx_start      (a_phy_tx_start),
    .phy_tx_data       (a_phy_tx_data),
    .phy_tx_side       (a_phy_tx_side),
    .phy_rx_valid      (b_phy_rx_valid),
    .phy_rx_start      (b_phy_rx_start),
    .phy_rx_data       (b_phy_rx_data),
    .phy_rx_side       (b_phy_rx_side),
    .cell_out_valid    (b_cell_out_valid),
    .cell_out_ready    (b_out_ready),
    .cell_out_sop      (b_cell_out_sop),
    .cell_out_data     (b_cell_out_data),
    .active_seen       (ab_active),
    .nak_seen          (ab_nak),
    .replay_after_error(ab_replay),
    .cells_delivered   (ab_cells),
    .stray_seen        (ab_stray),
    .truncate_seen     (ab_truncate),
    .tx_beat           (ab_beat)
  );

  fv_link_flow #(
    .REPLAY_CELLS(REPLAY_CELLS),
    .RX_CREDITS  (RX_CREDITS),
    .SEQ_BITS    (SEQ_BITS),
    .DATA_ERRORS (DATA_ERRORS),
    .CRC_CHECK   (CRC_CHECK)
  ) u_flow_ba (
    .clk               (clk),
    .rst_n             (rst_n),
    .offer             (b_offer_cell),
    .offer_tag         (b_tag_in),
    .watch             (b_watch_in),
    .drop              (ba_drop_in),
    .flip              (ba_flip_in),
    .flip_start        (ba_flip_start_in),
    .flip_select       (ba_flip_select),
    .cell_in_valid     (b_cell_in_valid),
    .cell_in_ready     (b_cell_in_ready),
    .cell_in_sop       (b_cell_in_sop),
    .cell_in_data      (b_cell_in_data),
    .phy_tx_valid      (b_phy_tx_valid),
    .phy_tx_ready      (b_tx_ready),
    .phy_tx_start      (b_phy_tx_start),
    .phy_tx_data       (b_phy_tx_data),
    .phy_tx_side       (b_phy_tx_side),
    .phy_rx_valid      (a_phy_rx_valid),
    .phy_rx_start      (a_phy_rx_start),
    .phy_rx_data       (a_phy_rx_data),
    .phy_rx_side       (a_phy_rx_side),
    .cell_out_valid    (a_cell_out_valid),
    .cell_out_ready    (a_out_ready),
    .cell_out_sop      (a_cell_out_sop),
    .cell_out_data     (a_cell_out_data),
    .active_seen       (ba_active),
    .nak_seen          (ba_nak),
    .replay_after_error(ba_replay),
    .cells_delivered   (ba_cells),
    .stray_seen        (ba_stray),
    .truncate_seen     (ba_truncate),
    .tx_beat           ()
  );

  // --------------------------------------------------------------------------
  // Quiet register ports
  // --------------------------------------------------------------------------
  // No register is accessed, so the bus must stay idle and the interrupt low
  always_ff @(posedge clk) begin
    if (rst_n) begin
      apb_idle : assert (!a_pslverr && !b_pslverr && !a_irq && !b_irq);
    end
  end

  // --------------------------------------------------------------------------
  // Reach
  // --------------------------------------------------------------------------
  // Every event below is sticky, so a cover holds from its first step on.
  // The replay cover runs alone because it needs the most steps.
  if (!DEEP_COVERS) begin : g_reach
    always_ff @(posedge clk) begin
      if (rst_n) begin
        handshake_done : cover (ab_active && ba_active);
        nak_sent : cover (ba_nak);
        both_directions : cover (ab_cells != '0 && ba_cells != '0);
        stray_beats : cover (ab_stray && ab_cells != '0);
        truncated_frame : cover (ab_truncate && ab_cells != '0);
      end
    end
  end else begin : g_reach_deep
    always_ff @(posedge clk) begin
      if (rst_n) begin
        replay_after_corruption : cover (ab_replay && ab_cells != '0);
      end
    end
  end

endmodule
