// ============================================================================
// mps_fill.sv : fill round, multicast fanout, credits and selects
// ============================================================================

module mps_fill
  import mps_pkg::*;
#(
  parameter  int NUM_PORTS = 16,
  localparam int GIF_W     = 2
) (
  input logic                                                          clk,
  input logic                                                          rst_n,
        mps_slot_if.unit                                               slot,
        mps_cfg_if.unit                                                cfg,
        mps_snap_if.fill                                               snap,
  input logic               [NUM_PORTS-1:0][NUM_PORTS-1:0][ELIG_W-1:0] ledger_elig,
  input logic               [NUM_PORTS-1:0][NUM_PORTS-1:0][ GIF_W-1:0] ledger_gif,
        mps_block_if.unit                                              block,
        mps_match_if.dst                                               chosen,
        mps_issue_if.fill                                              issue,
        mps_grant_if.sched                                             grant      [NUM_PORTS],
        mps_mchead_if.sched                                            mchead     [NUM_PORTS],
        mps_xsel_if.sched                                              xsel,
        mps_credit_if.sched                                            credit     [NUM_PORTS],
        mps_stat_if.fill                                               stat       [NUM_PORTS],
        mps_port_if.fill                                               port       [NUM_PORTS]
);

  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int RETURN_W = 3;

  localparam logic [PHASE_W-1:0] PHASE_AGE = PHASE_SNAPSHOT;
  localparam logic [PHASE_W-1:0] PHASE_NOMINATE = 3'd0;
  localparam logic [PHASE_W-1:0] PHASE_LOAD = 3'd1;
  localparam logic [PHASE_W-1:0] PHASE_RESERVE = 3'd2;
  localparam logic [PHASE_W-1:0] PHASE_REQUEST = 3'd3;
  localparam logic [PHASE_W-1:0] PHASE_ROUND = 3'd4;
  localparam logic [PHASE_W-1:0] PHASE_ACCEPT = PHASE_EVENT - 1'b1;
  localparam logic [PHASE_W-1:0] PHASE_RESET = '0;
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
  // Slot phase and count
  // --------------------------------------------------------------------------
  // Every phase strobe is decoded from the next phase into one flop per port,
  // which enables that input's row or that output's column, and the slot
  // count is copied for the multicast ages. The count copy runs one phase
  // ahead, so it holds the slot counter of the next computation from phase 7
  // on. Each copy equals its decode of slot.phase, or slot.slot (plus 1 in
  // phase 7), in every cycle once both have restarted with the shared reset.
  // The copies are kept, or synthesis would join them.
  logic [  PHASE_W-1:0] phase_next;
  (* keep *)
  logic                 ledger_update;
  (* keep *)
  logic [NUM_PORTS-1:0] age_row_q;
  (* keep *)
  logic [NUM_PORTS-1:0] nominate_row_q;
  (* keep *)
  logic [NUM_PORTS-1:0] load_row_q;
  (* keep *)
  logic [NUM_PORTS-1:0] reserve_row_q;
  (* keep *)
  logic [NUM_PORTS-1:0] request_row_q;
  (* keep *)
  logic [NUM_PORTS-1:0] round_row_q;
  (* keep *)
  logic [NUM_PORTS-1:0] accept_row_q;
  (* keep *)
  logic [NUM_PORTS-1:0] ledger_row_q;
  (* keep *)
  logic [     TS_W-1:0] stamp;

  assign phase_next = slot.phase + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ledger_update <= (PHASE_RESET == PHASE_EVENT);
      age_row_q     <= {NUM_PORTS{PHASE_RESET == PHASE_AGE}};
      nominate_row_q <= {NUM_PORTS{PHASE_RESET == PHASE_NOMINATE}};
      load_row_q    <= {NUM_PORTS{PHASE_RESET == PHASE_LOAD}};
      reserve_row_q <= {NUM_PORTS{PHASE_RESET == PHASE_RESERVE}};
      request_row_q <= {NUM_PORTS{PHASE_RESET == PHASE_REQUEST}};
      round_row_q   <= {NUM_PORTS{PHASE_RESET == PHASE_ROUND}};
      accept_row_q  <= {NUM_PORTS{PHASE_RESET == PHASE_ACCEPT}};
      ledger_row_q  <= {NUM_PORTS{PHASE_RESET == PHASE_EVENT}};
      stamp         <= '0;
    end else begin
      ledger_update <= (phase_next == PHASE_EVENT);
      age_row_q     <= {NUM_PORTS{phase_next == PHASE_AGE}};
      nominate_row_q <= {NUM_PORTS{phase_next == PHASE_NOMINATE}};
      load_row_q    <= {NUM_PORTS{phase_next == PHASE_LOAD}};
      reserve_row_q <= {NUM_PORTS{phase_next == PHASE_RESERVE}};
      request_row_q <= {NUM_PORTS{phase_next == PHASE_REQUEST}};
      round_row_q   <= {NUM_PORTS{phase_next == PHASE_ROUND}};
      accept_row_q  <= {NUM_PORTS{phase_next == PHASE_ACCEPT}};
      ledger_row_q  <= {NUM_PORTS{phase_next == PHASE_EVENT}};
      stamp         <= slot.slot + TS_W'(slot.phase >= PHASE_EVENT);
    end
  end

  // --------------------------------------------------------------------------
  // Configuration sampled with the ledger
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0] input_enable_q;
  logic [NUM_PORTS-1:0] output_enable_q;
  logic [     TS_W-1:0] mc_age_threshold_q;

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
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]                head_valid;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] head_fanout;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][     TS_W-1:0] head_ts;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_head
    assign head_valid[i]  = mchead[i].valid;
    assign head_fanout[i] = mchead[i].fanout;
    assign head_ts[i]     = mchead[i].ts;
  end

  // --------------------------------------------------------------------------
  // Eligible edges of ledger k
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] edge_eligible;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        edge_eligible[i][j] = (ledger_elig[i][j] > ledger_gif[i][j]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Residuals, round and multicast
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][ CREDIT_W-1:0] credit_q;
  logic [NUM_PORTS-1:0]                credit_nonzero;
  logic [NUM_PORTS-1:0]                nominated_q;
  logic [NUM_PORTS-1:0][  CLASS_W-1:0] nominee_class_q;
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
    .age_row        (age_row_q),
    .nominate_row   (nominate_row_q),
    .load_row       (load_row_q),
    .reserve_row    (reserve_row_q),
    .accept_row     (accept_row_q),
    .ledger_row     (ledger_row_q),
    .slot_count     (stamp),
    .input_enable   (input_enable_q),
    .output_enable  (output_enable_q),
    .credit_nonzero (credit_nonzero),
    .input_inactive (~cfg.input_enable),
    .age_threshold  (mc_age_threshold_q),
    .blocked        (block.blocked),
    .head_valid     (head_valid),
    .head_fanout    (head_fanout),
    .head_ts        (head_ts),
    .round_valid    (round_valid_q),
    .kept           (kept_q),
    .kept_output    (kept_output_q),
    .offered        (offered_q),
    .accepted_output(accepted_output),
    .nominated_q    (nominated_q),
    .nominee_class_q(nominee_class_q),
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
    .request_row    (request_row_q),
    .round_row      (round_row_q),
    .accept_row     (accept_row_q),
    .input_enable   (input_enable_q),
    .output_enable  (output_enable_q),
    .credit_nonzero (credit_nonzero),
    .avail_nonzero  (snap.avail_nonzero),
    .edge_eligible  (edge_eligible),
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
  logic        [NUM_PORTS-1:0][CLASS_W-1:0] grant_class_q;
  logic        [NUM_PORTS-1:0]             grant_unicast_q;
  logic        [NUM_PORTS-1:0]             output_granted_q;
  logic        [NUM_PORTS-1:0][PORT_W-1:0] output_source_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (!rst_n) begin
        grant_kind_q[i]     <= GRANT_NONE;
        grant_unicast_q[i]  <= 1'b0;
        grant_free_q[i]     <= 1'b0;
        grant_class_q[i]    <= '0;
        output_granted_q[i] <= 1'b0;
      end else if (accept_row_q[i] && round_valid_q) begin
        grant_kind_q[i]     <= grant_kind[i];
        grant_unicast_q[i]  <= (grant_kind[i] == GRANT_UNICAST);
        grant_free_q[i]     <= free[i];
        grant_class_q[i]    <= (grant_kind[i] inside {GRANT_MULTICAST, GRANT_RELEASE})
                               ? nominee_class_q[i] : '0;
        output_granted_q[i] <= output_granted[i];
      end else begin
        grant_kind_q[i]     <= GRANT_NONE;
        grant_unicast_q[i]  <= 1'b0;
        grant_free_q[i]     <= 1'b0;
        grant_class_q[i]    <= '0;
        output_granted_q[i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (accept_row_q[i]) begin
        grant_output_q[i]  <= (grant_kind[i] == GRANT_UNICAST) ? grant_output[i] : '0;
        output_source_q[i] <= output_source[i];
      end
    end
  end

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_grant
    assign grant[i].kind        = grant_kind_q[i];
    assign grant[i].output_port = grant_output_q[i];
    assign grant[i].mc_class    = grant_class_q[i];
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
      end else if (ledger_row_q[j]) begin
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
  logic [NUM_PORTS-1:0]             select_valid_q    [2];
  logic [NUM_PORTS-1:0][PORT_W-1:0] select_source_q   [2];
  logic [NUM_PORTS-1:0]             select_valid_next;
  logic [NUM_PORTS-1:0]             xsel_valid_q;

  always_ff @(posedge clk) begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (!rst_n) begin
        select_valid_q[0][j]  <= 1'b0;
        select_valid_q[1][j]  <= 1'b0;
        select_source_q[0][j] <= '0;
        select_source_q[1][j] <= '0;
      end else if (ledger_row_q[j]) begin
        select_valid_q[0][j]  <= output_granted_q[j];
        select_valid_q[1][j]  <= select_valid_q[0][j];
        select_source_q[0][j] <= output_source_q[j];
        select_source_q[1][j] <= select_source_q[0][j];
      end
    end
  end

  // The select valid leaves the unit from a flop. It loads the value that
  // select_valid_q[1] takes at the same edge, so it carries that stage in
  // phase 0 and is 0 in every other phase.
  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_select
    assign select_valid_next[j] = ledger_row_q[j] ? select_valid_q[0][j] : select_valid_q[1][j];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xsel_valid_q <= '0;
    end else begin
      xsel_valid_q <= (phase_next == PHASE_SELECT) ? select_valid_next : '0;
    end
  end

  assign xsel.valid      = xsel_valid_q;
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
