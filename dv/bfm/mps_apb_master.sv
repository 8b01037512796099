// ============================================================================
// mps_apb_master.sv : APB4 requester with protocol checks
// ============================================================================

module mps_apb_master #(
  parameter int ADDR_W      = 16,
  parameter int MAX_WAIT    = 1000,
  parameter int SETTLE      = 1
) (
  input  logic              clk,
  input  logic              rst_n,
  output logic              psel,
  output logic              penable,
  output logic              pwrite,
  output logic [ADDR_W-1:0] paddr,
  output logic [31:0]       pwdata,
  output logic [3:0]        pstrb,
  output logic [2:0]        pprot,
  input  logic [31:0]       prdata,
  input  logic              pready,
  input  logic              pslverr
);

  int unsigned errors;
  int unsigned accesses;
  int unsigned reset_high_edges;
  bit          owned;

  initial begin
    owned            = 1'b0;
    errors           = 0;
    accesses         = 0;
    reset_high_edges = 0;
    psel             = 1'b0;
    penable          = 1'b0;
    pwrite           = 1'b0;
    paddr            = '0;
    pwdata           = '0;
    pstrb            = '0;
    pprot            = '0;
  end

  // Edges since rst_n was last seen low, saturating
  always @(posedge clk) begin
    if (!rst_n) reset_high_edges <= 0;
    else if (reset_high_edges < 1000) reset_high_edges <= reset_high_edges + 1;

    // No access completes before the fourth edge with rst_n high
    if (psel && penable && pready && (!rst_n || reset_high_edges < 3)) begin
      errors++;
      $error("apb: pready high in reset at %h", paddr);
    end
    if (psel && penable && !pready && reset_high_edges >= 3) begin
      errors++;
      $error("apb: wait state after reset at %h", paddr);
    end
    if (psel && penable && $isunknown(pready)) begin
      errors++;
      $error("apb: pready unknown");
    end
  end

  // --------------------------------------------------------------------------
  // Access
  // --------------------------------------------------------------------------
  // Requests change at the falling edge and responses are read SETTLE time
  // units after it, which keeps the task clear of races with the design's
  // updates at the rising edge.
  task automatic access(input bit write, input logic [ADDR_W-1:0] address,
                        input logic [31:0] wdata, input logic [3:0] strobe,
                        output logic [31:0] rdata, output bit error);
    int unsigned waits;
    logic        ready;
    logic        slverr;
    // Processes that run side by side take turns, one access each
    while (owned) @(posedge clk);
    owned = 1'b1;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = write ? wdata : 32'h0;
    pstrb   = write ? strobe : 4'h0;
    // The block ignores pprot, so it varies with the address
    pprot   = address[4:2];
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    do begin
      #(SETTLE);
      ready  = pready;
      rdata  = prdata;
      slverr = pslverr;
      @(negedge clk);
      if (ready !== 1'b1) begin
        waits++;
        if (waits > MAX_WAIT) begin
          errors++;
          $fatal(1, "TEST FAILED apb: no pready after %0d cycles at %h", waits, address);
        end
      end
    end while (ready !== 1'b1);
    psel    = 1'b0;
    penable = 1'b0;
    error   = (slverr === 1'b1);
    if ($isunknown(slverr) || (!write && $isunknown(rdata))) begin
      errors++;
      $error("apb: unknown prdata or pslverr at %h", address);
    end
    accesses++;
    owned = 1'b0;
  endtask

  task automatic write(input logic [ADDR_W-1:0] address, input logic [31:0] wdata,
                       output bit error);
    logic [31:0] unused;
    access(1'b1, address, wdata, 4'hF, unused, error);
  endtask

  task automatic read(input logic [ADDR_W-1:0] address, output logic [31:0] rdata,
                      output bit error);
    access(1'b0, address, 32'h0, 4'h0, rdata, error);
  endtask

endmodule
