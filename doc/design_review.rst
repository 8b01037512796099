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
built yet. Test names are the runs of ``make test`` (testbench/run).

2. First Review
===============

The following table lists the findings of the first review.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Snapshot k+1 is taken before computation k grants, so the held matching
       ties derangements on edges that k has just emptied and fill drops them.
     - high
     - Every candidate is scored on corrected weights, which take the granted
       edges from the next snapshot (specification 8.2).
     - Every ``sched`` run, bit for bit against the model, with
       ``sched/uniform16_s1`` and the model test of corrected weights under
       uniform traffic; ``make quality``
   * - R2
     - An aged multicast head loses its reserved output to the
       request-grant-accept round, a residual emptied by a disable is never
       freed, and a stalled output idles the input.
     - high
     - The aged input and its credited residual outputs stay out of the round,
       aged heads come first, a release grant closes an emptied residual, and a
       head with no credited output reserves nothing.
     - Case A: ``sched/agedmc16_s22``. Case B: ``sched/release16_s23`` and
       ``top/mcast_release``. Case C: the model test of an aged head without
       credit and the ``fill`` runs, against an independent reading of
       specification 8.4, with ``fill/age_disable16_s7`` for a held age that
       an input disable ends (specification 10.2). The fill proof (``make formal``) shows one source
       per output and one dequeue per input in every slot.
   * - R3
     - Credits restored on enable overfill the egress FIFO.
     - high
     - Credits are set only by reset, and every cell leaving the FIFO, null
       cells included, returns one (specification 8.5).
     - ``top/dis_out_incast``, ``top/dis_out_mcast`` and ``top/dis_grant_out``
       (output disable and enable with grants in flight and tready low), the
       ``egr`` disable runs (``egr/disable_s41``, ``egr/disable_stall_s42``),
       the FIFO-overflow assertion of ``mps_egr_chk`` and the credit range
       assertion of ``mps_fill_chk``; the fill proof (``make formal``) shows
       credits stay within 0 to 64.
   * - R4
     - The tail of a packet is taken as a new packet after a re-enable or a
       reset.
     - high
     - The ingress follows tlast while disabled, enables act at a packet
       boundary, and the reset is shared with the port logic.
     - ``top/dis_reenable``, ``top/dis_midpacket``, ``top/reset_mid`` and the
       ``ing`` disable runs (``ing/disable_s16``, ``ing/disable_mix_s18``)
   * - R5
     - A group table write mid-packet splits a multicast packet.
     - medium
     - The fanout is read once, when the packet's first cell becomes the head.
     - ``vbm/mc_cont_s10``, ``sched/groupwrite16_s24`` and ``top/group_write``,
       in which every packet arrives whole at the outputs of one fanout only
   * - R6
     - One open cell per input misses the port rate for short packets.
     - high
     - The acceptance mix is lengths uniform over 64 to 9,216 bytes, and the
       envelope is stated (specification 4.3) and listed as a limit.
     - ``top/chip_rate``; ``top/envelope_64``, ``top/envelope_256``,
       ``top/envelope_1500`` (reported, no pass criterion)
   * - R7
     - The link RAM needs ten accesses per slot.
     - high
     - The link word carries the successor pointer and timestamp, head stamps
       sit in flops, and the access plan has at most eight per RAM.
     - ``vbm/sustained_s2`` and the other ``vbm`` runs, flushes included
       (``vbm/in_out_disable_s21``), with the RAM-port assertion of
       ``mps_vbm_chk``
   * - R8
     - The searcher iteration does not fit two cycles.
     - high
     - Not built. The searcher loop is built directly, because synthesis
       meets the clock without the lookahead, which would add a second set of
       lookups to every searcher. ``make synth BUILD=large UNIT=mps_sched``
       meets 425 MHz at the slow corner with 16 ps to spare by the estimate,
       and its latest path runs from the selector's chosen matching into the
       fill round, so every searcher path has at least that margin. The
       64-port scheduler has no layout, so the placed wires of the snapshot,
       which fans out to every searcher, are not timed.
     - ``srch`` runs, and ``make synth BUILD=large UNIT=mps_sched``
   * - R9
     - The next multicast head is presented too late.
     - medium
     - The group travels in the link word, and the current and next heads are
       presented.
     - ``vbm/mc_stream_s11``, ``vbm/mc_sustained_s12``,
       ``vbm/large_mc_sustained_s16`` and ``sched/b2b16_s25``: one head in every
       slot at one input
   * - R10
     - A 64-bit LFSR cannot reach every permutation.
     - medium
     - One LFSR per Benes stage, with distinct prime lengths above N/2
       (specification 7.3 to 7.5).
     - ``rnd`` runs: all 24 permutations at 4 ports within 500 slots, and the
       draws against an independent reading of the specification

3. Second Review
================

