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
Benes network, searchers with their LFSRs and seeds, weight function, ledger
timing, corrected weights, argmax, fill with its request-grant-accept round and
multicast fanout, credit rule, class round robin and multicast heads (sections
6 to 9). The packet part gives the
outcome of every packet (delivered bytes, error flag, outputs, order per tid)
and every statistics counter, as a value or, where it depends on timing, as
the range that the specification allows (section 1.3).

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
``--mode``               both              sched, top, both (``sched/`` and ``top/``) or quality (section 4.1)
``--searchers``          build             S, number of searchers (0 to 8)
``--lengths``            uniform:64:9216   Packet lengths: fixed:L, uniform:A:B, imix (7:4:1 of 64, 594,
                                           1518) or mixed:A:B (imix or uniform:A:B, one half each)
``--classes``            all               Class of every cell or packet, or all for a uniform draw
``--hot``                0                 Output of incast traffic
``--cells``              build             Cells per input before the buffer manager refuses a cell
``--stall-prob``         0                 Probability that an egress does not drain in a slot
``--stall``              none              OUT:START:END, egress drain stopped in slots START to END - 1
``--return-phase``       random            Phase of every credit return
``--event``              none              SLOT:PHASE:KEY=HEX, a configuration change (section 1.2)
``--format-error-rate``  0                 Share of packets with a format error on a random beat
``--dest-error-rate``    0                 Share of packets to a destination the build lacks
``--mcast-rate``         0                 Share of multicast packets, or in the scheduler the share of
                                           arrivals that start a multicast packet
``--mcast-cells``        1                 Cells of a multicast packet in the scheduler, drawn from 1 to this
``--mcast-inputs``       all               Hexadecimal mask of the inputs that send multicast packets
``--groups``             none              G=HEX,..., group masks written before traffic, and the groups
                                           that multicast packets are drawn from
``--disable-output``     none              Comma-separated outputs disabled before traffic
======================== ================= ==========================================================

The default number of searchers is 2 at 4 and 8 ports, 4 at 16 and 32 ports
and 8 at 64 ports, which gives the 16-port and 64-port builds their own S. With
``--searchers 0`` the model is the scheduler with the held and random
candidates only.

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

Multicast cells follow the rules of section 9.1 of the specification. A
multicast packet takes the next 1 to ``--mcast-cells`` arrivals of its input,
so its cells are consecutive in one class queue, and only its first cell has
cont clear. Its group and class are drawn when it starts, and a packet to a
group whose mask is zero in that slot is dropped, as at the ingress. At the
update of every slot the buffer manager first enqueues the multicast cell of
the slot, then removes the head of class c after a multicast grant of class c
with free set or a release grant of class c presented in that slot, and then
makes the oldest cell of every multicast queue without a head the head of its
class, latching its fanout. A head latches the group table as driven up to
phase 5 of the slot of the update, so a group write in phase 6 or 7 reaches
only the heads of later slots. The fill of computation k works on the four
heads of every input after the update of slot k and nominates one of them. The
age of every valid head is taken from the absolute slot count in every
computation, nominated or not, and held at 65,535. Every output of a multicast
grant takes one credit at the update of its grant slot and receives one
crossbar select two slots later. A multicast cell counts in the class count of
its input until the update in which it leaves as the head of its class.

The buffer managers see a port as inactive in slot s when its enable is clear
in the configuration sampled by ledger s, and follow section 10.2 of the
specification with the timing below.

* In the first slot in which input i is inactive, every edge of the input is
  marked for a flush, and its multicast queues and heads are emptied after the
  multicast update of that slot. The fill of that computation sees no head.
* In the first slot in which output j is inactive, edge (i, j) of every input
  is marked for a flush.
* In every slot each input flushes at most one marked edge that holds cells.
  It empties the four class FIFOs of the edge and presents the flush event
  after the head timestamps of the slot's events have been taken. The edge of
  a unicast grant presented in the same slot goes first, and the others follow
  in increasing output order. A marked edge that is empty is unmarked with no
  event.
* The class pick of a grant runs after the flush of its slot, and a dequeue
  whose picked FIFO has been flushed is a null dequeue. A grant presented in
  the first inactive slot of its input or output therefore finds its edge
  flushed and is answered by a null dequeue event in the next slot.
* An arrival at an inactive input, and a unicast arrival for an inactive
  output, is discarded before the vectors are written. The remaining cells of
  a multicast packet cut by an input disable are discarded as well.
* A port is enabled again only after every flush of its edges has been
  presented, because its DONE bit rises no earlier. The model stops with an
  error when a stimulus enables an edge that is still marked.

The fill of computation k neither keeps nor loads the residuals of an input
that is inactive in ledger k, so after that computation the residual of every
class is empty and every loaded and held age flag clear. The nomination
pointer keeps its value. An input enabled again loads the whole fanout of
each of its heads.

1.2 Configuration timeline
--------------------------

Each slot carries one set of configuration values and the phase in which they
are driven. The ledger of slot s samples the values driven in phase 6 of slot
s, so a change in phase 7 takes effect one slot later. A SEED_LOAD event drives
``seed_load`` high for one cycle in the given phase, and at the end of that
slot the stage LFSRs load the seed states of its RND_SEED value and the
searcher LFSRs those of its SEARCH_SEED value. The vector sets never change
RND_SEED or SEARCH_SEED in the slot of a seed load. During reset the
configuration interface holds the reset values of the registers.

The following table lists the keys of ``--event``.

====================== =================== =============================
Key                    Field               Register
====================== =================== =============================
``in_en``              input_enable        INPUT_ENABLE_LO and _HI
``out_en``             output_enable       OUTPUT_ENABLE_LO and _HI
``class_weight``       class_weight        CLASS_WEIGHT
``weight_mode``        weight_mode         WEIGHT_MODE
``age_threshold``      age_threshold       AGE_THRESHOLD
``age_boost``          age_boost           AGE_BOOST
``mc_age_threshold``   mc_age_threshold    MC_AGE_THRESHOLD
``rnd_seed``           rnd_seed            RND_SEED
``search_seed``        search_seed         SEARCH_SEED
``seed_load``          seed_load           CONTROL.SEED_LOAD
``groupG``             group_mask[G]       GROUP_LO[G] and GROUP_HI[G]
====================== =================== =============================

The multicast age threshold is taken with ledger k, like the enables. The group
table does not reach ``mps_sched`` and acts only through the heads of the
model's buffer managers.

1.3 Packet outcome
------------------

