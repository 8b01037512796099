// ============================================================================
// mps_ing_chk.sv : assertions of the ingress segmenter
// ============================================================================

module mps_ing_chk
  import mps_pkg::*;
#(
  parameter int NUM_PORTS = 16,
  localparam int PORT_W = $clog2(NUM_PORTS)
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic [   PHASE_W-1:0] phase,
  input logic [   PHASE_W-1:0] local_phase,
  input logic [ TIMEOUT_W-1:0] pack_timeout,
  input logic [    PORT_W-1:0] port_id,
  input logic                  s_axis_tvalid,
  input logic                  s_axis_tready,
  input logic [    BEAT_W-1:0] s_axis_tdata,
  input logic [    KEEP_W-1:0] s_axis_tkeep,
  input logic                  s_axis_tlast,
  input logic [TUSER_IN_W-1:0] s_axis_tuser,
  input logic                  beat_ready,
  input logic                  cell_valid,
  input logic                  cell_ready,
  input logic [  HEADER_W-1:0] cell_header,
  input logic                  expire,
  input logic                  close_now,
  input logic                  new_bytes,
  input logic                  start_open,
  input logic                  complete_write,
  input logic                  partial_write,
  input logic [           2:0] closed_count,
  input logic [           2:0] used_count,
  input logic                  inactive,
  input logic                  ing_quiet,
  input logic                  beat,
  input logic                  first,
  input logic                  last,
  input logic                  discard,
  input logic                  format_error,
  input logic                  multicast,
  input logic                  dest_missing,
  input logic                  dest_disabled,
  input logic                  group_empty
);

  // --------------------------------------------------------------------------
  // Bounds
  // --------------------------------------------------------------------------
  // Cycles from the timeout to the close, spent waiting for a FIFO entry, and
  // from the close to the handshake when ready is high in every phase 0.
  localparam int CLOSE_WAIT = 11;
  localparam int QUEUE_BOUND = 31;
  localparam int FIFO_CELLS = 4;

  logic         transfer;
  logic         rst_q;
  // The class field carries no rule of its own.
  /* verilator lint_off UNUSEDSIGNAL */
  cell_header_t header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         error_end;

  assign transfer  = cell_valid && cell_ready && (phase == PHASE_CELL_START);
  assign header    = cell_header_t'(cell_header);
  assign error_end = header.byte_count == '0;

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
  end

  // --------------------------------------------------------------------------
  // Input stream
  // --------------------------------------------------------------------------
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);

  a_ready_after_reset :
  assert property (@(posedge clk) rst_n && !rst_q |-> !s_axis_tready);

  a_source_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
    s_axis_tdata
  ) && $stable(
    s_axis_tkeep
  ) && $stable(
    s_axis_tlast
  ) && $stable(
    s_axis_tuser
  ));

  // Outside reset the segmenter takes beats whenever a FIFO entry is free,
  // and every beat while the input is inactive.
  a_ready_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_q |-> beat_ready == ((used_count != 3'(FIFO_CELLS)) || inactive));

  // --------------------------------------------------------------------------
  // Inactive input
  // --------------------------------------------------------------------------
  a_ready_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) rst_q && inactive && $past(
    inactive
  ) |-> s_axis_tready);

  a_no_cell_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) inactive |-> !cell_valid && !close_now);

  a_quiet_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) ing_quiet |-> inactive && closed_count == '0);

  // A cell handed over just before the disable is on the bus for eight cycles.
  a_quiet_rises :
  assert property (@(posedge clk) disable iff (!rst_n) inactive [* 12] |-> ing_quiet);

  // --------------------------------------------------------------------------
  // Cell FIFO
  // --------------------------------------------------------------------------
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    used_count <= 3'(FIFO_CELLS) && closed_count <= used_count);

  a_close_has_space :
  assert property (@(posedge clk) disable iff (!rst_n) close_now |-> used_count != 3'(FIFO_CELLS));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) transfer |-> closed_count != '0);

  // The row RAM has one write port.
  a_one_row_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(complete_write && partial_write));

  a_valid_phase :
  assert property (@(posedge clk) disable iff (!rst_n) cell_valid |-> phase == PHASE_CELL_START);

  a_phase_copy :
  assert property (@(posedge clk) disable iff (!rst_n) local_phase == phase);

  // --------------------------------------------------------------------------
  // Header of every cell leaving
  // --------------------------------------------------------------------------
  a_header_type :
  assert property (@(posedge clk) disable iff (!rst_n)
    transfer |-> header.source == PORT_FIELD_W'(port_id) &&
                 header.reserved_low == '0 && header.reserved_end == 1'b0 && header.reserved_high == '0 &&
                 ((header.cell_type == CELL_UNICAST && header.dest < PORT_FIELD_W'(NUM_PORTS)) ||
                  (header.cell_type == CELL_MULTICAST && header.dest < PORT_FIELD_W'(NUM_GROUPS))));

  a_header_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    transfer |-> header.byte_count <= 8'(PAYLOAD_BYTES) && header.end_count <= 3'(MAX_ENDS));

  a_error_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    transfer && error_end |-> header.cont && header.end_count == 3'd1 && header.end_error == 4'b0001 &&
                              header.end_offset == '0);

  // A multicast cell that continues a packet holds exactly one end, at its last byte.
  a_multicast_seal :
  assert property (@(posedge clk) disable iff (!rst_n)
    transfer && !error_end && header.cell_type == CELL_MULTICAST && header.cont && header.end_count != '0
      |-> header.end_count == 3'd1 && header.end_offset[0] == header.byte_count - 8'd1);

  for (genvar index = 0; index < MAX_ENDS; index++) begin : g_end
    a_end_offset :
    assert property (@(posedge clk) disable iff (!rst_n)
      transfer |-> (3'(index) < header.end_count)
                   ? ((error_end || header.end_offset[index] < header.byte_count) &&
                      (index == 0 || header.end_offset[index] > header.end_offset[(index + MAX_ENDS - 1) % MAX_ENDS]))
                   : (header.end_offset[index] == '0 && header.end_error[index] == 1'b0));
  end

  // --------------------------------------------------------------------------
  // Timeout bounds
  // --------------------------------------------------------------------------
  // Ages count cycles since the first byte of the open cell and since each
  // close, independently of the design's own timer. The open cell is due once
  // its age has reached PACK_TIMEOUT as it was in the cycle before.
  logic [16:0] open_age;
  logic        open_active;
  logic [ 5:0] queue_age   [FIFO_CELLS];
  logic [ 2:0] queue_count;
  logic [16:0] limit;
  logic [16:0] limit_q;
  logic        due;
  logic [ 4:0] overdue;
  logic        ready_kept;

  assign limit = (pack_timeout == '0) ? 17'd1 : {1'b0, pack_timeout};
  assign due   = open_active && open_age >= limit_q;

  always_ff @(posedge clk) begin
    limit_q <= limit;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_active <= 1'b0;
      open_age    <= '0;
      overdue     <= '0;
      queue_count <= '0;
      ready_kept  <= 1'b1;
      for (int index = 0; index < FIFO_CELLS; index++) begin
        queue_age[index] <= '0;
      end
    end else begin
      if (phase == PHASE_CELL_START && !cell_ready) begin
        ready_kept <= 1'b0;
      end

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
        end else begin
          queue_age[index] <= queue_age[index] + 1'b1;
        end
      end
      if (close_now) begin
        queue_age[2'(queue_count-3'(transfer))] <= 6'd1;
      end
      queue_count <= inactive ? '0 : queue_count + 3'(close_now) - 3'(transfer);
    end
  end

  // Both bounds hold while ready has been high in every phase 0 since reset.
  // A due cell closes at most 11 cycles after it became due, which with
  // PACK_TIMEOUT steady is an age of PACK_TIMEOUT + 11.
  a_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    ready_kept && due |-> overdue <= 5'(CLOSE_WAIT));

  // The timeout flag of the unit agrees with the independent count.
  a_timer_exact :
  assert property (@(posedge clk) disable iff (!rst_n) expire == due);

  // A cell still open after a cycle in which it was due found no FIFO entry
  // free in that cycle.
  a_open_exact :
  assert property (@(posedge clk) disable iff (!rst_n) open_active && open_age > 17'd1 && $past(
    due
  ) |-> !$past(
    beat_ready
  ));

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    ready_kept && queue_count != '0 |-> queue_age[0] <= 6'(QUEUE_BOUND));

  // A quiet input holds neither an open cell nor a closed one
  a_quiet_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_quiet |-> !open_active && queue_count == '0);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  logic placed;
  logic checked;

  assign placed  = beat && !discard && !inactive;
  assign checked = placed && first && !format_error;

  // Bytes of two packets in one cell
  cov_pack_across :
  cover property (@(posedge clk) disable iff (!rst_n)
    transfer && !error_end
    && ((header.end_count > 3'd1)
        || ((header.end_count == 3'd1) && (9'(header.end_offset[0]) + 9'd1 < 9'(header.byte_count)))));

  cov_timeout_close :
  cover property (@(posedge clk) disable iff (!rst_n) close_now && expire);

  cov_format_inner :
  cover property (@(posedge clk) disable iff (!rst_n) placed && format_error && !last);

  cov_format_last :
  cover property (@(posedge clk) disable iff (!rst_n) placed && format_error && last);

  cov_format_first :
  cover property (@(posedge clk) disable iff (!rst_n) placed && format_error && first);

  cov_format_truncate :
  cover property (@(posedge clk) disable iff (!rst_n) placed && format_error && !first);

  cov_dest_missing :
  cover property (@(posedge clk) disable iff (!rst_n) checked && !multicast && dest_missing);

  cov_dest_disabled :
  cover property (@(posedge clk) disable iff (!rst_n)
    checked && !multicast && !dest_missing && dest_disabled);

  cov_group_empty :
  cover property (@(posedge clk) disable iff (!rst_n) checked && multicast && group_empty);

endmodule

bind mps_ing mps_ing_chk #(
  .NUM_PORTS(NUM_PORTS)
) u_mps_ing_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .phase         (slot.phase),
  .local_phase   (phase_q),
  .pack_timeout  (cfg.pack_timeout),
  .port_id       (port_id),
  .s_axis_tvalid (s_axis_tvalid),
  .s_axis_tready (s_axis_tready),
  .s_axis_tdata  (s_axis_tdata),
  .s_axis_tkeep  (s_axis_tkeep),
  .s_axis_tlast  (s_axis_tlast),
  .s_axis_tuser  (s_axis_tuser),
  .beat_ready    (in_ready),
  .cell_valid    (cell_out.valid),
  .cell_ready    (cell_out.ready),
  .cell_header   (cell_out.data[HEADER_W-1:0]),
  .expire        (expire_q),
  .close_now     (close_now),
  .new_bytes     (new_bytes),
  .start_open    (start_open),
  .complete_write(complete_write),
  .partial_write (partial_write),
  .closed_count  (closed_count_q),
  .used_count    (used_count_q),
  .inactive      (inactive),
  .ing_quiet     (port.ing_quiet),
  .beat          (beat),
  .first         (first),
  .last          (in_last),
  .discard       (discard_q),
  .format_error  (format_error),
  .multicast     (user_mcast),
  .dest_missing  (dest_missing),
  .dest_disabled (dest_disabled),
  .group_empty   (group_empty)
);
