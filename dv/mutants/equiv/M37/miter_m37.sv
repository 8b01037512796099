// ============================================================================
// miter_m37.sv : register block against its M37 mutant
// ============================================================================

module miter_m37
  import mps_pkg::*;
  import mps_syn_pkg::*;
#(
  parameter int NUM_PORTS     = 2,
  parameter int NUM_SEARCHERS = 2,
  parameter int NUM_CELLS     = 512
) (
  input  logic                                              clk,
  input  logic                                              rst_n,
  input  logic                                              psel,
  input  logic                                              penable,
  input  logic                                              pwrite,
  input  logic [                    15:0]                   paddr,
  input  logic [                    31:0]                   pwdata,
  input  logic [                     3:0]                   pstrb,
  input  logic [                     2:0]                   pprot,
  input  logic [           NUM_PORTS-1:0]                   stat_rx_packet,
  input  logic [           NUM_PORTS-1:0]                   stat_rx_multicast,
  input  logic [           NUM_PORTS-1:0][STAT_BYTES_W-1:0] stat_rx_bytes,
  input  logic [           NUM_PORTS-1:0]                   stat_drop_dest,
  input  logic [           NUM_PORTS-1:0]                   stat_drop_format,
  input  logic [           NUM_PORTS-1:0]                   stat_drop_disabled,
  input  logic [           NUM_PORTS-1:0]                   stat_drop_group,
  input  logic [           NUM_PORTS-1:0]                   stat_cell_enqueued,
  input  logic [           NUM_PORTS-1:0][ BUF_COUNT_W-1:0] stat_cells_held,
  input  logic [           NUM_PORTS-1:0]                   stat_no_credit,
  input  logic [           NUM_PORTS-1:0]                   stat_tx_packet,
  input  logic [           NUM_PORTS-1:0]                   stat_tx_error,
  input  logic [           NUM_PORTS-1:0]                   stat_tx_multicast,
  input  logic [           NUM_PORTS-1:0][STAT_BYTES_W-1:0] stat_tx_bytes,
  input  logic [           NUM_PORTS-1:0]                   stat_null_cell,
  input  logic [           NUM_PORTS-1:0][FIFO_COUNT_W-1:0] stat_fifo_level,
  input  logic [           NUM_PORTS-1:0]                   stat_paused_slot,
  input  logic [           NUM_PORTS-1:0]                   stat_xoff_slot,
  input  logic [           NUM_PORTS-1:0]                   stat_cell_marked,
  input  logic [           NUM_PORTS-1:0]                   stat_tx_marked,
  input  logic [           NUM_PORTS-1:0][ NUM_CLASSES-1:0] pfc_paused,
  input  logic [           NUM_PORTS-1:0][ NUM_CLASSES-1:0] pfc_watchdog,
  input  logic [           NUM_PORTS-1:0][ NUM_CLASSES-1:0] pfc_xoff,
  input  logic [           NUM_PORTS-1:0]                   ing_quiet,
  input  logic [           NUM_PORTS-1:0]                   vbm_flushed,
  input  logic [           NUM_PORTS-1:0]                   term_request,
  input  logic [           NUM_PORTS-1:0]                   output_flushing,
  input  logic [           NUM_PORTS-1:0]                   egr_quiet,
  input  logic [           NUM_PORTS-1:0][   NUM_PORTS-1:0] term_pending,
  input  logic [           NUM_PORTS-1:0]                   credit_full
);

  localparam int CFG_W = cfg_width(NUM_PORTS);

  // --------------------------------------------------------------------------
  // Both copies on the same inputs
  // --------------------------------------------------------------------------
  logic [31:0]      gold_prdata,   gate_prdata;
  logic             gold_pready,   gate_pready;
  logic             gold_pslverr,  gate_pslverr;
  logic [CFG_W-1:0] gold_cfg_bits, gate_cfg_bits;
  logic             gold_irq,      gate_irq;

  mps_syn_csr #(
    .NUM_PORTS     (NUM_PORTS),
    .NUM_SEARCHERS (NUM_SEARCHERS),
    .NUM_CELLS     (NUM_CELLS)
  ) gold (
    .clk                (clk),
    .rst_n              (rst_n),
    .psel               (psel),
    .penable            (penable),
    .pwrite             (pwrite),
    .paddr              (paddr),
    .pwdata             (pwdata),
    .pstrb              (pstrb),
    .pprot              (pprot),
    .stat_rx_packet     (stat_rx_packet),
    .stat_rx_multicast  (stat_rx_multicast),
    .stat_rx_bytes      (stat_rx_bytes),
    .stat_drop_dest     (stat_drop_dest),
    .stat_drop_format   (stat_drop_format),
    .stat_drop_disabled (stat_drop_disabled),
    .stat_drop_group    (stat_drop_group),
    .stat_cell_enqueued (stat_cell_enqueued),
    .stat_cells_held    (stat_cells_held),
    .stat_no_credit     (stat_no_credit),
    .stat_tx_packet     (stat_tx_packet),
    .stat_tx_error      (stat_tx_error),
    .stat_tx_multicast  (stat_tx_multicast),
    .stat_tx_bytes      (stat_tx_bytes),
    .stat_null_cell     (stat_null_cell),
    .stat_fifo_level    (stat_fifo_level),
    .stat_paused_slot   (stat_paused_slot),
    .stat_xoff_slot     (stat_xoff_slot),
    .stat_cell_marked   (stat_cell_marked),
    .stat_tx_marked     (stat_tx_marked),
    .pfc_paused         (pfc_paused),
    .pfc_watchdog       (pfc_watchdog),
    .pfc_xoff           (pfc_xoff),
    .ing_quiet          (ing_quiet),
    .vbm_flushed        (vbm_flushed),
    .term_request       (term_request),
    .output_flushing    (output_flushing),
    .egr_quiet          (egr_quiet),
    .term_pending       (term_pending),
    .credit_full        (credit_full),
    .prdata             (gold_prdata),
    .pready             (gold_pready),
    .pslverr            (gold_pslverr),
    .cfg_bits           (gold_cfg_bits),
    .irq                (gold_irq)
  );

  mps_syn_csr_mutant #(
    .NUM_PORTS     (NUM_PORTS),
    .NUM_SEARCHERS (NUM_SEARCHERS),
    .NUM_CELLS     (NUM_CELLS)
  ) gate (
    .clk                (clk),
    .rst_n              (rst_n),
    .psel               (psel),
    .penable            (penable),
    .pwrite             (pwrite),
    .paddr              (paddr),
    .pwdata             (pwdata),
    .pstrb              (pstrb),
    .pprot              (pprot),
    .stat_rx_packet     (stat_rx_packet),
    .stat_rx_multicast  (stat_rx_multicast),
    .stat_rx_bytes      (stat_rx_bytes),
    .stat_drop_dest     (stat_drop_dest),
    .stat_drop_format   (stat_drop_format),
    .stat_drop_disabled (stat_drop_disabled),
    .stat_drop_group    (stat_drop_group),
    .stat_cell_enqueued (stat_cell_enqueued),
    .stat_cells_held    (stat_cells_held),
    .stat_no_credit     (stat_no_credit),
    .stat_tx_packet     (stat_tx_packet),
    .stat_tx_error      (stat_tx_error),
    .stat_tx_multicast  (stat_tx_multicast),
    .stat_tx_bytes      (stat_tx_bytes),
    .stat_null_cell     (stat_null_cell),
    .stat_fifo_level    (stat_fifo_level),
    .stat_paused_slot   (stat_paused_slot),
    .stat_xoff_slot     (stat_xoff_slot),
    .stat_cell_marked   (stat_cell_marked),
    .stat_tx_marked     (stat_tx_marked),
    .pfc_paused         (pfc_paused),
    .pfc_watchdog       (pfc_watchdog),
    .pfc_xoff           (pfc_xoff),
    .ing_quiet          (ing_quiet),
    .vbm_flushed        (vbm_flushed),
    .term_request       (term_request),
    .output_flushing    (output_flushing),
    .egr_quiet          (egr_quiet),
    .term_pending       (term_pending),
    .credit_full        (credit_full),
    .prdata             (gate_prdata),
    .pready             (gate_pready),
    .pslverr            (gate_pslverr),
    .cfg_bits           (gate_cfg_bits),
    .irq                (gate_irq)
  );

  // --------------------------------------------------------------------------
  // Common start
  // --------------------------------------------------------------------------
  // Reset is held in the first cycle, and every register of the block has a
  // reset, so both copies leave it in the same state.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // --------------------------------------------------------------------------
  // Every output equal in every cycle
  // --------------------------------------------------------------------------
  always_comb begin
    if (started) begin
      assert (gold_prdata   == gate_prdata);
      assert (gold_pready   == gate_pready);
      assert (gold_pslverr  == gate_pslverr);
      assert (gold_cfg_bits == gate_cfg_bits);
      assert (gold_irq      == gate_irq);
    end
  end

  // --------------------------------------------------------------------------
  // State equal but for the flow control read register (strengthens the
  // induction)
  // --------------------------------------------------------------------------
  // The mutant loads ones into that register on an access outside the flow
  // control area, which leaves pfc_area_q low, so prdata takes the other read
  // register. The two copies differ there only while pfc_area_q is low.
  always_comb begin
    if (started) begin
      assert (gold.u_csr.ready_q            == gate.u_csr.ready_q);
      assert (gold.u_csr.weight_mode_q      == gate.u_csr.weight_mode_q);
      assert (gold.u_csr.class_weight_q     == gate.u_csr.class_weight_q);
      assert (gold.u_csr.age_threshold_q    == gate.u_csr.age_threshold_q);
      assert (gold.u_csr.age_boost_q        == gate.u_csr.age_boost_q);
      assert (gold.u_csr.mc_age_threshold_q == gate.u_csr.mc_age_threshold_q);
      assert (gold.u_csr.pack_timeout_q     == gate.u_csr.pack_timeout_q);
      assert (gold.u_csr.rnd_seed_q         == gate.u_csr.rnd_seed_q);
      assert (gold.u_csr.search_seed_q      == gate.u_csr.search_seed_q);
      assert (gold.u_csr.int_enable_q       == gate.u_csr.int_enable_q);
      assert (gold.u_csr.seed_load_q        == gate.u_csr.seed_load_q);
      assert (gold.u_csr.input_enable_q     == gate.u_csr.input_enable_q);
      assert (gold.u_csr.output_enable_q    == gate.u_csr.output_enable_q);
      assert (gold.u_csr.input_clear_q      == gate.u_csr.input_clear_q);
      assert (gold.u_csr.output_clear_q     == gate.u_csr.output_clear_q);
      assert (gold.u_csr.input_active_q     == gate.u_csr.input_active_q);
      assert (gold.u_csr.output_active_q    == gate.u_csr.output_active_q);
      assert (gold.u_csr.input_done_q       == gate.u_csr.input_done_q);
      assert (gold.u_csr.output_done_q      == gate.u_csr.output_done_q);
      assert (gold.u_csr.term_seen_q        == gate.u_csr.term_seen_q);
      assert (gold.u_csr.term_settled_q     == gate.u_csr.term_settled_q);
      assert (gold.u_csr.group_q            == gate.u_csr.group_q);
      assert (gold.u_csr.access_stat_q      == gate.u_csr.access_stat_q);
      assert (gold.u_csr.access_extended_q  == gate.u_csr.access_extended_q);
      assert (gold.u_csr.access_pfc_q       == gate.u_csr.access_pfc_q);
      assert (gold.u_csr.access_mark_q      == gate.u_csr.access_mark_q);
      assert (gold.u_csr.access_port_q      == gate.u_csr.access_port_q);
      assert (gold.u_csr.access_word_q      == gate.u_csr.access_word_q);
      assert (gold.u_csr.int_status_q       == gate.u_csr.int_status_q);
      assert (gold.u_csr.irq_q              == gate.u_csr.irq_q);
      assert (gold.u_csr.read_data_q        == gate.u_csr.read_data_q);
      assert (gold.u_csr.pfc_area_q         == gate.u_csr.pfc_area_q);
      assert (gold.u_csr.error_q            == gate.u_csr.error_q);
      if (gold.u_csr.pfc_area_q) begin
        assert (gold.u_csr.pfc_read_q == gate.u_csr.pfc_read_q);
      end

      assert (gold.u_csr.u_pfc.pause_enable_q    == gate.u_csr.u_pfc.pause_enable_q);
      assert (gold.u_csr.u_pfc.class_limit_q     == gate.u_csr.u_pfc.class_limit_q);
      assert (gold.u_csr.u_pfc.watchdog_slots_q  == gate.u_csr.u_pfc.watchdog_slots_q);
      assert (gold.u_csr.u_pfc.xoff_threshold_q  == gate.u_csr.u_pfc.xoff_threshold_q);
      assert (gold.u_csr.u_pfc.xon_threshold_q   == gate.u_csr.u_pfc.xon_threshold_q);
      assert (gold.u_csr.u_pfc.watchdog_event_q  == gate.u_csr.u_pfc.watchdog_event_q);
      assert (gold.u_csr.u_pfc.watchdog_status_q == gate.u_csr.u_pfc.watchdog_status_q);

      assert (gold.u_csr.u_mark.mark_enable_q == gate.u_csr.u_mark.mark_enable_q);
      assert (gold.u_csr.u_mark.mark_seed_q   == gate.u_csr.u_mark.mark_seed_q);
      assert (gold.u_csr.u_mark.queue_min_q   == gate.u_csr.u_mark.queue_min_q);
      assert (gold.u_csr.u_mark.queue_max_q   == gate.u_csr.u_mark.queue_max_q);
      assert (gold.u_csr.u_mark.queue_slope_q == gate.u_csr.u_mark.queue_slope_q);
      assert (gold.u_csr.u_mark.class_min_q   == gate.u_csr.u_mark.class_min_q);
      assert (gold.u_csr.u_mark.class_max_q   == gate.u_csr.u_mark.class_max_q);
      assert (gold.u_csr.u_mark.class_slope_q == gate.u_csr.u_mark.class_slope_q);
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_state
    always_comb begin
      if (started) begin
        assert (gold.u_csr.g_active[p].input_settle_q  == gate.u_csr.g_active[p].input_settle_q);
        assert (gold.u_csr.g_active[p].output_settle_q == gate.u_csr.g_active[p].output_settle_q);

        assert (gold.u_csr.g_stat[p].u_stats.rx_packet_q     == gate.u_csr.g_stat[p].u_stats.rx_packet_q);
        assert (gold.u_csr.g_stat[p].u_stats.rx_multicast_q  == gate.u_csr.g_stat[p].u_stats.rx_multicast_q);
        assert (gold.u_csr.g_stat[p].u_stats.rx_bytes_q      == gate.u_csr.g_stat[p].u_stats.rx_bytes_q);
        assert (gold.u_csr.g_stat[p].u_stats.drop_dest_q     == gate.u_csr.g_stat[p].u_stats.drop_dest_q);
        assert (gold.u_csr.g_stat[p].u_stats.drop_format_q   == gate.u_csr.g_stat[p].u_stats.drop_format_q);
        assert (gold.u_csr.g_stat[p].u_stats.drop_disabled_q == gate.u_csr.g_stat[p].u_stats.drop_disabled_q);
        assert (gold.u_csr.g_stat[p].u_stats.drop_group_q    == gate.u_csr.g_stat[p].u_stats.drop_group_q);
        assert (gold.u_csr.g_stat[p].u_stats.drop_sum_q      == gate.u_csr.g_stat[p].u_stats.drop_sum_q);
        assert (gold.u_csr.g_stat[p].u_stats.cell_enqueued_q == gate.u_csr.g_stat[p].u_stats.cell_enqueued_q);
        assert (gold.u_csr.g_stat[p].u_stats.no_credit_q     == gate.u_csr.g_stat[p].u_stats.no_credit_q);
        assert (gold.u_csr.g_stat[p].u_stats.tx_packet_q     == gate.u_csr.g_stat[p].u_stats.tx_packet_q);
        assert (gold.u_csr.g_stat[p].u_stats.tx_error_q      == gate.u_csr.g_stat[p].u_stats.tx_error_q);
        assert (gold.u_csr.g_stat[p].u_stats.tx_multicast_q  == gate.u_csr.g_stat[p].u_stats.tx_multicast_q);
        assert (gold.u_csr.g_stat[p].u_stats.tx_bytes_q      == gate.u_csr.g_stat[p].u_stats.tx_bytes_q);
        assert (gold.u_csr.g_stat[p].u_stats.null_cell_q     == gate.u_csr.g_stat[p].u_stats.null_cell_q);
        assert (gold.u_csr.g_stat[p].u_stats.paused_slot_q   == gate.u_csr.g_stat[p].u_stats.paused_slot_q);
        assert (gold.u_csr.g_stat[p].u_stats.xoff_slot_q     == gate.u_csr.g_stat[p].u_stats.xoff_slot_q);
        assert (gold.u_csr.g_stat[p].u_stats.cell_marked_q   == gate.u_csr.g_stat[p].u_stats.cell_marked_q);
        assert (gold.u_csr.g_stat[p].u_stats.tx_marked_q     == gate.u_csr.g_stat[p].u_stats.tx_marked_q);
        assert (gold.u_csr.g_stat[p].u_stats.buf_hwm_q       == gate.u_csr.g_stat[p].u_stats.buf_hwm_q);
        assert (gold.u_csr.g_stat[p].u_stats.fifo_hwm_q      == gate.u_csr.g_stat[p].u_stats.fifo_hwm_q);
      end
    end

    for (genvar k = 0; k < 17; k++) begin : g_counter_state
      always_comb begin
        if (started) begin
          assert (gold.u_csr.g_stat[p].u_stats.g_counter[k].value_q
                  == gate.u_csr.g_stat[p].u_stats.g_counter[k].value_q);
          assert (gold.u_csr.g_stat[p].u_stats.g_counter[k].full_q
                  == gate.u_csr.g_stat[p].u_stats.g_counter[k].full_q);
        end
      end
    end

    for (genvar w = 0; w < 2; w++) begin : g_wide_state
      always_comb begin
        if (started) begin
          assert (gold.u_csr.g_stat[p].u_stats.g_wide[w].value_q
                  == gate.u_csr.g_stat[p].u_stats.g_wide[w].value_q);
          assert (gold.u_csr.g_stat[p].u_stats.g_wide[w].hold_value_q
                  == gate.u_csr.g_stat[p].u_stats.g_wide[w].hold_value_q);
          assert (gold.u_csr.g_stat[p].u_stats.g_wide[w].full_q
                  == gate.u_csr.g_stat[p].u_stats.g_wide[w].full_q);
        end
      end
    end
  end

endmodule
