================================================================================================
Random Candidate, Searchers, Greedy Candidate and Selector (mps_rnd, mps_srch, mps_grd, mps_sel)
================================================================================================

1. Random Candidate
===================

1.1 Design
----------

``mps_rnd`` holds one Fibonacci LFSR per Benes stage, with the lengths and taps
of the Interface Specification (section 7.3), chosen by ``NUM_PORTS`` at
elaboration. The lengths are taken as the first 2n - 1 primes above N/2 from a
constant list of primes, and elaboration stops with an error for a port count
other than 4, 8, 16, 32 or 64, or when the summed state width falls below
log2(N!) (section 7.5). At the end of every slot each LFSR advances by N/2
steps in one cycle. The steps are unrolled, so every new state bit is an XOR of
current state bits and the deepest term has at most L inputs. A seed load
request (``cfg.seed_load`` in any cycle of the slot) is held in a flag, and the
LFSRs then load their seed states instead of stepping. The seed state is
formed from ``cfg.rnd_seed`` as it is in the last cycle of the slot. Reset
loads the seed states of the reset value of RND_SEED (0x2545F491), which is a
constant in the unit.

The stage control words are the low N/2 bits of each state and stay constant
for the whole slot. The network is evaluated with its stages in reverse order
on the identity. Stage t and stage 2n - 2 - t work on the same bit, so this
network is the inverse of the specified one and yields the output of every
input directly, with no inversion step. Pipeline registers are placed after
every four stages (three groups for 64 ports), and the result is registered
as the new candidate at the end of phase 7.

1.2 Cycle plan
--------------

The following table gives the work of slot k - 1 that produces random
candidate k.

======== ===================================================================
Phase    Step
======== ===================================================================
0        LFSR states of slot k - 1 valid, stages 0 to 3 of the network
1        Stages 4 to 7
2        Stages 8 to 10
3 to 7   Network output stable
end of 7 Candidate k registered, LFSRs step or load their seeds
======== ===================================================================

``perm.perm`` holds candidate k throughout slot k and ``perm.valid`` is high in
phase 0. Candidate 0 is the identity, which is the reset value of the
candidate register.

2. Searchers
============

2.1 Design
----------

``mps_srch`` holds ``NUM_SEARCHERS`` searchers, which run the pairwise swap
search of the Interface Specification (section 7.2). Searcher s starts
computation k from ``start.perm`` (C_k-2) in phase 0 of slot k and runs three
iterations on snapshot k, two cycles each. Every searcher keeps its current
permutation and the weight of every input's current edge under snapshot k.
The start weights are read once, by one row multiplexer per input shared by
all searchers.

The first cycle of an iteration is the lookup. Input a takes the output of
input a XOR d from the current permutation and reads the weight of that
swapped edge from its own snapshot row. Both are registered. The second cycle
is the decision. Input a adds its swapped weight to that of its partner and
its current weight to that of its partner, and swaps when the first sum is
strictly greater. Both members of a pair compute the same sums, so they agree
without a shared signal. A swap loads the partner's output and the swapped
weight. Every pair decides on the registers of the lookup, so all pairs of an
iteration see the matching as it was at its start.

Each searcher has a 31-bit LFSR with taps 31 and 28 and three pairing
registers. At the end of every slot the pairing registers load the three
pairings of the next computation, drawn from the state of the ending slot,
and the state advances by 3 log2 N steps, or loads its seed state when a seed
load was requested in the slot. The steps are unrolled. The pairing registers
shift by one after every decision cycle, so the pairing in use is always the
first register. The seed state is formed from the low 31 bits of
``cfg.search_seed`` as it is in the last cycle of the slot. Reset loads the
seed states of the reset value of SEARCH_SEED (0x9E3779B9), and the pairing
registers take the pairings of those states, as if they had been held in the
slot before reset. Snapshot 0 is zero, so computation 0 never swaps and
returns the identity whatever its pairings.

