===================================
Mariposite-IQS Design Review Record
===================================

1. Scope
========

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was worked as a concrete failing
case, and the plan was changed before the RTL was written. A second reading of
the plan found the cases of section 3. Every row names the test or run that
covers it, or states that the covering test waits for a feature that is not
built yet.

2. First Review
===============

The following table lists the findings of the first review.

==== ============================================================= ======== =================================================================== ==========================================
ID   Failing case                                                  Severity Fix                                                                 Covered by
==== ============================================================= ======== =================================================================== ==========================================
R1   Snapshot k+1 is taken before computation k grants, so the     high     Every candidate is scored on corrected weights, which take the      ``sched/single_cell`` and every
     held matching ties derangements on edges that k has just                granted edges from the next snapshot (specification 8.2).          ``sched`` run, bit for bit against the
     emptied and fill drops them.                                                                                                                model; ``make quality``
R2   An aged multicast head loses its reserved output to the       high     Aged input and its credited residual outputs stay out of the        Not built (multicast). Rule in
     request-grant-accept round, a residual emptied by a disable            round, aged heads first, release grant, a head with no credited    specification 13
     is never freed, a stalled output idles the input.                       output reserves nothing.
R3   Credits restored on enable overfill the egress FIFO.          high     Credits are set only by reset, every cell leaving the FIFO and      FIFO-overflow and credit assertions in
                                                                            every null cell returns one (specification 8.5).                  ``mps_egr_chk`` and ``mps_fill_chk``, on
                                                                                                                                                 in every test; disable sequence not built
R4   The tail of a packet is taken as a new packet after a         high     Ingress follows tlast while disabled, enable at a packet           ``top/reset_mid_packet``; input disable
     re-enable or reset.                                                     boundary, reset shared with the port logic.                        not built
R5   A group table write mid-packet splits a multicast packet.     medium   Fanout read once when the packet's first cell becomes the head.     Not built (multicast)
R6   One open cell per input misses the port rate for short        high     Acceptance mix fixed as lengths uniform over 64 to 9,216 bytes,    ``top/whole_chip``; ``top/envelope``
     packets.                                                               envelope stated (specification 4.3), listed as a limit.           (reported, no pass criterion)
R7   The link RAM needs ten accesses per slot.                     high     Link word carries successor pointer and timestamp, head stamps     ``vbm`` runs with the RAM-port
                                                                            in flops, access plan of at most eight per RAM.                    assertion of ``mps_vbm_chk``
R8   The searcher iteration does not fit two cycles.               high     Lookahead lookups for both outcomes of the current swap.           Not built (searchers)
R9   The next multicast head is presented too late.                medium   Group in the link word, current and next head presented.           Not built (multicast)
R10  A 64-bit LFSR cannot reach every permutation.                 medium   One LFSR per Benes stage, distinct prime lengths above N/2          ``rnd`` runs (all 24 permutations at 4
                                                                            (specification 7.3 to 7.5).                                       ports within a bound)
==== ============================================================= ======== =================================================================== ==========================================

3. Second Review
================

The following table lists the cases of the second reading. Each held for the
plan.

==== ============================================================= ======== =================================================================== ==========================================
ID   Failing case                                                  Severity Fix                                                                 Covered by
==== ============================================================= ======== =================================================================== ==========================================
C1   An input re-enabled during its flush loses packets that it    high     Input disable gets a completion status covering flushes, grants    Not built (input disable). Rule in
     accepted after the enable.                                             in flight and terminations, and enable waits for it.               specification 13
C2   A malformed beat late in a packet merges the packet with the  high     Packet ends carry an error mark, the packet ends at its last good  ``ing`` runs with format errors,
     next one of its key, or leaves it without tlast.                       beat and the egress sends tlast with the error flag (10.1).         ``egr`` error-mark cases,
                                                                                                                                                 ``top/errors``
C3   A multicast release grant meets a unicast dequeue at the      high     The input is taken out of the unicast matching and the round in    Not built (multicast). Rule in
     same input, or waits forever.                                          the slot of its release.                                           specification 13
C4   A stalled output captures an input and starves its traffic    high     Edges to an output without credit weigh 0 in the snapshot and in   ``sched/no_credit``
     to working outputs.                                                    the corrected weights (6.3).
C5   Packed multicast packets may have no cell at which their      medium   A multicast cell with cont set closes at its first packet end.      Not built (multicast). Rule in
     fanout is read.                                                                                                                             specification 4.2
==== ============================================================= ======== =================================================================== ==========================================
