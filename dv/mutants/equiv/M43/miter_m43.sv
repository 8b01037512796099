// ============================================================================
// miter_m43.sv : fill unit against its M43 mutant
// ============================================================================

// Both copies of the fill unit run at four ports on the same inputs. The slot
// phase counts as the slot timer drives it, and the multicast heads change
// only at the end of phase 6, as the buffer manager presents them. Every other
// input is free in every cycle.
module miter_m43
  import mps_pkg::*;
  import mps_syn_pkg::*;
#(
  parameter  int NUM_PORTS = 4,
  localparam int PORT_W    = $clog2(NUM_PORTS),
  localparam int CFG_W     = cfg_width(NUM_PORTS)
) (
  input  logic                                                   clk,
  input  logic                                                   rst_n,
  input  logic [     CFG_W-1:0]                                  cfg_bits,
  input  logic [      TS_W-1:0]                                  slot_slot,
  input  logic [ NUM_PORTS-1:0][  NUM_PORTS-1:0]                 avail_nonzero,
  input  logic [ NUM_PORTS-1:0][  NUM_PORTS-1:0][    ELIG_W-1:0] ledger_elig,
  input  logic [ NUM_PORTS-1:0][  NUM_PORTS-1:0][         1:0]   ledger_gif,
  input  logic [ NUM_PORTS-1:0][NUM_CLASSES-1:0]                 blocked,
  input  logic                                                   chosen_valid,
  input  logic [ NUM_PORTS-1:0][     PORT_W-1:0]                 chosen_perm,
  input  logic [ NUM_PORTS-1:0][NUM_CLASSES-1:0]                 head_valid_in,
  input  logic [ NUM_PORTS-1:0][NUM_CLASSES-1:0][ NUM_PORTS-1:0] head_fanout_in,
  input  logic [ NUM_PORTS-1:0][NUM_CLASSES-1:0][      TS_W-1:0] head_ts_in,
  input  logic [ NUM_PORTS-1:0]                                  credit_ret
);

  // --------------------------------------------------------------------------
  // Slot phase and multicast heads
  // --------------------------------------------------------------------------
  logic [PHASE_W-1:0]                                   slot_phase;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]                head_valid_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] head_fanout_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][     TS_W-1:0] head_ts_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_phase <= '0;
    end else begin
      slot_phase <= slot_phase + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_phase == PHASE_EVENT) begin
      head_valid_q  <= head_valid_in;
      head_fanout_q <= head_fanout_in;
      head_ts_q     <= head_ts_in;
    end
  end

  // --------------------------------------------------------------------------
  // Both copies on the same inputs
  // --------------------------------------------------------------------------
  logic        [NUM_PORTS-1:0]              gold_issue_grant_valid,    gate_issue_grant_valid;
  logic        [NUM_PORTS-1:0][PORT_W-1:0]  gold_issue_grant_output,   gate_issue_grant_output;
  logic        [NUM_PORTS-1:0]              gold_issue_credit_nonzero, gate_issue_credit_nonzero;
  grant_kind_e [NUM_PORTS-1:0]              gold_grant_kind,           gate_grant_kind;
  logic        [NUM_PORTS-1:0][PORT_W-1:0]  gold_grant_output,         gate_grant_output;
  logic        [NUM_PORTS-1:0]              gold_grant_free,           gate_grant_free;
  logic        [NUM_PORTS-1:0][CLASS_W-1:0] gold_grant_class,          gate_grant_class;
  logic        [NUM_PORTS-1:0]              gold_stat_no_credit,       gate_stat_no_credit;
  logic        [NUM_PORTS-1:0]              gold_credit_full,          gate_credit_full;
  logic        [NUM_PORTS-1:0]              gold_select_valid,         gate_select_valid;
  logic        [NUM_PORTS-1:0][PORT_W-1:0]  gold_select_input,         gate_select_input;

  mps_syn_fill #(
    .NUM_PORTS(NUM_PORTS)
  ) gold (
    .clk                 (clk),
    .rst_n               (rst_n),
    .slot_phase          (slot_phase),
    .slot_slot           (slot_slot),
    .cfg_bits            (cfg_bits),
    .avail_nonzero       (avail_nonzero),
    .ledger_elig         (ledger_elig),
    .ledger_gif          (ledger_gif),
    .blocked             (blocked),
    .chosen_valid        (chosen_valid),
    .chosen_perm         (chosen_perm),
    .issue_grant_valid   (gold_issue_grant_valid),
    .issue_grant_output  (gold_issue_grant_output),
    .issue_credit_nonzero(gold_issue_credit_nonzero),
    .grant_kind          (gold_grant_kind),
    .grant_output        (gold_grant_output),
    .grant_free          (gold_grant_free),
    .grant_class         (gold_grant_class),
    .mchead_valid        (head_valid_q),
    .mchead_fanout       (head_fanout_q),
    .mchead_ts           (head_ts_q),
    .credit_ret          (credit_ret),
    .stat_no_credit      (gold_stat_no_credit),
    .credit_full         (gold_credit_full),
    .select_valid        (gold_select_valid),
    .select_input        (gold_select_input)
  );

  mps_syn_fill_mutant #(
    .NUM_PORTS(NUM_PORTS)
  ) gate (
    .clk                 (clk),
    .rst_n               (rst_n),
    .slot_phase          (slot_phase),
    .slot_slot           (slot_slot),
    .cfg_bits            (cfg_bits),
    .avail_nonzero       (avail_nonzero),
    .ledger_elig         (ledger_elig),
    .ledger_gif          (ledger_gif),
    .blocked             (blocked),
    .chosen_valid        (chosen_valid),
    .chosen_perm         (chosen_perm),
    .issue_grant_valid   (gate_issue_grant_valid),
    .issue_grant_output  (gate_issue_grant_output),
    .issue_credit_nonzero(gate_issue_credit_nonzero),
    .grant_kind          (gate_grant_kind),
    .grant_output        (gate_grant_output),
    .grant_free          (gate_grant_free),
    .grant_class         (gate_grant_class),
    .mchead_valid        (head_valid_q),
    .mchead_fanout       (head_fanout_q),
    .mchead_ts           (head_ts_q),
    .credit_ret          (credit_ret),
    .stat_no_credit      (gate_stat_no_credit),
    .credit_full         (gate_credit_full),
    .select_valid        (gate_select_valid),
    .select_input        (gate_select_input)
  );

  // --------------------------------------------------------------------------
  // Common start
  // --------------------------------------------------------------------------
  // Reset is held in the first cycle, and the flops without reset are made
  // equal in the cycle after it.
  logic [1:0] step = 2'd0;

  always_ff @(posedge clk) begin
    if (step != 2'd2) begin
      step <= step + 2'd1;
    end
  end

  always_comb begin
    if (step == 2'd0) begin
      assume (!rst_n);
    end
    if (step == 2'd1) begin
      assume (gold.u_fill.grant_output_q          == gate.u_fill.grant_output_q);
      assume (gold.u_fill.output_source_q         == gate.u_fill.output_source_q);
      assume (gold.u_fill.u_round.input_open_q    == gate.u_fill.u_round.input_open_q);
      assume (gold.u_fill.u_round.output_open_q   == gate.u_fill.u_round.output_open_q);
      assume (gold.u_fill.u_round.base_request_q  == gate.u_fill.u_round.base_request_q);
      assume (gold.u_fill.u_round.chosen_q        == gate.u_fill.u_round.chosen_q);
      assume (gold.u_fill.u_round.kept_q          == gate.u_fill.u_round.kept_q);
      assume (gold.u_fill.u_round.kept_output_q   == gate.u_fill.u_round.kept_output_q);
      assume (gold.u_fill.u_round.offer_q         == gate.u_fill.u_round.offer_q);
      assume (gold.u_fill.u_round.granted_input_q == gate.u_fill.u_round.granted_input_q);
      assume (gold.u_fill.u_round.offered_q       == gate.u_fill.u_round.offered_q);
      assume (gold.u_fill.u_mcast.old_q           == gate.u_fill.u_mcast.old_q);
      assume (gold.u_fill.u_mcast.older_q         == gate.u_fill.u_mcast.older_q);
      assume (gold.u_fill.u_mcast.residual_q      == gate.u_fill.u_mcast.residual_q);
      assume (gold.u_fill.u_mcast.open_residual_q == gate.u_fill.u_mcast.open_residual_q);
      assume (gold.u_fill.u_mcast.release_q       == gate.u_fill.u_mcast.release_q);
      assume (gold.u_fill.u_mcast.aged_q          == gate.u_fill.u_mcast.aged_q);
      assume (gold.u_fill.u_mcast.reserved_q      == gate.u_fill.u_mcast.reserved_q);
      assume (gold.u_fill.u_mcast.reserving_q     == gate.u_fill.u_mcast.reserving_q);
    end
  end

  // --------------------------------------------------------------------------
  // Every output equal in every cycle
  // --------------------------------------------------------------------------
  always_comb begin
    if (step != 2'd0) begin
      assert (gold_issue_grant_valid    == gate_issue_grant_valid);
      assert (gold_issue_grant_output   == gate_issue_grant_output);
      assert (gold_issue_credit_nonzero == gate_issue_credit_nonzero);
      assert (gold_grant_kind           == gate_grant_kind);
      assert (gold_grant_output         == gate_grant_output);
      assert (gold_grant_free           == gate_grant_free);
      assert (gold_grant_class          == gate_grant_class);
      assert (gold_stat_no_credit       == gate_stat_no_credit);
      assert (gold_credit_full          == gate_credit_full);
      assert (gold_select_valid         == gate_select_valid);
      assert (gold_select_input         == gate_select_input);
    end
  end

  // --------------------------------------------------------------------------
  // Phase strobes follow the slot phase (strengthens the induction)
  // --------------------------------------------------------------------------
  always_comb begin
    if (step != 2'd0) begin
      assert (gold.u_fill.ledger_update  == (slot_phase == PHASE_EVENT));
      assert (gold.u_fill.age_row_q      == {NUM_PORTS{slot_phase == PHASE_SNAPSHOT}});
      assert (gold.u_fill.nominate_row_q == {NUM_PORTS{slot_phase == 3'd0}});
      assert (gold.u_fill.load_row_q     == {NUM_PORTS{slot_phase == 3'd1}});
      assert (gold.u_fill.reserve_row_q  == {NUM_PORTS{slot_phase == 3'd2}});
      assert (gold.u_fill.request_row_q  == {NUM_PORTS{slot_phase == 3'd3}});
      assert (gold.u_fill.round_row_q    == {NUM_PORTS{slot_phase == 3'd4}});
      assert (gold.u_fill.accept_row_q   == {NUM_PORTS{slot_phase == PHASE_EVENT - 3'd1}});
      assert (gold.u_fill.ledger_row_q   == {NUM_PORTS{slot_phase == PHASE_EVENT}});
    end
  end

  // --------------------------------------------------------------------------
  // Nominated heads stay valid (strengthens the induction)
  // --------------------------------------------------------------------------
  // A head is nominated in phase 0 only when it is valid, and the heads hold
  // until the end of phase 6, so the residual load of phase 1 takes the
  // fanout of a head whose loaded flag is clear and never the held residual.
  always_comb begin
    if ((step != 2'd0) && (slot_phase >= 3'd1) && (slot_phase <= PHASE_EVENT)) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        assert ((gold.u_fill.u_mcast.nominee_onehot_q[i] & ~head_valid_q[i]) == '0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // State equal but for held residuals with the loaded flag clear
  // (strengthens the induction)
  // --------------------------------------------------------------------------
  always_comb begin
    if (step != 2'd0) begin
      assert (gold.u_fill.ledger_update      == gate.u_fill.ledger_update);
      assert (gold.u_fill.age_row_q          == gate.u_fill.age_row_q);
      assert (gold.u_fill.nominate_row_q     == gate.u_fill.nominate_row_q);
      assert (gold.u_fill.load_row_q         == gate.u_fill.load_row_q);
      assert (gold.u_fill.reserve_row_q      == gate.u_fill.reserve_row_q);
      assert (gold.u_fill.request_row_q      == gate.u_fill.request_row_q);
      assert (gold.u_fill.round_row_q        == gate.u_fill.round_row_q);
      assert (gold.u_fill.accept_row_q       == gate.u_fill.accept_row_q);
      assert (gold.u_fill.ledger_row_q       == gate.u_fill.ledger_row_q);
      assert (gold.u_fill.stamp              == gate.u_fill.stamp);
      assert (gold.u_fill.input_enable_q     == gate.u_fill.input_enable_q);
      assert (gold.u_fill.output_enable_q    == gate.u_fill.output_enable_q);
      assert (gold.u_fill.mc_age_threshold_q == gate.u_fill.mc_age_threshold_q);
      assert (gold.u_fill.grant_kind_q       == gate.u_fill.grant_kind_q);
      assert (gold.u_fill.grant_output_q     == gate.u_fill.grant_output_q);
      assert (gold.u_fill.grant_free_q       == gate.u_fill.grant_free_q);
      assert (gold.u_fill.grant_class_q      == gate.u_fill.grant_class_q);
      assert (gold.u_fill.grant_unicast_q    == gate.u_fill.grant_unicast_q);
      assert (gold.u_fill.output_granted_q   == gate.u_fill.output_granted_q);
      assert (gold.u_fill.output_source_q    == gate.u_fill.output_source_q);
      assert (gold.u_fill.credit_q           == gate.u_fill.credit_q);
      assert (gold.u_fill.return_count_q     == gate.u_fill.return_count_q);
      assert (gold.u_fill.no_credit_q        == gate.u_fill.no_credit_q);
      assert (gold.u_fill.select_valid_q[0]  == gate.u_fill.select_valid_q[0]);
      assert (gold.u_fill.select_valid_q[1]  == gate.u_fill.select_valid_q[1]);
      assert (gold.u_fill.select_source_q[0] == gate.u_fill.select_source_q[0]);
      assert (gold.u_fill.select_source_q[1] == gate.u_fill.select_source_q[1]);
      assert (gold.u_fill.xsel_valid_q       == gate.u_fill.xsel_valid_q);

      assert (gold.u_fill.u_round.input_open_q     == gate.u_fill.u_round.input_open_q);
      assert (gold.u_fill.u_round.output_open_q    == gate.u_fill.u_round.output_open_q);
      assert (gold.u_fill.u_round.base_request_q   == gate.u_fill.u_round.base_request_q);
      assert (gold.u_fill.u_round.round_valid_q    == gate.u_fill.u_round.round_valid_q);
      assert (gold.u_fill.u_round.chosen_q         == gate.u_fill.u_round.chosen_q);
      assert (gold.u_fill.u_round.kept_q           == gate.u_fill.u_round.kept_q);
      assert (gold.u_fill.u_round.kept_output_q    == gate.u_fill.u_round.kept_output_q);
      assert (gold.u_fill.u_round.offer_q          == gate.u_fill.u_round.offer_q);
      assert (gold.u_fill.u_round.granted_input_q  == gate.u_fill.u_round.granted_input_q);
      assert (gold.u_fill.u_round.offered_q        == gate.u_fill.u_round.offered_q);
      assert (gold.u_fill.u_round.grant_pointer_q  == gate.u_fill.u_round.grant_pointer_q);
      assert (gold.u_fill.u_round.accept_pointer_q == gate.u_fill.u_round.accept_pointer_q);

      assert (gold.u_fill.u_mcast.old_q            == gate.u_fill.u_mcast.old_q);
      assert (gold.u_fill.u_mcast.older_q          == gate.u_fill.u_mcast.older_q);
      assert (gold.u_fill.u_mcast.nominated_q      == gate.u_fill.u_mcast.nominated_q);
      assert (gold.u_fill.u_mcast.nominee_class_q  == gate.u_fill.u_mcast.nominee_class_q);
      assert (gold.u_fill.u_mcast.nominee_onehot_q == gate.u_fill.u_mcast.nominee_onehot_q);
      assert (gold.u_fill.u_mcast.residual_q       == gate.u_fill.u_mcast.residual_q);
      assert (gold.u_fill.u_mcast.open_residual_q  == gate.u_fill.u_mcast.open_residual_q);
      assert (gold.u_fill.u_mcast.release_q        == gate.u_fill.u_mcast.release_q);
      assert (gold.u_fill.u_mcast.aged_q           == gate.u_fill.u_mcast.aged_q);
      assert (gold.u_fill.u_mcast.reserved_q       == gate.u_fill.u_mcast.reserved_q);
      assert (gold.u_fill.u_mcast.reserving_q      == gate.u_fill.u_mcast.reserving_q);
      assert (gold.u_fill.u_mcast.loaded_q         == gate.u_fill.u_mcast.loaded_q);
      assert (gold.u_fill.u_mcast.saturated_q      == gate.u_fill.u_mcast.saturated_q);
      assert (gold.u_fill.u_mcast.pointer_class_q  == gate.u_fill.u_mcast.pointer_class_q);
      assert (gold.u_fill.u_mcast.pointer_q        == gate.u_fill.u_mcast.pointer_q);
    end
  end

  // The mutant fills the held residual of a disabled input with ones. The
  // two copies differ there only while the loaded flag is clear.
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_held
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      always_comb begin
        if ((step != 2'd0) && gold.u_fill.u_mcast.loaded_q[i][c]) begin
          assert (gold.u_fill.u_mcast.held_residual_q[i][c]
                  == gate.u_fill.u_mcast.held_residual_q[i][c]);
        end
      end
    end
  end

endmodule