The following table lists the cases of the second reading. Each held for the
plan.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - An input re-enabled during its flush loses packets that it accepted
       after the enable.
     - high
     - Input disable gets a completion status that covers the flushes, the
       grants in flight and the terminations, and an enable waits for it.
     - ``top/dis_reenable`` (an enable ten cycles after the disable waits, and
       every packet accepted after it is delivered), ``vbm/in_disable_s19`` and
       ``sched/indis16_s30``
   * - C2
     - A malformed beat late in a packet merges the packet with the next one of
       its key, or leaves it without tlast.
     - high
     - Packet ends carry an error mark, the packet ends at its last good beat,
       and the egress sends tlast with the error flag (specification 10.1).
     - ``ing/errors_s8``, the ``egr`` runs with error marks, ``top/errors``,
       and for an error after a timeout close, the error end cell runs
       ``ing/error_end_s13``, ``egr/error_end_s31`` and ``top/timeout_error``
   * - C3
     - A multicast release grant meets a unicast dequeue at the same input, or
       waits forever.
     - high
     - The input is taken out of the unicast matching and the round in the slot
       of its release.
     - ``sched/release16_s23`` (releases while the input is matched),
       ``top/mcast_release``, ``vbm/mc_mixed_s9`` and the one-dequeue assertion
       of ``mps_vbm_chk``
   * - C4
     - A stalled output captures an input and starves its traffic to working
       outputs.
     - high
     - Edges to an output without credit weigh 0 in the snapshot and in the
       corrected weights (specification 6.3).
     - ``sched/creditless16_s6``
   * - C5
     - Packed multicast packets may have no cell at which their fanout is read.
     - medium
     - A multicast cell whose cont bit is set closes after its first packet end
       (specification 4.2).
     - ``ing`` multicast runs, ``top/group_write`` and the model test of the
       close rule

4. Review of the Greedy Candidate
=================================

The greedy candidate (specification 7.6) was added to the candidate set after
a study in the model. Its sections of the specification and of the unit note
of the selector were then reviewed by a reviewer who had no part in them and
had only the requirements and those sections. The cases asked for were a tie
between the greedy candidate and the held matching, a disabled or creditless
edge placed by the completion, an all-zero snapshot and the first computation
after reset. None of them gave a wrong matching or broke the rule that the
chosen weight is never below the held matching's. The held matching wins every
tie by its index, every invalid edge that the completion places is dropped by
the fill, an all-zero snapshot gives the identity, and G(0) is the identity.
The following table lists the faults found.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - The cycle of the grant trees also decodes the requests, and every bit
       of a request drives 64 leaves across all grant trees, so that cycle is
       deeper than the timing section of the unit note claimed, and the plan
       has no spare cycle.
     - medium
     - The built trees are cut after level ceil(log2 N / 2) and the ranks
       take cycles 4 to 6. The 64-port scheduler with the greedy candidate
       meets 425 MHz by the synthesis estimate with 50 ps to spare, and its
       latest path runs from the chosen matching into the fill, not through
       the greedy unit. No layout of the 64-port scheduler has been run.
     - ``make synth BUILD=large UNIT=mps_sched``
   * - G2
     - At N = 4, credit(2) = 0 in ledger k - 1 gives a zero row for output 2,
       the completion places (3, 2), and a credit return in slot k makes it
       valid in ledger k, so the fill grants it, where section 7.6 said that
       the fill drops such an edge.
     - low
     - Section 7.6 now says that a completion edge is treated as an edge of
       any candidate, dropped unless ledger k makes it valid.
     - The model tests of zero edges in the completion, and every ``sched``
       run bit for bit against the model (``sched/creditless16_s6``)
   * - G3
     - Row 25 of the study (two rounds, second choice) was marked as fitting
       the cycle plan, but it leaves the completion one cycle where the built
       completion needs three.
     - low
     - Row 25 is marked as not fitting, with the reason.
     - Study table of the unit note of the selector (``make quality-study``)
   * - G4
     - The unit note called the greedy candidate built in one section and not
       built in another.
     - low
     - The unit note describes the built design only.
     - ``grd`` runs
   * - G5
     - The first study table gave figures of the design before the fill round
       under the name of the current study target, and section 7.6 cited row
       13 for figures at seeds that the row does not hold.
     - low
     - The first table names the design it was run on, and section 7.6 says
       which runs gave its figures.
     - ``make quality-study``, ``make quality BUILD=large``
   * - G6
     - Section 5.2 gave the sums and argmax in cycles 7 to 10 and the fill in
       11 to 13, where the selector reads candidate weights in cycles 4 to 7,
       sums in 8 to 10 and takes the argmax in cycle 11.
     - low
     - The table of section 5.2 follows the built phases.
     - Every ``sched`` run, which checks the grant phase and the crossbar
       select of each computation
   * - G7
     - No check of G(k) against section 7.6, and the proof of the argmax did
       not have the greedy candidate as an input.
     - low
     - A unit testbench of ``mps_grd`` with its own reading of section 7.6,
       a bound checker, and the greedy candidate as a free input of the
       selector proof.
     - ``grd/ports4_s1`` to ``grd/ports64_s4``, ``mps_grd_chk``, ``make
       formal`` (``sel`` tasks)

5. Review of Priority Flow Control
==================================

