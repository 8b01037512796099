==============================================
Scheduler Weights and Fill (mps_wgt, mps_fill)
==============================================

1. Design
=========

1.1 Overview
------------

``mps_sched`` wraps the scheduler so that it can run alone in the slot-level
harness. It connects six units through internal interfaces. ``mps_wgt`` keeps
the per-edge ledger and loads one weight snapshot per slot. ``mps_srch``,
``mps_rnd``, ``mps_grd`` and ``mps_sel`` form the candidates and choose a
matching. ``mps_fill`` turns the chosen matching into grants, runs the
request-grant-accept round and the multicast fanout (in ``mps_fill_round`` and
``mps_fill_mcast``, with the arbiter ``mps_fill_arb``), keeps the output
credits and drives the crossbar selects. The searchers, the random candidate,
the greedy candidate and the selector have a document of their own.

The following table lists the internal interfaces of the wrapper.

================= ============== ======================= ==================================
Interface         Type           Driver                  Readers
================= ============== ======================= ==================================
``snap``          mps_snap_if    mps_wgt                 mps_srch, mps_grd, mps_sel
                                                         (weight), mps_fill
                                                         (avail_nonzero)
``issue``         mps_issue_if   mps_fill                mps_wgt, mps_sel
``random_perm``   mps_match_if   mps_rnd                 mps_sel
``chosen``        mps_match_if   mps_sel                 mps_fill
``search_start``  mps_match_if   mps_sel                 mps_srch
``search_perm``,  logic arrays   mps_srch                mps_sel
``search_weight``
``greedy_perm``   mps_match_if   mps_grd                 mps_sel
``ledger_elig``,  logic arrays   mps_wgt                 mps_fill
``ledger_gif``
================= ============== ======================= ==================================

The blocked copy ``block`` enters at the wrapper port and is read by
``mps_fill`` alone. The eligible counts enter with the queue events and are
registered in the ledger of ``mps_wgt``.

The wrapper ports are those of the Interface Specification (section 12). The
observation port carries ``NUM_SEARCHERS`` + 3 candidates in index order: the
held matching, the searchers, the random candidate and the greedy candidate.

1.2 Computation timing
----------------------

The following table gives the steps of computation k that these units take,
in cycles from the first cycle of slot k. Snapshot k is loaded at the end of
cycle -1 and the crossbar select follows 24 cycles later.

====== ======================== =========================================================
Cycle  Slot and phase           Step
====== ======================== =========================================================
6      slot k, phase 6          Ledger k: events, eligible counts, grants of computation
                                k - 1, credits
7      slot k, phase 7          Weights under ledger k, loaded as snapshot k + 1. Age,
                                old flag and held age of every multicast head
8      slot k + 1, phase 0      Readiness of every multicast head under the blocked copy
                                B_k, nomination of one head per input
9      slot k + 1, phase 1      Nominated residual, release and aged flag of computation
                                k, open residual under B_k
10     slot k + 1, phase 2      Aged reservations
11     slot k + 1, phase 3      Base requests of ledger k
12     slot k + 1, phase 4      C_k arrives on ``chosen``, edge drop and grant arbiters
13     slot k + 1, phase 5      Accept and multicast arbiters, grant registers loaded
14     slot k + 1, phase 6      Grants presented, ledger k + 1, first select stage
22     slot k + 2, phase 6      Selects move to the second stage
24     slot k + 3, phase 0      ``xsel.valid`` and ``xsel.input_port`` presented
====== ======================== =========================================================

Ledger k and the multicast heads after update k hold from the end of cycle 6
to the end of cycle 14, so every fill step reads them without a copy. The
blocked copy B_k holds from cycle 6 to cycle 13 and is read in cycles 8 and 9.

1.3 Slot phase copies
---------------------

The scheduler units do not decode the broadcast phase into their loads. Every
phase strobe is decoded from the next phase (``slot.phase`` + 1) into flops of
the unit that uses it, which reset to the decode of phase 0. Where a strobe
enables a whole row of edges or a column of outputs, the flop is replicated
once per input or output, and the searchers' flags once per searcher.
``mps_wgt`` and ``mps_fill`` also keep their own copy of the slot counter for
the head ages, as the buffer manager keeps its stamp. The copy of
``mps_fill`` counts the next slot from phase 7 on, one phase early, so that the
ages are ready before the nomination. Each copy equals its decode of the
broadcast in every cycle after the shared reset, so the cycle
plan above holds unchanged, and the checkers assert this equality. The copies
carry the keep attribute, because synthesis would otherwise merge them.

