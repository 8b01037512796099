// ============================================================================
// mps_link_chk.sv : cell link boundary and state assertions
// ============================================================================

module mps_link_chk
  import mps_link_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Cell ports
  input logic                   cell_in_ready,
  input logic                   cell_out_valid,
  input logic                   cell_out_ready,
  input logic                   cell_out_sop,
  input logic [LINK_DATA_W-1:0] cell_out_data,

  // PHY transmit
  input logic                   phy_tx_valid,
  input logic                   phy_tx_ready,
  input logic                   phy_tx_start,
  input logic [LINK_DATA_W-1:0] phy_tx_data,
  input logic [LINK_SIDE_W-1:0] phy_tx_side,

  // Registers
  input logic        psel,
  input logic        penable,
  input logic        pwrite,
  input logic [31:0] prdata,
  input logic        pready,
  input logic        pslverr,
  input logic        irq,

  // Link state
  input logic [1:0] state
);

  // --------------------------------------------------------------------------
  // Held beats
  // --------------------------------------------------------------------------
  a_cell_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    cell_out_valid && !cell_out_ready |=>
      cell_out_valid && $stable(
    cell_out_sop
  ) && $stable(
    cell_out_data
  ))
  else $error("cell_out beat changed while stalled");

  // DOWN withdraws a stalled beat, because no beat may be offered in DOWN
  a_phy_tx_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_tx_valid && !phy_tx_ready |=>
      (state == LINK_DOWN) || (phy_tx_valid && $stable(
    phy_tx_start
  ) && $stable(
    phy_tx_data
  ) && $stable(
    phy_tx_side
  )))
  else $error("phy_tx beat changed while stalled");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    {cell_in_ready, cell_out_valid, phy_tx_valid, irq}
  ) && (!cell_out_valid || !$isunknown(
    cell_out_sop
  )) && (!phy_tx_valid || !$isunknown(
    {phy_tx_start, phy_tx_side}
  )))
  else $error("unknown control output");

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // The synchronized reset is asserted asynchronously and the units reset at
  // the next edge, so the ports are checked from the second cycle of reset on
  a_quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !cell_in_ready && !cell_out_valid && !phy_tx_valid)
  else $error("a port offers or takes a transfer in reset");

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  a_ready_in_access :
  assert property (@(posedge clk) pready || pslverr |-> psel && penable)
  else $error("pready or pslverr outside an access phase");

  a_error_with_ready :
  assert property (@(posedge clk) pslverr |-> pready)
  else $error("pslverr without pready");

  // The reset is sampled with the access, because a disable would act on its
  // value after the edge that releases it
  a_no_wait_state :
  assert property (@(posedge clk) rst_n && psel && penable |-> pready)
  else $error("access phase with a wait state");

  a_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) pready && !pwrite |-> !$isunknown(
    prdata
  ) && !$isunknown(
    pslverr
  ))
  else $error("unknown read data");

  // --------------------------------------------------------------------------
  // Link state
  // --------------------------------------------------------------------------
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    state
  ) && (state inside {LINK_DOWN, LINK_INIT, LINK_ACTIVE}))
  else $error("illegal link state %0d", state);

  a_down_silent :
  assert property (@(posedge clk) disable iff (!rst_n) state == LINK_DOWN |-> !phy_tx_valid)
  else $error("beat offered to the PHY in DOWN");

  a_no_down_to_active :
  assert property (@(posedge clk) disable iff (!rst_n) state == LINK_DOWN |=> state != LINK_ACTIVE)
  else $error("link went from DOWN to ACTIVE without INIT");

endmodule

bind mps_link mps_link_chk u_chk (
  .clk           (clk),
  .rst_n         (rst_n_sync),
  .cell_in_ready (cell_in_ready),
  .cell_out_valid(cell_out_valid),
  .cell_out_ready(cell_out_ready),
  .cell_out_sop  (cell_out_sop),
  .cell_out_data (cell_out_data),
  .phy_tx_valid  (phy_tx_valid),
  .phy_tx_ready  (phy_tx_ready),
  .phy_tx_start  (phy_tx_start),
  .phy_tx_data   (phy_tx_data),
  .phy_tx_side   (phy_tx_side),
  .psel          (psel),
  .penable       (penable),
  .pwrite        (pwrite),
  .prdata        (prdata),
  .pready        (pready),
  .pslverr       (pslverr),
  .irq           (irq),
  .state         (link_state.state)
);
