// ============================================================================
// mps_top_chk.sv : flow control and marking boundary assertions
// ============================================================================

module mps_top_chk
  import mps_pkg::*;
#(
  parameter int NUM_PORTS = 16
) (
  input logic                                  clk,
  input logic                                  rst_n,
  input logic [  PHASE_W-1:0]                  phase,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pfc_pause,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pause_q,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] xoff_level,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pfc_xoff,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] blocked_level,
  input logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] block_copy_q [NUM_PORTS+1],

  input logic [NUM_CLASSES-1:0]                  mark_enable,
  input logic [  NUM_PORTS-1:0]                  cell_marked,
  input logic [  NUM_PORTS-1:0]                  tx_marked,
  input logic [  NUM_PORTS-1:0]                  m_axis_tvalid,
  input logic [  NUM_PORTS-1:0][TUSER_OUT_W-1:0] m_axis_tuser
);

  // The phase-4 value is two cycles old in phase 6, so the value check
  // waits for two cycles out of reset
  int cycles_out_of_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles_out_of_reset <= 0;
    end else if (cycles_out_of_reset < 2) begin
      cycles_out_of_reset <= cycles_out_of_reset + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Port registers
  // --------------------------------------------------------------------------
  a_pause_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> pause_q == $past(pfc_pause))
  else $error("pause at the egress is not pfc_pause of the cycle before");

  a_xoff_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
    rst_n
  ) |-> pfc_xoff == $past(
    xoff_level
  ))
  else $error("pfc_xoff is not the buffer managers' level of the cycle before");

  // --------------------------------------------------------------------------
  // Slot copies of the blocked matrix
  // --------------------------------------------------------------------------
  for (genvar consumer = 0; consumer <= NUM_PORTS; consumer++) begin : g_copy
    logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] copy;

    assign copy = block_copy_q[consumer];

    a_copy_changes_in_phase_6 :
    assert property (@(posedge clk) disable iff (!rst_n) phase != PHASE_BLOCK |-> $stable(copy))
    else $error("blocked copy %0d changed outside phase 6", consumer);

    a_copy_holds_phase_4 :
    assert property (@(posedge clk) disable iff (!rst_n)
      phase == PHASE_BLOCK && cycles_out_of_reset >= 2 |-> copy == $past(
      blocked_level, 2
    ))
    else $error("blocked copy %0d differs from the egress values of phase 4", consumer);
  end

  // --------------------------------------------------------------------------
  // Congestion marks
  // --------------------------------------------------------------------------
  // While no class has been enabled since reset, no cell and no packet is
  // marked, so every run without marking behaves as before
  logic marking_used_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marking_used_q <= 1'b0;
    end else if (mark_enable != '0) begin
      marking_used_q <= 1'b1;
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_mark
    a_no_mark_unless_enabled :
    assert property (@(posedge clk) disable iff (!rst_n) !marking_used_q && mark_enable == '0
      |-> !cell_marked[port] && !tx_marked[port] && !m_axis_tuser[port][TUSER_MARK_BIT])
    else $error("port %0d marked with marking never enabled", port);

    a_tuser_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !m_axis_tvalid[port]
      |-> m_axis_tuser[port] == '0)
    else $error("output %0d tuser set while tvalid is low", port);
  end

endmodule


bind mps_top mps_top_chk #(
  .NUM_PORTS(NUM_PORTS)
) u_top_chk (
  .clk          (clk),
  .rst_n        (rst_n_sync),
  .phase        (slot.phase),
  .pfc_pause    (pfc_pause),
  .pause_q      (pause_q),
  .xoff_level   (xoff_level),
  .pfc_xoff     (pfc_xoff),
  .blocked_level(blocked_level),
  .block_copy_q (block_copy_q),
  .mark_enable  (cfg.mark_enable),
  .cell_marked  (cell_marked),
  .tx_marked    (tx_marked),
  .m_axis_tvalid(m_axis_tvalid),
  .m_axis_tuser (m_axis_tuser)
);
