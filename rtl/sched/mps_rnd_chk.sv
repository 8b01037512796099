// ============================================================================
// mps_rnd_chk.sv : assertions on the random candidate
// ============================================================================

module mps_rnd_chk #(
  parameter int NUM_PORTS = 16
) (
  input logic                                               clk,
  input logic                                               rst_n,
  input logic [mps_pkg::PHASE_W-1:0]                        phase,
  input logic                                               slot_end,
  input logic                                               valid,
  input logic [       NUM_PORTS-1:0][$clog2(NUM_PORTS)-1:0] perm
);
  import mps_pkg::*;

  localparam int PORT_W = $clog2(NUM_PORTS);

  typedef logic [NUM_PORTS-1:0][PORT_W-1:0] perm_t;

  function automatic bit is_permutation(input perm_t value);
    logic [NUM_PORTS-1:0] hit;
    hit = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      hit[value[port]] = 1'b1;
    end
    return &hit;
  endfunction

  function automatic bit is_identity(input perm_t value);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (value[port] != PORT_W'(unsigned'(port))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Candidate shape and timing
  a_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) is_permutation(perm));

  a_valid_phase :
  assert property (@(posedge clk) disable iff (!rst_n) valid == (phase == PHASE_CELL_START));

  a_slot_end_phase :
  assert property (@(posedge clk) disable iff (!rst_n) slot_end == (phase == PHASE_W'(SLOT_CYCLES - 1)));

  a_holds_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) phase != PHASE_CELL_START |-> $stable(perm));

  a_identity_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(rst_n) |-> is_identity(perm));

endmodule

bind mps_rnd mps_rnd_chk #(
  .NUM_PORTS(NUM_PORTS)
) u_rnd_chk (
  .clk     (clk),
  .rst_n   (rst_n),
  .phase   (slot.phase),
  .slot_end(slot_end),
  .valid   (perm.valid),
  .perm    (perm_q)
);
