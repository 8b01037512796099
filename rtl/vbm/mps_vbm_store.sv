// ============================================================================
// mps_vbm_store.sv : banked cell store and lane driver
// ============================================================================

module mps_vbm_store
  import mps_pkg::*;
#(
  parameter  int NUM_CELLS = 512,
  localparam int CELL_W    = $clog2(NUM_CELLS)
) (
  input logic               clk,
  input logic               rst_n,
  input logic [PHASE_W-1:0] phase,

  input logic              write_start,
  input logic [CELL_W-1:0] write_cell,
  input logic [BEAT_W-1:0] write_data,

  input logic              read_start,
  input logic              read_null,
  input logic              read_mark,
  input logic [CELL_W-1:0] read_cell,

  output logic              lane_valid,
  output logic              lane_sop,
  output logic [BEAT_W-1:0] lane_data,

  output logic [1:0] obs_even_access,
  output logic [1:0] obs_odd_access
);

  // Even beats sit in one bank and odd beats in the other, four words per
  // cell each. The write stream runs one cycle behind the cell interface and
  // the read stream two cycles ahead of the lane, so each bank reads in one
  // parity of phase and writes in the other.
  localparam int WORDS_PER_CELL = BEATS_PER_CELL / 2;
  localparam int BANK_DEPTH = NUM_CELLS * WORDS_PER_CELL;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);

  localparam logic [PHASE_W-1:0] PHASE_READ_LOAD = 3'd5;
  localparam logic [PHASE_W-1:0] PHASE_LANE_LOAD = 3'd7;

  logic              write_active;
  logic [CELL_W-1:0] write_cell_q;
  logic [BEAT_W-1:0] write_beat;
  logic              read_active;
  logic              read_null_q;
  logic              read_mark_q;
  logic [CELL_W-1:0] read_cell_q;
  logic              lane_null;

  // --------------------------------------------------------------------------
  // Streams
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_active <= 1'b0;
      write_cell_q <= '0;
      read_active  <= 1'b0;
      read_null_q  <= 1'b0;
      read_mark_q  <= 1'b0;
      read_cell_q  <= '0;
    end else begin
      if (phase == PHASE_CELL_START) begin
        write_active <= write_start;
        write_cell_q <= write_cell;
      end
      if (phase == PHASE_READ_LOAD) begin
        read_active <= read_start;
        read_null_q <= read_null;
        read_mark_q <= read_start && read_mark && !read_null;
        read_cell_q <= read_cell;
      end
    end
  end

  always_ff @(posedge clk) begin
    write_beat <= write_data;
  end

  // --------------------------------------------------------------------------
  // Bank controls
  // --------------------------------------------------------------------------
  // The enables and addresses of both banks are decoded one cycle ahead, from
  // the next phase and the next stream state, into flops that drive the
  // macro pins directly.
  localparam logic [PHASE_W-1:0] PHASE_RESET = '0;

  typedef struct packed {
    logic                   write;
    logic                   read;
    logic [BANK_ADDR_W-1:0] addr;
  } bank_control_t;

  function automatic bank_control_t bank_control(
    input logic parity, input logic [PHASE_W-1:0] at_phase, input logic writing,
    input logic [CELL_W-1:0] write_at, input logic reading, input logic [CELL_W-1:0] read_at);
    logic          [BEAT_IDX_W-1:0] write_index;
    logic          [BEAT_IDX_W-1:0] read_index;
    bank_control_t                  control;
    write_index = at_phase - BEAT_IDX_W'(1);
    read_index = at_phase + BEAT_IDX_W'(2);
    control.write = writing && (write_index[0] == parity);
    control.read = reading && (read_index[0] == parity);
    control.addr  = control.write ? {write_at, write_index[BEAT_IDX_W-1:1]}
                                  : {read_at, read_index[BEAT_IDX_W-1:1]};
    return control;
  endfunction

  logic          [PHASE_W-1:0] phase_next;
  logic                        write_active_next;
  logic          [ CELL_W-1:0] write_cell_next;
  logic                        read_enable_next;
  logic          [ CELL_W-1:0] read_cell_next;
  bank_control_t               even_q;
  bank_control_t               odd_q;

  assign phase_next = phase + 1'b1;
  assign write_active_next = (phase == PHASE_CELL_START) ? write_start : write_active;
  assign write_cell_next = (phase == PHASE_CELL_START) ? write_cell : write_cell_q;
  assign read_enable_next  = (phase == PHASE_READ_LOAD) ? (read_start && !read_null)
                                                        : (read_active && !read_null_q);
  assign read_cell_next = (phase == PHASE_READ_LOAD) ? read_cell : read_cell_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      even_q <= bank_control(1'b0, PHASE_RESET, 1'b0, '0, 1'b0, '0);
      odd_q  <= bank_control(1'b1, PHASE_RESET, 1'b0, '0, 1'b0, '0);
    end else begin
      even_q <= bank_control(
        1'b0, phase_next, write_active_next, write_cell_next, read_enable_next, read_cell_next
      );
      odd_q <= bank_control(
        1'b1, phase_next, write_active_next, write_cell_next, read_enable_next, read_cell_next
      );
    end
  end

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  logic                   even_en;
  logic                   even_we;
  logic [BANK_ADDR_W-1:0] even_addr;
  logic [     BEAT_W-1:0] even_rdata;
  logic                   odd_en;
  logic                   odd_we;
  logic [BANK_ADDR_W-1:0] odd_addr;
  logic [     BEAT_W-1:0] odd_rdata;
  logic                   even_write;
  logic                   even_read;
  logic                   odd_write;
  logic                   odd_read;

  assign even_write      = even_q.write;
  assign even_read       = even_q.read;
  assign odd_write       = odd_q.write;
  assign odd_read        = odd_q.read;

  assign even_en         = even_write || even_read;
  assign even_we         = even_write;
  assign even_addr       = even_q.addr;
  assign odd_en          = odd_write || odd_read;
  assign odd_we          = odd_write;
  assign odd_addr        = odd_q.addr;

  assign obs_even_access = {even_read, even_write};
  assign obs_odd_access  = {odd_read, odd_write};

  mps_ram_sp #(
    .WIDTH(BEAT_W),
    .DEPTH(BANK_DEPTH)
  ) u_even_bank (
    .clk  (clk),
    .en   (even_en),
    .we   (even_we),
    .addr (even_addr),
    .wdata(write_beat),
    .rdata(even_rdata)
  );

  mps_ram_sp #(
    .WIDTH(BEAT_W),
    .DEPTH(BANK_DEPTH)
  ) u_odd_bank (
    .clk  (clk),
    .en   (odd_en),
    .we   (odd_we),
    .addr (odd_addr),
    .wdata(write_beat),
    .rdata(odd_rdata)
  );

  // --------------------------------------------------------------------------
  // Lane
  // --------------------------------------------------------------------------
  // Beat b is read in phase b - 2 and registered at the end of phase b - 1.
  // The zero select of the 256 lane flops is decoded one cycle ahead. The
  // select of this beat is also the next value of lane_null.
  logic read_null_next;
  logic beat_null;
  logic beat_null_q;

  assign read_null_next = (phase == PHASE_READ_LOAD) ? read_null : read_null_q;
  assign beat_null = (phase == PHASE_LANE_LOAD) ? read_null_q : lane_null;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_null_q <= 1'b0;
    end else begin
      beat_null_q <= (phase_next == PHASE_LANE_LOAD) ? read_null_next : beat_null;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_valid <= 1'b0;
      lane_sop   <= 1'b0;
      lane_null  <= 1'b0;
    end else begin
      lane_sop <= (phase == PHASE_LANE_LOAD) && read_active;
      if (phase == PHASE_LANE_LOAD) begin
        lane_valid <= read_active;
        lane_null  <= read_null_q;
      end
    end
  end

  // Congestion mark, ORed into ce of beat 0 as the beat is loaded at the end
  // of phase 7, so the banks keep ce = 0. Its select is decoded one cycle
  // ahead as the zero select is.
  cell_header_t              ce_header;
  logic         [BEAT_W-1:0] ce_word;
  logic                      mark_beat_q;

  always_comb begin
    ce_header    = '0;
    ce_header.ce = 1'b1;
    ce_word      = BEAT_W'(ce_header);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_beat_q <= 1'b0;
    end else begin
      mark_beat_q <= (phase_next == PHASE_LANE_LOAD) && read_mark_q;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_null_q) begin
      lane_data <= '0;
    end else if (phase[0]) begin
      lane_data <= even_rdata | (mark_beat_q ? ce_word : '0);
    end else begin
      lane_data <= odd_rdata;
    end
  end

endmodule
