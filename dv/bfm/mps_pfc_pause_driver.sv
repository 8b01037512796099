// ============================================================================
// mps_pfc_pause_driver.sv : per-class pause levels of the output MACs
// ============================================================================

module mps_pfc_pause_driver
  import mps_bfm_pkg::*;
#(
  parameter int NUM_PORTS = 16
) (
  input  logic                      clk,
  output logic [NUM_PORTS-1:0][3:0] pause
);

  typedef struct {
    longint     at;
    logic [3:0] level;
  } change_t;

  change_t     changes[NUM_PORTS][$];
  longint      cycle;
  longint      rises[NUM_PORTS][4];

  // Random toggling
  int unsigned          toggle_permille;
  int unsigned          toggle_min;
  int unsigned          toggle_max;
  logic [NUM_PORTS-1:0] toggle_outputs;
  logic [3:0]           toggle_classes;
  longint               toggle_from;
  longint               toggle_until;
  int unsigned          random_state[NUM_PORTS];
  longint               next_toggle[NUM_PORTS];

  // Classes set by a directed case, kept through schedules and release_all
  logic [NUM_PORTS-1:0][3:0] forced;
  logic [NUM_PORTS-1:0][3:0] forced_level;
  logic [NUM_PORTS-1:0][3:0] forced_ending;

  function automatic int unsigned next_random(input int port);
    random_state[port] = random_step(random_state[port]);
    return random_state[port];
  endfunction

  initial begin
    pause           = '0;
    cycle           = 0;
    toggle_permille = 0;
    toggle_min      = 1;
    toggle_max      = 1;
    toggle_outputs  = '0;
    toggle_classes  = '0;
    toggle_from     = 0;
    toggle_until    = 0;
    forced          = '0;
    forced_level    = '0;
    forced_ending   = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      random_state[p] = random_seed(1, 4000 + p);
      next_toggle[p]  = 0;
      for (int c = 0; c < 4; c++) rises[p][c] = 0;
    end
  end

  // Level of every class of an output from the given cycle on
  function automatic void schedule(input int port, input longint at, input logic [3:0] level);
    change_t change;
    int      k;
    change.at    = at;
    change.level = level;
    k = changes[port].size();
    while (k > 0 && changes[port][k-1].at > at) k--;
    changes[port].insert(k, change);
  endfunction

  function automatic logic [3:0] level_at(input int port, input longint at);
    logic [3:0] level;
    level = pause[port];
    foreach (changes[port][i]) if (changes[port][i].at <= at) level = changes[port][i].level;
    return level;
  endfunction

  // One class raised for a number of cycles; a length of 0 leaves it raised.
  // Later changes of the output keep this class as the window sets it.
  function automatic void window(input int port, input int unsigned cls, input longint at,
                                 input longint length);
    logic [3:0] level;
    level = level_at(port, at);
    level[cls] = 1'b1;
    schedule(port, at, level);
    foreach (changes[port][i]) begin
      if (changes[port][i].at > at && (length == 0 || changes[port][i].at < at + length))
        changes[port][i].level[cls] = 1'b1;
    end
    if (length != 0) begin
      level = level_at(port, at + length);
      level[cls] = 1'b0;
      schedule(port, at + length, level);
    end
  endfunction

  // Each class of the mask flips with the given chance per cycle, and an
  // output stays at least toggle_min and at most toggle_max cycles between
  // changes. Every toggled class is low again from toggle_until on.
  function automatic void configure_toggle(input int unsigned permille, input int unsigned shortest,
                                           input int unsigned longest,
                                           input logic [NUM_PORTS-1:0] outputs,
                                           input logic [3:0] classes, input longint from,
                                           input longint stop, input int unsigned seed);
    toggle_permille = permille;
    toggle_min      = (shortest == 0) ? 1 : shortest;
    toggle_max      = (longest < toggle_min) ? toggle_min : longest;
    toggle_outputs  = outputs;
    toggle_classes  = classes;
    toggle_from     = from;
    toggle_until    = stop;
    for (int p = 0; p < NUM_PORTS; p++) begin
      random_state[p] = random_seed(seed, 4000 + p);
      next_toggle[p]  = from;
    end
  endfunction

  // Level of one class from the next edge on, until free_class drops it at
  // the next edge and hands the class back to the schedule
  function automatic void force_class(input int port, input int unsigned cls, input logic value);
    forced[port][cls]        = 1'b1;
    forced_level[port][cls]  = value;
    forced_ending[port][cls] = 1'b0;
  endfunction

  function automatic void free_class(input int port, input int unsigned cls);
    forced_level[port][cls]  = 1'b0;
    forced_ending[port][cls] = 1'b1;
  endfunction

  function automatic void release_all();
    toggle_permille = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      changes[p].delete();
      schedule(p, cycle + 1, '0);
    end
  endfunction

  always @(posedge clk) begin
    logic [NUM_PORTS-1:0][3:0] level;
    cycle++;
    level = pause;
    for (int p = 0; p < NUM_PORTS; p++) begin
      while (changes[p].size() != 0 && changes[p][0].at <= cycle) level[p] = changes[p].pop_front().level;

      if (toggle_permille != 0 && toggle_outputs[p] && cycle >= toggle_from) begin
        if (cycle >= toggle_until) begin
          level[p] &= ~toggle_classes;
        end else if (cycle >= next_toggle[p]) begin
          for (int c = 0; c < 4; c++) begin
            if (toggle_classes[c] && (next_random(p) % 1000) < toggle_permille)
              level[p][c] = !level[p][c];
          end
          if (level[p] != pause[p])
            next_toggle[p] = cycle + toggle_min + next_random(p) % (toggle_max - toggle_min + 1);
        end
      end

      level[p] = (level[p] & ~forced[p]) | (forced_level[p] & forced[p]);
      forced[p] &= ~forced_ending[p];
      forced_ending[p] = '0;
      for (int c = 0; c < 4; c++) if (level[p][c] && !pause[p][c]) rises[p][c]++;
    end
    pause <= level;
  end

endmodule
