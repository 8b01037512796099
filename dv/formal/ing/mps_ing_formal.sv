// ============================================================================
// mps_ing_formal.sv : timeout bound proof harness of the ingress
// ============================================================================

module mps_ing_formal
  import mps_pkg::*;
#(
  parameter int NUM_PORTS   = 4,
  parameter int MAX_TIMEOUT = 4
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic [TIMEOUT_W-1:0]  pack_timeout,
  input logic [NUM_PORTS-1:0]  input_enable,
  input logic [NUM_PORTS-1:0]  output_enable,
  input logic [NUM_GROUPS-1:0][NUM_PORTS-1:0] group_mask,
  input logic                  cell_ready,
  input logic                  s_axis_tvalid,
  input logic [KEEP_W-1:0]     s_axis_tkeep,
  input logic                  s_axis_tlast,
  input logic [TUSER_IN_W-1:0] s_axis_tuser
);

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  mps_slot_if                         slot ();
  mps_cfg_if #(.NUM_PORTS(NUM_PORTS)) cfg ();
  mps_cell_if                         cell_bus ();
  mps_stat_if                         stat ();
  mps_port_if #(.NUM_PORTS(NUM_PORTS)) port_state ();

  logic initial_cycle = 1'b1;
  logic s_axis_tready;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot.phase <= '0;
      slot.slot  <= '0;
    end else begin
      slot.phase <= slot.phase + 1'b1;
      if (slot.phase == 3'd7) begin
        slot.slot <= slot.slot + 1'b1;
      end
    end
  end

  assign cfg.input_enable     = input_enable;
  assign cfg.output_enable    = output_enable;
  assign cfg.class_weight     = '0;
  assign cfg.weight_mode      = WEIGHT_QUEUE_LENGTH;
  assign cfg.age_threshold    = '0;
  assign cfg.age_boost        = '0;
  assign cfg.mc_age_threshold = '0;
  assign cfg.pack_timeout     = pack_timeout;
  assign cfg.rnd_seed         = '0;
  assign cfg.search_seed      = '0;
  assign cfg.seed_load        = 1'b0;
  assign cfg.group_mask       = group_mask;
  assign cell_bus.ready       = cell_ready;

  // Reset in the first cycle, ready in every phase 0, and a constant timeout
  // unless writes are allowed
  always_comb begin
    if (initial_cycle) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    assume (pack_timeout <= TIMEOUT_W'(MAX_TIMEOUT));
    if (slot.phase == PHASE_CELL_START) begin
      assume (cell_ready);
    end
  end

`ifndef TIMEOUT_WRITES
  always_ff @(posedge clk) begin
    if (!initial_cycle) begin
      assume (pack_timeout == $past(pack_timeout));
    end
  end
`endif

  // Payload values do not reach any control decision, so the data is tied off.
  mps_ing #(
    .NUM_PORTS (NUM_PORTS)
  ) u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .slot          (slot),
    .cfg           (cfg),
    .port_id       ('0),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tdata  ('0),
    .s_axis_tkeep  (s_axis_tkeep),
    .s_axis_tlast  (s_axis_tlast),
    .s_axis_tuser  (s_axis_tuser),
    .cell_out      (cell_bus),
    .stat          (stat),
    .port          (port_state)
  );

endmodule
