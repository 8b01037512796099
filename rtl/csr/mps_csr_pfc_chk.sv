// ============================================================================
// mps_csr_pfc_chk.sv : flow control register assertions
// ============================================================================

module mps_csr_pfc_chk
  import mps_pkg::*;
#(
  parameter int NUM_PORTS       = 16,
  parameter int CLASS_LIMIT_MAX = 16,
  parameter int CLASS_LIMIT_MIN = 1
) (
  input logic                                      clk,
  input logic                                      rst_n,
  input logic                                      class_limit_write,
  input logic [CLASS_LIMIT_W-1:0]                  written_limit,
  input logic                                      low_strobe,
  input logic [CLASS_LIMIT_W-1:0]                  class_limit_q,
  input logic [    NUM_PORTS-1:0][NUM_CLASSES-1:0] watchdog_event_q,
  input logic [    NUM_PORTS-1:0][NUM_CLASSES-1:0] watchdog_clear,
  input logic [    NUM_PORTS-1:0][NUM_CLASSES-1:0] watchdog_status_q
);

  // --------------------------------------------------------------------------
  // Class limit
  // --------------------------------------------------------------------------
  logic [CLASS_LIMIT_W-1:0] limit_expected;

  assign limit_expected = (written_limit > CLASS_LIMIT_W'(CLASS_LIMIT_MAX))
                          ? CLASS_LIMIT_W'(CLASS_LIMIT_MAX)
                          : (written_limit < CLASS_LIMIT_W'(CLASS_LIMIT_MIN))
                          ? CLASS_LIMIT_W'(CLASS_LIMIT_MIN) : written_limit;

  a_class_limit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    class_limit_q >= CLASS_LIMIT_W'(CLASS_LIMIT_MIN) && class_limit_q <= CLASS_LIMIT_W'(CLASS_LIMIT_MAX))
  else
    $error("CLASS_LIMIT %0d outside %0d to %0d", class_limit_q, CLASS_LIMIT_MIN, CLASS_LIMIT_MAX);

  a_class_limit_clamp :
  assert property (@(posedge clk) disable iff (!rst_n) class_limit_write && low_strobe |=>
    class_limit_q == $past(
    limit_expected
  ))
  else $error("CLASS_LIMIT write stored %0d", class_limit_q);

  // --------------------------------------------------------------------------
  // Watchdog status
  // --------------------------------------------------------------------------
  a_watchdog_set :
  assert property (@(posedge clk) disable iff (!rst_n) (watchdog_event_q != '0) |=>
    (watchdog_status_q & $past(
    watchdog_event_q
  )) == $past(
    watchdog_event_q
  ))
  else $error("watchdog pulse did not set its status bit");

  // A bit falls only on a write of 1 to it
  a_watchdog_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
    rst_n
  ) |-> ($past(
    watchdog_status_q
  ) & ~watchdog_status_q & ~$past(
    watchdog_clear
  )) == '0)
  else $error("watchdog status bit fell without a clear");

endmodule

bind mps_csr_pfc mps_csr_pfc_chk #(
  .NUM_PORTS      (NUM_PORTS),
  .CLASS_LIMIT_MAX(CLASS_LIMIT_MAX),
  .CLASS_LIMIT_MIN(CLASS_LIMIT_MIN)
) u_pfc_chk (
  .clk              (clk),
  .rst_n            (rst_n),
  .class_limit_write(write_access && (paddr == ADDR_CLASS_LIMIT)),
  .written_limit    (pwdata[CLASS_LIMIT_W-1:0]),
  .low_strobe       (pstrb[0]),
  .class_limit_q    (class_limit_q),
  .watchdog_event_q (watchdog_event_q),
  .watchdog_clear   (watchdog_clear),
  .watchdog_status_q(watchdog_status_q)
);
