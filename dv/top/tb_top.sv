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
  localparam int          NUM_GROUPS            = 64;
  localparam int          NUM_COUNTERS          = 20;
  localparam int          EGRESS_FIFO_CELLS     = 64;

  localparam logic [31:0] ID_VALUE    = 32'h4D50_5331;
  localparam logic [31:0] BUILD_VALUE = {16'(NUM_CELLS), 8'(NUM_SEARCHERS), 8'(NUM_PORTS)};
  localparam logic [31:0] PORT_MASK   = (NUM_PORTS >= 32) ? 32'hFFFF_FFFF :
                                                            ((32'd1 << NUM_PORTS) - 32'd1);
  localparam logic [31:0] PORT_MASK_HI = (NUM_PORTS >= 64) ? 32'hFFFF_FFFF :
                                         (NUM_PORTS <= 32) ? 32'h0 :
                                                             ((32'd1 << (NUM_PORTS - 32)) - 32'd1);

  localparam int INT_DEST     = 0;
  localparam int INT_FORMAT   = 1;
  localparam int INT_GROUP    = 2;
  localparam int INT_DISABLED    = 3;
  localparam int INT_INPUT_DONE  = 4;
  localparam int INT_OUTPUT_DONE = 5;
  localparam int INT_WATCHDOG    = 6;
  localparam int INT_BITS        = 7;

  // Priority flow control figures of the interface specification, section 13:
  // the last beat of a paused class (13.7), at most two cells of 12 beats after
  // the pause, two null cells per rise of a blocked bit (13.5), the source's
  // XOFF response and the fall of XOFF after a disable (13.9), and the reset
  // values of the class limit (13.3) and the thresholds (13.9)
  localparam int PAUSE_BOUND_CYCLES   = 29;
  localparam int PAUSED_BEATS_MAX     = 24;
  localparam int NULL_CELLS_PER_RISE  = 2;
  localparam int XOFF_RESPONSE_LIMIT  = 64;
  localparam int XOFF_FALL_CYCLES     = 9;
  localparam int CLASS_LIMIT_RESET    = 16;
  localparam int CLASS_LIMIT_MAX      = 16;
  localparam int CLASS_LIMIT_SLACK    = 3;
  localparam int XOFF_THRESHOLD_RESET = NUM_CELLS / 8;
  localparam int XON_THRESHOLD_RESET  = NUM_CELLS / 16;

  // Congestion marking registers of section 14: reset values and fields
  localparam logic [31:0] MARK_SEED_RESET         = 32'h0000_ACE1;
  localparam logic [31:0] MARK_QUEUE_LIMITS_RESET = 32'h0040_0010;
  localparam logic [31:0] MARK_QUEUE_SLOPE_RESET  = 32'h0000_0555;
  localparam logic [31:0] MARK_CLASS_LIMITS_RESET = 32'h0100_0040;
  localparam logic [31:0] MARK_CLASS_SLOPE_RESET  = 32'h0000_0155;
  localparam logic [31:0] MARK_LIMITS_MASK        = 32'h07FF_07FF;
  localparam int          RX_MARKED_CELLS         = 0;
  localparam int          TX_MARKED_PACKETS       = 1;

  // Port disable sequences
  localparam int ENABLE_AFTER_DONE = 16'hFFFF;
  localparam int ENABLE_NEVER      = 16'hFFFE;
  localparam int DONE_MIN_CYCLES   = 16;
  localparam int DISABLE_LIMIT     = 200_000;

  // Counter words of counters.hex: the first statistics block, then the
  // extended block in offset order
  localparam int RX_PACKETS         = 0;
  localparam int RX_DROPS           = 1;
  localparam int TX_PACKETS         = 2;
  localparam int TX_ERRORS          = 3;
  localparam int RX_BYTES_LO        = 4;
  localparam int RX_BYTES_HI        = 5;
  localparam int RX_MCAST_PACKETS   = 6;
  localparam int RX_DROP_DEST       = 7;
  localparam int RX_DROP_FORMAT     = 8;
  localparam int RX_DROP_DISABLED   = 9;
  localparam int RX_DROP_GROUP      = 10;
  localparam int RX_CELLS           = 11;
  localparam int BUF_CELLS          = 12;
  localparam int BUF_HWM            = 13;
  localparam int TX_BYTES_LO        = 14;
  localparam int TX_BYTES_HI        = 15;
  localparam int TX_MCAST_PACKETS   = 16;
  localparam int EGR_FIFO_HWM       = 17;
  localparam int TX_NO_CREDIT_SLOTS = 18;
  localparam int TX_NULL_CELLS      = 19;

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
  logic [NUM_PORTS-1:0][1:0]   m_axis_tuser;
  logic [NUM_PORTS-1:0][3:0]   pfc_pause;
  logic [NUM_PORTS-1:0][3:0]   pfc_xoff;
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
    .pfc_pause    (pfc_pause),
    .pfc_xoff     (pfc_xoff),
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
  bit          keep_held;
  longint      warmup_cycles;
  longint      measure_cycles;
  int unsigned pause_permille;
  int unsigned pause_max;
  int unsigned long_stall_gap;
  int unsigned long_stall_max;
  bit          pauses_stop;
  string       reset_case;
  int          reset_input;
  int          reset_output;
  int          reset_source;
  int          reset_dest;
  bit          strict_cuts;

  // Congestion marking
  bit          mark_run;
  bit          mark_reference;
  logic [31:0] mark_low[$];
  logic [31:0] mark_high[$];

  // Priority flow control
  bit          pfc_registers;
  logic [31:0] int_enable_mask;
  logic [NUM_PORTS-1:0] honour_xoff;
  bit           keep_schedule;
  int unsigned xoff_response;
  longint      resume_limit;
  longint      null_check_at;
  int unsigned null_extra;
  int          watchdog_slots;
  bit          done_in_pause;
  longint      class_warmup;
  longint      class_window;
  longint      beside_copies_min;
  longint      null_read[NUM_PORTS];
  longint      buffer_peak[NUM_PORTS];
  int unsigned status_polls;
  longint      reset_pause_cycles;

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
  bit           expect_optional[$];
  bit           expect_cut[$];
  int unsigned  expect_mark[$];
  int unsigned  disable_at[$];
  int unsigned  disable_port[$];
  bit           disable_output[$];
  int unsigned  disable_after[$];
  logic [31:0]  counter_low[$];
  logic [31:0]  counter_high[$];
  logic [15:0]  setup_address[$];
  logic [31:0]  setup_data[$];
  logic [15:0]  event_address[$];
  logic [31:0]  event_data[$];
  int unsigned  event_cycle[$];
  logic [INT_BITS-1:0] status_must;
  logic [INT_BITS-1:0] status_may;

  // Group table and output enables as the vectors leave them before traffic,
  // and the group entries that traffic-time writes give
  logic [63:0]  group_before[NUM_GROUPS];
  logic [63:0]  group_after[NUM_GROUPS];
  logic [63:0]  output_enabled;

  int unsigned  tb_errors;

  // Enables as written, ports left inactive at the end, inputs whose
  // tready must stay high, and what the disable runs saw
  logic [63:0]  input_enable_shadow;
  logic [63:0]  output_enable_shadow;
  logic [63:0]  inputs_left_off;
  logic [63:0]  outputs_left_off;
  logic [NUM_PORTS-1:0] input_off;
  logic [NUM_PORTS-1:0] outputs_off;
  longint       input_off_since[NUM_PORTS];
  longint       null_cells_added;
  int unsigned  waits_seen;
  int unsigned  sequences_done;
  bit           expect_null;
  bit           expect_cuts;
  bit           expect_wait;
  int           discard_output;
  int unsigned  open_at_disable;
  longint       cuts_at_disable;
  int           timeout_source;
  int           timeout_dest;
  int unsigned  pack_timeout;
  longint       timeout_latency;
  int           pack_write_source;
  int           pack_write_dest;
  string        pack_write_text;
  bit           pack_write_done;
  string        watchdog_case;
  bit           watchdog_case_done;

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
  longint       driver_xoff_waits[NUM_PORTS];
  longint       driver_xoff_passes[NUM_PORTS];
  int unsigned  monitor_errors[2*NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    int unsigned fed_generation;
    int unsigned configured_generation;
    logic        pause;

    mps_axis_driver #(
      .PORT(p)
    ) u_driver (
      .clk   (clk),
      .hold  (in_hold[p]),
      .flush (in_flush[p]),
      .xoff  (pfc_xoff[p]),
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
      .hold  (out_hold[p] || pause || !rst_n),
      .tready(m_axis_tready[p])
    );

    mps_axis_monitor #(
      .NAME                ("out"),
      .PORT                (p),
      .ID_W                (9),
      .USER_W              (2),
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

    // Long downstream stalls at random times, each long enough to fill the
    // egress FIFO while cells arrive
    initial begin
      int unsigned state;
      pause = 1'b0;
      wait (config_generation != 0);
      state = random_seed(seed, 3000 + p);
      while (long_stall_gap != 0 && !pauses_stop) begin
        state = random_step(state);
        repeat (1 + state % (2 * long_stall_gap)) @(posedge clk);
        if (pauses_stop) break;
        state = random_step(state);
        pause <= 1'b1;
        repeat (long_stall_max / 2 + state % (long_stall_max / 2 + 1)) @(posedge clk);
        pause <= 1'b0;
      end
    end

    always @(posedge clk) begin
      axis_packet_t item;
      bit           first;
      if (configured_generation != config_generation) begin
        configured_generation = config_generation;
        u_driver.configure(gap_percent, seed, 1'b1);
        u_driver.configure_pauses(pause_permille, pause_max);
        u_driver.configure_xoff(honour_xoff[p], xoff_response);
        u_driver.configure_schedule(keep_schedule);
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

    // A first beat offered now is taken at the next edge, and the cover has
    // placed its first byte by the falling edge after that
    longint first_taken = -1;

    always @(negedge clk) begin
      if (first_taken >= 0 && rst_n) begin
        if (u_cover.first_cell_at[p] == cycle)
          u_scoreboard.note_first_cell(p, 32'(first_taken), u_cover.first_cell[p]);
        else
          check(1'b0, $sformatf("input %0d: the cover did not see the first beat of packet %0d taken at cycle %0d",
                                p, first_taken, cycle));
      end
      first_taken = -1;
      if (rst_n && s_axis_tvalid[p] && s_axis_tready[p] && !u_driver.in_packet &&
          u_driver.packet.index >= u_scoreboard.index_offset) begin
        u_scoreboard.note_first_beat(p, u_driver.packet.index - u_scoreboard.index_offset, cycle);
        first_taken = longint'(u_driver.packet.index - u_scoreboard.index_offset);
      end
    end

    always @(negedge clk) begin
      driver_busy[p]          = u_driver.busy();
      driver_in_packet[p]     = u_driver.in_packet;
      driver_planned[p]       = u_driver.planned_cycles;
      driver_bytes[p]         = u_driver.accepted_bytes;
      driver_packets[p]       = u_driver.packets_done;
      driver_xoff_waits[p]    = u_driver.xoff_wait_cycles;
      driver_xoff_passes[p]   = u_driver.xoff_passes;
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

  mps_pfc_pause_driver #(
    .NUM_PORTS(NUM_PORTS)
  ) u_pause (
    .clk  (clk),
    .pause(pfc_pause)
  );

  mps_top_pfc_checker #(
    .NUM_PORTS (NUM_PORTS),
    .XOFF_RESET(NUM_CELLS / 8),
    .XON_RESET (NUM_CELLS / 16)
  ) u_pfc (
    .clk          (clk),
    .rst_n        (rst_n),
    .pfc_pause    (pfc_pause),
    .pfc_xoff     (pfc_xoff),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tkeep (s_axis_tkeep),
    .s_axis_tlast (s_axis_tlast),
    .s_axis_tuser (s_axis_tuser),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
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
    .pready       (pready),
    .pslverr      (pslverr),
    .prdata       (prdata),
    .irq          (irq)
  );

  mps_top_cover #(
    .NUM_PORTS(NUM_PORTS)
  ) u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .pfc_pause    (pfc_pause),
    .pfc_xoff     (pfc_xoff),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tkeep (s_axis_tkeep),
    .s_axis_tlast (s_axis_tlast),
    .s_axis_tuser (s_axis_tuser),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tid   (m_axis_tid),
    .m_axis_tuser (m_axis_tuser),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .prdata       (prdata),
    .pready       (pready)
  );

  // Marking reference, fed from the unit boundaries inside the top and from
  // the APB writes
  logic [2:0]                  tap_phase;
  logic [NUM_PORTS-1:0]        tap_cell_taken;
  logic [NUM_PORTS-1:0][31:0]  tap_cell_header;
  logic [NUM_PORTS-1:0][1:0]   tap_grant_kind;
  logic [NUM_PORTS-1:0][7:0]   tap_grant_output;
  logic [NUM_PORTS-1:0][1:0]   tap_grant_class;
  logic [NUM_PORTS-1:0]        tap_grant_free;
  logic [NUM_PORTS-1:0]        tap_lane_start;
  logic [NUM_PORTS-1:0][31:0]  tap_lane_header;
  logic [NUM_PORTS-1:0]        tap_flush_valid;
  logic [NUM_PORTS-1:0][7:0]   tap_flush_output;
  logic [NUM_PORTS-1:0]        tap_cell_marked;
  logic [NUM_PORTS-1:0]        tap_input_active;
  logic [NUM_PORTS-1:0]        tap_output_active;
  logic [NUM_PORTS-1:0]        tap_input_flushed;
  logic [NUM_PORTS-1:0]        tap_output_flushing;

  // A netlist has no unit boundaries, so a gate-level build defines
  // MPS_GATE_LEVEL and runs without the reference
`ifndef MPS_GATE_LEVEL
  assign tap_phase         = u_dut.slot.phase;
  assign tap_input_active  = u_dut.cfg.input_enable;
  assign tap_output_active = u_dut.cfg.output_enable;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_mark_tap
    assign tap_cell_taken[p]      = u_dut.cells[p].valid && u_dut.cells[p].ready;
    assign tap_cell_header[p]     = u_dut.cells[p].data[31:0];
    assign tap_grant_kind[p]      = 2'(u_dut.grant[p].kind);
    assign tap_grant_output[p]    = 8'(u_dut.grant[p].output_port);
    assign tap_grant_class[p]     = u_dut.grant[p].mc_class;
    assign tap_grant_free[p]      = u_dut.grant[p].free;
    assign tap_lane_start[p]      = u_dut.lane_in[p].valid && u_dut.lane_in[p].sop;
    assign tap_lane_header[p]     = u_dut.lane_in[p].data[31:0];
    assign tap_flush_valid[p]     = u_dut.qevt[p].flush_valid;
    assign tap_flush_output[p]    = 8'(u_dut.qevt[p].flush_output);
    assign tap_cell_marked[p]     = u_dut.stat[p].cell_marked;
    assign tap_input_flushed[p]   = u_dut.port_state[p].vbm_flushed;
    assign tap_output_flushing[p] = u_dut.port_state[p].output_flushing;
  end
`else
  assign tap_phase           = '0;
  assign tap_input_active    = '1;
  assign tap_output_active   = '1;
  assign tap_cell_taken      = '0;
  assign tap_cell_header     = '0;
  assign tap_grant_kind      = '0;
  assign tap_grant_output    = '0;
  assign tap_grant_class     = '0;
  assign tap_grant_free      = '0;
  assign tap_lane_start      = '0;
  assign tap_lane_header     = '0;
  assign tap_flush_valid     = '0;
  assign tap_flush_output    = '0;
  assign tap_cell_marked     = '0;
  assign tap_input_flushed   = '0;
  assign tap_output_flushing = '0;
