// ============================================================================
// mps_sched.sv : scheduler of weights, candidates, selection and fill
// ============================================================================

// NUM_SEARCHERS is accepted for the searchers of a later release and is not
// used yet. The observation port carries two candidates, the held matching
// and the random candidate.
module mps_sched
#(
  parameter int NUM_PORTS     = 16,
  // verilator lint_off UNUSEDPARAM
  parameter int NUM_SEARCHERS = 4
  // verilator lint_on UNUSEDPARAM
) (
  input  logic           clk,
  input  logic           rst_n,
  mps_slot_if.unit       slot,
  mps_cfg_if.unit        cfg,
  mps_qevt_if.sched      qevt   [NUM_PORTS],
  mps_grant_if.sched     grant  [NUM_PORTS],
  mps_credit_if.sched    credit [NUM_PORTS],
  mps_xsel_if.sched      xsel,
  mps_sched_obs_if.sched obs
);

  // --------------------------------------------------------------------------
  // Internal interfaces
  // --------------------------------------------------------------------------
  mps_snap_if  #(.NUM_PORTS(NUM_PORTS)) snap ();
  mps_issue_if #(.NUM_PORTS(NUM_PORTS)) issue ();
  mps_match_if #(.NUM_PORTS(NUM_PORTS)) random_perm ();
  mps_match_if #(.NUM_PORTS(NUM_PORTS)) chosen ();
  mps_match_if #(.NUM_PORTS(NUM_PORTS)) search_start ();

  // --------------------------------------------------------------------------
  // Weights
  // --------------------------------------------------------------------------
  mps_wgt #(
    .NUM_PORTS (NUM_PORTS)
  ) u_wgt (
    .clk   (clk),
    .rst_n (rst_n),
    .slot  (slot),
    .cfg   (cfg),
    .qevt  (qevt),
    .issue (issue),
    .snap  (snap)
  );

  // --------------------------------------------------------------------------
  // Candidates and selection
  // --------------------------------------------------------------------------
  mps_rnd #(
    .NUM_PORTS (NUM_PORTS)
  ) u_rnd (
    .clk   (clk),
    .rst_n (rst_n),
    .slot  (slot),
    .cfg   (cfg),
    .perm  (random_perm)
  );

  mps_sel #(
    .NUM_PORTS (NUM_PORTS)
  ) u_sel (
    .clk    (clk),
    .rst_n  (rst_n),
    .slot   (slot),
    .snap   (snap),
    .rnd    (random_perm),
    .issue  (issue),
    .chosen (chosen),
    .start  (search_start),
    .obs    (obs)
  );

  // --------------------------------------------------------------------------
  // Fill
  // --------------------------------------------------------------------------
  mps_fill #(
    .NUM_PORTS (NUM_PORTS)
  ) u_fill (
    .clk    (clk),
    .rst_n  (rst_n),
    .slot   (slot),
    .cfg    (cfg),
    .snap   (snap),
    .chosen (chosen),
    .issue  (issue),
    .grant  (grant),
    .xsel   (xsel),
    .credit (credit)
  );

endmodule
