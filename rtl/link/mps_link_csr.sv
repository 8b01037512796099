// ============================================================================
// mps_link_csr.sv : cell link APB4 registers and counters
// ============================================================================

module mps_link_csr
  import mps_link_pkg::*;
#(
  parameter int                      REPLAY_CELLS       = 128,
  parameter int                      RX_CREDITS         = 128,
  parameter logic [LINK_TIMER_W-1:0] REPLAY_TIMER_RESET = LINK_REPLAY_TIMER_RESET,
  parameter logic [LINK_TIMER_W-1:0] LOSS_TIME_RESET    = LINK_LOSS_TIME_RESET,
  parameter logic [LINK_TIMER_W-1:0] HOLDOFF_RESET      = LINK_HOLDOFF_RESET
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   psel,
  input  logic                   penable,
  input  logic                   pwrite,
  input  logic [LINK_ADDR_W-1:0] paddr,
  input  logic [           31:0] pwdata,
  input  logic [            3:0] pstrb,
  // Protection attributes are accepted and ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [            2:0] pprot,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [           31:0] prdata,
  output logic                   pready,
  output logic                   pslverr,

         mps_link_cfg_if.csr    cfg,
         mps_link_state_if.unit link_state,
  input  logic                  rx_up,
         mps_link_event_if.csr  events,
  output logic                  irq
);

  localparam int DATA_W = 32;
  localparam int COUNTER_INDEX_W = $clog2(LINK_NUM_COUNTERS);
  localparam int PARAM_W = 10;

  localparam logic [DATA_W-1:0] PARAMS_VALUE = {
    6'd0, PARAM_W'(REPLAY_CELLS), 6'd0, PARAM_W'(RX_CREDITS)
  };

  // --------------------------------------------------------------------------
  // Access
  // --------------------------------------------------------------------------
  // An access waits while the block is in reset and completes in the first
  // cycle after it
  logic access;
  logic write_access;

  assign access       = psel && penable && rst_n;
  assign write_access = access && pwrite;
  assign pready       = access;

  function automatic logic [DATA_W-1:0] merge_bytes(
    input logic [DATA_W-1:0] current, input logic [DATA_W-1:0] data, input logic [3:0] strobe);
    logic [DATA_W-1:0] merged;
    for (int b = 0; b < DATA_W / 8; b++) begin
      merged[8*b+:8] = strobe[b] ? data[8*b+:8] : current[8*b+:8];
    end
    return merged;
  endfunction

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------
  logic counter_hit;
  logic writable_hit;
  logic readonly_hit;
  logic address_error;

  assign counter_hit   = (paddr[LINK_ADDR_W-1:6] == LINK_ADDR_COUNTERS[LINK_ADDR_W-1:6])
                         && (paddr[1:0] == 2'b00);

  always_comb begin
    writable_hit = 1'b0;
    readonly_hit = 1'b0;
    case (paddr)
      LINK_ADDR_CONTROL,
      LINK_ADDR_REPLAY_TIMER,
      LINK_ADDR_RETRY_LIMIT,
      LINK_ADDR_LOSS_TIME,
      LINK_ADDR_HOLDOFF,
      LINK_ADDR_INT_STATUS,
      LINK_ADDR_INT_ENABLE:
      writable_hit = 1'b1;
      LINK_ADDR_STATUS, LINK_ADDR_PARAMS: readonly_hit = 1'b1;
      default: readonly_hit = counter_hit;
    endcase
  end

  assign address_error = pwrite ? !writable_hit : !(writable_hit || readonly_hit);

  // The address and direction are sampled in every cycle, reset included, so
  // an access phase in the first cycle after reset reads from its own setup
  // phase. APB holds both from setup to the end of the access.
  logic [LINK_ADDR_W-1:0] read_address_q;
  logic                   error_q;

  always_ff @(posedge clk) begin
    read_address_q <= paddr;
    error_q        <= address_error;
  end

  assign pslverr = access && error_q;

  // --------------------------------------------------------------------------
  // Configuration registers
  // --------------------------------------------------------------------------
  logic                    enable_q;
  logic [LINK_TIMER_W-1:0] replay_timer_q;
  logic [LINK_LIMIT_W-1:0] retry_limit_q;
  logic [LINK_TIMER_W-1:0] loss_time_q;
  logic [LINK_TIMER_W-1:0] holdoff_q;
  logic [  LINK_INT_W-1:0] int_enable_q;
  logic [      DATA_W-1:0] write_value;

  always_comb begin
    write_value = '0;
    case (paddr)
      LINK_ADDR_CONTROL:      write_value = 32'(enable_q);
      LINK_ADDR_REPLAY_TIMER: write_value = 32'(replay_timer_q);
      LINK_ADDR_RETRY_LIMIT:  write_value = 32'(retry_limit_q);
      LINK_ADDR_LOSS_TIME:    write_value = 32'(loss_time_q);
      LINK_ADDR_HOLDOFF:      write_value = 32'(holdoff_q);
      LINK_ADDR_INT_ENABLE:   write_value = 32'(int_enable_q);
      default:                write_value = '0;
    endcase
    write_value = merge_bytes(write_value, pwdata, pstrb);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q       <= 1'b1;
      replay_timer_q <= REPLAY_TIMER_RESET;
      retry_limit_q  <= LINK_RETRY_LIMIT_RESET;
      loss_time_q    <= LOSS_TIME_RESET;
      holdoff_q      <= HOLDOFF_RESET;
      int_enable_q   <= '0;
    end else if (write_access) begin
      case (paddr)
        LINK_ADDR_CONTROL:      enable_q <= write_value[0];
        LINK_ADDR_REPLAY_TIMER: replay_timer_q <= write_value[LINK_TIMER_W-1:0];
        LINK_ADDR_RETRY_LIMIT:  retry_limit_q <= write_value[LINK_LIMIT_W-1:0];
        LINK_ADDR_LOSS_TIME:    loss_time_q <= write_value[LINK_TIMER_W-1:0];
        LINK_ADDR_HOLDOFF:      holdoff_q <= write_value[LINK_TIMER_W-1:0];
        LINK_ADDR_INT_ENABLE:   int_enable_q <= write_value[LINK_INT_W-1:0];
        default:                ;
      endcase
    end
  end

  // The transmitter treats periods below 64 as 64, so the written value is
  // kept and read back as written
  assign cfg.enable       = enable_q;
  assign cfg.replay_timer = replay_timer_q;
  assign cfg.retry_limit  = retry_limit_q;
  assign cfg.loss_time    = loss_time_q;
  assign cfg.holdoff      = holdoff_q;

  // --------------------------------------------------------------------------
  // Interrupts
  // --------------------------------------------------------------------------
  logic [LINK_INT_W-1:0] int_status_q;
  logic [LINK_INT_W-1:0] int_set;
  logic [LINK_INT_W-1:0] int_clear;

  always_comb begin
    int_set                 = '0;
    int_set[LINK_INT_UP]    = events.link_up;
    int_set[LINK_INT_RESET] = events.link_reset;
    int_set[LINK_INT_RETRY] = events.retry_error;
    int_set[LINK_INT_CELL]  = events.cell_error;
  end

  assign int_clear = (write_access && (paddr == LINK_ADDR_INT_STATUS) && pstrb[0]) ?
                     pwdata[LINK_INT_W-1:0] : '0;

  // An event in the cycle of its clear sets the bit again
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_status_q <= '0;
    end else begin
      int_status_q <= (int_status_q & ~int_clear) | int_set;
    end
  end

  assign irq = |(int_status_q & int_enable_q);

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  logic [LINK_NUM_COUNTERS-1:0]                     count_event;
  logic [LINK_NUM_COUNTERS-1:0][LINK_COUNTER_W-1:0] counter_q;

  always_comb begin
    count_event                      = '0;
    count_event[CNT_FRAMES_SENT]     = events.frame_sent;
    count_event[CNT_FRAMES_RECEIVED] = events.frame_received;
    count_event[CNT_DATA_SENT]       = events.data_sent;
    count_event[CNT_DATA_REPLAYED]   = events.data_replayed;
    count_event[CNT_CRC_ERRORS]      = events.crc_error;
    count_event[CNT_FRAME_ERRORS]    = events.frame_error;
    count_event[CNT_SEQ_ERRORS]      = events.seq_error;
    count_event[CNT_DUPLICATES]      = events.duplicate;
    count_event[CNT_NAKS_SENT]       = events.nak_sent;
    count_event[CNT_NAKS_RECEIVED]   = events.nak_received;
    count_event[CNT_TIMER_EXPIRIES]  = events.timer_expiry;
    count_event[CNT_LINK_RESETS]     = events.link_reset;
    count_event[CNT_CELLS_DISCARDED] = events.discard_valid;
    count_event[CNT_CELLS_ACCEPTED]  = events.cell_accepted;
    count_event[CNT_CELLS_DELIVERED] = events.cell_delivered;
    count_event[CNT_STALE_FRAMES]    = events.stale_frame;
  end

  // The events are registered before the adders, because the PHY ready and
  // the replay pointers reach them through the event logic of the units
  logic [LINK_NUM_COUNTERS-1:0] count_event_q;
  logic [         LINK_SEQ_W:0] discard_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_event_q   <= '0;
      discard_count_q <= '0;
    end else begin
      count_event_q   <= count_event;
      discard_count_q <= events.discard_count;
    end
  end

  for (genvar index = 0; index < LINK_NUM_COUNTERS; index++) begin : g_counter
    logic [LINK_COUNTER_W-1:0] step;

    if (index == CNT_CELLS_DISCARDED) begin : g_discard
      assign step = LINK_COUNTER_W'(discard_count_q);
    end else begin : g_single
      assign step = LINK_COUNTER_W'(1);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        counter_q[index] <= '0;
      end else if (count_event_q[index]) begin
        counter_q[index] <= counter_q[index] + step;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  logic [DATA_W-1:0] status_word;
  logic              read_counter;

  assign status_word = {
    25'd0,
    events.retry_over,
    link_state.seen,
    link_state.peer_epoch,
    link_state.epoch,
    rx_up,
    link_state.state
  };

  assign read_counter = (read_address_q[LINK_ADDR_W-1:6] == LINK_ADDR_COUNTERS[LINK_ADDR_W-1:6])
                        && (read_address_q[1:0] == 2'b00);

  always_comb begin
    prdata = '0;
    if (read_counter) begin
      prdata = counter_q[read_address_q[2+:COUNTER_INDEX_W]];
    end else begin
      case (read_address_q)
        LINK_ADDR_CONTROL:      prdata = 32'(enable_q);
        LINK_ADDR_REPLAY_TIMER: prdata = 32'(replay_timer_q);
        LINK_ADDR_RETRY_LIMIT:  prdata = 32'(retry_limit_q);
        LINK_ADDR_LOSS_TIME:    prdata = 32'(loss_time_q);
        LINK_ADDR_HOLDOFF:      prdata = 32'(holdoff_q);
        LINK_ADDR_STATUS:       prdata = status_word;
        LINK_ADDR_INT_STATUS:   prdata = 32'(int_status_q);
        LINK_ADDR_INT_ENABLE:   prdata = 32'(int_enable_q);
        LINK_ADDR_PARAMS:       prdata = PARAMS_VALUE;
        default:                prdata = '0;
      endcase
    end
  end

endmodule
