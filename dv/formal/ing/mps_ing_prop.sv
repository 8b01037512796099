// ============================================================================
// mps_ing_prop.sv : proved timeout bounds, bound into the ingress
// ============================================================================

module mps_ing_prop
  import mps_pkg::*;
(
  input logic                 clk,
  input logic                 rst_n,
  input logic [PHASE_W-1:0]   phase,
  input logic [TIMEOUT_W-1:0] pack_timeout,
  input logic                 cell_valid,
  input logic                 cell_ready,
  input logic                 beat_ready,
  input logic                 expire,
  input logic                 close_now,
  input logic                 new_bytes,
  input logic                 start_open,
  input logic                 complete_write,
  input logic                 partial_write,
  input logic                 inactive,
  input logic                 ing_quiet
);

  // --------------------------------------------------------------------------
  // Bounds
  // --------------------------------------------------------------------------
  localparam int CLOSE_WAIT  = 11;
  localparam int QUEUE_BOUND = 31;
  localparam int FIFO_CELLS  = 4;

  logic        transfer;
  logic [16:0] limit;
  logic [16:0] limit_q;
  logic        due;
  logic        due_before;
  logic [4:0]  overdue;
  logic [16:0] open_age;
  logic        open_active;
  logic [5:0]  queue_age [FIFO_CELLS];
  logic [2:0]  queue_count;
  logic        ready_before;

  assign transfer = cell_valid && cell_ready && (phase == PHASE_CELL_START);
  assign limit    = (pack_timeout == '0) ? 17'd1 : {1'b0, pack_timeout};
  assign due      = open_active && open_age >= limit_q;

  // --------------------------------------------------------------------------
  // Ages of the open cell and of every closed cell
  // --------------------------------------------------------------------------
  // The open cell is due once its age has reached PACK_TIMEOUT as it was in
  // the cycle before.
  always_ff @(posedge clk) begin
    ready_before <= beat_ready;
    limit_q      <= limit;
    due_before   <= due;
    if (!rst_n) begin
      open_active <= 1'b0;
      open_age    <= '0;
      overdue     <= '0;
      queue_count <= '0;
      for (int index = 0; index < FIFO_CELLS; index++) begin
        queue_age[index] <= '0;
      end
    end else begin
      // An inactive input discards its open and closed cells
      if (inactive) begin
        open_active <= 1'b0;
        open_age    <= '0;
      end else if (start_open || (close_now && new_bytes)) begin
        open_active <= 1'b1;
        open_age    <= 17'd1;
      end else if (close_now) begin
        open_active <= 1'b0;
        open_age    <= '0;
      end else if (open_active && open_age != '1) begin
        open_age <= open_age + 1'b1;
      end

      // Cycles in a row in which the same open cell has been due
      if (inactive || close_now || !due) begin
        overdue <= '0;
      end else if (overdue != '1) begin
        overdue <= overdue + 1'b1;
      end

      for (int index = 0; index < FIFO_CELLS; index++) begin
        if (transfer) begin
          queue_age[index] <= (index == FIFO_CELLS - 1) ? '0 : queue_age[index+1] + 1'b1;
        end else if (queue_age[index] != '1) begin
          queue_age[index] <= queue_age[index] + 1'b1;
        end
      end
      if (close_now) begin
        queue_age[2'(queue_count - 3'(transfer))] <= 6'd1;
      end
      queue_count <= inactive ? '0 : queue_count + 3'(close_now) - 3'(transfer);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_open_bound : assert (!due || overdue <= 5'(CLOSE_WAIT));
      p_queue_bound : assert (queue_count == '0 || queue_age[0] <= 6'(QUEUE_BOUND));
      p_timer_exact : assert (expire == due);
      p_open_exact : assert (!open_active || open_age == 17'd1 || !due_before || !ready_before);
      p_queue_count : assert (queue_count <= 3'(FIFO_CELLS));
      p_one_row_write : assert (!(complete_write && partial_write));
      p_no_cell_inactive : assert (!inactive || (!cell_valid && !close_now));
      p_quiet : assert (!ing_quiet || (inactive && !open_active && queue_count == '0));
    end
  end

endmodule

bind mps_ing mps_ing_prop u_mps_ing_prop (
  .clk           (clk),
  .rst_n         (rst_n),
  .phase         (slot.phase),
  .pack_timeout  (cfg.pack_timeout),
  .cell_valid    (cell_out.valid),
  .cell_ready    (cell_out.ready),
  .beat_ready    (in_ready),
  .expire        (expire_q),
  .close_now     (close_now),
  .new_bytes     (new_bytes),
  .start_open    (start_open),
  .complete_write(complete_write),
  .partial_write (partial_write),
  .inactive      (inactive),
  .ing_quiet     (port.ing_quiet)
);