The lookup, decision and first-cycle flags are registers decoded one phase
ahead, one set per searcher, which keeps the phase decode out of the paths
that fan out to every searcher register. The slot end strobe of the searchers
and of the random candidate, the random candidate's valid, the greedy result
strobe and the phase strobes of the selector are registered the same way, the
selector's once per input (once per candidate for the partial sums).

2.2 Cycle plan
--------------

The following table gives the steps of computation k, with cycles counted from
the first cycle of slot k.

====== ====== ================================================================
Cycle  Phase  Step
====== ====== ================================================================
-1     7      Pairings of computation k registered from the LFSR state
0      0      Start weights read, iteration 1 lookup from ``start.perm``
1      1      Iteration 1 decision
2, 3   2, 3   Iteration 2 lookup and decision
4, 5   4, 5   Iteration 3 lookup and decision
6      6      ``result_perm`` and ``result_weight`` taken by the selector
====== ====== ================================================================

The results hold from cycle 6 until the end of cycle 8, where the next
computation's first decision may change them.

2.3 Timing
----------

The loop is built directly, without the lookahead of precomputed lookups. The
lookup cycle holds the partner multiplexer (log2 N levels, selected by the
pairing register) and the 64-to-1 row multiplexer. The decision cycle holds
the partner multiplexer again, two 9-bit adds in parallel, a 9-bit compare and
the swap multiplexer. Synthesis of the 64-port scheduler with 8 searchers
(``make synth BUILD=large UNIT=mps_sched``) meets 425 MHz at the slow corner
with 16 ps to spare by its estimate of the layout. Its latest path runs from
the selector's chosen matching into the fill round, so no searcher path is
later than that. The lookahead of design review R8 was not built, because the
clock is met without it and it would add a second set of lookups to every
searcher. The 64-port scheduler has no layout, so the placed wires of the
snapshot, which fans out to every searcher, are not timed.

2.4 Search variants
-------------------

Before the fill had its request-grant-accept round, the diagonal run of the
quality harness gave 0.8698 of the maximum-weight matching, against the 0.90 of
the requirements, and the study below was run on that design. With the round
the harness gives 0.8572. Alternatives to the start
matching and the pairing were run in the reference model before any change to
the searchers. The model gives the same figures as the RTL harness for the
built design, on both workloads. Every other variant draws its pairings from a
software generator seeded with the run seed, so it measures the pairing family
and not one LFSR mapping. The pairings compared are XOR with a distance from 1
to N - 1, XOR inside the port order rotated by a random offset, any perfect
pairing of the N inputs, and the neighbor pairings (2p, 2p + 1) and
(2p + 1, 2p + 2 mod N).

The following table gives the mean chosen weight over the mean maximum-weight
matching weight at 64 ports with 8 searchers, load 0.95, 20,000 slots and
seed 7. All figures come from the model on the design without the fill round
(``make quality-study`` of that design, before the round). The last three rows
exceed the budget of three iterations per slot and show how the figure scales.

==== ================================================ ======== =======
Row  Variant                                          Diagonal Uniform
==== ================================================ ======== =======
1    C_k-2, XOR, a draw of 0 read as N - 1 (built)    0.8698   0.5512
2    C_k-2, XOR, unbiased distance                    0.8703   0.5515
3    C_k-2, XOR with rotation                         0.8704   0.5509
4    C_k-2, any pairing                               0.8617   0.5503
5    C_k-1, XOR, a draw of 0 read as N - 1            0.8690   0.5389
6    C_k-1, XOR, unbiased distance                    0.8699   0.5381
7    C_k-1, XOR with rotation                         0.8696   0.5384
8    C_k-1, any pairing                               0.8664   0.5380
9    C_k-1, both neighbor pairings, then XOR          0.8773   0.5109
10   C_k-2, XOR, 12 iterations                        0.8706   0.6677
11   C_k-1, XOR, 12 iterations                        0.8850   0.6213
12   C_k-1, XOR, 48 iterations                        0.9079   0.6960
==== ================================================ ======== =======