The packet part applies the ingress rules of section 10.1 to every packet. A
unicast packet to a destination at or above N or to a disabled output, a
multicast packet to a group whose entry holds no output of the build, and a
packet with a format error on beat 0 are dropped whole. A packet with a format
error on beat e > 0 leaves with its first 32e bytes and the error flag. Every
other packet leaves whole. A multicast packet leaves once at every enabled
output of its group entry, with the multicast bit set in its tid. The
generator never gives a packet two drop causes, because the specification
does not say which drop counter then counts it, and the model stops when it
meets one.

The model then packs the surviving packets into cells by the rules of section
4.2, the multicast close rule included (without the timeout, which moves cell
boundaries but not packet bytes). Unicast cells go to the queue of their
(input, output, class), multicast cells to the queue of their (input, class),
and every output of a multicast cell's fanout takes it into the context of
that queue. It reassembles every context by the egress rules of section 9.3
and stops with an error when the result differs from the ingress outcome or
any termination or orphan appears. No stimulus of this release loses a cell,
so none is expected.

A group entry written while traffic runs (``--write``) gives every packet of
that group two possible fanouts, the old and the new entry, because the write
reaches a packet only when its first cell becomes a head (section 9.1). Such a
packet is listed at every output of either fanout, marked optional where only
one of them holds the output. An output disabled by ``--write`` must be a
held output (``--held-output``), whose copies are not expected, because the
testbench never lets it send a beat. Both must hold an output before and after
the write, so no packet of the run depends on timing for its drop.

A port disable sequence of section 10.2 (``--disable``) cuts packets at points
that depend on timing. The model therefore marks every copy from a disabled
input, and every copy at a disabled output, as cut. A cut copy may be missing,
whole, or a leading part ended by a termination beat, and the testbench makes
the copies accepted after the port is active again required once more. Copies
of a multicast packet at the other outputs of its group stay required. A
unicast packet of a disabled input or to a disabled output may instead be
dropped at the ingress and counted in RX_DROP_DISABLED, where a truncated one
may move from RX_DROP_FORMAT to RX_DROP_DISABLED.

The model gives every counter of the register map at the end of a run as a
range, which is a single value wherever the specification fixes it. The
following table gives the ranges that are not single values.

======================== ===================================================================
Counter                  Range
======================== ===================================================================
RX_CELLS                 From the cells of the packing without the timeout, to that number
                         plus the beats placed and the truncated packets. A timeout close
                         only ends a cell early and adds at most one cell per beat, and a
                         truncated packet adds at most its error end cell.
BUF_CELLS                0, because every cell has left by the end of the run
BUF_HWM                  1 to 512 when the input took a cell (at most RX_CELLS), else 0
EGR_FIFO_HWM             1 to 64 when the output sent a packet, else 0 to 64
TX_NO_CREDIT_SLOTS       0 when fewer than 64 cells can reach the output, otherwise any value
TX_NULL_CELLS            0, because a grant is only issued on an edge with avail > 0, and
                         any value at every output under an input disable and at an output
                         under its own disable, because a grant in flight to a flushed
                         queue returns a null cell
TX_* of a group write    From the copies in both fanouts to the copies in either
TX_* of a cut copy       TX_PACKETS 0 to 1 (0 for a truncated packet), TX_ERRORS 0 to 1,
                         TX_MCAST_PACKETS 0 to 1 for a multicast copy, and bytes 0 to the
                         packet's bytes
RX_* under a disable     RX_PACKETS, RX_MCAST_PACKETS and the packet's bytes 0 to 1 for a
                         packet of a disabled input or a unicast packet to a disabled
                         output, RX_DROPS and RX_DROP_DISABLED 0 to 1 more, RX_CELLS and
                         BUF_HWM from 0 at such an input
EGR_FIFO_HWM, TX_NO\_... 0 to 64 and any value at an output disabled under traffic
======================== ===================================================================

The testbench adds two checks that the model cannot state. Every output
counter must equal the packets and bytes that the testbench saw at that
output, and a held output must end with EGR_FIFO_HWM at 64 and a nonzero
TX_NO_CREDIT_SLOTS.

The following table lists the options that only the top-level mode reads.

======================== ================= ==========================================================
Option                   Default           Meaning
======================== ================= ==========================================================
``--traffic``            uniform           Also permutation: each input sends to the outputs of a
                                           fresh random permutation, one packet each, in turn
``--inputs``             all               Comma-separated inputs that send traffic
``--mcast-groups``       0 to 63           Groups that multicast packets are drawn from
``--group``              none              G:MASK, group table entry written before traffic
``--write``              none              CYCLE:ADDR:DATA, a register write at a cycle counted from
                                           the start of traffic (group entries and output enables)
``--held-output``        none              Outputs that never accept a beat and that a ``--write``
                                           may disable
``--disable``            none              KIND:PORT:CYCLE:AFTER, a disable of an input or output at
                                           a cycle counted from the start of traffic. AFTER is the
                                           cycles from the disable to the enable write, ``done`` for
                                           an enable after DONE, or ``never``.
``--traffic hotspot``    none              Each packet goes to output ``--hot`` with probability
                                           one half, otherwise to a uniform output
``--flow``               none              INPUT:OUTPUT, every unicast packet of the input goes to
                                           the output, whatever the traffic pattern
``--mcast-start``        0                 Cycles of an input's planned schedule before its first
                                           multicast packet may start
======================== ================= ==========================================================

Several ``--disable`` options, of one port or of many, make one run. The
model marks the copies of every port named in any of them as cut, and the
testbench narrows that in the random runs (top-level test plan, section 4.5).

1.4 Self-test
-------------