Priority flow control (specification 13) was reviewed before its design work
by a reviewer who had no part in the plan and had the requirements, the
architecture and the specification of the built block. The following table
lists the faults found. The covering runs are top-level runs of ``make test``
against the model, and a run that fails today is marked as failing, with its
entry in the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - Class 1 is paused at output o, and input A holds 100 class-1 cells for o
       and gets one class-0 cell every three slots. A one-bit eligibility is
       still set when the next computation runs after the pick has taken the
       class-0 cell, so A is granted again and drives a null cell. A spends two
       thirds of the slots of o for one third of real traffic, and an input B
       that offers 0.5 to o gets one third.
     - high
     - The buffer manager sends e = min(3, cells of unblocked classes) per
       edge, and an edge is eligible only while e exceeds its grants in flight,
       for its weight and in the fill (specification 13.4). A null cell is
       left only for the two grants per output that a rise of B can meet
       (specification 13.5).
     - ``top/pfc_eligible``: the egress of B within 1% of its
       offered load and TX_NULL_CELLS within the bound of specification 13.5
   * - P2
     - A null cell removed on arrival returns its credit in the cycle in which
       the loader reads the last word of a real cell. Both returns land on one
       pulse and one credit is lost. After 64 such meetings the output gets no
       grants, and OUTPUT_DONE waits for a counter that cannot return to 64.
     - high
     - Returns go through a pending count with one ``credit.ret`` pulse per
       cycle, and the credit invariant of specification 13.7 is an assertion.
     - ``top/pfc_null_credit``, null cells among cell reads under load
       with the invariant assertion on, ``egr/pause_walk_s63`` and
       ``egr/pause_walk_mix_s64``, in which returns fall due in one cycle
       (cover point ``cov_returns_meet``), and ``top/pfc_mixed_s1``,
       ``top/pfc_mixed_s2`` and ``top/pfc_mixed_s3``, random pause
       against the model
   * - P3
     - With a class limit of 32, classes 1 and 2 are paused at output o and
       offered. Each holds 32 cells plus its cells in flight, the credits of o
       reach 0, and classes 0 and 3 stop until a pause ends.
     - medium
     - The limit obeys 3(L + K) + R <= 64 with K = 3 and R = 5, which gives
       L <= 16. CLASS_LIMIT resets to 16, a larger write stores 16 and a write
       of 0 stores 1 (specification 3.2 and 13.3).
     - ``top/pfc_three_paused``: three classes held at their limit
       at one output, the fourth at full rate
   * - P4
     - Class 2 is paused at output o and holds X1, the middle of packet P from
       input i, and X2, the end of P and the start of Q. Input i is disabled.
       Newer class-0 cells start, the arrival mark is reached, P is terminated
       and INPUT_DONE[i] rises. When the pause ends, X1 is an orphan and X2
       opens Q, which nothing ends. With no other traffic the mark is never
       reached, and INPUT_DONE waits on the link partner.
     - medium
     - The egress keeps the source of every cell. At a termination request
       the cells of the source in paused classes are discarded with their
       credits, so are those of a class paused during the wait, and the
       termination waits only for the source's cells in served classes
       (specification 13.8).
     - ``top/pfc_disable_paused``, with other traffic, and
       ``top/pfc_disable_paused_alone``, without: DONE while the pause runs,
       the held cells of the input gone at DONE, every packet of the input
       open at the disable ended by a termination beat, and no lone
       termination beat for a packet that never opened
   * - P5
     - The current multicast head H of input i is of class 3 with fanout
       {o1, o2}, and class 3 is paused at o1. H is sent to o2 and waits for
       o1. The class-0 multicast queue of i waits behind H, its count reaches
       the XOFF threshold, and XOFF(i, 0) stops class 0 of the source, unicast
       included.
     - medium
     - One head per class. The buffer manager presents the oldest cell of
       each multicast queue, and the fill keeps residual, loaded flag and held
       age per input and class and nominates one ready head per input and
       computation: the oldest head past MC_AGE_THRESHOLD, or else the first
       ready head from a round-robin pointer (specification 8.4, 9.1 and
       13.6). No copy goes to a blocked output, and an aged head reserves
       no blocked output.
     - Model tests of the P5 case (XOFF of class 3 only, the class-0 cells
       delivered), ``vbm/mc_hold_s29`` (a held class-3 head beside granted
       heads of the other classes, XOFF of class 3 only), the fill cover
       point ``cov_nominate_turn``, ``top/pfc_mcast_classes`` (a class-3 head
       held by a pause at inputs 0 to 3: XOFF of class 3 only, the copies of
       the other classes of those inputs delivered at their offered rate
       while it waits) and ``top/pfc_mcast``

