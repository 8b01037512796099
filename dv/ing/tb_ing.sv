// ============================================================================
// tb_ing.sv : random packet testbench of the ingress segmenter
// ============================================================================

module tb_ing
  import mps_pkg::*;
#(
  parameter int NUM_PORTS = 16
);

  // --------------------------------------------------------------------------
  // Build
  // --------------------------------------------------------------------------
  localparam int                PORT_W    = $clog2(NUM_PORTS);
  localparam logic [PORT_W-1:0] PORT_ID   = PORT_W'(5);
  localparam int                UNICAST_KEYS = MAX_PORTS * NUM_CLASSES;
  localparam int                NUM_KEYS     = 2 * UNICAST_KEYS;

  // --------------------------------------------------------------------------
  // Run settings
  // --------------------------------------------------------------------------
  int unsigned seed;
  int          num_packets;
  int          ready_mode;
  int          timeout_setting;
  int          timeout_min;
  int          timeout_max;
  bit          timeout_writes;
  int          long_percent;
  int          error_percent;
  int          reset_at;
  bit          reset_due = 1'b0;
  int          mcast_percent;
  int          error_gap_percent;
  int          group_write_percent;
  bit          expect_error_ends;
  bit          expect_seals;
  bit          expect_disables;
  bit          expect_first_offer;
  bit          check_close;
  int          disable_percent;
  int          disable_permille;
  bit          verbose;
  longint      max_cycles;

  // --------------------------------------------------------------------------
  // Clock, reset and slot timer
  // --------------------------------------------------------------------------
  logic         clk;
  logic         rst_n;
  longint       cycle;

  mps_slot_if                           slot ();
  mps_cfg_if #(.NUM_PORTS(NUM_PORTS))   cfg ();
  mps_cell_if                           cell_bus ();
  mps_stat_if                           stat ();
  mps_port_if #(.NUM_PORTS(NUM_PORTS)) port_state ();

  logic                  s_axis_tvalid;
  logic                  s_axis_tready;
  logic [BEAT_W-1:0]     s_axis_tdata;
  logic [KEEP_W-1:0]     s_axis_tkeep;
  logic                  s_axis_tlast;
  logic [TUSER_IN_W-1:0] s_axis_tuser;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot.phase <= '0;
      slot.slot  <= '0;
    end else begin
      slot.phase <= slot.phase + 1'b1;
      if (slot.phase == 3'd7) begin
        slot.slot <= slot.slot + 1'b1;
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  assign cfg.class_weight     = '0;
  assign cfg.weight_mode      = WEIGHT_QUEUE_LENGTH;
  assign cfg.age_threshold    = '0;
  assign cfg.age_boost        = '0;
  assign cfg.mc_age_threshold = '0;
  assign cfg.rnd_seed         = '0;
  assign cfg.search_seed      = '0;
  assign cfg.seed_load        = 1'b0;

  logic [NUM_GROUPS-1:0][NUM_PORTS-1:0] group_table;
  assign cfg.group_mask = group_table;

  mps_ing #(
    .NUM_PORTS (NUM_PORTS)
  ) u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .slot          (slot),
    .cfg           (cfg),
    .port_id       (PORT_ID),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tdata  (s_axis_tdata),
    .s_axis_tkeep  (s_axis_tkeep),
    .s_axis_tlast  (s_axis_tlast),
    .s_axis_tuser  (s_axis_tuser),
    .cell_out      (cell_bus),
    .stat          (stat),
    .port          (port_state)
  );

  // --------------------------------------------------------------------------
  // Reference state
  // --------------------------------------------------------------------------
  // Every accepted byte is queued under its flow key with its packet marks.
  // Cells leaving the unit are matched against the front of their key's queue.
  typedef struct {
    logic [7:0] data;
    bit         start;
    bit         last;
    bit         error;
    int         packet;
    longint     accept_cycle;
    longint     error_cycle;
  } ref_byte_t;

  ref_byte_t   expected [NUM_KEYS][$];
  longint      pushed [NUM_KEYS];
  longint      consumed [NUM_KEYS];
  int          pending_error_ends [NUM_KEYS];
  int          packet_key [$];
  int          errors;
  int          cells_checked;
  int          timeout_closes;
  int          key_closes;
  int          full_closes;
  int          end_closes;
  int          unmarked_truncations;
  int          truncations;
  int          error_end_cells;
  int          seal_closes;
  int          multicast_cells;

  // Input disable events and reference state
  bit          input_on;
  bit          flush_pending;
  longint      disable_cycle;
  int          disables_mid_packet;
  int          disables_between;
  int          enables_mid_packet;
  int          flushed_bytes;
  int          offers_withdrawn;

  // Counts of the reference and of the unit
  int          exp_rx;
  int          exp_dest;
  int          exp_format;
  int          exp_disabled;
  int          exp_group;
  int          exp_multicast;
  longint      exp_bytes;
  int          got_rx;
  int          got_dest;
  int          got_format;
  int          got_disabled;
  int          got_group;
  int          got_multicast;
  longint      got_bytes;

  // Input packet state of the reference
  bit          ref_in_packet;
  bit          ref_discard;
  bit          ref_mcast;
  int          ref_key;
  int          ref_packet;
  longint      ref_last_global;

  function automatic int flow_key(input bit mcast, input int dest, input int cls);
    return (mcast ? UNICAST_KEYS : 0) + dest * NUM_CLASSES + cls;
  endfunction

  function automatic int effective_timeout();
    return (cfg.pack_timeout == '0) ? 1 : int'(cfg.pack_timeout);
  endfunction

  // PACK_TIMEOUT in force from each write on, a value of 0 taken as 1
  longint      timeout_since [$];
  int          timeout_value [$];
  longint      first_beat_cycle;
  int          low_writes;
  int          raise_writes;
  int          cut_writes;
  int          beats_before_close;
  int          beats_at_close;
  longint      last_transfer;

  task automatic write_timeout(input int value);
    cfg.pack_timeout = TIMEOUT_W'(value);
    timeout_since.push_back(cycle);
    timeout_value.push_back((value == 0) ? 1 : value);
  endtask

  function automatic int timeout_in(input longint at);
    int index;
    index = timeout_since.size() - 1;
    while (index > 0 && timeout_since[index] > at) begin
      index--;
    end
    return timeout_value[index];
  endfunction

  // Cycle in which section 4.2 closes a cell whose first byte was taken in
  // cycle start: the first in which the count, 1 in the cycle after start, has
  // reached PACK_TIMEOUT as it was in the cycle before. The result is -1 when
  // that cycle lies after last.
  function automatic longint timeout_close(input longint start, input longint last);
    int index;
    index = timeout_since.size() - 1;
    while (index > 0 && timeout_since[index] > start) begin
      index--;
    end
    for (longint at = start + 1; at <= last; at++) begin
      while (index + 1 < timeout_since.size() && timeout_since[index+1] <= at - 1) begin
        index++;
      end
      if (at - start >= longint'(timeout_value[index])) begin
        return at;
      end
    end
    return -1;
  endfunction

  function automatic bit keep_is_full(input logic [KEEP_W-1:0] keep);
    return keep == '1;
  endfunction

  function automatic bit keep_is_last(input logic [KEEP_W-1:0] keep);
    for (int m = 1; m <= KEEP_W; m++) begin
      if (keep == KEEP_W'((64'd1 << m) - 1)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int keep_count(input logic [KEEP_W-1:0] keep);
    int count;
    count = 0;
    for (int lane = 0; lane < KEEP_W; lane++) begin
      count += int'(keep[lane]);
    end
    return count;
  endfunction

  // --------------------------------------------------------------------------
  // Reference input side, called once per accepted beat
  // --------------------------------------------------------------------------
  task automatic model_beat(input logic [BEAT_W-1:0] data, input logic [KEEP_W-1:0] keep,
                            input logic last, input logic [TUSER_IN_W-1:0] user);
    bit        bad;
    int        dest;
    int        count;
    ref_byte_t entry;
    longint    index;

    bad = last ? !keep_is_last(keep) : !keep_is_full(keep);

    if (!input_on) begin
      // Section 3.1 order of causes, with the inactive input last
      if (!ref_in_packet) begin
        dest = int'(user[5:0]);
        if (bad) begin
          exp_format++;
        end else if (user[8] && group_table[dest] == '0) begin
          exp_group++;
        end else if (!user[8] && dest >= NUM_PORTS) begin
          exp_dest++;
        end else begin
          exp_disabled++;
        end
      end
      ref_discard = 1'b1;
    end else if (!ref_in_packet) begin
      dest = int'(user[5:0]);
      ref_discard = 1'b1;
      if (bad) begin
        exp_format++;
      end else if (user[8] && group_table[dest] == '0) begin
        exp_group++;
      end else if (!user[8] && dest >= NUM_PORTS) begin
        exp_dest++;
      end else if (!user[8] && !cfg.output_enable[dest]) begin
        exp_disabled++;
      end else begin
        ref_discard = 1'b0;
        ref_mcast   = user[8];
        ref_key     = flow_key(user[8], dest, int'(user[7:6]));
        ref_packet  = packet_key.size();
        packet_key.push_back(ref_key);
      end
      if (!ref_discard) begin
        first_beat_cycle = cycle;
        count = keep_count(keep);
        exp_bytes += count;
        for (int lane = 0; lane < count; lane++) begin
          entry.data         = data[8*lane+:8];
          entry.start        = (lane == 0);
          entry.last         = last && (lane == count - 1);
          entry.error        = 1'b0;
          entry.packet       = ref_packet;
          entry.accept_cycle = cycle;
          entry.error_cycle  = 0;
          expected[ref_key].push_back(entry);
          pushed[ref_key]++;
        end
        ref_last_global = pushed[ref_key] - 1;
        if (last) begin
          exp_rx++;
          exp_multicast += int'(ref_mcast);
        end
      end
    end else if (!ref_discard) begin
      if (bad) begin
        exp_format++;
        truncations++;
        ref_discard = 1'b1;
        index = ref_last_global - consumed[ref_key];
        if (index >= 0) begin
          expected[ref_key][index].last        = 1'b1;
          expected[ref_key][index].error       = 1'b1;
          expected[ref_key][index].error_cycle = cycle;
        end else if (index != -1) begin
          $error("truncated packet end lies before the last cell of its key");
          errors++;
        end else begin
          // The last good byte has left in a cell closed before the error beat
          unmarked_truncations++;
          pending_error_ends[ref_key]++;
        end
      end else begin
        count = keep_count(keep);
        exp_bytes += count;
        for (int lane = 0; lane < count; lane++) begin
          entry.data         = data[8*lane+:8];
          entry.start        = 1'b0;
          entry.last         = last && (lane == count - 1);
          entry.error        = 1'b0;
          entry.packet       = ref_packet;
          entry.accept_cycle = cycle;
          entry.error_cycle  = 0;
          expected[ref_key].push_back(entry);
          pushed[ref_key]++;
        end
        ref_last_global = pushed[ref_key] - 1;
        if (last) begin
          exp_rx++;
          exp_multicast += int'(ref_mcast);
        end
      end
    end

    ref_in_packet = !last;
    if (last) begin
      ref_discard = 1'b0;
    end
  endtask

  // --------------------------------------------------------------------------
  // Reference output side, called once per cell
  // --------------------------------------------------------------------------
  task automatic check_cell(input logic [BEATS_PER_CELL-1:0][BEAT_W-1:0] beats,
                            input longint transfer_cycle);
    cell_header_t header;
    logic [CELL_BYTES-1:0][7:0] bytes;
    int key;
    int count;
    int ends;
    int end_index;
    bit justified;
    bit mcast;
    ref_byte_t last_byte;
    ref_byte_t first_byte;
    longint    closes;
    longint    transfer_before;
    bit        by_timeout;

    transfer_before = last_transfer;
    last_transfer   = transfer_cycle;
    bytes  = beats;
    header = cell_header_t'(beats[0][HEADER_W-1:0]);
    count  = int'(header.byte_count);
    ends   = int'(header.end_count);
    cells_checked++;

    // Header format
    mcast = header.cell_type == CELL_MULTICAST;
    if ((header.cell_type != CELL_UNICAST && !mcast) || header.source != PORT_FIELD_W'(PORT_ID) ||
        header.reserved_low != '0 || header.reserved_end != 1'b0 || header.reserved_high != '0) begin
      $error("cell %0d: bad type, source or reserved field %h", cells_checked, beats[0][HEADER_W-1:0]);
      errors++;
    end
    if (count > PAYLOAD_BYTES || ends > MAX_ENDS || header.dest >= (mcast ? NUM_GROUPS : NUM_PORTS)) begin
      $error("cell %0d: byte count %0d, end count %0d, dest %0d", cells_checked, count, ends, header.dest);
      errors++;
      return;
    end
    key = flow_key(mcast, int'(header.dest), int'(header.cls));
    multicast_cells += int'(mcast);

    // Error end cell of a packet whose last good byte left before the error
    if (pending_error_ends[key] > 0) begin
      if (count != 0 || !header.cont || ends != 1 || header.end_error != 4'b0001 ||
          header.end_offset != '0) begin
        $error("cell %0d: key %0d expected an error end cell, header %h", cells_checked, key,
               beats[0][HEADER_W-1:0]);
        errors++;
      end
      for (int p = 0; p < PAYLOAD_BYTES; p++) begin
        if (bytes[HEADER_BYTES+p] != 8'h00) begin
          $error("cell %0d: error end cell payload byte %0d is %h", cells_checked, p, bytes[HEADER_BYTES+p]);
          errors++;
          break;
        end
      end
      pending_error_ends[key]--;
      error_end_cells++;
      return;
    end
    if (count == 0) begin
      $error("cell %0d: key %0d has byte count 0 with no error end due", cells_checked, key);
      errors++;
      return;
    end
    for (int e = 0; e < MAX_ENDS; e++) begin
      if (e < ends) begin
        if (int'(header.end_offset[e]) >= count || (e > 0 && header.end_offset[e] <= header.end_offset[e-1])) begin
          $error("cell %0d: end offset %0d of %0d out of order", cells_checked, header.end_offset[e], e);
          errors++;
        end
      end else if (header.end_offset[e] != '0 || header.end_error[e] != 1'b0) begin
        $error("cell %0d: unused end entry %0d not zero", cells_checked, e);
        errors++;
      end
    end
    for (int p = count; p < PAYLOAD_BYTES; p++) begin
      if (bytes[HEADER_BYTES+p] != 8'h00) begin
        $error("cell %0d: payload byte %0d past the count is %h", cells_checked, p, bytes[HEADER_BYTES+p]);
        errors++;
        break;
      end
    end

    if (verbose) begin
      $display("[%0d] cell %0d key %0d cont %0d count %0d ends %0d off %h err %b queue %0d", transfer_cycle,
               cells_checked, key, header.cont, count, ends, header.end_offset, header.end_error,
               expected[key].size());
    end
    if (expected[key].size() < count) begin
      $error("cell %0d: key %0d carries %0d bytes, %0d expected", cells_checked, key, count, expected[key].size());
      errors++;
      return;
    end

    // Bytes, cont and packet ends
    first_byte = expected[key][0];
    if (header.cont != !first_byte.start) begin
      $error("cell %0d: cont %0d, expected %0d", cells_checked, header.cont, !first_byte.start);
      errors++;
    end
    end_index = 0;
    for (int p = 0; p < count; p++) begin
      ref_byte_t item;
      item = expected[key][p];
      if (bytes[HEADER_BYTES+p] != item.data) begin
        $error("cell %0d: key %0d payload byte %0d is %h, expected %h", cells_checked, key, p,
               bytes[HEADER_BYTES+p], item.data);
        errors++;
        break;
      end
      if (item.last) begin
        if (end_index < ends && int'(header.end_offset[end_index]) == p) begin
          if (header.end_error[end_index] != item.error) begin
            $error("cell %0d: end %0d error bit %0d, expected %0d", cells_checked, end_index,
                   header.end_error[end_index], item.error);
            errors++;
          end
          end_index++;
        end else if (item.error && p == count - 1 &&
                     timeout_close(first_byte.accept_cycle + 1, item.error_cycle) >= 0) begin
          // Closed by the timeout before the error beat came, so an error end
          // cell must follow
          unmarked_truncations++;
          pending_error_ends[key]++;
        end else begin
          $error("cell %0d: packet end at payload byte %0d missing", cells_checked, p);
          errors++;
        end
      end else if (end_index < ends && int'(header.end_offset[end_index]) == p) begin
        $error("cell %0d: unexpected packet end at payload byte %0d", cells_checked, p);
        errors++;
        end_index++;
      end
    end
    if (end_index != ends) begin
      $error("cell %0d: %0d ends found, header has %0d", cells_checked, end_index, ends);
      errors++;
    end

    // A multicast cell that continues a packet ends at that packet's end
    if (mcast && header.cont && ends > 0 && (ends != 1 || int'(header.end_offset[0]) != count - 1)) begin
      $error("cell %0d: multicast cell with cont holds %0d ends, first at %0d of %0d bytes", cells_checked, ends,
             header.end_offset[0], count);
      errors++;
    end

    // Close rule
    last_byte  = expected[key][count-1];
    closes     = timeout_close(first_byte.accept_cycle + 1, transfer_cycle);
    justified  = 1'b0;
    by_timeout = 1'b0;
    if (mcast && header.cont && ends == 1 && int'(header.end_offset[0]) == count - 1) begin
      justified = 1'b1;
      seal_closes++;
    end else if (count == PAYLOAD_BYTES) begin
      justified = 1'b1;
      full_closes++;
    end else if (ends == MAX_ENDS) begin
      justified = int'(header.end_offset[MAX_ENDS-1]) == count - 1;
      end_closes++;
    end else if (last_byte.last && packet_key.size() > last_byte.packet + 1 &&
                 packet_key[last_byte.packet+1] != key) begin
      justified = 1'b1;
      key_closes++;
    end else if (closes >= 0) begin
      justified  = 1'b1;
      by_timeout = 1'b1;
      timeout_closes++;
    end
    if (!justified) begin
      $error("cell %0d: closed with %0d bytes and %0d ends by no rule (first byte cycle %0d, sent %0d)",
             cells_checked, count, ends, first_byte.accept_cycle, transfer_cycle);
      errors++;
    end

    // Exact timeout close. Runs that check it keep the FIFO from filling, so
    // every byte is taken from the input register in the cycle after its
    // handshake on the port.
    if (check_close && closes >= 0) begin
      if (last_byte.accept_cycle + 1 >= closes) begin
        $error("cell %0d: holds a byte taken in cycle %0d, at or after its timeout close in cycle %0d",
               cells_checked, last_byte.accept_cycle + 1, closes);
        errors++;
      end
      if (by_timeout) begin
        if (expected[key].size() > count && expected[key][count].accept_cycle + 1 < closes) begin
          $error("cell %0d: closed before the byte taken in cycle %0d, its timeout close is in cycle %0d",
                 cells_checked, expected[key][count].accept_cycle + 1, closes);
          errors++;
        end
        // With ready high, a closed cell is handed over within two slots of
        // its close or of the handshake of the cell ahead of it.
        if (ready_mode == 0 &&
            transfer_cycle > ((closes > transfer_before) ? closes : transfer_before) + 2 * SLOT_CYCLES) begin
          $error("cell %0d: handed over in cycle %0d, its timeout close is in cycle %0d", cells_checked,
                 transfer_cycle, closes);
          errors++;
        end
        beats_before_close += int'(last_byte.accept_cycle + 2 == closes);
        beats_at_close += int'(expected[key].size() > count && expected[key][count].accept_cycle + 1 == closes);
      end
    end

    for (int p = 0; p < count; p++) begin
      void'(expected[key].pop_front());
    end
    consumed[key] += count;
  endtask

  // --------------------------------------------------------------------------
  // Cell side: random ready and capture
  // --------------------------------------------------------------------------
  logic [BEATS_PER_CELL-1:0][BEAT_W-1:0] capture;
  int      capture_beat;
  longint  capture_cycle;
  int      stall_left;

  initial begin
    cell_bus.ready = 1'b0;
    capture_beat   = -1;
    stall_left     = 0;
  end

  always @(negedge clk) begin
    // Ready of this cycle, sampled at the next rising edge
    case (ready_mode)
      0: cell_bus.ready = 1'b1;
      1: cell_bus.ready = ($urandom_range(99) < 70);
      default: begin
        if (stall_left > 0) begin
          stall_left--;
          cell_bus.ready = 1'b0;
        end else if ($urandom_range(99) < 3) begin
          stall_left     = $urandom_range(200, 10);
          cell_bus.ready = 1'b0;
        end else begin
          cell_bus.ready = 1'b1;
        end
      end
    endcase

    if (rst_n) begin
      if (capture_beat >= 0) begin
        capture[capture_beat] = cell_bus.data;
        capture_beat++;
        if (capture_beat == BEATS_PER_CELL) begin
          check_cell(capture, capture_cycle);
          capture_beat = -1;
          if (flush_pending) begin
            flush_reference();
          end
        end
      end
      if (cell_bus.valid && !input_on) begin
        $error("cell offered while the input is inactive");
        errors++;
      end
      if (cell_bus.valid && cell_bus.ready && slot.phase == PHASE_CELL_START) begin
        capture[0]    = cell_bus.data;
        capture_beat  = 1;
        capture_cycle = cycle;
      end
      if (slot.phase != PHASE_CELL_START && cell_bus.valid) begin
        $error("cell valid outside phase 0");
        errors++;
      end
    end else begin
      capture_beat = -1;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      got_rx        += int'(stat.rx_packet);
      got_dest      += int'(stat.drop_dest);
      got_format    += int'(stat.drop_format);
      got_disabled  += int'(stat.drop_disabled);
      got_group     += int'(stat.drop_group);
      got_multicast += int'(stat.rx_multicast);
      got_bytes     += longint'(stat.rx_bytes);
      if (stat.rx_bytes > STAT_BYTES_W'(BEAT_BYTES)) begin
        $error("rx_bytes of %0d in one cycle", stat.rx_bytes);
        errors++;
      end
      if (input_on && port_state.ing_quiet) begin
        $error("ing_quiet high while the input is active");
        errors++;
      end
      if (!input_on && cycle > disable_cycle && !s_axis_tready) begin
        $error("s_axis_tready low while the input is inactive");
        errors++;
      end
    end
  end

  // Reset and the first cycle after it: tready stays low, and a beat offered
  // then waits for the next cycle (interface specification, section 10.4)
  logic rst_before = 1'b0;
  int   first_offers = 0;
  int   resets_ended = 0;

  always @(posedge clk) begin
    if (!rst_n && s_axis_tready) begin
      $error("s_axis_tready high in reset");
      errors++;
    end
    if (rst_n && !rst_before) begin
      resets_ended++;
      if (s_axis_tready) begin
        $error("s_axis_tready high in the first cycle after reset");
        errors++;
      end
      first_offers += int'(s_axis_tvalid);
    end
    rst_before = rst_n;
  end

  always @(posedge clk) begin
    if (rst_n && !input_on && cell_bus.valid) begin
      $error("cell valid at a clock edge while the input is inactive");
      errors++;
    end
  end

  // --------------------------------------------------------------------------
  // Input disable and enable
  // --------------------------------------------------------------------------
  // The enable changes only once the segmenter has taken every beat, and in
  // a cycle other than phase 0, so the reference knows which beats and cells
  // saw it. Every byte not yet handed over in a cell is then lost.
  function automatic void flush_reference();
    for (int k = 0; k < NUM_KEYS; k++) begin
      flushed_bytes += expected[k].size();
      consumed[k] += expected[k].size();
      expected[k].delete();
      pending_error_ends[k] = 0;
    end
    flush_pending = 1'b0;
  endfunction

  task automatic toggle_input();
    int waited;
    bit offer_met;
    wait_input_drained();

    // Some disables meet a cell offered in phase 0. They change the enable
    // just after the negative edge, once the capture has started, and the
    // capture is withdrawn because the cell must not be handed over.
    offer_met = 1'b0;
    if (input_on && $urandom_range(1) == 1) begin
      for (int wait_cycle = 0; wait_cycle < 8 && !offer_met; wait_cycle++) begin
        if (slot.phase == PHASE_CELL_START && cell_bus.valid && cell_bus.ready) begin
          offer_met = 1'b1;
        end else begin
          @(negedge clk);
        end
      end
    end
    if (offer_met) begin
      #1;
      capture_beat = -1;
      offers_withdrawn++;
    end else begin
      while (slot.phase == PHASE_CELL_START) begin
        @(negedge clk);
      end
    end
    if (input_on) begin
      cfg.input_enable[PORT_ID] = 1'b0;
      input_on      = 1'b0;
      disable_cycle = cycle;
      if (ref_in_packet && !ref_discard) begin
        exp_disabled++;
        disables_mid_packet++;
      end else if (!ref_in_packet) begin
        disables_between++;
      end
      ref_discard = ref_discard || ref_in_packet;
      if (capture_beat >= 0) begin
        flush_pending = 1'b1;
      end else begin
        flush_reference();
      end
    end else begin
      // The enable waits for the disable sequence, of which ing_quiet is part
      waited = 0;
      while (!port_state.ing_quiet) begin
        @(negedge clk);
        waited++;
        if (waited > 16) begin
          $error("ing_quiet not high %0d cycles after the disable", cycle - disable_cycle);
          errors++;
          break;
        end
      end
      while (slot.phase == PHASE_CELL_START) begin
        @(negedge clk);
      end
      cfg.input_enable[PORT_ID] = 1'b1;
      input_on = 1'b1;
      enables_mid_packet += int'(ref_in_packet);
    end
  endtask

  // --------------------------------------------------------------------------
  // Input driver
  // --------------------------------------------------------------------------
  int key_pool_dest [6];
  int key_pool_cls [6];
  bit key_pool_mcast [6];

  task automatic idle_input();
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = {8{$urandom()}};
    s_axis_tkeep  = $urandom();
    s_axis_tlast  = $urandom_range(1);
    s_axis_tuser  = $urandom();
  endtask

  // Drive one beat from a negative edge and return at the negative edge after
  // its acceptance, feeding the reference with it.
  task automatic send_beat(input logic [BEAT_W-1:0] data, input logic [KEEP_W-1:0] keep,
                           input logic last, input logic [TUSER_IN_W-1:0] user);
    // A reset that is due starts a cycle ahead of this beat, which is then
    // offered while tready is low and in the first cycle after the reset,
    // whatever the random sequence of the simulator
    if (reset_due) begin
      rst_n = 1'b0;
      @(negedge clk);
    end

    s_axis_tvalid = 1'b1;
    s_axis_tdata  = data;
    s_axis_tkeep  = keep;
    s_axis_tlast  = last;
    s_axis_tuser  = user;
    if (reset_due) begin
      apply_reset();
      reset_due = 1'b0;
    end

    while (!s_axis_tready) begin
      @(negedge clk);
    end
    if (verbose) begin
      $display("[%0d] beat keep %h last %0d user %h", cycle, keep, last, user);
    end
    model_beat(data, keep, last, user);
    @(negedge clk);
    idle_input();
  endtask

  task automatic send_packet(input int length, input logic [TUSER_IN_W-1:0] user,
                             input int error_beat, input bit inner_gaps);
    int beats;
    int bytes_left;
    logic [BEAT_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic [TUSER_IN_W-1:0] beat_user;

    beats      = (length + BEAT_BYTES - 1) / BEAT_BYTES;
    bytes_left = length;
    for (int b = 0; b < beats; b++) begin
      for (int word = 0; word < BEAT_W / 32; word++) begin
        data[32*word+:32] = $urandom();
      end
      if (bytes_left >= BEAT_BYTES) begin
        keep = '1;
      end else begin
        keep = KEEP_W'((64'd1 << bytes_left) - 1);
      end
      if (b == error_beat && b > 0 && $urandom_range(99) < error_gap_percent) begin
        // Let the timeout close the cell ahead of the error beat
        repeat (2 * effective_timeout() + 24) @(negedge clk);
      end
      if (b == error_beat) begin
        case ($urandom_range(2))
          0: keep = keep & ~(KEEP_W'(1) << $urandom_range(KEEP_W - 1));
          1: keep = keep | (KEEP_W'(1) << $urandom_range(KEEP_W - 1)) | 32'h8000_0000;
          default: keep = '0;
        endcase
        if (keep == '1 && b != beats - 1) begin
          keep = 32'h7fff_ffff;
        end
      end
      if ($urandom_range(999) < disable_permille) begin
        toggle_input();
      end
      beat_user = (b == 0) ? user : TUSER_IN_W'($urandom());
      send_beat(data, keep, b == beats - 1, beat_user);
      bytes_left -= BEAT_BYTES;
      if (inner_gaps && $urandom_range(99) < 10) begin
        repeat ($urandom_range(3 * effective_timeout() / 2 + 2, 1)) @(negedge clk);
      end
    end
  endtask

  function automatic logic [NUM_PORTS-1:0] random_group();
    logic [NUM_PORTS-1:0] members;
    case ($urandom_range(3))
      0:       members = '0;
      1:       members = NUM_PORTS'(1) << $urandom_range(NUM_PORTS - 1);
      default: members = NUM_PORTS'({$urandom(), $urandom()});
    endcase
    return members;
  endfunction

  task automatic wait_input_drained();
    while (u_dut.in_valid) begin
      @(negedge clk);
    end
  endtask

  task automatic run_traffic();
    int key_slot;
    int length;
    int error_beat;
    int dest;
    logic [TUSER_IN_W-1:0] user;

    for (int k = 0; k < 6; k++) begin
      key_pool_mcast[k] = $urandom_range(99) < mcast_percent;
      key_pool_dest[k]  = key_pool_mcast[k] ? $urandom_range(NUM_GROUPS - 1) : $urandom_range(NUM_PORTS - 1);
      key_pool_cls[k]   = $urandom_range(NUM_CLASSES - 1);
    end
    key_slot = 0;

    for (int n = 0; n < num_packets; n++) begin
      // Runs of equal keys
      if ($urandom_range(99) < 35) begin
        key_slot = $urandom_range(5);
      end
      dest = key_pool_dest[key_slot];
      user = {key_pool_mcast[key_slot], 2'(key_pool_cls[key_slot]), 6'(dest)};
      case ($urandom_range(99))
        0, 1:    user[8] = 1'b1;
        2, 3: begin
          user[8]   = 1'b0;
          user[5:0] = 6'($urandom_range(63, NUM_PORTS));
        end
        default: ;
      endcase

      if ($urandom_range(99) < long_percent) begin
        length = $urandom_range(9216, 601);
      end else if ($urandom_range(99) < 30) begin
        length = $urandom_range(64, 1);
      end else begin
        length = $urandom_range(600, 1);
      end
      error_beat = -1;
      if ($urandom_range(99) < error_percent) begin
        error_beat = $urandom_range((length + BEAT_BYTES - 1) / BEAT_BYTES - 1);
      end

      send_packet(length, user, error_beat, $urandom_range(99) < 10);

      // Gap between packets
      case ($urandom_range(9))
        0, 1, 2, 3, 4: ;
        5, 6, 7: repeat ($urandom_range(8, 1)) @(negedge clk);
        8: repeat ($urandom_range(40, 1)) @(negedge clk);
        default: repeat ($urandom_range(2 * effective_timeout() + 4, 1)) @(negedge clk);
      endcase

      if ($urandom_range(99) < disable_percent) begin
        toggle_input();
      end

      // Occasional enable change and group write, once the segmenter has taken
      // every beat so that the next first beat is the first to see them
      if ($urandom_range(99) < 2) begin
        wait_input_drained();
        cfg.output_enable = ~(NUM_PORTS'($urandom_range(1)) << $urandom_range(NUM_PORTS - 1));
      end
      if ($urandom_range(99) < group_write_percent) begin
        wait_input_drained();
        group_table[$urandom_range(NUM_GROUPS - 1)] = random_group();
      end
    end
    if (!input_on) begin
      toggle_input();
    end
  endtask

  // --------------------------------------------------------------------------
  // PACK_TIMEOUT writes while a cell is open
  // --------------------------------------------------------------------------
  // One short unicast packet opens a cell, and PACK_TIMEOUT is written 20 to
  // 90 cycles after its first beat: below the age of the cell, above its old
  // value, or between the two. A single-beat packet of the same key may
  // follow, taken in the cycle before the close, in the close cycle or after
  // it. PACK_TIMEOUT returns to its range once every cell has left.
  task automatic send_follow(input logic [TUSER_IN_W-1:0] user);
    send_packet($urandom_range(BEAT_BYTES, 1), user, -1, 1'b0);
  endtask

  task automatic run_timeout_writes();
    int                    dest;
    int                    old_value;
    int                    new_value;
    int                    follow;
    int                    choice;
    longint                start;
    longint                write_cycle;
    longint                predicted;
    logic [TUSER_IN_W-1:0] user;

    for (int n = 0; n < num_packets; n++) begin
      do begin
        dest = $urandom_range(NUM_PORTS - 1);
      end while (!cfg.output_enable[dest]);
      user = {1'b0, 2'($urandom_range(NUM_CLASSES - 1)), 6'(dest)};
      send_packet($urandom_range(100, 1), user, -1, 1'b0);
      start       = first_beat_cycle + 1;
      write_cycle = first_beat_cycle + longint'($urandom_range(90, 20));
      old_value   = timeout_in(cycle);
      choice      = $urandom_range(99);
      follow      = $urandom_range(3);

      if (choice < 55) begin
        new_value = $urandom_range(19, 0);
        low_writes++;
      end else if (choice < 80) begin
        new_value = old_value + $urandom_range(400, 1);
        raise_writes++;
      end else begin
        new_value = $urandom_range(old_value - 1, int'(write_cycle - start) + 2);
        cut_writes++;
      end

      // A beat taken before a close at once is offered ahead of the write
      if (choice < 55 && follow == 1) begin
        while (cycle < write_cycle - 1) @(negedge clk);
        send_follow(user);
      end else begin
        while (cycle < write_cycle) @(negedge clk);
      end
      write_timeout(new_value);

      predicted = timeout_close(start, start + 70000);
      case (follow)
        1: begin
          if (choice >= 55) begin
            while (cycle < predicted - 2) @(negedge clk);
            send_follow(user);
          end
        end
        2: begin
          while (cycle < predicted - 1) @(negedge clk);
          send_follow(user);
        end
        3: begin
          while (cycle < predicted) @(negedge clk);
          send_follow(user);
        end
        default: ;
      endcase

      while (!all_drained()) @(negedge clk);
      write_timeout($urandom_range(timeout_max, timeout_min));
      repeat ($urandom_range(20, 1)) @(negedge clk);
    end
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("packets=%d", num_packets)) num_packets = 2000;
    if (!$value$plusargs("ready_mode=%d", ready_mode)) ready_mode = 1;
    if (!$value$plusargs("timeout=%d", timeout_setting)) timeout_setting = -1;
    if (!$value$plusargs("timeout_min=%d", timeout_min)) timeout_min = 1;
    if (!$value$plusargs("timeout_max=%d", timeout_max)) timeout_max = 300;
    timeout_writes = $test$plusargs("timeout_writes");
    check_close    = timeout_writes;
    if (!$value$plusargs("long=%d", long_percent)) long_percent = 5;
    if (!$value$plusargs("errors=%d", error_percent)) error_percent = 4;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 4_000_000;
    if (!$value$plusargs("mcast=%d", mcast_percent)) mcast_percent = 0;
    if (!$value$plusargs("error_gap=%d", error_gap_percent)) error_gap_percent = 0;
    if (!$value$plusargs("group_writes=%d", group_write_percent)) group_write_percent = 0;
    expect_error_ends = $test$plusargs("expect_error_ends");
    expect_seals      = $test$plusargs("expect_seals");
    expect_disables   = $test$plusargs("expect_disables");
    expect_first_offer = $test$plusargs("expect_first_offer");
    if (!$value$plusargs("disables=%d", disable_percent)) disable_percent = 0;
    if (!$value$plusargs("disable_beats=%d", disable_permille)) disable_permille = 0;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));

    cycle              = 0;
    errors             = 0;
    cells_checked      = 0;
    last_transfer      = 0;
    ref_in_packet      = 1'b0;
    ref_discard        = 1'b0;
    input_on           = 1'b1;
    flush_pending      = 1'b0;
    disable_cycle      = 0;
    disables_mid_packet = 0;
    disables_between   = 0;
    enables_mid_packet = 0;
    flushed_bytes      = 0;
    offers_withdrawn   = 0;
    low_writes         = 0;
    raise_writes       = 0;
    cut_writes         = 0;
    beats_before_close = 0;
    beats_at_close     = 0;
    cfg.input_enable   = '1;
    cfg.output_enable  = ~NUM_PORTS'(1 << $urandom_range(NUM_PORTS - 1));
    write_timeout((timeout_setting >= 0) ? timeout_setting : $urandom_range(timeout_max, timeout_min));
    for (int k = 0; k < NUM_KEYS; k++) begin
      pushed[k]             = 0;
      consumed[k]           = 0;
      pending_error_ends[k] = 0;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_table[g] = random_group();
    end
    $display("tb_ing: seed %0d, %0d packets, ready mode %0d, PACK_TIMEOUT %0d", seed, num_packets,
             ready_mode, cfg.pack_timeout);

    rst_n = 1'b0;
    idle_input();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    fork
      if (timeout_writes) begin
        run_timeout_writes();
      end else begin
        run_traffic();
      end
      begin
        if (reset_at >= 0) begin
          repeat (reset_at) @(negedge clk);
          @(posedge clk);
          reset_due = 1'b1;
          wait (!reset_due);
        end
      end
    join

    // Drain
    begin
      longint limit;
      limit = cycle + 20 * effective_timeout() + 20000;
      while (cycle < limit && !all_drained()) begin
        @(negedge clk);
      end
    end
    repeat (16) @(negedge clk);

    for (int k = 0; k < NUM_KEYS; k++) begin
      if (expected[k].size() != 0) begin
        $error("key %0d: %0d bytes never left the unit", k, expected[k].size());
        errors++;
      end
      if (pending_error_ends[k] != 0) begin
        $error("key %0d: %0d error end cells never left the unit", k, pending_error_ends[k]);
        errors++;
      end
    end
    if (got_rx != exp_rx || got_dest != exp_dest || got_format != exp_format ||
        got_disabled != exp_disabled || got_group != exp_group || got_multicast != exp_multicast ||
        got_bytes != exp_bytes) begin
      $error("counts rx %0d/%0d dest %0d/%0d format %0d/%0d disabled %0d/%0d group %0d/%0d multicast %0d/%0d bytes %0d/%0d (unit/reference)",
             got_rx, exp_rx, got_dest, exp_dest, got_format, exp_format, got_disabled, exp_disabled,
             got_group, exp_group, got_multicast, exp_multicast, got_bytes, exp_bytes);
      errors++;
    end
    if (expect_error_ends && error_end_cells == 0) begin
      $error("no error end cell was produced");
      errors++;
    end
    if (timeout_writes) begin
      $display("tb_ing: PACK_TIMEOUT writes %0d below the age, %0d raised, %0d between; beats taken before the close %0d, in the close cycle %0d",
               low_writes, raise_writes, cut_writes, beats_before_close, beats_at_close);
      if (low_writes == 0 || raise_writes == 0 || cut_writes == 0 || beats_before_close == 0 ||
          beats_at_close == 0) begin
        $error("PACK_TIMEOUT write cases not all reached");
        errors++;
      end
    end
    if (expect_seals && seal_closes == 0) begin
      $error("no multicast cell was closed at its first packet end");
      errors++;
    end
    $display("tb_ing: %0d cells, closes full %0d, four ends %0d, key %0d, timeout %0d; %0d truncations, %0d unmarked",
             cells_checked, full_closes, end_closes, key_closes, timeout_closes, truncations,
             unmarked_truncations);
    $display("tb_ing: %0d multicast cells, %0d sealed at their first end, %0d error end cells", multicast_cells,
             seal_closes, error_end_cells);
    $display("tb_ing: rx %0d (multicast %0d), %0d bytes, drops dest %0d format %0d disabled %0d group %0d", got_rx,
             got_multicast, got_bytes, got_dest, got_format, got_disabled, got_group);
    if (disable_percent != 0 || disable_permille != 0) begin
      $display("tb_ing: input disables %0d mid-packet, %0d between packets, %0d enables mid-packet, %0d bytes flushed, %0d offers withdrawn",
               disables_mid_packet, disables_between, enables_mid_packet, flushed_bytes, offers_withdrawn);
    end
    if (expect_disables && (disables_mid_packet == 0 || disables_between == 0 || enables_mid_packet == 0 ||
                            flushed_bytes == 0 || offers_withdrawn == 0)) begin
      $error("disable cases not all reached");
      errors++;
    end
    $display("tb_ing: beats offered in the first cycle after %0d of %0d resets", first_offers,
             resets_ended);
    if (expect_first_offer && first_offers != resets_ended) begin
      $error("a reset ended without a beat offered in its first cycle");
      errors++;
    end
    if (cells_checked == 0) begin
      $error("no cell left the unit");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

  function automatic bit all_drained();
    for (int k = 0; k < NUM_KEYS; k++) begin
      if (expected[k].size() != 0 || pending_error_ends[k] != 0) begin
        return 1'b0;
      end
    end
    return capture_beat < 0;
  endfunction

  // Reset in mid-traffic: every byte not yet sent as a cell is lost, and the
  // first beat after reset starts a packet.
  task automatic apply_reset();
    $display("tb_ing: reset at cycle %0d", cycle);
    rst_n = 1'b0;
    repeat ($urandom_range(4, 1)) @(negedge clk);
    for (int k = 0; k < NUM_KEYS; k++) begin
      consumed[k] += expected[k].size();
      expected[k].delete();
      pending_error_ends[k] = 0;
    end
    ref_in_packet = 1'b0;
    ref_discard   = 1'b0;
    rst_n         = 1'b1;

    // Beats held in the input slice are lost without a trace, so byte counts
    // are compared from here on only.
    exp_bytes = 0;
    got_bytes = 0;
  endtask

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
    end
  end

endmodule
