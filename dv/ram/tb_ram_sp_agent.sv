// ============================================================================
// tb_ram_sp_agent.sv : random traffic and model for one mps_ram_sp
// ============================================================================

module tb_ram_sp_agent #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 64
) (
  input  logic    clk,
  input  longint  seed,
  input  int      cycles,
  output logic    done,
  output int      errors,
  output int      reads_checked
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0]  wdata;
  logic [WIDTH-1:0]  rdata;

  mps_ram_sp #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
  ) u_dut (
    .clk   (clk),
    .en    (en),
    .we    (we),
    .addr  (addr),
    .wdata (wdata),
    .rdata (rdata)
  );

  // --------------------------------------------------------------------------
  // Generator
  // --------------------------------------------------------------------------
  longint unsigned state;

  function automatic longint unsigned next_random();
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int b = 0; b < WIDTH; b += 64) begin
      longint unsigned chunk;
      chunk = next_random();
      for (int k = 0; k < 64 && b + k < WIDTH; k++) begin
        word[b+k] = chunk[k];
      end
    end
    return word;
  endfunction

  // --------------------------------------------------------------------------
  // Reference array
  // --------------------------------------------------------------------------
  logic [WIDTH-1:0] model [DEPTH];
  logic [WIDTH-1:0] expect_data;
  logic             expect_valid;

  initial begin
    done          = 1'b0;
    errors        = 0;
    reads_checked = 0;
    en            = 1'b0;
    we            = 1'b0;
    addr          = '0;
    wdata         = '0;
    expect_valid  = 1'b0;
    expect_data   = '0;
    state         = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) * 64'd1_000_003) ^ (longint'(WIDTH) << 32) ^ longint'(DEPTH);
    if (state == 0) begin
      state = 1;
    end

    // Fill every word once
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      en       = 1'b1;
      we       = 1'b1;
      addr     = ADDR_W'(a);
      wdata    = random_word();
      model[a] = wdata;
    end

    // Random reads and writes, rdata checked every cycle after the first read
    for (int c = 0; c < cycles; c++) begin
      longint unsigned pick;
      @(negedge clk);
      if (expect_valid) begin
        if (rdata !== expect_data) begin
          errors++;
          $error("ram_sp %0dx%0d cycle %0d: rdata %h, expected %h", WIDTH, DEPTH, c, rdata,
                 expect_data);
        end else if (en && !we) begin
          reads_checked++;
        end
      end
      pick  = next_random();
      en    = (pick[3:0] != 4'd0);
      we    = pick[4];
      addr  = ADDR_W'(longint'(pick[47:16]) % DEPTH);
      wdata = random_word();
      if (en && !we) begin
        expect_data  = model[addr];
        expect_valid = 1'b1;
      end
      if (en && we) begin
        model[addr] = wdata;
      end
    end

    @(negedge clk);
    en   = 1'b0;
    done = 1'b1;
  end

endmodule
