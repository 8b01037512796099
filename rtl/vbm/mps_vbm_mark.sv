// ============================================================================
// mps_vbm_mark.sv : congestion marking decision and random value
// ============================================================================

module mps_vbm_mark
  import mps_pkg::*;
#(
  parameter  int NUM_PORTS = 16,
  parameter  int NUM_CELLS = 512,
  localparam int PORT_W    = $clog2(NUM_PORTS),
  localparam int CELL_W    = $clog2(NUM_CELLS),
  localparam int COUNT_W   = CELL_W + 1
) (
  input logic               clk,
  input logic               rst_n,
  input logic [PHASE_W-1:0] phase,
  input logic [ PORT_W-1:0] port_id,

  input logic [NUM_CLASSES-1:0]                   mark_enable,
  input logic [MARK_LFSR_W-1:0]                   mark_seed,
  input logic                                     seed_load,
  input logic [NUM_CLASSES-1:0][MARK_DEPTH_W-1:0] queue_min,
  input logic [NUM_CLASSES-1:0][MARK_DEPTH_W-1:0] queue_max,
  input logic [NUM_CLASSES-1:0][MARK_SLOPE_W-1:0] queue_slope,
  input logic [NUM_CLASSES-1:0][MARK_DEPTH_W-1:0] class_min,
  input logic [NUM_CLASSES-1:0][MARK_DEPTH_W-1:0] class_max,
  input logic [NUM_CLASSES-1:0][MARK_SLOPE_W-1:0] class_slope,

  input logic [NUM_CLASSES-1:0][COUNT_W-1:0] class_depth,
  input logic [NUM_CLASSES-1:0][COUNT_W-1:0] mc_depth,
  input logic [    COUNT_W-1:0]              uc_depth,

  input logic               uc_valid,
  input logic [CLASS_W-1:0] uc_class,
  input logic               promote_valid,
  input logic [CLASS_W-1:0] promote_class,
  input logic               open_valid,
  input logic [CLASS_W-1:0] open_class,

  output logic                   uc_mark,
  output logic [NUM_CLASSES-1:0] head_mark,
  output logic                   marked
);

  localparam logic [PHASE_W-1:0] PHASE_UPDATE = PHASE_EVENT;
  localparam logic [PHASE_W-1:0] PHASE_SAMPLE = 3'd7;
  localparam logic [PHASE_W-1:0] PHASE_GRANT_OPERANDS = 3'd0;
  localparam logic [PHASE_W-1:0] PHASE_OPEN_OPERANDS = 3'd1;
  localparam logic [PHASE_W-1:0] PHASE_RESET = '0;

  localparam logic [MARK_LFSR_W-1:0] TAPS = 16'hD008;  // taps 16, 15, 13 and 4

  typedef struct packed {
    logic                    enable;
    logic [MARK_DEPTH_W-1:0] queue_min;
    logic [MARK_DEPTH_W-1:0] queue_max;
    logic [MARK_SLOPE_W-1:0] queue_slope;
    logic [MARK_DEPTH_W-1:0] class_min;
    logic [MARK_DEPTH_W-1:0] class_max;
    logic [MARK_SLOPE_W-1:0] class_slope;
  } settings_t;

  typedef struct packed {
    logic                    valid;
    logic                    head;
    logic [CLASS_W-1:0]      cls;
    logic                    enable;
    logic                    queue_full;
    logic [MARK_DEPTH_W-1:0] queue_excess;
    logic [MARK_SLOPE_W-1:0] queue_slope;
    logic                    class_full;
    logic [MARK_DEPTH_W-1:0] class_excess;
    logic [MARK_SLOPE_W-1:0] class_slope;
  } operands_t;

  typedef struct packed {
    logic                      valid;
    logic                      head;
    logic [CLASS_W-1:0]        cls;
    logic                      enable;
    logic                      queue_full;
    logic [MARK_PRODUCT_W-1:0] queue_product;
    logic                      class_full;
    logic [MARK_PRODUCT_W-1:0] class_product;
  } products_t;

  // --------------------------------------------------------------------------
  // Phase-7 sample enable
  // --------------------------------------------------------------------------
  // Decoded one cycle ahead into a kept flop, which drives the load enable of
  // the register sample and the LFSR.
  logic [PHASE_W-1:0] phase_next;
  (* keep *)
  logic               sample;

  assign phase_next = phase + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample <= (PHASE_RESET == PHASE_SAMPLE);
    end else begin
      sample <= (phase_next == PHASE_SAMPLE);
    end
  end

  // --------------------------------------------------------------------------
  // Random value
  // --------------------------------------------------------------------------
  function automatic logic [MARK_LFSR_W-1:0] seed_state(input logic [MARK_LFSR_W-1:0] seed,
                                                        input logic [PORT_W-1:0] index);
    logic [MARK_LFSR_W-1:0] offset;
    offset     = MARK_SEED_STRIDE * (MARK_LFSR_W'(index) + MARK_LFSR_W'(1));
    seed_state = seed ^ offset;
    if (seed_state == '0) begin
      seed_state[0] = 1'b1;
    end
  endfunction

  logic [MARK_LFSR_W-1:0] random;
  logic [MARK_LFSR_W-1:0] random_next;
  logic [MARK_LFSR_W-1:0] random_q;
  logic                   seed_pending;

  // Sixteen steps unrolled, so every new bit is an XOR of present state bits
  always_comb begin
    random_next = random;
    for (int step = 0; step < MARK_LFSR_W; step++) begin
      random_next = {random_next[MARK_LFSR_W-2:0], ^(random_next & TAPS)};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      random       <= seed_state(MARK_SEED_RESET, port_id);
      random_q     <= '0;
      seed_pending <= 1'b0;
    end else if (sample) begin
      random       <= (seed_pending || seed_load) ? seed_state(mark_seed, port_id) : random_next;
      random_q     <= random;
      seed_pending <= 1'b0;
    end else if (seed_load) begin
      seed_pending <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Register sample
  // --------------------------------------------------------------------------
  // Every class is sampled, because the class of a unicast decision is only
  // known from the pick registered at the end of phase 7.
  settings_t [NUM_CLASSES-1:0] settings;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settings <= '0;
    end else if (sample) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        settings[c] <= '{
          enable: mark_enable[c],
          queue_min: queue_min[c],
          queue_max: queue_max[c],
          queue_slope: queue_slope[c],
          class_min: class_min[c],
          class_max: class_max[c],
          class_slope: class_slope[c]
        };
      end
    end
  end

  // --------------------------------------------------------------------------
  // New multicast heads
  // --------------------------------------------------------------------------
  logic               promote_q;
  logic [CLASS_W-1:0] promote_class_q;
  logic               open_q;
  logic [CLASS_W-1:0] open_class_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      promote_q       <= 1'b0;
      promote_class_q <= '0;
      open_q          <= 1'b0;
      open_class_q    <= '0;
    end else if (phase == PHASE_UPDATE) begin
      promote_q       <= promote_valid;
      promote_class_q <= promote_class;
      open_q          <= open_valid;
      open_class_q    <= open_class;
    end
  end

  // --------------------------------------------------------------------------
  // Operands
  // --------------------------------------------------------------------------
  // The decision of the grant takes phase 0 and the decision of a head opened
  // by the enqueue phase 1. The depths hold their phase-7 values until the
  // end of phase 1, and every later stage runs one cycle behind, so the two
  // share one pair of multipliers.
  logic                         pick;
  logic                         pick_head;
  logic      [     CLASS_W-1:0] pick_class;
  logic      [MARK_DEPTH_W-1:0] pick_queue_depth;
  logic      [MARK_DEPTH_W-1:0] pick_class_depth;
  settings_t                    pick_settings;
  operands_t                    operands;

  always_comb begin
    pick             = 1'b0;
    pick_head        = 1'b1;
    pick_class       = open_class_q;
    pick_queue_depth = MARK_DEPTH_W'(mc_depth[open_class_q]);
    if (phase == PHASE_GRANT_OPERANDS) begin
      pick       = uc_valid || promote_q;
      pick_head  = !uc_valid;
      pick_class = uc_valid ? uc_class : promote_class_q;
      if (uc_valid) begin
        pick_queue_depth = MARK_DEPTH_W'(uc_depth);
      end else begin
        pick_queue_depth = MARK_DEPTH_W'(mc_depth[promote_class_q]);
      end
    end else if (phase == PHASE_OPEN_OPERANDS) begin
      pick = open_q;
    end
    pick_class_depth = MARK_DEPTH_W'(class_depth[pick_class]);
    pick_settings    = settings[pick_class];
  end

  // Below its minimum a depth contributes no ramp
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operands <= '0;
    end else begin
      operands.valid <= pick;
      if (pick) begin
        operands.head <= pick_head;
        operands.cls <= pick_class;
        operands.enable <= pick_settings.enable;
        operands.queue_full <= pick_queue_depth >= pick_settings.queue_max;
        operands.queue_excess <= (pick_queue_depth >= pick_settings.queue_min)
                                 ? pick_queue_depth - pick_settings.queue_min : '0;
        operands.queue_slope <= pick_settings.queue_slope;
        operands.class_full <= pick_class_depth >= pick_settings.class_max;
        operands.class_excess <= (pick_class_depth >= pick_settings.class_min)
                                 ? pick_class_depth - pick_settings.class_min : '0;
        operands.class_slope <= pick_settings.class_slope;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Products
  // --------------------------------------------------------------------------
  products_t products;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      products <= '0;
    end else begin
      products.valid <= operands.valid;
      if (operands.valid) begin
        products.head <= operands.head;
        products.cls <= operands.cls;
        products.enable <= operands.enable;
        products.queue_full <= operands.queue_full;
        products.queue_product <= MARK_PRODUCT_W'(operands.queue_excess)
                                  * MARK_PRODUCT_W'(operands.queue_slope);
        products.class_full <= operands.class_full;
        products.class_product <= MARK_PRODUCT_W'(operands.class_excess)
                                  * MARK_PRODUCT_W'(operands.class_slope);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Compare and results
  // --------------------------------------------------------------------------
  logic queue_trigger;
  logic class_trigger;
  logic mark;

  assign queue_trigger = products.queue_full
                         || (MARK_PRODUCT_W'(random_q) < products.queue_product);
  assign class_trigger = products.class_full
                         || (MARK_PRODUCT_W'(random_q) < products.class_product);
  assign mark = products.enable && (queue_trigger || class_trigger);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uc_mark   <= 1'b0;
      head_mark <= '0;
      marked    <= 1'b0;
    end else begin
      marked <= products.valid && mark;
      if (products.valid && products.head) begin
        head_mark[products.cls] <= mark;
      end
      if (products.valid && !products.head) begin
        uc_mark <= mark;
      end
    end
  end

endmodule