``model/test_model.py`` runs under pytest or as a plain script. It checks the
LFSR periods of lengths 3 to 19 by stepping, the primitivity of every tap set
of the specification by the order of x modulo its polynomial, the stage
lengths, the seed and step rules, that the Benes network reaches all 24
permutations at four ports, the points of the compression table, both weight
modes and the zero rules, the held matching winning a tie, the corrected
weights, the fill rules, the class round robin, and the packet outcome of
format errors and disabled outputs. For the fill it works hand cases at four
ports: a release when disabled outputs empty a residual (and none for a
disabled input), an output that stays dropped once enabled again, an aged head
that takes two reserved outputs from the matching ahead of a younger head first
in the order of m(j), a head whose outputs all lack credit and so is passed
over by the nomination and reserves nothing, a held age of 65,535 taken while
the head is not nominated, a held age cleared by the flush of its disabled
input so that the first head after the enable is aged only at its own age,
round grants with the moves of g(j) and a(i) and a grant that is not accepted,
and a fanout split over two slots with free. For the nomination it works the
case of a class 3 head with outputs 1 and 2 and class 3 paused at output 1,
which sends to output 2 and waits while a class 0 head of the same input is
nominated and delivered, nomination past heads whose outputs are all blocked or
without credit, the pointer staying on a partly served head and moving to the
next class when the head leaves, the release of a nominated head with an empty
residual and the class on its grant, and an input disable that clears the
residual, loaded and held age flags of every class. A scheduler run of the same
class 3 and class 0 heads must raise XOFF of class 3 alone. For the multicast
heads it checks a head per class from the slot of its enqueue, the cont rule
per class, a group write between the cells of a packet, and that a head latches
a group write of phase 5 of its slot but not one of phase 6 or 7. A multicast
run must deliver every head's fanout exactly once, with every copy selected two
slots after its grant and the class of the grant on the grant presented the
slot after. For the searchers it checks the seed states (with the forced bit 0
of the reset SEARCH_SEED for searcher 0), the step of taps 31 and 28,
hand-worked pairing draws and exchanges at four ports (a gain of exactly 0
keeps the pair), that a draw is never 0 and covers 1 to N - 1, that no
iteration lowers the weight of a searcher's matching on its snapshot, that a
searcher of computation k starts from C_k-2 with the draws of the state held in
slot k - 1, and that a seed load reloads the searchers at the end of its slot.
For the packet part it checks that a multicast packet reaches exactly the
outputs of its group entry in order per output and tid, that an empty group is
counted in RX_DROP_GROUP, that RX_DROPS is the sum of the four causes, a
hand-worked packing in which a continued multicast cell closes at its first
packet end, the optional copies and counter ranges of a group write, that a
packet with two drop causes is refused, and that permutation traffic sends
every input to every output once in each round of N packets. For the port
disables it checks that only the copies of the disabled input and at the
disabled output are cut, that their counters widen as the table above gives
while the other inputs keep exact drop counters, and that a malformed
``--disable`` is refused.

2. Vector Formats
=================

2.1 Scheduler vectors
---------------------

Scheduler vectors are text files for ``$readmemh`` with one hexadecimal word per
line. Per-slot files hold N lines for every slot, port p of slot s on line
sN + p. Bits that no field names are 0. The following table lists the files.

=================== ========== ===================== ==========================================================
File                Digits     Lines                 Fields
=================== ========== ===================== ==========================================================
``meta.hex``        8          3                     N, slots, candidates (S + 3)
``config.hex``      64         slot                  [63:0] input_enable, [127:64] output_enable,
                                                     [143:128] class_weight, [159:144] age_threshold,
                                                     [167:160] age_boost, [168] weight_mode, [171:169] phase
                                                     of the values, [172] seed_load, [175:173] its phase,
                                                     [207:176] rnd_seed, [239:208] search_seed,
                                                     [255:240] mc_age_threshold
``arrivals.hex``    4          slot, input           [0] cell, [2:1] class, [3] multicast, [4] cont,
                                                     [15:8] output or group
``qevt.hex``        16         slot, input           [0] enq_valid, [15:8] enq_output, [31:16] enq_head_ts,
                                                     [32] deq_valid, [33] deq_null, [47:40] deq_output,
                                                     [63:48] deq_head_ts
``egress.hex``      2          slot, output          [2:0] return phase, [3] drain, [4] credit returned,
                                                     [5] credit counter zero after the ledger update
``grant.hex``       4          slot, input           Grant in phase 6: [7:0] output, [9:8] kind (0 none,
                                                     1 unicast, 2 multicast, 3 release), [12] free,
                                                     [14:13] mc_class
``mchead.hex``      128        slot, input           Heads after the update of the slot, the head of class
                                                     c at [128c+127:128c]: [0] valid, [31:16] ts,
                                                     [127:64] fanout
``xsel.hex``        4          slot, output          [8] select in phase 0, [7:0] input
``snapshot.hex``    2N         slot, input           Snapshot of the slot, weight of output j at [8j+7:8j]
``compute.hex``     64         computation           [7:0] chosen index, [16c+31:16c+16] sum of candidate c
``compute_row.hex`` 32         computation, input    [7:0] chosen, [8] corrected valid, [23:16] corrected
                                                     output, [31:24] corrected weight, [8c+39:8c+32]
                                                     candidate c
``summary.txt``     text       one per figure        Counts of the run
=================== ========== ===================== ==========================================================

``qevt.hex`` and the credit flag of ``egress.hex`` are the model's own
environment. The testbench compares its buffer managers and egresses with them,
so a disagreement of the two environments is told apart from a fault of the
design. Candidate c follows the numbering of the specification: 0 is the held
matching, 1 to S are the searchers, S + 1 is the random candidate and S + 2 is
the greedy candidate.
``summary.txt`` counts offered, accepted, refused and served cells, grants,
null dequeues, the computations won by a searcher (``chosen_searcher``), by the
random candidate (``chosen_random``) and by the greedy candidate
(``chosen_greedy``), ties kept by the held matching, and the computations in
which the corrected weights reversed the choice of the uncorrected ones
(``r1_flips``) or a held matching through an output without credit lost
(``creditless_held_lost``). For the fill it counts round grants, multicast
grants, copies, grants with free, releases, aged heads, reserved outputs,
outputs that an aged head reserved from another input's edge of the matching
(``reserved_from_matching``), releases of inputs whose edge would otherwise
have been kept (``release_while_matched``), heads that are not ready for the
nomination because every output of their residual is blocked or without credit
(``passed_over``, one per head and computation) and continuation cells that
became a head with a fanout that the group table no longer holds
(``group_changed_in_packet``).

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
[17]        Optional copy of a packet whose group was written under traffic
[18]        Copy that a port disable may cut
[23:19]     Zero
[31:24]     Output port
[40:32]     tid
[47:41]     Zero
[63:48]     n, index of the packet at its input
=========== ===================================================================

``counters.hex`` holds 20 lines for every port p in order, each with the
lowest allowed value in [31:0] and the highest in [63:32]. The first four are
RX_PACKETS, RX_DROPS, TX_PACKETS and TX_ERRORS, and the other 16 are the words
of the extended block in offset order, RX_BYTES_LO first and TX_NULL_CELLS
last. ``regs.hex`` holds the register writes that the test applies before the
first packet, [15:0] address and [63:32] data (the output enables of
``--disable-output`` and the group entries of ``--group``). ``events.hex``
holds the writes of ``--write`` in the same form, with the cycle in [31:16].
``disables.hex`` holds the sequences of ``--disable``, [31:0] cycle, [39:32]
port, [40] 1 for an output, and [63:48] the cycles from the disable to the
enable write, 0xFFFF for an enable after DONE or 0xFFFE for none.
``top_summary.txt`` counts packets, multicast packets, delivered copies,
offered bytes, drops and errors. ``pause.hex``, where a set has one, holds
the changes of ``pfc_pause``, [31:0] cycle counted from the start of traffic,
[39:32] output and [43:40] the level of the four classes from that cycle on.

