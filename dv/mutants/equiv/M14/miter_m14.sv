// ============================================================================
// miter_m14.sv : egress realigner against its M14 mutant
// ============================================================================

// The beat fields are compared in the cycles where beat_valid is high, which
// are the only cycles in which the egress output queue writes them. Every
// other output is compared in every cycle.
module miter_m14
  import mps_pkg::*;
  import mps_egr_pkg::*;
(
  input  logic                                       clk,
  input  logic                                       rst_n,
  input  logic                                       op_valid,
  input  egr_op_t                                    op,
  input  logic [1:0][BEATS_PER_CELL-1:0][BEAT_W-1:0] cells,
  input  logic [RESIDUE_W-1:0]                       ctx_residue
);

  // --------------------------------------------------------------------------
  // Both copies on the same inputs
  // --------------------------------------------------------------------------
  logic [1:0]                    gold_fin_pending, gate_fin_pending;
  logic                          gold_beat_valid,  gate_beat_valid;
  logic [BEAT_W-1:0]             gold_beat_data,   gate_beat_data;
  logic [KEEP_W-1:0]             gold_beat_keep,   gate_beat_keep;
  logic                          gold_beat_last,   gate_beat_last;
  logic                          gold_beat_error,  gate_beat_error;
  logic [TID_W-1:0]              gold_beat_tid,    gate_beat_tid;
  logic                          gold_ctx_wen,     gate_ctx_wen;
  logic [CTX_MAX_W-1:0]          gold_ctx_widx,    gate_ctx_widx;
  logic [PREFIX_W+RESIDUE_W-1:0] gold_ctx_wdata,   gate_ctx_wdata;

  mps_egr_align gold (
    .clk         (clk),
    .rst_n       (rst_n),
    .op_valid    (op_valid),
    .op          (op),
    .cells       (cells),
    .ctx_residue (ctx_residue),
    .fin_pending (gold_fin_pending),
    .beat_valid  (gold_beat_valid),
    .beat_data   (gold_beat_data),
    .beat_keep   (gold_beat_keep),
    .beat_last   (gold_beat_last),
    .beat_error  (gold_beat_error),
    .beat_tid    (gold_beat_tid),
    .ctx_wen     (gold_ctx_wen),
    .ctx_widx    (gold_ctx_widx),
    .ctx_wdata   (gold_ctx_wdata)
  );

  mps_egr_align_mutant gate (
    .clk         (clk),
    .rst_n       (rst_n),
    .op_valid    (op_valid),
    .op          (op),
    .cells       (cells),
    .ctx_residue (ctx_residue),
    .fin_pending (gate_fin_pending),
    .beat_valid  (gate_beat_valid),
    .beat_data   (gate_beat_data),
    .beat_keep   (gate_beat_keep),
    .beat_last   (gate_beat_last),
    .beat_error  (gate_beat_error),
    .beat_tid    (gate_beat_tid),
    .ctx_wen     (gate_ctx_wen),
    .ctx_widx    (gate_ctx_widx),
    .ctx_wdata   (gate_ctx_wdata)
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
      assume (gold.b_main_q      == gate.b_main_q);
      assume (gold.b_tail_q      == gate.b_tail_q);
      assume (gold.b_residue_q   == gate.b_residue_q);
      assume (gold.fin_residue_q == gate.fin_residue_q);
      assume (gold.beat_data     == gate.beat_data);
      assume (gold.beat_keep     == gate.beat_keep);
      assume (gold.beat_last     == gate.beat_last);
      assume (gold.beat_error    == gate.beat_error);
      assume (gold.beat_tid      == gate.beat_tid);
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  always_comb begin
    if (step != 2'd0) begin
      assert (gold_beat_valid  == gate_beat_valid);
      assert (gold_fin_pending == gate_fin_pending);
      assert (gold_ctx_wen     == gate_ctx_wen);
      assert (gold_ctx_widx    == gate_ctx_widx);
      assert (gold_ctx_wdata   == gate_ctx_wdata);
      if (gold_beat_valid) begin
        assert (gold_beat_data  == gate_beat_data);
        assert (gold_beat_keep  == gate_beat_keep);
        assert (gold_beat_last  == gate_beat_last);
        assert (gold_beat_error == gate_beat_error);
        assert (gold_beat_tid   == gate_beat_tid);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage registers equal (strengthens the induction)
  // --------------------------------------------------------------------------
  always_comb begin
    if (step != 2'd0) begin
      assert (gold.b_valid_q     == gate.b_valid_q);
      assert (gold.b_op_q        == gate.b_op_q);
      assert (gold.b_main_q      == gate.b_main_q);
      assert (gold.b_tail_q      == gate.b_tail_q);
      assert (gold.b_residue_q   == gate.b_residue_q);
      assert (gold.fin_residue_q == gate.fin_residue_q);
      assert (gold.c_wen_q       == gate.c_wen_q);
      assert (gold.c_idx_q       == gate.c_idx_q);
      assert (gold.c_count_q     == gate.c_count_q);
      assert (gold.c_buffer_q    == gate.c_buffer_q);
    end
  end

endmodule
