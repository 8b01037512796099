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
  input  logic [NUM_PORTS-1:0]                request_row,
  input  logic [NUM_PORTS-1:0]                round_row,
  input  logic [NUM_PORTS-1:0]                accept_row,
  input  logic [NUM_PORTS-1:0]                input_enable,
  input  logic [NUM_PORTS-1:0]                output_enable,
  input  logic [NUM_PORTS-1:0]                credit_nonzero,
  input  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] avail_nonzero,
  input  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] edge_eligible,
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
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (request_row[i]) begin
        input_open_q[i] <= input_open[i];
        output_open_q[i] <= output_open[i];
        base_request_q[i] <= input_open[i] ? (avail_nonzero[i] & edge_eligible[i] & output_open)
                                           : '0;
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
    end else if (round_row[0]) begin
      round_valid_q <= chosen_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (round_row[i]) begin
        chosen_q[i]        <= chosen_perm[i];
        kept_q[i]          <= kept[i];
        kept_output_q[i]   <= kept_output[i];
        offer_q[i]         <= offer[i];
        granted_input_q[i] <= granted_input[i];
        offered_q[i]       <= (offer[i] != '0);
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
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!rst_n) begin
        grant_pointer_q[port]  <= '0;
        accept_pointer_q[port] <= '0;
      end else if (accept_row[port] && round_valid_q) begin
        if (accepted_output[port]) begin
          grant_pointer_q[port] <= granted_input_q[port] + 1'b1;
        end
        if (offered_q[port]) begin
          accept_pointer_q[port] <= accept_output[port] + 1'b1;
        end
      end
    end
  end

endmodule
