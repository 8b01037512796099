// ============================================================================
// mps_sched.sv : scheduler of weights, candidates, selection and fill
// ============================================================================

// The observation port carries NUM_SEARCHERS + 3 candidates: the held
// matching, the searchers, the random candidate and the greedy candidate.
module mps_sched #(
  parameter int NUM_PORTS     = 16,
  parameter int NUM_SEARCHERS = 4
) (
  input logic                  clk,
  input logic                  rst_n,
        mps_slot_if.unit       slot,
        mps_cfg_if.unit        cfg,
        mps_qevt_if.sched      qevt  [NUM_PORTS],
        mps_grant_if.sched     grant [NUM_PORTS],
        mps_mchead_if.sched    mchead[NUM_PORTS],
        mps_credit_if.sched    credit[NUM_PORTS],
        mps_block_if.unit      block,
        mps_stat_if.fill       stat  [NUM_PORTS],
        mps_port_if.fill       port  [NUM_PORTS],
        mps_xsel_if.sched      xsel,
        mps_sched_obs_if.sched obs
);

  // --------------------------------------------------------------------------
  // Internal interfaces
  // --------------------------------------------------------------------------
  mps_snap_if #(.NUM_PORTS(NUM_PORTS)) snap ();
  mps_issue_if #(.NUM_PORTS(NUM_PORTS)) issue ();
  mps_match_if #(.NUM_PORTS(NUM_PORTS)) random_perm ();
  mps_match_if #(.NUM_PORTS(NUM_PORTS)) greedy_perm ();
  mps_match_if #(.NUM_PORTS(NUM_PORTS)) chosen ();
  mps_match_if #(.NUM_PORTS(NUM_PORTS)) search_start ();

  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int GIF_W = 2;

  logic [NUM_SEARCHERS-1:0][NUM_PORTS-1:0][           PORT_W-1:0] search_perm;
  logic [NUM_SEARCHERS-1:0][NUM_PORTS-1:0][mps_pkg::WEIGHT_W-1:0] search_weight;
  logic [    NUM_PORTS-1:0][NUM_PORTS-1:0][  mps_pkg::ELIG_W-1:0] ledger_elig;
  logic [    NUM_PORTS-1:0][NUM_PORTS-1:0][            GIF_W-1:0] ledger_gif;

  // --------------------------------------------------------------------------
  // Weights
  // --------------------------------------------------------------------------
  mps_wgt #(
    .NUM_PORTS(NUM_PORTS)
  ) u_wgt (
    .clk        (clk),
    .rst_n      (rst_n),
    .slot       (slot),
    .cfg        (cfg),
    .qevt       (qevt),
    .issue      (issue),
    .snap       (snap),
    .ledger_elig(ledger_elig),
    .ledger_gif (ledger_gif)
  );

  // --------------------------------------------------------------------------
  // Candidates and selection
  // --------------------------------------------------------------------------
  mps_rnd #(
    .NUM_PORTS(NUM_PORTS)
  ) u_rnd (
    .clk  (clk),
    .rst_n(rst_n),
    .slot (slot),
    .cfg  (cfg),
    .perm (random_perm)
  );

  mps_srch #(
    .NUM_PORTS    (NUM_PORTS),
    .NUM_SEARCHERS(NUM_SEARCHERS)
  ) u_srch (
    .clk          (clk),
    .rst_n        (rst_n),
    .slot         (slot),
    .cfg          (cfg),
    .snap         (snap),
    .start        (search_start),
    .result_perm  (search_perm),
    .result_weight(search_weight)
  );

  mps_grd #(
    .NUM_PORTS(NUM_PORTS)
  ) u_grd (
    .clk   (clk),
    .rst_n (rst_n),
    .slot  (slot),
    .snap  (snap),
    .greedy(greedy_perm)
  );

  mps_sel #(
    .NUM_PORTS    (NUM_PORTS),
    .NUM_SEARCHERS(NUM_SEARCHERS)
  ) u_sel (
    .clk          (clk),
    .rst_n        (rst_n),
    .slot         (slot),
    .snap         (snap),
    .search_perm  (search_perm),
    .search_weight(search_weight),
    .rnd          (random_perm),
    .greedy       (greedy_perm),
    .issue        (issue),
    .chosen       (chosen),
    .start        (search_start),
    .obs          (obs)
  );

  // --------------------------------------------------------------------------
  // Fill
  // --------------------------------------------------------------------------
  mps_fill #(
    .NUM_PORTS(NUM_PORTS)
  ) u_fill (
    .clk        (clk),
    .rst_n      (rst_n),
    .slot       (slot),
    .cfg        (cfg),
    .snap       (snap),
    .ledger_elig(ledger_elig),
    .ledger_gif (ledger_gif),
    .block      (block),
    .chosen     (chosen),
    .issue      (issue),
    .grant      (grant),
    .mchead     (mchead),
    .xsel       (xsel),
    .credit     (credit),
    .stat       (stat),
    .port       (port)
  );

endmodule
