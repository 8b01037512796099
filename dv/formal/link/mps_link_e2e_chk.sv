// ============================================================================
// mps_link_e2e_chk.sv : end-to-end checks of one link direction
// ============================================================================

// Watches the cell input and PHY transmit side of the sending end and the cell
// output of the receiving end. One instance checks one direction, so a link
// testbench binds two with the ends swapped. The order and credit checks are
// exact until a link reset is seen at the ports (a reset of either end, or an
// init frame sent by the sending end after it sent a data or idle frame).
// From then on the cells still delivered must keep the order of acceptance,
// and the credit and replay checks stop, because the sequence and credit
// counts start again in a new link-up period that the ports do not reveal.
module mps_link_e2e_chk #(
  parameter int REPLAY_CELLS = 128,
  parameter int RX_CREDITS   = 128,
  parameter int SEQ_BITS     = 10
) (
  input logic clk,
  input logic tx_rst_n,
  input logic rx_rst_n,

  // --------------------------------------------------------------------------
  // Sending end
  // --------------------------------------------------------------------------
  input logic         cell_in_valid,
  input logic         cell_in_ready,
  input logic         cell_in_sop,
  input logic [255:0] cell_in_data,
  input logic         phy_tx_valid,
  input logic         phy_tx_ready,
  input logic         phy_tx_start,
  input logic [255:0] phy_tx_data,
  input logic [ 31:0] phy_tx_side,

  // --------------------------------------------------------------------------
  // Receiving end
  // --------------------------------------------------------------------------
  input logic         cell_out_valid,
  input logic         cell_out_ready,
  input logic         cell_out_sop,
  input logic [255:0] cell_out_data
);

  localparam int BEATS     = 8;
  localparam int SEQ_SPACE = 1 << SEQ_BITS;

  localparam logic [9:0] SEQ_MASK = 10'(SEQ_SPACE - 1);
  localparam int HELD_MAX  = REPLAY_CELLS + RX_CREDITS;

  localparam logic [1:0] KIND_IDLE = 2'd0;
  localparam logic [1:0] KIND_DATA = 2'd1;
  localparam logic [1:0] KIND_INIT = 2'd2;
  localparam logic [1:0] KIND_RSVD = 2'd3;

  // Packed, because the simulator cannot index a queue of unpacked cells
  typedef logic [BEATS-1:0][255:0] cell_t;

  logic both_rst_n;
  logic in_fire;
  logic out_fire;
  logic tx_fire;

  assign both_rst_n = tx_rst_n && rx_rst_n;
  assign in_fire    = cell_in_valid && cell_in_ready;
  assign out_fire   = cell_out_valid && cell_out_ready;
  assign tx_fire    = phy_tx_valid && phy_tx_ready;

  // ==========================================================================
  // Frames on the sending PHY
  // ==========================================================================
  int          tx_beat;
  logic [ 1:0] tx_kind;
  logic [31:0] tx_crc;
  logic        tx_active_seen;
  logic        tx_format_ok;
  logic        tx_crc_ok;
  logic [ 1:0] header_kind;

  assign header_kind = phy_tx_side[31:30];

  always_comb begin
    logic [1:0] kind;
    logic [9:0] seq;
    logic [9:0] ack;
    kind         = (tx_beat == 0) ? header_kind : tx_kind;
    seq          = phy_tx_side[29:20];
    ack          = phy_tx_side[19:10];
    tx_format_ok = 1'b1;
    if (tx_beat == 0) begin
      if (phy_tx_side[5:0] != '0 || kind == KIND_RSVD) begin
        tx_format_ok = 1'b0;
      end
      if ((kind != KIND_DATA && seq != '0) || (seq & ~SEQ_MASK) != '0 || (ack & ~SEQ_MASK) != '0) begin
        tx_format_ok = 1'b0;
      end
      if (kind == KIND_INIT && (ack != '0 || phy_tx_side[9] || (!phy_tx_side[6] && phy_tx_side[7]))) begin
        tx_format_ok = 1'b0;
      end
      if (kind != KIND_INIT && phy_tx_side[6]) begin
        tx_format_ok = 1'b0;
      end
    end else if (tx_beat == 1) begin
      if (phy_tx_side[21:0] != '0) begin
        tx_format_ok = 1'b0;
      end
    end else if (tx_beat != 7 && phy_tx_side != '0) begin
      tx_format_ok = 1'b0;
    end
    if (kind != KIND_DATA && phy_tx_data != '0) begin
      tx_format_ok = 1'b0;
    end
    tx_crc_ok = tx_beat != 7 || phy_tx_side == ~fv_link_pkg::crc_beat(tx_crc, {32'h0, phy_tx_data});
  end

  always_ff @(posedge clk) begin
    if (!tx_rst_n) begin
      tx_beat        <= 0;
      tx_kind        <= KIND_IDLE;
      tx_crc         <= '1;
      tx_active_seen <= 1'b0;
    end else if (tx_fire) begin
      tx_beat <= (tx_beat + 1) % BEATS;
      tx_crc  <= (tx_beat == 7) ? '1 : fv_link_pkg::crc_beat(tx_crc, {phy_tx_side, phy_tx_data});
      if (tx_beat == 0) begin
        tx_kind <= header_kind;
        if (header_kind != KIND_INIT) begin
          tx_active_seen <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Link resets seen at the ports
  // --------------------------------------------------------------------------
  logic reset_seen = 1'b0;
  logic released   = 1'b0;
  logic exact      = 1'b1;

  always_ff @(posedge clk) begin
    if (!both_rst_n) begin
      reset_seen <= 1'b1;
    end else if (reset_seen) begin
      released <= 1'b1;
    end
    if (released && !both_rst_n) begin
      exact <= 1'b0;
    end
    if (tx_rst_n && tx_fire && tx_beat == 0 && header_kind == KIND_INIT && tx_active_seen) begin
      exact <= 1'b0;
    end
  end

  tx_framing : assert property (@(posedge clk) disable iff (!tx_rst_n)
    tx_fire |-> phy_tx_start == (tx_beat == 0));

  tx_format : assert property (@(posedge clk) disable iff (!tx_rst_n)
    tx_fire |-> tx_format_ok);

  tx_crc_field : assert property (@(posedge clk) disable iff (!tx_rst_n)
    tx_fire |-> tx_crc_ok);

  tx_stable : assert property (@(posedge clk) disable iff (!tx_rst_n)
    phy_tx_valid && !phy_tx_ready |=> phy_tx_valid && $stable(phy_tx_start)
                                      && $stable(phy_tx_data) && $stable(phy_tx_side));

  // ==========================================================================
  // Credits and the replay window
  // ==========================================================================
  logic [      31:0] first_count;
  logic [      31:0] delivered;
  cell_t             sent_cells[SEQ_SPACE];
  cell_t             frame_cell;
  logic              frame_replay;
  logic [SEQ_BITS-1:0] frame_seq;
  logic [SEQ_BITS-1:0] header_seq;
  logic [SEQ_BITS-1:0] replay_distance;
  logic              header_data;
  logic              header_first;

  assign header_seq      = phy_tx_side[SEQ_BITS+19:20];
  assign header_data     = tx_fire && tx_beat == 0 && header_kind == KIND_DATA;
  assign replay_distance = first_count[SEQ_BITS-1:0] - header_seq;
  assign header_first    = header_data && replay_distance == '0;

  always_ff @(posedge clk) begin
    if (!tx_rst_n || (!both_rst_n && !released)) begin
      first_count  <= '0;
      frame_replay <= 1'b0;
      frame_seq    <= '0;
    end else if (tx_fire) begin
      if (tx_beat == 0) begin
        frame_replay <= header_data && !header_first;
        frame_seq    <= header_seq;
        if (header_first) begin
          first_count <= first_count + 1;
        end
      end
      if ((tx_beat == 0 && header_first) || (tx_beat != 0 && tx_kind == KIND_DATA && !frame_replay)) begin
        sent_cells[(tx_beat == 0) ? header_seq : frame_seq][tx_beat] <= phy_tx_data;
      end
    end
  end

  credit_limit : assert property (@(posedge clk) disable iff (!both_rst_n || !exact)
    first_count - delivered <= 32'(RX_CREDITS));

  replay_window : assert property (@(posedge clk) disable iff (!both_rst_n || !exact)
    header_data && !header_first |-> replay_distance <= SEQ_BITS'(REPLAY_CELLS)
                                     && 32'(replay_distance) <= first_count);

  replay_same_cell : assert property (@(posedge clk) disable iff (!both_rst_n || !exact)
    tx_fire && tx_beat != 0 && tx_kind == KIND_DATA && frame_replay
      |-> phy_tx_data == sent_cells[frame_seq][tx_beat]);

  replay_same_first_beat : assert property (@(posedge clk) disable iff (!both_rst_n || !exact)
    header_data && !header_first |-> phy_tx_data == sent_cells[header_seq][0]);

  // ==========================================================================
  // Cell delivery
  // ==========================================================================
  // Accepted cells wait in a queue until delivered. The expected beat of the
  // next cycle is prepared at each edge, so the assertions compare sampled
  // values of one cycle.
  cell_t accepted[$];
  cell_t building;
  cell_t receiving;
  int    in_beat;
  int    out_beat;
  logic  expect_valid;
  logic  [255:0] expect_data;
  logic  order_error;

  always_ff @(posedge clk) begin
    if (!tx_rst_n) begin
      in_beat <= 0;
    end else if (in_fire) begin
      in_beat <= (in_beat + 1) % BEATS;
    end
  end

  always @(posedge clk) begin
    if (!both_rst_n && !released) begin
      accepted.delete();
      delivered = '0;
    end
    if (!rx_rst_n) begin
      out_beat = 0;
    end

    if (tx_rst_n && in_fire) begin
      building[in_beat] = cell_in_data;
      if (in_beat == BEATS - 1) begin
        accepted.push_back(building);
      end
    end

    order_error = 1'b0;
    if (rx_rst_n && out_fire) begin
      receiving[out_beat] = cell_out_data;
      if (out_beat == BEATS - 1) begin
        int match;
        match = exact ? 0 : -1;
        for (int i = 0; i < accepted.size() && match < 0; i++) begin
          if (accepted[i] == receiving) begin
            match = i;
          end
        end
        if (match < 0 || accepted.size() == 0) begin
          order_error = !exact;
        end else begin
          for (int i = 0; i <= match; i++) begin
            void'(accepted.pop_front());
          end
        end
        delivered = delivered + 1;
      end
      out_beat = (out_beat + 1) % BEATS;
    end

    expect_valid = accepted.size() != 0;
    expect_data  = expect_valid ? accepted[0][out_beat] : '0;
  end

  out_sop : assert property (@(posedge clk) disable iff (!rx_rst_n)
    out_fire |-> cell_out_sop == (out_beat == 0));

  out_in_order : assert property (@(posedge clk) disable iff (!both_rst_n || !exact)
    out_fire |-> expect_valid && cell_out_data == expect_data);

  out_kept_order : assert property (@(posedge clk) disable iff (!both_rst_n)
    !order_error);

  in_flight_bound : assert property (@(posedge clk) disable iff (!both_rst_n || !exact)
    accepted.size() <= HELD_MAX);

  out_stable : assert property (@(posedge clk) disable iff (!rx_rst_n)
    cell_out_valid && !cell_out_ready |=> cell_out_valid && $stable(cell_out_sop)
                                          && $stable(cell_out_data));

endmodule
