// ============================================================================
// mps_axis_monitor.sv : AXI4-Stream protocol checks and counts
// ============================================================================

module mps_axis_monitor #(
  parameter string NAME                 = "axis",
  parameter int    PORT                 = 0,
  parameter int    ID_W                 = 9,
  parameter int    USER_W               = 9,
  parameter bit    CHECK_READY_IN_RESET = 1'b0,
  parameter bit    CHECK_VALID_IN_RESET = 1'b0,
  parameter bit    CHECK_KEEP           = 1'b0,
  parameter bit    ALLOW_EMPTY_LAST     = 1'b0
) (
  input logic              clk,
  input logic              rst_n,
  input logic              tvalid,
  input logic              tready,
  input logic [255:0]      tdata,
  input logic [31:0]       tkeep,
  input logic              tlast,
  input logic [ID_W-1:0]   tid,
  input logic [USER_W-1:0] tuser
);

  int unsigned       errors;
  longint            cycle;
  longint            beats;
  longint            packets;
  longint            bytes;
  longint            stall_cycles;
  longint            reset_stall_cycles;
  longint            first_beat_cycle;
  longint            last_beat_cycle;

  logic              rst_n_q;
  logic              valid_q;
  logic              ready_q;
  logic [255:0]      data_q;
  logic [31:0]       keep_q;
  logic              last_q;
  logic [ID_W-1:0]   id_q;
  logic [USER_W-1:0] user_q;

  initial begin
    errors  = 0;
    rst_n_q = 1'b1;
    valid_q = 1'b0;
    ready_q = 1'b0;
    cycle   = 0;
    clear_statistics();
  end

  task automatic clear_statistics();
    beats              = 0;
    packets            = 0;
    bytes              = 0;
    stall_cycles       = 0;
    reset_stall_cycles = 0;
    first_beat_cycle   = -1;
    last_beat_cycle    = -1;
  endtask

  function automatic int unsigned keep_bytes(input logic [31:0] keep);
    int unsigned count;
    count = 0;
    for (int lane = 0; lane < 32; lane++) count += keep[lane];
    return count;
  endfunction

  // Bytes under a zero tkeep bit are undefined, so stability is checked under tkeep
  function automatic logic [255:0] keep_mask(input logic [31:0] keep);
    logic [255:0] mask;
    for (int lane = 0; lane < 32; lane++) mask[8*lane+:8] = {8{keep[lane]}};
    return mask;
  endfunction

  function automatic bit keep_is_contiguous(input logic [31:0] keep);
    return keep != 32'd0 && ((keep & (keep + 32'd1)) == 32'd0);
  endfunction

  always @(posedge clk) begin
    cycle++;

    // Reset: no transfer while the logic behind either side is in reset
    if (CHECK_READY_IN_RESET && (!rst_n || !rst_n_q) && tready) begin
      errors++;
      $error("%s %0d: tready high %s reset", NAME, PORT, rst_n ? "in the cycle after" : "during");
    end
    // A master resets synchronously, so tvalid is checked from the second edge
    if (CHECK_VALID_IN_RESET && !rst_n && !rst_n_q && tvalid) begin
      errors++;
      $error("%s %0d: tvalid high during reset", NAME, PORT);
    end

    // Stable while stalled
    if (rst_n && rst_n_q && valid_q && !ready_q) begin
      if (!tvalid) begin
        errors++;
        $error("%s %0d: tvalid dropped before the beat was accepted", NAME, PORT);
      end else if ((tdata & keep_mask(tkeep)) !== (data_q & keep_mask(keep_q)) ||
                   tkeep !== keep_q || tlast !== last_q || tid !== id_q || tuser !== user_q) begin
        errors++;
        $error("%s %0d: beat changed while stalled", NAME, PORT);
      end
    end

    if (tvalid && $isunknown({tkeep, tlast, tid, tuser})) begin
      errors++;
      $error("%s %0d: unknown control bits with tvalid", NAME, PORT);
    end
    if ($isunknown(tvalid) && rst_n && rst_n_q) begin
      errors++;
      $error("%s %0d: tvalid unknown", NAME, PORT);
    end

    // Beat form
    if (tvalid && tready) begin
      if (CHECK_KEEP) begin
        if (!tlast && tkeep !== 32'hFFFF_FFFF) begin
          errors++;
          $error("%s %0d: tkeep %h on a beat without tlast", NAME, PORT, tkeep);
        end
        if (tlast && !keep_is_contiguous(tkeep) && !(ALLOW_EMPTY_LAST && tkeep == 32'd0)) begin
          errors++;
          $error("%s %0d: tkeep %h on a last beat is not of the form 2^m - 1", NAME, PORT, tkeep);
        end
      end
      if (first_beat_cycle < 0) first_beat_cycle = cycle;
      last_beat_cycle = cycle;
      beats++;
      bytes += longint'(keep_bytes(tkeep));
      if (tlast) packets++;
    end else if (tvalid && !tready) begin
      if (rst_n && rst_n_q) stall_cycles++;
      else reset_stall_cycles++;
    end

    rst_n_q <= rst_n;
    valid_q <= tvalid;
    ready_q <= tready;
    data_q  <= tdata;
    keep_q  <= tkeep;
    last_q  <= tlast;
    id_q    <= tid;
    user_q  <= tuser;
  end

endmodule