`endif

  mps_top_mark_ref #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_CELLS(NUM_CELLS)
  ) u_mark_ref (
    .clk            (clk),
    .rst_n          (rst_n),
    .phase          (tap_phase),
    .cell_taken     (tap_cell_taken),
    .cell_header    (tap_cell_header),
    .grant_kind     (tap_grant_kind),
    .grant_output   (tap_grant_output),
    .grant_class    (tap_grant_class),
    .grant_free     (tap_grant_free),
    .lane_start     (tap_lane_start),
    .lane_header    (tap_lane_header),
    .flush_valid    (tap_flush_valid),
    .flush_output   (tap_flush_output),
    .cell_marked    (tap_cell_marked),
    .input_active   (tap_input_active),
    .output_active  (tap_output_active),
    .input_flushed  (tap_input_flushed),
    .output_flushing(tap_output_flushing),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .pstrb          (pstrb),
    .pready         (pready)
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
    int unsigned group;
    bit          format_error;
    bit          multicast;
    bit          bad_dest;
    bit          empty_group;
    bit          disabled_dest;

    for (int p = 0; p < NUM_PORTS; p++) next_index[p] = 0;
    status_must      = '0;
    status_may       = '0;
    inputs_left_off  = '0;
    outputs_left_off = '0;

    // Register writes applied before traffic, and a shadow of what they set
    for (int g = 0; g < NUM_GROUPS; g++) group_before[g] = '0;
    output_enabled      = 64'(PORT_MASK) | (64'(PORT_MASK_HI) << 32);
    input_enable_shadow = output_enabled;
    read_words({vec_dir, "/regs.hex"}, words);
    foreach (words[i]) begin
      if (words[i][31:16] != 0 || words[i][1:0] != 0)
        $fatal(1, "TEST FAILED regs.hex entry %0d malformed: %h", i, words[i]);
      setup_address.push_back(words[i][15:0]);
      setup_data.push_back(words[i][63:32]);
      shadow_write(words[i][15:0], words[i][63:32], group_before);
    end
    for (int g = 0; g < NUM_GROUPS; g++) group_after[g] = group_before[g];
    output_enable_shadow = output_enabled;

    // Writes made while traffic runs
    read_words({vec_dir, "/events.hex"}, words);
    foreach (words[i]) begin
      if (words[i][1:0] != 0) $fatal(1, "TEST FAILED events.hex entry %0d malformed: %h", i, words[i]);
      event_address.push_back(words[i][15:0]);
      event_cycle.push_back(words[i][31:16]);
      event_data.push_back(words[i][63:32]);
      if (words[i][15:0] >= ADDR_GROUP && words[i][15:0] < ADDR_GROUP + 16'(8 * NUM_GROUPS))
        shadow_write(words[i][15:0], words[i][63:32], group_after);
    end

    // Port disables under traffic
    read_words({vec_dir, "/disables.hex"}, words);
    foreach (words[i]) begin
      if (words[i][39:32] >= NUM_PORTS || words[i][47:41] != 0 || words[i][63:48] == 0)
        $fatal(1, "TEST FAILED disables.hex entry %0d malformed: %h", i, words[i]);
      disable_at.push_back(words[i][31:0]);
      disable_port.push_back(words[i][39:32]);
      disable_output.push_back(words[i][40]);
      disable_after.push_back(words[i][63:48]);
      // An enable that waits makes the port active in the cycle in which DONE
      // would rise, so only a sequence that is let finish must set the bit
      if (words[i][63:48] >= ENABLE_NEVER) status_must[words[i][40] ? INT_OUTPUT_DONE : INT_INPUT_DONE] = 1'b1;
      else status_may[words[i][40] ? INT_OUTPUT_DONE : INT_INPUT_DONE] = 1'b1;
      status_may[INT_DISABLED] = 1'b1;
      if (words[i][63:48] == ENABLE_NEVER) begin
        if (words[i][40]) outputs_left_off[words[i][39:32]] = 1'b1;
        else inputs_left_off[words[i][39:32]] = 1'b1;
      end
    end

    // Outputs disabled before traffic finish their sequence, those disabled
    // under traffic may not, because a held output takes no termination beat
    outputs_left_off |= build_mask() & ~output_enabled;
    if ((build_mask() & ~output_enabled) != 0) status_must[INT_OUTPUT_DONE] = 1'b1;
    foreach (event_address[i]) begin
      if (event_address[i] == ADDR_OUTPUT_ENABLE_LO || event_address[i] == ADDR_OUTPUT_ENABLE_HI) begin
        status_may[INT_OUTPUT_DONE] = 1'b1;
        if (event_address[i] == ADDR_OUTPUT_ENABLE_LO)
          outputs_left_off[31:0] |= PORT_MASK & ~event_data[i];
        else outputs_left_off[63:32] |= PORT_MASK_HI & ~event_data[i];
      end
    end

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
      beats         = beat_count(item.length);
      group         = item.user[5:0];
      format_error  = item.error_beat != NO_ERROR && item.error_beat < int'(beats);
      multicast     = item.user[8];
      bad_dest      = !multicast && item.user[5:0] >= NUM_PORTS;
      disabled_dest = !multicast && !bad_dest && !output_enabled[item.user[5:0]];
      empty_group   = multicast && (group_before[group] & build_mask()) == 0;
      if (!format_error) begin
        if (bad_dest) status_must[INT_DEST] = 1'b1;
        if (empty_group) status_must[INT_GROUP] = 1'b1;
        if (disabled_dest) status_must[INT_DISABLED] = 1'b1;
      end else if (bad_dest || empty_group || disabled_dest) begin
        status_may[INT_FORMAT]   = 1'b1;
        status_may[INT_DEST]     |= bad_dest;
        status_may[INT_GROUP]    |= empty_group;
        status_may[INT_DISABLED] |= disabled_dest;
      end else begin
        status_must[INT_FORMAT] = 1'b1;
      end
    end

    // Expected output packets
    read_words({vec_dir, "/expect.hex"}, words);
    foreach (words[i]) begin
      if (words[i][23:21] != 0 || words[i][20:19] == 2'd3 || words[i][47:41] != 0 ||
          words[i][31:24] >= NUM_PORTS || words[i][37:32] >= NUM_PORTS) begin
        $fatal(1, "TEST FAILED expect.hex entry %0d malformed: %h", i, words[i]);
      end
      expect_bytes.push_back(words[i][15:0]);
      expect_error.push_back(words[i][16]);
      expect_optional.push_back(words[i][17]);
      expect_cut.push_back(words[i][18]);
      expect_mark.push_back(words[i][20:19]);
      expect_port.push_back(words[i][31:24]);
      expect_tid.push_back(words[i][40:32]);
      expect_index.push_back(words[i][63:48]);
      if (words[i][63:48] >= next_index[words[i][37:32]]) begin
        $fatal(1, "TEST FAILED expect.hex entry %0d names packet %0d of input %0d, not in stim",
               i, words[i][63:48], words[i][37:32]);
      end
    end

    // Counters at the end, each as a range
    read_words({vec_dir, "/counters.hex"}, words);
    if (words.size() != NUM_COUNTERS * NUM_PORTS) begin
      $fatal(1, "TEST FAILED counters.hex holds %0d entries, expected %0d", words.size(),
             NUM_COUNTERS * NUM_PORTS);
    end
    foreach (words[i]) begin
      if (words[i][31:0] > words[i][63:32])
        $fatal(1, "TEST FAILED counters.hex entry %0d has its low bound above its high", i);
      counter_low.push_back(words[i][31:0]);
      counter_high.push_back(words[i][63:32]);
    end

    if (timeout_source >= 0) add_timeout_counters();
    if (pack_write_source >= 0) add_pack_write_counters();
    load_mark_vectors();

    $display("vectors %s: %0d packets in, %0d out, %0d writes and %0d disables under traffic, INT_STATUS must %06b may %06b",
             vec_dir, stim.size(), expect_bytes.size(), event_address.size(), disable_at.size(),
             status_must, status_may);
  endtask

  function automatic logic [63:0] build_mask();
    return 64'(PORT_MASK) | (64'(PORT_MASK_HI) << 32);
  endfunction

  // Ranges of the marking counters. A set that writes MARK_ENABLE must be
  // run with +mark, so that the file is read and the counters checked.
  task automatic load_mark_vectors();
    logic [63:0] words[$];
    bit          enables;
    enables = 1'b0;
    foreach (setup_address[i]) if (setup_address[i] == ADDR_MARK_ENABLE && setup_data[i][3:0] != 0) enables = 1'b1;
    foreach (event_address[i]) if (event_address[i] == ADDR_MARK_ENABLE && event_data[i][3:0] != 0) enables = 1'b1;
    if (enables && !mark_run) $fatal(1, "TEST FAILED the vectors enable marking, so the run needs +mark");
    if (!mark_run) return;

    read_words({vec_dir, "/mark_counters.hex"}, words);
    if (words.size() != 2 * NUM_PORTS)
      $fatal(1, "TEST FAILED mark_counters.hex holds %0d entries, expected %0d", words.size(),
             2 * NUM_PORTS);
    foreach (words[i]) begin
      if (words[i][31:0] > words[i][63:32])
        $fatal(1, "TEST FAILED mark_counters.hex entry %0d has its low bound above its high", i);
      mark_low.push_back(words[i][31:0]);
      mark_high.push_back(words[i][63:32]);
    end
    $display("vectors: marking, %0d packets must be marked, %0d may be, %0d must not",
             count_rule(1), count_rule(2), count_rule(0));
  endtask

  function automatic int unsigned count_rule(input int unsigned rule);
    int unsigned count;
    count = 0;
    foreach (expect_mark[i]) count += (expect_mark[i] == rule);
    return count;
  endfunction

  // Group entries and output enables of a register write
  function automatic void shadow_write(input logic [15:0] address, input logic [31:0] data,
                                       ref logic [63:0] table_entries[NUM_GROUPS]);
    int group;
    if (address >= ADDR_GROUP && address < ADDR_GROUP + 16'(8 * NUM_GROUPS)) begin
      group = (address - ADDR_GROUP) / 8;
      if (address[2]) table_entries[group][63:32] = data;
      else table_entries[group][31:0] = data;
    end else if (address == ADDR_INPUT_ENABLE_LO) begin
      input_enable_shadow[31:0] = data & PORT_MASK;
    end else if (address == ADDR_INPUT_ENABLE_HI) begin
      input_enable_shadow[63:32] = data & PORT_MASK_HI;
    end else if (address == ADDR_OUTPUT_ENABLE_LO) begin
      output_enabled[31:0] = data & PORT_MASK;
    end else if (address == ADDR_OUTPUT_ENABLE_HI) begin
      output_enabled[63:32] = data & PORT_MASK_HI;
    end
  endfunction

  // Schedules the stimulus with packet indices shifted, and loads the scoreboard
  task automatic start_traffic(input int unsigned shift, input bit zero_first_idle);
    axis_packet_t item;
    u_scoreboard.index_offset = shift;
    foreach (expect_bytes[i]) begin
      u_scoreboard.add(expect_port[i], expect_tid[i], expect_bytes[i], expect_error[i],
                       expect_index[i], expect_optional[i], expect_cut[i], expect_mark[i]);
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

    // Packets are whole until a disable of their input or output starts
    if (strict_cuts) for (int p = 0; p < NUM_PORTS; p++) u_scoreboard.promote(p, 0, -1, '0);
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
    if (which < 4) return ADDR_STATISTICS + 16'(16 * port + 4 * which);
    return ADDR_EXTENDED + 16'(64 * port + 4 * (which - 4));
  endfunction

  function automatic string counter_name(input int which);
    string names[NUM_COUNTERS] = '{
      "RX_PACKETS", "RX_DROPS", "TX_PACKETS", "TX_ERRORS", "RX_BYTES_LO", "RX_BYTES_HI",
      "RX_MCAST_PACKETS", "RX_DROP_DEST", "RX_DROP_FORMAT", "RX_DROP_DISABLED", "RX_DROP_GROUP",
      "RX_CELLS", "BUF_CELLS", "BUF_HWM", "TX_BYTES_LO", "TX_BYTES_HI", "TX_MCAST_PACKETS",
      "EGR_FIFO_HWM", "TX_NO_CREDIT_SLOTS", "TX_NULL_CELLS"
    };
    return names[which];
  endfunction

  function automatic bit is_high_word(input int which);
    return which == RX_BYTES_HI || which == TX_BYTES_HI;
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
    r = '{ADDR_INT_ENABLE,       32'h0,            int_enable_mask, "INT_ENABLE"};        registers.push_back(r);
    r = '{ADDR_INPUT_ACTIVE_LO,  PORT_MASK,        32'h0,         "INPUT_ACTIVE_LO"};     registers.push_back(r);
    r = '{ADDR_INPUT_ACTIVE_HI,  PORT_MASK_HI,     32'h0,         "INPUT_ACTIVE_HI"};     registers.push_back(r);
    r = '{ADDR_OUTPUT_ACTIVE_LO, PORT_MASK,        32'h0,         "OUTPUT_ACTIVE_LO"};    registers.push_back(r);
    r = '{ADDR_OUTPUT_ACTIVE_HI, PORT_MASK_HI,     32'h0,         "OUTPUT_ACTIVE_HI"};    registers.push_back(r);
    r = '{ADDR_INPUT_DONE_LO,    32'h0,            32'h0,         "INPUT_DONE_LO"};       registers.push_back(r);
    r = '{ADDR_INPUT_DONE_HI,    32'h0,            32'h0,         "INPUT_DONE_HI"};       registers.push_back(r);
    r = '{ADDR_OUTPUT_DONE_LO,   32'h0,            32'h0,         "OUTPUT_DONE_LO"};      registers.push_back(r);
    r = '{ADDR_OUTPUT_DONE_HI,   32'h0,            32'h0,         "OUTPUT_DONE_HI"};      registers.push_back(r);
    r = '{ADDR_INPUT_ENABLE_LO,  PORT_MASK,        PORT_MASK,     "INPUT_ENABLE_LO"};     registers.push_back(r);
    r = '{ADDR_INPUT_ENABLE_HI,  PORT_MASK_HI,     PORT_MASK_HI,  "INPUT_ENABLE_HI"};     registers.push_back(r);
    r = '{ADDR_OUTPUT_ENABLE_LO, PORT_MASK,        PORT_MASK,     "OUTPUT_ENABLE_LO"};    registers.push_back(r);
    r = '{ADDR_OUTPUT_ENABLE_HI, PORT_MASK_HI,     PORT_MASK_HI,  "OUTPUT_ENABLE_HI"};    registers.push_back(r);
    if (pfc_registers) begin
      r = '{ADDR_PAUSE_ENABLE_LO,  32'h0,          PORT_MASK,     "PAUSE_ENABLE_LO"};     registers.push_back(r);
      r = '{ADDR_PAUSE_ENABLE_HI,  32'h0,          PORT_MASK_HI,  "PAUSE_ENABLE_HI"};     registers.push_back(r);
      r = '{ADDR_WATCHDOG_SLOTS,   32'h0,          32'hFFFF,      "WATCHDOG_SLOTS"};      registers.push_back(r);
      for (int c = 0; c < 4; c++) begin
        r = '{ADDR_XOFF_THRESHOLD + 16'(8 * c), XOFF_THRESHOLD_RESET, 32'h7FF,
              $sformatf("XOFF_THRESHOLD[%0d]", c)};
        registers.push_back(r);
        r = '{ADDR_XON_THRESHOLD + 16'(8 * c), XON_THRESHOLD_RESET, 32'h7FF,
              $sformatf("XON_THRESHOLD[%0d]", c)};
        registers.push_back(r);
      end
      for (int w = 0; w < (NUM_PORTS + 7) / 8; w++) begin
        r = '{ADDR_PAUSE_STATUS + 16'(4 * w), 32'h0, 32'h0, $sformatf("PAUSE_STATUS[%0d]", w)};
        registers.push_back(r);
        r = '{ADDR_XOFF_STATUS + 16'(4 * w), 32'h0, 32'h0, $sformatf("XOFF_STATUS[%0d]", w)};
        registers.push_back(r);
        r = '{ADDR_WATCHDOG_STATUS + 16'(4 * w), 32'h0, 32'h0, $sformatf("WATCHDOG_STATUS[%0d]", w)};
        registers.push_back(r);
      end
    end
    if (mark_run) begin
      r = '{ADDR_MARK_ENABLE,      32'h0,            32'hF,         "MARK_ENABLE"};         registers.push_back(r);
      r = '{ADDR_MARK_SEED,        MARK_SEED_RESET,  32'hFFFF,      "MARK_SEED"};           registers.push_back(r);
      for (int c = 0; c < 4; c++) begin
        r = '{mark_address(ADDR_MARK_QUEUE_LIMITS, c), MARK_QUEUE_LIMITS_RESET, MARK_LIMITS_MASK,
              $sformatf("MARK_QUEUE_LIMITS[%0d]", c)};
        registers.push_back(r);
        r = '{mark_address(ADDR_MARK_QUEUE_SLOPE, c), MARK_QUEUE_SLOPE_RESET, 32'hFFFF,
              $sformatf("MARK_QUEUE_SLOPE[%0d]", c)};
        registers.push_back(r);
        r = '{mark_address(ADDR_MARK_CLASS_LIMITS, c), MARK_CLASS_LIMITS_RESET, MARK_LIMITS_MASK,
              $sformatf("MARK_CLASS_LIMITS[%0d]", c)};
        registers.push_back(r);
        r = '{mark_address(ADDR_MARK_CLASS_SLOPE, c), MARK_CLASS_SLOPE_RESET, 32'hFFFF,
              $sformatf("MARK_CLASS_SLOPE[%0d]", c)};
        registers.push_back(r);
      end
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      r = '{ADDR_GROUP + 16'(8 * g), 32'h0, PORT_MASK, $sformatf("GROUP_LO[%0d]", g)};
      registers.push_back(r);
      r = '{ADDR_GROUP + 16'(8 * g + 4), 32'h0, PORT_MASK_HI, $sformatf("GROUP_HI[%0d]", g)};
      registers.push_back(r);
    end
  endtask

  function automatic logic [15:0] mark_address(input logic [15:0] base, input int cls);
    return base + 16'(16 * cls);
  endfunction

  function automatic logic [15:0] mark_counter_address(input int port, input int which);
    return ADDR_MARK_STATISTICS + 16'(8 * port + 4 * which);
  endfunction

  function automatic string mark_counter_name(input int which);
    return which == RX_MARKED_CELLS ? "RX_MARKED_CELLS" : "TX_MARKED_PACKETS";
  endfunction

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
      for (int w = 0; w < NUM_COUNTERS; w++) begin
        reg_expect(counter_address(p, w), 32'h0, $sformatf("%s[%0d] after reset", counter_name(w), p));
      end
      if (mark_run) begin
        for (int w = 0; w < 2; w++)
          reg_expect(mark_counter_address(p, w), 32'h0,
                     $sformatf("%s[%0d] after reset", mark_counter_name(w), p));
      end
    end

    // A HI word read before any LO read returns the cleared holding register
    reg_expect(counter_address(0, RX_BYTES_HI), 32'h0, "RX_BYTES_HI[0] with no LO read");
    reg_expect(counter_address(NUM_PORTS - 1, TX_BYTES_HI), 32'h0,
               "TX_BYTES_HI with no LO read");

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

    if (pfc_registers) pfc_register_test();

    // Clearing the enables started disable sequences, and the enables written
    // back waited for them: every port is active again, and both DONE bits of
    // INT_STATUS were set
    wait_all_active(5000);
    reg_expect(ADDR_INT_STATUS, 32'(1 << INT_INPUT_DONE | 1 << INT_OUTPUT_DONE),
               "INT_STATUS after the enable writes");
    reg_write(ADDR_INT_STATUS, 32'(1 << INT_INPUT_DONE | 1 << INT_OUTPUT_DONE));
    check_port_status_registers();

    // CONTROL reads zero, INT_STATUS ignores written ones while nothing is set
    reg_write(ADDR_CONTROL, 32'h1);
    reg_expect(ADDR_CONTROL, 32'h0, "CONTROL after SEED_LOAD");
    reg_write(ADDR_INT_STATUS, 32'hFFFF_FFFF);
    reg_expect(ADDR_INT_STATUS, 32'h0, "INT_STATUS after writing ones");

    // Unmapped addresses, aliases of mapped ones included
    $display("register test: unmapped addresses");
    unmapped = '{16'h002C, 16'h0038, 16'h003C, 16'h00A8, 16'h00BC, 16'h0210, 16'h07FC,
                 16'h0A00, 16'h0A04, 16'h0FFC, 16'h8000, 16'h8034, 16'hFFFC,
                 ADDR_STATISTICS + 16'(16 * NUM_PORTS), ADDR_STATISTICS + 16'(16 * NUM_PORTS + 12),
                 ADDR_EXTENDED + 16'(64 * NUM_PORTS), ADDR_EXTENDED + 16'(64 * NUM_PORTS + 4),
                 ADDR_EXTENDED + 16'(64 * NUM_PORTS + 60), 16'h1FFC,
                 ADDR_PFC_STATISTICS + 16'(8 * NUM_PORTS), ADDR_PFC_STATISTICS + 16'(8 * NUM_PORTS + 4),
                 16'h05FC, 16'h0660, 16'h23FC, mark_counter_address(NUM_PORTS, 0),
                 mark_counter_address(NUM_PORTS, 1)};
    // Status words past the build's ports
    if (NUM_PORTS < 64) begin
      unmapped.push_back(ADDR_PAUSE_STATUS + 16'(4 * ((NUM_PORTS + 7) / 8)));
      unmapped.push_back(ADDR_XOFF_STATUS + 16'(4 * ((NUM_PORTS + 7) / 8)));
      unmapped.push_back(ADDR_WATCHDOG_STATUS + 16'(4 * ((NUM_PORTS + 7) / 8)));
    end
    foreach (unmapped[i]) begin
      if (unmapped[i] >= ADDR_STATISTICS && unmapped[i] < ADDR_STATISTICS + 16'(16 * NUM_PORTS))
        continue;
      if (unmapped[i] >= ADDR_EXTENDED && unmapped[i] < ADDR_EXTENDED + 16'(64 * NUM_PORTS))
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

    // BUF_CELLS is read-only, the other words of the extended block clear
    for (int p = 0; p < NUM_PORTS; p += NUM_PORTS - 1) begin
      for (int w = 4; w < NUM_COUNTERS; w++) begin
        u_apb.write(counter_address(p, w), 32'hFFFF_FFFF, error);
        check(!error, $sformatf("write of %s[%0d] ended with pslverr", counter_name(w), p));
        reg_expect(counter_address(p, w), 32'h0, $sformatf("%s[%0d] after a write of ones",
                                                           counter_name(w), p));
      end
      if (mark_run) begin
        for (int w = 0; w < 2; w++) begin
          u_apb.write(mark_counter_address(p, w), 32'hFFFF_FFFF, error);
          check(!error, $sformatf("write of %s[%0d] ended with pslverr", mark_counter_name(w), p));
          reg_expect(mark_counter_address(p, w), 32'h0,
                     $sformatf("%s[%0d] after a write of ones", mark_counter_name(w), p));
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Port status registers
  // --------------------------------------------------------------------------
  function automatic logic [15:0] port_word(input logic [15:0] low_address, input int port);
    return low_address + ((port >= 32) ? 16'd4 : 16'd0);
  endfunction

  task automatic read_port_bit(input logic [15:0] low_address, input int port, output bit value);
    logic [31:0] data;
    reg_read(port_word(low_address, port), data);
    value = data[port % 32];
  endtask

  task automatic write_enable(input bit is_output, input int port, input bit value);
    if (is_output) begin
      output_enable_shadow[port] = value;
      reg_write(port_word(ADDR_OUTPUT_ENABLE_LO, port),
                (port >= 32) ? output_enable_shadow[63:32] : output_enable_shadow[31:0]);
    end else begin
      input_enable_shadow[port] = value;
      reg_write(port_word(ADDR_INPUT_ENABLE_LO, port),
                (port >= 32) ? input_enable_shadow[63:32] : input_enable_shadow[31:0]);
    end
  endtask

  task automatic wait_all_active(input longint limit);
    logic [31:0] inputs;
    logic [31:0] outputs;
    longint      start;
    start = cycle;
    do begin
      reg_read(ADDR_INPUT_ACTIVE_LO, inputs);
      reg_read(ADDR_OUTPUT_ACTIVE_LO, outputs);
      if (cycle - start > limit) begin
        check(1'b0, $sformatf("ports not active %0d cycles after their enables: inputs %h outputs %h",
                              limit, inputs, outputs));
        return;
      end
    end while (inputs !== PORT_MASK || outputs !== PORT_MASK);
    reg_expect(ADDR_INPUT_DONE_LO, 32'h0, "INPUT_DONE_LO with every input active");
    reg_expect(ADDR_OUTPUT_DONE_LO, 32'h0, "OUTPUT_DONE_LO with every output active");
  endtask

  // Polls DONE of one port until it reads 1; ACTIVE must read 0 throughout.
  // Returns the cycle of the first read of 1, or -1 after the limit.
  task automatic wait_done_bit(input bit is_output, input int port, input longint since,
                               input longint limit, input string name, output longint seen);
    bit value;
    bit active;
    seen = -1;
    while (cycle - since <= limit) begin
      read_port_bit(is_output ? ADDR_OUTPUT_DONE_LO : ADDR_INPUT_DONE_LO, port, value);
      if (value) begin
        seen = cycle;
        check(cycle - since >= DONE_MIN_CYCLES,
              $sformatf("%s DONE read 1 only %0d cycles after the disable", name, cycle - since));
        read_port_bit(is_output ? ADDR_OUTPUT_ACTIVE_LO : ADDR_INPUT_ACTIVE_LO, port, active);
        check(!active, $sformatf("%s ACTIVE and DONE both read 1", name));
        return;
      end
      read_port_bit(is_output ? ADDR_OUTPUT_ACTIVE_LO : ADDR_INPUT_ACTIVE_LO, port, active);
      check(!active, $sformatf("%s ACTIVE reads 1 after its enable was cleared", name));
    end
    check(1'b0, $sformatf("%s DONE still 0 %0d cycles after the disable", name, limit));
  endtask

  // Disable and enable of idle ports: ACTIVE, DONE, INT_STATUS bits 4 and 5
  // with their enables, read-only status, and a cancelled enable
  task automatic check_port_status_registers();
    longint written;
    longint seen;
    logic   irq_before;
    logic   irq_after;
    bit     value;
    int     port;
    string  name;

    $display("register test: port disable status");
    input_enable_shadow  = build_mask();
    output_enable_shadow = build_mask();
    for (int is_output = 0; is_output < 2; is_output++) begin
      port = is_output ? 6 : 3;
      name = is_output ? $sformatf("output %0d", port) : $sformatf("input %0d", port);
      write_enable(is_output, port, 1'b0);
      written = cycle;
      reg_expect(is_output ? ADDR_OUTPUT_ENABLE_LO : ADDR_INPUT_ENABLE_LO,
                 PORT_MASK & ~(32'd1 << port), {name, ": enable after the clear"});
      reg_expect(is_output ? ADDR_OUTPUT_ACTIVE_LO : ADDR_INPUT_ACTIVE_LO,
                 PORT_MASK & ~(32'd1 << port), {name, ": ACTIVE after the clear"});
      wait_done_bit(is_output, port, written, 5000, name, seen);
      reg_expect(is_output ? ADDR_OUTPUT_DONE_LO : ADDR_INPUT_DONE_LO, 32'd1 << port,
                 {name, ": DONE once complete"});
      reg_expect(is_output ? ADDR_INPUT_DONE_LO : ADDR_OUTPUT_DONE_LO, 32'h0,
                 {name, ": DONE of the other direction"});

      // Status registers ignore writes
      reg_write(is_output ? ADDR_OUTPUT_ACTIVE_LO : ADDR_INPUT_ACTIVE_LO, 32'hFFFF_FFFF);
      reg_write(is_output ? ADDR_OUTPUT_DONE_LO : ADDR_INPUT_DONE_LO, 32'h0);
      reg_expect(is_output ? ADDR_OUTPUT_ACTIVE_LO : ADDR_INPUT_ACTIVE_LO,
                 PORT_MASK & ~(32'd1 << port), {name, ": ACTIVE after a write of ones"});
      reg_expect(is_output ? ADDR_OUTPUT_DONE_LO : ADDR_INPUT_DONE_LO, 32'd1 << port,
                 {name, ": DONE after a write of zeros"});

      // The rise of DONE sets its INT_STATUS bit, which drives irq through its own enable only
      reg_expect(ADDR_INT_STATUS, 32'(1 << (is_output ? INT_OUTPUT_DONE : INT_INPUT_DONE)),
                 {name, ": INT_STATUS after DONE"});
      reg_write(ADDR_INT_ENABLE, 32'(1 << (is_output ? INT_INPUT_DONE : INT_OUTPUT_DONE)));
      sample_irq(irq_before, irq_after);
      check(irq_after === 1'b0, {name, ": irq high through the other DONE enable"});
      reg_write(ADDR_INT_ENABLE, 32'(1 << (is_output ? INT_OUTPUT_DONE : INT_INPUT_DONE)));
      sample_irq(irq_before, irq_after);
      check(irq_before === 1'b0 && irq_after === 1'b1,
            $sformatf("%s: irq %b then %b after enabling its DONE bit", name, irq_before,
                      irq_after));
      reg_write(ADDR_INT_STATUS, 32'(1 << (is_output ? INT_OUTPUT_DONE : INT_INPUT_DONE)));
      sample_irq(irq_before, irq_after);
      check(irq_before === 1'b1 && irq_after === 1'b0,
            $sformatf("%s: irq %b then %b after clearing its DONE bit", name, irq_before,
                      irq_after));
      reg_write(ADDR_INT_ENABLE, 32'h0);

      // An enable after DONE takes effect at once and clears DONE
      write_enable(is_output, port, 1'b1);
      reg_expect(is_output ? ADDR_OUTPUT_ACTIVE_LO : ADDR_INPUT_ACTIVE_LO, PORT_MASK,
                 {name, ": ACTIVE after the enable"});
      reg_expect(is_output ? ADDR_OUTPUT_DONE_LO : ADDR_INPUT_DONE_LO, 32'h0,
                 {name, ": DONE after the enable"});
      reg_expect(ADDR_INT_STATUS, 32'h0, {name, ": INT_STATUS after the enable"});
    end

    // An enable written during the sequence waits, and a second clear cancels it
    port = 5;
    name = "input 5";
    write_enable(1'b0, port, 1'b0);
    written = cycle;
    write_enable(1'b0, port, 1'b1);
    reg_expect(ADDR_INPUT_ENABLE_LO, PORT_MASK, {name, ": enable while it waits"});
    read_port_bit(ADDR_INPUT_ACTIVE_LO, port, value);
    check(!value || cycle - written >= DONE_MIN_CYCLES, {name, ": ACTIVE 1 before DONE could rise"});
    write_enable(1'b0, port, 1'b0);
    reg_expect(ADDR_INPUT_ENABLE_LO, PORT_MASK & ~(32'd1 << port), {name, ": enable after the cancel"});
    wait_done_bit(1'b0, port, written, 5000, name, seen);
    repeat (100) @(posedge clk);
    reg_expect(ADDR_INPUT_ACTIVE_LO, PORT_MASK & ~(32'd1 << port),
               {name, ": ACTIVE 100 cycles after DONE with the enable cancelled"});
    reg_expect(ADDR_INPUT_DONE_LO, 32'd1 << port, {name, ": DONE with the enable cancelled"});
    write_enable(1'b0, port, 1'b1);
    reg_expect(ADDR_INPUT_ACTIVE_LO, PORT_MASK, {name, ": ACTIVE after the enable"});
    reg_expect(ADDR_INT_STATUS, 32'(1 << INT_INPUT_DONE), {name, ": INT_STATUS after the cancel"});
    reg_write(ADDR_INT_STATUS, 32'(1 << INT_INPUT_DONE));
  endtask

  // --------------------------------------------------------------------------
  // Port disables under traffic
  // --------------------------------------------------------------------------
  task automatic read_null_cells(output longint total);
    logic [31:0] data;
    total = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      reg_read(counter_address(p, TX_NULL_CELLS), data);
      total += data;
    end
  endtask

  // Packets accepted at an input after the read that saw the port active
  // must be delivered whole: every later index of the input, or of every
  // input at one output
  task automatic require_from_now(input bit is_output, input int port);
    logic [NUM_PORTS-1:0] still_cut;
    int unsigned first;
    @(negedge clk);
    still_cut = '0;
    if (strict_cuts) still_cut = outputs_off;
    else foreach (disable_port[i]) if (disable_output[i]) still_cut[disable_port[i]] = 1'b1;
    if (is_output) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (inputs_left_off[p] || (strict_cuts && input_off[p])) continue;
        first = driver_packets[p] + (driver_in_packet[p] ? 1 : 0);
        u_scoreboard.promote(p, first, port, '0);
      end
    end else begin
      first = driver_packets[port] + (driver_in_packet[port] ? 1 : 0);
      u_scoreboard.promote(port, first, -1, still_cut);
    end
  endtask

  task automatic run_disable(input int unsigned at, input int port, input bit is_output,
                             input int unsigned after);
    string  name;
    longint written;
    longint enabled;
    longint seen;
    longint nulls_before;
    longint nulls_after;
    bit     value;
    bit     done_value;
    bit     waited;
    logic [31:0] data;

    name = is_output ? $sformatf("output %0d", port) : $sformatf("input %0d", port);
    while (cycle < traffic_start + longint'(at)) @(posedge clk);
    read_null_cells(nulls_before);

    // Cells of the input waiting in a paused class at the discard output.
    // A write of EGR_FIFO_HWM loads the level, so the read gives the cells
    // held there now.
    if (!is_output && discard_output >= 0) begin
      reg_write(counter_address(discard_output, EGR_FIFO_HWM), 32'd0);
      reg_read(counter_address(discard_output, EGR_FIFO_HWM), data);
      $display("disable: %s, %0d cells held at output %0d before the disable", name, data,
               discard_output);
      check(data != 0, $sformatf("%s: no cell held at output %0d before the disable", name,
                                 discard_output));
      open_at_disable = u_scoreboard.open_packets(port);
      cuts_at_disable = u_scoreboard.source_cut_packets[port];
      u_scoreboard.empty_cut_refused[port] = 1'b1;
    end

    // Disable
    write_enable(is_output, port, 1'b0);
    written = cycle;
    if (is_output) begin
      u_scoreboard.stop_output(port, written + 2);
      outputs_off[port] = 1'b1;
    end else begin
      input_off_since[port] = written + 2;
      input_off[port]       = 1'b1;
      u_scoreboard.cells_unknown[port] = 1'b1;
    end
    if (strict_cuts) u_scoreboard.demote(is_output ? -1 : port, is_output ? port : -1);
    $display("disable: %s at cycle %0d, %0d packets delivered", name, written,
             u_scoreboard.packets_delivered);
    read_port_bit(is_output ? ADDR_OUTPUT_ACTIVE_LO : ADDR_INPUT_ACTIVE_LO, port, value);
    check(!value, {name, ": ACTIVE reads 1 after the enable was cleared"});
    read_port_bit(is_output ? ADDR_OUTPUT_ENABLE_LO : ADDR_INPUT_ENABLE_LO, port, value);
    check(!value, {name, ": enable reads 1 after it was cleared"});

    // Enable written while the sequence runs: it waits for DONE
    if (after < ENABLE_NEVER) begin
      while (cycle < written + longint'(after)) @(posedge clk);
      write_enable(is_output, port, 1'b1);
      enabled  = cycle;
      input_off[port] = 1'b0;
      read_port_bit(is_output ? ADDR_OUTPUT_ENABLE_LO : ADDR_INPUT_ENABLE_LO, port, value);
      check(value, {name, ": enable reads 0 after it was set"});
      waited = 1'b0;
      do begin
        // DONE and the enable are both 1 for exactly one cycle, and the port
        // is active from the next, so a DONE read of 1 must be followed by
        // an ACTIVE read of 1
        read_port_bit(is_output ? ADDR_OUTPUT_DONE_LO : ADDR_INPUT_DONE_LO, port, done_value);
        if (done_value) $display("disable: %s DONE read 1 at cycle %0d with its enable set", name, cycle);
        read_port_bit(is_output ? ADDR_OUTPUT_ACTIVE_LO : ADDR_INPUT_ACTIVE_LO, port, value);
        check(!done_value || value,
              $sformatf("%s: DONE read 1 with its enable set and ACTIVE reads 0 at cycle %0d", name,
                        cycle));
        if (!value) waited = 1'b1;
        check(value || cycle - written <= DISABLE_LIMIT,
              $sformatf("%s: enable waited %0d cycles", name, DISABLE_LIMIT));
      end while (!value && cycle - written <= DISABLE_LIMIT);
      if (waited)
        $display("disable: %s enable written %0d cycles after the disable, active at cycle %0d after a wait",
                 name, enabled - written, cycle);
      else
        $display("disable: %s enable written %0d cycles after the disable, active at the first read at cycle %0d",
                 name, enabled - written, cycle);
      if (waited) waits_seen++;
      check(waited || cycle - written >= DONE_MIN_CYCLES,
            {name, ": active again before DONE could rise"});
      if (value && is_output) begin
        u_scoreboard.reopen_output(port);
        outputs_off[port] = 1'b0;
      end
      if (value) require_from_now(is_output, port);
    end else begin
      // Sequence to DONE: no packet of the port is left open anywhere
      wait_done_bit(is_output, port, written, DISABLE_LIMIT, name, seen);
      if (seen >= 0) begin
        $display("disable: %s DONE read 1 at cycle %0d, %0d cycles after the disable", name,
                 seen, seen - written);
        if (done_in_pause)
          check(any_pause_active(), {name, ": DONE waited for the pause to end"});
        if (is_output) begin
          check(!u_scoreboard.source_open(-1, port), {name, ": a packet is open at DONE"});
          u_scoreboard.output_closed[port] = 1'b1;
        end else begin
          check(!u_scoreboard.source_open(port, -1),
                {name, ": a packet of the input is open at an output at DONE"});
          u_scoreboard.source_closed[port] = 1'b1;
          reg_read(counter_address(port, BUF_CELLS), data);
          check(data == 0, $sformatf("%s: BUF_CELLS %0d at DONE", name, data));
          if (discard_output >= 0) check_discarded(port, name);
        end
        reg_read(ADDR_INT_STATUS, data);
        check(data[is_output ? INT_OUTPUT_DONE : INT_INPUT_DONE],
              $sformatf("%s: INT_STATUS %h after DONE", name, data));
      end
      read_null_cells(nulls_after);
      null_cells_added += nulls_after - nulls_before;
      $display("disable: %s, TX_NULL_CELLS over every output rose by %0d during the sequence",
               name, nulls_after - nulls_before);

      // Enable after DONE takes effect at once
      if (after == ENABLE_AFTER_DONE && seen >= 0) begin
        repeat (200) @(posedge clk);
        if (is_output) begin
          u_scoreboard.reopen_output(port);
          outputs_off[port] = 1'b0;
        end else begin
          u_scoreboard.source_closed[port] = 1'b0;
          input_off[port]                  = 1'b0;
        end
        write_enable(is_output, port, 1'b1);
        read_port_bit(is_output ? ADDR_OUTPUT_ACTIVE_LO : ADDR_INPUT_ACTIVE_LO, port, value);
        check(value, {name, ": ACTIVE reads 0 after an enable that followed DONE"});
        read_port_bit(is_output ? ADDR_OUTPUT_DONE_LO : ADDR_INPUT_DONE_LO, port, value);
        check(!value, {name, ": DONE reads 1 with the port active"});
        $display("disable: %s enabled again at cycle %0d", name, cycle);
        require_from_now(is_output, port);
      end
    end
    sequences_done++;
  endtask

  // Every cell of the input left the discard output, which no other input
  // reaches, so its level is zero at DONE. Each packet open at the disable
  // ended with a termination beat, because its class was paused.
  task automatic check_discarded(input int port, input string name);
    logic [31:0] data;
    longint      cuts;
    reg_write(counter_address(discard_output, EGR_FIFO_HWM), 32'd0);
    reg_read(counter_address(discard_output, EGR_FIFO_HWM), data);
    check(data == 0, $sformatf("%s: %0d cells held at output %0d at DONE", name, data,
                               discard_output));

    // The mark now starts from this write, so the model's lower bound for the
    // whole run no longer holds
    counter_low[NUM_COUNTERS * discard_output + EGR_FIFO_HWM] = 0;
    cuts = u_scoreboard.source_cut_packets[port] - cuts_at_disable;
    $display("disable: %s, %0d packets open at the disable, %0d cut by a termination beat by DONE",
             name, open_at_disable, cuts);
    check(cuts >= open_at_disable,
          $sformatf("%s: %0d packets open at the disable, %0d ended by a termination beat", name,
                    open_at_disable, cuts));
  endtask

  task automatic run_disables();
    foreach (disable_at[i]) run_disable(disable_at[i], disable_port[i], disable_output[i],
                                        disable_after[i]);
  endtask

  // An inactive input holds tready high
  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rst_n && input_off[p] && cycle > input_off_since[p] && s_axis_tready[p] !== 1'b1) begin
        tb_errors++;
        if (tb_errors < 20) $error("input %0d: tready low while the input is inactive", p);
      end
    end
  end

  // State of every port at the end of a run
  task automatic check_port_state();
    logic [31:0] data;
    logic [63:0] done_expected;
    done_expected = outputs_left_off;
    if (keep_held) done_expected[hold_port] = 1'b0;
    reg_expect(ADDR_INPUT_ENABLE_LO, input_enable_shadow[31:0], "INPUT_ENABLE_LO at the end");
    reg_expect(ADDR_OUTPUT_ENABLE_LO, output_enable_shadow[31:0] & output_enabled[31:0],
               "OUTPUT_ENABLE_LO at the end");
    reg_expect(ADDR_INPUT_ACTIVE_LO, PORT_MASK & ~inputs_left_off[31:0], "INPUT_ACTIVE_LO at the end");
    reg_expect(ADDR_OUTPUT_ACTIVE_LO, PORT_MASK & ~outputs_left_off[31:0],
               "OUTPUT_ACTIVE_LO at the end");
    reg_expect(ADDR_INPUT_DONE_LO, inputs_left_off[31:0], "INPUT_DONE_LO at the end");
    reg_read(ADDR_OUTPUT_DONE_LO, data);
    check((data & ~outputs_left_off[31:0]) == 0 && (data & done_expected[31:0]) == done_expected[31:0],
          $sformatf("OUTPUT_DONE_LO %h at the end, expected %h", data, done_expected[31:0]));
  endtask

  // --------------------------------------------------------------------------
  // Format error after a timeout close
  // --------------------------------------------------------------------------
  // The directed packet adds to the model's counters of its input and output
  task automatic add_timeout_counters();
    int base_in;
    int base_out;
    base_in  = NUM_COUNTERS * timeout_source;
    base_out = NUM_COUNTERS * timeout_dest;
    foreach (stim_port[i]) begin
      if (stim_port[i] == timeout_source)
        $fatal(1, "TEST FAILED input %0d of the timeout case also sends vectors", timeout_source);
    end
    for (int w = 0; w < NUM_COUNTERS; w++) begin
      if (w == TX_PACKETS || w == TX_ERRORS || w >= TX_BYTES_LO) continue;
      if (counter_high[base_in + w] != 0)
        $fatal(1, "TEST FAILED counters of input %0d are not zero in the vectors", timeout_source);
    end
    // One good beat, then a timeout close and an error end cell
    counter_low[base_in + RX_DROPS]        = 1;
    counter_high[base_in + RX_DROPS]       = 1;
    counter_low[base_in + RX_DROP_FORMAT]  = 1;
    counter_high[base_in + RX_DROP_FORMAT] = 1;
    counter_low[base_in + RX_BYTES_LO]     = 32;
    counter_high[base_in + RX_BYTES_LO]    = 32;
    counter_low[base_in + RX_CELLS]        = 2;
    counter_high[base_in + RX_CELLS]       = 2;
    counter_low[base_in + BUF_HWM]         = 1;
    counter_high[base_in + BUF_HWM]        = 2;
    counter_low[base_out + TX_ERRORS]      += 1;
    counter_high[base_out + TX_ERRORS]     += 1;
    counter_low[base_out + TX_BYTES_LO]    += 32;
    counter_high[base_out + TX_BYTES_LO]   += 32;
    status_must[INT_FORMAT] = 1'b1;
  endtask

  task automatic timeout_error_case();
    axis_packet_t item;
    longint       taken;
    longint       start;
    item.length     = 96;
    item.user       = 9'(timeout_dest);
    item.idle       = 0;
    item.error_beat = 1;
    item.index      = 0;
    repeat (400) @(posedge clk);
    u_scoreboard.add(timeout_dest, timeout_source, 32, 1'b1, item.index);
    feed_items.delete();
    feed_ports.delete();
    feed_items.push_back(item);
    feed_ports.push_back(timeout_source);
    feed_generation++;

    // Hold the input after the first beat until the timeout has closed its cell
    start = cycle;
    do @(posedge clk);
    while (!(s_axis_tvalid[timeout_source] && s_axis_tready[timeout_source]) &&
           cycle - start < 10_000);
    in_hold[timeout_source] <= 1'b1;
    $display("timeout case: first beat taken at input %0d at cycle %0d", timeout_source, cycle);
    repeat (4 * pack_timeout + 32) @(posedge clk);
    in_hold[timeout_source] <= 1'b0;
    do @(posedge clk);
    while (!(s_axis_tvalid[timeout_source] && s_axis_tready[timeout_source]) &&
           cycle - start < 20_000);
    taken = cycle;
    $display("timeout case: error beat taken at input %0d at cycle %0d", timeout_source, taken);

    // The truncated packet ends with no later packet of its flow key
    while ((u_scoreboard.expected[timeout_dest][timeout_source].size() != 0 ||
            u_scoreboard.in_packet[timeout_dest][timeout_source]) && cycle - taken < 2000)
      @(posedge clk);
    timeout_latency = cycle - taken;
    check(cycle - taken < 2000, $sformatf("timeout case: packet not ended at output %0d 2,000 cycles after its error beat",
                                          timeout_dest));
    $display("timeout case: packet ended at output %0d %0d cycles after the error beat",
             timeout_dest, timeout_latency);
  endtask

  // --------------------------------------------------------------------------
  // PACK_TIMEOUT written while a cell is open
  // --------------------------------------------------------------------------
  // Timeout before the packet, packet length, cycles from its first beat to
  // the write, and the value written. A cell of fewer than 240 bytes and one
  // end closes only by its timeout, so it must wait for the write and then
  // leave at once (interface specification, section 4.2, rule 4).
  localparam int PACK_WRITE_CASES = 12;
  localparam int PACK_WRITE_BOUND = 128;
  localparam int PACK_WRITE_T0[PACK_WRITE_CASES]    = '{400, 400, 400, 400, 400, 300, 400, 100, 400, 400, 400, 250};
  localparam int PACK_WRITE_LENGTH[PACK_WRITE_CASES] = '{  1, 100,  32,  33,  64, 100,  17, 100,  96,   1,  50,  65};
  localparam int PACK_WRITE_DELAY[PACK_WRITE_CASES]  = '{ 20,  90,  45,  20,  90,  60,  33,  20,  77,  90,  20,  50};
  localparam int PACK_WRITE_T1[PACK_WRITE_CASES]     = '{  1,  19,  10,   1,  19,   5,   2,  19,  12,   0,   7,   3};

  longint pack_out_first;
  bit     pack_watch;

  always @(posedge clk) begin
    if (pack_watch && pack_out_first < 0 && m_axis_tvalid[pack_write_dest] &&
        m_axis_tready[pack_write_dest] && m_axis_tid[pack_write_dest] == 9'(pack_write_source))
      pack_out_first = cycle;
  end

  task automatic add_pack_write_counters();
    int     base_in;
    int     base_out;
    longint bytes;
    base_in  = NUM_COUNTERS * pack_write_source;
    base_out = NUM_COUNTERS * pack_write_dest;
    foreach (stim_port[i]) begin
      if (stim_port[i] == pack_write_source || (stim[i].user[5:0] == pack_write_dest && !stim[i].user[8]))
        $fatal(1, "TEST FAILED the vectors use input %0d or output %0d of the PACK_TIMEOUT case",
               pack_write_source, pack_write_dest);
    end
    bytes = 0;
    for (int k = 0; k < PACK_WRITE_CASES; k++) bytes += PACK_WRITE_LENGTH[k];
    // One cell per packet, closed by the timeout, and one cell at a time
    counter_low[base_in + RX_PACKETS]     += PACK_WRITE_CASES;
    counter_high[base_in + RX_PACKETS]    += PACK_WRITE_CASES;
    counter_low[base_in + RX_BYTES_LO]    += 32'(bytes);
    counter_high[base_in + RX_BYTES_LO]   += 32'(bytes);
    counter_low[base_in + RX_CELLS]       += PACK_WRITE_CASES;
    counter_high[base_in + RX_CELLS]      += PACK_WRITE_CASES;
    counter_low[base_in + BUF_HWM]        = 1;
    counter_high[base_in + BUF_HWM]       = 1;
    counter_low[base_out + TX_PACKETS]    += PACK_WRITE_CASES;
    counter_high[base_out + TX_PACKETS]   += PACK_WRITE_CASES;
    counter_low[base_out + TX_BYTES_LO]   += 32'(bytes);
    counter_high[base_out + TX_BYTES_LO]  += 32'(bytes);
    if (counter_low[base_out + EGR_FIFO_HWM] == 0) counter_low[base_out + EGR_FIFO_HWM] = 1;
  endtask

  task automatic pack_write_case();
    axis_packet_t item;
    longint       first;
    longint       written;
    longint       start;
    repeat (200) @(posedge clk);
    for (int k = 0; k < PACK_WRITE_CASES; k++) begin
      reg_write(ADDR_PACK_TIMEOUT, PACK_WRITE_T0[k]);
      item.length     = PACK_WRITE_LENGTH[k];
      item.user       = 9'(pack_write_dest);
      item.idle       = 0;
      item.error_beat = NO_ERROR;
      item.index      = k;
      u_scoreboard.add(pack_write_dest, pack_write_source, item.length, 1'b0, item.index);
      pack_out_first = -1;
      pack_watch     = 1'b1;
      feed_items.delete();
      feed_ports.delete();
      feed_items.push_back(item);
      feed_ports.push_back(pack_write_source);
      feed_generation++;

      start = cycle;
      do @(posedge clk);
      while (!(s_axis_tvalid[pack_write_source] && s_axis_tready[pack_write_source]) &&
             cycle - start < 10_000);
      first = cycle;
      while (cycle - first < PACK_WRITE_DELAY[k]) @(posedge clk);
      reg_write(ADDR_PACK_TIMEOUT, PACK_WRITE_T1[k]);
      written = cycle;

      while (pack_out_first < 0 && cycle - written < 2000) @(posedge clk);
      $display("pack write: packet %0d of %0d bytes, PACK_TIMEOUT %0d, written to %0d %0d cycles after its first beat, first beat out %0d cycles after the write",
               k, item.length, PACK_WRITE_T0[k], PACK_WRITE_T1[k], written - first,
               (pack_out_first < 0) ? -1 : pack_out_first - written);
      check(pack_out_first < 0 || pack_out_first >= written,
            $sformatf("pack write: packet %0d left input %0d before PACK_TIMEOUT was lowered, at cycle %0d",
                      k, pack_write_source, pack_out_first));
      check(pack_out_first >= 0 && pack_out_first - written <= PACK_WRITE_BOUND,
            $sformatf("pack write: packet %0d not at output %0d within %0d cycles of the write of PACK_TIMEOUT %0d",
                      k, pack_write_dest, PACK_WRITE_BOUND, PACK_WRITE_T1[k]));
      while ((u_scoreboard.expected[pack_write_dest][pack_write_source].size() != 0 ||
              u_scoreboard.in_packet[pack_write_dest][pack_write_source]) && cycle - written < 2000)
        @(posedge clk);
      check(u_scoreboard.expected[pack_write_dest][pack_write_source].size() == 0,
            $sformatf("pack write: packet %0d not delivered", k));
      pack_watch = 1'b0;
      repeat (50) @(posedge clk);
    end
    reg_write(ADDR_PACK_TIMEOUT, (pack_timeout != 0) ? pack_timeout : 64);
    pack_write_done = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Watchdog time written during a pause
  // --------------------------------------------------------------------------
  // The checker follows W(o, c) and the fires of section 13.10 from the ports
  // and checks irq in every cycle, with INT_ENABLE holding WATCHDOG only, and
  // every read of the status registers. The case makes the pauses and
  // requires the fires that the rule gives.
  task automatic pause_class(input int o, input int c, input bit level);
    @(negedge clk);
    if (level) u_pause.force_class(o, c, 1'b1);
    else u_pause.free_class(o, c);
  endtask

  task automatic wait_pause_time(input int o, input int c, input longint slots);
    longint start;
    start = cycle;
    while (u_pfc.wd_count[o][c] < slots && cycle - start < 8 * slots + 100) @(posedge clk);
    check(u_pfc.wd_count[o][c] >= slots,
          $sformatf("watchdog case: pause time of output %0d class %0d did not reach %0d", o, c, slots));
  endtask

  // Status bit of (o, c) and INT_STATUS.WATCHDOG as read, then cleared
  task automatic watchdog_read(input int o, input int c, input bit expected, input string when);
    logic [31:0] data;
    logic [15:0] word;
    word = ADDR_WATCHDOG_STATUS + 16'(4 * (o / 8));
    reg_read(word, data);
    check(data[4 * (o % 8) + c] === expected,
          $sformatf("watchdog case: WATCHDOG_STATUS bit of output %0d class %0d reads %b %s, expected %b",
                    o, c, data[4 * (o % 8) + c], when, expected));
    reg_read(ADDR_INT_STATUS, data);
    check(data[INT_WATCHDOG] === expected,
          $sformatf("watchdog case: INT_STATUS.WATCHDOG reads %b %s, expected %b", data[INT_WATCHDOG],
                    when, expected));
    if (expected) begin
      reg_write(word, 32'd1 << (4 * (o % 8) + c));
      reg_write(ADDR_INT_STATUS, 32'd1 << INT_WATCHDOG);
    end
  endtask

  task automatic watchdog_write_case();
    int     o;
    int     c;
    int     at;
    int     value;
    int     w;
    longint fires;
    longint written;
    longint now;
    int     cases;
    logic [31:0] data;
    repeat (200) @(posedge clk);
    reg_write(ADDR_INT_ENABLE, 32'd1 << INT_WATCHDOG);
    cases = 0;
    if (watchdog_case == "lower") begin
      // A pause of 6 to 12 slots under a watchdog of 40, then 1 to 4 written
      for (int k = 0; k < 28; k++) begin
        o     = 1 + k % (NUM_PORTS - 1);
        c     = k % 4;
        at    = 6 + k % 7;
        value = 1 + (k / 7) % 4;
        reg_write(ADDR_WATCHDOG_SLOTS, 40);
        pause_class(o, c, 1'b1);
        wait_pause_time(o, c, at);
        fires = u_pfc.wd_fires[o][c];
        check(fires == 0 || u_pfc.wd_last_fire[o][c] < u_pfc.ref_cycle - 8 * at - 16,
              $sformatf("watchdog case: output %0d class %0d fired before the write", o, c));
        now = u_pfc.wd_count[o][c];
        reg_write(ADDR_WATCHDOG_SLOTS, value);
        written = u_pfc.ref_cycle;
        // The setup cycle of this read is the second after the write, so it
        // must see the bit that the fire of the first one has set
        reg_read(ADDR_WATCHDOG_STATUS + 16'(4 * (o / 8)), data);
        repeat (4) @(posedge clk);
        check(u_pfc.wd_fires[o][c] == fires + 1,
              $sformatf("watchdog case: the rule gives a fire of output %0d class %0d after the write of %0d with W at %0d",
                        o, c, value, now));
        $display("watchdog case: output %0d class %0d, W %0d, WATCHDOG_SLOTS 40 written to %0d, fire in cycle %0d after the write completed",
                 o, c, now, value, u_pfc.wd_last_fire[o][c] - written);
        watchdog_read(o, c, 1'b1, "after the write");
        wait_pause_time(o, c, u_pfc.wd_count[o][c] + 3);
        check(u_pfc.wd_fires[o][c] == fires + 1,
              $sformatf("watchdog case: output %0d class %0d fired twice in one pause", o, c));
        watchdog_read(o, c, 1'b0, "3 slots after the clear");
        pause_class(o, c, 1'b0);
        repeat (24) @(posedge clk);
        cases++;
      end
    end else if (watchdog_case == "once") begin
      // A fire after w + 1 slots, a clear and a write of w + 6 in the same pause
      for (int k = 0; k < 16; k++) begin
        w = 1 + k % 4;
        o = 2 + k % (NUM_PORTS - 2);
        c = (k / 4) % 4;
        reg_write(ADDR_WATCHDOG_SLOTS, w);
        pause_class(o, c, 1'b1);
        fires = u_pfc.wd_fires[o][c];
        wait_pause_time(o, c, w + 3);
        check(u_pfc.wd_fires[o][c] == fires + 1,
              $sformatf("watchdog case: the rule gives one fire of output %0d class %0d in %0d slots of pause with WATCHDOG_SLOTS %0d",
                        o, c, w + 3, w));
        watchdog_read(o, c, 1'b1, "after the first fire");
        reg_write(ADDR_WATCHDOG_SLOTS, w + 6);
        now = u_pfc.wd_count[o][c];
        wait_pause_time(o, c, now + 12);
        check(u_pfc.wd_fires[o][c] == fires + 1,
              $sformatf("watchdog case: the rule gives no second fire of output %0d class %0d in one pause",
                        o, c));
        watchdog_read(o, c, 1'b0, $sformatf("after %0d more slots with WATCHDOG_SLOTS %0d", 12, w + 6));
        $display("watchdog case: output %0d class %0d, WATCHDOG_SLOTS %0d, fired once, then %0d written at W %0d and W taken to %0d",
                 o, c, w, w + 6, now, u_pfc.wd_count[o][c]);

        // A new pause fires again
        pause_class(o, c, 1'b0);
        repeat (24) @(posedge clk);
        pause_class(o, c, 1'b1);
        wait_pause_time(o, c, w + 8);
        check(u_pfc.wd_fires[o][c] == fires + 2,
              $sformatf("watchdog case: the rule gives a fire of output %0d class %0d in the next pause", o, c));
        watchdog_read(o, c, 1'b1, "in the next pause");
        pause_class(o, c, 1'b0);
        repeat (24) @(posedge clk);
        cases++;
      end
    end else begin
      $fatal(1, "TEST FAILED unknown +watchdog_case=%s", watchdog_case);
    end
    reg_write(ADDR_INT_ENABLE, 32'h0);
    reg_write(ADDR_WATCHDOG_SLOTS, 0);
    $display("watchdog case: %0d pauses, irq compared in %0d cycles, %0d status reads compared",
             cases, u_pfc.wd_irq_checks, u_pfc.wd_read_checks);
    watchdog_case_done = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // End-of-run checks
  // --------------------------------------------------------------------------
  task automatic report_disables();
    longint cuts;
    cuts = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cuts += u_scoreboard.port_cut_packets[p];
      if (u_scoreboard.port_cut_packets[p] + u_scoreboard.source_cut_packets[p] +
          u_scoreboard.port_cut_whole[p] + u_scoreboard.cut_absent(p) != 0)
        $display("disable: port %2d, copies that could be cut at the output: %0d cut, %0d whole, %0d absent; %0d packets of the input cut at some output",
                 p, u_scoreboard.port_cut_packets[p], u_scoreboard.port_cut_whole[p],
                 u_scoreboard.cut_absent(p), u_scoreboard.source_cut_packets[p]);
    end
    $display("disable: %0d packets cut by a termination beat, %0d null cells, %0d waiting enables",
             cuts, null_cells_added, waits_seen);
    if (expect_null) check(null_cells_added != 0, "no grant to a flushed queue was answered by a null cell");
    if (expect_cuts) check(cuts != 0, "no packet was cut by the disable");
    if (expect_wait) check(waits_seen != 0, "no enable was seen waiting for its sequence");
  endtask

  // Class limit of the run, as the register stores the write
  function automatic int held_class_limit();
    int value;
    if (!$value$plusargs("class_limit=%d", value)) return CLASS_LIMIT_RESET;
    if (value[6:0] == 0) return 1;
    return (value[6:0] > CLASS_LIMIT_MAX) ? CLASS_LIMIT_MAX : int'(value[6:0]);
  endfunction

  // Classes that can reach the held output: every class of a multicast packet
  // and the classes of the unicast packets to it
  function automatic int held_classes();
    logic [3:0] seen;
    int         count;
    seen = '0;
    foreach (stim[k])
      if (stim[k].user[8] || stim[k].user[5:0] == hold_port) seen[stim[k].user[7:6]] = 1'b1;
    count = 0;
    for (int c = 0; c < 4; c++) count += seen[c];
    return count;
  endfunction

  // Marking counters: TX_MARKED_PACKETS is the marked packets that started
  // at the output, and RX_MARKED_CELLS at least the marked first cells of
  // the input, both within the model's range
  task automatic check_mark_counters();
    logic [31:0] value[2];
    logic [31:0] again;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int w = 0; w < 2; w++) reg_read(mark_counter_address(p, w), value[w]);
      for (int w = 0; w < 2; w++) begin
        reg_read(mark_counter_address(p, w), again);
        check(again === value[w], $sformatf("%s[%0d] changed on read", mark_counter_name(w), p));
        check(!$isunknown(value[w]) && value[w] >= mark_low[2 * p + w] &&
              value[w] <= mark_high[2 * p + w],
              $sformatf("%s[%0d] reads %0d, expected %0d to %0d", mark_counter_name(w), p, value[w],
                        mark_low[2 * p + w], mark_high[2 * p + w]));
      end
      check(value[TX_MARKED_PACKETS] == 32'(u_scoreboard.port_marked_packets[p]),
            $sformatf("TX_MARKED_PACKETS[%0d] %0d, %0d marked packets seen", p,
                      value[TX_MARKED_PACKETS], u_scoreboard.port_marked_packets[p]));
      check(longint'(value[RX_MARKED_CELLS]) >= u_scoreboard.source_marked_cells[p],
            $sformatf("RX_MARKED_CELLS[%0d] %0d, below the %0d marked first cells seen", p,
                      value[RX_MARKED_CELLS], u_scoreboard.source_marked_cells[p]));
      if (value[RX_MARKED_CELLS] != 0 || value[TX_MARKED_PACKETS] != 0)
        $display("mark: port %2d RX_MARKED_CELLS %0d (%0d marked first cells seen), TX_MARKED_PACKETS %0d",
                 p, value[RX_MARKED_CELLS], u_scoreboard.source_marked_cells[p],
                 value[TX_MARKED_PACKETS]);
    end
  endtask

  // Marked fraction of the packets of every input, and of every flow
  task automatic report_marks();
    longint marked;
    longint total;
    longint least;
    marked = 0;
    total  = 0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      marked += u_scoreboard.source_marked[i];
      total  += u_scoreboard.source_packets[i];
      if (u_scoreboard.source_packets[i] != 0)
        $display("mark: input %2d: %0d of %0d packets marked (%.3f), %0d marked first cells",
                 i, u_scoreboard.source_marked[i], u_scoreboard.source_packets[i],
                 real'(u_scoreboard.source_marked[i]) / real'(u_scoreboard.source_packets[i]),
                 u_scoreboard.source_marked_cells[i]);
      if (!$test$plusargs("mark_flows")) continue;
      for (int o = 0; o < NUM_PORTS; o++) begin
        if (u_scoreboard.flow_packets[i][o] != 0)
          $display("mark: flow %2d to %2d: %0d of %0d packets marked (%.3f)", i, o,
                   u_scoreboard.flow_marked[i][o], u_scoreboard.flow_packets[i][o],
                   real'(u_scoreboard.flow_marked[i][o]) / real'(u_scoreboard.flow_packets[i][o]));
      end
    end
    $display("mark: %0d of %0d packets marked, %0d marked multicast copies, %0d marked packets cut by a termination, %0d packets free to take either mark",
             marked, total, u_scoreboard.marked_mcast_copies, u_scoreboard.marked_cut_packets,
             u_scoreboard.either_packets);
    $display("mark: %0d packets compared with an earlier packet of their first cell, %0d multicast copies with an earlier copy",
             u_scoreboard.cell_checks, u_scoreboard.copy_checks);

    // Runs that aim at packets sharing a cell or at cut packets require them
    if ($value$plusargs("mark_cells_min=%d", least))
      check(u_scoreboard.cell_checks >= least,
            $sformatf("mark: %0d packets compared within a first cell, the run requires %0d",
                      u_scoreboard.cell_checks, least));
    if ($value$plusargs("mark_cuts_min=%d", least))
      check(u_scoreboard.marked_cut_packets >= least,
            $sformatf("mark: %0d marked packets cut by a termination, the run requires %0d",
                      u_scoreboard.marked_cut_packets, least));
  endtask

  task automatic check_counters();
    logic [31:0] value[NUM_COUNTERS];
    int          held_high;
    logic [31:0] again;
    logic [63:0] tx_bytes;
    longint      drops;
    for (int p = 0; p < NUM_PORTS; p++) begin
      // LO before HI, so the HI word returns the holding register of that read
      for (int w = 0; w < NUM_COUNTERS; w++) reg_read(counter_address(p, w), value[w]);
      // A held output without credit still counts TX_NO_CREDIT_SLOTS every slot
      for (int w = 0; w < NUM_COUNTERS; w++) begin
        reg_read(counter_address(p, w), again);
        if (keep_held && p == hold_port && w == TX_NO_CREDIT_SLOTS)
          check(again >= value[w], $sformatf("%s[%0d] fell between reads", counter_name(w), p));
        else check(again === value[w], $sformatf("%s[%0d] changed on read", counter_name(w), p));
      end

      null_read[p] = value[TX_NULL_CELLS];
      buffer_peak[p] = value[BUF_HWM];
      widen_null_range(p);

      // Model values or bounds
      for (int w = 0; w < NUM_COUNTERS; w++) begin
        check(!$isunknown(value[w]) && value[w] >= counter_low[NUM_COUNTERS * p + w] &&
              value[w] <= counter_high[NUM_COUNTERS * p + w],
              (counter_low[NUM_COUNTERS * p + w] == counter_high[NUM_COUNTERS * p + w]) ?
              $sformatf("%s[%0d] reads %0d, expected %0d", counter_name(w), p, value[w],
                        counter_low[NUM_COUNTERS * p + w]) :
              $sformatf("%s[%0d] reads %0d, expected %0d to %0d", counter_name(w), p, value[w],
                        counter_low[NUM_COUNTERS * p + w], counter_high[NUM_COUNTERS * p + w]));
      end

      // Output counters against the traffic seen at the port
      tx_bytes = {value[TX_BYTES_HI], value[TX_BYTES_LO]};
      check(value[TX_PACKETS] == 32'(u_scoreboard.port_good_packets[p]),
            $sformatf("TX_PACKETS[%0d] %0d, %0d seen", p, value[TX_PACKETS],
                      u_scoreboard.port_good_packets[p]));
      check(value[TX_ERRORS] == 32'(u_scoreboard.port_error_packets[p]),
            $sformatf("TX_ERRORS[%0d] %0d, %0d seen", p, value[TX_ERRORS],
                      u_scoreboard.port_error_packets[p]));
      check(value[TX_MCAST_PACKETS] == 32'(u_scoreboard.port_mcast_packets[p]),
            $sformatf("TX_MCAST_PACKETS[%0d] %0d, %0d seen", p, value[TX_MCAST_PACKETS],
                      u_scoreboard.port_mcast_packets[p]));
      check(tx_bytes == 64'(u_scoreboard.port_bytes[p]),
            $sformatf("TX_BYTES[%0d] %0d, %0d seen", p, tx_bytes, u_scoreboard.port_bytes[p]));

      // RX_DROPS is the sum of the four causes
      drops = longint'(value[RX_DROP_DEST]) + value[RX_DROP_FORMAT] + value[RX_DROP_DISABLED] +
              value[RX_DROP_GROUP];
      check(longint'(value[RX_DROPS]) == drops,
            $sformatf("RX_DROPS[%0d] %0d is not the sum %0d of its causes", p, value[RX_DROPS],
                      drops));
      if (measure) check(value[RX_DROPS] == 0, $sformatf("RX_DROPS[%0d] is %0d", p, value[RX_DROPS]));

      // A held output takes each class up to the class limit and holds at
      // most L + K cells of a class (interface specification, sections 13.3
      // and 13.12). A full buffer leaves the output without credit.
      if (hold_cycles != 0 && p == hold_port) begin
        held_high = held_classes() * (held_class_limit() + CLASS_LIMIT_SLACK);
        if (held_high > EGRESS_FIFO_CELLS) held_high = EGRESS_FIFO_CELLS;
        check(value[EGR_FIFO_HWM] >= held_class_limit() && value[EGR_FIFO_HWM] <= held_high,
              $sformatf("EGR_FIFO_HWM[%0d] of the held output is %0d, expected %0d to %0d", p,
                        value[EGR_FIFO_HWM], held_class_limit(), held_high));
        if (value[EGR_FIFO_HWM] == EGRESS_FIFO_CELLS)
          check(value[TX_NO_CREDIT_SLOTS] != 0,
                $sformatf("TX_NO_CREDIT_SLOTS[%0d] of the held output is 0 with its buffer full", p));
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
    check((status[INT_BITS-1:0] & status_must) == status_must &&
          (status[INT_BITS-1:0] & ~(status_must | status_may)) == 0 && status[31:INT_BITS] == 0,
          $sformatf("INT_STATUS %06b, expected %06b (and may %06b)", status[INT_BITS-1:0],
                    status_must, status_may));
    check(irq === 1'b0, "irq high with INT_ENABLE zero");

    // irq follows a change of INT_ENABLE one cycle later
    // Each enable alone raises irq for its own bit only
    for (int b = 0; b < INT_BITS; b++) begin
      reg_write(ADDR_INT_ENABLE, 32'(1 << b));
      sample_irq(irq_before, irq_after);
      check(irq_after === status[b], $sformatf("irq %b with only enable bit %0d and INT_STATUS %06b",
                                               irq_after, b, status[INT_BITS-1:0]));
      reg_write(ADDR_INT_ENABLE, 32'h0);
      @(negedge clk);
      check(irq === 1'b0, "irq high with INT_ENABLE zero");
    end

    // irq follows a change of INT_ENABLE one cycle later
    reg_write(ADDR_INT_ENABLE, 32'((1 << INT_BITS) - 1));
    sample_irq(irq_before, irq_after);
    check(irq_before === 1'b0, "irq changed in the cycle of the INT_ENABLE write");
    check(irq_after === (status[INT_BITS-1:0] != 0),
          $sformatf("irq %b with INT_STATUS %06b enabled", irq_after, status[INT_BITS-1:0]));
    if (status[INT_BITS-1:0] == 0) begin
      reg_write(ADDR_INT_ENABLE, 32'h0);
      return;
    end

    // Writing zeros clears nothing, each one clears its bit
    reg_write(ADDR_INT_STATUS, 32'h0);
    reg_expect(ADDR_INT_STATUS, status, "INT_STATUS after writing zeros");
    for (int b = 0; b < INT_BITS; b++) begin
      if (!status[b]) continue;
      reg_write(ADDR_INT_STATUS, 32'(1 << b));
      status[b] = 1'b0;
      sample_irq(irq_before, irq_after);
      check(irq_before === 1'b1, "irq changed in the cycle of the INT_STATUS write");
      check(irq_after === (status[INT_BITS-1:0] != 0),
            $sformatf("irq %b after clearing bit %0d", irq_after, b));
      reg_expect(ADDR_INT_STATUS, status, $sformatf("INT_STATUS after clearing bit %0d", b));
    end
    reg_write(ADDR_INT_ENABLE, 32'h0);
  endtask

  // Writes with any value or strobe clear a counter, and a write to one word
  // of a 64-bit counter clears both. After the drain a high-water mark loads
  // a level of zero, and BUF_CELLS ignores the write.
  task automatic check_statistics_clear();
    logic [31:0] data;
    bit          error;
    $display("register test: statistics clear");
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int w = 0; w < NUM_COUNTERS; w++) begin
        if (w == RX_BYTES_LO || w == TX_BYTES_HI) continue;
        u_apb.access(1'b1, counter_address(p, w), 32'(p * 4 + w), 4'((p + w) % 16), data, error);
        check(!error, $sformatf("write of %s[%0d] ended with pslverr", counter_name(w), p));
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int w = 0; w < NUM_COUNTERS; w++) begin
        reg_expect(counter_address(p, w), 32'h0, $sformatf("%s[%0d] after clear", counter_name(w), p));
      end
    end
    if (mark_run) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int w = 0; w < 2; w++) begin
          u_apb.access(1'b1, mark_counter_address(p, w), 32'(p * 2 + w + 1), 4'((p + w) % 15 + 1),
                       data, error);
          check(!error, $sformatf("write of %s[%0d] ended with pslverr", mark_counter_name(w), p));
          reg_expect(mark_counter_address(p, w), 32'h0,
                     $sformatf("%s[%0d] after clear", mark_counter_name(w), p));
        end
      end
    end
  endtask

  // A packet to a disabled output is dropped and counted, and sets DISABLED
  task automatic check_disabled_output();
    axis_packet_t item;
    int unsigned  source;
    int unsigned  dest;
    source = 1;
    dest   = 2;
    $display("register test: packet to a disabled output");
    reg_write(ADDR_OUTPUT_ENABLE_LO, PORT_MASK & ~(32'd1 << dest));
    begin
      longint seen;
      output_enable_shadow = build_mask();
      output_enable_shadow[dest] = 1'b0;
      wait_done_bit(1'b1, dest, cycle, 5000, "output 2", seen);
    end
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
    reg_expect(counter_address(source, RX_DROP_DISABLED), 32'd1,
               "RX_DROP_DISABLED after a packet to a disabled output");
    reg_expect(ADDR_INT_STATUS, 32'(1 << INT_DISABLED | 1 << INT_OUTPUT_DONE),
               "INT_STATUS after a packet to a disabled output");
    reg_write(ADDR_INT_STATUS, 32'(1 << INT_DISABLED | 1 << INT_OUTPUT_DONE));
    reg_expect(ADDR_INT_STATUS, 32'h0, "INT_STATUS after clearing DISABLED and OUTPUT_DONE");

    // Enabled again after DONE, the output is active at once and the next packet goes through
    reg_write(ADDR_OUTPUT_ENABLE_LO, PORT_MASK);
    output_enable_shadow[dest] = 1'b1;
    reg_expect(ADDR_OUTPUT_ACTIVE_LO, PORT_MASK, "OUTPUT_ACTIVE_LO after the enable");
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
      // A pause that has taken effect can stop a class for longer than the
      // limit, so the quiet count starts again when it ends
      if (u_scoreboard.packets_delivered != delivered || accepted_beats() != accepted ||
          (out_hold != 0 && !keep_held) || any_pause_active()) begin
        delivered = u_scoreboard.packets_delivered;
        accepted  = accepted_beats();
        quiet     = 0;
      end else begin
        quiet++;
        if (quiet > quiet_limit) begin
          u_scoreboard.print_outstanding();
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
    string       text;
    int          pause_outputs[$];
    int          pause_classes[$];
    logic [NUM_PORTS-1:0] offered;
    logic [NUM_PORTS-1:0] loaded;
    for (int p = 0; p < NUM_PORTS; p++) loaded[p] = driver_busy[p];
    if ($value$plusargs("reset_pause_after=%s", text)) begin
      parse_pairs(text, pause_outputs, pause_classes);
      foreach (pause_outputs[i])
        u_pause.window(pause_outputs[i], pause_classes[i], u_pause.cycle + 1, reset_pause_cycles);
    end
    @(posedge clk);
    rst_n   <= 1'b1;
    in_hold <= '0;
    fork
      begin
        @(negedge clk);
        offered = s_axis_tvalid;
      end
      u_apb.read(mark_run ? ADDR_MARK_QUEUE_LIMITS : pfc_registers ? ADDR_CLASS_LIMIT : ADDR_ID,
                 data, error);
    join
    check(offered === loaded, $sformatf("beats offered after reset %h, expected %h", offered,
                                        loaded));
    if (mark_run)
      check(!error && data === MARK_QUEUE_LIMITS_RESET,
            $sformatf("MARK_QUEUE_LIMITS[0] read from the first cycle after reset returned %h (pslverr %0b)",
                      data, error));
    else if (pfc_registers)
      check(!error && data === CLASS_LIMIT_RESET,
            $sformatf("CLASS_LIMIT read from the first cycle after reset returned %h (pslverr %0b)",
                      data, error));
    else
      check(!error && data === ID_VALUE,
            $sformatf("ID read from the first cycle after reset returned %h (pslverr %0b)", data,
                      error));
  endtask

  // Every marking register and counter reads its reset value after the
  // reset, and the writes of the vectors are then made again. Packets whose
  // first beat was taken before they completed may carry either mark,
  // because their cells can be decided with marking still off.
  task automatic mark_after_reset(input int unsigned packets_before[NUM_PORTS]);
    int unsigned free_before;
    reg_expect(ADDR_MARK_ENABLE, 32'h0, "MARK_ENABLE after reset");
    reg_expect(ADDR_MARK_SEED, MARK_SEED_RESET, "MARK_SEED after reset");
    for (int c = 0; c < 4; c++) begin
      reg_expect(mark_address(ADDR_MARK_QUEUE_LIMITS, c), MARK_QUEUE_LIMITS_RESET,
                 $sformatf("MARK_QUEUE_LIMITS[%0d] after reset", c));
      reg_expect(mark_address(ADDR_MARK_QUEUE_SLOPE, c), MARK_QUEUE_SLOPE_RESET,
                 $sformatf("MARK_QUEUE_SLOPE[%0d] after reset", c));
      reg_expect(mark_address(ADDR_MARK_CLASS_LIMITS, c), MARK_CLASS_LIMITS_RESET,
                 $sformatf("MARK_CLASS_LIMITS[%0d] after reset", c));
      reg_expect(mark_address(ADDR_MARK_CLASS_SLOPE, c), MARK_CLASS_SLOPE_RESET,
                 $sformatf("MARK_CLASS_SLOPE[%0d] after reset", c));
    end
    for (int p = 0; p < NUM_PORTS; p++)
      for (int w = 0; w < 2; w++)
        reg_expect(mark_counter_address(p, w), 32'h0,
                   $sformatf("%s[%0d] after reset", mark_counter_name(w), p));
    foreach (setup_address[i]) reg_write(setup_address[i], setup_data[i]);
    @(negedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      free_before = driver_packets[p] - packets_before[p] + (driver_in_packet[p] ? 1 : 0);
      u_scoreboard.mark_free_before[p] = free_before;
    end

    // The model counts from marking on at slot 0, so its lower bounds fall away
    foreach (mark_low[i]) mark_low[i] = 0;
    $display("reset: marking registers read their reset values and were written again at cycle %0d",
             cycle);
  endtask

  // Planned start of the first multicast packet of any input, with the first
  // idle time dropped as after a reset
  function automatic longint first_multicast_start();
    longint when[NUM_PORTS];
    bit     first[NUM_PORTS];
    longint earliest;
    earliest = 64'h7FFF_FFFF_FFFF_FFFF;
    for (int p = 0; p < NUM_PORTS; p++) begin
      when[p]  = 0;
      first[p] = 1'b1;
    end
    foreach (stim[i]) begin
      if (!first[stim_port[i]]) when[stim_port[i]] += stim[i].idle;
      first[stim_port[i]] = 1'b0;
      if (stim[i].user[8] && when[stim_port[i]] < earliest) earliest = when[stim_port[i]];
      when[stim_port[i]] += beat_count(stim[i].length);
    end
    return earliest;
  endfunction

  // Reset under traffic at a packet in flight, and in the reset cases also
  // during a disable sequence, with a multicast head split over slots, or
  // with a partial cell waiting for its timeout
  task automatic reset_in_traffic();
    bit          mid_packet;
    bit          done_bit;
    longint      released;
    longint      mcast_start;
    axis_packet_t item;
    string       text;
    int          pause_outputs[$];
    int          pause_classes[$];
    int unsigned packets_before_reset[NUM_PORTS];

    if (reset_case == "mcast") begin
      mcast_start = first_multicast_start();
      if (mcast_start < 400)
        $fatal(1, "TEST FAILED the first multicast packet is planned at cycle %0d, before 400",
               mcast_start);
      out_hold[hold_port] = 1'b1;
    end
    start_traffic(INDEX_SHIFT, 1'b0);
    repeat (reset_at) @(posedge clk);
    mid_packet = 1'b0;
    while (!mid_packet) begin
      @(posedge clk);
      if (cycle > 10 * reset_at + 100_000) $fatal(1, "TEST FAILED no packet in flight to reset");
      for (int p = 0; p < NUM_PORTS; p++) mid_packet |= driver_in_packet[p];
    end

    case (reset_case)
      "flush": begin
        // One input and one output disabled, reset before either is DONE
        write_enable(1'b0, reset_input, 1'b0);
        input_off_since[reset_input] = cycle + 2;
        input_off[reset_input]       = 1'b1;
        u_scoreboard.cells_unknown[reset_input] = 1'b1;
        u_scoreboard.demote(reset_input, -1);
        write_enable(1'b1, reset_output, 1'b0);
        u_scoreboard.stop_output(reset_output, cycle + 2);
        u_scoreboard.demote(-1, reset_output);
        read_port_bit(ADDR_INPUT_DONE_LO, reset_input, done_bit);
        check(!done_bit, $sformatf("input %0d DONE before the reset, so no flush was cut",
                                   reset_input));
        read_port_bit(ADDR_OUTPUT_DONE_LO, reset_output, done_bit);
        check(!done_bit, $sformatf("output %0d DONE before the reset, so no flush was cut",
                                   reset_output));
        $display("reset: input %0d and output %0d disabled, both sequences running", reset_input,
                 reset_output);
      end
      "mcast": begin
        while (!u_scoreboard.multicast_split(hold_port)) begin
          @(posedge clk);
          if (cycle > 10 * reset_at + 100_000)
            $fatal(1, "TEST FAILED no multicast packet split at output %0d to reset", hold_port);
        end
        $display("reset: a multicast packet has begun at other outputs and waits for output %0d",
                 hold_port);
      end
      "timeout": begin
        // One short packet leaves a partial cell at its input, far from its timeout
        item.length     = 100;
        item.user       = 9'(reset_dest);
        item.idle       = 0;
        item.error_beat = NO_ERROR;
        item.index      = INDEX_SHIFT + 200;
        feed_items.delete();
        feed_ports.delete();
        feed_items.push_back(item);
        feed_ports.push_back(reset_source);
        first_idle_zero = 1'b0;
        feed_generation++;
        repeat (2) @(posedge clk);
        while (driver_busy[reset_source]) begin
          @(posedge clk);
          if (cycle > 10 * reset_at + 100_000)
            $fatal(1, "TEST FAILED the packet of input %0d was not taken", reset_source);
        end
        repeat (100) @(posedge clk);
        check(driver_packets[reset_source] == 1,
              $sformatf("input %0d did not send its packet", reset_source));
        $display("reset: input %0d holds a partial cell of 100 bytes, PACK_TIMEOUT %0d",
                 reset_source, pack_timeout);
      end
      default: ;
    endcase

    // A pause held across the reset, set up with its enable before traffic
    if ($value$plusargs("reset_pause=%s", text)) begin
      parse_pairs(text, pause_outputs, pause_classes);
      foreach (pause_outputs[i])
        u_pause.window(pause_outputs[i], pause_classes[i], u_pause.cycle + 1, reset_pause_cycles);
      repeat (200) @(posedge clk);
      $display("reset: pause %s raised before the reset for %0d cycles", text, reset_pause_cycles);
    end

    $display("reset: asserted at cycle %0d with %0d packets delivered, %0d outstanding", cycle,
             u_scoreboard.packets_delivered, u_scoreboard.outstanding);
    apply_reset(8);
    u_scoreboard.clear();
    out_hold            = '0;
    input_off           = '0;
    outputs_off         = '0;
    input_enable_shadow  = build_mask();
    output_enable_shadow = build_mask();
    start_traffic(0, 1'b1);
    for (int p = 0; p < NUM_PORTS; p++) packets_before_reset[p] = driver_packets[p];
    if (mark_run) for (int p = 0; p < NUM_PORTS; p++) u_scoreboard.mark_free_before[p] = '1;
    release_reset();
    released = cycle;

    // Enables and thresholds are lost with the reset
    pfc_setup();
    if (mark_run) mark_after_reset(packets_before_reset);

    // The group table is lost with the reset, so it is written again before
    // the first multicast packet can start
    if (reset_case == "mcast") begin
      foreach (setup_address[i]) reg_write(setup_address[i], setup_data[i]);
      check(cycle - released < 300, $sformatf("group table written again only %0d cycles after reset",
                                              cycle - released));
    end
  endtask

  longint      traffic_start;
  longint      window_cycles;
  longint      window_start;
  longint      window_stop;
  real         rate_ratio;
  int unsigned events_applied;

  // --------------------------------------------------------------------------
  // Writes under traffic
  // --------------------------------------------------------------------------
  task automatic apply_events();
    for (int i = 0; i < event_address.size(); i++) begin
      while (cycle < traffic_start + longint'(event_cycle[i])) @(posedge clk);
      $display("event: write %h to %h at cycle %0d, %0d packets delivered", event_data[i],
               event_address[i], cycle, u_scoreboard.packets_delivered);
      reg_write(event_address[i], event_data[i]);
      if (event_address[i] == ADDR_OUTPUT_ENABLE_LO)
        output_enable_shadow[31:0] = event_data[i] & PORT_MASK;
      events_applied++;
    end
  endtask

  // A packet whose group was written under traffic reaches exactly the old or
  // the new fanout, and once a packet of a (source, class) takes the new one
  // every later packet of that queue does too
  task automatic check_optional_fanouts();
    logic [63:0] usable;
    logic [NUM_PORTS-1:0] old_fanout;
    logic [NUM_PORTS-1:0] new_fanout;
    logic [NUM_PORTS-1:0] seen;
    int unsigned group;
    int unsigned key;
    bit          switched[NUM_PORTS][4];
    int unsigned taken_old;
    int unsigned taken_new;

    usable = build_mask() & output_enabled;
    if (keep_held) usable[hold_port] = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) for (int c = 0; c < 4; c++) switched[p][c] = 1'b0;
    taken_old = 0;
    taken_new = 0;
    foreach (stim[i]) begin
      group = stim[i].user[5:0];
      if (!stim[i].user[8] || group_before[group] == group_after[group] || stim[i].error_beat == 0)
        continue;
      old_fanout = NUM_PORTS'(group_before[group] & usable);
      new_fanout = NUM_PORTS'(group_after[group] & usable);
      key    = u_scoreboard.optional_key({1'b1, stim[i].user[7:6], 6'(stim_port[i])}, stim[i].index);
      seen   = u_scoreboard.optional_outputs.exists(key) ? u_scoreboard.optional_outputs[key] : '0;
      if (seen == old_fanout && !switched[stim_port[i]][stim[i].user[7:6]]) begin
        taken_old++;
      end else if (seen == new_fanout) begin
        taken_new++;
        switched[stim_port[i]][stim[i].user[7:6]] = 1'b1;
      end else begin
        check(1'b0, $sformatf("input %0d packet %0d to group %0d reached outputs %h, old fanout %h, new %h%s",
                              stim_port[i], stim[i].index, group, seen, old_fanout, new_fanout,
                              switched[stim_port[i]][stim[i].user[7:6]] ? " after a newer packet" : ""));
      end
    end
    if (taken_old + taken_new != 0)
      $display("group write: %0d packets took the old fanout, %0d the new", taken_old, taken_new);
  endtask

  // --------------------------------------------------------------------------
  // Initial state
  // --------------------------------------------------------------------------
  // The simulator randomizes every variable at time zero, so before the first
  // clock edge the flops behind the output ports must hold a mix of ones and
  // zeros. All zeros or all ones means the run did not start from random
  // state. The signature tells the seeds apart in the logs. A netlist run
  // starts from unknown state instead (+unknown_start), and then the same
  // outputs must be unknown.
  initial begin
    int unsigned ones;
    int unsigned total;
    logic [31:0] signature;
    #1;
    ones      = 0;
    total     = 0;
    signature = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int w = 0; w < 8; w++) begin
        signature = {signature[30:0], signature[31]} ^ m_axis_tdata[p][32*w+:32];
        ones += $countones(m_axis_tdata[p][32*w+:32]);
        total += 32;
      end
      signature = {signature[30:0], signature[31]} ^ m_axis_tkeep[p];
      ones += $countones(m_axis_tkeep[p]);
      total += 32;
    end
    $display("initial state: %0d of %0d output data bits set before the first edge, signature %h",
             ones, total, signature);
    if ($test$plusargs("unknown_start")) begin
      check($isunknown(m_axis_tdata),
            "output data known before the first edge, so the run did not start from unknown state");
    end else begin
      check(!$isunknown(m_axis_tdata) && ones != 0 && ones != total,
            "output data bits are all equal before the first edge, so the state was not randomized");
    end
  end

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

  // Printed beside the rate: each output of an ideal output-queued switch
  // takes the cells of its packets (ceil(L / 240) each) as their bytes arrive
  // on the planned input schedule and sends one cell per slot
  task automatic ideal_egress(input longint start, input longint from, input longint stop,
                              output longint total, output longint per_port[NUM_PORTS]);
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
        if (done > from && done <= stop) per_port[o] += cells[o][k].bytes;
      end
      total += per_port[o];
    end
  endtask

  // Bytes of the planned input schedule, beat by beat, inside [from, stop)
  task automatic offered_in_window(input longint start, input longint from, input longint stop,
                                   output longint total, output longint per_output[NUM_PORTS]);
    longint      when[NUM_PORTS];
    longint      beat_bytes;
    axis_packet_t packet;
    total = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      when[p]       = start;
      per_output[p] = 0;
    end
    foreach (stim[i]) begin
      packet = stim[i];
      when[stim_port[i]] += packet.idle;
      for (int b = 0; b < int'(beat_count(packet.length)); b++) begin
        beat_bytes = (32 * (b + 1) <= int'(packet.length)) ? 32 : packet.length - 32 * b;
        if (when[stim_port[i]] >= from && when[stim_port[i]] < stop) begin
          total += beat_bytes;
          if (!packet.user[8] && packet.user[5:0] < NUM_PORTS)
            per_output[packet.user[5:0]] += beat_bytes;
        end
        when[stim_port[i]]++;
      end
    end
  endtask

  function automatic real gbps(input longint bytes, input longint cycles);
    return 8.0 * real'(bytes) / (real'(cycles) * CYCLE_NS);
  endfunction

  task automatic report_rates();
    longint offered_bytes;
    longint offered_port[NUM_PORTS];
    longint ideal_bytes;
    longint ideal_port[NUM_PORTS];
    longint cycles;
    longint delivered;
    longint delivered_mcast;

    cycles = window_stop - window_start;
    offered_in_window(traffic_start, window_start, window_stop, offered_bytes, offered_port);
    ideal_egress(traffic_start, window_start, window_stop, ideal_bytes, ideal_port);
    delivered       = u_scoreboard.window_bytes;
    delivered_mcast = u_scoreboard.window_mcast_bytes;

    $display("rate: window of %0d cycles (%.1f us) from cycle %0d, %0d after traffic start", cycles,
             real'(cycles) * CYCLE_NS / 1000.0, window_start, window_start - traffic_start);
    $display("rate: offered    %8.2f Gb/s, %7.2f Gb/s per port, %0d bytes",
             gbps(offered_bytes, cycles), gbps(offered_bytes, cycles) / NUM_PORTS, offered_bytes);
    $display("rate: ideal      %8.2f Gb/s, %7.2f Gb/s per port, %0d bytes",
             gbps(ideal_bytes, cycles), gbps(ideal_bytes, cycles) / NUM_PORTS, ideal_bytes);
    $display("rate: delivered  %8.2f Gb/s, %7.2f Gb/s per port, %0d bytes, %0d packets completed",
             gbps(delivered, cycles), gbps(delivered, cycles) / NUM_PORTS, delivered,
             u_scoreboard.window_packets);
    $display("rate: delivered unicast %8.2f Gb/s, multicast %8.2f Gb/s (every copy counted)",
             gbps(delivered - delivered_mcast, cycles), gbps(delivered_mcast, cycles));
    $display("rate: delivered over offered %.4f, over ideal %.4f, all %0d packets done at cycle %0d",
             (offered_bytes == 0) ? 0.0 : real'(delivered) / real'(offered_bytes),
             (ideal_bytes == 0) ? 0.0 : real'(delivered) / real'(ideal_bytes),
             u_scoreboard.packets_delivered, u_scoreboard.last_packet_cycle);
    for (int p = 0; p < NUM_PORTS; p++) begin
      $display("rate: port %2d in %0d bytes, %0d stall cycles; out %0d bytes in the window, offered %0d, ideal %0d",
               p, driver_bytes[p], input_stalls[p], u_scoreboard.window_port_bytes[p],
               offered_port[p], ideal_port[p]);
    end
    rate_ratio = (offered_bytes == 0) ? 0.0 : real'(delivered) / real'(offered_bytes);
  endtask

  // --------------------------------------------------------------------------
  // Priority flow control
  // --------------------------------------------------------------------------
  function automatic void parse_pairs(input string text, output int first[$], output int second[$]);
    string piece;
    int    a;
    int    b;
    int    start;
    first.delete();
    second.delete();
    start = 0;
    for (int k = 0; k <= text.len(); k++) begin
      if (k == text.len() || text[k] == ",") begin
        piece = text.substr(start, k - 1);
        if ($sscanf(piece, "%d:%d", a, b) != 2) $fatal(1, "TEST FAILED cannot read pair '%s'", piece);
        first.push_back(a);
        second.push_back(b);
        start = k + 1;
      end
    end
  endfunction

  // Pause windows OUTPUT:CLASS:START:LENGTH, START counted from traffic start
  // and a LENGTH of 0 for a pause that lasts to the end of traffic
  task automatic schedule_pauses(input longint start);
    string       text;
    string       piece;
    int          output_port;
    int          cls;
    longint      at;
    longint      length;
    int          begin_at;
    logic [63:0] words[$];
    int          fd;
    int unsigned toggle_permille;
    int unsigned toggle_min;
    int unsigned toggle_max;
    logic [63:0] toggle_outputs;
    logic [3:0]  toggle_classes;
    longint      toggle_until;

    // Schedule of the vectors, when the set has one
    fd = $fopen({vec_dir, "/pause.hex"}, "r");
    if (fd != 0) begin
      $fclose(fd);
      read_words({vec_dir, "/pause.hex"}, words);
      foreach (words[i]) begin
        if (words[i][39:32] >= NUM_PORTS || words[i][63:44] != 0)
          $fatal(1, "TEST FAILED pause.hex entry %0d malformed: %h", i, words[i]);
        u_pause.schedule(words[i][39:32], start + longint'(words[i][31:0]), words[i][43:40]);
      end
      $display("pfc: %0d pause changes from the vectors", words.size());
    end

    if ($value$plusargs("pause=%s", text)) begin
      begin_at = 0;
      for (int k = 0; k <= text.len(); k++) begin
        if (k == text.len() || text[k] == ",") begin
          piece = text.substr(begin_at, k - 1);
          if ($sscanf(piece, "%d:%d:%d:%d", output_port, cls, at, length) != 4 ||
              output_port >= NUM_PORTS || cls > 3)
            $fatal(1, "TEST FAILED +pause entry '%s' is not OUTPUT:CLASS:START:LENGTH", piece);
          u_pause.window(output_port, cls, start + at, length);
          $display("pfc: output %0d class %0d paused from cycle %0d for %0d cycles", output_port,
                   cls, start + at, length);
          begin_at = k + 1;
        end
      end
    end

    toggle_permille = 0;
    void'($value$plusargs("pause_toggle=%d", toggle_permille));
    if (toggle_permille != 0) begin
      toggle_min     = 8;
      toggle_max     = 2000;
      toggle_outputs = build_mask();
      toggle_classes = 4'hF;
      toggle_until   = 0;
      void'($value$plusargs("pause_toggle_min=%d", toggle_min));
      void'($value$plusargs("pause_toggle_max=%d", toggle_max));
      void'($value$plusargs("pause_toggle_outputs=%h", toggle_outputs));
      void'($value$plusargs("pause_toggle_classes=%h", toggle_classes));
      void'($value$plusargs("pause_toggle_until=%d", toggle_until));
      if (toggle_until == 0) toggle_until = window_cycles;
      u_pause.configure_toggle(toggle_permille, toggle_min, toggle_max, NUM_PORTS'(toggle_outputs),
                               toggle_classes, start, start + toggle_until, seed);
      $display("pfc: random pause toggling on outputs %h classes %b, %0d per mille, %0d to %0d cycles, until cycle %0d",
               NUM_PORTS'(toggle_outputs), toggle_classes, toggle_permille, toggle_min, toggle_max,
               start + toggle_until);
    end
  endtask

  // Pause enables, class limit, thresholds and watchdog of the run
  task automatic pfc_setup();
    logic [63:0] enable;
    int          value;
    if ($value$plusargs("pause_enable=%h", enable)) begin
      reg_write(ADDR_PAUSE_ENABLE_LO, enable[31:0]);
      if (NUM_PORTS > 32) reg_write(ADDR_PAUSE_ENABLE_HI, enable[63:32]);
    end
    if ($value$plusargs("class_limit=%d", value)) reg_write(ADDR_CLASS_LIMIT, value);
    if ($value$plusargs("xoff_threshold=%d", value))
      for (int c = 0; c < 4; c++) reg_write(ADDR_XOFF_THRESHOLD + 16'(8 * c), value);
    if ($value$plusargs("xon_threshold=%d", value))
      for (int c = 0; c < 4; c++) reg_write(ADDR_XON_THRESHOLD + 16'(8 * c), value);
    if (watchdog_slots >= 0) reg_write(ADDR_WATCHDOG_SLOTS, watchdog_slots);
  endtask

  // Reset values, write masks and the clamp of the class limit, the
  // read-only status words, and the two statistics per port
  task automatic pfc_register_test();
    logic [31:0] data;
    bit          error;
    $display("register test: priority flow control");
    reg_expect(ADDR_CLASS_LIMIT, CLASS_LIMIT_RESET, "CLASS_LIMIT after reset");
    reg_write(ADDR_CLASS_LIMIT, 32'hFFFF_FFFF);
    reg_expect(ADDR_CLASS_LIMIT, CLASS_LIMIT_MAX, "CLASS_LIMIT after writing ones");
    reg_write(ADDR_CLASS_LIMIT, CLASS_LIMIT_MAX + 1);
    reg_expect(ADDR_CLASS_LIMIT, CLASS_LIMIT_MAX, "CLASS_LIMIT after writing the maximum plus one");
    reg_write(ADDR_CLASS_LIMIT, 32'h7F);
    reg_expect(ADDR_CLASS_LIMIT, CLASS_LIMIT_MAX, "CLASS_LIMIT after writing 0x7F");
    reg_write(ADDR_CLASS_LIMIT, 0);
    reg_expect(ADDR_CLASS_LIMIT, 1, "CLASS_LIMIT after writing 0");
    reg_write(ADDR_CLASS_LIMIT, 32'h80);
    reg_expect(ADDR_CLASS_LIMIT, 1, "CLASS_LIMIT after writing 0x80");
    reg_write(ADDR_CLASS_LIMIT, 32'hFFFF_FF91);
    reg_expect(ADDR_CLASS_LIMIT, CLASS_LIMIT_MAX, "CLASS_LIMIT after writing 0xFFFFFF91");
    reg_write(ADDR_CLASS_LIMIT, 5);
    reg_expect(ADDR_CLASS_LIMIT, 5, "CLASS_LIMIT after writing 5");
    reg_write(ADDR_CLASS_LIMIT, CLASS_LIMIT_RESET);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int w = 0; w < 2; w++) begin
        reg_expect(ADDR_PFC_STATISTICS + 16'(8 * p + 4 * w), 32'h0,
                   $sformatf("%s[%0d] after reset", w ? "RX_XOFF_SLOTS" : "TX_PAUSED_SLOTS", p));
      end
    end
    for (int p = 0; p < NUM_PORTS; p += NUM_PORTS - 1) begin
      for (int w = 0; w < 2; w++) begin
        u_apb.write(ADDR_PFC_STATISTICS + 16'(8 * p + 4 * w), 32'hFFFF_FFFF, error);
        check(!error, $sformatf("write of the statistics word %h ended with pslverr",
                                ADDR_PFC_STATISTICS + 16'(8 * p + 4 * w)));
        reg_expect(ADDR_PFC_STATISTICS + 16'(8 * p + 4 * w), 32'h0, "statistics word after a write");
      end
    end
  endtask

  // Status words against the port levels around the read
  task automatic poll_status();
    longint      period;
    logic [31:0] data;
    logic [31:0] seen[4];
    period = 0;
    void'($value$plusargs("status_poll=%d", period));
    if (period == 0) return;
    // The paused bit trails the port by two cycles and the XOFF level leads
    // it by one, so the read may show the port two cycles before or after
    while (!pauses_stop) begin
      repeat (period) @(posedge clk);
      for (int w = 0; w < (NUM_PORTS + 7) / 8; w++) begin
        for (int kind = 0; kind < 2; kind++) begin
          seen[0] = kind ? xoff_word(w) : paused_word(w);
          repeat (2) @(posedge clk);
          seen[1] = kind ? xoff_word(w) : paused_word(w);
          reg_read((kind ? ADDR_XOFF_STATUS : ADDR_PAUSE_STATUS) + 16'(4 * w), data);
          seen[2] = kind ? xoff_word(w) : paused_word(w);
          repeat (2) @(posedge clk);
          seen[3] = kind ? xoff_word(w) : paused_word(w);
          check(data === seen[0] || data === seen[1] || data === seen[2] || data === seen[3],
                $sformatf("%s[%0d] reads %h, the ports show %h, %h, %h and %h around the read",
                          kind ? "XOFF_STATUS" : "PAUSE_STATUS", w, data, seen[0], seen[1], seen[2],
                          seen[3]));
        end
      end
      status_polls++;
    end
  endtask

  function automatic logic [31:0] paused_word(input int w);
    logic [31:0] word;
    word = '0;
    for (int q = 0; q < 8 && 8 * w + q < NUM_PORTS; q++)
      for (int c = 0; c < 4; c++) word[4*q+c] = u_pfc.active[8*w+q][c];
    return word;
  endfunction

  function automatic logic [31:0] xoff_word(input int w);
    logic [31:0] word;
    word = '0;
    for (int q = 0; q < 8 && 8 * w + q < NUM_PORTS; q++) word[4*q+:4] = pfc_xoff[8*w+q];
    return word;
  endfunction

  // A class that becomes free with packets of its own still due at the output
  // must send again within resume_limit cycles
  function automatic bit class_due(input int o, input int c);
    for (int t = 0; t < 512; t++) begin
      if (t[7:6] != c) continue;
      if (u_scoreboard.in_packet[o][t]) return 1'b1;
      foreach (u_scoreboard.expected[o][t][k])
        if (!u_scoreboard.expected[o][t][k].optional && !u_scoreboard.expected[o][t][k].cut)
          return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && resume_limit > 0) begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int c = 0; c < 4; c++) begin
          if (u_pfc.released_at[o][c] >= 0 && cycle - u_pfc.released_at[o][c] == resume_limit &&
              m_axis_tready[o] && out_hold[o] == 1'b0 && class_due(o, c)) begin
            check(1'b0, $sformatf("pfc: out %0d class %0d: no beat %0d cycles after its pause ended, packets still due",
                                  o, c, resume_limit));
          end
        end
      end
    end
  end

  // XOFF of an inactive input is low
  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rst_n && input_off[p] && cycle > input_off_since[p] + XOFF_FALL_CYCLES &&
          pfc_xoff[p] !== 4'h0) begin
        tb_errors++;
        if (tb_errors < 20) $error("input %0d: XOFF %b while the input is inactive", p, pfc_xoff[p]);
      end
    end
  end

  // Bytes of the planned input schedule per input, output and class in [from, stop)
  task automatic planned_class_bytes(input longint start, input longint from, input longint stop,
                                     output longint planned[NUM_PORTS][NUM_PORTS][4]);
    longint      when[NUM_PORTS];
    longint      beat_bytes;
    axis_packet_t packet;
    for (int i = 0; i < NUM_PORTS; i++) begin
      when[i] = start;
      for (int o = 0; o < NUM_PORTS; o++) for (int c = 0; c < 4; c++) planned[i][o][c] = 0;
    end
    foreach (stim[k]) begin
      packet = stim[k];
      when[stim_port[k]] += packet.idle;
      for (int b = 0; b < int'(beat_count(packet.length)); b++) begin
        beat_bytes = (32 * (b + 1) <= int'(packet.length)) ? 32 : packet.length - 32 * b;
        if (when[stim_port[k]] >= from && when[stim_port[k]] < stop && !packet.user[8] &&
            packet.user[5:0] < NUM_PORTS && packet.error_beat == NO_ERROR)
          planned[stim_port[k]][packet.user[5:0]][packet.user[7:6]] += beat_bytes;
        when[stim_port[k]]++;
      end
    end
  endtask

  // Multicast bytes of the planned input schedule per output and class in
  // [from, stop), each packet counted at every output of its group
  task automatic planned_mcast_bytes(input longint start, input longint from, input longint stop,
                                     output longint planned[NUM_PORTS][4]);
    longint      when[NUM_PORTS];
    longint      beat_bytes;
    logic [63:0] fanout;
    axis_packet_t packet;
    for (int i = 0; i < NUM_PORTS; i++) when[i] = start;
    for (int o = 0; o < NUM_PORTS; o++) for (int c = 0; c < 4; c++) planned[o][c] = 0;
    foreach (stim[k]) begin
      packet = stim[k];
      fanout = group_before[packet.user[5:0]] & build_mask();
      when[stim_port[k]] += packet.idle;
      for (int b = 0; b < int'(beat_count(packet.length)); b++) begin
        beat_bytes = (32 * (b + 1) <= int'(packet.length)) ? 32 : packet.length - 32 * b;
        if (when[stim_port[k]] >= from && when[stim_port[k]] < stop && packet.user[8] &&
            packet.error_beat == NO_ERROR) begin
          for (int o = 0; o < NUM_PORTS; o++)
            if (fanout[o]) planned[o][packet.user[7:6]] += beat_bytes;
        end
        when[stim_port[k]]++;
      end
    end
  endtask

  // Delivered against offered per output and class, per flow, and per class
  // over every output. Offered is the planned schedule, which a source that
  // honours XOFF keeps for the classes that run, and the bytes taken at the
  // inputs are printed beside it.
  task automatic check_class_rates();
    string  text;
    int     first[$];
    int     second[$];
    longint planned[NUM_PORTS][NUM_PORTS][4];
    longint planned_mcast[NUM_PORTS][4];
    logic [63:0] fanout;
    logic [3:0] classes;
    longint offered_plan;
    longint offered_taken;
    longint delivered;
    longint cycles;
    logic [3:0] other;

    cycles   = u_pfc.window_end - u_pfc.window_start;
    planned_class_bytes(traffic_start, u_pfc.window_start, u_pfc.window_end, planned);
    $display("pfc rate: window of %0d cycles from cycle %0d", cycles, u_pfc.window_start);

    if ($value$plusargs("rate_class=%s", text)) begin
      parse_pairs(text, first, second);
      foreach (first[k]) begin
        offered_plan  = 0;
        offered_taken = 0;
        for (int i = 0; i < NUM_PORTS; i++) begin
          offered_plan  += planned[i][first[k]][second[k]];
          offered_taken += u_pfc.in_class_bytes[i][first[k]][second[k]];
        end
        delivered = u_pfc.out_class_bytes[first[k]][second[k]];
        rate_line($sformatf("out %0d class %0d", first[k], second[k]), delivered, offered_plan,
                  offered_taken, cycles);
      end
    end
    if ($value$plusargs("rate_flow=%s", text)) begin
      parse_pairs(text, first, second);
      foreach (first[k]) begin
        offered_plan = 0;
        for (int c = 0; c < 4; c++) offered_plan += planned[first[k]][second[k]][c];
        offered_taken = u_pfc.in_flow_bytes[first[k]][second[k]];
        delivered     = u_pfc.flow_bytes[first[k]][second[k]];
        rate_line($sformatf("flow %0d to %0d", first[k], second[k]), delivered, offered_plan,
                  offered_taken, cycles);
      end
    end
    if ($value$plusargs("rate_other=%h", other)) begin
      for (int c = 0; c < 4; c++) begin
        if (other[c]) continue;
        offered_plan  = 0;
        offered_taken = 0;
        delivered     = 0;
        for (int o = 0; o < NUM_PORTS; o++) begin
          delivered += u_pfc.out_class_bytes[o][c];
          for (int i = 0; i < NUM_PORTS; i++) begin
            offered_plan  += planned[i][o][c];
            offered_taken += u_pfc.in_class_bytes[i][o][c];
          end
        end
        if (offered_plan + offered_taken == 0) continue;
        rate_line($sformatf("class %0d at every output", c), delivered, offered_plan, offered_taken,
                  cycles);
      end
    end
    // Multicast copies per output over a set of classes, OUT:CLASSES with
    // CLASSES a mask, against every packet of those classes whose group
    // holds the output
    if ($value$plusargs("rate_mcast=%s", text)) begin
      planned_mcast_bytes(traffic_start, u_pfc.window_start, u_pfc.window_end, planned_mcast);
      parse_pairs(text, first, second);
      foreach (first[k]) begin
        classes       = 4'(second[k]);
        offered_plan  = 0;
        offered_taken = 0;
        delivered     = 0;
        for (int c = 0; c < 4; c++) begin
          if (!classes[c]) continue;
          offered_plan += planned_mcast[first[k]][c];
          delivered    += u_pfc.out_mcast_class_bytes[first[k]][c];
          for (int g = 0; g < NUM_GROUPS; g++) begin
            fanout = group_before[g] & build_mask();
            if (!fanout[first[k]]) continue;
            for (int i = 0; i < NUM_PORTS; i++) offered_taken += u_pfc.in_mcast_bytes[i][g][c];
          end
        end
        rate_line($sformatf("out %0d multicast %b", first[k], classes), delivered, offered_plan,
                  offered_taken, cycles);
      end
    end
  endtask

  task automatic rate_line(input string name, input longint delivered, input longint offered,
                           input longint taken, input longint cycles);
    real ratio;
    ratio = (offered == 0) ? 0.0 : real'(delivered) / real'(offered);
    $display("pfc rate: %-22s delivered %7.2f Gb/s, offered %7.2f Gb/s (%7.2f Gb/s taken at the inputs), ratio %.4f",
             name, gbps(delivered, cycles), gbps(offered, cycles), gbps(taken, cycles), ratio);
    check(offered != 0, $sformatf("pfc rate: nothing offered for %s in the window", name));
    check(ratio >= 0.99, $sformatf("MEASURE MISS: %s egress %.4f of offered, below 0.99", name, ratio));
  endtask

  // XOFF per input and class, the classes that had to rise, and the inputs
  // whose tready had to stay high
  task automatic check_xoff();
    logic [3:0] required;
    logic [3:0] seen;
    seen = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int c = 0; c < 4; c++) begin
        if (u_pfc.xoff_rises[i][c] != 0) begin
          seen[c] = 1'b1;
          $display("pfc: input %2d class %0d: XOFF rose %0d times, high %0d cycles", i, c,
                   u_pfc.xoff_rises[i][c], u_pfc.xoff_cycles[i][c]);
        end
      end
      if (honour_xoff[i])
        $display("pfc: input %2d source waited %0d cycles for XOFF and sent %0d packets past a stopped class",
                 i, driver_xoff_waits[i], driver_xoff_passes[i]);
    end
    if (u_pfc.congestion_rises != 0)
      $display("pfc: %0d XOFF rises outside the predicted classes and inputs, each with the class able to hold its threshold",
               u_pfc.congestion_rises);
    if ($value$plusargs("xoff_require=%h", required))
      check((seen & required) == required,
            $sformatf("pfc: XOFF rose for classes %b, the run requires %b", seen, required));
    // A head of the watched class waits at each named input: its XOFF must
    // rise, and multicast copies of the other classes of the input must
    // leave while it is high
    if (u_pfc.beside_inputs != 0) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (!u_pfc.beside_inputs[i]) continue;
        $display("pfc: input %2d: %0d multicast copies of classes other than %0d, %0d of them while XOFF of class %0d was high (%0d cycles)",
                 i, u_pfc.beside_copies[i], u_pfc.beside_class, u_pfc.beside_held_copies[i],
                 u_pfc.beside_class, u_pfc.xoff_cycles[i][u_pfc.beside_class]);
        check(u_pfc.xoff_rises[i][u_pfc.beside_class] != 0,
              $sformatf("pfc: input %0d: XOFF of class %0d never rose, so no head of the class was seen waiting",
                        i, u_pfc.beside_class));
        check(u_pfc.beside_held_copies[i] >= beside_copies_min,
              $sformatf("pfc: input %0d: %0d multicast copies of other classes left while XOFF of class %0d was high, the run requires %0d",
                        i, u_pfc.beside_held_copies[i], u_pfc.beside_class, beside_copies_min));
      end
    end
    // Sources that honour XOFF never fill the buffer of their input, so
    // tready never stops them for it (interface specification, section 13.9)
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (!u_pfc.ready_inputs[i]) continue;
      $display("pfc: input %2d: tready low under %0d beats, longest %0d cycles, BUF_HWM %0d",
               i, u_pfc.ready_low[i], u_pfc.ready_low_longest[i], buffer_peak[i]);
      check(buffer_peak[i] < NUM_CELLS,
            $sformatf("pfc: input %0d filled its buffer (BUF_HWM %0d) with a source that honours XOFF",
                      i, buffer_peak[i]));
    end
  endtask

  // Pause effect, null cells, statistics and watchdog at the end of a run
  task automatic check_pause_results();
    logic [31:0] data;
    logic [31:0] again;
    logic [31:0] must_word;
    logic [31:0] may_word;
    longint      rises;
    longint      low;
    longint      high;
    longint      longest;

    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int c = 0; c < 4; c++) begin
        if (u_pfc.activations[o][c] != 0)
          $display("pfc: out %2d class %0d: paused %0d times, longest %0d cycles, last paused beat %0d cycles in",
                   o, c, u_pfc.activations[o][c], u_pfc.longest_active[o][c], u_pfc.last_late[o][c]);
      end
    end
    $display("pfc: %0d beats of a paused class after its pause took effect, latest %0d cycles in with tready high (bound %0d); %0d termination beats",
             u_pfc.paused_beats, u_pfc.worst_late, u_pfc.pause_bound, u_pfc.termination_beats);

    for (int o = 0; o < NUM_PORTS; o++) begin
      rises = 0;
      for (int c = 0; c < 4; c++) rises += u_pfc.activations[o][c];
      if (null_read[o] != 0 || rises != 0)
        $display("pfc: TX_NULL_CELLS[%0d] %0d at the end, %0d pauses took effect", o, null_read[o], rises);
    end
    if ($test$plusargs("null_require")) begin
      rises = 0;
      for (int o = 0; o < NUM_PORTS; o++) rises += null_read[o];
      check(rises != 0, "pfc: no null cell at any output, so none met a cell read");
    end

    // Slots with any class paused or any XOFF high, within one slot per edge
    if (pfc_registers) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int w = 0; w < 2; w++) begin
          reg_read(ADDR_PFC_STATISTICS + 16'(8 * p + 4 * w), data);
          reg_read(ADDR_PFC_STATISTICS + 16'(8 * p + 4 * w), again);
          check(data === again, $sformatf("%s[%0d] changed on read",
                                          w ? "RX_XOFF_SLOTS" : "TX_PAUSED_SLOTS", p));
          longest = w ? u_pfc.any_xoff_cycles[p] : u_pfc.any_paused_cycles[p];
          rises   = w ? u_pfc.any_xoff_rises[p] : u_pfc.any_paused_rises[p];
          low     = longest / 8 - rises - 1;
          high    = (longest + 7) / 8 + rises + 1;
          check(!$isunknown(data) && longint'(data) >= low && longint'(data) <= high,
                $sformatf("%s[%0d] reads %0d, expected %0d to %0d from %0d cycles in %0d stretches",
                          w ? "RX_XOFF_SLOTS" : "TX_PAUSED_SLOTS", p, data, (low < 0) ? 0 : low, high,
                          longest, rises));
        end
      end
    end

    // Watchdog status from the longest unbroken pause of each class
    if (watchdog_slots > 0) begin
      for (int w = 0; w < (NUM_PORTS + 7) / 8; w++) begin
        must_word = '0;
        may_word  = '0;
        for (int q = 0; q < 8 && 8 * w + q < NUM_PORTS; q++) begin
          for (int c = 0; c < 4; c++) begin
            longest = u_pfc.longest_active[8*w+q][c];
            if (longest >= 8 * (longint'(watchdog_slots) + 3)) must_word[4*q+c] = 1'b1;
            if (longest > 8 * (longint'(watchdog_slots) - 2)) may_word[4*q+c] = 1'b1;
          end
        end
        reg_read(ADDR_WATCHDOG_STATUS + 16'(4 * w), data);
        check((data & must_word) == must_word && (data & ~may_word) == 0,
              $sformatf("WATCHDOG_STATUS[%0d] reads %h, expected %h (and may %h)", w, data,
                        must_word, may_word));
        if (data != 0) begin
          reg_write(ADDR_WATCHDOG_STATUS + 16'(4 * w), 32'h0);
          reg_expect(ADDR_WATCHDOG_STATUS + 16'(4 * w), data, "WATCHDOG_STATUS after writing zeros");
          reg_write(ADDR_WATCHDOG_STATUS + 16'(4 * w), data);
          reg_expect(ADDR_WATCHDOG_STATUS + 16'(4 * w), 32'h0, "WATCHDOG_STATUS after writing its ones");
        end
        if (must_word != 0) status_must[INT_WATCHDOG] = 1'b1;
        if (may_word != 0) status_may[INT_WATCHDOG] = 1'b1;
      end
    end
  endtask

  // Checker settings, made after time zero so that its own initial values
  // are in place
  task automatic pfc_checker_setup();
    logic [3:0]  allow;
    logic [63:0] inputs;
    string       text;
    int          cls;
    u_pfc.pause_bound = PAUSE_BOUND_CYCLES;
    u_pfc.beats_limit = PAUSED_BEATS_MAX;
    if ($value$plusargs("xoff_allow=%h", allow)) begin
      u_pfc.check_xoff = 1'b1;
      u_pfc.xoff_allow = allow;
    end
    if ($value$plusargs("xoff_allow_inputs=%h", inputs)) u_pfc.xoff_any_inputs = NUM_PORTS'(inputs);
    u_pfc.xoff_congestion = $test$plusargs("xoff_congestion");
    if ($value$plusargs("xoff_ref=%h", inputs)) u_pfc.ref_inputs = NUM_PORTS'(inputs);
    void'($value$plusargs("xoff_ref_steady=%d", u_pfc.ref_steady));
    u_pfc.watchdog_ref = $test$plusargs("watchdog_ref") || $test$plusargs("watchdog_case");
    if ($value$plusargs("tready_high=%h", inputs)) u_pfc.ready_inputs = NUM_PORTS'(inputs);
    if ($value$plusargs("mcast_beside=%s", text)) begin
      if ($sscanf(text, "%h:%d:%d", inputs, cls, beside_copies_min) != 3 || cls < 0 || cls > 3 ||
          beside_copies_min < 1)
        $fatal(1, "TEST FAILED cannot read +mcast_beside=%s", text);
      u_pfc.beside_inputs = NUM_PORTS'(inputs);
      u_pfc.beside_class  = cls;
    end
  endtask

  // Vector sets without a pause schedule bound TX_NULL_CELLS as if no class
  // were ever blocked. +null_range=pauses adds two null cells for every pause
  // that took effect at the output, which holds while the sinks keep tready
  // high, and +null_range=open lifts the bound where the class limit can
  // block classes as well.
  function automatic void widen_null_range(input int p);
    string  mode;
    longint rises;
    longint high;
    if (!$value$plusargs("null_range=%s", mode)) return;
    rises = 0;
    for (int c = 0; c < 4; c++) rises += u_pfc.activations[p][c];
    // Saturates, as the model gives no bound where the class limit can block
    high = longint'(counter_high[NUM_COUNTERS * p + TX_NULL_CELLS]) + NULL_CELLS_PER_RISE * rises;
    if (mode == "pauses")
      counter_high[NUM_COUNTERS * p + TX_NULL_CELLS] = (high > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(high);
    else if (mode == "open")
      counter_high[NUM_COUNTERS * p + TX_NULL_CELLS] = 32'hFFFF_FFFF;
    else
      $fatal(1, "TEST FAILED unknown +null_range=%s", mode);
  endfunction

  // Null cells while pauses run: two per rise of a blocked bit at most, and
  // with sinks that keep tready high only pauses raise blocked bits, unless
  // the run allows more
  task automatic check_null_cells(input longint at);
    logic [31:0] data;
    longint      rises;
    while (cycle < at) @(posedge clk);
    for (int o = 0; o < NUM_PORTS; o++) begin
      rises = 0;
      for (int c = 0; c < 4; c++) rises += u_pfc.activations[o][c];
      reg_read(counter_address(o, TX_NULL_CELLS), data);
      check(longint'(data) <= NULL_CELLS_PER_RISE * rises + null_extra,
            $sformatf("pfc: TX_NULL_CELLS[%0d] reads %0d at cycle %0d after %0d pauses, at most %0d allowed",
                      o, data, cycle, rises, NULL_CELLS_PER_RISE * rises + null_extra));
      if (data != 0 || rises != 0)
        $display("pfc: TX_NULL_CELLS[%0d] %0d at cycle %0d after %0d pauses", o, data, cycle, rises);
    end
  endtask

  // The pause of a disable run lasts past DONE
  function automatic bit any_pause_active();
    for (int o = 0; o < NUM_PORTS; o++)
      for (int c = 0; c < 4; c++) if (u_pfc.active[o][c]) return 1'b1;
    return 1'b0;
  endfunction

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
    events_applied  = 0;
    input_off       = '0;
    null_cells_added = 0;
    waits_seen      = 0;
    sequences_done  = 0;
    timeout_latency = -1;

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
    keep_held        = $test$plusargs("keep_held");
    expect_null      = $test$plusargs("expect_null");
    expect_cuts      = $test$plusargs("expect_cuts");
    expect_wait      = $test$plusargs("expect_wait");
    discard_output   = -1;
    void'($value$plusargs("discard_output=%d", discard_output));
    if (discard_output >= NUM_PORTS)
      $fatal(1, "TEST FAILED +discard_output=%0d is not an output of the build", discard_output);
    timeout_source   = -1;
    timeout_dest     = -1;
    pack_timeout     = 0;
    void'($value$plusargs("timeout_source=%d", timeout_source));
    void'($value$plusargs("timeout_dest=%d", timeout_dest));
    void'($value$plusargs("pack_timeout=%d", pack_timeout));
    pack_write_source  = -1;
    pack_write_dest    = -1;
    pack_write_done    = 1'b0;
    pack_watch         = 1'b0;
    pack_out_first     = -1;
    watchdog_case      = "";
    watchdog_case_done = 1'b0;
    if ($value$plusargs("pack_write=%s", pack_write_text) &&
        ($sscanf(pack_write_text, "%d:%d", pack_write_source, pack_write_dest) != 2 ||
         pack_write_source < 0 || pack_write_source >= NUM_PORTS || pack_write_dest < 0 ||
         pack_write_dest >= NUM_PORTS || pack_write_source == pack_write_dest))
      $fatal(1, "TEST FAILED +pack_write takes SOURCE:DEST of the build");

    if ((timeout_source >= 0) != (timeout_dest >= 0) || timeout_source >= NUM_PORTS ||
        timeout_dest >= NUM_PORTS || (timeout_source >= 0 && pack_timeout == 0))
      $fatal(1, "TEST FAILED the timeout case needs +timeout_source, +timeout_dest and +pack_timeout");
    pause_permille   = 0;
    pause_max        = 1;
    long_stall_gap   = 0;
    long_stall_max   = 2;
    pauses_stop      = 1'b0;
    reset_case       = "plain";
    reset_input      = -1;
    reset_output     = -1;
    reset_source     = -1;
    reset_dest       = -1;
    outputs_off      = '0;
    void'($value$plusargs("pause_permille=%d", pause_permille));
    void'($value$plusargs("pause_max=%d", pause_max));
    void'($value$plusargs("long_stall_gap=%d", long_stall_gap));
    void'($value$plusargs("long_stall_max=%d", long_stall_max));
    void'($value$plusargs("reset_case=%s", reset_case));
    void'($value$plusargs("reset_input=%d", reset_input));
    void'($value$plusargs("reset_output=%d", reset_output));
    void'($value$plusargs("reset_source=%d", reset_source));
    void'($value$plusargs("reset_dest=%d", reset_dest));
    strict_cuts      = $test$plusargs("strict_cuts");
    pfc_registers    = $test$plusargs("pfc");
    mark_run         = $test$plusargs("mark");
    mark_reference   = $test$plusargs("mark_ref");
    if (mark_reference && !mark_run) $fatal(1, "TEST FAILED +mark_ref needs +mark");
`ifdef MPS_GATE_LEVEL
    if (mark_reference) $fatal(1, "TEST FAILED +mark_ref needs the RTL of the top");
