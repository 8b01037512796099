// ============================================================================
// mps_egr_chk.sv : egress output and credit assertions
// ============================================================================

module mps_egr_chk
  import mps_pkg::*;
#(
  parameter int NUM_PORTS = 16
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic                   lane_valid,
  input logic                   lane_sop,
  input logic                   credit_ret,
  input logic                   m_axis_tvalid,
  input logic                   m_axis_tready,
  input logic [     BEAT_W-1:0] m_axis_tdata,
  input logic [     KEEP_W-1:0] m_axis_tkeep,
  input logic                   m_axis_tlast,
  input logic [      TID_W-1:0] m_axis_tid,
  input logic [TUSER_OUT_W-1:0] m_axis_tuser,
  input logic [            6:0] fill,
  input logic                   null_cell,
  input logic [            5:0] tx_bytes,
  input logic                   tx_multicast,
  input logic                   tx_last,
  input logic                   tx_marked,
  input logic                   out_active,
  input logic                   ends_done,
  input logic                   beat_issue,
  input logic [  NUM_PORTS-1:0] term_request,
  input logic [  NUM_PORTS-1:0] term_pending,
  input logic                   egr_quiet,

  // Class lists, credit return and flow control
  input logic                                        null_removed,
  input logic [  FIFO_COUNT_W-1:0]                   returns,
  input logic [  FIFO_COUNT_W-1:0]                   free_count,
  input logic [   NUM_CLASSES-1:0][FIFO_COUNT_W-1:0] class_count,
  input logic                                        cell_kept,
  input logic                                        load_start,
  input logic [       CLASS_W-1:0]                   pick_class,
  input logic [   NUM_CLASSES-1:0]                   hold_class,
  input logic [   NUM_CLASSES-1:0]                   pause,
  input logic                                        pause_enable,
  input logic [   NUM_CLASSES-1:0]                   paused,
  input logic [   NUM_CLASSES-1:0]                   blocked,
  input logic [   NUM_CLASSES-1:0]                   watchdog,
  input logic [ CLASS_LIMIT_W-1:0]                   class_limit,
  input logic                                        discard_free,
  input logic                                        walk_busy,
  input logic [     NUM_PORTS-1:0]                   term_open,
  input logic [   NUM_CLASSES-1:0][             5:0] head,
  input logic [   NUM_CLASSES-1:0][             7:0] head_seq,
  input logic [   NUM_CLASSES-1:0][FIFO_COUNT_W-1:0] length,
  input logic [EGR_FIFO_CELLS-1:0][             7:0] slot_seq,
  input logic                                        in_skip,
  input logic                                        load_busy,

  // Sequencer events for the mark cover points
  input logic       term_marked,
  input logic       scan_marked,
  input logic       continues,
  input logic [1:0] continue_ce,
  input logic       end_restart,
  input logic [2:0] restart_state
);

  localparam int OUTSTANDING_W = 8;

  // --------------------------------------------------------------------------
  // Output stream
  // --------------------------------------------------------------------------
  a_stall_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=>
      m_axis_tvalid && $stable(
    m_axis_tdata
  ) && $stable(
    m_axis_tkeep
  ) && $stable(
    m_axis_tlast
  ) && $stable(
    m_axis_tid
  ) && $stable(
    m_axis_tuser
  ))
  else $error("output beat changed while stalled");

  a_keep_inner :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tlast |-> (m_axis_tkeep == '1) && !m_axis_tuser[TUSER_ERROR_BIT])
  else $error("inner beat with partial tkeep or the error flag set");

  a_keep_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && m_axis_tlast |->
      ((m_axis_tkeep & (m_axis_tkeep + KEEP_W'(1))) == '0) &&
      ((m_axis_tkeep != '0) || m_axis_tuser[TUSER_ERROR_BIT]))
  else $error("last beat tkeep not of the form 2^m - 1");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    m_axis_tvalid
  ) && (!m_axis_tvalid || !$isunknown(
    {m_axis_tkeep, m_axis_tlast, m_axis_tid, m_axis_tuser}
  )))
  else $error("unknown output control");

  a_idle_low :
  assert property (@(posedge clk) disable iff (!rst_n)
    !m_axis_tvalid |-> !m_axis_tlast && (m_axis_tuser == '0))
  else $error("tlast or tuser set without tvalid");

  // --------------------------------------------------------------------------
  // Congestion mark
  // --------------------------------------------------------------------------
  // Each tid is followed from its accepted beats, so the first beat of a
  // packet is the first one accepted after the tid's last beat or reset.
  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int NUM_TIDS = 2 * NUM_CLASSES * NUM_PORTS;

  logic [$clog2(NUM_TIDS)-1:0] tid_index;
  logic [        NUM_TIDS-1:0] tid_open_q;
  logic [        NUM_TIDS-1:0] tid_mark_q;
  logic                        accepted;
  logic                        first_beat;
  logic                        marked_due_q;

  assign tid_index  = {m_axis_tid[TID_W-1], m_axis_tid[TID_W-2-:CLASS_W], m_axis_tid[PORT_W-1:0]};
  assign accepted   = m_axis_tvalid && m_axis_tready;
  assign first_beat = !tid_open_q[tid_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tid_open_q   <= '0;
      tid_mark_q   <= '0;
      marked_due_q <= 1'b0;
    end else begin
      marked_due_q <= accepted && first_beat && m_axis_tuser[TUSER_MARK_BIT];
      if (accepted) begin
        tid_open_q[tid_index] <= !m_axis_tlast;
        tid_mark_q[tid_index] <= m_axis_tuser[TUSER_MARK_BIT];
      end
    end
  end

  a_mark_constant :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !first_beat |-> (m_axis_tuser[TUSER_MARK_BIT] == tid_mark_q[tid_index]))
  else $error("mark of tid %03h changed within a packet", m_axis_tid);

  a_tx_marked :
  assert property (@(posedge clk) disable iff (!rst_n) tx_marked == marked_due_q)
  else $error("tx_marked %0b without an accepted first beat of a marked packet", tx_marked);

  // --------------------------------------------------------------------------
  // Cell FIFO and credits
  // --------------------------------------------------------------------------
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_valid && lane_sop |-> (fill < 7'(EGR_FIFO_CELLS)))
  else $error("cell FIFO overflow");

  logic [OUTSTANDING_W-1:0] received;
  logic [OUTSTANDING_W-1:0] returned;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic [              3:0] quiet;

  assign outstanding = received - returned;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      received <= '0;
      returned <= '0;
      quiet    <= '0;
    end else begin
      received <= received + OUTSTANDING_W'(lane_valid && lane_sop);
      returned <= returned + OUTSTANDING_W'(credit_ret);
      quiet    <= lane_valid ? '0 : ((quiet == '1) ? quiet : quiet + 4'd1);
    end
  end

  // One credit line carries at most one credit a cycle, so a return is
  // checked against the cells that arrived before it.
  a_credit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    credit_ret |-> (outstanding != '0) && !$isunknown(
    credit_ret
  ))
  else $error("credit returned without a cell");

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    outstanding <= OUTSTANDING_W'(EGR_FIFO_CELLS))
  else $error("more than 64 cells without credit");

  // Every cell received is held, waits as a pending return or is on the
  // credit line, so no return is lost or made twice
  a_credit_account :
  assert property (@(posedge clk) disable iff (!rst_n)
    outstanding == OUTSTANDING_W'(fill) + OUTSTANDING_W'(returns) + OUTSTANDING_W'(credit_ret))
  else
    $error(
      "cells received %0d differ from held %0d, pending %0d and line %0d",
      outstanding,
      fill,
      returns,
      credit_ret
    );

  a_returns_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 8'(fill) + 8'(returns) <= 8'(EGR_FIFO_CELLS))
  else $error("held cells and pending returns above 64");

  // Held cells of the credit invariant: beat 0 in the input register, stored,
  // pending or on the credit line. The credit counter and the cells in flight
  // make up the rest of the 64, so held cells never exceed 64.
  logic [OUTSTANDING_W-1:0] held;

  assign held = outstanding + OUTSTANDING_W'(lane_valid && lane_sop);

  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held <= OUTSTANDING_W'(EGR_FIFO_CELLS))
  else $error("%0d cells held against 64 credits", held);

  // Once the lane has been idle for a whole cell and the FIFO has reported
  // empty for two cycles (the credit pulse trails the last read by one),
  // every cell received has returned its credit.
  a_credit_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (quiet >= 4'd9) && (fill == '0) && $past(
    fill == '0
  ) |-> (outstanding == '0))
  else $error("credits returned differ from cells received");

  // --------------------------------------------------------------------------
  // Statistics
  // --------------------------------------------------------------------------
  // A null cell is removed at its sop, so its pulse follows a counted return
  a_null_removed :
  assert property (@(posedge clk) disable iff (!rst_n) null_cell |-> $past(null_removed))
  else $error("null cell counted without its removal");

  a_bytes_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tx_bytes <= 6'(BEAT_BYTES))
  else $error("more than one beat of bytes counted in a cycle");

  a_multicast_last :
  assert property (@(posedge clk) disable iff (!rst_n) tx_multicast |-> tx_last)
  else $error("multicast packet counted without a packet end");

  // --------------------------------------------------------------------------
  // Output disable and source termination
  // --------------------------------------------------------------------------
  // The buffer manager requests a source once per input disable, and the
  // enable waits for the pending bit to clear.
  a_request_once :
  assert property (@(posedge clk) disable iff (!rst_n) (term_request & term_pending) == '0)
  else $error("termination requested for a source still pending");

  a_no_beat_after_ends :
  assert property (@(posedge clk) disable iff (!rst_n) ends_done |-> !beat_issue)
  else $error("beat issued after the terminations of an inactive output");

  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) egr_quiet |-> !out_active && ends_done && !m_axis_tvalid && (fill == '0))
  else $error("egr_quiet with the output active, a beat or a cell held");

  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fill <= 7'(EGR_FIFO_CELLS))
  else $error("FIFO level above 64 cells");

  // --------------------------------------------------------------------------
  // Class lists and slots
  // --------------------------------------------------------------------------
  logic [FIFO_COUNT_W-1:0] class_total;

  always_comb begin
    class_total = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_total += class_count[c];
    end
  end

  a_slots_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (7'(EGR_FIFO_CELLS) - free_count == fill) && (class_total == fill))
  else
    $error(
      "slots taken %0d and class counts %0d differ from held cells %0d",
      7'(EGR_FIFO_CELLS) - free_count,
      class_total,
      fill
    );

  // Every stored cell is in a class list, being written or being loaded, so
  // a load or a discard never frees a cell that is not held
  logic [FIFO_COUNT_W-1:0] list_total;

  always_comb begin
    list_total = FIFO_COUNT_W'(lane_valid && !lane_sop && !in_skip) + FIFO_COUNT_W'(load_busy);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      list_total += length[c];
    end
  end

  a_list_total :
  assert property (@(posedge clk) disable iff (!rst_n) list_total == fill)
  else
    $error("cells in lists, written and loaded %0d differ from held cells %0d", list_total, fill);

  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) cell_kept |-> (free_count != '0))
  else $error("cell arrives with no free slot");

  a_pick_served :
  assert property (@(posedge clk) disable iff (!rst_n) load_start |-> !hold_class[pick_class])
  else $error("cell of a paused class loaded");

  a_discard_open :
  assert property (@(posedge clk) disable iff (!rst_n) discard_free |-> walk_busy && (term_open != '0))
  else $error("cell discarded with no termination open");

  // --------------------------------------------------------------------------
  // Pause, blocked classes and watchdog
  // --------------------------------------------------------------------------
  a_paused :
  assert property (@(posedge clk) disable iff (!rst_n) paused == $past(
    pause & {NUM_CLASSES{pause_enable}}
  ))
  else $error("paused status differs from the qualified pause");

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    a_blocked :
    assert property (@(posedge clk) disable iff (!rst_n) blocked[c] == $past(
      (pause[c] && pause_enable) || (class_count[c] >= 7'(class_limit))
    ))
    else $error("blocked bit of class %0d wrong", c);

    a_head_seq :
    assert property (@(posedge clk) disable iff (!rst_n)
      (length[c] != '0) |-> (head_seq[c] == slot_seq[head[c]]))
    else $error("arrival number of the head of class %0d out of date", c);

    a_watchdog_paused :
    assert property (@(posedge clk) disable iff (!rst_n) watchdog[c] |-> $past(paused[c]))
    else $error("watchdog of class %0d without a pause", c);

    a_watchdog_once :
    assert property (@(posedge clk) disable iff (!rst_n) watchdog[c] |=> !watchdog[c])
    else $error("watchdog of class %0d longer than a cycle", c);

    // A second pulse needs a cycle without pause in between
    a_watchdog_per_pause :
    assert property (@(posedge clk) disable iff (!rst_n)
      watchdog[c] |=> (!watchdog[c] until (!paused[c] && !watchdog[c])))
    else $error("watchdog of class %0d fired twice in one pause", c);
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  cov_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) fill == 7'(EGR_FIFO_CELLS));

  cov_returns_meet :
  cover property (@(posedge clk) disable iff (!rst_n) returns >= 7'(2));

  cov_discard :
  cover property (@(posedge clk) disable iff (!rst_n) discard_free);

  cov_mark_term_start :
  cover property (@(posedge clk) disable iff (!rst_n) term_marked);

  cov_mark_term_scan :
  cover property (@(posedge clk) disable iff (!rst_n) scan_marked);

  // A continuation whose ce differs from the mark of its packet
  cov_mark_ce_differs :
  cover property (@(posedge clk) disable iff (!rst_n)
    out_active && continues && (continue_ce[1] != continue_ce[0]));

  // A packet that began in a marked cell ends and another begins after it
  cov_mark_restart :
  cover property (@(posedge clk) disable iff (!rst_n) end_restart && (restart_state == 3'b011));

endmodule

bind mps_egr mps_egr_chk #(
  .NUM_PORTS(NUM_PORTS)
) u_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .lane_valid   (in_valid_q),
  .lane_sop     (in_sop_q),
  .credit_ret   (credit_q),
  .m_axis_tvalid(m_axis_tvalid),
  .m_axis_tready(m_axis_tready),
  .m_axis_tdata (m_axis_tdata),
  .m_axis_tkeep (m_axis_tkeep),
  .m_axis_tlast (m_axis_tlast),
  .m_axis_tid   (m_axis_tid),
  .m_axis_tuser (m_axis_tuser),
  .fill         (fill_q),
  .null_cell    (null_cell_q),
  .tx_bytes     (tx_bytes_q),
  .tx_multicast (tx_multicast_q),
  .tx_last      (tx_packet_q || tx_error_q),
  .tx_marked    (tx_marked_q),
  .out_active   (out_active),
  .ends_done    (ends_done),
  .beat_issue   (beat_issue),
  .term_request (term_request),
  .term_pending (port.term_pending),
  .egr_quiet    (port.egr_quiet),
  .null_removed (null_removed),
  .returns      (returns_q),
  .free_count   (free_count),
  .class_count  (class_count),
  .cell_kept    (cell_kept),
  .load_start   (load_start),
  .pick_class   (u_list.pick_class),
  .hold_class   (hold_class),
  .pause        (pfc.pause),
  .pause_enable (cfg.pause_enable[port_id]),
  .paused       (paused_q),
  .blocked      (blocked_q),
  .watchdog     (watchdog_due),
  .class_limit  (cfg.class_limit),
  .discard_free (discard_free),
  .walk_busy    (u_list.walk_busy_q),
  .term_open    (discard_source),
  .head         (u_list.head_q),
  .head_seq     (u_list.head_seq_q),
  .length       (u_list.length_q),
  .slot_seq     (u_list.slot_seq_q),
  .in_skip      (in_skip_q),
  .load_busy    (load_busy_q),
  .term_marked  (u_seq.op_fire && u_seq.term_q && u_seq.ctx_ce_q),
  .scan_marked  (u_seq.scan_fire && u_seq.scan_op.ce),
  .continues    (u_seq.start && u_seq.next_hdr.cont && u_seq.eff_inpkt),
  .continue_ce  ({u_seq.next_hdr.ce, u_seq.eff_ce}),
  .end_restart  (u_seq.op_fire && u_seq.op_next.last && u_seq.open_after_end),
  .restart_state({u_seq.term_q, u_seq.new_packet_q, u_seq.cell_ce_q})
);