Within the budget, no variant moves the diagonal figure by more than 0.01,
and none reaches 0.90. On the diagonal run the chosen matching holds runs of
shifted edges (i to i + 1), each closed by a zero-weight edge. The improving
swaps move the end of such a run by one port, so only a few specific pairs
improve in any slot, and a pairing of N/2 pairs holds each of them with
probability near 1/(N - 1) whatever its family. The figure therefore follows
the number of iterations applied in sequence. A start from C_k-1 helps only
when many iterations run per slot (rows 10 and 11), and at three iterations it
lowers the uniform figure. Pairing neighbors in two of the three iterations
raises the diagonal figure by 0.0075 but lowers the uniform one by 0.04,
because it favors the shape of the diagonal load. A start from C_k-1 would
also need the corrected sums and the argmax in two cycles, where section 4.2
uses three. The searchers were therefore kept as they are. Rows 1 to 12 have
no greedy candidate. They were measured before the fill round was added, and
``make quality-study`` now runs them on the design with the round.

More search from the held matching cannot reach 0.90 within the budget, so the
candidate set was changed instead. The variants below keep the held matching,
the eight searchers, the random candidate and the argmax with its tie rule,
and add candidates or steps. The study follows the timing of the Interface
Specification (section 5.2). The searchers and the greedy candidate read
snapshot k, every candidate is scored on the corrected weights, and a variant
that needs a step the cycle plan cannot hold is marked in the last column.

The following table gives, for each variant, the served over offered cells,
the occupancy trend (mean of the last 5,000 slots over slots 10,000 to 15,000)
and the mean chosen weight over the mean maximum-weight matching weight, at 64
ports, load 0.95, 20,000 slots and seed 7. The two right columns give the
diagonal weight ratio at seeds 1 and 2. The targets are a served ratio of at
least 0.99, a trend of at most 1.10 and a diagonal weight ratio of at least
0.90. All figures come from the model (``make quality-study``). Row 1 is the
design before the greedy candidate, and its figures at seed 7 are those that
the RTL gives in the quality harness (``make quality BUILD=large``). An empty
cell is a run that was not made.

==== ============================================ ======== ======== ======== ======== ======== ======== ======== ======== ========
Row  Variant                                      Diagonal Diagonal Diagonal Uniform  Uniform  Uniform  Diagonal Diagonal Timing
                                                  served   trend    ratio    served   trend    ratio    seed 1   seed 2
==== ============================================ ======== ======== ======== ======== ======== ======== ======== ======== ========
1    Built before the greedy candidate            0.9938   1.0031   0.8572   0.9972   1.0052   0.4974   0.8554   0.8552   fits
13   Greedy, 1 round (chosen)                     0.9968   1.0250   0.9305   0.9957   1.0171   0.6875   0.9302   0.9296   fits
14   Greedy, 2 rounds, heaviest free output       0.9950   1.0232   0.9440   0.9978   1.0051   0.7812                     no (1)
15   Greedy, 2 rounds, corrected weights          0.9944   1.0536   0.9440                                                no (2)
25   Greedy, 2 rounds, second choice              0.9950   1.0232   0.9440   0.9952   0.9936   0.7610   0.9438   0.9441   no (7)
16   Merge of held and random                     0.9936   1.0191   0.8545   0.9972   1.0052   0.4974                     no (3)
17   Merge of the best two searchers              0.9945   1.0110   0.8552   0.9976   1.0094   0.5240                     no (3)
18   Merge of winner and runner-up after argmax   0.9951   0.9301   0.8559   0.9976   1.0094   0.5240                     no (3)
22   Greedy 1 round, merge with held              0.9977   1.0935   0.9362   0.9957   0.9972   0.6872                     no (3)
23   Greedy 2 rounds, merge with held             0.9977   1.0623   0.9517   0.9978   0.9997   0.7817                     no (3)
19   Union of searcher swaps                      0.9959   1.0057   0.8551   0.9984   1.0101   0.5905                     no (4)
24   Greedy 2 rounds and union of swaps           0.9954   1.0019   0.9444   0.9978   1.0087   0.7812                     no (4)
20   C_k-2, 4 iterations in cycles 0 to 7         0.9946   1.0043   0.8526   0.9977   1.0084   0.5232                     fits (5)
21   C_k-2, 6 one-cycle iterations                0.9954   0.9979   0.8521                                                no (6)
==== ============================================ ======== ======== ======== ======== ======== ======== ======== ======== ========

