// ============================================================================
// fv_fill.sv : formal harness of fill at four ports
// ============================================================================

module fv_fill (
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic [3:0]           input_enable,
  input  logic [3:0]           output_enable,
  input  logic [3:0][3:0]      avail_in,
  input  logic [3:0][3:0][1:0] elig_in,
  input  logic [3:0][3:0][1:0] gif_in,
  input  logic [3:0][3:0]      blocked_in,
  input  logic                 chosen_valid,
  input  logic [3:0][1:0]      chosen_perm,
  input  logic [3:0]           credit_return,
  input  logic [3:0][3:0]      head_valid_in,
  input  logic [3:0][3:0][3:0] head_fanout_in,
  input  logic [3:0][3:0][15:0] head_ts_in,
  input  logic [15:0]          mc_age_threshold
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
  mps_port_if #(.NUM_PORTS(NUM_PORTS)) port_state [NUM_PORTS] ();
  mps_block_if  #(.NUM_PORTS(NUM_PORTS)) block ();

  assign cfg.input_enable     = input_enable;
  assign cfg.output_enable    = output_enable;
  assign cfg.class_weight     = '0;
  assign cfg.weight_mode      = WEIGHT_QUEUE_LENGTH;
  assign cfg.age_threshold    = '0;
  assign cfg.age_boost        = '0;
  assign cfg.mc_age_threshold = mc_age_threshold;
  assign cfg.pack_timeout     = '0;
  assign cfg.rnd_seed         = '0;
  assign cfg.search_seed      = '0;
  assign cfg.seed_load        = 1'b0;
  assign cfg.group_mask       = '0;

  // Availability is free, but like the ledger it changes only at the end of
  // phase 6. Its start value is free as well.
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]      avail_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][1:0] elig_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][1:0] gif_q;

  always_ff @(posedge clk) begin
    if (slot.phase == PHASE_EVENT) begin
      avail_q <= avail_in;
      elig_q  <= elig_in;
      gif_q   <= gif_in;
    end
  end

  // The blocked matrix is free too and changes only at the start of phase 6.
  // blocked_s holds the copy that the grants of phase 6 were computed under.
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] blocked_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] blocked_s;

  always_ff @(posedge clk) begin
    if (slot.phase == PHASE_BLOCK - 3'd1) begin
      blocked_q <= blocked_in;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (slot.phase == PHASE_EVENT)) begin
      blocked_s <= blocked_q;
    end
  end

  assign block.blocked = blocked_q;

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
    .ledger_elig (elig_q),
    .ledger_gif  (gif_q),
    .block  (block),
    .chosen (chosen),
    .issue  (issue),
    .grant  (grant),
    .mchead (mchead),
    .xsel   (xsel),
    .credit (credit),
    .stat   (stat),
    .port   (port_state)
  );

  // The head of every class is free, but changes only at the end of phase 6
  // like the buffer manager's fields. Its start value is free as well.
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]                head_valid_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] head_fanout_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][     TS_W-1:0] head_ts_q;

  always_ff @(posedge clk) begin
    if (slot.phase == PHASE_EVENT) begin
      head_valid_q  <= head_valid_in;
      head_fanout_q <= head_fanout_in;
      head_ts_q     <= head_ts_in;
    end
  end

  for (genvar h = 0; h < NUM_PORTS; h++) begin : g_mchead
    assign mchead[h].valid  = head_valid_q[h];
    assign mchead[h].fanout = head_fanout_q[h];
    assign mchead[h].ts     = head_ts_q[h];
  end

  grant_kind_e [NUM_PORTS-1:0]              grant_kind;
  logic        [NUM_PORTS-1:0][PORT_W-1:0]  grant_output;
  logic        [NUM_PORTS-1:0][CLASS_W-1:0] grant_class;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign credit[port].ret   = credit_return[port];
    assign grant_kind[port]   = grant[port].kind;
    assign grant_output[port] = grant[port].output_port;
    assign grant_class[port]  = grant[port].mc_class;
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
                      + OWED_W'((slot.phase == PHASE_EVENT) && u_fill.output_granted_q[port])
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
  // Ledger and computation that fill used
  // --------------------------------------------------------------------------
  logic [NUM_PORTS-1:0]             input_enable_s;
  logic [NUM_PORTS-1:0]             output_enable_s;
  logic [TS_W-1:0]                  mc_age_threshold_s;
  logic [NUM_PORTS-1:0][PORT_W-1:0] chosen_s;
  logic [NUM_PORTS-1:0][1:0]        grants_in_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_enable_s     <= '0;
      output_enable_s    <= '0;
      mc_age_threshold_s <= '0;
    end else if (slot.phase == PHASE_EVENT) begin
      input_enable_s     <= input_enable;
      output_enable_s    <= output_enable;
      mc_age_threshold_s <= mc_age_threshold;
    end
  end

  always_ff @(posedge clk) begin
    if (chosen_valid) begin
      chosen_s <= chosen_perm;
    end
  end

  // Grants of every kind counted per input from phase 7 to phase 6
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (!rst_n || (slot.phase == PHASE_EVENT)) begin
        grants_in_slot[i] <= '0;
      end else if ((grant_kind[i] != GRANT_NONE) && (grants_in_slot[i] != 2'd3)) begin
        grants_in_slot[i] <= grants_in_slot[i] + 2'd1;
      end
    end
  end

  // Released, reserving and reserved ports from the residuals of the
  // computation, and the chosen edges that the edge drop keeps
  logic [NUM_PORTS-1:0]             releasing;
  logic [NUM_PORTS-1:0]             reserving;
  logic [NUM_PORTS-1:0]             reserved;
  logic [NUM_PORTS-1:0]             credited;
  logic [NUM_PORTS-1:0]             chosen_open;
  logic [NUM_PORTS-1:0][PORT_W-1:0] chosen_source;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] eligible;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] head_blocked;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] grant_blocked;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] open_residual;
  logic [NUM_PORTS-1:0]                nominee_valid;

  always_comb begin
    reserved      = '0;
    chosen_source = '0;
    credited = issue.credit_nonzero;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        eligible[i][j]     = elig_q[i][j] > gif_q[i][j];
        head_blocked[i][j]  = blocked_s[j][u_fill.nominee_class_q[i]];
        grant_blocked[i][j] = blocked_s[j][grant_class[i]];
      end
      nominee_valid[i] = u_fill.nominated_q[i] && head_valid_q[i][u_fill.nominee_class_q[i]];
      open_residual[i] = u_fill.residual_q[i] & ~head_blocked[i];
      releasing[i] = input_enable_s[i] && u_fill.nominated_q[i] && (u_fill.residual_q[i] == '0);
      reserving[i] = u_fill.aged_q[i] && ((open_residual[i] & credited) != '0);
      if (reserving[i]) begin
        reserved = reserved | (open_residual[i] & credited);
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      chosen_open[i] = input_enable_s[i] && !releasing[i] && !reserving[i]
                    && output_enable_s[chosen_s[i]] && credited[chosen_s[i]]
                    && !reserved[chosen_s[i]] && avail_q[i][chosen_s[i]]
                    && eligible[i][chosen_s[i]];
      chosen_source[chosen_s[i]] = PORT_W'(i);
    end
  end

  // Ready heads of every class from the state held between computations, and
  // the classes before the nominated one in the order from p(i)
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] class_ready;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] passed_over;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic [NUM_PORTS-1:0] residual;
        residual = (head_valid_q[i][c] && !u_fill.u_mcast.loaded_q[i][c]) ? head_fanout_q[i][c]
                 : u_fill.u_mcast.held_residual_q[i][c];
        residual &= output_enable_s;
        class_ready[i][c] = 1'b0;
        if (input_enable_s[i] && head_valid_q[i][c]) begin
          class_ready[i][c] = (residual == '0);
          for (int j = 0; j < NUM_PORTS; j++) begin
            if (residual[j] && credited[j] && !blocked_s[j][c]) class_ready[i][c] = 1'b1;
          end
        end
      end
      passed_over[i] = '0;
      for (int n = 1; n < NUM_CLASSES; n++) begin
        for (int m = 0; m < n; m++) begin
          if (2'(u_fill.u_mcast.pointer_class_q[i] + 2'(n)) == u_fill.nominee_class_q[i]) begin
            passed_over[i][2'(u_fill.u_mcast.pointer_class_q[i] + 2'(m))] = 1'b1;
          end
        end
      end
    end
  end

  // Age of every head in the computation, T - ts or 65,535 while the held
  // age flag is set, and the pointer before the update of phase 5
  localparam logic [TS_W-1:0] AGE_MAX = '1;

  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][TS_W-1:0] elapsed;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][TS_W-1:0] head_age;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0]           old_ready;
  logic [NUM_PORTS-1:0][CLASS_W-1:0]               pointer_before;
  logic [NUM_PORTS-1:0]                            pointer_passes;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        elapsed[i][c]   = slot.slot - head_ts_q[i][c];
        head_age[i][c]  = u_fill.u_mcast.saturated_q[i][c] ? AGE_MAX : elapsed[i][c];
        old_ready[i][c] = class_ready[i][c] && (head_age[i][c] >= mc_age_threshold_s);
      end
      pointer_passes[i] = (grant_kind[i] == GRANT_RELEASE)
                       || ((grant_kind[i] == GRANT_MULTICAST) && u_fill.grant_free_q[i])
                       || (!u_fill.aged_q[i] && (grant_kind[i] != GRANT_MULTICAST));
    end
  end

  always_ff @(posedge clk) begin
    pointer_before <= u_fill.u_mcast.pointer_class_q;
  end

  // --------------------------------------------------------------------------
  // Order of the head ages at the nomination
  // --------------------------------------------------------------------------
  // older_q of an enabled input is a strict weak order when the nomination
  // reads it, so the oldest old ready head is unique after the tie-break.
  // The order task proves this, and the grant task, where the age registers
  // are cut points, assumes it.
  logic [NUM_PORTS-1:0] age_order;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      age_order[i] = 1'b1;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int d = 0; d < NUM_CLASSES; d++) begin
          if (u_fill.u_mcast.older_q[i][c][d] && u_fill.u_mcast.older_q[i][d][c]) begin
            age_order[i] = 1'b0;
          end
          for (int e = 0; e < NUM_CLASSES; e++) begin
            if (u_fill.u_mcast.older_q[i][c][d] && u_fill.u_mcast.older_q[i][d][e]
                && !u_fill.u_mcast.older_q[i][c][e]) begin
              age_order[i] = 1'b0;
            end
            if (!u_fill.u_mcast.older_q[i][c][d] && !u_fill.u_mcast.older_q[i][d][e]
                && u_fill.u_mcast.older_q[i][c][e]) begin
              age_order[i] = 1'b0;
            end
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n && !initial_cycle) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (u_fill.nominate_row_q[i] && u_fill.input_enable_q[i]) begin
`ifdef AGE_CUT
          assume (age_order[i]);
`elsif PROVE_ORDER
          assert (age_order[i]);
