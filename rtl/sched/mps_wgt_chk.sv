// ============================================================================
// mps_wgt_chk.sv : ledger and snapshot assertions of mps_wgt
// ============================================================================

module mps_wgt_chk #(
  parameter int NUM_PORTS = 16,
  parameter int AVAIL_W   = 11,
  parameter int GIF_W     = 2,
  parameter int WEIGHT_W  = 8,
  parameter int ELIG_W    = 2
) (
  input logic                                                     clk,
  input logic                                                     rst_n,
  input logic [mps_pkg::PHASE_W-1:0]                              slot_phase,
  input logic [   mps_pkg::TS_W-1:0]                              slot_count,
  input logic                                                     ledger_update,
  input logic [       NUM_PORTS-1:0]                              ledger_row,
  input logic [       NUM_PORTS-1:0]                              snapshot_row,
  input logic [   mps_pkg::TS_W-1:0]                              stamp,
  input logic [       NUM_PORTS-1:0][NUM_PORTS-1:0]               enq_hit,
  input logic [       NUM_PORTS-1:0][NUM_PORTS-1:0]               deq_hit,
  input logic [       NUM_PORTS-1:0][NUM_PORTS-1:0]               grant_hit,
  input logic [       NUM_PORTS-1:0][NUM_PORTS-1:0]               flush_hit,
  input logic [       NUM_PORTS-1:0]                              deq_null,
  input logic [       NUM_PORTS-1:0][NUM_PORTS-1:0][   AVAIL_W:0] surplus_q,
  input logic [       NUM_PORTS-1:0][NUM_PORTS-1:0][   AVAIL_W:0] surplus_next,
  input logic [       NUM_PORTS-1:0][NUM_PORTS-1:0][ AVAIL_W-1:0] avail_q,
  input logic [       NUM_PORTS-1:0][NUM_PORTS-1:0][   GIF_W-1:0] gif_q,
  input logic [       NUM_PORTS-1:0][NUM_PORTS-1:0]               age_saturated_q,
  input logic [       NUM_PORTS-1:0][NUM_PORTS-1:0][WEIGHT_W-1:0] weight_q,
  input logic [       NUM_PORTS-1:0][NUM_PORTS-1:0]               avail_nonzero,
  input logic [       NUM_PORTS-1:0][NUM_PORTS-1:0][  ELIG_W-1:0] elig,
  input logic [       NUM_PORTS-1:0][NUM_PORTS-1:0][  ELIG_W-1:0] elig_q
);

  import mps_pkg::*;

  localparam int AVAIL_MAX = (1 << AVAIL_W) - 1;
  localparam int GIF_MAX = (1 << GIF_W) - 1;

  // --------------------------------------------------------------------------
  // Local copies of the slot timer
  // --------------------------------------------------------------------------
  logic event_phase;
  logic snapshot_phase;

  assign event_phase    = (slot_phase == PHASE_EVENT);
  assign snapshot_phase = (slot_phase == PHASE_SNAPSHOT);

  ledger_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    ledger_update == event_phase && ledger_row == {NUM_PORTS{event_phase}})
  else $error("ledger strobe differs from the slot phase");

  snapshot_copy :
  assert property (@(posedge clk) disable iff (!rst_n) snapshot_row == {NUM_PORTS{snapshot_phase}})
  else $error("snapshot strobe differs from the slot phase");

  stamp_copy :
  assert property (@(posedge clk) disable iff (!rst_n) stamp == slot_count)
  else $error("slot count copy %0d differs from the slot timer's %0d", stamp, slot_count);

  // --------------------------------------------------------------------------
  // Counts after each ledger update
  // --------------------------------------------------------------------------

  // Every edge's check is one bit of a violation matrix, so each property is
  // one assertion over NUM_PORTS^2 bits. Per-edge assertions made the 64-port
  // simulation build several times larger.
  typedef logic [NUM_PORTS-1:0][NUM_PORTS-1:0] edge_bits_t;

  edge_bits_t negative_before;
  edge_bits_t flush_left;
  edge_bits_t gif_outside;
  edge_bits_t gif_above_one;
  edge_bits_t occ_underflow;
  edge_bits_t surplus_outside;
  edge_bits_t avail_differs;
  edge_bits_t saturated_empty;
  edge_bits_t saturation_kept;
  edge_bits_t saturation_kept_q;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        int gif_after;
        int occ_before;
        int occ_events;
        int occ_after;
        int surplus_after;

        gif_after = int'(gif_q[i][j]) + int'(grant_hit[i][j]) - int'(deq_hit[i][j]);
        occ_before = int'($signed(surplus_q[i][j])) + int'(gif_q[i][j]);
        occ_events = occ_before + int'(enq_hit[i][j]) - int'(deq_hit[i][j] && !deq_null[i]);
        occ_after = flush_hit[i][j] ? 0 : occ_events;
        surplus_after = occ_after - gif_after;

        negative_before[i][j] = occ_before < 0;
        flush_left[i][j] = flush_hit[i][j] && int'($signed(surplus_next[i][j])) != -gif_after;
        gif_outside[i][j] = gif_after < 0 || gif_after > GIF_MAX;
        gif_above_one[i][j] = gif_after > 1;
        occ_underflow[i][j] = occ_events < 0;
        surplus_outside[i][j] = surplus_after < -GIF_MAX || surplus_after > AVAIL_MAX;
        avail_differs[i][j] = avail_q[i][j] !=
          ((int'($signed(surplus_q[i][j])) > 0) ? surplus_q[i][j][AVAIL_W-1:0] : '0);
        saturated_empty[i][j] = age_saturated_q[i][j] && avail_q[i][j] == '0;
        saturation_kept[i][j] = age_saturated_q[i][j] && !enq_hit[i][j] && !deq_hit[i][j]
            && surplus_after > 0;
      end
    end
  end

  always_ff @(posedge clk) begin
    saturation_kept_q <= (event_phase && rst_n) ? saturation_kept : '0;
  end

  // First edge of a violation matrix, as input * NUM_PORTS + output
  function automatic int first_edge(edge_bits_t bits);
    first_edge = -1;
    for (int edge_index = NUM_PORTS * NUM_PORTS - 1; edge_index >= 0; edge_index--) begin
      if (bits[edge_index/NUM_PORTS][edge_index%NUM_PORTS]) first_edge = edge_index;
    end
  endfunction

  occ_before_flush :
  assert property (@(posedge clk) disable iff (!rst_n) event_phase |-> negative_before == '0)
  else $error("occ of edge %0d (input * N + output) is negative", first_edge(negative_before));

  flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) event_phase |-> flush_left == '0)
  else $error("flush of edge %0d (input * N + output) left cells", first_edge(flush_left));

  gif_range :
  assert property (@(posedge clk) disable iff (!rst_n) event_phase |-> gif_outside == '0)
  else $error("gif of edge %0d (input * N + output) leaves its range", first_edge(gif_outside));

  // A grant is answered by its dequeue event one slot later, so e = min(3,
  // cells) never meets more than one grant in flight
  gif_at_most_one :
  assert property (@(posedge clk) disable iff (!rst_n) event_phase |-> gif_above_one == '0)
  else $error("edge %0d (input * N + output) has two grants in flight", first_edge(gif_above_one));

  occ_nonnegative :
  assert property (@(posedge clk) disable iff (!rst_n) event_phase |-> occ_underflow == '0)
  else $error("occ of edge %0d (input * N + output) underflows", first_edge(occ_underflow));

  avail_range :
  assert property (@(posedge clk) disable iff (!rst_n) event_phase |-> surplus_outside == '0)
  else
    $error(
      "occ - gif of edge %0d (input * N + output) leaves its range", first_edge(surplus_outside)
    );

  avail_clamped :
  assert property (@(posedge clk) disable iff (!rst_n) avail_differs == '0)
  else
    $error(
      "avail of edge %0d (input * N + output) differs from occ - gif", first_edge(avail_differs)
    );

  saturated_with_cells :
  assert property (@(posedge clk) disable iff (!rst_n) saturated_empty == '0)
  else
    $error(
      "age of edge %0d (input * N + output) is saturated without avail", first_edge(saturated_empty)
    );

  saturation_holds :
  assert property (@(posedge clk) disable iff (!rst_n) (saturation_kept_q & ~age_saturated_q) == '0)
  else
    $error(
      "saturated age of edge %0d (input * N + output) cleared without a queue event",
      first_edge(
        saturation_kept_q & ~age_saturated_q
      )
    );

  // --------------------------------------------------------------------------
  // Snapshot and availability timing
  // --------------------------------------------------------------------------
  snapshot_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !snapshot_phase |=> $stable(weight_q))
  else $error("snapshot changed outside the end of phase 7");

  avail_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !event_phase |=> $stable(avail_nonzero))
  else $error("avail_nonzero changed outside the end of phase 6");

  // --------------------------------------------------------------------------
  // Eligible counts
  // --------------------------------------------------------------------------
  edge_bits_t ineligible;
  edge_bits_t ineligible_weighed;
  edge_bits_t ineligible_snapshot_q;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        ineligible[i][j] = int'(elig_q[i][j]) <= int'(gif_q[i][j]);
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        ineligible_weighed[i][j] = ineligible_snapshot_q[i][j] && (weight_q[i][j] != '0);
      end
    end
  end

  // Ineligible edges of the ledger that the last snapshot was taken from
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ineligible_snapshot_q <= '0;
    end else if (snapshot_phase) begin
      ineligible_snapshot_q <= ineligible;
    end
  end

  elig_copy :
  assert property (@(posedge clk) disable iff (!rst_n) event_phase |=> elig_q == $past(elig))
  else $error("eligible counts not taken with the ledger update");

  elig_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !event_phase |=> $stable(elig_q))
  else $error("eligible counts changed outside the end of phase 6");

  ineligible_zero :
  assert property (@(posedge clk) disable iff (!rst_n) ineligible_weighed == '0)
  else
    $error(
      "edge %0d (input * N + output) weighs more than 0 with e at or below gif",
      first_edge(
        ineligible_weighed
      )
    );

endmodule

bind mps_wgt mps_wgt_chk #(
  .NUM_PORTS(NUM_PORTS),
  .AVAIL_W  (AVAIL_W),
  .GIF_W    (GIF_W),
  .WEIGHT_W (mps_pkg::WEIGHT_W),
  .ELIG_W   (mps_pkg::ELIG_W)
) u_wgt_chk (
  .clk            (clk),
  .rst_n          (rst_n),
  .slot_phase     (slot.phase),
  .slot_count     (slot.slot),
  .ledger_update  (ledger_update),
  .ledger_row     (ledger_row_q),
  .snapshot_row   (snapshot_row_q),
  .stamp          (stamp),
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
  .avail_nonzero  (avail_nonzero),
  .elig           (elig_in),
  .elig_q         (elig_q)
);
