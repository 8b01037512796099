// ============================================================================
// mps_syn_link.sv : mps_link at chosen buffer sizes for synthesis
// ============================================================================

module mps_syn_link
  import mps_link_pkg::*;
#(
  parameter int REPLAY_CELLS = 128,
  parameter int RX_CREDITS   = 128
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   cell_in_valid,
  output logic                   cell_in_ready,
  input  logic                   cell_in_sop,
  input  logic [LINK_DATA_W-1:0] cell_in_data,
  output logic                   cell_out_valid,
  input  logic                   cell_out_ready,
  output logic                   cell_out_sop,
  output logic [LINK_DATA_W-1:0] cell_out_data,
  output logic                   phy_tx_valid,
  input  logic                   phy_tx_ready,
  output logic                   phy_tx_start,
  output logic [LINK_DATA_W-1:0] phy_tx_data,
  output logic [LINK_SIDE_W-1:0] phy_tx_side,
  input  logic                   phy_rx_valid,
  input  logic                   phy_rx_start,
  input  logic [LINK_DATA_W-1:0] phy_rx_data,
  input  logic [LINK_SIDE_W-1:0] phy_rx_side,
  input  logic                   phy_rx_up,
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

  mps_link #(
    .REPLAY_CELLS(REPLAY_CELLS),
    .RX_CREDITS  (RX_CREDITS)
  ) u_link (
    .clk           (clk),
    .rst_n         (rst_n),
    .cell_in_valid (cell_in_valid),
    .cell_in_ready (cell_in_ready),
    .cell_in_sop   (cell_in_sop),
    .cell_in_data  (cell_in_data),
    .cell_out_valid(cell_out_valid),
    .cell_out_ready(cell_out_ready),
    .cell_out_sop  (cell_out_sop),
    .cell_out_data (cell_out_data),
    .phy_tx_valid  (phy_tx_valid),
    .phy_tx_ready  (phy_tx_ready),
    .phy_tx_start  (phy_tx_start),
    .phy_tx_data   (phy_tx_data),
    .phy_tx_side   (phy_tx_side),
    .phy_rx_valid  (phy_rx_valid),
    .phy_rx_start  (phy_rx_start),
    .phy_rx_data   (phy_rx_data),
    .phy_rx_side   (phy_rx_side),
    .phy_rx_up     (phy_rx_up),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .pprot         (pprot),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .irq           (irq)
  );

endmodule
