// ============================================================================
// fv_fill.sv : formal harness of fill at four ports
// ============================================================================

module fv_fill (
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic [3:0]           input_enable,
  input  logic [3:0]           output_enable,
  input  logic [3:0][3:0]      avail_in,
  input  logic                 chosen_valid,
  input  logic [3:0][1:0]      chosen_perm,
  input  logic [3:0]           credit_return
);
  import mps_pkg::*;

  localparam int NUM_PORTS = 4;
  localparam int PORT_W    = 2;
  localparam int OWED_W    = 8;

  // --------------------------------------------------------------------------
  // Reset and slot timer
  // --------------------------------------------------------------------------
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
  end

  always_comb begin
    if (initial_cycle) begin
      assume (!rst_n);
    end
  end

  mps_slot_if slot ();

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot.phase <= '0;
      slot.slot  <= '0;
    end else begin
      slot.phase <= slot.phase + 3'd1;
      if (slot.phase == 3'd7) begin
        slot.slot <= slot.slot + 16'd1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Design and free inputs
  // --------------------------------------------------------------------------
  mps_cfg_if    #(.NUM_PORTS(NUM_PORTS)) cfg ();
  mps_snap_if   #(.NUM_PORTS(NUM_PORTS)) snap ();
  mps_match_if  #(.NUM_PORTS(NUM_PORTS)) chosen ();
  mps_issue_if  #(.NUM_PORTS(NUM_PORTS)) issue ();
  mps_grant_if  #(.NUM_PORTS(NUM_PORTS)) grant  [NUM_PORTS] ();
  mps_xsel_if   #(.NUM_PORTS(NUM_PORTS)) xsel ();
  mps_credit_if                          credit [NUM_PORTS] ();
  mps_mchead_if #(.NUM_PORTS(NUM_PORTS)) mchead [NUM_PORTS] ();
  mps_stat_if                            stat   [NUM_PORTS] ();

  assign cfg.input_enable     = input_enable;
  assign cfg.output_enable    = output_enable;
  assign cfg.class_weight     = '0;
  assign cfg.weight_mode      = WEIGHT_QUEUE_LENGTH;
  assign cfg.age_threshold    = '0;
  assign cfg.age_boost        = '0;
  assign cfg.mc_age_threshold = '0;
  assign cfg.pack_timeout     = '0;
  assign cfg.rnd_seed         = '0;
  assign cfg.search_seed      = '0;
  assign cfg.seed_load        = 1'b0;

  // Availability is free, but like the ledger it changes only at the end of
  // phase 6. Its start value is free as well.
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] avail_q;

  always_ff @(posedge clk) begin
    if (slot.phase == PHASE_EVENT) begin
      avail_q <= avail_in;
    end
  end

  assign snap.weight        = '0;
  assign snap.avail_nonzero = avail_q;
  assign chosen.valid       = chosen_valid;
  assign chosen.perm        = chosen_perm;

  mps_fill #(
    .NUM_PORTS (NUM_PORTS)
  ) u_fill (
    .clk    (clk),
    .rst_n  (rst_n),
    .slot   (slot),
    .cfg    (cfg),
    .snap   (snap),
    .chosen (chosen),
    .issue  (issue),
    .grant  (grant),
    .mchead (mchead),
    .xsel   (xsel),
    .credit (credit),
    .stat   (stat)
  );

  // No multicast heads in this harness
  for (genvar h = 0; h < NUM_PORTS; h++) begin : g_mchead
    assign mchead[h].cur_valid   = 1'b0;
    assign mchead[h].cur_class   = '0;
    assign mchead[h].cur_fanout  = '0;
    assign mchead[h].cur_ts      = '0;
    assign mchead[h].next_valid  = 1'b0;
    assign mchead[h].next_class  = '0;
    assign mchead[h].next_fanout = '0;
    assign mchead[h].next_ts     = '0;
  end

  grant_kind_e [NUM_PORTS-1:0]      grant_kind;
  logic        [NUM_PORTS-1:0][1:0] grant_output;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign credit[port].ret   = credit_return[port];
    assign grant_kind[port]   = grant[port].kind;
    assign grant_output[port] = grant[port].output_port;
  end

  // --------------------------------------------------------------------------
  // Legal behavior of the selector and the egresses
  // --------------------------------------------------------------------------
  function automatic logic is_permutation(input logic [NUM_PORTS-1:0][PORT_W-1:0] value);
    logic [NUM_PORTS-1:0] hit;
    hit = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      hit[value[port]] = 1'b1;
    end
    return &hit;
  endfunction

  // An egress returns only credits of cells granted to it before
  logic [NUM_PORTS-1:0][OWED_W-1:0] owed_q;

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!rst_n) begin
        owed_q[port] <= '0;
      end else begin
        owed_q[port] <= owed_q[port]
                      + OWED_W'((slot.phase == PHASE_EVENT) && issue.grant_valid[0]
                                && (issue.grant_output[0] == PORT_W'(port)))
                      + OWED_W'((slot.phase == PHASE_EVENT) && issue.grant_valid[1]
                                && (issue.grant_output[1] == PORT_W'(port)))
                      + OWED_W'((slot.phase == PHASE_EVENT) && issue.grant_valid[2]
                                && (issue.grant_output[2] == PORT_W'(port)))
                      + OWED_W'((slot.phase == PHASE_EVENT) && issue.grant_valid[3]
                                && (issue.grant_output[3] == PORT_W'(port)))
                      - OWED_W'(credit_return[port]);
      end
    end
  end

  always_comb begin
    if (chosen_valid) begin
      assume (slot.phase == 3'd4);
      assume (is_permutation(chosen_perm));
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (credit_return[port]) begin
        assume (owed_q[port] != '0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Ledger that fill used
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0] input_enable_s;
  logic [NUM_PORTS-1:0] output_enable_s;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_enable_s  <= '0;
      output_enable_s <= '0;
    end else if (slot.phase == PHASE_EVENT) begin
      input_enable_s  <= input_enable;
      output_enable_s <= output_enable;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    if (rst_n && !initial_cycle) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        // Grant kind and phase
        assert ((grant_kind[i] == GRANT_NONE) || (grant_kind[i] == GRANT_UNICAST));
        assert (issue.grant_valid[i] == (grant_kind[i] != GRANT_NONE));
        if (slot.phase != PHASE_EVENT) begin
          assert (grant_kind[i] == GRANT_NONE);
        end

        // Enabled, credited and nonempty edge under the ledger
        if (grant_kind[i] != GRANT_NONE) begin
          assert (issue.grant_output[i] == grant_output[i]);
          assert (input_enable_s[i]);
          assert (output_enable_s[grant_output[i]]);
          assert (avail_q[i][grant_output[i]]);
          assert (issue.credit_nonzero[grant_output[i]]);
        end

        // No output twice
        for (int k = i + 1; k < NUM_PORTS; k++) begin
          assert (!((grant_kind[i] != GRANT_NONE) && (grant_kind[k] != GRANT_NONE)
                    && (grant_output[i] == grant_output[k])));
        end
      end

      // Credits are conserved, so a counter stays within 0 to 64
      for (int j = 0; j < NUM_PORTS; j++) begin
        assert (OWED_W'(u_fill.credit_q[j]) + OWED_W'(u_fill.return_count_q[j]) + owed_q[j]
                == OWED_W'(EGR_FIFO_CELLS));
        assert (u_fill.credit_q[j] <= CREDIT_W'(EGR_FIFO_CELLS));
      end

      // Selects in phase 0 only
      if (slot.phase != PHASE_SELECT) begin
        assert (xsel.valid == '0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reachability
  // --------------------------------------------------------------------------
  always_comb begin
    if (rst_n && !initial_cycle) begin
      cover (&issue.grant_valid);
      cover ((issue.grant_valid != '0) && (issue.grant_valid != '1));
      cover (issue.grant_valid[0] && credit_return[issue.grant_output[0]]);
      cover (xsel.valid == 4'b1111);
    end
  end

endmodule
