// ============================================================================
// mps_link_init.sv : link states, handshake epochs and hold-off
// ============================================================================

module mps_link_init
  import mps_link_pkg::*;
(
  input logic clk,
  input logic rst_n,

        mps_link_cfg_if.unit   cfg,
  input logic                  rx_up,
        mps_link_frame_if.init rx_frame,
        mps_link_state_if.init link_state,
        mps_link_event_if.init events
);

  // Runs of cycles count one past the 16-bit limits, so "more than
  // LOSS_TIME" can be told at every register value
  localparam int RUN_W = LINK_TIMER_W + 1;
  localparam logic [RUN_W-1:0] RUN_MAX = '1;

  // --------------------------------------------------------------------------
  // Hold-off after reset
  // --------------------------------------------------------------------------
  // The count is compared with the live register, so a write during the
  // hold-off moves its end. Once the end is reached, writes have no effect.
  logic [LINK_TIMER_W-1:0] holdoff_count_q;
  logic                    holdoff_done_q;
  logic                    holdoff_next;

  assign holdoff_next = !holdoff_done_q
                        && ({1'b0, holdoff_count_q} + RUN_W'(1) < {1'b0, cfg.holdoff});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holdoff_count_q <= '0;
      holdoff_done_q  <= 1'b0;
    end else if (!holdoff_done_q) begin
      if (holdoff_next) begin
        holdoff_count_q <= holdoff_count_q + 1'b1;
      end else begin
        holdoff_done_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Loss of rx_up and silence
  // --------------------------------------------------------------------------
  logic [RUN_W-1:0] low_run_q;
  logic [RUN_W-1:0] low_run_next;
  logic [RUN_W-1:0] silent_run_q;
  logic [RUN_W-1:0] silent_run_next;
  logic             rx_lost;
  logic             silence;

  assign low_run_next = rx_up ? '0 : ((low_run_q == RUN_MAX) ? low_run_q : low_run_q + 1'b1);
  assign silent_run_next = rx_frame.beat ? '0
                                         : ((silent_run_q == RUN_MAX) ? silent_run_q
                                                                      : silent_run_q + 1'b1);

  assign rx_lost = (low_run_next > {1'b0, cfg.loss_time});
  assign silence = !rx_frame.beat && (silent_run_next >= {1'b0, cfg.loss_time});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_run_q    <= '0;
      silent_run_q <= '0;
    end else begin
      low_run_q    <= low_run_next;
      silent_run_q <= silent_run_next;
    end
  end

  // --------------------------------------------------------------------------
  // Good frames
  // --------------------------------------------------------------------------
  link_state_t state_q;
  link_state_t state_next;
  logic        epoch_q;
  logic        peer_epoch_q;
  logic        seen_q;
  link_frame_t kind;
  logic        frame_epoch;
  logic        init_frame;
  logic        flow_frame;
  logic        echo_own;
  logic        peer_init;
  logic        handshake_done;
  logic        peer_restart;
  logic        stay_down;

  assign kind = rx_frame.fields.kind;
  assign frame_epoch = rx_frame.fields.epoch;
  assign init_frame = rx_frame.good && (kind == FRAME_INIT);
  assign flow_frame = rx_frame.good && ((kind == FRAME_DATA) || (kind == FRAME_IDLE));
  assign echo_own = (rx_frame.fields.echo == epoch_q);
  assign peer_init = (state_q == LINK_INIT) && init_frame;
  assign handshake_done = (state_q == LINK_INIT) && echo_own
                          && (flow_frame || (init_frame && rx_frame.fields.seen));
  assign peer_restart = (state_q == LINK_ACTIVE) && init_frame && (frame_epoch != peer_epoch_q);
  assign stay_down = holdoff_next || !cfg.enable || rx_lost;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  always_comb begin
    state_next = state_q;
    unique case (state_q)
      LINK_DOWN: begin
        if (!stay_down) begin
          state_next = LINK_INIT;
        end
      end
      LINK_INIT: begin
        if (stay_down) begin
          state_next = LINK_DOWN;
        end else if (handshake_done) begin
          state_next = LINK_ACTIVE;
        end
      end
      LINK_ACTIVE: begin
        if (stay_down) begin
          state_next = LINK_DOWN;
        end else if (peer_restart || silence) begin
          state_next = LINK_INIT;
        end
      end
      default: state_next = LINK_DOWN;
    endcase
  end

  logic enter_init_q;
  logic leave_active_q;
  logic link_up_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= LINK_DOWN;
      epoch_q        <= 1'b0;
      peer_epoch_q   <= 1'b0;
      seen_q         <= 1'b0;
      enter_init_q   <= 1'b0;
      leave_active_q <= 1'b0;
      link_up_q      <= 1'b0;
    end else begin
      state_q        <= state_next;
      enter_init_q   <= (state_next == LINK_INIT) && (state_q != LINK_INIT);
      leave_active_q <= (state_q == LINK_ACTIVE) && (state_next != LINK_ACTIVE);
      link_up_q      <= (state_next == LINK_ACTIVE) && (state_q != LINK_ACTIVE);

      if ((state_q == LINK_ACTIVE) && (state_next != LINK_ACTIVE)) begin
        epoch_q <= !epoch_q;
      end

      if (peer_init || handshake_done || peer_restart) begin
        peer_epoch_q <= frame_epoch;
      end

      // A restart of the peer counts as its first init frame of the new
      // handshake, so seen is set where any other entry into INIT clears it
      if ((state_next == LINK_INIT) && (state_q != LINK_INIT)) begin
        seen_q <= peer_restart;
      end else if (peer_init) begin
        seen_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign link_state.state        = state_q;
  assign link_state.epoch        = epoch_q;
  assign link_state.peer_epoch   = peer_epoch_q;
  assign link_state.seen         = seen_q;
  assign link_state.enter_init   = enter_init_q;
  assign link_state.leave_active = leave_active_q;

  assign events.link_up          = link_up_q;
  assign events.link_reset       = leave_active_q;

endmodule
