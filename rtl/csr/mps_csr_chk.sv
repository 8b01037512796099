// ============================================================================
// mps_csr_chk.sv : register block assertions
// ============================================================================

module mps_csr_chk (
  input logic       clk,
  input logic       rst_n,
  input logic       psel,
  input logic       penable,
  input logic       pready,
  input logic       pslverr,
  input logic [2:0] int_set,
  input logic [2:0] int_status_q,
  input logic [2:0] int_enable_q,
  input logic       seed_load_q,
  input logic       irq
);

  // No access completes in reset or in the cycle after it
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !pready)
  else $error("pready high in reset or in the cycle after it");

  a_ready_after_reset :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> pready)
  else $error("pready low after reset");

  // Error only in the access phase
  a_error_in_access :
  assert property (@(posedge clk) pslverr |-> psel && penable && pready)
  else $error("pslverr outside the access phase");

  // A set wins over a clear
  a_status_set :
  assert property (@(posedge clk) disable iff (!rst_n) |int_set |=> (int_status_q & $past(
    int_set
  )) == $past(
    int_set
  ))
  else $error("INT_STATUS set lost");

  // Interrupt from the registered status and enable
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
    rst_n
  ) |-> irq == $past(
    |(int_status_q & int_enable_q)
  ))
  else $error("irq does not follow INT_STATUS and INT_ENABLE");

  // Seed load is a single-cycle pulse
  a_seed_load_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seed_load_q |=> !seed_load_q)
  else $error("seed_load longer than one cycle");

endmodule

bind mps_csr mps_csr_chk u_csr_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .psel        (psel),
  .penable     (penable),
  .pready      (pready),
  .pslverr     (pslverr),
  .int_set     (int_set),
  .int_status_q(int_status_q),
  .int_enable_q(int_enable_q),
  .seed_load_q (seed_load_q),
  .irq         (irq)
);
