// ============================================================================
// mps_link_channel.sv : one direction of the PHY channel with faults
// ============================================================================

module mps_link_channel
  import mps_link_tb_pkg::*;
#(
  parameter string NAME       = "ab",
  parameter int    STREAM     = 0,
  parameter int    RX_CREDITS = 128,
  parameter int    MAX_DELAY  = 1024
) (
  input  logic              clk,
  input  logic              tx_rst_n,
  input  logic              rx_rst_n,

  input  logic              tx_valid,
  output logic              tx_ready,
  input  logic              tx_start,
  input  logic [DATA_W-1:0] tx_data,
  input  logic [SIDE_W-1:0] tx_side,

  output logic              rx_valid,
  output logic              rx_start,
  output logic [DATA_W-1:0] rx_data,
  output logic [SIDE_W-1:0] rx_side,
  output logic              rx_up,

  // Events for the cover module
  output logic              fault_event,
  output logic [1:0]        fault_kind,
  output logic              fault_nak,
  output logic [2:0]        fault_action,
  output logic              good_event,
  output header_t           good_header,
  output logic              commit_event,
  output logic              nak_event,
  output logic              replay_event,
  output logic              init_event,
  output logic              up_event,
  output logic              frame_event,
  output header_t           frame_header,

  // The receiving end sends init frames
  input  logic              rx_init
);

  // --------------------------------------------------------------------------
  // Fault requests
  // --------------------------------------------------------------------------
  typedef struct {
    int match;
    int skip;
    int action;
    int beat;
    int seq;
  } request_t;

  request_t requests[$];

  // --------------------------------------------------------------------------
  // Settings, written by the testbench
  // --------------------------------------------------------------------------
  int      delay             = 0;
  int      ready_pct         = 100;
  bit      stopped           = 1'b0;
  int      corrupt_rate      = 0;  // per 10,000 frames
  int      drop_beat_rate    = 0;
  int      drop_frame_rate   = 0;
  int      flip_rate         = 0;
  int      blip_rate         = 0;  // rx_up blips per 1,000,000 cycles
  int      blip_max          = 40;
  int      window_action     = ACT_NONE;
  int      window_match      = MATCH_ANY;
  longint  window_from       = 0;
  longint  window_to         = 0;
  longint  up_low_from       = 0;
  longint  up_low_to         = 0;
  bit      allow_truncated   = 1'b0;
  longint  trace_from        = -1;
  longint  trace_to          = -1;

  // --------------------------------------------------------------------------
  // Counts
  // --------------------------------------------------------------------------
  // Transmit side, cleared by a reset of the sender
  int      frames_sent;
  int      frames_kind[4];
  int      data_first;
  int      data_replay;
  int      nak_frames;
  int      tx_errors;
  int      truncated;
  int      first_since_init;
  longint  last_replay_cycle;

  // Faults applied
  int      corrupt_kind[4];
  int      corrupt_nak;
  int      drop_beats;
  int      drop_frames;
  int      start_clears;
  int      start_sets;
  int      blips;
  int      faults;

  // Receive side as judged on the wire, cleared by a reset of the receiver
  int      good_kind[4];
  int      good_frames;
  int      crc_errors;
  int      frame_errors;
  int      good_naks;
  int      commits;
  int      seq_errors;
  int      duplicates;
  int      expected_seq;

  // --------------------------------------------------------------------------
  // Ready
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (stopped) tx_ready <= 1'b0;
    else if (ready_pct >= 100) tx_ready <= 1'b1;
    else tx_ready <= ($urandom_range(99) < ready_pct);
  end

  initial begin
    tx_ready     = 1'b0;
    rx_valid     = 1'b0;
    rx_start     = 1'b0;
    rx_data      = '0;
    rx_side      = '0;
    rx_up        = 1'b1;
    fault_event  = 1'b0;
    fault_kind   = '0;
    fault_nak    = 1'b0;
    fault_action = '0;
    good_event   = 1'b0;
    good_header  = '0;
    commit_event = 1'b0;
    nak_event    = 1'b0;
    replay_event = 1'b0;
    init_event   = 1'b0;
    up_event     = 1'b0;
    frame_event  = 1'b0;
    frame_header = '0;
    clear_tx();
    clear_rx();
    corrupt_kind = '{default: 0};
    corrupt_nak  = 0;
    drop_beats   = 0;
    drop_frames  = 0;
    start_clears = 0;
    start_sets   = 0;
    blips        = 0;
    faults       = 0;
  end

  function automatic void clear_tx();
    frames_sent       = 0;
    frames_kind       = '{default: 0};
    data_first        = 0;
    data_replay       = 0;
    nak_frames        = 0;
    truncated         = 0;
    first_since_init  = 0;
    last_replay_cycle = 0;
  endfunction

  function automatic void clear_rx();
    good_kind    = '{default: 0};
    good_frames  = 0;
    crc_errors   = 0;
    frame_errors = 0;
    good_naks    = 0;
    commits      = 0;
    seq_errors   = 0;
    duplicates   = 0;
    expected_seq = 0;
  endfunction

  initial tx_errors = 0;

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------
  function automatic void arm(input int match, input int action, input int skip = 0,
                              input int beat = -1, input int seq = 0);
    request_t request;
    request.match  = match;
    request.action = action;
    request.skip   = skip;
    request.beat   = beat;
    request.seq    = seq;
    requests.push_back(request);
  endfunction

  function automatic int pending();
    return requests.size();
  endfunction

  function automatic bit frame_matches(input int match, input header_t header, input bit first,
                                       input int seq);
    case (match)
      MATCH_ANY:         return 1'b1;
      MATCH_IDLE:        return header.kind == KIND_IDLE && !header.nak;
      MATCH_DATA:        return header.kind == KIND_DATA;
      MATCH_DATA_FIRST:  return header.kind == KIND_DATA && first;
      MATCH_DATA_REPLAY: return header.kind == KIND_DATA && !first;
      MATCH_INIT:        return header.kind == KIND_INIT;
      MATCH_NAK:         return header.kind != KIND_INIT && header.nak;
      MATCH_DATA_SEQ:    return header.kind == KIND_DATA && !first && int'(header.seq) == seq;
      default:           return 1'b0;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Input side: decode, check and pick the fault of each frame
  // --------------------------------------------------------------------------
  int          in_beat = 8;
  logic [31:0] in_crc;
  header_t     in_header;
  bit          in_first;
  int          action = ACT_NONE;
  int          action_beat;
  int          action_bit;

  // Delay line
  typedef struct packed {
    logic              valid;
    logic              start;
    logic [SIDE_W-1:0] side;
    logic [DATA_W-1:0] data;
  } beat_t;

  beat_t line[MAX_DELAY+1];
  int    write_index = 0;

  initial foreach (line[i]) line[i] = '0;

  // Receive judge
  bit          judge_open   = 1'b0;
  bit          judge_stray  = 1'b0;
  int          judge_count  = 0;
  logic [31:0] judge_crc;
  header_t     judge_header;
  logic [9:0]  judge_credit;

  int blip_left = 0;
  bit sender_init = 1'b1;

  function automatic void report_tx(input string text);
    tx_errors++;
    if (tx_errors <= 10) $display("ERROR %s: transmit frame check: %s at cycle %0d", NAME, text, now);
  endfunction

  function automatic void choose_action(input header_t header, input bit first);
    int roll;
    action      = ACT_NONE;
    action_beat = $urandom_range(7);
    action_bit  = $urandom_range(DATA_W + SIDE_W - 1);

    // Directed requests
    for (int i = 0; i < requests.size(); i++) begin
      if (frame_matches(requests[i].match, header, first, requests[i].seq)) begin
        if (requests[i].skip > 0) requests[i].skip--;
        else if (action == ACT_NONE) begin
          action = requests[i].action;
          if (requests[i].beat >= 0) action_beat = requests[i].beat;
          requests.delete(i);
          i--;
        end
      end
    end
    if (action != ACT_NONE) return;

    // Window of faults
    if (window_action != ACT_NONE && now >= window_from && now < window_to
        && frame_matches(window_match, header, first, 0)) begin
      action = window_action;
      return;
    end

    // Random faults
    roll = $urandom_range(9999);
    if (roll < corrupt_rate) action = ACT_CORRUPT;
    else if (roll < corrupt_rate + drop_beat_rate) action = ACT_DROP_BEAT;
    else if (roll < corrupt_rate + drop_beat_rate + drop_frame_rate) action = ACT_DROP_FRAME;
    else if (roll < corrupt_rate + drop_beat_rate + drop_frame_rate + flip_rate)
      action = ($urandom_range(1) == 0) ? ACT_CLEAR_START : ACT_SET_START;
  endfunction

  function automatic void count_fault(input header_t header);
    faults++;
    case (action)
      ACT_CORRUPT: begin
        corrupt_kind[header.kind]++;
        if (header.kind != KIND_INIT && header.nak) corrupt_nak++;
      end
      ACT_DROP_BEAT:   drop_beats++;
      ACT_DROP_FRAME:  drop_frames++;
      ACT_CLEAR_START: start_clears++;
      ACT_SET_START:   start_sets++;
      default: ;
    endcase
    fault_event  = 1'b1;
    fault_kind   = header.kind;
    fault_nak    = header.kind != KIND_INIT && header.nak;
    fault_action = 3'(action);
  endfunction

  function automatic void check_header(input header_t header);
    if (header.kind == KIND_RESERVED) report_tx("kind 3 sent");
    if (header.reserved != 0) report_tx($sformatf("reserved bits %h", header.reserved));
    if (header.kind == KIND_INIT && (header.seq != 0 || header.ack != 0 || header.nak))
      report_tx("init frame with seq, ack or nak");
    if (header.kind == KIND_INIT && !header.seen && header.echo)
      report_tx("init frame without seen carries echo");
    if (header.kind == KIND_IDLE && header.seq != 0) report_tx("idle frame with seq");
  endfunction

  always @(negedge clk) begin
    beat_t beat;
    beat_t out;
    bit    taken;

    fault_event   = 1'b0;
    good_event    = 1'b0;
    commit_event  = 1'b0;
    nak_event     = 1'b0;
    replay_event  = 1'b0;
    init_event    = 1'b0;
    up_event      = 1'b0;
    frame_event   = 1'b0;
    if (rx_init) expected_seq = 0;
    if (!tx_rst_n) begin
      clear_tx();
      in_beat = 8;
    end

    taken = tx_valid && tx_ready && tx_rst_n;
    beat  = '{valid: taken, start: tx_start, side: tx_side, data: tx_data};

    if (taken) begin
      if (tx_start) begin
        if (in_beat < 8) begin
          truncated++;
          if (!allow_truncated) report_tx($sformatf("start flag at beat %0d", in_beat));
        end
        in_beat   = 0;
        in_header = decode_header(tx_side);
        in_crc    = 32'hFFFF_FFFF;
        in_first  = 1'b0;
        frame_event  = 1'b1;
        frame_header = in_header;
        check_header(in_header);
        frames_kind[in_header.kind]++;
        if (in_header.kind == KIND_INIT) begin
          first_since_init = 0;
          init_event       = 1'b1;
          sender_init      = 1'b1;
        end else begin
          if (sender_init) up_event = 1'b1;
          sender_init = 1'b0;
        end
        if (in_header.kind == KIND_DATA) begin
          if (int'(in_header.seq) == first_since_init % SEQ_SPACE) begin
            in_first = 1'b1;
            frame_cycle[STREAM][data_first % MAX_CELLS] = now;
            data_first++;
            first_since_init++;
          end else begin
            data_replay++;
            replay_event      = 1'b1;
            last_replay_cycle = now;
          end
        end
        if (in_header.kind != KIND_INIT && in_header.nak) begin
          nak_frames++;
          nak_event      = 1'b1;
        end
        choose_action(in_header, in_first);
        if (action != ACT_NONE) count_fault(in_header);
        if (now >= trace_from && now < trace_to)
          $display("[%0d] %s sent %s seq %0d ack %0d nak %0d epoch %0d echo %0d seen %0d%s%s", now,
                   NAME, kind_name(in_header.kind), in_header.seq, in_header.ack, in_header.nak,
                   in_header.epoch, in_header.echo, in_header.seen, in_first ? " first" : "",
                   action != ACT_NONE ? $sformatf(" fault %0d", action) : "");
      end else if (in_beat >= 8) begin
        report_tx("beat without a start flag outside a frame");
      end

      if (in_beat < 8) begin
        if (in_beat > 1 && in_beat < 7 && tx_side != 0) report_tx("sideband of beats 2 to 6 not zero");
        if (in_beat == 1 && tx_side[21:0] != 0) report_tx("reserved sideband bits of beat 1");

        // In INIT the count is the free space at entry plus the cells
        // delivered since, which never exceeds R
        if (in_beat == 1 && in_header.kind == KIND_INIT && int'(tx_side[31:22]) > RX_CREDITS)
          report_tx($sformatf("init frame with credit count %0d, above R", tx_side[31:22]));
        if (in_header.kind != KIND_DATA && tx_data != 0) report_tx("data of an idle or init frame");
        if (in_beat < 7) in_crc = crc_beat(in_crc, tx_side, tx_data, 1'b0);
        else begin
          in_crc = crc_beat(in_crc, tx_side, tx_data, 1'b1);
          if (~in_crc != tx_side) report_tx($sformatf("CRC %h, expected %h", tx_side, ~in_crc));
          frames_sent++;
        end

        // Fault on this beat
        case (action)
          ACT_CORRUPT:
            if (in_beat == action_beat) begin
              if (action_bit < DATA_W) beat.data[action_bit] = !beat.data[action_bit];
              else beat.side[action_bit-DATA_W] = !beat.side[action_bit-DATA_W];
            end
          ACT_DROP_BEAT:   if (in_beat == action_beat) beat.valid = 1'b0;
          ACT_DROP_FRAME:  beat.valid = 1'b0;
          ACT_CLEAR_START: if (in_beat == 0) beat.start = 1'b0;
          ACT_SET_START:   if (in_beat == (action_beat == 0 ? 4 : action_beat)) beat.start = 1'b1;
          default: ;
        endcase
        in_beat++;
        if (in_beat == 8) action = ACT_NONE;
      end
    end
    if (!taken) beat.valid = 1'b0;

    // Delay line, zero delay passes the beat in the same cycle
    line[write_index] = beat;
    out = line[(write_index + MAX_DELAY + 1 - delay) % (MAX_DELAY + 1)];
    write_index = (write_index + 1) % (MAX_DELAY + 1);

    // rx_up
    if (blip_left > 0) blip_left--;
    else if (blip_rate > 0 && $urandom_range(999_999) < blip_rate) begin
      blip_left = 1 + $urandom_range(blip_max - 1);
      blips++;
    end
    rx_up    = !(now >= up_low_from && now < up_low_to) && blip_left == 0;
    rx_valid = out.valid;
    rx_start = out.start;
    rx_side  = out.side;
    rx_data  = out.data;

    judge(out, rx_up);
  end

  // --------------------------------------------------------------------------
  // Receive judge
  // --------------------------------------------------------------------------
  function automatic void judge(input beat_t beat, input bit up);
    if (!rx_rst_n) begin
      clear_rx();
      judge_open  = 1'b0;
      judge_stray = 1'b0;
      return;
    end
    // rx_up low ends a frame under way (a frame error) and a run of stray beats
    if (!up) begin
      if (judge_open) frame_errors++;
      judge_open  = 1'b0;
      judge_stray = 1'b0;
      return;
    end
    if (!beat.valid) return;
    if (beat.start) begin
      if (judge_open) frame_errors++;
      judge_stray  = 1'b0;
      judge_open   = 1'b1;
      judge_count  = 1;
      judge_header = decode_header(beat.side);
      judge_crc    = crc_beat(32'hFFFF_FFFF, beat.side, beat.data, 1'b0);
    end else if (judge_open) begin
      judge_count++;
      if (judge_count == 2) judge_credit = beat.side[31:22];
      judge_crc = crc_beat(judge_crc, beat.side, beat.data, judge_count == 8);
      if (judge_count == 8) begin
        judge_open = 1'b0;
        if (~judge_crc != beat.side) crc_errors++;
        else if (judge_header.kind == KIND_RESERVED) frame_errors++;
        else judge_good(judge_header);
        if (now >= trace_from && now < trace_to)
          $display("[%0d] %s judged %s %s seq %0d ack %0d credit %0d epoch %0d echo %0d seen %0d",
                   now, NAME, ~judge_crc != beat.side ? "bad" : "good",
                   kind_name(judge_header.kind), judge_header.seq, judge_header.ack, judge_credit,
                   judge_header.epoch, judge_header.echo, judge_header.seen);
      end
    end else if (!judge_stray) begin
      frame_errors++;
      judge_stray = 1'b1;
    end
  endfunction

  function automatic void judge_good(input header_t header);
    int distance;
    good_frames++;
    good_kind[header.kind]++;
    good_event  = 1'b1;
    good_header = header;
    if (header.kind != KIND_INIT && header.nak) good_naks++;
    if (header.kind == KIND_DATA) begin
      distance = (int'(header.seq) - expected_seq + SEQ_SPACE) % SEQ_SPACE;
      if (distance == 0) begin
        commits++;
        commit_event = 1'b1;
        expected_seq = (expected_seq + 1) % SEQ_SPACE;
      end else if (distance < SEQ_SPACE / 2) seq_errors++;
      else duplicates++;
    end
  endfunction

  function automatic string summary();
    return $sformatf({"%s: sent %0d frames (idle %0d, data %0d first + %0d replayed, init %0d), ",
                      "%0d with NAK; faults %0d (corrupt idle %0d data %0d init %0d nak %0d, ",
                      "beats dropped %0d, frames dropped %0d, starts cleared %0d set %0d, ",
                      "rx_up blips %0d); judged %0d good, %0d CRC errors, %0d frame errors"},
                     NAME, frames_sent, frames_kind[KIND_IDLE], data_first, data_replay,
                     frames_kind[KIND_INIT], nak_frames, faults, corrupt_kind[KIND_IDLE],
                     corrupt_kind[KIND_DATA], corrupt_kind[KIND_INIT], corrupt_nak, drop_beats,
                     drop_frames, start_clears, start_sets, blips, good_frames, crc_errors,
                     frame_errors);
  endfunction

endmodule
