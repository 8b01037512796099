// ============================================================================
// mps_fill_round.sv : edge drop and request-grant-accept round
// ============================================================================

module mps_fill_round
  import mps_pkg::*;
#(
  parameter  int NUM_PORTS = 16,
  localparam int PORT_W    = $clog2(NUM_PORTS)
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic [  PHASE_W-1:0]                phase,
  input  logic [NUM_PORTS-1:0]                input_enable,
  input  logic [NUM_PORTS-1:0]                output_enable,
  input  logic [NUM_PORTS-1:0]                credit_nonzero,
  input  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] avail_nonzero,
  input  logic [NUM_PORTS-1:0]                release_input,
  input  logic [NUM_PORTS-1:0]                reserving,
  input  logic [NUM_PORTS-1:0]                reserved,
  input  logic                                chosen_valid,
  input  logic [NUM_PORTS-1:0][   PORT_W-1:0] chosen_perm,
  output logic                                round_valid_q,
  output logic [NUM_PORTS-1:0][   PORT_W-1:0] chosen_q,
  output logic [NUM_PORTS-1:0]                kept_q,
  output logic [NUM_PORTS-1:0]                kept_output_q,
  output logic [NUM_PORTS-1:0]                offered_q,
  output logic [NUM_PORTS-1:0][NUM_PORTS-1:0] accept,
  output logic [NUM_PORTS-1:0][   PORT_W-1:0] accept_output,
  output logic [NUM_PORTS-1:0]                accepted_input,
  output logic [NUM_PORTS-1:0]                accepted_output
);

  localparam logic [PHASE_W-1:0] PHASE_REQUEST = 3'd3;
  localparam logic [PHASE_W-1:0] PHASE_ROUND = 3'd4;
  localparam logic [PHASE_W-1:0] PHASE_ACCEPT = 3'd5;

  // --------------------------------------------------------------------------
  // Base requests of ledger k, phase 3
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0]                input_open;
  logic [NUM_PORTS-1:0]                output_open;
  logic [NUM_PORTS-1:0]                input_open_q;
  logic [NUM_PORTS-1:0]                output_open_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] base_request_q;

  assign input_open  = input_enable & ~release_input & ~reserving;
  assign output_open = output_enable & credit_nonzero & ~reserved;

  always_ff @(posedge clk) begin
    if (phase == PHASE_REQUEST) begin
      input_open_q  <= input_open;
      output_open_q <= output_open;
      for (int i = 0; i < NUM_PORTS; i++) begin
        base_request_q[i] <= input_open[i] ? (avail_nonzero[i] & output_open) : '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Edge drop, phase 4
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0]                kept;
  logic [NUM_PORTS-1:0]                kept_output;
  logic [NUM_PORTS-1:0]                free_input;
  logic [NUM_PORTS-1:0]                free_output;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] request;

  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] kept_column;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      kept[i] = base_request_q[i][chosen_perm[i]];
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        kept_column[j][i] = kept[i] && (chosen_perm[i] == PORT_W'(unsigned'(j)));
      end
      kept_output[j] = (kept_column[j] != '0);
    end
    free_input  = input_open_q & ~kept;
    free_output = output_open_q & ~kept_output;
    for (int i = 0; i < NUM_PORTS; i++) begin
      request[i] = free_input[i] ? (base_request_q[i] & free_output) : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Grant arbiters, phase 4
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][PORT_W-1:0]    grant_pointer_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] column;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] output_grant;
  logic [NUM_PORTS-1:0][   PORT_W-1:0] granted_input;
  logic [NUM_PORTS-1:0][   PORT_W-1:0] granted_input_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] offer;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] offer_q;

  // Transposes in loops, not one continuous assign per bit, to keep the
  // 64-port simulation build small
  always_comb begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        column[j][i] = request[i][j];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        offer[i][j] = output_grant[j][i];
      end
    end
  end

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_grant_arb
    mps_fill_arb #(
      .WIDTH(NUM_PORTS)
    ) u_arb (
      .request(column[j]),
      .pointer(grant_pointer_q[j]),
      .grant  (output_grant[j]),
      .index  (granted_input[j])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      round_valid_q <= 1'b0;
    end else if (phase == PHASE_ROUND) begin
      round_valid_q <= chosen_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (phase == PHASE_ROUND) begin
      chosen_q        <= chosen_perm;
      kept_q          <= kept;
      kept_output_q   <= kept_output;
      offer_q         <= offer;
      granted_input_q <= granted_input;
      for (int i = 0; i < NUM_PORTS; i++) begin
        offered_q[i] <= (offer[i] != '0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Accept arbiters, phase 5
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][PORT_W-1:0] accept_pointer_q;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_accept_arb
    mps_fill_arb #(
      .WIDTH(NUM_PORTS)
    ) u_arb (
      .request(offer_q[i]),
      .pointer(accept_pointer_q[i]),
      .grant  (accept[i]),
      .index  (accept_output[i])
    );
  end

  always_comb begin
    accepted_output = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      accepted_input[i] = offered_q[i];
      accepted_output   = accepted_output | accept[i];
    end
  end

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_pointer_q  <= '0;
      accept_pointer_q <= '0;
    end else if ((phase == PHASE_ACCEPT) && round_valid_q) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (accepted_output[j]) begin
          grant_pointer_q[j] <= granted_input_q[j] + 1'b1;
        end
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (offered_q[i]) begin
          accept_pointer_q[i] <= accept_output[i] + 1'b1;
        end
      end
    end
  end

endmodule
