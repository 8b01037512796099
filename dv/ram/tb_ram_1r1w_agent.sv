// ============================================================================
// tb_ram_1r1w_agent.sv : random traffic and model for one mps_ram_1r1w
// ============================================================================

module tb_ram_1r1w_agent #(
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

  logic              wen;
  logic [ADDR_W-1:0] waddr;
  logic [WIDTH-1:0]  wdata;
  logic              ren;
  logic [ADDR_W-1:0] raddr;
  logic [WIDTH-1:0]  rdata;

  mps_ram_1r1w #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
  ) u_dut (
    .clk   (clk),
    .wen   (wen),
    .waddr (waddr),
    .wdata (wdata),
    .ren   (ren),
    .raddr (raddr),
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
  int               collisions;

  initial begin
    done          = 1'b0;
    errors        = 0;
    reads_checked = 0;
    collisions    = 0;
    wen           = 1'b0;
    ren           = 1'b0;
    waddr         = '0;
    raddr         = '0;
    wdata         = '0;
    expect_valid  = 1'b0;
    expect_data   = '0;
    state         = 64'hD1B5_4A32_D192_ED03 ^ (longint'(seed) * 64'd1_000_003) ^ (longint'(WIDTH) << 32) ^ longint'(DEPTH);
    if (state == 0) begin
      state = 1;
    end

    // Fill every word once
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      wen      = 1'b1;
      waddr    = ADDR_W'(a);
      wdata    = random_word();
      model[a] = wdata;
    end

    // Random traffic with frequent read and write of one word in one cycle,
    // which must return the old word
    for (int c = 0; c < cycles; c++) begin
      longint unsigned pick;
      @(negedge clk);
      if (expect_valid) begin
        if (rdata !== expect_data) begin
          errors++;
          $error("ram_1r1w %0dx%0d cycle %0d: rdata %h, expected %h", WIDTH, DEPTH, c, rdata,
                 expect_data);
        end else begin
          reads_checked++;
        end
      end
      pick  = next_random();
      wen   = pick[0] || pick[1];
      ren   = pick[2] || pick[3];
      waddr = ADDR_W'(longint'(pick[39:8]) % DEPTH);
      raddr = (pick[7:5] == 3'd0) ? waddr : ADDR_W'(longint'(pick[63:40]) % DEPTH);
      wdata = random_word();
      if (wen && ren && waddr == raddr) begin
        collisions++;
      end
      expect_valid = ren;
      if (ren) begin
        expect_data = model[raddr];
      end
      if (wen) begin
        model[waddr] = wdata;
      end
    end

    @(negedge clk);
    wen  = 1'b0;
    ren  = 1'b0;
    done = 1'b1;
    if (collisions == 0) begin
      errors++;
      $error("ram_1r1w %0dx%0d: no read-write collision was generated", WIDTH, DEPTH);
    end
  end

endmodule
