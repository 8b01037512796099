===============================
Mariposite-IQS Verification
===============================

1. Reference Model
==================

The reference model (``model/mps_model.py``) is one transaction-level model of
the whole block, written from the Mariposite-IQS Interface Specification. It
runs the scheduler slot by slot with its environment, and the ingress, cell
packing and egress reassembly packet by packet. It needs Python 3.11 and NumPy.
The scheduler part is bit-exact to the specification's stage LFSRs and seeds,
Benes network, weight function, ledger timing, corrected weights, argmax, fill,
credit rule and class round robin (sections 6 to 9). The packet part gives the
outcome of every packet (delivered bytes, error flag, order per tid) and the
statistics counters, which do not depend on timing.

The model is run as follows.

::

  python3 model/mps_model.py --ports 16 --traffic uniform --load 0.9 --slots 4000 --seed 3 --out vec/

The following table lists the options.

======================== ================= ==========================================================
Option                   Default           Meaning
======================== ================= ==========================================================
``--ports``              16                N (4, 8, 16, 32 or 64)
``--traffic``            uniform           uniform, diagonal, incast or single (scheduler only)
``--load``               0.9               Offered load per input, cells per slot or share of 100 Gb/s
``--slots``              4000              Length of the run in slots
``--seed``               1                 Seed of the traffic generator
``--out``                vec               Output folder
``--mode``               both              sched, top or both (both writes ``sched/`` and ``top/``)
``--lengths``            uniform:64:9216   Packet lengths: fixed:L, uniform:A:B or imix (7:4:1 of 64, 594, 1518)
``--classes``            all               Class of every cell or packet, or all for a uniform draw
``--hot``                0                 Output of incast traffic
``--cells``              build             Cells per input before the buffer manager refuses a cell
``--stall-prob``         0                 Probability that an egress does not drain in a slot
``--stall``              none              OUT:START:END, egress drain stopped in slots START to END - 1
``--event``              none              SLOT:PHASE:KEY=HEX, a configuration change (section 1.2)
``--format-error-rate``  0                 Share of packets with a format error on a random beat
``--dest-error-rate``    0                 Share of packets to a destination the build lacks
``--mcast-rate``         0                 Share of multicast packets
``--disable-output``     none              Comma-separated outputs disabled before traffic
======================== ================= ==========================================================

Traffic single sends the cell of input i in slot s to output (i + s) mod N, so
most queues hold one cell. Diagonal traffic sends 2/3 of the load of input i to
output i and 1/3 to output i + 1 mod N.

1.1 Scheduler environment
-------------------------

The scheduler is run with buffer managers and egresses that follow the rules
below. The scheduler testbench implements the same rules on its own.

* An input offers at most one cell per slot. The cell is enqueued, and its
  enqueue event presented, in the slot in which it arrives, unless the input
  already holds ``--cells`` cells (512 at 16 ports, 1,024 at 64), in which case
  it is dropped before the vectors are written.
* A cell is stamped with the slot counter of its enqueue slot and kept in the
  FIFO of its (input, output, class).
* A grant in phase 6 of slot g picks the class by the weighted round robin of
  the specification on the FIFOs after the events of slot g. The picked cell
  leaves its FIFO in phase 6 of slot g + 1 with the dequeue event. A grant that
  finds every class of the edge empty gives a null dequeue event.
* The head timestamp of an event is the stamp of the oldest head cell of the
  edge over the four classes after all events of the slot, and 0 when the edge
  is empty.
* The class weights are those on the configuration interface in phase 6 of the
  grant slot.
* A crossbar select in phase 0 of slot t delivers one cell to the egress FIFO
  of that output. The cell can be removed from slot t + 1 on.
* In every slot t each egress has a drain flag and a return phase p. When the
  flag is set and the FIFO holds a cell, one cell is removed and credit ``ret``
  is high for the single cycle of phase p of slot t.

1.2 Configuration timeline
--------------------------

Each slot carries one set of configuration values and the phase in which they
are driven. The ledger of slot s samples the values driven in phase 6 of slot
s, so a change in phase 7 takes effect one slot later. A SEED_LOAD event drives
``seed_load`` high for one cycle in the given phase, and the stage LFSRs load
the seed states of the RND_SEED value of that slot at its end. The vector sets
never change RND_SEED in the slot of a seed load. During reset the
configuration interface holds the reset values of the registers.

The following table lists the keys of ``--event``.

