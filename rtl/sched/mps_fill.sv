// ============================================================================
// mps_fill.sv : fill round, multicast fanout, credits and selects
// ============================================================================

module mps_fill
  import mps_pkg::*;
#(
  parameter int NUM_PORTS = 16
) (
  input logic               clk,
  input logic               rst_n,
        mps_slot_if.unit    slot,
        mps_cfg_if.unit     cfg,
        mps_snap_if.fill    snap,
        mps_match_if.dst    chosen,
        mps_issue_if.fill   issue,
        mps_grant_if.sched  grant [NUM_PORTS],
        mps_mchead_if.sched mchead[NUM_PORTS],
        mps_xsel_if.sched   xsel,
        mps_credit_if.sched credit[NUM_PORTS],
        mps_stat_if.fill    stat  [NUM_PORTS],
        mps_port_if.fill    port  [NUM_PORTS]
);

  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int RETURN_W = 3;

  localparam logic [PHASE_W-1:0] PHASE_ACCEPT = PHASE_EVENT - 1'b1;
  localparam logic [CREDIT_W-1:0] CREDIT_RESET = CREDIT_W'(EGR_FIFO_CELLS);

  typedef logic [NUM_PORTS-1:0] port_set_t;

  // Index of the set bit of a one-hot vector, one OR tree per index bit
  function automatic logic [PORT_W-1:0] encode(input port_set_t onehot);
    port_set_t bit_mask;
    for (int b = 0; b < PORT_W; b++) begin
      for (int k = 0; k < NUM_PORTS; k++) begin
        bit_mask[k] = k[b];
      end
      encode[b] = |(onehot & bit_mask);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Configuration sampled with the ledger
  // --------------------------------------------------------------------------
  logic                 ledger_update;
  logic [NUM_PORTS-1:0] input_enable_q;
  logic [NUM_PORTS-1:0] output_enable_q;
  logic [     TS_W-1:0] mc_age_threshold_q;

  assign ledger_update = (slot.phase == PHASE_EVENT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_enable_q     <= '0;
      output_enable_q    <= '0;
      mc_age_threshold_q <= '0;
    end else if (ledger_update) begin
      input_enable_q     <= cfg.input_enable;
      output_enable_q    <= cfg.output_enable;
      mc_age_threshold_q <= cfg.mc_age_threshold;
    end
  end

  // --------------------------------------------------------------------------
  // Multicast heads
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0]                head_valid;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] head_fanout;
  logic [NUM_PORTS-1:0][     TS_W-1:0] head_ts;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_head
    assign head_valid[i]  = mchead[i].cur_valid;
    assign head_fanout[i] = mchead[i].cur_fanout;
    assign head_ts[i]     = mchead[i].cur_ts;
  end

  // --------------------------------------------------------------------------
  // Residuals, round and multicast
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][ CREDIT_W-1:0] credit_q;
  logic [NUM_PORTS-1:0]                credit_nonzero;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] residual_q;
  logic [NUM_PORTS-1:0]                release_q;
  logic [NUM_PORTS-1:0]                aged_q;
  logic [NUM_PORTS-1:0]                reserving_q;
  logic [NUM_PORTS-1:0]                reserved_q;
  logic                                round_valid_q;
  logic [NUM_PORTS-1:0][   PORT_W-1:0] chosen_q;
  logic [NUM_PORTS-1:0]                kept_q;
  logic [NUM_PORTS-1:0]                kept_output_q;
  logic [NUM_PORTS-1:0]                offered_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] accept;
  logic [NUM_PORTS-1:0][   PORT_W-1:0] accept_output;
  logic [NUM_PORTS-1:0]                accepted_input;
  logic [NUM_PORTS-1:0]                accepted_output;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] copy_grant;
  logic [NUM_PORTS-1:0]                copy_output;
  logic [NUM_PORTS-1:0]                multicast;
  logic [NUM_PORTS-1:0]                free;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      credit_nonzero[j] = (credit_q[j] != '0);
    end
  end

  mps_fill_mcast #(
    .NUM_PORTS(NUM_PORTS)
  ) u_mcast (
    .clk            (clk),
    .rst_n          (rst_n),
    .phase          (slot.phase),
    .slot_count     (slot.slot),
    .input_enable   (input_enable_q),
    .output_enable  (output_enable_q),
    .credit_nonzero (credit_nonzero),
    .ledger_update  (ledger_update),
    .input_inactive (~cfg.input_enable),
    .age_threshold  (mc_age_threshold_q),
    .head_valid     (head_valid),
    .head_fanout    (head_fanout),
    .head_ts        (head_ts),
    .round_valid    (round_valid_q),
    .kept           (kept_q),
    .kept_output    (kept_output_q),
    .offered        (offered_q),
    .accepted_output(accepted_output),
    .residual_q     (residual_q),
    .release_q      (release_q),
    .aged_q         (aged_q),
    .reserving_q    (reserving_q),
    .reserved_q     (reserved_q),
    .copy_grant     (copy_grant),
    .copy_output    (copy_output),
    .multicast      (multicast),
    .free           (free)
  );

  mps_fill_round #(
    .NUM_PORTS(NUM_PORTS)
  ) u_round (
    .clk            (clk),
    .rst_n          (rst_n),
    .phase          (slot.phase),
    .input_enable   (input_enable_q),
    .output_enable  (output_enable_q),
    .credit_nonzero (credit_nonzero),
    .avail_nonzero  (snap.avail_nonzero),
    .release_input  (release_q),
    .reserving      (reserving_q),
    .reserved       (reserved_q),
    .chosen_valid   (chosen.valid),
    .chosen_perm    (chosen.perm),
    .round_valid_q  (round_valid_q),
    .chosen_q       (chosen_q),
    .kept_q         (kept_q),
    .kept_output_q  (kept_output_q),
    .offered_q      (offered_q),
    .accept         (accept),
    .accept_output  (accept_output),
    .accepted_input (accepted_input),
    .accepted_output(accepted_output)
  );

  // --------------------------------------------------------------------------
  // Grants, loaded at the end of phase 5
  // --------------------------------------------------------------------------
  grant_kind_e [NUM_PORTS-1:0]                grant_kind;
  logic        [NUM_PORTS-1:0][   PORT_W-1:0] grant_output;
  logic        [NUM_PORTS-1:0][NUM_PORTS-1:0] output_source_set;
  logic        [NUM_PORTS-1:0]                output_granted;
  logic        [NUM_PORTS-1:0][   PORT_W-1:0] output_source;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (release_q[i]) begin
        grant_kind[i] = GRANT_RELEASE;
      end else if (kept_q[i] || accepted_input[i]) begin
        grant_kind[i] = GRANT_UNICAST;
      end else if (multicast[i]) begin
        grant_kind[i] = GRANT_MULTICAST;
      end else begin
        grant_kind[i] = GRANT_NONE;
      end
      grant_output[i] = kept_q[i] ? chosen_q[i] : accept_output[i];
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        output_source_set[j][i] = (kept_q[i] && (chosen_q[i] == PORT_W'(unsigned'(j))))
                               || accept[i][j] || copy_grant[i][j];
      end
      output_granted[j] = kept_output_q[j] || accepted_output[j] || copy_output[j];
      output_source[j]  = encode(output_source_set[j]);
    end
  end

  grant_kind_e [NUM_PORTS-1:0]             grant_kind_q;
  logic        [NUM_PORTS-1:0][PORT_W-1:0] grant_output_q;
  logic        [NUM_PORTS-1:0]             grant_free_q;
  logic        [NUM_PORTS-1:0]             grant_unicast_q;
  logic        [NUM_PORTS-1:0]             output_granted_q;
  logic        [NUM_PORTS-1:0][PORT_W-1:0] output_source_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_kind_q     <= {NUM_PORTS{GRANT_NONE}};
      grant_unicast_q  <= '0;
      grant_free_q     <= '0;
      output_granted_q <= '0;
    end else if ((slot.phase == PHASE_ACCEPT) && round_valid_q) begin
      grant_kind_q     <= grant_kind;
      grant_free_q     <= free;
      output_granted_q <= output_granted;
      for (int i = 0; i < NUM_PORTS; i++) begin
        grant_unicast_q[i] <= (grant_kind[i] == GRANT_UNICAST);
      end
    end else begin
      grant_kind_q     <= {NUM_PORTS{GRANT_NONE}};
      grant_unicast_q  <= '0;
      grant_free_q     <= '0;
      output_granted_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (slot.phase == PHASE_ACCEPT) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        grant_output_q[i] <= (grant_kind[i] == GRANT_UNICAST) ? grant_output[i] : '0;
      end
      output_source_q <= output_source;
    end
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_grant
    assign grant[i].kind        = grant_kind_q[i];
    assign grant[i].output_port = grant_output_q[i];
    assign grant[i].free        = grant_free_q[i];
  end

  assign issue.grant_valid    = grant_unicast_q;
  assign issue.grant_output   = grant_output_q;
  assign issue.credit_nonzero = credit_nonzero;

  // --------------------------------------------------------------------------
  // Credit counters
  // --------------------------------------------------------------------------
  // Returns between two updates wait in a small count. At most seven cycles
  // (phases 7 to 5) lie between updates, and the return of phase 6 is added
  // directly.
  logic [NUM_PORTS-1:0]               credit_return;
  logic [NUM_PORTS-1:0][RETURN_W-1:0] return_count_q;
  logic [NUM_PORTS-1:0][CREDIT_W-1:0] credit_next;
  logic [NUM_PORTS-1:0]               no_credit_q;

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_return
    assign credit_return[j]  = credit[j].ret;
    assign stat[j].no_credit = no_credit_q[j];
  end

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      credit_next[j] = credit_q[j]
                     - CREDIT_W'(output_granted_q[j])
                     + CREDIT_W'(return_count_q[j])
                     + CREDIT_W'(credit_return[j]);
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (!rst_n) begin
        credit_q[j]       <= CREDIT_RESET;
        return_count_q[j] <= '0;
        no_credit_q[j]    <= 1'b0;
      end else if (ledger_update) begin
        credit_q[j]       <= credit_next[j];
        return_count_q[j] <= '0;
        no_credit_q[j]    <= (credit_next[j] == '0);
      end else begin
        return_count_q[j] <= return_count_q[j] + RETURN_W'(credit_return[j]);
        no_credit_q[j]    <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Crossbar selects
  // --------------------------------------------------------------------------
  // Two slots of selects are in flight: the grants of slot s steer the cells
  // of slot s + 2.
  logic [NUM_PORTS-1:0]             select_valid_q [2];
  logic [NUM_PORTS-1:0][PORT_W-1:0] select_source_q[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_valid_q[0]  <= '0;
      select_valid_q[1]  <= '0;
      select_source_q[0] <= '0;
      select_source_q[1] <= '0;
    end else if (ledger_update) begin
      select_valid_q[0]  <= output_granted_q;
      select_valid_q[1]  <= select_valid_q[0];
      select_source_q[0] <= output_source_q;
      select_source_q[1] <= select_source_q[0];
    end
  end

  assign xsel.valid      = (slot.phase == PHASE_SELECT) ? select_valid_q[1] : '0;
  assign xsel.input_port = select_source_q[1];

  // Output j is full once the ledger has sampled it inactive, so every grant
  // to it has already been taken from its counter
  logic [NUM_PORTS-1:0] credit_full;

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_port_state
    assign credit_full[j]      = !cfg.output_enable[j] && !output_enable_q[j]
                                 && (credit_q[j] == CREDIT_RESET);
    assign port[j].credit_full = credit_full[j];
  end

endmodule
