// ============================================================================
// mps_top_pfc_checker.sv : pause bound, per-class rates and XOFF
// ============================================================================

module mps_top_pfc_checker #(
  parameter int NUM_PORTS   = 16,
  parameter int XOFF_RESET  = 64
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
  input logic                        pslverr
);

  localparam logic [15:0] ADDR_PAUSE_ENABLE_LO = 16'h0070;
  localparam logic [15:0] ADDR_PAUSE_ENABLE_HI = 16'h0074;
  localparam logic [15:0] ADDR_XOFF_THRESHOLD  = 16'h0080;
  localparam logic [15:0] ADDR_PACK_TIMEOUT    = 16'h0020;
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

endmodule