================== =================== =============================
Key                Field               Register
================== =================== =============================
``in_en``          input_enable        INPUT_ENABLE_LO and _HI
``out_en``         output_enable       OUTPUT_ENABLE_LO and _HI
``class_weight``   class_weight        CLASS_WEIGHT
``weight_mode``    weight_mode         WEIGHT_MODE
``age_threshold``  age_threshold       AGE_THRESHOLD
``age_boost``      age_boost           AGE_BOOST
``rnd_seed``       rnd_seed            RND_SEED
``search_seed``    search_seed         SEARCH_SEED
``seed_load``      seed_load           CONTROL.SEED_LOAD
================== =================== =============================

1.3 Packet outcome
------------------

The packet part applies the ingress rules of section 10.1 to every packet. A
packet with a multicast flag, a destination at or above N, a disabled output or
a format error on beat 0 is dropped whole. A packet with a format error on beat
e > 0 leaves with its first 32e bytes and the error flag. Every other packet
leaves whole. The model then packs the surviving packets into cells by the
rules of section 4.2 (without the timeout, which moves cell boundaries but not
packet bytes) and reassembles them by the egress rules of section 9.3, and it
stops with an error when the two results differ or any termination or orphan
appears. No stimulus of this release loses a cell, so none is expected.

1.4 Self-test
-------------

``model/test_model.py`` runs under pytest or as a plain script. It checks the
LFSR periods of lengths 3 to 19 by stepping, the primitivity of every tap set of
the specification by the order of x modulo its polynomial, the stage lengths,
the seed and step rules, that the Benes network reaches all 24 permutations at
four ports, the points of the compression table, both weight modes and the zero
rules, the held matching winning a tie, the corrected weights, the fill rules,
the class round robin, and the packet outcome of format errors and disabled
outputs.

2. Vector Formats
=================

2.1 Scheduler vectors
---------------------

Scheduler vectors are text files for ``$readmemh`` with one hexadecimal word per
line. Per-slot files hold N lines for every slot, port p of slot s on line
sN + p. The following table lists the files.

=================== ========== ===================== ==========================================================
File                Digits     Lines                 Fields
=================== ========== ===================== ==========================================================
``meta.hex``        8          3                     N, slots, candidates
``config.hex``      64         slot                  [63:0] input_enable, [127:64] output_enable,
                                                     [143:128] class_weight, [159:144] age_threshold,
                                                     [167:160] age_boost, [168] weight_mode, [171:169] phase
                                                     of the values, [172] seed_load, [175:173] its phase,
                                                     [207:176] rnd_seed, [239:208] search_seed
``arrivals.hex``    4          slot, input           [0] cell, [2:1] class, [15:8] output
``qevt.hex``        16         slot, input           [0] enq_valid, [15:8] enq_output, [31:16] enq_head_ts,
                                                     [32] deq_valid, [33] deq_null, [47:40] deq_output,
                                                     [63:48] deq_head_ts
``egress.hex``      2          slot, output          [2:0] return phase, [3] drain, [4] credit returned
``grant.hex``       4          slot, input           [8] grant in phase 6, [7:0] output
``xsel.hex``        4          slot, output          [8] select in phase 0, [7:0] input
``snapshot.hex``    2N         slot, input           Snapshot of the slot, weight of output j at [8j+7:8j]
``compute.hex``     16         computation           [15:0] sum of candidate 0, [31:16] sum of candidate 1,
                                                     [39:32] chosen index
``compute_row.hex`` 12         computation, input    [7:0] candidate 0, [15:8] candidate 1, [23:16] chosen,
                                                     [24] corrected valid, [39:32] corrected output,
                                                     [47:40] corrected weight
``summary.txt``     text       one per figure        Counts of the run
=================== ========== ===================== ==========================================================

``qevt.hex`` and the credit flag of ``egress.hex`` are the model's own
environment. The testbench compares its buffer managers and egresses with them,
so a disagreement of the two environments is told apart from a fault of the
design. ``summary.txt`` counts offered, accepted, refused and served cells,
grants, null dequeues, ties, and the computations in which the corrected
weights reversed the choice of the uncorrected ones (``r1_flips``) or a held
matching through an output without credit lost (``creditless_held_lost``).

2.2 Top-level vectors
---------------------

Top-level files start with one line holding the number of entries in
hexadecimal, followed by one 64-bit hexadecimal word per line.

The following table gives ``stim.hex``, one packet per line. The driver of
input p sends the lines of p in file order, and byte k of the n-th packet of
input p is (73p + 151n + k + 59 (k >> 8)) mod 256.

