// ============================================================================
// mps_csr_stats_chk.sv : statistics counter assertions
// ============================================================================

module mps_csr_stats_chk
  import mps_pkg::*;
(
  input logic                    clk,
  input logic                    rst_n,
  input logic [ BUF_COUNT_W-1:0] cells_held,
  input logic [FIFO_COUNT_W-1:0] fifo_level,
  input logic [ BUF_COUNT_W-1:0] buf_hwm_q,
  input logic [FIFO_COUNT_W-1:0] fifo_hwm_q,
  input logic                    buf_hwm_load,
  input logic                    fifo_hwm_load,
  input logic                    read_capture,
  input logic                    clear_valid,
  input logic                    clear_pfc,
  input logic                    clear_mark,
  input logic [             3:0] first_clear,
  input logic [             1:0] pfc_clear,
  input logic [             1:0] mark_clear
);

  // --------------------------------------------------------------------------
  // High-water marks
  // --------------------------------------------------------------------------
  a_buf_hwm_load :
  assert property (@(posedge clk) disable iff (!rst_n) buf_hwm_load |=> buf_hwm_q == $past(
    cells_held
  ))
  else $error("BUF_HWM write did not load the level");

  a_buf_hwm_max :
  assert property (@(posedge clk) disable iff (!rst_n) !buf_hwm_load |=> buf_hwm_q >= $past(
    cells_held
  ) && buf_hwm_q >= $past(
    buf_hwm_q
  ))
  else $error("BUF_HWM fell or missed a level");

  a_fifo_hwm_load :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_hwm_load |=> fifo_hwm_q == $past(
    fifo_level
  ))
  else $error("EGR_FIFO_HWM write did not load the level");

  a_fifo_hwm_max :
  assert property (@(posedge clk) disable iff (!rst_n) !fifo_hwm_load |=> fifo_hwm_q >= $past(
    fifo_level
  ) && fifo_hwm_q >= $past(
    fifo_hwm_q
  ))
  else $error("EGR_FIFO_HWM fell or missed a level");

  // --------------------------------------------------------------------------
  // Access strobes
  // --------------------------------------------------------------------------
  // The holding register is loaded in the setup phase and cleared in the
  // access phase of another access, so the two never meet
  a_hold_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_capture && clear_valid))
  else $error("holding register load and clear in one cycle");

  // A pause or XOFF slot counter clear touches no counter of the first block
  a_pfc_clear_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (pfc_clear != '0) |-> clear_pfc
    && first_clear == '0 && $onehot(
    pfc_clear
  ))
  else $error("slot counter clear decoded with another counter");

  a_mark_clear_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (mark_clear != '0) |-> clear_mark
    && !clear_pfc && first_clear == '0 && pfc_clear == '0 && $onehot(
    mark_clear
  ))
  else $error("marking counter clear decoded with another counter");

endmodule

bind mps_csr_stats mps_csr_stats_chk u_stats_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .cells_held   (stat.cells_held),
  .fifo_level   (stat.fifo_level),
  .buf_hwm_q    (buf_hwm_q),
  .fifo_hwm_q   (fifo_hwm_q),
  .buf_hwm_load (buf_hwm_load),
  .fifo_hwm_load(fifo_hwm_load),
  .read_capture (read_capture),
  .clear_valid  (clear_valid),
  .clear_pfc    (clear_pfc),
  .clear_mark   (clear_mark),
  .first_clear  ({g_counter[3].clear, g_counter[2].clear, g_counter[1].clear, g_counter[0].clear}),
  .pfc_clear    ({g_counter[14].clear, g_counter[13].clear}),
  .mark_clear   ({g_counter[16].clear, g_counter[15].clear})
);