The notes of the timing column are these:

1. The second request needs the outputs granted in the first round, so a
   second request tree and grant tree follow the first pair and end in cycle
   7. The completion and the weight read would fall after snapshot k is
   replaced at the end of cycle 7.
2. The corrected weights exist only from cycle 8, when the sums start.
3. A merge needs the cycles of the union of two matchings. Pointer jumping
   finds them in six steps at 64 ports and the sums along each cycle in six
   more, each step a 64-to-1 multiplexer and an add, so about 12 cycles after
   both matchings exist. The candidate would arrive after the argmax of cycle
   11, and as a step after the argmax it would delay the fill. The study runs
   every merge with no latency, as a bound on what it could give.
4. Every iteration reads S swapped weights per input on one shared matching,
   which is the lookup logic of S more searchers, and resolves the conflicts
   between searchers in the decision cycle, which has no margin (section 2.3).
   The study runs it with three iterations.
5. The fourth iteration takes cycles 6 and 7, and the selector takes the
   searcher results in cycle 8 instead of 6. They hold until the first
   decision of the next computation at the end of cycle 9.
6. The lookup and the decision in one cycle exceed the cycle time (section
   2.3).
7. The request trees keep the two heaviest edges of every row, with three
   compares per node. The two grant trees take cycles 2 to 5, which leaves the
   completion cycle 6 alone and the weight read cycle 7. The second grant tree
   first needs the matched flags of the first round, and the completion of
   section 3.2 takes cycles 4 to 6, so this plan does not fit as it stands.

The greedy candidate with one round (row 13, section 3) is the smallest
variant that reaches 0.90 on the diagonal run, and it is built. It reaches it
at all three seeds and keeps the served ratio and the occupancy trend within
their targets on both workloads. On the diagonal run at seed 7 it wins 5,177
of the 20,000 computations, and the searchers, which start from it two slots
later, win 6,838 more. Every input's heaviest edge is on the diagonal or the
shifted diagonal, so one round finds nearly every heavy edge at once, where
the swaps move the end of a run by one port per improving pair.

A second round adds 0.0135 (rows 14 and 25). On the diagonal load an input has
two nonzero edges, so its second choice is its heaviest free output and the
two forms give the same figure. The form of row 25 would need a cycle plan
of its own, and it needs request trees that keep two edges per row (three compares per node)
and a second grant tree, 2.5 times the compare nodes of row 13, and it is not
needed for the target.

The merges do not move the figure without the greedy candidate (rows 16 to
18), because the held matching, the searchers and the random candidate hold
the same runs of shifted edges, and a merge only recombines edges that its two
matchings already hold. Merged with the held matching, the greedy candidate
gains 0.006 to 0.008 (rows 22 and 23) with a merge of no latency, which the
cycle plan cannot hold. The union of searcher swaps changes nothing (rows 19
and 24), and neither does a fourth or a sixth swap iteration per slot (rows 20
and 21). Corrected weights would not help the greedy candidate either. Row 15
reads them and gives the same figure as row 14, which reads snapshot k.

3. Greedy Candidate
===================

3.1 Design
----------