3. Scheduler Testbench
======================

``tb_sched`` (``dv/sched``) runs ``mps_sched`` alone with the parameters
NUM_PORTS and NUM_SEARCHERS (4 by default, 8 in the 64-port runs) and a
NUM_CANDIDATES of NUM_SEARCHERS + 2 on the observation interface. It stops at
once when the candidate count of ``meta.hex`` differs. It drives the phase and slot counter itself (both 0 in the first
cycle after reset, the slot counter incrementing at phase 0), drives the
configuration interface from ``config.hex``, and plays the buffer managers and
egresses by the rules of section 1.1 in its own SystemVerilog. The multicast
heads are driven from ``mchead.hex``: the heads after the update of slot s
from phase 7 of slot s to phase 6 of slot s + 1, and none before the first
update. The group table on the configuration interface stays zero. Inputs change
one time unit after the rising edge and outputs are sampled on the falling edge.
The flush events are driven from ``qevt.hex``, and the testbench empties its
own FIFOs of the flushed edge at the same point as the model. Outside phase 6
the queue-event valids (flush valid included) are low and the other event
fields carry random values. With ``+valid_noise`` the valids are random outside
phase 6 as well. ``+reset_at=S`` with ``+reset_phase=P`` asserts reset in phase P of slot S
and then runs the vectors again from slot 0. ``+slots=S`` shortens a run and
``+seed`` sets the random choices of the testbench (reset length and idle
fields). ``+min_searcher_wins=W`` fails the run when fewer than W computations
chose a searcher, so a run meant to exercise the searchers cannot pass without
them. ``+min_null_dequeues=D`` and ``+min_release_grants=R`` do the same for the
null dequeue events of flushed grants and for release grants.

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
Computation                    At every ``obs.result_valid``, in order from computation 0: every
                               candidate and its sum, the chosen index and matching, and the
                               corrected valid flags, with output and weight where valid
Grants                         Kind of every input in phase 6 of every slot, with the output of a
                               unicast grant and the free bit of a multicast grant
Crossbar selects               Valid and input of every output in phase 0 of every slot
Rate                           Exactly one ``result_valid`` in every slot from slot 1 on, and the
                               result of computation k before the grants of slot k + 1
Latency                        Cycles from the first cycle that shows snapshot k to the select of
                               computation k, exactly 24
Egress                         No egress FIFO above 64 cells
No-credit events               Pulses of ``stat.no_credit`` per output over the run, between the
                               updates that left the counter at zero before the last slot and all
                               of them
Environment                    Queue events, flush events included, and credit returns equal
                               ``qevt.hex`` and ``egress.hex``, and every flushed edge holds cells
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
single16_s4        16    Traffic single at 0.95, mostly single-cell queues. The fill sees
                         each cell in the ledger of its enqueue slot, so the round grants
                         nearly all of them before a snapshot weighs them
tie16_s5           16    Every output stalled for 400 slots while every queue fills, then an
                         age threshold of 0 and a boost of 255 make every nonempty edge weigh
                         255, so most computations are ties that the held matching must win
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
search16_s13       16    Diagonal traffic at 0.95, 1,500 slots, in which a searcher must win at
                         least 275 computations (the model has 314 with the greedy
                         candidate, and had 793 before it, when the floor was 700)
seed16_s14         16    SEARCH_SEED changed and loaded in phases 0, 2, 5 and 7, among them
                         0xBC6EF372, whose low 31 bits give searcher 1 an all-zero seed, and a
                         reload of an unchanged seed
seed64_s15         64    Uniform traffic at 0.9, 600 slots, seed loads of SEARCH_SEED 0x71BBCDC8
                         (all-zero seed of searcher 7) and 0, the latter written in phase 7
mcast16_s21        16    Uniform unicast at 0.65 with 2% of arrivals starting multicast
                         packets of 1 to 6 cells, fanouts of 1, 2, 4, 8, 15 and 16 outputs,
                         egress stalls at 5%, output 4 stalled for 300 slots and inputs 2
                         and 9 disabled in slots 1,600 to 1,899
agedmc16_s22       16    Every input to output 5 at 0.9 with multicast to groups that hold
                         output 5 and MC_AGE_THRESHOLD of 32, so aged heads reserve output 5
                         from the input that the matching gives it to
release16_s23      16    Diagonal traffic at 0.95 with multicast to outputs 3 and 7 (and 9),
                         both disabled in slots 500 to 899, so residuals empty and matched
                         inputs get releases instead of their unicast grants
groupwrite16_s24   16    Multicast packets of up to 8 cells with eight group writes, two of
                         them to zero, so continuation cells keep the fanout of their first
                         cell and heads that latch an empty group are released
b2b16_s25          16    Input 0 sends only single-cell multicast packets, the other inputs
                         uniform unicast at 0.45, so new heads of a class follow in consecutive
                         slots
round16_s26        16    Traffic single at 1.0 with egress stalls at 10%, so the matching
                         drops many edges and the round refills them
mcast64_s27        64    Uniform unicast at 0.6 with multicast to groups in both halves of
                         the masks, up to all 64 outputs, MC_AGE_THRESHOLD of 64 and a
                         group write in slot 300, 600 slots
mcage16_s28        16    Uniform unicast at 0.8 with multicast, MC_AGE_THRESHOLD changed
                         between 2, 0 and 65,535 in phases 0, 3, 6 and 7
indis16_s30        16    Uniform traffic at 0.9 with input 1, then inputs 1, 6 and 15, then
                         every input disabled and enabled again, so grants in flight meet
                         flushed queues and are answered by null dequeues
indis16_reset      16    The vectors of indis16_s30 with reset in phase 6 of slot 301, while
                         input 1 flushes its edges
outdis16_s31       16    Every input to output 5 at 0.5 with multicast to groups that hold
                         output 5, which is disabled twice, so residuals drop it and heads
                         whose residual empties are released
multiout16_s32     16    Uniform traffic at 0.9 with multicast, eight outputs disabled at
                         once, later four inputs and eight outputs in one write, so inputs
                         queue several flushes
mcdis16_s33        16    Inputs 0 to 3 send multicast packets of up to 4 cells under egress
                         stalls of 30%, and are disabled with their class queues and heads
                         full
disable4_s34       4     Input and output disables one at a time, together, and of every
                         input and every output, with multicast
mcage4_s36         4     Input 0 sends single-cell multicast packets to output 1, which is
                         stalled in slots 10 to 66,149 with MC_AGE_THRESHOLD at 65,535, so
                         its head is held at the age limit from slot 65,583. Input 0 is
                         disabled in slot 66,000 and enabled in slot 66,020, and
                         MC_AGE_THRESHOLD is set to 256 in slot 66,100. The first head after
                         the enable (slot 66,039) must not be aged until slot 66,294, when
                         it reserves output 1 from the matching
