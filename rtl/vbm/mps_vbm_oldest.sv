// ============================================================================
// mps_vbm_oldest.sv : oldest head stamp of one edge
// ============================================================================

module mps_vbm_oldest
  import mps_pkg::*;
#(
  parameter  int NUM_PORTS = 16,
  localparam int PORT_W    = $clog2(NUM_PORTS)
) (
  input  logic                                              clk,
  input  logic [                 TS_W-1:0]                  stamp,
  input  logic [               PORT_W-1:0]                  edge_output,
  input  logic [            NUM_PORTS-1:0][NUM_CLASSES-1:0] class_nonempty,
  input  logic [NUM_PORTS*NUM_CLASSES-1:0][       TS_W-1:0] class_head_ts,
  output logic [                 TS_W-1:0]                  oldest_ts
);

  // The edge is registered, then the ages, and the compare is combinational,
  // so oldest_ts belongs to the edge presented two cycles earlier.
  logic [NUM_CLASSES-1:0]           select_nonempty;
  logic [NUM_CLASSES-1:0][TS_W-1:0] select_ts;
  logic [NUM_CLASSES-1:0]           age_nonempty;
  logic [NUM_CLASSES-1:0][TS_W-1:0] age_ts;
  logic [NUM_CLASSES-1:0][TS_W-1:0] age;

  // --------------------------------------------------------------------------
  // Edge select
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    select_nonempty <= class_nonempty[edge_output];
    for (int c = 0; c < NUM_CLASSES; c++) begin
      select_ts[c] <= class_head_ts[{edge_output, CLASS_W'(c)}];
    end
  end

  // --------------------------------------------------------------------------
  // Ages
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    age_nonempty <= select_nonempty;
    age_ts       <= select_ts;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      age[c] <= stamp - select_ts[c];
    end
  end

  // --------------------------------------------------------------------------
  // Compare, lower class on a tie
  // --------------------------------------------------------------------------
  logic       low_valid;
  logic       high_valid;
  logic [1:0] low_class;
  logic [1:0] high_class;

  always_comb begin
    low_class  = (age_nonempty[1] && (!age_nonempty[0] || (age[1] > age[0]))) ? 2'd1 : 2'd0;
    high_class = (age_nonempty[3] && (!age_nonempty[2] || (age[3] > age[2]))) ? 2'd3 : 2'd2;
    low_valid  = age_nonempty[0] || age_nonempty[1];
    high_valid = age_nonempty[2] || age_nonempty[3];

    if (!low_valid && !high_valid) begin
      oldest_ts = stamp;
    end else if (high_valid && (!low_valid || (age[high_class] > age[low_class]))) begin
      oldest_ts = age_ts[high_class];
    end else begin
      oldest_ts = age_ts[low_class];
    end
  end

endmodule