2. Weight Unit
==============

2.1 Ledger
----------

Every edge keeps four counts in flops. The representation differs from the
ledger of the specification but is exact. The following table gives the fields.

============ ======= ==================================================================
Field        Bits    Content
============ ======= ==================================================================
surplus      12      occ - gif in two's complement, from -3 to NUM_CELLS (1,024)
gif          2       Grants in flight (at most 1 in legal operation)
age          16      (T - ts) mod 2^16 of the head cell
e            2       Eligible count of the buffer manager, 0 to 3
============ ======= ==================================================================

gif is the count of grants in flight of the specification's ledger (section
6.1): unicast grants applied at an update and not yet answered by a dequeue
event. The dequeue event of a grant presented in slot s comes in phase 6 of
slot s + 1, so after update s gif is 1 on the edge granted in slot s and 0 on
every other edge of the input. Multicast and release grants are not counted.
An edge is eligible while e > gif, and e is taken from ``qevt.elig`` at the
same update as the events, so both sides of the compare belong to ledger k.
With every class unblocked e is min(3, occ), and because gif never exceeds 1,
e > gif holds exactly when avail > 0.

At the end of phase 6 each edge applies the events of its input in one step.
An enqueue adds 1 to the surplus, a null dequeue adds 1, a grant subtracts 1,
and gif follows grants and dequeues. A flush event sets the surplus to -gif
after these, which is occ = 0. A dequeue event loads the age T - deq_head_ts,
else an enqueue event loads T - enq_head_ts, else the age increments by 1,
which is the same as keeping ts while T advances. The two subtractions
T - head_ts are formed once per input, not per edge.

The surplus is negative only after a flush, while the null dequeues of the
grants in flight are still to come. avail is the surplus when it is positive
and 0 otherwise, so the sign bit and a zero test give ``avail_nonzero``.

The ages are not reset. Every edge with avail > 0 has had a queue event since
reset, which loaded its age, and the weight reads the age only when avail > 0.

The enables, weight mode, age threshold and age boost are sampled at the same
edge, so the weights of ledger s use the configuration of phase 6 of slot s.
``snap.avail_nonzero`` is the OR of the avail bits and changes only at the end
of phase 6. The e and gif fields leave the unit unchanged on ``ledger_elig`` and
``ledger_gif`` for the fill, which makes its own compare.

2.2 Weight function
-------------------

In phase 7 every edge computes its weight from registers only: C(avail) and the
threshold compare of the age in parallel, then one 8-bit saturating add of the
boost (queue-length mode) or of 1 to C(age) (age mode), and the zero gate of
avail, e > gif, the enables and ``issue.credit_nonzero``. The 2-bit compare
runs beside the zero test of the 12-bit surplus, so the gate gains one input
and no level on the path through C().

An ineligible edge weighs 0 in both weight modes. Because the corrected
weights of ``mps_sel`` are read from the next snapshot (specification section
8.2), they also weigh 0 for an edge that the grants of computation k - 1 have
made ineligible. The weight of an eligible edge still takes avail, which
counts the cells of blocked classes. ``snap.weight`` loads at the
end of phase 7 and resets to zero. Keeping avail and age instead of occ and ts
removes two carry chains from this cycle, which leaves about one 16-bit compare
and one 8-bit add in series.

3. Fill
=======

3.1 Cycle plan
--------------

The fill carries out the eight steps of the Interface Specification (section
8.4) once per computation. Only the edge drop and the later steps depend on the
chosen matching, so the steps that read ledger k and the heads alone run in
phases 0 to 3 of slot k + 1, before C_k arrives in phase 4. Each phase ends in
registers, and every stage loads in its own phase only.

The following table gives the work of each phase of slot k + 1.

====== ===================================================================================
Phase  Work
====== ===================================================================================
7      Age of every head of every input (slot k), held age flag, old flag and the
       pairwise order of the four ages of each input
0      Residual of every class (load for heads with the loaded flag clear, drop of
       disabled outputs), readiness of every head, nominated class from the old flags,
       the age order and p(i) (``mps_fill_mcast``)
1      Residual of the nominated class, release, aged flag of the nominated head, open
       residual
2      Reservation of the credited outputs of every aged open residual, ORed per output
3      Open inputs (enabled, neither released nor reserving), open outputs (enabled,
       credited, not reserved) and the base requests, avail AND e > gif AND open input
       AND open output (``mps_fill_round``)