================== ===== ======================================================================

Every run checks the searcher candidates. A searcher wins in every run except
single16_s4, where the round grants the cells before any snapshot weighs them
and every computation ties on zero corrected sums. The runs age4_s16 and age4_s17
hold output 1 stalled for 65,650 slots in age mode, so the 16-bit slot counter
wraps while the edge's age stays at 65,535.
In mcage4_s36 the model gives the head after the enable its multicast grant in
slot 66,295. With the held age kept across the flush, which the model gives
when its clear is removed, the grant comes in slot 66,151, so the run tells
the two rules apart. The run passes on the design of this release, in 66,400
slots and 26 s.
The following table gives the fill events of the multicast runs, counted by
the model over the run, with reserved outputs summed over the computations.

================== ========= ========== ======== ========== ============ ==========
Run                Round     Multicast  Releases Reserved   Reserved     Release
                   grants    grants              outputs    from the     while
                                                            matching     matched
================== ========= ========== ======== ========== ============ ==========
mcast16_s21        13,651    5,213      0        1,437      534          0
agedmc16_s22       1         1,199      0        2,585      604          0
release16_s23      502       222        120      93         86           70
groupwrite16_s24   8,636     5,919      81       222        31           11
b2b16_s25          9,168     1,025      0        0          0            0
round16_s26        7,926     0          0        0          0            0
mcast64_s27        13,580    1,626      0        4,455      1,588        0
mcage16_s28        1,839     4,149      0        9,308      0            0
================== ========= ========== ======== ========== ============ ==========

The continuation cells of groupwrite16_s24 met a changed group 269 times.

The following table gives the disable events of the runs that disable ports,
counted by the model over the run. Flushed cells include the multicast cells,
which are also given alone. Discarded arrivals are those of inactive ports.

================== ======== ======== ========= ======== ========== ========
Run                Flush    Flushed  Flushed   Null     Discarded  Releases
                   events   cells    multicast dequeues arrivals
================== ======== ======== ========= ======== ========== ========
config16_s7        15       17       0         2        503        0
mcast16_s21        3        52       40        1        402        0
release16_s23      4        12       0         2        728        120
indis16_s30        148      189      0         17       3,592      0
outdis16_s31       32       4,422    0         2        3,593      319
multiout16_s32     118      240      100       14       4,730      92
mcdis16_s33        19       1,135    1,114     4        1,286      0
disable4_s34       32       206      158       11       2,174      155
================== ======== ======== ========= ======== ========== ========

4. Quality Run
==============

The quality harness (``dv/quality/tb_quality.sv``) runs ``mps_sched`` with the
searchers of the build (NUM_SEARCHERS) for a number of slots with Bernoulli
traffic that it generates itself from a 64-bit xorshift generator seeded by
``+seed``. Uniform traffic sends a cell of input i with probability rho to a
uniformly drawn output. Diagonal traffic sends it with probability 2 rho / 3 to
output i and rho / 3 to output i + 1 mod N. Every input holds up to NUM_CELLS
cells (1,024 in the large build) and refuses cells beyond that. Grants are
served by the rules of section 1.1 with one class, and every egress drains at
once, returning the credit of a cell in phase 2 of the slot after its select.
The configuration keeps the reset values.

The harness writes three files into the folder given by ``+out``:
``matrices.bin`` (the corrected weight matrix of every computation, N x N bytes,
row-major by input), ``compute.txt`` (a header line that gives the candidate
count, then per computation its index, the sum of every candidate, the chosen
index and the chosen matching) and ``slots.txt`` (per slot the offered,
accepted and served cells, the grants and the total occupancy).

``dv/quality/quality.py`` prints the figures below beside their targets and the
number of computations won by the held matching, the searchers and the random
candidate. It needs SciPy. It fails when a file is missing or does not parse,
and when a chosen sum differs from the sum of the chosen matching over the
dumped matrix. With ``--compare DIR`` it also compares the three files with
those of a second run of the same stimulus and fails at the first difference.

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
    -Mdir build/quality_large/obj -o sim -f rtl/mps_rtl.f -f rtl/mps_macros.f -f dv/quality/tb.f
  build/quality_large/obj/sim +traffic=diagonal +load=0.95 +slots=20000 +seed=7 \
    +out=build/quality_large/run
  python3 dv/quality/quality.py build/quality_large/run

The build takes several minutes and a 20,000-slot run at 64 ports about six
and a half minutes.

4.1 Model run
-------------

The model writes the same three files for the same stimulus with
``--mode quality``. It then draws the traffic from the harness's generator,
serves one class, drains every egress at once with the credit returned in
phase 2 and refuses cells above 512 per input at 16 ports and 1,024 at 64 ports.
A design that agrees with the model therefore gives identical files, which
``--compare`` checks.

::

  python3 model/mps_model.py --mode quality --ports 64 --traffic diagonal --load 0.95 \
    --slots 20000 --seed 7 --out build/quality_model
  python3 dv/quality/quality.py build/quality_large/run --compare build/quality_model

A 20,000-slot model run at 64 ports takes about two minutes.

4.2 Results
-----------

The following table gives the figures of the large build (eight searchers and
the greedy candidate) over 20,000 slots at a load of 0.95 and seed 7, measured
with ``make quality BUILD=large TRAFFIC=diagonal LOAD=0.95 SLOTS=20000
SEED=7`` and the same target with ``TRAFFIC=uniform``. The harness was built
from the greedy unit one register stage before its final pipeline, which
gives the same matchings, and the model gives the same figures.

=============================================== ========== ========== ==============
Figure                                          Diagonal   Uniform    Target
=============================================== ========== ========== ==============
Served over offered cells                       0.9968     0.9957     At least 0.99
Occupancy growth, last 5,000 over 10,000-15,000 1.0250     1.0171     At most 1.10
Mean chosen over maximum matching weight        0.9305     0.6875     At least 0.90
Computations won by the held matching           7,985      1          None
Computations won by a searcher                  6,837      8,288      None
Computations won by the greedy candidate        5,177      11,710     None
=============================================== ========== ========== ==============

All three targets are met. Before the greedy candidate the diagonal weight
ratio was 0.8572, because three swap iterations of eight searchers stay below
nine tenths of the maximum weight (the study in the unit note of the
selector).

5. Coverage
===========

