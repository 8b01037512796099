// ============================================================================
// tb_egr.sv : egress unit test against a byte-level reference
// ============================================================================

module tb_egr;
  import mps_pkg::*;

  parameter int NUM_PORTS = 16;

  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int OUTPUT_ID = 3;

  typedef struct {
    logic [BEAT_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    bit                last;
    bit                error;
    bit                mark;
    bit                first;
  } beat_t;

  typedef byte byte_array_t[];

  typedef struct {
    bit [1:0] cell_type;
    bit [1:0] cls;
    bit [7:0] source;
  } ctx_t;

  // --------------------------------------------------------------------------
  // Clock, reset and interfaces
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  mps_slot_if                         slot ();
  mps_cfg_if #(.NUM_PORTS(NUM_PORTS)) cfg ();
  mps_lane_if                         lane ();
  mps_credit_if                       credit ();
  mps_stat_if                         stat ();
  mps_port_if #(.NUM_PORTS(NUM_PORTS)) port_state ();
  mps_pfc_if                          pfc ();

  logic [NUM_CLASSES-1:0] pause_drive = '0;

  assign pfc.pause = pause_drive;

  logic [NUM_PORTS-1:0]   term_request = '0;

  logic                   m_axis_tvalid;
  logic                   m_axis_tready;
  logic [BEAT_W-1:0]      m_axis_tdata;
  logic [KEEP_W-1:0]      m_axis_tkeep;
  logic                   m_axis_tlast;
  logic [TID_W-1:0]       m_axis_tid;
  logic [TUSER_OUT_W-1:0] m_axis_tuser;

  mps_egr #(
    .NUM_PORTS (NUM_PORTS)
  ) dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .slot          (slot),
    .cfg           (cfg),
    .port_id       (PORT_W'(OUTPUT_ID)),
    .lane          (lane),
    .credit        (credit),
    .stat          (stat),
    .port          (port_state),
    .pfc           (pfc),
    .term_request  (term_request),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tkeep  (m_axis_tkeep),
    .m_axis_tlast  (m_axis_tlast),
    .m_axis_tid    (m_axis_tid),
    .m_axis_tuser  (m_axis_tuser)
  );

  assign cfg.input_enable     = '1;
  assign cfg.class_weight     = '0;
  assign cfg.weight_mode      = WEIGHT_QUEUE_LENGTH;
  assign cfg.age_threshold    = '0;
  assign cfg.age_boost        = '0;
  assign cfg.mc_age_threshold = '0;
  assign cfg.pack_timeout     = '0;
  assign cfg.rnd_seed         = '0;
  assign cfg.search_seed      = '0;
  assign cfg.seed_load        = 1'b0;

  // --------------------------------------------------------------------------
  // Run settings
  // --------------------------------------------------------------------------
  int unsigned seed       = 1;
  int          num_cells  = 2000;
  int          num_ctx    = 6;
  int          ready_pct  = 100;
  int          stall_pct  = 0;
  int          rate_pct   = 100;
  int          any_phase  = 0;
  int          null_pct   = 5;
  int          short_pct  = 50;
  int          ends_pct   = 60;
  int          min_credit = 0;
  int          errend_pct = 0;
  int          pairs      = 0;
  int          disable_pct = 0;
  int          term_pct   = 0;
  int          pause_gap  = 0;
  int          pause_en   = 1;
  int          class_limit = EGR_FIFO_CELLS;
  int          watchdog_slots = 0;
  int          wdog_write_pct = 0;
  int          pterm_pct  = 0;
  int          limit_pct  = 0;
  int          pdis_pct   = 0;
  int          walk_pct   = 0;
  int          ce_pct     = 0;
  int          mark_directed = 0;
  int          reset_pct  = 0;

  // Pause episodes
  bit pause_hold     = 1'b0;
  int toggles        = 0;
  int pterm_idle     = 0;
  int pterm_traffic  = 0;
  int pterm_wait     = 0;
  int limit_episodes = 0;
  int discarded      = 0;
  logic [NUM_CLASSES-1:0] keep_classes = '0;
  int quiet_class    = -1;
  int pdis_episodes  = 0;
  int pdis_removed   = 0;
  int pdis_orphans   = 0;
  int walk_resumed   = 0;
  int walk_kept      = 0;
  int walk_nulls     = 0;

  task automatic release_pauses();
    pause_hold   = 1'b1;
    keep_classes = '0;
    pause_drive  = '0;
  endtask

  int          errors     = 0;
  bit          driver_done = 1'b0;
  longint      cycle      = 0;

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  bit          ref_inpkt [int];
  byte         ref_residue [int][$];
  beat_t       expected [int][$];
  int          exp_packets = 0;
  int          exp_errors  = 0;
  int          exp_beats   = 0;
  int          exp_mcast   = 0;
  longint      exp_bytes   = 0;
  int          exp_nulls   = 0;
  int          exp_terms   = 0;

  // Congestion mark of the packet open in each context, and whether that
  // packet has sent a beat (section 14.5)
  bit          ref_mark [int];
  bit          ref_started [int];
  int          exp_marked      = 0;
  int          exp_unmarked    = 0;
  int          exp_mark_terms  = 0;
  int          exp_mark_ends   = 0;
  int          exp_ce_differs  = 0;
  int          exp_mark_starts = 0;

  // Without pause, disables and terminations the beats leave in the order of
  // their cells' arrival
  bit          global_order = 1'b0;
  int          global_tids[$];

  function automatic int ctx_key(ctx_t c);
    return int'({c.cell_type[1], c.cls, c.source});
  endfunction

  // Every beat carries the mark of its packet, and the first beat of a
  // marked packet counts once
  function automatic void emit(int key, int tid, byte bytes[$], bit last, bit error);
    beat_t b;
    b.data = '0;
    b.keep = '0;
    for (int i = 0; i < bytes.size(); i++) begin
      b.data[8*i +: 8] = bytes[i];
      b.keep[i]        = 1'b1;
    end
    b.last  = last;
    b.error = error;
    b.mark  = ref_mark[key];
    b.first = !ref_started[key];
    ref_started[key] = !last;
    expected[tid].push_back(b);
    global_tids.push_back(tid);
    exp_beats++;
    exp_bytes += bytes.size();
    if (b.first) begin
      if (b.mark) exp_marked++;
      else        exp_unmarked++;
    end
    if (last) begin
      if (error) exp_errors++;
      else       exp_packets++;
      if (tid[TID_W-1]) exp_mcast++;
      if (b.mark) exp_mark_ends++;
    end
  endfunction

  // Beats expected and not yet taken are lost at a reset, with their counts
  function automatic void ref_reset();
    foreach (expected[t]) begin
      foreach (expected[t][i]) begin
        beat_t b;
        b = expected[t][i];
        exp_beats--;
        exp_bytes -= $countones(b.keep);
        if (b.first) begin
          if (b.mark) exp_marked--;
          else        exp_unmarked--;
        end
        if (b.last) begin
          if (b.error) exp_errors--;
          else         exp_packets--;
          if (t[TID_W-1]) exp_mcast--;
          if (b.mark) exp_mark_ends--;
        end
      end
    end
    expected.delete();
    global_tids.delete();
    ref_inpkt.delete();
    ref_residue.delete();
    ref_mark.delete();
    ref_started.delete();
    popped.delete();
    must_pop.delete();
  endfunction

  // Section 9.3 applied byte by byte
  function automatic void ref_cell(cell_header_t h, byte payload[]);
    ctx_t c;
    int   key;
    int   tid;
    int   start;
    int   e;
    int   starts;
    byte  res[$];

    if (h.cell_type == CELL_NULL) begin
      exp_nulls++;
      return;
    end
    c.cell_type = h.cell_type;
    c.cls       = h.cls;
    c.source    = h.source;
    key         = ctx_key(c);
    tid         = int'({h.cell_type[1], h.cls, h.source[5:0]});
    if (!ref_inpkt.exists(key)) begin
      ref_inpkt[key] = 1'b0;
      ref_residue[key] = {};
      ref_mark[key] = 1'b0;
      ref_started[key] = 1'b0;
    end
    res = ref_residue[key];

    if (!h.cont && ref_inpkt[key]) begin
      if (ref_mark[key]) exp_mark_terms++;
      emit(key, tid, res, 1'b1, 1'b1);
      res = {};
      ref_inpkt[key] = 1'b0;
    end
    if (h.cont && ref_inpkt[key] && (h.ce != ref_mark[key])) exp_ce_differs++;

    // An end with no bytes closes the open packet with its residue, and finds
    // nothing to close in an idle context
    if (h.cont && (h.byte_count == 0) && (h.end_count == 1)) begin
      if (ref_inpkt[key]) begin
        emit(key, tid, res, 1'b1, h.end_error[0]);
        res = {};
        ref_inpkt[key] = 1'b0;
      end
      ref_residue[key] = res;
      return;
    end

    start = 0;
    e     = 0;
    if (h.cont && !ref_inpkt[key]) begin
      if (h.end_count == 0) begin
        ref_residue[key] = res;
        return;
      end
      start = int'(h.end_offset[0]) + 1;
      e     = 1;
    end

    starts = 0;
    for (int k = start; k < int'(h.byte_count); k++) begin
      if (!ref_inpkt[key]) begin
        ref_mark[key]    = h.ce;
        ref_started[key] = 1'b0;
        starts++;
      end
      res.push_back(payload[k]);
      ref_inpkt[key] = 1'b1;
      if ((e < int'(h.end_count)) && (int'(h.end_offset[e]) == k)) begin
        emit(key, tid, res, 1'b1, h.end_error[e]);
        res = {};
        ref_inpkt[key] = 1'b0;
        e++;
      end else if (res.size() == BEAT_BYTES) begin
        emit(key, tid, res, 1'b0, 1'b0);
        res = {};
      end
    end
    if (h.ce && (starts > 1)) exp_mark_starts++;
    ref_residue[key] = res;
  endfunction

  // Termination of one context (section 10.3), at the position in the cell
  // order where the egress reaches it
  int popped [int];
  int must_pop [int];

  function automatic int key_tid(int key);
    return ((key >> 10) & 1) << 8 | ((key >> 8) & 3) << 6 | (key & 63);
  endfunction

  function automatic void ref_terminate(int key);
    int tid;
    tid = key_tid(key);
    if (ref_inpkt.exists(key) && ref_inpkt[key]) begin
      if (ref_mark[key]) exp_mark_terms++;
      emit(key, tid, ref_residue[key], 1'b1, 1'b1);
      ref_residue[key] = {};
      ref_inpkt[key] = 1'b0;
      exp_terms++;
    end
  endfunction

  function automatic void ref_terminate_source(int source);
    for (int kind = 0; kind < 8; kind++) begin
      ref_terminate((kind << 8) | source);
    end
  endfunction

  function automatic void ref_terminate_all();
    for (int key = 0; key < 2048; key++) begin
      if (ref_inpkt.exists(key) && ref_inpkt[key]) ref_terminate(key);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Cell generation
  // --------------------------------------------------------------------------
  ctx_t pool[];

  // Every draw goes through draw(), one call per value, and the summary
  // prints their number. Verilator was seen to take different numbers of
  // values from inline $urandom calls in the instrumented and the plain build
  // of this testbench, so the two builds ran different stimulus.
  longint draws = 0;

  function automatic int unsigned draw();
    draws++;
    return $urandom;
  endfunction

  function automatic bit pct(int p);
    return ((draw() % 100) < p);
  endfunction

  // Error end cell of one context
  function automatic void make_error_end(input ctx_t c, output cell_header_t h,
                                         output byte payload[]);
    h = '0;
    payload = new[PAYLOAD_BYTES];
    foreach (payload[i]) payload[i] = 8'h00;
    h.cell_type     = cell_type_e'(c.cell_type);
    h.cls           = c.cls;
    h.source        = c.source;
    h.cont          = 1'b1;
    h.byte_count    = 8'd0;
    h.end_count     = 3'd1;
    h.end_error     = 4'b0001;
    h.end_offset[0] = 8'd0;
    if (ce_pct != 0) h.ce = pct(ce_pct);
  endfunction

  // Cell of one context without packet ends
  function automatic void make_plain(input ctx_t c, input bit cont, input int bc,
                                     output cell_header_t h, output byte payload[]);
    h = '0;
    payload = new[PAYLOAD_BYTES];
    foreach (payload[i]) payload[i] = (i < bc) ? 8'(draw()) : 8'h00;
    h.cell_type  = cell_type_e'(c.cell_type);
    h.cls        = c.cls;
    h.source     = c.source;
    h.cont       = cont;
    h.byte_count = 8'(bc);
    if (ce_pct != 0) h.ce = pct(ce_pct);
  endfunction

  function automatic void make_cell(output cell_header_t h, output byte payload[]);
    ctx_t c;

    h = '0;
    payload = new[PAYLOAD_BYTES];
    foreach (payload[i]) payload[i] = 8'h00;
    if (pct(null_pct)) return;

    c   = pool[draw() % pool.size()];
    if (pct(errend_pct)) begin
      make_error_end(c, h, payload);
      return;
    end
    make_random(c, 90, 8, h, payload);
  endfunction

  // Cell of one context with random length and packet ends, cont set with
  // the first percentage in a packet and the second one when idle
  function automatic void make_random(input ctx_t c, input int cont_open, input int cont_idle,
                                      output cell_header_t h, output byte payload[]);
    int   key;
    int   bc;
    int   ec;
    int   offsets[$];
    int   pick;
    bit   open;

    h = '0;
    payload = new[PAYLOAD_BYTES];
    foreach (payload[i]) payload[i] = 8'h00;
    key = ctx_key(c);
    open = ref_inpkt.exists(key) ? ref_inpkt[key] : 1'b0;

    h.cell_type  = cell_type_e'(c.cell_type);
    h.cls        = c.cls;
    h.source     = c.source;
    h.dest       = 8'd0;
    h.cont       = open ? pct(cont_open) : pct(cont_idle);
    bc           = pct(short_pct) ? (1 + (draw() % PAYLOAD_BYTES)) : PAYLOAD_BYTES;
    h.byte_count = 8'(bc);

    ec = pct(ends_pct) ? (1 + (draw() % MAX_ENDS)) : 0;
    if (ec > bc) ec = bc;
    while (offsets.size() < ec) begin
      pick = pct(15) ? (bc - 1) : int'(draw() % bc);
      if (!(pick inside {offsets})) offsets.push_back(pick);
    end
    offsets.sort();
    h.end_count = 3'(ec);
    for (int i = 0; i < ec; i++) begin
      h.end_offset[i] = 8'(offsets[i]);
      h.end_error[i]  = pct(15);
    end

    for (int i = 0; i < bc; i++) payload[i] = 8'(draw());
    if (ce_pct != 0) h.ce = pct(ce_pct);
  endfunction

  // --------------------------------------------------------------------------
  // Slot phase
  // --------------------------------------------------------------------------
  logic [PHASE_W-1:0] phase_q;
  logic [TS_W-1:0]    slot_q;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      phase_q <= '0;
      slot_q  <= '0;
    end else begin
      phase_q <= phase_q + 3'd1;
      if (phase_q == 3'd7) slot_q <= slot_q + 16'd1;
    end
  end

  assign slot.phase = phase_q;
  assign slot.slot  = slot_q;

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------
  bit lane_last       = 1'b0;
  int outstanding_max = 0;
  int credits = EGR_FIFO_CELLS;
  int lowest  = EGR_FIFO_CELLS;
  int sent    = 0;
  int took    = 0;

  // A run with a floor checks that the egress keeps up with one cell a slot
  function automatic void check_floor();
    if (credits < lowest) lowest = credits;
    if (rst_n && (credits < min_credit)) begin
      $error("credits fell to %0d, below the floor of %0d", credits, min_credit);
      errors++;
      min_credit = 0;
    end
  endfunction

  function automatic void count_credit();
    if (rst_n && (sent - took > outstanding_max)) outstanding_max = sent - took;
    if (rst_n && credit.ret) begin
      credits++;
      took++;
      if (credits > EGR_FIFO_CELLS) begin
        $error("credit count %0d above the FIFO size", credits);
        errors++;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Lane driver
  // --------------------------------------------------------------------------
  // Stimulus changes on the falling edge, so phase_q then names the cycle
  // that the next rising edge samples.
  task automatic drive_cell(cell_header_t h, byte payload[]);
    logic [CELL_BYTES*8-1:0] bits;
    bits = '0;
    bits[HEADER_W-1:0] = h;
    for (int i = 0; i < PAYLOAD_BYTES; i++) begin
      bits[8*(HEADER_BYTES + i) +: 8] = payload[i];
    end
    for (int b = 0; b < BEATS_PER_CELL; b++) begin
      if (b != 0) @(negedge clk);
      lane.valid = 1'b1;
      lane.sop   = (b == 0);
      lane.data  = bits[BEAT_W*b +: BEAT_W];
      lane_last  = (b == BEATS_PER_CELL - 1);
    end
  endtask

  // Error end cells first meet a packet whose residue is empty, one with a
  // residue of 16 bytes, and idle contexts, on unicast and multicast contexts
  cell_header_t directed[$];
  byte_array_t  directed_payload[$];

  function automatic void push_directed(cell_header_t h, byte payload[]);
    directed.push_back(h);
    directed_payload.push_back(payload);
  endfunction

  function automatic void build_directed();
    cell_header_t h;
    byte          payload[];
    ctx_t         c;
    if (errend_pct == 0) return;
    for (int t = 0; t < 2; t++) begin
      c.cell_type = (t == 0) ? 2'd1 : 2'd2;
      c.cls       = 2'd1;
      c.source    = 8'(NUM_PORTS - 1);
      make_plain(c, 1'b0, 32, h, payload);
      push_directed(h, payload);
      make_error_end(c, h, payload);
      push_directed(h, payload);
      make_error_end(c, h, payload);
      push_directed(h, payload);
      make_plain(c, 1'b0, PAYLOAD_BYTES, h, payload);
      push_directed(h, payload);
      make_plain(c, 1'b1, 100, h, payload);
      push_directed(h, payload);
      make_error_end(c, h, payload);
      push_directed(h, payload);
    end
  endfunction

  // Cell of one context with the given ce bit and packet ends
  function automatic void make_shaped(input ctx_t c, input bit cont, input bit ce, input int bc,
                                      input int ends[$], output cell_header_t h,
                                      output byte payload[]);
    h = '0;
    payload = new[PAYLOAD_BYTES];
    foreach (payload[i]) payload[i] = (i < bc) ? 8'(draw()) : 8'h00;
    h.cell_type  = cell_type_e'(c.cell_type);
    h.cls        = c.cls;
    h.source     = c.source;
    h.cont       = cont;
    h.ce         = ce;
    h.byte_count = 8'(bc);
    h.end_count  = 3'(ends.size());
    foreach (ends[i]) h.end_offset[i] = 8'(ends[i]);
  endfunction

  // Marks of packets that start at byte 0 and in mid-cell, several in one
  // cell, continuing across cells of another ce, orphans, error ends,
  // terminations by a packet start, null cells, and contexts met back to back
  // and with other contexts between
  function automatic void build_mark_directed();
    int           no_ends[$];
    cell_header_t h;
    byte          payload[];
    ctx_t         a;
    ctx_t         b;
    ctx_t         c;
    byte          empty[];
    if (mark_directed == 0) return;
    empty = new[PAYLOAD_BYTES];
    a.cell_type = 2'd1;
    a.cls       = 2'd2;
    a.source    = 8'(1 % NUM_PORTS);
    b           = a;
    b.cell_type = 2'd2;
    c.cell_type = 2'd1;
    c.cls       = 2'd0;
    c.source    = 8'(2 % NUM_PORTS);

    make_shaped(a, 1'b0, 1'b1, 100, no_ends, h, payload);
    push_directed(h, payload);
    make_shaped(a, 1'b1, 1'b0, PAYLOAD_BYTES, no_ends, h, payload);
    push_directed(h, payload);
    make_shaped(a, 1'b1, 1'b0, 200, {10, 50, 120}, h, payload);
    push_directed(h, payload);
    push_directed('0, empty);
    make_shaped(a, 1'b1, 1'b1, 100, {99}, h, payload);
    push_directed(h, payload);
    make_shaped(a, 1'b1, 1'b1, 50, no_ends, h, payload);
    push_directed(h, payload);
    make_shaped(a, 1'b1, 1'b1, 120, {20, 100}, h, payload);
    push_directed(h, payload);
    make_shaped(b, 1'b0, 1'b0, PAYLOAD_BYTES, no_ends, h, payload);
    push_directed(h, payload);
    make_shaped(a, 1'b0, 1'b0, 60, no_ends, h, payload);
    push_directed(h, payload);
    make_shaped(b, 1'b1, 1'b1, 30, {29}, h, payload);
    push_directed(h, payload);
    make_shaped(a, 1'b0, 1'b1, 10, no_ends, h, payload);
    push_directed(h, payload);
    push_directed('0, empty);
    make_shaped(a, 1'b0, 1'b0, PAYLOAD_BYTES, {239}, h, payload);
    push_directed(h, payload);
    make_shaped(c, 1'b0, 1'b1, PAYLOAD_BYTES, {0, 1, 2}, h, payload);
    push_directed(h, payload);
    make_shaped(c, 1'b1, 1'b0, 16, {15}, h, payload);
    push_directed(h, payload);
    make_error_end(a, h, payload);
    h.ce = 1'b1;
    push_directed(h, payload);
    make_shaped(a, 1'b0, 1'b1, PAYLOAD_BYTES, no_ends, h, payload);
    push_directed(h, payload);
    make_error_end(a, h, payload);
    h.ce = 1'b0;
    push_directed(h, payload);
    make_shaped(c, 1'b0, 1'b1, 40, no_ends, h, payload);
    push_directed(h, payload);
    make_shaped(b, 1'b0, 1'b1, 200, {3}, h, payload);
    push_directed(h, payload);
  endfunction

  initial begin
    cell_header_t h;
    byte          payload[];
    lane.valid = 1'b0;
    lane.sop   = 1'b0;
    lane.data  = '0;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cells=%d", num_cells));
    void'($value$plusargs("ctxs=%d", num_ctx));
    void'($value$plusargs("ready=%d", ready_pct));
    void'($value$plusargs("stall=%d", stall_pct));
    void'($value$plusargs("rate=%d", rate_pct));
    void'($value$plusargs("anyphase=%d", any_phase));
    void'($value$plusargs("null=%d", null_pct));
    void'($value$plusargs("short=%d", short_pct));
    void'($value$plusargs("ends=%d", ends_pct));
    void'($value$plusargs("min_credit=%d", min_credit));
    void'($value$plusargs("errend=%d", errend_pct));
    void'($value$plusargs("pairs=%d", pairs));
    void'($value$plusargs("disables=%d", disable_pct));
    void'($value$plusargs("terms=%d", term_pct));
    void'($value$plusargs("pause=%d", pause_gap));
    void'($value$plusargs("pause_enable=%d", pause_en));
    void'($value$plusargs("limit=%d", class_limit));
    void'($value$plusargs("watchdog=%d", watchdog_slots));
    void'($value$plusargs("wdog_write=%d", wdog_write_pct));
    void'($value$plusargs("pterm=%d", pterm_pct));
    void'($value$plusargs("limit_test=%d", limit_pct));
    void'($value$plusargs("pdis=%d", pdis_pct));
    void'($value$plusargs("walk=%d", walk_pct));
    void'($value$plusargs("ce=%d", ce_pct));
    void'($value$plusargs("markdir=%d", mark_directed));
    void'($value$plusargs("resets=%d", reset_pct));
    cfg.output_enable  = '1;
    cfg.pause_enable   = '0;
    cfg.pause_enable[OUTPUT_ID] = (pause_en != 0);
    cfg.class_limit    = CLASS_LIMIT_W'(class_limit);
    cfg.watchdog_slots = WATCHDOG_W'(watchdog_slots);
    cfg.xoff_threshold = '1;
    cfg.xon_threshold  = '1;
    cfg.group_mask     = '0;
    global_order = (disable_pct == 0) && (term_pct == 0) && (pterm_pct == 0) && (pdis_pct == 0) &&
                   (walk_pct == 0) && (wdog_write_pct == 0) &&
                   ((pause_gap == 0) || (pause_en == 0));
    void'($urandom(seed));

    // Paired pools hold the unicast and multicast contexts of each source
    // and class, so cells of both types interleave on one (source, class)
    pool = new[num_ctx];
    foreach (pool[i]) begin
      if ((pairs != 0) && (i % 2 == 1)) begin
        pool[i]           = pool[i-1];
        pool[i].cell_type = (pool[i-1].cell_type == 2'd1) ? 2'd2 : 2'd1;
      end else begin
        pool[i].cell_type = pct(30) ? 2'd2 : 2'd1;
        pool[i].cls       = 2'(draw());
        pool[i].source    = 8'(draw() % NUM_PORTS);
      end
    end
    build_directed();
    build_mark_directed();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // The driver draws random numbers only at falling edges, because the sink
    // draws tready at rising edges from the same generator in some simulators
    @(negedge clk);

    for (int n = 0; n < num_cells; n++) begin
      if ((directed.size() == 0) && pct(disable_pct)) begin
        disable_episode(pct(50));
      end
      if ((directed.size() == 0) && pct(term_pct)) begin
        request_terms();
      end
      if ((directed.size() == 0) && pct(pterm_pct)) begin
        paused_term_episode(pct(50));
      end
      if ((directed.size() == 0) && pct(limit_pct)) begin
        limit_episode();
      end
      if ((directed.size() == 0) && pct(pdis_pct)) begin
        paused_disable_episode(pct(50));
      end
      if ((directed.size() == 0) && pct(walk_pct)) begin
        walk_episode();
      end
      if ((reset_pct != 0) && (directed.size() == 0) && pct(reset_pct)) begin
        reset_episode();
      end
      if ((wdog_write_pct != 0) && (pause_en != 0) && (directed.size() == 0) &&
          pct(wdog_write_pct)) begin
        watchdog_write_episode(pct(50));
      end
      if (directed.size() != 0) begin
        h       = directed.pop_front();
        payload = directed_payload.pop_front();
      end else begin
        make_cell(h, payload);
      end
      send_cell(h, payload, 1'b1);
    end
    @(negedge clk);
    lane.valid  = 1'b0;
    lane.sop    = 1'b0;
    driver_done = 1'b1;
  end

  // Beat b lands in phase b + 2, or anywhere after a short gap. A cell that
  // the output removes while inactive is not modelled, apart from its null
  // count.
  task automatic send_cell(cell_header_t h, byte payload[], bit modelled);
    int gap;
    int waited;
    gap    = draw() % 4;
    waited = 0;
    forever begin
      @(negedge clk);
      if ((credits > 0) && pct(rate_pct) &&
          ((any_phase != 0) ? (waited >= gap) : (phase_q == 3'd2))) begin
        break;
      end
      idle_lane();
      waited++;
    end
    if (modelled) begin
      ref_cell(h, payload);
    end else if (h.cell_type == CELL_NULL) begin
      exp_nulls++;
    end
    credits--;
    sent++;
    drive_cell(h, payload);
  endtask

  task automatic idle_lane();
    lane.valid = 1'b0;
    lane.sop   = 1'b0;
    for (int word = 0; word < BEAT_W / 32; word++) lane.data[32*word +: 32] = draw();
    lane_last  = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Output disable and source termination
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0] request_last = '0;
  bit output_on     = 1'b1;
  bit hold_low      = 1'b0;
  int episodes_idle = 0;
  int episodes_fifo = 0;
  int removed_cells = 0;
  int requests      = 0;
  int requests_off  = 0;
  int multi_pending = 0;

  // Every cell sent has been processed once its beats are out, its credit
  // is back and the sequencer has had time to write its context.
  task automatic wait_processed();
    while ((pending_beats() != 0) || (credits != EGR_FIFO_CELLS)) begin
      @(negedge clk);
      idle_lane();
    end
    repeat (24) begin
      @(negedge clk);
      idle_lane();
    end
  endtask

  // With the FIFO variant the sink holds tready low, one cell of at least
  // seven beats is sent and blocks in the sequencer behind the full output
  // queue, and more cells wait in the FIFO when the output is disabled. The
  // blocked cell completes and the waiting cells are removed.
  task automatic disable_episode(bit with_fifo);
    cell_header_t h;
    byte          payload[];
    ctx_t         c;
    int           key;
    int           waited;

    release_pauses();
    wait_processed();
    if (with_fifo) begin
      hold_low = 1'b1;
      c   = pool[draw() % pool.size()];
      key = ctx_key(c);
      make_plain(c, ref_inpkt.exists(key) && ref_inpkt[key], PAYLOAD_BYTES, h, payload);
      send_cell(h, payload, 1'b1);
      for (int k = 0; k < 3 + draw() % 8; k++) begin
        make_cell(h, payload);
        send_cell(h, payload, 1'b0);
        removed_cells++;
      end
      repeat (16) begin
        @(negedge clk);
        idle_lane();
      end
      episodes_fifo++;
    end else begin
      episodes_idle++;
    end

    cfg.output_enable[OUTPUT_ID] = 1'b0;
    output_on = 1'b0;
    ref_terminate_all();

    // Cells arriving while inactive, first with tready still as it is
    for (int k = 0; k < draw() % 12; k++) begin
      make_cell(h, payload);
      send_cell(h, payload, 1'b0);
      removed_cells++;
      if (k == 3) hold_low = 1'b0;
    end
    hold_low = 1'b0;

    // A request while inactive and quiet completes at once
    waited = 0;
    while (!port_state.egr_quiet) begin
      @(negedge clk);
      idle_lane();
      if (++waited > 4000) begin
        $error("egr_quiet not high %0d cycles into the disable", waited);
        errors++;
        break;
      end
    end
    if (pending_beats() != 0) begin
      $error("egr_quiet with %0d expected beats not sent", pending_beats());
      errors++;
    end
    if (credits != EGR_FIFO_CELLS) begin
      $error("egr_quiet with %0d credits", credits);
      errors++;
    end
    if (pct(50) && (port_state.term_pending == '0)) begin
      request_one(int'(pool[draw() % pool.size()].source));
      requests_off++;
      @(negedge clk);
      term_request = '0;
    end
    repeat (draw() % 8) begin
      @(negedge clk);
      idle_lane();
    end
    cfg.output_enable[OUTPUT_ID] = 1'b1;
    output_on = 1'b1;
    pause_hold = 1'b0;
  endtask

  task automatic request_one(int source);
    term_request[source] = 1'b1;
    ref_terminate_source(source);
    requests++;
  endtask

  // One to three sources of the pool, in one cycle or in consecutive cycles.
  // A source is requested again only once it is no longer pending, as the
  // buffer manager does.
  task automatic request_terms();
    int count;
    int source;
    count = 1 + draw() % 3;
    release_pauses();
    @(negedge clk);
    idle_lane();
    for (int k = 0; k < count; k++) begin
      source = int'(pool[draw() % pool.size()].source);
      if (port_state.term_pending[source] || term_request[source] || request_last[source]) continue;
      request_one(source);
      if (pct(50)) begin
        @(negedge clk);
        term_request = '0;
      end
    end
    @(negedge clk);
    term_request = '0;
    pause_hold = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Priority flow control
  // --------------------------------------------------------------------------
  // Random pause toggling leaves the per-TID order unchanged, so the
  // reference ignores it. It stops while a source is pending, because a pause
  // then discards cells, and during the episodes below, which drive the pause
  // themselves.
  initial begin
    wait (rst_n);
    if (pause_gap != 0) begin
      forever begin
        int wait_cycles;
        wait_cycles = 1 + int'(draw() % (2 * pause_gap));
        repeat (wait_cycles) @(negedge clk);
        if ((!pause_hold || (keep_classes != '0)) && (port_state.term_pending == '0) &&
            (term_request == '0)) begin
          int cls;
          cls = int'(draw() % NUM_CLASSES);
          if (!keep_classes[cls]) begin
            pause_drive[cls] ^= 1'b1;
            toggles++;
          end
        end
      end
    end
  end

  task automatic wait_source(int source, string what);
    int waited;
    waited = 0;
    while (port_state.term_pending[source]) begin
      @(negedge clk);
      idle_lane();
      if (++waited > 4000) begin
        $error("source %0d still pending %0d cycles into %s", source, waited, what);
        errors++;
        break;
      end
    end
  endtask

  // Cell of a context whose continuation bit follows the reference
  task automatic send_plain(ctx_t c, int bc, bit modelled);
    cell_header_t h;
    byte          payload[];
    int           key;
    key = ctx_key(c);
    make_plain(c, ref_inpkt.exists(key) && ref_inpkt[key], bc, h, payload);
    send_cell(h, payload, modelled);
  endtask

  // Cells of a paused class that the termination discards, so the reference
  // never sees them
  task automatic send_discarded(ctx_t c, int count);
    cell_header_t h;
    byte          payload[];
    for (int k = 0; k < count; k++) begin
      make_plain(c, pct(50), 1 + int'(draw() % PAYLOAD_BYTES), h, payload);
      send_cell(h, payload, 1'b0);
      discarded++;
    end
  endtask

  // Termination of a source with cells held in a paused class c. Without a
  // wait the pause comes first, and the termination must complete while c
  // stays paused, with other traffic of class c or without. With a wait the
  // sink holds the source's cells of class d, and c is paused while the
  // termination waits for them. The source's cells of class c that are held
  // at the request and paused before it completes are discarded, so the
  // reference never sees them. Cells of class c from other sources, and the
  // source's cells sent after the request, leave when c resumes.
  task automatic paused_term_episode(bit with_wait);
    ctx_t         held;
    ctx_t         served;
    ctx_t         other;
    cell_header_t h;
    byte          payload[];
    cell_header_t later[$];
    byte_array_t  later_payload[$];
    int           source;
    int           c;
    int           d;
    int           count;

    release_pauses();
    wait_processed();
    while (port_state.term_pending != '0) begin
      @(negedge clk);
      idle_lane();
    end

    source = int'(draw() % NUM_PORTS);
    c      = int'(draw() % NUM_CLASSES);
    d      = (c + 1 + int'(draw() % (NUM_CLASSES - 1))) % NUM_CLASSES;
    held.cell_type   = pct(30) ? 2'd2 : 2'd1;
    held.cls         = 2'(c);
    held.source      = 8'(source);
    served           = held;
    served.cls       = 2'(d);
    other.cell_type  = 2'd1;
    other.cls        = 2'(c);
    other.source     = 8'((source + 1) % NUM_PORTS);
    count            = 1 + int'(draw() % 4);

    if (!with_wait) begin
      pause_drive[c] = 1'b1;
      repeat (4) begin
        @(negedge clk);
        idle_lane();
      end
      send_discarded(held, count);
      if (pct(50)) begin
        pterm_traffic++;
        for (int k = 0; k < 1 + int'(draw() % 3); k++) begin
          make_plain(other, pct(50), 1 + int'(draw() % PAYLOAD_BYTES), h, payload);
          later.push_back(h);
          later_payload.push_back(payload);
          send_cell(h, payload, 1'b0);
        end
        send_plain(served, 1 + int'(draw() % PAYLOAD_BYTES), 1'b1);
      end else begin
        pterm_idle++;
      end
      @(negedge clk);
      idle_lane();
      request_one(source);
      @(negedge clk);
      term_request = '0;
      idle_lane();
      for (int k = 0; k < int'(draw() % 3); k++) begin
        make_plain(held, 1'b0, 1 + int'(draw() % PAYLOAD_BYTES), h, payload);
        later.push_back(h);
        later_payload.push_back(payload);
        send_cell(h, payload, 1'b0);
      end
      wait_source(source, "a termination with its class paused");
    end else begin
      pterm_wait++;
      hold_low = 1'b1;
      for (int k = 0; k < 3; k++) begin
        send_plain(served, PAYLOAD_BYTES, 1'b1);
      end
      send_discarded(held, count);
      repeat (16) begin
        @(negedge clk);
        idle_lane();
      end
      request_one(source);
      @(negedge clk);
      term_request = '0;
      idle_lane();
      repeat (30) begin
        @(negedge clk);
        idle_lane();
      end
      if (!port_state.term_pending[source]) begin
        $error("source %0d no longer pending with its cells held by the sink", source);
        errors++;
      end
      pause_drive[c] = 1'b1;
      repeat (30) begin
        @(negedge clk);
        idle_lane();
      end
      hold_low = 1'b0;
      wait_source(source, "a termination whose class was paused during the wait");
    end

    if (pause_drive[c] !== 1'b1) begin
      $error("class %0d resumed before the termination completed", c);
      errors++;
    end
    pause_drive[c] = 1'b0;
    while (later.size() != 0) begin
      h       = later.pop_front();
      payload = later_payload.pop_front();
      ref_cell(h, payload);
    end
    pause_hold = 1'b0;
  endtask

  // The sink holds the output while more than the class limit of cells of
  // one class arrive, which must block that class alone
  task automatic limit_episode();
    ctx_t c;
    int   cls;
    release_pauses();
    wait_processed();
    hold_low = 1'b1;
    cls      = int'(draw() % NUM_CLASSES);
    c        = pool[draw() % pool.size()];
    c.cls    = 2'(cls);
    for (int k = 0; k < class_limit + 3; k++) begin
      send_plain(c, PAYLOAD_BYTES, 1'b1);
    end
    repeat (20) begin
      @(negedge clk);
      idle_lane();
    end
    for (int k = 0; k < NUM_CLASSES; k++) begin
      if (pfc.blocked[k] !== (k == cls)) begin
        $error("class %0d blocked %0b with %0d cells of class %0d held and a limit of %0d", k,
               pfc.blocked[k], class_limit + 3, cls, class_limit);
        errors++;
      end
    end
    hold_low = 1'b0;
    wait_processed();
    if (pfc.blocked != '0) begin
      $error("classes %b blocked with the output empty", pfc.blocked);
      errors++;
    end
    limit_episodes++;
    pause_hold = 1'b0;
  endtask

  // Output disable with class c paused and holding cells. Packets of class c
  // are opened, c is paused, and cells that continue them or start new ones
  // wait in its list, with cells of the other classes passing. With a stall
  // the sink then holds tready low and a cell of class d blocks in the
  // sequencer. The disable ends the open packets and removes the waiting
  // cells, so the reference never sees them. The output is enabled again with
  // c still paused, and no beat of c may leave until c resumes. The cells of
  // c sent meanwhile, many of them orphans, must then leave as the reference
  // gives. The other classes keep toggling throughout.
  function automatic ctx_t class_ctx(int cls);
    ctx_t c;
    c.cell_type = pct(30) ? 2'd2 : 2'd1;
    c.cls       = 2'(cls);
    c.source    = 8'(draw() % NUM_PORTS);
    return c;
  endfunction

  task automatic wait_held(int held);
    while ((pending_beats() != 0) || (credits != EGR_FIFO_CELLS - held)) begin
      @(negedge clk);
      idle_lane();
    end
    repeat (24) begin
      @(negedge clk);
      idle_lane();
    end
  endtask

  task automatic paused_disable_episode(bit with_stall);
    ctx_t         held[$];
    ctx_t         c_ctx;
    cell_header_t h;
    byte          payload[];
    int           c;
    int           d;
    int           count;
    int           waited;

    release_pauses();
    wait_processed();
    c = int'(draw() % NUM_CLASSES);
    d = (c + 1 + int'(draw() % (NUM_CLASSES - 1))) % NUM_CLASSES;

    // Open packets of class c
    count = 2 + int'(draw() % 3);
    for (int k = 0; k < count; k++) begin
      c_ctx = class_ctx(c);
      held.push_back(c_ctx);
      send_plain(c_ctx, 1 + int'(draw() % PAYLOAD_BYTES), 1'b1);
    end
    wait_processed();

    // Cells waiting in the paused class, the others toggling
    keep_classes[c] = 1'b1;
    pause_drive[c]  = 1'b1;
    repeat (4) begin
      @(negedge clk);
      idle_lane();
    end
    count = 2 + int'(draw() % 8);
    for (int k = 0; k < count; k++) begin
      if (pct(25)) begin
        c_ctx = class_ctx(c);
      end else begin
        c_ctx = held[draw() % held.size()];
      end
      make_random(c_ctx, 80, 20, h, payload);
      send_cell(h, payload, 1'b0);
      pdis_removed++;
      c_ctx = pool[draw() % pool.size()];
      if (int'(c_ctx.cls) != c) begin
        make_random(c_ctx, 90, 8, h, payload);
        send_cell(h, payload, 1'b1);
      end
    end
    wait_held(count);

    if (with_stall) begin
      keep_classes[d] = 1'b1;
      pause_drive[d]  = 1'b0;
      hold_low        = 1'b1;
      c_ctx           = class_ctx(d);
      send_plain(c_ctx, PAYLOAD_BYTES, 1'b1);
      repeat (16) begin
        @(negedge clk);
        idle_lane();
      end
    end

    cfg.output_enable[OUTPUT_ID] = 1'b0;
    output_on = 1'b0;
    ref_terminate_all();

    // Cells arriving while inactive
    count = int'(draw() % 6);
    for (int k = 0; k < count; k++) begin
      c_ctx = pct(50) ? held[draw() % held.size()] : pool[draw() % pool.size()];
      make_random(c_ctx, 80, 20, h, payload);
      send_cell(h, payload, 1'b0);
      pdis_removed++;
      if (k == 2) hold_low = 1'b0;
    end
    hold_low        = 1'b0;
    keep_classes[d] = 1'b0;

    waited = 0;
    while (!port_state.egr_quiet) begin
      @(negedge clk);
      idle_lane();
      if (++waited > 4000) begin
        $error("egr_quiet not high %0d cycles into a disable with class %0d paused", waited, c);
        errors++;
        break;
      end
    end
    if ((pending_beats() != 0) || (credits != EGR_FIFO_CELLS)) begin
      $error("egr_quiet with %0d expected beats not sent and %0d credits", pending_beats(),
             credits);
      errors++;
    end
    repeat (draw() % 8) begin
      @(negedge clk);
      idle_lane();
    end
    cfg.output_enable[OUTPUT_ID] = 1'b1;
    output_on = 1'b1;

    // Class c stays paused: continuations that are now orphans, new packets
    // and cells of other classes
    quiet_class = c;
    count       = 3 + int'(draw() % 10);
    for (int k = 0; k < count; k++) begin
      c_ctx = pct(70) ? held[draw() % held.size()] : pool[draw() % pool.size()];
      if (int'(c_ctx.cls) == c && !(ref_inpkt.exists(ctx_key(c_ctx)) && ref_inpkt[ctx_key(c_ctx)]))
        begin
        make_random(c_ctx, 90, 60, h, payload);
        if (h.cont) pdis_orphans++;
      end else begin
        make_random(c_ctx, 90, 8, h, payload);
      end
      send_cell(h, payload, 1'b1);
    end
    repeat (100 + int'(draw() % 400)) begin
      @(negedge clk);
      idle_lane();
    end
    quiet_class     = -1;
    pause_drive[c]  = 1'b0;
    keep_classes[c] = 1'b0;
    pause_hold      = 1'b0;
    pdis_episodes++;
  endtask

  // Null cell whose beat 0 is driven at the next falling edge, in any phase
  task automatic send_null_now();
    cell_header_t h;
    byte          payload[];
    h       = '0;
    payload = new[PAYLOAD_BYTES];
    foreach (payload[i]) payload[i] = 8'h00;
    @(negedge clk);
    exp_nulls++;
    credits--;
    sent++;
    drive_cell(h, payload);
  endtask

  // Termination whose discard walk meets the end of the pause. Class c is
  // paused and holds cells of the source, then one to three cells of another
  // source. The request marks the source's cells for discard while c is
  // paused, and the pause then ends at a random offset from the request, or
  // stays until the termination has completed. The pause register falls one
  // cycle or more after the request, so P of c is still 1 in the first
  // cycle in which the source is pending. When the pause ends during the walk
  // the loader can pop the other source's cells while the walk stands on
  // them, down to an empty list. Null cells arriving during the walk make
  // their credit returns meet those of the discarded cells.
  task automatic walk_episode();
    ctx_t         held;
    ctx_t         other;
    cell_header_t h;
    byte          payload[];
    int           source;
    int           c;
    int           count;
    int           tail;
    int           offset;
    int           nulls;
    int           null_delay;

    release_pauses();
    wait_processed();
    while (port_state.term_pending != '0) begin
      @(negedge clk);
      idle_lane();
    end

    source          = int'(draw() % NUM_PORTS);
    c               = int'(draw() % NUM_CLASSES);
    held.cell_type  = pct(30) ? 2'd2 : 2'd1;
    held.cls        = 2'(c);
    held.source     = 8'(source);
    other.cell_type = pct(30) ? 2'd2 : 2'd1;
    other.cls       = 2'(c);
    other.source    = 8'((source + 1 + int'(draw() % (NUM_PORTS - 1))) % NUM_PORTS);
    count           = 1 + int'(draw() % 24);
    tail            = 1 + int'(draw() % 3);
    offset          = pct(20) ? -1 : 1 + int'(draw() % (count + 8));
    nulls           = int'(draw() % 3);
    null_delay      = int'(draw() % 4);

    // Cells held in the paused class, all written before the request
    pause_drive[c] = 1'b1;
    repeat (4) begin
      @(negedge clk);
      idle_lane();
    end
    send_discarded(held, count);
    for (int k = 0; k < tail; k++) begin
      send_plain(other, 1 + int'(draw() % PAYLOAD_BYTES), 1'b1);
    end
    repeat (16) begin
      @(negedge clk);
      idle_lane();
    end

    // Request, end of the pause and null cells from one falling edge
    request_one(source);
    fork
      begin
        @(negedge clk);
        term_request = '0;
      end
      begin
        if (offset >= 0) begin
          repeat (offset) @(negedge clk);
          pause_drive[c] = 1'b0;
        end
      end
      begin
        repeat (null_delay) @(negedge clk);
        for (int k = 0; k < nulls; k++) send_null_now();
        @(negedge clk);
        idle_lane();
      end
    join
    walk_nulls += nulls;

    if (offset >= 0) begin
      walk_resumed++;
    end else begin
      walk_kept++;
    end
    wait_source(source, "a termination whose walk meets the end of the pause");
    pause_drive[c] = 1'b0;
    pause_hold     = 1'b0;
  endtask

  // Reset in mid-traffic
  bit mid_reset      = 1'b0;
  int reset_episodes = 0;
  int reset_lost     = 0;
  int reset_marked   = 0;
  int sent_before    = 0;

  // Pause status, blocked classes, paused slots and the watchdog, checked
  // each cycle against the pause driven one cycle before
  logic [NUM_CLASSES-1:0] pause_last = '0;
  logic [NUM_CLASSES-1:0] pulse_due  = '0;
  int                     outstanding_last = 0;
  int                     slot_count[NUM_CLASSES];
  bit                     fired[NUM_CLASSES];
  int                     class_pulses[NUM_CLASSES];
  longint                 pulse_cycle[NUM_CLASSES];
  int                     paused_beats[NUM_CLASSES];
  int                     watchdogs = 0;
  int                     paused_slots = 0;
  int                     blocked_seen = 0;
  localparam int PAUSE_BEATS = 40;
  localparam int PAUSE_SLOTS_MAX = 65536;

  initial foreach (slot_count[c]) slot_count[c] = 0;
  initial foreach (fired[c]) fired[c] = 1'b0;
  initial foreach (class_pulses[c]) class_pulses[c] = 0;
  initial foreach (pulse_cycle[c]) pulse_cycle[c] = -1;
  initial foreach (paused_beats[c]) paused_beats[c] = 0;

  function automatic void check_pause();
    logic [NUM_CLASSES-1:0] status;
    status = pause_last & {NUM_CLASSES{cfg.pause_enable[OUTPUT_ID]}};
    if (pfc.paused !== status) begin
      $error("paused %b, expected %b", pfc.paused, status);
      errors++;
    end
    if (stat.paused_slot !== ((phase_q == 3'd0) && (status != '0))) begin
      $error("paused_slot %0b in phase %0d with paused %b", stat.paused_slot, phase_q, status);
      errors++;
    end
    if (stat.paused_slot) paused_slots++;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (status[c] && !pfc.blocked[c]) begin
        $error("class %0d paused and not blocked", c);
        errors++;
      end
      if (!status[c] && pfc.blocked[c] && (outstanding_last < class_limit)) begin
        $error("class %0d blocked with %0d cells outstanding and a limit of %0d", c,
               outstanding_last, class_limit);
        errors++;
      end
      if (!status[c] && pfc.blocked[c]) blocked_seen++;

      // Pause time W, stepped at the end of the phase-0 cycles of the pause
      // and cleared after a cycle outside it. The watchdog pulses in the
      // first cycle of the pause in which W exceeds the watchdog time of
      // that cycle.
      pulse_due[c] = status[c] && (cfg.watchdog_slots != '0) &&
                     (slot_count[c] > int'(cfg.watchdog_slots)) && !fired[c];
      if (pfc.watchdog[c] !== pulse_due[c]) begin
        $error("watchdog of class %0d is %0b, expected %0b (pause time %0d, watchdog time %0d)",
               c, pfc.watchdog[c], pulse_due[c], slot_count[c], cfg.watchdog_slots);
        errors++;
      end
      if (pfc.watchdog[c]) begin
        watchdogs++;
        class_pulses[c]++;
        pulse_cycle[c] = cycle;
      end
      if (pulse_due[c]) fired[c] = 1'b1;
      if (!status[c]) begin
        slot_count[c] = 0;
        fired[c]      = 1'b0;
      end else if ((phase_q == 3'd0) && (slot_count[c] < PAUSE_SLOTS_MAX)) begin
        slot_count[c]++;
      end

      // Beats of a class after its pause: the cell being sent, the cell
      // loaded for sending, the output queue and termination beats
      if (!status[c]) begin
        paused_beats[c] = 0;
      end else if (m_axis_tvalid && m_axis_tready && (m_axis_tid[7:6] == 2'(c))) begin
        paused_beats[c]++;
        if (paused_beats[c] == PAUSE_BEATS + 1) begin
          $error("more than %0d beats of class %0d while it is paused", PAUSE_BEATS, c);
          errors++;
        end
      end
    end
    if ((quiet_class >= 0) && m_axis_tvalid && m_axis_tready &&
        (int'(m_axis_tid[7:6]) == quiet_class)) begin
      $error("beat of class %0d left after the enable while the class stays paused", quiet_class);
      errors++;
    end
    pause_last       = pause_drive;
    outstanding_last = sent - took;
  endfunction

  always @(posedge clk) begin
    if (rst_n) check_pause();
  end

  // Watchdog time written during a pause
  int wdog_lowered = 0;
  int wdog_raised  = 0;

  task automatic idle_cycles(int count);
    repeat (count) begin
      @(negedge clk);
      idle_lane();
    end
  endtask

  // Returns at the falling edge of the count-th phase-0 cycle from now
  task automatic idle_slots(int count);
    repeat (count) begin
      do begin
        @(negedge clk);
        idle_lane();
      end while (phase_q != 3'd0);
    end
  endtask

  // Lowered: with a watchdog time of 40 a class is paused for 6 to 12 slots,
  // and the time is then written to 1 to 4 in a random phase. W already
  // exceeds it, so the watchdog must pulse in the first cycle with the new
  // time. Raised: with a time w of 1 to 4 the pause lasts w + 3
  // slots, which fires once, and then goes on for 12 slots after a write of
  // w + 6, which must not fire again.
  task automatic watchdog_write_episode(bit raise);
    int     cls;
    int     low;
    int     pulses;
    int     slots;
    longint written;
    release_pauses();
    cls = int'(draw() % NUM_CLASSES);
    low = 1 + int'(draw() % 4);
    idle_cycles(1);
    cfg.watchdog_slots = WATCHDOG_W'(raise ? low : 40);
    idle_cycles(2);
    pulses           = class_pulses[cls];
    pause_drive[cls] = 1'b1;

    if (!raise) begin
      slots = 6 + int'(draw() % 7);
      idle_slots(slots);
      idle_cycles(int'(draw() % 8));
      cfg.watchdog_slots = WATCHDOG_W'(low);
      written            = cycle;
      idle_slots(4);
      if ((class_pulses[cls] != pulses + 1) || (pulse_cycle[cls] != written)) begin
        $error("watchdog time %0d written in cycle %0d after %0d slots of pause of class %0d: %0d pulses, the last in cycle %0d, expected one in cycle %0d",
               low, written, slots, cls, class_pulses[cls] - pulses, pulse_cycle[cls], written);
        errors++;
      end
      wdog_lowered++;
    end else begin
      idle_slots(low + 3);
      if (class_pulses[cls] != pulses + 1) begin
        $error("watchdog time %0d, class %0d paused for %0d slots: %0d pulses, expected 1", low,
               cls, low + 3, class_pulses[cls] - pulses);
        errors++;
      end
      idle_cycles(int'(draw() % 8));
      cfg.watchdog_slots = WATCHDOG_W'(low + 6);
      idle_slots(12);
      if (class_pulses[cls] != pulses + 1) begin
        $error("watchdog time raised from %0d to %0d during a pause of class %0d: %0d pulses in the pause, expected 1",
               low, low + 6, cls, class_pulses[cls] - pulses);
        errors++;
      end
      wdog_raised++;
    end

    pause_drive[cls] = 1'b0;
    idle_cycles(2);
    cfg.watchdog_slots = WATCHDOG_W'(watchdog_slots);
    pause_hold         = 1'b0;
  endtask


  // --------------------------------------------------------------------------
  // Output sink and checks
  // --------------------------------------------------------------------------
  int stall_left = 0;
  int got_packets = 0;
  int got_errors  = 0;
  int got_beats   = 0;
  int got_mcast   = 0;
  longint got_bytes = 0;
  int got_nulls   = 0;
  int sops        = 0;
  int complete    = 0;
  int level_max   = 0;

  // FIFO level: every cell whose last beat is in counts until its credit
  // returns, and no cell counts before its first beat. Returns that fall
  // due together wait in the pending count, which pulses in every cycle
  // while it is above 0, so the level may lag the credits by more than one
  // cell only while credit.ret is high.
  int backlog_cycles = 0;

  function automatic void check_level();
    int level;
    if (rst_n) begin
      level = int'(stat.fifo_level);
      if (level > sops - took || level < complete - took - 1 - EGR_FIFO_CELLS ||
          level > EGR_FIFO_CELLS) begin
        $error("fifo_level %0d outside %0d to %0d", level, complete - took - 1, sops - took);
        errors++;
      end else if (level < complete - took - 1) begin
        backlog_cycles++;
        if (!credit.ret) begin
          $error("fifo_level %0d below %0d with no credit returned", level, complete - took - 1);
          errors++;
        end
      end
      if (level > level_max) level_max = level;
      if (stat.null_cell) begin
        got_nulls++;
        if (got_nulls > exp_nulls) begin
          $error("null cell pulse %0d with %0d null cells sent", got_nulls, exp_nulls);
          errors++;
        end
      end
      if (lane.valid && lane.sop) sops++;
      if (lane.valid && lane_last) complete++;
    end
  endfunction

  // The credit and level checks read the counts before this edge's credit
  // return, so they share one process
  always @(posedge clk) begin
    check_floor();
    check_level();
    count_credit();
  end

  always @(posedge clk) begin
    if (hold_low) begin
      m_axis_tready <= 1'b0;
    end else if (stall_left > 0) begin
      stall_left--;
      m_axis_tready <= 1'b0;
    end else if (pct(stall_pct) && pct(2)) begin
      stall_left = 20 + (draw() % 300);
      m_axis_tready <= 1'b0;
    end else begin
      m_axis_tready <= pct(ready_pct);
    end
  end

  initial m_axis_tready = 1'b0;

  // Status checks. A source is pending from the cycle after its request
  // until every beat expected up to its termination has been taken, except
  // for a request to a quiet output, which completes at once.
  logic [NUM_PORTS-1:0] pending_last = '0;
  longint               off_since = 0;

  function automatic int popped_count(int tid);
    return popped.exists(tid) ? popped[tid] : 0;
  endfunction

  // The end of pending is checked against the beats taken before this edge,
  // and a request sampled at this edge sets the new target only afterwards,
  // because the driver may request a source again in the first cycle after
  // its bit falls.
  function automatic void check_status();
    if (output_on && port_state.egr_quiet) begin
      $error("egr_quiet high while the output is active");
      errors++;
    end
    if ($countones(port_state.term_pending) > 1) multi_pending++;
    for (int source = 0; source < NUM_PORTS; source++) begin
      if (request_last[source] && !port_state.term_pending[source]) begin
        $error("source %0d not pending after its request", source);
        errors++;
      end
      if (pending_last[source] && !port_state.term_pending[source]) begin
        for (int kind = 0; kind < 8; kind++) begin
          int tid;
          tid = key_tid((kind << 8) | source);
          if (must_pop.exists(tid) && popped_count(tid) < must_pop[tid]) begin
            $error("source %0d no longer pending with tid %03h at %0d of %0d beats", source, tid,
                   popped_count(tid), must_pop[tid]);
            errors++;
          end
        end
      end
    end
    pending_last = port_state.term_pending;
    request_last = port_state.egr_quiet ? '0 : term_request;
  endfunction

  // The statistics events follow their beat by one cycle, so they are also
  // counted at the edge that a reset in mid-traffic samples. tx_marked must
  // follow exactly the accepted first beats of marked packets.
  int got_marked  = 0;
  bit marked_due  = 1'b0;

  function automatic void count_stats();
    if (stat.tx_packet) got_packets++;
    if (stat.tx_error)  got_errors++;
    if (stat.tx_multicast) got_mcast++;
    got_bytes += longint'(stat.tx_bytes);
    if (stat.tx_marked) got_marked++;
    if (stat.tx_marked !== marked_due) begin
      $error("tx_marked %0b, expected %0b", stat.tx_marked, marked_due);
      errors++;
    end
    marked_due = 1'b0;
  endfunction

  function automatic void check_beat();
    beat_t b;
    int    tid;
    if (!m_axis_tvalid && (m_axis_tuser[TUSER_MARK_BIT] !== 1'b0)) begin
      $error("tuser[1] %0b without tvalid", m_axis_tuser[TUSER_MARK_BIT]);
      errors++;
    end
    if (!output_on && m_axis_tvalid && (pending_beats() == 0)) begin
      $error("tvalid high after the terminations of an inactive output");
      errors++;
    end
    if (m_axis_tvalid && m_axis_tready) begin
      got_beats++;
      tid = int'(m_axis_tid);
      popped[tid] = popped_count(tid) + 1;
      if (global_order) begin
        if ((global_tids.size() == 0) || (global_tids[0] != tid)) begin
          $error("beat on tid %03h out of arrival order", tid);
          errors++;
          global_order = 1'b0;
        end else begin
          void'(global_tids.pop_front());
        end
      end
      if (!expected.exists(tid) || (expected[tid].size() == 0)) begin
        $error("unexpected beat on tid %03h: keep %08h last %0b user %02b", tid, m_axis_tkeep,
               m_axis_tlast, m_axis_tuser);
        errors++;
      end else begin
        b = expected[tid].pop_front();
        if (m_axis_tkeep !== b.keep || m_axis_tlast !== b.last ||
            m_axis_tuser[0] !== b.error) begin
          $error("tid %03h beat: keep %08h last %0b user %0b, expected keep %08h last %0b user %0b",
                 tid, m_axis_tkeep, m_axis_tlast, m_axis_tuser[0], b.keep, b.last, b.error);
          errors++;
        end
        if (m_axis_tuser[TUSER_MARK_BIT] !== b.mark) begin
          $error("tid %03h beat: mark %0b, expected %0b (first beat %0b, last %0b)", tid,
                 m_axis_tuser[TUSER_MARK_BIT], b.mark, b.first, b.last);
          errors++;
        end
        marked_due = b.first && b.mark;
        for (int i = 0; i < KEEP_W; i++) begin
          if (b.keep[i] && (m_axis_tdata[8*i +: 8] !== b.data[8*i +: 8])) begin
            $error("tid %03h byte %0d: %02h, expected %02h", tid, i,
                   m_axis_tdata[8*i +: 8], b.data[8*i +: 8]);
            errors++;
            break;
          end
        end
      end
    end
  endfunction

  // Every beat of a source's contexts expected when its request is sampled
  // must leave before its bit falls
  function automatic void take_targets();
    for (int source = 0; source < NUM_PORTS; source++) begin
      if (term_request[source]) begin
        for (int kind = 0; kind < 8; kind++) begin
          int tid;
          tid = key_tid((kind << 8) | source);
          must_pop[tid] = popped_count(tid) + (expected.exists(tid) ? expected[tid].size() : 0);
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n || mid_reset) count_stats();
    if (rst_n) begin
      check_status();
      check_beat();
      take_targets();
    end
  end

  function automatic int pending_beats();
    int total = 0;
    foreach (expected[t]) total += expected[t].size();
    return total;
  endfunction

  // Reset in mid-traffic. Cells are sent, with the sink stalled in half of
  // the episodes, and the reset comes between cells while beats, cells and
  // open packets are held. The beats not yet taken are lost, every context
  // is idle after the reset, and a cell is driven in the first cycle after
  // it. That cell goes to a context that was in a marked packet when one
  // was, as a continuation in half of the cases, so a context mark left
  // over from before the reset would show.
  task automatic reset_episode();
    int           no_ends[$];
    cell_header_t h;
    byte          payload[];
    ctx_t         target;
    bit           found;
    int           count;

    release_pauses();
    while ((port_state.term_pending != '0) || (term_request != '0)) begin
      @(negedge clk);
      idle_lane();
    end
    hold_low = pct(50);
    count    = 1 + int'(draw() % 6);
    for (int k = 0; k < count; k++) begin
      make_cell(h, payload);
      send_cell(h, payload, 1'b1);
    end
    repeat (int'(draw() % 24)) begin
      @(negedge clk);
      idle_lane();
    end

    found  = 1'b0;
    target = pool[draw() % pool.size()];
    foreach (ref_inpkt[key]) begin
      if (!found && ref_inpkt[key] && ref_mark[key]) begin
        target.cell_type = (key >> 10) & 1 ? 2'd2 : 2'd1;
        target.cls       = 2'((key >> 8) & 3);
        target.source    = 8'(key & 255);
        found            = 1'b1;
      end
    end
    if (found) reset_marked++;

    @(negedge clk);
    idle_lane();
    mid_reset = 1'b1;
    rst_n     = 1'b0;
    reset_lost += pending_beats();
    ref_reset();
    repeat (1 + int'(draw() % 4)) @(negedge clk);
    credits  = EGR_FIFO_CELLS;
    sent_before += sent;
    sent     = 0;
    took     = 0;
    sops     = 0;
    complete = 0;
    hold_low = 1'b0;
    rst_n    = 1'b1;
    mid_reset = 1'b0;
    reset_episodes++;

    // First cycle after the reset
    if (pct(50)) begin
      make_shaped(target, 1'b1, 1'b0, 1 + int'(draw() % PAYLOAD_BYTES), {0}, h, payload);
    end else begin
      make_shaped(target, 1'b0, 1'b0, 1 + int'(draw() % PAYLOAD_BYTES), no_ends, h, payload);
    end
    ref_cell(h, payload);
    credits--;
    sent++;
    drive_cell(h, payload);
    pause_hold = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------
  initial begin
    longint limit;
    wait (rst_n);
    limit = longint'(num_cells) * 400 + 20000;
    fork
      begin
        while (!driver_done || (pending_beats() != 0) || (credits != EGR_FIFO_CELLS)) begin
          @(posedge clk);
        end
        repeat (50) @(posedge clk);
      end
      begin
        while (cycle < limit) @(posedge clk);
        $fatal(1, "TEST FAILED: watchdog at cycle %0d, %0d cells sent, %0d beats pending, credits %0d",
               cycle, sent, pending_beats(), credits);
      end
    join_any
    disable fork;

    if (pending_beats() != 0) begin
      $error("%0d expected beats never sent", pending_beats());
      errors++;
    end
    if (port_state.term_pending != '0) begin
      $error("sources %h still pending at the end", port_state.term_pending);
      errors++;
    end
    if (disable_pct != 0) begin
      $display("tb_egr: output disables %0d idle and %0d with cells in the FIFO, %0d cells removed", episodes_idle,
               episodes_fifo, removed_cells);
      if (episodes_idle == 0 || episodes_fifo == 0 || removed_cells == 0) begin
        $error("disable cases not all reached");
        errors++;
      end
    end
    if (term_pct != 0 || disable_pct != 0) begin
      $display("tb_egr: %0d termination requests (%0d while inactive), %0d termination beats, %0d cycles with several sources pending",
               requests, requests_off, exp_terms, multi_pending);
    end
    if (term_pct != 0 && (exp_terms == 0 || multi_pending == 0)) begin
      $error("no termination beat or never several sources pending");
      errors++;
    end
    if (pause_gap != 0 || pterm_pct != 0 || limit_pct != 0 || pdis_pct != 0) begin
      $display("tb_egr: %0d pause toggles, %0d paused slots, %0d watchdog pulses, %0d cycles blocked by the limit",
               toggles, paused_slots, watchdogs, blocked_seen);
      $display("tb_egr: paused terminations %0d alone, %0d with traffic, %0d paused while waiting, %0d cells discarded, %0d limit episodes",
               pterm_idle, pterm_traffic, pterm_wait, discarded, limit_episodes);
    end
    if (pause_gap != 0 && (toggles == 0 || (pause_en != 0 && paused_slots == 0))) begin
      $error("pause never toggled or never in effect");
      errors++;
    end
    if (watchdog_slots != 0 && pause_en != 0 && watchdogs == 0) begin
      $error("watchdog never fired");
      errors++;
    end
    if (wdog_write_pct != 0) begin
      $display("tb_egr: watchdog time written during a pause, %0d times lowered below W, %0d times raised after the fire",
               wdog_lowered, wdog_raised);
      if (wdog_lowered == 0 || wdog_raised == 0) begin
        $error("watchdog write cases not all reached");
        errors++;
      end
    end
    if (pterm_pct != 0 && (pterm_idle == 0 || pterm_traffic == 0 || pterm_wait == 0)) begin
      $error("paused termination cases not all reached");
      errors++;
    end
    if (pdis_pct != 0) begin
      $display("tb_egr: %0d disables with a paused class, %0d cells removed, %0d orphans after the enable",
               pdis_episodes, pdis_removed, pdis_orphans);
      if (pdis_episodes == 0 || pdis_removed == 0 || pdis_orphans == 0) begin
        $error("disables with a paused class not all reached");
        errors++;
      end
    end
    if (walk_pct != 0) begin
      $display("tb_egr: walk terminations %0d with the pause ending, %0d with it kept, %0d null cells during them",
               walk_resumed, walk_kept, walk_nulls);
      if (walk_resumed == 0 || walk_kept == 0 || walk_nulls == 0) begin
        $error("walk termination cases not all reached");
        errors++;
      end
    end
        if (limit_pct != 0 && limit_episodes == 0) begin
      $error("no class limit episode");
      errors++;
    end
    if (global_order && global_tids.size() != 0) begin
      $error("%0d beats of the arrival order never sent", global_tids.size());
      errors++;
    end
    if (took != sent) begin
      $error("credits returned %0d, cells sent %0d", took, sent);
      errors++;
    end
    if (got_packets != exp_packets || got_errors != exp_errors) begin
      $error("stat pulses: %0d packets %0d errors, expected %0d and %0d",
             got_packets, got_errors, exp_packets, exp_errors);
      errors++;
    end
    if (got_beats != exp_beats) begin
      $error("beats %0d, expected %0d", got_beats, exp_beats);
      errors++;
    end
    if (got_marked != exp_marked) begin
      $error("tx_marked pulses %0d, expected %0d marked packets", got_marked, exp_marked);
      errors++;
    end
    if (ce_pct != 0 || mark_directed != 0 || reset_pct != 0) begin
      $display("tb_egr: %0d marked and %0d unmarked packets begun, %0d marked packets ended, %0d of them by termination",
               exp_marked, exp_unmarked, exp_mark_ends, exp_mark_terms);
      $display("tb_egr: %0d continuations with another ce, %0d marked cells starting several packets",
               exp_ce_differs, exp_mark_starts);
      if (exp_marked == 0 || exp_unmarked == 0 || exp_mark_terms == 0 || exp_ce_differs == 0 ||
          (ends_pct != 0 && exp_mark_starts == 0)) begin
        $error("mark cases not all reached");
        errors++;
      end
    end
    if (reset_pct != 0) begin
      $display("tb_egr: %0d resets in mid-traffic, %0d beats lost, %0d with a marked packet open",
               reset_episodes, reset_lost, reset_marked);
      if (reset_episodes == 0 || reset_lost == 0 || reset_marked == 0) begin
        $error("reset cases not all reached");
        errors++;
      end
    end
    if (got_mcast != exp_mcast || got_bytes != exp_bytes || got_nulls != exp_nulls) begin
      $error("stat: %0d multicast packets, %0d bytes, %0d null cells, expected %0d, %0d and %0d",
             got_mcast, got_bytes, got_nulls, exp_mcast, exp_bytes, exp_nulls);
      errors++;
    end
    if (level_max > outstanding_max || level_max < outstanding_max - 1) begin
      $error("highest fifo_level %0d, highest cells outstanding %0d", level_max, outstanding_max);
      errors++;
    end
    $display("tb_egr: %0d cells, %0d beats, %0d packets, %0d error packets, %0d cycles, lowest credit %0d",
             sent_before + sent, got_beats, got_packets, got_errors, cycle, lowest);
    $display("tb_egr: %0d multicast packets, %0d bytes, %0d null cells, highest fifo_level %0d",
             got_mcast, got_bytes, got_nulls, level_max);
    $display("tb_egr: %0d cycles with several credit returns pending", backlog_cycles);
    $display("tb_egr: %0d random draws", draws);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

endmodule
