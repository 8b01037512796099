// ============================================================================
// mps_csr_chk.sv : register block assertions
// ============================================================================

module mps_csr_chk #(
  parameter int PORT_W = 4
) (
  input logic              clk,
  input logic              rst_n,
  input logic              psel,
  input logic              penable,
  input logic              pready,
  input logic              pslverr,
  input logic [      15:0] paddr,
  input logic              pwrite,
  input logic              stat_hit,
  input logic              extended_hit,
  input logic [PORT_W-1:0] stat_port,
  input logic [       3:0] stat_word,
  input logic              access_stat_q,
  input logic              access_extended_q,
  input logic [PORT_W-1:0] access_port_q,
  input logic [       3:0] access_word_q,
  input logic [       3:0] int_set,
  input logic [       3:0] int_status_q,
  input logic [       3:0] int_enable_q,
  input logic              seed_load_q,
  input logic              irq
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

  // The requester holds the address and direction from setup into access
  a_address_held :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> $stable(
    paddr
  ) && $stable(
    pwrite
  ))
  else $error("paddr or pwrite changed in the access phase");

  // The counter decode taken in the setup phase matches the access address
  a_decode_matches :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |->
    access_stat_q == stat_hit && (!stat_hit || (access_extended_q == extended_hit
    && access_port_q == stat_port && access_word_q == stat_word)))
  else $error("counter decode differs from the access address");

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

bind mps_csr mps_csr_chk #(
  .PORT_W(PORT_W)
) u_csr_chk (
  .clk              (clk),
  .rst_n            (rst_n),
  .psel             (psel),
  .penable          (penable),
  .pready           (pready),
  .pslverr          (pslverr),
  .paddr            (paddr),
  .pwrite           (pwrite),
  .stat_hit         (stat_hit),
  .extended_hit     (extended_hit),
  .stat_port        (stat_port),
  .stat_word        (stat_word),
  .access_stat_q    (access_stat_q),
  .access_extended_q(access_extended_q),
  .access_port_q    (access_port_q),
  .access_word_q    (access_word_q),
  .int_set          (int_set),
  .int_status_q     (int_status_q),
  .int_enable_q     (int_enable_q),
  .seed_load_q      (seed_load_q),
  .irq              (irq)
);
