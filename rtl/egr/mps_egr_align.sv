// ============================================================================
// mps_egr_align.sv : egress byte realigner and context write
// ============================================================================

module mps_egr_align
  import mps_pkg::*;
  import mps_egr_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Operation from the sequencer
  input  logic                                                    op_valid,
  input  egr_op_t                                                 op,
  input  logic    [          1:0][BEATS_PER_CELL-1:0][BEAT_W-1:0] cells,
  input  logic    [RESIDUE_W-1:0]                                 ctx_residue,
  output logic    [          1:0]                                 fin_pending,

  // Beat to the output queue
  output logic              beat_valid,
  output logic [BEAT_W-1:0] beat_data,
  output logic [KEEP_W-1:0] beat_keep,
  output logic              beat_last,
  output logic              beat_error,
  output logic              beat_ce,
  output logic              beat_first,
  output logic [ TID_W-1:0] beat_tid,

  // Context write
  output logic                  ctx_wen,
  output logic [ CTX_MAX_W-1:0] ctx_widx,
  output logic [CTX_DATA_W-1:0] ctx_wdata
);

  localparam int PAIR_W = 2 * BEAT_W;
  localparam int EXT_BEATS = BEATS_PER_CELL + 2;
  localparam int SEL_W = $clog2(EXT_BEATS);
  localparam int EXT_SLOTS = 1 << SEL_W;
  localparam int SHIFT_W = $clog2(BEAT_BYTES);

  // --------------------------------------------------------------------------
  // Stage A: beat pair select
  // --------------------------------------------------------------------------
  // Beat 0 of the extended cell stands below cell beat 0 and beat 9 past
  // beat 7. Their bytes are never kept, so they read as zero, and so do the
  // unused selects up to a power of two.
  logic [EXT_SLOTS-1:0][BEAT_W-1:0] ext;
  logic [    SEL_W-1:0]             main_sel;
  logic [    SEL_W-1:0]             tail_sel;

  always_comb begin
    ext                   = '0;
    ext[BEATS_PER_CELL:1] = cells[op.buffer];
  end

  assign main_sel = op.window[WINDOW_W-1:SHIFT_W];
  assign tail_sel = op.tail_window[WINDOW_W-1:SHIFT_W];

  // The buffer release acts in stage A only
  logic                    b_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  egr_op_t                 b_op_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [   PAIR_W-1:0] b_main_q;
  logic    [   PAIR_W-1:0] b_tail_q;
  logic    [RESIDUE_W-1:0] b_residue_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_op_q    <= '0;
    end else begin
      b_valid_q <= op_valid;
      if (op_valid) begin
        b_op_q <= op;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid) begin
      b_main_q    <= {ext[main_sel + SEL_W'(1)], ext[main_sel]};
      b_tail_q    <= {ext[tail_sel + SEL_W'(1)], ext[tail_sel]};
      b_residue_q <= ctx_residue;
    end
  end

  // --------------------------------------------------------------------------
  // Stage B: byte shift and residue merge
  // --------------------------------------------------------------------------
  logic [RESIDUE_W-1:0] fin_residue_q;
  logic [RESIDUE_W-1:0] residue;
  logic [   BEAT_W-1:0] main_shifted;
  logic [RESIDUE_W-1:0] tail_shifted;
  logic [   BEAT_W-1:0] merged;
  logic [   KEEP_W-1:0] keep;

  assign residue      = b_op_q.res_bypass ? fin_residue_q : b_residue_q;
  assign main_shifted = BEAT_W'(b_main_q >> {b_op_q.window[SHIFT_W-1:0], 3'b000});
  assign tail_shifted = RESIDUE_W'(b_tail_q >> {b_op_q.tail_window[SHIFT_W-1:0], 3'b000});

  always_comb begin
    merged = main_shifted;
    for (int j = 0; j < RESIDUE_MAX; j++) begin
      if (PREFIX_W'(j) < b_op_q.prefix) begin
        merged[8*j+:8] = residue[8*j+:8];
      end
    end
  end

  always_comb begin
    keep = '0;
    for (int j = 0; j < KEEP_W; j++) begin
      keep[j] = (COUNT_W'(j) < b_op_q.count);
    end
  end

  logic                 c_wen_q;
  logic [CTX_MAX_W-1:0] c_idx_q;
  logic [ PREFIX_W-1:0] c_count_q;
  logic                 c_ce_q;
  logic                 c_started_q;
  logic                 c_buffer_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid  <= 1'b0;
      c_wen_q     <= 1'b0;
      c_idx_q     <= '0;
      c_count_q   <= '0;
      c_ce_q      <= 1'b0;
      c_started_q <= 1'b0;
      c_buffer_q  <= 1'b0;
    end else begin
      beat_valid <= b_valid_q && b_op_q.beat;
      c_wen_q    <= b_valid_q && b_op_q.fin;
      if (b_valid_q && b_op_q.fin) begin
        c_idx_q     <= b_op_q.ctx;
        c_count_q   <= b_op_q.fin_count;
        c_ce_q      <= b_op_q.fin_ce;
        c_started_q <= b_op_q.fin_started;
        c_buffer_q  <= b_op_q.buffer;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid_q && b_op_q.beat) begin
      beat_data  <= merged;
      beat_keep  <= keep;
      beat_last  <= b_op_q.last;
      beat_error <= b_op_q.error;
      beat_ce    <= b_op_q.ce;
      beat_first <= b_op_q.first;
      beat_tid   <= b_op_q.tid;
    end
    if (b_valid_q && b_op_q.fin) begin
      fin_residue_q <= b_op_q.fin_tail ? tail_shifted : merged[RESIDUE_W-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Stage C: context write
  // --------------------------------------------------------------------------
  assign ctx_wen   = c_wen_q;
  assign ctx_widx  = c_idx_q;
  assign ctx_wdata = {c_started_q, c_ce_q, c_count_q, fin_residue_q};

  always_comb begin
    fin_pending = '0;
    if (op_valid && op.fin) begin
      fin_pending[op.buffer] = 1'b1;
    end
    if (b_valid_q && b_op_q.fin) begin
      fin_pending[b_op_q.buffer] = 1'b1;
    end
    if (c_wen_q) begin
      fin_pending[c_buffer_q] = 1'b1;
    end
  end

endmodule