`endif
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
`ifdef PROVE_GRANTS
  always_comb begin
    if (rst_n && !initial_cycle) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        // One grant per input and slot, unicast, multicast or release
        assert (issue.grant_valid[i] == (grant_kind[i] == GRANT_UNICAST));
        if (slot.phase != PHASE_EVENT) begin
          assert (grant_kind[i] == GRANT_NONE);
        end
        assert (grants_in_slot[i] <= 2'd1);
        if ((slot.phase == PHASE_EVENT) && (grant_kind[i] != GRANT_NONE)) begin
          assert (grants_in_slot[i] == 2'd0);
        end

        // Unicast grant on an enabled, credited and nonempty edge
        if (grant_kind[i] == GRANT_UNICAST) begin
          assert (issue.grant_output[i] == grant_output[i]);
          assert (input_enable_s[i]);
          assert (output_enable_s[grant_output[i]]);
          assert (avail_q[i][grant_output[i]]);
          assert (eligible[i][grant_output[i]]);
          assert (issue.credit_nonzero[grant_output[i]]);
          assert (u_fill.output_granted_q[grant_output[i]]);
          assert (u_fill.output_source_q[grant_output[i]] == PORT_W'(i));
        end

        // Round grants only between freed ports
        if ((grant_kind[i] == GRANT_UNICAST) && (grant_output[i] != chosen_s[i])) begin
          assert (!chosen_open[i]);
          assert (!chosen_open[chosen_source[grant_output[i]]]);
          assert (!releasing[i] && !reserving[i]);
          assert (!reserved[grant_output[i]]);
        end

        // Multicast and release grants only for a valid head of the class
        // that they name, and the class is 0 on every other grant
        if ((grant_kind[i] == GRANT_MULTICAST) || (grant_kind[i] == GRANT_RELEASE)) begin
          assert (head_valid_q[i][grant_class[i]] && input_enable_s[i]);
          assert (nominee_valid[i] && (grant_class[i] == u_fill.nominee_class_q[i]));
        end else begin
          assert (grant_class[i] == '0);
        end
        if (grant_kind[i] == GRANT_RELEASE) begin
          assert (u_fill.residual_q[i] == '0);
        end

        // Nomination of a ready head whatever the ages
        if (slot.phase == 3'd1) begin
          assert (u_fill.nominated_q[i] == (class_ready[i] != '0));
          if (u_fill.nominated_q[i]) begin
            assert (class_ready[i][u_fill.nominee_class_q[i]]);
          end
        end

        // The pointer passes a head that leaves, or that is not aged and got
        // no grant, and stays on a partly served or aged head
        if ((slot.phase == PHASE_EVENT) && u_fill.round_valid_q) begin
          if (!u_fill.nominated_q[i]) begin
            assert (u_fill.u_mcast.pointer_class_q[i] == pointer_before[i]);
          end else begin
            assert (u_fill.u_mcast.pointer_class_q[i]
                    == CLASS_W'(u_fill.nominee_class_q[i] + CLASS_W'(pointer_passes[i])));
          end
        end

        // No output twice among the unicast grants
        for (int k = i + 1; k < NUM_PORTS; k++) begin
          assert (!((grant_kind[i] == GRANT_UNICAST) && (grant_kind[k] == GRANT_UNICAST)
                    && (grant_output[i] == grant_output[k])));
        end
      end

      for (int j = 0; j < NUM_PORTS; j++) begin
        // Every output takes at most one source
        if ((slot.phase == 3'd5) && u_fill.round_valid_q) begin
          assert ((u_fill.output_source_set[j] & (u_fill.output_source_set[j] - 4'd1)) == '0);
        end

        // No copy to an output that is blocked for the class of the grant
        if (u_fill.output_granted_q[j]
            && (grant_kind[u_fill.output_source_q[j]] == GRANT_MULTICAST)) begin
          assert (!grant_blocked[u_fill.output_source_q[j]][j]);
          assert (u_fill.residual_q[u_fill.output_source_q[j]][j]);
        end

        // Every copy and unicast grant takes an enabled output with credit
        if (u_fill.output_granted_q[j]) begin
          assert (slot.phase == PHASE_EVENT);
          assert (output_enable_s[j]);
          assert (issue.credit_nonzero[j]);
          assert (grant_kind[u_fill.output_source_q[j]] != GRANT_NONE);
          assert (grant_kind[u_fill.output_source_q[j]] != GRANT_RELEASE);
        end

        // Credits are conserved, so a counter stays within 0 to 64
        assert (OWED_W'(u_fill.credit_q[j]) + OWED_W'(u_fill.return_count_q[j]) + owed_q[j]
                == OWED_W'(EGR_FIFO_CELLS));
        assert (u_fill.credit_q[j] <= CREDIT_W'(EGR_FIFO_CELLS));

        // A full inactive output has no grant and no cell in flight
        if (u_fill.credit_full[j]) begin
          assert (!u_fill.output_granted_q[j]);
          assert (owed_q[j] == '0);
        end
      end

      // Selects in phase 0 only
      if (slot.phase != PHASE_SELECT) begin
        assert (xsel.valid == '0);
      end
    end
  end
`endif

`ifdef PROVE_AGE
  always_comb begin
    if (rst_n && !initial_cycle) begin
      // Copies of the slot count and the configuration
      assert (u_fill.stamp == slot.slot + TS_W'(slot.phase == 3'd7));
      assert (u_fill.mc_age_threshold_q == mc_age_threshold_s);
      assert (u_fill.input_enable_q == input_enable_s);

      for (int i = 0; i < NUM_PORTS; i++) begin
        // Old flags and age order read by the nomination
        if (u_fill.nominate_row_q[i] && u_fill.input_enable_q[i]) begin
          for (int c = 0; c < NUM_CLASSES; c++) begin
            assert (u_fill.u_mcast.old_q[i][c]
                    == (head_valid_q[i][c] && (head_age[i][c] >= mc_age_threshold_s)));
            for (int d = 0; d < NUM_CLASSES; d++) begin
              assert (u_fill.u_mcast.older_q[i][c][d] == (head_age[i][c] > head_age[i][d]));
            end
          end
        end

        // The nominated head is the oldest old ready head, equal ages taken
        // in the order from p(i), or without an old ready head the first
        // ready head from p(i)
        if (slot.phase == 3'd1) begin
          if (u_fill.nominated_q[i]) begin
            if (old_ready[i] != '0) begin
              assert (old_ready[i][u_fill.nominee_class_q[i]]);
              for (int c = 0; c < NUM_CLASSES; c++) begin
                if (old_ready[i][c]) begin
                  assert ((head_age[i][c] < head_age[i][u_fill.nominee_class_q[i]])
                          || ((head_age[i][c] == head_age[i][u_fill.nominee_class_q[i]])
                              && !passed_over[i][c]));
                end
              end
            end else begin
              assert ((class_ready[i] & passed_over[i]) == '0);
            end
          end
          // A valid head at an enabled input holds its age once it reaches 65,535
          for (int c = 0; c < NUM_CLASSES; c++) begin
            if (input_enable_s[i] && head_valid_q[i][c] && (elapsed[i][c] == AGE_MAX)) begin
              assert (u_fill.u_mcast.saturated_q[i][c]);
            end
          end
        end

        // The nominated head is aged when it is old and holds outputs
        if (slot.phase == 3'd2) begin
          assert (u_fill.aged_q[i] == (u_fill.nominated_q[i] && (u_fill.residual_q[i] != '0)
                  && (head_age[i][u_fill.nominee_class_q[i]] >= mc_age_threshold_s)));
        end
      end
    end
  end
`endif

  // --------------------------------------------------------------------------
  // Reachability
  // --------------------------------------------------------------------------
  always_comb begin
    if (rst_n && !initial_cycle) begin
      cover (&issue.grant_valid);
      cover ((issue.grant_valid != '0) && (issue.grant_valid != '1));
      cover (issue.grant_valid[0] && credit_return[issue.grant_output[0]]);
      cover (xsel.valid == 4'b1111);
      cover ((grant_kind[0] == GRANT_UNICAST) && (grant_output[0] != chosen_s[0]));
      cover ((grant_kind[1] == GRANT_MULTICAST) && grant[1].free
             && u_fill.output_granted_q[0] && (u_fill.output_source_q[0] == 2'd1)
             && u_fill.output_granted_q[2] && (u_fill.output_source_q[2] == 2'd1));
      cover (grant_kind[2] == GRANT_RELEASE);
      cover (u_fill.credit_full[1] && (u_fill.residual_q[0] != '0));
      cover ((reserved != '0) && (grant_kind[3] == GRANT_MULTICAST) && !grant[3].free);
      cover ((grant_kind[1] == GRANT_MULTICAST) && !grant[1].free
             && ((u_fill.residual_q[1] & grant_blocked[1]) != '0));
      cover ((slot.phase == PHASE_EVENT) && input_enable_s[2] && (head_valid_q[2] != '0)
             && !u_fill.nominated_q[2] && (grant_kind[2] == GRANT_UNICAST));
      cover ((grant_kind[3] == GRANT_MULTICAST) && (grant_class[3] == 2'd2)
             && head_valid_q[3][0] && (u_fill.u_mcast.held_residual_q[3][0] != '0));
      cover ((grant_kind[0] == GRANT_UNICAST) && (grant_output[0] != chosen_s[0])
             && avail_q[0][chosen_s[0]] && !eligible[0][chosen_s[0]]);
      cover ((slot.phase == 3'd1) && u_fill.nominated_q[1]
             && ((old_ready[1] & passed_over[1]) == '0) && ((class_ready[1] & passed_over[1]) != '0));
      cover ((slot.phase == PHASE_EVENT) && u_fill.aged_q[2] && (grant_kind[2] == GRANT_NONE));
    end
  end

endmodule
