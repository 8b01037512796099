// ============================================================================
// mps_grd.sv : greedy candidate from one request-grant round
// ============================================================================

module mps_grd #(
  parameter int NUM_PORTS = 16
) (
  input logic            clk,
  input logic            rst_n,
        mps_slot_if.unit slot,
        mps_snap_if.sel  snap,
        mps_match_if.src greedy
);
  import mps_pkg::*;

  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int LOW_LEVELS = (PORT_W + 1) / 2;
  localparam int NUM_NODES = NUM_PORTS >> LOW_LEVELS;

  localparam logic [PHASE_W-1:0] PHASE_RESULT = 3'd6;
  localparam logic [PHASE_W-1:0] PHASE_RESET = '0;

  typedef logic [NUM_PORTS-1:0][PORT_W-1:0] perm_t;
  typedef logic [NUM_PORTS-1:0][WEIGHT_W-1:0] row_t;

  typedef struct packed {
    logic [WEIGHT_W-1:0] weight;
    logic [PORT_W-1:0]   index;
  } node_t;

  typedef node_t [NUM_PORTS-1:0] leaves_t;
  typedef node_t [NUM_NODES-1:0] nodes_t;

  function automatic perm_t identity();
    for (int port = 0; port < NUM_PORTS; port++) begin
      identity[port] = PORT_W'(unsigned'(port));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Compare-and-select trees
  // --------------------------------------------------------------------------

  // The upper node wins only on a larger weight, so equal weights keep the
  // lower index
  function automatic node_t heavier(input node_t lower, input node_t upper);
    return (upper.weight > lower.weight) ? upper : lower;
  endfunction

  function automatic nodes_t lower_levels(input leaves_t leaves);
    leaves_t tree;
    tree = leaves;
    for (int level = 0; level < LOW_LEVELS; level++) begin
      for (int node = 0; node < (NUM_PORTS >> (level + 1)); node++) begin
        tree[node] = heavier(tree[2*node], tree[2*node+1]);
      end
    end
    for (int node = 0; node < NUM_NODES; node++) begin
      lower_levels[node] = tree[node];
    end
  endfunction

  function automatic node_t upper_levels(input nodes_t nodes);
    nodes_t tree;
    tree = nodes;
    for (int level = 0; level < PORT_W - LOW_LEVELS; level++) begin
      for (int node = 0; node < (NUM_NODES >> (level + 1)); node++) begin
        tree[node] = heavier(tree[2*node], tree[2*node+1]);
      end
    end
    return tree[0];
  endfunction

  // Exclusive prefix count in log2 N levels, so no add chain walks the ports
  function automatic perm_t ranks_of(input logic [NUM_PORTS-1:0] flags);
    perm_t prefix;
    prefix[0] = '0;
    for (int port = 1; port < NUM_PORTS; port++) begin
      prefix[port] = PORT_W'(flags[port-1]);
    end
    for (int level = 0; level < PORT_W; level++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (((port >> level) & 1) == 1) begin
          prefix[port] = prefix[port] + prefix[((port>>level)<<level)-1];
        end
      end
    end
    return prefix;
  endfunction

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------

  // The stages below load in every cycle without an enable. The snapshot
  // holds for the whole slot, so each stage holds values of snapshot k from
  // its own cycle of slot k onward, and only the result register is loaded
  // at a fixed phase.
  nodes_t [NUM_PORTS-1:0] request_part;
  nodes_t [NUM_PORTS-1:0] request_part_q;
  node_t  [NUM_PORTS-1:0] request;
  perm_t                  request_output_q;
  row_t                   request_weight_q;
  logic   [NUM_PORTS-1:0] request_valid;

  always_comb begin
    for (int input_port = 0; input_port < NUM_PORTS; input_port++) begin
      leaves_t leaves;
      for (int output_port = 0; output_port < NUM_PORTS; output_port++) begin
        leaves[output_port].weight = snap.weight[input_port][output_port];
        leaves[output_port].index  = PORT_W'(unsigned'(output_port));
      end
      request_part[input_port]  = lower_levels(leaves);
      request[input_port]       = upper_levels(request_part_q[input_port]);
      request_valid[input_port] = (request_weight_q[input_port] != '0);
    end
  end

  always_ff @(posedge clk) begin
    request_part_q <= request_part;
    for (int input_port = 0; input_port < NUM_PORTS; input_port++) begin
      request_output_q[input_port] <= request[input_port].index;
      request_weight_q[input_port] <= request[input_port].weight;
    end
  end

  // --------------------------------------------------------------------------
  // Grants
  // --------------------------------------------------------------------------

  // Leaf i of output j carries v(i) when input i requests j, so the grant
  // trees need no read of the snapshot
  nodes_t [NUM_PORTS-1:0] grant_part;
  nodes_t [NUM_PORTS-1:0] grant_part_q;
  node_t  [NUM_PORTS-1:0] grant;
  perm_t                  grant_input_q;
  logic   [NUM_PORTS-1:0] granted_q;

  always_comb begin
    for (int output_port = 0; output_port < NUM_PORTS; output_port++) begin
      leaves_t leaves;
      for (int input_port = 0; input_port < NUM_PORTS; input_port++) begin
        leaves[input_port].index = PORT_W'(unsigned'(input_port));
        if (request_valid[input_port]
            && request_output_q[input_port] == PORT_W'(unsigned'(output_port))) begin
          leaves[input_port].weight = request_weight_q[input_port];
        end else begin
          leaves[input_port].weight = '0;
        end
      end
      grant_part[output_port] = lower_levels(leaves);
      grant[output_port]      = upper_levels(grant_part_q[output_port]);
    end
  end

  always_ff @(posedge clk) begin
    grant_part_q <= grant_part;
    for (int output_port = 0; output_port < NUM_PORTS; output_port++) begin
      grant_input_q[output_port] <= grant[output_port].index;
      granted_q[output_port]     <= (grant[output_port].weight != '0);
    end
  end

  // --------------------------------------------------------------------------
  // Matched inputs and completion ranks
  // --------------------------------------------------------------------------

  // Input i is matched when the output it requests grants it
  logic  [NUM_PORTS-1:0] matched;
  logic  [NUM_PORTS-1:0] matched_q;
  logic  [NUM_PORTS-1:0] free_output_q;
  perm_t                 input_rank_q;
  perm_t                 output_rank_q;

  always_comb begin
    for (int input_port = 0; input_port < NUM_PORTS; input_port++) begin
      matched[input_port] = granted_q[request_output_q[input_port]]
                          && grant_input_q[request_output_q[input_port]]
                             == PORT_W'(unsigned'(input_port));
    end
  end

  // The input ranks follow a cycle after the matched flags, which keeps the
  // winner multiplexer and the prefix adds in separate cycles
  always_ff @(posedge clk) begin
    matched_q     <= matched;
    free_output_q <= ~granted_q;
    output_rank_q <= ranks_of(~granted_q);
    input_rank_q  <= ranks_of(~matched_q);
  end

  // --------------------------------------------------------------------------
  // Completion and result
  // --------------------------------------------------------------------------

  // The unmatched input of rank r takes the free output of rank r. Free
  // outputs have distinct ranks, so at most one compare hits per input.
  perm_t completion;
  perm_t greedy_d;

  always_comb begin
    for (int input_port = 0; input_port < NUM_PORTS; input_port++) begin
      completion[input_port] = '0;
      for (int output_port = 0; output_port < NUM_PORTS; output_port++) begin
        if (free_output_q[output_port]
            && output_rank_q[output_port] == input_rank_q[input_port]) begin
          completion[input_port] = completion[input_port] | PORT_W'(unsigned'(output_port));
        end
      end
      greedy_d[input_port] = matched_q[input_port] ? request_output_q[input_port]
                                                   : completion[input_port];
    end
  end

  // The result strobe is decoded from the next phase into a flop of this
  // unit, which equals (slot.phase == PHASE_RESULT) in every cycle once both
  // have restarted with the shared reset. It is kept, or synthesis would join
  // it with the other units' copies.
  logic [PHASE_W-1:0] phase_next;
  (* keep *)
  logic               result_load_q;

  assign phase_next = slot.phase + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_load_q <= (PHASE_RESET == PHASE_RESULT);
    end else begin
      result_load_q <= (phase_next == PHASE_RESULT);
    end
  end

  // G(0) is the identity, which is also the reset value
  perm_t greedy_q;
  logic  greedy_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      greedy_q       <= identity();
      greedy_valid_q <= 1'b0;
    end else begin
      greedy_valid_q <= result_load_q;
      if (result_load_q) begin
        greedy_q <= greedy_d;
      end
    end
  end

  assign greedy.valid = greedy_valid_q;
  assign greedy.perm  = greedy_q;

endmodule
