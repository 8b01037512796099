// ============================================================================
// mps_vbm_pfc.sv : eligible counts, class cell counts and XOFF
// ============================================================================

module mps_vbm_pfc
  import mps_pkg::*;
#(
  parameter  int NUM_PORTS  = 16,
  parameter  int NUM_CELLS  = 512,
  localparam int NUM_QUEUES = NUM_PORTS * NUM_CLASSES + NUM_CLASSES,
  localparam int QUEUE_W    = $clog2(NUM_QUEUES),
  localparam int CELL_W     = $clog2(NUM_CELLS),
  localparam int COUNT_W    = CELL_W + 1
) (
  input logic               clk,
  input logic               rst_n,
  input logic [PHASE_W-1:0] phase,
  input logic               input_gone,

  input logic [NUM_QUEUES-1:0][COUNT_W-1:0] queue_lengths,
  input logic                               enq_active,
  input logic [   CLASS_W-1:0]              enq_class,
  input logic                               deq_valid,
  input logic [   CLASS_W-1:0]              deq_class,
  input logic                               mc_leave,
  input logic [   CLASS_W-1:0]              mc_leave_class,
  input logic                               splice_valid,
  input logic [   QUEUE_W-1:0]              splice_queue,
  input logic [   COUNT_W-1:0]              splice_length,

  input logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0] blocked,
  input logic [NUM_CLASSES-1:0][THRESHOLD_W-1:0] xoff_threshold,
  input logic [NUM_CLASSES-1:0][THRESHOLD_W-1:0] xon_threshold,

  output logic [  NUM_PORTS-1:0][ ELIG_W-1:0] elig,
  output logic [NUM_CLASSES-1:0]              xoff,
  output logic                                xoff_slot,
  output logic [NUM_CLASSES-1:0][COUNT_W-1:0] class_counts
);

  localparam logic [PHASE_W-1:0] PHASE_UPDATE = 3'd2;
  localparam logic [PHASE_W-1:0] PHASE_LOAD = 3'd5;
  localparam logic [PHASE_W-1:0] PHASE_SPLICE_COUNT = 3'd6;
  localparam logic [PHASE_W-1:0] PHASE_XOFF = 3'd7;
  localparam logic [PHASE_W-1:0] PHASE_RESET = '0;

  localparam int SUM_W = ELIG_W + 2;

  // --------------------------------------------------------------------------
  // Capped queue lengths
  // --------------------------------------------------------------------------
  // The lengths hold from the update of phase 2 on, except for the queue that
  // the splice clears at the end of phase 5, which is loaded as empty here.
  // The load enable is decoded from the next phase into one kept flop per
  // output, so no single decode drives every capped count.
  logic [  PHASE_W-1:0]                              phase_next;
  (* keep *)
  logic [NUM_PORTS-1:0]                              load_copy;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][ELIG_W-1:0] capped;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]             open_class;

  assign phase_next = phase + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_copy <= {NUM_PORTS{PHASE_RESET == PHASE_LOAD}};
    end else begin
      load_copy <= {NUM_PORTS{phase_next == PHASE_LOAD}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capped     <= '0;
      open_class <= '0;
    end else begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        if (load_copy[o]) begin
          open_class[o] <= ~blocked[o];
          for (int c = 0; c < NUM_CLASSES; c++) begin
            if (splice_valid && (splice_queue == QUEUE_W'(NUM_CLASSES * o + c))) begin
              capped[o][c] <= '0;
            end else if (queue_lengths[NUM_CLASSES*o+c] >= COUNT_W'(ELIG_MAX)) begin
              capped[o][c] <= ELIG_W'(ELIG_MAX);
            end else begin
              capped[o][c] <= ELIG_W'(queue_lengths[NUM_CLASSES*o+c]);
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Eligible counts
  // --------------------------------------------------------------------------
  // Both operands are loaded at the end of phase 5, so the counts change only
  // at the start of phase 6. The blocked row is the copy of the previous slot,
  // which keeps the slot copy off the path from the top to the ledger.
  always_comb begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      logic [SUM_W-1:0] sum;
      sum = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (open_class[o][c]) begin
          sum = sum + SUM_W'(capped[o][c]);
        end
      end
      elig[o] = (sum >= SUM_W'(ELIG_MAX)) ? ELIG_W'(ELIG_MAX) : ELIG_W'(sum);
    end
  end

  // --------------------------------------------------------------------------
  // Class cell counts
  // --------------------------------------------------------------------------
  // Enqueues and unicast dequeues follow the list at the end of phase 2. A
  // multicast cell leaves its count with the head update of phase 6, a slot
  // ahead of its list dequeue, and a spliced queue one cycle after its queue
  // is cleared. The class of a queue is its low index bits, multicast queues
  // included.
  logic [NUM_CLASSES-1:0][COUNT_W-1:0] class_cells;
  logic [NUM_CLASSES-1:0][COUNT_W-1:0] kept_cells;
  logic [NUM_CLASSES-1:0][COUNT_W-1:0] kept_less_one;

  // Both results of the head update are formed ahead of the grant, which
  // arrives late in phase 6 and only selects one of them.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      kept_cells[c] = class_cells[c];
      if (splice_valid && (splice_queue[CLASS_W-1:0] == CLASS_W'(c))) begin
        kept_cells[c] = class_cells[c] - splice_length;
      end
      kept_less_one[c] = kept_cells[c] - COUNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_cells <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (phase == PHASE_UPDATE) begin
          class_cells[c] <= class_cells[c]
                            + COUNT_W'(enq_active && (enq_class == CLASS_W'(c)))
                            - COUNT_W'(deq_valid && (deq_class == CLASS_W'(c)));
        end else if (phase == PHASE_SPLICE_COUNT) begin
          if (mc_leave && (mc_leave_class == CLASS_W'(c))) begin
            class_cells[c] <= kept_less_one[c];
          end else begin
            class_cells[c] <= kept_cells[c];
          end
        end
      end
    end
  end

  assign class_counts = class_cells;

  // --------------------------------------------------------------------------
  // XOFF
  // --------------------------------------------------------------------------
  logic [NUM_CLASSES-1:0] xoff_next;
  logic [NUM_CLASSES-1:0] at_xoff;
  logic [NUM_CLASSES-1:0] above_xon;

  // A threshold of 0 keeps the class's XOFF low. XOFF holds while the count is
  // at or above the XOFF threshold, whatever the XON threshold.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      at_xoff[c]   = THRESHOLD_W'(class_cells[c]) >= xoff_threshold[c];
      above_xon[c] = THRESHOLD_W'(class_cells[c]) > xon_threshold[c];
      xoff_next[c] = (xoff_threshold[c] != '0) && (at_xoff[c] || (xoff[c] && above_xon[c]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || input_gone) begin
      xoff      <= '0;
      xoff_slot <= 1'b0;
    end else begin
      xoff_slot <= (phase == PHASE_XOFF) && (xoff_next != '0);
      if (phase == PHASE_XOFF) begin
        xoff <= xoff_next;
      end
    end
  end

endmodule
