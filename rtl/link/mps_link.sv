// ============================================================================
// mps_link.sv : cell link end with link-level retry
// ============================================================================

module mps_link
  import mps_link_pkg::*;
#(
  parameter int REPLAY_CELLS = 128,
  parameter int RX_CREDITS   = 128,
  parameter int SEQ_BITS     = LINK_SEQ_W,

  // Reset values of three registers, lowered only by the proofs
  parameter logic [LINK_TIMER_W-1:0] REPLAY_TIMER_RESET = LINK_REPLAY_TIMER_RESET,
  parameter logic [LINK_TIMER_W-1:0] LOSS_TIME_RESET    = LINK_LOSS_TIME_RESET,
  parameter logic [LINK_TIMER_W-1:0] HOLDOFF_RESET      = LINK_HOLDOFF_RESET
) (
  input logic clk,
  input logic rst_n,

  // --------------------------------------------------------------------------
  // Cells from the core
  // --------------------------------------------------------------------------
  input  logic                   cell_in_valid,
  output logic                   cell_in_ready,
  input  logic                   cell_in_sop,
  input  logic [LINK_DATA_W-1:0] cell_in_data,

  // --------------------------------------------------------------------------
  // Cells to the core
  // --------------------------------------------------------------------------
  output logic                   cell_out_valid,
  input  logic                   cell_out_ready,
  output logic                   cell_out_sop,
  output logic [LINK_DATA_W-1:0] cell_out_data,

  // --------------------------------------------------------------------------
  // PHY transmit
  // --------------------------------------------------------------------------
  output logic                   phy_tx_valid,
  input  logic                   phy_tx_ready,
  output logic                   phy_tx_start,
  output logic [LINK_DATA_W-1:0] phy_tx_data,
  output logic [LINK_SIDE_W-1:0] phy_tx_side,

  // --------------------------------------------------------------------------
  // PHY receive
  // --------------------------------------------------------------------------
  input logic                   phy_rx_valid,
  input logic                   phy_rx_start,
  input logic [LINK_DATA_W-1:0] phy_rx_data,
  input logic [LINK_SIDE_W-1:0] phy_rx_side,
  input logic                   phy_rx_up,

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  input  logic                   psel,
  input  logic                   penable,
  input  logic                   pwrite,
  input  logic [LINK_ADDR_W-1:0] paddr,
  input  logic [           31:0] pwdata,
  input  logic [            3:0] pstrb,
  input  logic [            2:0] pprot,
  output logic [           31:0] prdata,
  output logic                   pready,
  output logic                   pslverr,
  output logic                   irq
);

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  logic rst_n_sync;

  mps_reset_sync u_reset_sync (
    .clk      (clk),
    .rst_n_in (rst_n),
    .rst_n_out(rst_n_sync)
  );

  // --------------------------------------------------------------------------
  // Interfaces between the units
  // --------------------------------------------------------------------------
  mps_link_cell_if  cell_in ();
  mps_link_cell_if  cell_out ();
  mps_link_beat_if  phy_tx ();
  mps_link_beat_if  phy_rx ();
  mps_link_state_if link_state ();
  mps_link_frame_if rx_frame ();
  mps_link_ack_if   ack ();
  mps_link_cfg_if   cfg ();
  mps_link_event_if events ();

  // --------------------------------------------------------------------------
  // Boundary
  // --------------------------------------------------------------------------
  assign cell_in.valid  = cell_in_valid;
  assign cell_in.sop    = cell_in_sop;
  assign cell_in.data   = cell_in_data;
  assign cell_in_ready  = cell_in.ready;

  assign cell_out_valid = cell_out.valid;
  assign cell_out_sop   = cell_out.sop;
  assign cell_out_data  = cell_out.data;
  assign cell_out.ready = cell_out_ready;

  assign phy_tx_valid   = phy_tx.valid;
  assign phy_tx_start   = phy_tx.start;
  assign phy_tx_data    = phy_tx.data;
  assign phy_tx_side    = phy_tx.side;
  assign phy_tx.ready   = phy_tx_ready;

  // Receive beats and rx_up are registered once
  logic                   rx_valid_q;
  logic                   rx_start_q;
  logic                   rx_up_q;
  logic [LINK_DATA_W-1:0] rx_data_q;
  logic [LINK_SIDE_W-1:0] rx_side_q;

  always_ff @(posedge clk) begin
    if (!rst_n_sync) begin
      rx_valid_q <= 1'b0;
      rx_start_q <= 1'b0;
      rx_up_q    <= 1'b0;
    end else begin
      rx_valid_q <= phy_rx_valid;
      rx_start_q <= phy_rx_start;
      rx_up_q    <= phy_rx_up;
    end
  end

  always_ff @(posedge clk) begin
    rx_data_q <= phy_rx_data;
    rx_side_q <= phy_rx_side;
  end

  assign phy_rx.valid = rx_valid_q;
  assign phy_rx.start = rx_start_q;
  assign phy_rx.data  = rx_data_q;
  assign phy_rx.side  = rx_side_q;

  // --------------------------------------------------------------------------
  // Units
  // --------------------------------------------------------------------------
  mps_link_tx #(
    .REPLAY_CELLS(REPLAY_CELLS),
    .SEQ_BITS    (SEQ_BITS)
  ) u_tx (
    .clk       (clk),
    .rst_n     (rst_n_sync),
    .cfg       (cfg),
    .link_state(link_state),
    .cell_in   (cell_in),
    .phy_tx    (phy_tx),
    .ack       (ack),
    .events    (events)
  );

  mps_link_rx #(
    .RX_CREDITS(RX_CREDITS),
    .SEQ_BITS  (SEQ_BITS)
  ) u_rx (
    .clk       (clk),
    .rst_n     (rst_n_sync),
    .link_state(link_state),
    .phy_rx    (phy_rx),
    .rx_up     (rx_up_q),
    .rx_frame  (rx_frame),
    .ack       (ack),
    .cell_out  (cell_out),
    .events    (events)
  );

  mps_link_init u_init (
    .clk       (clk),
    .rst_n     (rst_n_sync),
    .cfg       (cfg),
    .rx_up     (rx_up_q),
    .rx_frame  (rx_frame),
    .link_state(link_state),
    .events    (events)
  );

  mps_link_csr #(
    .REPLAY_CELLS      (REPLAY_CELLS),
    .RX_CREDITS        (RX_CREDITS),
    .REPLAY_TIMER_RESET(REPLAY_TIMER_RESET),
    .LOSS_TIME_RESET   (LOSS_TIME_RESET),
    .HOLDOFF_RESET     (HOLDOFF_RESET)
  ) u_csr (
    .clk       (clk),
    .rst_n     (rst_n_sync),
    .psel      (psel),
    .penable   (penable),
    .pwrite    (pwrite),
    .paddr     (paddr),
    .pwdata    (pwdata),
    .pstrb     (pstrb),
    .pprot     (pprot),
    .prdata    (prdata),
    .pready    (pready),
    .pslverr   (pslverr),
    .cfg       (cfg),
    .link_state(link_state),
    .rx_up     (rx_up_q),
    .events    (events),
    .irq       (irq)
  );

endmodule
