// ============================================================================
// mps_credit_if.sv : egress credit return for one output
// ============================================================================

// One credit for every cycle in which ret is high.
interface mps_credit_if;
  logic ret;

  modport egr(output ret);
  modport sched(input ret);
endinterface
