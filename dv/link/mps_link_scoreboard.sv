// ============================================================================
// mps_link_scoreboard.sv : in-order delivery check of one cell stream
// ============================================================================

module mps_link_scoreboard
  import mps_link_tb_pkg::*;
#(
  parameter int STREAM = 0
) (
  input logic              clk,
  input logic              rst_n,
  input logic              valid,
  input logic              ready,
  input logic              sop,
  input logic [DATA_W-1:0] data
);

  // Settings
  bit          loss_allowed  = 1'b0;
  bit          latency_check = 1'b0;
  int          latency_min   = 15;
  int          latency_max   = 22;
  int          delay         = 0;
  longint      window_from   = 0;

  // Results
  int unsigned expected      = 0;
  int unsigned delivered     = 0;
  int unsigned lost          = 0;
  int          gaps          = 0;
  int          errors        = 0;
  int          beat          = 0;
  longint      first_cycle   = -1;
  longint      last_cycle    = -1;
  longint      latency_sum   = 0;
  int          latency_count = 0;
  int          latency_low   = 1 << 30;
  int          latency_high  = 0;
  int          wait_low      = 1 << 30;
  int          wait_high     = -1;
  int unsigned window_cells  = 0;
  longint      window_first  = -1;
  longint      window_last   = -1;

  logic              held_valid = 1'b0;
  logic              held_sop;
  logic [DATA_W-1:0] held_data;
  bit                reset_seen = 1'b0;

  function automatic void fail(input string text);
    errors++;
    if (errors <= 10) $display("ERROR stream %0d: %s at cycle %0d", STREAM, text, now);
  endfunction

  always @(posedge clk) begin
    logic [DATA_W-1:0] want;
    int unsigned       index;
    int                latency;
    int                frame_wait;

    if (!rst_n) begin
      if (reset_seen && valid === 1'b1) fail("cell_out_valid high in reset");
      reset_seen <= 1'b1;
      held_valid <= 1'b0;
      beat = 0;
    end else begin
      reset_seen <= 1'b0;

      // Held beat
      if (held_valid && (valid !== 1'b1 || sop !== held_sop || data !== held_data))
        fail("beat changed or withdrawn before it was taken");
      held_valid <= valid && !ready;
      held_sop   <= sop;
      held_data  <= data;

      if (valid && ready) begin
        if (sop !== (beat == 0)) fail($sformatf("sop %b on beat %0d", sop, beat));
        if (beat == 0) begin
          index = data[31:0];
          if (data[63:56] != 8'(STREAM)) fail("cell of another stream");
          else if (index != expected) begin
            if (index > expected && loss_allowed) begin
              lost += index - expected;
              gaps++;
              $display("[%0d] stream %0d: %0d cells lost before cell %0d", now, STREAM,
                       index - expected, index);
              expected = index;
            end else if (index > expected) begin
              fail($sformatf("cell %0d delivered, %0d expected (loss)", index, expected));
              expected = index;
            end else begin
              fail($sformatf("cell %0d delivered, %0d expected (duplicate or reorder)", index,
                             expected));
            end
          end
          if (latency_check && expected < MAX_CELLS) begin
            latency = int'(now - accept_cycle[STREAM][expected % MAX_CELLS]);
            latency_sum += latency;
            latency_count++;
            if (latency < latency_low) latency_low = latency;
            if (latency > latency_high) latency_high = latency;
            if (latency < latency_min || latency > latency_max)
              fail($sformatf("latency of cell %0d is %0d cycles, allowed %0d to %0d", expected,
                             latency, latency_min, latency_max));

            // Beat 0 of the frame on phy_tx at c + 3, beat 0 out at c + 14
            frame_wait = int'(frame_cycle[STREAM][expected % MAX_CELLS]
                              - accept_cycle[STREAM][expected % MAX_CELLS]) - 4;
            if (frame_wait < wait_low) wait_low = frame_wait;
            if (frame_wait > wait_high) wait_high = frame_wait;
            if (frame_wait < 0 || frame_wait > 7)
              fail($sformatf("cell %0d: wait for the frame choice w = %0d, allowed 0 to 7",
                             expected, frame_wait));
            if (now - frame_cycle[STREAM][expected % MAX_CELLS] != 11 + delay)
              fail($sformatf("cell %0d: beat 0 out %0d cycles after beat 0 on phy_tx, expected %0d",
                             expected, now - frame_cycle[STREAM][expected % MAX_CELLS],
                             11 + delay));
          end
        end
        want = cell_beat(STREAM, expected, beat);
        if (data !== want) fail($sformatf("cell %0d beat %0d altered", expected, beat));
        if (beat == BEATS - 1) begin
          beat = 0;
          expected++;
          delivered++;
          if (first_cycle < 0) first_cycle = now;
          last_cycle = now;
          if (now >= window_from) begin
            if (window_first < 0) window_first = now;
            window_last = now;
            window_cells++;
          end
        end else begin
          beat++;
        end
      end
    end
  end

  // A reset of the receiving end drops a partly delivered cell
  always @(negedge rst_n) beat = 0;

  // Cycles per cell over the measuring window
  function automatic real cycles_per_cell();
    if (window_cells < 2) return 0.0;
    return real'(window_last - window_first) / real'(window_cells - 1);
  endfunction

endmodule
