// ============================================================================
// mps_wgt.sv : edge ledger and weight snapshot
// ============================================================================

module mps_wgt
  import mps_pkg::*;
#(
  parameter  int NUM_PORTS = 16,
  parameter  int NUM_CELLS = 1024,
  localparam int GIF_W     = 2
) (
  input  logic                                                        clk,
  input  logic                                                        rst_n,
         mps_slot_if.unit                                             slot,
         mps_cfg_if.unit                                              cfg,
         mps_qevt_if.sched                                            qevt       [NUM_PORTS],
         mps_issue_if.wgt                                             issue,
         mps_snap_if.wgt                                              snap,
  output logic             [NUM_PORTS-1:0][NUM_PORTS-1:0][ELIG_W-1:0] ledger_elig,
  output logic             [NUM_PORTS-1:0][NUM_PORTS-1:0][ GIF_W-1:0] ledger_gif
);

  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int AVAIL_W = $clog2(NUM_CELLS + 1);
  localparam int SURPLUS_W = AVAIL_W + 1;

  // --------------------------------------------------------------------------
  // Slot phase and count
  // --------------------------------------------------------------------------
  // The phase strobes are decoded from the next phase into flops of this
  // unit, one per input row where they enable a whole row of edges, and the
  // slot count is copied as the buffer manager's stamp is. Each copy equals
  // its decode of slot.phase, or slot.slot, in every cycle once both have
  // restarted with the shared reset, so no path from the slot timer reaches
  // the ledger or the snapshot. The copies are kept, or synthesis would join
  // them into one.
  localparam logic [PHASE_W-1:0] PHASE_RESET = '0;

  logic [  PHASE_W-1:0] phase_next;
  (* keep *)
  logic                 ledger_update;
  (* keep *)
  logic [NUM_PORTS-1:0] ledger_row_q;
  (* keep *)
  logic [NUM_PORTS-1:0] snapshot_row_q;
  (* keep *)
  logic [     TS_W-1:0] stamp;

  assign phase_next = slot.phase + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ledger_update  <= (PHASE_RESET == PHASE_EVENT);
      ledger_row_q   <= {NUM_PORTS{PHASE_RESET == PHASE_EVENT}};
      snapshot_row_q <= {NUM_PORTS{PHASE_RESET == PHASE_SNAPSHOT}};
      stamp          <= '0;
    end else begin
      ledger_update  <= (phase_next == PHASE_EVENT);
      ledger_row_q   <= {NUM_PORTS{phase_next == PHASE_EVENT}};
      snapshot_row_q <= {NUM_PORTS{phase_next == PHASE_SNAPSHOT}};
      stamp          <= slot.slot + TS_W'(slot.phase == PHASE_W'(SLOT_CYCLES - 1));
    end
  end

  // --------------------------------------------------------------------------
  // Queue events per input
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0]                            enq_valid;
  logic [NUM_PORTS-1:0][   PORT_W-1:0]             enq_output;
  logic [NUM_PORTS-1:0][     TS_W-1:0]             enq_age;
  logic [NUM_PORTS-1:0]                            deq_valid;
  logic [NUM_PORTS-1:0]                            deq_null;
  logic [NUM_PORTS-1:0][   PORT_W-1:0]             deq_output;
  logic [NUM_PORTS-1:0][     TS_W-1:0]             deq_age;
  logic [NUM_PORTS-1:0]                            flush_valid;
  logic [NUM_PORTS-1:0][   PORT_W-1:0]             flush_output;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][ELIG_W-1:0] elig_in;

  // The age of the new head is taken once per input here, so the edges only
  // select it or increment their own age.
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_event
    assign enq_valid[i]    = qevt[i].enq_valid;
    assign enq_output[i]   = qevt[i].enq_output;
    assign enq_age[i]      = stamp - qevt[i].enq_head_ts;
    assign deq_valid[i]    = qevt[i].deq_valid;
    assign deq_null[i]     = qevt[i].deq_null;
    assign deq_output[i]   = qevt[i].deq_output;
    assign deq_age[i]      = stamp - qevt[i].deq_head_ts;
    assign flush_valid[i]  = qevt[i].flush_valid;
    assign flush_output[i] = qevt[i].flush_output;
    assign elig_in[i]      = qevt[i].elig;
  end

  // --------------------------------------------------------------------------
  // Ledger
  // --------------------------------------------------------------------------
  // Each edge keeps the signed surplus occ - gif instead of occ, and the head
  // age (T - ts) mod 2^16 instead of ts. Both are exact, and they keep the
  // subtractions out of the phase 7 weight path. The surplus is negative only
  // after a flush, until the null dequeues of the grants in flight arrive, and
  // avail is the surplus when it is positive. The age keeps wrapping under
  // the saturation flag, so that an event that loads the same head timestamp
  // is still seen as age_q + 1 and leaves the flag set.
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]                enq_hit;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]                deq_hit;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]                grant_hit;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]                flush_hit;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][SURPLUS_W-1:0] surplus_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][SURPLUS_W-1:0] surplus_next;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][  AVAIL_W-1:0] avail_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]                avail_next_nonzero;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][    GIF_W-1:0] gif_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][    GIF_W-1:0] gif_next;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][     TS_W-1:0] age_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][     TS_W-1:0] age_next;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]                age_saturated_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]                age_saturated_next;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        enq_hit[i][j]   = enq_valid[i] && (enq_output[i] == PORT_W'(unsigned'(j)));
        deq_hit[i][j]   = deq_valid[i] && (deq_output[i] == PORT_W'(unsigned'(j)));
        grant_hit[i][j] = issue.grant_valid[i] && (issue.grant_output[i] == PORT_W'(unsigned'(j)));
        flush_hit[i][j] = flush_valid[i] && (flush_output[i] == PORT_W'(unsigned'(j)));

        gif_next[i][j]  = gif_q[i][j] + GIF_W'(grant_hit[i][j]) - GIF_W'(deq_hit[i][j]);

        // A flush empties occ after the other events, leaving -gif
        if (flush_hit[i][j]) begin
          surplus_next[i][j] = -SURPLUS_W'(gif_next[i][j]);
        end else begin
          surplus_next[i][j] = surplus_q[i][j]
                             + SURPLUS_W'(enq_hit[i][j])
                             + SURPLUS_W'(deq_hit[i][j] && deq_null[i])
                             - SURPLUS_W'(grant_hit[i][j]);
        end
        avail_next_nonzero[i][j] = !surplus_next[i][j][SURPLUS_W-1] && (surplus_next[i][j] != '0);

        if (deq_hit[i][j]) begin
          age_next[i][j] = deq_age[i];
        end else if (enq_hit[i][j]) begin
          age_next[i][j] = enq_age[i];
        end else begin
          age_next[i][j] = age_q[i][j] + 1'b1;
        end

        // Saturation at the largest age
        age_saturated_next[i][j] = ((age_saturated_q[i][j] && age_next[i][j] == age_q[i][j] + 1'b1)
                                    || age_next[i][j] == '1)
                                 && avail_next_nonzero[i][j];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (!rst_n) begin
        surplus_q[i]       <= '0;
        gif_q[i]           <= '0;
        age_saturated_q[i] <= '0;
      end else if (ledger_row_q[i]) begin
        surplus_q[i]       <= surplus_next[i];
        gif_q[i]           <= gif_next[i];
        age_saturated_q[i] <= age_saturated_next[i];
      end
    end
  end

  // Eligible counts of the buffer managers, taken with the ledger
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][ELIG_W-1:0] elig_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (!rst_n) begin
        elig_q[i] <= '0;
      end else if (ledger_row_q[i]) begin
        elig_q[i] <= elig_in[i];
      end
    end
  end

  // Ages are not reset. Every edge with avail > 0 has had a queue event since
  // reset, which loaded its age, and a weight reads the age only then.
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (ledger_row_q[i]) begin
        age_q[i] <= age_next[i];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Configuration sampled with the ledger
  // --------------------------------------------------------------------------
  logic         [NUM_PORTS-1:0] input_enable_q;
  logic         [NUM_PORTS-1:0] output_enable_q;
  weight_mode_e                 weight_mode_q;
  logic         [     TS_W-1:0] age_threshold_q;
  logic         [ WEIGHT_W-1:0] age_boost_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_enable_q  <= '0;
      output_enable_q <= '0;
      weight_mode_q   <= WEIGHT_QUEUE_LENGTH;
      age_threshold_q <= '0;
      age_boost_q     <= '0;
    end else if (ledger_update) begin
      input_enable_q  <= cfg.input_enable;
      output_enable_q <= cfg.output_enable;
      weight_mode_q   <= cfg.weight_mode;
      age_threshold_q <= cfg.age_threshold;
      age_boost_q     <= cfg.age_boost;
    end
  end

  // --------------------------------------------------------------------------
  // Weights under the ledger
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               avail_nonzero;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               eligible;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][WEIGHT_W-1:0] weight_next;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][WEIGHT_W-1:0] weight_q;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        logic [WEIGHT_W-1:0] boost;
        logic                edge_open;

        avail_q[i][j] = surplus_q[i][j][SURPLUS_W-1] ? '0 : surplus_q[i][j][AVAIL_W-1:0];
        avail_nonzero[i][j] = !surplus_q[i][j][SURPLUS_W-1] && (surplus_q[i][j] != '0);
        eligible[i][j] = (elig_q[i][j] > gif_q[i][j]);
        edge_open = avail_nonzero[i][j] && eligible[i][j] && input_enable_q[i] && output_enable_q[j]
                 && issue.credit_nonzero[j];

        // A saturated age of 65,535 passes every threshold and weighs 255
        boost = (age_saturated_q[i][j] || age_q[i][j] >= age_threshold_q) ? age_boost_q : '0;

        if (!edge_open) begin
          weight_next[i][j] = '0;
        end else if (weight_mode_q == WEIGHT_AGE) begin
          weight_next[i][j] = age_saturated_q[i][j] ? '1 :
            add_saturate(WEIGHT_W'(1), compress(age_q[i][j]));
        end else begin
          weight_next[i][j] = add_saturate(compress(COMPRESS_IN_W'(avail_q[i][j])), boost);
        end
      end
    end
  end

  // Snapshot
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (!rst_n) begin
        weight_q[i] <= '0;
      end else if (snapshot_row_q[i]) begin
        weight_q[i] <= weight_next[i];
      end
    end
  end

  assign snap.weight        = weight_q;
  assign snap.avail_nonzero = avail_nonzero;
  assign ledger_elig        = elig_q;
  assign ledger_gif         = gif_q;

endmodule