``mps_grd`` forms the greedy candidate of the Interface Specification (section
7.6) from snapshot k in cycles 0 to 6 of slot k, beside the searchers, and
hands it to the selector on a ``mps_match_if`` (``greedy_perm`` in the
scheduler). It holds no state from one computation to the next. Every stage
below is a register stage of a straight pipeline that loads in every cycle
without an enable. The snapshot holds for the whole slot, so the register
loaded at the end of cycle c holds values of snapshot k from cycle c + 1 of
slot k until the snapshot changes. Only the result register is loaded at a
fixed phase (phase 6), which keeps G(k) while the stages already work on
snapshot k + 1. ``greedy.valid`` is high in phase 7.

Every input has a request tree over its own snapshot row. The tree has 63
nodes in six levels, each an 8-bit compare and a select of the weight and its
6-bit output index. A node keeps its lower half on equal weights, which gives
the lowest output among equal weights. The tree is cut by a register after
level ceil(log2(N) / 2) (level 3 at 64 ports, level 2 at 16). The request of
input i is its winning output r(i) and weight v(i), valid when v(i) is
nonzero.

Every output has a grant tree of the same shape over the 64 inputs. Leaf i of
output j holds v(i) when input i requests j and 0 otherwise, so the leaves are
the decoded requests and need no read of the snapshot. A node keeps its lower
half on equal values, which gives the lowest input. The grant of output j is
its winning input and a granted flag (the winning value is nonzero).

The completion pairs the inputs left unmatched with the outputs left
ungranted in index order. Input i is matched when the winner of output r(i) is
i and that output is granted, which takes a 64-to-1 multiplexer of the winner
indices and a 6-bit compare. Prefix counts over the 64 unmatched-input flags
and the 64 ungranted-output flags give every such port its rank. Each prefix
count is a parallel prefix of log2 N levels of adds (Sklansky form), not a
chain along the ports. Every unmatched input compares its rank with the rank of every
ungranted output (64 equality compares of 6 bits) and encodes the one match.
Matched inputs take their granted output, and the result is registered as G(k)
on ``greedy_perm``.

3.2 Cycle plan
--------------

The following table gives the path of computation k from its snapshot to the
crossbar select, with cycles counted from the first cycle of slot k. The
greedy candidate takes cycles 0 to 7, and every later step is the one the
design already has.

====== ============ ================================================================
Cycle  Slot, phase  Step
====== ============ ================================================================
-1     k - 1, 7     Snapshot k loaded by the weight unit
0      k, 0         Greedy request trees levels 1 to 3, searcher iteration 1 lookup
1      k, 1         Request trees levels 4 to 6, r(i) and v(i) registered
2      k, 2         Requests decoded, grant trees levels 1 to 3
3      k, 3         Grant trees levels 4 to 6, winners and granted flags registered
4      k, 4         Matched-input flags and ungranted-output ranks registered, held
                    candidate read
5      k, 5         Unmatched-input ranks registered, random candidate read
6      k, 6         Rank compare and encode, G(k) registered, searcher results
                    taken, grants of computation k - 1 presented and applied to
                    the ledger
7      k, 7         G(k) read from snapshot k, snapshot k + 1 computed and loaded
8      k + 1, 0     Corrected weights read from snapshot k + 1
9      k + 1, 1     Weights replaced, lower adder levels of S + 3 sums
10     k + 1, 2     Upper adder levels, sums registered
11     k + 1, 3     Argmax over S + 3 candidates, C(k) registered
12     k + 1, 4     C(k) on ``chosen``, edge drop and fill arbiters
13     k + 1, 5     Accept and multicast arbiters, grant registers loaded
14     k + 1, 6     Grants of computation k presented and applied to the ledger
15-23  k + 1, 7 to  Class pick, head lookup and cell read in the buffer manager,
       k + 2, 7     dequeue event in cycle 22
24     k + 3, 0     Crossbar select with beat 0
====== ============ ================================================================

G(k) holds from the end of cycle 6 to the end of cycle 14. Cycle 7 is the
last cycle of snapshot k, so the read of G(k) cannot move later, and the plan
holds no spare cycle. Each tree has two cycles for its six levels, and the
ranks take two cycles, which leaves margin inside the cycles instead.

