// ============================================================================
// mps_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module mps_ram_1r1w #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 64
) (
  input  logic                     clk,
  input  logic                     wen,
  input  logic [$clog2(DEPTH)-1:0] waddr,
  input  logic [        WIDTH-1:0] wdata,
  input  logic                     ren,
  input  logic [$clog2(DEPTH)-1:0] raddr,
  output logic [        WIDTH-1:0] rdata
);

  // --------------------------------------------------------------------------
  // Macro table
  // --------------------------------------------------------------------------
  // Footprints are in units of 0.1 um and include the 2 um placement halo on
  // every side, so the pick favours fewer and larger macros. The register
  // file of 128 x 64 is left out: its supply straps on M4 end 0.048 um from
  // its pin edge, on the tracks beside its pins, and the router's wires to
  // those pins broke spacing rules against the strap ends. The straps of the
  // two kinds below end 0.096 um from the pins.
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int HALO = 40;
  localparam int NUM_KINDS = 2;
  localparam int KIND_64X64 = 0;
  localparam int KIND_32X46 = 1;

  function automatic int kind_depth(input int kind);
    case (kind)
      KIND_64X64: return 64;
      default:    return 32;
    endcase
  endfunction

  function automatic int kind_width(input int kind);
    case (kind)
      KIND_64X64: return 64;
      default:    return 46;
    endcase
  endfunction

  function automatic int kind_area(input int kind);
    case (kind)
      KIND_64X64: return (84 + HALO) * (280 + HALO);
      default:    return (61 + HALO) * (168 + HALO);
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
    $error("mps_ram_1r1w needs DEPTH of 2 or more");
  end

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flops

    // ------------------------------------------------------------------------
    // Flop array
    // ------------------------------------------------------------------------
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (wen) begin
        memory[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (ren) begin
        rdata <= memory[raddr];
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
    logic [TILE_ADDR_W-1:0]               write_tile_addr;
    logic [TILE_ADDR_W-1:0]               read_tile_addr;
    logic [      ROW_W-1:0]               write_row;
    logic [      ROW_W-1:0]               read_row;
    logic [      ROW_W-1:0]               read_row_q;
    // Padding columns are written with zeros and never read back.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [       ROWS-1:0][PADDED_W-1:0] row_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wdata_padded = PADDED_W'(wdata);

    if (ROWS > 1) begin : g_row_address
      assign write_tile_addr = waddr[TILE_ADDR_W-1:0];
      assign read_tile_addr  = raddr[TILE_ADDR_W-1:0];
      assign write_row       = waddr[ADDR_W-1:TILE_ADDR_W];
      assign read_row        = raddr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_single_row
      assign write_tile_addr = TILE_ADDR_W'(waddr);
      assign read_tile_addr  = TILE_ADDR_W'(raddr);
      assign write_row       = '0;
      assign read_row        = '0;
    end

    // Output row, moved on reads only
    always_ff @(posedge clk) begin
      if (ren) begin
        read_row_q <= read_row;
      end
    end

    assign rdata = row_rdata[read_row_q][WIDTH-1:0];

    // ------------------------------------------------------------------------
    // Macro array
    // ------------------------------------------------------------------------
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic write_enable;
      logic read_enable;

      assign write_enable = wen && (write_row == ROW_W'(r));
      assign read_enable  = ren && (read_row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (KIND == KIND_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (read_enable),
            .raddr_in (read_tile_addr),
            .rdata_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
            .wclk     (clk),
            .wen_in   (write_enable),
            .waddr_in (write_tile_addr),
            .wdata_in (wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .ren_in   (read_enable),
            .raddr_in (read_tile_addr),
            .rdata_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
            .wclk     (clk),
            .wen_in   (write_enable),
            .waddr_in (write_tile_addr),
            .wdata_in (wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end
      end
    end

  end

endmodule
