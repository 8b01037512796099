// ============================================================================
// miter_m04.sv : fill against its M04 mutant at four ports
// ============================================================================

// Fill's input contract: the slot phase counts 0 to 7 from reset, one step a
// cycle, and chosen.valid is high in phase 4 only. Every other input is free.
module miter_m04
  import mps_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic [3:0]           input_enable,
  input  logic [3:0]           output_enable,
  input  logic [3:0][3:0]      avail_nonzero,
  input  logic                 chosen_valid,
  input  logic [3:0][1:0]      chosen_perm,
  input  logic [3:0]           credit_return
);

  localparam int NUM_PORTS = 4;

  // --------------------------------------------------------------------------
  // Reset and slot timer
  // --------------------------------------------------------------------------
  logic [1:0] step = 2'd0;

  always_ff @(posedge clk) begin
    if (step != 2'd2) begin
      step <= step + 2'd1;
    end
  end

  mps_slot_if slot ();

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot.phase <= '0;
      slot.slot  <= '0;
    end else begin
      slot.phase <= slot.phase + 3'd1;
      if (slot.phase == 3'd7) begin
        slot.slot <= slot.slot + 16'd1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Shared inputs
  // --------------------------------------------------------------------------
  mps_cfg_if    #(.NUM_PORTS(NUM_PORTS)) cfg ();
  mps_snap_if   #(.NUM_PORTS(NUM_PORTS)) snap ();
  mps_match_if  #(.NUM_PORTS(NUM_PORTS)) chosen ();
  mps_credit_if                          credit [NUM_PORTS] ();

  assign cfg.input_enable     = input_enable;
  assign cfg.output_enable    = output_enable;
  assign cfg.class_weight     = '0;
  assign cfg.weight_mode      = WEIGHT_QUEUE_LENGTH;
  assign cfg.age_threshold    = '0;
  assign cfg.age_boost        = '0;
  assign cfg.mc_age_threshold = '0;
  assign cfg.pack_timeout     = '0;
  assign cfg.rnd_seed         = '0;
  assign cfg.search_seed      = '0;
  assign cfg.seed_load        = 1'b0;
  assign snap.weight          = '0;
  assign snap.avail_nonzero   = avail_nonzero;
  assign chosen.valid         = chosen_valid;
  assign chosen.perm          = chosen_perm;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_credit
    assign credit[port].ret = credit_return[port];
  end

  // --------------------------------------------------------------------------
  // Both copies
  // --------------------------------------------------------------------------
  mps_issue_if  #(.NUM_PORTS(NUM_PORTS)) gold_issue ();
  mps_grant_if  #(.NUM_PORTS(NUM_PORTS)) gold_grant [NUM_PORTS] ();
  mps_xsel_if   #(.NUM_PORTS(NUM_PORTS)) gold_xsel ();
  mps_issue_if  #(.NUM_PORTS(NUM_PORTS)) gate_issue ();
  mps_grant_if  #(.NUM_PORTS(NUM_PORTS)) gate_grant [NUM_PORTS] ();
  mps_xsel_if   #(.NUM_PORTS(NUM_PORTS)) gate_xsel ();

  mps_fill #(
    .NUM_PORTS (NUM_PORTS)
  ) gold (
    .clk    (clk),
    .rst_n  (rst_n),
    .slot   (slot),
    .cfg    (cfg),
    .snap   (snap),
    .chosen (chosen),
    .issue  (gold_issue),
    .grant  (gold_grant),
    .xsel   (gold_xsel),
    .credit (credit)
  );

  mps_fill_mutant #(
    .NUM_PORTS (NUM_PORTS)
  ) gate (
    .clk    (clk),
    .rst_n  (rst_n),
    .slot   (slot),
    .cfg    (cfg),
    .snap   (snap),
    .chosen (chosen),
    .issue  (gate_issue),
    .grant  (gate_grant),
    .xsel   (gate_xsel),
    .credit (credit)
  );

  // --------------------------------------------------------------------------
  // Input contract and common start
  // --------------------------------------------------------------------------
  // The chosen register has no reset, so it is made equal in the cycle after
  // reset.
  always_comb begin
    if (step == 2'd0) begin
      assume (!rst_n);
    end
    if (step == 2'd1) begin
      assume (gold.chosen_q == gate.chosen_q);
    end
    if (chosen_valid) begin
      assume (slot.phase == 3'd4);
    end
  end

  // --------------------------------------------------------------------------
  // Every output equal in every cycle
  // --------------------------------------------------------------------------
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_compare
    always_comb begin
      if (step != 2'd0) begin
        assert (gold_grant[port].kind        == gate_grant[port].kind);
        assert (gold_grant[port].output_port == gate_grant[port].output_port);
      end
    end
  end

  always_comb begin
    if (step != 2'd0) begin
      assert (gold_issue.grant_valid    == gate_issue.grant_valid);
      assert (gold_issue.grant_output   == gate_issue.grant_output);
      assert (gold_issue.credit_nonzero == gate_issue.credit_nonzero);
      assert (gold_xsel.valid           == gate_xsel.valid);
      assert (gold_xsel.input_port      == gate_xsel.input_port);
    end
  end

  // --------------------------------------------------------------------------
  // State equal but for the pending flag (strengthens the induction)
  // --------------------------------------------------------------------------
  // The original holds the flag in phase 5 only, the mutant in phases 5 and 6.
  always_comb begin
    if (step != 2'd0) begin
      assert (gold.input_enable_q  == gate.input_enable_q);
      assert (gold.output_enable_q == gate.output_enable_q);
      assert (gold.chosen_q        == gate.chosen_q);
      assert (gold.credit_q        == gate.credit_q);
      assert (gold.return_count_q  == gate.return_count_q);
      assert (gold.grant_valid_q   == gate.grant_valid_q);
      assert (gold.grant_output_q  == gate.grant_output_q);
      assert (gold.select_valid_q[0]  == gate.select_valid_q[0]);
      assert (gold.select_valid_q[1]  == gate.select_valid_q[1]);
      assert (gold.select_source_q[0] == gate.select_source_q[0]);
      assert (gold.select_source_q[1] == gate.select_source_q[1]);
      if (gold.chosen_pending_q) begin
        assert (slot.phase == 3'd5);
      end
      if (gate.chosen_pending_q) begin
        assert ((slot.phase == 3'd5) || (slot.phase == 3'd6));
      end
      if (slot.phase == 3'd5) begin
        assert (gold.chosen_pending_q == gate.chosen_pending_q);
      end
    end
  end

endmodule
