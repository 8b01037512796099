// ============================================================================
// mps_fill_mcast.sv : multicast residuals, nomination, aged heads and fanout
// ============================================================================

module mps_fill_mcast
  import mps_pkg::*;
#(
  parameter  int NUM_PORTS = 16,
  localparam int PORT_W    = $clog2(NUM_PORTS)
) (
  input  logic                                                 clk,
  input  logic                                                 rst_n,
  input  logic [  NUM_PORTS-1:0]                               age_row,
  input  logic [  NUM_PORTS-1:0]                               nominate_row,
  input  logic [  NUM_PORTS-1:0]                               load_row,
  input  logic [  NUM_PORTS-1:0]                               reserve_row,
  input  logic [  NUM_PORTS-1:0]                               accept_row,
  input  logic [  NUM_PORTS-1:0]                               ledger_row,
  input  logic [       TS_W-1:0]                               slot_count,
  input  logic [  NUM_PORTS-1:0]                               input_enable,
  input  logic [  NUM_PORTS-1:0]                               output_enable,
  input  logic [  NUM_PORTS-1:0]                               credit_nonzero,
  input  logic [  NUM_PORTS-1:0]                               input_inactive,
  input  logic [       TS_W-1:0]                               age_threshold,
  input  logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0]              blocked,
  input  logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0]              head_valid,
  input  logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] head_fanout,
  input  logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0][     TS_W-1:0] head_ts,
  input  logic                                                 round_valid,
  input  logic [  NUM_PORTS-1:0]                               kept,
  input  logic [  NUM_PORTS-1:0]                               kept_output,
  input  logic [  NUM_PORTS-1:0]                               offered,
  input  logic [  NUM_PORTS-1:0]                               accepted_output,
  output logic [  NUM_PORTS-1:0]                               nominated_q,
  output logic [  NUM_PORTS-1:0][    CLASS_W-1:0]              nominee_class_q,
  output logic [  NUM_PORTS-1:0][  NUM_PORTS-1:0]              residual_q,
  output logic [  NUM_PORTS-1:0]                               release_q,
  output logic [  NUM_PORTS-1:0]                               aged_q,
  output logic [  NUM_PORTS-1:0]                               reserving_q,
  output logic [  NUM_PORTS-1:0]                               reserved_q,
  output logic [  NUM_PORTS-1:0][  NUM_PORTS-1:0]              copy_grant,
  output logic [  NUM_PORTS-1:0]                               copy_output,
  output logic [  NUM_PORTS-1:0]                               multicast,
  output logic [  NUM_PORTS-1:0]                               free
);

  localparam logic [TS_W-1:0] AGE_MAX = '1;

  typedef logic [NUM_CLASSES-1:0] class_set_t;

  // --------------------------------------------------------------------------
  // Per-class state between computations
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] held_residual_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]                loaded_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]                saturated_q;
  logic [NUM_PORTS-1:0][    CLASS_W-1:0]                pointer_class_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]                old_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_CLASSES-1:0] older_q;

  // --------------------------------------------------------------------------
  // Residual of every class after load and drop
  // --------------------------------------------------------------------------
  // The heads, held residuals, enables and credits hold from the ledger
  // update to the grant registers, so this one network serves the
  // nomination, the load of the nominated residual and the write-back of the
  // other classes.
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] class_residual;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] class_blocked;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        class_residual[i][c] = ((head_valid[i][c] && !loaded_q[i][c]) ? head_fanout[i][c]
                                                                        : held_residual_q[i][c])
                             & output_enable;
        for (int j = 0; j < NUM_PORTS; j++) begin
          class_blocked[i][c][j] = blocked[j][c];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Head ages, phase 7
  // --------------------------------------------------------------------------
  // The heads, the slot count and the threshold are stable from the ledger
  // update, so every head's age is taken one phase before the nomination.
  // Only the old flags and the pairwise order of the four ages are kept.
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][TS_W-1:0] age_raw;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][TS_W-1:0] age;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]           saturated;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        age_raw[i][c]   = slot_count - head_ts[i][c];
        saturated[i][c] = input_enable[i] && head_valid[i][c]
                       && (saturated_q[i][c] || (age_raw[i][c] == AGE_MAX));
        age[i][c]       = saturated[i][c] ? AGE_MAX : age_raw[i][c];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (!rst_n) begin
        old_q[i]   <= '0;
        older_q[i] <= '0;
      end else if (age_row[i]) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          old_q[i][c] <= head_valid[i][c] && (age[i][c] >= age_threshold);
          for (int d = 0; d < NUM_CLASSES; d++) begin
            older_q[i][c][d] <= (age[i][c] > age[i][d]);
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Nomination, phase 0
  // --------------------------------------------------------------------------
  class_set_t [NUM_PORTS-1:0]              ready;
  class_set_t [NUM_PORTS-1:0]              old_ready;
  class_set_t [NUM_PORTS-1:0]              ready_rotated;
  logic       [NUM_PORTS-1:0][CLASS_W-1:0] ready_offset;
  logic       [NUM_PORTS-1:0][CLASS_W-1:0] first_class;
  class_set_t [NUM_PORTS-1:0]              oldest;
  class_set_t [NUM_PORTS-1:0]              nominee_onehot;
  logic       [NUM_PORTS-1:0][CLASS_W-1:0] nominee_class;
  class_set_t [NUM_PORTS-1:0]              nominee_onehot_q;

  // Class d comes before class c in the order from p(i)
  function automatic logic ahead(input logic [CLASS_W-1:0] pointer, input logic [CLASS_W-1:0] d,
                                 input logic [CLASS_W-1:0] c);
    return CLASS_W'(d - pointer) < CLASS_W'(c - pointer);
  endfunction

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        ready[i][c] = input_enable[i] && head_valid[i][c]
                   && ((class_residual[i][c] == '0)
                       || ((class_residual[i][c] & credit_nonzero & ~class_blocked[i][c]) != '0));
      end
      old_ready[i] = ready[i] & old_q[i];

      // First ready head from p(i)
      for (int n = 0; n < NUM_CLASSES; n++) begin
        ready_rotated[i][n] = ready[i][CLASS_W'(pointer_class_q[i] + CLASS_W'(n))];
      end
      ready_offset[i] = '0;
      for (int n = NUM_CLASSES - 1; n >= 0; n--) begin
        if (ready_rotated[i][n]) begin
          ready_offset[i] = CLASS_W'(n);
        end
      end
      first_class[i] = pointer_class_q[i] + ready_offset[i];

      // Oldest old ready head, equal ages in the order from p(i)
      for (int c = 0; c < NUM_CLASSES; c++) begin
        oldest[i][c] = old_ready[i][c];
        for (int d = 0; d < NUM_CLASSES; d++) begin
          if (d != c) begin
            oldest[i][c] &= !(old_ready[i][d]
                              && (older_q[i][d][c]
                                  || (!older_q[i][c][d] && ahead(pointer_class_q[i], CLASS_W'(d), CLASS_W'(c)))));
          end
        end
      end

      if (old_ready[i] != '0) begin
        nominee_onehot[i] = oldest[i];
      end else begin
        nominee_onehot[i] = (ready[i] != '0) ? class_set_t'(1) << first_class[i] : '0;
      end
      nominee_class[i] = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (nominee_onehot[i][c]) begin
          nominee_class[i] |= CLASS_W'(c);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (!rst_n) begin
        nominated_q[i]      <= 1'b0;
        nominee_class_q[i]  <= '0;
        nominee_onehot_q[i] <= '0;
      end else if (nominate_row[i]) begin
        nominated_q[i]      <= (ready[i] != '0);
        nominee_class_q[i]  <= nominee_class[i];
        nominee_onehot_q[i] <= nominee_onehot[i];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Nominated residual and release, phase 1
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] residual;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] head_blocked;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] open_residual_q;
  logic [NUM_PORTS-1:0]                nominee_old;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      residual[i]     = '0;
      head_blocked[i] = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (nominee_onehot_q[i][c]) begin
          residual[i]     |= class_residual[i][c];
          head_blocked[i] |= class_blocked[i][c];
        end
      end
      nominee_old[i] = ((nominee_onehot_q[i] & old_q[i]) != '0);
    end
  end

  // Outputs blocked for the nominated class stay in the residual, so they
  // neither release the head nor free it. Only the open copy reaches the
  // reservations and arbiters.
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (load_row[i]) begin
        residual_q[i]      <= residual[i];
        open_residual_q[i] <= residual[i] & ~head_blocked[i];
        release_q[i]       <= nominated_q[i] && (residual[i] == '0);
        aged_q[i]          <= nominated_q[i] && (residual[i] != '0) && nominee_old[i];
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

  assign candidate = nominated_q & ~release_q & ~kept & ~offered;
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
  logic [NUM_PORTS-1:0]                pointer_passes;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      residual_next[i] = residual_q[i] & ~copy_grant[i];
      multicast[i]     = (copy_grant[i] != '0);
      free[i]          = multicast[i] && (residual_next[i] == '0);
      head_leaves[i]   = free[i] || release_q[i];
      pointer_passes[i] = head_leaves[i] || (!aged_q[i] && !multicast[i]);
    end
  end

  // The nominated class takes the update of step 8. The other classes keep
  // the load and drop of step 1, so a dropped output stays dropped.
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (!rst_n) begin
        held_residual_q[i] <= '0;
        loaded_q[i]        <= '0;
        pointer_class_q[i] <= '0;
      end else if (accept_row[i] && round_valid) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (!input_enable[i]) begin
            held_residual_q[i][c] <= '0;
            loaded_q[i][c]        <= 1'b0;
          end else if (nominee_onehot_q[i][c]) begin
            held_residual_q[i][c] <= residual_next[i];
            loaded_q[i][c]        <= !head_leaves[i];
          end else begin
            held_residual_q[i][c] <= class_residual[i][c];
            loaded_q[i][c]        <= loaded_q[i][c] || head_valid[i][c];
          end
        end
        if (nominated_q[i]) begin
          pointer_class_q[i] <= nominee_class_q[i] + CLASS_W'(pointer_passes[i]);
        end
      end else if (ledger_row[i] && input_inactive[i]) begin
        // An inactive input's queues are being flushed, so its heads are dropped
        held_residual_q[i] <= '0;
        loaded_q[i]        <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (!rst_n) begin
        pointer_q[j] <= '0;
      end else if (accept_row[j] && round_valid && copy_output[j]) begin
        pointer_q[j] <= winner[j] + 1'b1;
      end
    end
  end

  // The flag holds the age at its maximum until the head leaves, where the
  // 16-bit difference alone would wrap to 0. An inactive input loses it, so
  // the first head after the enable counts from its own stamp.
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (!rst_n) begin
        saturated_q[i] <= '0;
      end else if (age_row[i]) begin
        saturated_q[i] <= saturated[i];
      end else if (accept_row[i] && round_valid) begin
        saturated_q[i] <= saturated_q[i] & ~(nominee_onehot_q[i] & {NUM_CLASSES{head_leaves[i]}});
      end
    end
  end

endmodule
