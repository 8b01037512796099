// ============================================================================
// mps_csr_mark.sv : congestion marking registers
// ============================================================================

module mps_csr_mark
  import mps_pkg::*;
(
  input logic        clk,
  input logic        rst_n,
  input logic [15:0] paddr,
  input logic [31:0] pwdata,
  input logic [ 3:0] pstrb,
  input logic        write_access,

  // Configuration fields
  output logic [NUM_CLASSES-1:0]                   mark_enable,
  output logic [MARK_LFSR_W-1:0]                   mark_seed,
  output logic [NUM_CLASSES-1:0][MARK_DEPTH_W-1:0] queue_min,
  output logic [NUM_CLASSES-1:0][MARK_DEPTH_W-1:0] queue_max,
  output logic [NUM_CLASSES-1:0][MARK_SLOPE_W-1:0] queue_slope,
  output logic [NUM_CLASSES-1:0][MARK_DEPTH_W-1:0] class_min,
  output logic [NUM_CLASSES-1:0][MARK_DEPTH_W-1:0] class_max,
  output logic [NUM_CLASSES-1:0][MARK_SLOPE_W-1:0] class_slope,

  // Read decode of the current address
  output logic        config_hit,
  output logic [31:0] config_data
);

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam int DATA_W = 32;
  localparam int MAX_LSB = 16;

  localparam logic [15:0] ADDR_MARK_ENABLE = 16'h00A0;
  localparam logic [15:0] ADDR_MARK_SEED = 16'h00A4;
  localparam logic [9:0] CLASS_BASE_ROW = 10'h003;

  localparam logic [1:0] WORD_QUEUE_LIMITS = 2'd0;
  localparam logic [1:0] WORD_QUEUE_SLOPE = 2'd1;
  localparam logic [1:0] WORD_CLASS_LIMITS = 2'd2;
  localparam logic [1:0] WORD_CLASS_SLOPE = 2'd3;

  localparam logic [MARK_DEPTH_W-1:0] QUEUE_MIN_RESET = 11'd16;
  localparam logic [MARK_DEPTH_W-1:0] QUEUE_MAX_RESET = 11'd64;
  localparam logic [MARK_SLOPE_W-1:0] QUEUE_SLOPE_RESET = 16'h0555;
  localparam logic [MARK_DEPTH_W-1:0] CLASS_MIN_RESET = 11'd64;
  localparam logic [MARK_DEPTH_W-1:0] CLASS_MAX_RESET = 11'd256;
  localparam logic [MARK_SLOPE_W-1:0] CLASS_SLOPE_RESET = 16'h0155;

  logic       aligned;
  logic       class_hit;
  logic [1:0] class_index;
  logic [1:0] class_word;

  assign aligned     = (paddr[1:0] == 2'b00);
  assign class_hit   = aligned && (paddr[15:6] == CLASS_BASE_ROW);
  assign class_index = paddr[5:4];
  assign class_word  = paddr[3:2];

  function automatic logic write_to(input logic [15:0] address);
    return write_access && (paddr == address);
  endfunction

  // Write data and strobes come in as arguments, so that a continuous
  // assignment that calls this follows them in simulation too
  function automatic logic [DATA_W-1:0] merge_bytes(
    input logic [DATA_W-1:0] current, input logic [DATA_W-1:0] data, input logic [3:0] strobe);
    logic [DATA_W-1:0] merged;
    for (int b = 0; b < DATA_W / 8; b++) begin
      merged[8*b+:8] = strobe[b] ? data[8*b+:8] : current[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic [DATA_W-1:0] limits_word(input logic [MARK_DEPTH_W-1:0] minimum,
                                                    input logic [MARK_DEPTH_W-1:0] maximum);
    logic [DATA_W-1:0] word;
    word                        = '0;
    word[MARK_DEPTH_W-1:0]      = minimum;
    word[MAX_LSB+:MARK_DEPTH_W] = maximum;
    return word;
  endfunction

  // One MIN or MAX field, from its two bytes of the write
  function automatic logic [MARK_DEPTH_W-1:0] merge_depth(input logic [MARK_DEPTH_W-1:0] current,
                                                          input logic [MARK_DEPTH_W-1:0] data,
                                                          input logic [1:0] strobe);
    return {
      strobe[1] ? data[MARK_DEPTH_W-1:8] : current[MARK_DEPTH_W-1:8],
      strobe[0] ? data[7:0] : current[7:0]
    };
  endfunction

  // --------------------------------------------------------------------------
  // Enable and seed
  // --------------------------------------------------------------------------
  logic [NUM_CLASSES-1:0] mark_enable_q;
  logic [MARK_LFSR_W-1:0] mark_seed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_enable_q <= '0;
      mark_seed_q   <= MARK_SEED_RESET;
    end else begin
      if (write_to(ADDR_MARK_ENABLE)) begin
        mark_enable_q <= NUM_CLASSES'(merge_bytes(DATA_W'(mark_enable_q), pwdata, pstrb));
      end
      if (write_to(ADDR_MARK_SEED)) begin
        mark_seed_q <= MARK_LFSR_W'(merge_bytes(DATA_W'(mark_seed_q), pwdata, pstrb));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Limits and slopes of each class
  // --------------------------------------------------------------------------
  logic [NUM_CLASSES-1:0][MARK_DEPTH_W-1:0] queue_min_q;
  logic [NUM_CLASSES-1:0][MARK_DEPTH_W-1:0] queue_max_q;
  logic [NUM_CLASSES-1:0][MARK_SLOPE_W-1:0] queue_slope_q;
  logic [NUM_CLASSES-1:0][MARK_DEPTH_W-1:0] class_min_q;
  logic [NUM_CLASSES-1:0][MARK_DEPTH_W-1:0] class_max_q;
  logic [NUM_CLASSES-1:0][MARK_SLOPE_W-1:0] class_slope_q;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    logic                      class_write;
    logic [2*MARK_DEPTH_W-1:0] queue_limits;
    logic [2*MARK_DEPTH_W-1:0] class_limits;

    assign class_write = write_access && class_hit && (class_index == 2'(c));
    assign queue_limits = {
      merge_depth(queue_max_q[c], pwdata[MAX_LSB+:MARK_DEPTH_W], pstrb[3:2]),
      merge_depth(queue_min_q[c], pwdata[MARK_DEPTH_W-1:0], pstrb[1:0])
    };
    assign class_limits = {
      merge_depth(class_max_q[c], pwdata[MAX_LSB+:MARK_DEPTH_W], pstrb[3:2]),
      merge_depth(class_min_q[c], pwdata[MARK_DEPTH_W-1:0], pstrb[1:0])
    };

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        queue_min_q[c]   <= QUEUE_MIN_RESET;
        queue_max_q[c]   <= QUEUE_MAX_RESET;
        queue_slope_q[c] <= QUEUE_SLOPE_RESET;
        class_min_q[c]   <= CLASS_MIN_RESET;
        class_max_q[c]   <= CLASS_MAX_RESET;
        class_slope_q[c] <= CLASS_SLOPE_RESET;
      end else if (class_write) begin
        case (class_word)
          WORD_QUEUE_LIMITS: begin
            {queue_max_q[c], queue_min_q[c]} <= queue_limits;
          end
          WORD_QUEUE_SLOPE: begin
            queue_slope_q[c] <=
              MARK_SLOPE_W'(merge_bytes(DATA_W'(queue_slope_q[c]), pwdata, pstrb));
          end
          WORD_CLASS_LIMITS: begin
            {class_max_q[c], class_min_q[c]} <= class_limits;
          end
          WORD_CLASS_SLOPE: begin
            class_slope_q[c] <=
              MARK_SLOPE_W'(merge_bytes(DATA_W'(class_slope_q[c]), pwdata, pstrb));
          end
        endcase
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  always_comb begin
    config_hit  = 1'b1;
    config_data = '0;
    if (class_hit) begin
      case (class_word)
        WORD_QUEUE_LIMITS:
        config_data = limits_word(queue_min_q[class_index], queue_max_q[class_index]);
        WORD_QUEUE_SLOPE: config_data = DATA_W'(queue_slope_q[class_index]);
        WORD_CLASS_LIMITS:
        config_data = limits_word(class_min_q[class_index], class_max_q[class_index]);
        WORD_CLASS_SLOPE: config_data = DATA_W'(class_slope_q[class_index]);
      endcase
    end else begin
      case (paddr)
        ADDR_MARK_ENABLE: config_data = DATA_W'(mark_enable_q);
        ADDR_MARK_SEED:   config_data = DATA_W'(mark_seed_q);
        default:          config_hit = 1'b0;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Configuration outputs
  // --------------------------------------------------------------------------
  assign mark_enable = mark_enable_q;
  assign mark_seed   = mark_seed_q;
  assign queue_min   = queue_min_q;
  assign queue_max   = queue_max_q;
  assign queue_slope = queue_slope_q;
  assign class_min   = class_min_q;
  assign class_max   = class_max_q;
  assign class_slope = class_slope_q;

endmodule
