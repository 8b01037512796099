// ============================================================================
// mps_axis_slice.sv : registered AXI4-Stream slice, two entries
// ============================================================================

module mps_axis_slice #(
  parameter  int DATA_W = 256,
  parameter  int USER_W = 1,
  localparam int KEEP_W = DATA_W / 8
) (
  input logic clk,
  input logic rst_n,

  input  logic              s_tvalid,
  output logic              s_tready,
  input  logic [DATA_W-1:0] s_tdata,
  input  logic [KEEP_W-1:0] s_tkeep,
  input  logic              s_tlast,
  input  logic [USER_W-1:0] s_tuser,

  output logic              m_tvalid,
  input  logic              m_tready,
  output logic [DATA_W-1:0] m_tdata,
  output logic [KEEP_W-1:0] m_tkeep,
  output logic              m_tlast,
  output logic [USER_W-1:0] m_tuser
);

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------
  // The output entry drives the m side. The skid entry takes the beat that
  // arrives while the output entry is stalled, and tready falls for as long as
  // it is held.
  localparam int ENTRY_W = DATA_W + KEEP_W + 1 + USER_W;

  logic               ready_q;
  logic               out_valid_q;
  logic               skid_valid_q;
  logic [ENTRY_W-1:0] out_beat_q;
  logic [ENTRY_W-1:0] skid_beat_q;

  logic               in_fire;
  logic               out_free;
  logic               skid_valid_next;
  logic [ENTRY_W-1:0] in_beat;

  assign in_beat = {s_tuser, s_tlast, s_tkeep, s_tdata};
  assign in_fire = s_tvalid && s_tready;
  assign out_free = !out_valid_q || m_tready;

  assign skid_valid_next = out_free ? 1'b0 : (skid_valid_q || in_fire);

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q      <= 1'b0;
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      ready_q      <= !skid_valid_next;
      skid_valid_q <= skid_valid_next;
      if (out_free) begin
        out_valid_q <= skid_valid_q || in_fire;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Data
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (out_free) begin
      out_beat_q <= skid_valid_q ? skid_beat_q : in_beat;
    end
    if (!out_free && !skid_valid_q) begin
      skid_beat_q <= in_beat;
    end
  end

  // Gated with the reset so that tready is low from the first cycle of reset,
  // before the synchronous reset has reached ready_q.
  assign s_tready = ready_q && rst_n;
  assign m_tvalid = out_valid_q;
  assign {m_tuser, m_tlast, m_tkeep, m_tdata} = out_beat_q;

endmodule