=========== ===================================================================
Bits        Field
=========== ===================================================================
[15:0]      Length in bytes
[24:16]     tuser
[31:25]     Zero
[39:32]     Input port
[47:40]     Idle cycles before the first beat
[55:48]     Beat of a format error, 0xFF for none (a non-last beat loses tkeep
            bit 31, a last beat gets a non-contiguous tkeep)
[63:56]     Zero
=========== ===================================================================

The idle cycles bring the offered load of every input to ``--load`` of
100 Gb/s (29.41 bytes per cycle), with the fraction carried from packet to
packet.

The following table gives ``expect.hex``, one line per delivered packet,
grouped by output and then by tid, each group in its order of delivery.

=========== ===================================================================
Bits        Field
=========== ===================================================================
[15:0]      Bytes delivered
[16]        Error flag on the last beat
[23:17]     Zero
[31:24]     Output port
[40:32]     tid
[47:41]     Zero
[63:48]     n, index of the packet at its input
=========== ===================================================================

``counters.hex`` holds four lines for every port p in order: RX_PACKETS,
RX_DROPS, TX_PACKETS and TX_ERRORS at the end of the run. ``regs.hex`` holds
the register writes that the test applies before the first packet, [15:0]
address and [63:32] data (the output enables of ``--disable-output``).
``top_summary.txt`` counts packets, delivered packets, offered bytes, drops and
errors.

3. Scheduler Testbench
======================

``tb_sched`` (``dv/sched``) runs ``mps_sched`` alone with the parameters
NUM_PORTS and NUM_SEARCHERS and a NUM_CANDIDATES of 2 on the observation
interface. It drives the phase and slot counter itself (both 0 in the first
cycle after reset, the slot counter incrementing at phase 0), drives the
configuration interface from ``config.hex``, and plays the buffer managers and
egresses by the rules of section 1.1 in its own SystemVerilog. Inputs change
one time unit after the rising edge and outputs are sampled on the falling edge.
Outside phase 6 the queue-event valids are low and the other event fields carry
random values. With ``+valid_noise`` the valids are random outside phase 6 as
well. ``+reset_at=S`` with ``+reset_phase=P`` asserts reset in phase P of slot S
and then runs the vectors again from slot 0. ``+slots=S`` shortens a run and ``+seed`` sets the random choices of
the testbench (reset length and idle fields).

