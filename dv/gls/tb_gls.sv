// ============================================================================
// tb_gls.sv : reset from unknown state, control outputs known
// ============================================================================

module tb_gls
  import mps_pkg::*;
#(
  parameter int NUM_PORTS     = 16,
  parameter int NUM_SEARCHERS = 4,
  parameter int NUM_CELLS     = 512
);

  localparam int          RESET_CYCLES = 16;
  localparam int          CHECK_CYCLES = 40 * SLOT_CYCLES;
  localparam logic [15:0] ADDR_ID      = 16'h0000;
  localparam logic [15:0] ADDR_ACTIVE  = 16'h0050;
  localparam logic [31:0] ID_VALUE     = 32'h4D50_5331;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  logic                                         clk;
  logic                                         rst_n;
  logic        [NUM_PORTS-1:0]                  s_axis_tvalid;
  logic        [NUM_PORTS-1:0]                  s_axis_tready;
  logic        [NUM_PORTS-1:0][     BEAT_W-1:0] s_axis_tdata;
  logic        [NUM_PORTS-1:0][     KEEP_W-1:0] s_axis_tkeep;
  logic        [NUM_PORTS-1:0]                  s_axis_tlast;
  logic        [NUM_PORTS-1:0][ TUSER_IN_W-1:0] s_axis_tuser;
  logic        [NUM_PORTS-1:0]                  m_axis_tvalid;
  logic        [NUM_PORTS-1:0]                  m_axis_tready;
  logic        [NUM_PORTS-1:0][     BEAT_W-1:0] m_axis_tdata;
  logic        [NUM_PORTS-1:0][     KEEP_W-1:0] m_axis_tkeep;
  logic        [NUM_PORTS-1:0]                  m_axis_tlast;
  logic        [NUM_PORTS-1:0][      TID_W-1:0] m_axis_tid;
  logic        [NUM_PORTS-1:0][TUSER_OUT_W-1:0] m_axis_tuser;
  logic        [NUM_PORTS-1:0][NUM_CLASSES-1:0] pfc_pause;
  logic        [NUM_PORTS-1:0][NUM_CLASSES-1:0] pfc_xoff;
  logic                                         psel;
  logic                                         penable;
  logic                                         pwrite;
  logic        [         15:0]                  paddr;
  logic        [         31:0]                  pwdata;
  logic        [          3:0]                  pstrb;
  logic        [          2:0]                  pprot;
  logic        [         31:0]                  prdata;
  logic                                         pready;
  logic                                         pslverr;
  logic                                         irq;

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

  // --------------------------------------------------------------------------
  // Clock
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #2 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------
  // Sampled at every falling edge from the second rising edge with rst_n low
  // on. Data buses are left out, and so are tid and tkeep, which carry no
  // meaning without tvalid.
  int unsigned errors;
  int unsigned checked;
  bit          checking;

  always @(negedge clk) begin
    if (checking) begin
      checked++;
      if ($isunknown({s_axis_tready, m_axis_tvalid, m_axis_tlast, m_axis_tuser})) begin
        errors++;
        if (errors <= 20) begin
          $display("cycle %0d: stream control unknown: tready %b tvalid %b tlast %b tuser %b",
                   checked, s_axis_tready, m_axis_tvalid, m_axis_tlast, m_axis_tuser);
        end
      end
      if ($isunknown({pready, pslverr, irq})) begin
        errors++;
        if (errors <= 20) begin
          $display("cycle %0d: APB or interrupt unknown: pready %b pslverr %b irq %b", checked,
                   pready, pslverr, irq);
        end
      end
      if ($isunknown(pfc_xoff) || (!rst_n && pfc_xoff !== '0)) begin
        errors++;
        if (errors <= 20) begin
          $display("cycle %0d: pfc_xoff %h unknown or high in reset", checked, pfc_xoff);
        end
      end
      if (!rst_n && (s_axis_tready !== '0 || pready !== 1'b0 || m_axis_tvalid !== '0)) begin
        errors++;
        if (errors <= 20) begin
          $display("cycle %0d: tready %b, pready %b or tvalid %b in reset", checked,
                   s_axis_tready, pready, m_axis_tvalid);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    logic [31:0] data;
    bit          error;

    errors        = 0;
    checked       = 0;
    checking      = 1'b0;
    rst_n         = 1'b1;
    s_axis_tvalid = '0;
    s_axis_tdata  = '0;
    s_axis_tkeep  = '0;
    s_axis_tlast  = '0;
    s_axis_tuser  = '0;
    m_axis_tready = '1;
    pfc_pause     = '0;

    // Every register and macro starts unknown. The asynchronous assertion
    // comes between edges, as an event after time zero.
    @(negedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    @(posedge clk);
    @(negedge clk);
    checking = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);

    // Release just after an edge, then read from the first cycle after it
    #1;
    rst_n = 1'b1;
    u_apb.read(ADDR_ID, data, error);
    if (error || data !== ID_VALUE) begin
      errors++;
      $display("ID read after reset returned %h, pslverr %0b", data, error);
    end
    u_apb.read(ADDR_ACTIVE, data, error);
    if (error || data !== 32'(({NUM_PORTS{1'b1}}))) begin
      errors++;
      $display("INPUT_ACTIVE_LO read after reset returned %h, pslverr %0b", data, error);
    end

    repeat (CHECK_CYCLES) @(posedge clk);
    @(negedge clk);
    checking = 1'b0;

    errors += u_apb.errors;
    $display("reset from unknown state: %0d cycles checked, %0d errors", checked, errors);
    if (errors == 0 && checked > RESET_CYCLES + CHECK_CYCLES) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "control outputs not known after reset");
    end
    $finish;
  end

endmodule