The specification of the feature (section 13) was then worked through with
concrete cases by a reviewer who had no part in it, with the requirements and
the new sections. The following table lists the faults found in the
specification and the runs that cover each fix.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A source honours XOFF of class c at the end of its current packet but
       sends the rest of a 9,216-byte packet one beat every few hundred
       cycles. The packing timeout closes each beat into a cell of its own,
       so the class takes up to 288 cells after XOFF instead of the 39 of one
       full packet, and the headroom above T_off that section 13.9 gave does
       not hold.
     - medium
     - A source that honours XOFF delivers every further 240 bytes of the
       packet it has started within PACK_TIMEOUT cycles. The headroom of
       T_off(c) + 55 cells is stated for such sources, and the cost of slower
       ones is stated for software that sizes the thresholds (section 13.9).
     - ``top/pfc_isolation``: sources that honour XOFF at that rate, XOFF of
       the paused class only, BUF_HWM of those inputs below the buffer size
   * - S2
     - Output o is disabled while a cell of a paused class is held behind a
       cell being sent. The cell in the egress input register and the residue
       of the cell before it leave together, up to twelve beats, where
       section 10.2 allowed nine beats after the output became inactive.
     - low
     - Section 10.2 allows twelve beats after the output becomes inactive,
       the residue of the cell before joining the last cell (section 13.7).
     - ``top/pfc_out_disable``, ``top/dis_out_incast`` and
       ``top/dis_out_mcast``: the scoreboard allows a packet to start only
       within twelve beats after the output becomes inactive
   * - S3
     - Software writes 0x80 to CLASS_LIMIT. Read as a 32-bit value it is
       above 16 and stores 16, read on the field's seven bits it is 0 and
       stores 1. The section allowed both, and the register testbench and the
       register block could disagree.
     - low
     - The clamp reads bits [6:0] only, so 0x80 stores 1 (sections 3.2 and
       13.3).
     - every register unit run (``csr/random_s1`` for one) and ``top/pfc_registers``: CLASS_LIMIT after writing
       0x80 reads 1, random writes against the clamp
   * - S4
     - Input i is disabled while XOFF(i, 2) is high. Section 13.9 said that
       XOFF is low while the input is inactive but not when it falls, so the
       testbench could not bound it. After reset the section let XOFF rise at
       the end of phase 7 of slot 0, in which no cell reaches the buffer
       manager.
     - low
     - XOFF is cleared at the end of the first cycle in which the input is
       inactive, so ``pfc_xoff`` falls two cycles after ACTIVE falls, and XOFF
       can first rise after reset at the end of phase 7 of slot 1 (sections
       13.9 and 13.11).
     - ``top/pfc_disable_paused``, ``top/pfc_reset`` and every run with
       ``+pfc``: XOFF of an inactive input checked low nine cycles after the
       disable
   * - S5
     - The buffer manager registers e at the end of phase 5, while the copy
       of the previous slot still holds, so the counts of slot s are formed
       with B_(s-1), not B_s as section 13.4 said. When B(o, c) rises in copy
       B_s, the grants presented in slots s and s + 1 were both made eligible
       with older copies, and both can meet only blocked classes. The bound of
       one null cell per rise in section 13.5 fails on the second.
     - medium
     - Section 13.4 forms e with B_(s-1), and section 13.5 allows at most two
       null cells per rise at each output, a null cell from the grant of slot
       g only when some B(o, c) is 0 in B_(g-2) and 1 in B_g.
     - ``top/pfc_eligible`` and every run with ``+null_range=pauses``: each
       null cell checked against the rises of the blocked copy

6. Review of the Multicast Heads per Class
==========================================

The fix of P5 changed sections 8.4, 9.1, 10.2 and 13.6 of the specification.
A reviewer who had no part in it worked concrete cases through the new text
with the requirements and the architecture. The following table lists the
faults found and the runs that cover each fix.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - Input 0 holds a class-2 head for output 7, where class 2 is paused in
       even slots only, and its class-0 and class-1 queues never empty. The
       pointer nominates class 0 in even slots and class 1 in odd slots, each
       head leaves, and the class-2 head is ready only when the pointer has
       passed it. It is never nominated, however old it gets.
     - high
     - An old ready head is nominated first, the oldest among them, and the
       pointer order applies among equal ages and when no ready head is old
       (section 8.4, step 2).
     - Model test ``test_old_head_ready_in_odd_slots_is_not_starved`` (the
       case above, the head nominated in the first computation after it is
       old and ready) and ``test_nomination_takes_the_oldest_old_head_first``;
       the fill runs (``fill/ports4_s1`` to ``fill/ports64_s6``), which
       require old heads nominated ahead of the pointer and equal old ages,
       with the checker's ``nominee_oldest``; the bounded fill proof
       ``age_bmc16``
   * - N2
     - Input 5 keeps its edge to output 2 in every slot. Input 0 has a
       class-0 head for output 2 and class-1 multicast to an idle output. The
       class-0 head is ready, is nominated and gets nothing for
       MC_AGE_THRESHOLD slots, and the class-1 cells pile up behind it until
       their XOFF rises.
     - medium
     - The pointer passes a nominated head that is not aged and gets no
       grant, and stays only on a head that got a partial grant or is aged
       (section 8.4, step 8).
     - Model test ``test_nomination_pointer_stays_on_a_partly_served_head``,
       the checker's ``pointer_update`` in every fill and scheduler run, and
       the fill proof ``grants_kind``
   * - N3
     - Every pause is off and output 1 has no credit. Input 0 holds a class-0
       head for output 1 and a class-1 head for output 2. The single current
       head of the block without flow control sends nothing, the per-class
       heads send the class-1 cell, and section 13.12 said that the class
       limit was the only change.
     - medium
     - Section 13.12 lists the multicast heads per class among the changes of
       behaviour with every pause off.
     - The scheduler runs against the model, whose grants differ from those
       of the single current head in ``sched/mcast16_s21``,
       ``sched/agedmc16_s22``, ``sched/outdis16_s31`` and
       ``sched/mcdis16_s33``, where heads without a credited output are passed
       over
   * - N4
     - An input is disabled. A grant with free set for its class-2 head is
       presented in slot s, and the rest of queue 2 is spliced in slot s + 1.
       Section 10.2 said that a multicast grant whose queue was flushed drives
       a null cell, so the head would be neither sent nor freed. A release
       presented after a splice that held the head would free it twice.
     - high
     - A multicast or release grant finds its queue as left by the splices of
       its slot. A spliced queue gives a null cell or nothing and frees
       nothing. Otherwise a grant with free set or a release takes the head
       out of its queue at that update, so no later splice holds it (section
       10.2). The buffer manager already behaved so. The text was fixed.
     - ``vbm/pfc_disable_s26``, ``vbm/pfc_disable_s28`` and the other
       buffer manager runs with input disables and multicast grants, with the
       checker's count of held and free cells
   * - N5
     - Steps 1, 8 and section 10.2 spoke of one residual per input, of a
       release that an emptied residual causes at once, and of a head that
       waits until an output is unblocked or disabled; the pause state that a
       termination request sees was left open by section 13.8.
     - low
     - Wording of sections 8.4, 10.2, 13.6 and 13.8: every class of an
       inactive input is cleared and the pointer kept, a release waits for
       the nomination, a head waits until every output left in it is
       disabled, and the termination sees the pause of its first pending
       cycle.
     - ``fill/age_disable16_s7``, ``egr/pause_walk_s63``

