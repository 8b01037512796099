// ============================================================================
// mps_csr_chk.sv : register block assertions
// ============================================================================

module mps_csr_chk
  import mps_pkg::*;
#(
  parameter int NUM_PORTS = 16,
  parameter int PORT_W = 4,
  parameter int INT_W = 7,
  parameter int MARK_FIELDS_W = NUM_CLASSES + MARK_LFSR_W
                                + NUM_CLASSES * (4 * MARK_DEPTH_W + 2 * MARK_SLOPE_W)
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic                     psel,
  input logic                     penable,
  input logic                     pready,
  input logic                     pslverr,
  input logic [             15:0] paddr,
  input logic                     pwrite,
  input logic                     counter_hit,
  input logic                     extended_hit,
  input logic                     pfc_stat_hit,
  input logic                     mark_stat_hit,
  input logic [       PORT_W-1:0] counter_port,
  input logic [              3:0] counter_word,
  input logic                     access_stat_q,
  input logic                     access_extended_q,
  input logic                     access_pfc_q,
  input logic                     access_mark_q,
  input logic [       PORT_W-1:0] access_port_q,
  input logic [              3:0] access_word_q,
  input logic [        INT_W-1:0] int_set,
  input logic [        INT_W-1:0] int_status_q,
  input logic [        INT_W-1:0] int_enable_q,
  input logic                     seed_load_q,
  input logic                     write_access,
  input logic [MARK_FIELDS_W-1:0] mark_fields,
  input logic                     irq,

  input logic [NUM_PORTS-1:0] input_enable_q,
  input logic [NUM_PORTS-1:0] output_enable_q,
  input logic [NUM_PORTS-1:0] input_active_q,
  input logic [NUM_PORTS-1:0] output_active_q,
  input logic [NUM_PORTS-1:0] input_done_q,
  input logic [NUM_PORTS-1:0] output_done_q,

  input logic [NUM_PORTS-1:0][3:0] watchdog_event_q
);

  localparam int SETTLE_CYCLES = 16;
  localparam int INT_INPUT_DONE = 4;
  localparam int INT_OUTPUT_DONE = 5;
  localparam int INT_WATCHDOG = 6;

  // --------------------------------------------------------------------------
  // Enables, active and done bits
  // --------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_input_active_enabled :
    assert property (@(posedge clk) disable iff (!rst_n) input_active_q[p] |-> input_enable_q[p])
    else $error("input %0d active with its enable clear", p);

    a_output_active_enabled :
    assert property (@(posedge clk) disable iff (!rst_n) output_active_q[p] |-> output_enable_q[p])
    else $error("output %0d active with its enable clear", p);

    a_input_done_inactive :
    assert property (@(posedge clk) disable iff (!rst_n) !(input_done_q[p] && input_active_q[p]))
    else $error("input %0d done while active", p);

    a_output_done_inactive :
    assert property (@(posedge clk) disable iff (!rst_n) !(output_done_q[p] && output_active_q[p]))
    else $error("output %0d done while active", p);

    // An activation needs DONE and the enable in the cycle before
    a_input_wakes_on_done :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
      input_active_q[p]
    ) |-> $past(
      input_done_q[p] && input_enable_q[p]
    ))
    else $error("input %0d active again before its DONE bit", p);

    a_output_wakes_on_done :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
      output_active_q[p]
    ) |-> $past(
      output_done_q[p] && output_enable_q[p]
    ))
    else $error("output %0d active again before its DONE bit", p);

    // DONE holds until the port is active again
    a_input_done_holds :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
      input_done_q[p]
    ) |-> input_active_q[p])
    else $error("input %0d DONE fell while inactive", p);

    a_output_done_holds :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
      output_done_q[p]
    ) |-> output_active_q[p])
    else $error("output %0d DONE fell while inactive", p);

    // DONE rises no earlier than 16 cycles after the port became inactive
    int input_inactive_cycles;
    int output_inactive_cycles;

    always_ff @(posedge clk) begin
      if (!rst_n || input_active_q[p]) begin
        input_inactive_cycles <= 0;
      end else if (input_inactive_cycles < SETTLE_CYCLES) begin
        input_inactive_cycles <= input_inactive_cycles + 1;
      end
      if (!rst_n || output_active_q[p]) begin
        output_inactive_cycles <= 0;
      end else if (output_inactive_cycles < SETTLE_CYCLES) begin
        output_inactive_cycles <= output_inactive_cycles + 1;
      end
    end

    a_input_done_settled :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
      input_done_q[p]
    ) |-> input_inactive_cycles >= SETTLE_CYCLES)
    else $error("input %0d DONE within 16 cycles of the disable", p);

    a_output_done_settled :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
      output_done_q[p]
    ) |-> output_inactive_cycles >= SETTLE_CYCLES)
    else $error("output %0d DONE within 16 cycles of the disable", p);
  end

  a_input_done_interrupt :
  assert property (@(posedge clk) disable iff (!rst_n) ((input_done_q & ~$past(
    input_done_q
  )) != '0) |-> int_status_q[INT_INPUT_DONE])
  else $error("INPUT_DONE rose without its interrupt bit");

  a_output_done_interrupt :
  assert property (@(posedge clk) disable iff (!rst_n) ((output_done_q & ~$past(
    output_done_q
  )) != '0) |-> int_status_q[INT_OUTPUT_DONE])
  else $error("OUTPUT_DONE rose without its interrupt bit");

  // Every firing sets the interrupt bit with its status bit
  a_watchdog_interrupt :
  assert property (@(posedge clk) disable iff (!rst_n) (watchdog_event_q != '0) |=> int_status_q[INT_WATCHDOG])
  else $error("watchdog fired without its interrupt bit");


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
    access_stat_q == counter_hit && (!counter_hit || (access_extended_q == extended_hit
    && access_pfc_q == pfc_stat_hit && access_mark_q == mark_stat_hit
    && access_port_q == counter_port
    && access_word_q == counter_word)))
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

  // Marking registers change only by a write, so a decision never sees a
  // value that software did not write
  a_mark_fields_written :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
    write_access
  ) && $past(
    rst_n
  ) |-> $stable(
    mark_fields
  ))
  else $error("marking register changed without a write");

  // Seed load is a single-cycle pulse
  a_seed_load_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seed_load_q |=> !seed_load_q)
  else $error("seed_load longer than one cycle");

endmodule

bind mps_csr mps_csr_chk #(
  .NUM_PORTS(NUM_PORTS),
  .PORT_W   (PORT_W),
  .INT_W    (INT_W)
) u_csr_chk (
  .clk(clk),
  .rst_n(rst_n),
  .psel(psel),
  .penable(penable),
  .pready(pready),
  .pslverr(pslverr),
  .paddr(paddr),
  .pwrite(pwrite),
  .counter_hit(counter_hit),
  .extended_hit(extended_hit),
  .pfc_stat_hit(pfc_stat_hit),
  .mark_stat_hit(mark_stat_hit),
  .counter_port(counter_port),
  .counter_word(counter_word),
  .access_stat_q(access_stat_q),
  .access_extended_q(access_extended_q),
  .access_pfc_q(access_pfc_q),
  .access_mark_q(access_mark_q),
  .access_port_q(access_port_q),
  .access_word_q(access_word_q),
  .int_set(int_set),
  .int_status_q(int_status_q),
  .int_enable_q(int_enable_q),
  .seed_load_q(seed_load_q),
  .write_access(write_access),
  .mark_fields({
    u_mark.mark_enable_q,
    u_mark.mark_seed_q,
    u_mark.queue_min_q,
    u_mark.queue_max_q,
    u_mark.queue_slope_q,
    u_mark.class_min_q,
    u_mark.class_max_q,
    u_mark.class_slope_q
  }),
  .irq(irq),
  .input_enable_q(input_enable_q),
  .output_enable_q(output_enable_q),
  .input_active_q(input_active_q),
  .output_active_q(output_active_q),
  .input_done_q(input_done_q),
  .output_done_q(output_done_q),
  .watchdog_event_q(u_pfc.watchdog_event_q)
);