4      Kept edge of every input read from the base requests at C_k(i), kept outputs,
       free ports, requests of the round, one grant arbiter per output
5      One accept arbiter per input and, beside them, two multicast arbiters per output
       on the open residuals. Multicast grants masked by the remaining outputs, residual
       update and free bit.
       Grant and select registers, pointers, residuals and flags loaded
6      Grants presented on ``grant`` and ``issue``, ledger k + 1
====== ===================================================================================

Synthesized alone at N = 64, with registered inputs and outputs, the fill
meets the 425 MHz clock at the slow corner by the estimate of the layout. Its
latest paths run through phase 5.

The nomination takes phase 0, which the fill left unused, so that the OR of
64 credited and unblocked residual bits and the class priority do not lengthen
phase 1. Phase 0 registers only the nomination (a flag, the class and its
one-hot copy), and phase 1 forms the class residuals again and takes the
nominated one through a 4-to-1 AND-OR select ahead of the zero test. The
state that both phases read (heads, held residuals, enables, credits, B_k and
p(i)) holds from the end of phase 6 to the end of phase 5.

The multicast candidates are known at the start of phase 5, because an input
that is offered any round grant always accepts one. An input is a candidate
when it has a nominated head, is not released, keeps no edge and was offered no
round grant. The multicast arbiters therefore run beside the
accept arbiters, and only the final mask waits for the accepted outputs.

The edge drop and the round use one base request per edge, so an ineligible
edge is empty to both. The e > gif compare sits in phase 3 beside the zero
test of avail and adds no logic to phases 4 and 5.

A head of class c is ready in phase 0 when it is valid at an enabled input and
its residual R(i, c) is empty or holds an output with credit whose bit
B_k(o, c) is clear. When an old head is ready, the input nominates the ready
old head with the largest age. Class c wins when no other ready old head d is
older, or of equal age and ahead of c in the order from p(i). Otherwise the
ready flags are rotated by p(i), the first set one is taken, and p(i) is added
back to give the nominated class. A head whose remaining outputs are all
blocked or without credit is passed over and waits, and the next ready class
of the input is nominated instead.

The ages are taken in phase 7 of slot k, from the heads after update k, the
slot count of slot k + 1 and MC_AGE_THRESHOLD of ledger k, which all hold from
the end of phase 6. Each input registers four old flags and twelve
greater-than flags, one for each ordered pair of classes, so phase 0 adds only
a few gates of 4-bit logic behind the ready flags, and no 16-bit compare.
Without the age order, a head that is ready only in some slots could be passed
over for ever, because the pointer could stand on another ready class in each
slot where it is ready.

In phase 1 every input also registers its open residual, the nominated residual
without the outputs blocked for the nominated class. Reservations and multicast
requests read the open residual, while release, the free bit and the residual
update read the whole residual. A blocked output therefore stays in the
residual and is never granted. Because a nominated head with a nonempty
residual holds a credited, unblocked output, an aged nominated head always
reserves.

3.2 Arbiters
------------

Every arbiter picks the first set request at or after its pointer, modulo N.
It masks the requests with a thermometer of the positions at or above the
pointer, finds the lowest set bit of the masked and of the unmasked requests
with a parallel prefix OR of log2(N) levels, and takes the masked result
when it is not empty. There is no chain through the N positions. The
arbiter also encodes the index of its grant with one OR tree per bit, and the
pointer takes that index plus 1.

The following table lists the arbiters of one fill.

================ ======= ============= ============= ==============================
Arbiter          Count   Requests      Pointer       Phase
================ ======= ============= ============= ==============================
Grant            N       Inputs        g(j)          4
Accept           N       Outputs       a(i)          5
Multicast, aged  N       Inputs        m(j)          5
Multicast, any   N       Inputs        m(j)          5
================ ======= ============= ============= ==============================

Output j takes the aged arbiter's choice when any aged candidate holds j in
its open residual, and the other arbiter's choice otherwise.

3.3 Pointers and residual state
-------------------------------

The following table gives the state that lasts from one computation to the
next. Every field resets to zero, and it changes only at the end of phase 5 of
a slot that carries a computation.

================ ================ ======================================================
State            Bits             Update
================ ================ ======================================================
g(j)             log2(N) x N      i + 1 when output j's grant to input i is accepted
a(i)             log2(N) x N      j + 1 when input i accepts output j
m(j)             log2(N) x N      i + 1 when output j is a copy granted to input i
R(i, c)          N x 4 x N        Nominated class: residual after the step 8 update.
                                  Other classes: residual after the step 1 load and
                                  drop. All cleared at a computation or ledger update
                                  that finds input i inactive
