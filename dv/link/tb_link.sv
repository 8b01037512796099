// ============================================================================
// tb_link.sv : two cell link ends joined by a faulty channel
// ============================================================================

module tb_link;
  import mps_link_tb_pkg::*;

  parameter int REPLAY_CELLS = 128;
  parameter int RX_CREDITS   = 128;

  localparam int A = 0;
  localparam int B = 1;

  // Cause of the last restart, as the cover module takes it
  localparam int CAUSE_RESET   = 1;
  localparam int CAUSE_DISABLE = 2;
  localparam int CAUSE_RX_UP   = 3;
  localparam int CAUSE_PEER    = 4;

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n[2];

  always #5 clk = !clk;

  always @(posedge clk) now <= now + 1;

  // --------------------------------------------------------------------------
  // Link ends
  // --------------------------------------------------------------------------
  logic              cell_in_valid[2];
  logic              cell_in_ready[2];
  logic              cell_in_sop[2];
  logic [DATA_W-1:0] cell_in_data[2];
  logic              cell_out_valid[2];
  logic              cell_out_ready[2];
  logic              cell_out_sop[2];
  logic [DATA_W-1:0] cell_out_data[2];
  logic              phy_tx_valid[2];
  logic              phy_tx_ready[2];
  logic              phy_tx_start[2];
  logic [DATA_W-1:0] phy_tx_data[2];
  logic [SIDE_W-1:0] phy_tx_side[2];
  logic              phy_rx_valid[2];
  logic              phy_rx_start[2];
  logic [DATA_W-1:0] phy_rx_data[2];
  logic [SIDE_W-1:0] phy_rx_side[2];
  logic              phy_rx_up[2];
  logic              psel[2];
  logic              penable[2];
  logic              pwrite[2];
  logic [11:0]       paddr[2];
  logic [31:0]       pwdata[2];
  logic [3:0]        pstrb[2];
  logic [2:0]        pprot[2];
  logic [31:0]       prdata[2];
  logic              pready[2];
  logic              pslverr[2];
  logic              irq[2];

  mps_link #(
    .REPLAY_CELLS (REPLAY_CELLS),
    .RX_CREDITS   (RX_CREDITS)
  ) link_a (
    .clk            (clk),
    .rst_n          (rst_n[A]),
    .cell_in_valid  (cell_in_valid[A]),
    .cell_in_ready  (cell_in_ready[A]),
    .cell_in_sop    (cell_in_sop[A]),
    .cell_in_data   (cell_in_data[A]),
    .cell_out_valid (cell_out_valid[A]),
    .cell_out_ready (cell_out_ready[A]),
    .cell_out_sop   (cell_out_sop[A]),
    .cell_out_data  (cell_out_data[A]),
    .phy_tx_valid   (phy_tx_valid[A]),
    .phy_tx_ready   (phy_tx_ready[A]),
    .phy_tx_start   (phy_tx_start[A]),
    .phy_tx_data    (phy_tx_data[A]),
    .phy_tx_side    (phy_tx_side[A]),
    .phy_rx_valid   (phy_rx_valid[A]),
    .phy_rx_start   (phy_rx_start[A]),
    .phy_rx_data    (phy_rx_data[A]),
    .phy_rx_side    (phy_rx_side[A]),
    .phy_rx_up      (phy_rx_up[A]),
    .psel           (psel[A]),
    .penable        (penable[A]),
    .pwrite         (pwrite[A]),
    .paddr          (paddr[A]),
    .pwdata         (pwdata[A]),
    .pstrb          (pstrb[A]),
    .pprot          (pprot[A]),
    .prdata         (prdata[A]),
    .pready         (pready[A]),
    .pslverr        (pslverr[A]),
    .irq            (irq[A])
  );

  mps_link #(
    .REPLAY_CELLS (REPLAY_CELLS),
    .RX_CREDITS   (RX_CREDITS)
  ) link_b (
    .clk            (clk),
    .rst_n          (rst_n[B]),
    .cell_in_valid  (cell_in_valid[B]),
    .cell_in_ready  (cell_in_ready[B]),
    .cell_in_sop    (cell_in_sop[B]),
    .cell_in_data   (cell_in_data[B]),
    .cell_out_valid (cell_out_valid[B]),
    .cell_out_ready (cell_out_ready[B]),
    .cell_out_sop   (cell_out_sop[B]),
    .cell_out_data  (cell_out_data[B]),
    .phy_tx_valid   (phy_tx_valid[B]),
    .phy_tx_ready   (phy_tx_ready[B]),
    .phy_tx_start   (phy_tx_start[B]),
    .phy_tx_data    (phy_tx_data[B]),
    .phy_tx_side    (phy_tx_side[B]),
    .phy_rx_valid   (phy_rx_valid[B]),
    .phy_rx_start   (phy_rx_start[B]),
    .phy_rx_data    (phy_rx_data[B]),
    .phy_rx_side    (phy_rx_side[B]),
    .phy_rx_up      (phy_rx_up[B]),
    .psel           (psel[B]),
    .penable        (penable[B]),
    .pwrite         (pwrite[B]),
    .paddr          (paddr[B]),
    .pwdata         (pwdata[B]),
    .pstrb          (pstrb[B]),
    .pprot          (pprot[B]),
    .prdata         (prdata[B]),
    .pready         (pready[B]),
    .pslverr        (pslverr[B]),
    .irq            (irq[B])
  );

  // --------------------------------------------------------------------------
  // Channels
  // --------------------------------------------------------------------------
  logic       fault_event[2];
  logic [1:0] fault_kind[2];
  logic       fault_nak[2];
  logic [2:0] fault_action[2];
  logic       good_event[2];
  header_t    good_header[2];
  logic       commit_event[2];
  logic       nak_event[2];
  logic       replay_event[2];
  logic       init_event[2];
  logic       up_event[2];
  logic       frame_event[2];
  header_t    frame_header[2];

  mps_link_channel #(
    .NAME       ("A to B"),
    .STREAM     (0),
    .RX_CREDITS (RX_CREDITS)
  ) chan_ab (
    .clk          (clk),
    .tx_rst_n     (rst_n[A]),
    .rx_rst_n     (rst_n[B]),
    .tx_valid     (phy_tx_valid[A]),
    .tx_ready     (phy_tx_ready[A]),
    .tx_start     (phy_tx_start[A]),
    .tx_data      (phy_tx_data[A]),
    .tx_side      (phy_tx_side[A]),
    .rx_valid     (phy_rx_valid[B]),
    .rx_start     (phy_rx_start[B]),
    .rx_data      (phy_rx_data[B]),
    .rx_side      (phy_rx_side[B]),
    .rx_up        (phy_rx_up[B]),
    .fault_event  (fault_event[0]),
    .fault_kind   (fault_kind[0]),
    .fault_nak    (fault_nak[0]),
    .fault_action (fault_action[0]),
    .good_event   (good_event[0]),
    .good_header  (good_header[0]),
    .commit_event (commit_event[0]),
    .nak_event    (nak_event[0]),
    .replay_event (replay_event[0]),
    .init_event   (init_event[0]),
    .up_event     (up_event[0]),
    .frame_event  (frame_event[0]),
    .frame_header (frame_header[0]),
    .rx_init      (init_event[1])
  );

  mps_link_channel #(
    .NAME       ("B to A"),
    .STREAM     (1),
    .RX_CREDITS (RX_CREDITS)
  ) chan_ba (
    .clk          (clk),
    .tx_rst_n     (rst_n[B]),
    .rx_rst_n     (rst_n[A]),
    .tx_valid     (phy_tx_valid[B]),
    .tx_ready     (phy_tx_ready[B]),
    .tx_start     (phy_tx_start[B]),
    .tx_data      (phy_tx_data[B]),
    .tx_side      (phy_tx_side[B]),
    .rx_valid     (phy_rx_valid[A]),
    .rx_start     (phy_rx_start[A]),
    .rx_data      (phy_rx_data[A]),
    .rx_side      (phy_rx_side[A]),
    .rx_up        (phy_rx_up[A]),
    .fault_event  (fault_event[1]),
    .fault_kind   (fault_kind[1]),
    .fault_nak    (fault_nak[1]),
    .fault_action (fault_action[1]),
    .good_event   (good_event[1]),
    .good_header  (good_header[1]),
    .commit_event (commit_event[1]),
    .nak_event    (nak_event[1]),
    .replay_event (replay_event[1]),
    .init_event   (init_event[1]),
    .up_event     (up_event[1]),
    .frame_event  (frame_event[1]),
    .frame_header (frame_header[1]),
    .rx_init      (init_event[0])
  );

  // --------------------------------------------------------------------------
  // Cell sources, sinks and scoreboards
  // --------------------------------------------------------------------------
  // Stream 0 runs from A to B, stream 1 from B to A
  mps_link_source #(.STREAM(0)) source_a (
    .clk   (clk),
    .rst_n (rst_n[A]),
    .valid (cell_in_valid[A]),
    .ready (cell_in_ready[A]),
    .sop   (cell_in_sop[A]),
    .data  (cell_in_data[A])
  );

  mps_link_source #(.STREAM(1)) source_b (
    .clk   (clk),
    .rst_n (rst_n[B]),
    .valid (cell_in_valid[B]),
    .ready (cell_in_ready[B]),
    .sop   (cell_in_sop[B]),
    .data  (cell_in_data[B])
  );

  mps_link_sink sink_a (
    .clk   (clk),
    .ready (cell_out_ready[A])
  );

  mps_link_sink sink_b (
    .clk   (clk),
    .ready (cell_out_ready[B])
  );

  mps_link_scoreboard #(.STREAM(1)) board_a (
    .clk   (clk),
    .rst_n (rst_n[A]),
    .valid (cell_out_valid[A]),
    .ready (cell_out_ready[A]),
    .sop   (cell_out_sop[A]),
    .data  (cell_out_data[A])
  );

  mps_link_scoreboard #(.STREAM(0)) board_b (
    .clk   (clk),
    .rst_n (rst_n[B]),
    .valid (cell_out_valid[B]),
    .ready (cell_out_ready[B]),
    .sop   (cell_out_sop[B]),
    .data  (cell_out_data[B])
  );

  // --------------------------------------------------------------------------
  // Frame choice models, A's transmitter and B's
  // --------------------------------------------------------------------------
  mps_link_replay_model #(.NAME("A")) model_a (
    .clk       (clk),
    .tx_event  (frame_event[0]),
    .tx_header (frame_header[0]),
    .rx_event  (good_event[1]),
    .rx_header (good_header[1])
  );

  mps_link_replay_model #(.NAME("B")) model_b (
    .clk       (clk),
    .tx_event  (frame_event[1]),
    .tx_header (frame_header[1]),
    .rx_event  (good_event[0]),
    .rx_header (good_header[0])
  );

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  int restart_cause[2] = '{default: 0};
  int held[2];
  int timer_expiries_seen = 0;
  int delivered_base[2] = '{default: 0};
  int commits_base[2] = '{default: 0};

  logic [9:0] commit_seq[2];

  assign commit_seq[0] = good_header[0].seq;
  assign commit_seq[1] = good_header[1].seq;

  // Cells committed by an end and not yet taken by its core
  always_comb begin
    held[A] = (chan_ba.commits - commits_base[A]) - (int'(board_a.delivered) - delivered_base[A]);
    held[B] = (chan_ab.commits - commits_base[B]) - (int'(board_b.delivered) - delivered_base[B]);
  end

  mps_link_cover #(
    .RX_CREDITS (RX_CREDITS)
  ) cover_points (
    .clk            (clk),
    .fault_event    ({fault_event[1], fault_event[0]}),
    .fault_kind     (fault_kind),
    .fault_nak      ({fault_nak[1], fault_nak[0]}),
    .fault_action   (fault_action),
    .nak_event      ({nak_event[1], nak_event[0]}),
    .replay_event   ({replay_event[1], replay_event[0]}),
    .commit_event   ({commit_event[1], commit_event[0]}),
    .commit_seq     (commit_seq),
    .up_event       ({up_event[1], up_event[0]}),
    .good_nak       ({good_event[0] && good_header[0].kind != KIND_INIT && good_header[0].nak,
                      good_event[1] && good_header[1].kind != KIND_INIT && good_header[1].nak}),
    .cell_in_taken  ({cell_in_valid[B] && cell_in_ready[B], cell_in_valid[A] && cell_in_ready[A]}),
    .cell_out_valid ({cell_out_valid[B], cell_out_valid[A]}),
    .cell_out_ready ({cell_out_ready[B], cell_out_ready[A]}),
    .held           (held),
    .restart_cause  (restart_cause),
    .timer_expiries (timer_expiries_seen)
  );

  // --------------------------------------------------------------------------
  // End-to-end properties of the proof, as assertions, one per direction
  // --------------------------------------------------------------------------
  // They hold only where the proof's assumptions do: no disable, restart or
  // loss of rx_up that takes an end out of ACTIVE, and sop on every beat 0.
  // Runs that break them pass +e2e_off, which holds the checkers in reset.
  logic e2e_on;

  initial e2e_on = !$test$plusargs("e2e_off");

  mps_link_e2e_chk #(
    .REPLAY_CELLS(REPLAY_CELLS),
    .RX_CREDITS  (RX_CREDITS)
  ) e2e_ab (
    .clk           (clk),
    .tx_rst_n      (rst_n[A] && e2e_on),
    .rx_rst_n      (rst_n[B] && e2e_on),
    .cell_in_valid (cell_in_valid[A]),
    .cell_in_ready (cell_in_ready[A]),
    .cell_in_sop   (cell_in_sop[A]),
    .cell_in_data  (cell_in_data[A]),
    .phy_tx_valid  (phy_tx_valid[A]),
    .phy_tx_ready  (phy_tx_ready[A]),
    .phy_tx_start  (phy_tx_start[A]),
    .phy_tx_data   (phy_tx_data[A]),
    .phy_tx_side   (phy_tx_side[A]),
    .cell_out_valid(cell_out_valid[B]),
    .cell_out_ready(cell_out_ready[B]),
    .cell_out_sop  (cell_out_sop[B]),
    .cell_out_data (cell_out_data[B])
  );

  mps_link_e2e_chk #(
    .REPLAY_CELLS(REPLAY_CELLS),
    .RX_CREDITS  (RX_CREDITS)
  ) e2e_ba (
    .clk           (clk),
    .tx_rst_n      (rst_n[B] && e2e_on),
    .rx_rst_n      (rst_n[A] && e2e_on),
    .cell_in_valid (cell_in_valid[B]),
    .cell_in_ready (cell_in_ready[B]),
    .cell_in_sop   (cell_in_sop[B]),
    .cell_in_data  (cell_in_data[B]),
    .phy_tx_valid  (phy_tx_valid[B]),
    .phy_tx_ready  (phy_tx_ready[B]),
    .phy_tx_start  (phy_tx_start[B]),
    .phy_tx_data   (phy_tx_data[B]),
    .phy_tx_side   (phy_tx_side[B]),
    .cell_out_valid(cell_out_valid[A]),
    .cell_out_ready(cell_out_ready[A]),
    .cell_out_sop  (cell_out_sop[A]),
    .cell_out_data (cell_out_data[A])
  );

  // --------------------------------------------------------------------------
  // Run settings
  // --------------------------------------------------------------------------
  int unsigned seed                   = 1;
  string       scenario               = "none";
  int          cells                  = 2000;
  int          cells_ab               = -1;
  int          cells_ba               = -1;
  int          delay                  = 0;
  int          phy_ready              = 100;
  int          gap                    = 0;
  int          out_ready              = 100;
  int          stall_rate             = 0;
  int          stall_max              = 2000;
  int          corrupt_rate           = 0;
  int          drop_beat_rate         = 0;
  int          drop_frame_rate        = 0;
  int          flip_rate              = 0;
  int          blip_rate              = 0;
  int          replay_timer           = -1;
  int          retry_limit            = -1;
  int          loss_time              = -1;
  int          rate_check             = 0;
  int          holdoff_write          = 0;
  int          latency_check          = 0;
  int          goodput_min            = 0;  // per cent
  int          watchdog               = 30000;
  longint      max_cycles             = 2_000_000;

  int          errors                 = 0;
  bit          exact                  = 1'b1;  // no restart: counters compared exactly
  int          restarts[2]            = '{default: 0};
  int          resets[2]              = '{default: 0};
  int          lost_allowance[2]      = '{default: 0};  // by stream
  bit          lost_exact[2]          = '{default: 1'b0};
  int          expect_expiries[2]     = '{-1, -1};
  int          expect_link_resets[2]  = '{-1, -1};
  bit          expect_retry           = 1'b0;
  longint      traffic_start          = 0;
  longint      fault_cycle            = 0;
  bit          quiet                  = 1'b0;
  int          up_losses              = 0;
  longint      release_cycle[2]       = '{default: 0};
  bit          expect_cell[2]         = '{default: 1'b0};
  int          cut_cells[2]           = '{default: 0};

  // Counters read at the end, and before each reset of an end
  logic [31:0] counter[2][NUM_COUNTERS];
  longint      discarded_before_reset[2] = '{default: 0};
  logic [31:0] status[2];
  logic [31:0] int_status[2];

  function automatic void fail(input string text);
    errors++;
    if (errors <= 40) $display("ERROR [%0d] %s", now, text);
  endfunction

  // --------------------------------------------------------------------------
  // APB
  // --------------------------------------------------------------------------
  bit apb_busy[2] = '{default: 1'b0};

  initial begin
    for (int e = 0; e < 2; e++) begin
      psel[e]    = 1'b0;
      penable[e] = 1'b0;
      pwrite[e]  = 1'b0;
      paddr[e]   = '0;
      pwdata[e]  = '0;
      pstrb[e]   = '0;
      pprot[e]   = '0;
      rst_n[e]   = 1'b0;
    end
  end

  // Requests change at the falling edge and responses are sampled two time
  // units before the rising edge. The caller is at a falling edge when
  // now_edge is set, which lets an access start together with a reset release.
  task automatic apb_access(input int e, input bit write, input logic [11:0] address,
                            input logic [31:0] wdata, output logic [31:0] rdata,
                            output bit error, output int waits, input bit now_edge = 1'b0,
                            input logic [3:0] strobe = 4'hF);
    while (apb_busy[e]) @(negedge clk);
    apb_busy[e] = 1'b1;
    if (!now_edge) @(negedge clk);
    psel[e]    = 1'b1;
    penable[e] = 1'b0;
    pwrite[e]  = write;
    paddr[e]   = address;
    pwdata[e]  = write ? wdata : 32'h0;
    pstrb[e]   = write ? strobe : 4'h0;
    pprot[e]   = 3'(address[4:2]);
    @(negedge clk);
    penable[e] = 1'b1;
    waits = 0;
    forever begin
      #3;
      if (pready[e] === 1'b1) break;
      waits++;
      if (waits > 50) begin
        fail($sformatf("apb %s: no pready at 0x%03h", e == A ? "A" : "B", address));
        break;
      end
      @(negedge clk);
    end
    rdata = prdata[e];
    error = pslverr[e] === 1'b1;
    if (!write && $isunknown(rdata)) fail($sformatf("apb: unknown read data at 0x%03h", address));
    @(negedge clk);
    psel[e]    = 1'b0;
    penable[e] = 1'b0;
    apb_busy[e] = 1'b0;
  endtask

  task automatic reg_write(input int e, input logic [11:0] address, input logic [31:0] value);
    logic [31:0] unused;
    bit          error;
    int          waits;
    apb_access(e, 1'b1, address, value, unused, error, waits);
    if (error) fail($sformatf("pslverr on write to 0x%03h", address));
    if (waits != 0) fail($sformatf("%0d wait states on write to 0x%03h", waits, address));
  endtask

  task automatic reg_read(input int e, input logic [11:0] address, output logic [31:0] value);
    bit error;
    int waits;
    apb_access(e, 1'b0, address, 32'h0, value, error, waits);
    if (error) fail($sformatf("pslverr on read of 0x%03h", address));
    if (waits != 0) fail($sformatf("%0d wait states on read of 0x%03h", waits, address));
  endtask

  task automatic expect_read(input int e, input logic [11:0] address, input logic [31:0] want,
                             input string what);
    logic [31:0] value;
    reg_read(e, address, value);
    if (value !== want)
      fail($sformatf("end %s %s read 0x%08h, expected 0x%08h", e == A ? "A" : "B", what, value,
                     want));
  endtask

  task automatic read_state(input int e, output int state);
    logic [31:0] value;
    reg_read(e, REG_STATUS, value);
    state = int'(value[1:0]);
  endtask

  task automatic read_counters(input int e);
    for (int i = 0; i < NUM_COUNTERS; i++) reg_read(e, REG_COUNTERS + 12'(4 * i), counter[e][i]);
    reg_read(e, REG_STATUS, status[e]);
    reg_read(e, REG_INT_STATUS, int_status[e]);
  endtask

  // --------------------------------------------------------------------------
  // Reset and set-up
  // --------------------------------------------------------------------------
  // Unmapped and read-only accesses complete with pslverr
  task automatic check_registers(input int e);
    logic [31:0] value;
    bit          error;
    int          waits;
    expect_read(e, REG_CONTROL, 32'h1, "CONTROL");
    expect_read(e, REG_REPLAY_TIMER, 32'd2048, "REPLAY_TIMER");
    expect_read(e, REG_RETRY_LIMIT, 32'd8, "RETRY_LIMIT");
    expect_read(e, REG_LOSS_TIME, 32'd1024, "LOSS_TIME");
    expect_read(e, REG_HOLDOFF, 32'd4096, "HOLDOFF");
    expect_read(e, REG_INT_STATUS, 32'h0, "INT_STATUS");
    expect_read(e, REG_INT_ENABLE, 32'h0, "INT_ENABLE");
    expect_read(e, REG_PARAMS, {6'h0, 10'(REPLAY_CELLS), 6'h0, 10'(RX_CREDITS)}, "PARAMS");
    for (int i = 0; i < NUM_COUNTERS; i++)
      expect_read(e, REG_COUNTERS + 12'(4 * i), 32'h0, COUNTER_NAME[i]);
    reg_read(e, REG_STATUS, value);
    if (value[1:0] != 2'(STATE_DOWN) || value[3] !== 1'b0)
      fail($sformatf("STATUS 0x%02h after reset, expected DOWN with epoch 0", value));
    apb_access(e, 1'b0, 12'h0FC, 32'h0, value, error, waits);
    if (!error || value !== 32'h0) fail("unmapped read: no pslverr or data not 0");
    apb_access(e, 1'b1, REG_PARAMS, 32'hFFFF_FFFF, value, error, waits);
    if (!error) fail("write to PARAMS: no pslverr");
    expect_read(e, REG_PARAMS, {6'h0, 10'(REPLAY_CELLS), 6'h0, 10'(RX_CREDITS)}, "PARAMS after write");

    // Byte strobes
    apb_access(e, 1'b1, REG_REPLAY_TIMER, 32'hFFFF_FF34, value, error, waits, 1'b0, 4'b0001);
    expect_read(e, REG_REPLAY_TIMER, 32'h0000_0834, "REPLAY_TIMER after a write of byte 0");
    reg_write(e, REG_REPLAY_TIMER, 32'd2048);
  endtask

  task automatic program_end(input int e);
    reg_write(e, REG_INT_ENABLE, 32'hF);
    if (replay_timer >= 0) reg_write(e, REG_REPLAY_TIMER, replay_timer);
    if (retry_limit >= 0) reg_write(e, REG_RETRY_LIMIT, retry_limit);
    if (loss_time >= 0) reg_write(e, REG_LOSS_TIME, loss_time);
  endtask

  // Ports stay quiet in reset, and an access starts in the first cycle after
  // the release
  task automatic reset_end(input int e, input int cycles);
    logic [31:0] value;
    bit          error;
    int          waits;
    if (now > 0) begin
      @(negedge clk);
      rst_n[e] = 1'b0;
      resets[e]++;
    end
    repeat (2) @(negedge clk);
    for (int i = 0; i < cycles; i++) begin
      if (phy_tx_valid[e] !== 1'b0 || cell_in_ready[e] !== 1'b0 || cell_out_valid[e] !== 1'b0)
        fail($sformatf("end %s: port active in reset", e == A ? "A" : "B"));
      if (pready[e] === 1'b1 && psel[e]) fail("pready high in reset");
      @(negedge clk);
    end
    rst_n[e] = 1'b1;
    release_cycle[e] = now;
    apb_access(e, 1'b0, REG_HOLDOFF, 32'h0, value, error, waits, 1'b1);
    $display("[%0d] end %s: access in the first cycle after reset completed with %0d wait states",
             now, e == A ? "A" : "B", waits);
    if (waits > 3) fail("first access after reset waited more than 3 cycles");
    if (value !== 32'd4096 || error) fail($sformatf("HOLDOFF read 0x%08h in the first access", value));
    reg_write(e, REG_INT_ENABLE, 32'hF);
    expect_read(e, REG_INT_ENABLE, 32'hF, "INT_ENABLE written after reset");
    reg_write(e, REG_INT_ENABLE, 32'h0);
  endtask

  task automatic wait_active(input int e, input int limit);
    int     state;
    longint start;
    start = now;
    forever begin
      read_state(e, state);
      if (state == STATE_ACTIVE) break;
      if (now - start > limit) begin
        fail($sformatf("end %s not ACTIVE after %0d cycles", e == A ? "A" : "B", limit));
        break;
      end
      repeat (16) @(negedge clk);
    end
  endtask

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  task automatic mark_restart(input int e, input int cause);
    exact = 1'b0;
    model_a.stop("restart");
    model_b.stop("restart");
    restarts[e]++;
    restart_cause[e] = cause;
    restart_cause[1-e] = CAUSE_PEER;
    board_a.loss_allowed = 1'b1;
    board_b.loss_allowed = 1'b1;
    chan_ab.allow_truncated = 1'b1;
    chan_ba.allow_truncated = 1'b1;
  endtask

  task automatic disable_end(input int e, input int cycles);
    mark_restart(e, CAUSE_DISABLE);
    reg_write(e, REG_CONTROL, 32'h0);
    if (cycles >= 40) begin
      int state;
      repeat (cycles / 2) @(negedge clk);
      read_state(e, state);
      if (state != STATE_DOWN) fail($sformatf("end %s in state %0d while disabled", end_name(e), state));
      if (phy_tx_valid[e] !== 1'b0) fail($sformatf("end %s sends while disabled", end_name(e)));
      repeat (cycles / 2) @(negedge clk);
    end else begin
      repeat (cycles) @(negedge clk);
    end
    reg_write(e, REG_CONTROL, 32'h1);
    repeat (4) @(negedge clk);
  endtask

  task automatic disable_both(input int cycles);
    mark_restart(A, CAUSE_DISABLE);
    mark_restart(B, CAUSE_DISABLE);
    restart_cause[A] = CAUSE_DISABLE;
    fork
      reg_write(A, REG_CONTROL, 32'h0);
      reg_write(B, REG_CONTROL, 32'h0);
    join
    repeat (cycles) @(negedge clk);
    fork
      reg_write(A, REG_CONTROL, 32'h1);
      reg_write(B, REG_CONTROL, 32'h1);
    join
    repeat (4) @(negedge clk);
  endtask

  // The reset end loses its counters, so the discards are kept first
  task automatic reset_mid(input int e, input int cycles);
    logic [31:0] value;
    mark_restart(e, CAUSE_RESET);
    reg_read(e, REG_COUNTERS + 12'(4 * CNT_CELLS_DISCARDED), value);
    discarded_before_reset[e] += value;
    // The replay buffer and a cell at the input go uncounted, and so do the
    // cells that the receive buffer holds
    lost_allowance[e]   += REPLAY_CELLS + 1;
    lost_allowance[1-e] += RX_CREDITS;
    reset_end(e, cycles);
    delivered_base[e] = int'(e == A ? board_a.delivered : board_b.delivered);
    commits_base[e]   = 0;
    program_end(e);
    if (holdoff_write > 0) reg_write(e, REG_HOLDOFF, holdoff_write);

    // Silent for the hold-off, then init frames
    while (phy_tx_valid[e] !== 1'b1 && now - release_cycle[e] < 8000) @(negedge clk);
    $display("[%0d] end %s: first beat %0d cycles after the reset release", now, end_name(e),
             now - release_cycle[e]);
    check_range("cycles from reset release to the first beat", now - release_cycle[e],
                holdoff_write > 0 ? holdoff_write : 4096,
                (holdoff_write > 0 ? holdoff_write : 4096) + 32);
  endtask

  task automatic rx_up_loss(input int e, input int cycles);
    int limit;
    limit = (loss_time >= 0) ? loss_time : 1024;
    up_losses++;
    if (cycles > limit) mark_restart(e, CAUSE_RX_UP);
    if (e == B) begin
      chan_ab.up_low_from = now + 1;
      chan_ab.up_low_to   = now + 1 + cycles;
    end else begin
      chan_ba.up_low_from = now + 1;
      chan_ba.up_low_to   = now + 1 + cycles;
    end
    if (cycles > limit + 200) begin
      logic [31:0] value;
      repeat (limit + 100) @(negedge clk);
      reg_read(e, REG_STATUS, value);
      if (value[1:0] != 2'(STATE_DOWN) || value[2] !== 1'b0)
        fail($sformatf("end %s STATUS 0x%02h after a long loss of rx_up, expected DOWN with RX_UP 0",
                       end_name(e), value));
      repeat (cycles - limit - 100) @(negedge clk);
    end else begin
      repeat (cycles) @(negedge clk);
    end
    repeat (6) @(negedge clk);
  endtask

  task automatic wait_held(input int e, input int count, input int limit);
    longint start;
    start = now;
    while (held[e] < count) begin
      if (now - start > limit) begin
        fail($sformatf("end %s never held %0d cells (holds %0d)", e == A ? "A" : "B", count,
                       held[e]));
        break;
      end
      @(negedge clk);
    end
  endtask

  task automatic wait_cells(input int e, input int count);
    longint start;
    start = now;
    while ((e == A ? source_a.taken_cells : source_b.taken_cells) < count) begin
      if (now - start > watchdog) begin
        fail($sformatf("source %s never reached %0d cells", e == A ? "A" : "B", count));
        break;
      end
      @(negedge clk);
    end
  endtask

  task automatic wait_delivered(input int stream, input int count, input int limit);
    longint start;
    start = now;
    while ((stream == 0 ? board_b.delivered : board_a.delivered) < count) begin
      if (now - start > limit) begin
        fail($sformatf("stream %0d never delivered %0d cells", stream, count));
        break;
      end
      @(negedge clk);
    end
  endtask

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------
  task automatic run_scenario();
    int          state;
    logic [31:0] value;
    case (scenario)
      "none", "init_error": ;

      // Corrupt the first transmission of D(50)
      "data_error": begin
        chan_ab.arm(MATCH_DATA_FIRST, ACT_CORRUPT, 50);
        expect_expiries = '{0, 0};
      end

      // Corrupt the idle frame just ahead of D(0), then full load (L1)
      "idle_error": begin
        chan_ab.arm(MATCH_IDLE, ACT_CORRUPT);
        fault_cycle = now;
        expect_expiries = '{0, 0};
      end

      // Corrupt D(30) and the frame that carries its NAK back
      "nak_error": begin
        chan_ab.arm(MATCH_DATA_FIRST, ACT_CORRUPT, 30);
        chan_ba.arm(MATCH_NAK, ACT_CORRUPT);
        expect_expiries = '{1, 0};
      end

      // A to B only: every frame back to A dropped for 1.5 timer periods
      "lost_ack": begin
        wait_cells(A, 100);
        chan_ba.window_action = ACT_DROP_FRAME;
        chan_ba.window_from   = now;
        chan_ba.window_to     = now + 3 * replay_timer / 2;
        fault_cycle = now;
        expect_expiries = '{1, 0};
      end

      // Two bursts with an idle gap of several timer periods (L4)
      "burst_idle": begin
        expect_expiries = '{0, 0};
        idle_gap(0);
      end

      // After the idle gap, the first frame and its NAK are both corrupted (L4)
      "idle_lost_nak": begin
        expect_expiries = '{1, 0};
        idle_gap(1);
      end

      // Every frame A to B corrupted for longer than the replay timer
      "error_burst": begin
        wait_cells(A, 200);
        chan_ab.window_action = ACT_CORRUPT;
        chan_ab.window_from   = now;
        chan_ab.window_to     = now + 6 * replay_timer;
        fault_cycle = now;
        expect_retry = 1'b1;
        expect_link_resets = '{0, 0};
        repeat (5 * replay_timer) @(negedge clk);
        reg_read(A, REG_STATUS, value);
        if (!value[6]) fail("STATUS.RETRY_OVER low during the error burst");
        if (irq[A] !== 1'b1) fail("irq low with RETRY set and enabled");
      end

      // Receive core of B stalled until the buffer is full, replays arrive
      // while it is full (L3)
      "stall_full": begin
        sink_b.hold = 1'b1;
        wait_held(B, RX_CREDITS - 20, 20000);
        chan_ba.window_action = ACT_DROP_FRAME;
        chan_ba.window_from   = now;
        chan_ba.window_to     = now + 3 * replay_timer / 2;
        wait_held(B, RX_CREDITS, 20000);
        chan_ab.arm(MATCH_IDLE, ACT_CORRUPT, 5);
        repeat (3 * replay_timer) @(negedge clk);
        if (held[B] != RX_CREDITS) fail($sformatf("end B holds %0d cells, expected R", held[B]));
        sink_b.hold = 1'b0;
      end

      // D(k) corrupted, then the second frame of its replay (G1)
      "g1": begin
        chan_ab.arm(MATCH_DATA_FIRST, ACT_CORRUPT, 40);
        chan_ab.arm(MATCH_DATA_REPLAY, ACT_CORRUPT, 1);
        expect_expiries = '{0, 0};
      end

      // Restart of the peer, then a disable, with A's input inside a cell (G2)
      "g2": begin
        int unsigned started;
        wait_cells(A, 100);
        source_a.pause_len  = 600;
        source_a.pause_beat = 4;
        while (!source_a.paused) @(negedge clk);
        started = source_a.index;
        disable_end(B, 50);
        while (source_a.paused) @(negedge clk);
        repeat (30) @(negedge clk);
        if (source_a.index == started) begin
          read_state(A, state);
          fail($sformatf("cell started before the restart of B not taken to beat 7 (at beat %0d, end A in state %0d)",
                         source_a.beat, state));
        end
        wait_cells(A, 300);
        source_a.pause_len  = 3000;
        source_a.pause_beat = 3;
        while (!source_a.paused) @(negedge clk);
        started = source_a.index;
        mark_restart(A, CAUSE_DISABLE);
        reg_write(A, REG_CONTROL, 32'h0);
        while (source_a.paused) @(negedge clk);
        repeat (30) @(negedge clk);
        read_state(A, state);
        if (state != STATE_DOWN) fail("end A not DOWN while disabled");
        if (source_a.index == started) fail("cell started before the disable not taken to beat 7");
        reg_write(A, REG_CONTROL, 32'h1);
        repeat (4) @(negedge clk);
      end

      // B's core ready toggles inside cells while the buffer is full (G3)
      "g3": begin
        sink_b.hold = 1'b1;
        wait_held(B, RX_CREDITS, 20000);
        repeat (200) @(negedge clk);
        sink_b.hold      = 1'b0;
        sink_b.ready_pct = 30;
      end

      // Start flags flipped and beats dropped with B's buffer full (G4)
      "g4": begin
        sink_b.hold = 1'b1;
        wait_held(B, RX_CREDITS, 20000);
        chan_ab.arm(MATCH_IDLE, ACT_CLEAR_START, 3);
        chan_ab.arm(MATCH_IDLE, ACT_SET_START, 6, 5);
        chan_ab.arm(MATCH_IDLE, ACT_DROP_BEAT, 9, 2);
        chan_ab.arm(MATCH_IDLE, ACT_DROP_BEAT, 12, 0);
        repeat (600) @(negedge clk);
        if (chan_ab.pending() != 0) fail("G4 faults not applied");
        sink_b.hold = 1'b0;
      end

      // B's buffer full, then B reset (G5)
      "g5_reset": begin
        sink_b.hold = 1'b1;
        wait_held(B, RX_CREDITS, 20000);
        reset_mid(B, 20);
        sink_b.hold = 1'b0;
      end

      // B's buffer full, then B disabled: the held cells are still delivered (G5)
      "g5_disable": begin
        int unsigned delivered_before;
        sink_b.hold = 1'b1;
        wait_held(B, RX_CREDITS, 20000);
        mark_restart(B, CAUSE_DISABLE);
        reg_write(B, REG_CONTROL, 32'h0);
        repeat (100) @(negedge clk);
        delivered_before = board_b.delivered;
        sink_b.hold = 1'b0;
        repeat (RX_CREDITS * 8 + 200) @(negedge clk);
        read_state(B, state);
        if (state != STATE_DOWN) fail("end B not DOWN while disabled");
        if (board_b.delivered - delivered_before != RX_CREDITS)
          fail($sformatf("disabled end B delivered %0d held cells, expected %0d",
                         board_b.delivered - delivered_before, RX_CREDITS));
        reg_write(B, REG_CONTROL, 32'h1);
        repeat (4) @(negedge clk);
      end

      // Restart of B by disable while A's core is stalled with cells held (L2, L5)
      "restart_disable": begin
        sink_a.hold = 1'b1;
        wait_held(A, RX_CREDITS * 3 / 4, 20000);
        disable_end(B, 100);
        repeat (3000) @(negedge clk);
        sink_a.hold = 1'b0;
        expect_link_resets = '{1, 1};
      end

      // Restart of B by reset while A's core is stalled (L2, L5)
      "restart_reset": begin
        sink_a.hold = 1'b1;
        wait_held(A, RX_CREDITS * 3 / 4, 20000);
        reset_mid(B, 20);
        repeat (2000) @(negedge clk);
        sink_a.hold = 1'b0;
        expect_link_resets = '{1, 0};
      end

      "restart_both": begin
        wait_cells(A, 500);
        disable_both(200);
        expect_link_resets = '{1, 1};
      end

      "disable_mid": begin
        wait_cells(A, 500);
        disable_end(A, 500);
        expect_link_resets = '{1, 1};
      end

      "reset_a": begin
        wait_cells(A, 500);
        reset_mid(A, 20);
        expect_link_resets = '{0, 1};
      end

      "reset_b": begin
        wait_cells(B, 500);
        reset_mid(B, 20);
        expect_link_resets = '{1, 0};
      end

      "rx_up_short": begin
        wait_cells(A, 500);
        rx_up_loss(B, 100);
        expect_link_resets = '{0, 0};
      end

      "rx_up_long": begin
        wait_cells(A, 500);
        rx_up_loss(B, 3000);
        expect_link_resets = '{1, 1};
      end

      // A restarts just after the handshake, with trailing init frames of B
      // on the way (F1, trailing init frames)
      "early_restart": begin
        disable_end(A, 2);
        expect_link_resets = '{1, 1};
      end

      // A leaves ACTIVE once and then restarts four times in INIT (F2, epoch
      // alias)
      "restart_init_a": begin
        wait_cells(A, 200);
        for (int i = 0; i < 5; i++) disable_end(A, 3);
        expect_link_resets = '{1, 1};
      end

      // The same at B (two-phase handshake)
      "restart_init_b": begin
        wait_cells(B, 200);
        for (int i = 0; i < 5; i++) disable_end(B, 3);
        expect_link_resets = '{1, 1};
      end

      // Beat 3 of cell 100 with sop set: the partial cell is dropped, and the
      // rest of cell 100 is dropped at the sop of cell 101, so exactly one
      // cell goes missing and the CELL bit is set
      "sop_error": begin
        source_a.sop_error_cell = 100;
        expect_cell = '{1'b1, 1'b0};
        cut_cells = '{1, 0};
        board_b.loss_allowed = 1'b1;
        lost_allowance[0] = 1;
        lost_exact[0] = 1'b1;
      end

      // D(60) lost whole, D(61) arrives ahead and must not commit
      "drop_data": begin
        chan_ab.arm(MATCH_DATA_FIRST, ACT_DROP_FRAME, 60);
        expect_expiries = '{0, 0};
      end

      // B's frames lost while A sends its cells once, with D(8) corrupted, so
      // a timer expiry starts a replay at 8. Its acknowledgements end the
      // replay, and the NAK for the corrupted replay of D(16) must rewind.
      "nak_after_advance": begin
        chan_ab.arm(MATCH_DATA_FIRST, ACT_CORRUPT, 8);
        chan_ab.arm(MATCH_DATA_SEQ, ACT_CORRUPT, 0, -1, 16);
        chan_ba.window_action = ACT_DROP_FRAME;
        chan_ba.window_from   = now;
        chan_ba.window_to     = now + watchdog;
        while (chan_ab.data_first < cells_ab && now - traffic_start < watchdog) @(negedge clk);
        chan_ba.window_to = now;
        expect_expiries = '{1, 0};
        check_nak_rewind(16, 1'b1);
      end

      // First transmissions from D(8) on lost whole, so B sees no error and
      // keeps its NAK armed. A timer expiry replays from 8, and the replay of
      // D(8) is corrupted. Its NAK does not advance and the replay is in
      // progress, so it is ignored, and a second expiry replays D(8).
      "nak_in_replay": begin
        for (int i = 8; i < cells_ab; i++) chan_ab.arm(MATCH_DATA_FIRST, ACT_DROP_FRAME, 8);
        chan_ab.arm(MATCH_DATA_SEQ, ACT_CORRUPT, 0, -1, 8);
        expect_expiries = '{2, 0};
        check_nak_rewind(8, 1'b0);
      end

      // Random faults with one restart of a random end
      "mixed": begin
        int    e;
        int    kind;
        string how;
        repeat ($urandom_range(20000, 5000)) @(negedge clk);
        e = $urandom_range(1);
        kind = $urandom_range(2);
        how = (kind == 0) ? "disable" : (kind == 1) ? "reset" : "loss of rx_up";
        $display("[%0d] restart of end %s by %s", now, end_name(e), how);
        case (kind)
          0: disable_end(e, $urandom_range(50, 1500));
          1: reset_mid(e, 20);
          default: rx_up_loss(e, 1500);
        endcase
      end

      default: fail({"unknown scenario ", scenario});
    endcase
  endtask

  // Traffic, wait for everything to settle and the timer to stop, a gap of
  // several periods, then a second burst
  task automatic idle_gap(input bit lose_nak);
    int half;
    half = cells / 2;
    source_a.cells = half;
    source_b.cells = (cells_ba >= 0) ? cells_ba / 2 : half;
    wait_delivered(0, half, watchdog);
    repeat (8 * replay_timer) @(negedge clk);
    if (lose_nak) begin
      chan_ab.arm(MATCH_DATA_FIRST, ACT_CORRUPT);
      chan_ba.arm(MATCH_NAK, ACT_CORRUPT);
      source_a.cells = half + 1;
      wait_delivered(0, half + 1, watchdog);
      repeat (4 * replay_timer) @(negedge clk);
    end
    source_a.cells = cells_ab;
    source_b.cells = cells_ba;
  endtask

  // A NAK whose beat 7 crosses the channel in cycle n is judged in n + 1 and
  // acts on A's transmitter in n + 2. Frames chosen up to then are under way.
  // The next choice falls at most 8 cycles later, puts its beat 0 on the wire
  // 3 cycles after it, and is the replay start if the NAK was applied.
  localparam int NAK_TO_TX      = 2;
  localparam int CHOICE_TO_WIRE = 3;
  localparam int NAK_TO_REPLAY  = NAK_TO_TX + 8 + CHOICE_TO_WIRE;

  task automatic check_nak_rewind(input int seq, input bit rewind);
    longint nak_cycle;
    longint start;
    bit     replayed;
    string  want;
    string  outcome;
    want    = rewind ? "data" : "a frame other than";
    outcome = rewind ? "replay start" : "NAK ignored";
    start = now;
    forever begin
      @(posedge clk);
      if (good_event[1] && good_header[1].kind != KIND_INIT && good_header[1].nak
          && int'(good_header[1].ack) == seq)
        break;
      if (now - start > watchdog / 2) begin
        fail($sformatf("no NAK with ack %0d from B", seq));
        return;
      end
    end
    nak_cycle = now;
    $display("[%0d] NAK with ack %0d judged at A", nak_cycle, seq);
    forever begin
      @(posedge clk);
      if (frame_event[0] && now > nak_cycle + NAK_TO_TX + CHOICE_TO_WIRE) break;
      if (now > nak_cycle + NAK_TO_REPLAY) break;
    end
    replayed = frame_header[0].kind == KIND_DATA && int'(frame_header[0].seq) == seq;
    if (!frame_event[0] || now > nak_cycle + NAK_TO_REPLAY || replayed != rewind)
      fail($sformatf("first frame chosen after the NAK is %s %0d at %0d cycles, expected %s %0d by %0d",
                     kind_name(frame_header[0].kind), frame_header[0].seq, now - nak_cycle,
                     want, seq, NAK_TO_REPLAY));
    else
      $display("[%0d] frame %0d on the wire %0d cycles after the NAK (%s)", now,
               frame_header[0].seq, now - nak_cycle, outcome);
  endtask

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  longint last_progress = 0;
  longint progress = 0;

  always @(posedge clk) begin
    longint value;
    value = source_a.taken_cells + source_b.taken_cells + board_a.delivered + board_b.delivered;
    if (value != progress || quiet) begin
      progress      <= value;
      last_progress <= now;
    end else if (now - last_progress > watchdog) begin
      $display("%s", chan_ab.summary());
      $display("%s", chan_ba.summary());
      $fatal(1, "TEST FAILED: watchdog, no cell moved for %0d cycles at cycle %0d (sent %0d/%0d, delivered %0d/%0d)",
             watchdog, now, source_a.taken_cells, source_b.taken_cells, board_b.delivered,
             board_a.delivered);
    end
    if (now > max_cycles) $fatal(1, "TEST FAILED: run longer than %0d cycles", max_cycles);
  end

  // Never more than R cells held, counted while the commits are exact
  always @(posedge clk) begin
    for (int e = 0; e < 2; e++)
      if (exact && !quiet && held[e] > RX_CREDITS)
        fail($sformatf("end %s holds %0d cells, more than R", end_name(e), held[e]));
  end

  // --------------------------------------------------------------------------
  // End of run checks
  // --------------------------------------------------------------------------
  function automatic void check_eq(input string what, input longint got, input longint want);
    if (got != want) fail($sformatf("%s is %0d, expected %0d", what, got, want));
  endfunction

  function automatic void check_range(input string what, input longint got, input longint low,
                                      input longint high);
    if (got < low || got > high)
      fail($sformatf("%s is %0d, expected %0d to %0d", what, got, low, high));
  endfunction

  function automatic string end_name(input int e);
    return e == A ? "A" : "B";
  endfunction

  // Counters of end e, sender of stream e and receiver of stream 1 - e
  function automatic void check_counters(input int e);
    int    sent_cells;
    int    got_cells;
    int    restarted;
    string n;
    n = end_name(e);
    restarted = restarts[e] + restarts[1-e];
    sent_cells = (e == A) ? source_a.taken_cells : source_b.taken_cells;
    got_cells  = int'(e == A ? board_a.delivered : board_b.delivered) - delivered_base[e];

    // Cells at the core ports. A cell whose beat 7 is taken after a link reset is discarded, and a
    // cell cut short by a sop error is not counted
    if (resets[e] == 0)
      check_range({n, " CELLS_ACCEPTED"}, counter[e][CNT_CELLS_ACCEPTED],
                  sent_cells - counter[e][CNT_LINK_RESETS] - cut_cells[e],
                  sent_cells - cut_cells[e]);
    check_eq({n, " CELLS_DELIVERED"}, counter[e][CNT_CELLS_DELIVERED], got_cells);

    // Frames sent, as the channel took them
    if (e == A) begin
      check_eq({n, " FRAMES_SENT"}, counter[e][CNT_FRAMES_SENT], chan_ab.frames_sent);
    end else begin
      check_eq({n, " FRAMES_SENT"}, counter[e][CNT_FRAMES_SENT], chan_ba.frames_sent);
    end

    // Without a restart the judge of the channel sees every beat that the
    // receiver sees, so the counts match exactly, random faults included
    if (exact) begin
      if (e == A) begin
        check_eq({n, " DATA_SENT"}, counter[e][CNT_DATA_SENT], chan_ab.data_first);
        check_eq({n, " DATA_REPLAYED"}, counter[e][CNT_DATA_REPLAYED], chan_ab.data_replay);
        check_eq({n, " NAKS_SENT"}, counter[e][CNT_NAKS_SENT], chan_ab.nak_frames);
        check_eq({n, " FRAMES_RECEIVED"}, counter[e][CNT_FRAMES_RECEIVED], chan_ba.good_frames);
        check_eq({n, " CRC_ERRORS"}, counter[e][CNT_CRC_ERRORS], chan_ba.crc_errors);
        check_eq({n, " FRAME_ERRORS"}, counter[e][CNT_FRAME_ERRORS], chan_ba.frame_errors);
        check_eq({n, " SEQ_ERRORS"}, counter[e][CNT_SEQ_ERRORS], chan_ba.seq_errors);
        check_eq({n, " DUPLICATES"}, counter[e][CNT_DUPLICATES], chan_ba.duplicates);
        check_eq({n, " NAKS_RECEIVED"}, counter[e][CNT_NAKS_RECEIVED], chan_ba.good_naks);
        check_eq({n, " CELLS_DELIVERED (commits)"}, counter[e][CNT_CELLS_DELIVERED], chan_ba.commits);
      end else begin
        check_eq({n, " DATA_SENT"}, counter[e][CNT_DATA_SENT], chan_ba.data_first);
        check_eq({n, " DATA_REPLAYED"}, counter[e][CNT_DATA_REPLAYED], chan_ba.data_replay);
        check_eq({n, " NAKS_SENT"}, counter[e][CNT_NAKS_SENT], chan_ba.nak_frames);
        check_eq({n, " FRAMES_RECEIVED"}, counter[e][CNT_FRAMES_RECEIVED], chan_ab.good_frames);
        check_eq({n, " CRC_ERRORS"}, counter[e][CNT_CRC_ERRORS], chan_ab.crc_errors);
        check_eq({n, " FRAME_ERRORS"}, counter[e][CNT_FRAME_ERRORS], chan_ab.frame_errors);
        check_eq({n, " SEQ_ERRORS"}, counter[e][CNT_SEQ_ERRORS], chan_ab.seq_errors);
        check_eq({n, " DUPLICATES"}, counter[e][CNT_DUPLICATES], chan_ab.duplicates);
        check_eq({n, " NAKS_RECEIVED"}, counter[e][CNT_NAKS_RECEIVED], chan_ab.good_naks);
        check_eq({n, " CELLS_DELIVERED (commits)"}, counter[e][CNT_CELLS_DELIVERED], chan_ab.commits);
      end
      check_eq({n, " CELLS_ACCEPTED"}, counter[e][CNT_CELLS_ACCEPTED], sent_cells - cut_cells[e]);
      check_eq({n, " LINK_RESETS"}, counter[e][CNT_LINK_RESETS], 0);
      check_eq({n, " CELLS_DISCARDED"}, counter[e][CNT_CELLS_DISCARDED], 0);
      check_eq({n, " STALE_FRAMES"}, counter[e][CNT_STALE_FRAMES], 0);
    end else begin
      // Frames are chosen before they are sent, and a restart can drop a
      // chosen frame, so the counts may exceed the channel's by the restarts
      if (e == A) begin
        check_range({n, " DATA_SENT"}, counter[e][CNT_DATA_SENT], chan_ab.data_first,
                    chan_ab.data_first + restarted);
        check_range({n, " NAKS_SENT"}, counter[e][CNT_NAKS_SENT], chan_ab.nak_frames,
                    chan_ab.nak_frames + restarted);
        check_range({n, " FRAMES_RECEIVED"}, counter[e][CNT_FRAMES_RECEIVED], 0, chan_ba.good_frames);
        check_range({n, " CRC_ERRORS"}, counter[e][CNT_CRC_ERRORS], 0, chan_ba.crc_errors);
        check_range({n, " FRAME_ERRORS"}, counter[e][CNT_FRAME_ERRORS], 0,
                    chan_ba.frame_errors + 2 * (restarted + up_losses));
        check_range({n, " NAKS_RECEIVED"}, counter[e][CNT_NAKS_RECEIVED], 0, chan_ba.good_naks);
      end else begin
        check_range({n, " DATA_SENT"}, counter[e][CNT_DATA_SENT], chan_ba.data_first,
                    chan_ba.data_first + restarted);
        check_range({n, " NAKS_SENT"}, counter[e][CNT_NAKS_SENT], chan_ba.nak_frames,
                    chan_ba.nak_frames + restarted);
        check_range({n, " FRAMES_RECEIVED"}, counter[e][CNT_FRAMES_RECEIVED], 0, chan_ab.good_frames);
        check_range({n, " CRC_ERRORS"}, counter[e][CNT_CRC_ERRORS], 0, chan_ab.crc_errors);
        check_range({n, " FRAME_ERRORS"}, counter[e][CNT_FRAME_ERRORS], 0,
                    chan_ab.frame_errors + 2 * (restarted + up_losses));
        check_range({n, " NAKS_RECEIVED"}, counter[e][CNT_NAKS_RECEIVED], 0, chan_ab.good_naks);
      end
    end

    // One NAK per error until the expected frame arrives
    if (counter[e][CNT_NAKS_SENT] > counter[e][CNT_CRC_ERRORS] + counter[e][CNT_FRAME_ERRORS]
        + counter[e][CNT_SEQ_ERRORS])
      fail($sformatf("end %s sent %0d NAKs for %0d errors", n, counter[e][CNT_NAKS_SENT],
                     counter[e][CNT_CRC_ERRORS] + counter[e][CNT_FRAME_ERRORS]
                     + counter[e][CNT_SEQ_ERRORS]));

    // Timer expiries need a lost frame, acknowledgement or NAK
    if (expect_expiries[e] >= 0)
      check_eq({n, " TIMER_EXPIRIES"}, counter[e][CNT_TIMER_EXPIRIES], expect_expiries[e]);
    else
      check_range({n, " TIMER_EXPIRIES"}, counter[e][CNT_TIMER_EXPIRIES], 0,
                  chan_ab.faults + chan_ba.faults + chan_ab.blips + chan_ba.blips + up_losses
                  + 2 * restarted);
    if (expect_link_resets[e] >= 0)
      check_eq({n, " LINK_RESETS"}, counter[e][CNT_LINK_RESETS], expect_link_resets[e]);

    // Status and interrupts
    check_eq({n, " STATUS.STATE"}, status[e][1:0], STATE_ACTIVE);
    check_eq({n, " STATUS.RX_UP"}, status[e][2], 1);
    check_eq({n, " STATUS.EPOCH"}, status[e][3], counter[e][CNT_LINK_RESETS] % 2);
    check_eq({n, " STATUS.PEER_EPOCH"}, status[e][4], status[1-e][3]);
    check_eq({n, " STATUS.RETRY_OVER"}, status[e][6], 0);
    check_eq({n, " INT_STATUS.UP"}, int_status[e][INT_UP], 1);
    check_eq({n, " INT_STATUS.RESET"}, int_status[e][INT_RESET], counter[e][CNT_LINK_RESETS] != 0);
    check_eq({n, " INT_STATUS.CELL"}, int_status[e][INT_CELL], expect_cell[e]);
    if (expect_retry && e == A) check_eq({n, " INT_STATUS.RETRY"}, int_status[e][INT_RETRY], 1);
    if (exact && !expect_retry) check_eq({n, " INT_STATUS.RETRY"}, int_status[e][INT_RETRY], 0);
  endfunction

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    real    per_cell[2];
    real    goodput;
    longint elapsed;
    int     lost_bound;
    logic [31:0] value;
    string  text;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("scenario=%s", scenario));
    void'($value$plusargs("cells=%d", cells));
    void'($value$plusargs("cells_ab=%d", cells_ab));
    void'($value$plusargs("cells_ba=%d", cells_ba));
    void'($value$plusargs("delay=%d", delay));
    void'($value$plusargs("phy_ready=%d", phy_ready));
    void'($value$plusargs("gap=%d", gap));
    void'($value$plusargs("out_ready=%d", out_ready));
    void'($value$plusargs("stall_rate=%d", stall_rate));
    void'($value$plusargs("stall_max=%d", stall_max));
    void'($value$plusargs("corrupt=%d", corrupt_rate));
    void'($value$plusargs("drop_beat=%d", drop_beat_rate));
    void'($value$plusargs("drop_frame=%d", drop_frame_rate));
    void'($value$plusargs("flip=%d", flip_rate));
    void'($value$plusargs("blip=%d", blip_rate));
    void'($value$plusargs("timer=%d", replay_timer));
    void'($value$plusargs("retry_limit=%d", retry_limit));
    void'($value$plusargs("loss_time=%d", loss_time));
    void'($value$plusargs("rate_check=%d", rate_check));
    void'($value$plusargs("holdoff=%d", holdoff_write));
    void'($value$plusargs("latency_check=%d", latency_check));
    void'($value$plusargs("goodput_min=%d", goodput_min));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("trace_from=%d", chan_ab.trace_from));
    void'($value$plusargs("trace_from=%d", chan_ba.trace_from));
    void'($value$plusargs("trace_to=%d", chan_ab.trace_to));
    void'($value$plusargs("trace_to=%d", chan_ba.trace_to));
    if (cells_ab < 0) cells_ab = cells;
    if (cells_ba < 0) cells_ba = cells;
    void'($urandom(seed));
    $display("run: scenario %s seed %0d P %0d R %0d cells %0d/%0d delay %0d", scenario, seed,
             REPLAY_CELLS, RX_CREDITS, cells_ab, cells_ba, delay);

    if (!crc_self_test()) fail("CRC-32 of the testbench misses its check value");

    // Channel and core settings
    chan_ab.delay = delay;
    chan_ba.delay = delay;
    chan_ab.ready_pct = phy_ready;
    chan_ba.ready_pct = phy_ready;
    chan_ab.corrupt_rate = corrupt_rate;
    chan_ba.corrupt_rate = corrupt_rate;
    chan_ab.drop_beat_rate = drop_beat_rate;
    chan_ba.drop_beat_rate = drop_beat_rate;
    chan_ab.drop_frame_rate = drop_frame_rate;
    chan_ba.drop_frame_rate = drop_frame_rate;
    chan_ab.flip_rate = flip_rate;
    chan_ba.flip_rate = flip_rate;
    chan_ab.blip_rate = blip_rate;
    chan_ba.blip_rate = blip_rate;
    if (drop_beat_rate + flip_rate + blip_rate > 0) begin
      chan_ab.allow_truncated = 1'b1;
      chan_ba.allow_truncated = 1'b1;
    end
    source_a.gap_pct = gap;
    source_b.gap_pct = gap;
    sink_a.ready_pct = out_ready;
    sink_b.ready_pct = out_ready;
    sink_a.stall_rate = stall_rate;
    sink_b.stall_rate = stall_rate;
    sink_a.stall_max = stall_max;
    sink_b.stall_max = stall_max;
    if (replay_timer < 0 && scenario inside {"lost_ack", "burst_idle", "idle_lost_nak",
                                             "error_burst", "stall_full"})
      replay_timer = 512;
    // The frame choice models need the PHY always ready
    if (phy_ready >= 100) begin
      model_a.enabled = 1'b1;
      model_b.enabled = 1'b1;
      model_a.period  = (replay_timer < 0) ? 2048 : (replay_timer < 64) ? 64 : replay_timer;
      model_b.period  = model_a.period;
    end else begin
      $display("frame choice models off");
    end
    if (latency_check) begin
      board_b.latency_check = 1'b1;
      board_a.latency_check = 1'b1;
      board_b.latency_min = 15 + delay;
      board_b.latency_max = 22 + delay;
      board_a.latency_min = 15 + delay;
      board_a.latency_max = 22 + delay;
      board_a.delay = delay;
      board_b.delay = delay;
    end

    // The second init frame of A is corrupted during the first handshake
    if (scenario == "init_error") chan_ab.arm(MATCH_INIT, ACT_CORRUPT, 1);

    // Both ends from reset, registers at their reset values
    fork
      reset_end(A, 10);
      reset_end(B, 10);
    join
    fork
      check_registers(A);
      check_registers(B);
    join
    fork
      program_end(A);
      program_end(B);
    join
    fork
      wait_active(A, 20000);
      wait_active(B, 20000);
    join
    $display("[%0d] both ends ACTIVE", now);
    for (int e = 0; e < 2; e++) begin
      reg_read(e, REG_INT_STATUS, value);
      if (!value[INT_UP]) fail($sformatf("end %s: INT_STATUS.UP not set", end_name(e)));
      if (irq[e] !== 1'b1) fail($sformatf("end %s: irq low with UP set and enabled", end_name(e)));
    end

    // Traffic
    traffic_start = now;
    board_a.window_from = now + 2 * delay + 400;
    board_b.window_from = now + 2 * delay + 400;
    if (scenario == "idle_error") run_scenario();
    if (scenario != "burst_idle" && scenario != "idle_lost_nak") begin
      source_a.cells = cells_ab;
      source_b.cells = cells_ba;
    end
    if (scenario != "idle_error") run_scenario();

    // Everything delivered, or the tail lost at a restart
    while (board_b.expected < source_a.index || board_a.expected < source_b.index
           || source_a.taken_cells < cells_ab || source_b.taken_cells < cells_ba) begin
      if (now - last_progress > watchdog / 2 && (board_a.loss_allowed || board_b.loss_allowed)
          && source_a.taken_cells >= cells_ab && source_b.taken_cells >= cells_ba)
        break;
      @(negedge clk);
    end
    board_b.lost += source_a.index - board_b.expected;
    board_a.lost += source_b.index - board_a.expected;

    // Quiet link, then the counters
    quiet = 1'b1;
    sink_a.hold = 1'b0;
    sink_b.hold = 1'b0;
    sink_a.stall_rate = 0;
    sink_b.stall_rate = 0;
    chan_ab.corrupt_rate = 0;
    chan_ba.corrupt_rate = 0;
    chan_ab.drop_beat_rate = 0;
    chan_ba.drop_beat_rate = 0;
    chan_ab.drop_frame_rate = 0;
    chan_ba.drop_frame_rate = 0;
    chan_ab.flip_rate = 0;
    chan_ba.flip_rate = 0;
    chan_ab.blip_rate = 0;
    chan_ba.blip_rate = 0;
    repeat (2 * delay + 400) @(negedge clk);
    model_a.enabled = 1'b0;
    model_b.enabled = 1'b0;
    chan_ab.stopped = 1'b1;
    chan_ba.stopped = 1'b1;
    repeat (delay + 40) @(negedge clk);
    fork
      read_counters(A);
      read_counters(B);
    join
    timer_expiries_seen = counter[A][CNT_TIMER_EXPIRIES] + counter[B][CNT_TIMER_EXPIRIES];

    // Interrupts: irq follows the enabled bits, and a write of ones clears
    for (int e = 0; e < 2; e++) begin
      if (irq[e] !== (|int_status[e][3:0]))
        fail($sformatf("end %s: irq %b with INT_STATUS 0x%h and all enabled", end_name(e), irq[e],
                       int_status[e]));
      reg_write(e, REG_INT_STATUS, 32'hF);
      expect_read(e, REG_INT_STATUS, 32'h0, "INT_STATUS after clearing");
      if (irq[e] !== 1'b0) fail($sformatf("end %s: irq high after clearing", end_name(e)));
    end

    // Results
    for (int e = 0; e < 2; e++) begin
      text = $sformatf("end %s:", end_name(e));
      for (int i = 0; i < NUM_COUNTERS; i++)
        text = {text, $sformatf(" %s=%0d", COUNTER_NAME[i], counter[e][i])};
      $display("%s STATUS=0x%02h INT_STATUS=0x%h", text, status[e], int_status[e]);
      check_counters(e);
    end
    $display("%s", chan_ab.summary());
    $display("%s", chan_ba.summary());

    // Frame choices and timer expiries against the models
    $display("%s", model_a.report());
    $display("%s", model_b.report());
    if (model_a.errors + model_b.errors != 0)
      fail($sformatf("frame choice models: %0d and %0d errors", model_a.errors, model_b.errors));
    for (int e = 0; e < 2; e++) begin
      if (e == A ? model_a.complete() : model_b.complete()) begin
        check_eq({end_name(e), " TIMER_EXPIRIES (model)"}, counter[e][CNT_TIMER_EXPIRIES],
                 e == A ? model_a.expiries : model_b.expiries);
        $display("end %s: TIMER_EXPIRIES compared with the model", end_name(e));
      end
    end

    // Delivery, with losses only where a link reset or a reset allows them
    for (int stream = 0; stream < 2; stream++) begin
      int unsigned lost;
      int          errors_of_board;
      lost = (stream == 0) ? board_b.lost : board_a.lost;
      errors_of_board = (stream == 0) ? board_b.errors : board_a.errors;
      lost_bound = counter[stream][CNT_CELLS_DISCARDED] + discarded_before_reset[stream]
                   + lost_allowance[stream];
      $display("stream %0d: %0d cells sent, %0d delivered, %0d lost (allowed %0d)", stream,
               stream == 0 ? source_a.taken_cells : source_b.taken_cells,
               stream == 0 ? board_b.delivered : board_a.delivered, lost, lost_bound);
      if (errors_of_board != 0) fail($sformatf("stream %0d: %0d delivery errors", stream,
                                               errors_of_board));
      if (lost > lost_bound) fail($sformatf("stream %0d: %0d cells lost, at most %0d allowed",
                                            stream, lost, lost_bound));
      if (lost_exact[stream] && lost != lost_bound)
        fail($sformatf("stream %0d: %0d cells lost, expected %0d", stream, lost, lost_bound));

      // Cells go missing only at the first delivery after a link reset
      if ((stream == 0 ? board_b.gaps : board_a.gaps) > counter[A][CNT_LINK_RESETS]
          + counter[B][CNT_LINK_RESETS] + resets[A] + resets[B] + cut_cells[stream])
        fail($sformatf("stream %0d: %0d separate losses for %0d link resets", stream,
                       stream == 0 ? board_b.gaps : board_a.gaps,
                       counter[A][CNT_LINK_RESETS] + counter[B][CNT_LINK_RESETS]));
    end
    if (source_a.errors + source_b.errors + chan_ab.tx_errors + chan_ba.tx_errors != 0)
      fail($sformatf("port or frame format errors: sources %0d and %0d, frames %0d and %0d",
                     source_a.errors, source_b.errors, chan_ab.tx_errors, chan_ba.tx_errors));

    // Rate, latency and goodput
    per_cell[0] = board_b.cycles_per_cell();
    per_cell[1] = board_a.cycles_per_cell();
    elapsed = board_b.last_cycle - traffic_start;
    goodput = (elapsed > 0) ? real'(board_b.delivered) * 8.0 / real'(elapsed) : 0.0;
    $display("rate: %.3f and %.3f cycles per cell (A to B, B to A), target 8", per_cell[0],
             per_cell[1]);
    $display("goodput A to B: %.3f of one cell per 8 cycles over %0d cycles", goodput, elapsed);
    if (board_b.latency_count > 0)
      $display("latency A to B: %0d to %0d cycles, mean %.2f, over %0d cells, frame choice wait %0d to %0d",
               board_b.latency_low, board_b.latency_high,
               real'(board_b.latency_sum) / board_b.latency_count, board_b.latency_count,
               board_b.wait_low, board_b.wait_high);
    if (rate_check) begin
      for (int d = 0; d < 2; d++)
        if (per_cell[d] > 8.0 || per_cell[d] == 0.0)
          fail($sformatf("direction %0d: %.3f cycles per cell, target 8", d, per_cell[d]));
    end
    if (goodput_min > 0 && goodput * 100.0 < goodput_min)
      fail($sformatf("goodput %.3f below %0d%%", goodput, goodput_min));
    if (scenario == "idle_error" && chan_ab.last_replay_cycle > fault_cycle + 2000)
      fail($sformatf("replay at cycle %0d, long after the recovery", chan_ab.last_replay_cycle));
    cover_points.report();

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

endmodule
