// ============================================================================
// mps_vbm_wrr.sv : per-edge weighted round robin over classes
// ============================================================================

module mps_vbm_wrr
  import mps_pkg::*;
#(
  parameter  int NUM_PORTS = 16,
  localparam int PORT_W    = $clog2(NUM_PORTS)
) (
  input logic                                       clk,
  input logic                                       rst_n,
  input logic [    PHASE_W-1:0]                     phase,
  input logic                                       grant_valid,
  input logic [     PORT_W-1:0]                     grant_output,
  input logic [  NUM_PORTS-1:0][   NUM_CLASSES-1:0] class_nonempty,
  input logic [  NUM_PORTS-1:0][   NUM_CLASSES-1:0] class_blocked,
  input logic [NUM_CLASSES-1:0][CLASS_WEIGHT_W-1:0] class_weight,

  output logic               pick_valid,
  output logic               pick_null,
  output logic [ PORT_W-1:0] pick_output,
  output logic [CLASS_W-1:0] pick_class
);

  localparam logic [PHASE_W-1:0] PHASE_PICK = 3'd7;

  logic [NUM_PORTS-1:0][       CLASS_W-1:0] pointer;
  logic [NUM_PORTS-1:0][CLASS_WEIGHT_W-1:0] served;

  logic                                     granted;
  logic [   PORT_W-1:0]                     granted_output;

  // --------------------------------------------------------------------------
  // Grant capture
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted        <= 1'b0;
      granted_output <= '0;
    end else if (phase == PHASE_EVENT) begin
      granted        <= grant_valid;
      granted_output <= grant_output;
    end
  end

  // --------------------------------------------------------------------------
  // Class pick
  // --------------------------------------------------------------------------
  // A class blocked in the slot copy is passed over as an empty one is.
  logic [   NUM_CLASSES-1:0] edge_ready;
  logic [       CLASS_W-1:0] current;
  logic [CLASS_WEIGHT_W-1:0] count;
  logic [CLASS_WEIGHT_W-1:0] limit;
  logic                      stay;
  logic                      found;
  logic [       CLASS_W-1:0] chosen;

  assign edge_ready = class_nonempty[granted_output] & ~class_blocked[granted_output];
  assign current    = pointer[granted_output];
  assign count      = served[granted_output];
  assign limit      = (class_weight[current] == '0) ? CLASS_WEIGHT_W'(1) : class_weight[current];
  assign stay       = edge_ready[current] && (count < limit);

  always_comb begin
    found  = 1'b0;
    chosen = current;
    for (int step = NUM_CLASSES; step >= 1; step--) begin
      if (edge_ready[CLASS_W'(current+CLASS_W'(step))]) begin
        found  = 1'b1;
        chosen = CLASS_W'(current + CLASS_W'(step));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Pointer state and pick result
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer     <= '0;
      served      <= '0;
      pick_valid  <= 1'b0;
      pick_null   <= 1'b0;
      pick_output <= '0;
      pick_class  <= '0;
    end else if (phase == PHASE_PICK) begin
      pick_valid  <= granted;
      pick_null   <= !found;
      pick_output <= granted_output;
      pick_class  <= stay ? current : chosen;
      if (granted && stay) begin
        served[granted_output] <= count + CLASS_WEIGHT_W'(1);
      end else if (granted && found) begin
        pointer[granted_output] <= chosen;
        served[granted_output]  <= CLASS_WEIGHT_W'(1);
      end
    end
  end

endmodule