The test builds of ``make test BUILD=small`` carry the simulator's line,
branch and user coverage, and every run writes its own data file, which
``make coverage`` counts. In CI it takes them from the ``make test``
run that came before (``COVERAGE_FROM=build/test_small``), so no testbench is
built or run twice. Run on its own, it builds and runs the same list into
``build/coverage`` first. Every run of the list, less the skipped runs of
section 5.2, must have run, and every one that passed must have left a data
file, or the check ``coverage/data`` fails, because a missing file means an
uninstrumented build. Runs that stop on a failed check write no data, so a
failing run adds nothing.

Line and branch figures are taken over the sources of ``rtl/mps_rtl.f`` only,
so the bound checkers, the macro models and the testbenches do not count. A
point counts once for its source line, summed over every instance and every
parameter set of its module. The runs at 64 ports (the three scheduler runs
of the large build and the unit runs at 64 ports) are counted together with
the others, so a point is hit when a run of either size hit it. ``make
coverage`` also prints the line and branch totals of the runs at 64 ports
alone and of the other runs alone. Each of these counts only the points that
its own builds hold. A line is hit when any statement on it ran. The
branches are the two arms of every if and of every conditional operator, and
case items count as lines. Continuous assignments without a conditional
operator carry no point. The target passes when at least 90% of the lines
and 90% of the branches are hit.

A failing check that is listed in ``dv/known_failures.txt`` (as
``coverage/line``, ``coverage/branch`` or ``coverage/cover``) is still printed
as FAIL with its figure, but does not fail the target.

5.1 Cover plan
--------------

Every cover property and covergroup bin that the runs' user coverage holds is
counted against ``dv/coverage/cover_plan.txt``. Each line of the plan names
one point and then gives either ``-``, when the point must be hit, or the
reason it may stay unhit. The names are built from the simulator's coverage
data as the following table shows.

=================== ================================================ ==========================
Point               Name                                             Example
=================== ================================================ ==========================
Cover property      ``<module>.<label>``                             ``mps_sel_chk.cov_held_wins``
Covergroup bin      ``<file>.<covergroup>.<coverpoint>.<bin>``       ``tb_top.cg_load.cp_port.low``
Cross bin           ``<file>.<covergroup>.<cross>.<bin>_x_<bin>``    ``tb_top.cg_load.x_pc.low_x_auto_0``
=================== ================================================ ==========================

A cover property counts when any instance of its module, under any parameter
set, hits it. A cover property needs a label, because an unlabelled one has
no name in the data and fails the check. The data names a covergroup bin by
covergroup, coverpoint and bin only, so the name of the source file that
declares the covergroup stands in front (without ``.sv``). Under the rule of
one module per file this is the module name. Automatic bins are named
``auto_0``, ``auto_1`` and so on.

The check ``coverage/cover`` fails on a plan point that is not in the data,
on a point of the data that is missing from the plan, on a required point
that was not hit, and on an empty plan with no point in the data. It prints
how many points were hit, how many are required and how many are listed with
a reason, and prints every listed reason.

5.2 Exclusions and skipped runs
-------------------------------

Every exclusion is a range of lines in ``dv/coverage/exclusions.txt`` with its
reason. Only constant functions are excluded. They are called for parameters
and generate conditions alone, so they are evaluated at elaboration and never
run. The following table lists them.

============================== ========= =====================================================
File                           Lines     Functions
============================== ========= =====================================================
``rtl/common/mps_ram_sp.sv``   31-78     Macro choice (``kind_depth`` to ``best_kind``)
``rtl/common/mps_ram_1r1w.sv`` 33-71     Macro choice (``kind_depth`` to ``best_kind``)
``rtl/sched/mps_rnd.sv``       34-121    LFSR lengths and taps, state width check
``rtl/csr/mps_csr_stats.sv``   115-127   ``extended_word``, called with a genvar
============================== ========= =====================================================

A run of ``make test`` that is built without coverage is listed with its
reason in ``dv/coverage/skipped.txt``, and ``make coverage`` neither requires
nor counts data of it. No run is listed at present, so the three 64-port
scheduler runs (``uniform64_s3``, ``seed64_s15`` and ``mcast64_s27``) are
counted with the rest.

5.3 Results
-----------

The following table gives the figures of ``make coverage`` in the CI run of
this release, taken from the runs of ``make test`` after the exclusions, per
directory of ``rtl/``. The interfaces and packages carry no point.

========== ======= ======= ======= ========== ========== ==========
Unit       Lines   Hit     Line %  Branches   Hit        Branch %
========== ======= ======= ======= ========== ========== ==========
common     41      41      100.0   26         26         100.0
csr        290     290     100.0   78         78         100.0
egr        412     412     100.0   168        168        100.0
ing        243     243     100.0   104        103        99.0
sched      662     662     100.0   164        164        100.0
top        8       8       100.0   4          4          100.0
vbm        575     575     100.0   208        208        100.0
xbar       40      40      100.0   12         12         100.0
Total      2,271   2,271   100.0   764        763        99.9
========== ======= ======= ======= ========== ========== ==========

The one branch never taken is the saturation of the cell timeout counter in
the ingress (``elapsed_q`` held at its maximum), which no run holds a cell open
long enough to reach. The runs at 64 ports alone hit 99.6% of their 1,683
lines and 98.7% of their 550 branches, and the runs below 64 ports alone the
figures of the table. The same CI run hit 60 of the 60 cover points of the
plan, the bins of searchers 4 to 7 included, and every run left its data.

6. Proofs and Assertions
========================

``make formal`` proves five harnesses at four ports: the fill with its
request-grant-accept round and multicast heads (``dv/formal/fill``), the
selector (``dv/formal/sel``), the ingress timeout bounds (``dv/formal/ing``),
the linked lists of the buffer manager with flushes (``dv/formal/vbm``) and
the credit invariant of one egress (``dv/formal/egr``). ``make formal
FORMAL_JOBS=dv/formal/egr/egr.sby`` runs one harness alone.
The proof tools take only immediate assertions, so every proved property is
written again as a concurrent assertion in the bound checker of its unit
(``rtl/mps_sva.f``). The checkers run in every simulation of ``make test`` and
``make test-alt``, at the sizes of the builds and under the traffic of the
testbenches.

The fill proof is split by the 16-bit head ages that pick the multicast
nominee. The grant task (``grants_kind``) proves every grant property by
k-induction with the registered age results of the nomination as cut points,
so it holds for any ages, and assumes only that the age order is a strict weak
order, which a task of its own (``age_order``) proves by k-induction. The age
properties (``age_bmc16``) are a bounded proof of 16 cycles from reset,
because their k-induction at depths 10 and 16 had not closed after several
minutes. The reach task holds the cover statements only. The unit document of
the scheduler gives the run times.