3.3 Timing
----------

Each cycle of the request and grant trees holds three levels of an 8-bit
compare and a 14-bit select, which is comparable to the decision cycle of a
searcher (a partner multiplexer, two 9-bit adds, a 9-bit compare and the swap
multiplexer). The request trees read the snapshot rows directly and the grant
trees read registered requests, so only the snapshot load fans out into the
first cycle, as it already does to the searchers. The rank compare cycle
holds a 64-way 6-bit equality compare and a 64-to-6 encoder. There is no
loop, and no step walks the ports in sequence. Synthesis of the 64-port
scheduler with 8 searchers and the greedy candidate (``make synth BUILD=large
UNIT=mps_sched``) gives 2,647,347 cells and meets 425 MHz at the slow corner
by the layout estimate with 50 ps to spare. Its latest path runs from the
chosen matching into the fill round, not through the greedy candidate.

The unit holds 64 request trees and 64 grant trees of 63 nodes each (8,064
compare-and-select nodes), 4,096 rank compares and two 64-bit prefix counts.
The selector gains one adder tree, one row multiplexer read per slot, and the
argmax grows from 45 to 55 pairwise compares at 64 ports.

4. Selector
===========

4.1 Design
----------

``mps_sel`` scores ``NUM_SEARCHERS`` + 3 candidates on the corrected weights of
the Interface Specification (section 8.2) and registers the argmax. Candidate
0 is the held matching, candidates 1 to S are the searchers, candidate S + 1
is the random candidate and candidate S + 2 is the greedy candidate. Every
input has one row multiplexer that picks an 8-bit weight out of its snapshot
row. It is shared by four reads per slot, selected by the phase: the edges
granted by the previous computation, the held candidate, the random candidate
and the greedy candidate. The snapshot holds for the whole slot, so each read
takes one cycle. The searchers hand over their permutations together
with their weights under the same snapshot, so they need no read.

A candidate's weight at input i is replaced by the corrected weight when the
previous computation granted input i the same output. The corrected weight is
read from snapshot k + 1 with the registered grant output, and it is zero for
an input without a grant. The sums use a binary tree of narrow adders. The
lower ceil(n/2) levels take one cycle together with the replacement, and the
upper levels the next. The widest add is SUM_W = 8 + log2(N) bits (14 for 64
ports). The argmax compares every pair of candidates in parallel. A candidate
wins when its sum is above that of every lower index and not below that of
any higher index, so exactly one wins and ties keep the lower index.

4.2 Cycle plan
--------------

The following table gives the steps of computation k, with cycles counted from
the first cycle of slot k.

====== ====== ================================================================
Cycle  Phase  Step
====== ====== ================================================================
4      4      Held candidate C_k-1 registered, its weights read from snapshot k
5      5      Random candidate k registered, its weights read from snapshot k
6      6      Searcher results and weights registered, grants of computation
              k - 1 registered (none in slot 0)
7      7      Greedy candidate k taken, its weights read from snapshot k
8      0      Corrected weights read from snapshot k + 1 at the granted edges
9      1      Weights replaced, lower adder levels
10     2      Upper adder levels, sums registered
11     3      Argmax, C_k and its index registered
12     4      ``chosen.valid`` and ``obs.result_valid`` high
====== ====== ================================================================

``chosen.perm`` changes only at the end of cycle 11 and holds until the next
pulse. ``start.perm`` is the same register, so in phase 0 of slot k it holds
C_k-2. Before the first choice both hold the identity. The first result is that
of computation 0, in phase 4 of slot 1.

4.3 Observation
---------------

The observation fields hold the values of computation k in cycle 12 (phase 4
of slot k + 1), as listed in the following table.

===================== ==========================================================
Field                 Content
===================== ==========================================================
``snapshot``          ``snap.weight`` (snapshot of the current slot)
``candidate``         C_k-1 at index 0, searchers 0 to S - 1 at indices 1 to S,
                      random candidate k at index S + 1, greedy candidate k at
                      index S + 2
