// ============================================================================
// tb_csr.sv : APB test of every register against a register model
// ============================================================================

module tb_csr #(
  parameter int NUM_PORTS     = 16,
  parameter int NUM_SEARCHERS = (NUM_PORTS > 16) ? 8 : 4,
  parameter int NUM_CELLS     = (NUM_PORTS > 16) ? 1024 : 512
);

  import mps_pkg::*;

  // --------------------------------------------------------------------------
  // Register map, typed from the register table
  // --------------------------------------------------------------------------
  typedef enum int {
    ACCESS_RO,
    ACCESS_WO,
    ACCESS_RW,
    ACCESS_W1C
  } access_e;

  typedef struct {
    logic [15:0] address;
    string       name;
    access_e     access;
    logic [31:0] reset_value;
    logic [31:0] mask;
  } register_t;

  localparam int NUM_REGISTERS = 55;
  localparam int NUM_FIRST     = 4;
  localparam int NUM_EXTENDED  = 16;
  localparam int NUM_GROUPS_TB = 64;

  localparam logic [15:0] FIRST_BASE    = 16'h0100;
  localparam logic [15:0] GROUP_BASE    = 16'h0800;
  localparam logic [15:0] EXTENDED_BASE = 16'h1000;
  localparam logic [15:0] STATUS_BASE   = 16'h0600;
  localparam logic [15:0] PFC_BASE      = 16'h2000;
  localparam logic [15:0] MARK_BASE     = 16'h2400;

  // Priority flow control: status words of eight ports, three kinds of them,
  // and two slot counters per port
  localparam int STATUS_WORDS = (NUM_PORTS + 7) / 8;
  localparam int STATUS_PAUSE    = 0;
  localparam int STATUS_XOFF     = 1;
  localparam int STATUS_WATCHDOG = 2;
  localparam int NUM_STATUS_KINDS = 3;
  localparam int PFC_PAUSED_SLOTS = 0;
  localparam int PFC_XOFF_SLOTS   = 1;

  // Congestion marking: enable, seed, four registers per class and two
  // counters per port
  localparam int MARK_MARKED_CELLS   = 0;
  localparam int MARK_MARKED_PACKETS = 1;
  localparam logic [31:0] MARK_LIMITS_MASK  = 32'h07FF_07FF;
  localparam logic [31:0] QUEUE_LIMITS_RESET = 32'h0040_0010;
  localparam logic [31:0] QUEUE_SLOPE_RESET  = 32'h0555;
  localparam logic [31:0] CLASS_LIMITS_RESET = 32'h0100_0040;
  localparam logic [31:0] CLASS_SLOPE_RESET  = 32'h0155;
  localparam logic [31:0] MARK_SEED_RESET    = 32'hACE1;

  // Class limit: the largest L of the rule 3(L + K) + R <= 64 with K = 3 and
  // R = 5, a write of 0 stores 1. Thresholds reset to an eighth and a
  // sixteenth of the cells per input.
  localparam int CLASS_LIMIT_MAX   = 16;
  localparam int CLASS_LIMIT_MIN   = 1;
  localparam int CLASS_LIMIT_RESET = 16;
  localparam int XOFF_RESET        = NUM_CELLS / 8;
  localparam int XON_RESET         = NUM_CELLS / 16;

  // Extended block words
  localparam int EXT_RX_BYTES_LO   = 0;
  localparam int EXT_RX_BYTES_HI   = 1;
  localparam int EXT_RX_MCAST      = 2;
  localparam int EXT_DROP_DEST     = 3;
  localparam int EXT_DROP_FORMAT   = 4;
  localparam int EXT_DROP_DISABLED = 5;
  localparam int EXT_DROP_GROUP    = 6;
  localparam int EXT_RX_CELLS      = 7;
  localparam int EXT_BUF_CELLS     = 8;
  localparam int EXT_BUF_HWM       = 9;
  localparam int EXT_TX_BYTES_LO   = 10;
  localparam int EXT_TX_BYTES_HI   = 11;
  localparam int EXT_TX_MCAST      = 12;
  localparam int EXT_FIFO_HWM      = 13;
  localparam int EXT_NO_CREDIT     = 14;
  localparam int EXT_NULL_CELLS    = 15;

  register_t registers [NUM_REGISTERS];

  function automatic logic [31:0] port_mask(input int word);
    logic [31:0] mask;
    for (int b = 0; b < 32; b++) begin
      mask[b] = (32 * word + b < NUM_PORTS);
    end
    return mask;
  endfunction

  initial begin
    registers[0]  = '{16'h0000, "ID",               ACCESS_RO,  32'h4D50_5331, 32'hFFFF_FFFF};
    registers[1]  = '{16'h0004, "BUILD",            ACCESS_RO,
                      {16'(NUM_CELLS), 8'(NUM_SEARCHERS), 8'(NUM_PORTS)},    32'hFFFF_FFFF};
    registers[2]  = '{16'h0008, "CONTROL",          ACCESS_WO,  32'h0,         32'h0000_0001};
    registers[3]  = '{16'h000C, "WEIGHT_MODE",      ACCESS_RW,  32'h0,         32'h0000_0001};
    registers[4]  = '{16'h0010, "CLASS_WEIGHT",     ACCESS_RW,  32'h1111,      32'h0000_FFFF};
    registers[5]  = '{16'h0014, "AGE_THRESHOLD",    ACCESS_RW,  32'h0400,      32'h0000_FFFF};
    registers[6]  = '{16'h0018, "AGE_BOOST",        ACCESS_RW,  32'h40,        32'h0000_00FF};
    registers[7]  = '{16'h001C, "MC_AGE_THRESHOLD", ACCESS_RW,  32'h0400,      32'h0000_FFFF};
    registers[8]  = '{16'h0020, "PACK_TIMEOUT",     ACCESS_RW,  32'h0040,      32'h0000_FFFF};
    registers[9]  = '{16'h0024, "RND_SEED",         ACCESS_RW,  32'h2545_F491, 32'hFFFF_FFFF};
    registers[10] = '{16'h0028, "SEARCH_SEED",      ACCESS_RW,  32'h9E37_79B9, 32'hFFFF_FFFF};
    registers[11] = '{16'h0030, "INT_STATUS",       ACCESS_W1C, 32'h0,         32'h0000_007F};
    registers[12] = '{16'h0034, "INT_ENABLE",       ACCESS_RW,  32'h0,         32'h0000_007F};
    registers[13] = '{16'h0040, "INPUT_ENABLE_LO",  ACCESS_RW,  port_mask(0),  port_mask(0)};
    registers[14] = '{16'h0044, "INPUT_ENABLE_HI",  ACCESS_RW,  port_mask(1),  port_mask(1)};
    registers[15] = '{16'h0048, "OUTPUT_ENABLE_LO", ACCESS_RW,  port_mask(0),  port_mask(0)};
    registers[16] = '{16'h004C, "OUTPUT_ENABLE_HI", ACCESS_RW,  port_mask(1),  port_mask(1)};
    registers[17] = '{16'h0050, "INPUT_ACTIVE_LO",  ACCESS_RO,  port_mask(0),  port_mask(0)};
    registers[18] = '{16'h0054, "INPUT_ACTIVE_HI",  ACCESS_RO,  port_mask(1),  port_mask(1)};
    registers[19] = '{16'h0058, "OUTPUT_ACTIVE_LO", ACCESS_RO,  port_mask(0),  port_mask(0)};
    registers[20] = '{16'h005C, "OUTPUT_ACTIVE_HI", ACCESS_RO,  port_mask(1),  port_mask(1)};
    registers[21] = '{16'h0060, "INPUT_DONE_LO",    ACCESS_RO,  32'h0,         port_mask(0)};
    registers[22] = '{16'h0064, "INPUT_DONE_HI",    ACCESS_RO,  32'h0,         port_mask(1)};
    registers[23] = '{16'h0068, "OUTPUT_DONE_LO",   ACCESS_RO,  32'h0,         port_mask(0)};
    registers[24] = '{16'h006C, "OUTPUT_DONE_HI",   ACCESS_RO,  32'h0,         port_mask(1)};
    registers[25] = '{16'h0070, "PAUSE_ENABLE_LO",  ACCESS_RW,  32'h0,         port_mask(0)};
    registers[26] = '{16'h0074, "PAUSE_ENABLE_HI",  ACCESS_RW,  32'h0,         port_mask(1)};
    registers[27] = '{16'h0078, "CLASS_LIMIT",      ACCESS_RW,  32'(CLASS_LIMIT_RESET),
                      32'h0000_007F};
    registers[28] = '{16'h007C, "WATCHDOG_SLOTS",   ACCESS_RW,  32'h0,         32'h0000_FFFF};
    for (int c = 0; c < 4; c++) begin
      registers[29+2*c] = '{16'(32'h80 + 8 * c), $sformatf("XOFF_THRESHOLD[%0d]", c), ACCESS_RW,
                            32'(XOFF_RESET), 32'h0000_07FF};
      registers[30+2*c] = '{16'(32'h84 + 8 * c), $sformatf("XON_THRESHOLD[%0d]", c), ACCESS_RW,
                            32'(XON_RESET), 32'h0000_07FF};
    end
    registers[37] = '{16'h00A0, "MARK_ENABLE",      ACCESS_RW,  32'h0,         32'h0000_000F};
    registers[38] = '{16'h00A4, "MARK_SEED",        ACCESS_RW,  MARK_SEED_RESET, 32'h0000_FFFF};
    for (int c = 0; c < 4; c++) begin
      registers[39+4*c] = '{16'(32'hC0 + 16 * c), $sformatf("MARK_QUEUE_LIMITS[%0d]", c),
                            ACCESS_RW, QUEUE_LIMITS_RESET, MARK_LIMITS_MASK};
      registers[40+4*c] = '{16'(32'hC4 + 16 * c), $sformatf("MARK_QUEUE_SLOPE[%0d]", c),
                            ACCESS_RW, QUEUE_SLOPE_RESET, 32'h0000_FFFF};
      registers[41+4*c] = '{16'(32'hC8 + 16 * c), $sformatf("MARK_CLASS_LIMITS[%0d]", c),
                            ACCESS_RW, CLASS_LIMITS_RESET, MARK_LIMITS_MASK};
      registers[42+4*c] = '{16'(32'hCC + 16 * c), $sformatf("MARK_CLASS_SLOPE[%0d]", c),
                            ACCESS_RW, CLASS_SLOPE_RESET, 32'h0000_FFFF};
    end
  end

  localparam int REG_CONTROL    = 2;
  localparam int REG_INT_STATUS = 11;
  localparam int REG_INT_ENABLE = 12;
  localparam int REG_INPUT_ENABLE_LO  = 13;
  localparam int REG_INPUT_ENABLE_HI  = 14;
  localparam int REG_OUTPUT_ENABLE_LO = 15;
  localparam int REG_OUTPUT_ENABLE_HI = 16;
  localparam int REG_INPUT_ACTIVE_LO  = 17;
  localparam int REG_OUTPUT_DONE_HI   = 24;
  localparam int REG_PAUSE_ENABLE_LO  = 25;
  localparam int REG_PAUSE_ENABLE_HI  = 26;
  localparam int REG_CLASS_LIMIT      = 27;
  localparam int REG_WATCHDOG_SLOTS   = 28;
  localparam int REG_XOFF_THRESHOLD   = 29;
  localparam int REG_MARK_ENABLE      = 37;
  localparam int REG_MARK_SEED        = 38;
  localparam int REG_MARK_CLASS       = 39;

  // INT_STATUS bits
  localparam int INT_DEST     = 0;
  localparam int INT_FORMAT   = 1;
  localparam int INT_GROUP    = 2;
  localparam int INT_DISABLED    = 3;
  localparam int INT_INPUT_DONE  = 4;
  localparam int INT_OUTPUT_DONE = 5;
  localparam int INT_WATCHDOG    = 6;
  localparam int DROP_KINDS      = 4;
  localparam int INT_W           = 7;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------
  logic        clk;
  logic        rst_n;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  mps_cfg_if #(.NUM_PORTS(NUM_PORTS)) cfg ();
  mps_stat_if                         stat [NUM_PORTS] ();
  mps_port_if #(.NUM_PORTS(NUM_PORTS)) port_state [NUM_PORTS] ();
  mps_pfc_if                          pfc [NUM_PORTS] ();

  logic [3:0] paused_level  [NUM_PORTS];
  logic [3:0] xoff_level    [NUM_PORTS];
  logic [3:0] watchdog_pulse[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_pfc
    assign pfc[p].paused   = paused_level[p];
    assign pfc[p].watchdog = watchdog_pulse[p];
    assign pfc[p].xoff     = xoff_level[p];
  end

  mps_csr #(
    .NUM_PORTS     (NUM_PORTS),
    .NUM_SEARCHERS (NUM_SEARCHERS),
    .NUM_CELLS     (NUM_CELLS)
  ) u_dut (
    .clk     (clk),
    .rst_n   (rst_n),
    .psel    (psel),
    .penable (penable),
    .pwrite  (pwrite),
    .paddr   (paddr),
    .pwdata  (pwdata),
    .pstrb   (pstrb),
    .pprot   (pprot),
    .prdata  (prdata),
    .pready  (pready),
    .pslverr (pslverr),
    .cfg     (cfg),
    .stat    (stat),
    .port    (port_state),
    .pfc     (pfc),
    .irq     (irq)
  );

  // --------------------------------------------------------------------------
  // Statistics stimulus
  // --------------------------------------------------------------------------
  typedef enum int {
    EV_RX_PACKET,
    EV_RX_MCAST,
    EV_DEST,
    EV_FORMAT,
    EV_DISABLED,
    EV_GROUP,
    EV_CELL,
    EV_NO_CREDIT,
    EV_TX_PACKET,
    EV_TX_ERROR,
    EV_TX_MCAST,
    EV_NULL,
    EV_PAUSED_SLOT,
    EV_XOFF_SLOT,
    EV_CELL_MARKED,
    EV_TX_MARKED,
    NUM_EVENTS
  } event_e;

  logic [NUM_EVENTS-1:0] events    [NUM_PORTS];
  logic [5:0]            rx_bytes  [NUM_PORTS];
  logic [5:0]            tx_bytes  [NUM_PORTS];

  // The block registers every event at its input, so the counters and
  // INT_STATUS take the events of the cycle before
  logic [NUM_EVENTS-1:0] seen_events  [NUM_PORTS];
  logic [5:0]            seen_rx_bytes[NUM_PORTS];
  logic [5:0]            seen_tx_bytes[NUM_PORTS];
  logic [10:0]           buf_level [NUM_PORTS];
  logic [6:0]            fifo_level[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_stat
    assign stat[p].rx_packet     = events[p][EV_RX_PACKET];
    assign stat[p].rx_multicast  = events[p][EV_RX_MCAST];
    assign stat[p].rx_bytes      = rx_bytes[p];
    assign stat[p].drop_dest     = events[p][EV_DEST];
    assign stat[p].drop_format   = events[p][EV_FORMAT];
    assign stat[p].drop_disabled = events[p][EV_DISABLED];
    assign stat[p].drop_group    = events[p][EV_GROUP];
    assign stat[p].cell_enqueued = events[p][EV_CELL];
    assign stat[p].cells_held    = buf_level[p];
    assign stat[p].no_credit     = events[p][EV_NO_CREDIT];
    assign stat[p].tx_packet     = events[p][EV_TX_PACKET];
    assign stat[p].tx_error      = events[p][EV_TX_ERROR];
    assign stat[p].tx_multicast  = events[p][EV_TX_MCAST];
    assign stat[p].tx_bytes      = tx_bytes[p];
    assign stat[p].null_cell     = events[p][EV_NULL];
    assign stat[p].fifo_level    = fifo_level[p];
    assign stat[p].paused_slot   = events[p][EV_PAUSED_SLOT];
    assign stat[p].xoff_slot     = events[p][EV_XOFF_SLOT];
    assign stat[p].cell_marked   = events[p][EV_CELL_MARKED];
    assign stat[p].tx_marked     = events[p][EV_TX_MARKED];
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Generator
  // --------------------------------------------------------------------------
  longint unsigned state;

  function automatic longint unsigned next_random();
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state;
  endfunction

  // --------------------------------------------------------------------------
  // Address classes
  // --------------------------------------------------------------------------
  typedef enum int {
    AREA_NONE,
    AREA_REGISTER,
    AREA_FIRST,
    AREA_EXTENDED,
    AREA_GROUP,
    AREA_STATUS,
    AREA_PFC,
    AREA_MARK
  } area_e;

  function automatic int register_index(input logic [15:0] address);
    for (int r = 0; r < NUM_REGISTERS; r++) begin
      if (registers[r].address == address) begin
        return r;
      end
    end
    return -1;
  endfunction

  // Area of an address, with the register, port or group and the word in it
  function automatic area_e classify(input logic [15:0] address, output int index,
                                     output int word);
    int value;
    value = int'(address);
    index = 0;
    word  = 0;
    if (address[1:0] != 2'b00) begin
      return AREA_NONE;
    end
    if (register_index(address) >= 0) begin
      index = register_index(address);
      return AREA_REGISTER;
    end
    if (value >= 'h100 && value < 'h100 + 16 * NUM_PORTS) begin
      index = (value - 'h100) / 16;
      word  = (value % 16) / 4;
      return AREA_FIRST;
    end
    if (value >= 'h800 && value < 'h800 + 8 * NUM_GROUPS_TB) begin
      index = (value - 'h800) / 8;
      word  = (value % 8) / 4;
      return AREA_GROUP;
    end
    if (value >= 'h1000 && value < 'h1000 + 64 * NUM_PORTS) begin
      index = (value - 'h1000) / 64;
      word  = (value % 64) / 4;
      return AREA_EXTENDED;
    end
    // Status: index is the kind, word the group of eight ports
    if (value >= 'h600 && value < 'h600 + 32 * NUM_STATUS_KINDS
        && (value % 32) / 4 < STATUS_WORDS) begin
      index = (value - 'h600) / 32;
      word  = (value % 32) / 4;
      return AREA_STATUS;
    end
    if (value >= 'h2000 && value < 'h2000 + 8 * NUM_PORTS) begin
      index = (value - 'h2000) / 8;
      word  = (value % 8) / 4;
      return AREA_PFC;
    end
    if (value >= 'h2400 && value < 'h2400 + 8 * NUM_PORTS) begin
      index = (value - 'h2400) / 8;
      word  = (value % 8) / 4;
      return AREA_MARK;
    end
    return AREA_NONE;
  endfunction

  function automatic logic [15:0] first_address(input int port, input int word);
    return 16'(32'h100 + 16 * port + 4 * word);
  endfunction

  function automatic logic [15:0] extended_address(input int port, input int word);
    return 16'(32'h1000 + 64 * port + 4 * word);
  endfunction

  function automatic logic [15:0] group_address(input int group, input int word);
    return 16'(32'h800 + 8 * group + 4 * word);
  endfunction

  function automatic logic [15:0] status_address(input int kind, input int word);
    return 16'(32'h600 + 32 * kind + 4 * word);
  endfunction

  function automatic logic [15:0] pfc_address(input int port, input int word);
    return 16'(32'h2000 + 8 * port + 4 * word);
  endfunction

  function automatic logic [15:0] mark_address(input int port, input int word);
    return 16'(32'h2400 + 8 * port + 4 * word);
  endfunction

  function automatic logic [15:0] mark_class_address(input int class_index, input int word);
    return 16'(32'hC0 + 16 * class_index + 4 * word);
  endfunction

  // Status word of eight ports: bit 4q + c is class c of port 8w + q
  function automatic logic [31:0] status_word(input logic [3:0] bits[NUM_PORTS], input int word);
    logic [31:0] value;
    value = '0;
    for (int q = 0; q < 8; q++) begin
      if (8 * word + q < NUM_PORTS) begin
        value[4*q+:4] = bits[8*word+q];
      end
    end
    return value;
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // Event that each counter word counts, -1 for the words that are not plain counters
  function automatic int extended_event(input int word);
    case (word)
      EXT_RX_MCAST:      return EV_RX_MCAST;
      EXT_DROP_DEST:     return EV_DEST;
      EXT_DROP_FORMAT:   return EV_FORMAT;
      EXT_DROP_DISABLED: return EV_DISABLED;
      EXT_DROP_GROUP:    return EV_GROUP;
      EXT_RX_CELLS:      return EV_CELL;
      EXT_TX_MCAST:      return EV_TX_MCAST;
      EXT_NO_CREDIT:     return EV_NO_CREDIT;
      EXT_NULL_CELLS:    return EV_NULL;
      default:           return -1;
    endcase
  endfunction

  function automatic int first_event(input int word);
    case (word)
      0:       return EV_RX_PACKET;
      1:       return EV_FORMAT;
      2:       return EV_TX_PACKET;
      default: return EV_TX_ERROR;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Cycle model, updated at the rising edge from the bus and the stimulus
  // --------------------------------------------------------------------------
  logic [31:0] model_value    [NUM_REGISTERS];
  logic [31:0] model_first    [NUM_PORTS][NUM_FIRST];
  logic [31:0] model_extended [NUM_PORTS][NUM_EXTENDED];
  logic [63:0] model_wide     [NUM_PORTS][2];
  logic [31:0] model_hold     [NUM_PORTS][2];
  logic [10:0] model_buf_hwm  [NUM_PORTS];
  logic [6:0]  model_fifo_hwm [NUM_PORTS];
  logic [63:0] model_group    [NUM_GROUPS_TB];
  logic [31:0] model_pfc      [NUM_PORTS][2];
  logic [31:0] model_mark     [NUM_PORTS][2];
  logic [3:0]  model_watchdog [NUM_PORTS];
  logic [3:0]  seen_watchdog  [NUM_PORTS];
  logic        model_ready;
  logic [63:0] model_input_active;
  logic [63:0] model_output_active;
  logic [63:0] seen_input_done = '0;
  logic [63:0] seen_output_done = '0;
  logic        model_irq;
  logic        model_seed_load;
  bit          model_started = 1'b0;

  // Read value in [31:0] and, for a LO word, the holding register load in [63:32]
  function automatic logic [63:0] expected_read(input logic [15:0] address);
    int    index;
    int    word;
    int    wide;
    area_e area;
    area = classify(address, index, word);
    case (area)
      AREA_REGISTER: begin
        case (index)
          REG_INPUT_ACTIVE_LO + 0: return 64'(model_input_active[31:0]);
          REG_INPUT_ACTIVE_LO + 1: return 64'(model_input_active[63:32]);
          REG_INPUT_ACTIVE_LO + 2: return 64'(model_output_active[31:0]);
          REG_INPUT_ACTIVE_LO + 3: return 64'(model_output_active[63:32]);
          REG_INPUT_ACTIVE_LO + 4: return 64'(seen_input_done[31:0]);
          REG_INPUT_ACTIVE_LO + 5: return 64'(seen_input_done[63:32]);
          REG_INPUT_ACTIVE_LO + 6: return 64'(seen_output_done[31:0]);
          REG_INPUT_ACTIVE_LO + 7: return 64'(seen_output_done[63:32]);
          default: return (registers[index].access == ACCESS_WO) ? '0 : 64'(model_value[index]);
        endcase
      end
      AREA_FIRST: return 64'(model_first[index][word]);
      AREA_GROUP: return 64'(word == 0 ? model_group[index][31:0] : model_group[index][63:32]);
      AREA_PFC: return 64'(model_pfc[index][word]);
      AREA_MARK: return 64'(model_mark[index][word]);
      AREA_STATUS: begin
        case (index)
          STATUS_PAUSE: return 64'(status_word(paused_level, word));
          STATUS_XOFF:  return 64'(status_word(xoff_level, word));
          default:      return 64'(status_word(model_watchdog, word));
        endcase
      end
      AREA_EXTENDED: begin
        wide = (word >= EXT_TX_BYTES_LO) ? 1 : 0;
        case (word)
          EXT_RX_BYTES_LO, EXT_TX_BYTES_LO: return model_wide[index][wide];
          EXT_RX_BYTES_HI, EXT_TX_BYTES_HI: return 64'(model_hold[index][wide]);
          EXT_BUF_CELLS:                    return 64'(buf_level[index]);
          EXT_BUF_HWM:                      return 64'(model_buf_hwm[index]);
          EXT_FIFO_HWM:                     return 64'(model_fifo_hwm[index]);
          default:                          return 64'(model_extended[index][word]);
        endcase
      end
      default: return '0;
    endcase
  endfunction

  task automatic model_reset();
    for (int r = 0; r < NUM_REGISTERS; r++) begin
      model_value[r] = registers[r].reset_value;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < NUM_FIRST; k++) begin
        model_first[p][k] = '0;
      end
      for (int k = 0; k < NUM_EXTENDED; k++) begin
        model_extended[p][k] = '0;
      end
      for (int k = 0; k < 2; k++) begin
        model_wide[p][k] = '0;
        model_hold[p][k] = '0;
      end
      model_buf_hwm[p]  = '0;
      model_fifo_hwm[p] = '0;
      model_pfc[p][0]   = '0;
      model_pfc[p][1]   = '0;
      model_mark[p][0]  = '0;
      model_mark[p][1]  = '0;
      model_watchdog[p] = '0;
      seen_watchdog[p]  = '0;
    end
    for (int g = 0; g < NUM_GROUPS_TB; g++) begin
      model_group[g] = '0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      seen_events[p]   = '0;
      seen_rx_bytes[p] = '0;
      seen_tx_bytes[p] = '0;
    end
    model_input_active  = {port_mask(1), port_mask(0)};
    model_output_active = {port_mask(1), port_mask(0)};
    model_irq       = 1'b0;
    model_seed_load = 1'b0;
  endtask

  always @(posedge clk) begin
    logic               write_fire;
    logic [INT_W-1:0]   status_set;
    logic [63:0]        old_input_enable;
    logic [63:0]        old_output_enable;
    logic [63:0]        new_input_enable;
    logic [63:0]        new_output_enable;
    logic [63:0]        group_bits;
    logic [63:0]        group_mask;
    logic [3:0]         watchdog_next;
    logic [31:0]        clear_bits;
    bit                 watchdog_fired;
    int                 index;
    int                 word;
    area_e              area;
    if (!rst_n) begin
      model_reset();
      model_ready   = 1'b0;
      model_started = 1'b1;
    end else begin
      write_fire = psel && penable && pwrite && model_ready;
      model_irq  = |(model_value[REG_INT_STATUS][INT_W-1:0]
                     & model_value[REG_INT_ENABLE][INT_W-1:0]);
      model_seed_load = 1'b0;
      area = classify(paddr, index, word);

      // Interrupt sources of this cycle
      status_set = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        status_set[INT_DEST]     |= seen_events[p][EV_DEST];
        status_set[INT_FORMAT]   |= seen_events[p][EV_FORMAT];
        status_set[INT_GROUP]    |= seen_events[p][EV_GROUP];
        status_set[INT_DISABLED] |= seen_events[p][EV_DISABLED];
      end

      // Enables before the write, for the activation rule
      old_input_enable  = {model_value[REG_INPUT_ENABLE_HI], model_value[REG_INPUT_ENABLE_LO]};
      old_output_enable = {model_value[REG_OUTPUT_ENABLE_HI], model_value[REG_OUTPUT_ENABLE_LO]};

      // Register and group writes
      if (write_fire && area == AREA_REGISTER) begin
        case (registers[index].access)
          ACCESS_RW: begin
            model_value[index] = (model_value[index] & ~(registers[index].mask & strobe_mask(pstrb)))
                                 | (pwdata & registers[index].mask & strobe_mask(pstrb));
            // A class limit above the maximum is stored as the maximum, 0 as 1
            if (index == REG_CLASS_LIMIT && model_value[index] > 32'(CLASS_LIMIT_MAX)) begin
              model_value[index] = 32'(CLASS_LIMIT_MAX);
            end
            if (index == REG_CLASS_LIMIT && model_value[index] < 32'(CLASS_LIMIT_MIN)) begin
              model_value[index] = 32'(CLASS_LIMIT_MIN);
            end
          end
          ACCESS_W1C: begin
            model_value[index] &= ~(pwdata & registers[index].mask & strobe_mask(pstrb));
          end
          ACCESS_WO: begin
            model_seed_load = pwdata[0] && pstrb[0];
          end
          default: begin
          end
        endcase
      end
      if (write_fire && area == AREA_GROUP) begin
        group_mask = {port_mask(1), port_mask(0)};
        group_bits = (word == 0) ? {32'h0, pwdata & strobe_mask(pstrb)}
                                 : {pwdata & strobe_mask(pstrb), 32'h0};
        group_mask &= (word == 0) ? {32'h0, strobe_mask(pstrb)} : {strobe_mask(pstrb), 32'h0};
        model_group[index] = (model_group[index] & ~group_mask) | (group_bits & group_mask);
      end

      // Watchdog status: a set wins over a clear of the same cycle, and every
      // firing sets the interrupt
      watchdog_fired = 1'b0;
      clear_bits    = pwdata & strobe_mask(pstrb);
      for (int p = 0; p < NUM_PORTS; p++) begin
        watchdog_next = model_watchdog[p];
        if (write_fire && area == AREA_STATUS && index == STATUS_WATCHDOG && word == p / 8) begin
          watchdog_next &= ~clear_bits[4*(p%8)+:4];
        end
        watchdog_next |= seen_watchdog[p];
        watchdog_fired |= |seen_watchdog[p];
        model_watchdog[p] = watchdog_next;
        seen_watchdog[p]  = watchdog_pulse[p];
      end
      status_set[INT_WATCHDOG] = watchdog_fired;

      model_value[REG_INT_STATUS][INT_W-1:0] |= status_set;

      // A clear deactivates at once, a set waits for the DONE bit
      new_input_enable  = {model_value[REG_INPUT_ENABLE_HI], model_value[REG_INPUT_ENABLE_LO]};
      new_output_enable = {model_value[REG_OUTPUT_ENABLE_HI], model_value[REG_OUTPUT_ENABLE_LO]};
      model_input_active  = new_input_enable
                            & (model_input_active | (old_input_enable & seen_input_done));
      model_output_active = new_output_enable
                            & (model_output_active | (old_output_enable & seen_output_done));

      // Counter clears, then the increments of this cycle
      if (write_fire && area == AREA_FIRST) begin
        model_first[index][word] = '0;
      end
      if (write_fire && area == AREA_PFC) begin
        model_pfc[index][word] = '0;
      end
      if (write_fire && area == AREA_MARK) begin
        model_mark[index][word] = '0;
      end
      if (write_fire && area == AREA_EXTENDED) begin
        case (word)
          EXT_RX_BYTES_LO, EXT_RX_BYTES_HI: begin
            model_wide[index][0] = '0;
            model_hold[index][0] = '0;
          end
          EXT_TX_BYTES_LO, EXT_TX_BYTES_HI: begin
            model_wide[index][1] = '0;
            model_hold[index][1] = '0;
          end
          EXT_BUF_CELLS, EXT_BUF_HWM, EXT_FIFO_HWM: begin
          end
          default: model_extended[index][word] = '0;
        endcase
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        model_first[p][0] += 32'(seen_events[p][EV_RX_PACKET]);
        model_first[p][1] += 32'(seen_events[p][EV_DEST]) + 32'(seen_events[p][EV_FORMAT])
                             + 32'(seen_events[p][EV_DISABLED]) + 32'(seen_events[p][EV_GROUP]);
        model_first[p][2] += 32'(seen_events[p][EV_TX_PACKET]);
        model_first[p][3] += 32'(seen_events[p][EV_TX_ERROR]);
        for (int w = 0; w < NUM_EXTENDED; w++) begin
          if (extended_event(w) >= 0) begin
            model_extended[p][w] += 32'(seen_events[p][extended_event(w)]);
          end
        end
        model_pfc[p][PFC_PAUSED_SLOTS] += 32'(seen_events[p][EV_PAUSED_SLOT]);
        model_pfc[p][PFC_XOFF_SLOTS]   += 32'(seen_events[p][EV_XOFF_SLOT]);
        model_mark[p][MARK_MARKED_CELLS]   += 32'(seen_events[p][EV_CELL_MARKED]);
        model_mark[p][MARK_MARKED_PACKETS] += 32'(seen_events[p][EV_TX_MARKED]);
        model_wide[p][0] += 64'(seen_rx_bytes[p]);
        model_wide[p][1] += 64'(seen_tx_bytes[p]);
        seen_events[p]   = events[p];
        seen_rx_bytes[p] = rx_bytes[p];
        seen_tx_bytes[p] = tx_bytes[p];

        // High-water marks, loaded with the level by a write
        if (write_fire && area == AREA_EXTENDED && index == p && word == EXT_BUF_HWM) begin
          model_buf_hwm[p] = buf_level[p];
        end else if (buf_level[p] > model_buf_hwm[p]) begin
          model_buf_hwm[p] = buf_level[p];
        end
        if (write_fire && area == AREA_EXTENDED && index == p && word == EXT_FIFO_HWM) begin
          model_fifo_hwm[p] = fifo_level[p];
        end else if (fifo_level[p] > model_fifo_hwm[p]) begin
          model_fifo_hwm[p] = fifo_level[p];
        end
      end
      model_ready = 1'b1;
    end
  end


  // --------------------------------------------------------------------------
  // Disable sequence sources
  // --------------------------------------------------------------------------
  // Each status follows a random plan that starts when the port becomes
  // inactive, and every status is low while its port is active. Flushes of
  // the buffer managers run for a random time after any output goes inactive.
  logic [NUM_PORTS-1:0]                ing_quiet;
  logic [NUM_PORTS-1:0]                vbm_flushed;
  logic [NUM_PORTS-1:0]                term_request;
  logic [NUM_PORTS-1:0]                output_flushing;
  logic [NUM_PORTS-1:0]                egr_quiet;
  logic [NUM_PORTS-1:0]                credit_full;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] term_pending;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_state
    assign port_state[p].ing_quiet       = ing_quiet[p];
    assign port_state[p].vbm_flushed     = vbm_flushed[p];
    assign port_state[p].term_request    = term_request[p];
    assign port_state[p].output_flushing = output_flushing[p];
    assign port_state[p].egr_quiet       = egr_quiet[p];
    assign port_state[p].credit_full     = credit_full[p];
    assign port_state[p].term_pending    = term_pending[p];
  end

  int          plan_input_cycle [NUM_PORTS];
  int          plan_output_cycle[NUM_PORTS];
  int          quiet_at         [NUM_PORTS];
  int          flushed_at       [NUM_PORTS];
  int          request_at       [NUM_PORTS];
  int          pending_until    [NUM_PORTS][NUM_PORTS];
  int          egress_quiet_at  [NUM_PORTS];
  int          credit_full_at   [NUM_PORTS];
  longint      flush_until      [NUM_PORTS];
  longint      cycle_number = 0;
  int          sequence_spread = 30;

  function automatic int pick_delay(input int spread);
    return 1 + int'(next_random() % 64'(spread));
  endfunction

  // Half of the plans complete every source within a few cycles, so that the
  // 16-cycle minimum decides when DONE rises
  function automatic int plan_spread();
    return (next_random() % 2 == 0) ? 4 : sequence_spread;
  endfunction

  task automatic plan_input(input int p);
    int spread;
    spread        = plan_spread();
    flushed_at[p] = pick_delay(spread);
    quiet_at[p]   = pick_delay(spread);
    request_at[p] = flushed_at[p] - 3 + int'(next_random() % 7);
    if (request_at[p] < 1) begin
      request_at[p] = 1;
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      pending_until[j][p] = (next_random() % 4 == 0)
                            ? request_at[p] + 2 + int'(next_random() % 64'(spread)) : 0;
    end
  endtask

  task automatic plan_output(input int p);
    int     manager;
    longint flush_end;
    int     spread;
    spread             = plan_spread();
    egress_quiet_at[p] = pick_delay(spread);
    credit_full_at[p]  = pick_delay(spread);
    manager = int'(next_random() % 64'(NUM_PORTS));
    flush_end = cycle_number + 64'(pick_delay(spread));
    if (flush_until[manager] < flush_end) begin
      flush_until[manager] = flush_end;
    end
  endtask

  initial begin
    ing_quiet       = '0;
    vbm_flushed     = '0;
    term_request    = '0;
    output_flushing = '0;
    egr_quiet       = '0;
    credit_full     = '0;
    term_pending    = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      plan_input_cycle[p]  = 0;
      plan_output_cycle[p] = 0;
      flush_until[p]       = 0;
    end
  end

  always @(posedge clk) begin
    #1;
    cycle_number++;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (cfg.input_enable[p] !== 1'b0) begin
        plan_input_cycle[p] = 0;
      end else begin
        if (plan_input_cycle[p] == 0) begin
          plan_input(p);
        end
        plan_input_cycle[p]++;
      end
      if (cfg.output_enable[p] !== 1'b0) begin
        plan_output_cycle[p] = 0;
      end else begin
        if (plan_output_cycle[p] == 0) begin
          plan_output(p);
        end
        plan_output_cycle[p]++;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      int t_in;
      int t_out;
      t_in  = plan_input_cycle[p];
      t_out = plan_output_cycle[p];
      ing_quiet[p]       = (t_in > 0) && (t_in >= quiet_at[p]);
      vbm_flushed[p]     = (t_in > 0) && (t_in >= flushed_at[p]);
      term_request[p]    = (t_in > 0) && (t_in == request_at[p]);
      egr_quiet[p]       = (t_out > 0) && (t_out >= egress_quiet_at[p]);
      credit_full[p]     = (t_out > 0) && (t_out >= credit_full_at[p]);
      output_flushing[p] = (cycle_number < flush_until[p]);
      for (int j = 0; j < NUM_PORTS; j++) begin
        term_pending[j][p] = (t_in > request_at[p]) && (t_in < pending_until[j][p]);
      end
    end
  end

  int errors;

  // --------------------------------------------------------------------------
  // DONE bits against the completion rules
  // --------------------------------------------------------------------------
  // A DONE bit must rise one to three cycles after the first cycle in which
  // its port has been inactive for 16 cycles and every source is complete,
  // and never before. The activation and INT_STATUS models take the DONE
  // bits seen here.
  localparam int SETTLE_CYCLES = 16;
  localparam int DONE_LATENCY  = 3;

  int     input_inactive [NUM_PORTS];
  int     output_inactive[NUM_PORTS];
  longint input_ready_at [NUM_PORTS];
  longint output_ready_at[NUM_PORTS];
  bit     request_seen   [NUM_PORTS];
  int     input_done_rises;
  int     output_done_rises;
  logic [63:0] last_input_done  = '0;
  logic [63:0] last_output_done = '0;

  always @(posedge clk) begin
    logic [63:0] input_done;
    logic [63:0] output_done;
    #1;
    input_done  = 64'(u_dut.input_done_q);
    output_done = 64'(u_dut.output_done_q);
    if (rst_n) begin
      model_value[REG_INT_STATUS][INT_INPUT_DONE]  |= |(input_done & ~seen_input_done);
      model_value[REG_INT_STATUS][INT_OUTPUT_DONE] |= |(output_done & ~seen_output_done);
    end
    seen_input_done  = input_done;
    seen_output_done = output_done;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        input_inactive[p]  = 0;
        output_inactive[p] = 0;
        input_ready_at[p]  = -1;
        output_ready_at[p] = -1;
        request_seen[p]    = 0;
      end
    end else if (model_started) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit input_ready;
        bit output_ready;
        bit pending;
        bit flushing;
        pending  = 0;
        flushing = |output_flushing;
        for (int j = 0; j < NUM_PORTS; j++) begin
          pending |= term_pending[j][p];
        end

        // Input p
        if (model_input_active[p]) begin
          input_inactive[p] = 0;
          input_ready_at[p] = -1;
          request_seen[p]   = 0;
          last_input_done[p] = 1'b0;
          if (seen_input_done[p]) begin
            errors++;
            $error("INPUT_DONE[%0d] set while active", p);
          end
        end else begin
          input_inactive[p]++;
          input_ready = (input_inactive[p] >= SETTLE_CYCLES) && ing_quiet[p] && vbm_flushed[p]
                        && request_seen[p] && !pending;
          if (input_ready && input_ready_at[p] < 0) begin
            input_ready_at[p] = cycle_number;
          end
          check_done("INPUT_DONE", p, seen_input_done[p], input_ready_at[p]);
          request_seen[p] |= term_request[p];
        end

        // Output p
        if (model_output_active[p]) begin
          output_inactive[p] = 0;
          output_ready_at[p] = -1;
          last_output_done[p] = 1'b0;
          if (seen_output_done[p]) begin
            errors++;
            $error("OUTPUT_DONE[%0d] set while active", p);
          end
        end else begin
          output_inactive[p]++;
          output_ready = (output_inactive[p] >= SETTLE_CYCLES) && egr_quiet[p] && credit_full[p]
                         && !flushing;
          if (output_ready && output_ready_at[p] < 0) begin
            output_ready_at[p] = cycle_number;
          end
          check_done("OUTPUT_DONE", p, seen_output_done[p], output_ready_at[p]);
        end
      end
    end
  end

  task automatic check_done(input string name, input int p, input logic done,
                            input longint ready_at);
    logic was_done;
    was_done = (name == "INPUT_DONE") ? last_input_done[p] : last_output_done[p];
    if (done && !was_done) begin
      if (ready_at < 0 || cycle_number < ready_at + 1) begin
        errors++;
        $error("%s[%0d] rose before its sequence completed", name, p);
      end
      if (name == "INPUT_DONE") begin
        input_done_rises++;
      end else begin
        output_done_rises++;
      end
    end
    if (!done && was_done) begin
      errors++;
      $error("%s[%0d] fell while the port is inactive", name, p);
    end
    if (!done && ready_at >= 0 && cycle_number > ready_at + DONE_LATENCY) begin
      errors++;
      $error("%s[%0d] still 0 %0d cycles after its sequence completed", name, p,
             cycle_number - ready_at);
    end
    if (name == "INPUT_DONE") begin
      last_input_done[p] = done;
    end else begin
      last_output_done[p] = done;
    end
  endtask

  // --------------------------------------------------------------------------
  // Every-cycle checks at the falling edge
  // --------------------------------------------------------------------------
  int seed_load_pulses;

  always @(negedge clk) begin
    logic [63:0] input_enable;
    logic [63:0] output_enable;
    if (!model_started) begin
      // Nothing is known before the first edge in reset
    end else if (pready !== model_ready) begin
      errors++;
      $error("pready %b, expected %b", pready, model_ready);
    end
    if (model_started) begin
      if (irq !== model_irq) begin
        errors++;
        $error("irq %b, expected %b", irq, model_irq);
      end
      if (cfg.seed_load !== model_seed_load) begin
        errors++;
        $error("seed_load %b, expected %b", cfg.seed_load, model_seed_load);
      end
      seed_load_pulses += int'(cfg.seed_load === 1'b1);
      input_enable  = model_input_active;
      output_enable = model_output_active;
      if (cfg.input_enable !== input_enable[NUM_PORTS-1:0]
          || cfg.output_enable !== output_enable[NUM_PORTS-1:0]
          || cfg.weight_mode !== weight_mode_e'(model_value[3][0])
          || cfg.class_weight !== model_value[4][15:0]
          || cfg.age_threshold !== model_value[5][15:0]
          || cfg.age_boost !== model_value[6][7:0]
          || cfg.mc_age_threshold !== model_value[7][15:0]
          || cfg.pack_timeout !== model_value[8][15:0]
          || cfg.rnd_seed !== model_value[9]
          || cfg.search_seed !== model_value[10]) begin
        errors++;
        $error("cfg outputs differ from the register model");
      end
      if (cfg.pause_enable !== NUM_PORTS'({model_value[REG_PAUSE_ENABLE_HI],
                                           model_value[REG_PAUSE_ENABLE_LO]})
          || cfg.class_limit !== model_value[REG_CLASS_LIMIT][6:0]
          || cfg.watchdog_slots !== model_value[REG_WATCHDOG_SLOTS][15:0]) begin
        errors++;
        $error("flow control cfg outputs differ from the register model");
      end
      for (int c = 0; c < 4; c++) begin
        if (cfg.xoff_threshold[c] !== model_value[REG_XOFF_THRESHOLD+2*c][10:0]
            || cfg.xon_threshold[c] !== model_value[REG_XOFF_THRESHOLD+2*c+1][10:0]) begin
          errors++;
          $error("threshold outputs of class %0d differ from the register model", c);
        end
      end
      if (cfg.mark_enable !== model_value[REG_MARK_ENABLE][3:0]
          || cfg.mark_seed !== model_value[REG_MARK_SEED][15:0]) begin
        errors++;
        $error("marking enable or seed differs from the register model");
      end
      for (int c = 0; c < 4; c++) begin
        if (cfg.mark_queue_min[c] !== model_value[REG_MARK_CLASS+4*c][10:0]
            || cfg.mark_queue_max[c] !== model_value[REG_MARK_CLASS+4*c][26:16]
            || cfg.mark_queue_slope[c] !== model_value[REG_MARK_CLASS+4*c+1][15:0]
            || cfg.mark_class_min[c] !== model_value[REG_MARK_CLASS+4*c+2][10:0]
            || cfg.mark_class_max[c] !== model_value[REG_MARK_CLASS+4*c+2][26:16]
            || cfg.mark_class_slope[c] !== model_value[REG_MARK_CLASS+4*c+3][15:0]) begin
          errors++;
          $error("marking outputs of class %0d differ from the register model", c);
        end
      end
      for (int g = 0; g < NUM_GROUPS_TB; g++) begin
        if (cfg.group_mask[g] !== model_group[g][NUM_PORTS-1:0]) begin
          errors++;
          $error("group_mask[%0d] %h, expected %h", g, cfg.group_mask[g],
                 model_group[g][NUM_PORTS-1:0]);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // APB master
  // --------------------------------------------------------------------------
  // Each access starts at a falling edge. A read may see a counter, level or
  // status value from its setup or its access phase, so both are accepted.
  int accesses;

  task automatic apb_access(input logic write, input logic [15:0] address,
                            input logic [31:0] data, input logic [3:0] strobe,
                            output logic [31:0] read_data, output logic error,
                            output logic [63:0] setup_expect, output logic [63:0] access_expect);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    pstrb   = strobe;
    pprot   = 3'(next_random());
    setup_expect = expected_read(address);
    @(negedge clk);
    penable = 1'b1;
    access_expect = expected_read(address);
    while (pready !== 1'b1) begin
      @(negedge clk);
      setup_expect  = access_expect;
      access_expect = expected_read(address);
    end
    #1;
    read_data = prdata;
    error     = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 16'(next_random());
    pwdata  = 32'(next_random());
    pstrb   = 4'(next_random());
    accesses++;
  endtask

  function automatic bit mapped(input logic [15:0] address);
    int index;
    int word;
    return classify(address, index, word) != AREA_NONE;
  endfunction

  task automatic check_read(input logic [15:0] address, output logic [31:0] data);
    logic        error;
    logic [63:0] setup_expect;
    logic [63:0] access_expect;
    int          index;
    int          word;
    area_e       area;
    apb_access(1'b0, address, '0, '0, data, error, setup_expect, access_expect);
    if (error !== !mapped(address)) begin
      errors++;
      $error("read 0x%04h: pslverr %b, expected %b", address, error, !mapped(address));
    end
    if (data !== setup_expect[31:0] && data !== access_expect[31:0]) begin
      errors++;
      $error("read 0x%04h: 0x%08h, expected 0x%08h or 0x%08h", address, data,
             setup_expect[31:0], access_expect[31:0]);
    end

    // A LO read loads the holding register from the same value
    area = classify(address, index, word);
    if (area == AREA_EXTENDED && (word == EXT_RX_BYTES_LO || word == EXT_TX_BYTES_LO)) begin
      model_hold[index][word == EXT_TX_BYTES_LO] = (data === setup_expect[31:0])
                                                   ? setup_expect[63:32] : access_expect[63:32];
    end
  endtask

  task automatic read(input logic [15:0] address);
    logic [31:0] data;
    check_read(address, data);
  endtask

  task automatic check_write(input logic [15:0] address, input logic [31:0] value,
                             input logic [3:0] strobe);
    logic [31:0] data;
    logic        error;
    logic [63:0] setup_expect;
    logic [63:0] access_expect;
    apb_access(1'b1, address, value, strobe, data, error, setup_expect, access_expect);
    if (error !== !mapped(address)) begin
      errors++;
      $error("write 0x%04h: pslverr %b, expected %b", address, error, !mapped(address));
    end
  endtask

  task automatic read_all_registers();
    for (int r = 0; r < NUM_REGISTERS; r++) begin
      read(registers[r].address);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < NUM_FIRST; k++) begin
        read(first_address(p, k));
      end
      for (int k = 0; k < NUM_EXTENDED; k++) begin
        read(extended_address(p, k));
      end
    end
    for (int g = 0; g < NUM_GROUPS_TB; g++) begin
      read(group_address(g, 0));
      read(group_address(g, 1));
    end
    for (int k = 0; k < NUM_STATUS_KINDS; k++) begin
      for (int w = 0; w < STATUS_WORDS; w++) begin
        read(status_address(k, w));
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      read(pfc_address(p, 0));
      read(pfc_address(p, 1));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      read(mark_address(p, MARK_MARKED_CELLS));
      read(mark_address(p, MARK_MARKED_PACKETS));
    end
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Event traffic
  // --------------------------------------------------------------------------
  // Pulses change at the falling edge. Levels change just after the rising
  // edge, so a read's expectation taken at the falling edge sees the level
  // that the next rising edge samples.
  int event_percent;
  int level_percent;

  int watchdog_percent;

  always @(negedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      longint unsigned pick;
      longint unsigned more;
      longint unsigned bytes;
      pick  = next_random();
      more  = next_random();
      bytes = next_random();
      for (int e = 0; e < NUM_EVENTS; e++) begin
        events[p][e] = (e < 12) ? (int'(pick[5*e+:5]) * 100 < event_percent * 32)
                                : (int'(more[5*(e-12)+:5]) * 100 < event_percent * 32);
      end
      for (int c = 0; c < 4; c++) begin
        watchdog_pulse[p][c] = (int'(more[20+8*c+:8]) * 100 < watchdog_percent * 256);
      end
      rx_bytes[p] = (int'(bytes[7:0]) * 100 < event_percent * 256) ? 6'(bytes[15:8] % 33) : '0;
      tx_bytes[p] = (int'(bytes[23:16]) * 100 < event_percent * 256) ? 6'(bytes[31:24] % 33) : '0;
    end
  end

  always @(posedge clk) begin
    #1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      longint unsigned pick;
      pick = next_random();
      if (int'(pick[7:0]) * 100 < level_percent * 256) begin
        buf_level[p]  = 11'(pick[31:16] % 64'(NUM_CELLS + 1));
        fifo_level[p] = 7'(pick[47:32] % 65);
      end
      if (int'(pick[55:48]) * 100 < level_percent * 256) begin
        paused_level[p] = pick[59:56];
        xoff_level[p]   = pick[63:60];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Directed sequences
  // --------------------------------------------------------------------------
  longint seed;
  int     iterations;

  task automatic check_reset_access();
    check_reset_read(16'h0000, 32'h4D50_5331);
  endtask

  task automatic check_reset_read(input logic [15:0] address, input logic [31:0] expected);
    logic [31:0] data;
    logic        error;
    // An access started in reset completes only after the cycle that follows it
    rst_n = 1'b0;
    idle(3);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = address;
    @(negedge clk);
    penable = 1'b1;
    repeat (3) begin
      @(negedge clk);
      if (pready !== 1'b0) begin
        errors++;
        $error("pready high in reset");
      end
    end
    rst_n = 1'b1;
    #1;
    if (pready !== 1'b0) begin
      errors++;
      $error("pready high in the first cycle after reset");
    end
    @(negedge clk);
    #1;
    if (pready !== 1'b1) begin
      errors++;
      $error("pready low in the second cycle after reset");
    end
    data  = prdata;
    error = pslverr;
    if (data !== expected || error !== 1'b0) begin
      errors++;
      $error("access to 0x%04h across reset read 0x%08h pslverr %b, expected 0x%08h", address,
             data, error, expected);
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // A counter write started in reset clears the counter in the cycle it
  // completes, while every event pulses in every cycle
  task automatic check_reset_write();
    rst_n = 1'b0;
    idle(2);
    event_percent = 100;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = first_address(0, 0);
    pwdata  = '0;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    idle(2);
    rst_n = 1'b1;
    @(negedge clk);
    while (pready !== 1'b1) begin
      @(negedge clk);
    end
    #1;
    if (pslverr !== 1'b0) begin
      errors++;
      $error("write across reset ended with pslverr");
    end
    @(negedge clk);
    event_percent = 0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    accesses++;
  endtask

  task automatic check_masks();
    for (int r = 0; r < NUM_REGISTERS; r++) begin
      for (int t = 0; t < 6; t++) begin
        logic [31:0] value;
        logic [3:0]  strobe;
        value  = 32'(next_random());
        strobe = (t < 2) ? 4'hF : 4'(next_random());
        if (r == REG_INT_STATUS) begin
          continue;
        end
        check_write(registers[r].address, value, strobe);
        read(registers[r].address);
      end
    end
    // Group table: both words of every group, ones, zeros and single strobes
    for (int g = 0; g < NUM_GROUPS_TB; g++) begin
      for (int w = 0; w < 2; w++) begin
        check_write(group_address(g, w), 32'hFFFF_FFFF, 4'hF);
        read(group_address(g, w));
        check_write(group_address(g, w), 32'(next_random()), 4'(next_random()));
        read(group_address(g, w));
      end
    end
    for (int g = 0; g < NUM_GROUPS_TB; g++) begin
      for (int w = 0; w < 2; w++) begin
        check_write(group_address(g, w), 32'(next_random()), 4'(1 << (g % 4)));
        read(group_address(g, w));
      end
      read(group_address(g, 0));
    end
    // Writes to read-only registers change nothing and complete without error
    check_write(extended_address(0, EXT_BUF_CELLS), 32'hFFFF_FFFF, 4'hF);
    read(extended_address(0, EXT_BUF_CELLS));
  endtask

  task automatic check_control();
    int pulses_before;
    pulses_before = seed_load_pulses;
    check_write(registers[REG_CONTROL].address, 32'h1, 4'h1);
    check_write(registers[REG_CONTROL].address, 32'h0, 4'hF);
    check_write(registers[REG_CONTROL].address, 32'h1, 4'hE);
    check_write(registers[REG_CONTROL].address, 32'hFFFF_FFFF, 4'hF);
    read(registers[REG_CONTROL].address);
    if (seed_load_pulses - pulses_before != 2) begin
      errors++;
      $error("%0d seed_load pulses, expected 2", seed_load_pulses - pulses_before);
    end
  endtask

  // One pulse of one event in the next cycle
  task automatic force_event(input int port, input int kind);
    event_percent = 0;
    @(negedge clk);
    #1;
    events[port][kind] = 1'b1;
    @(negedge clk);
    @(negedge clk);
  endtask

  // Write whose access phase meets one event pulse and one byte count at the
  // counter. The block registers the events, so they are driven in the setup
  // phase.
  task automatic write_meeting(input logic [15:0] address, input logic [31:0] value,
                               input logic [3:0] strobe, input int port, input int kind,
                               input int byte_count);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = address;
    pwdata  = value;
    pstrb   = strobe;
    #1;
    if (kind >= 0) begin
      events[port][kind] = 1'b1;
    end
    rx_bytes[port] = 6'(byte_count);
    tx_bytes[port] = 6'(byte_count);
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    accesses++;
  endtask

  task automatic check_interrupts();
    int kinds[DROP_KINDS];
    kinds = '{EV_DEST, EV_FORMAT, EV_GROUP, EV_DISABLED};
    event_percent = 0;
    idle(2);
    check_write(registers[REG_INT_STATUS].address, 32'hF, 4'hF);
    read(registers[REG_INT_STATUS].address);
    for (int bit_index = 0; bit_index < DROP_KINDS; bit_index++) begin
      int port;
      port = int'(next_random() % 64'(NUM_PORTS));

      // The bit alone, first with the other enables and then with its own
      check_write(registers[REG_INT_ENABLE].address, 32'(4'hF & ~(1 << bit_index)), 4'hF);
      force_event(port, kinds[bit_index]);
      read(registers[REG_INT_STATUS].address);
      check_write(registers[REG_INT_ENABLE].address, 32'(1 << bit_index), 4'hF);
      idle(2);

      // Clear with strobe 0 leaves the bit, clear with strobe 1 removes it
      check_write(registers[REG_INT_STATUS].address, 32'hF, 4'h0);
      read(registers[REG_INT_STATUS].address);
      check_write(registers[REG_INT_STATUS].address, 32'hF, 4'h1);
      read(registers[REG_INT_STATUS].address);

      // A set in the cycle of the clear wins
      write_meeting(registers[REG_INT_STATUS].address, 32'hF, 4'hF, port, kinds[bit_index], 0);
      read(registers[REG_INT_STATUS].address);
      idle(2);
      check_write(registers[REG_INT_STATUS].address, 32'(1 << bit_index), 4'hF);
      idle(2);
    end
    // Only drop events set status bits
    for (int e = 0; e < NUM_EVENTS; e++) begin
      if (e != EV_DEST && e != EV_FORMAT && e != EV_GROUP && e != EV_DISABLED) begin
        force_event(0, e);
      end
    end
    read(registers[REG_INT_STATUS].address);
    check_write(registers[REG_INT_STATUS].address, 32'hF, 4'hF);
    check_write(registers[REG_INT_ENABLE].address, 32'h0, 4'hF);
  endtask

  // Every counter: two events, a write that meets one, and a zero-strobe clear.
  // The byte counters are read back through their LO word.
  task automatic counter_meeting(input logic [15:0] address, input logic [15:0] read_address,
                                 input int port, input int kind, input int byte_count);
    logic [31:0] data;
    if (kind >= 0) begin
      force_event(port, kind);
      force_event(port, kind);
    end
    read(address);
    write_meeting(address, 32'(next_random()), 4'(next_random()), port, kind, byte_count);
    check_read(read_address, data);
    if (data !== ((kind >= 0) ? 32'd1 : 32'(byte_count))) begin
      errors++;
      $error("0x%04h reads 0x%08h after a clear that met an increment", read_address, data);
    end
    if (kind >= 0) begin
      force_event(port, kind);
    end
    check_write(address, 32'h0, 4'h0);
    read(read_address);
    read(address);
  endtask

  task automatic check_counter_meetings();
    event_percent = 0;
    for (int t = 0; t < 2; t++) begin
      int port;
      port = (t == 0) ? 0 : int'(next_random() % 64'(NUM_PORTS));
      for (int w = 0; w < NUM_FIRST; w++) begin
        counter_meeting(first_address(port, w), first_address(port, w), port, first_event(w), 0);
      end
      for (int w = 0; w < NUM_EXTENDED; w++) begin
        if (extended_event(w) >= 0) begin
          counter_meeting(extended_address(port, w), extended_address(port, w), port,
                          extended_event(w), 0);
        end
      end
      for (int w = 0; w < 2; w++) begin
        counter_meeting(pfc_address(port, w), pfc_address(port, w), port,
                        (w == PFC_PAUSED_SLOTS) ? EV_PAUSED_SLOT : EV_XOFF_SLOT, 0);
      end
      for (int w = 0; w < 2; w++) begin
        counter_meeting(mark_address(port, w), mark_address(port, w), port,
                        (w == MARK_MARKED_CELLS) ? EV_CELL_MARKED : EV_TX_MARKED, 0);
      end
      // Both words of the byte counters clear all 64 bits and the holding register
      counter_meeting(extended_address(port, EXT_RX_BYTES_LO),
                      extended_address(port, EXT_RX_BYTES_LO), port, -1, 17);
      counter_meeting(extended_address(port, EXT_RX_BYTES_HI),
                      extended_address(port, EXT_RX_BYTES_LO), port, -1, 32);
      counter_meeting(extended_address(port, EXT_TX_BYTES_LO),
                      extended_address(port, EXT_TX_BYTES_LO), port, -1, 1);
      counter_meeting(extended_address(port, EXT_TX_BYTES_HI),
                      extended_address(port, EXT_TX_BYTES_LO), port, -1, 31);
    end
    // Drop kinds of one cycle add up in RX_DROPS
    @(negedge clk);
    #1;
    events[1][EV_DEST]     = 1'b1;
    events[1][EV_FORMAT]   = 1'b1;
    events[1][EV_DISABLED] = 1'b1;
    events[1][EV_GROUP]    = 1'b1;
    @(negedge clk);
    read(first_address(1, 1));
  endtask

  // Drives one level from the next rising edge on
  task automatic set_levels(input int port, input int buf_cells, input int fifo_cells);
    @(posedge clk);
    #1;
    buf_level[port]  = 11'(buf_cells);
    fifo_level[port] = 7'(fifo_cells);
    @(negedge clk);
  endtask

  // A write to a high-water mark whose access cycle carries a new level
  task automatic hwm_meeting(input int port, input int word, input int old_level,
                             input int new_level);
    logic [31:0] data;
    set_levels(port, old_level, old_level);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = extended_address(port, word);
    pwdata  = 32'(next_random());
    pstrb   = 4'(next_random());
    @(posedge clk);
    #1;
    buf_level[port]  = 11'(new_level);
    fifo_level[port] = 7'(new_level);
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    accesses++;
    check_read(extended_address(port, word), data);
    if (data !== 32'(new_level)) begin
      errors++;
      $error("0x%04h reads %0d after a write with level %0d", extended_address(port, word), data,
             new_level);
    end
  endtask

  task automatic check_high_water();
    int port;
    level_percent = 0;
    event_percent = 0;
    port = int'(next_random() % 64'(NUM_PORTS));
    // Rise, fall and rise again
    set_levels(port, 40, 40);
    set_levels(port, 10, 10);
    read(extended_address(port, EXT_BUF_HWM));
    read(extended_address(port, EXT_FIFO_HWM));
    read(extended_address(port, EXT_BUF_CELLS));
    set_levels(port, 64, 64);
    set_levels(port, 3, 3);
    read(extended_address(port, EXT_BUF_HWM));
    read(extended_address(port, EXT_FIFO_HWM));
    // Full levels
    set_levels(port, NUM_CELLS, 64);
    set_levels(port, 0, 0);
    read(extended_address(port, EXT_BUF_HWM));
    read(extended_address(port, EXT_FIFO_HWM));
    read(extended_address(port, EXT_BUF_CELLS));
    // A write loads the level of its cycle, whether it rises or falls
    hwm_meeting(port, EXT_BUF_HWM, 5, 9);
    hwm_meeting(port, EXT_FIFO_HWM, 5, 9);
    hwm_meeting(port, EXT_BUF_HWM, 20, 2);
    hwm_meeting(port, EXT_FIFO_HWM, 20, 2);
    read(extended_address(port, EXT_BUF_HWM));
    read(extended_address(port, EXT_FIFO_HWM));
    level_percent = 30;
  endtask

  // --------------------------------------------------------------------------
  // 64-bit counters near the carry into the high word
  // --------------------------------------------------------------------------
  // The counter under test is preset through a hierarchical force, because
  // the carry would otherwise take 2^27 cycles of full beats.
  logic [63:0] preset_value;

  task automatic preset_wide(input bit last_port, input int which, input logic [63:0] value);
    int port;
    port = last_port ? NUM_PORTS - 1 : 0;
    event_percent = 0;
    @(negedge clk);
    preset_value = value;
    case ({last_port, 1'(which)})
      2'b00: force u_dut.g_stat[0].u_stats.g_wide[0].value_q = preset_value;
      2'b01: force u_dut.g_stat[0].u_stats.g_wide[1].value_q = preset_value;
      2'b10: force u_dut.g_stat[NUM_PORTS-1].u_stats.g_wide[0].value_q = preset_value;
      default: force u_dut.g_stat[NUM_PORTS-1].u_stats.g_wide[1].value_q = preset_value;
    endcase
    #1;
    case ({last_port, 1'(which)})
      2'b00: release u_dut.g_stat[0].u_stats.g_wide[0].value_q;
      2'b01: release u_dut.g_stat[0].u_stats.g_wide[1].value_q;
      2'b10: release u_dut.g_stat[NUM_PORTS-1].u_stats.g_wide[0].value_q;
      default: release u_dut.g_stat[NUM_PORTS-1].u_stats.g_wide[1].value_q;
    endcase
    model_wide[port][which] = value;
  endtask

  task automatic preset_narrow(input logic [31:0] value);
    event_percent = 0;
    @(negedge clk);
    preset_value = 64'(value);
    force u_dut.g_stat[0].u_stats.g_counter[0].value_q = preset_value[31:0];
    force u_dut.g_stat[0].u_stats.g_counter[12].value_q = preset_value[31:0];
    #1;
    release u_dut.g_stat[0].u_stats.g_counter[0].value_q;
    release u_dut.g_stat[0].u_stats.g_counter[12].value_q;
    model_first[0][0]                 = value;
    model_extended[0][EXT_NULL_CELLS] = value;
  endtask

  task automatic drive_bytes(input int port, input int which, input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      #1;
      if (which == 0) begin
        rx_bytes[port] = 6'd32;
      end else begin
        tx_bytes[port] = 6'd32;
      end
    end
    @(negedge clk);
    @(negedge clk);
  endtask

  task automatic expect_read(input logic [15:0] address, input logic [31:0] value,
                             input string what);
    logic [31:0] data;
    check_read(address, data);
    if (data !== value) begin
      errors++;
      $error("%s: 0x%04h reads 0x%08h, expected 0x%08h", what, address, data, value);
    end
  endtask

  task automatic check_wide(input bit last_port, input int which);
    int          port;
    logic [15:0] lo;
    logic [15:0] hi;
    logic [31:0] data;
    port = last_port ? NUM_PORTS - 1 : 0;
    lo   = extended_address(port, which ? EXT_TX_BYTES_LO : EXT_RX_BYTES_LO);
    hi   = extended_address(port, which ? EXT_TX_BYTES_HI : EXT_RX_BYTES_HI);

    // HI returns the holding register, which only a LO read loads
    preset_wide(last_port, which, 64'h0000_0001_FFFF_FF80);
    expect_read(hi, 32'h0, "HI before any LO read");
    expect_read(lo, 32'hFFFF_FF80, "LO below the carry");
    drive_bytes(port, which, 8);
    expect_read(hi, 32'h1, "HI held across the carry");
    expect_read(lo, 32'h0000_0080, "LO after the carry");
    expect_read(hi, 32'h2, "HI after the LO read");
    expect_read(hi, 32'h2, "HI read twice");

    // A LO read whose cycles meet increments across the carry stays consistent
    preset_wide(last_port, which, 64'h0000_0000_FFFF_FFD0);
    event_percent = 0;
    fork
      drive_bytes(port, which, 4);
      begin
        check_read(lo, data);
        check_read(hi, data);
      end
    join
    read(lo);
    read(hi);

    // Wrap of all 64 bits
    preset_wide(last_port, which, 64'hFFFF_FFFF_FFFF_FFF0);
    drive_bytes(port, which, 1);
    expect_read(lo, 32'h0000_0010, "LO after the 64-bit wrap");
    expect_read(hi, 32'h0, "HI after the 64-bit wrap");

    // A write to HI clears all 64 bits and the holding register
    preset_wide(last_port, which, 64'h1234_5678_9ABC_DEF0);
    expect_read(lo, 32'h9ABC_DEF0, "LO of a preset value");
    check_write(hi, 32'h0, 4'hF);
    expect_read(hi, 32'h0, "HI after a clear");
    expect_read(lo, 32'h0, "LO after a clear through HI");
    preset_wide(last_port, which, 64'h0000_0003_0000_0000);
    expect_read(lo, 32'h0, "LO of a preset value");
    check_write(lo, 32'h0, 4'h0);
    expect_read(hi, 32'h0, "HI after a clear through LO");
  endtask

  task automatic check_wide_counters();
    level_percent = 0;
    for (int k = 0; k < 4; k++) begin
      check_wide(k[1], k % 2);
    end
    // 32-bit counters wrap
    preset_narrow(32'hFFFF_FFFF);
    force_event(0, EV_RX_PACKET);
    force_event(0, EV_NULL);
    expect_read(first_address(0, 0), 32'h0, "RX_PACKETS after the wrap");
    expect_read(extended_address(0, EXT_NULL_CELLS), 32'h0, "TX_NULL_CELLS after the wrap");
    level_percent = 30;
  endtask

  task automatic check_unmapped();
    logic [15:0] addresses[$];
    addresses = '{16'h002C, 16'h0038, 16'h003C, 16'h00A0, 16'h00FC, 16'(32'h100 + 16 * NUM_PORTS),
                  16'(32'h10C + 16 * NUM_PORTS), 16'h07FC, 16'h0A00, 16'h0FFC, 16'h2200,
                  16'hFFFC, 16'h0001, 16'h0042, 16'h0106, 16'h0802, 16'h1003, 16'h8000,
                  16'h05FC, 16'h0660, 16'h067C, 16'h0680, 16'h0602, 16'h0079, 16'h2001,
                  16'h2006, 16'h1FFC, 16'h3000, 16'h00A8, 16'h00AC, 16'h00B0, 16'h00B4,
                  16'h00B8, 16'h00BC, 16'h00A2, 16'h00C1, 16'h23FC, 16'h2300, 16'h2600,
                  16'h27FC, 16'h2401, 16'h2406, 16'h2800};
    if (NUM_PORTS < 64) begin
      addresses.push_back(extended_address(NUM_PORTS, 0));
      addresses.push_back(extended_address(NUM_PORTS, EXT_NULL_CELLS));
      addresses.push_back(pfc_address(NUM_PORTS, 0));
      addresses.push_back(pfc_address(NUM_PORTS, 1));
      addresses.push_back(pfc_address(63, 1));
      addresses.push_back(mark_address(NUM_PORTS, 0));
      addresses.push_back(mark_address(NUM_PORTS, 1));
      addresses.push_back(mark_address(63, 1));
      for (int k = 0; k < NUM_STATUS_KINDS; k++) begin
        addresses.push_back(status_address(k, STATUS_WORDS));
        addresses.push_back(status_address(k, 7));
      end
    end
    foreach (addresses[a]) begin
      read(addresses[a]);
      check_write(addresses[a], 32'h0, 4'hF);
      check_write(addresses[a], 32'hFFFF_FFFF, 4'hF);
    end
    for (int t = 0; t < 64; t++) begin
      logic [15:0] address;
      address = 16'(next_random());
      read(address);
      check_write(address, 32'(next_random()), 4'(next_random()));
    end
  endtask


  // --------------------------------------------------------------------------
  // Port disable and enable
  // --------------------------------------------------------------------------
  int activation_waits;
  int cancelled_waits;

  function automatic logic [15:0] enable_address(input bit output_side, input int port);
    return 16'(output_side ? 32'h48 : 32'h40) + ((port >= 32) ? 16'h4 : 16'h0);
  endfunction

  function automatic logic [15:0] done_address(input bit output_side, input int port);
    return 16'(output_side ? 32'h68 : 32'h60) + ((port >= 32) ? 16'h4 : 16'h0);
  endfunction

  function automatic logic [15:0] active_address(input bit output_side, input int port);
    return 16'(output_side ? 32'h58 : 32'h50) + ((port >= 32) ? 16'h4 : 16'h0);
  endfunction

  function automatic logic [31:0] enable_word(input bit output_side, input int port);
    logic [63:0] enables;
    enables = output_side ? {model_value[REG_OUTPUT_ENABLE_HI], model_value[REG_OUTPUT_ENABLE_LO]}
                          : {model_value[REG_INPUT_ENABLE_HI], model_value[REG_INPUT_ENABLE_LO]};
    return (port >= 32) ? enables[63:32] : enables[31:0];
  endfunction

  // Writes one enable bit and keeps the others of its word
  task automatic write_enable(input bit output_side, input int port, input bit value);
    logic [31:0] word;
    word = enable_word(output_side, port);
    word[port%32] = value;
    check_write(enable_address(output_side, port), word, 4'hF);
  endtask

  task automatic expect_bit(input logic [15:0] address, input int port, input bit value,
                            input string what);
    logic [31:0] data;
    check_read(address, data);
    if (data[port%32] !== value) begin
      errors++;
      $error("%s: bit %0d of 0x%04h reads %b, expected %b", what, port % 32, address,
             data[port%32], value);
    end
  endtask

  task automatic check_disable_port(input bit output_side, input int port);
    string side;
    side = output_side ? "output" : "input";
    check_write(registers[REG_INT_STATUS].address, 32'h30, 4'hF);

    // A clear takes effect in the next cycle
    write_enable(output_side, port, 1'b0);
    expect_bit(active_address(output_side, port), port, 1'b0, {side, " ACTIVE after a clear"});
    expect_bit(done_address(output_side, port), port, 1'b0, {side, " DONE at the disable"});

    // A set waits while the sequence runs, then the port wakes on DONE
    idle(4);
    write_enable(output_side, port, 1'b1);
    expect_bit(enable_address(output_side, port), port, 1'b1, {side, " enable while waiting"});
    expect_bit(active_address(output_side, port), port, 1'b0, {side, " ACTIVE while waiting"});
    activation_waits++;
    idle(3 * sequence_spread + 2 * SETTLE_CYCLES);
    expect_bit(active_address(output_side, port), port, 1'b1, {side, " ACTIVE after the wait"});
    expect_bit(done_address(output_side, port), port, 1'b0, {side, " DONE once active"});
    expect_bit(registers[REG_INT_STATUS].address, output_side ? INT_OUTPUT_DONE : INT_INPUT_DONE,
               1'b1, {side, " DONE interrupt"});

    // A second clear cancels the wait, and DONE then holds
    write_enable(output_side, port, 1'b0);
    idle(2);
    write_enable(output_side, port, 1'b1);
    idle(2);
    write_enable(output_side, port, 1'b0);
    cancelled_waits++;
    idle(3 * sequence_spread + 2 * SETTLE_CYCLES);
    expect_bit(active_address(output_side, port), port, 1'b0, {side, " ACTIVE after a cancel"});
    expect_bit(done_address(output_side, port), port, 1'b1, {side, " DONE after a cancel"});
    idle(20);
    expect_bit(done_address(output_side, port), port, 1'b1, {side, " DONE held"});

    // A set after DONE wakes the port in the cycle after the enable reads 1
    write_enable(output_side, port, 1'b1);
    idle(1);
    expect_bit(active_address(output_side, port), port, 1'b1, {side, " ACTIVE after DONE"});
    expect_bit(done_address(output_side, port), port, 1'b0, {side, " DONE after the wake"});
  endtask

  task automatic check_disable();
    event_percent = 0;
    level_percent = 0;
    check_write(registers[REG_INT_ENABLE].address, 32'h30, 4'hF);

    // Every port active first, some of them after a wait for DONE
    for (int r = REG_INPUT_ENABLE_LO; r <= REG_OUTPUT_ENABLE_HI; r++) begin
      check_write(registers[r].address, 32'hFFFF_FFFF, 4'hF);
    end
    idle(3 * sequence_spread + 2 * SETTLE_CYCLES);
    for (int r = REG_INPUT_ACTIVE_LO; r <= REG_INPUT_ACTIVE_LO + 3; r++) begin
      expect_read(registers[r].address, registers[r].reset_value, "ACTIVE after every enable");
    end
    check_disable_port(1'b0, 0);
    check_disable_port(1'b1, NUM_PORTS - 1);
    check_disable_port(1'b0, int'(next_random() % 64'(NUM_PORTS)));
    check_disable_port(1'b1, int'(next_random() % 64'(NUM_PORTS)));

    // Whole words of both sides at once, with sources far apart
    sequence_spread = 60;
    check_write(registers[REG_INPUT_ENABLE_LO].address, 32'h0, 4'hF);
    check_write(registers[REG_OUTPUT_ENABLE_HI].address, 32'h0, 4'hF);
    check_write(registers[REG_OUTPUT_ENABLE_LO].address, 32'h0, 4'hF);
    idle(3 * sequence_spread + 2 * SETTLE_CYCLES);
    read(registers[REG_INPUT_ACTIVE_LO].address);
    for (int r = REG_INPUT_ACTIVE_LO; r <= REG_OUTPUT_DONE_HI; r++) begin
      read(registers[r].address);
    end
    check_write(registers[REG_INPUT_ENABLE_LO].address, 32'hFFFF_FFFF, 4'hF);
    check_write(registers[REG_OUTPUT_ENABLE_LO].address, 32'hFFFF_FFFF, 4'h3);
    check_write(registers[REG_OUTPUT_ENABLE_HI].address, 32'hFFFF_FFFF, 4'hF);
    idle(4);
    for (int r = REG_INPUT_ACTIVE_LO; r <= REG_OUTPUT_DONE_HI; r++) begin
      read(registers[r].address);
    end
    check_write(registers[REG_OUTPUT_ENABLE_LO].address, 32'hFFFF_FFFF, 4'hF);
    sequence_spread = 30;
    idle(4);
    check_write(registers[REG_INT_STATUS].address, 32'h3F, 4'hF);
    check_write(registers[REG_INT_ENABLE].address, 32'h0, 4'hF);
  endtask

  // --------------------------------------------------------------------------
  // Priority flow control registers
  // --------------------------------------------------------------------------
  function automatic logic [31:0] clamped_limit(input logic [31:0] value);
    logic [31:0] field;
    field = value & 32'h7F;
    return (field > 32'(CLASS_LIMIT_MAX)) ? 32'(CLASS_LIMIT_MAX)
         : (field < 32'(CLASS_LIMIT_MIN)) ? 32'(CLASS_LIMIT_MIN) : field;
  endfunction

  // Reset values, read before any write
  task automatic check_pfc_reset_values();
    expect_read(registers[REG_CLASS_LIMIT].address, 32'(CLASS_LIMIT_RESET), "CLASS_LIMIT after reset");
    expect_read(registers[REG_WATCHDOG_SLOTS].address, 32'h0, "WATCHDOG_SLOTS after reset");
    expect_read(registers[REG_PAUSE_ENABLE_LO].address, 32'h0, "PAUSE_ENABLE_LO after reset");
    expect_read(registers[REG_PAUSE_ENABLE_HI].address, 32'h0, "PAUSE_ENABLE_HI after reset");
    for (int c = 0; c < 4; c++) begin
      expect_read(16'(32'h80 + 8 * c), 32'(XOFF_RESET), "XOFF_THRESHOLD after reset");
      expect_read(16'(32'h84 + 8 * c), 32'(XON_RESET), "XON_THRESHOLD after reset");
    end
    for (int k = 0; k < NUM_STATUS_KINDS; k++) begin
      for (int w = 0; w < STATUS_WORDS; w++) begin
        expect_read(status_address(k, w), 32'h0, "status word after reset");
      end
    end
  endtask

  task automatic check_pfc_registers();
    logic [15:0] limit_address;
    logic [31:0] values[$];
    event_percent    = 0;
    level_percent    = 0;
    watchdog_percent = 0;
    limit_address    = registers[REG_CLASS_LIMIT].address;

    // Class limit writes at, around and far past the maximum
    values = '{32'h0, 32'h1, 32'h2, 32'(CLASS_LIMIT_MAX - 1), 32'(CLASS_LIMIT_MAX),
               32'(CLASS_LIMIT_MAX + 1), 32'd64, 32'h7F, 32'h80, 32'hFF, 32'h0001_0005,
               32'hFFFF_FFFF, 32'h3};
    foreach (values[v]) begin
      check_write(limit_address, values[v], 4'hF);
      expect_read(limit_address, clamped_limit(values[v]),
                  $sformatf("CLASS_LIMIT after writing 0x%08h", values[v]));
    end
    check_write(limit_address, 32'h7F, 4'hE);
    expect_read(limit_address, 32'h3, "CLASS_LIMIT after a write without byte 0");
    check_write(limit_address, 32'h80, 4'hF);
    expect_read(limit_address, 32'h1, "CLASS_LIMIT after writing 0x80");
    check_write(limit_address, 32'h10, 4'hF);
    expect_read(limit_address, 32'h10, "CLASS_LIMIT after writing 16");
    check_write(limit_address, 32'h11, 4'hF);
    expect_read(limit_address, 32'h10, "CLASS_LIMIT after writing 17");
    for (int t = 0; t < 20; t++) begin
      logic [31:0] value;
      value = 32'(next_random());
      check_write(limit_address, value, 4'h1);
      expect_read(limit_address, clamped_limit(value), "CLASS_LIMIT after a random write");
    end

    // Pause enables of ports that the build does not have stay zero
    check_write(registers[REG_PAUSE_ENABLE_LO].address, 32'hFFFF_FFFF, 4'hF);
    check_write(registers[REG_PAUSE_ENABLE_HI].address, 32'hFFFF_FFFF, 4'hF);
    expect_read(registers[REG_PAUSE_ENABLE_LO].address, port_mask(0), "PAUSE_ENABLE_LO of ones");
    expect_read(registers[REG_PAUSE_ENABLE_HI].address, port_mask(1), "PAUSE_ENABLE_HI of ones");
    check_write(registers[REG_PAUSE_ENABLE_LO].address, 32'h0000_0000, 4'h1);
    expect_read(registers[REG_PAUSE_ENABLE_LO].address, port_mask(0) & 32'hFFFF_FF00,
                "PAUSE_ENABLE_LO after a byte 0 write");

    // Thresholds of every class keep their own values
    for (int c = 0; c < 4; c++) begin
      check_write(16'(32'h80 + 8 * c), 32'(100 * c + 7), 4'hF);
      check_write(16'(32'h84 + 8 * c), 32'(100 * c + 3), 4'hF);
    end
    for (int c = 0; c < 4; c++) begin
      expect_read(16'(32'h80 + 8 * c), 32'(100 * c + 7), "XOFF_THRESHOLD after a write");
      expect_read(16'(32'h84 + 8 * c), 32'(100 * c + 3), "XON_THRESHOLD after a write");
    end
    check_write(registers[REG_WATCHDOG_SLOTS].address, 32'hABCD_1234, 4'hF);
    expect_read(registers[REG_WATCHDOG_SLOTS].address, 32'h1234, "WATCHDOG_SLOTS after a write");
    idle(2);
  endtask

  // Drives the status levels from the next rising edge on
  task automatic set_pfc_levels(input logic [3:0] paused[NUM_PORTS],
                                input logic [3:0] xoff[NUM_PORTS]);
    @(posedge clk);
    #1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      paused_level[p] = paused[p];
      xoff_level[p]   = xoff[p];
    end
    idle(3);
  endtask

  task automatic check_pfc_status();
    logic [3:0] paused[NUM_PORTS];
    logic [3:0] xoff  [NUM_PORTS];
    int         last;
    level_percent    = 0;
    watchdog_percent = 0;
    last             = NUM_PORTS - 1;

    // One bit at each end of the map
    for (int p = 0; p < NUM_PORTS; p++) begin
      paused[p] = '0;
      xoff[p]   = '0;
    end
    paused[0]    = 4'b0001;
    xoff[last]   = 4'b1000;
    set_pfc_levels(paused, xoff);
    expect_read(status_address(STATUS_PAUSE, 0), 32'h0000_0001, "PAUSE_STATUS of output 0 class 0");
    expect_read(status_address(STATUS_XOFF, last / 8), 32'h1 << (4 * (last % 8) + 3),
                "XOFF_STATUS of the last input, class 3");
    expect_read(status_address(STATUS_XOFF, 0), (last < 8) ? 32'h1 << (4 * last + 3) : 32'h0,
                "XOFF_STATUS word 0");

    // Class 2 of output 9 and class 1 of input 5
    paused[0] = '0;
    xoff[last] = '0;
    paused[9] = 4'b0100;
    xoff[5]   = 4'b0010;
    set_pfc_levels(paused, xoff);
    expect_read(status_address(STATUS_PAUSE, 1), 32'h0000_0040, "PAUSE_STATUS of output 9 class 2");
    expect_read(status_address(STATUS_PAUSE, 0), 32'h0, "PAUSE_STATUS word 0");
    expect_read(status_address(STATUS_XOFF, 0), 32'h0020_0000, "XOFF_STATUS of input 5 class 1");

    // Every bit, then random patterns; writes to the read-only words change nothing
    for (int p = 0; p < NUM_PORTS; p++) begin
      paused[p] = 4'hF;
      xoff[p]   = 4'hF;
    end
    set_pfc_levels(paused, xoff);
    for (int w = 0; w < STATUS_WORDS; w++) begin
      expect_read(status_address(STATUS_PAUSE, w), 32'hFFFF_FFFF, "PAUSE_STATUS of ones");
      check_write(status_address(STATUS_PAUSE, w), 32'h0, 4'hF);
      expect_read(status_address(STATUS_XOFF, w), 32'hFFFF_FFFF, "XOFF_STATUS of ones");
      check_write(status_address(STATUS_XOFF, w), 32'h0, 4'hF);
    end
    for (int t = 0; t < 8; t++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        paused[p] = 4'(next_random());
        xoff[p]   = 4'(next_random());
      end
      set_pfc_levels(paused, xoff);
      for (int w = 0; w < STATUS_WORDS; w++) begin
        read(status_address(STATUS_PAUSE, w));
        read(status_address(STATUS_XOFF, w));
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      paused[p] = '0;
      xoff[p]   = '0;
    end
    set_pfc_levels(paused, xoff);
  endtask

  // One watchdog pulse of one output and class in the next cycle
  task automatic pulse_watchdog(input int port, input int class_index);
    @(negedge clk);
    #1;
    watchdog_pulse[port][class_index] = 1'b1;
    @(negedge clk);
    #1;
    watchdog_pulse[port][class_index] = 1'b0;
    @(negedge clk);
  endtask

  task automatic check_watchdog();
    logic [15:0] int_status;
    logic [15:0] last_word;
    int          last;
    event_percent    = 0;
    watchdog_percent = 0;
    int_status       = registers[REG_INT_STATUS].address;
    last             = NUM_PORTS - 1;
    last_word        = status_address(STATUS_WATCHDOG, last / 8);
    check_write(int_status, 32'h7F, 4'hF);
    check_write(registers[REG_INT_ENABLE].address, 32'(1 << INT_WATCHDOG), 4'hF);
    expect_read(int_status, 32'h0, "INT_STATUS before a watchdog");

    // A pulse sets its bit and the interrupt
    pulse_watchdog(last, 2);
    expect_read(last_word, 32'h1 << (4 * (last % 8) + 2), "WATCHDOG_STATUS after one pulse");
    expect_read(int_status, 32'(1 << INT_WATCHDOG), "INT_STATUS after a watchdog");
    pulse_watchdog(0, 0);
    expect_read(status_address(STATUS_WATCHDOG, 0),
                32'h1 | ((last < 8) ? 32'h1 << (4 * last + 2) : 32'h0),
                "WATCHDOG_STATUS word 0 after a second pulse");

    // A firing for a bit that is already set sets the interrupt again
    check_write(int_status, 32'(1 << INT_WATCHDOG), 4'hF);
    expect_read(int_status, 32'h0, "INT_STATUS after its clear");
    pulse_watchdog(last, 2);
    expect_read(int_status, 32'(1 << INT_WATCHDOG), "INT_STATUS after a pulse of a set bit");

    // Writes of 1 clear, byte by byte
    check_write(last_word, 32'hFFFF_FFFF, 4'h0);
    expect_read(last_word, 32'h1 << (4 * (last % 8) + 2) | ((last < 8) ? 32'h1 : 32'h0),
                "WATCHDOG_STATUS after a clear without strobes");
    check_write(last_word, 32'hFFFF_FFFF, 4'h8);
    expect_read(last_word, (last < 8) ? 32'h1 : 32'h0,
                "WATCHDOG_STATUS after clearing the last byte");
    check_write(status_address(STATUS_WATCHDOG, 0), 32'h1, 4'hF);
    expect_read(status_address(STATUS_WATCHDOG, 0), 32'h0, "WATCHDOG_STATUS after the clears");

    // A set in the cycle of a clear of the same bit leaves the bit set
    pulse_watchdog(3, 1);
    check_write(int_status, 32'(1 << INT_WATCHDOG), 4'hF);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = status_address(STATUS_WATCHDOG, 0);
    pwdata  = 32'hFFFF_FFFF;
    pstrb   = 4'hF;
    #1;
    watchdog_pulse[3][1] = 1'b1;
    @(negedge clk);
    #1;
    watchdog_pulse[3][1] = 1'b0;
    penable = 1'b1;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    accesses++;
    expect_read(status_address(STATUS_WATCHDOG, 0), 32'h0000_2000,
                "WATCHDOG_STATUS after a set met its clear");
    expect_read(int_status, 32'(1 << INT_WATCHDOG), "INT_STATUS after a set met its clear");

    // Every bit of every word, then clear them all
    for (int p = 0; p < NUM_PORTS; p++) begin
      @(negedge clk);
      #1;
      watchdog_pulse[p] = 4'hF;
    end
    @(negedge clk);
    #1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      watchdog_pulse[p] = '0;
    end
    @(negedge clk);
    for (int w = 0; w < STATUS_WORDS; w++) begin
      expect_read(status_address(STATUS_WATCHDOG, w), 32'hFFFF_FFFF, "WATCHDOG_STATUS of ones");
      check_write(status_address(STATUS_WATCHDOG, w), 32'hFFFF_FFFF, 4'hF);
      expect_read(status_address(STATUS_WATCHDOG, w), 32'h0, "WATCHDOG_STATUS after clearing");
    end
    check_write(int_status, 32'h7F, 4'hF);
    check_write(registers[REG_INT_ENABLE].address, 32'h0, 4'hF);
  endtask

  // --------------------------------------------------------------------------
  // Congestion marking registers and counters
  // --------------------------------------------------------------------------
  // The counters read zero only where no event has come since reset, else
  // they are read against the model
  task automatic check_mark_reset_values(input bit counters_idle);
    expect_read(16'h00A0, 32'h0, "MARK_ENABLE after reset");
    expect_read(16'h00A4, MARK_SEED_RESET, "MARK_SEED after reset");
    for (int c = 0; c < 4; c++) begin
      expect_read(mark_class_address(c, 0), QUEUE_LIMITS_RESET, "MARK_QUEUE_LIMITS after reset");
      expect_read(mark_class_address(c, 1), QUEUE_SLOPE_RESET, "MARK_QUEUE_SLOPE after reset");
      expect_read(mark_class_address(c, 2), CLASS_LIMITS_RESET, "MARK_CLASS_LIMITS after reset");
      expect_read(mark_class_address(c, 3), CLASS_SLOPE_RESET, "MARK_CLASS_SLOPE after reset");
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (counters_idle) begin
        expect_read(mark_address(p, MARK_MARKED_CELLS), 32'h0, "RX_MARKED_CELLS after reset");
        expect_read(mark_address(p, MARK_MARKED_PACKETS), 32'h0,
                    "TX_MARKED_PACKETS after reset");
      end else begin
        read(mark_address(p, MARK_MARKED_CELLS));
        read(mark_address(p, MARK_MARKED_PACKETS));
      end
    end
  endtask

  task automatic check_mark_registers();
    event_percent = 0;
    level_percent = 0;

    // Ones and zeros: only the listed fields hold a value
    check_write(16'h00A0, 32'hFFFF_FFFF, 4'hF);
    check_write(16'h00A4, 32'hFFFF_FFFF, 4'hF);
    expect_read(16'h00A0, 32'h0000_000F, "MARK_ENABLE of ones");
    expect_read(16'h00A4, 32'h0000_FFFF, "MARK_SEED of ones");
    for (int c = 0; c < 4; c++) begin
      for (int w = 0; w < 4; w++) begin
        check_write(mark_class_address(c, w), 32'hFFFF_FFFF, 4'hF);
        expect_read(mark_class_address(c, w), (w % 2 == 0) ? 32'h07FF_07FF : 32'h0000_FFFF,
                    "marking register of ones");
        check_write(mark_class_address(c, w), 32'h0, 4'hF);
        expect_read(mark_class_address(c, w), 32'h0, "marking register of zeros");
      end
    end

    // MIN above MAX and MIN equal to MAX are kept as written
    check_write(mark_class_address(1, 0), 32'h0005_0064, 4'hF);
    expect_read(mark_class_address(1, 0), 32'h0005_0064, "MAX below MIN, no clamp");
    check_write(mark_class_address(2, 2), 32'h07FF_07FF, 4'hF);
    expect_read(mark_class_address(2, 2), 32'h07FF_07FF, "MIN equal to MAX");
    check_write(mark_class_address(3, 2), 32'h0000_0400, 4'hF);
    expect_read(mark_class_address(3, 2), 32'h0000_0400, "MAX 0 below MIN 1024");

    // Byte strobes, one byte at a time
    check_write(mark_class_address(0, 0), 32'h0040_0010, 4'hF);
    check_write(mark_class_address(0, 0), 32'hFFFF_FFFF, 4'h2);
    expect_read(mark_class_address(0, 0), 32'h0040_0710, "MIN high byte alone");
    check_write(mark_class_address(0, 0), 32'hFFFF_FFFF, 4'h8);
    expect_read(mark_class_address(0, 0), 32'h0740_0710, "MAX high byte alone");
    check_write(mark_class_address(0, 0), 32'h1234_5678, 4'h5);
    expect_read(mark_class_address(0, 0), 32'h0734_0778, "MIN and MAX low bytes");
    check_write(mark_class_address(0, 1), 32'hABCD_1234, 4'h2);
    expect_read(mark_class_address(0, 1), 32'h0000_1200, "slope high byte alone");
    check_write(16'h00A4, 32'h0000_5A00, 4'h2);
    expect_read(16'h00A4, 32'h0000_5AFF, "MARK_SEED high byte alone");
    check_write(16'h00A0, 32'h0000_0005, 4'hE);
    expect_read(16'h00A0, 32'h0000_000F, "MARK_ENABLE without byte 0");
    check_write(16'h00A0, 32'h0000_0005, 4'h1);
    expect_read(16'h00A0, 32'h0000_0005, "MARK_ENABLE of classes 0 and 2");

    // Each class keeps its own values
    for (int c = 0; c < 4; c++) begin
      check_write(mark_class_address(c, 0), 32'(((10 * c + 40) << 16) | (c + 2)), 4'hF);
      check_write(mark_class_address(c, 1), 32'(1000 * c + 1), 4'hF);
      check_write(mark_class_address(c, 2), 32'(((100 * c + 300) << 16) | (50 * c + 5)), 4'hF);
      check_write(mark_class_address(c, 3), 32'(4096 * c + 7), 4'hF);
    end
    for (int c = 0; c < 4; c++) begin
      expect_read(mark_class_address(c, 0), 32'(((10 * c + 40) << 16) | (c + 2)),
                  "MARK_QUEUE_LIMITS of one class");
      expect_read(mark_class_address(c, 1), 32'(1000 * c + 1), "MARK_QUEUE_SLOPE of one class");
      expect_read(mark_class_address(c, 2), 32'(((100 * c + 300) << 16) | (50 * c + 5)),
                  "MARK_CLASS_LIMITS of one class");
      expect_read(mark_class_address(c, 3), 32'(4096 * c + 7), "MARK_CLASS_SLOPE of one class");
    end
    level_percent = 30;
  endtask

  // Counters of the last port preset through a hierarchical force, as for
  // the byte counters
  task automatic preset_marked(input logic [31:0] value);
    event_percent = 0;
    @(negedge clk);
    preset_value = 64'(value);
    force u_dut.g_stat[NUM_PORTS-1].u_stats.g_counter[15].value_q = preset_value[31:0];
    force u_dut.g_stat[NUM_PORTS-1].u_stats.g_counter[16].value_q = preset_value[31:0];
    #1;
    release u_dut.g_stat[NUM_PORTS-1].u_stats.g_counter[15].value_q;
    release u_dut.g_stat[NUM_PORTS-1].u_stats.g_counter[16].value_q;
    model_mark[NUM_PORTS-1][MARK_MARKED_CELLS]   = value;
    model_mark[NUM_PORTS-1][MARK_MARKED_PACKETS] = value;
  endtask

  task automatic check_mark_counters();
    int last;
    last = NUM_PORTS - 1;
    level_percent = 0;

    // One port counts its own events only
    force_event(last, EV_CELL_MARKED);
    force_event(last, EV_CELL_MARKED);
    force_event(last, EV_TX_MARKED);
    force_event(0, EV_TX_MARKED);
    expect_read(mark_address(last, MARK_MARKED_CELLS), 32'd2, "RX_MARKED_CELLS after two marks");
    expect_read(mark_address(last, MARK_MARKED_PACKETS), 32'd1, "TX_MARKED_PACKETS after one");
    expect_read(mark_address(0, MARK_MARKED_PACKETS), 32'd1, "TX_MARKED_PACKETS of port 0");
    expect_read(mark_address(0, MARK_MARKED_CELLS), 32'd0, "RX_MARKED_CELLS of port 0");
    if (last > 1) begin
      expect_read(mark_address(1, MARK_MARKED_PACKETS), 32'd0, "TX_MARKED_PACKETS of port 1");
    end

    // A write clears only its own counter
    check_write(mark_address(last, MARK_MARKED_CELLS), 32'h0, 4'h0);
    expect_read(mark_address(last, MARK_MARKED_CELLS), 32'd0, "RX_MARKED_CELLS after a clear");
    expect_read(mark_address(last, MARK_MARKED_PACKETS), 32'd1, "TX_MARKED_PACKETS kept");

    // Both counters wrap, and the carry crosses every byte
    preset_marked(32'hFFFF_FFFF);
    force_event(last, EV_CELL_MARKED);
    force_event(last, EV_TX_MARKED);
    expect_read(mark_address(last, MARK_MARKED_CELLS), 32'h0, "RX_MARKED_CELLS after the wrap");
    expect_read(mark_address(last, MARK_MARKED_PACKETS), 32'h0, "TX_MARKED_PACKETS after the wrap");
    preset_marked(32'h00FF_FFFF);
    force_event(last, EV_CELL_MARKED);
    force_event(last, EV_TX_MARKED);
    force_event(last, EV_TX_MARKED);
    expect_read(mark_address(last, MARK_MARKED_CELLS), 32'h0100_0000, "carry into byte 3");
    expect_read(mark_address(last, MARK_MARKED_PACKETS), 32'h0100_0001, "carry and one more");

    // Every cycle an event, read while counting
    event_percent = 0;
    fork
      begin
        repeat (40) begin
          @(negedge clk);
          #1;
          events[last][EV_CELL_MARKED] = 1'b1;
          events[last][EV_TX_MARKED]   = 1'b1;
        end
      end
      begin
        read(mark_address(last, MARK_MARKED_CELLS));
        read(mark_address(last, MARK_MARKED_PACKETS));
        check_write(mark_address(last, MARK_MARKED_PACKETS), 32'h0, 4'hF);
        read(mark_address(last, MARK_MARKED_PACKETS));
      end
    join
    idle(2);
    expect_read(mark_address(last, MARK_MARKED_CELLS), 32'h0100_0028, "40 marks in a row");
    read(mark_address(last, MARK_MARKED_PACKETS));
    level_percent = 30;
  endtask

  // A marking register access started in reset, after writes that the reset undoes
  task automatic check_mark_reset();
    logic [31:0] data;
    check_write(mark_class_address(2, 0), 32'h0123_0456, 4'hF);
    check_write(16'h00A0, 32'hF, 4'hF);
    event_percent = 10;
    random_traffic(20);
    watchdog_percent = 0;
    check_reset_read(mark_class_address(2, 0), QUEUE_LIMITS_RESET);
    event_percent = 0;
    level_percent = 0;
    check_mark_reset_values(1'b0);

    // A write started in reset, read back next
    rst_n = 1'b0;
    idle(2);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = mark_class_address(1, 3);
    pwdata  = 32'hFFFF_2468;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    idle(2);
    rst_n = 1'b1;
    @(negedge clk);
    while (pready !== 1'b1) begin
      @(negedge clk);
    end
    #1;
    if (pslverr !== 1'b0) begin
      errors++;
      $error("marking register write across reset ended with pslverr");
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    accesses++;
    expect_read(mark_class_address(1, 3), 32'h0000_2468, "MARK_CLASS_SLOPE written across reset");
    level_percent = 30;
  endtask

  // --------------------------------------------------------------------------
  // Random accesses
  // --------------------------------------------------------------------------
  task automatic random_traffic(input int count);
    event_percent    = 10;
    level_percent    = 30;
    watchdog_percent = 1;
    for (int t = 0; t < count; t++) begin
      longint unsigned pick;
      logic [15:0]     address;
      pick = next_random();
      case (int'(pick[2:0]))
        0:       address = registers[int'(pick[15:8]) % NUM_REGISTERS].address;
        1:       address = 16'(pick[31:16]);
        2:       address = group_address(int'(pick[21:16]), int'(pick[22]));
        3, 4:    address = first_address(int'(pick[23:16]) % NUM_PORTS, int'(pick[25:24]));
        5: begin
          if (pick[40]) begin
            address = status_address(int'(pick[42:41]) % NUM_STATUS_KINDS,
                                     int'(pick[45:43]) % STATUS_WORDS);
          end else if (pick[41]) begin
            address = pfc_address(int'(pick[23:16]) % NUM_PORTS, int'(pick[24]));
          end else begin
            address = mark_address(int'(pick[23:16]) % NUM_PORTS, int'(pick[24]));
          end
        end
        default: address = extended_address(int'(pick[23:16]) % NUM_PORTS, int'(pick[27:24]));
      endcase
      if (pick[3] && pick[4]) begin
        check_write(address, 32'(next_random()), 4'(pick[39:36]));
      end else begin
        read(address);
      end
      if (pick[47:44] == 4'd0) begin
        idle(int'(pick[50:48]));
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("iterations=%d", iterations)) begin
      iterations = 2000;
    end
    state = 64'hB504_F333_F9DE_6484 ^ (longint'(seed) * 64'd1_000_003);
    if (state == 0) begin
      state = 1;
    end
    errors           = 0;
    accesses         = 0;
    seed_load_pulses = 0;
    event_percent    = 0;
    level_percent    = 0;
    rst_n            = 1'b0;
    psel             = 1'b0;
    penable          = 1'b0;
    pwrite           = 1'b0;
    paddr            = '0;
    pwdata           = '0;
    pstrb            = '0;
    pprot            = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      events[p]     = '0;
      rx_bytes[p]   = '0;
      tx_bytes[p]   = '0;
      buf_level[p]  = '0;
      fifo_level[p] = '0;
      paused_level[p]   = '0;
      xoff_level[p]     = '0;
      watchdog_pulse[p] = '0;
    end
    watchdog_percent = 0;
    idle(2);

    check_reset_access();
    read_all_registers();
    check_pfc_reset_values();
    check_mark_reset_values(1'b1);
    check_masks();
    check_control();
    check_interrupts();
    check_disable();
    check_counter_meetings();
    check_high_water();
    check_wide_counters();
    check_pfc_registers();
    check_pfc_status();
    check_watchdog();
    check_mark_registers();
    check_mark_counters();
    check_unmapped();
    random_traffic(iterations);
    read_all_registers();

    // Reset in mid-traffic, then the reset values again
    event_percent = 10;
    random_traffic(20);
    watchdog_percent = 0;
    check_reset_access();
    event_percent = 0;
    level_percent = 0;
    read_all_registers();
    for (int p = 0; p < NUM_PORTS; p++) begin
      paused_level[p] = '0;
      xoff_level[p]   = '0;
    end
    check_pfc_reset_values();
    level_percent = 30;
    check_reset_write();
    read(first_address(0, 0));
    check_mark_reset();
    random_traffic(iterations / 4);

    $display("%0d accesses, %0d seed loads, %0d input and %0d output DONE rises",
             accesses, seed_load_pulses, input_done_rises, output_done_rises);
    if (input_done_rises < 4 || output_done_rises < 4 || activation_waits == 0
        || cancelled_waits == 0) begin
      errors++;
      $error("disable sequences not reached");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

  // Watchdog
  initial begin
    int cycle_count;
    cycle_count = 0;
    forever begin
      @(posedge clk);
      cycle_count++;
      if (cycle_count > 400000 + 10 * iterations) begin
        $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycle_count);
      end
    end
  end

endmodule