The following table gives every proved property with the checker assertions
that state it in simulation. The checker of the fill counts the cells owed to
every output itself, where the proof assumes that an egress returns only owed
credits, so in simulation the assertion also checks the egress. The checker of
the buffer manager follows the first cell enqueued while no cell is followed,
where the proof lets the solver pick any cell. The ingress bounds hold while
the buffer manager has been ready in every phase 0 since reset, which the
proof assumes throughout.

The egress proof keeps the full 64-cell buffer, the class lists and the
credit return of the RTL. The cell RAM, the sequencer and the realigner are
replaced by modules whose outputs the solver chooses freely in every cycle,
so the proof holds for any cell bytes and any order and timing of the byte
stream. The rest of the switch is a credit counter that takes one credit per
grant and gets one back per ``credit.ret`` pulse, and a lane that delivers
each granted cell as eight consecutive beats at any time after its grant.
The invariant of section 13.7 of the interface specification is proved by
induction of depth 1 together with helper invariants on the list position of
every slot, the free list, the arrival numbers, the pick of the loader and
the input register. Each group, or part of a group, is a task of its own,
twelve in all, and a group over the slots is asserted for one slot or pair
of slots that the solver chooses freely. A cover task reaches a discarded
cell, a null cell removed in the cycle in which a read cell leaves, and a
load that takes class 2 ahead of a nonempty class 0, each within 20 cycles.
A thirteenth task compares the watchdog pulse, the paused bits, the pause time
and the fired flag with a model of the rule of section 13.10.
With one return dropped where a null cell and a read cell meet, the credit
task fails, and a bounded run of 16 cycles finds the lost credit.

================= ================================================= ======================================
Proof             Property                                          Checker assertions
================= ================================================= ======================================
fill grants       One grant per input and slot, in phase 6 only,    ``mps_fill_chk.grant_phase``,
                  and the issued grant equals the grant port        ``issue_match``
fill grants       A unicast grant takes an enabled, unmasked,       ``mps_fill_chk.unicast_legal``
                  nonempty and credited edge, and the output
                  names the input as its source
fill grants       Round grants only between ports that the          ``mps_fill_chk.round_between_free``,
                  matching, releases and reservations left free     ``unicast_legal``
fill grants       Multicast and release grants only for a valid     ``mps_fill_chk.multicast_legal``,
                  head of an active input, a release only with an   ``release_empty``
                  empty residual
fill grants       No multicast copy to an output outside the        ``mps_fill_chk.multicast_unblocked``
                  residual or blocked for the class of the grant
fill grants       No output in two unicast grants                   ``mps_fill_chk.unicast_legal``
                                                                    (one source per output)
fill grants       At most one source per output after the accept    ``mps_fill_chk.one_source``
fill grants       Every granted output is enabled, has credit and   ``mps_fill_chk.output_legal``
                  belongs to a unicast or multicast grant
fill grants       Counter, pending returns and owed cells of every  ``mps_fill_chk.credit_conserved``,
                  output add up to 64, the counter within 0 to 64   ``credit_range``
fill grants       A full inactive output has no grant and no cell   ``mps_fill_chk.full_no_grant``,
                  owed                                              ``full_nothing_owed``
fill grants       Crossbar selects in phase 0 only                  ``mps_fill_chk.select_phase``
fill grants       An input nominates exactly when it has a ready    ``mps_fill_chk.nominee_ready``
                  head, and then a ready head
fill grants       p(i) moves as step 8 of the fill states           ``mps_fill_chk.pointer_update``
fill order        The age order read by the nomination is a strict  (proof only, assumed by fill grants)
                  weak order
fill age          The nominee is the oldest ready old head, equal   ``mps_fill_chk.nominee_oldest``,
                  ages in the order from p(i), or without one the   ``nominee_ready``
                  first ready head from p(i) (bounded, 16 cycles)
fill age          The aged flag is the old flag of the nominee      ``mps_fill_chk.aged_exact``
                  with a nonempty residual (bounded, 16 cycles)
