// ============================================================================
// mps_xbar_chk.sv : crossbar assertions
// ============================================================================

module mps_xbar_chk #(
  parameter int NUM_PORTS = 16
) (
  input logic                                               clk,
  input logic                                               rst_n,
  input logic [mps_pkg::PHASE_W-1:0]                        slot_phase,
  input logic [       NUM_PORTS-1:0]                        start_strobes,
  input logic [       NUM_PORTS-1:0]                        active_valid,
  input logic [       NUM_PORTS-1:0][$clog2(NUM_PORTS)-1:0] active_port,
  input logic [       NUM_PORTS-1:0]                        in_valid,
  input logic [       NUM_PORTS-1:0]                        in_sop,
  input logic [       NUM_PORTS-1:0][  mps_pkg::BEAT_W-1:0] in_data,
  input logic [       NUM_PORTS-1:0]                        out_valid,
  input logic [       NUM_PORTS-1:0]                        out_sop,
  input logic [       NUM_PORTS-1:0][  mps_pkg::BEAT_W-1:0] out_data
);

  import mps_pkg::*;

  localparam int PORT_W = $clog2(NUM_PORTS);

  // --------------------------------------------------------------------------
  // Expected outputs, delayed by the crossbar latency
  // --------------------------------------------------------------------------
  // The history is kept in registers because $past on signals of a generate
  // block gave wrong values in Verilator 5.052.
  logic [   NUM_PORTS-1:0]             expect_valid;
  logic [   NUM_PORTS-1:0]             expect_sop;
  logic [   NUM_PORTS-1:0][BEAT_W-1:0] expect_data;
  logic [XBAR_LATENCY-1:0]             reset_done_q;
  logic [   NUM_PORTS-1:0]             valid_q               [XBAR_LATENCY];
  logic [   NUM_PORTS-1:0]             sop_q                 [XBAR_LATENCY];
  logic [   NUM_PORTS-1:0][BEAT_W-1:0] data_q                [XBAR_LATENCY];
  logic [   NUM_PORTS-1:0]             previous_valid_q;
  logic [   NUM_PORTS-1:0][PORT_W-1:0] previous_port_q;
  logic                                previous_reset_done_q;
  logic                                slot_start;

  assign slot_start = (slot_phase == PHASE_SELECT);

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      expect_valid[j] = active_valid[j] && in_valid[active_port[j]];
      expect_sop[j]   = expect_valid[j] && in_sop[active_port[j]];
      expect_data[j]  = in_data[active_port[j]];
    end
  end

  always_ff @(posedge clk) begin
    reset_done_q <= {reset_done_q[XBAR_LATENCY-2:0], rst_n};
    valid_q[0]   <= expect_valid;
    sop_q[0]     <= expect_sop;
    data_q[0]    <= expect_data;
    for (int d = 1; d < XBAR_LATENCY; d++) begin
      valid_q[d] <= valid_q[d-1];
      sop_q[d]   <= sop_q[d-1];
      data_q[d]  <= data_q[d-1];
    end
    previous_valid_q      <= active_valid;
    previous_port_q       <= active_port;
    previous_reset_done_q <= rst_n;
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // Per-output copies of the phase-0 strobe
  a_start_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) start_strobes == {NUM_PORTS{slot_start}});

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_output
    // Select held through the slot
    a_select_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      !slot_start && previous_reset_done_q |->
        active_valid[j] == previous_valid_q[j] && active_port[j] == previous_port_q[j])
    else $error("xbar output %0d select changed inside a slot", j);

    // Beat leaves XBAR_LATENCY cycles after it arrives
    a_valid_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
      &reset_done_q |->
        out_valid[j] == valid_q[XBAR_LATENCY-1][j] && out_sop[j] == sop_q[XBAR_LATENCY-1][j])
    else $error("xbar output %0d valid or sop does not follow its input", j);

    a_data_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
      &reset_done_q && out_valid[j] |-> out_data[j] == data_q[XBAR_LATENCY-1][j])
    else $error("xbar output %0d data does not follow its input", j);
  end

endmodule

bind mps_xbar mps_xbar_chk #(
  .NUM_PORTS(NUM_PORTS)
) u_xbar_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .slot_phase   (slot.phase),
  .start_strobes(slot_start_q),
  .active_valid (active_valid),
  .active_port  (active_port),
  .in_valid     (in_valid[NUM_PORTS-1:0]),
  .in_sop       (in_sop[NUM_PORTS-1:0]),
  .in_data      (in_data[NUM_PORTS-1:0]),
  .out_valid    (out_valid),
  .out_sop      (out_sop),
  .out_data     (out_data)
);
