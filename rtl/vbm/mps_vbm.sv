// ============================================================================
// mps_vbm.sv : per-input virtual output queue buffer manager
// ============================================================================

module mps_vbm
  import mps_pkg::*;
#(
  parameter int NUM_PORTS = 16,
  parameter int NUM_CELLS = 512
) (
  input logic                                    clk,
  input logic                                    rst_n,
        mps_slot_if.unit                         slot,
        mps_cfg_if.unit                          cfg,
  // Source port of the instance, carried for the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  input logic            [$clog2(NUM_PORTS)-1:0] port_id,
  /* verilator lint_on UNUSEDSIGNAL */
        mps_cell_if.vbm                          cell_in,
        mps_qevt_if.vbm                          qevt,
        mps_grant_if.vbm                         grant,
        mps_mchead_if.vbm                        mchead,
        mps_stat_if.vbm                          stat,
        mps_lane_if.src                          lane
);

  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int NUM_UC_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam int NUM_MC_QUEUES = NUM_CLASSES;
  localparam int NUM_QUEUES = NUM_UC_QUEUES + NUM_MC_QUEUES;
  localparam int QUEUE_W = $clog2(NUM_QUEUES);
  localparam int CELL_W = $clog2(NUM_CELLS);
  localparam int COUNT_W = CELL_W + 1;

  localparam logic [PHASE_W-1:0] PHASE_EVENT_LOAD = 3'd5;

  logic [PHASE_W-1:0] phase;
  logic [TS_W-1:0]    stamp;

  assign phase = slot.phase;
  assign stamp = slot.slot;

  // --------------------------------------------------------------------------
  // Cell handshake
  // --------------------------------------------------------------------------
  // Only the routing fields of the header are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  cell_header_t               header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       alloc_ready;
  logic         [ CELL_W-1:0] alloc_cell;
  logic                       accept;
  logic         [QUEUE_W-1:0] arrival_queue;

  assign header        = cell_header_t'(cell_in.data[HEADER_W-1:0]);
  assign cell_in.ready = (phase == PHASE_CELL_START) && alloc_ready;
  assign accept        = cell_in.valid && cell_in.ready;

  // Multicast cells map to the class queues above the unicast range. The
  // ingress sends none in this release.
  always_comb begin
    if (header.cell_type == CELL_MULTICAST) begin
      arrival_queue = QUEUE_W'(NUM_UC_QUEUES) + QUEUE_W'(header.cls);
    end else begin
      arrival_queue = QUEUE_W'({header.dest[PORT_W-1:0], header.cls});
    end
  end

  logic              enq_slot;
  logic [PORT_W-1:0] enq_edge;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enq_slot <= 1'b0;
      enq_edge <= '0;
    end else if (phase == PHASE_CELL_START) begin
      enq_slot <= accept;
      if (accept) begin
        enq_edge <= header.dest[PORT_W-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Class pick
  // --------------------------------------------------------------------------
  // The multicast queues take no grant in this release, so their flags and
  // stamps have no reader yet.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_QUEUES-1:0]                  nonempty;
  logic [NUM_QUEUES-1:0][       TS_W-1:0] head_ts;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ NUM_PORTS-1:0][NUM_CLASSES-1:0] class_nonempty;
  logic                                   grant_valid;
  logic                                   pick_valid;
  logic                                   pick_null;
  logic [    PORT_W-1:0]                  pick_output;
  logic [   CLASS_W-1:0]                  pick_class;

  assign class_nonempty = nonempty[NUM_UC_QUEUES-1:0];
  assign grant_valid    = (phase == PHASE_EVENT) && (grant.kind == GRANT_UNICAST);

  mps_vbm_wrr #(
    .NUM_PORTS(NUM_PORTS)
  ) u_wrr (
    .clk           (clk),
    .rst_n         (rst_n),
    .phase         (phase),
    .grant_valid   (grant_valid),
    .grant_output  (grant.output_port),
    .class_nonempty(class_nonempty),
    .class_weight  (cfg.class_weight),
    .pick_valid    (pick_valid),
    .pick_null     (pick_null),
    .pick_output   (pick_output),
    .pick_class    (pick_class)
  );

  // --------------------------------------------------------------------------
  // Queue lists
  // --------------------------------------------------------------------------
  logic               deq_valid;
  logic [QUEUE_W-1:0] deq_queue;
  logic [ CELL_W-1:0] deq_cell;

  // List and store observation, read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic               obs_enq_active;
  logic [QUEUE_W-1:0] obs_enq_queue;
  logic [ CELL_W-1:0] obs_enq_cell;
  logic               obs_deq_pending;
  logic               obs_retire_valid;
  logic [ CELL_W-1:0] obs_retire_cell;
  logic [COUNT_W-1:0] obs_free_length;
  logic [ CELL_W-1:0] obs_free_head;
  logic [COUNT_W-1:0] obs_high_water;
  logic               obs_pop_list;
  logic [        2:0] obs_head_access;
  logic [        2:0] obs_tail_access;
  logic [        3:0] obs_link_access;
  logic [        1:0] obs_even_access;
  logic [        1:0] obs_odd_access;
  /* verilator lint_on UNUSEDSIGNAL */

  assign deq_valid = pick_valid && !pick_null;
  assign deq_queue = QUEUE_W'({pick_output, pick_class});

  mps_vbm_list #(
    .NUM_QUEUES(NUM_QUEUES),
    .NUM_CELLS (NUM_CELLS)
  ) u_list (
    .clk             (clk),
    .rst_n           (rst_n),
    .phase           (phase),
    .stamp           (stamp),
    .alloc_ready     (alloc_ready),
    .alloc_cell      (alloc_cell),
    .alloc_take      (accept),
    .alloc_queue     (arrival_queue),
    .deq_valid       (deq_valid),
    .deq_queue       (deq_queue),
    .deq_cell        (deq_cell),
    .nonempty        (nonempty),
    .head_ts         (head_ts),
    .obs_enq_active  (obs_enq_active),
    .obs_enq_queue   (obs_enq_queue),
    .obs_enq_cell    (obs_enq_cell),
    .obs_deq_pending (obs_deq_pending),
    .obs_retire_valid(obs_retire_valid),
    .obs_retire_cell (obs_retire_cell),
    .obs_free_length (obs_free_length),
    .obs_free_head   (obs_free_head),
    .obs_high_water  (obs_high_water),
    .obs_pop_list    (obs_pop_list),
    .obs_head_access (obs_head_access),
    .obs_tail_access (obs_tail_access),
    .obs_link_access (obs_link_access)
  );

  // --------------------------------------------------------------------------
  // Queue events
  // --------------------------------------------------------------------------
  logic [TS_W-1:0] enq_oldest_ts;
  logic [TS_W-1:0] deq_oldest_ts;

  mps_vbm_oldest #(
    .NUM_PORTS(NUM_PORTS)
  ) u_enq_oldest (
    .clk           (clk),
    .stamp         (stamp),
    .edge_output   (enq_edge),
    .class_nonempty(class_nonempty),
    .class_head_ts (head_ts[NUM_UC_QUEUES-1:0]),
    .oldest_ts     (enq_oldest_ts)
  );

  mps_vbm_oldest #(
    .NUM_PORTS(NUM_PORTS)
  ) u_deq_oldest (
    .clk           (clk),
    .stamp         (stamp),
    .edge_output   (pick_output),
    .class_nonempty(class_nonempty),
    .class_head_ts (head_ts[NUM_UC_QUEUES-1:0]),
    .oldest_ts     (deq_oldest_ts)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qevt.enq_valid   <= 1'b0;
      qevt.enq_output  <= '0;
      qevt.enq_head_ts <= '0;
      qevt.deq_valid   <= 1'b0;
      qevt.deq_null    <= 1'b0;
      qevt.deq_output  <= '0;
      qevt.deq_head_ts <= '0;
    end else begin
      qevt.enq_valid <= (phase == PHASE_EVENT_LOAD) && enq_slot;
      qevt.deq_valid <= (phase == PHASE_EVENT_LOAD) && pick_valid;
      if (phase == PHASE_EVENT_LOAD) begin
        qevt.enq_output  <= enq_edge;
        qevt.enq_head_ts <= enq_oldest_ts;
        qevt.deq_null    <= pick_null;
        qevt.deq_output  <= pick_output;
        qevt.deq_head_ts <= deq_oldest_ts;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Cell store
  // --------------------------------------------------------------------------
  mps_vbm_store #(
    .NUM_CELLS(NUM_CELLS)
  ) u_store (
    .clk            (clk),
    .rst_n          (rst_n),
    .phase          (phase),
    .write_start    (accept),
    .write_cell     (alloc_cell),
    .write_data     (cell_in.data),
    .read_start     (pick_valid),
    .read_null      (pick_null),
    .read_cell      (deq_cell),
    .lane_valid     (lane.valid),
    .lane_sop       (lane.sop),
    .lane_data      (lane.data),
    .obs_even_access(obs_even_access),
    .obs_odd_access (obs_odd_access)
  );

  assign mchead.cur_valid   = 1'b0;
  assign mchead.cur_class   = '0;
  assign mchead.cur_fanout  = '0;
  assign mchead.cur_ts      = '0;
  assign mchead.next_valid  = 1'b0;
  assign mchead.next_class  = '0;
  assign mchead.next_fanout = '0;
  assign mchead.next_ts     = '0;
  assign stat.cell_enqueued = 1'b0;
  assign stat.cells_held    = '0;

endmodule