`endif
    int_enable_mask  = pfc_registers ? 32'h7F : 32'h3F;
    honour_xoff   = '0;
    // One cycle inside the latest first beat that the specification allows
    xoff_response = XOFF_RESPONSE_LIMIT - 2;
    resume_limit  = 0;
    null_check_at = -1;
    null_extra    = 0;
    watchdog_slots = -1;
    class_warmup  = 0;
    class_window  = 0;
    status_polls  = 0;
    reset_pause_cycles = 3000;
    void'($value$plusargs("reset_pause_cycles=%d", reset_pause_cycles));
    void'($value$plusargs("honour_xoff=%h", honour_xoff));
    void'($value$plusargs("xoff_response=%d", xoff_response));
    void'($value$plusargs("resume_limit=%d", resume_limit));
    void'($value$plusargs("null_check_at=%d", null_check_at));
    void'($value$plusargs("null_extra=%d", null_extra));
    void'($value$plusargs("watchdog_slots=%d", watchdog_slots));
    void'($value$plusargs("watchdog_case=%s", watchdog_case));
    if (watchdog_case != "" && watchdog_slots >= 0)
      $fatal(1, "TEST FAILED +watchdog_case writes WATCHDOG_SLOTS itself, so it takes no +watchdog_slots");
    void'($value$plusargs("class_warmup=%d", class_warmup));
    void'($value$plusargs("class_window=%d", class_window));
    done_in_pause = $test$plusargs("done_in_pause");
    keep_schedule = $test$plusargs("keep_schedule");
    if (long_stall_max < 2) long_stall_max = 2;
    if (reset_case != "plain" && reset_case != "flush" && reset_case != "mcast" &&
        reset_case != "timeout")
      $fatal(1, "TEST FAILED unknown +reset_case=%s", reset_case);
    if (reset_case != "plain" && reset_at == 0)
      $fatal(1, "TEST FAILED +reset_case needs +reset_at");
    if (reset_case == "flush" && (reset_input < 0 || reset_input >= NUM_PORTS ||
                                  reset_output < 0 || reset_output >= NUM_PORTS))
      $fatal(1, "TEST FAILED the flush reset needs +reset_input and +reset_output");
    if (reset_case == "mcast" && (hold_port < 0 || hold_cycles != 0))
      $fatal(1, "TEST FAILED the multicast reset needs +hold_port and no +hold_cycles");
    if (reset_case == "timeout" && (reset_source < 0 || reset_source >= NUM_PORTS ||
                                    reset_dest < 0 || reset_dest >= NUM_PORTS || pack_timeout < 1000))
      $fatal(1, "TEST FAILED the timeout reset needs +reset_source, +reset_dest and +pack_timeout of 1000 or more");
    warmup_cycles    = 0;
    measure_cycles   = 0;
    void'($value$plusargs("warmup=%d", warmup_cycles));
    void'($value$plusargs("window=%d", measure_cycles));
    if (vec_dir == "") $fatal(1, "TEST FAILED no +vec=DIR given");
    if (measure && measure_cycles == 0) $fatal(1, "TEST FAILED +measure needs +window=CYCLES");
    if (test_name != "traffic" && test_name != "regs")
      $fatal(1, "TEST FAILED unknown +test=%s", test_name);
    $display("run: test %s, vectors %s, seed %0d, ready %0d%%, gaps %0d%%, hold %0d cycles, reset at %0d",
             test_name, vec_dir, seed, ready_percent, gap_percent, hold_cycles, reset_at);

    load_vectors();
    if (reset_case == "timeout") begin
      foreach (stim_port[i]) begin
        if (stim_port[i] == reset_source)
          $fatal(1, "TEST FAILED input %0d of the timeout reset also sends vectors", reset_source);
      end
    end
    config_generation++;

    // Output held low for the backpressure run: the busiest output unless named
    for (int p = 0; p < NUM_PORTS; p++) count[p] = 0;
    foreach (expect_port[i]) count[expect_port[i]]++;
    busiest = 0;
    for (int p = 1; p < NUM_PORTS; p++) if (count[p] > count[busiest]) busiest = p;
    if (hold_port < 0) hold_port = busiest;
    if (keep_held && (hold_port < 0 || hold_cycles == 0))
      $fatal(1, "TEST FAILED +keep_held needs +hold_port and +hold_cycles");
    if (hold_cycles != 0) out_hold[hold_port] = 1'b1;

    // Power-on reset
    #1;
    rst_n = 1'b0;
    u_mark_ref.enabled = mark_reference;
    pfc_checker_setup();
    repeat (4) @(posedge clk);
    in_flush = '0;
    repeat (16) @(posedge clk);
    rst_n   <= 1'b1;
    in_hold <= '0;
    repeat (4) @(posedge clk);

    if (test_name == "regs") register_test();
    foreach (setup_address[i]) reg_write(setup_address[i], setup_data[i]);
    if (pack_timeout != 0) reg_write(ADDR_PACK_TIMEOUT, pack_timeout);
    pfc_setup();
    if (reset_at != 0 && setup_address.size() != 0 && reset_case != "mcast" && !mark_run)
      $fatal(1, "TEST FAILED the reset run takes vectors without register writes");

    // Traffic cut by a reset, then the whole set again
    if (reset_at != 0) begin
      reset_in_traffic();
    end else begin
      start_traffic(0, 1'b0);
    end
    traffic_start = cycle;
    if (event_address.size() != 0) fork apply_events(); join_none
    if (disable_at.size() != 0) fork run_disables(); join_none
    if (timeout_source >= 0) fork timeout_error_case(); join_none
    if (pack_write_source >= 0) fork pack_write_case(); join_none
    if (watchdog_case != "") fork watchdog_write_case(); join_none

    // Measurement window: the time the inputs need without backpressure, or
    // for the rate a steady-state stretch that ends while traffic still runs
    window_cycles = 1;
    for (int p = 0; p < NUM_PORTS; p++) if (driver_planned[p] > window_cycles) window_cycles = driver_planned[p];
    window_start = traffic_start;
    window_stop  = traffic_start + window_cycles;
    if (measure_cycles != 0) begin
      window_start = traffic_start + warmup_cycles;
      window_stop  = window_start + measure_cycles;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (traffic_start + driver_planned[p] < window_stop)
          $fatal(1, "TEST FAILED input %0d ends its traffic inside the measurement window", p);
      end
    end
    u_scoreboard.window_start = window_start;
    u_scoreboard.window_end   = window_stop;

    // Pauses, XOFF and per-class windows
    schedule_pauses(traffic_start);
    u_pfc.ready_from = traffic_start;
    if (class_window != 0) begin
      u_pfc.window_start = traffic_start + class_warmup;
      u_pfc.window_end   = traffic_start + class_warmup + class_window;
    end
    if (pfc_registers) fork poll_status(); join_none
    if (null_check_at >= 0) fork check_null_cells(traffic_start + null_check_at); join_none
    fork
      begin
        wait_idle(64'h7FFF_FFFF_FFFF);
        u_pause.release_all();
        $display("pfc: inputs idle at cycle %0d, every pause released", cycle);
      end
    join_none

    // Held output
    if (hold_cycles != 0 && !keep_held) begin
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
    while (events_applied != event_address.size()) @(posedge clk);
    while (sequences_done != disable_at.size()) @(posedge clk);
    if (timeout_source >= 0) while (timeout_latency < 0) @(posedge clk);
    if (pack_write_source >= 0) while (!pack_write_done) @(posedge clk);
    if (watchdog_case != "") while (!watchdog_case_done) @(posedge clk);
    wait_done(idle_timeout);
    pauses_stop = 1'b1;
    repeat (drain_cycles) @(posedge clk);
    $display("traffic: %0d of %0d packets delivered at cycle %0d", u_scoreboard.packets_delivered,
             u_scoreboard.packets_expected, cycle);
    u_scoreboard.report_missing();
    check_optional_fanouts();
    if (disable_at.size() != 0) report_disables();

    if (measure || envelope) report_rates();
    check_counters();
    if (mark_run) begin
      report_marks();
      check_mark_counters();
    end
    if (mark_reference) begin
      u_mark_ref.report();
      check(u_mark_ref.lanes_compared != 0, "mark reference: no lane cell compared");
    end
    check_pause_results();
    check_xoff();
    if (u_pfc.ref_inputs != 0) u_pfc.xoff_reference_report();
    check_interrupt_status();
    if (check_interrupts) check(status_must != 0, "run expects interrupts but the vectors hold no error");
    check_port_state();

    if (test_name == "regs") begin
      check_statistics_clear();
      check_disabled_output();
      u_scoreboard.report_missing();
    end

    // The rate is judged last, so a miss never hides a correctness failure
    if (class_window != 0) check_class_rates();
    if (measure) begin
      check(rate_ratio >= 0.99, $sformatf("MEASURE MISS: egress %.4f of offered, below 0.99",
                                          rate_ratio));
    end

    // Result
    total_errors = tb_errors + u_scoreboard.errors + u_apb.errors + u_pfc.errors + u_mark_ref.errors;
    for (int i = 0; i < 2 * NUM_PORTS; i++) total_errors += monitor_errors[i];
    if (total_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED %0d errors", total_errors);
    end
  end

endmodule
