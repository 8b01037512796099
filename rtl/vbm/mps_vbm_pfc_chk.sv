// ============================================================================
// mps_vbm_pfc_chk.sv : eligible count and XOFF assertions
// ============================================================================

module mps_vbm_pfc_chk
  import mps_pkg::*;
#(
  parameter  int NUM_PORTS  = 16,
  parameter  int NUM_CELLS  = 512,
  localparam int NUM_QUEUES = NUM_PORTS * NUM_CLASSES + NUM_CLASSES,
  localparam int CELL_W     = $clog2(NUM_CELLS),
  localparam int COUNT_W    = CELL_W + 1
) (
  input logic               clk,
  input logic               rst_n,
  input logic [PHASE_W-1:0] phase,
  input logic               input_gone,

  input logic [NUM_PORTS-1:0] load_copy,

  input logic [NUM_QUEUES-1:0][COUNT_W-1:0] queue_lengths,
  input logic                               splice_valid,
  input logic [   CLASS_W-1:0]              splice_class,
  input logic [   COUNT_W-1:0]              splice_length,
  input logic                               mc_leave,
  input logic [   CLASS_W-1:0]              mc_leave_class,

  input logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0] blocked,
  input logic [NUM_CLASSES-1:0][THRESHOLD_W-1:0] xoff_threshold,
  input logic [NUM_CLASSES-1:0][THRESHOLD_W-1:0] xon_threshold,

  input logic [  NUM_PORTS-1:0][ ELIG_W-1:0] elig,
  input logic [NUM_CLASSES-1:0][COUNT_W-1:0] class_cells,
  input logic [NUM_CLASSES-1:0]              xoff,
  input logic                                xoff_slot
);

  localparam logic [PHASE_W-1:0] PHASE_LOAD = 3'd5;
  localparam logic [PHASE_W-1:0] PHASE_SPLICE_COUNT = 3'd6;
  localparam logic [PHASE_W-1:0] PHASE_XOFF_LOAD = 3'd0;
  localparam logic [PHASE_W-1:0] PHASE_LIST_UPDATE = 3'd2;

  // --------------------------------------------------------------------------
  // Expected values from the queue lengths
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][ELIG_W-1:0] elig_expected;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] blocked_before;

  // Copy of the previous slot, which the eligible counts use
  always_ff @(posedge clk) begin
    if (phase == PHASE_LOAD) blocked_before <= blocked;
  end
  logic [NUM_CLASSES-1:0][COUNT_W-1:0] cells_expected;
  logic [NUM_CLASSES-1:0]              xoff_rule;
  logic [NUM_CLASSES-1:0]              mc_gone;

  // A multicast head that left at the update is still in its list until the
  // dequeue of phase 2 of the next slot
  always_ff @(posedge clk) begin
    if (!rst_n || (phase == PHASE_LIST_UPDATE)) begin
      mc_gone <= '0;
    end else if (phase == PHASE_SPLICE_COUNT) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        mc_gone[c] <= mc_leave && (mc_leave_class == CLASS_W'(c));
      end
    end
  end

  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      int unsigned sum;
      sum = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (!blocked_before[o][c]) begin
          sum += int'(queue_lengths[NUM_CLASSES*o+c]);
        end
      end
      elig_expected[o] = (sum >= ELIG_MAX) ? ELIG_W'(ELIG_MAX) : ELIG_W'(sum);
    end

    // A spliced queue is cleared one cycle before its count leaves the class
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cells_expected[c] = '0;
      for (int q = c; q < NUM_QUEUES; q += NUM_CLASSES) begin
        cells_expected[c] += queue_lengths[q];
      end
      if ((phase == PHASE_SPLICE_COUNT) && splice_valid && (splice_class == CLASS_W'(c))) begin
        cells_expected[c] += splice_length;
      end
      cells_expected[c] -= COUNT_W'(mc_gone[c]);
    end

    for (int c = 0; c < NUM_CLASSES; c++) begin
      xoff_rule[c] = (xoff_threshold[c] != '0) &&
                     ((int'(class_cells[c]) >= int'(xoff_threshold[c])) ||
                      (xoff[c] && (int'(class_cells[c]) > int'(xon_threshold[c]))));
    end
  end

  // --------------------------------------------------------------------------
  // Slot copy of the blocked matrix and eligible counts
  // --------------------------------------------------------------------------
  a_blocked_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (phase != PHASE_BLOCK) |-> $stable(blocked));
  a_load_copy :
  assert property (@(posedge clk) disable iff (!rst_n) load_copy == {NUM_PORTS{phase == PHASE_LOAD}});
  a_elig_value :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  (phase == PHASE_EVENT) |-> (elig == elig_expected));
  a_elig_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (phase != PHASE_EVENT) |-> $stable(elig));

  // --------------------------------------------------------------------------
  // Class cell counts and XOFF
  // --------------------------------------------------------------------------
  a_class_cells :
  assert property (@(posedge clk) disable iff (!rst_n) class_cells == cells_expected);
  a_xoff_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  (phase == PHASE_W'(SLOT_CYCLES - 1)) && !input_gone
                                  |=> (xoff == $past(
    xoff_rule
  )));
  a_xoff_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (phase != PHASE_XOFF_LOAD) && !$past(
    input_gone
  ) |-> $stable(
    xoff
  ));
  a_xoff_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) input_gone |=> (xoff == '0));
  a_xoff_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  xoff_slot == ((phase == PHASE_XOFF_LOAD) && (xoff != '0)));

endmodule

bind mps_vbm_pfc mps_vbm_pfc_chk #(
  .NUM_PORTS(NUM_PORTS),
  .NUM_CELLS(NUM_CELLS)
) u_pfc_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .phase         (phase),
  .input_gone    (input_gone),
  .load_copy     (load_copy),
  .queue_lengths (queue_lengths),
  .splice_valid  (splice_valid),
  .splice_class  (splice_queue[CLASS_W-1:0]),
  .splice_length (splice_length),
  .mc_leave      (mc_leave),
  .mc_leave_class(mc_leave_class),
  .blocked       (blocked),
  .xoff_threshold(xoff_threshold),
  .xon_threshold (xon_threshold),
  .elig          (elig),
  .class_cells   (class_cells),
  .xoff          (xoff),
  .xoff_slot     (xoff_slot)
);
