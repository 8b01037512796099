// ============================================================================
// mps_fill_mcast.sv : multicast residuals, aged heads and fanout
// ============================================================================

module mps_fill_mcast
  import mps_pkg::*;
#(
  parameter  int NUM_PORTS = 16,
  localparam int PORT_W    = $clog2(NUM_PORTS)
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic [  PHASE_W-1:0]                phase,
  input  logic [     TS_W-1:0]                slot_count,
  input  logic [NUM_PORTS-1:0]                input_enable,
  input  logic [NUM_PORTS-1:0]                output_enable,
  input  logic [NUM_PORTS-1:0]                credit_nonzero,
  input  logic                                ledger_update,
  input  logic [NUM_PORTS-1:0]                input_inactive,
  input  logic [     TS_W-1:0]                age_threshold,
  input  logic [NUM_PORTS-1:0]                head_valid,
  input  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] head_fanout,
  input  logic [NUM_PORTS-1:0][     TS_W-1:0] head_ts,
  input  logic                                round_valid,
  input  logic [NUM_PORTS-1:0]                kept,
  input  logic [NUM_PORTS-1:0]                kept_output,
  input  logic [NUM_PORTS-1:0]                offered,
  input  logic [NUM_PORTS-1:0]                accepted_output,
  output logic [NUM_PORTS-1:0][NUM_PORTS-1:0] residual_q,
  output logic [NUM_PORTS-1:0]                release_q,
  output logic [NUM_PORTS-1:0]                aged_q,
  output logic [NUM_PORTS-1:0]                reserving_q,
  output logic [NUM_PORTS-1:0]                reserved_q,
  output logic [NUM_PORTS-1:0][NUM_PORTS-1:0] copy_grant,
  output logic [NUM_PORTS-1:0]                copy_output,
  output logic [NUM_PORTS-1:0]                multicast,
  output logic [NUM_PORTS-1:0]                free
);

  localparam logic [PHASE_W-1:0] PHASE_LOAD = 3'd1;
  localparam logic [PHASE_W-1:0] PHASE_RESERVE = 3'd2;
  localparam logic [PHASE_W-1:0] PHASE_ACCEPT = 3'd5;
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
  logic [NUM_PORTS-1:0][     TS_W-1:0] age_raw;
  logic [NUM_PORTS-1:0]                age_max;
  logic [NUM_PORTS-1:0]                age_reached;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      residual[i]    = ((head_valid[i] && !loaded_q[i]) ? head_fanout[i] : held_residual_q[i])
                     & output_enable;
      age_raw[i] = slot_count - head_ts[i];
      age_max[i] = saturated_q[i] || (age_raw[i] == AGE_MAX);
      age_reached[i] = age_max[i] || (age_raw[i] >= age_threshold);
    end
  end

  always_ff @(posedge clk) begin
    if (phase == PHASE_LOAD) begin
      residual_q <= residual;
      for (int i = 0; i < NUM_PORTS; i++) begin
        release_q[i] <= input_enable[i] && head_valid[i] && (residual[i] == '0);
        aged_q[i]    <= input_enable[i] && head_valid[i] && (residual[i] != '0) && age_reached[i];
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
      reserve[i] = aged_q[i] ? (residual_q[i] & credit_nonzero) : '0;
      reserved   = reserved | reserve[i];
    end
  end

  always_ff @(posedge clk) begin
    if (phase == PHASE_RESERVE) begin
      reserved_q <= reserved;
      for (int i = 0; i < NUM_PORTS; i++) begin
        reserving_q[i] <= (reserve[i] != '0);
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
      assign request[j][i]      = candidate[i] && residual_q[i][j];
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
    if (!rst_n) begin
      held_residual_q <= '0;
      loaded_q        <= '0;
      pointer_q       <= '0;
    end else if ((phase == PHASE_ACCEPT) && round_valid) begin
      held_residual_q <= residual_next;
      for (int i = 0; i < NUM_PORTS; i++) begin
        loaded_q[i] <= (loaded_q[i] || head_valid[i]) && !head_leaves[i];
      end
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (copy_output[j]) begin
          pointer_q[j] <= winner[j] + 1'b1;
        end
      end
    end else if (ledger_update) begin
      // An inactive input's queues are being flushed, so its head is dropped
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (input_inactive[i]) begin
          held_residual_q[i] <= '0;
          loaded_q[i]        <= 1'b0;
        end
      end
    end
  end

  // The age holds at its maximum from the slot that reaches it until the
  // head leaves, where the 16-bit difference alone would wrap to 0. The flush
  // of an inactive input ends it too, so the first head after the enable
  // counts from its own stamp.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      saturated_q <= '0;
    end else if (phase == PHASE_LOAD) begin
      saturated_q <= head_valid & age_max;
    end else if ((phase == PHASE_ACCEPT) && round_valid) begin
      saturated_q <= saturated_q & ~head_leaves;
    end else if (ledger_update) begin
      saturated_q <= saturated_q & ~input_inactive;
    end
  end

endmodule