loaded(i, c)     4 x N            Set with a valid head, cleared by a free or release
                                  grant of class c and when input i is inactive
saturated(i, c)  4 x N            Head age at 65,535, cleared when the head leaves and
                                  when input i is inactive
p(i)             2 x N            c(i) + 1 when the nominated head leaves, or is not
                                  aged and gets no grant. c(i) after a multicast grant
                                  without free and when an aged head gets no grant.
                                  Unchanged without a nomination
================ ================ ======================================================

The head age is T - ts in 16 bits, where T is the slot counter of slot k + 1.
The fill's copy of the slot counter runs one phase ahead, so it holds T from
phase 7 of slot k. In phase 7 the saturated flag of every valid head at an
enabled input is set when T - ts is 65,535, or when the flag was already set,
and it is cleared at an inactive input. The flag forces the age to 65,535 until
a free or release grant of its class clears it. Without it, the 16-bit
difference would wrap to 0 one slot later. Every input has four subtractors,
and a head is old when its age is at least MC_AGE_THRESHOLD as sampled at the
update of ledger k. The aged flag of phase 1 is the old flag of the nominated
class.

The fill reads the four heads of every input after the update, so a head that
left in slot k + 1 has already been replaced by the next cell of its class when
computation k + 1 reads it.

3.4 Grants
----------

The grant registers load at the end of phase 5 and clear at the end of
phase 6, so a grant is seen in phase 6 only. The kind is release for a
released input, unicast for a kept edge or an accepted round grant, and
multicast for an input granted one or more outputs in step 7. The following
table gives the grant fields.

======================== ==================================================================
Field                    Value
======================== ==================================================================
``grant[i].kind``        GRANT_NONE, GRANT_UNICAST, GRANT_MULTICAST or GRANT_RELEASE
``grant[i].output_port`` Output of a unicast grant, 0 for the other kinds
``grant[i].free``        Set on a multicast grant that empties the residual
``grant[i].mc_class``    Nominated class on a multicast or release grant, 0 for the others
``issue.grant_valid``    Unicast grants only, kept edges and round grants
``issue.grant_output``   Same register as ``grant[i].output_port``
======================== ==================================================================

Multicast and release grants stay out of ``issue``, so the ledger and the
corrected weights see the unicast grants alone.

3.5 Credits and statistics
--------------------------

Each output has a 7-bit credit counter, 64 after reset. Returns of phases 7
to 5 collect in a 3-bit count. At the end of phase 6 the counter takes
credit - grant + count + the return of phase 6, and the count clears. The
grant term is 1 for a unicast grant or a multicast copy at the output and 0
otherwise, and a release grant takes no credit. ``issue.credit_nonzero`` is the
counter after that update. ``stat[j].no_credit`` pulses in phase 7 when the
update has left the counter of output j at 0.

``port[j].credit_full`` is set while output j is inactive in the registers,
the last ledger update sampled it inactive, and its counter is 64. Grants in
phase 5 read the enables of the last update, so once that update saw output j
inactive, every grant to j has already been taken from the counter, and a
counter of 64 then means no grant or cell of output j is in flight.

3.6 Crossbar selects
--------------------

In phase 5 every output encodes the input that it is granted to, as a kept
edge, an accepted round grant or a multicast copy. The result loads into a
register with the grants, moves into the first of two select stages at the end
of phase 6, and the stages shift at each such edge. ``xsel.valid`` is a
register that takes the second stage at the end of phase 7 and is cleared at
the end of phase 0, so it carries the second stage in phase 0 only, and the
grants of slot k + 1 steer the lanes in slot k + 3. One input can feed several
outputs.

4. Storage
==========

The following table gives the flops of both units per build.

============================================ =========== ===========
Storage                                      N = 16      N = 64
============================================ =========== ===========
Ledger (surplus, gif, age, e), 32 bits/edge  8,192       131,072
Snapshot, 8 bits per edge                    2,048       32,768
Sampled configuration in mps_wgt             57          153
Fill (state, stages, grants, credits)        3,681       40,401
Phase strobe and slot counter copies         194         674
============================================ =========== ===========

5. Assertions and Proof
=======================

The checkers hold the following properties. Each one is a concurrent
assertion in a checker bound to its unit.

