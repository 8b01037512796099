// ============================================================================
// mps_vbm_mark_chk.sv : congestion marking assertions
// ============================================================================

module mps_vbm_mark_chk
  import mps_pkg::*;
#(
  parameter  int NUM_PORTS  = 16,
  parameter  int NUM_CELLS  = 512,
  localparam int PORT_W     = $clog2(NUM_PORTS),
  localparam int NUM_QUEUES = NUM_PORTS * NUM_CLASSES + NUM_CLASSES,
  localparam int CELL_W     = $clog2(NUM_CELLS),
  localparam int COUNT_W    = CELL_W + 1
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

  input logic [ NUM_QUEUES-1:0][COUNT_W-1:0] queue_lengths,
  input logic [NUM_CLASSES-1:0][COUNT_W-1:0] mc_length,
  input logic [NUM_CLASSES-1:0][COUNT_W-1:0] class_counts,

  input logic                   deq_valid,
  input logic [     PORT_W-1:0] pick_output,
  input logic [    CLASS_W-1:0] pick_class,
  input logic [NUM_CLASSES-1:0] promote,
  input logic [NUM_CLASSES-1:0] opening,
  input logic                   input_flush,
  input logic [    CLASS_W-1:0] grant_class,
  input logic                   mc_arrival_valid,
  input logic [    CLASS_W-1:0] mc_arrival_class,

  input logic [MARK_LFSR_W-1:0] random,
  input logic                   uc_mark,
  input logic [NUM_CLASSES-1:0] head_mark,
  input logic                   marked,

  input logic                lane_sop,
  input logic [HEADER_W-1:0] lane_header
);

  typedef struct {
    bit enable;
    int queue_min;
    int queue_max;
    int queue_slope;
    int class_min;
    int class_max;
    int class_slope;
  } settings_t;

  typedef struct {
    bit valid;
    bit head;
    int cls;
    bit enable;
    bit queue_trigger;
    bit class_trigger;
    bit queue_full;
    bit class_full;
    bit below;
    bit mark;
  } decision_t;

  // --------------------------------------------------------------------------
  // Reference rule
  // --------------------------------------------------------------------------
  function automatic bit trigger(int depth, int low, int high, int slope, int r);
    longint excess;
    excess = longint'(depth) - longint'(low);
    return (depth >= high) || ((depth >= low) && (longint'(r) < excess * longint'(slope)));
  endfunction

  function automatic int smaller(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic logic [MARK_LFSR_W-1:0] step16(logic [MARK_LFSR_W-1:0] state);
    for (int step = 0; step < 16; step++) begin
      state = {state[14:0], state[15] ^ state[14] ^ state[12] ^ state[3]};
    end
    return state;
  endfunction

  function automatic logic [MARK_LFSR_W-1:0] seed_of(logic [MARK_LFSR_W-1:0] seed);
    logic [MARK_LFSR_W-1:0] state;
    state = seed ^ MARK_LFSR_W'(32'h9E37 * (int'(port_id) + 1));
    if (state == '0) state = 16'd1;
    return state;
  endfunction

  settings_t                   sampled            [NUM_CLASSES];
  int                          sampled_random;
  bit                          promote_seen;
  int                          promote_class_seen;
  bit                          open_seen;
  int                          open_class_seen;
  bit                          load_pending;
  logic      [MARK_LFSR_W-1:0] random_expected;

  function automatic decision_t decide(bit valid, bit head, int cls, int queue_depth,
                                       int class_depth);
    decision_t decision;
    settings_t set;
    set = sampled[cls];
    decision.valid = valid;
    decision.head = head;
    decision.cls = cls;
    decision.enable = set.enable;
    decision.queue_full = queue_depth >= set.queue_max;
    decision.class_full = class_depth >= set.class_max;
    decision.queue_trigger =
      trigger(queue_depth, set.queue_min, set.queue_max, set.queue_slope, sampled_random);
    decision.class_trigger =
      trigger(class_depth, set.class_min, set.class_max, set.class_slope, sampled_random);
    decision.below = (queue_depth < smaller(set.queue_min, set.queue_max)) &&
      (class_depth < smaller(set.class_min, set.class_max));
    decision.mark = set.enable && (decision.queue_trigger || decision.class_trigger);
    return decision;
  endfunction

  // --------------------------------------------------------------------------
  // Registers, random value and new heads as in phases 6 and 7
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (phase == 3'd7) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        sampled[c] <= '{
          enable: mark_enable[c],
          queue_min: int'(queue_min[c]),
          queue_max: int'(queue_max[c]),
          queue_slope: int'(queue_slope[c]),
          class_min: int'(class_min[c]),
          class_max: int'(class_max[c]),
          class_slope: int'(class_slope[c])
        };
      end
      sampled_random <= int'(random);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      promote_seen <= 1'b0;
      open_seen    <= 1'b0;
    end else if (phase == PHASE_EVENT) begin
      promote_seen       <= (promote != '0) && !input_flush;
      promote_class_seen <= int'(grant_class);
      open_seen          <= (opening != '0) && !input_flush;
      open_class_seen    <= int'(mc_arrival_class);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_pending <= 1'b0;
    end else if (phase == 3'd7) begin
      load_pending    <= 1'b0;
      random_expected <= (load_pending || seed_load) ? seed_of(mark_seed) : step16(random);
    end else if (seed_load) begin
      load_pending <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Decisions, formed from the depths of phases 0 and 1
  // --------------------------------------------------------------------------
  decision_t grant_decision;
  decision_t open_decision;
  decision_t checked;
  logic      result;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_decision.valid <= 1'b0;
      open_decision.valid  <= 1'b0;
    end else begin
      if (phase == 3'd0) begin
        if (deq_valid) begin
          grant_decision <= decide(
            1'b1,
            1'b0,
            int'(pick_class),
            int'(queue_lengths[{
              pick_output, pick_class
            }]),
            int'(class_counts[pick_class])
          );
        end else begin
          grant_decision <= decide(
            promote_seen,
            1'b1,
            promote_class_seen,
            int'(mc_length[promote_class_seen]),
            int'(class_counts[promote_class_seen])
          );
        end
      end
      if (phase == 3'd1) begin
        open_decision <= decide(
          open_seen,
          1'b1,
          open_class_seen,
          int'(mc_length[open_class_seen]),
          int'(class_counts[open_class_seen])
        );
      end
    end
  end

  // The decision of the grant is complete in phase 3 and that of an opened
  // head in phase 4
  always_comb begin
    checked       = '{default: 0};
    checked.valid = 1'b0;
    if (phase == 3'd3) begin
      checked = grant_decision;
    end else if (phase == 3'd4) begin
      checked = open_decision;
    end
    result = checked.head ? head_mark[checked.cls] : uc_mark;
  end

  // --------------------------------------------------------------------------
  // Rule ends and the exact rule
  // --------------------------------------------------------------------------
  a_mark_off :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  checked.valid && (!checked.enable || checked.below)
                                  |-> !result && !marked);
  a_mark_on :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  checked.valid && checked.enable
                                  && (checked.queue_full || checked.class_full)
                                  |-> result && marked);
  a_mark_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  checked.valid |-> (result == checked.mark)
                                  && (marked == checked.mark));
  a_marked_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) !checked.valid |-> !marked);
  a_mark_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  (phase != 3'd3) && (phase != 3'd4)
                                  |-> $stable(
    uc_mark
  ) && $stable(
    head_mark
  ));

  // --------------------------------------------------------------------------
  // Depths and new heads
  // --------------------------------------------------------------------------
  a_depth_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  (phase == 3'd0) || (phase == 3'd1)
                                  |-> $stable(
    queue_lengths
  ) && $stable(
    mc_length
  ) && $stable(
    class_counts
  ));
  a_open_arrival :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  (phase == PHASE_EVENT) && (opening != '0)
                                  |-> mc_arrival_valid
                                  && (opening == (NUM_CLASSES'(1) << mc_arrival_class)));
  a_one_promote :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(promote));
  a_grant_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  (phase == 3'd0) |-> !(deq_valid && promote_seen));

  // --------------------------------------------------------------------------
  // Random value
  // --------------------------------------------------------------------------
  a_lfsr_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) random != '0);
  a_lfsr_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
    rst_n
  ) |-> (random == seed_of(
    MARK_SEED_RESET
  )));
  a_lfsr_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
    rst_n
  ) && (phase == 3'd0) |-> (random == random_expected));
  a_lfsr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
    rst_n
  ) && (phase != 3'd0) |-> $stable(
    random
  ));

  // --------------------------------------------------------------------------
  // Lane
  // --------------------------------------------------------------------------
  // Only the type and ce of the header are checked
  /* verilator lint_off UNUSEDSIGNAL */
  cell_header_t header;
  /* verilator lint_on UNUSEDSIGNAL */

  assign header = cell_header_t'(lane_header);

  a_null_unmarked :
  assert property (@(posedge clk) disable iff (!rst_n)
                                  lane_sop && (header.cell_type == CELL_NULL) |-> !header.ce);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  cov_queue_only :
  cover property (@(posedge clk) disable iff (!rst_n)
                                 checked.valid && checked.enable && checked.queue_trigger
                                 && !checked.class_trigger);
  cov_class_only :
  cover property (@(posedge clk) disable iff (!rst_n)
                                 checked.valid && checked.enable && !checked.queue_trigger
                                 && checked.class_trigger);
  cov_both :
  cover property (@(posedge clk) disable iff (!rst_n)
                                 checked.valid && checked.enable && checked.queue_trigger
                                 && checked.class_trigger);
  cov_ramp_mark :
  cover property (@(posedge clk) disable iff (!rst_n)
                                 checked.valid && checked.mark && !checked.queue_full
                                 && !checked.class_full);
  cov_mc_mark :
  cover property (@(posedge clk) disable iff (!rst_n)
                                 checked.valid && checked.head && checked.mark);

