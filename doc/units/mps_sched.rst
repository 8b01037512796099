==============================================
Scheduler Weights and Fill (mps_wgt, mps_fill)
==============================================

1. Design
=========

1.1 Overview
------------

``mps_sched`` wraps the scheduler so that it can run alone in the slot-level
harness. It connects five units through internal interfaces. ``mps_wgt`` keeps
the per-edge ledger and loads one weight snapshot per slot. ``mps_srch``,
``mps_rnd`` and ``mps_sel`` form the candidates and choose a matching. ``mps_fill`` turns the
chosen matching into grants, keeps the output credits and drives the crossbar
selects. The searchers, the random candidate and the selector have a document
of their own.

The following table lists the internal interfaces of the wrapper.

================= ============== ======================= ==================================
Interface         Type           Driver                  Readers
================= ============== ======================= ==================================
``snap``          mps_snap_if    mps_wgt                 mps_srch, mps_sel (weight),
                                                         mps_fill (avail_nonzero)
``issue``         mps_issue_if   mps_fill                mps_wgt, mps_sel
``random_perm``   mps_match_if   mps_rnd                 mps_sel
``chosen``        mps_match_if   mps_sel                 mps_fill
``search_start``  mps_match_if   mps_sel                 mps_srch
``search_perm``,  logic arrays   mps_srch                mps_sel
``search_weight``
================= ============== ======================= ==================================

The wrapper ports are those of the Interface Specification (section 12). The
observation port carries ``NUM_SEARCHERS`` + 2 candidates in index order: the
held matching, the searchers and the random candidate.

1.2 Computation timing
----------------------

The following table gives the steps of computation k that these units take,
in cycles from the first cycle of slot k. Snapshot k is loaded at the end of
cycle -1 and the crossbar select follows 24 cycles later.

====== ======================== =========================================================
Cycle  Slot and phase           Step
====== ======================== =========================================================
6      slot k, phase 6          Ledger k: events, grants of computation k - 1, credits
7      slot k, phase 7          Weights under ledger k, loaded as snapshot k + 1
12     slot k + 1, phase 4      C_k arrives on ``chosen`` and is captured
13     slot k + 1, phase 5      Edge drop against ledger k, grant registers loaded
14     slot k + 1, phase 6      Grants presented, ledger k + 1, first select stage
22     slot k + 2, phase 6      Selects move to the second stage
24     slot k + 3, phase 0      ``xsel.valid`` and ``xsel.input_port`` presented
====== ======================== =========================================================

Ledger k holds from the end of cycle 6 to the end of cycle 14, so the edge
drop in cycle 13 reads the ledger of the specification without a copy.

2. Weight Unit
==============

2.1 Ledger
----------

Every edge keeps three counts in flops. The representation differs from the
ledger of the specification but is exact.

============ ======= ==================================================================
Field        Bits    Content
============ ======= ==================================================================
avail        11      occ - gif, up to NUM_CELLS (1,024)
gif          2       Grants in flight (at most 1 in legal operation)
age          16      (T - ts) mod 2^16 of the head cell
============ ======= ==================================================================

At the end of phase 6 each edge applies the events of its input in one step.
An enqueue adds 1 to avail, a null dequeue adds 1 to avail, a grant subtracts
1 from avail, and gif follows grants and dequeues. A dequeue event loads the
age T - deq_head_ts, else an enqueue event loads T - enq_head_ts, else the age
increments by 1, which is the same as keeping ts while T advances. The two
subtractions T - head_ts are formed once per input, not per edge.

The ages are not reset. Every edge with avail > 0 has had a queue event since
reset, which loaded its age, and the weight reads the age only when avail > 0.

The enables, weight mode, age threshold and age boost are sampled at the same
edge, so the weights of ledger s use the configuration of phase 6 of slot s.
``snap.avail_nonzero`` is the OR of the avail bits and changes only at the end
of phase 6.

2.2 Weight function
-------------------

In phase 7 every edge computes its weight from registers only: C(avail) and the
threshold compare of the age in parallel, then one 8-bit saturating add of the
boost (queue-length mode) or of 1 to C(age) (age mode), and the zero gate of
avail, the enables and ``issue.credit_nonzero``. ``snap.weight`` loads at the
end of phase 7 and resets to zero. Keeping avail and age instead of occ and ts
removes two carry chains from this cycle, which leaves about one 16-bit compare
and one 8-bit add in series.

