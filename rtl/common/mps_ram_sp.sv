// ============================================================================
// mps_ram_sp.sv : one-port RAM wrapper, flops or tiled macros
// ============================================================================

module mps_ram_sp #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 256
) (
  input  logic                     clk,
  input  logic                     en,
  input  logic                     we,
  input  logic [$clog2(DEPTH)-1:0] addr,
  input  logic [        WIDTH-1:0] wdata,
  output logic [        WIDTH-1:0] rdata
);

  // --------------------------------------------------------------------------
  // Macro table
  // --------------------------------------------------------------------------
  // Footprints are in units of 0.1 um and include the 2 um placement halo on
  // every side, so the pick favours fewer and larger macros.
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int HALO = 40;
  localparam int NUM_KINDS = 5;
  localparam int KIND_256X256 = 0;
  localparam int KIND_64X256 = 1;
  localparam int KIND_2048X39 = 2;
  localparam int KIND_128X64 = 3;
  localparam int KIND_256X32 = 4;

  function automatic int kind_depth(input int kind);
    case (kind)
      KIND_256X256: return 256;
      KIND_64X256:  return 64;
      KIND_2048X39: return 2048;
      KIND_128X64:  return 128;
      default:      return 256;
    endcase
  endfunction

  function automatic int kind_width(input int kind);
    case (kind)
      KIND_256X256: return 256;
      KIND_64X256:  return 256;
      KIND_2048X39: return 39;
      KIND_128X64:  return 64;
      default:      return 32;
    endcase
  endfunction

  function automatic int kind_area(input int kind);
    case (kind)
      KIND_256X256: return (333 + HALO) * (840 + HALO);
      KIND_64X256:  return (333 + HALO) * (468 + HALO);
      KIND_2048X39: return (203 + HALO) * (1666 + HALO);
      KIND_128X64:  return (167 + HALO) * (216 + HALO);
      default:      return (84 + HALO) * (420 + HALO);
    endcase
  endfunction

  function automatic int tiled_area(input int kind);
    int columns;
    int rows;
    columns = (WIDTH + kind_width(kind) - 1) / kind_width(kind);
    rows    = (DEPTH + kind_depth(kind) - 1) / kind_depth(kind);
    return columns * rows * kind_area(kind);
  endfunction

  function automatic int best_kind();
    int best;
    best = 0;
    for (int kind = 1; kind < NUM_KINDS; kind++) begin
      if (tiled_area(kind) < tiled_area(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  localparam int ADDR_W = $clog2(DEPTH);

  if (DEPTH < 2) begin : g_depth_check
    $error("mps_ram_sp needs DEPTH of 2 or more");
  end

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flops

    // ------------------------------------------------------------------------
    // Flop array
    // ------------------------------------------------------------------------
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          memory[addr] <= wdata;
        end else begin
          rdata <= memory[addr];
        end
      end
    end

  end else begin : g_macros

    // ------------------------------------------------------------------------
    // Tiling
    // ------------------------------------------------------------------------
    localparam int KIND = best_kind();
    localparam int TILE_WIDTH = kind_width(KIND);
    localparam int TILE_DEPTH = kind_depth(KIND);
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_W = COLUMNS * TILE_WIDTH;

    logic [   PADDED_W-1:0]               wdata_padded;
    logic [TILE_ADDR_W-1:0]               tile_addr;
    logic [      ROW_W-1:0]               row;
    logic [      ROW_W-1:0]               read_row_q;
    // Padding columns are written with zeros and never read back.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [       ROWS-1:0][PADDED_W-1:0] row_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wdata_padded = PADDED_W'(wdata);

    if (ROWS > 1) begin : g_row_address
      assign tile_addr = addr[TILE_ADDR_W-1:0];
      assign row       = addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_single_row
      assign tile_addr = TILE_ADDR_W'(addr);
      assign row       = '0;
    end

    // Output row, moved on reads only
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row_q <= row;
      end
    end

    assign rdata = row_rdata[read_row_q][WIDTH-1:0];

    // ------------------------------------------------------------------------
    // Macro array
    // ------------------------------------------------------------------------
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_enable;

      assign row_enable = en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (KIND == KIND_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (row_enable),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == KIND_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (row_enable),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == KIND_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (row_enable),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (KIND == KIND_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (row_enable),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (row_enable),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

  end

endmodule