========================== ==========================================================
Checker property           Rule
========================== ==========================================================
gif_range                  gif after an update is within 0 and its 2-bit range
occ_nonnegative            occ = surplus + gif never underflows through the events
avail_range                the surplus after an update is within -3 and NUM_CELLS
avail_clamped              avail is the surplus when positive and 0 otherwise
flush_empties              a flush leaves the surplus at -gif, so occ is 0
snapshot_hold              the snapshot changes only at the end of phase 7
avail_hold                 avail_nonzero changes only at the end of phase 6
elig_copy, elig_hold       e takes ``qevt.elig`` at the update and holds until the next
ineligible_zero            an edge with e <= gif in the ledger of the snapshot weighs 0
chosen_phase               ``chosen.valid`` only in phase 4
grant_phase                grants and granted outputs in phase 6 only, so every input
                           makes at most one grant per slot
grant_source               a grant only two cycles after ``chosen.valid``
kept_complete              every open chosen edge of ledger k is granted
unicast_legal              a unicast grant is on an enabled, credited, nonempty edge that
                           is neither released, reserving nor reserved
unicast_eligible           a unicast grant is on an edge with e > gif
multicast_unblocked        no multicast copy goes to an output blocked for the class that
                           the grant names
grant_class_valid          a multicast or release grant names the nominated class, whose
                           head is valid
grant_class_zero           ``mc_class`` is 0 on every other grant and without a grant
one_grant                  a grant of any kind is followed by seven cycles without one
nominee_ready              in phase 1 the nominated class is ready, is the first ready
                           class from p(i) when no ready head is old, and an input
                           nominates nothing only when no head is ready
nominee_oldest             when a ready head is old, the nominated head is old, no ready
                           old head is older, and none of equal age comes before it from
                           p(i), so an old ready head is never passed over for a younger
                           one
aged_exact                 the aged flag is set exactly for a nominated head that is old
                           and holds outputs
pointer_update             p(i) takes c(i) + 1 after a free or release grant and when a
                           head that is not aged gets no multicast grant, c(i) otherwise,
                           and holds without a nomination
nominee_residual           the loaded residual is that of the nominated class
blocked_stable             the blocked copy changes only at the start of phase 6
round_between_free         a round grant joins an input and an output whose chosen edges
                           were both dropped
release_empty,             a release exactly for an enabled input whose nominated head has
release_complete           an empty residual
multicast_legal            a multicast grant copies only outputs of its residual
free_exact                 free is set exactly when the copies empty the residual
issue_match                ``issue`` carries the unicast grants of ``grant``
one_source                 every output is taken by at most one input
output_legal               every granted output is enabled and credited
reserved_to_aged           a reserved output goes to an aged head
credit_range               the counter stays within 0 and 64
credit_flag                ``credit_nonzero`` matches the counter
no_credit_event            ``stat.no_credit`` pulses in phase 7 exactly when the counter is 0
select_phase, select_match selects in phase 0 only, equal to the grants two slots back
ledger_copy, snapshot_copy the phase strobe copies of ``mps_wgt`` equal the decode of
                           ``slot.phase``
phase_copies               the phase strobe copies of ``mps_fill`` equal the decode of
                           ``slot.phase``
stamp_copy                 the slot counter copy of each unit equals ``slot.slot``, in
                           ``mps_fill`` plus 1 in phase 7
full_no_grant              a full output has no grant and a counter of 64
full_holds                 a full output stays full while it is inactive
inactive_cleared           an update that samples an input inactive clears the residual
                           and loaded flag of every class
========================== ==========================================================

The proof takes ``mps_fill`` at four ports with a reset that is free after the
first cycle, free enables and MC_AGE_THRESHOLD, a free availability, free
eligible counts and grants in flight, and a free multicast head per input and
class (valid, fanout and timestamp) that changes only at the end of phase 6, a
free blocked copy that changes only at the start of phase 6, a chosen matching
that is any permutation in phase 4, and credit returns only for cells granted
earlier. The heads are not tied to a buffer manager, so the proof also covers
heads that change without a grant.

