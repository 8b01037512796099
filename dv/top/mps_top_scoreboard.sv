// ============================================================================
// mps_top_scoreboard.sv : per-output, per-tid packet checker
// ============================================================================

module mps_top_scoreboard
  import mps_bfm_pkg::*;
#(
  parameter int NUM_PORTS = 16
) (
  input logic                        clk,
  input logic                        rst_n,
  input logic [NUM_PORTS-1:0]        tvalid,
  input logic [NUM_PORTS-1:0]        tready,
  input logic [NUM_PORTS-1:0][255:0] tdata,
  input logic [NUM_PORTS-1:0][31:0]  tkeep,
  input logic [NUM_PORTS-1:0]        tlast,
  input logic [NUM_PORTS-1:0][8:0]   tid,
  input logic [NUM_PORTS-1:0][1:0]   tuser
);

  localparam int NUM_TIDS     = 512;
  localparam int PRINT_LIMIT  = 40;
  localparam int FATAL_LIMIT  = 200;
  localparam int STOP_BEATS   = 12;

  // Mark of a packet as the vectors give it
  localparam int MARK_CLEAR  = 0;
  localparam int MARK_SET    = 1;
  localparam int MARK_EITHER = 2;

  typedef struct {
    int unsigned bytes;
    bit          error;
    bit          optional;
    bit          cut;
    int unsigned index;
    int unsigned mark_rule;
  } expected_t;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  expected_t   expected[NUM_PORTS][NUM_TIDS][$];
  expected_t   current[NUM_PORTS][NUM_TIDS];
  bit          in_packet[NUM_PORTS][NUM_TIDS];
  bit          discard[NUM_PORTS][NUM_TIDS];
  bit          data_reported[NUM_PORTS][NUM_TIDS];
  int unsigned beat_index[NUM_PORTS][NUM_TIDS];
  bit          started_valid[NUM_PORTS][NUM_TIDS];
  int unsigned started_index[NUM_PORTS][NUM_TIDS];
  logic        mark_of[NUM_PORTS][NUM_TIDS];

  // Marks: the mark of every multicast packet, the first mark seen for
  // every first cell, by input and cell number, and the packets of each
  // input that start before the marking registers are written again after
  // a reset, which may carry either mark.
  //
  // The cell numbers come from the testbench, which follows the packing
  // rules with the beat timing of every input and numbers a cell only
  // while no timeout, drop or register write leaves its bounds open. A
  // packet with no number is compared with no other.
  logic        cell_mark[string];
  logic        copy_mark[string];
  bit          marked_cell[string];
  int unsigned cell_index[string];
  longint      first_accept[NUM_PORTS][int unsigned];
  longint      first_cell[NUM_PORTS][int unsigned];
  bit          cells_unknown[NUM_PORTS];
  longint      cell_checks;
  longint      copy_checks;
  int unsigned mark_free_before[NUM_PORTS];
  longint      port_marked_packets[NUM_PORTS];
  longint      source_packets[NUM_PORTS];
  longint      source_marked[NUM_PORTS];
  longint      source_marked_cells[NUM_PORTS];
  longint      flow_packets[NUM_PORTS][NUM_PORTS];
  longint      flow_marked[NUM_PORTS][NUM_PORTS];
  longint      marked_mcast_copies;
  longint      marked_cut_packets;
  longint      unmarked_packets;
  longint      either_packets;

  // Port disables: an output that counts its beats from stop_cycle and may
  // start a packet only within the first STOP_BEATS of them, an output or a
  // source that may send nothing at all
  longint      stop_cycle[NUM_PORTS];
  int unsigned stop_beats[NUM_PORTS];
  bit          output_closed[NUM_PORTS];
  bit          source_closed[NUM_PORTS];

  // Sources whose copies may not be cut by a lone termination beat of tkeep
  // zero, which would end a packet that no context holds open
  bit          empty_cut_refused[NUM_PORTS];

  int unsigned errors;
  int unsigned index_offset;
  longint      cycle;
  longint      outstanding;
  longint      packets_expected;
  longint      packets_delivered;
  longint      bytes_delivered;
  longint      error_packets_delivered;
  longint      window_start;
  longint      window_end;
  longint      window_bytes;
  longint      window_mcast_bytes;
  longint      window_packets;
  longint      last_packet_cycle;
  longint      port_packets[NUM_PORTS];
  longint      port_good_packets[NUM_PORTS];
  longint      port_error_packets[NUM_PORTS];
  longint      port_mcast_packets[NUM_PORTS];
  longint      port_bytes[NUM_PORTS];
  longint      window_port_bytes[NUM_PORTS];
  longint      mcast_bytes;
  longint      unicast_bytes;
  longint      first_beat_cycle;
  longint      port_cut_packets[NUM_PORTS];
  longint      port_cut_whole[NUM_PORTS];
  longint      port_cut_absent[NUM_PORTS];
  longint      source_cut_packets[NUM_PORTS];
  longint      last_end_cycle;
  int unsigned last_end_index;

  // Outputs reached by each packet that may take one of two fanouts, by
  // (tid without the output, index)
  logic [NUM_PORTS-1:0] optional_outputs[int unsigned];

  initial begin
    errors       = 0;
    index_offset = 0;
    cycle        = 0;
    window_start = 0;
    window_end   = 64'h7FFF_FFFF_FFFF_FFFF;
    clear();
  end

  task automatic clear();
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int t = 0; t < NUM_TIDS; t++) begin
        expected[o][t].delete();
        in_packet[o][t]     = 1'b0;
        discard[o][t]       = 1'b0;
        data_reported[o][t] = 1'b0;
        beat_index[o][t]    = 0;
        started_valid[o][t] = 1'b0;
      end
      port_packets[o]       = 0;
      port_good_packets[o]  = 0;
      port_error_packets[o] = 0;
      port_mcast_packets[o] = 0;
      port_bytes[o]         = 0;
      window_port_bytes[o]  = 0;
      port_cut_packets[o]   = 0;
      port_cut_whole[o]     = 0;
      port_marked_packets[o] = 0;
      source_packets[o]      = 0;
      source_marked[o]       = 0;
      source_marked_cells[o] = 0;
      mark_free_before[o]    = 0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        flow_packets[o][i] = 0;
        flow_marked[o][i]  = 0;
      end
      port_cut_absent[o]    = 0;
      source_cut_packets[o] = 0;
      stop_cycle[o]         = 64'h7FFF_FFFF_FFFF_FFFF;
      stop_beats[o]         = 0;
      output_closed[o]      = 1'b0;
      source_closed[o]      = 1'b0;
      empty_cut_refused[o]  = 1'b0;
    end
    last_end_cycle          = -1;
    last_end_index          = 0;
    optional_outputs.delete();
    cell_mark.delete();
    copy_mark.delete();
    marked_cell.delete();
    cell_index.delete();
    cell_checks             = 0;
    copy_checks             = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      first_accept[p].delete();
      first_cell[p].delete();
      cells_unknown[p] = 1'b0;
    end
    marked_mcast_copies     = 0;
    marked_cut_packets      = 0;
    unmarked_packets        = 0;
    either_packets          = 0;
    mcast_bytes             = 0;
    unicast_bytes           = 0;
    first_beat_cycle        = -1;
    window_mcast_bytes      = 0;
    outstanding             = 0;
    packets_expected        = 0;
    packets_delivered       = 0;
    bytes_delivered         = 0;
    error_packets_delivered = 0;
    window_bytes            = 0;
    window_packets          = 0;
    last_packet_cycle       = -1;
  endtask

  task automatic add(input int unsigned port, input int unsigned stream_id,
                     input int unsigned bytes, input bit error, input int unsigned index,
                     input bit optional = 1'b0, input bit cut = 1'b0,
                     input int unsigned mark_rule = MARK_CLEAR);
    expected_t item;
    item.bytes     = bytes;
    item.error     = error;
    item.optional  = optional;
    item.cut       = cut;
    item.index     = index;
    item.mark_rule = mark_rule;
    expected[port][stream_id].push_back(item);
    if (!optional && !cut) begin
      outstanding++;
      packets_expected++;
    end
  endtask

  // Packets that a disable may have cut become required again: those of the
  // source from its first index on, at one output or at every output
  task automatic promote(input int unsigned source, input int unsigned first_index,
                         input int output_port, input logic [NUM_PORTS-1:0] still_cut);
    int unsigned promoted;
    promoted = 0;
    for (int o = 0; o < NUM_PORTS; o++) begin
      if ((output_port >= 0 && o != output_port) || still_cut[o]) continue;
      for (int t = 0; t < NUM_TIDS; t++) begin
        if (t % 64 != source) continue;
        foreach (expected[o][t][k]) begin
          if (expected[o][t][k].cut && expected[o][t][k].index >= first_index) begin
            expected[o][t][k].cut = 1'b0;
            if (!expected[o][t][k].optional) begin
              outstanding++;
              packets_expected++;
            end
            promoted++;
          end
        end
      end
    end
    $display("scoreboard: %0d packets of input %0d from index %0d required again", promoted,
             source, first_index);
  endtask

  // Every required packet of a source, or at an output, that has not ended
  // yet may be cut from now on, the open ones included
  task automatic demote(input int source, input int output_port);
    int unsigned demoted;
    demoted = 0;
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (output_port >= 0 && o != output_port) continue;
      for (int t = 0; t < NUM_TIDS; t++) begin
        if (source >= 0 && t % 64 != source) continue;
        foreach (expected[o][t][k]) begin
          if (!expected[o][t][k].cut) begin
            expected[o][t][k].cut = 1'b1;
            if (!expected[o][t][k].optional) begin
              outstanding--;
              packets_expected--;
            end
            demoted++;
          end
        end
        if (in_packet[o][t] && !current[o][t].cut) begin
          current[o][t].cut = 1'b1;
          demoted++;
        end
      end
    end
    $display("scoreboard: %0d packets of %s may be cut from now on", demoted,
             (source >= 0) ? $sformatf("input %0d", source) : $sformatf("output %0d", output_port));
  endtask

  // A multicast packet that has begun at another output but not yet at this
  // one, so its head still holds this output in its residual or FIFO
  function automatic bit multicast_split(input int unsigned port);
    for (int t = 256; t < NUM_TIDS; t++) begin
      if (expected[port][t].size() == 0) continue;
      for (int o = 0; o < NUM_PORTS; o++) begin
        if (o == port || !started_valid[o][t]) continue;
        if (expected[port][t][0].index <= started_index[o][t]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Beats taken from first_cycle on are counted against the cell in progress
  function automatic void stop_output(input int unsigned port, input longint first_cycle);
    stop_cycle[port] = first_cycle;
    stop_beats[port] = 0;
  endfunction

  function automatic void reopen_output(input int unsigned port);
    stop_cycle[port]    = 64'h7FFF_FFFF_FFFF_FFFF;
    stop_beats[port]    = 0;
    output_closed[port] = 1'b0;
  endfunction

  function automatic int unsigned optional_key(input int unsigned stream_id,
                                               input int unsigned index);
    return (stream_id << 16) | index;
  endfunction

  // True when the first beat holds the leading bytes of this packet
  function automatic bit first_beat_matches(input int unsigned source, input expected_t item,
                                            input logic [255:0] data, input logic [31:0] keep);
    for (int k = 0; k < 32 && k < int'(item.bytes); k++) begin
      if (keep[k] && data[8*k+:8] !== pattern_byte(source, item.index + index_offset, k))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= PRINT_LIMIT) $error("%s", message);
    if (errors == PRINT_LIMIT) $display("scoreboard: further mismatches are counted, not printed");
    if (errors >= FATAL_LIMIT) $fatal(1, "TEST FAILED scoreboard: %0d mismatches", errors);
  endtask

  // --------------------------------------------------------------------------
  // Beat check
  // --------------------------------------------------------------------------
  task automatic check_beat(input int unsigned o, input logic [255:0] data,
                            input logic [31:0] keep, input logic last,
                            input logic [8:0] stream_id, input logic [1:0] user);
    int unsigned source;
    int unsigned beats;
    int unsigned b;
    int unsigned k;
    logic [31:0] keep_expected;
    logic        user_expected;
    bit          empty_end;
    logic [7:0]  byte_expected;
    expected_t   item;
    int unsigned t;
    bit          late_start;

    t      = stream_id;
    source = stream_id[5:0];
    if ($isunknown(stream_id)) begin
      fail($sformatf("out %0d: unknown tid", o));
      return;
    end

    if (discard[o][t]) begin
      if (last) discard[o][t] = 1'b0;
      return;
    end

    // Packet start
    late_start = 1'b0;
    if (!in_packet[o][t]) begin
      if (output_closed[o] || source_closed[source]) begin
        fail($sformatf("out %0d tid %03h: packet starts after the disable completed", o, t));
      end else if (cycle >= stop_cycle[o] && stop_beats[o] > STOP_BEATS) begin
        late_start = 1'b1;
      end
      if (expected[o][t].size() == 0) begin
        fail($sformatf("out %0d tid %03h: unexpected packet (keep %h last %0b user %02b)", o, t,
                       keep, last, user));
        discard[o][t] = !last;
        return;
      end
      // Optional packets went to the other fanout when the arriving one is later
      for (int k = 0; k < expected[o][t].size(); k++) begin
        if (first_beat_matches(source, expected[o][t][k], data, keep)) begin
          repeat (k) begin
            if (expected[o][t][0].cut) port_cut_absent[o]++;
            void'(expected[o][t].pop_front());
          end
          break;
        end
        if (!expected[o][t][k].optional && !expected[o][t][k].cut) break;
      end
      current[o][t]       = expected[o][t].pop_front();
      in_packet[o][t]     = 1'b1;
      if (current[o][t].optional || current[o][t].cut) begin
        outstanding++;
        packets_expected++;
      end
      if (current[o][t].optional) begin
        if (optional_outputs.exists(optional_key(t, current[o][t].index)))
          optional_outputs[optional_key(t, current[o][t].index)] |= NUM_PORTS'(1) << o;
        else optional_outputs[optional_key(t, current[o][t].index)] = NUM_PORTS'(1) << o;
      end
      beat_index[o][t]    = 0;
      data_reported[o][t] = 1'b0;
      started_valid[o][t] = 1'b1;
      started_index[o][t] = current[o][t].index;
      start_mark(o, t, source, current[o][t], user[1]);
    end

    // The mark holds over every beat of the packet, its termination beat included
    if (user[1] !== mark_of[o][t]) begin
      fail($sformatf("out %0d tid %03h n %0d beat %0d: tuser[1] %b, the packet began with %b", o,
                     t, current[o][t].index, beat_index[o][t], user[1], mark_of[o][t]));
    end

    item  = current[o][t];
    b     = beat_index[o][t];
    beats = (item.bytes == 0) ? 1 : beat_count(item.bytes);
    if (source >= NUM_PORTS) begin
      fail($sformatf("out %0d tid %03h: source port out of range", o, t));
    end

    // A truncated packet whose good bytes end on a beat boundary may close
    // with an extra termination beat of tkeep zero, when its end came in a
    // cell of its own
    empty_end = item.error && item.bytes != 0 && item.bytes % 32 == 0;

    // A packet cut by a disable ends early with a termination beat: bytes
    // under a contiguous or empty tkeep, tlast and the error flag
    if (item.cut && last && user[0] === 1'b1 && (b < beats - 1 || keep !== last_keep(item.bytes)) &&
        !(b == beats - 1 && item.error && !empty_end)) begin
      if (keep != 0 && !keep_is_contiguous(keep)) begin
        fail($sformatf("out %0d tid %03h n %0d beat %0d: termination tkeep %h", o, t, item.index,
                       b, keep));
      end
      if (empty_cut_refused[source] && b == 0 && keep == 0) begin
        fail($sformatf("out %0d tid %03h n %0d: termination beat with no byte of the packet sent or in the residue",
                       o, t, item.index));
      end
      if (32 * b + keep_bytes(keep) >= item.bytes && !item.error) begin
        fail($sformatf("out %0d tid %03h n %0d: cut after all %0d bytes", o, t, item.index,
                       item.bytes));
      end
      for (int lane = 0; lane < 32; lane++) begin
        k = 32 * b + lane;
        if (keep[lane] && !data_reported[o][t] &&
            data[8*lane+:8] !== pattern_byte(source, item.index + index_offset, k)) begin
          data_reported[o][t] = 1'b1;
          fail($sformatf("out %0d tid %03h n %0d byte %0d of a cut packet: %h, expected %h", o,
                         t, item.index, k, data[8*lane+:8],
                         pattern_byte(source, item.index + index_offset, k)));
        end
      end
      in_packet[o][t] = 1'b0;
      outstanding--;
      packets_delivered++;
      error_packets_delivered++;
      bytes_delivered += 32 * b + keep_bytes(keep);
      port_packets[o]++;
      port_error_packets[o]++;
      port_cut_packets[o]++;
      source_cut_packets[source]++;
      if (mark_of[o][t]) marked_cut_packets++;
      port_bytes[o] += 32 * b + keep_bytes(keep);
      if (t[8]) begin
        port_mcast_packets[o]++;
        mcast_bytes += 32 * b + keep_bytes(keep);
      end else begin
        unicast_bytes += 32 * b + keep_bytes(keep);
      end
      last_packet_cycle = cycle;
      last_end_cycle    = cycle;
      last_end_index    = item.index;
      return;
    end

    // Past the beats of the cell in progress, a packet whose bytes were all
    // still in the residue may only appear as its own termination beat
    if (late_start) begin
      fail($sformatf("out %0d tid %03h n %0d: packet starts at cycle %0d on beat %0d taken since the output became inactive, after the %0d beats of the cell in progress (ACTIVE low from %0d, keep %h last %0b user %0b)",
                     o, t, item.index, cycle, stop_beats[o], STOP_BEATS, stop_cycle[o] - 1, keep,
                     last, user[0]));
    end

    // Form of the beat
    if (b < beats - 1) keep_expected = 32'hFFFF_FFFF;
    else if (item.bytes == 0 || b >= beats) keep_expected = 32'h0;
    else keep_expected = last_keep(item.bytes);
    if (last && b >= beats - 1) user_expected = item.error;
    else if (b == beats - 1 && !empty_end) user_expected = item.error;
    else user_expected = 1'b0;

    if (keep !== keep_expected) begin
      fail($sformatf("out %0d tid %03h n %0d beat %0d: tkeep %h, expected %h (%0d bytes)", o, t,
                     item.index, b, keep, keep_expected, item.bytes));
    end
    if (user[0] !== user_expected) begin
      fail($sformatf("out %0d tid %03h n %0d beat %0d: tuser[0] %0b, expected %0b", o, t,
                     item.index, b, user[0], user_expected));
    end

    // Bytes under tkeep
    for (int lane = 0; lane < 32; lane++) begin
      k = 32 * b + lane;
      if (keep_expected[lane] && k < item.bytes && !data_reported[o][t]) begin
        byte_expected = pattern_byte(source, item.index + index_offset, k);
        if (data[8*lane+:8] !== byte_expected) begin
          data_reported[o][t] = 1'b1;
          fail($sformatf("out %0d tid %03h n %0d byte %0d: %h, expected %h", o, t, item.index,
                         k, data[8*lane+:8], byte_expected));
        end
      end
    end

    // Packet end
    if (last) begin
      if (b != beats - 1 && !(empty_end && b == beats)) begin
        fail($sformatf("out %0d tid %03h n %0d: tlast on beat %0d of %0d", o, t, item.index, b,
                       beats));
      end
      in_packet[o][t] = 1'b0;
      outstanding--;
      packets_delivered++;
      bytes_delivered += item.bytes;
      port_packets[o]++;
      port_bytes[o] += item.bytes;
      if (item.error) begin
        error_packets_delivered++;
        port_error_packets[o]++;
      end else begin
        port_good_packets[o]++;
      end
      if (item.cut) port_cut_whole[o]++;
      last_end_cycle = cycle;
      last_end_index = item.index;
      if (t[8]) begin
        port_mcast_packets[o]++;
        mcast_bytes += item.bytes;
      end else begin
        unicast_bytes += item.bytes;
      end
      last_packet_cycle = cycle;
      if (cycle >= window_start && cycle < window_end) window_packets++;
    end else if (b == beats - 1 && empty_end) begin
      beat_index[o][t] = b + 1;
    end else if (b >= beats - 1) begin
      fail($sformatf("out %0d tid %03h n %0d: no tlast on beat %0d", o, t, item.index, b));
      in_packet[o][t] = 1'b0;
      discard[o][t]   = 1'b1;
      outstanding--;
    end else begin
      beat_index[o][t] = b + 1;
    end
  endtask

  // --------------------------------------------------------------------------
  // Marks
  // --------------------------------------------------------------------------
  // The first beat fixes the mark of the packet: it must agree with the
  // vectors, and with every other packet or copy whose first byte lies in
  // the same cell
  task automatic start_mark(input int unsigned o, input int unsigned t, input int unsigned source,
                            input expected_t item, input logic mark);
    int unsigned rule;
    string       key;
    mark_of[o][t] = mark;
    rule = item.mark_rule;
    if (item.index < mark_free_before[source]) rule = MARK_EITHER;
    if (rule == MARK_EITHER) either_packets++;
    if ($isunknown(mark)) begin
      fail($sformatf("out %0d tid %03h n %0d: tuser[1] unknown on the first beat", o, t,
                     item.index));
    end else if (rule == MARK_CLEAR && mark !== 1'b0) begin
      fail($sformatf("out %0d tid %03h n %0d: packet marked, the vectors expect no mark", o, t,
                     item.index));
    end else if (rule == MARK_SET && mark !== 1'b1) begin
      fail($sformatf("out %0d tid %03h n %0d: packet not marked, the vectors expect a mark", o, t,
                     item.index));
    end
    source_packets[source]++;
    flow_packets[source][o]++;
    if (mark === 1'b1) begin
      port_marked_packets[o]++;
      source_marked[source]++;
      flow_marked[source][o]++;
      if (t >= 256) marked_mcast_copies++;
    end else begin
      unmarked_packets++;
    end
    // Every copy of a multicast packet carries one mark
    if (t >= 256) begin
      key = $sformatf("%0d:%0d", t, item.index);
      if (!copy_mark.exists(key)) begin
        copy_mark[key] = mark;
      end else begin
        copy_checks++;
        if (copy_mark[key] !== mark)
          fail($sformatf("out %0d tid %03h n %0d: tuser[1] %b, another copy of the packet had %b",
                         o, t, item.index, mark, copy_mark[key]));
      end
    end

    // Packets whose first bytes share a cell carry its mark
    if (cells_unknown[source] || !first_cell[source].exists(item.index)) return;
    if (first_cell[source][item.index] < 0) return;
    key = $sformatf("%0d:%0d", source, first_cell[source][item.index]);
    if (mark === 1'b1 && !marked_cell.exists(key)) begin
      marked_cell[key] = 1'b1;
      source_marked_cells[source]++;
    end
    if (!cell_mark.exists(key)) begin
      cell_mark[key]  = mark;
      cell_index[key] = item.index;
    end else begin
      if (cell_index[key] != item.index) cell_checks++;
      if (cell_mark[key] !== mark)
        fail($sformatf("out %0d tid %03h n %0d: tuser[1] %b, packet n %0d that starts in cell %0d of input %0d had %b (first beats taken at cycles %0d and %0d)",
                       o, t, item.index, mark, cell_index[key], first_cell[source][item.index],
                       source, cell_mark[key], first_accept[source][item.index],
                       first_accept[source][cell_index[key]]));
    end
  endtask

  function automatic void note_first_beat(input int unsigned source, input int unsigned index,
                                          input longint when);
    first_accept[source][index] = when;
  endfunction

  // Cell of the first byte of a packet, -1 when the packing is not known
  function automatic void note_first_cell(input int unsigned source, input int unsigned index,
                                          input longint number);
    first_cell[source][index] = number;
  endfunction

  function automatic int unsigned keep_bytes(input logic [31:0] keep);
    int unsigned count;
    count = 0;
    for (int lane = 0; lane < 32; lane++) count += keep[lane];
    return count;
  endfunction

  // tuser[1] is 0 while tvalid is 0
  logic rst_q = 1'b0;

  always @(posedge clk) begin
    if (rst_n && rst_q) begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        if (tvalid[o] === 1'b0 && tuser[o][1] !== 1'b0)
          fail($sformatf("out %0d: tuser[1] %b while tvalid is 0", o, tuser[o][1]));
      end
    end
    rst_q <= rst_n;
  end

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        if (tvalid[o] && tready[o]) begin
          if (cycle >= stop_cycle[o]) stop_beats[o]++;
          if (first_beat_cycle < 0) first_beat_cycle = cycle;
          if (cycle >= window_start && cycle < window_end) begin
            window_bytes += keep_bytes(tkeep[o]);
            window_port_bytes[o] += keep_bytes(tkeep[o]);
            if (tid[o][8]) window_mcast_bytes += keep_bytes(tkeep[o]);
          end
          check_beat(o, tdata[o], tkeep[o], tlast[o], tid[o], tuser[o]);
        end
      end
    end
  end

  // Required packets left and open packets of every output
  function automatic void print_outstanding();
    int unsigned left;
    int unsigned open;
    for (int o = 0; o < NUM_PORTS; o++) begin
      left = 0;
      open = 0;
      for (int t = 0; t < NUM_TIDS; t++) begin
        open += in_packet[o][t];
        foreach (expected[o][t][k]) left += !expected[o][t][k].optional && !expected[o][t][k].cut;
        if (expected[o][t].size() != 0 && !expected[o][t][0].optional && !expected[o][t][0].cut)
          $display("scoreboard: out %0d tid %03h waits for n %0d (%0d bytes), %0d left", o, t,
                   expected[o][t][0].index, expected[o][t][0].bytes, expected[o][t].size());
      end
      if (left + open != 0)
        $display("scoreboard: out %0d has %0d packets to come and %0d open", o, left, open);
    end
  endfunction

  // Cut copies that never arrived, skipped or still queued at the end
  function automatic longint cut_absent(input int o);
    longint count;
    count = port_cut_absent[o];
    for (int t = 0; t < NUM_TIDS; t++) foreach (expected[o][t][k]) count += expected[o][t][k].cut;
    return count;
  endfunction

  // Packets of the source open at every output
  function automatic int unsigned open_packets(input int unsigned source);
    int unsigned count;
    count = 0;
    for (int o = 0; o < NUM_PORTS; o++)
      for (int t = 0; t < NUM_TIDS; t++) count += (in_packet[o][t] && t % 64 == source);
    return count;
  endfunction

  // True when an output holds an open packet of the source, or of any source
  function automatic bit source_open(input int source, input int output_port);
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (output_port >= 0 && o != output_port) continue;
      for (int t = 0; t < NUM_TIDS; t++) begin
        if (in_packet[o][t] && (source < 0 || t % 64 == source)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // End of run
  // --------------------------------------------------------------------------
  task automatic report_missing();
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int t = 0; t < NUM_TIDS; t++) begin
        if (in_packet[o][t]) begin
          fail($sformatf("out %0d tid %03h n %0d: packet not finished (beat %0d)", o, t,
                         current[o][t].index, beat_index[o][t]));
        end
        foreach (expected[o][t][k]) begin
          if (!expected[o][t][k].optional && !expected[o][t][k].cut) begin
            fail($sformatf("out %0d tid %03h: packet n %0d missing, %0d entries left", o, t,
                           expected[o][t][k].index, expected[o][t].size()));
            break;
          end
        end
      end
    end
  endtask

endmodule
