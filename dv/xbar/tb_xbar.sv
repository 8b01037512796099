// ============================================================================
// tb_xbar.sv : random test of the crossbar against a beat model
// ============================================================================

module tb_xbar #(
  parameter int NUM_PORTS = 16
);

  import mps_pkg::*;

  localparam int PORT_W = $clog2(NUM_PORTS);

  logic clk;
  logic rst_n;

  mps_slot_if                         slot_bus ();
  mps_xsel_if #(.NUM_PORTS(NUM_PORTS)) xsel ();
  mps_lane_if                         lane_in  [NUM_PORTS] ();
  mps_lane_if                         lane_out [NUM_PORTS] ();

  mps_xbar #(
    .NUM_PORTS (NUM_PORTS)
  ) u_dut (
    .clk      (clk),
    .rst_n    (rst_n),
    .slot     (slot_bus),
    .xsel     (xsel),
    .lane_in  (lane_in),
    .lane_out (lane_out)
  );

  // --------------------------------------------------------------------------
  // Lane drive and observation
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0] drive_valid;
  logic [NUM_PORTS-1:0] drive_sop;
  logic [BEAT_W-1:0]    drive_data [NUM_PORTS];
  logic [NUM_PORTS-1:0] seen_valid;
  logic [NUM_PORTS-1:0] seen_sop;
  logic [BEAT_W-1:0]    seen_data [NUM_PORTS];

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_lane
    assign lane_in[i].valid = drive_valid[i];
    assign lane_in[i].sop   = drive_sop[i];
    assign lane_in[i].data  = drive_data[i];
    assign seen_valid[i]    = lane_out[i].valid;
    assign seen_sop[i]      = lane_out[i].sop;
    assign seen_data[i]     = lane_out[i].data;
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

  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] beat;
    for (int w = 0; w < BEAT_W / 64; w++) begin
      beat[64*w+:64] = next_random();
    end
    return beat;
  endfunction

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------
  // After the shift at a falling edge, expect_*[d] is the output due d cycles
  // later.
  localparam int DEPTH = XBAR_LATENCY + 1;

  logic [NUM_PORTS-1:0]             model_select_valid;
  logic [NUM_PORTS-1:0][PORT_W-1:0] model_select_port;
  logic [NUM_PORTS-1:0]             expect_valid [DEPTH];
  logic [NUM_PORTS-1:0]             expect_sop   [DEPTH];
  logic [BEAT_W-1:0]                expect_data  [DEPTH][NUM_PORTS];

  longint seed;
  int     slots;
  int     errors;
  int     beats_checked;
  int     idle_checked;
  int     shared_selects;
  int     empty_selects;
  int     reset_slot;
  int     phase;
  bit     in_reset;
  bit     was_reset;

  task automatic shift_model();
    for (int d = 0; d < DEPTH - 1; d++) begin
      expect_valid[d] = expect_valid[d+1];
      expect_sop[d]   = expect_sop[d+1];
      for (int j = 0; j < NUM_PORTS; j++) begin
        expect_data[d][j] = expect_data[d+1][j];
      end
    end
    expect_valid[DEPTH-1] = '0;
    expect_sop[DEPTH-1]   = '0;
  endtask

  task automatic check_outputs(input int cycle);
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (seen_valid[j] !== expect_valid[0][j] || seen_sop[j] !== expect_sop[0][j]) begin
        errors++;
        $error("cycle %0d output %0d: valid %b sop %b, expected %b %b", cycle, j, seen_valid[j],
               seen_sop[j], expect_valid[0][j], expect_sop[0][j]);
      end else if (expect_valid[0][j]) begin
        if (seen_data[j] !== expect_data[0][j]) begin
          errors++;
          $error("cycle %0d output %0d: data %h, expected %h", cycle, j, seen_data[j],
                 expect_data[0][j]);
        end else begin
          beats_checked++;
        end
      end else begin
        idle_checked++;
      end
    end
  endtask

  // Select pattern of one slot
  task automatic draw_selects();
    longint unsigned pick;
    int              mode;
    int              hot;
    int              users [NUM_PORTS];
    pick = next_random();
    mode = int'(pick[2:0]);
    hot  = int'(pick[31:8]) % NUM_PORTS;
    for (int j = 0; j < NUM_PORTS; j++) begin
      longint unsigned choice;
      choice = next_random();
      case (mode)
        0: begin
          xsel.valid[j]      = 1'b0;
          xsel.input_port[j] = PORT_W'(choice[15:8]);
        end
        1, 2: begin
          xsel.valid[j]      = choice[0] || choice[1];
          xsel.input_port[j] = PORT_W'(hot);
        end
        3: begin
          xsel.valid[j]      = 1'b1;
          xsel.input_port[j] = PORT_W'((j + hot) % NUM_PORTS);
        end
        default: begin
          xsel.valid[j]      = (choice[3:0] != 4'd0);
          xsel.input_port[j] = PORT_W'(choice[47:16] % NUM_PORTS);
        end
      endcase
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      users[i] = 0;
    end
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (xsel.valid[j]) begin
        users[xsel.input_port[j]]++;
      end else begin
        empty_selects++;
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (users[i] > 1) begin
        shared_selects++;
      end
    end
  endtask

  // Lanes carry whole cells most of the time and stray beats otherwise.
  logic [NUM_PORTS-1:0] cell_active;

  task automatic draw_lanes(input int beat);
    for (int i = 0; i < NUM_PORTS; i++) begin
      longint unsigned pick;
      pick = next_random();
      if (beat == 0) begin
        cell_active[i] = (pick[1:0] != 2'd0);
      end
      if (pick[7:4] == 4'd0) begin
        drive_valid[i] = pick[8];
        drive_sop[i]   = pick[9];
      end else begin
        drive_valid[i] = cell_active[i];
        drive_sop[i]   = cell_active[i] && (beat == 0);
      end
      drive_data[i] = random_beat();
    end
  endtask

  // --------------------------------------------------------------------------
  // Stimulus and check, all at the falling edge
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("slots=%d", slots)) begin
      slots = 2000;
    end
    state = 64'h2545_F491_4F6C_DD1D ^ (longint'(seed) * 64'd1_000_003);
    if (state == 0) begin
      state = 1;
    end
    errors         = 0;
    beats_checked  = 0;
    idle_checked   = 0;
    shared_selects = 0;
    empty_selects  = 0;
    reset_slot     = slots / 2;
    phase          = 0;
    in_reset       = 1'b1;
    was_reset      = 1'b1;
    model_select_valid = '0;
    model_select_port  = '0;
    for (int d = 0; d < DEPTH; d++) begin
      expect_valid[d] = '0;
      expect_sop[d]   = '0;
    end
    rst_n              = 1'b0;
    slot_bus.phase     = '0;
    slot_bus.slot      = '0;
    xsel.valid         = '0;
    xsel.input_port    = '0;
    drive_valid        = '0;
    drive_sop          = '0;
    cell_active        = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      drive_data[i] = '0;
    end

    for (int cycle = 0; cycle < slots * SLOT_CYCLES + 32; cycle++) begin
      @(negedge clk);
      shift_model();
      check_outputs(cycle);

      // Reset at the start and again in mid-traffic
      in_reset = (cycle < 5) || (cycle >= reset_slot * SLOT_CYCLES + 3 && cycle < reset_slot * SLOT_CYCLES + 7);
      rst_n    = !in_reset;

      if (in_reset || was_reset) begin
        phase = 0;
      end else begin
        phase = (phase + 1) % SLOT_CYCLES;
      end
      was_reset = in_reset;

      slot_bus.phase = PHASE_W'(phase);
      slot_bus.slot  = slot_bus.slot + ((phase == 0) ? 16'd1 : 16'd0);
      draw_lanes(phase);
      if (phase == 0) begin
        draw_selects();
      end else begin
        // Selects outside phase 0 are noise and must be ignored
        for (int j = 0; j < NUM_PORTS; j++) begin
          longint unsigned noise;
          noise = next_random();
          xsel.valid[j]      = noise[0];
          xsel.input_port[j] = PORT_W'(noise[31:8] % NUM_PORTS);
        end
      end

      // Model of this cycle's beats
      if (in_reset) begin
        model_select_valid = '0;
        expect_valid[1]    = '0;
        expect_sop[1]      = '0;
        expect_valid[2]    = '0;
        expect_sop[2]      = '0;
      end else begin
        if (phase == 0) begin
          model_select_valid = xsel.valid;
          model_select_port  = xsel.input_port;
        end
        for (int j = 0; j < NUM_PORTS; j++) begin
          int source;
          source = int'(model_select_port[j]);
          expect_valid[XBAR_LATENCY][j] = model_select_valid[j] && drive_valid[source];
          expect_sop[XBAR_LATENCY][j]   = model_select_valid[j] && drive_valid[source] && drive_sop[source];
          expect_data[XBAR_LATENCY][j]  = drive_data[source];
        end
      end
    end

    $display("%0d beats and %0d idle outputs checked, %0d shared inputs, %0d empty selects",
             beats_checked, idle_checked, shared_selects, empty_selects);
    if (beats_checked < slots * NUM_PORTS) begin
      errors++;
      $error("only %0d beats checked", beats_checked);
    end
    if (shared_selects == 0 || empty_selects == 0) begin
      errors++;
      $error("select patterns not covered");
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
      if (cycle_count > slots * SLOT_CYCLES + 1000) begin
        $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycle_count);
      end
    end
  end

endmodule
