// ============================================================================
// mps_fill.sv : edge drop, grants, credits and crossbar selects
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
        mps_stat_if.fill    stat  [NUM_PORTS]
);

  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int RETURN_W = 3;

  localparam logic [PHASE_W-1:0] PHASE_DROP = PHASE_EVENT - 1'b1;
  localparam logic [CREDIT_W-1:0] CREDIT_RESET = CREDIT_W'(EGR_FIFO_CELLS);

  // --------------------------------------------------------------------------
  // Enables sampled with the ledger
  // --------------------------------------------------------------------------
  logic                 ledger_update;
  logic [NUM_PORTS-1:0] input_enable_q;
  logic [NUM_PORTS-1:0] output_enable_q;

  assign ledger_update = (slot.phase == PHASE_EVENT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_enable_q  <= '0;
      output_enable_q <= '0;
    end else if (ledger_update) begin
      input_enable_q  <= cfg.input_enable;
      output_enable_q <= cfg.output_enable;
    end
  end

  // --------------------------------------------------------------------------
  // Chosen matching
  // --------------------------------------------------------------------------
  logic                             chosen_pending_q;
  logic [NUM_PORTS-1:0][PORT_W-1:0] chosen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chosen_pending_q <= 1'b0;
    end else if (chosen.valid) begin
      chosen_pending_q <= 1'b1;
    end else if (slot.phase == PHASE_DROP) begin
      chosen_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (chosen.valid) begin
      chosen_q <= chosen.perm;
    end
  end

  // --------------------------------------------------------------------------
  // Edge drop against the ledger
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][CREDIT_W-1:0] credit_q;
  logic [NUM_PORTS-1:0]               credit_nonzero;
  logic [NUM_PORTS-1:0]               grant_open;
  logic [NUM_PORTS-1:0]               grant_valid_q;
  logic [NUM_PORTS-1:0][  PORT_W-1:0] grant_output_q;

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      credit_nonzero[j] = (credit_q[j] != '0);
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      grant_open[i] = chosen_pending_q
                   && input_enable_q[i]
                   && output_enable_q[chosen_q[i]]
                   && snap.avail_nonzero[i][chosen_q[i]]
                   && credit_nonzero[chosen_q[i]];
    end
  end

  // Grants are loaded at the end of the drop phase and cleared after phase 6,
  // so grant_valid_q is high in phase 6 only.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_valid_q  <= '0;
      grant_output_q <= '0;
    end else if (slot.phase == PHASE_DROP) begin
      grant_valid_q  <= grant_open;
      grant_output_q <= chosen_q;
    end else begin
      grant_valid_q <= '0;
    end
  end

  grant_kind_e [NUM_PORTS-1:0] grant_kind;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_grant
    assign grant_kind[i]        = grant_valid_q[i] ? GRANT_UNICAST : GRANT_NONE;
    assign grant[i].kind        = grant_kind[i];
    assign grant[i].output_port = grant_output_q[i];
    assign grant[i].free        = 1'b0;
    assign stat[i].no_credit    = 1'b0;
  end

  assign issue.grant_valid    = grant_valid_q;
  assign issue.grant_output   = grant_output_q;
  assign issue.credit_nonzero = credit_nonzero;

  // --------------------------------------------------------------------------
  // Grants per output
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0]             output_granted;
  logic [NUM_PORTS-1:0][PORT_W-1:0] output_source;

  always_comb begin
    output_granted = '0;
    output_source  = '0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (grant_valid_q[i] && (grant_output_q[i] == PORT_W'(unsigned'(j)))) begin
          output_granted[j] = 1'b1;
          output_source[j]  = output_source[j] | PORT_W'(unsigned'(i));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Credit counters
  // --------------------------------------------------------------------------
  // Returns between two updates wait in a small count. At most seven cycles
  // (phases 7 to 5) lie between updates, and the return of phase 6 is added
  // directly.
  logic [NUM_PORTS-1:0]               credit_return;
  logic [NUM_PORTS-1:0][RETURN_W-1:0] return_count_q;
  logic [NUM_PORTS-1:0][CREDIT_W-1:0] credit_next;

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_return
    assign credit_return[j] = credit[j].ret;
  end

  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      credit_next[j] = credit_q[j]
                     - CREDIT_W'(output_granted[j])
                     + CREDIT_W'(return_count_q[j])
                     + CREDIT_W'(credit_return[j]);
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (!rst_n) begin
        credit_q[j]       <= CREDIT_RESET;
        return_count_q[j] <= '0;
      end else if (ledger_update) begin
        credit_q[j]       <= credit_next[j];
        return_count_q[j] <= '0;
      end else begin
        return_count_q[j] <= return_count_q[j] + RETURN_W'(credit_return[j]);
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
      select_valid_q[0]  <= output_granted;
      select_valid_q[1]  <= select_valid_q[0];
      select_source_q[0] <= output_source;
      select_source_q[1] <= select_source_q[0];
    end
  end

  assign xsel.valid      = (slot.phase == PHASE_SELECT) ? select_valid_q[1] : '0;
  assign xsel.input_port = select_source_q[1];

endmodule
