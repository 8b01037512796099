// ============================================================================
// mps_xbar.sv : two-stage crossbar of 256-bit cell lanes
// ============================================================================

module mps_xbar #(
  parameter int NUM_PORTS = 16
) (
  input logic            clk,
  input logic            rst_n,
        mps_slot_if.unit slot,
        mps_xsel_if.xbar xsel,
        mps_lane_if.dst  lane_in [NUM_PORTS],
        mps_lane_if.src  lane_out[NUM_PORTS]
);

  import mps_pkg::*;

  // --------------------------------------------------------------------------
  // Mux split
  // --------------------------------------------------------------------------
  // The first stage picks within groups of GROUP_SIZE inputs by the low select
  // bits, the second stage picks the group by the high bits.
  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int LOW_W = (PORT_W + 1) / 2;
  localparam int HIGH_W = (PORT_W > LOW_W) ? PORT_W - LOW_W : 1;
  localparam int GROUP_SIZE = 1 << LOW_W;
  localparam int GROUPS = (NUM_PORTS + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int PADDED_PORTS = GROUPS * GROUP_SIZE;

  if (XBAR_LATENCY != 2) begin : g_latency_check
    $error("mps_xbar has two register stages");
  end

  // --------------------------------------------------------------------------
  // Input lanes
  // --------------------------------------------------------------------------
  logic [PADDED_PORTS-1:0] in_valid;
  logic [PADDED_PORTS-1:0] in_sop;
  logic [PADDED_PORTS-1:0][BEAT_W-1:0] in_data;

  for (genvar i = 0; i < PADDED_PORTS; i++) begin : g_lane_in
    if (i < NUM_PORTS) begin : g_port
      assign in_valid[i] = lane_in[i].valid;
      assign in_sop[i]   = lane_in[i].sop;
      assign in_data[i]  = lane_in[i].data;
    end else begin : g_pad
      assign in_valid[i] = 1'b0;
      assign in_sop[i]   = 1'b0;
      assign in_data[i]  = '0;
    end
  end

  // --------------------------------------------------------------------------
  // Slot select
  // --------------------------------------------------------------------------
  // Beat 0 arrives with the select, so phase 0 steers from xsel directly and
  // the later beats of the slot use the held copy.
  //
  // The phase-0 strobe is decoded from the next phase into one flop per
  // output, so that no path from the slot timer fans out across the muxes.
  // Each strobe equals (slot.phase == PHASE_SELECT) in every cycle once both
  // have restarted with the shared reset. The copies are kept, or synthesis
  // would join them into one.
  localparam logic [PHASE_W-1:0] PHASE_RESET = '0;

  logic [  PHASE_W-1:0]             phase_next;
  (* keep *)
  logic [NUM_PORTS-1:0]             slot_start_q;
  logic [NUM_PORTS-1:0]             select_valid_q;
  logic [NUM_PORTS-1:0][PORT_W-1:0] select_port_q;
  logic [NUM_PORTS-1:0]             active_valid;
  logic [NUM_PORTS-1:0][PORT_W-1:0] active_port;

  // The slot count is not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             unused_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_slot = ^slot.slot;
  assign phase_next  = slot.phase + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_start_q <= {NUM_PORTS{PHASE_RESET == PHASE_SELECT}};
    end else begin
      slot_start_q <= {NUM_PORTS{phase_next == PHASE_SELECT}};
    end
  end

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_select
    assign active_valid[j] = slot_start_q[j] ? xsel.valid[j] : select_valid_q[j];
    assign active_port[j]  = slot_start_q[j] ? xsel.input_port[j] : select_port_q[j];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        select_valid_q[j] <= 1'b0;
        select_port_q[j]  <= '0;
      end else if (slot_start_q[j]) begin
        select_valid_q[j] <= xsel.valid[j];
        select_port_q[j]  <= xsel.input_port[j];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output muxes
  // --------------------------------------------------------------------------
  // Flat copies of the outputs for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0] out_valid;
  logic [NUM_PORTS-1:0] out_sop;
  logic [NUM_PORTS-1:0][BEAT_W-1:0] out_data;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_output
    logic [ LOW_W-1:0] low_select;
    logic [HIGH_W-1:0] high_select;
    logic              first_enable_q;
    logic [HIGH_W-1:0] first_high_q;
    logic [GROUPS-1:0] first_valid_q;
    logic [GROUPS-1:0] first_sop_q;
    logic [BEAT_W-1:0] first_data_q   [GROUPS];
    logic              out_valid_q;
    logic              out_sop_q;
    logic [BEAT_W-1:0] out_data_q;

    assign low_select  = active_port[j][LOW_W-1:0];
    assign high_select = HIGH_W'(active_port[j] >> LOW_W);

    // First stage
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        first_enable_q <= 1'b0;
        first_high_q   <= '0;
        first_valid_q  <= '0;
        first_sop_q    <= '0;
      end else begin
        first_enable_q <= active_valid[j];
        first_high_q   <= high_select;
        for (int g = 0; g < GROUPS; g++) begin
          first_valid_q[g] <= in_valid[g*GROUP_SIZE+int'(low_select)];
          first_sop_q[g]   <= in_sop[g*GROUP_SIZE+int'(low_select)];
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int g = 0; g < GROUPS; g++) begin
        first_data_q[g] <= in_data[g*GROUP_SIZE+int'(low_select)];
      end
    end

    // Second stage
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_valid_q <= 1'b0;
        out_sop_q   <= 1'b0;
      end else begin
        out_valid_q <= first_enable_q && first_valid_q[first_high_q];
        out_sop_q   <= first_enable_q && first_valid_q[first_high_q] && first_sop_q[first_high_q];
      end
    end

    always_ff @(posedge clk) begin
      out_data_q <= first_data_q[first_high_q];
    end

    assign out_valid[j]      = out_valid_q;
    assign out_sop[j]        = out_sop_q;
    assign out_data[j]       = out_data_q;
    assign lane_out[j].valid = out_valid_q;
    assign lane_out[j].sop   = out_sop_q;
    assign lane_out[j].data  = out_data_q;
  end

endmodule
