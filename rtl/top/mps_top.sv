// ============================================================================
// mps_top.sv : switch top level with flat ports
// ============================================================================

module mps_top
  import mps_pkg::*;
#(
  parameter int NUM_PORTS     = 16,
  parameter int NUM_SEARCHERS = 4,
  parameter int NUM_CELLS     = 512
) (
  input logic clk,
  input logic rst_n,

  // --------------------------------------------------------------------------
  // Input streams
  // --------------------------------------------------------------------------
  input  logic [NUM_PORTS-1:0]                 s_axis_tvalid,
  output logic [NUM_PORTS-1:0]                 s_axis_tready,
  input  logic [NUM_PORTS-1:0][    BEAT_W-1:0] s_axis_tdata,
  input  logic [NUM_PORTS-1:0][    KEEP_W-1:0] s_axis_tkeep,
  input  logic [NUM_PORTS-1:0]                 s_axis_tlast,
  input  logic [NUM_PORTS-1:0][TUSER_IN_W-1:0] s_axis_tuser,

  // --------------------------------------------------------------------------
  // Output streams
  // --------------------------------------------------------------------------
  output logic [NUM_PORTS-1:0]                  m_axis_tvalid,
  input  logic [NUM_PORTS-1:0]                  m_axis_tready,
  output logic [NUM_PORTS-1:0][     BEAT_W-1:0] m_axis_tdata,
  output logic [NUM_PORTS-1:0][     KEEP_W-1:0] m_axis_tkeep,
  output logic [NUM_PORTS-1:0]                  m_axis_tlast,
  output logic [NUM_PORTS-1:0][      TID_W-1:0] m_axis_tid,
  output logic [NUM_PORTS-1:0][TUSER_OUT_W-1:0] m_axis_tuser,

  // --------------------------------------------------------------------------
  // Priority flow control
  // --------------------------------------------------------------------------
  input  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pfc_pause,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pfc_xoff,

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  input  logic        psel,
  input  logic        penable,
  input  logic        pwrite,
  input  logic [15:0] paddr,
  input  logic [31:0] pwdata,
  input  logic [ 3:0] pstrb,
  input  logic [ 2:0] pprot,
  output logic [31:0] prdata,
  output logic        pready,
  output logic        pslverr,
  output logic        irq
);

  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int NUM_CANDIDATES = NUM_SEARCHERS + 3;

  // --------------------------------------------------------------------------
  // Reset and slot timing
  // --------------------------------------------------------------------------
  logic rst_n_sync;

  mps_reset_sync u_reset_sync (
    .clk      (clk),
    .rst_n_in (rst_n),
    .rst_n_out(rst_n_sync)
  );

  mps_slot_if slot ();

  mps_slot_timer u_slot_timer (
    .clk  (clk),
    .rst_n(rst_n_sync),
    .slot (slot)
  );

  // --------------------------------------------------------------------------
  // Unit connections
  // --------------------------------------------------------------------------
  mps_cfg_if #(.NUM_PORTS(NUM_PORTS)) cfg ();
  mps_stat_if stat[NUM_PORTS] ();
  mps_cell_if cells[NUM_PORTS] ();
  mps_qevt_if #(.NUM_PORTS(NUM_PORTS)) qevt[NUM_PORTS] ();
  mps_grant_if #(.NUM_PORTS(NUM_PORTS)) grant[NUM_PORTS] ();
  mps_mchead_if #(.NUM_PORTS(NUM_PORTS)) mchead[NUM_PORTS] ();
  mps_port_if #(.NUM_PORTS(NUM_PORTS)) port_state[NUM_PORTS] ();
  logic [NUM_PORTS-1:0] term_request;
  logic [NUM_PORTS-1:0] cell_marked;
  logic [NUM_PORTS-1:0] tx_marked;
  mps_lane_if lane_in[NUM_PORTS] ();
  mps_lane_if lane_out[NUM_PORTS] ();
  mps_credit_if credit[NUM_PORTS] ();
  mps_pfc_if pfc[NUM_PORTS] ();
  mps_xsel_if #(.NUM_PORTS(NUM_PORTS)) xsel ();
  mps_sched_obs_if #(
    .NUM_PORTS     (NUM_PORTS),
    .NUM_CANDIDATES(NUM_CANDIDATES)
  ) obs ();

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  mps_csr #(
    .NUM_PORTS    (NUM_PORTS),
    .NUM_SEARCHERS(NUM_SEARCHERS),
    .NUM_CELLS    (NUM_CELLS)
  ) u_csr (
    .clk    (clk),
    .rst_n  (rst_n_sync),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .pprot  (pprot),
    .prdata (prdata),
    .pready (pready),
    .pslverr(pslverr),
    .cfg    (cfg),
    .stat   (stat),
    .port   (port_state),
    .pfc    (pfc),
    .irq    (irq)
  );

  // --------------------------------------------------------------------------
  // Priority flow control at the boundary
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pause_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] xoff_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] blocked_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] xoff_level;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] blocked_level;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_pfc
    assign pfc[port].pause     = pause_q[port];
    assign xoff_level[port]    = pfc[port].xoff;
    assign blocked_level[port] = pfc[port].blocked;
  end

  always_ff @(posedge clk) begin
    if (!rst_n_sync) begin
      pause_q   <= '0;
      xoff_q    <= '0;
      blocked_q <= '0;
    end else begin
      pause_q   <= pfc_pause;
      xoff_q    <= xoff_level;
      blocked_q <= blocked_level;
    end
  end

  assign pfc_xoff = xoff_q;

  // --------------------------------------------------------------------------
  // Slot copies of the blocked matrix
  // --------------------------------------------------------------------------
  // Every buffer manager and the scheduler load a copy of their own from
  // blocked_q at the end of phase 5, so each copy holds the egress values of
  // phase 4 from the start of phase 6. One shared copy would drive all 4N
  // wires to N + 1 units across the die in the cycle in which they are used.
  // With a copy at each unit the long wires take the cycle of phase 5 instead.
  // The copies are equal by design, and the keep attribute stops synthesis
  // from merging them.
  mps_block_if #(.NUM_PORTS(NUM_PORTS)) block_vbm[NUM_PORTS] ();
  mps_block_if #(.NUM_PORTS(NUM_PORTS)) block_sched ();

  (* keep *) logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] block_copy_q[NUM_PORTS+1];
  (* keep *) logic [NUM_PORTS:0] block_load_q;

  for (genvar consumer = 0; consumer <= NUM_PORTS; consumer++) begin : g_block_copy
    always_ff @(posedge clk) begin
      if (!rst_n_sync) begin
        block_load_q[consumer] <= 1'b0;
        block_copy_q[consumer] <= '0;
      end else begin
        block_load_q[consumer] <= (slot.phase == PHASE_BLOCK - 3'd2);
        if (block_load_q[consumer]) begin
          block_copy_q[consumer] <= blocked_q;
        end
      end
    end

    if (consumer < NUM_PORTS) begin : g_vbm
      assign block_vbm[consumer].blocked = block_copy_q[consumer];
    end else begin : g_sched
      assign block_sched.blocked = block_copy_q[consumer];
    end
  end

  // --------------------------------------------------------------------------
  // Per-port ingress, buffer manager and egress
  // --------------------------------------------------------------------------
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    localparam logic [PORT_W-1:0] PORT_ID = PORT_W'(port);

    mps_ing #(
      .NUM_PORTS(NUM_PORTS)
    ) u_ing (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .slot         (slot),
      .cfg          (cfg),
      .port_id      (PORT_ID),
      .s_axis_tvalid(s_axis_tvalid[port]),
      .s_axis_tready(s_axis_tready[port]),
      .s_axis_tdata (s_axis_tdata[port]),
      .s_axis_tkeep (s_axis_tkeep[port]),
      .s_axis_tlast (s_axis_tlast[port]),
      .s_axis_tuser (s_axis_tuser[port]),
      .cell_out     (cells[port]),
      .stat         (stat[port]),
      .port         (port_state[port])
    );

    mps_vbm #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
    ) u_vbm (
      .clk    (clk),
      .rst_n  (rst_n_sync),
      .slot   (slot),
      .cfg    (cfg),
      .port_id(PORT_ID),
      .cell_in(cells[port]),
      .qevt   (qevt[port]),
      .grant  (grant[port]),
      .mchead (mchead[port]),
      .stat   (stat[port]),
      .port   (port_state[port]),
      .pfc    (pfc[port]),
      .block  (block_vbm[port]),
      .lane   (lane_in[port])
    );

    mps_egr #(
      .NUM_PORTS(NUM_PORTS)
    ) u_egr (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .slot         (slot),
      .cfg          (cfg),
      .port_id      (PORT_ID),
      .lane         (lane_out[port]),
      .credit       (credit[port]),
      .stat         (stat[port]),
      .port         (port_state[port]),
      .pfc          (pfc[port]),
      .term_request (term_request),
      .m_axis_tvalid(m_axis_tvalid[port]),
      .m_axis_tready(m_axis_tready[port]),
      .m_axis_tdata (m_axis_tdata[port]),
      .m_axis_tkeep (m_axis_tkeep[port]),
      .m_axis_tlast (m_axis_tlast[port]),
      .m_axis_tid   (m_axis_tid[port]),
      .m_axis_tuser (m_axis_tuser[port])
    );

    assign term_request[port] = port_state[port].term_request;

    // Marking pulses, gathered for the boundary checker
    assign cell_marked[port]  = stat[port].cell_marked;
    assign tx_marked[port]    = stat[port].tx_marked;
  end

  // --------------------------------------------------------------------------
  // Scheduler and crossbar
  // --------------------------------------------------------------------------
  mps_sched #(
    .NUM_PORTS    (NUM_PORTS),
    .NUM_SEARCHERS(NUM_SEARCHERS)
  ) u_sched (
    .clk   (clk),
    .rst_n (rst_n_sync),
    .slot  (slot),
    .cfg   (cfg),
    .qevt  (qevt),
    .grant (grant),
    .mchead(mchead),
    .credit(credit),
    .block (block_sched),
    .stat  (stat),
    .port  (port_state),
    .xsel  (xsel),
    .obs   (obs)
  );

  mps_xbar #(
    .NUM_PORTS(NUM_PORTS)
  ) u_xbar (
    .clk     (clk),
    .rst_n   (rst_n_sync),
    .slot    (slot),
    .xsel    (xsel),
    .lane_in (lane_in),
    .lane_out(lane_out)
  );

endmodule
