// ============================================================================
// mps_fill_mcast.sv : multicast residuals, aged heads and fanout
// ============================================================================

module mps_fill_mcast
  import mps_pkg::*;
#(
  parameter  int NUM_PORTS = 16,
  localparam int PORT_W    = $clog2(NUM_PORTS)
) (
  input  logic                                  clk,
  input  logic                                  rst_n,
  input  logic [NUM_PORTS-1:0]                  load_row,
  input  logic [NUM_PORTS-1:0]                  reserve_row,
  input  logic [NUM_PORTS-1:0]                  accept_row,
  input  logic [NUM_PORTS-1:0]                  ledger_row,
  input  logic [     TS_W-1:0]                  slot_count,
  input  logic [NUM_PORTS-1:0]                  input_enable,
  input  logic [NUM_PORTS-1:0]                  output_enable,
  input  logic [NUM_PORTS-1:0]                  credit_nonzero,
  input  logic [NUM_PORTS-1:0]                  input_inactive,
  input  logic [     TS_W-1:0]                  age_threshold,
  input  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] blocked,
  input  logic [NUM_PORTS-1:0]                  head_valid,
  input  logic [NUM_PORTS-1:0][    CLASS_W-1:0] head_class,
  input  logic [NUM_PORTS-1:0][  NUM_PORTS-1:0] head_fanout,
  input  logic [NUM_PORTS-1:0][       TS_W-1:0] head_ts,
  input  logic                                  round_valid,
  input  logic [NUM_PORTS-1:0]                  kept,
  input  logic [NUM_PORTS-1:0]                  kept_output,
  input  logic [NUM_PORTS-1:0]                  offered,
  input  logic [NUM_PORTS-1:0]                  accepted_output,
  output logic [NUM_PORTS-1:0][  NUM_PORTS-1:0] residual_q,
  output logic [NUM_PORTS-1:0]                  release_q,
  output logic [NUM_PORTS-1:0]                  aged_q,
  output logic [NUM_PORTS-1:0]                  reserving_q,
  output logic [NUM_PORTS-1:0]                  reserved_q,
  output logic [NUM_PORTS-1:0][  NUM_PORTS-1:0] copy_grant,
  output logic [NUM_PORTS-1:0]                  copy_output,
  output logic [NUM_PORTS-1:0]                  multicast,
  output logic [NUM_PORTS-1:0]                  free
);

  localparam logic [TS_W-1:0] AGE_MAX = '1;

  // --------------------------------------------------------------------------
  // Residual state between computations
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] held_residual_q;
  logic [NUM_PORTS-1:0]                loaded_q;
  logic [NUM_PORTS-1:0]                saturated_q;

  // --------------------------------------------------------------------------
  // Residual load, release and age, phase 1
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] residual;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] head_blocked;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] open_residual_q;
  logic [NUM_PORTS-1:0][     TS_W-1:0] age_raw;
  logic [NUM_PORTS-1:0]                age_max;
  logic [NUM_PORTS-1:0]                age_reached;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      residual[i]    = ((head_valid[i] && !loaded_q[i]) ? head_fanout[i] : held_residual_q[i])
                     & output_enable;
      for (int j = 0; j < NUM_PORTS; j++) begin
        head_blocked[i][j] = blocked[j][head_class[i]];
      end
      age_raw[i] = slot_count - head_ts[i];
      age_max[i] = saturated_q[i] || (age_raw[i] == AGE_MAX);
      age_reached[i] = age_max[i] || (age_raw[i] >= age_threshold);
    end
  end

  // Outputs blocked for the head's class stay in the residual, so they
  // neither release the head nor free it. Only the open copy, taken here from
  // the blocked matrix of the slot, reaches the reservations and arbiters.
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (load_row[i]) begin
        residual_q[i] <= residual[i];
        open_residual_q[i] <= residual[i] & ~head_blocked[i];
        release_q[i] <= input_enable[i] && head_valid[i] && (residual[i] == '0);
        aged_q[i] <= input_enable[i] && head_valid[i] && (residual[i] != '0) && age_reached[i];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Aged reservations, phase 2
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] reserve;
  logic [NUM_PORTS-1:0]                reserved;

  always_comb begin
    reserved = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      reserve[i] = aged_q[i] ? (open_residual_q[i] & credit_nonzero) : '0;
      reserved   = reserved | reserve[i];
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (reserve_row[port]) begin
        reserved_q[port]  <= reserved[port];
        reserving_q[port] <= (reserve[port] != '0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Multicast arbiters, phase 5
  // --------------------------------------------------------------------------
  // An input offered any round grant accepts one, so the candidates are known
  // from the registered offers while the accept arbiters run.
  logic [NUM_PORTS-1:0]                candidate;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] request;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] aged_request;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] any_grant;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] aged_grant;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] output_grant;
  logic [NUM_PORTS-1:0][   PORT_W-1:0] aged_index;
  logic [NUM_PORTS-1:0][   PORT_W-1:0] any_index;
  logic [NUM_PORTS-1:0][   PORT_W-1:0] winner;
  logic [NUM_PORTS-1:0][   PORT_W-1:0] pointer_q;
  logic [NUM_PORTS-1:0]                remaining;

  assign candidate = input_enable & head_valid & ~release_q & ~kept & ~offered;
  assign remaining = output_enable & credit_nonzero & ~kept_output & ~accepted_output;

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_output
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
      assign request[j][i]      = candidate[i] && open_residual_q[i][j];
      assign aged_request[j][i] = request[j][i] && aged_q[i];
      assign copy_grant[i][j]   = output_grant[j][i];
    end

    mps_fill_arb #(
      .WIDTH(NUM_PORTS)
    ) u_aged_arb (
      .request(aged_request[j]),
      .pointer(pointer_q[j]),
      .grant  (aged_grant[j]),
      .index  (aged_index[j])
    );

    mps_fill_arb #(
      .WIDTH(NUM_PORTS)
    ) u_any_arb (
      .request(request[j]),
      .pointer(pointer_q[j]),
      .grant  (any_grant[j]),
      .index  (any_index[j])
    );

    assign output_grant[j] = !remaining[j] ? '0
                           : (aged_request[j] != '0) ? aged_grant[j] : any_grant[j];
    assign winner[j] = (aged_request[j] != '0) ? aged_index[j] : any_index[j];
    assign copy_output[j] = remaining[j] && (request[j] != '0);
  end

  // --------------------------------------------------------------------------
  // Residual update, phase 5
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] residual_next;
  logic [NUM_PORTS-1:0]                head_leaves;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      residual_next[i] = residual_q[i] & ~copy_grant[i];
      multicast[i]     = (copy_grant[i] != '0);
      free[i]          = multicast[i] && (residual_next[i] == '0);
      head_leaves[i]   = free[i] || release_q[i];
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!rst_n) begin
        held_residual_q[port] <= '0;
        loaded_q[port]        <= 1'b0;
        pointer_q[port]       <= '0;
      end else if (accept_row[port] && round_valid) begin
        held_residual_q[port] <= residual_next[port];
        loaded_q[port]        <= (loaded_q[port] || head_valid[port]) && !head_leaves[port];
        if (copy_output[port]) begin
          pointer_q[port] <= winner[port] + 1'b1;
        end
      end else if (ledger_row[port] && input_inactive[port]) begin
        // An inactive input's queues are being flushed, so its head is dropped
        held_residual_q[port] <= '0;
        loaded_q[port]        <= 1'b0;
      end
    end
  end

  // The age holds at its maximum from the slot that reaches it until the
  // head leaves, where the 16-bit difference alone would wrap to 0. The flush
  // of an inactive input ends it too, so the first head after the enable
  // counts from its own stamp.
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (!rst_n) begin
        saturated_q[i] <= 1'b0;
      end else if (load_row[i]) begin
        saturated_q[i] <= head_valid[i] && age_max[i];
      end else if (accept_row[i] && round_valid) begin
        saturated_q[i] <= saturated_q[i] && !head_leaves[i];
      end else if (ledger_row[i]) begin
        saturated_q[i] <= saturated_q[i] && !input_inactive[i];
      end
    end
  end

endmodule