``candidate_sum``     Sums over the corrected weights
``corrected_valid``   Input granted by computation k - 1
``corrected_output``  Output of that grant, zero for an input without a grant
``corrected_weight``  Weight of that edge in snapshot k + 1, zero without a grant
``chosen_index``      Index of the winning candidate
``chosen``            C_k
===================== ==========================================================

5. Verification
===============

The unit testbench of the random candidate compares the 4-, 16- and 64-port
builds in every cycle against a model of the Interface Specification (sections
7.3 and 7.4) written in the testbench, across seed loads in the first and last
phase of a slot, two requests in one slot, a seed changed after the request
and a reset during the run. It checks that every draw is a permutation. From
the reset seed the 4-port build draws all 24 permutations within the first 97
slots after reset, and the test fails when any is missing after 500 slots.

The unit testbench of the searchers runs the 4-port build with 2 searchers,
the 16-port build with 4 and the 64-port build with 8. A model of section 7.2
written in the testbench, with its own LFSR, seed states and pairing draws,
predicts every searcher's permutation and weights, which are compared in phase
6 of every slot. The start permutation changes in every cycle, so a read
outside phase 0 shows. The snapshot changes every slot and alternates between
wide random weights, small weights with many zero gains and sparse heavy
edges. The search seed changes at random times and seed loads are requested in
random cycles, including the last of a slot. One run resets the design in the
middle of a slot. The test fails when a build checks fewer results than slots,
never swaps or never reloads its seed.

The unit testbench of the greedy candidate runs the 4-, 16- and 64-port
builds against a model of the Interface Specification (section 7.6) written
in the testbench. It drives a new snapshot in every slot, in turn and at
random one of these kinds: all zero, wide random weights, sparse weights,
weights of 0 to 2 (ties in requests and grants), a single heavy column, full
rows, one weight everywhere, one nonzero row, a diagonal and shifted diagonal,
and a heavy permutation (a full match without completion). G(k) is compared
in phase 7 of every slot and must hold in every other cycle until the next
result. Two runs reset the unit in the middle of a slot. A run fails when it
has not reached ties in requests and in grants, an output with several
requests, a completion and a full match.

The greedy checker is bound into the scheduler, where the selector's sums
are visible. In phase 7 it asserts that every request is its row's maximum at
the lowest output, that every granted edge is a nonzero request and the
heaviest on its output, that an output without a grant has no request, that
G(k) keeps every granted edge and gives the unmatched inputs ascending
outputs, and in every cycle that G(k) is a permutation. It covers the greedy
candidate winning the argmax, tying the held matching on a nonzero sum, and a
completion beside granted edges.

The formal proof of the selector runs at four ports with two searchers and a
free snapshot, searcher results, random candidate, greedy candidate and
grants. It proves without a bound (PDR) that the chosen
sum is never below the held candidate's sum, that the choice is the candidate
with the largest sum and the lowest index among ties, and that the chosen
matching is that candidate. A second harness option adds a reference of the
candidates, the corrected weights and the sums, with the snapshot and the
random candidate held through each slot and every candidate a permutation, and is proved by k-induction at depth
24, which is also unbounded. The same properties are
asserted in simulation by the bound checker, together with the permutation
checks of the chosen matching, the candidates and the random candidate. The
searcher checker asserts that every result is a permutation, that its weights
are those of snapshot k on its edges, that its sum is not below that of the
start matching and that the decoded flags follow the phase. The checkers of
the selector, the random candidate and the greedy candidate assert likewise
that every registered phase strobe equals the decode of ``slot.phase``.

6. Not Built
============

The lookahead form of the searcher loop, which carries only swap decisions
and selects among precomputed lookups, is not built. Carry-save adders are not
used in the selector, because the adds of the tree are at most 14 bits wide.

The greedy variants with two rounds, the merges of section 2.4 and the union
of searcher swaps are not built.