7. Review of Congestion Marking
===============================

Congestion marking (specification section 14) was reviewed before design work
by a reviewer who had no part in it and had the requirements and the plan.
The following table lists the four findings and the runs that cover each fix.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - Large build, every input sends class 0 evenly to every output and the
       sinks take half the beats. Each VOQ is served about once in 128 slots
       and holds 2 cells when XOFF rises and at most 16 when the buffer is
       full, while a cell waits about 2,000 slots. A step on the VOQ depth at
       17 cells never marks, and a step at 2 marks ordinary back-to-back
       cells.
     - high
     - A second trigger on the class depth n of the input (the count behind
       XOFF), with its own MIN, MAX and slope. A cell is marked when either
       depth triggers (section 14.2).
     - Model tests ``test_mark_spread_traffic_marks_by_class_depth`` (every
       mark from the class trigger, none from the queue trigger) and
       ``test_mark_victim_output_marked_by_class_depth_only``; the unit runs
       ``vbm/mark_class_ramp_s31`` and ``vbm/mark_queue_ramp_s30``, bit-exact
       against the unit reference; the top-level runs ``top/mark_spread`` and
       ``top/mark_victim``, every lane cell against the top-level marking
       reference
   * - E2
     - MIN = 8, MAX = 4, enable set, q = 5: the rule marks (q >= MAX), and the
       planned assertion forbade a mark below MIN. With the enable at 0 the
       rule as worded still marked at q >= MAX.
     - medium
     - mark = enable AND (trigger of q OR trigger of n), trigger = d >= MAX OR
       (d >= MIN AND r < (d - MIN) x S), no clamp. The assertion's no-mark
       end is both depths below min(MIN, MAX) of their own triggers.
     - The unit proof ``dv/formal/mark`` (free registers, depths and r), the
       checker assertions of ``mps_vbm_mark_chk`` in every buffer manager run,
       ``vbm/mark_inverted_s34`` and ``vbm/mark_disabled_s33``, the model test
       ``test_mark_rule_ends_with_free_values``, ``top/mark_classes``
   * - E3
     - A queue holds only P. X joins in slot s, and link(P) is written in
       phase 3 before a decision for X could be ready. A grant in phase 6
       picks the queue and the dequeue of P reads link(P) in phase 1 of slot
       s + 1, with no free link RAM cycle between, so a mark stored with the
       list entry is stale.
     - medium
     - Decide a unicast cell between its grant and beat 0 of its read, and a
       multicast cell when it becomes the head of its class, kept with the
       head. The mark is ORed into beat 0 on the way out and nothing is
       stored per cell (section 14.4).
     - ``vbm/mark_same_slot_s35`` (cells enqueued in the slot of the grant
       that picks their queue, marks checked bit-exact), the model test
       ``test_mark_cell_enqueued_in_the_slot_of_its_grant_counts_in_q``,
       ``vbm/mark_mc_s36`` for the heads; at the top level every lane cell of
       ``top/mark_incast`` and ``top/mark_mcast`` against the marking
       reference, every multicast copy against the mark of its head
   * - E4
     - With r(T + 1) = {r(T)[14:0], f} and a marking probability of 1/16
       (r[15:12] = 0), the next cell is marked with probability 1/2.
     - low
     - The LFSR advances 16 steps per slot, so every draw has 16 new bits
       (section 14.3).
     - Model tests ``test_mark_consecutive_cells_at_a_fixed_depth`` (a marked
       cell is followed by another 0.0623 of the time against 0.4999 with
       one step per slot) and ``test_mark_lfsr_step_period_and_sixteen_steps``;
       the LFSR of the unit reference in every ``vbm/mark_*`` run

