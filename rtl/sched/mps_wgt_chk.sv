// ============================================================================
// mps_wgt_chk.sv : ledger and snapshot assertions of mps_wgt
// ============================================================================

module mps_wgt_chk #(
  parameter int NUM_PORTS = 16,
  parameter int AVAIL_W   = 11,
  parameter int GIF_W     = 2,
  parameter int WEIGHT_W  = 8
) (
  input logic                                              clk,
  input logic                                              rst_n,
  input logic                                              ledger_update,
  input logic                                              snapshot_load,
  input logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               enq_hit,
  input logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               deq_hit,
  input logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               grant_hit,
  input logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               flush_hit,
  input logic [NUM_PORTS-1:0]                              deq_null,
  input logic [NUM_PORTS-1:0][NUM_PORTS-1:0][   AVAIL_W:0] surplus_q,
  input logic [NUM_PORTS-1:0][NUM_PORTS-1:0][   AVAIL_W:0] surplus_next,
  input logic [NUM_PORTS-1:0][NUM_PORTS-1:0][ AVAIL_W-1:0] avail_q,
  input logic [NUM_PORTS-1:0][NUM_PORTS-1:0][   GIF_W-1:0] gif_q,
  input logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               age_saturated_q,
  input logic [NUM_PORTS-1:0][NUM_PORTS-1:0][WEIGHT_W-1:0] weight_q,
  input logic [NUM_PORTS-1:0][NUM_PORTS-1:0]               avail_nonzero
);

  localparam int AVAIL_MAX = (1 << AVAIL_W) - 1;
  localparam int GIF_MAX = (1 << GIF_W) - 1;

  // --------------------------------------------------------------------------
  // Counts after each ledger update
  // --------------------------------------------------------------------------
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
    for (genvar j = 0; j < NUM_PORTS; j++) begin : g_output
      int gif_after;
      int occ_before;
      int occ_events;
      int occ_after;
      int surplus_after;

      assign gif_after = int'(gif_q[i][j]) + int'(grant_hit[i][j]) - int'(deq_hit[i][j]);
      assign occ_before = int'($signed(surplus_q[i][j])) + int'(gif_q[i][j]);
      assign occ_events = occ_before + int'(enq_hit[i][j]) - int'(deq_hit[i][j] && !deq_null[i]);
      assign occ_after = flush_hit[i][j] ? 0 : occ_events;
      assign surplus_after = occ_after - gif_after;

      occ_before_flush :
      assert property (@(posedge clk) disable iff (!rst_n) ledger_update |-> (occ_before >= 0))
      else $error("occ of edge (%0d, %0d) is negative", i, j);

      flush_empties :
      assert property (
        @(posedge clk) disable iff (!rst_n)
        ledger_update && flush_hit[i][j] |-> int'($signed(surplus_next[i][j])) == -gif_after
      )
      else $error("flush of edge (%0d, %0d) left cells", i, j);

      gif_range :
      assert property (
        @(posedge clk) disable iff (!rst_n)
        ledger_update |-> (gif_after >= 0) && (gif_after <= GIF_MAX)
      )
      else $error("gif of edge (%0d, %0d) leaves its range: %0d", i, j, gif_after);

      occ_nonnegative :
      assert property (@(posedge clk) disable iff (!rst_n) ledger_update |-> (occ_events >= 0))
      else $error("occ of edge (%0d, %0d) underflows", i, j);

      avail_range :
      assert property (
        @(posedge clk) disable iff (!rst_n)
        ledger_update |-> (surplus_after >= -GIF_MAX) && (surplus_after <= AVAIL_MAX)
      )
      else $error("occ - gif of edge (%0d, %0d) leaves its range: %0d", i, j, surplus_after);

      avail_clamped :
      assert property (
        @(posedge clk) disable iff (!rst_n)
        avail_q[i][j] == ((int'($signed(surplus_q[i][j])) > 0) ? surplus_q[i][j][AVAIL_W-1:0] : '0)
      )
      else $error("avail of edge (%0d, %0d) differs from occ - gif", i, j);

      saturated_with_cells :
      assert property (
        @(posedge clk) disable iff (!rst_n)
        age_saturated_q[i][j] |-> (avail_q[i][j] != '0)
      )
      else $error("age of edge (%0d, %0d) is saturated without avail", i, j);

      saturation_holds :
      assert property (
        @(posedge clk) disable iff (!rst_n)
        ledger_update && age_saturated_q[i][j] && !enq_hit[i][j] && !deq_hit[i][j]
        && surplus_after > 0 |=> age_saturated_q[i][j]
      )
      else $error("saturated age of edge (%0d, %0d) cleared without a queue event", i, j);
    end
  end

  // --------------------------------------------------------------------------
  // Snapshot and availability timing
  // --------------------------------------------------------------------------
  snapshot_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !snapshot_load |=> $stable(weight_q))
  else $error("snapshot changed outside the end of phase 7");

  avail_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !ledger_update |=> $stable(avail_nonzero))
  else $error("avail_nonzero changed outside the end of phase 6");

endmodule

bind mps_wgt mps_wgt_chk #(
  .NUM_PORTS(NUM_PORTS),
  .AVAIL_W  (AVAIL_W),
  .GIF_W    (GIF_W),
  .WEIGHT_W (mps_pkg::WEIGHT_W)
) u_wgt_chk (
  .clk            (clk),
  .rst_n          (rst_n),
  .ledger_update  (ledger_update),
  .snapshot_load  (snapshot_load),
  .enq_hit        (enq_hit),
  .deq_hit        (deq_hit),
  .grant_hit      (grant_hit),
  .flush_hit      (flush_hit),
  .deq_null       (deq_null),
  .surplus_q      (surplus_q),
  .surplus_next   (surplus_next),
  .avail_q        (avail_q),
  .gif_q          (gif_q),
  .age_saturated_q(age_saturated_q),
  .weight_q       (weight_q),
  .avail_nonzero  (avail_nonzero)
);
