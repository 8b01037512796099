// ============================================================================
// mps_link_replay_model.sv : frame choice model of one link transmitter
// ============================================================================

// The model replays the pointers, rewind, replay and timer of one end from
// the frames it sends and the good frames it receives, and checks each frame
// choice. It needs the PHY always ready, so that a frame chosen in cycle c
// puts beat 0 on the wire in c + 3, and an end that stays ACTIVE. A frame
// whose beat 7 the channel passes in wire cycle n is judged in n + 1 and acts
// on the transmitter in n + 2.

module mps_link_replay_model
  import mps_link_tb_pkg::*;
#(
  parameter string NAME = "A"
) (
  input logic    clk,
  input logic    tx_event,
  input header_t tx_header,
  input logic    rx_event,
  input header_t rx_header
);

  localparam int CHOICE_TO_WIRE = 3;
  localparam int JUDGE_TO_TX    = 2;
  localparam int FRAME_CYCLES   = 8;

  // Settings
  bit     enabled = 1'b0;
  int     period  = 2048;

  // Results
  int     errors        = 0;
  int     choices       = 0;
  int     replay_starts = 0;
  int     expiries      = 0;
  int     naks_applied  = 0;
  int     naks_ignored  = 0;
  int     naks_idle     = 0;
  int     unsure_count  = 0;
  int     follows       = 0;
  bit     started       = 1'b0;
  bit     stopped       = 1'b0;
  string  stop_reason   = "";

  // Transmitter state
  int     una      = 0;
  int     rd       = 0;
  int     nxt      = 0;
  bit     rewind   = 1'b0;
  bit     replay   = 1'b0;
  bit     unsure   = 1'b0;
  longint deadline = 0;
  longint last_choice = -1;

  typedef struct {
    longint  cycle;
    header_t header;
  } event_t;

  event_t choice_queue[$];
  event_t ack_queue[$];

  function automatic void fail(input string text);
    errors++;
    if (errors <= 10) $display("ERROR [%0d] frame choice model %s: %s", now, NAME, text);
  endfunction

  function automatic int offset(input int value, input int base);
    return (value - base + SEQ_SPACE) % SEQ_SPACE;
  endfunction

  function automatic void stop(input string reason);
    if (enabled && !stopped) $display("[%0d] frame choice model %s stopped: %s", now, NAME, reason);
    stopped     = 1'b1;
    stop_reason = reason;
  endfunction

  // True when the model ran to the end and knows the expiry count
  function automatic bit complete();
    return started && !stopped && !unsure && follows == 0 && una == nxt;
  endfunction

  function automatic string report();
    return $sformatf({"frame choice model %s: %0d choices, %0d replay starts, %0d expiries, ",
                      "NAKs %0d applied %0d ignored %0d with none outstanding, %0d undecided, ",
                      "%0d choices followed%s"},
                     NAME, choices, replay_starts, expiries, naks_applied, naks_ignored,
                     naks_idle, unsure_count, follows,
                     !started ? ", off" : stopped ? {", stopped: ", stop_reason} : "");
  endfunction

  // --------------------------------------------------------------------------
  // One transmitter cycle t
  // --------------------------------------------------------------------------
  function automatic void step(input longint t);
    int      s_una, s_rd, s_nxt;
    bit      s_rewind, s_replay, s_unsure;
    longint  s_deadline;
    bit      have_ack, have_choice, advance, first_choice, follow;
    header_t ack_header, frame;

    s_una      = una;
    s_rd       = rd;
    s_nxt      = nxt;
    s_rewind   = rewind;
    s_replay   = replay;
    s_unsure   = unsure;
    s_deadline = deadline;

    have_ack = ack_queue.size() > 0 && ack_queue[0].cycle == t;
    if (have_ack) ack_header = ack_queue.pop_front().header;
    have_choice = choice_queue.size() > 0 && choice_queue[0].cycle == t;
    if (have_choice) frame = choice_queue.pop_front().header;
    advance = have_ack && offset(ack_header.ack, s_una) >= 1
              && offset(ack_header.ack, s_una) <= offset(s_nxt, s_una);
    first_choice = 1'b0;

    // Frame choice
    if (have_choice) begin
      choices++;
      if (last_choice >= 0 && t != last_choice + FRAME_CYCLES)
        fail($sformatf("frame chosen %0d cycles after the one before", t - last_choice));
      last_choice = t;
      follow = s_unsure;
      if (!s_unsure) begin
        if (s_rewind && s_una != s_nxt) begin
          if (frame.kind != KIND_DATA || int'(frame.seq) != s_una) begin
            fail($sformatf("%s frame %0d chosen, expected a replay start at %0d",
                           kind_name(frame.kind), frame.seq, s_una));
            follow = 1'b1;
          end else begin
            replay_starts++;
            rd       = (s_una + 1) % SEQ_SPACE;
            rewind   = 1'b0;
            replay   = 1'b1;
            deadline = t + period;
          end
        end else if (s_rd != s_nxt) begin
          if (frame.kind != KIND_DATA || int'(frame.seq) != s_rd) begin
            fail($sformatf("%s frame %0d chosen, expected the replay of %0d (una %0d nxt %0d)",
                           kind_name(frame.kind), frame.seq, s_rd, s_una, s_nxt));
            follow = 1'b1;
          end else begin
            rewind = 1'b0;
            rd     = (s_rd + 1) % SEQ_SPACE;
          end
        end else if (frame.kind == KIND_DATA && int'(frame.seq) == s_nxt
                     || frame.kind == KIND_IDLE) begin
          rewind = 1'b0;
          replay = 1'b0;
          if (frame.kind == KIND_DATA) begin
            first_choice = 1'b1;
            if (s_una == s_nxt) deadline = t + period;
            nxt = (s_nxt + 1) % SEQ_SPACE;
            rd  = nxt;
          end
        end else begin
          fail($sformatf("%s frame %0d chosen, expected data %0d or an idle frame",
                         kind_name(frame.kind), frame.seq, s_nxt));
          follow = 1'b1;
        end
      end

      // After a mismatch or an unspecified meeting, follow the wire until
      // nothing is outstanding, where the state is known again
      if (follow) begin
        follows++;
        if (frame.kind == KIND_DATA && int'(frame.seq) == s_nxt) begin
          first_choice = 1'b1;
          if (s_una == s_nxt) deadline = t + period;
          nxt = (s_nxt + 1) % SEQ_SPACE;
          rd  = nxt;
        end else if (frame.kind == KIND_DATA) begin
          if (int'(frame.seq) == s_una && s_rd != s_una) deadline = t + period;
          rd = (int'(frame.seq) + 1) % SEQ_SPACE;
        end
        rewind = 1'b0;
        replay = 1'b0;
        unsure = s_una != s_nxt;
      end
    end

    // Acknowledgement of a good frame of the peer
    if (advance) begin
      una = ack_header.ack;
      if (offset(rd, s_una) < offset(una, s_una)) rd = una;
      replay = 1'b0;
      if (una != nxt) deadline = t + period;
    end

    // NAK after its acknowledgement
    if (have_ack && ack_header.nak) begin
      if (advance) begin
        if (una != nxt) begin
          rewind = 1'b1;
          naks_applied++;
        end else begin
          naks_idle++;
        end
      end else if (s_unsure) begin
        unsure = 1'b1;
      end else if (s_rewind || s_replay) begin
        naks_ignored++;
      end else if (s_una != s_nxt) begin
        rewind = 1'b1;
        naks_applied++;
      end else if (first_choice) begin
        // Nothing outstanding at the start of the cycle, a first transmission
        // chosen in it: the rules leave the outcome open, so the model follows
        // the wire until nothing is outstanding again
        unsure = 1'b1;
        unsure_count++;
      end else begin
        naks_idle++;
      end
    end

    // Timer expiry
    if (s_una != s_nxt && t >= s_deadline && !s_rewind && !advance && !s_unsure) begin
      rewind = 1'b1;
      expiries++;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Wire events, taken one cycle after the channel drove them
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    longint cycle;
    event_t item;
    cycle = now;
    if (enabled && !stopped) begin
      if (tx_event) begin
        if (tx_header.kind == KIND_INIT) begin
          if (started) stop("init frame sent after ACTIVE");
        end else begin
          started     = 1'b1;
          item.cycle  = cycle - CHOICE_TO_WIRE;
          item.header = tx_header;
          choice_queue.push_back(item);
        end
      end
      if (rx_event && rx_header.kind != KIND_INIT) begin
        item.cycle  = cycle + JUDGE_TO_TX;
        item.header = rx_header;
        ack_queue.push_back(item);
      end
      if (!stopped) step(cycle - CHOICE_TO_WIRE);
      if (choice_queue.size() > 0 && choice_queue[0].cycle < cycle - CHOICE_TO_WIRE)
        fail("frame choice left behind");
    end
  end

endmodule