The written specification of section 14 was then read by a second reviewer
with no part in it, who worked concrete cases through the text. The
following table lists the faults found and what was done.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E5
     - Output 5 becomes inactive in phase 3 of slot x while input 2 holds 40
       class-0 cells for it and 30 for output 7, with MIN 64 and MAX 65 on
       n. The mark of a cell granted to output 7 in slot x + 1 depends on
       whether the splice of output 5's queues falls before its decision,
       which section 10.2 bounds but does not fix.
     - medium
     - Section 14.7 states that a decision at an input whose queues are being
       flushed may see the depths before or after a splice, and its mark is
       free within the two outcomes.
     - The model takes one legal order, and the top-level runs with disables
       (``top/mark_dis_out``, ``top/mark_dis_in``, ``top/mark_mixed_s1`` to
       ``s3``) accept either mark for such cells; the unit reference of
       ``vbm/mark_mixed_s40`` follows the unit's own splice order
   * - E6
     - A decision marks in slot s and a clear of RX_MARKED_CELLS completes in
       phase 3 of slot s + 1. The text said only that the count is made by
       the end of slot s + 1, so the value after the clear was undefined.
     - medium
     - Section 14.6 gives the edges at which the increment can fall, phases
       3 to 7 of slot s + 1, and which clears precede or follow it.
     - ``csr/random_s7`` and the other register runs (write meeting an
       increment); the top-level runs read the counters when the traffic has
       stopped
   * - E7
     - A CONTROL write in phase 7 of slot s: one reading loads the marking
       LFSRs at the end of slot s, another at the end of slot s + 1.
     - medium
     - The marking LFSRs take SEED_LOAD exactly as the LFSRs of section 7.4,
       as section 14.3 states. The wording of section 7.4 is unchanged and
       the edge is left as the unit note of the random candidate gives it.
     - ``vbm/mark_seed_load_s37``, model test
       ``test_mark_draws_of_a_run_follow_reset_seed_and_seed_load``
   * - E8
     - A unicast cell and a new multicast head of one input decided in one
       slot share r, so at q = 19 with the reset limits both are marked or
       neither, with probability 1/16 instead of 1/256.
     - low
     - Accepted and stated: the two decisions of one slot share r(i, T), and
       decisions of one queue fall in different slots (section 14.3).
     - ``vbm/mark_mc_s36`` and ``vbm/mark_mixed_s40`` (both decisions of one
       slot checked bit-exact)
   * - E9
     - A head decided marked before software clears MARK_ENABLE still sends
       marked copies, so the sentence that no packet is marked with every
       enable at 0 was false.
     - low
     - Section 14.1 says that nothing is marked while every enable has been 0
       since reset, and that marked heads and open packets keep their marks.
     - The top checker's assertion of no mark while marking was never enabled
       in every top-level run
   * - E10
     - r is never 0, so the table's range of r and the probability S / 65,536
       were wrong: MIN = 10, S = 1 and d = 11 never mark.
     - low
     - Section 14.2 gives r from 1 to 65,535 and the probability
       (x - 1) / 65,535 of a product x.
     - Model test ``test_mark_rule_ends_with_free_values``,
       ``vbm/mark_queue_ramp_s30``
   * - E11
     - Wording: a termination "of a reset of the source", which no reset
       produces, and "open class", which section 9.1 calls available.
     - low
     - Sections 14.4 and 14.5 reworded.
     - None needed

8. Review of the Cell Link Protocol Models
==========================================

