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

  localparam int NUM_REGISTERS = 17;
  localparam int NUM_STATS     = 4;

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
    registers[11] = '{16'h0030, "INT_STATUS",       ACCESS_W1C, 32'h0,         32'h0000_0007};
    registers[12] = '{16'h0034, "INT_ENABLE",       ACCESS_RW,  32'h0,         32'h0000_0007};
    registers[13] = '{16'h0040, "INPUT_ENABLE_LO",  ACCESS_RW,  port_mask(0),  port_mask(0)};
    registers[14] = '{16'h0044, "INPUT_ENABLE_HI",  ACCESS_RW,  port_mask(1),  port_mask(1)};
    registers[15] = '{16'h0048, "OUTPUT_ENABLE_LO", ACCESS_RW,  port_mask(0),  port_mask(0)};
    registers[16] = '{16'h004C, "OUTPUT_ENABLE_HI", ACCESS_RW,  port_mask(1),  port_mask(1)};
  end

  localparam int REG_CONTROL    = 2;
  localparam int REG_INT_STATUS = 11;
  localparam int REG_INT_ENABLE = 12;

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
    .irq     (irq)
  );

  // Event pulses {rx_packet, drop_dest, drop_format, drop_disabled, drop_multicast, tx_packet, tx_error}
  localparam int NUM_EVENTS = 7;
  localparam int EV_RX      = 6;
  localparam int EV_DEST    = 5;
  localparam int EV_FORMAT  = 4;
  localparam int EV_DISABLE = 3;
  localparam int EV_MCAST   = 2;
  localparam int EV_TX      = 1;
  localparam int EV_TX_ERR  = 0;

  logic [NUM_EVENTS-1:0] events [NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_stat
    assign stat[p].rx_packet      = events[p][EV_RX];
    assign stat[p].drop_dest      = events[p][EV_DEST];
    assign stat[p].drop_format    = events[p][EV_FORMAT];
    assign stat[p].drop_disabled  = events[p][EV_DISABLE];
    assign stat[p].drop_group = events[p][EV_MCAST];
    assign stat[p].tx_packet      = events[p][EV_TX];
    assign stat[p].tx_error       = events[p][EV_TX_ERR];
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
  // Cycle model, updated at the rising edge from the bus and event pulses
  // --------------------------------------------------------------------------
  logic [31:0] model_value [NUM_REGISTERS];
  logic [31:0] model_counter [NUM_PORTS][NUM_STATS];
  logic        model_ready;
  logic        model_irq;
  logic        model_seed_load;
  bit          model_started = 1'b0;

  function automatic int register_index(input logic [15:0] address);
    for (int r = 0; r < NUM_REGISTERS; r++) begin
      if (registers[r].address == address) begin
        return r;
      end
    end
    return -1;
  endfunction

  function automatic bit counter_address(input logic [15:0] address, output int port,
                                         output int kind);
    port = (int'(address) - 'h100) / 16;
    kind = (int'(address) % 16) / 4;
    return int'(address) >= 'h100 && int'(address) < 'h100 + 16 * NUM_PORTS && address[1:0] == 2'b00;
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  function automatic logic [31:0] expected_read(input logic [15:0] address);
    int port;
    int kind;
    int index;
    if (counter_address(address, port, kind)) begin
      return model_counter[port][kind];
    end
    index = register_index(address);
    if (index < 0 || registers[index].access == ACCESS_WO) begin
      return '0;
    end
    return model_value[index];
  endfunction

  task automatic model_reset();
    for (int r = 0; r < NUM_REGISTERS; r++) begin
      model_value[r] = registers[r].reset_value;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < NUM_STATS; k++) begin
        model_counter[p][k] = '0;
      end
    end
    model_irq       = 1'b0;
    model_seed_load = 1'b0;
  endtask

  always @(posedge clk) begin
    logic        write_fire;
    logic [2:0]  status_set;
    int          index;
    int          port;
    int          kind;
    if (!rst_n) begin
      model_reset();
      model_ready   = 1'b0;
      model_started = 1'b1;
    end else begin
      write_fire = psel && penable && pwrite && model_ready;
      model_irq  = |(model_value[REG_INT_STATUS][2:0] & model_value[REG_INT_ENABLE][2:0]);
      model_seed_load = 1'b0;

      // Interrupt sources of this cycle
      status_set = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        status_set[0] |= events[p][EV_DEST];
        status_set[1] |= events[p][EV_FORMAT];
        status_set[2] |= events[p][EV_MCAST];
      end

      // Register writes
      if (write_fire) begin
        index = register_index(paddr);
        if (index >= 0) begin
          case (registers[index].access)
            ACCESS_RW: begin
              model_value[index] = (model_value[index] & ~(registers[index].mask & strobe_mask(pstrb)))
                                   | (pwdata & registers[index].mask & strobe_mask(pstrb));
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
      end
      model_value[REG_INT_STATUS][2:0] |= status_set;

      // Counters, cleared by a write and then incremented
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int k = 0; k < NUM_STATS; k++) begin
          if (write_fire && counter_address(paddr, port, kind) && port == p && kind == k) begin
            model_counter[p][k] = '0;
          end
        end
        model_counter[p][0] += 32'(events[p][EV_RX]);
        model_counter[p][1] += 32'(events[p][EV_DEST]) + 32'(events[p][EV_FORMAT])
                               + 32'(events[p][EV_DISABLE]) + 32'(events[p][EV_MCAST]);
        model_counter[p][2] += 32'(events[p][EV_TX]);
        model_counter[p][3] += 32'(events[p][EV_TX_ERR]);
      end
      model_ready = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Every-cycle checks at the falling edge
  // --------------------------------------------------------------------------
  int errors;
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
      input_enable  = {model_value[14], model_value[13]};
      output_enable = {model_value[16], model_value[15]};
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
    end
  end

  // --------------------------------------------------------------------------
  // APB master
  // --------------------------------------------------------------------------
  // Each access starts at a falling edge. A read may see a counter or status
  // value from its setup or its access phase, so both are accepted.
  int accesses;

  task automatic apb_access(input logic write, input logic [15:0] address,
                            input logic [31:0] data, input logic [3:0] strobe,
                            output logic [31:0] read_data, output logic error,
                            output logic [31:0] setup_expect, output logic [31:0] access_expect);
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

  task automatic check_read(input logic [15:0] address);
    logic [31:0] data;
    logic        error;
    logic [31:0] setup_expect;
    logic [31:0] access_expect;
    int          port;
    int          kind;
    bit          mapped;
    apb_access(1'b0, address, '0, '0, data, error, setup_expect, access_expect);
    mapped = counter_address(address, port, kind) || register_index(address) >= 0;
    if (error !== !mapped) begin
      errors++;
      $error("read 0x%04h: pslverr %b, expected %b", address, error, !mapped);
    end
    if (data !== setup_expect && data !== access_expect) begin
      errors++;
      $error("read 0x%04h: 0x%08h, expected 0x%08h", address, data, access_expect);
    end
  endtask

  task automatic check_write(input logic [15:0] address, input logic [31:0] value,
                             input logic [3:0] strobe);
    logic [31:0] data;
    logic        error;
    logic [31:0] setup_expect;
    logic [31:0] access_expect;
    int          port;
    int          kind;
    bit          mapped;
    apb_access(1'b1, address, value, strobe, data, error, setup_expect, access_expect);
    mapped = counter_address(address, port, kind) || register_index(address) >= 0;
    if (error !== !mapped) begin
      errors++;
      $error("write 0x%04h: pslverr %b, expected %b", address, error, !mapped);
    end
  endtask

  task automatic read_all_registers();
    for (int r = 0; r < NUM_REGISTERS; r++) begin
      check_read(registers[r].address);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < NUM_STATS; k++) begin
        check_read(16'(32'h100 + 16 * p + 4 * k));
      end
    end
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Event traffic
  // --------------------------------------------------------------------------
  int event_percent;

  always @(negedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      longint unsigned pick;
      pick = next_random();
      for (int e = 0; e < NUM_EVENTS; e++) begin
        events[p][e] = (int'(pick[8*e+:8]) * 100 < event_percent * 256);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Directed and random sequences
  // --------------------------------------------------------------------------
  longint seed;
  int     iterations;

  task automatic check_reset_access();
    logic [31:0] data;
    logic        error;
    // An access started in reset completes only after the cycle that follows it
    rst_n = 1'b0;
    idle(3);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 16'h0000;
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
    if (data !== 32'h4D50_5331 || error !== 1'b0) begin
      errors++;
      $error("access across reset read 0x%08h pslverr %b", data, error);
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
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
        check_read(registers[r].address);
      end
    end
  endtask

  task automatic check_control();
    int pulses_before;
    pulses_before = seed_load_pulses;
    check_write(registers[REG_CONTROL].address, 32'h1, 4'h1);
    check_write(registers[REG_CONTROL].address, 32'h0, 4'hF);
    check_write(registers[REG_CONTROL].address, 32'h1, 4'hE);
    check_write(registers[REG_CONTROL].address, 32'hFFFF_FFFF, 4'hF);
    check_read(registers[REG_CONTROL].address);
    if (seed_load_pulses - pulses_before != 2) begin
      errors++;
      $error("%0d seed_load pulses, expected 2", seed_load_pulses - pulses_before);
    end
  endtask

  task automatic check_interrupts();
    event_percent = 0;
    idle(2);
    check_write(registers[REG_INT_STATUS].address, 32'h7, 4'hF);
    check_write(registers[REG_INT_ENABLE].address, 32'h7, 4'hF);
    check_read(registers[REG_INT_STATUS].address);
    for (int bit_index = 0; bit_index < 3; bit_index++) begin
      int port;
      int kind;
      port = int'(next_random() % 64'(NUM_PORTS));
      kind = (bit_index == 0) ? EV_DEST : (bit_index == 1) ? EV_FORMAT : EV_MCAST;
      force_event(port, kind);
      check_read(registers[REG_INT_STATUS].address);
      // Clear with strobe 0 leaves the bit, clear with strobe 1 removes it
      check_write(registers[REG_INT_STATUS].address, 32'h7, 4'h0);
      check_read(registers[REG_INT_STATUS].address);
      check_write(registers[REG_INT_STATUS].address, 32'h7, 4'h1);
      check_read(registers[REG_INT_STATUS].address);
      // A set in the cycle of the clear wins
      set_during_write(registers[REG_INT_STATUS].address, 32'h7, port, kind);
      check_read(registers[REG_INT_STATUS].address);
      idle(2);
    end
    // A drop to a disabled output sets nothing
    force_event(0, EV_DISABLE);
    check_read(registers[REG_INT_STATUS].address);
    check_write(registers[REG_INT_STATUS].address, 32'h7, 4'hF);
    check_write(registers[REG_INT_ENABLE].address, 32'h0, 4'hF);
  endtask

  // One pulse of one event in the next cycle
  task automatic force_event(input int port, input int kind);
    event_percent = 0;
    @(negedge clk);
    #1;
    events[port][kind] = 1'b1;
    @(negedge clk);
  endtask

  // Write whose access phase meets a pulse of one event
  task automatic set_during_write(input logic [15:0] address, input logic [31:0] value,
                                  input int port, input int kind);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = address;
    pwdata  = value;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    #1;
    events[port][kind] = 1'b1;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic check_counter_meetings();
    event_percent = 0;
    for (int t = 0; t < 8; t++) begin
      int port;
      int kind;
      int event_kind;
      logic [15:0] address;
      port       = int'(next_random() % 64'(NUM_PORTS));
      kind       = t % NUM_STATS;
      event_kind = (kind == 0) ? EV_RX : (kind == 1) ? EV_FORMAT : (kind == 2) ? EV_TX : EV_TX_ERR;
      address    = 16'(32'h100 + 16 * port + 4 * kind);
      force_event(port, event_kind);
      force_event(port, event_kind);
      check_read(address);
      set_during_write(address, 32'(next_random()), port, event_kind);
      check_read(address);
      if (model_counter[port][kind] != 1) begin
        errors++;
        $error("model counter %0d of port %0d is %0d after a clear and an increment",
               kind, port, model_counter[port][kind]);
      end
      // Any strobe value clears
      force_event(port, event_kind);
      check_write(address, 32'h0, 4'h0);
      check_read(address);
    end
  endtask

  task automatic check_unmapped();
    logic [15:0] addresses [12];
    addresses = '{16'h002C, 16'h0038, 16'h003C, 16'h0050, 16'h00FC, 16'(32'h100 + 16 * NUM_PORTS),
                  16'(32'h10C + 16 * NUM_PORTS), 16'h0800, 16'hFFFC, 16'h0001, 16'h0042, 16'h0106};
    for (int a = 0; a < 12; a++) begin
      check_read(addresses[a]);
      check_write(addresses[a], 32'h0, 4'hF);
      check_write(addresses[a], 32'hFFFF_FFFF, 4'hF);
    end
    for (int t = 0; t < 64; t++) begin
      logic [15:0] address;
      address = 16'(next_random());
      check_read(address);
      check_write(address, 32'(next_random()), 4'(next_random()));
    end
  endtask

  task automatic random_traffic(input int count);
    event_percent = 10;
    for (int t = 0; t < count; t++) begin
      longint unsigned pick;
      logic [15:0]     address;
      pick = next_random();
      if (pick[1:0] == 2'd0) begin
        address = registers[int'(pick[15:8]) % NUM_REGISTERS].address;
      end else if (pick[1:0] == 2'd3) begin
        address = 16'(pick[31:16]);
      end else begin
        address = 16'(32'h100 + 16 * (int'(pick[23:16]) % NUM_PORTS) + 4 * int'(pick[25:24]));
      end
      if (pick[2]) begin
        check_write(address, 32'(next_random()), 4'(pick[39:36]));
      end else begin
        check_read(address);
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
    rst_n            = 1'b0;
    psel             = 1'b0;
    penable          = 1'b0;
    pwrite           = 1'b0;
    paddr            = '0;
    pwdata           = '0;
    pstrb            = '0;
    pprot            = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      events[p] = '0;
    end
    idle(2);

    check_reset_access();
    read_all_registers();
    check_masks();
    check_control();
    check_interrupts();
    check_counter_meetings();
    check_unmapped();
    random_traffic(iterations);
    read_all_registers();

    // Reset in mid-traffic, then the reset values again
    event_percent = 10;
    random_traffic(20);
    check_reset_access();
    event_percent = 0;
    read_all_registers();
    random_traffic(iterations / 4);

    $display("%0d accesses, %0d seed loads", accesses, seed_load_pulses);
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
      if (cycle_count > 200000 + 10 * iterations) begin
        $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycle_count);
      end
    end
  end

endmodule
