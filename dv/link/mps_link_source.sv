// ============================================================================
// mps_link_source.sv : numbered cell source for one link end
// ============================================================================

module mps_link_source
  import mps_link_tb_pkg::*;
#(
  parameter int STREAM = 0
) (
  input  logic              clk,
  input  logic              rst_n,
  output logic              valid,
  input  logic              ready,
  output logic              sop,
  output logic [DATA_W-1:0] data
);

  // Settings
  int unsigned cells          = 0;
  int          gap_pct        = 0;
  int          pause_beat     = -1;
  int          pause_len      = 0;
  longint      sop_error_cell = -1;

  // State
  int unsigned index          = 0;
  int          beat           = 0;
  int unsigned taken_cells    = 0;
  int          errors         = 0;
  bit          paused         = 1'b0;
  bit          took           = 1'b0;
  bit          reset_seen     = 1'b0;
  int          pause_left     = 0;

  initial begin
    valid = 1'b0;
    sop   = 1'b0;
    data  = '0;
  end

  always @(posedge clk) begin
    took <= valid && ready && rst_n;
    if (!rst_n && reset_seen && ready === 1'b1) begin
      errors++;
      if (errors <= 5) $display("ERROR source %0d: cell_in_ready high in reset", STREAM);
    end
    reset_seen <= !rst_n;
  end

  always @(negedge clk) begin
    if (took) begin
      if (beat == BEATS - 1) begin
        // The beat moved at the edge that ended the previous cycle
        accept_cycle[STREAM][index % MAX_CELLS] = now - 1;
        index++;
        taken_cells++;
        beat = 0;
      end else begin
        beat++;
      end
      valid = 1'b0;
    end

    // A reset forgets a started cell, which is offered again from beat 0
    if (!rst_n) begin
      beat  = 0;
      valid = 1'b0;
    end else if (!valid) begin
      if (pause_beat >= 0 && beat == pause_beat && pause_len > 0) begin
        paused = 1'b1;
        pause_left = pause_len;
        pause_beat = -1;
      end
      if (pause_left > 0) begin
        pause_left--;
        if (pause_left == 0) paused = 1'b0;
      end else if (index < cells && (gap_pct == 0 || $urandom_range(99) >= gap_pct)) begin
        valid = 1'b1;
      end
    end
    // One beat with a wrong sop, which the link takes as its count says
    sop  = (beat == 0) || (index == sop_error_cell && beat == 3);
    data = cell_beat(STREAM, index, beat);
  end

endmodule
