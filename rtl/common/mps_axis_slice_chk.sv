// ============================================================================
// mps_axis_slice_chk.sv : assertions of the AXI4-Stream slice
// ============================================================================

module mps_axis_slice_chk #(
  parameter  int DATA_W = 256,
  parameter  int USER_W = 1,
  localparam int KEEP_W = DATA_W / 8
) (
  input logic              clk,
  input logic              rst_n,
  input logic              s_tvalid,
  input logic              s_tready,
  input logic [DATA_W-1:0] s_tdata,
  input logic [KEEP_W-1:0] s_tkeep,
  input logic              s_tlast,
  input logic [USER_W-1:0] s_tuser,
  input logic              m_tvalid,
  input logic              m_tready,
  input logic [DATA_W-1:0] m_tdata,
  input logic [KEEP_W-1:0] m_tkeep,
  input logic              m_tlast,
  input logic [USER_W-1:0] m_tuser
);

  localparam int ENTRY_W = DATA_W + KEEP_W + 1 + USER_W;
  localparam int ENTRIES = 2;

  // --------------------------------------------------------------------------
  // Reference queue
  // --------------------------------------------------------------------------
  // Every accepted beat is queued here and must leave next, unchanged and
  // once. Three places let an overfilled slice show up as a count of three.
  logic               in_fire;
  logic               out_fire;
  logic               rst_q;
  logic [        1:0] count_q;
  logic [ENTRY_W-1:0] queue_q  [ENTRIES+1];
  logic [ENTRY_W-1:0] in_beat;
  logic [ENTRY_W-1:0] out_beat;

  assign in_fire  = s_tvalid && s_tready;
  assign out_fire = m_tvalid && m_tready;
  assign in_beat  = {s_tuser, s_tlast, s_tkeep, s_tdata};
  assign out_beat = {m_tuser, m_tlast, m_tkeep, m_tdata};

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 2'(in_fire) - 2'(out_fire);
      for (int index = 0; index < ENTRIES; index++) begin
        if (out_fire) begin
          queue_q[index] <= queue_q[index+1];
        end
      end
      if (in_fire) begin
        queue_q[2'(count_q-2'(out_fire))] <= in_beat;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_tready);

  a_ready_after_reset :
  assert property (@(posedge clk) rst_n && !rst_q |-> !s_tready);

  a_valid_after_reset :
  assert property (@(posedge clk) rst_n && !rst_q |-> !m_tvalid);

  // --------------------------------------------------------------------------
  // Output stream
  // --------------------------------------------------------------------------
  a_output_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_tvalid && !m_tready |=> m_tvalid && $stable(
    m_tdata
  ) && $stable(
    m_tkeep
  ) && $stable(
    m_tlast
  ) && $stable(
    m_tuser
  ));

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    m_tvalid
  ) && !$isunknown(
    s_tready
  ));

  // --------------------------------------------------------------------------
  // Order, loss and duplication
  // --------------------------------------------------------------------------
  a_entries :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= 2'(ENTRIES));

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid == (count_q != '0));

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire |-> out_beat == queue_q[0]);

  // Outside reset tready falls only while both entries are held.
  a_throughput :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_q |-> s_tready == (count_q != 2'(ENTRIES)));

endmodule

bind mps_axis_slice mps_axis_slice_chk #(
  .DATA_W(DATA_W),
  .USER_W(USER_W)
) u_mps_axis_slice_chk (
  .clk     (clk),
  .rst_n   (rst_n),
  .s_tvalid(s_tvalid),
  .s_tready(s_tready),
  .s_tdata (s_tdata),
  .s_tkeep (s_tkeep),
  .s_tlast (s_tlast),
  .s_tuser (s_tuser),
  .m_tvalid(m_tvalid),
  .m_tready(m_tready),
  .m_tdata (m_tdata),
  .m_tkeep (m_tkeep),
  .m_tlast (m_tlast),
  .m_tuser (m_tuser)
);
