// ============================================================================
// mps_axis_driver.sv : AXI4-Stream packet source with idle gaps
// ============================================================================

module mps_axis_driver
  import mps_bfm_pkg::*;
#(
  parameter int PORT   = 0,
  parameter int USER_W = 9
) (
  input  logic              clk,
  input  logic              hold,
  input  logic              flush,
  input  logic [3:0]        xoff,
  output logic              tvalid,
  input  logic              tready,
  output logic [255:0]      tdata,
  output logic [31:0]       tkeep,
  output logic              tlast,
  output logic [USER_W-1:0] tuser
);

  // --------------------------------------------------------------------------
  // Settings and statistics
  // --------------------------------------------------------------------------
  int unsigned  gap_percent;
  int unsigned  pause_permille;
  int unsigned  pause_max;
  int unsigned  random_state;
  bit           junk_enable;
  bit           honour_xoff;
  bit           keep_schedule;
  int unsigned  xoff_response;

  longint       cycle;
  longint       first_beat_cycle;
  longint       last_beat_cycle;
  longint       planned_cycles;
  longint       accepted_beats;
  longint       accepted_bytes;
  longint       stall_cycles;
  longint       pauses;
  longint       xoff_wait_cycles;
  longint       xoff_passes;
  int unsigned  packets_done;
  bit           in_packet;

  axis_packet_t queue[$];
  longint       starts[$];
  longint       plan_origin;
  longint       plan_base;
  longint       packet_start;
  axis_packet_t packet;
  bit           active;
  bit           loaded;
  logic         valid_q;
  int unsigned  beat;
  int unsigned  beats;
  int unsigned  wait_cycles;

  // XOFF as the source sees it, xoff_response cycles late
  localparam int XOFF_HISTORY = 4096;
  logic [3:0]   xoff_history[XOFF_HISTORY];
  logic [3:0]   xoff_seen;

  function automatic int unsigned next_random();
    random_state = random_step(random_state);
    return random_state;
  endfunction

  initial begin
    gap_percent  = 0;
    pause_permille = 0;
    pause_max    = 1;
    random_state = random_seed(1, PORT);
    junk_enable  = 1'b1;
    honour_xoff  = 1'b0;
    keep_schedule = 1'b0;
    xoff_response = 0;
    xoff_seen    = '0;
    foreach (xoff_history[i]) xoff_history[i] = '0;
    cycle        = 0;
    plan_origin  = 0;
    plan_base    = 0;
    clear_statistics();
    active       = 1'b0;
    loaded       = 1'b0;
    beat         = 0;
    beats        = 0;
    wait_cycles  = 0;
    valid_q      = 1'b0;
    tdata        = '0;
    tkeep        = '0;
    tlast        = 1'b0;
    tuser        = '0;
  end

  task automatic configure(input int unsigned gaps, input int unsigned seed, input bit junk);
    gap_percent  = gaps;
    random_state = random_seed(seed, 1000 + PORT);
    junk_enable  = junk;
  endtask

  // Long pauses inside a packet, so the open cell can reach its timeout
  task automatic configure_pauses(input int unsigned permille, input int unsigned longest);
    pause_permille = permille;
    pause_max      = (longest == 0) ? 1 : longest;
  endtask

  // A source that honours XOFF starts no packet of a class whose XOFF it sees,
  // and sees XOFF only after its response time. It sends every other packet no
  // earlier than its planned start, so the classes that run keep the planned
  // rate, and keeps the packets of each class in order.
  task automatic configure_xoff(input bit honour, input int unsigned response);
    honour_xoff   = honour;
    xoff_response = (response >= XOFF_HISTORY) ? XOFF_HISTORY - 1 : response;
  endtask

  // A source on the planned schedule starts each packet at its planned
  // cycle, or at once when a stall has made it late. Otherwise the idle
  // cycles follow the end of the previous packet, and every stall delays the
  // rest of the schedule.
  task automatic configure_schedule(input bit keep);
    keep_schedule = keep;
  endtask

  task automatic clear_statistics();
    first_beat_cycle = -1;
    last_beat_cycle  = -1;
    planned_cycles   = 0;
    accepted_beats   = 0;
    accepted_bytes   = 0;
    stall_cycles     = 0;
    pauses           = 0;
    xoff_wait_cycles = 0;
    xoff_passes      = 0;
    packets_done     = 0;
    in_packet        = 1'b0;
  endtask

  task automatic put(input axis_packet_t item);
    if (queue.size() == 0 && !active) begin
      plan_origin = cycle + 1;
      plan_base   = planned_cycles;
    end
    queue.push_back(item);
    starts.push_back(plan_origin + planned_cycles - plan_base + longint'(item.idle));
    planned_cycles += longint'(item.idle) + longint'(beat_count(item.length));
  endtask

  function automatic bit busy();
    return active || queue.size() != 0;
  endfunction

  function automatic int unsigned pending();
    return queue.size() + (active ? 1 : 0);
  endfunction

  // --------------------------------------------------------------------------
  // Beat contents
  // --------------------------------------------------------------------------
  task automatic present_beat();
    logic [255:0] data;
    logic [31:0]  keep;
    int unsigned  k;
    for (int lane = 0; lane < 32; lane++) begin
      k = 32 * beat + lane;
      if (k < packet.length) data[8*lane+:8] = pattern_byte(PORT, packet.index, k);
      else if (junk_enable) data[8*lane+:8] = 8'(next_random());
      else data[8*lane+:8] = 8'h00;
    end
    keep = (beat == beats - 1) ? last_keep(packet.length) : 32'hFFFF_FFFF;

    // Error injection: a hole in a full beat, or a non-contiguous last tkeep
    if (packet.error_beat == int'(beat)) begin
      if (beat != beats - 1) keep[31] = 1'b0;
      else if (keep[2]) keep[1] = 1'b0;
      else keep = 32'h0000_0005;
    end
    tdata <= data;
    tkeep <= keep;
    tlast <= (beat == beats - 1);

    // tuser is read on the first beat only, so later beats carry noise
    if (beat == 0 || !junk_enable) tuser <= packet.user;
    else tuser <= USER_W'(next_random());
    loaded = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Beat sequencing
  // --------------------------------------------------------------------------
  // Outputs change through nonblocking updates only, so the design samples
  // the beat of the previous cycle at every edge.
  assign tvalid = valid_q && !hold;

  always @(posedge clk) begin
    cycle++;
    xoff_history[cycle % XOFF_HISTORY] = xoff;
    xoff_seen = xoff_history[(cycle + XOFF_HISTORY - xoff_response) % XOFF_HISTORY];
    if (flush) begin
      queue.delete();
      starts.delete();
      active      = 1'b0;
      loaded      = 1'b0;
      in_packet   = 1'b0;
      wait_cycles = 0;
    end else begin
      if (loaded && !hold) begin
        if (tready) begin
          if (first_beat_cycle < 0) first_beat_cycle = cycle;
          last_beat_cycle = cycle;
          accepted_beats++;
          loaded = 1'b0;
          if (beat == beats - 1) begin
            accepted_bytes += longint'(packet.length);
            packets_done++;
            active    = 1'b0;
            in_packet = 1'b0;
          end else begin
            in_packet = 1'b1;
            beat++;
            if (gap_percent != 0 && (next_random() % 100) < gap_percent)
              wait_cycles = 1 + next_random() % 3;
            if (pause_permille != 0 && (next_random() % 1000) < pause_permille) begin
              wait_cycles += 1 + next_random() % pause_max;
              pauses++;
            end
          end
        end else begin
          stall_cycles++;
        end
      end

      if (!loaded && !active && queue.size() != 0) begin
        if (!honour_xoff) begin
          packet       = queue.pop_front();
          packet_start = starts.pop_front();
          active       = 1'b1;
          if (keep_schedule) wait_cycles = (packet_start > cycle) ? int'(packet_start - cycle) : 0;
          else wait_cycles = packet.idle;
        end else begin
          // Oldest packet of a class that XOFF does not stop
          for (int k = 0; k < queue.size(); k++) begin
            if (!xoff_seen[queue[k].user[7:6]]) begin
              packet       = queue[k];
              packet_start = starts[k];
              queue.delete(k);
              starts.delete(k);
              active       = 1'b1;
              wait_cycles  = (packet_start > cycle) ? int'(packet_start - cycle) : 0;
              if (k != 0) xoff_passes++;
              break;
            end
          end
          if (!active) xoff_wait_cycles++;
        end
        if (active) begin
          beat  = 0;
          beats = beat_count(packet.length);
        end
      end

      if (!loaded && active) begin
        if (wait_cycles != 0) begin
          wait_cycles--;
        end else if (beat == 0 && honour_xoff && xoff_seen[packet.user[7:6]]) begin
          // XOFF rose while the packet waited: it goes back unstarted
          queue.push_front(packet);
          starts.push_front(packet_start);
          active = 1'b0;
          xoff_wait_cycles++;
        end else begin
          present_beat();
        end
      end
    end
    valid_q <= loaded;
  end

endmodule