The grant task shows that every input makes at most one grant per slot of any
kind, that every output is taken by at most one input, that every unicast
grant and every multicast copy takes an enabled output with credit, that
unicast grants lie on enabled, nonempty edges whose e exceeds their gif, that
no multicast copy goes to an output outside the residual or blocked for the
class that the grant names, that a multicast or release grant names the
nominated class and its head is valid while every other grant carries class 0,
that round grants join only ports whose chosen edges were dropped and that are
neither released, reserving nor reserved, that a release needs an empty
residual, that an input nominates exactly when it has a ready head and then
nominates a ready head, that p(i) moves as step 8 of the fill states, that
credit + pending returns + owed returns stays at 64, so a counter never leaves
0 to 64, and that a full inactive output has no grant and no cell owed. In
this task the old flags, the pairwise age order (older_q) and the held age
flags of ``mps_fill_mcast`` are cut points, which the solver sets freely in
every cycle. The 16-bit age datapath is then unused, and the grant properties
hold for any ages. A cut point only adds behaviour, so the proof holds for the
design. The task assumes one fact about the cut, which the order task proves
by induction for the design: when the nomination reads older_q of an enabled
input, it is a strict weak order, as a comparison of four ages is. Without it
the cut lets the nomination name no class while it flags a nominee.

The age task checks that the nominated head is the oldest ready old head (equal
ages in the order from p(i)) or, without a ready old head, the first ready
head from p(i), that the aged flag is the old flag of the nominated head with
a nonempty residual, and that a valid head at an enabled input holds its age
once it reaches 65,535. It also checks that the old flags and older_q read by
the nomination match the ages of the heads, and that the slot count copy and
the sampled configuration match the slot timer and the ledger. With the age
datapath in place, k-induction at depths 10 and 16 had not closed after
several minutes, so this task is a bounded proof of 16 cycles from reset (two
slots). It runs without cut points.

The following table lists the tasks and their run times with two tasks at a
time on a shared, loaded host.

=============== ========================== =========================================
Task            Engine                     Result
=============== ========================== =========================================
grants_kind     smtbmc yices,              Proved in 206 s (with the age properties
                k-induction of depth 24    in the same task it had not finished
                                           after 544 s)
age_order       smtbmc bitwuzla,           Proved in 17 s
                k-induction of depth 8
age_bmc16       smtbmc bitwuzla,           No failure within 16 cycles, in 537 s
                bounded, depth 16
reach           smtbmc yices, cover,       Every cover reached within 25 cycles, in
                depth 40                   337 s: full matching, partial grant,
                                           grant with a return in the same update,
                                           four selects, round grant, multicast
                                           grant with two copies and free set,
                                           release, reserved output with a partial
                                           multicast grant, full inactive output
                                           beside a residual, partial grant that
                                           leaves a blocked output, input whose
                                           heads are all passed over beside a
                                           unicast grant, round grant after an
                                           ineligible chosen edge, multicast grant
                                           of class 2 while the class 0 head of the
                                           input holds a residual, ready head passed
                                           over for an old head, aged head without a
                                           grant
=============== ========================== =========================================

The reach task holds no assertions, because the other three tasks prove them.

A copy of the RTL whose nominated residual lets a multicast copy reach an
output blocked for the class of the grant fails the grant task in the base
case at cycle 15, on the assertion that no copy goes to a blocked output.

An output out of credit is not covered in the proof, because the counter
needs at least 64 slots to drain. The unit test reaches it.

The fill unit test drives ``mps_fill`` alone at 4 and 16 ports for 10,000
slots per run, and at 64 ports for 3,000 slots. One run resets the fill in
mid-traffic. It plays the selector with a random permutation every slot,
the ledger with random availability, enables and MC_AGE_THRESHOLD, the
egresses with credit returns at varying rates, and the buffer managers with
four multicast queues per input, one per class, whose head leaves on a free or
release grant of its class. Some cells
carry timestamps just below a wrap of the age. Every fourth period of 150
slots runs at an MC_AGE_THRESHOLD of 65,535 while output 0 gets no credit
back, so that heads for output 0 reach an age of 65,535 and hold it. Every grant, issued grant, select, credit flag and no-credit event
is compared with a reference fill that the testbench computes from the
Interface Specification (section 8.4), and a run fails when it has not
reached kept edges, round grants, partial and freeing multicast grants,
releases, reservations, held ages, residual drops, outputs out of credit,
residual clears of inactive inputs and full inactive outputs.

The testbench also plays the ledger's eligible counts and grants in flight,
with e at or below gif on about a fifth of the nonempty edges, gives every
multicast cell a random class and changes the blocked copy at the start of
every phase 6, with 0, 15 or 60 percent of its bits set in each period. A run
also fails when it has not reached ineligible chosen edges and round requests,
partial grants that leave blocked outputs, heads that wait on blocked outputs,
aged heads that leave blocked outputs unreserved, heads passed over by the
nomination, nominations of another class while an earlier nominated head
waits, and releases of classes 1 to 3. Every grant's class is compared as
well.
