// ============================================================================
// mps_csr.sv : APB4 register block
// ============================================================================

module mps_csr #(
  parameter int NUM_PORTS     = 16,
  parameter int NUM_SEARCHERS = 4,
  parameter int NUM_CELLS     = 512
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  psel,
  input  logic                  penable,
  input  logic                  pwrite,
  input  logic           [15:0] paddr,
  input  logic           [31:0] pwdata,
  input  logic           [ 3:0] pstrb,
  // Protection attributes are accepted and ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic           [ 2:0] pprot,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic           [31:0] prdata,
  output logic                  pready,
  output logic                  pslverr,
         mps_cfg_if.csr         cfg,
         mps_stat_if.csr        stat   [NUM_PORTS],
         mps_port_if.csr        port   [NUM_PORTS],
         mps_pfc_if.csr         pfc    [NUM_PORTS],
  output logic                  irq
);

  import mps_pkg::*;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam int DATA_W = 32;
  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int INT_W = 7;
  localparam int SETTLE_CYCLES = 16;
  localparam int SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_BUILD = 16'h0004;
  localparam logic [15:0] ADDR_CONTROL = 16'h0008;
  localparam logic [15:0] ADDR_WEIGHT_MODE = 16'h000C;
  localparam logic [15:0] ADDR_CLASS_WEIGHT = 16'h0010;
  localparam logic [15:0] ADDR_AGE_THRESHOLD = 16'h0014;
  localparam logic [15:0] ADDR_AGE_BOOST = 16'h0018;
  localparam logic [15:0] ADDR_MC_AGE_THRESHOLD = 16'h001C;
  localparam logic [15:0] ADDR_PACK_TIMEOUT = 16'h0020;
  localparam logic [15:0] ADDR_RND_SEED = 16'h0024;
  localparam logic [15:0] ADDR_SEARCH_SEED = 16'h0028;
  localparam logic [15:0] ADDR_INT_STATUS = 16'h0030;
  localparam logic [15:0] ADDR_INT_ENABLE = 16'h0034;
  localparam logic [15:0] ADDR_INPUT_ENABLE_LO = 16'h0040;
  localparam logic [15:0] ADDR_INPUT_ENABLE_HI = 16'h0044;
  localparam logic [15:0] ADDR_OUTPUT_ENABLE_LO = 16'h0048;
  localparam logic [15:0] ADDR_OUTPUT_ENABLE_HI = 16'h004C;
  localparam logic [15:0] ADDR_INPUT_ACTIVE_LO = 16'h0050;
  localparam logic [15:0] ADDR_INPUT_ACTIVE_HI = 16'h0054;
  localparam logic [15:0] ADDR_OUTPUT_ACTIVE_LO = 16'h0058;
  localparam logic [15:0] ADDR_OUTPUT_ACTIVE_HI = 16'h005C;
  localparam logic [15:0] ADDR_INPUT_DONE_LO = 16'h0060;
  localparam logic [15:0] ADDR_INPUT_DONE_HI = 16'h0064;
  localparam logic [15:0] ADDR_OUTPUT_DONE_LO = 16'h0068;
  localparam logic [15:0] ADDR_OUTPUT_DONE_HI = 16'h006C;
  localparam logic [11:0] STAT_BASE_WORD = 12'h010;
  localparam logic [6:0] GROUP_BASE_PAGE = 7'h04;
  localparam logic [3:0] EXTENDED_BASE_BLOCK = 4'h1;
  localparam logic [6:0] PFC_STAT_BASE_PAGE = 7'h10;
  localparam logic [6:0] MARK_STAT_BASE_PAGE = 7'h12;

  localparam logic [DATA_W-1:0] ID_VALUE = 32'h4D50_5331;
  localparam logic [DATA_W-1:0] BUILD_VALUE = {16'(NUM_CELLS), 8'(NUM_SEARCHERS), 8'(NUM_PORTS)};
  localparam logic [15:0] CLASS_WEIGHT_RESET = 16'h1111;
  localparam logic [TS_W-1:0] AGE_THRESHOLD_RESET = 16'h0400;
  localparam logic [WEIGHT_W-1:0] AGE_BOOST_RESET = 8'h40;
  localparam logic [TS_W-1:0] MC_AGE_RESET = 16'h0400;
  localparam logic [TIMEOUT_W-1:0] PACK_TIMEOUT_RESET = 16'h0040;
  localparam logic [SEED_W-1:0] RND_SEED_RESET = 32'h2545_F491;
  localparam logic [SEED_W-1:0] SEARCH_SEED_RESET = 32'h9E37_79B9;

  localparam int INT_DEST = 0;
  localparam int INT_FORMAT = 1;
  localparam int INT_GROUP = 2;
  localparam int INT_DISABLED = 3;
  localparam int INT_INPUT_DONE = 4;
  localparam int INT_OUTPUT_DONE = 5;
  localparam int INT_WATCHDOG = 6;

  // Class limit rule 3(L + K) + R <= 64, with K the cells of one output and
  // class still on their way when B rises, and R the credits that one class
  // needs for one cell per slot. A limit of 0 would block every class.
  localparam int LIMIT_LATE_CELLS = 3;
  localparam int LIMIT_RATE_CREDITS = 5;
  localparam int CLASS_LIMIT_MAX = (EGR_FIFO_CELLS - LIMIT_RATE_CREDITS) / 3 - LIMIT_LATE_CELLS;
  localparam int CLASS_LIMIT_MIN = 1;
  localparam logic [CLASS_LIMIT_W-1:0] CLASS_LIMIT_RESET = CLASS_LIMIT_W'(CLASS_LIMIT_MAX);
  localparam logic [THRESHOLD_W-1:0] XOFF_THRESHOLD_RESET = THRESHOLD_W'(NUM_CELLS / 8);
  localparam logic [THRESHOLD_W-1:0] XON_THRESHOLD_RESET = THRESHOLD_W'(NUM_CELLS / 16);

  if (NUM_PORTS > MAX_PORTS || NUM_PORTS < 2) begin : g_ports_check
    $error("mps_csr supports 2 to 64 ports");
  end

  // --------------------------------------------------------------------------
  // Ready
  // --------------------------------------------------------------------------
  logic ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign pready = ready_q;

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------
  logic              aligned;
  logic [      11:0] address_word;
  logic              first_hit;
  logic              extended_hit;
  logic              stat_hit;
  logic              group_hit;
  logic              pfc_stat_hit;
  logic              mark_stat_hit;
  logic              slot_page_hit;
  logic              counter_hit;
  logic [PORT_W-1:0] first_port;
  logic [PORT_W-1:0] extended_port;
  logic [PORT_W-1:0] stat_port;
  logic [       3:0] stat_word;
  logic [PORT_W-1:0] slot_page_port;
  logic [PORT_W-1:0] counter_port;
  logic [       3:0] counter_word;
  logic [       5:0] group_index;
  logic              register_hit;
  logic              capture;
  logic              write_access;

  assign aligned = (paddr[1:0] == 2'b00);
  assign address_word = paddr[15:4];
  assign first_hit    = aligned
                        && (address_word >= STAT_BASE_WORD)
                        && (address_word < STAT_BASE_WORD + 12'(NUM_PORTS));
  assign extended_hit = aligned && (paddr[15:12] == EXTENDED_BASE_BLOCK)
                        && ({1'b0, paddr[11:6]} < 7'(NUM_PORTS));
  assign stat_hit = first_hit || extended_hit;
  assign group_hit = aligned && (paddr[15:9] == GROUP_BASE_PAGE);
  assign first_port = PORT_W'(address_word - STAT_BASE_WORD);
  assign extended_port = PORT_W'(paddr[11:6]);
  assign stat_port = extended_hit ? extended_port : first_port;
  assign stat_word = extended_hit ? paddr[5:2] : {2'b00, paddr[3:2]};
  assign group_index = paddr[8:3];

  // Pause and XOFF slot counters and marking counters, two words per port
  // on pages of their own
  assign pfc_stat_hit = aligned && (paddr[15:9] == PFC_STAT_BASE_PAGE)
                        && ({1'b0, paddr[8:3]} < 7'(NUM_PORTS));
  assign mark_stat_hit = aligned && (paddr[15:9] == MARK_STAT_BASE_PAGE)
                         && ({1'b0, paddr[8:3]} < 7'(NUM_PORTS));
  assign slot_page_hit = pfc_stat_hit || mark_stat_hit;
  assign slot_page_port = PORT_W'(paddr[8:3]);
  assign counter_hit = stat_hit || slot_page_hit;
  assign counter_port = slot_page_hit ? slot_page_port : stat_port;
  assign counter_word = slot_page_hit ? {3'b000, paddr[2]} : stat_word;

  // Read data, the error flag and the counter decode are taken in the setup
  // phase, and again while an access waits for the end of reset.
  assign capture = psel && !(penable && pready);
  assign write_access = psel && penable && pready && pwrite;

  always_comb begin
    case (paddr)
      ADDR_ID,
      ADDR_BUILD,
      ADDR_CONTROL,
      ADDR_WEIGHT_MODE,
      ADDR_CLASS_WEIGHT,
      ADDR_AGE_THRESHOLD,
      ADDR_AGE_BOOST,
      ADDR_MC_AGE_THRESHOLD,
      ADDR_PACK_TIMEOUT,
      ADDR_RND_SEED,
      ADDR_SEARCH_SEED,
      ADDR_INT_STATUS,
      ADDR_INT_ENABLE,
      ADDR_INPUT_ENABLE_LO,
      ADDR_INPUT_ENABLE_HI,
      ADDR_OUTPUT_ENABLE_LO,
      ADDR_OUTPUT_ENABLE_HI,
      ADDR_INPUT_ACTIVE_LO,
      ADDR_INPUT_ACTIVE_HI,
      ADDR_OUTPUT_ACTIVE_LO,
      ADDR_OUTPUT_ACTIVE_HI,
      ADDR_INPUT_DONE_LO,
      ADDR_INPUT_DONE_HI,
      ADDR_OUTPUT_DONE_LO,
      ADDR_OUTPUT_DONE_HI:
      register_hit = 1'b1;
      default: register_hit = 1'b0;
    endcase
  end

  function automatic logic write_to(input logic [15:0] address);
    return write_access && (paddr == address);
  endfunction

  function automatic logic [DATA_W-1:0] merge_bytes(input logic [DATA_W-1:0] current);
    logic [DATA_W-1:0] merged;
    for (int b = 0; b < DATA_W / 8; b++) begin
      merged[8*b+:8] = pstrb[b] ? pwdata[8*b+:8] : current[8*b+:8];
    end
    return merged;
  endfunction

  // --------------------------------------------------------------------------
  // Configuration registers
  // --------------------------------------------------------------------------
  logic                 weight_mode_q;
  logic [         15:0] class_weight_q;
  logic [     TS_W-1:0] age_threshold_q;
  logic [ WEIGHT_W-1:0] age_boost_q;
  logic [     TS_W-1:0] mc_age_threshold_q;
  logic [TIMEOUT_W-1:0] pack_timeout_q;
  logic [   SEED_W-1:0] rnd_seed_q;
  logic [   SEED_W-1:0] search_seed_q;
  logic [    INT_W-1:0] int_enable_q;
  logic                 seed_load_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weight_mode_q      <= 1'b0;
      class_weight_q     <= CLASS_WEIGHT_RESET;
      age_threshold_q    <= AGE_THRESHOLD_RESET;
      age_boost_q        <= AGE_BOOST_RESET;
      mc_age_threshold_q <= MC_AGE_RESET;
      pack_timeout_q     <= PACK_TIMEOUT_RESET;
      rnd_seed_q         <= RND_SEED_RESET;
      search_seed_q      <= SEARCH_SEED_RESET;
      int_enable_q       <= '0;
      seed_load_q        <= 1'b0;
    end else begin
      if (write_to(ADDR_WEIGHT_MODE)) begin
        weight_mode_q <= 1'(merge_bytes(32'(weight_mode_q)));
      end
      if (write_to(ADDR_CLASS_WEIGHT)) begin
        class_weight_q <= 16'(merge_bytes(32'(class_weight_q)));
      end
      if (write_to(ADDR_AGE_THRESHOLD)) begin
        age_threshold_q <= TS_W'(merge_bytes(32'(age_threshold_q)));
      end
      if (write_to(ADDR_AGE_BOOST)) begin
        age_boost_q <= WEIGHT_W'(merge_bytes(32'(age_boost_q)));
      end
      if (write_to(ADDR_MC_AGE_THRESHOLD)) begin
        mc_age_threshold_q <= TS_W'(merge_bytes(32'(mc_age_threshold_q)));
      end
      if (write_to(ADDR_PACK_TIMEOUT)) begin
        pack_timeout_q <= TIMEOUT_W'(merge_bytes(32'(pack_timeout_q)));
      end
      if (write_to(ADDR_RND_SEED)) begin
        rnd_seed_q <= merge_bytes(rnd_seed_q);
      end
      if (write_to(ADDR_SEARCH_SEED)) begin
        search_seed_q <= merge_bytes(search_seed_q);
      end
      if (write_to(ADDR_INT_ENABLE)) begin
        int_enable_q <= INT_W'(merge_bytes(32'(int_enable_q)));
      end
      seed_load_q <= write_to(ADDR_CONTROL) && pstrb[0] && pwdata[0];
    end
  end

  // --------------------------------------------------------------------------
  // Port enables
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0] input_enable_q;
  logic [NUM_PORTS-1:0] output_enable_q;
  logic [NUM_PORTS-1:0] input_enable_next;
  logic [NUM_PORTS-1:0] output_enable_next;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_enable
    localparam logic [15:0] INPUT_ADDR = (p < DATA_W) ? ADDR_INPUT_ENABLE_LO : ADDR_INPUT_ENABLE_HI;
    localparam logic [15:0] OUTPUT_ADDR = (p < DATA_W) ? ADDR_OUTPUT_ENABLE_LO : ADDR_OUTPUT_ENABLE_HI;
    localparam int BIT = p % DATA_W;

    always_comb begin
      input_enable_next[p]  = input_enable_q[p];
      output_enable_next[p] = output_enable_q[p];
      if (write_to(INPUT_ADDR) && pstrb[BIT/8]) begin
        input_enable_next[p] = pwdata[BIT];
      end
      if (write_to(OUTPUT_ADDR) && pstrb[BIT/8]) begin
        output_enable_next[p] = pwdata[BIT];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        input_enable_q[p]  <= 1'b1;
        output_enable_q[p] <= 1'b1;
      end else begin
        input_enable_q[p]  <= input_enable_next[p];
        output_enable_q[p] <= output_enable_next[p];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Disable status
  // --------------------------------------------------------------------------
  // Every output waits on one OR of all buffer managers' flush flags. A flush
  // for another output can only delay a DONE bit, never complete it early, and
  // no buffer manager needs a flag per output.
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] term_pending;
  logic [NUM_PORTS-1:0]                output_flushing;
  logic [NUM_PORTS-1:0]                term_request;
  logic [NUM_PORTS-1:0]                source_pending;
  logic [NUM_PORTS-1:0]                port_input_ready;
  logic [NUM_PORTS-1:0]                port_output_ready;
  logic                                any_flushing;
  logic [NUM_PORTS-1:0]                input_clear_q;
  logic [NUM_PORTS-1:0]                output_clear_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_status
    assign term_pending[p]    = port[p].term_pending;
    assign output_flushing[p] = port[p].output_flushing;
    assign term_request[p]    = port[p].term_request;
    assign port_input_ready[p]  = port[p].ing_quiet && port[p].vbm_flushed;
    assign port_output_ready[p] = port[p].egr_quiet && port[p].credit_full;
  end

  // Source i is pending when any egress still holds its termination
  always_comb begin
    source_pending = '0;
    for (int j = 0; j < NUM_PORTS; j++) begin
      source_pending = source_pending | term_pending[j];
    end
  end

  assign any_flushing = |output_flushing;

  // One register stage after the wide ORs, so every DONE decision reads one
  // consistent sample of its sources, one cycle old
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_clear_q  <= '0;
      output_clear_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        input_clear_q[p]  <= port_input_ready[p] && !source_pending[p];
        output_clear_q[p] <= port_output_ready[p] && !any_flushing;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Active and done bits
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0] input_active_q;
  logic [NUM_PORTS-1:0] output_active_q;
  logic [NUM_PORTS-1:0] input_done_q;
  logic [NUM_PORTS-1:0] output_done_q;
  logic [NUM_PORTS-1:0] input_active_next;
  logic [NUM_PORTS-1:0] output_active_next;
  logic [NUM_PORTS-1:0] input_done_next;
  logic [NUM_PORTS-1:0] output_done_next;
  logic [NUM_PORTS-1:0] term_seen_q;
  logic [NUM_PORTS-1:0] term_settled_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_active
    logic [SETTLE_W-1:0] input_settle_q;
    logic [SETTLE_W-1:0] output_settle_q;
    logic                input_settled;
    logic                output_settled;

    assign input_settled = (input_settle_q == SETTLE_W'(SETTLE_CYCLES));
    assign output_settled = (output_settle_q == SETTLE_W'(SETTLE_CYCLES));

    // A set enable waits for DONE, and a clear wins over a pending set
    assign input_active_next[p]  = input_enable_next[p]
                                   && (input_active_q[p] || (input_enable_q[p] && input_done_q[p]));
    assign output_active_next[p] = output_enable_next[p]
                                   && (output_active_q[p] || (output_enable_q[p] && output_done_q[p]));

    // DONE holds once the sequence completes, until the port is active again
    assign input_done_next[p]  = !input_active_next[p] && !input_active_q[p]
                                 && (input_done_q[p]
                                     || (input_settled && term_settled_q[p] && input_clear_q[p]));
    assign output_done_next[p] = !output_active_next[p] && !output_active_q[p]
                                 && (output_done_q[p] || (output_settled && output_clear_q[p]));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        input_active_q[p]  <= 1'b1;
        output_active_q[p] <= 1'b1;
        input_done_q[p]    <= 1'b0;
        output_done_q[p]   <= 1'b0;
        input_settle_q     <= '0;
        output_settle_q    <= '0;
        term_seen_q[p]     <= 1'b0;
        term_settled_q[p]  <= 1'b0;
      end else begin
        input_active_q[p]  <= input_active_next[p];
        output_active_q[p] <= output_active_next[p];
        input_done_q[p]    <= input_done_next[p];
        output_done_q[p]   <= output_done_next[p];

        if (input_active_q[p]) begin
          input_settle_q <= '0;
        end else if (!input_settled) begin
          input_settle_q <= input_settle_q + 1'b1;
        end
        if (output_active_q[p]) begin
          output_settle_q <= '0;
        end else if (!output_settled) begin
          output_settle_q <= output_settle_q + 1'b1;
        end

        // The egresses raise term_pending up to one cycle after the request,
        // so the request is seen two cycles before the pending flags are read.
        if (input_active_q[p]) begin
          term_seen_q[p]    <= 1'b0;
          term_settled_q[p] <= 1'b0;
        end else begin
          term_seen_q[p]    <= term_seen_q[p] || term_request[p];
          term_settled_q[p] <= term_seen_q[p];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Group table
  // --------------------------------------------------------------------------
  logic [NUM_GROUPS-1:0][NUM_PORTS-1:0] group_q;
  logic [  2*DATA_W-1:0]                group_word;
  logic [  2*DATA_W-1:0]                input_enable_word;
  logic [  2*DATA_W-1:0]                output_enable_word;
  logic [  2*DATA_W-1:0]                input_active_word;
  logic [  2*DATA_W-1:0]                output_active_word;
  logic [  2*DATA_W-1:0]                input_done_word;
  logic [  2*DATA_W-1:0]                output_done_word;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    logic group_write;

    assign group_write = write_access && group_hit && (group_index == 6'(g));

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_member
      localparam int BIT = p % DATA_W;
      localparam logic HIGH = (p >= DATA_W);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          group_q[g][p] <= 1'b0;
        end else if (group_write && (paddr[2] == HIGH) && pstrb[BIT/8]) begin
          group_q[g][p] <= pwdata[BIT];
        end
      end
    end
  end

  assign group_word         = (2 * DATA_W)'(group_q[group_index]);
  assign input_enable_word  = (2 * DATA_W)'(input_enable_q);
  assign output_enable_word = (2 * DATA_W)'(output_enable_q);
  assign input_active_word  = (2 * DATA_W)'(input_active_q);
  assign output_active_word = (2 * DATA_W)'(output_active_q);
  assign input_done_word    = (2 * DATA_W)'(input_done_q);
  assign output_done_word   = (2 * DATA_W)'(output_done_q);

  // --------------------------------------------------------------------------
  // Statistics and interrupt sources
  // --------------------------------------------------------------------------
  logic                             access_stat_q;
  logic                             access_extended_q;
  logic                             access_pfc_q;
  logic                             access_mark_q;
  logic [   PORT_W-1:0]             access_port_q;
  logic [          3:0]             access_word_q;
  logic [NUM_PORTS-1:0]             drop_dest;
  logic [NUM_PORTS-1:0]             drop_format;
  logic [NUM_PORTS-1:0]             drop_group;
  logic [NUM_PORTS-1:0]             drop_disabled;
  logic [NUM_PORTS-1:0][DATA_W-1:0] stat_data;
  logic [NUM_PORTS-1:0][DATA_W-1:0] paused_slots;
  logic [NUM_PORTS-1:0][DATA_W-1:0] xoff_slots;
  logic [NUM_PORTS-1:0][DATA_W-1:0] marked_cells;
  logic [NUM_PORTS-1:0][DATA_W-1:0] marked_packets;

  // APB holds the address into the access phase, so the counter decode is
  // registered and the clear reaches the counters from a flop.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_stat_q     <= 1'b0;
      access_extended_q <= 1'b0;
      access_pfc_q      <= 1'b0;
      access_mark_q     <= 1'b0;
      access_port_q     <= '0;
      access_word_q     <= '0;
    end else if (capture) begin
      access_stat_q     <= counter_hit;
      access_extended_q <= extended_hit;
      access_pfc_q      <= pfc_stat_hit;
      access_mark_q     <= mark_stat_hit;
      access_port_q     <= counter_port;
      access_word_q     <= counter_word;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_stat
    mps_csr_stats u_stats (
      .clk           (clk),
      .rst_n         (rst_n),
      .stat          (stat[p]),
      .clear_valid   (write_access && access_stat_q && (access_port_q == PORT_W'(p))),
      .clear_extended(access_extended_q),
      .clear_pfc     (access_pfc_q),
      .clear_mark    (access_mark_q),
      .clear_word    (access_word_q),
      .read_capture  (capture && !pwrite && stat_hit && (stat_port == PORT_W'(p))),
      .read_extended (extended_hit),
      .read_word     (stat_word),
      .read_data     (stat_data[p]),
      .drop_dest     (drop_dest[p]),
      .drop_format   (drop_format[p]),
      .drop_group    (drop_group[p]),
      .drop_disabled (drop_disabled[p]),
      .paused_slots  (paused_slots[p]),
      .xoff_slots    (xoff_slots[p]),
      .marked_cells  (marked_cells[p]),
      .marked_packets(marked_packets[p])
    );
  end

  // --------------------------------------------------------------------------
  // Interrupt
  // --------------------------------------------------------------------------
  logic [INT_W-1:0] int_status_q;
  logic [INT_W-1:0] int_set;
  logic             watchdog_fired;
  logic [INT_W-1:0] int_clear;
  logic             irq_q;

  always_comb begin
    int_set                  = '0;
    int_set[INT_DEST]        = |drop_dest;
    int_set[INT_FORMAT]      = |drop_format;
    int_set[INT_GROUP]       = |drop_group;
    int_set[INT_DISABLED]    = |drop_disabled;
    int_set[INT_INPUT_DONE]  = |(input_done_next & ~input_done_q);
    int_set[INT_OUTPUT_DONE] = |(output_done_next & ~output_done_q);
    int_set[INT_WATCHDOG]    = watchdog_fired;
  end

  assign int_clear = (write_to(ADDR_INT_STATUS) && pstrb[0]) ? pwdata[INT_W-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      int_status_q <= (int_status_q & ~int_clear) | int_set;
      irq_q        <= |(int_status_q & int_enable_q);
    end
  end

  assign irq = irq_q;

  // --------------------------------------------------------------------------
  // Priority flow control registers
  // --------------------------------------------------------------------------
  logic              pfc_config_hit;
  logic [DATA_W-1:0] pfc_config_data;
  logic              pfc_status_hit;
  logic [DATA_W-1:0] pfc_status_data;

  mps_csr_pfc #(
    .NUM_PORTS           (NUM_PORTS),
    .CLASS_LIMIT_MAX     (CLASS_LIMIT_MAX),
    .CLASS_LIMIT_MIN     (CLASS_LIMIT_MIN),
    .CLASS_LIMIT_RESET   (CLASS_LIMIT_RESET),
    .XOFF_THRESHOLD_RESET(XOFF_THRESHOLD_RESET),
    .XON_THRESHOLD_RESET (XON_THRESHOLD_RESET)
  ) u_pfc (
    .clk           (clk),
    .rst_n         (rst_n),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .write_access  (write_access),
    .pfc           (pfc),
    .pause_enable  (cfg.pause_enable),
    .class_limit   (cfg.class_limit),
    .xoff_threshold(cfg.xoff_threshold),
    .xon_threshold (cfg.xon_threshold),
    .watchdog_slots(cfg.watchdog_slots),
    .config_hit    (pfc_config_hit),
    .config_data   (pfc_config_data),
    .status_hit    (pfc_status_hit),
    .status_data   (pfc_status_data),
    .watchdog_fired(watchdog_fired)
  );

  // --------------------------------------------------------------------------
  // Congestion marking registers
  // --------------------------------------------------------------------------
  logic              mark_config_hit;
  logic [DATA_W-1:0] mark_config_data;

  mps_csr_mark u_mark (
    .clk         (clk),
    .rst_n       (rst_n),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .pstrb       (pstrb),
    .write_access(write_access),
    .mark_enable (cfg.mark_enable),
    .mark_seed   (cfg.mark_seed),
    .queue_min   (cfg.mark_queue_min),
    .queue_max   (cfg.mark_queue_max),
    .queue_slope (cfg.mark_queue_slope),
    .class_min   (cfg.mark_class_min),
    .class_max   (cfg.mark_class_max),
    .class_slope (cfg.mark_class_slope),
    .config_hit  (mark_config_hit),
    .config_data (mark_config_data)
  );

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][DATA_W-1:0] slot_page_words;
  logic [   DATA_W-1:0]             read_value;
  logic [   DATA_W-1:0]             read_data_q;
  logic [   DATA_W-1:0]             pfc_read_value;
  logic [   DATA_W-1:0]             pfc_read_q;
  logic                             pfc_area_q;
  logic                             error_q;

  always_comb begin
    read_value = '0;
    if (stat_hit) begin
      read_value = stat_data[stat_port];
    end else if (group_hit) begin
      read_value = paddr[2] ? group_word[2*DATA_W-1:DATA_W] : group_word[DATA_W-1:0];
    end else begin
      case (paddr)
        ADDR_ID:               read_value = ID_VALUE;
        ADDR_BUILD:            read_value = BUILD_VALUE;
        ADDR_WEIGHT_MODE:      read_value = 32'(weight_mode_q);
        ADDR_CLASS_WEIGHT:     read_value = 32'(class_weight_q);
        ADDR_AGE_THRESHOLD:    read_value = 32'(age_threshold_q);
        ADDR_AGE_BOOST:        read_value = 32'(age_boost_q);
        ADDR_MC_AGE_THRESHOLD: read_value = 32'(mc_age_threshold_q);
        ADDR_PACK_TIMEOUT:     read_value = 32'(pack_timeout_q);
        ADDR_RND_SEED:         read_value = rnd_seed_q;
        ADDR_SEARCH_SEED:      read_value = search_seed_q;
        ADDR_INT_STATUS:       read_value = 32'(int_status_q);
        ADDR_INT_ENABLE:       read_value = 32'(int_enable_q);
        ADDR_INPUT_ENABLE_LO:  read_value = input_enable_word[DATA_W-1:0];
        ADDR_INPUT_ENABLE_HI:  read_value = input_enable_word[2*DATA_W-1:DATA_W];
        ADDR_OUTPUT_ENABLE_LO: read_value = output_enable_word[DATA_W-1:0];
        ADDR_OUTPUT_ENABLE_HI: read_value = output_enable_word[2*DATA_W-1:DATA_W];
        ADDR_INPUT_ACTIVE_LO:  read_value = input_active_word[DATA_W-1:0];
        ADDR_INPUT_ACTIVE_HI:  read_value = input_active_word[2*DATA_W-1:DATA_W];
        ADDR_OUTPUT_ACTIVE_LO: read_value = output_active_word[DATA_W-1:0];
        ADDR_OUTPUT_ACTIVE_HI: read_value = output_active_word[2*DATA_W-1:DATA_W];
        ADDR_INPUT_DONE_LO:    read_value = input_done_word[DATA_W-1:0];
        ADDR_INPUT_DONE_HI:    read_value = input_done_word[2*DATA_W-1:DATA_W];
        ADDR_OUTPUT_DONE_LO:   read_value = output_done_word[DATA_W-1:0];
        ADDR_OUTPUT_DONE_HI:   read_value = output_done_word[2*DATA_W-1:DATA_W];
        default:               read_value = pfc_config_data | mark_config_data;
      endcase
    end
  end

  // The status words and the counters of the two slot pages take a capture
  // register of their own, and the access phase selects between the two
  // registers. This keeps their mux off the 64-port statistics path, which
  // has only a few picoseconds to spare. Each port picks its word of the two
  // pages first, so one port mux serves both pages.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_slot_page
    always_comb begin
      unique case ({
        paddr[10], paddr[2]
      })
        2'b00:   slot_page_words[p] = paused_slots[p];
        2'b01:   slot_page_words[p] = xoff_slots[p];
        2'b10:   slot_page_words[p] = marked_cells[p];
        default: slot_page_words[p] = marked_packets[p];
      endcase
    end
  end

  always_comb begin
    pfc_read_value = '0;
    if (pfc_status_hit) begin
      pfc_read_value = pfc_status_data;
    end else if (slot_page_hit) begin
      pfc_read_value = slot_page_words[slot_page_port];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_data_q <= '0;
      pfc_read_q  <= '0;
      pfc_area_q  <= 1'b0;
      error_q     <= 1'b0;
    end else if (capture) begin
      read_data_q <= read_value;
      pfc_read_q <= pfc_read_value;
      pfc_area_q <= pfc_status_hit || slot_page_hit;
      error_q     <= !(register_hit || pfc_config_hit || mark_config_hit || stat_hit || group_hit
                       || pfc_status_hit || slot_page_hit);
    end
  end

  assign prdata               = pfc_area_q ? pfc_read_q : read_data_q;
  assign pslverr              = psel && penable && pready && error_q;

  // --------------------------------------------------------------------------
  // Configuration outputs
  // --------------------------------------------------------------------------
  assign cfg.input_enable     = input_active_q;
  assign cfg.output_enable    = output_active_q;
  assign cfg.class_weight     = class_weight_q;
  assign cfg.weight_mode      = weight_mode_e'(weight_mode_q);
  assign cfg.age_threshold    = age_threshold_q;
  assign cfg.age_boost        = age_boost_q;
  assign cfg.mc_age_threshold = mc_age_threshold_q;
  assign cfg.pack_timeout     = pack_timeout_q;
  assign cfg.rnd_seed         = rnd_seed_q;
  assign cfg.search_seed      = search_seed_q;
  assign cfg.seed_load        = seed_load_q;
  assign cfg.group_mask       = group_q;

endmodule
