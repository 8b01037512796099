// ============================================================================
// mps_top_cover.sv : top-level cover points seen at the ports
// ============================================================================

module mps_top_cover
  import mps_bfm_pkg::*;
#(
  parameter int NUM_PORTS = 16
) (
  input logic                        clk,
  input logic                        rst_n,
  input logic [NUM_PORTS-1:0]        s_axis_tvalid,
  input logic [NUM_PORTS-1:0]        s_axis_tready,
  input logic [NUM_PORTS-1:0][31:0]  s_axis_tkeep,
  input logic [NUM_PORTS-1:0]        s_axis_tlast,
  input logic [NUM_PORTS-1:0][8:0]   s_axis_tuser,
  input logic [NUM_PORTS-1:0]        m_axis_tvalid,
  input logic [NUM_PORTS-1:0]        m_axis_tready,
  input logic [NUM_PORTS-1:0]        m_axis_tlast,
  input logic [NUM_PORTS-1:0][8:0]   m_axis_tid,
  input logic [NUM_PORTS-1:0][1:0]   m_axis_tuser,
  input logic [NUM_PORTS-1:0][3:0]   pfc_pause,
  input logic [NUM_PORTS-1:0][3:0]   pfc_xoff,
  input logic                        psel,
  input logic                        penable,
  input logic                        pwrite,
  input logic [15:0]                 paddr,
  input logic [31:0]                 pwdata,
  input logic [3:0]                  pstrb,
  input logic [31:0]                 prdata,
  input logic                        pready
);

  localparam int          NUM_TIDS         = 512;
  localparam int          NUM_GROUPS       = 64;
  localparam int          PAYLOAD_BYTES    = 240;
  localparam int          MAX_ENDS         = 4;
  localparam int          LONG_HOLD        = 2048;
  localparam int          SPLIT_HOLD       = 512;
  localparam logic [63:0] BUILD_MASK       = (NUM_PORTS >= 64) ? '1 : ((64'd1 << NUM_PORTS) - 1);
  localparam int          TX_NULL_CELLS_OFFSET  = 16'h3C;
  localparam int          INT_WATCHDOG          = 6;
  localparam int          LIMIT_HOLD            = 512;
  localparam int          LIMIT_BYTES           = 64 * PAYLOAD_BYTES;

  // --------------------------------------------------------------------------
  // Register shadows from the APB accesses
  // --------------------------------------------------------------------------
  logic        access;
  logic [63:0] input_enable;
  logic [63:0] output_enable;
  logic [63:0] group_mask[NUM_GROUPS];
  logic [15:0] pack_timeout;
  logic [63:0] input_running;
  logic [63:0] output_running;
  logic [1:0]  input_active_seen;
  logic [1:0]  output_active_seen;
  logic        inputs_steady;
  logic        outputs_steady;
  logic        steady;
  longint      input_disabled_at[NUM_PORTS];
  logic        input_disable_in_packet;
  logic        output_disable_in_packet;
  logic        input_done_seen;
  logic        output_done_seen;

  assign access = rst_n && psel && penable && pready;

  // --------------------------------------------------------------------------
  // Port state
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0] in_packet;
  logic [NUM_PORTS-1:0] out_open[NUM_TIDS];
  logic [NUM_PORTS-1:0] out_in_packet;
  int unsigned          out_hold_cycles[NUM_PORTS];
  int unsigned          out_open_count[NUM_PORTS];
  int unsigned          mcast_starts[NUM_PORTS][NUM_TIDS/2];
  logic                 full_fanout_only[NUM_TIDS/2];
  logic                 non_diagonal;
  int unsigned          unicast_starts;

  // Incast: inputs that sent to an output while it was held, and those of
  // them that then saw tready low
  logic [NUM_PORTS-1:0] incast_sent[NUM_PORTS];
  logic [NUM_PORTS-1:0] incast_stalled[NUM_PORTS];

  // Open cell of every input by the packing rules, kept only while the drop
  // decision of every packet is known from the shadows. key_known holds
  // while the key of the last placed packet is known, so that a packet of
  // another key starts a known cell again.
  typedef struct {
    logic        known;
    logic        key_known;
    longint      number;
    logic        open;
    int unsigned bytes;
    int unsigned ends;
    longint      start;
    logic [8:0]  key;
    logic        cont;
    logic        placed;
    logic        error;
    logic        spans;
    longint      last_beat;
  } cell_t;

  cell_t  packing[NUM_PORTS];
  longint cycle;

  // Cells are numbered per input across resets. The testbench reads the
  // cell of the first byte of every packet, -1 where the packing is not
  // known, in the cycle after the edge that took the first beat.
  longint cells_opened[NUM_PORTS];
  longint first_cell[NUM_PORTS];
  longint first_cell_at[NUM_PORTS];

  // Events of one cycle
  logic   reset_start;
  logic   ev_error_dest;
  logic   ev_error_group;
  logic   ev_error_disabled_output;
  logic   ev_error_disabled_input;
  logic   ev_error_format_first;
  logic   ev_error_format_later;
  logic   ev_timeout_mid_packet;
  logic   ev_timeout_idle;
  logic   ev_spans_cells;
  logic   ev_two_ends;
  logic   ev_four_ends;
  logic   ev_incast;
  logic   ev_mcast_diagonal;
  logic   ev_long_hold;
  logic   ev_reset_in_packet;
  logic   ev_reset_out_packet;
  logic   ev_reset_disable;
  logic   ev_reset_partial_cell;
  logic   ev_reset_mcast_split;
  logic   ev_mark_packet;
  logic   ev_mark_mcast;
  logic   ev_mark_cut;
  logic   ev_mark_both;

  // Mark values seen at first beats over the whole run, resets included
  logic   marked_seen = 1'b0;
  logic   unmarked_seen = 1'b0;
  logic   both_seen = 1'b0;

  function automatic logic format_error(input logic [31:0] keep, input logic last);
    if (!last) return keep != 32'hFFFF_FFFF;
    return keep == 32'h0 || (keep & (keep + 32'd1)) != 32'h0;
  endfunction

  function automatic logic mcast_split();
    for (int h = 0; h < NUM_PORTS; h++) begin
      if (out_hold_cycles[h] < SPLIT_HOLD) continue;
      for (int t = 0; t < NUM_TIDS / 2; t++) begin
        if (!full_fanout_only[t]) continue;
        for (int o = 0; o < NUM_PORTS; o++) if (mcast_starts[o][t] > mcast_starts[h][t]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic clear_state();
    input_enable       = BUILD_MASK;
    output_enable      = BUILD_MASK;
    for (int g = 0; g < NUM_GROUPS; g++) group_mask[g] = '0;
    pack_timeout       = 16'h0040;
    input_running      = '0;
    output_running     = '0;
    input_active_seen  = '0;
    output_active_seen = '0;
    inputs_steady      = 1'b1;
    outputs_steady     = 1'b1;
    steady             = 1'b1;
    in_packet          = '0;
    out_in_packet      = '0;
    non_diagonal       = 1'b0;
    unicast_starts     = 0;
    for (int t = 0; t < NUM_TIDS; t++) out_open[t] = '0;
    for (int t = 0; t < NUM_TIDS / 2; t++) full_fanout_only[t] = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      out_hold_cycles[p] = 0;
      out_open_count[p]  = 0;
      input_disabled_at[p] = 0;
      incast_sent[p]     = '0;
      incast_stalled[p]  = '0;
      for (int t = 0; t < NUM_TIDS / 2; t++) mcast_starts[p][t] = 0;
      packing[p]           = '{known: 1'b1, key_known: 1'b1, number: -1, open: 1'b0, bytes: 0,
                               ends: 0, start: 0, key: '0, cont: 1'b0, placed: 1'b0,
                               error: 1'b0, spans: 1'b0, last_beat: 0};
    end
  endtask

  task automatic close_cell(input int p);
    packing[p].open  = 1'b0;
    packing[p].bytes = 0;
    packing[p].ends  = 0;
  endtask

  task automatic open_cell(input int p, input logic cont);
    packing[p].open  = 1'b1;
    packing[p].bytes = 0;
    packing[p].ends  = 0;
    packing[p].start = cycle;
    packing[p].cont  = cont;
    packing[p].number = cells_opened[p];
    cells_opened[p]++;
  endtask

  // --------------------------------------------------------------------------
  // Tracking
  // --------------------------------------------------------------------------
  initial begin
    cycle = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cells_opened[p]  = 0;
      first_cell[p]    = -1;
      first_cell_at[p] = -1;
    end
    clear_state();
  end

  // The event flags and rst_q start from random values, so nothing counts
  // before the first edge has computed them
  logic rst_q   = 1'b0;
  bit   started = 1'b0;

  always @(posedge clk) begin
    logic [8:0]  user;
    logic        first;
    logic        error;
    logic        mcast;
    logic        placed;
    int unsigned keep_count;
    int unsigned take;
    int unsigned placed_bytes;
    logic [31:0] value;
    int          half;

    cycle++;
    reset_start              = rst_q && !rst_n;
    ev_error_dest            = 1'b0;
    ev_error_group           = 1'b0;
    ev_error_disabled_output = 1'b0;
    ev_error_disabled_input  = 1'b0;
    ev_error_format_first    = 1'b0;
    ev_error_format_later    = 1'b0;
    ev_timeout_mid_packet    = 1'b0;
    ev_timeout_idle          = 1'b0;
    ev_spans_cells           = 1'b0;
    ev_two_ends              = 1'b0;
    ev_four_ends             = 1'b0;
    ev_incast                = 1'b0;
    ev_mcast_diagonal        = 1'b0;
    ev_long_hold             = 1'b0;
    ev_mark_packet           = 1'b0;
    ev_mark_mcast            = 1'b0;
    ev_mark_cut              = 1'b0;
    ev_mark_both             = 1'b0;
    input_disable_in_packet  = 1'b0;
    output_disable_in_packet = 1'b0;
    input_done_seen          = 1'b0;
    output_done_seen         = 1'b0;

    // State at the first edge of a reset
    ev_reset_in_packet    = reset_start && in_packet != 0;
    ev_reset_out_packet   = reset_start && out_in_packet != 0;
    ev_reset_disable      = reset_start && (input_running != 0 || output_running != 0);
    ev_reset_partial_cell = 1'b0;
    if (reset_start)
      for (int p = 0; p < NUM_PORTS; p++) if (packing[p].known && packing[p].open) ev_reset_partial_cell = 1'b1;
    ev_reset_mcast_split = reset_start && mcast_split();
    rst_q <= rst_n;
    if (!rst_n) begin
      clear_state();
    end else begin
      // Register accesses
      if (access && pwrite) begin
        half = paddr[2] ? 32 : 0;
        if (paddr == ADDR_INPUT_ENABLE_LO || paddr == ADDR_INPUT_ENABLE_LO + 4) begin
          value = mps_bfm_pkg::merge_strobe(input_enable[half+:32], pwdata, pstrb);
          for (int b = 0; b < 32; b++) begin
            if (half + b >= NUM_PORTS) break;
            if (input_enable[half+b] && !value[b]) begin
              input_running[half+b]     = 1'b1;
              input_disabled_at[half+b] = cycle;
              if (in_packet[half+b]) input_disable_in_packet = 1'b1;
            end
            if (value[b]) input_running[half+b] = 1'b0;
          end
          input_enable[half+:32] = value & BUILD_MASK[half+:32];
          inputs_steady          = 1'b0;
          input_active_seen      = '0;
        end
        if (paddr == ADDR_OUTPUT_ENABLE_LO || paddr == ADDR_OUTPUT_ENABLE_LO + 4) begin
          value = mps_bfm_pkg::merge_strobe(output_enable[half+:32], pwdata, pstrb);
          for (int b = 0; b < 32; b++) begin
            if (half + b >= NUM_PORTS) break;
            if (output_enable[half+b] && !value[b]) begin
              output_running[half+b] = 1'b1;
              if (out_in_packet[half+b]) output_disable_in_packet = 1'b1;
            end
            if (value[b]) output_running[half+b] = 1'b0;
          end
          output_enable[half+:32] = value & BUILD_MASK[half+:32];
          outputs_steady          = 1'b0;
          output_active_seen      = '0;
        end
        // A timeout or group change meets open cells and first beats at
        // an unknown point
        if (paddr == ADDR_PACK_TIMEOUT) begin
          pack_timeout = 16'(mps_bfm_pkg::merge_strobe(32'(pack_timeout), pwdata, pstrb));
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (packing[p].open || in_packet[p]) packing[p].known = 1'b0;
            packing[p].key_known = 1'b0;
          end
        end
        if (paddr >= ADDR_GROUP && paddr < ADDR_GROUP + 16'(8 * NUM_GROUPS)) begin
          group_mask[(paddr - ADDR_GROUP) / 8][half+:32] =
            mps_bfm_pkg::merge_strobe(group_mask[(paddr - ADDR_GROUP) / 8][half+:32], pwdata, pstrb);
          for (int p = 0; p < NUM_PORTS; p++) begin
            packing[p].known     = 1'b0;
            packing[p].key_known = 1'b0;
          end
        end
      end
      if (access && !pwrite) begin
        half = paddr[2] ? 1 : 0;
        if (paddr == ADDR_INPUT_DONE_LO || paddr == ADDR_INPUT_DONE_LO + 4) begin
          for (int b = 0; b < 32; b++) begin
            if (prdata[b] && input_running[32*half+b]) begin
              input_done_seen             = 1'b1;
              input_running[32*half+b]    = 1'b0;
            end
          end
        end
        if (paddr == ADDR_OUTPUT_DONE_LO || paddr == ADDR_OUTPUT_DONE_LO + 4) begin
          for (int b = 0; b < 32; b++) begin
            if (prdata[b] && output_running[32*half+b]) begin
              output_done_seen            = 1'b1;
              output_running[32*half+b]   = 1'b0;
            end
          end
        end
        // Every port seen active with the enables as written settles the shadows
        if ((paddr == ADDR_INPUT_ACTIVE_LO || paddr == ADDR_INPUT_ACTIVE_LO + 4) &&
            prdata == BUILD_MASK[32*half+:32] && input_enable[32*half+:32] == BUILD_MASK[32*half+:32])
          input_active_seen[half] = 1'b1;
        if ((paddr == ADDR_OUTPUT_ACTIVE_LO || paddr == ADDR_OUTPUT_ACTIVE_LO + 4) &&
            prdata == BUILD_MASK[32*half+:32] && output_enable[32*half+:32] == BUILD_MASK[32*half+:32])
          output_active_seen[half] = 1'b1;
        if (input_active_seen[0] && (NUM_PORTS <= 32 || input_active_seen[1]))
          inputs_steady = 1'b1;
        if (output_active_seen[0] && (NUM_PORTS <= 32 || output_active_seen[1]))
          outputs_steady = 1'b1;
      end
      steady = inputs_steady && outputs_steady;

      // Inputs
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!steady) begin
          packing[p].known     = 1'b0;
          packing[p].key_known = 1'b0;
        end

        // Timeout of the open cell, taken two cycles late. A beat within two
        // cycles of the limit leaves the order of the two events open, so the
        // cell is then unknown.
        if (packing[p].open && cycle - packing[p].start >= longint'(pack_timeout) + 2) begin
          if (packing[p].known) begin
            if (in_packet[p]) ev_timeout_mid_packet = 1'b1;
            else ev_timeout_idle = 1'b1;
          end
          close_cell(p);
        end

        // A quiet stretch longer than the timeout leaves no open cell
        if (!packing[p].known && steady && !in_packet[p] &&
            cycle - packing[p].last_beat > longint'(pack_timeout) + 2) begin
          packing[p].known     = 1'b1;
          packing[p].key_known = 1'b1;
          close_cell(p);
        end

        if (!(s_axis_tvalid[p] && s_axis_tready[p])) continue;
        if (packing[p].open && cycle - packing[p].start + 2 >= longint'(pack_timeout))
          packing[p].known = 1'b0;
        packing[p].last_beat = cycle;
        first = !in_packet[p];
        error = format_error(s_axis_tkeep[p], s_axis_tlast[p]);
        if (!input_enable[p] && cycle - input_disabled_at[p] > 2) ev_error_disabled_input = 1'b1;

        if (first) begin
          user  = s_axis_tuser[p];
          mcast = user[8];
          if (error) ev_error_format_first = 1'b1;
          else if (!mcast && user[5:0] >= NUM_PORTS) ev_error_dest = 1'b1;
          else if (mcast && (group_mask[user[5:0]] & BUILD_MASK) == 0) ev_error_group = 1'b1;
          else if (!mcast && !output_enable[user[5:0]]) ev_error_disabled_output = 1'b1;
          placed = !error && input_enable[p] &&
                   (mcast ? (group_mask[user[5:0]] & BUILD_MASK) != 0 :
                            (user[5:0] < NUM_PORTS && output_enable[user[5:0]]));

          // Traffic shape
          if (!mcast && user[5:0] < NUM_PORTS) begin
            unicast_starts++;
            if (user[5:0] != p && user[5:0] != (p + 1) % NUM_PORTS) non_diagonal = 1'b1;
            for (int o = 0; o < NUM_PORTS; o++)
              if (o == user[5:0] && out_hold_cycles[o] != 0) incast_sent[o][p] = 1'b1;
          end
          if (mcast && (group_mask[user[5:0]] & BUILD_MASK) != BUILD_MASK)
            full_fanout_only[{user[7:6], 6'(p)}] = 1'b0;
          if (mcast && (group_mask[user[5:0]] & BUILD_MASK) == BUILD_MASK && !non_diagonal &&
              unicast_starts >= 100)
            ev_mcast_diagonal = 1'b1;

          // Packing: a new key closes the open cell before any byte, so a
          // known key leaves the next cell known whatever the timeout did
          packing[p].placed = placed;
          packing[p].error  = 1'b0;
          packing[p].spans  = 1'b0;
          if (placed) begin
            if (packing[p].key != {mcast, user[7:6], user[5:0]}) begin
              if (packing[p].key_known && steady) packing[p].known = 1'b1;
              close_cell(p);
            end
            packing[p].key = {mcast, user[7:6], user[5:0]};
          end
          first_cell[p]    = -1;
          first_cell_at[p] = cycle;
        end else if (error) begin
          ev_error_format_later = 1'b1;
        end

        // Bytes of a placed packet, cell by cell
        if (packing[p].placed && !packing[p].error) begin
          if (error) begin
            // The truncated end goes where the spec says, which the shadows do not follow
            packing[p].error = 1'b1;
            packing[p].known = 1'b0;
          end else begin
            keep_count = $countones(s_axis_tkeep[p]);
            if (packing[p].open && packing[p].bytes == PAYLOAD_BYTES) begin
              close_cell(p);
              packing[p].spans = 1'b1;
            end
            placed_bytes = 0;
            while (keep_count != 0) begin
              if (!packing[p].open) open_cell(p, !(first && placed_bytes == 0));
              if (first && placed_bytes == 0 && packing[p].known) first_cell[p] = packing[p].number;
              take = PAYLOAD_BYTES - packing[p].bytes;
              if (take > keep_count) take = keep_count;
              packing[p].bytes += take;
              keep_count    -= take;
              placed_bytes  += take;
              if (packing[p].bytes == PAYLOAD_BYTES && keep_count != 0) begin
                close_cell(p);
                packing[p].spans = 1'b1;
              end
            end
            if (s_axis_tlast[p]) begin
              packing[p].ends++;
              if (packing[p].known && packing[p].spans) ev_spans_cells = 1'b1;
              if (packing[p].known && packing[p].ends == 2) ev_two_ends = 1'b1;
              if (packing[p].known && packing[p].ends == MAX_ENDS) ev_four_ends = 1'b1;
              if (packing[p].bytes == PAYLOAD_BYTES || packing[p].ends == MAX_ENDS ||
                  (packing[p].key[8] && packing[p].cont))
                close_cell(p);
            end
          end
        end
        in_packet[p] = !s_axis_tlast[p];
      end

      // Outputs
      for (int o = 0; o < NUM_PORTS; o++) begin
        if (m_axis_tvalid[o] && !m_axis_tready[o]) begin
          out_hold_cycles[o]++;
          if (out_hold_cycles[o] == LONG_HOLD) ev_long_hold = 1'b1;
        end else if (m_axis_tready[o]) begin
          out_hold_cycles[o] = 0;
          incast_sent[o]     = '0;
          incast_stalled[o]  = '0;
        end
        for (int p = 0; p < NUM_PORTS; p++)
          if (incast_sent[o][p] && s_axis_tvalid[p] && !s_axis_tready[p]) incast_stalled[o][p] = 1'b1;
        if (out_hold_cycles[o] != 0 && incast_stalled[o] == NUM_PORTS'(BUILD_MASK)) begin
          ev_incast         = 1'b1;
          incast_stalled[o] = '0;
          incast_sent[o]    = '0;
        end
        if (m_axis_tvalid[o] && m_axis_tready[o]) begin
          // A marked packet that ends with the error flag while a disable of
          // its output or input runs was cut by a termination beat
          if (m_axis_tuser[o][1] === 1'b1 && m_axis_tlast[o] && m_axis_tuser[o][0] === 1'b1 &&
              (output_running[o] || input_running[m_axis_tid[o][5:0]]))
            ev_mark_cut = 1'b1;
          if (!out_open[m_axis_tid[o]][o]) begin
            if (m_axis_tuser[o][1] === 1'b1) begin
              ev_mark_packet = 1'b1;
              marked_seen    = 1'b1;
              if (m_axis_tid[o][8]) ev_mark_mcast = 1'b1;
            end else begin
              unmarked_seen = 1'b1;
            end
            if (marked_seen && unmarked_seen && !both_seen) begin
              ev_mark_both = 1'b1;
              both_seen    = 1'b1;
            end
            if (m_axis_tid[o][8]) mcast_starts[o][m_axis_tid[o][7:0]]++;
            if (!m_axis_tlast[o]) out_open_count[o]++;
          end else if (m_axis_tlast[o]) begin
            out_open_count[o]--;
          end
          out_open[m_axis_tid[o]][o] = !m_axis_tlast[o];
        end
        out_in_packet[o] = out_open_count[o] != 0;
      end
    end
    started = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Priority flow control
  // --------------------------------------------------------------------------
  // A class counts as held at its limit when its pause has lasted LIMIT_HOLD
  // cycles, more than a full egress buffer of its cells has been taken for the
  // output meanwhile, and other classes still leave the output: the buffer
  // then cannot hold them all, so the class limit stops the class.
  logic [63:0] pause_enable;
  logic        paused[NUM_PORTS][4];
  longint      paused_cycles[NUM_PORTS][4];
  longint      paused_bytes_in[NUM_PORTS][4];
  longint      other_beat_at[NUM_PORTS][4];
  logic [8:0]  pfc_in_user[NUM_PORTS];
  logic        pfc_in_open[NUM_PORTS];
  logic        pfc_rst_q;
  logic [3:0]  xoff_q[NUM_PORTS];
  logic [3:0]  ev_pfc_paused;
  logic        ev_pfc_limit;
  logic        ev_pfc_null;
  logic        ev_pfc_watchdog;
  logic [3:0]  ev_pfc_xoff;
  logic        ev_pfc_after_reset;

  initial begin
    pause_enable = '0;
    pfc_rst_q    = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      pfc_in_open[p] = 1'b0;
      pfc_in_user[p] = '0;
      xoff_q[p]      = '0;
      for (int c = 0; c < 4; c++) begin
        paused[p][c]          = 1'b0;
        paused_cycles[p][c]   = 0;
        paused_bytes_in[p][c] = 0;
        other_beat_at[p][c]   = -1;
      end
    end
  end

  always @(posedge clk) begin
    logic [8:0] user;
    ev_pfc_paused      = '0;
    ev_pfc_limit       = 1'b0;
    ev_pfc_null        = 1'b0;
    ev_pfc_watchdog    = 1'b0;
    ev_pfc_xoff        = '0;
    ev_pfc_after_reset = rst_n && !pfc_rst_q && pfc_pause != '0;
    if (!rst_n) begin
      pause_enable = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        pfc_in_open[p] = 1'b0;
        for (int c = 0; c < 4; c++) paused[p][c] = 1'b0;
      end
    end else begin
      if (access && pwrite && paddr == ADDR_PAUSE_ENABLE_LO) pause_enable[31:0] = mps_bfm_pkg::merge_strobe(pause_enable[31:0], pwdata, pstrb);
      if (access && pwrite && paddr == ADDR_PAUSE_ENABLE_HI) pause_enable[63:32] = mps_bfm_pkg::merge_strobe(pause_enable[63:32], pwdata, pstrb);
      if (access && !pwrite) begin
        if (paddr == ADDR_INT_STATUS && prdata[INT_WATCHDOG]) ev_pfc_watchdog = 1'b1;
        if (paddr >= ADDR_WATCHDOG_STATUS && paddr < ADDR_WATCHDOG_STATUS + 16'h20 && prdata != 0)
          ev_pfc_watchdog = 1'b1;
        if (paddr >= ADDR_EXTENDED && paddr < ADDR_EXTENDED + 16'(64 * NUM_PORTS) &&
            paddr[5:0] == 6'(TX_NULL_CELLS_OFFSET) && prdata != 0 &&
            pause_enable[(paddr - ADDR_EXTENDED) / 64])
          ev_pfc_null = 1'b1;
      end

      // Class-c bytes taken for each output while the class is paused there
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (s_axis_tvalid[i] && s_axis_tready[i]) begin
          user = pfc_in_open[i] ? pfc_in_user[i] : s_axis_tuser[i];
          if (!pfc_in_open[i]) pfc_in_user[i] = s_axis_tuser[i];
          pfc_in_open[i] = !s_axis_tlast[i];
          if (!user[8] && user[5:0] < NUM_PORTS && paused[user[5:0]][user[7:6]])
            paused_bytes_in[user[5:0]][user[7:6]] += 32;
        end
        for (int c = 0; c < 4; c++) if (pfc_xoff[i][c] === 1'b1 && !xoff_q[i][c]) ev_pfc_xoff[c] = 1'b1;
      end

      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int c = 0; c < 4; c++) begin
          if (pfc_pause[o][c] === 1'b1 && pause_enable[o]) begin
            if (!paused[o][c]) begin
              paused_cycles[o][c]   = 0;
              paused_bytes_in[o][c] = 0;
            end
            paused[o][c] = 1'b1;
            paused_cycles[o][c]++;
          end else begin
            paused[o][c] = 1'b0;
          end
          if (m_axis_tvalid[o] && m_axis_tready[o] && m_axis_tid[o][7:6] != 2'(c))
            other_beat_at[o][c] = cycle;
          if (paused[o][c] && m_axis_tvalid[o] && m_axis_tready[o]) ev_pfc_paused[c] = 1'b1;
          if (paused[o][c] && paused_cycles[o][c] >= LIMIT_HOLD &&
              paused_bytes_in[o][c] > LIMIT_BYTES && other_beat_at[o][c] == cycle)
            ev_pfc_limit = 1'b1;
        end
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) xoff_q[i] = rst_n ? pfc_xoff[i] : 4'h0;
    pfc_rst_q = rst_n;
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  cov_input_disable_in_flight:  cover property (@(posedge clk) started && input_disable_in_packet);
  cov_output_disable_in_flight: cover property (@(posedge clk) started && output_disable_in_packet);
  cov_input_disable_done:       cover property (@(posedge clk) started && input_done_seen);
  cov_output_disable_done:      cover property (@(posedge clk) started && output_done_seen);
  cov_incast_backpressure:      cover property (@(posedge clk) started && ev_incast);
  cov_mcast_all_diagonal:       cover property (@(posedge clk) started && ev_mcast_diagonal);
  cov_output_long_hold:         cover property (@(posedge clk) started && ev_long_hold);
  cov_reset_mid_packet:         cover property (@(posedge clk) started && ev_reset_in_packet);
  cov_reset_output_mid_packet:  cover property (@(posedge clk) started && ev_reset_out_packet);
  cov_reset_during_disable:     cover property (@(posedge clk) started && ev_reset_disable);
  cov_reset_partial_cell:       cover property (@(posedge clk) started && ev_reset_partial_cell);
  cov_reset_mcast_split:        cover property (@(posedge clk) started && ev_reset_mcast_split);
  cov_packet_spans_cells:       cover property (@(posedge clk) started && ev_spans_cells);
  cov_cell_two_ends:            cover property (@(posedge clk) started && ev_two_ends);
  cov_cell_four_ends:           cover property (@(posedge clk) started && ev_four_ends);
  cov_timeout_mid_packet:       cover property (@(posedge clk) started && ev_timeout_mid_packet);
  cov_timeout_idle:             cover property (@(posedge clk) started && ev_timeout_idle);
  cov_error_dest:               cover property (@(posedge clk) started && ev_error_dest);
  cov_error_group:              cover property (@(posedge clk) started && ev_error_group);
  cov_error_disabled_output:    cover property (@(posedge clk) started && ev_error_disabled_output);
  cov_error_disabled_input:     cover property (@(posedge clk) started && ev_error_disabled_input);
  cov_error_format_first:       cover property (@(posedge clk) started && ev_error_format_first);
  cov_error_format_later:       cover property (@(posedge clk) started && ev_error_format_later);
  cov_pfc_paused_class0:        cover property (@(posedge clk) started && ev_pfc_paused[0]);
  cov_pfc_paused_class1:        cover property (@(posedge clk) started && ev_pfc_paused[1]);
  cov_pfc_paused_class2:        cover property (@(posedge clk) started && ev_pfc_paused[2]);
  cov_pfc_paused_class3:        cover property (@(posedge clk) started && ev_pfc_paused[3]);
  cov_pfc_class_at_limit:       cover property (@(posedge clk) started && ev_pfc_limit);
  cov_pfc_null_cell:            cover property (@(posedge clk) started && ev_pfc_null);
  cov_pfc_watchdog:             cover property (@(posedge clk) started && ev_pfc_watchdog);
  cov_pfc_xoff:                 cover property (@(posedge clk) started && ev_pfc_xoff != '0);
  cov_pfc_pause_after_reset:    cover property (@(posedge clk) started && ev_pfc_after_reset);
  cov_mark_packet:              cover property (@(posedge clk) started && ev_mark_packet);
  cov_mark_mcast_copy:          cover property (@(posedge clk) started && ev_mark_mcast);
  cov_mark_cut:                 cover property (@(posedge clk) started && ev_mark_cut);
  cov_mark_both_values:         cover property (@(posedge clk) started && ev_mark_both);

  // --------------------------------------------------------------------------
  // Hits, printed at the end of the run
  // --------------------------------------------------------------------------
  int unsigned hits[36];

  always @(negedge clk) begin
    if (started) begin
      hits[0]  += input_disable_in_packet;
      hits[1]  += output_disable_in_packet;
      hits[2]  += input_done_seen;
      hits[3]  += output_done_seen;
      hits[4]  += ev_incast;
      hits[5]  += ev_mcast_diagonal;
      hits[6]  += ev_long_hold;
      hits[7]  += ev_reset_in_packet;
      hits[8]  += ev_reset_out_packet;
      hits[9]  += ev_reset_disable;
      hits[10] += ev_reset_partial_cell;
      hits[11] += ev_reset_mcast_split;
      hits[12] += ev_spans_cells;
      hits[13] += ev_two_ends;
      hits[14] += ev_four_ends;
      hits[15] += ev_timeout_mid_packet;
      hits[16] += ev_timeout_idle;
      hits[17] += ev_error_dest;
      hits[18] += ev_error_group;
      hits[19] += ev_error_disabled_output;
      hits[20] += ev_error_disabled_input;
      hits[21] += ev_error_format_first;
      hits[22] += ev_error_format_later;
      for (int c = 0; c < 4; c++) hits[23+c] += ev_pfc_paused[c];
      hits[27] += ev_pfc_limit;
      hits[28] += ev_pfc_null;
      hits[29] += ev_pfc_watchdog;
      hits[30] += ev_pfc_xoff != '0;
      hits[31] += ev_pfc_after_reset;
      hits[32] += ev_mark_packet;
      hits[33] += ev_mark_mcast;
      hits[34] += ev_mark_cut;
      hits[35] += ev_mark_both;
    end
  end

  initial foreach (hits[i]) hits[i] = 0;

  final begin
    static string names[36] = '{
      "input_disable_in_flight", "output_disable_in_flight", "input_disable_done",
      "output_disable_done", "incast_backpressure", "mcast_all_diagonal", "output_long_hold",
      "reset_mid_packet", "reset_output_mid_packet", "reset_during_disable",
      "reset_partial_cell", "reset_mcast_split", "packet_spans_cells", "cell_two_ends",
      "cell_four_ends", "timeout_mid_packet", "timeout_idle", "error_dest", "error_group",
      "error_disabled_output", "error_disabled_input", "error_format_first",
      "error_format_later", "pfc_paused_class0", "pfc_paused_class1", "pfc_paused_class2",
      "pfc_paused_class3", "pfc_class_at_limit", "pfc_null_cell", "pfc_watchdog", "pfc_xoff",
      "pfc_pause_after_reset", "mark_packet", "mark_mcast_copy", "mark_cut", "mark_both_values"
    };
    string line;
    line = "cover:";
    foreach (hits[i]) if (hits[i] != 0) line = {line, $sformatf(" %s=%0d", names[i], hits[i])};
    $display("%s", line);
  end

endmodule
