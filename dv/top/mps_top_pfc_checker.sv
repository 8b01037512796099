// ============================================================================
// mps_top_pfc_checker.sv : pause bound, per-class rates and XOFF
// ============================================================================

module mps_top_pfc_checker
  import mps_bfm_pkg::*;
#(
  parameter int NUM_PORTS   = 16,
  parameter int XOFF_RESET  = 64,
  parameter int XON_RESET   = 32
) (
  input logic                        clk,
  input logic                        rst_n,
  input logic [NUM_PORTS-1:0][3:0]   pfc_pause,
  input logic [NUM_PORTS-1:0][3:0]   pfc_xoff,
  input logic [NUM_PORTS-1:0]        s_axis_tvalid,
  input logic [NUM_PORTS-1:0]        s_axis_tready,
  input logic [NUM_PORTS-1:0][31:0]  s_axis_tkeep,
  input logic [NUM_PORTS-1:0]        s_axis_tlast,
  input logic [NUM_PORTS-1:0][8:0]   s_axis_tuser,
  input logic [NUM_PORTS-1:0]        m_axis_tvalid,
  input logic [NUM_PORTS-1:0]        m_axis_tready,
  input logic [NUM_PORTS-1:0][31:0]  m_axis_tkeep,
  input logic [NUM_PORTS-1:0]        m_axis_tlast,
  input logic [NUM_PORTS-1:0][8:0]   m_axis_tid,
  input logic [NUM_PORTS-1:0][1:0]   m_axis_tuser,
  input logic                        psel,
  input logic                        penable,
  input logic                        pwrite,
  input logic [15:0]                 paddr,
  input logic [31:0]                 pwdata,
  input logic [3:0]                  pstrb,
  input logic                        pready,
  input logic                        pslverr,
  input logic [31:0]                 prdata,
  input logic                        irq
);

  localparam int          INT_WATCHDOG         = 6;
  localparam longint      WATCHDOG_MAX         = 65536;
  localparam int          PACK_TIMEOUT_RESET   = 64;
  localparam int          PAYLOAD_BYTES        = 240;
  localparam int          PRINT_LIMIT          = 30;

  // --------------------------------------------------------------------------
  // Settings, written by the testbench
  // --------------------------------------------------------------------------
  longint      pause_bound;
  int unsigned beats_limit;
  bit          check_xoff;
  logic [3:0]  xoff_allow;
  logic [NUM_PORTS-1:0] xoff_any_inputs;
  bit          xoff_congestion;
  logic [NUM_PORTS-1:0] ready_inputs;
  logic [NUM_PORTS-1:0] beside_inputs;
  int unsigned beside_class;
  longint      ready_from;
  longint      window_start;
  longint      window_end;
  logic [NUM_PORTS-1:0] ref_inputs;
  longint      ref_steady;
  bit          watchdog_ref;

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  int unsigned errors;
  longint      cycle;
  logic [63:0] pause_enable;
  bit          active[NUM_PORTS][4];
  longint      ready_cycles[NUM_PORTS][4];
  longint      since_cycles[NUM_PORTS][4];
  longint      activations[NUM_PORTS][4];
  longint      releases[NUM_PORTS][4];
  longint      last_late[NUM_PORTS][4];
  longint      paused_class_beats[NUM_PORTS][4];
  longint      longest_active[NUM_PORTS][4];
  longint      released_at[NUM_PORTS][4];
  longint      any_paused_cycles[NUM_PORTS];
  longint      any_paused_rises[NUM_PORTS];
  longint      any_xoff_cycles[NUM_PORTS];
  longint      any_xoff_rises[NUM_PORTS];
  longint      worst_late;
  longint      paused_beats;
  longint      termination_beats;
  longint      xoff_rises[NUM_PORTS][4];
  longint      xoff_cycles[NUM_PORTS][4];
  longint      xoff_reset_errors;
  longint      ready_low[NUM_PORTS];
  longint      ready_low_run[NUM_PORTS];
  longint      ready_low_longest[NUM_PORTS];
  longint      out_class_bytes[NUM_PORTS][4];
  longint      out_mcast_class_bytes[NUM_PORTS][4];
  longint      flow_bytes[NUM_PORTS][NUM_PORTS];
  longint      in_class_bytes[NUM_PORTS][NUM_PORTS][4];
  longint      in_flow_bytes[NUM_PORTS][NUM_PORTS];
  longint      in_mcast_bytes[NUM_PORTS][64][4];
  longint      beside_copies[NUM_PORTS];
  longint      beside_held_copies[NUM_PORTS];
  logic [8:0]  in_user[NUM_PORTS];
  bit          in_open[NUM_PORTS];
  logic [3:0]  xoff_was[NUM_PORTS];
  longint      any_paused_cycles_run[NUM_PORTS];
  bit          rst_n_q;
  int unsigned reset_high_edges;

  // Class count bound: bytes not yet seen at the output, per unicast packet
  // of each input, output and class, oldest first, and multicast bytes taken
  // as held for good
  logic [10:0] xoff_threshold[4];
  logic [15:0] pack_timeout;
  longint      pending_bytes[NUM_PORTS][NUM_PORTS][4][$];
  longint      pending_timeouts[NUM_PORTS][NUM_PORTS][4][$];
  longint      pending_pushed[NUM_PORTS][NUM_PORTS][4];
  longint      pending_popped[NUM_PORTS][NUM_PORTS][4];
  longint      mcast_bytes[NUM_PORTS][4];
  longint      mcast_packets[NUM_PORTS][4];
  longint      mcast_timeouts[NUM_PORTS][4];
  bit          count_open[NUM_PORTS];
  longint      count_first[NUM_PORTS];
  longint      count_closes[NUM_PORTS];
  longint      count_last[NUM_PORTS];
  logic [8:0]  count_key[NUM_PORTS];
  logic [8:0]  count_user[NUM_PORTS];
  longint      congestion_rises;

  initial begin
    pause_bound  = -1;
    beats_limit  = 24;
    check_xoff   = 1'b0;
    xoff_allow   = '1;
    xoff_any_inputs = '0;
    xoff_congestion = 1'b0;
    congestion_rises = 0;
    for (int c = 0; c < 4; c++) xoff_threshold[c] = 11'(XOFF_RESET);
    pack_timeout = 16'(PACK_TIMEOUT_RESET);
    clear_pending();
    ready_inputs = '0;
    beside_inputs = '0;
    beside_class  = 3;
    ref_inputs   = '0;
    ref_steady   = 0;
    watchdog_ref = 1'b0;
    ready_from   = 64'h7FFF_FFFF_FFFF_FFFF;
    window_start = 64'h7FFF_FFFF_FFFF_FFFF;
    window_end   = 64'h7FFF_FFFF_FFFF_FFFF;
    errors       = 0;
    cycle        = 0;
    pause_enable = '0;
    rst_n_q      = 1'b1;
    reset_high_edges = 0;
    worst_late        = -1;
    paused_beats      = 0;
    termination_beats = 0;
    xoff_reset_errors = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      in_open[p]   = 1'b0;
      in_user[p]   = '0;
      xoff_was[p]  = '0;
      any_paused_cycles_run[p] = 0;
      ready_low[p] = 0;
      ready_low_run[p]     = 0;
      ready_low_longest[p] = 0;
      beside_copies[p]      = 0;
      beside_held_copies[p] = 0;
      any_paused_cycles[p] = 0;
      any_paused_rises[p]  = 0;
      any_xoff_cycles[p]   = 0;
      any_xoff_rises[p]    = 0;
      for (int c = 0; c < 4; c++) begin
        longest_active[p][c] = 0;
        released_at[p][c]    = -1;
        active[p][c]       = 1'b0;
        ready_cycles[p][c] = 0;
        since_cycles[p][c] = 0;
        activations[p][c]  = 0;
        releases[p][c]     = 0;
        last_late[p][c]    = -1;
        paused_class_beats[p][c] = 0;
        xoff_rises[p][c]   = 0;
        xoff_cycles[p][c]  = 0;
      end
    end
    clear_rates();
  end

  task automatic clear_rates();
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int c = 0; c < 4; c++) begin
        out_class_bytes[o][c]       = 0;
        out_mcast_class_bytes[o][c] = 0;
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        flow_bytes[i][o]    = 0;
        in_flow_bytes[i][o] = 0;
        for (int c = 0; c < 4; c++) in_class_bytes[i][o][c] = 0;
      end
    end
    for (int i = 0; i < NUM_PORTS; i++)
      for (int g = 0; g < 64; g++)
        for (int c = 0; c < 4; c++) in_mcast_bytes[i][g][c] = 0;
  endtask

  task automatic clear_pending();
    for (int i = 0; i < NUM_PORTS; i++) begin
      count_open[i]   = 1'b0;
      count_user[i]   = '0;
      count_first[i]  = 0;
      count_closes[i] = 0;
      count_last[i]   = -1;
      count_key[i]    = '1;
      for (int c = 0; c < 4; c++) begin
        mcast_bytes[i][c]    = 0;
        mcast_packets[i][c]  = 0;
        mcast_timeouts[i][c] = 0;
        for (int o = 0; o < NUM_PORTS; o++) begin
          pending_bytes[i][o][c].delete();
          pending_timeouts[i][o][c].delete();
          pending_pushed[i][o][c] = 0;
          pending_popped[i][o][c] = 0;
        end
      end
    end
  endtask

  // Cells of class c that input i can hold at most. A held cell has none of
  // its bytes at an output, so its bytes are the tail of a packet whose
  // output has not yet ended it, and a tail of r bytes spans at most
  // ceil(r / 240) + 1 cells, plus the timeout closes inside the packet. A
  // cell lives PACK_TIMEOUT cycles at most, so these are one per
  // PACK_TIMEOUT cycles of the packet, and one more when the packet may
  // continue a cell of the packet before it.
  function automatic longint cells_bound(input int i, input int c);
    longint total;
    total = mcast_bytes[i][c] / PAYLOAD_BYTES + 2 * mcast_packets[i][c] + mcast_timeouts[i][c];
    for (int o = 0; o < NUM_PORTS; o++)
      foreach (pending_bytes[i][o][c][k])
        total += (pending_bytes[i][o][c][k] + PAYLOAD_BYTES - 1) / PAYLOAD_BYTES + 1 +
                 pending_timeouts[i][o][c][k];
    return total;
  endfunction

  function automatic longint timeout_closes(input int i, input longint now);
    longint span;
    span = (pack_timeout == 0) ? 1 : longint'(pack_timeout);
    return (now - count_first[i]) / span + count_closes[i];
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= PRINT_LIMIT) $error("%s", message);
  endtask

  function automatic int unsigned keep_bytes(input logic [31:0] keep);
    int unsigned count;
    count = 0;
    for (int lane = 0; lane < 32; lane++) count += keep[lane];
    return count;
  endfunction

  function automatic bit in_window();
    return cycle >= window_start && cycle < window_end;
  endfunction

  // --------------------------------------------------------------------------
  // Pause bound
  // --------------------------------------------------------------------------
  // The bound counts from the edge that samples the pause high with the enable
  // set, or the edge that completes the enable write, and holds while tready
  // has stayed high since. After a cycle with tready low only the two cells
  // may still leave. Termination beats are exempt.
  always @(posedge clk) begin
    int unsigned cls;
    bit          termination;
    cycle++;
    if (!rst_n) begin
      pause_enable = '0;
      for (int c = 0; c < 4; c++) xoff_threshold[c] = 11'(XOFF_RESET);
      pack_timeout = 16'(PACK_TIMEOUT_RESET);
    end else if (psel && penable && pready && pwrite && !pslverr) begin
      if (paddr == ADDR_PACK_TIMEOUT) pack_timeout = 16'(mps_bfm_pkg::merge_strobe(32'(pack_timeout), pwdata, pstrb));
      if (paddr == ADDR_PAUSE_ENABLE_LO) pause_enable[31:0] = mps_bfm_pkg::merge_strobe(pause_enable[31:0], pwdata, pstrb);
      if (paddr == ADDR_PAUSE_ENABLE_HI) pause_enable[63:32] = mps_bfm_pkg::merge_strobe(pause_enable[63:32], pwdata, pstrb);
      for (int c = 0; c < 4; c++)
        if (paddr == ADDR_XOFF_THRESHOLD + 16'(8 * c))
          xoff_threshold[c] = mps_bfm_pkg::merge_strobe(32'(xoff_threshold[c]), pwdata, pstrb) & 32'h7FF;
    end
    if (!rst_n) begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        any_paused_cycles[o] = 0;
        any_paused_rises[o]  = 0;
        for (int c = 0; c < 4; c++) begin
          active[o][c]       = 1'b0;
          ready_cycles[o][c] = 0;
          since_cycles[o][c] = 0;
          released_at[o][c]  = -1;
        end
      end
    end else begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int c = 0; c < 4; c++) begin
          if (pfc_pause[o][c] === 1'b1 && pause_enable[o]) begin
            if (!active[o][c]) begin
              activations[o][c]++;
              paused_class_beats[o][c] = 0;
              ready_cycles[o][c] = 0;
              since_cycles[o][c] = 0;
              released_at[o][c]  = -1;
            end
            active[o][c] = 1'b1;
          end else begin
            if (active[o][c]) begin
              releases[o][c]++;
              released_at[o][c] = cycle;
            end
            active[o][c] = 1'b0;
          end
        end
        if (active[o][0] || active[o][1] || active[o][2] || active[o][3]) begin
          if (any_paused_cycles_run[o] == 0) any_paused_rises[o]++;
          any_paused_cycles[o]++;
          any_paused_cycles_run[o]++;
        end else begin
          any_paused_cycles_run[o] = 0;
        end
        if (m_axis_tvalid[o] && m_axis_tready[o]) begin
          cls         = m_axis_tid[o][7:6];
          termination = m_axis_tlast[o] && m_axis_tuser[o][0];
          if (!termination) released_at[o][cls] = -1;
          if (active[o][cls]) begin
            if (termination) begin
              termination_beats++;
            end else begin
              paused_beats++;
              paused_class_beats[o][cls]++;
              if (paused_class_beats[o][cls] == longint'(beats_limit) + 1)
                fail($sformatf("pfc: out %0d class %0d: %0d beats after the pause took effect, more than the %0d of two cells",
                               o, cls, paused_class_beats[o][cls], beats_limit));
              last_late[o][cls] = ready_cycles[o][cls];
              if (ready_cycles[o][cls] > worst_late) worst_late = ready_cycles[o][cls];
              if (pause_bound >= 0 && ready_cycles[o][cls] > pause_bound &&
                  ready_cycles[o][cls] == since_cycles[o][cls])
                fail($sformatf("pfc: out %0d class %0d: beat of tid %03h %0d cycles with tready high (%0d cycles in all) after the pause took effect, bound %0d",
                               o, cls, m_axis_tid[o], ready_cycles[o][cls], since_cycles[o][cls],
                               pause_bound));
            end
          end
        end
        for (int c = 0; c < 4; c++) begin
          if (active[o][c]) begin
            since_cycles[o][c]++;
            if (m_axis_tready[o]) ready_cycles[o][c]++;
            if (since_cycles[o][c] > longest_active[o][c]) longest_active[o][c] = since_cycles[o][c];
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // XOFF and input tready
  // --------------------------------------------------------------------------
  // A run may predict the classes and inputs whose XOFF rises. With
  // +xoff_congestion a rise outside them passes only while the class can
  // hold XOFF_THRESHOLD cells by the bound above, since congestion alone can
  // fill any class. The bound leaves out the error end cell of a truncated
  // packet, so such runs carry no format errors.
  task automatic check_rise(input int i, input int c);
    longint bound;
    if (!check_xoff || xoff_allow[c] || xoff_any_inputs[i]) return;
    if (!xoff_congestion) begin
      fail($sformatf("pfc: input %0d: XOFF of class %0d rose, the run allows classes %b only",
                     i, c, xoff_allow));
      return;
    end
    bound = cells_bound(i, c);
    if (xoff_threshold[c] == 0 || bound < longint'(xoff_threshold[c])) begin
      fail($sformatf("pfc: input %0d: XOFF of class %0d rose at cycle %0d with at most %0d cells of the class held, threshold %0d",
                     i, c, cycle, bound, xoff_threshold[c]));
    end else begin
      congestion_rises++;
      if (congestion_rises <= PRINT_LIMIT)
        $display("pfc: input %0d class %0d: XOFF rose at cycle %0d outside the classes %b the run predicts, with up to %0d cells held, threshold %0d",
                 i, c, cycle, xoff_allow, bound, xoff_threshold[c]);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_high_edges = 0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        any_xoff_cycles[i] = 0;
        any_xoff_rises[i]  = 0;
      end
    end else if (reset_high_edges < 1000) begin
      reset_high_edges++;
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      // Zero from the first edge of reset on
      if (!rst_n && !rst_n_q && pfc_xoff[i] !== 4'h0) begin
        xoff_reset_errors++;
        fail($sformatf("pfc: input %0d: XOFF %b in reset", i, pfc_xoff[i]));
      end
      if (rst_n && reset_high_edges > 1) begin
        if ($isunknown(pfc_xoff[i])) fail($sformatf("pfc: input %0d: XOFF unknown", i));
        for (int c = 0; c < 4; c++) begin
          if (pfc_xoff[i][c] === 1'b1) begin
            xoff_cycles[i][c]++;
            if (!xoff_was[i][c]) begin
              xoff_rises[i][c]++;
              if (xoff_rises[i][c] == 1)
                $display("pfc: input %0d class %0d: XOFF first rose at cycle %0d", i, c, cycle);
              check_rise(i, c);
            end
          end
        end
        if (pfc_xoff[i] !== 4'h0) begin
          if (xoff_was[i] == 4'h0) any_xoff_rises[i]++;
          any_xoff_cycles[i]++;
        end
        // Counted only: a burst at line rate can fill the cell FIFO for a
        // cycle or two, so the buffer high-water mark is what must stay low
        if (ready_inputs[i] && cycle >= ready_from && s_axis_tvalid[i] && !s_axis_tready[i]) begin
          ready_low[i]++;
          ready_low_run[i]++;
          if (ready_low_run[i] > ready_low_longest[i]) ready_low_longest[i] = ready_low_run[i];
        end else begin
          ready_low_run[i] = 0;
        end
      end
      xoff_was[i] = (rst_n && !$isunknown(pfc_xoff[i])) ? pfc_xoff[i] : 4'h0;
    end
    rst_n_q = rst_n;
  end

  // --------------------------------------------------------------------------
  // Bytes per class and flow in the window
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    logic [8:0] user;
    int unsigned bytes;
    int unsigned source;
    int unsigned dest;
    int unsigned cls;
    int          tail;
    longint      count;
    longint      closes;
    if (rst_n) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (s_axis_tvalid[i] && s_axis_tready[i]) begin
          // Class count bound, inputs
          if (!count_open[i]) begin
            count_user[i]   = s_axis_tuser[i];
            count_closes[i] = (count_key[i] == s_axis_tuser[i] && count_last[i] >= 0 &&
                               cycle - count_last[i] <= longint'(pack_timeout)) ? 1 : 0;
            count_first[i]  = cycle;
          end
          user   = count_user[i];
          bytes  = keep_bytes(s_axis_tkeep[i]);
          closes = timeout_closes(i, cycle);
          if (user[8]) begin
            if (!count_open[i]) mcast_packets[i][user[7:6]]++;
            else mcast_timeouts[i][user[7:6]] -= timeout_closes(i, count_last[i]);
            mcast_timeouts[i][user[7:6]] += closes;
            mcast_bytes[i][user[7:6]] += bytes;
          end else if (user[5:0] < NUM_PORTS) begin
            dest = user[5:0];
            cls  = user[7:6];
            if (!count_open[i]) begin
              pending_bytes[i][dest][cls].push_back(0);
              pending_timeouts[i][dest][cls].push_back(0);
              pending_pushed[i][dest][cls]++;
            end
            // A packet that its output already ended takes no more bytes
            if (pending_popped[i][dest][cls] < pending_pushed[i][dest][cls]) begin
              tail  = pending_bytes[i][dest][cls].size() - 1;
              count = pending_bytes[i][dest][cls][tail];
              pending_bytes[i][dest][cls][tail] = count + bytes;
              pending_timeouts[i][dest][cls][tail] = closes;
            end
          end
          count_open[i] = !s_axis_tlast[i];
          count_last[i] = cycle;
          count_key[i]  = user;

          user = in_open[i] ? in_user[i] : s_axis_tuser[i];
          if (!in_open[i]) in_user[i] = s_axis_tuser[i];
          in_open[i] = !s_axis_tlast[i];
          bytes      = keep_bytes(s_axis_tkeep[i]);
          if (in_window() && !user[8] && user[5:0] < NUM_PORTS) begin
            in_class_bytes[i][user[5:0]][user[7:6]] += bytes;
            in_flow_bytes[i][user[5:0]] += bytes;
          end
          if (in_window() && user[8]) in_mcast_bytes[i][user[5:0]][user[7:6]] += bytes;
        end
      end
      for (int o = 0; o < NUM_PORTS; o++) begin
        // Class count bound, outputs: bytes go to the oldest open packet of
        // the key, and the packet ends with tlast
        if (m_axis_tvalid[o] && m_axis_tready[o] && !m_axis_tid[o][8] && m_axis_tid[o][5:0] < NUM_PORTS) begin
          source = m_axis_tid[o][5:0];
          cls    = m_axis_tid[o][7:6];
          bytes  = keep_bytes(m_axis_tkeep[o]);
          if (pending_bytes[source][o][cls].size() != 0) begin
            count = pending_bytes[source][o][cls][0];
            pending_bytes[source][o][cls][0] = (count < longint'(bytes)) ? 0 : count - bytes;
            if (m_axis_tlast[o]) begin
              void'(pending_bytes[source][o][cls].pop_front());
              void'(pending_timeouts[source][o][cls].pop_front());
              pending_popped[source][o][cls]++;
            end
          end
        end
        // Multicast copies of the other classes of an input that leave
        // while XOFF of the watched class of that input is high
        if (m_axis_tvalid[o] && m_axis_tready[o] && m_axis_tlast[o] && !m_axis_tuser[o][0] &&
            m_axis_tid[o][8] && m_axis_tid[o][5:0] < NUM_PORTS) begin
          source = m_axis_tid[o][5:0];
          if (beside_inputs[source] && m_axis_tid[o][7:6] != beside_class[1:0]) begin
            beside_copies[source]++;
            if (pfc_xoff[source][beside_class] === 1'b1) beside_held_copies[source]++;
          end
        end
        if (m_axis_tvalid[o] && m_axis_tready[o] && in_window()) begin
          bytes = keep_bytes(m_axis_tkeep[o]);
          if (m_axis_tid[o][8]) begin
            out_mcast_class_bytes[o][m_axis_tid[o][7:6]] += bytes;
          end else begin
            out_class_bytes[o][m_axis_tid[o][7:6]] += bytes;
            if (m_axis_tid[o][5:0] < NUM_PORTS) flow_bytes[m_axis_tid[o][5:0]][o] += bytes;
          end
        end
      end
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) in_open[i] = 1'b0;
      clear_pending();
    end
  end

  // --------------------------------------------------------------------------
  // Slot phase
  // --------------------------------------------------------------------------
  // Counting the edges at which rst_n is sampled high from 1, the
  // synchronized reset ends after edge 2, and the cycle after it is phase 0
  // of slot 0 (interface specification, sections 5.1 and 10.4)
  localparam longint PHASE_ORIGIN = 3;
  longint      edges_high;
  longint      ref_cycle;

  // Phase of the cycle that ends at this edge, -1 before slot 0
  function automatic int cycle_phase();
    if (edges_high < PHASE_ORIGIN) return -1;
    return int'((edges_high - PHASE_ORIGIN) % 8);
  endfunction

  // Paused bits P(o, c) from the ports: the pause register samples pfc_pause
  // and P follows it and PAUSE_ENABLE by one cycle (section 13.2)
  logic [63:0]               ref_pause_enable;
  logic [NUM_PORTS-1:0][3:0] ref_pause_q;
  logic [NUM_PORTS-1:0][3:0] ref_paused_next;
  logic [NUM_PORTS-1:0][3:0] ref_paused;
  longint                    ref_free_until[NUM_PORTS][4];

  // --------------------------------------------------------------------------
  // XOFF reference
  // --------------------------------------------------------------------------
  // The level of section 13.9 at the inputs of ref_inputs, which send only
  // unicast packets of one whole cell (240 bytes) and stay active. N(i, c) is
  // bounded from the ports. A cell counts at most from the last beat of its
  // packet, and surely from the first load SURE_CYCLES later, one cell per
  // slot in order, which covers the input register, the wait for a handshake
  // and the update of that slot. It has surely left once its packet starts at
  // the output. It can leave only by a class pick after its enqueue that sees
  // its class unblocked, so only when P of its class was 0 in some cycle
  // after it closed, with GUARD_CYCLES of margin on the closing cycle. A load
  // is decided when the rule gives one level over both bounds; otherwise the
  // port, read in phase 1, gives the level that was loaded.
  localparam longint SURE_CYCLES  = 48;
  localparam longint GUARD_CYCLES = 16;

  longint      ref_closed[NUM_PORTS][NUM_PORTS][4];
  longint      ref_sure[NUM_PORTS][NUM_PORTS][4];
  longint      ref_started[NUM_PORTS][NUM_PORTS][4];
  longint      ref_left[NUM_PORTS][NUM_PORTS][4];
  longint      ref_close_at[NUM_PORTS][$];
  int unsigned ref_close_output[NUM_PORTS][$];
  int unsigned ref_close_class[NUM_PORTS][$];
  bit          ref_in_open[NUM_PORTS];
  logic [8:0]  ref_in_user[NUM_PORTS];
  longint      ref_in_bytes[NUM_PORTS];
  longint      ref_in_first[NUM_PORTS];
  bit          ref_out_open[NUM_PORTS][NUM_PORTS][4];
  bit          ref_lost[NUM_PORTS];
  logic [3:0]  ref_level_low[NUM_PORTS];
  logic [3:0]  ref_level_high[NUM_PORTS];
  logic [3:0]  ref_port_low[NUM_PORTS];
  logic [3:0]  ref_port_high[NUM_PORTS];
  logic [3:0]  ref_port_seen[NUM_PORTS];
  logic [3:0]  ref_port_taken[NUM_PORTS];
  bit          ref_window[NUM_PORTS];
  logic [10:0] ref_off_threshold[4];
  logic [10:0] ref_on_threshold[4];
  longint      ref_decided_high[NUM_PORTS][4];
  longint      ref_decided_low[NUM_PORTS][4];
  longint      ref_open_cycles[NUM_PORTS][4];
  longint      ref_count_low[NUM_PORTS][4];
  longint      ref_count_high[NUM_PORTS][4];
  longint      ref_loads;

  // Watchdog of section 13.10 for every output and class, with the status
  // bits, INT_STATUS.WATCHDOG and irq while INT_ENABLE holds no other bit.
  // INT_STATUS.WATCHDOG is set when a status bit is set, which leaves open
  // whether it rises with the bit or one cycle later, so irq and the reads of
  // INT_STATUS may show it one cycle after the status bit.
  longint                    wd_count[NUM_PORTS][4];
  bit                        wd_fired[NUM_PORTS][4];
  longint                    wd_fires[NUM_PORTS][4];
  longint                    wd_last_fire[NUM_PORTS][4];
  logic [NUM_PORTS-1:0][3:0] wd_status;
  logic [NUM_PORTS-1:0][3:0] wd_set_q;
  bit                        wd_int;
  logic [31:0]               wd_int_enable;
  logic [15:0]               wd_slots;
  bit                        wd_irq_known;
  bit                        wd_irq_expect;
  bit                        wd_irq_expect_late;
  bit                        wd_int_late;
  bit                        wd_read_pending;
  logic [15:0]               wd_read_address;
  logic [31:0]               wd_read_value;
  longint                    wd_irq_checks;
  longint                    wd_any_fire;
  logic                      wd_irq_q;
  int unsigned               wd_rises;
  longint                    wd_read_checks;

  task automatic ref_clear();
    ref_pause_enable = '0;
    ref_pause_q      = '0;
    ref_paused_next  = '0;
    ref_paused       = '0;
    for (int c = 0; c < 4; c++) begin
      ref_off_threshold[c] = 11'(XOFF_RESET);
      ref_on_threshold[c]  = 11'(XON_RESET);
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      ref_close_at[i].delete();
      ref_close_output[i].delete();
      ref_close_class[i].delete();
      ref_in_open[i]    = 1'b0;
      ref_in_user[i]    = '0;
      ref_in_bytes[i]   = 0;
      ref_in_first[i]   = 0;
      ref_level_low[i]  = '0;
      ref_level_high[i] = '0;
      ref_port_low[i]   = '0;
      ref_port_high[i]  = '0;
      ref_port_seen[i]  = '0;
      ref_port_taken[i] = '0;
      ref_window[i]     = 1'b0;
      for (int c = 0; c < 4; c++) begin
        ref_free_until[i][c] = 0;
        for (int o = 0; o < NUM_PORTS; o++) begin
          ref_closed[i][o][c]   = 0;
          ref_sure[i][o][c]     = 0;
          ref_started[i][o][c]  = 0;
          ref_left[i][o][c]     = 0;
          ref_out_open[o][i][c] = 1'b0;
        end
      end
    end
  endtask

  task automatic reference_counts_clear();
    ref_loads      = 0;
    wd_irq_checks  = 0;
    wd_rises       = 0;
    wd_read_checks = 0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      ref_lost[i] = 1'b0;
      for (int c = 0; c < 4; c++) begin
        ref_decided_high[i][c] = 0;
        ref_decided_low[i][c]  = 0;
        ref_open_cycles[i][c]  = 0;
        ref_count_low[i][c]    = 0;
        ref_count_high[i][c]   = 0;
        wd_fires[i][c]         = 0;
        wd_last_fire[i][c]     = -1;
      end
    end
  endtask

  task automatic watchdog_clear();
    wd_status       = '0;
    wd_set_q        = '0;
    wd_int          = 1'b0;
    wd_int_enable   = '0;
    wd_slots        = '0;
    wd_irq_known    = 1'b1;
    wd_irq_q        = 1'b0;
    wd_any_fire     = -1;
    wd_irq_expect   = 1'b0;
    wd_irq_expect_late = 1'b0;
    wd_int_late     = 1'b0;
    wd_read_pending = 1'b0;
    wd_read_address = '0;
    wd_read_value   = '0;
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int c = 0; c < 4; c++) begin
        wd_count[o][c] = 0;
        wd_fired[o][c] = 1'b0;
      end
    end
  endtask

  initial begin
    ref_cycle  = 0;
    edges_high = 0;
    reference_counts_clear();
    ref_clear();
    watchdog_clear();
  end

  function automatic bit xoff_rule(input longint count, input bit level, input logic [10:0] off,
                                   input logic [10:0] on);
    return off != 0 && (count >= longint'(off) || (level && count > longint'(on)));
  endfunction

  function automatic void ref_lose(input int i, input string reason);
    if (ref_lost[i]) return;
    ref_lost[i] = 1'b1;
    $display("pfc: XOFF reference: input %0d no longer followed from cycle %0d, %s", i, ref_cycle,
             reason);
  endfunction

  function automatic logic [31:0] watchdog_word(input int w);
    logic [31:0] word;
    word = '0;
    for (int q = 0; q < 8 && 8 * w + q < NUM_PORTS; q++) word[4*q+:4] = wd_status[8*w+q];
    return word;
  endfunction

  always @(posedge clk) begin
    int          phase;
    int unsigned source;
    int unsigned cls;
    longint      low;
    longint      high;
    logic [31:0] data;
    logic [31:0] clear;
    logic [NUM_PORTS-1:0][3:0] set;
    bit          write_done;

    if (!rst_n) begin
      edges_high = 0;
      ref_clear();
      watchdog_clear();
      for (int i = 0; i < NUM_PORTS; i++) ref_in_open[i] = 1'b0;
    end else begin
      edges_high++;
      ref_cycle++;
      phase = cycle_phase();
      write_done = psel && penable && pready && pwrite && !pslverr;

      // Paused bits of this cycle
      ref_paused = ref_paused_next;
      for (int o = 0; o < NUM_PORTS; o++) begin
        ref_paused_next[o] = ref_pause_q[o] & {4{ref_pause_enable[o]}};
        for (int c = 0; c < 4; c++) if (!ref_paused[o][c]) ref_free_until[o][c] = ref_cycle + GUARD_CYCLES;
      end
      ref_pause_q = pfc_pause;

      // XOFF port of this cycle against the level loaded at the end of the
      // last phase 7, which the port shows from phase 1 to the next phase 0
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (!ref_inputs[i] || ref_lost[i]) continue;
        if (phase == 1) begin
          ref_window[i]    = 1'b1;
          ref_port_seen[i] = pfc_xoff[i];
          for (int c = 0; c < 4; c++) begin
            if (ref_port_low[i][c] != ref_port_high[i][c] && pfc_xoff[i][c] !== 1'bx) begin
              ref_port_low[i][c]   = pfc_xoff[i][c];
              ref_port_high[i][c]  = pfc_xoff[i][c];
              ref_level_low[i][c]  = pfc_xoff[i][c];
              ref_level_high[i][c] = pfc_xoff[i][c];
              ref_port_taken[i][c] = 1'b1;
            end
          end
        end else if (ref_window[i] && pfc_xoff[i] !== ref_port_seen[i]) begin
          fail($sformatf("pfc: input %0d: XOFF changed from %b to %b in phase %0d at cycle %0d, not at the start of phase 1",
                         i, ref_port_seen[i], pfc_xoff[i], phase, ref_cycle));
          ref_port_seen[i] = pfc_xoff[i];
        end
        for (int c = 0; c < 4; c++) begin
          if (ref_port_low[i][c] != ref_port_high[i][c] || ref_port_taken[i][c]) begin
            ref_open_cycles[i][c]++;
          end else if (pfc_xoff[i][c] !== ref_port_low[i][c]) begin
            fail($sformatf("pfc: input %0d class %0d: XOFF %b at cycle %0d (phase %0d), the rule gives %b with N from %0d to %0d, XOFF_THRESHOLD %0d, XON_THRESHOLD %0d",
                           i, c, pfc_xoff[i][c], ref_cycle, phase, ref_port_low[i][c],
                           ref_count_low[i][c], ref_count_high[i][c], ref_off_threshold[c],
                           ref_on_threshold[c]));
            // Follow the port, so that one fault is reported once per change
            ref_port_low[i][c]  = pfc_xoff[i][c];
            ref_port_high[i][c] = pfc_xoff[i][c];
            if (phase != 0) begin
              ref_level_low[i][c]  = pfc_xoff[i][c];
              ref_level_high[i][c] = pfc_xoff[i][c];
            end
          end else if (ref_port_low[i][c]) begin
            ref_decided_high[i][c]++;
          end else begin
            ref_decided_low[i][c]++;
          end
        end
        if (phase == 0) begin
          ref_port_low[i]   = ref_level_low[i];
          ref_port_high[i]  = ref_level_high[i];
          ref_port_taken[i] = '0;
          ref_window[i]     = 1'b0;
        end
      end

      // Load at the end of phase 7, with the count after the update of the slot
      if (phase == 7) begin
        ref_loads++;
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (!ref_inputs[i] || ref_lost[i]) continue;
          if (ref_close_at[i].size() != 0 && ref_close_at[i][0] + SURE_CYCLES <= ref_cycle) begin
            ref_sure[i][ref_close_output[i][0]][ref_close_class[i][0]]++;
            void'(ref_close_at[i].pop_front());
            void'(ref_close_output[i].pop_front());
            void'(ref_close_class[i].pop_front());
          end
          for (int c = 0; c < 4; c++) begin
            low  = 0;
            high = 0;
            for (int o = 0; o < NUM_PORTS; o++) begin
              if (ref_sure[i][o][c] > ref_left[i][o][c]) low += ref_sure[i][o][c] - ref_left[i][o][c];
              high += ref_closed[i][o][c] - ref_started[i][o][c];
            end
            ref_count_low[i][c]  = low;
            ref_count_high[i][c] = high;
            ref_level_low[i][c]  = xoff_rule(low, ref_level_low[i][c], ref_off_threshold[c],
                                             ref_on_threshold[c]);
            ref_level_high[i][c] = xoff_rule(high, ref_level_high[i][c], ref_off_threshold[c],
                                             ref_on_threshold[c]);
          end
        end
      end

      // Packets of the followed inputs, at the inputs and at the outputs
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (!ref_inputs[i] || ref_lost[i] || !(s_axis_tvalid[i] && s_axis_tready[i])) continue;
        if (!ref_in_open[i]) begin
          ref_in_user[i]  = s_axis_tuser[i];
          ref_in_bytes[i] = 0;
          ref_in_first[i] = ref_cycle;
        end
        ref_in_bytes[i] += keep_bytes(s_axis_tkeep[i]);
        ref_in_open[i]   = !s_axis_tlast[i];
        if (s_axis_tlast[i]) begin
          if (ref_in_user[i][8] || ref_in_user[i][5:0] >= NUM_PORTS || ref_in_bytes[i] != PAYLOAD_BYTES ||
              ref_cycle - ref_in_first[i] >= 16) begin
            fail($sformatf("pfc: XOFF reference: input %0d sent a packet of %0d bytes with tuser %03h over %0d cycles, the reference takes unicast packets of one cell only",
                           i, ref_in_bytes[i], ref_in_user[i], ref_cycle - ref_in_first[i] + 1));
            ref_lose(i, "a packet it does not follow");
          end else begin
            ref_closed[i][ref_in_user[i][5:0]][ref_in_user[i][7:6]]++;
            ref_close_at[i].push_back(ref_cycle);
            ref_close_output[i].push_back(ref_in_user[i][5:0]);
            ref_close_class[i].push_back(ref_in_user[i][7:6]);
          end
        end
      end
      for (int i = 0; i < NUM_PORTS; i++)
        for (int o = 0; o < NUM_PORTS; o++)
          for (int c = 0; c < 4; c++)
            if (ref_cycle <= ref_free_until[o][c]) ref_left[i][o][c] = ref_closed[i][o][c];
      for (int o = 0; o < NUM_PORTS; o++) begin
        if (!(m_axis_tvalid[o] && m_axis_tready[o]) || m_axis_tid[o][8]) continue;
        source = m_axis_tid[o][5:0];
        cls    = m_axis_tid[o][7:6];
        if (source >= NUM_PORTS || !ref_inputs[source]) continue;
        if (!ref_out_open[o][source][cls]) ref_started[source][o][cls]++;
        ref_out_open[o][source][cls] = !m_axis_tlast[o];
      end

      // Watchdog: irq of this cycle, then the reads, fires and pause times
      if (watchdog_ref) begin
        if (wd_irq_known && irq !== wd_irq_expect && irq !== wd_irq_expect_late) begin
          fail($sformatf("pfc: irq %b at cycle %0d, INT_STATUS.WATCHDOG %b (or %b a cycle late) with INT_ENABLE %h in the cycle before",
                         irq, ref_cycle, wd_irq_expect, wd_irq_expect_late, wd_int_enable));
        end
        if (wd_irq_known) wd_irq_checks++;
        if (irq === 1'b1 && wd_irq_q !== 1'b1) begin
          wd_rises++;
          if (wd_rises <= PRINT_LIMIT)
            $display("pfc: irq rose at cycle %0d, %0d cycles after the last fire of the rule",
                     ref_cycle, (wd_any_fire < 0) ? -1 : ref_cycle - wd_any_fire);
        end
        wd_irq_q = irq;
        wd_irq_known       = (wd_int_enable & ~(32'd1 << INT_WATCHDOG)) == 0;
        wd_irq_expect_late = wd_int_late && wd_int_enable[INT_WATCHDOG];
        wd_irq_expect      = wd_int && wd_int_enable[INT_WATCHDOG];

        // A read returns the register of its setup cycle
        if (psel && penable && pready && !pwrite && wd_read_pending) begin
          wd_read_checks++;
          if (wd_read_address == ADDR_INT_STATUS) begin
            if (prdata[INT_WATCHDOG] !== wd_read_value[INT_WATCHDOG] &&
                prdata[INT_WATCHDOG] !== wd_read_value[INT_WATCHDOG+1])
              fail($sformatf("pfc: INT_STATUS reads %h at cycle %0d, WATCHDOG must be %b (or %b a cycle late)",
                             prdata, ref_cycle, wd_read_value[INT_WATCHDOG],
                             wd_read_value[INT_WATCHDOG+1]));
          end else if (prdata !== wd_read_value) begin
            fail($sformatf("pfc: WATCHDOG_STATUS (%h) reads %h at cycle %0d, expected %h",
                           wd_read_address, prdata, ref_cycle, wd_read_value));
          end
          wd_read_pending = 1'b0;
        end
        if (psel && !penable && !pwrite) begin
          wd_read_pending = 1'b0;
          if (paddr == ADDR_INT_STATUS) begin
            wd_read_pending = 1'b1;
            wd_read_address = paddr;
            wd_read_value   = (32'(wd_int) << INT_WATCHDOG) | (32'(wd_int_late) << (INT_WATCHDOG + 1));
          end
          for (int w = 0; w < (NUM_PORTS + 7) / 8; w++) begin
            if (paddr == ADDR_WATCHDOG_STATUS + 16'(4 * w)) begin
              wd_read_pending = 1'b1;
              wd_read_address = paddr;
              wd_read_value   = watchdog_word(w);
            end
          end
        end
      end

      // The late copy is INT_STATUS.WATCHDOG as it would be one cycle behind
      // the status bits
      wd_int_late = wd_int;

      set = '0;
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int c = 0; c < 4; c++) begin
          if (ref_paused[o][c] && wd_slots != 0 && wd_count[o][c] > longint'(wd_slots) && !wd_fired[o][c]) begin
            set[o][c]          = 1'b1;
            wd_fired[o][c]     = 1'b1;
            wd_fires[o][c]++;
            wd_last_fire[o][c] = ref_cycle;
            wd_any_fire        = ref_cycle;
          end
          if (!ref_paused[o][c]) begin
            wd_count[o][c] = 0;
            wd_fired[o][c] = 1'b0;
          end else if (phase == 0 && wd_count[o][c] < WATCHDOG_MAX) begin
            wd_count[o][c]++;
          end
        end
      end

      // Register writes that complete at this edge act from the next cycle
      if (write_done) begin
        if (paddr == ADDR_PAUSE_ENABLE_LO)
          ref_pause_enable[31:0] = mps_bfm_pkg::merge_strobe(ref_pause_enable[31:0], pwdata, pstrb);
        if (paddr == ADDR_PAUSE_ENABLE_HI)
          ref_pause_enable[63:32] = mps_bfm_pkg::merge_strobe(ref_pause_enable[63:32], pwdata, pstrb);
        for (int c = 0; c < 4; c++) begin
          if (paddr == ADDR_XOFF_THRESHOLD + 16'(8 * c))
            ref_off_threshold[c] = 11'(mps_bfm_pkg::merge_strobe(32'(ref_off_threshold[c]), pwdata, pstrb));
          if (paddr == ADDR_XON_THRESHOLD + 16'(8 * c))
            ref_on_threshold[c] = 11'(mps_bfm_pkg::merge_strobe(32'(ref_on_threshold[c]), pwdata, pstrb));
        end
        if (paddr == ADDR_INPUT_ENABLE_LO || paddr == ADDR_INPUT_ENABLE_HI) begin
          data = mps_bfm_pkg::merge_strobe(32'hFFFF_FFFF, pwdata, pstrb);
          for (int i = 0; i < NUM_PORTS; i++)
            if (ref_inputs[i] && (paddr == ADDR_INPUT_ENABLE_HI) == (i >= 32) && !data[i % 32])
              ref_lose(i, "its enable was cleared");
        end
        if (paddr == ADDR_WATCHDOG_SLOTS)
          wd_slots = 16'(mps_bfm_pkg::merge_strobe(32'(wd_slots), pwdata, pstrb));
        if (paddr == ADDR_INT_ENABLE)
          wd_int_enable = mps_bfm_pkg::merge_strobe(wd_int_enable, pwdata, pstrb);
        clear = mps_bfm_pkg::merge_strobe(32'h0, pwdata, pstrb);
        if (paddr == ADDR_INT_STATUS && clear[INT_WATCHDOG]) wd_int = 1'b0;
        for (int w = 0; w < (NUM_PORTS + 7) / 8; w++) begin
          if (paddr == ADDR_WATCHDOG_STATUS + 16'(4 * w))
            for (int q = 0; q < 8 && 8 * w + q < NUM_PORTS; q++) wd_status[8*w+q] &= ~clear[4*q+:4];
        end
      end

      // A status bit reads 1 from the second cycle after its fire, and a set
      // and a clear in one cycle leave the bit set
      wd_status |= wd_set_q;
      if (wd_set_q != 0) wd_int = 1'b1;
      wd_set_q = set;
    end
  end

  // Decided cycles of the XOFF reference; a followed input must show
  // ref_steady cycles of decided XOFF high
  task automatic xoff_reference_report();
    longint high;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (!ref_inputs[i]) continue;
      high = 0;
      for (int c = 0; c < 4; c++) begin
        high += ref_decided_high[i][c];
        $display("pfc: XOFF reference: input %2d class %0d: %0d cycles decided high, %0d decided low, %0d open",
                 i, c, ref_decided_high[i][c], ref_decided_low[i][c], ref_open_cycles[i][c]);
      end
      if (high < ref_steady)
        fail($sformatf("pfc: XOFF reference: input %0d has %0d cycles of XOFF decided high, the run requires %0d",
                       i, high, ref_steady));
    end
    $display("pfc: XOFF reference: %0d loads", ref_loads);
  endtask

endmodule
