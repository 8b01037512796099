// ============================================================================
// mps_fill_chk.sv : grant, credit and select assertions of mps_fill
// ============================================================================

module mps_fill_chk
  import mps_pkg::*;
#(
  parameter int NUM_PORTS = 16,
  parameter int RETURN_W = 3,
  localparam int PORT_W = $clog2(NUM_PORTS)
) (
  input logic                                       clk,
  input logic                                       rst_n,
  input logic        [  PHASE_W-1:0]                phase,
  input logic                                       ledger_update,
  input logic        [NUM_PORTS-1:0]                input_enable,
  input logic        [NUM_PORTS-1:0]                output_enable,
  input logic        [NUM_PORTS-1:0][NUM_PORTS-1:0] avail_nonzero,
  input logic                                       chosen_valid,
  input logic        [NUM_PORTS-1:0][   PORT_W-1:0] chosen_perm,
  input grant_kind_e [NUM_PORTS-1:0]                grant_kind,
  input logic        [NUM_PORTS-1:0][   PORT_W-1:0] grant_output,
  input logic        [NUM_PORTS-1:0]                issue_valid,
  input logic        [NUM_PORTS-1:0][   PORT_W-1:0] issue_output,
  input logic        [NUM_PORTS-1:0]                credit_nonzero,
  input logic        [NUM_PORTS-1:0][ CREDIT_W-1:0] credit_q,
  input logic        [NUM_PORTS-1:0][ RETURN_W-1:0] return_count_q,
  input logic        [NUM_PORTS-1:0]                credit_return,
  input logic        [NUM_PORTS-1:0]                xsel_valid,
  input logic        [NUM_PORTS-1:0][   PORT_W-1:0] xsel_input
);

  localparam int CREDIT_MAX = EGR_FIFO_CELLS;

  // --------------------------------------------------------------------------
  // Reference state of the checker
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0]             input_enable_s;
  logic [NUM_PORTS-1:0]             output_enable_s;
  logic [NUM_PORTS-1:0][PORT_W-1:0] chosen_s;
  logic [NUM_PORTS-1:0]             granted;
  logic [NUM_PORTS-1:0][PORT_W-1:0] granted_source;
  logic [NUM_PORTS-1:0]             select_valid_s  [2];
  logic [NUM_PORTS-1:0][PORT_W-1:0] select_source_s [2];
  logic [NUM_PORTS-1:0]             expected_grant;

  always_comb begin
    granted        = '0;
    granted_source = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (grant_kind[i] != GRANT_NONE) begin
        granted[grant_output[i]]        = 1'b1;
        granted_source[grant_output[i]] = PORT_W'(unsigned'(i));
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      expected_grant[i] = input_enable_s[i] && output_enable_s[chosen_s[i]]
                       && avail_nonzero[i][chosen_s[i]] && credit_nonzero[chosen_s[i]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_enable_s     <= '0;
      output_enable_s    <= '0;
      select_valid_s[0]  <= '0;
      select_valid_s[1]  <= '0;
      select_source_s[0] <= '0;
      select_source_s[1] <= '0;
    end else if (ledger_update) begin
      input_enable_s     <= input_enable;
      output_enable_s    <= output_enable;
      select_valid_s[0]  <= granted;
      select_valid_s[1]  <= select_valid_s[0];
      select_source_s[0] <= granted_source;
      select_source_s[1] <= select_source_s[0];
    end
  end

  always_ff @(posedge clk) begin
    if (chosen_valid) begin
      chosen_s <= chosen_perm;
    end
  end

  // --------------------------------------------------------------------------
  // Grants
  // --------------------------------------------------------------------------
  chosen_phase :
  assert property (@(posedge clk) disable iff (!rst_n) chosen_valid |-> (phase == 3'd4))
  else $error("chosen matching arrived outside phase 4");

  grant_phase :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (phase != PHASE_EVENT) |-> (grant_kind == {NUM_PORTS{GRANT_NONE}})
  )
  else $error("grant outside phase 6");

  grant_source :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (grant_kind != {NUM_PORTS{GRANT_NONE}}) |-> $past(
    chosen_valid, 2
  ))
  else $error("grant without a chosen matching");

  grant_complete :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    chosen_valid |-> ##2 (issue_valid == expected_grant)
  )
  else $error("grants differ from the chosen matching under the ledger");

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
    grant_legal :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      (grant_kind[i] != GRANT_NONE) |->
        (grant_kind[i] == GRANT_UNICAST) && (grant_output[i] == chosen_s[i])
        && input_enable_s[i] && output_enable_s[grant_output[i]]
        && avail_nonzero[i][grant_output[i]] && credit_nonzero[grant_output[i]]
    )
    else $error("illegal grant at input %0d to output %0d", i, grant_output[i]);

    issue_match :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      (issue_valid[i] == (grant_kind[i] != GRANT_NONE))
      && (!issue_valid[i] || (issue_output[i] == grant_output[i]))
    )
    else $error("issued grant of input %0d differs from its grant port", i);
  end

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_output
    logic [NUM_PORTS-1:0] column;
    int                   credit_after;

    always_comb begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        column[i] = (grant_kind[i] != GRANT_NONE) && (grant_output[i] == PORT_W'(j));
      end
    end

    assign credit_after = int'(credit_q[j]) - int'(granted[j]) + int'(return_count_q[j])
                        + int'(credit_return[j]);

    grant_one_per_output :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(column))
    else $error("output %0d granted twice", j);

    // ------------------------------------------------------------------------
    // Credits
    // ------------------------------------------------------------------------
    credit_range :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      (int'(credit_q[j]) <= CREDIT_MAX)
      && (!ledger_update || ((credit_after >= 0) && (credit_after <= CREDIT_MAX)))
    )
    else $error("credit of output %0d leaves 0 to 64", j);

    credit_flag :
    assert property (@(posedge clk) disable iff (!rst_n) credit_nonzero[j] == (credit_q[j] != '0))
    else $error("credit_nonzero of output %0d is wrong", j);

    // ------------------------------------------------------------------------
    // Crossbar selects
    // ------------------------------------------------------------------------
    select_phase :
    assert property (@(posedge clk) disable iff (!rst_n) (phase != PHASE_SELECT) |-> !xsel_valid[j])
    else $error("select of output %0d outside phase 0", j);

    select_match :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      (phase == PHASE_SELECT) |->
        (xsel_valid[j] == select_valid_s[1][j])
        && (!xsel_valid[j] || (xsel_input[j] == select_source_s[1][j]))
    )
    else $error("select of output %0d differs from the grants two slots earlier", j);
  end

endmodule

bind mps_fill mps_fill_chk #(
  .NUM_PORTS(NUM_PORTS),
  .RETURN_W (RETURN_W)
) u_fill_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .phase         (slot.phase),
  .ledger_update (ledger_update),
  .input_enable  (cfg.input_enable),
  .output_enable (cfg.output_enable),
  .avail_nonzero (snap.avail_nonzero),
  .chosen_valid  (chosen.valid),
  .chosen_perm   (chosen.perm),
  .grant_kind    (grant_kind),
  .grant_output  (grant_output_q),
  .issue_valid   (issue.grant_valid),
  .issue_output  (issue.grant_output),
  .credit_nonzero(issue.credit_nonzero),
  .credit_q      (credit_q),
  .return_count_q(return_count_q),
  .credit_return (credit_return),
  .xsel_valid    (xsel.valid),
  .xsel_input    (xsel.input_port)
);