3. Fill
=======

3.1 Grants
----------

Fill captures ``chosen.perm`` when ``chosen.valid`` pulses in phase 4. In
phase 5 input i is granted output j = C_k(i) when input i and output j are
enabled (as sampled with ledger k), ``snap.avail_nonzero[i][j]`` is set and the
credit counter of j is above zero. The grant registers load at the end of
phase 5 and clear at the end of phase 6, so ``grant[i].kind`` is
GRANT_UNICAST in phase 6 only and GRANT_NONE in every other phase.
``issue.grant_valid`` and ``issue.grant_output`` carry the same registers and
are valid in phase 6 only.

Because C_k is a permutation, at most one input is granted each output. Other
inputs get no grant, because the request-grant-accept round is not built.

3.2 Credits
-----------

Each output has a 7-bit credit counter, 64 after reset. Returns of phases 7
to 5 collect in a 3-bit count. At the end of phase 6 the counter takes
credit - grant + count + the return of phase 6, and the count clears.
``issue.credit_nonzero`` is the counter after that update.

3.3 Crossbar selects
--------------------

In phase 6 every output ORs the indices of the inputs granted to it. The
result loads into the first of two select stages at the end of phase 6, and
the stages shift at each such edge. ``xsel.valid`` is the second stage gated
with phase 0, so the grants of slot k + 1 steer the lanes in slot k + 3.

4. Storage
==========

The following table gives the flops of both units per build.

============================================ =========== ===========
Storage                                      N = 16      N = 64
============================================ =========== ===========
Ledger (avail, gif, age), 29 bits per edge   7,424       118,784
Snapshot, 8 bits per edge                    2,048       32,768
Sampled configuration in mps_wgt             57          153
Fill (capture, grants, credits, selects)     497         2,497
============================================ =========== ===========

5. Assertions and Proof
=======================

The checkers hold the following properties. Each one is a concurrent
assertion in a checker bound to its unit.

========================== ==========================================================
Checker property           Rule
========================== ==========================================================
gif_range                  gif after an update is within 0 and its 2-bit range
occ_nonnegative            occ = avail + gif never underflows
avail_range                avail after an update is within 0 and its 11-bit range
snapshot_hold              the snapshot changes only at the end of phase 7
avail_hold                 avail_nonzero changes only at the end of phase 6
chosen_phase               ``chosen.valid`` only in phase 4
grant_phase                grant kind GRANT_NONE outside phase 6
grant_source               a grant only two cycles after ``chosen.valid``
grant_complete             the grants are exactly C_k on open edges of ledger k
grant_legal                a grant follows C_k on an enabled, credited, nonempty edge
issue_match                ``issue`` carries the same grants as ``grant``
grant_one_per_output       at most one grant per output
credit_range               the counter stays within 0 and 64
credit_flag                ``credit_nonzero`` matches the counter
select_phase, select_match selects in phase 0 only, equal to the grants two slots back
========================== ==========================================================

The proof takes ``mps_fill`` at four ports with a reset that is free after
the first cycle, free enables, a free availability that changes only at the end of phase 6,
a chosen matching that is any permutation in phase 4, and credit returns only
for cells granted earlier. It shows that the grants are a partial permutation
over enabled, credited and nonempty edges of the ledger that fill used, that
grants appear in phase 6 only and selects in phase 0 only, and that
credit + pending returns + owed returns stays at 64, so a counter never leaves
0 to 64. The following table lists the tasks.

=============== ======================= ============================================
Task            Engine                  Result
=============== ======================= ============================================
grants_kind     smtbmc yices, depth 24  Proved by k-induction in about 5 s
grants_pdr      abc pdr                 Proved in two runs, of 80 s and 510 s
reach           smtbmc yices, cover     Full matching, partial grant, grant with a
                                        return in the same update, four selects
=============== ======================= ============================================

An output out of credit is not covered in the proof, because the counter
needs at least 64 slots to drain. The unit test reaches it.

6. Not Built
============

The request-grant-accept round, multicast grants and residuals, the release
grant and the disable sequences of the Interface Specification (section 13)
are not built.
