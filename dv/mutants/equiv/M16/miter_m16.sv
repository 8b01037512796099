// ============================================================================
// miter_m16.sv : egress sequencer against its M16 mutant
// ============================================================================

module miter_m16
  import mps_pkg::*;
  import mps_egr_pkg::*;
#(
  parameter int NUM_PORTS = 2
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          out_active,
  input  logic [NUM_PORTS-1:0]          term_request,
  input  logic [NUM_PORTS-1:0]          source_clear,
  input  logic [HELD_W-1:0]             out_held,
  input  logic                          out_pop,
  input  logic                          next_hdr_ok,
  input  logic                          next_loaded,
  input  cell_header_t                  next_hdr,
  input  logic [1:0]                    fin_pending,
  input  logic                          issue_ok,
  input  logic                          ctx_wen,
  input  logic [CTX_MAX_W-1:0]          ctx_widx,
  input  logic [CTX_DATA_W-1:0]         ctx_wdata
);

  localparam int NUM_CTX = NUM_PORTS * 2 * NUM_CLASSES;
  localparam int PORT_W  = $clog2(NUM_PORTS);

  // --------------------------------------------------------------------------
  // Both copies on the same inputs
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0] gold_term_pending,   gate_term_pending;
  logic [NUM_PORTS-1:0] gold_term_open,      gate_term_open;
  logic                 gold_start_count,    gate_start_count;
  logic [PORT_W-1:0]    gold_start_source,   gate_start_source;
  logic                 gold_ends_done,      gate_ends_done;
  logic                 gold_next_buffer,    gate_next_buffer;
  logic                 gold_next_take,      gate_next_take;
  logic                 gold_release_now,    gate_release_now;
  logic                 gold_release_buffer, gate_release_buffer;
  logic                 gold_beat_issue,     gate_beat_issue;
  logic                 gold_op_valid,       gate_op_valid;
  egr_op_t              gold_op,             gate_op;
  logic [RESIDUE_W-1:0] gold_ctx_residue,    gate_ctx_residue;

  mps_egr_seq #(
    .NUM_PORTS (NUM_PORTS)
  ) gold (
    .clk            (clk),
    .rst_n          (rst_n),
    .out_active     (out_active),
    .term_request   (term_request),
    .source_clear   (source_clear),
    .term_open      (gold_term_open),
    .start_count    (gold_start_count),
    .start_source   (gold_start_source),
    .out_held       (out_held),
    .out_pop        (out_pop),
    .term_pending   (gold_term_pending),
    .ends_done      (gold_ends_done),
    .next_hdr_ok    (next_hdr_ok),
    .next_loaded    (next_loaded),
    .next_hdr       (next_hdr),
    .next_buffer    (gold_next_buffer),
    .next_take      (gold_next_take),
    .release_now    (gold_release_now),
    .release_buffer (gold_release_buffer),
    .fin_pending    (fin_pending),
    .issue_ok       (issue_ok),
    .beat_issue     (gold_beat_issue),
    .op_valid       (gold_op_valid),
    .op             (gold_op),
    .ctx_residue    (gold_ctx_residue),
    .ctx_wen        (ctx_wen),
    .ctx_widx       (ctx_widx),
    .ctx_wdata      (ctx_wdata)
  );

  mps_egr_seq_mutant #(
    .NUM_PORTS (NUM_PORTS)
  ) gate (
    .clk            (clk),
    .rst_n          (rst_n),
    .out_active     (out_active),
    .term_request   (term_request),
    .source_clear   (source_clear),
    .term_open      (gate_term_open),
    .start_count    (gate_start_count),
    .start_source   (gate_start_source),
    .out_held       (out_held),
    .out_pop        (out_pop),
    .term_pending   (gate_term_pending),
    .ends_done      (gate_ends_done),
    .next_hdr_ok    (next_hdr_ok),
    .next_loaded    (next_loaded),
    .next_hdr       (next_hdr),
    .next_buffer    (gate_next_buffer),
    .next_take      (gate_next_take),
    .release_now    (gate_release_now),
    .release_buffer (gate_release_buffer),
    .fin_pending    (fin_pending),
    .issue_ok       (issue_ok),
    .beat_issue     (gate_beat_issue),
    .op_valid       (gate_op_valid),
    .op             (gate_op),
    .ctx_residue    (gate_ctx_residue),
    .ctx_wen        (ctx_wen),
    .ctx_widx       (ctx_widx),
    .ctx_wdata      (ctx_wdata)
  );

  // --------------------------------------------------------------------------
  // Common start
  // --------------------------------------------------------------------------
  // Reset is held in the first cycle. The flops without reset (the operation
  // register and the context RAM) may load in that cycle from the state
  // before reset, so they are made equal in the cycle after: both copies
  // leave reset with one arbitrary content there.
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
      assume (gold.op == gate.op);
      assume (gold.u_ctx_ram.rdata == gate.u_ctx_ram.rdata);
      for (int i = 0; i < NUM_CTX; i++) begin
        assume (gold.u_ctx_ram.g_flops.memory[i] == gate.u_ctx_ram.g_flops.memory[i]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Every output equal in every cycle
  // --------------------------------------------------------------------------
  always_comb begin
    if (step != 2'd0) begin
      assert (gold_term_pending   == gate_term_pending);
      assert (gold_term_open      == gate_term_open);
      assert (gold_start_count    == gate_start_count);
      assert (gold_start_source   == gate_start_source);
      assert (gold_ends_done      == gate_ends_done);
      assert (gold_next_buffer    == gate_next_buffer);
      assert (gold_next_take      == gate_next_take);
      assert (gold_release_now    == gate_release_now);
      assert (gold_release_buffer == gate_release_buffer);
      assert (gold_beat_issue     == gate_beat_issue);
      assert (gold_op_valid       == gate_op_valid);
      assert (gold_op             == gate_op);
      assert (gold_ctx_residue    == gate_ctx_residue);
    end
  end

  // --------------------------------------------------------------------------
  // State equal but for the bypass flag (strengthens the induction)
  // --------------------------------------------------------------------------
  // The flag differs from reset until the first cell start, which loads it in
  // both copies. A cell is active only after a start.
  always_comb begin
    if (step != 2'd0) begin
      assert (gold.inpkt_q        == gate.inpkt_q);
      assert (gold.pref_state_q   == gate.pref_state_q);
      assert (gold.pref_inpkt_q   == gate.pref_inpkt_q);
      assert (gold.pref_count_q   == gate.pref_count_q);
      assert (gold.pref_ce_q      == gate.pref_ce_q);
      assert (gold.pref_started_q == gate.pref_started_q);
      assert (gold.active_q       == gate.active_q);
      assert (gold.first_q        == gate.first_q);
      assert (gold.mode_q         == gate.mode_q);
      assert (gold.buffer_q       == gate.buffer_q);
      assert (gold.term_q         == gate.term_q);
      assert (gold.open_q         == gate.open_q);
      assert (gold.count_q        == gate.count_q);
      assert (gold.lim_q          == gate.lim_q);
      assert (gold.prefix_q       == gate.prefix_q);
      assert (gold.ends_left_q    == gate.ends_left_q);
      assert (gold.end_offset_q   == gate.end_offset_q);
      assert (gold.end_error_q    == gate.end_error_q);
      assert (gold.tid_q          == gate.tid_q);
      assert (gold.ctx_q          == gate.ctx_q);
      assert (gold.cell_ce_q      == gate.cell_ce_q);
      assert (gold.ctx_ce_q       == gate.ctx_ce_q);
      assert (gold.new_packet_q   == gate.new_packet_q);
      assert (gold.started_q      == gate.started_q);
      assert (gold.last_valid_q   == gate.last_valid_q);
      assert (gold.last_ctx_q     == gate.last_ctx_q);
      assert (gold.last_inpkt_q   == gate.last_inpkt_q);
      assert (gold.last_count_q   == gate.last_count_q);
      assert (gold.last_ce_q      == gate.last_ce_q);
      assert (gold.last_started_q == gate.last_started_q);
      assert (gold.empty_q        == gate.empty_q);
      assert (gold.op_valid       == gate.op_valid);
      assert (gold.scan_busy_q    == gate.scan_busy_q);
      assert (gold.scan_all_q     == gate.scan_all_q);
      assert (gold.scan_wait_q    == gate.scan_wait_q);
      assert (gold.scan_source_q  == gate.scan_source_q);
      assert (gold.scan_index_q   == gate.scan_index_q);
      assert (gold.ended_q        == gate.ended_q);
      assert (gold.pending_q      == gate.pending_q);
      assert (gold.scanned_q      == gate.scanned_q);
      for (int source = 0; source < NUM_PORTS; source++) begin
        assert (gold.drain_q[source] == gate.drain_q[source]);
      end
      assert (gold.next_buffer    == gate.next_buffer);
      assert (gold.op             == gate.op);
      assert (gold.u_ctx_ram.rdata == gate.u_ctx_ram.rdata);
      for (int i = 0; i < NUM_CTX; i++) begin
        assert (gold.u_ctx_ram.g_flops.memory[i] == gate.u_ctx_ram.g_flops.memory[i]);
      end
      if (gold.active_q) begin
        assert (gold.bypass_q       == gate.bypass_q);
      end
    end
  end

endmodule
