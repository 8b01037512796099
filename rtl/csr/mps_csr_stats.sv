// ============================================================================
// mps_csr_stats.sv : statistics counters of one port
// ============================================================================

module mps_csr_stats (
  input logic           clk,
  input logic           rst_n,
        mps_stat_if.csr stat,

  // Clear, decoded in the setup phase and applied in the access phase
  input logic       clear_valid,
  input logic       clear_extended,
  input logic       clear_pfc,
  input logic       clear_mark,
  input logic [3:0] clear_word,

  // Read, decoded from the setup-phase address
  input  logic        read_capture,
  input  logic        read_extended,
  input  logic [ 3:0] read_word,
  output logic [31:0] read_data,

  // Drop pulses as the counters see them
  output logic drop_dest,
  output logic drop_format,
  output logic drop_group,
  output logic drop_disabled,

  // Pause and XOFF slot counters, read outside
  output logic [31:0] paused_slots,
  output logic [31:0] xoff_slots,

  // Marking counters, read outside
  output logic [31:0] marked_cells,
  output logic [31:0] marked_packets
);

  import mps_pkg::*;

  localparam int DATA_W = 32;
  localparam int WIDE_W = 64;
  localparam int INCREMENT_W = 3;
  localparam int SEGMENT_W = 8;
  localparam int SEGMENTS = WIDE_W / SEGMENT_W;

  // Counter sum in 8-bit segments. The lowest segment adds the increment,
  // and every segment above adds the carry that reaches it, which is the low
  // carry ANDed with registered all-ones flags of the segments between. No
  // carry chain runs longer than two segments, whatever the counter width.
  function automatic logic [WIDE_W-1:0] counter_sum(
    input logic [WIDE_W-1:0] value, input logic [STAT_BYTES_W-1:0] increment,
    input logic [WIDE_W/SEGMENT_W-1:0] full, input int segments);
    logic [   WIDE_W-1:0] sum;
    logic [  SEGMENT_W:0] low_sum;
    logic                 carry;
    logic [SEGMENT_W-1:0] segment;
    sum                = value;
    low_sum            = {1'b0, value[SEGMENT_W-1:0]} + (SEGMENT_W + 1)'(increment);
    sum[SEGMENT_W-1:0] = low_sum[SEGMENT_W-1:0];
    carry              = low_sum[SEGMENT_W];
    for (int k = 1; k < WIDE_W / SEGMENT_W; k++) begin
      if (k < segments) begin
        segment = value[k*SEGMENT_W+:SEGMENT_W];
        sum[k*SEGMENT_W+:SEGMENT_W] = segment + SEGMENT_W'(carry);
        carry = carry && full[k];
      end
    end
    return sum;
  endfunction

  function automatic logic [WIDE_W/SEGMENT_W-1:0] segments_full(input logic [WIDE_W-1:0] value);
    logic [WIDE_W/SEGMENT_W-1:0] full;
    for (int k = 0; k < WIDE_W / SEGMENT_W; k++) begin
      full[k] = &value[k*SEGMENT_W+:SEGMENT_W];
    end
    return full;
  endfunction

  // --------------------------------------------------------------------------
  // Counter indices
  // --------------------------------------------------------------------------
  typedef enum int {
    CNT_RX_PACKETS,
    CNT_RX_DROPS,
    CNT_TX_PACKETS,
    CNT_TX_ERRORS,
    CNT_RX_MCAST,
    CNT_DROP_DEST,
    CNT_DROP_FORMAT,
    CNT_DROP_DISABLED,
    CNT_DROP_GROUP,
    CNT_RX_CELLS,
    CNT_TX_MCAST,
    CNT_NO_CREDIT,
    CNT_NULL_CELLS,
    CNT_PAUSED_SLOTS,
    CNT_XOFF_SLOTS,
    CNT_MARKED_CELLS,
    CNT_MARKED_PACKETS,
    NUM_COUNTERS
  } counter_e;

  typedef enum int {
    WIDE_RX_BYTES,
    WIDE_TX_BYTES,
    NUM_WIDE
  } wide_e;

  // Word offsets of the extended block
  localparam logic [3:0] EXT_RX_BYTES_LO = 4'h0;
  localparam logic [3:0] EXT_RX_BYTES_HI = 4'h1;
  localparam logic [3:0] EXT_RX_MCAST = 4'h2;
  localparam logic [3:0] EXT_DROP_DEST = 4'h3;
  localparam logic [3:0] EXT_DROP_FORMAT = 4'h4;
  localparam logic [3:0] EXT_DROP_DISABLED = 4'h5;
  localparam logic [3:0] EXT_DROP_GROUP = 4'h6;
  localparam logic [3:0] EXT_RX_CELLS = 4'h7;
  localparam logic [3:0] EXT_BUF_CELLS = 4'h8;
  localparam logic [3:0] EXT_BUF_HWM = 4'h9;
  localparam logic [3:0] EXT_TX_BYTES_LO = 4'hA;
  localparam logic [3:0] EXT_TX_BYTES_HI = 4'hB;
  localparam logic [3:0] EXT_TX_MCAST = 4'hC;
  localparam logic [3:0] EXT_FIFO_HWM = 4'hD;
  localparam logic [3:0] EXT_NO_CREDIT = 4'hE;
  localparam logic [3:0] EXT_NULL_CELLS = 4'hF;

  // Extended word of each 32-bit counter, or none for the first block
  function automatic logic [3:0] extended_word(input int counter);
    case (counter)
      CNT_RX_MCAST:      return EXT_RX_MCAST;
      CNT_DROP_DEST:     return EXT_DROP_DEST;
      CNT_DROP_FORMAT:   return EXT_DROP_FORMAT;
      CNT_DROP_DISABLED: return EXT_DROP_DISABLED;
      CNT_DROP_GROUP:    return EXT_DROP_GROUP;
      CNT_RX_CELLS:      return EXT_RX_CELLS;
      CNT_TX_MCAST:      return EXT_TX_MCAST;
      CNT_NO_CREDIT:     return EXT_NO_CREDIT;
      default:           return EXT_NULL_CELLS;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Event register
  // --------------------------------------------------------------------------
  // Every pulse and byte count is registered here, and the four drop kinds
  // are summed before the register, so a counter adds a registered value.
  // The counters, their clears and INT_STATUS all see an event one cycle
  // after its unit presents it.
  logic                    rx_packet_q;
  logic                    rx_multicast_q;
  logic [STAT_BYTES_W-1:0] rx_bytes_q;
  logic                    drop_dest_q;
  logic                    drop_format_q;
  logic                    drop_disabled_q;
  logic                    drop_group_q;
  logic [ INCREMENT_W-1:0] drop_sum_q;
  logic                    cell_enqueued_q;
  logic                    no_credit_q;
  logic                    tx_packet_q;
  logic                    tx_error_q;
  logic                    tx_multicast_q;
  logic [STAT_BYTES_W-1:0] tx_bytes_q;
  logic                    null_cell_q;
  logic                    paused_slot_q;
  logic                    xoff_slot_q;
  logic                    cell_marked_q;
  logic                    tx_marked_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_packet_q     <= 1'b0;
      rx_multicast_q  <= 1'b0;
      rx_bytes_q      <= '0;
      drop_dest_q     <= 1'b0;
      drop_format_q   <= 1'b0;
      drop_disabled_q <= 1'b0;
      drop_group_q    <= 1'b0;
      drop_sum_q      <= '0;
      cell_enqueued_q <= 1'b0;
      no_credit_q     <= 1'b0;
      tx_packet_q     <= 1'b0;
      tx_error_q      <= 1'b0;
      tx_multicast_q  <= 1'b0;
      tx_bytes_q      <= '0;
      null_cell_q     <= 1'b0;
      paused_slot_q   <= 1'b0;
      xoff_slot_q     <= 1'b0;
      cell_marked_q   <= 1'b0;
      tx_marked_q     <= 1'b0;
    end else begin
      rx_packet_q <= stat.rx_packet;
      rx_multicast_q <= stat.rx_multicast;
      rx_bytes_q <= stat.rx_bytes;
      drop_dest_q <= stat.drop_dest;
      drop_format_q <= stat.drop_format;
      drop_disabled_q <= stat.drop_disabled;
      drop_group_q <= stat.drop_group;
      drop_sum_q      <= INCREMENT_W'(stat.drop_dest) + INCREMENT_W'(stat.drop_format)
                         + INCREMENT_W'(stat.drop_disabled) + INCREMENT_W'(stat.drop_group);
      cell_enqueued_q <= stat.cell_enqueued;
      no_credit_q <= stat.no_credit;
      tx_packet_q <= stat.tx_packet;
      tx_error_q <= stat.tx_error;
      tx_multicast_q <= stat.tx_multicast;
      tx_bytes_q <= stat.tx_bytes;
      null_cell_q <= stat.null_cell;
      paused_slot_q <= stat.paused_slot;
      xoff_slot_q <= stat.xoff_slot;
      cell_marked_q <= stat.cell_marked;
      tx_marked_q <= stat.tx_marked;
    end
  end

  assign drop_dest     = drop_dest_q;
  assign drop_format   = drop_format_q;
  assign drop_group    = drop_group_q;
  assign drop_disabled = drop_disabled_q;

  // --------------------------------------------------------------------------
  // Increments
  // --------------------------------------------------------------------------
  logic [NUM_COUNTERS-1:0][INCREMENT_W-1:0] increment;

  assign increment[CNT_RX_PACKETS]     = INCREMENT_W'(rx_packet_q);
  assign increment[CNT_RX_DROPS]       = drop_sum_q;
  assign increment[CNT_TX_PACKETS]     = INCREMENT_W'(tx_packet_q);
  assign increment[CNT_TX_ERRORS]      = INCREMENT_W'(tx_error_q);
  assign increment[CNT_RX_MCAST]       = INCREMENT_W'(rx_multicast_q);
  assign increment[CNT_DROP_DEST]      = INCREMENT_W'(drop_dest_q);
  assign increment[CNT_DROP_FORMAT]    = INCREMENT_W'(drop_format_q);
  assign increment[CNT_DROP_DISABLED]  = INCREMENT_W'(drop_disabled_q);
  assign increment[CNT_DROP_GROUP]     = INCREMENT_W'(drop_group_q);
  assign increment[CNT_RX_CELLS]       = INCREMENT_W'(cell_enqueued_q);
  assign increment[CNT_TX_MCAST]       = INCREMENT_W'(tx_multicast_q);
  assign increment[CNT_NO_CREDIT]      = INCREMENT_W'(no_credit_q);
  assign increment[CNT_NULL_CELLS]     = INCREMENT_W'(null_cell_q);
  assign increment[CNT_PAUSED_SLOTS]   = INCREMENT_W'(paused_slot_q);
  assign increment[CNT_XOFF_SLOTS]     = INCREMENT_W'(xoff_slot_q);
  assign increment[CNT_MARKED_CELLS]   = INCREMENT_W'(cell_marked_q);
  assign increment[CNT_MARKED_PACKETS] = INCREMENT_W'(tx_marked_q);

  // --------------------------------------------------------------------------
  // 32-bit counters
  // --------------------------------------------------------------------------
  logic [DATA_W-1:0] count_q[NUM_COUNTERS];

  for (genvar k = 0; k < NUM_COUNTERS; k++) begin : g_counter
    logic              clear;
    logic [DATA_W-1:0] value_q;

    if (k < 4) begin : g_first_block
      assign clear = clear_valid && !clear_extended && !clear_pfc && !clear_mark
                     && (clear_word == 4'(k));
    end else if (k >= CNT_MARKED_CELLS) begin : g_mark_block
      assign clear = clear_valid && clear_mark && (clear_word == 4'(k - CNT_MARKED_CELLS));
    end else if (k >= CNT_PAUSED_SLOTS) begin : g_pfc_block
      assign clear = clear_valid && clear_pfc && (clear_word == 4'(k - CNT_PAUSED_SLOTS));
    end else begin : g_extended
      assign clear = clear_valid && clear_extended && (clear_word == extended_word(k));
    end

    logic [  DATA_W-1:0] value_next;
    logic [SEGMENTS-1:0] full_q;

    // The clear selects after the adder to keep the decode off the carry chain
    assign value_next = clear ? DATA_W'(increment[k]) : DATA_W'(counter_sum(
      WIDE_W'(value_q), STAT_BYTES_W'(increment[k]), full_q, DATA_W / SEGMENT_W
    ));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        value_q <= '0;
        full_q  <= '0;
      end else begin
        value_q <= value_next;
        full_q  <= segments_full(WIDE_W'(value_next));
      end
    end

    assign count_q[k] = value_q;
  end

  // --------------------------------------------------------------------------
  // Byte counters and holding registers
  // --------------------------------------------------------------------------
  logic [NUM_WIDE-1:0][STAT_BYTES_W-1:0] byte_increment;
  logic [  WIDE_W-1:0]                   wide_q         [NUM_WIDE];
  logic [  DATA_W-1:0]                   hold_q         [NUM_WIDE];

  assign byte_increment[WIDE_RX_BYTES] = rx_bytes_q;
  assign byte_increment[WIDE_TX_BYTES] = tx_bytes_q;

  for (genvar k = 0; k < NUM_WIDE; k++) begin : g_wide
    localparam logic [3:0] LO_WORD = (k == WIDE_RX_BYTES) ? EXT_RX_BYTES_LO : EXT_TX_BYTES_LO;
    localparam logic [3:0] HI_WORD = (k == WIDE_RX_BYTES) ? EXT_RX_BYTES_HI : EXT_TX_BYTES_HI;
    logic                clear;
    logic                hold_load;
    logic [  WIDE_W-1:0] value_q;
    logic [  DATA_W-1:0] hold_value_q;
    logic [  WIDE_W-1:0] value_next;
    logic [SEGMENTS-1:0] full_q;

    assign clear = clear_valid && clear_extended
                   && ((clear_word == LO_WORD) || (clear_word == HI_WORD));
    assign hold_load = read_capture && read_extended && (read_word == LO_WORD);
    assign value_next = clear ? WIDE_W'(byte_increment[k]) : counter_sum(
      value_q, byte_increment[k], full_q, SEGMENTS
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        value_q      <= '0;
        full_q       <= '0;
        hold_value_q <= '0;
      end else begin
        value_q <= value_next;
        full_q  <= segments_full(value_next);
        if (clear) begin
          hold_value_q <= '0;
        end else if (hold_load) begin
          hold_value_q <= value_q[WIDE_W-1:DATA_W];
        end
      end
    end

    assign wide_q[k] = value_q;
    assign hold_q[k] = hold_value_q;
  end

  // --------------------------------------------------------------------------
  // Levels and high-water marks
  // --------------------------------------------------------------------------
  logic [ BUF_COUNT_W-1:0] buf_hwm_q;
  logic [FIFO_COUNT_W-1:0] fifo_hwm_q;
  logic                    buf_hwm_load;
  logic                    fifo_hwm_load;

  assign buf_hwm_load  = clear_valid && clear_extended && (clear_word == EXT_BUF_HWM);
  assign fifo_hwm_load = clear_valid && clear_extended && (clear_word == EXT_FIFO_HWM);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buf_hwm_q  <= '0;
      fifo_hwm_q <= '0;
    end else begin
      if (buf_hwm_load || (stat.cells_held > buf_hwm_q)) begin
        buf_hwm_q <= stat.cells_held;
      end
      if (fifo_hwm_load || (stat.fifo_level > fifo_hwm_q)) begin
        fifo_hwm_q <= stat.fifo_level;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  logic [DATA_W-1:0] extended_data;

  always_comb begin
    unique case (read_word)
      EXT_RX_BYTES_LO:   extended_data = wide_q[WIDE_RX_BYTES][DATA_W-1:0];
      EXT_RX_BYTES_HI:   extended_data = hold_q[WIDE_RX_BYTES];
      EXT_RX_MCAST:      extended_data = count_q[CNT_RX_MCAST];
      EXT_DROP_DEST:     extended_data = count_q[CNT_DROP_DEST];
      EXT_DROP_FORMAT:   extended_data = count_q[CNT_DROP_FORMAT];
      EXT_DROP_DISABLED: extended_data = count_q[CNT_DROP_DISABLED];
      EXT_DROP_GROUP:    extended_data = count_q[CNT_DROP_GROUP];
      EXT_RX_CELLS:      extended_data = count_q[CNT_RX_CELLS];
      EXT_BUF_CELLS:     extended_data = DATA_W'(stat.cells_held);
      EXT_BUF_HWM:       extended_data = DATA_W'(buf_hwm_q);
      EXT_TX_BYTES_LO:   extended_data = wide_q[WIDE_TX_BYTES][DATA_W-1:0];
      EXT_TX_BYTES_HI:   extended_data = hold_q[WIDE_TX_BYTES];
      EXT_TX_MCAST:      extended_data = count_q[CNT_TX_MCAST];
      EXT_FIFO_HWM:      extended_data = DATA_W'(fifo_hwm_q);
      EXT_NO_CREDIT:     extended_data = count_q[CNT_NO_CREDIT];
      default:           extended_data = count_q[CNT_NULL_CELLS];
    endcase
  end

  assign read_data = read_extended ? extended_data : count_q[$clog2(NUM_COUNTERS)'(read_word[1:0])];
  assign paused_slots = count_q[CNT_PAUSED_SLOTS];
  assign xoff_slots = count_q[CNT_XOFF_SLOTS];
  assign marked_cells = count_q[CNT_MARKED_CELLS];
  assign marked_packets = count_q[CNT_MARKED_PACKETS];

endmodule