fill age          A valid head at an enabled input holds its age    ``mps_fill_chk.nominee_oldest``
                  at 65,535 (bounded, 16 cycles)                    (checker's own held flags)
sel argmax        The chosen sum is never below the held            ``mps_sel_chk.a_not_below_held``,
                  matching's, the choice is the argmax with the     ``a_argmax``,
                  lowest index among equal sums, and the chosen     ``a_chosen_is_candidate``
                  matching is that candidate
sel sums          The chosen matching is a permutation              ``mps_sel_chk.a_chosen_permutation``
sel sums          One result in phase 4 of every slot after the     ``mps_sel_chk.a_result_phase``,
                  first, and none at other times                    ``a_result_every_slot``
sel sums          The candidates are the previous choice, the       ``mps_sel_chk.a_candidates``
                  searchers' results and the random permutation
sel sums          Corrected weights are the previous slot's grants  ``mps_sel_chk.a_corrections``
                  weighed under the new snapshot
sel sums          Every candidate sum is the sum of its weights     ``mps_sel_chk.a_sums``
                  under the snapshot of its slot, granted edges
                  corrected
ing               A due open cell closes within 11 cycles           ``mps_ing_chk.a_open_bound``
ing               A closed cell leaves within 31 cycles             ``mps_ing_chk.a_queue_bound``
ing               The timeout flag agrees with an independent count ``mps_ing_chk.a_timer_exact``
ing               A cell due in the cycle before stays open only    ``mps_ing_chk.a_open_exact``
                  while no FIFO entry is free
ing               At most four cells in the FIFO                    ``mps_ing_chk.a_no_overflow``
ing               One row write per cycle                           ``mps_ing_chk.a_one_row_write``
ing               No cell from an inactive input                    ``mps_ing_chk.a_no_cell_inactive``
ing               A quiet input is inactive and holds no open or    ``mps_ing_chk.a_quiet_inactive``,
                  closed cell                                       ``a_quiet_empty``
vbm               Every cell is queued, free, unused or in flight   ``mps_vbm_chk.a_count``
                  exactly once
vbm               Every cell moves only from the state that its     ``mps_vbm_chk.a_ownership``,
                  step expects, and a splice moves the whole queue  ``a_splice_nonempty``
vbm               A followed cell leaves its queue after exactly    ``mps_vbm_chk.a_order``,
                  the cells ahead of it, and no other entry is      ``a_tag_single``
                  that cell meanwhile
vbm               Nonempty flags equal the queue lengths            ``mps_vbm_chk.a_nonempty``
vbm               One access per head, tail and link RAM port and   ``mps_vbm_chk.a_head_port``,
                  cycle                                             ``a_tail_port``, ``a_link_port``
vbm               The link word ahead of a followed cell names it   ``mps_vbm_chk.a_link_word``
                  with its group and cont bits
egr               Credit counter, cells in flight and cells held    ``mps_egr_chk.a_credit_account``,
                  at the egress add up to 64, the held cells are    ``a_held_bound``, ``a_list_total``,
                  the class lists, the cell being written and the   ``a_slot_free``
                  cell being loaded, and a cell arrives only with
                  a free slot (64-cell buffer, cell bytes and byte
                  stream free)
egr watchdog      The watchdog pulses as section 13.10 of the       ``mps_egr_chk.a_watchdog_paused``,
                  interface specification gives for any pause,      ``a_watchdog_once``,
                  enable and WATCHDOG_SLOTS sequence, once per      ``a_watchdog_per_pause``
                  pause, with W saturating at 65,536 (k-induction,
                  depth 1)
================= ================================================= ======================================

The assertions ``credit_conserved``, ``full_nothing_owed``,
``a_result_every_slot``, ``a_candidates``, ``a_corrections``, ``a_sums``,
``a_quiet_empty`` and ``a_tag_single`` were added for this table. Each was seen
to fail in the second simulator on a copy of the RTL with one planted fault.

7. Cover Points
===============

The bound checkers hold the cover points of the test plan that lie inside the
units, as labelled cover properties and one covergroup. A point is named
``<module>.<label>``, or ``<module>.<covergroup>.<coverpoint>.<bin>`` for a
bin, and any instance that hits it counts. ``dv/coverage/cover_plan.txt`` lists
every point with the reason it may stay unhit, or a dash where every run of
``make coverage`` together must hit it.

The following table gives the points and the condition that each counts.

========================================== ==============================================================
Point                                      Condition
========================================== ==============================================================
``mps_sel_chk.cov_tie``                    Two or more candidates share the largest sum of a computation
``mps_sel_chk.cg_winner.cp_winner``        Winner of every computation, with the bins ``held``,
                                           ``searcher[s]`` for each searcher s of the build and
                                           ``random``
``mps_fill_chk.cov_round_with_kept``       A round grant in the slot of a unicast grant on a chosen edge
``mps_fill_chk.cov_copy_with_unicast``     A multicast copy in the slot of a unicast grant
``mps_fill_chk.cov_reserved_with_unicast`` An output reserved by an aged head in the slot of a unicast
                                           grant
``mps_fill_chk.cov_release_with_unicast``  A release grant in the slot of a unicast grant
``mps_fill_chk.cov_credit_zero``           An output without credit
``mps_fill_chk.cov_incast_no_credit``      Every input holds cells for one output that has no credit
``mps_vbm_chk.cov_flush_enqueue``          A flush event in the slot of an enqueue event
``mps_vbm_chk.cov_flush_dequeue``          A flush event in the slot of a dequeue event
``mps_vbm_chk.cov_flush_grant``            A flush of the edge of a unicast grant of the same slot
``mps_vbm_chk.cov_grant_input_off``        A unicast grant reaches an input that is disabled and flushing
``mps_vbm_chk.cov_grant_output_off``       A unicast grant of an active input reaches a disabled output
``mps_ing_chk.cov_pack_across``            A cell leaves with bytes of two packets
``mps_ing_chk.cov_timeout_close``          The timeout closes a partial cell
``mps_ing_chk.cov_format_inner``           A non-last beat with partial tkeep
``mps_ing_chk.cov_format_last``            A last beat with non-contiguous tkeep
``mps_ing_chk.cov_format_first``           A format error on the first beat, so the packet is dropped
``mps_ing_chk.cov_format_truncate``        A format error on a later beat, so the packet is truncated
``mps_ing_chk.cov_dest_missing``           A unicast packet to an output that the build lacks
``mps_ing_chk.cov_dest_disabled``          A unicast packet to a disabled output
``mps_ing_chk.cov_group_empty``            A multicast packet to a group without outputs
``mps_egr_chk.cov_fifo_full``              An egress FIFO holding 64 cells
``mps_egr_chk.cov_discard``                A held cell of a terminated source discarded in a paused class
``mps_egr_chk.cov_returns_meet``           Two or more credit returns due in one cycle
``mps_fill_chk.cov_blocked_partial``       A multicast grant without free set that leaves a blocked
                                           output in the residual
``mps_fill_chk.cov_blocked_waiting``       A valid head of an enabled input passed over at nomination
``mps_fill_chk.cov_ineligible_chosen``     A chosen edge with cells that is not eligible
``mps_fill_chk.cov_nominate_turn``         An input nominates another class while its head of the
                                           class nominated before is still valid
========================================== ==============================================================

Every point marked with a dash was hit in a run of the unit and scheduler
testbenches of the small build with user coverage: the selector points in the
scheduler runs (``tie16_s5`` and ``uniform16_s1`` hit every bin of the build),
the fill points in the fill runs (``cov_incast_no_credit`` in ``ports4_s1``
and ``ports4_s2`` only), the buffer manager points in its disable runs
(``out_disable_s17`` to ``large_disable_s22``), the ingress points in most
ingress runs and ``cov_fifo_full`` in eleven egress runs. The bins
``searcher[4]`` to ``searcher[7]`` exist only in the 64-port build, and its
three scheduler runs hit each of them.

8. Second Simulator
===================

``make test-alt`` builds and runs every testbench of ``make test BUILD=small``
in the second simulator, one build per run, with the bound checkers of
``rtl/mps_sva.f``. ``mps_top`` starts from random state in two-state form, as
in the first simulator, because the top-level testbench checks that the flops
behind its outputs start randomized. The unit testbenches start from unknown
values. A run passes on the same closing line as in the first simulator. The
two simulators draw different random sequences from the same seed, so a random
run covers different stimulus in each.

The following table gives the result of every testbench on this release. A
64-port scheduler run takes under two minutes there.

========== ====== ======== ======== ======= =========================================
Testbench  Runs   Built    Passed   Failed  Not run
========== ====== ======== ======== ======= =========================================
top        30     yes      30       0       none
sched      33     yes      32       1       none
fill       7      yes      7        0       none
vbm        22     yes      22       0       none
egr        22     yes      22       0       none
ing        19     yes      19       0       none
srch       3      yes      3        0       none
rnd        3      yes      3        0       none
grd        4      yes      4        0       none
wgt        4      yes      4        0       none
csr        6      yes      6        0       none
xbar       4      yes      4        0       none
ram        3      yes      3        0       none
========== ====== ======== ======== ======= =========================================

The one failing run is ``sched/search16_s13``, which fails in the first
simulator as well and for the same reason: the greedy candidate wins so many
computations of this diagonal run that the searchers stay below the run's
floor of searcher wins, while every candidate, sum and grant matches the
model.
