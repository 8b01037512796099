// ============================================================================
// mps_top_mark_ref.sv : cycle-level reference of the marking decisions
// ============================================================================

module mps_top_mark_ref
  import mps_bfm_pkg::*;
#(
  parameter int NUM_PORTS = 16,
  parameter int NUM_CELLS = 512
) (
  input logic                        clk,
  input logic                        rst_n,
  input logic [2:0]                  phase,
  input logic [NUM_PORTS-1:0]        cell_taken,
  input logic [NUM_PORTS-1:0][31:0]  cell_header,
  input logic [NUM_PORTS-1:0][1:0]   grant_kind,
  input logic [NUM_PORTS-1:0][7:0]   grant_output,
  input logic [NUM_PORTS-1:0][1:0]   grant_class,
  input logic [NUM_PORTS-1:0]        grant_free,
  input logic [NUM_PORTS-1:0]        lane_start,
  input logic [NUM_PORTS-1:0][31:0]  lane_header,
  input logic [NUM_PORTS-1:0]        flush_valid,
  input logic [NUM_PORTS-1:0][7:0]   flush_output,
  input logic [NUM_PORTS-1:0]        cell_marked,
  input logic [NUM_PORTS-1:0]        input_active,
  input logic [NUM_PORTS-1:0]        output_active,
  input logic [NUM_PORTS-1:0]        input_flushed,
  input logic [NUM_PORTS-1:0]        output_flushing,
  input logic                        psel,
  input logic                        penable,
  input logic                        pwrite,
  input logic [15:0]                 paddr,
  input logic [31:0]                 pwdata,
  input logic [3:0]                  pstrb,
  input logic                        pready
);

  localparam int NUM_CLASSES = 4;
  localparam int RING        = 8;
  localparam int PRINT_LIMIT = 30;
  localparam int BAND_CELLS  = 16;
  localparam int NUM_BANDS   = 130;
  localparam int SETTLE      = 32;


  localparam logic [15:0] SEED_STRIDE = 16'h9E37;

  localparam logic [1:0] KIND_UNICAST   = 2'd1;
  localparam logic [1:0] KIND_MULTICAST = 2'd2;
  localparam logic [1:0] KIND_RELEASE   = 2'd3;

  localparam logic [1:0] TYPE_NULL      = 2'd0;
  localparam logic [1:0] TYPE_UNICAST   = 2'd1;
  localparam logic [1:0] TYPE_MULTICAST = 2'd2;

  // Decision outcomes: a free outcome is one that the rule or the
  // specification leaves open
  localparam logic [1:0] OUTCOME_CLEAR = 2'd0;
  localparam logic [1:0] OUTCOME_SET   = 2'd1;
  localparam logic [1:0] OUTCOME_FREE  = 2'd2;

  // --------------------------------------------------------------------------
  // Settings and results
  // --------------------------------------------------------------------------
  bit          enabled;
  int unsigned errors;
  longint      decisions;
  longint      decided;
  longint      free_decisions;
  longint      marked;
  longint      lanes_compared;
  longint      lanes_free;
  longint      copies_compared;
  longint      null_cells;
  longint      same_slot;
  longint      free_slots;
  longint      pulses;
  longint      pulse_checks;

  // Marked fraction by class and band of q: below MIN, bands of 16 cells
  // from MIN, and at or above MAX
  longint      band_decisions[NUM_CLASSES][NUM_BANDS];
  longint      band_marked[NUM_CLASSES][NUM_BANDS];
  real         band_expected[NUM_CLASSES][NUM_BANDS];
  int          band_min[NUM_CLASSES];
  int          band_max[NUM_CLASSES];

  // --------------------------------------------------------------------------
  // Marking registers as written on APB
  // --------------------------------------------------------------------------
  typedef struct {
    logic [3:0]                  enable;
    logic [15:0]                 seed;
    logic [NUM_CLASSES-1:0][10:0] queue_min;
    logic [NUM_CLASSES-1:0][10:0] queue_max;
    logic [NUM_CLASSES-1:0][15:0] queue_slope;
    logic [NUM_CLASSES-1:0][10:0] class_min;
    logic [NUM_CLASSES-1:0][10:0] class_max;
    logic [NUM_CLASSES-1:0][15:0] class_slope;
  } mark_regs_t;

  mark_regs_t  regs;
  logic        seed_load;

  function automatic mark_regs_t reset_regs();
    mark_regs_t value;
    value.enable = '0;
    value.seed   = 16'hACE1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      value.queue_min[c]   = 11'd16;
      value.queue_max[c]   = 11'd64;
      value.queue_slope[c] = 16'h0555;
      value.class_min[c]   = 11'd64;
      value.class_max[c]   = 11'd256;
      value.class_slope[c] = 16'h0155;
    end
    return value;
  endfunction

  task automatic register_write(input logic [15:0] address, input logic [31:0] data,
                                input logic [3:0] strobe);
    logic [31:0] value;
    int          c;
    c = (address - ADDR_MARK_QUEUE_LIMITS) / 16;
    if (address == ADDR_CONTROL && strobe[0] && data[0]) seed_load = 1'b1;
    if (address == ADDR_MARK_ENABLE) regs.enable = 4'(mps_bfm_pkg::merge_strobe(32'(regs.enable), data, strobe));
    if (address == ADDR_MARK_SEED) regs.seed = 16'(mps_bfm_pkg::merge_strobe(32'(regs.seed), data, strobe));
    if (address < ADDR_MARK_QUEUE_LIMITS || address >= ADDR_MARK_QUEUE_LIMITS + 16'(16 * NUM_CLASSES))
      return;
    case (address[3:0])
      4'h0: begin
        value = mps_bfm_pkg::merge_strobe({5'd0, regs.queue_max[c], 5'd0, regs.queue_min[c]}, data, strobe);
        regs.queue_min[c] = value[10:0];
        regs.queue_max[c] = value[26:16];
      end
      4'h4: regs.queue_slope[c] = 16'(mps_bfm_pkg::merge_strobe(32'(regs.queue_slope[c]), data, strobe));
      4'h8: begin
        value = mps_bfm_pkg::merge_strobe({5'd0, regs.class_max[c], 5'd0, regs.class_min[c]}, data, strobe);
        regs.class_min[c] = value[10:0];
        regs.class_max[c] = value[26:16];
      end
      default: regs.class_slope[c] = 16'(mps_bfm_pkg::merge_strobe(32'(regs.class_slope[c]), data, strobe));
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Random value
  // --------------------------------------------------------------------------
  logic [15:0] lfsr[NUM_PORTS];

  function automatic logic [15:0] lfsr_step(input logic [15:0] state);
    return {state[14:0], state[15] ^ state[14] ^ state[12] ^ state[3]};
  endfunction

  function automatic logic [15:0] lfsr_step16(input logic [15:0] state);
    logic [15:0] value;
    value = state;
    for (int k = 0; k < 16; k++) value = lfsr_step(value);
    return value;
  endfunction

  function automatic logic [15:0] seed_state(input logic [15:0] seed, input int port);
    logic [15:0] value;
    value = seed ^ 16'(SEED_STRIDE * 16'(port + 1));
    return (value == 16'h0) ? 16'h0001 : value;
  endfunction

  // --------------------------------------------------------------------------
  // Events of one slot, kept until the lane shows the cell of its grants
  // --------------------------------------------------------------------------
  typedef struct {
    longint                            slot;
    logic [NUM_PORTS-1:0]              enq_valid;
    logic [NUM_PORTS-1:0][31:0]        enq_header;
    logic [NUM_PORTS-1:0]              enq_input_sure;
    logic [NUM_PORTS-1:0]              enq_input_on;
    logic [NUM_PORTS-1:0]              enq_output_sure;
    logic [NUM_PORTS-1:0]              enq_output_on;
    logic [NUM_PORTS-1:0][1:0]         kind;
    logic [NUM_PORTS-1:0][7:0]         grant_output;
    logic [NUM_PORTS-1:0][1:0]         grant_class;
    logic [NUM_PORTS-1:0]              grant_free;
    logic [NUM_PORTS-1:0]              lane_seen;
    logic [NUM_PORTS-1:0][31:0]        lane_header;
    logic [NUM_PORTS-1:0]              flush_valid;
    logic [NUM_PORTS-1:0][7:0]         flush_output;
    logic [NUM_PORTS-1:0]              input_low;
    logic [NUM_PORTS-1:0]              output_low;
    logic [NUM_PORTS-1:0]              input_done;
    logic [NUM_PORTS-1:0]              output_done;
    logic [NUM_PORTS-1:0]              flushing;
    mark_regs_t                        regs;
    logic [NUM_PORTS-1:0][15:0]        random;
    longint                            pulses[NUM_PORTS];
  } slot_record_t;

  slot_record_t record[RING];
  longint       slot_count;
  longint       pulse_total[NUM_PORTS];
  logic [NUM_PORTS-1:0] input_history[4];
  logic [NUM_PORTS-1:0] output_history[4];
  longint       input_low_cycles[NUM_PORTS];
  longint       output_low_cycles[NUM_PORTS];

  // --------------------------------------------------------------------------
  // Queues: unicast lengths as a range (lo, hi) where a discard is not
  // known, multicast queues cell by cell with the outcome of the head
  // --------------------------------------------------------------------------
  int           queue_lo[NUM_PORTS][NUM_PORTS][NUM_CLASSES];
  int           queue_hi[NUM_PORTS][NUM_PORTS][NUM_CLASSES];
  logic [1:0]   mcast_queue[NUM_PORTS][NUM_CLASSES][$];
  bit           head_decided[NUM_PORTS][NUM_CLASSES];
  bit           input_unknown[NUM_PORTS];
  bit           input_empty[NUM_PORTS];
  longint       expected_lo[NUM_PORTS];
  longint       expected_hi[NUM_PORTS];

  function automatic void fail(input string message);
    errors++;
    if (errors <= PRINT_LIMIT) $error("mark reference: %s", message);
  endfunction

  task automatic clear_record(input int index, input longint slot);
    record[index].slot            = slot;
    record[index].enq_valid       = '0;
    record[index].enq_header      = '0;
    record[index].enq_input_sure  = '0;
    record[index].enq_input_on    = '0;
    record[index].enq_output_sure = '0;
    record[index].enq_output_on   = '0;
    record[index].kind            = '0;
    record[index].grant_output    = '0;
    record[index].grant_class     = '0;
    record[index].grant_free      = '0;
    record[index].lane_seen       = '0;
    record[index].lane_header     = '0;
    record[index].flush_valid     = '0;
    record[index].flush_output    = '0;
    record[index].input_low       = '0;
    record[index].output_low      = '0;
    record[index].input_done      = '0;
    record[index].output_done     = '0;
    record[index].flushing        = '0;
    record[index].random          = '0;
    for (int i = 0; i < NUM_PORTS; i++) record[index].pulses[i] = 0;
  endtask

  task automatic clear_state();
    regs       = reset_regs();
    seed_load  = 1'b0;
    slot_count = 0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      lfsr[i]              = seed_state(regs.seed, i);
      pulse_total[i]       = 0;
      expected_lo[i]       = 0;
      expected_hi[i]       = 0;
      input_unknown[i]     = 1'b0;
      input_empty[i]       = 1'b0;
      input_low_cycles[i]  = 0;
      output_low_cycles[i] = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        mcast_queue[i][c].delete();
        head_decided[i][c] = 1'b0;
        for (int o = 0; o < NUM_PORTS; o++) begin
          queue_lo[i][o][c] = 0;
          queue_hi[i][o][c] = 0;
        end
      end
    end
    for (int h = 0; h < 4; h++) begin
      input_history[h]  = '1;
      output_history[h] = '1;
    end
    for (int r = 0; r < RING; r++) clear_record(r, -1);
    clear_record(0, 0);
  endtask

  initial begin
    enabled         = 1'b0;
    errors          = 0;
    decisions       = 0;
    decided         = 0;
    free_decisions  = 0;
    marked          = 0;
    lanes_compared  = 0;
    lanes_free      = 0;
    copies_compared = 0;
    null_cells      = 0;
    same_slot       = 0;
    free_slots      = 0;
    pulses          = 0;
    pulse_checks    = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      band_min[c] = 0;
      band_max[c] = 0;
      for (int b = 0; b < NUM_BANDS; b++) begin
        band_decisions[c][b] = 0;
        band_marked[c][b]    = 0;
        band_expected[c][b]  = 0.0;
      end
    end
    clear_state();
  end

  // --------------------------------------------------------------------------
  // Decision rule
  // --------------------------------------------------------------------------
  function automatic bit trigger(input int depth, input int minimum, input int maximum,
                                 input int slope, input int random);
    if (depth >= maximum) return 1'b1;
    if (depth < minimum) return 1'b0;
    return longint'(random) < longint'(depth - minimum) * longint'(slope);
  endfunction

  function automatic bit rule(input mark_regs_t setting, input int c, input int q, input int n,
                              input int random);
    return setting.enable[c] &&
           (trigger(q, int'(setting.queue_min[c]), int'(setting.queue_max[c]), int'(setting.queue_slope[c]), random) ||
            trigger(n, int'(setting.class_min[c]), int'(setting.class_max[c]), int'(setting.class_slope[c]), random));
  endfunction

  // Chance of a mark over the 65,535 values of r, for the band figures
  function automatic real chance(input mark_regs_t setting, input int c, input int q, input int n);
    longint product;
    longint widest;
    if (!setting.enable[c]) return 0.0;
    if (q >= int'(setting.queue_max[c]) || n >= int'(setting.class_max[c])) return 1.0;
    widest = 0;
    if (q >= int'(setting.queue_min[c])) begin
      product = longint'(q - int'(setting.queue_min[c])) * longint'(setting.queue_slope[c]);
      if (product > widest) widest = product;
    end
    if (n >= int'(setting.class_min[c])) begin
      product = longint'(n - int'(setting.class_min[c])) * longint'(setting.class_slope[c]);
      if (product > widest) widest = product;
    end
    if (widest >= 65536) return 1.0;
    if (widest <= 1) return 0.0;
    return real'(widest - 1) / 65535.0;
  endfunction

  function automatic int class_lo(input int i, input int c);
    int total;
    total = mcast_queue[i][c].size();
    for (int o = 0; o < NUM_PORTS; o++) total += queue_lo[i][o][c];
    return total;
  endfunction

  function automatic int class_hi(input int i, input int c);
    int total;
    total = mcast_queue[i][c].size();
    for (int o = 0; o < NUM_PORTS; o++) total += queue_hi[i][o][c];
    return total;
  endfunction

  // One decision: the rule at both ends of the depth ranges, which decides
  // the cell when they agree because the rule only grows with either depth
  function automatic logic [1:0] decide(input slot_record_t slot_events, input int i, input int c,
                                        input int q_lo, input int q_hi, input bit free);
    logic [1:0] outcome;
    bit         low_mark;
    bit         high_mark;
    int         n_lo;
    int         n_hi;
    int         band;
    n_lo      = class_lo(i, c);
    n_hi      = class_hi(i, c);
    if (n_lo > NUM_CELLS && !input_unknown[i])
      fail($sformatf("input %0d: class %0d holds %0d cells in the reference, more than the buffer",
                     i, c, n_lo));
    low_mark  = rule(slot_events.regs, c, q_lo, n_lo, int'(slot_events.random[i]));
    high_mark = rule(slot_events.regs, c, q_hi, n_hi, int'(slot_events.random[i]));
    decisions++;
    if (slot_events.regs.enable[c] && (free || input_unknown[i] || low_mark != high_mark)) begin
      free_decisions++;
      expected_hi[i]++;
      return OUTCOME_FREE;
    end
    decided++;
    outcome = low_mark ? OUTCOME_SET : OUTCOME_CLEAR;
    expected_lo[i] += low_mark;
    expected_hi[i] += low_mark;
    marked += low_mark;

    // Band of q
    if (slot_events.regs.enable[c]) begin
      band_min[c] = int'(slot_events.regs.queue_min[c]);
      band_max[c] = int'(slot_events.regs.queue_max[c]);
      if (q_lo < band_min[c]) band = 0;
      else if (q_lo >= band_max[c]) band = NUM_BANDS - 1;
      else band = 1 + (q_lo - band_min[c]) / BAND_CELLS;
      if (band > NUM_BANDS - 2 && q_lo < band_max[c]) band = NUM_BANDS - 2;
      band_decisions[c][band]++;
      band_marked[c][band] += low_mark;
      band_expected[c][band] += chance(slot_events.regs, c, q_lo, n_lo);
    end
    return outcome;
  endfunction

  task automatic compare(input int i, input longint slot, input logic [1:0] outcome,
                         input logic ce, input string what);
    if (outcome == OUTCOME_FREE) begin
      lanes_free++;
      return;
    end
    lanes_compared++;
    if (ce !== outcome[0])
      fail($sformatf("input %0d, %s granted in slot %0d: ce %b on the lane, the rule gives %0d",
                     i, what, slot, ce, outcome[0]));
  endtask

  // --------------------------------------------------------------------------
  // Update and decisions of one slot, made once the lane has shown the
  // cells of its grants and of the grants of the slot before
  // --------------------------------------------------------------------------
  task automatic process_slot(input longint slot);
    slot_record_t now;
    slot_record_t earlier;
    slot_record_t later;
    logic [31:0]  header;
    int           c;
    int           o;
    bit           free;
    logic [1:0]   outcome;
    now    = record[slot % RING];
    earlier = record[(slot + RING - 1) % RING];
    later   = record[(slot + 1) % RING];
    if (now.slot != slot) return;

    for (int i = 0; i < NUM_PORTS; i++) begin
      // Every decision of the input is free from the disable until its
      // flush has completed, and the input is empty from then until the enable
      if (now.input_low[i] && !input_empty[i]) input_unknown[i] = 1'b1;
      if (!now.input_low[i]) input_empty[i] = 1'b0;

      // Enqueue of the slot, counted unless the buffer manager discards it
      if (now.enq_valid[i]) begin
        header = now.enq_header[i];
        c      = int'(header[3:2]);
        if (!now.enq_input_sure[i]) begin
          input_unknown[i] = 1'b1;
        end else if (!now.enq_input_on[i]) begin
          // discarded at an inactive input
        end else if (header[1:0] == TYPE_MULTICAST) begin
          mcast_queue[i][c].push_back(OUTCOME_FREE);
        end else if (header[1:0] == TYPE_UNICAST && header[23:16] < NUM_PORTS) begin
          o = int'(header[23:16]);
          if (!now.enq_output_sure[o]) begin
            queue_hi[i][o][c]++;
          end else if (now.enq_output_on[o]) begin
            queue_lo[i][o][c]++;
            queue_hi[i][o][c]++;
          end
        end else begin
          fail($sformatf("input %0d, slot %0d: cell of type %0d to %0d handed to the buffer manager",
                         i, slot, header[1:0], header[23:16]));
        end
      end

      // Dequeue of the unicast cell granted in the slot before
      if (earlier.slot == slot - 1 && earlier.kind[i] == KIND_UNICAST && earlier.lane_seen[i] &&
          earlier.lane_header[i][1:0] == TYPE_UNICAST) begin
        o = int'(earlier.grant_output[i]);
        c = int'(earlier.lane_header[i][3:2]);
        if (queue_hi[i][o][c] == 0) begin
          if (!input_unknown[i] && !earlier.output_low[o] && !now.output_low[o])
            fail($sformatf("input %0d, slot %0d: a cell of class %0d left queue (%0d, %0d, %0d), which the reference holds empty",
                           i, slot, c, i, o, c));
        end else begin
          queue_hi[i][o][c]--;
          if (queue_lo[i][o][c] > 0) queue_lo[i][o][c]--;
        end
      end

      // Multicast grant of the slot: the copy carries the mark of the head as
      // presented, and the head leaves with free set or by a release grant
      if (now.kind[i] == KIND_MULTICAST || now.kind[i] == KIND_RELEASE) begin
        c = int'(now.grant_class[i]);
        if (now.kind[i] == KIND_MULTICAST) begin
          header = now.lane_header[i];
          if (header[1:0] == TYPE_NULL) begin
            null_cells++;
            if (!input_unknown[i])
              fail($sformatf("input %0d: multicast grant of class %0d in slot %0d drove a null cell outside a flush",
                             i, c, slot));
            if (header[5] !== 1'b0) fail($sformatf("input %0d: null cell with ce set", i));
          end else if (mcast_queue[i][c].size() == 0 || !head_decided[i][c]) begin
            if (!input_unknown[i])
              fail($sformatf("input %0d: multicast grant of class %0d in slot %0d with no head in the reference",
                             i, c, slot));
          end else if (header[1:0] != TYPE_MULTICAST || int'(header[3:2]) != c ||
                       int'(header[15:8]) != i) begin
            fail($sformatf("input %0d: multicast grant of class %0d in slot %0d drove a cell of type %0d, class %0d, from %0d",
                           i, c, slot, header[1:0], header[3:2], header[15:8]));
          end else begin
            copies_compared++;
            compare(i, slot, mcast_queue[i][c][0], header[5], "multicast copy");
          end
        end
        if (now.kind[i] == KIND_RELEASE || now.grant_free[i]) begin
          if (mcast_queue[i][c].size() != 0) begin
            void'(mcast_queue[i][c].pop_front());
            head_decided[i][c] = 1'b0;
          end else if (!input_unknown[i]) begin
            fail($sformatf("input %0d: head of class %0d left in slot %0d, the reference holds none",
                           i, c, slot));
          end
        end
      end

      // Splices of the slot
      if (now.flush_valid[i]) begin
        o = int'(now.flush_output[i]);
        for (int k = 0; k < NUM_CLASSES; k++) begin
          queue_lo[i][o][k] = 0;
          queue_hi[i][o][k] = 0;
        end
      end
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (!now.output_done[j] || now.flushing[i]) continue;
        for (int k = 0; k < NUM_CLASSES; k++) begin
          queue_lo[i][j][k] = 0;
          queue_hi[i][j][k] = 0;
        end
      end

      // A completed input flush leaves the input empty
      if (now.input_done[i]) begin
        for (int k = 0; k < NUM_CLASSES; k++) begin
          mcast_queue[i][k].delete();
          head_decided[i][k] = 1'b0;
          for (int j = 0; j < NUM_PORTS; j++) begin
            queue_lo[i][j][k] = 0;
            queue_hi[i][j][k] = 0;
          end
        end
        input_unknown[i] = 1'b0;
        input_empty[i]   = 1'b1;
      end

      // Heads opened at the update
      for (int k = 0; k < NUM_CLASSES; k++) begin
        if (head_decided[i][k] || mcast_queue[i][k].size() == 0) continue;
        mcast_queue[i][k][0] = decide(now, i, k, mcast_queue[i][k].size(),
                                      mcast_queue[i][k].size(), 1'b0);
        head_decided[i][k]   = 1'b1;
      end

      // Unicast grant of the slot, decided with the class that its cell shows
      if (now.kind[i] == KIND_UNICAST) begin
        header = now.lane_header[i];
        o      = int'(now.grant_output[i]);
        if (header[1:0] == TYPE_NULL) begin
          null_cells++;
          if (header[5] !== 1'b0) fail($sformatf("input %0d: null cell with ce set", i));
        end else if (header[1:0] != TYPE_UNICAST || int'(header[23:16]) != o ||
                     int'(header[15:8]) != i) begin
          fail($sformatf("input %0d: unicast grant to %0d in slot %0d drove a cell of type %0d from %0d to %0d",
                         i, o, slot, header[1:0], header[15:8], header[23:16]));
        end else begin
          c    = int'(header[3:2]);
          free = now.output_low[o] || (earlier.slot == slot - 1 && earlier.output_low[o]);
          if (queue_hi[i][o][c] == 0 && !input_unknown[i] && !free)
            fail($sformatf("input %0d: unicast grant to %0d in slot %0d took class %0d, which the reference holds empty",
                           i, o, slot, c));
          if (now.enq_valid[i] && now.enq_header[i][1:0] == TYPE_UNICAST &&
              int'(now.enq_header[i][23:16]) == o && int'(now.enq_header[i][3:2]) == c)
            same_slot++;
          outcome = decide(now, i, c, queue_lo[i][o][c], queue_hi[i][o][c], free);
          compare(i, slot, outcome, header[5], $sformatf("unicast cell to %0d", o));
        end
      end

      // A slot holds at most two decisions of one input, the grant's and that
      // of a head opened by the enqueue, and an input whose depths are not
      // known may have made both
      if (input_unknown[i]) begin
        expected_hi[i] += 2;
        free_slots++;
      end

      // Marked-cell pulses of the decisions up to this slot lie between the
      // decision in phase 7 and the counter increment by the end of slot + 1
      if (later.slot == slot + 1) begin
        pulse_checks++;
        if (now.pulses[i] > expected_hi[i] || later.pulses[i] < expected_lo[i])
          fail($sformatf("input %0d: %0d marked-cell pulses by the end of slot %0d and %0d by the end of slot %0d, the decisions up to slot %0d give %0d to %0d",
                         i, now.pulses[i], slot, later.pulses[i], slot + 1, slot, expected_lo[i],
                         expected_hi[i]));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Sampling
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    int index;
    if (!rst_n) begin
      clear_state();
    end else if (enabled) begin
      index = int'(slot_count % RING);
      for (int i = 0; i < NUM_PORTS; i++) begin
        pulse_total[i] += cell_marked[i];
        pulses         += cell_marked[i];
        input_low_cycles[i]  = input_active[i] ? 0 : input_low_cycles[i] + 1;
        output_low_cycles[i] = output_active[i] ? 0 : output_low_cycles[i] + 1;
      end
      record[index].input_low  |= ~input_active;
      record[index].output_low |= ~output_active;

      // Cell handshake in phase 0, and the enables two cycles either side
      if (phase == 3'd0) begin
        record[index].enq_valid  = cell_taken;
        record[index].enq_header = cell_header;
      end
      if (phase == 3'd2) begin
        for (int i = 0; i < NUM_PORTS; i++) begin
          logic [4:0] seen;
          seen = {input_active[i], input_history[0][i], input_history[1][i], input_history[2][i],
                  input_history[3][i]};
          record[index].enq_input_sure[i] = (seen == '1) || (seen == '0);
          record[index].enq_input_on[i]   = input_history[1][i];
          seen = {output_active[i], output_history[0][i], output_history[1][i],
                  output_history[2][i], output_history[3][i]};
          record[index].enq_output_sure[i] = (seen == '1) || (seen == '0);
          record[index].enq_output_on[i]   = output_history[1][i];
        end
      end

      // Lanes: beat 0 in phase 0 of slot g + 2 for a grant of slot g
      for (int i = 0; i < NUM_PORTS; i++) begin
        int granted;
        if (!lane_start[i]) continue;
        granted = int'((slot_count + RING - 2) % RING);
        if (phase != 3'd0 || slot_count < 2 || record[granted].slot != slot_count - 2 ||
            !(record[granted].kind[i] inside {KIND_UNICAST, KIND_MULTICAST})) begin
          fail($sformatf("input %0d: cell on the lane in phase %0d of slot %0d without a grant two slots before",
                         i, phase, slot_count));
        end else begin
          record[granted].lane_seen[i]   = 1'b1;
          record[granted].lane_header[i] = lane_header[i];
        end
      end

      // Every unicast and multicast grant two slots back has its cell by now
      if (phase == 3'd0 && slot_count >= 2) begin
        int granted;
        granted = int'((slot_count + RING - 2) % RING);
        for (int i = 0; i < NUM_PORTS; i++) begin
          if (record[granted].kind[i] inside {KIND_UNICAST, KIND_MULTICAST} &&
              !record[granted].lane_seen[i])
            fail($sformatf("input %0d: no cell on the lane in slot %0d for the grant of slot %0d",
                           i, slot_count, slot_count - 2));
        end
        process_slot(slot_count - 2);
      end

      // Grants and splices in phase 6
      if (phase == 3'd6) begin
        for (int i = 0; i < NUM_PORTS; i++) begin
          record[index].kind[i]         = grant_kind[i];
          record[index].grant_output[i] = grant_output[i];
          record[index].grant_class[i]  = grant_class[i];
          record[index].grant_free[i]   = grant_free[i];
          record[index].flush_valid[i]  = flush_valid[i];
          record[index].flush_output[i] = flush_output[i];
        end
      end

      // Registers, random values and flush status of phase 7, then the
      // writes that complete at this edge, then the LFSR step at slot end
      if (phase == 3'd7) begin
        record[index].regs   = regs;
        for (int i = 0; i < NUM_PORTS; i++) begin
          record[index].random[i]         = lfsr[i];
          record[index].pulses[i]         = pulse_total[i];
          record[index].input_done[i]     = input_flushed[i] && input_low_cycles[i] > SETTLE;
          record[index].output_done[i]    = output_low_cycles[i] > SETTLE;
          record[index].flushing[i]       = output_flushing[i];
        end
      end
    end

    if (rst_n && psel && penable && pready && pwrite) register_write(paddr, pwdata, pstrb);

    if (rst_n && enabled && phase == 3'd7) begin
      for (int i = 0; i < NUM_PORTS; i++)
        lfsr[i] = seed_load ? seed_state(record[int'(slot_count % RING)].regs.seed, i) :
                              lfsr_step16(lfsr[i]);
      seed_load = 1'b0;
      slot_count++;
      clear_record(int'(slot_count % RING), slot_count);
    end

    if (rst_n) begin
      for (int h = 3; h > 0; h--) begin
        input_history[h]  = input_history[h-1];
        output_history[h] = output_history[h-1];
      end
      input_history[0]  = input_active;
      output_history[0] = output_active;
    end
  end

  // --------------------------------------------------------------------------
  // Report
  // --------------------------------------------------------------------------
  task automatic report();
    longint expected_total;
    $display("mark reference: %0d decisions, %0d decided and %0d free, %0d marked, %0d unicast cells decided in the slot of an enqueue to their queue, %0d slots of an input with every decision free",
             decisions, decided, free_decisions, marked, same_slot, free_slots);
    $display("mark reference: %0d lane cells compared (%0d multicast copies), %0d free, %0d null cells, %0d marked-cell pulses, %0d checks of them per input and slot",
             lanes_compared, copies_compared, lanes_free, null_cells, pulses, pulse_checks);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int b = 0; b < NUM_BANDS; b++) begin
        if (band_decisions[c][b] == 0) continue;
        $display("mark reference: class %0d q %-11s %6d cells, %6d marked (%.3f), rule %.3f",
                 c, band_name(c, b), band_decisions[c][b], band_marked[c][b],
                 real'(band_marked[c][b]) / real'(band_decisions[c][b]),
                 band_expected[c][b] / real'(band_decisions[c][b]));
      end
    end
  endtask

  function automatic string band_name(input int c, input int b);
    int top;
    if (b == 0) return $sformatf("< %0d", band_min[c]);
    if (b == NUM_BANDS - 1) return $sformatf(">= %0d", band_max[c]);
    top = band_min[c] + b * BAND_CELLS - 1;
    if (top >= band_max[c]) top = band_max[c] - 1;
    return $sformatf("%0d-%0d", band_min[c] + (b - 1) * BAND_CELLS, top);
  endfunction

endmodule