The retry and init protocol of the cell link (architecture section 12) was
checked in two Murphi models (``model/link``, ``make
model``): one of the two ends and a channel that corrupts, drops and delays
frames, with restarts, and one of the transmitter's replay control cycle by
cycle. The models found the faults F1 and F2 in the rules of the plan. A
reviewer with no part in the models then worked cases through their two
documents and found G1 to G5. The following table lists the findings, the
fix and the run that covers it. The runs named ``link/...`` are runs of the
link testbench (``dv/link``). Findings L1 to L5 of the plan's review are
covered by copies of the models with the fix undone (``model/link/bugs``) and
by the link runs of section 8.1.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - ID
     - Case
     - Severity
     - Fix
     - Covered by
   * - F1
     - After a handshake, A sends D(0) and B commits it. A restarts and
       receives a trailing init frame of B with the seen bit set, so A enters
       ACTIVE with its window at 0, and B's next idle frame acknowledges 1,
       outside A's window.
     - high
     - Every frame carries the sender's handshake epoch and an echo of the
       peer's epoch (model document section 1.4). This replaces the rule
       that an init frame with the seen bit clear marks a restart.
     - ``make model``: ``protocol``, and the copies ``protocol_no_epoch``,
       ``protocol_epoch_alias`` and ``protocol_L2_trailing``
   * - F2
     - With an epoch that advanced at every entry into INIT, a 1-bit epoch
       wraps: A sends an init frame, B answers with an init frame with the
       seen bit echoing A's epoch, A restarts twice while still in INIT, and
       B's old frame then takes A to ACTIVE. A 2-bit epoch fails the same way
       after four restarts, and a two-phase handshake after two restarts of
       B in INIT.
     - high
     - The epoch of an end is inverted only when the end leaves ACTIVE, by
       its own restart or on detecting the peer's; a restart while in INIT
       keeps it (model document decisions D9 and D11). This holds only while
       the epoch register survives the restart. A reset of the block clears
       it and is safe only if the peer has gone DOWN and both channels are
       empty first, which the model does not check; the specification must
       decide that case.
     - ``make model``: ``protocol`` with two restarts, and the copies
       ``protocol_F2``, ``protocol_epoch_alias`` (2-bit epoch) and
       ``protocol_two_phase``
   * - G1
     - Two errors: D(0) is bad, its replay runs, and the replayed D(1) is bad
       as well. NAK(1) reaches A while D(1) and D(2) are outstanding and the
       replay is still under way. The protocol model ignores every NAK during
       a replay, so the link waits a full timer period. The replay model
       rewinds to 1, because it ignores only a NAK for the oldest
       unacknowledged frame while a rewind is pending or a replay held.
       Found at P = R = 3 with two errors; at P = R = 2 no more than two
       frames are ever outstanding and the meeting cannot occur.
     - medium
     - The rule of the replay model is the rule of the specification
       (section 15.4): a NAK is ignored only when its acknowledgement does not
       advance and a rewind is pending or a replay is in progress. A copy of
       the protocol model with that rule passed at P = R = 3 with two errors
       (5,791,270 states). The committed protocol model keeps the older rule.
     - ``link/g1_replay_error``: D(k) corrupted, then the second frame of its
       replay
   * - G2
     - A has taken beats 0 to 3 of a cell from the core when an init frame of
       a restarted peer sends it to INIT. The input stops accepting, so the
       cell's last beats wait. Back in ACTIVE, either beat 4 is taken as a
       header beat or the tail completes a cell whose head was discarded.
     - medium
     - The cell input stops only at a cell boundary. A started cell is taken
       to its last beat, not written, discarded and counted with the
       link-reset discards, also on a disable (specification section 15.7).
     - ``link/g2_inside_cell``: a restart of the peer and a disable with the
       core input inside a cell
   * - G3
     - The receive core takes beat 0 of C(0) and stalls. If the slot counts
       as free at that beat, a new frame can be written over the unread
       beats 1 to 7 of C(0).
     - low
     - A receive slot is freed, and its credit counted, when the core takes
       the cell's beat 7 (section 15.5).
     - ``link/g3_ready_toggle``
   * - G4
     - A committed frame fills the buffer, and the next frame's start flag is
       corrupted, so more than eight beats arrive. Where beats after the
       eighth are written is not stated, and a wrapping beat index would
       overwrite the committed cell.
     - low
     - Beats after the eighth are not written, and a run of them is one bad
       frame (sections 15.3 and 15.5).
     - ``link/g4_start_flip_full``
   * - G5
     - B holds R acknowledged cells and is reset. The reset empties its
       receive buffer, and neither end counts the lost cells, while the
       model's rule keeps the held cells over a restart.
     - low
     - A reset empties the receive buffer, and the cells it held are lost
       uncounted. The held cells are kept over a disable and a loss of
       ``rx_up`` (section 15.7).
     - ``link/g5_reset_full``, ``link/g5_disable_full``

8.1 Findings of the Plan's Review
---------------------------------

The plan of the cell link was reviewed before the models by a reviewer with
no part in it. The following table lists its five findings, each fixed in
the plan and in the specification, and the runs that cover them.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - ID
     - Case
     - Severity
     - Fix
     - Covered by
   * - L1
     - An idle frame before D(e) is corrupted and the receiver sends NAK(e).
       D(e) arrives good and re-arms the NAK, the rewind replays D(e), which
       is now behind the expected number x and draws NAK(x), and so on, at
       one NAK per round trip and half the goodput on a clean channel.
     - high
     - A data frame behind the expected number is dropped without a NAK
       (section 15.5).
     - ``make model``: ``protocol_L1``; ``link/idle_error_l1`` (no further
       replay after the recovery, one cell per slot)
   * - L2
     - B restarts. A goes to INIT, B enters ACTIVE and stops sending init
       frames, and A waits for ever for an init frame that shows B has seen
       it, or trailing init frames pull the ends back to INIT in turn.
     - high
     - An end in INIT that has seen the peer enters ACTIVE on a good init
       frame with ``seen`` or on a good idle or data frame; in ACTIVE only an
       init frame of a new epoch is a restart (section 15.6).
     - ``make model``: ``protocol_L2``, ``protocol_L2_trailing``;
       ``link/restart_disable_l5``, ``link/restart_reset_l5``,
       ``link/restart_both``, ``link/early_restart_f1``
   * - L3
     - The core stalls with R - 1 cells held, an idle frame is corrupted,
       D(R - 1) commits on the last credit, and its replay is written over
       D(0) before it is found a duplicate.
     - high
     - R credits and R + 1 slots (section 15.5).
     - ``make model``: ``protocol_L3``; ``link/stall_full_l3``,
       ``link/small_stall_full_l3``
   * - L4
     - A timer that restarts only on progress expires on the first frame of
       a burst after an idle period, and one that stops on an expiry with
       nothing outstanding never recovers a lost NAK.
     - medium
     - The timer runs only while frames are outstanding, is loaded on a first
       send with none outstanding, an advance and a replay start, and stops
       when all are acknowledged (section 15.4).
     - Replay model and its copy ``replay_L4``; ``link/burst_idle_l4`` (no
       expiry), ``link/lost_nak_l4``
   * - L5
     - A holds 100 of 128 cells with the core stalled when B restarts. B
       enters ACTIVE on A's init frame and sends up to 128 cells against 28
       free slots.
     - medium
     - Init frames carry the receiver's free space, and a transmitter clears
       its credits on entering INIT and takes counts only from the new
       handshake (sections 15.5 and 15.6).
     - ``make model``: ``protocol_L5``; ``link/restart_disable_l5``,
       ``link/restart_reset_l5``, ``link/small_restart_l5``

