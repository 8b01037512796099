// ============================================================================
// mps_top.sv : gate-level shell of the synthesized top
// ============================================================================

// The netlist keeps the ports of mps_top, flattened into plain buses, under the
// name mps_top_netlist. This shell gives the testbenches the parameters that
// they set. The parameters must match those of the synthesized build.
module mps_top
  import mps_pkg::*;
#(
  parameter int NUM_PORTS     = 16,
  parameter int NUM_SEARCHERS = 4,
  parameter int NUM_CELLS     = 512
) (
  input logic clk,
  input logic rst_n,

  input  logic [NUM_PORTS-1:0]                 s_axis_tvalid,
  output logic [NUM_PORTS-1:0]                 s_axis_tready,
  input  logic [NUM_PORTS-1:0][    BEAT_W-1:0] s_axis_tdata,
  input  logic [NUM_PORTS-1:0][    KEEP_W-1:0] s_axis_tkeep,
  input  logic [NUM_PORTS-1:0]                 s_axis_tlast,
  input  logic [NUM_PORTS-1:0][TUSER_IN_W-1:0] s_axis_tuser,

  output logic [NUM_PORTS-1:0]                  m_axis_tvalid,
  input  logic [NUM_PORTS-1:0]                  m_axis_tready,
  output logic [NUM_PORTS-1:0][     BEAT_W-1:0] m_axis_tdata,
  output logic [NUM_PORTS-1:0][     KEEP_W-1:0] m_axis_tkeep,
  output logic [NUM_PORTS-1:0]                  m_axis_tlast,
  output logic [NUM_PORTS-1:0][      TID_W-1:0] m_axis_tid,
  output logic [NUM_PORTS-1:0][TUSER_OUT_W-1:0] m_axis_tuser,

  input  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pfc_pause,
  output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pfc_xoff,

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

  mps_top_netlist u_netlist (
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

endmodule
