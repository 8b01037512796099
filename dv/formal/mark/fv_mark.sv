// ============================================================================
// fv_mark.sv : formal harness of the marking decision
// ============================================================================

module fv_mark
  import mps_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic [1:0] port_id,

  input logic [NUM_CLASSES-1:0]                   mark_enable,
  input logic [MARK_LFSR_W-1:0]                   mark_seed,
  input logic                                     seed_load,
  input logic [NUM_CLASSES-1:0][MARK_DEPTH_W-1:0] queue_min,
  input logic [NUM_CLASSES-1:0][MARK_DEPTH_W-1:0] queue_max,
  input logic [NUM_CLASSES-1:0][MARK_SLOPE_W-1:0] queue_slope,
  input logic [NUM_CLASSES-1:0][MARK_DEPTH_W-1:0] class_min,
  input logic [NUM_CLASSES-1:0][MARK_DEPTH_W-1:0] class_max,
  input logic [NUM_CLASSES-1:0][MARK_SLOPE_W-1:0] class_slope,

  input logic [ NUM_CLASSES-1:0][MARK_DEPTH_W-1:0] class_depth,
  input logic [ NUM_CLASSES-1:0][MARK_DEPTH_W-1:0] mc_depth,
  input logic [MARK_DEPTH_W-1:0]                   uc_depth,

  input logic               uc_valid,
  input logic [CLASS_W-1:0] uc_class,
  input logic               promote_valid,
  input logic [CLASS_W-1:0] promote_class,
  input logic               open_valid,
  input logic [CLASS_W-1:0] open_class
);

  localparam int NUM_PORTS = 4;
  localparam int NUM_CELLS = 1024;

  // --------------------------------------------------------------------------
  // Reset and phase
  // --------------------------------------------------------------------------
  logic               initial_cycle = 1'b1;
  logic [PHASE_W-1:0] phase;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
  end

  always_comb begin
    if (initial_cycle) begin
      assume (!rst_n);
    end
  end

  // A unicast pick exists only from the end of phase 7 of the first slot
  logic first_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase      <= '0;
      first_slot <= 1'b1;
    end else begin
      phase <= phase + 3'd1;
      if (phase == 3'd7) begin
        first_slot <= 1'b0;
      end
    end
  end

  always_comb begin
    if (first_slot) begin
      assume (!uc_valid);
    end
  end

  // --------------------------------------------------------------------------
  // Depths hold their phase-7 values through phase 1
  // --------------------------------------------------------------------------
  logic [ NUM_CLASSES-1:0][MARK_DEPTH_W-1:0] class_depth_q;
  logic [ NUM_CLASSES-1:0][MARK_DEPTH_W-1:0] mc_depth_q;
  logic [MARK_DEPTH_W-1:0]                   uc_depth_q;

  always_ff @(posedge clk) begin
    class_depth_q <= class_depth;
    mc_depth_q    <= mc_depth;
    uc_depth_q    <= uc_depth;
  end

  always_comb begin
    if (rst_n && !initial_cycle && ((phase == 3'd0) || (phase == 3'd1))) begin
      assume (class_depth == class_depth_q);
      assume (mc_depth == mc_depth_q);
      assume (uc_depth == uc_depth_q);
    end
  end

  // --------------------------------------------------------------------------
  // Decision under proof
  // --------------------------------------------------------------------------
  logic                   uc_mark;
  logic [NUM_CLASSES-1:0] head_mark;
  logic                   marked;

  mps_vbm_mark #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_CELLS(NUM_CELLS)
  ) u_mark (
    .clk          (clk),
    .rst_n        (rst_n),
    .phase        (phase),
    .port_id      (port_id),
    .mark_enable  (mark_enable),
    .mark_seed    (mark_seed),
    .seed_load    (seed_load),
    .queue_min    (queue_min),
    .queue_max    (queue_max),
    .queue_slope  (queue_slope),
    .class_min    (class_min),
    .class_max    (class_max),
    .class_slope  (class_slope),
    .class_depth  (class_depth),
    .mc_depth     (mc_depth),
    .uc_depth     (uc_depth),
    .uc_valid     (uc_valid),
    .uc_class     (uc_class),
    .promote_valid(promote_valid),
    .promote_class(promote_class),
    .open_valid   (open_valid),
    .open_class   (open_class),
    .uc_mark      (uc_mark),
    .head_mark    (head_mark),
    .marked       (marked)
  );

  // --------------------------------------------------------------------------
  // Rule ends from the registers of phase 7
  // --------------------------------------------------------------------------
  logic [NUM_CLASSES-1:0]                   enable_q;
  logic [NUM_CLASSES-1:0][MARK_DEPTH_W-1:0] queue_min_q;
  logic [NUM_CLASSES-1:0][MARK_DEPTH_W-1:0] queue_max_q;
  logic [NUM_CLASSES-1:0][MARK_DEPTH_W-1:0] class_min_q;
  logic [NUM_CLASSES-1:0][MARK_DEPTH_W-1:0] class_max_q;
  logic                                     promote_q;
  logic [    CLASS_W-1:0]                   promote_class_q;
  logic                                     open_q;
  logic [    CLASS_W-1:0]                   open_class_q;

  always_ff @(posedge clk) begin
    if (phase == 3'd7) begin
      enable_q    <= mark_enable;
      queue_min_q <= queue_min;
      queue_max_q <= queue_max;
      class_min_q <= class_min;
      class_max_q <= class_max;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      promote_q <= 1'b0;
      open_q    <= 1'b0;
    end else if (phase == PHASE_EVENT) begin
      promote_q       <= promote_valid;
      promote_class_q <= promote_class;
      open_q          <= open_valid;
      open_class_q    <= open_class;
    end
  end

  // One decision in flight per kind, formed in phase 0 or 1 and checked once
  // the unit has presented its result
  typedef struct packed {
    logic               valid;
    logic               head;
    logic [CLASS_W-1:0] cls;
    logic               off;
    logic               on;
  } expect_t;

  function automatic expect_t expect_of(
    input logic valid, input logic head, input logic [CLASS_W-1:0] cls,
    input logic [MARK_DEPTH_W-1:0] queue_depth, input logic [MARK_DEPTH_W-1:0] class_depth_now);
    expect_t                    result;
    logic    [MARK_DEPTH_W-1:0] queue_low;
    logic    [MARK_DEPTH_W-1:0] class_low;
    queue_low = (queue_min_q[cls] < queue_max_q[cls]) ? queue_min_q[cls] : queue_max_q[cls];
    class_low = (class_min_q[cls] < class_max_q[cls]) ? class_min_q[cls] : class_max_q[cls];
    result.valid = valid;
    result.head = head;
    result.cls = cls;
    result.off = !enable_q[cls] || ((queue_depth < queue_low) && (class_depth_now < class_low));
    result.on = enable_q[cls]
                && ((queue_depth >= queue_max_q[cls]) || (class_depth_now >= class_max_q[cls]));
    return result;
  endfunction

  expect_t grant_expect;
  expect_t open_expect;
  expect_t checked;
  logic    result;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_expect <= '0;
      open_expect  <= '0;
    end else begin
      if (phase == 3'd0) begin
        if (uc_valid) begin
          grant_expect <= expect_of(1'b1, 1'b0, uc_class, uc_depth, class_depth[uc_class]);
        end else begin
          grant_expect <= expect_of(
            promote_q,
            1'b1,
            promote_class_q,
            mc_depth[promote_class_q],
            class_depth[promote_class_q]
          );
        end
      end
      if (phase == 3'd1) begin
        open_expect <=
          expect_of(open_q, 1'b1, open_class_q, mc_depth[open_class_q], class_depth[open_class_q]);
      end
    end
  end

  always_comb begin
    checked = '0;
    if (phase == 3'd3) begin
      checked = grant_expect;
    end else if (phase == 3'd4) begin
      checked = open_expect;
    end
    result = checked.head ? head_mark[checked.cls] : uc_mark;
  end

  // A multicast decision of the same slot never names the unicast result, so
  // the two checks of a slot read different registers
  always_comb begin
    if (rst_n && !initial_cycle) begin
      if (checked.valid && checked.off) begin
        a_mark_off : assert (!result && !marked);
      end
      if (checked.valid && checked.on) begin
        a_mark_on : assert (result && marked);
      end
      if (!checked.valid) begin
        a_no_pulse : assert (!marked);
      end
    end
  end

endmodule