9. Review of the Cell Link Specification
========================================

The link specification (section 15) adds rules that the models do not hold:
the beats, the CRC, the silence rule, the hold-off after reset, the
registers and the counters. It was reviewed before its RTL was run by a
reviewer with no part in it, who had the requirements and the new section,
worked cases through it and checked K4 in a small frame-level model of the
frame choice. The following table lists the twelve findings. Each was fixed
in the specification before the link testbench was run against the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - ID
     - Case
     - Severity
     - Fix
     - Covered by
   * - K1
     - Only ack, nak and credit were fixed at the frame choice. A chooses
       D(n) with both epochs 0, enters INIT on B's restart in the next cycle,
       and D(n) leaves with A's new epoch and echo. B takes it as the first
       frame of the new handshake, commits the old cell as cell 0 and takes
       A's old credit count, which can overflow its buffer.
     - high
     - Every field of a frame is fixed in the cycle it is chosen (section
       15.4).
     - ``link/restart_disable_l5``, ``link/restart_both``,
       ``link/mixed_s1`` to ``s3``; checker of the transmitter (beat 0 three
       cycles after its choice)
   * - K2
     - The cell input counted beats and took a beat whose sop disagreed as
       the count said. After a reset of the link alone with the core inside
       a cell, every later cell is shifted by four beats and delivered with a
       good CRC.
     - high
     - The input realigns to sop: a beat without sop outside a cell is
       dropped, and a beat with sop inside a cell starts a new cell (section
       15.2).
     - ``link/sop_error``
   * - K3
     - The silence rule fires while A reads D(n) from slot 0 and its core is
       at beat 3 of a new cell. The pointers are cleared, the tail beats are
       written into slot 0 and D(n) leaves altered with a good CRC.
     - high
     - Beats taken after the end left ACTIVE are not written into the replay
       buffer (section 15.7).
     - ``link/g2_inside_cell``, ``link/disable_mid``
   * - K4
     - Rule 3 of the frame choice did not advance ``rd``, so every new frame
       was sent twice (2,001 frames for 1,000 cells in the model).
     - medium
     - ``rd``, ``nxt`` and ``sent`` advance on a first send (section 15.4).
     - ``link/clean`` (one cell per slot, no replay)
   * - K5
     - A loss of ``rx_up`` shorter than LOSS_TIME could still end ACTIVE by
       the silence rule, against the sentence that it only makes frames bad.
     - medium
     - A loss ends ACTIVE only when LOSS_TIME cycles pass without a beat;
       DOWN follows once ``rx_up`` has been low for more than LOSS_TIME
       (sections 15.6 and 15.7).
     - ``link/rx_up_short``, ``link/rx_up_long``
   * - K6
     - Entering INIT kept the retry count, RETRY_OVER, a pending rewind and a
       waiting NAK, so RETRY fired after one error of the next period and
       D(0) could be replayed at once.
     - medium
     - Entering INIT clears them (section 15.6).
     - ``link/error_burst`` then ``link/restart_disable_l5``; checkers of
       the transmitter and receiver
   * - K7
     - Entering INIT in the cycle the core takes beat 7 of a full buffer
       could count the delivery twice, and the peer then overflows the
       buffer.
     - medium
     - The count is the free space after the delivery, counted once (section
       15.6 and the meetings of 15.9).
     - ``link/g5_disable_full``, ``link/restart_disable_l5``; receiver
       checker (credit account)
   * - K8
     - HOLDOFF resets with the block, so a peer LOSS_TIME or a link longer
       than the reset value cannot be covered, and a stall of the peer's PHY
       ready can delay an old frame past the hold-off.
     - medium
     - The rule counts the peer's longest ready stall, and ``HOLDOFF_RESET``
       is an integration parameter (sections 15.1 and 15.7).
     - ``link/reset_b_holdoff``, ``link/reset_a``, ``link/reset_b``
   * - K9
     - A run of stray beats (a cleared start flag) was not a bad frame, so it
       drew no NAK and recovery waited for the timer.
     - medium
     - A run of stray beats is one bad frame (section 15.3).
     - ``link/mixed_s1`` to ``s3`` (start flags flipped), ``link/small_errors``
   * - K10
     - Entering DOWN while ``phy_tx`` was stalled met the rule that a held
       beat stays unchanged.
     - low
     - Entering DOWN withdraws the held beat and the rest of its frame
       (section 15.2).
     - ``link/disable_mid``; checker of the top level
   * - K11
     - A missing beat 7 followed by a start flag, a stray run split by
       ``rx_up`` and a frame open at DOWN left the error counts open.
     - low
     - A start flag always starts a new frame, ``rx_up`` low ends a stray run
       and DOWN closes an open frame unjudged (section 15.3).
     - ``link/drop_data``, ``link/mixed_s1`` to ``s3``
   * - K12
     - Counters and registers: the states in which CELLS_DISCARDED and
       CELLS_DELIVERED count, NAKS_RECEIVED for the frame that ends INIT,
       beat 7 taken as ACTIVE ends, a replay start with an advance, reset
       values of STATUS, LOSS_TIME of 0, the width of the retry count and
       the cycle of an expiry.
     - low
     - Each stated (sections 15.4, 15.6, 15.9 and 15.10).
     - The counter comparisons of every link run