The testbench reads one vector set given by ``+vecdir``. The Makefile writes
each set with the model from one line of ``dv/sched/vectors.txt`` (a name, then
the model's arguments) into a folder of its own.

3.1 Checks
----------

Every cycle of every slot is checked bit for bit. The following table lists the
checks.

============================== ==================================================================
Check                          Rule
============================== ==================================================================
Snapshot                       ``obs.snapshot`` equals snapshot k in every cycle of slot k
Computation                    At every ``obs.result_valid``, in order from computation 0: both
                               candidates, both sums, the chosen index and matching, and the
                               corrected valid flags, with output and weight where valid
Grants                         Kind and output of every input in phase 6 of every slot
Crossbar selects               Valid and input of every output in phase 0 of every slot
Rate                           Exactly one ``result_valid`` in every slot from slot 1 on, and the
                               result of computation k before the grants of slot k + 1
Latency                        Cycles from the first cycle that shows snapshot k to the select of
                               computation k, exactly 24
Egress                         No egress FIFO above 64 cells
Environment                    Queue events and credit returns equal ``qevt.hex`` and ``egress.hex``
============================== ==================================================================

3.2 Runs
--------

The following table lists the runs of ``dv/sched/runs.txt``. Every run starts
from a random initial state.

================== ===== ======================================================================
Run                Ports Stimulus
================== ===== ======================================================================
uniform16_s1       16    Uniform traffic at 0.9, 3,000 slots, egress stalls at 5%
diagonal16_s2      16    Diagonal traffic at 0.95, 3,000 slots, egress stalls at 5%
uniform64_s3       64    Uniform traffic at 0.9, 1,200 slots, egress stalls at 2%
single16_s4        16    Traffic single at 0.95, mostly single-cell queues, so the corrected
                         weights must let a derangement beat the held matching
tie16_s5           16    Outputs disabled for 400 slots while every queue fills, then an age
                         threshold of 0 and a boost of 255 make every nonempty edge weigh 255,
                         so most computations are ties that the held matching must win
creditless16_s6    16    Output 3 stalled in slots 200 to 1,399 and output 9 in 1,000 to 1,799,
                         so their credits run out and their edges weigh 0
config16_s7        16    Seed changes and seed loads in phases 0, 5 and 7, weight mode, class
                         weights, age threshold and boost, and input and output enables changed
                         mid-run in phases from 0 to 7
reset16_s8         16    Uniform traffic at 0.9, reset at the start of slot 700, then the run
                         again
reset16_mid        16    The same vectors with reset in phase 6 of slot 900, the phase of the
                         queue events and grants
incast16_s9        16    Every input to output 5 at 0.5 with egress stalls at 30%
age16_s10          16    Age mode from slot 0, outputs 3 and 12 stalled for 1,600 and 1,200
                         slots, so ages pass 960 and weights saturate
boost16_s11        16    Queue-length mode, output 6 stalled for 1,600 slots, so heads pass the
                         age threshold of 1,024 and take the boost
noise16_s12        16    The vectors of uniform16_s1 with random queue-event valids outside
                         phase 6
================== ===== ======================================================================

The slot counter is driven from 0 after every reset, so no run wraps it (65,536
slots would be needed). Multicast, release grants and the searchers are not in
this release and are not driven.

4. Quality Run
==============

The quality harness (``dv/quality/tb_quality.sv``) runs ``mps_sched`` for a
number of slots with Bernoulli traffic that it generates itself. Uniform
traffic sends a cell of input i with probability rho to a uniformly drawn output.
Diagonal traffic sends it with probability 2 rho / 3 to output i and rho / 3 to
output i + 1 mod N. Every input holds up to 1,024 cells (NUM_CELLS) and refuses
cells beyond that. Grants are served by the rules of section 1.1 with one class,
and every egress drains at once, returning the credit of a cell in phase 2 of
the slot after its select. The configuration keeps the reset values.

The harness writes three files into the folder given by ``+out``:
``matrices.bin`` (the corrected weight matrix of every computation, N x N bytes,
row-major by input), ``compute.txt`` (a header line, then per computation its
index, both candidate sums, the chosen index and the chosen matching) and
``slots.txt`` (per slot the offered, accepted and served cells, the grants and
the total occupancy).

``dv/quality/quality.py`` prints the figures below beside their targets. It
needs SciPy, and it fails only when a file is missing or does not parse.

=============================================== ==============
Figure                                          Target
=============================================== ==============
Served over offered cells                       At least 0.99
Mean occupancy of the last 5,000 slots over     At most 1.10
the mean of slots 10,000 to 15,000
Mean chosen weight over the mean weight of the  At least 0.90
maximum-weight matching (linear_sum_assignment)
=============================================== ==============

The steps of ``make quality BUILD=large TRAFFIC=diagonal LOAD=0.95 SLOTS=20000
SEED=7`` are the following.

::

  verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -O2 -j 4 \
    --top-module tb_quality -GNUM_PORTS=64 -GNUM_SEARCHERS=8 -GNUM_CELLS=1024 \
    -Mdir build/quality/obj -o sim -f rtl/mps_rtl.f -f rtl/mps_macros.f -f dv/quality/tb.f
  build/quality/obj/sim +traffic=diagonal +load=0.95 +slots=20000 +seed=7 +out=build/quality/run
  python3 dv/quality/quality.py build/quality/run

The build takes about a minute and a 20,000-slot run at 64 ports about six to
eight minutes. The script needs ``pip install scipy``.

4.1 Results
-----------

The following table gives the figures of the large build over 20,000 slots at
a load of 0.95 and seed 7, in this release (held and random candidates only).

=============================================== ========== ========== ==============
Figure                                          Diagonal   Uniform    Target
=============================================== ========== ========== ==============
Served over offered cells                       0.120      0.955      At least 0.99
Occupancy growth, last 5,000 over 10,000-15,000 1.000      1.091      At most 1.10
Mean chosen over maximum matching weight        0.104      0.289      At least 0.90
Cells refused at full buffers                   1,004,704  0          None
=============================================== ========== ========== ==============

Both throughput targets and the quality target are missed. On diagonal traffic
every input buffer fills, so the occupancy figure meets its target only because
it cannot grow. The model gives the same behavior: at 64 ports, diagonal
traffic at 0.95 and 3,000 slots, it serves 7.2 cells per slot against 7.3 in
the run above. The searchers and the request-grant-accept round of the fill are
not built in this release.
