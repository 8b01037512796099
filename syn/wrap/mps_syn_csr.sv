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
  input  logic                                        clk,
  input  logic                                        rst_n,
  input  logic                                        psel,
  input  logic                                        penable,
  input  logic                                        pwrite,
  input  logic [                    15:0]             paddr,
  input  logic [                    31:0]             pwdata,
  input  logic [                     3:0]             pstrb,
  input  logic [                     2:0]             pprot,
  output logic [                    31:0]             prdata,
  output logic                                        pready,
  output logic                                        pslverr,
  output logic [cfg_width(NUM_PORTS)-1:0]             cfg_bits,
  input  logic [           NUM_PORTS-1:0][STAT_W-1:0] stat_bits,
  output logic                                        irq
);

  mps_cfg_if #(.NUM_PORTS(NUM_PORTS)) cfg ();
  mps_stat_if stat[NUM_PORTS] ();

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
    cfg.seed_load
  };

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign {stat[port].rx_packet, stat[port].drop_dest, stat[port].drop_format,
            stat[port].drop_disabled, stat[port].drop_multicast, stat[port].tx_packet,
            stat[port].tx_error} = stat_bits[port];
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
    .irq    (irq)
  );

endmodule
