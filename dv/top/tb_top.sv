// ============================================================================
// tb_top.sv : whole-chip testbench against model vectors
// ============================================================================

module tb_top
  import mps_bfm_pkg::*;
#(
  parameter int NUM_PORTS     = 16,
  parameter int NUM_SEARCHERS = 4,
  parameter int NUM_CELLS     = 512
);

  localparam real   CYCLE_NS       = 2.353;
  localparam int    INDEX_SHIFT    = 128;

  // Register map
  localparam logic [15:0] ADDR_ID               = 16'h0000;
  localparam logic [15:0] ADDR_BUILD            = 16'h0004;
  localparam logic [15:0] ADDR_CONTROL          = 16'h0008;
  localparam logic [15:0] ADDR_WEIGHT_MODE      = 16'h000C;
  localparam logic [15:0] ADDR_CLASS_WEIGHT     = 16'h0010;
  localparam logic [15:0] ADDR_AGE_THRESHOLD    = 16'h0014;
  localparam logic [15:0] ADDR_AGE_BOOST        = 16'h0018;
  localparam logic [15:0] ADDR_MC_AGE_THRESHOLD = 16'h001C;
  localparam logic [15:0] ADDR_PACK_TIMEOUT     = 16'h0020;
  localparam logic [15:0] ADDR_RND_SEED         = 16'h0024;
  localparam logic [15:0] ADDR_SEARCH_SEED      = 16'h0028;
  localparam logic [15:0] ADDR_INT_STATUS       = 16'h0030;
  localparam logic [15:0] ADDR_INT_ENABLE       = 16'h0034;
  localparam logic [15:0] ADDR_INPUT_ENABLE_LO  = 16'h0040;
  localparam logic [15:0] ADDR_INPUT_ENABLE_HI  = 16'h0044;
  localparam logic [15:0] ADDR_OUTPUT_ENABLE_LO = 16'h0048;
  localparam logic [15:0] ADDR_OUTPUT_ENABLE_HI = 16'h004C;
  localparam logic [15:0] ADDR_STATISTICS       = 16'h0100;

  localparam logic [31:0] ID_VALUE    = 32'h4D50_5331;
  localparam logic [31:0] BUILD_VALUE = {16'(NUM_CELLS), 8'(NUM_SEARCHERS), 8'(NUM_PORTS)};
  localparam logic [31:0] PORT_MASK   = (NUM_PORTS >= 32) ? 32'hFFFF_FFFF :
                                                            ((32'd1 << NUM_PORTS) - 32'd1);
  localparam logic [31:0] PORT_MASK_HI = (NUM_PORTS >= 64) ? 32'hFFFF_FFFF :
                                         (NUM_PORTS <= 32) ? 32'h0 :
                                                             ((32'd1 << (NUM_PORTS - 32)) - 32'd1);

  localparam int INT_DEST      = 0;
  localparam int INT_FORMAT    = 1;
  localparam int INT_MULTICAST = 2;

  // --------------------------------------------------------------------------
  // Design ports
  // --------------------------------------------------------------------------
  logic                        clk;
  logic                        rst_n;
  logic [NUM_PORTS-1:0]        s_axis_tvalid;
  logic [NUM_PORTS-1:0]        s_axis_tready;
  logic [NUM_PORTS-1:0][255:0] s_axis_tdata;
  logic [NUM_PORTS-1:0][31:0]  s_axis_tkeep;
  logic [NUM_PORTS-1:0]        s_axis_tlast;
  logic [NUM_PORTS-1:0][8:0]   s_axis_tuser;
  logic [NUM_PORTS-1:0]        m_axis_tvalid;
  logic [NUM_PORTS-1:0]        m_axis_tready;
  logic [NUM_PORTS-1:0][255:0] m_axis_tdata;
  logic [NUM_PORTS-1:0][31:0]  m_axis_tkeep;
  logic [NUM_PORTS-1:0]        m_axis_tlast;
  logic [NUM_PORTS-1:0][8:0]   m_axis_tid;
  logic [NUM_PORTS-1:0][0:0]   m_axis_tuser;
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic [15:0]                 paddr;
  logic [31:0]                 pwdata;
  logic [3:0]                  pstrb;
  logic [2:0]                  pprot;
  logic [31:0]                 prdata;
  logic                        pready;
  logic                        pslverr;
  logic                        irq;

  mps_top #(
    .NUM_PORTS    (NUM_PORTS),
    .NUM_SEARCHERS(NUM_SEARCHERS),
    .NUM_CELLS    (NUM_CELLS)
  ) u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tkeep (s_axis_tkeep),
    .s_axis_tlast (s_axis_tlast),
    .s_axis_tuser (s_axis_tuser),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tkeep (m_axis_tkeep),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tid   (m_axis_tid),
    .m_axis_tuser (m_axis_tuser),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pprot        (pprot),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .irq          (irq)
  );

  // --------------------------------------------------------------------------
  // Clock and cycle count
  // --------------------------------------------------------------------------
  longint cycle;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever #2 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // --------------------------------------------------------------------------
  // Run settings
  // --------------------------------------------------------------------------
  string       vec_dir;
  string       test_name;
  int unsigned seed;
  int unsigned ready_percent;
  int unsigned stall_permille;
  int unsigned stall_max;
  int unsigned gap_percent;
  int          hold_port;
  int unsigned hold_cycles;
  int unsigned reset_at;
  int unsigned drain_cycles;
  int unsigned idle_timeout;
  longint      max_cycles;
  bit          measure;
  bit          envelope;
  bit          check_interrupts;

  // --------------------------------------------------------------------------
  // Vectors
  // --------------------------------------------------------------------------
  axis_packet_t stim[$];
  int unsigned  stim_port[$];
  int unsigned  expect_port[$];
  int unsigned  expect_tid[$];
  int unsigned  expect_bytes[$];
  bit           expect_error[$];
  int unsigned  expect_index[$];
  logic [31:0]  expect_counter[$];
  logic [15:0]  setup_address[$];
  logic [31:0]  setup_data[$];
  logic [2:0]   status_must;
  logic [2:0]   status_may;

  int unsigned  tb_errors;

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      tb_errors++;
      $error("%s", message);
    end
  endtask

  // --------------------------------------------------------------------------
  // Bench components
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0] in_hold;
  logic [NUM_PORTS-1:0] in_flush;
  logic [NUM_PORTS-1:0] out_hold;

  // Feeding: main bumps feed_generation, every port takes its items once
  axis_packet_t feed_items[$];
  int unsigned  feed_ports[$];
  int unsigned  feed_generation;
  int unsigned  config_generation;
  bit           first_idle_zero;

  // Per-port figures, copied at the falling edge
  bit           driver_busy[NUM_PORTS];
  bit           driver_in_packet[NUM_PORTS];
  longint       driver_planned[NUM_PORTS];
  longint       driver_bytes[NUM_PORTS];
  int unsigned  driver_packets[NUM_PORTS];
  longint       input_stalls[NUM_PORTS];
  longint       input_beats[NUM_PORTS];
  int unsigned  monitor_errors[2*NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    int unsigned fed_generation;
    int unsigned configured_generation;

    mps_axis_driver #(
      .PORT(p)
    ) u_driver (
      .clk   (clk),
      .hold  (in_hold[p]),
      .flush (in_flush[p]),
      .tvalid(s_axis_tvalid[p]),
      .tready(s_axis_tready[p]),
      .tdata (s_axis_tdata[p]),
      .tkeep (s_axis_tkeep[p]),
      .tlast (s_axis_tlast[p]),
      .tuser (s_axis_tuser[p])
    );

    mps_axis_monitor #(
      .NAME                ("in"),
      .PORT                (p),
      .ID_W                (1),
      .USER_W              (9),
      .CHECK_READY_IN_RESET(1'b1)
    ) u_in_monitor (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_axis_tvalid[p]),
      .tready(s_axis_tready[p]),
      .tdata (s_axis_tdata[p]),
      .tkeep (s_axis_tkeep[p]),
      .tlast (s_axis_tlast[p]),
      .tid   (1'b0),
      .tuser (s_axis_tuser[p])
    );

    mps_axis_ready_gen #(
      .PORT(p)
    ) u_ready (
      .clk   (clk),
      .hold  (out_hold[p] || !rst_n),
      .tready(m_axis_tready[p])
    );

    mps_axis_monitor #(
      .NAME                ("out"),
      .PORT                (p),
      .ID_W                (9),
      .USER_W              (1),
      .CHECK_VALID_IN_RESET(1'b1),
      .CHECK_KEEP          (1'b1),
      .ALLOW_EMPTY_LAST    (1'b1)
    ) u_out_monitor (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_tvalid[p]),
      .tready(m_axis_tready[p]),
      .tdata (m_axis_tdata[p]),
      .tkeep (m_axis_tkeep[p]),
      .tlast (m_axis_tlast[p]),
      .tid   (m_axis_tid[p]),
      .tuser (m_axis_tuser[p])
    );

    initial begin
      fed_generation        = 0;
      configured_generation = 0;
    end

    always @(posedge clk) begin
      axis_packet_t item;
      bit           first;
      if (configured_generation != config_generation) begin
        configured_generation = config_generation;
        u_driver.configure(gap_percent, seed, 1'b1);
        u_ready.configure(ready_percent, stall_permille, stall_max, seed);
      end
      if (fed_generation != feed_generation) begin
        fed_generation = feed_generation;
        first          = 1'b1;
        for (int i = 0; i < feed_items.size(); i++) begin
          if (feed_ports[i] == p) begin
            item = feed_items[i];
            if (first && first_idle_zero) item.idle = 0;
            first = 1'b0;
            u_driver.put(item);
          end
        end
      end
    end

    always @(negedge clk) begin
      driver_busy[p]          = u_driver.busy();
      driver_in_packet[p]     = u_driver.in_packet;
      driver_planned[p]       = u_driver.planned_cycles;
      driver_bytes[p]         = u_driver.accepted_bytes;
      driver_packets[p]       = u_driver.packets_done;
      input_stalls[p]         = u_in_monitor.stall_cycles;
      input_beats[p]          = u_in_monitor.beats;
      monitor_errors[2*p]     = u_in_monitor.errors;
      monitor_errors[2*p + 1] = u_out_monitor.errors;
    end
  end

  mps_apb_master u_apb (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .pprot  (pprot),
    .prdata (prdata),
    .pready (pready),
    .pslverr(pslverr)
  );

  mps_top_scoreboard #(
    .NUM_PORTS(NUM_PORTS)
  ) u_scoreboard (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_axis_tvalid),
    .tready(m_axis_tready),
    .tdata (m_axis_tdata),
    .tkeep (m_axis_tkeep),
    .tlast (m_axis_tlast),
    .tid   (m_axis_tid),
    .tuser (m_axis_tuser)
  );

  // --------------------------------------------------------------------------
  // Vector files
  // --------------------------------------------------------------------------
  task automatic read_words(input string path, output logic [63:0] words[$]);
    int          fd;
    int          code;
    logic [63:0] count;
    logic [63:0] word;
    string       rest;
    words.delete();
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "TEST FAILED cannot open %s", path);
    code = $fscanf(fd, "%h", count);
    if (code != 1) $fatal(1, "TEST FAILED %s: no entry count on the first line", path);
    for (longint i = 0; i < longint'(count); i++) begin
      code = $fscanf(fd, "%h", word);
      if (code != 1) $fatal(1, "TEST FAILED %s: entry %0d of %0d unreadable", path, i, count);
      words.push_back(word);
    end
    code = $fscanf(fd, "%s", rest);
    if (code == 1) $fatal(1, "TEST FAILED %s: more lines than the count %0d", path, count);
    $fclose(fd);
  endtask

  task automatic load_vectors();
    logic [63:0] words[$];
    int unsigned next_index[NUM_PORTS];
    axis_packet_t item;
    int unsigned port;
    int unsigned beats;
    bit          format_error;
    bit          multicast;
    bit          bad_dest;

    for (int p = 0; p < NUM_PORTS; p++) next_index[p] = 0;
    status_must = '0;
    status_may  = '0;

    // Stimulus
    read_words({vec_dir, "/stim.hex"}, words);
    foreach (words[i]) begin
      if (words[i][31:25] != 0 || words[i][63:56] != 0 || words[i][15:0] == 0 ||
          words[i][39:32] >= NUM_PORTS) begin
        $fatal(1, "TEST FAILED stim.hex entry %0d malformed: %h", i, words[i]);
      end
      port            = words[i][39:32];
      item.length     = words[i][15:0];
      item.user       = words[i][24:16];
      item.idle       = words[i][47:40];
      item.error_beat = (words[i][55:48] == 8'hFF) ? NO_ERROR : int'(words[i][55:48]);
      item.index      = next_index[port];
      next_index[port]++;
      stim.push_back(item);
      stim_port.push_back(port);

      // INT_STATUS bits this packet must or may set
      beats        = beat_count(item.length);
      format_error = item.error_beat != NO_ERROR && item.error_beat < int'(beats);
      multicast    = item.user[8];
      bad_dest     = !multicast && item.user[5:0] >= NUM_PORTS;
      if (multicast && !format_error) status_must[INT_MULTICAST] = 1'b1;
      if (bad_dest && !format_error) status_must[INT_DEST] = 1'b1;
      if (!multicast && !bad_dest && format_error) status_must[INT_FORMAT] = 1'b1;
      if ((multicast || bad_dest) && format_error) begin
        status_may[INT_FORMAT] = 1'b1;
        status_may[multicast ? INT_MULTICAST : INT_DEST] = 1'b1;
      end
    end

    // Expected output packets
    read_words({vec_dir, "/expect.hex"}, words);
    foreach (words[i]) begin
      if (words[i][23:17] != 0 || words[i][47:41] != 0 || words[i][31:24] >= NUM_PORTS ||
          words[i][37:32] >= NUM_PORTS) begin
        $fatal(1, "TEST FAILED expect.hex entry %0d malformed: %h", i, words[i]);
      end
      expect_bytes.push_back(words[i][15:0]);
      expect_error.push_back(words[i][16]);
      expect_port.push_back(words[i][31:24]);
      expect_tid.push_back(words[i][40:32]);
      expect_index.push_back(words[i][63:48]);
      if (words[i][63:48] >= next_index[words[i][37:32]]) begin
        $fatal(1, "TEST FAILED expect.hex entry %0d names packet %0d of input %0d, not in stim",
               i, words[i][63:48], words[i][37:32]);
      end
    end

    // Counters at the end
    read_words({vec_dir, "/counters.hex"}, words);
    if (words.size() != 4 * NUM_PORTS) begin
      $fatal(1, "TEST FAILED counters.hex holds %0d entries, expected %0d", words.size(),
             4 * NUM_PORTS);
    end
    foreach (words[i]) begin
      if (words[i][63:32] != 0) $fatal(1, "TEST FAILED counters.hex entry %0d too wide", i);
      expect_counter.push_back(words[i][31:0]);
    end

    // Register writes applied before traffic
    read_words({vec_dir, "/regs.hex"}, words);
    foreach (words[i]) begin
      if (words[i][31:16] != 0 || words[i][1:0] != 0)
        $fatal(1, "TEST FAILED regs.hex entry %0d malformed: %h", i, words[i]);
      setup_address.push_back(words[i][15:0]);
      setup_data.push_back(words[i][63:32]);
    end

    $display("vectors %s: %0d packets in, %0d out, INT_STATUS must %03b may %03b", vec_dir,
             stim.size(), expect_bytes.size(), status_must, status_may);
  endtask

  // Schedules the stimulus with packet indices shifted, and loads the scoreboard
  task automatic start_traffic(input int unsigned shift, input bit zero_first_idle);
    axis_packet_t item;
    u_scoreboard.index_offset = shift;
    foreach (expect_bytes[i]) begin
      u_scoreboard.add(expect_port[i], expect_tid[i], expect_bytes[i], expect_error[i],
                       expect_index[i]);
    end
    feed_items.delete();
    feed_ports.delete();
    foreach (stim[i]) begin
      item       = stim[i];
      item.index = item.index + shift;
      feed_items.push_back(item);
      feed_ports.push_back(stim_port[i]);
    end
    first_idle_zero = zero_first_idle;
    feed_generation++;
    @(posedge clk);
    @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // APB helpers
  // --------------------------------------------------------------------------
  task automatic reg_read(input logic [15:0] address, output logic [31:0] data);
    bit error;
    u_apb.read(address, data, error);
    check(!error, $sformatf("read of %h ended with pslverr", address));
  endtask

  task automatic reg_write(input logic [15:0] address, input logic [31:0] data);
    bit error;
    u_apb.write(address, data, error);
    check(!error, $sformatf("write of %h ended with pslverr", address));
  endtask

  task automatic reg_expect(input logic [15:0] address, input logic [31:0] expected,
                            input string name);
    logic [31:0] data;
    reg_read(address, data);
    check(data === expected, $sformatf("%s (%h) reads %h, expected %h", name, address, data,
                                       expected));
  endtask

  function automatic logic [15:0] counter_address(input int port, input int which);
    return ADDR_STATISTICS + 16'(16 * port + 4 * which);
  endfunction

  function automatic string counter_name(input int which);
    case (which)
      0:       return "RX_PACKETS";
      1:       return "RX_DROPS";
      2:       return "TX_PACKETS";
      default: return "TX_ERRORS";
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Register checks
  // --------------------------------------------------------------------------
  typedef struct {
    logic [15:0] address;
    logic [31:0] reset_value;
    logic [31:0] write_mask;
    string       name;
  } register_t;

  register_t registers[$];

  task automatic build_register_table();
    register_t r;
    registers.delete();
    r = '{ADDR_ID,               ID_VALUE,         32'h0,         "ID"};                  registers.push_back(r);
    r = '{ADDR_BUILD,            BUILD_VALUE,      32'h0,         "BUILD"};               registers.push_back(r);
    r = '{ADDR_CONTROL,          32'h0,            32'h0,         "CONTROL"};             registers.push_back(r);
    r = '{ADDR_WEIGHT_MODE,      32'h0,            32'h1,         "WEIGHT_MODE"};         registers.push_back(r);
    r = '{ADDR_CLASS_WEIGHT,     32'h1111,         32'hFFFF,      "CLASS_WEIGHT"};        registers.push_back(r);
    r = '{ADDR_AGE_THRESHOLD,    32'h0400,         32'hFFFF,      "AGE_THRESHOLD"};       registers.push_back(r);
    r = '{ADDR_AGE_BOOST,        32'h40,           32'hFF,        "AGE_BOOST"};           registers.push_back(r);
    r = '{ADDR_MC_AGE_THRESHOLD, 32'h0400,         32'hFFFF,      "MC_AGE_THRESHOLD"};    registers.push_back(r);
    r = '{ADDR_PACK_TIMEOUT,     32'h0040,         32'hFFFF,      "PACK_TIMEOUT"};        registers.push_back(r);
    r = '{ADDR_RND_SEED,         32'h2545_F491,    32'hFFFF_FFFF, "RND_SEED"};            registers.push_back(r);
    r = '{ADDR_SEARCH_SEED,      32'h9E37_79B9,    32'hFFFF_FFFF, "SEARCH_SEED"};         registers.push_back(r);
    r = '{ADDR_INT_STATUS,       32'h0,            32'h0,         "INT_STATUS"};          registers.push_back(r);
    r = '{ADDR_INT_ENABLE,       32'h0,            32'h7,         "INT_ENABLE"};          registers.push_back(r);
    r = '{ADDR_INPUT_ENABLE_LO,  PORT_MASK,        PORT_MASK,     "INPUT_ENABLE_LO"};     registers.push_back(r);
    r = '{ADDR_INPUT_ENABLE_HI,  PORT_MASK_HI,     PORT_MASK_HI,  "INPUT_ENABLE_HI"};     registers.push_back(r);
    r = '{ADDR_OUTPUT_ENABLE_LO, PORT_MASK,        PORT_MASK,     "OUTPUT_ENABLE_LO"};    registers.push_back(r);
    r = '{ADDR_OUTPUT_ENABLE_HI, PORT_MASK_HI,     PORT_MASK_HI,  "OUTPUT_ENABLE_HI"};    registers.push_back(r);
  endtask

  task automatic check_all_registers(input logic [31:0] values[$], input string when);
    foreach (registers[i]) begin
      reg_expect(registers[i].address, values[i], {registers[i].name, " ", when});
    end
  endtask

  task automatic register_test();
    logic [31:0] values[$];
    logic [31:0] data;
    logic [31:0] pattern;
    logic [15:0] unmapped[$];
    bit          error;

    build_register_table();
    $display("register test: reset values");
    values.delete();
    foreach (registers[i]) values.push_back(registers[i].reset_value);
    check_all_registers(values, "after reset");
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int w = 0; w < 4; w++) reg_expect(counter_address(p, w), 32'h0, counter_name(w));
    end

    // Every bit of every writable field, and no more, then every byte strobe alone
    $display("register test: write masks and strobes");
    foreach (registers[i]) begin
      if (registers[i].address == ADDR_INT_STATUS || registers[i].address == ADDR_CONTROL)
        continue;
      reg_write(registers[i].address, 32'hFFFF_FFFF);
      reg_expect(registers[i].address,
                 registers[i].write_mask | (registers[i].reset_value & ~registers[i].write_mask),
                 {registers[i].name, " after writing ones"});
      reg_write(registers[i].address, 32'h0);
      reg_expect(registers[i].address, registers[i].reset_value & ~registers[i].write_mask,
                 {registers[i].name, " after writing zeros"});
      for (int lane = 0; lane < 4; lane++) begin
        pattern = 32'hA55A_C33C ^ (32'h0101_0101 << lane);
        u_apb.access(1'b1, registers[i].address, pattern, 4'(1 << lane), data, error);
        check(!error, {registers[i].name, " strobe write ended with pslverr"});
        reg_expect(registers[i].address,
                   (registers[i].reset_value & ~registers[i].write_mask) |
                   (registers[i].write_mask & pattern & (32'hFF << (8 * lane))),
                   $sformatf("%s after a write with strobe %0d", registers[i].name, lane));
        reg_write(registers[i].address, 32'h0);
      end
      reg_write(registers[i].address, registers[i].reset_value);
    end

    // CONTROL reads zero, INT_STATUS ignores written ones while nothing is set
    reg_write(ADDR_CONTROL, 32'h1);
    reg_expect(ADDR_CONTROL, 32'h0, "CONTROL after SEED_LOAD");
    reg_write(ADDR_INT_STATUS, 32'hFFFF_FFFF);
    reg_expect(ADDR_INT_STATUS, 32'h0, "INT_STATUS after writing ones");

    // Unmapped addresses, aliases of mapped ones included
    $display("register test: unmapped addresses");
    unmapped = '{16'h002C, 16'h0038, 16'h003C, 16'h0050, 16'h00FC, 16'h0800, 16'h1010,
                 16'h8000, 16'h8034, 16'hFFFC, ADDR_STATISTICS + 16'(16 * NUM_PORTS),
                 ADDR_STATISTICS + 16'(16 * NUM_PORTS + 12), 16'h0200 + 16'h0010};
    foreach (unmapped[i]) begin
      if (unmapped[i] >= ADDR_STATISTICS && unmapped[i] < ADDR_STATISTICS + 16'(16 * NUM_PORTS))
        continue;
      u_apb.read(unmapped[i], data, error);
      check(error, $sformatf("read of unmapped %h completed without pslverr", unmapped[i]));
      check(data === 32'h0, $sformatf("read of unmapped %h returned %h", unmapped[i], data));
      u_apb.write(unmapped[i], 32'hFFFF_FFFF, error);
      check(error, $sformatf("write of unmapped %h completed without pslverr", unmapped[i]));
    end
    values.delete();
    foreach (registers[i]) values.push_back(registers[i].reset_value);
    check_all_registers(values, "after unmapped writes");

    // Writes to read-only registers are ignored without an error
    reg_write(ADDR_ID, 32'h0);
    reg_write(ADDR_BUILD, 32'h0);
    reg_expect(ADDR_ID, ID_VALUE, "ID after a write");
    reg_expect(ADDR_BUILD, BUILD_VALUE, "BUILD after a write");
  endtask

  // --------------------------------------------------------------------------
  // End-of-run checks
  // --------------------------------------------------------------------------
  task automatic check_counters();
    logic [31:0] data;
    logic [31:0] again;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int w = 0; w < 4; w++) begin
        reg_read(counter_address(p, w), data);
        reg_read(counter_address(p, w), again);
        check(data === expect_counter[4 * p + w],
              $sformatf("%s[%0d] reads %0d, expected %0d", counter_name(w), p, data,
                        expect_counter[4 * p + w]));
        check(again === data, $sformatf("%s[%0d] changed on read", counter_name(w), p));
        if (measure && w == 1) check(data == 0, $sformatf("RX_DROPS[%0d] is %0d", p, data));
      end
    end
  endtask

  // APB accesses end at a falling edge: irq is read there, in the cycle after
  // the write took effect, and again one cycle later
  task automatic sample_irq(output logic first, output logic second);
    first = irq;
    @(negedge clk);
    second = irq;
  endtask

  task automatic check_interrupt_status();
    logic [31:0] status;
    logic        irq_before;
    logic        irq_after;

    reg_read(ADDR_INT_STATUS, status);
    check((status[2:0] & status_must) == status_must && (status[2:0] & ~(status_must | status_may)) == 0 &&
          status[31:3] == 0,
          $sformatf("INT_STATUS %03b, expected %03b (and may %03b)", status[2:0], status_must,
                    status_may));
    check(irq === 1'b0, "irq high with INT_ENABLE zero");

    // irq follows a change of INT_ENABLE one cycle later
    reg_write(ADDR_INT_ENABLE, 32'h7);
    sample_irq(irq_before, irq_after);
    check(irq_before === 1'b0, "irq changed in the cycle of the INT_ENABLE write");
    check(irq_after === (status[2:0] != 0), $sformatf("irq %b with INT_STATUS %03b enabled", irq_after,
                                                  status[2:0]));
    if (status[2:0] == 0) begin
      reg_write(ADDR_INT_ENABLE, 32'h0);
      return;
    end

    // Writing zeros clears nothing, each one clears its bit
    reg_write(ADDR_INT_STATUS, 32'h0);
    reg_expect(ADDR_INT_STATUS, status, "INT_STATUS after writing zeros");
    for (int b = 0; b < 3; b++) begin
      if (!status[b]) continue;
      reg_write(ADDR_INT_STATUS, 32'(1 << b));
      status[b] = 1'b0;
      sample_irq(irq_before, irq_after);
      check(irq_before === 1'b1, "irq changed in the cycle of the INT_STATUS write");
      check(irq_after === (status[2:0] != 0), $sformatf("irq %b after clearing bit %0d", irq_after, b));
      reg_expect(ADDR_INT_STATUS, status, $sformatf("INT_STATUS after clearing bit %0d", b));
    end
    reg_write(ADDR_INT_ENABLE, 32'h0);
  endtask

  // Writes with any value or strobe clear a counter
  task automatic check_statistics_clear();
    logic [31:0] data;
    bit          error;
    $display("register test: statistics clear");
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int w = 0; w < 4; w++) begin
        u_apb.access(1'b1, counter_address(p, w), 32'(p * 4 + w), 4'((p + w) % 16), data, error);
        check(!error, $sformatf("write of %s[%0d] ended with pslverr", counter_name(w), p));
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int w = 0; w < 4; w++) reg_expect(counter_address(p, w), 32'h0,
                                              $sformatf("%s[%0d] after clear", counter_name(w), p));
    end
  endtask

  // A packet to a disabled output is dropped and counted, and sets no status bit
  task automatic check_disabled_output();
    axis_packet_t item;
    int unsigned  source;
    int unsigned  dest;
    source = 1;
    dest   = 2;
    $display("register test: packet to a disabled output");
    reg_write(ADDR_OUTPUT_ENABLE_LO, PORT_MASK & ~(32'd1 << dest));
    u_scoreboard.clear();
    feed_items.delete();
    feed_ports.delete();
    item.length     = 300;
    item.user       = 9'(dest);
    item.idle       = 0;
    item.error_beat = NO_ERROR;
    item.index      = 40;
    feed_items.push_back(item);
    feed_ports.push_back(source);
    first_idle_zero = 1'b0;
    feed_generation++;
    repeat (2) @(posedge clk);
    wait_idle(2000);
    repeat (500) @(posedge clk);
    reg_expect(counter_address(source, 1), 32'd1, "RX_DROPS after a packet to a disabled output");
    reg_expect(counter_address(source, 0), 32'd0, "RX_PACKETS after a packet to a disabled output");
    reg_expect(ADDR_INT_STATUS, 32'h0, "INT_STATUS after a packet to a disabled output");

    // Enabled again, the next packet goes through
    reg_write(ADDR_OUTPUT_ENABLE_LO, PORT_MASK);
    item.index = 41;
    feed_items.delete();
    feed_ports.delete();
    feed_items.push_back(item);
    feed_ports.push_back(source);
    u_scoreboard.add(dest, source, item.length, 1'b0, item.index);
    feed_generation++;
    repeat (2) @(posedge clk);
    wait_done(20000);
    reg_expect(counter_address(source, 0), 32'd1, "RX_PACKETS after the output is enabled again");
    reg_expect(counter_address(dest, 2), 32'd1, "TX_PACKETS after the output is enabled again");
  endtask

  // --------------------------------------------------------------------------
  // Progress
  // --------------------------------------------------------------------------
  function automatic bit drivers_busy();
    for (int p = 0; p < NUM_PORTS; p++) if (driver_busy[p]) return 1'b1;
    return 1'b0;
  endfunction

  task automatic wait_idle(input longint limit);
    longint start;
    start = cycle;
    while (drivers_busy()) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        check(1'b0, "inputs did not finish");
        return;
      end
    end
  endtask

  function automatic longint accepted_beats();
    longint total;
    total = 0;
    for (int p = 0; p < NUM_PORTS; p++) total += input_beats[p];
    return total;
  endfunction

  // Waits for every expected packet, or for a stretch with no beat accepted
  // at any input and no packet delivered
  task automatic wait_done(input longint quiet_limit);
    longint quiet;
    longint delivered;
    longint accepted;
    quiet     = 0;
    delivered = u_scoreboard.packets_delivered;
    accepted  = accepted_beats();
    while (drivers_busy() || u_scoreboard.outstanding != 0) begin
      @(posedge clk);
      if (u_scoreboard.packets_delivered != delivered || accepted_beats() != accepted ||
          out_hold != 0) begin
        delivered = u_scoreboard.packets_delivered;
        accepted  = accepted_beats();
        quiet     = 0;
      end else begin
        quiet++;
        if (quiet > quiet_limit) begin
          check(1'b0, $sformatf("no progress for %0d cycles with %0d packets outstanding",
                                quiet_limit, u_scoreboard.outstanding));
          return;
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  task automatic apply_reset(input int unsigned cycles);
    // Assertion between edges, release just after an edge
    #1;
    rst_n    = 1'b0;
    in_hold  = '1;
    in_flush = '1;
    repeat (2) @(posedge clk);
    in_flush <= '0;
    repeat (cycles) @(posedge clk);
  endtask

  // Beats and an APB read are offered from the first cycle after rst_n rises
  task automatic release_reset();
    logic [31:0] data;
    bit          error;
    logic [NUM_PORTS-1:0] offered;
    logic [NUM_PORTS-1:0] loaded;
    for (int p = 0; p < NUM_PORTS; p++) loaded[p] = driver_busy[p];
    @(posedge clk);
    rst_n   <= 1'b1;
    in_hold <= '0;
    fork
      begin
        @(negedge clk);
        offered = s_axis_tvalid;
      end
      u_apb.read(ADDR_ID, data, error);
    join
    check(offered === loaded, $sformatf("beats offered after reset %h, expected %h", offered,
                                        loaded));
    check(!error && data === ID_VALUE,
          $sformatf("ID read from the first cycle after reset returned %h (pslverr %0b)", data,
                    error));
  endtask

  longint traffic_start;
  longint window_cycles;
  real    rate_ratio;

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  initial begin
    max_cycles = 0;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    while (max_cycles == 0 && window_cycles <= 1) begin
      @(posedge clk);
      if (cycle > 500_000) $fatal(1, "TEST FAILED watchdog before traffic started");
    end
    if (max_cycles == 0) max_cycles = cycle + 30 * window_cycles + 100_000;
    $display("watchdog: set to cycle %0d", max_cycles);
    forever begin
      @(posedge clk);
      if (cycle > max_cycles) begin
        $display("watchdog: %0d packets outstanding, inputs busy %0b", u_scoreboard.outstanding,
                 drivers_busy());
        for (int p = 0; p < NUM_PORTS; p++) begin
          $display("watchdog: port %2d in %0d packets sent, %0d stall cycles, out %0d packets",
                   p, driver_packets[p], input_stalls[p], u_scoreboard.port_packets[p]);
        end
        $fatal(1, "TEST FAILED watchdog after %0d cycles", cycle);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Measurement
  // --------------------------------------------------------------------------

  typedef struct {
    longint      arrival;
    longint      order;
    int unsigned bytes;
  } cell_t;

  // Reference for the egress figure: each output of an ideal output-queued
  // switch takes the cells of its packets (ceil(L / 240) each) as their bytes
  // arrive on the planned input schedule, and sends one cell per slot. A
  // finite random run overloads some outputs for a while, so the design is
  // held to this rather than to the offered total.
  task automatic ideal_egress(input longint start, input longint stop, output longint total,
                              output longint per_port[NUM_PORTS]);
    cell_t       cells[NUM_PORTS][$];
    cell_t       entry;
    longint      next_start[NUM_PORTS];
    longint      done;
    int unsigned port;
    int unsigned dest;
    int unsigned count;
    int unsigned last_byte;
    axis_packet_t packet;

    for (int p = 0; p < NUM_PORTS; p++) next_start[p] = start;
    foreach (stim[i]) begin
      packet = stim[i];
      port = stim_port[i];
      dest = packet.user[5:0];
      next_start[port] += packet.idle;
      if (!packet.user[8] && dest < NUM_PORTS && packet.error_beat == NO_ERROR) begin
        count = (packet.length + 239) / 240;
        for (int c = 0; c < int'(count); c++) begin
          last_byte  = ((240 * (c + 1) < packet.length) ? 240 * (c + 1) : packet.length) - 1;
          entry.arrival  = next_start[port] + last_byte / 32 + 1;
          entry.bytes = ((240 * (c + 1) < packet.length) ? 240 * (c + 1) : packet.length) - 240 * c;
          entry.order = 64 * entry.arrival + port;
          cells[dest].push_back(entry);
        end
      end
      next_start[port] += beat_count(packet.length);
    end

    total = 0;
    for (int o = 0; o < NUM_PORTS; o++) begin
      cells[o].sort() with (item.order);
      done        = 0;
      per_port[o] = 0;
      for (int k = 0; k < cells[o].size(); k++) begin
        done = ((done > cells[o][k].arrival) ? done : cells[o][k].arrival) + 8;
        if (done <= stop) per_port[o] += cells[o][k].bytes;
      end
      total += per_port[o];
    end
  endtask

  task automatic report_rates();
    longint offered_bytes;
    longint offered_packets;
    longint accepted_bytes;
    longint ideal_bytes;
    longint ideal_port[NUM_PORTS];
    real    offered_gbps;
    real    ideal_gbps;
    real    window_gbps;
    real    ratio;

    offered_bytes   = 0;
    offered_packets = 0;
    accepted_bytes  = 0;
    foreach (stim[i]) begin
      offered_bytes += stim[i].length;
      offered_packets++;
    end
    for (int p = 0; p < NUM_PORTS; p++) accepted_bytes += driver_bytes[p];
    ideal_egress(traffic_start, traffic_start + window_cycles, ideal_bytes, ideal_port);

    offered_gbps = 8.0 * real'(offered_bytes) / (real'(window_cycles) * CYCLE_NS);
    ideal_gbps   = 8.0 * real'(ideal_bytes) / (real'(window_cycles) * CYCLE_NS);
    window_gbps  = 8.0 * real'(u_scoreboard.window_bytes) / (real'(window_cycles) * CYCLE_NS);
    ratio        = (ideal_bytes == 0) ? 0.0 :
                   real'(u_scoreboard.window_bytes) / real'(ideal_bytes);

    $display("rate: window of %0d cycles (%.1f us) from cycle %0d", window_cycles,
             real'(window_cycles) * CYCLE_NS / 1000.0, traffic_start);
    $display("rate: offered    %8.2f Gb/s, %7.2f Gb/s per port, %0d packets, %0d bytes",
             offered_gbps, offered_gbps / NUM_PORTS, offered_packets, offered_bytes);
    $display("rate: ideal      %8.2f Gb/s, %7.2f Gb/s per port, %0d bytes", ideal_gbps,
             ideal_gbps / NUM_PORTS, ideal_bytes);
    $display("rate: delivered  %8.2f Gb/s, %7.2f Gb/s per port, %0d bytes, %0d packets completed",
             window_gbps, window_gbps / NUM_PORTS, u_scoreboard.window_bytes,
             u_scoreboard.window_packets);
    $display("rate: delivered over ideal %.4f, over offered %.4f, all %0d packets done at cycle %0d",
             ratio, real'(u_scoreboard.window_bytes) / real'(offered_bytes),
             u_scoreboard.packets_delivered, u_scoreboard.last_packet_cycle);
    for (int p = 0; p < NUM_PORTS; p++) begin
      $display("rate: port %2d in %0d bytes, %0d stall cycles; out %0d bytes in the window, ideal %0d",
               p, driver_bytes[p], input_stalls[p], u_scoreboard.window_port_bytes[p],
               ideal_port[p]);
    end
    rate_ratio = ratio;
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    int          busiest;
    int          count[NUM_PORTS];
    longint      hold_stalls[NUM_PORTS];
    bit          sends[NUM_PORTS];
    int unsigned total_errors;

    // rst_n falls after time zero, so the asynchronous assertion is an event
    rst_n           = 1'b1;
    in_hold         = '1;
    in_flush        = '0;
    out_hold        = '0;
    tb_errors       = 0;
    feed_generation = 0;
    config_generation = 0;
    first_idle_zero = 1'b0;
    window_cycles   = 0;

    // Settings
    vec_dir          = "";
    test_name        = "traffic";
    seed             = 1;
    ready_percent    = 100;
    stall_permille   = 0;
    stall_max        = 64;
    gap_percent      = 0;
    hold_port        = -1;
    hold_cycles      = 0;
    reset_at         = 0;
    drain_cycles     = 1000;
    idle_timeout     = 20000;
    void'($value$plusargs("vec=%s", vec_dir));
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ready_pct=%d", ready_percent));
    void'($value$plusargs("stall_permille=%d", stall_permille));
    void'($value$plusargs("stall_max=%d", stall_max));
    void'($value$plusargs("gap_pct=%d", gap_percent));
    void'($value$plusargs("hold_port=%d", hold_port));
    void'($value$plusargs("hold_cycles=%d", hold_cycles));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("drain=%d", drain_cycles));
    void'($value$plusargs("idle_timeout=%d", idle_timeout));
    measure          = $test$plusargs("measure");
    envelope         = $test$plusargs("envelope");
    check_interrupts = $test$plusargs("check_int");
    if (vec_dir == "") $fatal(1, "TEST FAILED no +vec=DIR given");
    if (test_name != "traffic" && test_name != "regs")
      $fatal(1, "TEST FAILED unknown +test=%s", test_name);
    $display("run: test %s, vectors %s, seed %0d, ready %0d%%, gaps %0d%%, hold %0d cycles, reset at %0d",
             test_name, vec_dir, seed, ready_percent, gap_percent, hold_cycles, reset_at);

    load_vectors();
    config_generation++;

    // Output held low for the backpressure run: the busiest output unless named
    for (int p = 0; p < NUM_PORTS; p++) count[p] = 0;
    foreach (expect_port[i]) count[expect_port[i]]++;
    busiest = 0;
    for (int p = 1; p < NUM_PORTS; p++) if (count[p] > count[busiest]) busiest = p;
    if (hold_port < 0) hold_port = busiest;
    if (hold_cycles != 0) out_hold[hold_port] = 1'b1;

    // Power-on reset
    #1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    in_flush = '0;
    repeat (16) @(posedge clk);
    rst_n   <= 1'b1;
    in_hold <= '0;
    repeat (4) @(posedge clk);

    if (test_name == "regs") register_test();
    foreach (setup_address[i]) reg_write(setup_address[i], setup_data[i]);
    if (reset_at != 0 && setup_address.size() != 0)
      $fatal(1, "TEST FAILED the reset run takes vectors without register writes");

    // Traffic cut by a reset, then the whole set again
    if (reset_at != 0) begin
      start_traffic(INDEX_SHIFT, 1'b0);
      repeat (reset_at) @(posedge clk);
      begin
        bit mid_packet;
        mid_packet = 1'b0;
        while (!mid_packet) begin
          @(posedge clk);
          if (cycle > 10 * reset_at + 100_000) $fatal(1, "TEST FAILED no packet in flight to reset");
          for (int p = 0; p < NUM_PORTS; p++) mid_packet |= driver_in_packet[p];
        end
      end
      $display("reset: asserted at cycle %0d with %0d packets delivered, %0d outstanding", cycle,
               u_scoreboard.packets_delivered, u_scoreboard.outstanding);
      apply_reset(8);
      u_scoreboard.clear();
      start_traffic(0, 1'b1);
      release_reset();
    end else begin
      start_traffic(0, 1'b0);
    end
    traffic_start = cycle;

    // Measurement window: the time the inputs need without backpressure
    window_cycles = 1;
    for (int p = 0; p < NUM_PORTS; p++) if (driver_planned[p] > window_cycles) window_cycles = driver_planned[p];
    u_scoreboard.window_end = traffic_start + window_cycles;

    // Held output
    if (hold_cycles != 0) begin
      repeat (hold_cycles) @(posedge clk);
      for (int p = 0; p < NUM_PORTS; p++) begin
        hold_stalls[p] = input_stalls[p];
        sends[p]       = 1'b0;
      end
      foreach (expect_port[i]) if (expect_port[i] == hold_port) sends[expect_tid[i] % 64] = 1'b1;
      $display("hold: output %0d released at cycle %0d, %0d packets delivered", hold_port, cycle,
               u_scoreboard.packets_delivered);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (sends[p]) check(hold_stalls[p] != 0,
                            $sformatf("input %0d never saw tready low while output %0d was held",
                                      p, hold_port));
      end
      out_hold <= '0;
    end

    wait_done(idle_timeout);
    repeat (drain_cycles) @(posedge clk);
    $display("traffic: %0d of %0d packets delivered at cycle %0d", u_scoreboard.packets_delivered,
             u_scoreboard.packets_expected, cycle);
    u_scoreboard.report_missing();

    check_counters();
    if (measure || envelope) report_rates();
    check_interrupt_status();
    if (check_interrupts) check(status_must != 0, "run expects interrupts but the vectors hold no error");

    if (test_name == "regs") begin
      check_statistics_clear();
      check_disabled_output();
      u_scoreboard.report_missing();
    end

    // The rate is judged last, so a miss never hides a correctness failure
    if (measure) begin
      check(rate_ratio >= 0.99, $sformatf("MEASURE MISS: egress %.4f of the ideal, below 0.99",
                                          rate_ratio));
    end

    // Result
    total_errors = tb_errors + u_scoreboard.errors + u_apb.errors;
    for (int i = 0; i < 2 * NUM_PORTS; i++) total_errors += monitor_errors[i];
    if (total_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED %0d errors", total_errors);
    end
  end

endmodule