endmodule

bind mps_vbm mps_vbm_mark_chk #(
  .NUM_PORTS(NUM_PORTS),
  .NUM_CELLS(NUM_CELLS)
) u_mark_chk (
  .clk             (clk),
  .rst_n           (rst_n),
  .phase           (phase),
  .port_id         (port_id),
  .mark_enable     (cfg.mark_enable),
  .mark_seed       (cfg.mark_seed),
  .seed_load       (cfg.seed_load),
  .queue_min       (cfg.mark_queue_min),
  .queue_max       (cfg.mark_queue_max),
  .queue_slope     (cfg.mark_queue_slope),
  .class_min       (cfg.mark_class_min),
  .class_max       (cfg.mark_class_max),
  .class_slope     (cfg.mark_class_slope),
  .queue_lengths   (queue_lengths),
  .mc_length       (mc_length),
  .class_counts    (class_counts),
  .deq_valid       (deq_valid),
  .pick_output     (pick_output),
  .pick_class      (pick_class),
  .promote         (promote),
  .opening         (opening),
  .input_flush     (input_flush),
  .grant_class     (grant.mc_class),
  .mc_arrival_valid(mc_arrival_valid),
  .mc_arrival_class(mc_arrival_class),
  .random          (u_mark.random),
  .uc_mark         (uc_mark),
  .head_mark       (head_mark),
  .marked          (stat.cell_marked),
  .lane_sop        (lane.sop),
  .lane_header     (lane.data[HEADER_W-1:0])
);
