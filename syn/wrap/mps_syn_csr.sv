// ============================================================================
// mps_syn_csr.sv : mps_csr with flat ports for synthesis
// ============================================================================

module mps_syn_csr
  import mps_pkg::*;
  import mps_syn_pkg::*;
#(
  parameter int NUM_PORTS     = 16,
  parameter int NUM_SEARCHERS = 4,
  parameter int NUM_CELLS     = 512
) (
  input  logic                                              clk,
  input  logic                                              rst_n,
  input  logic                                              psel,
  input  logic                                              penable,
  input  logic                                              pwrite,
  input  logic [                    15:0]                   paddr,
  input  logic [                    31:0]                   pwdata,
  input  logic [                     3:0]                   pstrb,
  input  logic [                     2:0]                   pprot,
  output logic [                    31:0]                   prdata,
  output logic                                              pready,
  output logic                                              pslverr,
  output logic [cfg_width(NUM_PORTS)-1:0]                   cfg_bits,
  input  logic [           NUM_PORTS-1:0]                   stat_rx_packet,
  input  logic [           NUM_PORTS-1:0]                   stat_rx_multicast,
  input  logic [           NUM_PORTS-1:0][STAT_BYTES_W-1:0] stat_rx_bytes,
  input  logic [           NUM_PORTS-1:0]                   stat_drop_dest,
  input  logic [           NUM_PORTS-1:0]                   stat_drop_format,
  input  logic [           NUM_PORTS-1:0]                   stat_drop_disabled,
  input  logic [           NUM_PORTS-1:0]                   stat_drop_group,
  input  logic [           NUM_PORTS-1:0]                   stat_cell_enqueued,
  input  logic [           NUM_PORTS-1:0][ BUF_COUNT_W-1:0] stat_cells_held,
  input  logic [           NUM_PORTS-1:0]                   stat_no_credit,
  input  logic [           NUM_PORTS-1:0]                   stat_tx_packet,
  input  logic [           NUM_PORTS-1:0]                   stat_tx_error,
  input  logic [           NUM_PORTS-1:0]                   stat_tx_multicast,
  input  logic [           NUM_PORTS-1:0][STAT_BYTES_W-1:0] stat_tx_bytes,
  input  logic [           NUM_PORTS-1:0]                   stat_null_cell,
  input  logic [           NUM_PORTS-1:0][FIFO_COUNT_W-1:0] stat_fifo_level,
  input  logic [           NUM_PORTS-1:0]                   stat_paused_slot,
  input  logic [           NUM_PORTS-1:0]                   stat_xoff_slot,
  input  logic [           NUM_PORTS-1:0]                   stat_cell_marked,
  input  logic [           NUM_PORTS-1:0]                   stat_tx_marked,
  input  logic [           NUM_PORTS-1:0][ NUM_CLASSES-1:0] pfc_paused,
  input  logic [           NUM_PORTS-1:0][ NUM_CLASSES-1:0] pfc_watchdog,
  input  logic [           NUM_PORTS-1:0][ NUM_CLASSES-1:0] pfc_xoff,
  input  logic [           NUM_PORTS-1:0]                   ing_quiet,
  input  logic [           NUM_PORTS-1:0]                   vbm_flushed,
  input  logic [           NUM_PORTS-1:0]                   term_request,
  input  logic [           NUM_PORTS-1:0]                   output_flushing,
  input  logic [           NUM_PORTS-1:0]                   egr_quiet,
  input  logic [           NUM_PORTS-1:0][   NUM_PORTS-1:0] term_pending,
  input  logic [           NUM_PORTS-1:0]                   credit_full,
  output logic                                              irq
);

  mps_cfg_if #(.NUM_PORTS(NUM_PORTS)) cfg ();
  mps_stat_if stat[NUM_PORTS] ();
  mps_port_if #(.NUM_PORTS(NUM_PORTS)) port[NUM_PORTS] ();
  mps_pfc_if pfc[NUM_PORTS] ();

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_pfc
    assign pfc[p].paused   = pfc_paused[p];
    assign pfc[p].watchdog = pfc_watchdog[p];
    assign pfc[p].xoff     = pfc_xoff[p];
  end

  assign cfg_bits = {
    cfg.input_enable,
    cfg.output_enable,
    cfg.class_weight,
    cfg.weight_mode,
    cfg.age_threshold,
    cfg.age_boost,
    cfg.mc_age_threshold,
    cfg.pack_timeout,
    cfg.rnd_seed,
    cfg.search_seed,
    cfg.seed_load,
    cfg.group_mask,
    cfg.pause_enable,
    cfg.class_limit,
    cfg.xoff_threshold,
    cfg.xon_threshold,
    cfg.watchdog_slots,
    cfg.mark_enable,
    cfg.mark_seed,
    cfg.mark_queue_min,
    cfg.mark_queue_max,
    cfg.mark_queue_slope,
    cfg.mark_class_min,
    cfg.mark_class_max,
    cfg.mark_class_slope
  };

  for (genvar port_index = 0; port_index < NUM_PORTS; port_index++) begin : g_port
    assign stat[port_index].rx_packet       = stat_rx_packet[port_index];
    assign stat[port_index].rx_multicast    = stat_rx_multicast[port_index];
    assign stat[port_index].rx_bytes        = stat_rx_bytes[port_index];
    assign stat[port_index].drop_dest       = stat_drop_dest[port_index];
    assign stat[port_index].drop_format     = stat_drop_format[port_index];
    assign stat[port_index].drop_disabled   = stat_drop_disabled[port_index];
    assign stat[port_index].drop_group      = stat_drop_group[port_index];
    assign stat[port_index].cell_enqueued   = stat_cell_enqueued[port_index];
    assign stat[port_index].cells_held      = stat_cells_held[port_index];
    assign stat[port_index].no_credit       = stat_no_credit[port_index];
    assign stat[port_index].tx_packet       = stat_tx_packet[port_index];
    assign stat[port_index].tx_error        = stat_tx_error[port_index];
    assign stat[port_index].tx_multicast    = stat_tx_multicast[port_index];
    assign stat[port_index].tx_bytes        = stat_tx_bytes[port_index];
    assign stat[port_index].null_cell       = stat_null_cell[port_index];
    assign stat[port_index].fifo_level      = stat_fifo_level[port_index];
    assign stat[port_index].paused_slot     = stat_paused_slot[port_index];
    assign stat[port_index].xoff_slot       = stat_xoff_slot[port_index];
    assign stat[port_index].cell_marked     = stat_cell_marked[port_index];
    assign stat[port_index].tx_marked       = stat_tx_marked[port_index];
    assign port[port_index].ing_quiet       = ing_quiet[port_index];
    assign port[port_index].vbm_flushed     = vbm_flushed[port_index];
    assign port[port_index].term_request    = term_request[port_index];
    assign port[port_index].output_flushing = output_flushing[port_index];
    assign port[port_index].egr_quiet       = egr_quiet[port_index];
    assign port[port_index].term_pending    = term_pending[port_index];
    assign port[port_index].credit_full     = credit_full[port_index];
  end

  mps_csr #(
    .NUM_PORTS    (NUM_PORTS),
    .NUM_SEARCHERS(NUM_SEARCHERS),
    .NUM_CELLS    (NUM_CELLS)
  ) u_csr (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .pprot  (pprot),
    .prdata (prdata),
    .pready (pready),
    .pslverr(pslverr),
    .cfg    (cfg),
    .stat   (stat),
    .port   (port),
    .pfc    (pfc),
    .irq    (irq)
  );

endmodule
