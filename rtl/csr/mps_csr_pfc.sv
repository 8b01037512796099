// ============================================================================
// mps_csr_pfc.sv : priority flow control registers and status
// ============================================================================

module mps_csr_pfc
  import mps_pkg::*;
#(
  parameter int                       NUM_PORTS            = 16,
  parameter int                       CLASS_LIMIT_MAX      = 16,
  parameter int                       CLASS_LIMIT_MIN      = 1,
  parameter logic [CLASS_LIMIT_W-1:0] CLASS_LIMIT_RESET    = 16,
  parameter logic [  THRESHOLD_W-1:0] XOFF_THRESHOLD_RESET = '1,
  parameter logic [  THRESHOLD_W-1:0] XON_THRESHOLD_RESET  = '1
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic          [15:0] paddr,
  input logic          [31:0] pwdata,
  input logic          [ 3:0] pstrb,
  input logic                 write_access,
        mps_pfc_if.csr        pfc         [NUM_PORTS],

  // Configuration fields
  output logic [    NUM_PORTS-1:0]                  pause_enable,
  output logic [CLASS_LIMIT_W-1:0]                  class_limit,
  output logic [  NUM_CLASSES-1:0][THRESHOLD_W-1:0] xoff_threshold,
  output logic [  NUM_CLASSES-1:0][THRESHOLD_W-1:0] xon_threshold,
  output logic [   WATCHDOG_W-1:0]                  watchdog_slots,

  // Read decode of the current address
  output logic        config_hit,
  output logic [31:0] config_data,
  output logic        status_hit,
  output logic [31:0] status_data,

  // Interrupt source
  output logic watchdog_fired
);

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam int DATA_W = 32;
  localparam int PORTS_PER_WORD = 8;
  localparam int STATUS_WORDS = (NUM_PORTS + PORTS_PER_WORD - 1) / PORTS_PER_WORD;
  localparam int STATUS_SLOTS = MAX_PORTS / PORTS_PER_WORD;

  localparam logic [15:0] ADDR_PAUSE_ENABLE_LO = 16'h0070;
  localparam logic [15:0] ADDR_PAUSE_ENABLE_HI = 16'h0074;
  localparam logic [15:0] ADDR_CLASS_LIMIT = 16'h0078;
  localparam logic [15:0] ADDR_WATCHDOG_SLOTS = 16'h007C;
  localparam logic [15:0] ADDR_XOFF_THRESHOLD = 16'h0080;
  localparam logic [15:0] ADDR_XON_THRESHOLD = 16'h0084;
  localparam logic [10:0] THRESHOLD_BASE_ROW = 11'h004;
  localparam logic [8:0] STATUS_BASE_ROW = 9'h00C;

  localparam logic [1:0] STATUS_PAUSE = 2'd0;
  localparam logic [1:0] STATUS_XOFF = 2'd1;
  localparam logic [1:0] STATUS_WATCHDOG = 2'd2;

  logic       aligned;
  logic       threshold_hit;
  logic [1:0] status_kind;
  logic [2:0] status_word;

  assign aligned = (paddr[1:0] == 2'b00);
  assign threshold_hit = aligned && (paddr[15:5] == THRESHOLD_BASE_ROW);
  assign status_kind = paddr[6:5];
  assign status_word = paddr[4:2];
  assign status_hit    = aligned && (paddr[15:7] == STATUS_BASE_ROW)
                         && (status_kind != 2'd3) && ({1'b0, status_word} < 4'(STATUS_WORDS));

  function automatic logic write_to(input logic [15:0] address);
    return write_access && (paddr == address);
  endfunction

  // Write data and strobes come in as arguments, so that a continuous
  // assignment that calls this follows them in simulation too
  function automatic logic [DATA_W-1:0] merge_bytes(
    input logic [DATA_W-1:0] current, input logic [DATA_W-1:0] data, input logic [3:0] strobe);
    logic [DATA_W-1:0] merged;
    for (int b = 0; b < DATA_W / 8; b++) begin
      merged[8*b+:8] = strobe[b] ? data[8*b+:8] : current[8*b+:8];
    end
    return merged;
  endfunction

  // --------------------------------------------------------------------------
  // Pause enables
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0] pause_enable_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_pause_enable
    localparam logic [15:0] ADDR = (p < DATA_W) ? ADDR_PAUSE_ENABLE_LO : ADDR_PAUSE_ENABLE_HI;
    localparam int BIT = p % DATA_W;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pause_enable_q[p] <= 1'b0;
      end else if (write_to(ADDR) && pstrb[BIT/8]) begin
        pause_enable_q[p] <= pwdata[BIT];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Class limit and watchdog time
  // --------------------------------------------------------------------------
  logic [CLASS_LIMIT_W-1:0] class_limit_q;
  logic [CLASS_LIMIT_W-1:0] class_limit_written;
  logic [   WATCHDOG_W-1:0] watchdog_slots_q;

  // A write above the rule's maximum stores the maximum, and a write of 0
  // stores the minimum
  assign class_limit_written = CLASS_LIMIT_W'(merge_bytes(32'(class_limit_q), pwdata, pstrb));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_limit_q    <= CLASS_LIMIT_RESET;
      watchdog_slots_q <= '0;
    end else begin
      if (write_to(ADDR_CLASS_LIMIT)) begin
        if (class_limit_written > CLASS_LIMIT_W'(CLASS_LIMIT_MAX)) begin
          class_limit_q <= CLASS_LIMIT_W'(CLASS_LIMIT_MAX);
        end else if (class_limit_written < CLASS_LIMIT_W'(CLASS_LIMIT_MIN)) begin
          class_limit_q <= CLASS_LIMIT_W'(CLASS_LIMIT_MIN);
        end else begin
          class_limit_q <= class_limit_written;
        end
      end
      if (write_to(ADDR_WATCHDOG_SLOTS)) begin
        watchdog_slots_q <= WATCHDOG_W'(merge_bytes(32'(watchdog_slots_q), pwdata, pstrb));
      end
    end
  end

  // --------------------------------------------------------------------------
  // XOFF and XON thresholds
  // --------------------------------------------------------------------------
  logic [NUM_CLASSES-1:0][THRESHOLD_W-1:0] xoff_threshold_q;
  logic [NUM_CLASSES-1:0][THRESHOLD_W-1:0] xon_threshold_q;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_threshold
    localparam logic [15:0] XOFF_ADDR = ADDR_XOFF_THRESHOLD + 16'(8 * c);
    localparam logic [15:0] XON_ADDR = ADDR_XON_THRESHOLD + 16'(8 * c);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        xoff_threshold_q[c] <= XOFF_THRESHOLD_RESET;
        xon_threshold_q[c]  <= XON_THRESHOLD_RESET;
      end else begin
        if (write_to(XOFF_ADDR)) begin
          xoff_threshold_q[c] <= THRESHOLD_W'(merge_bytes(32'(xoff_threshold_q[c]), pwdata, pstrb));
        end
        if (write_to(XON_ADDR)) begin
          xon_threshold_q[c] <= THRESHOLD_W'(merge_bytes(32'(xon_threshold_q[c]), pwdata, pstrb));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Status inputs
  // --------------------------------------------------------------------------
  // The paused bits and XOFF levels come from registers in their units and
  // are read in the cycle of the read. Watchdog pulses are registered at the
  // block input, like the statistics events.
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] paused_level;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] xoff_level;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] watchdog_pulse;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] watchdog_event_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_level
    assign paused_level[p]   = pfc[p].paused;
    assign xoff_level[p]     = pfc[p].xoff;
    assign watchdog_pulse[p] = pfc[p].watchdog;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watchdog_event_q <= '0;
    end else begin
      watchdog_event_q <= watchdog_pulse;
    end
  end

  // --------------------------------------------------------------------------
  // Watchdog status
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] watchdog_status_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] watchdog_status_next;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] watchdog_clear;
  logic                                  watchdog_write;

  assign watchdog_write = write_access && status_hit && (status_kind == STATUS_WATCHDOG);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_watchdog
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      localparam int BIT = NUM_CLASSES * (p % PORTS_PER_WORD) + c;

      assign watchdog_clear[p][c] = watchdog_write && (status_word == 3'(p / PORTS_PER_WORD))
                                    && pstrb[BIT/8] && pwdata[BIT];
    end
  end

  // A set and a clear of one bit in the same cycle leave the bit set. Every
  // firing sets the interrupt, also for a bit that is set already.
  assign watchdog_status_next = (watchdog_status_q & ~watchdog_clear) | watchdog_event_q;
  assign watchdog_fired       = |watchdog_event_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watchdog_status_q <= '0;
    end else begin
      watchdog_status_q <= watchdog_status_next;
    end
  end

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  logic [STATUS_SLOTS-1:0][DATA_W-1:0] pause_words;
  logic [STATUS_SLOTS-1:0][DATA_W-1:0] xoff_words;
  logic [STATUS_SLOTS-1:0][DATA_W-1:0] watchdog_words;
  logic [    2*DATA_W-1:0]             pause_enable_word;

  assign pause_words       = (STATUS_SLOTS * DATA_W)'(paused_level);
  assign xoff_words        = (STATUS_SLOTS * DATA_W)'(xoff_level);
  assign watchdog_words    = (STATUS_SLOTS * DATA_W)'(watchdog_status_q);
  assign pause_enable_word = (2 * DATA_W)'(pause_enable_q);

  always_comb begin
    status_data = '0;
    if (status_hit) begin
      case (status_kind)
        STATUS_PAUSE: status_data = pause_words[status_word];
        STATUS_XOFF:  status_data = xoff_words[status_word];
        default:      status_data = watchdog_words[status_word];
      endcase
    end
  end

  always_comb begin
    config_hit  = 1'b1;
    config_data = '0;
    if (threshold_hit) begin
      config_data = paddr[2] ? DATA_W'(xon_threshold_q[paddr[4:3]])
                             : DATA_W'(xoff_threshold_q[paddr[4:3]]);
    end else begin
      case (paddr)
        ADDR_PAUSE_ENABLE_LO: config_data = pause_enable_word[DATA_W-1:0];
        ADDR_PAUSE_ENABLE_HI: config_data = pause_enable_word[2*DATA_W-1:DATA_W];
        ADDR_CLASS_LIMIT:     config_data = DATA_W'(class_limit_q);
        ADDR_WATCHDOG_SLOTS:  config_data = DATA_W'(watchdog_slots_q);
        default:              config_hit = 1'b0;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Configuration outputs
  // --------------------------------------------------------------------------
  assign pause_enable   = pause_enable_q;
  assign class_limit    = class_limit_q;
  assign xoff_threshold = xoff_threshold_q;
  assign xon_threshold  = xon_threshold_q;
  assign watchdog_slots = watchdog_slots_q;

endmodule
