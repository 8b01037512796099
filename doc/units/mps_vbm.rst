==========================================
mps_vbm Buffer Manager Microarchitecture
==========================================

1. Design
=========

Each input has one buffer manager. It stores the cells handed over by the
ingress, keeps them in linked lists per queue and returns them on its lane
when the scheduler grants an edge. Everything runs on the slot of eight
cycles, and every step has a fixed phase, so an enqueue and a dequeue can be
taken in every slot without arbitration.

The unit is split into seven modules.

======================= ===========================================================
Module                  Function
======================= ===========================================================
``mps_vbm``             Cell handshake, queue events, multicast window and heads
``mps_vbm_list``        Head, tail and link RAMs, queue flags, lengths, head stamps,
                        free list
``mps_vbm_wrr``         Class pointer and count per edge, class pick after a grant
``mps_vbm_oldest``      Oldest head stamp of one edge (two instances)
``mps_vbm_store``       Even and odd cell banks, lane driver
``mps_vbm_pfc``         Eligible counts, class cell counts and XOFF
``mps_vbm_mark``        Marking LFSR, register sample, decision pipeline, marks
======================= ===========================================================

1.1 Parameters and sizes
------------------------

The tables are sized from the two parameters as follows. Queue q of output j
and class c is q = 4j + c, and the four multicast queues follow at 4N + c.

========================= ======================== ============ ============
Item                      Size                     16 ports     64 ports
========================= ======================== ============ ============
Cells (``NUM_CELLS``)     parameter                512          1,024
Queues                    4N + 4                   68           260
Head RAM                  queues x log2(cells)     68 x 9       260 x 10
Tail RAM                  queues x log2(cells)     68 x 9       260 x 10
Link RAM                  cells x (log2(cells)+23) 512 x 32     1,024 x 33
Even and odd banks, each  4 cells x 256 bits       2,048 x 256  4,096 x 256
Queue flags (flops)       queues                   68           260
Queue lengths (flops)     queues x (log2(cells)+1) 68 x 10      260 x 11
Flush state (flops)       N x 5                    16 x 5       64 x 5
Head stamps (flops)       queues x 16              68 x 16      260 x 16
Class state (flops)       N x (2 + 4)              16 x 6       64 x 6
Multicast window (flops)  4 x 2 x (log2(cells)+23) 8 x 32       8 x 33
Class fanouts (flops)     4 x N                    4 x 16       4 x 64
Multicast heads (flops)   4 x (N + 17)             4 x 33       4 x 81
Capped lengths (flops)    4N x 2                   64 x 2       256 x 2
Class cell counts (flops) 4 x (log2(cells)+1)      4 x 10       4 x 11
XOFF (flops)              4 + 1                    5            5
Marking (flops)           section 2.10             480          480
========================= ======================== ============ ============

The link word of a cell holds the pointer, enqueue stamp, group and cont bit
of its successor. The group and cont bit are written for unicast cells too
and are never read for them.

1.2 Ports
---------

The unit has the following ports.

=========== ========================== =========================================
Port        Interface                  Use
=========== ========================== =========================================
``clk``     wire                       Clock
``rst_n``   wire                       Synchronous reset, active low
``slot``    ``mps_slot_if.unit``       Phase and slot counter
``cfg``     ``mps_cfg_if.unit``        Class weights, group table, ACTIVE bits
``port_id`` ``[log2(N)-1:0]``          Input number, selects the input ACTIVE bit
                                       and the marking seed state
``cell``    ``mps_cell_if.vbm``        Cells from the ingress
``qevt``    ``mps_qevt_if.vbm``        Enqueue and dequeue events
``grant``   ``mps_grant_if.vbm``       Grants from the fill
``mchead``  ``mps_mchead_if.vbm``      Multicast head of every class
``stat``    ``mps_stat_if.vbm``        Enqueue pulse, held-cell level, XOFF slots,
                                       marked-cell pulse
``port``    ``mps_port_if.vbm``        Disable sequence status
``pfc``     ``mps_pfc_if.vbm``         XOFF level of the four classes
``block``   ``mps_block_if.unit``      Slot copy of the blocked matrix B
``lane``    ``mps_lane_if.src``        Cell beats toward the crossbar
=========== ========================== =========================================

``cfg`` also supplies the class weights, the XOFF and XON thresholds, the
marking registers and ``seed_load``. ``stat.cell_marked`` is the marked-cell
pulse of section 2.10.

Because ``cell`` is a keyword of SystemVerilog configurations, the port is
declared as the escaped identifier ``\cell`` and connected as ``.\cell (...)``.

2. Slot Operation
=================

2.1 Enqueue
-----------

``cell.ready`` is high in phase 0 when a preallocated free cell is held, and
always while the input is inactive (section 5.3). On a
transfer, the queue index is taken from the header in phase 0 and the cell
pointer from the preallocation register. The queue operation then runs in the
same slot, as listed below.

===== ===========================================================================
Phase Enqueue step
===== ===========================================================================
0     Header decoded, queue and cell registered
1     Tail of the queue read
2     Queue flag and head stamp set when the queue was empty, tail registered
3     Tail written, link word of the old tail written with (cell, stamp)
4     Head written when the queue was empty
5     Edge oldest head stamp computed
6     Enqueue event presented
===== ===========================================================================

The stamp is the slot counter of the slot of the transfer. Beat b arrives in
phase b and is written to its bank one cycle later.

2.2 Grant to lane
-----------------

A grant in phase 6 of slot g reaches the lane in slot g + 2, as the
following pipeline shows.

============= ===== ==================================================================
Slot          Phase Step
============= ===== ==================================================================
g             6     Grant captured
g             7     Class pick on B and the queue flags with the enqueue of slot g
g + 1         0     Head and tail of the picked queue read
g + 1         1     Link word of the head read, head and single-cell flag registered
g + 1         2     Queue flag cleared or head stamp taken from the link word
g + 1         3     Head written with the successor
g + 1         5     Edge oldest head stamp computed, read pointer loaded
g + 1         6     Dequeue event presented, beat 0 read from the even bank
g + 1         7     Beat 1 read
g + 2         0-5   Beats 2 to 7 read, beat b on the lane in phase b
g + 2         5     Cell pushed onto the free list
g + 2         6     Free list popped into the preallocation register when it is empty
g + 3         0     The cell can be handed to the ingress again
============= ===== ==================================================================

The class pick follows the weighted round robin of the interface
specification over the open classes of the edge. A class is open when its
queue holds a cell and the slot copy of the blocked matrix does not block it
at the granted output. A blocked class is passed over exactly as an empty
one is. The pointer and count of an edge change only on a grant that serves
a class, so a null grant leaves them unchanged.

The pick of a grant presented in phase 6 of slot g runs in phase 7 of slot g
on the copy of B that is loaded at the start of phase 6 of slot g, which
holds the ``blocked`` outputs of every egress in phase 4 of slot g. In the
computation pipeline the grant of computation k is presented at cycle 14, so
its pick (cycle 15) uses the copy loaded at cycle 14 from the egress state
of cycle 12. The eligible counts of the same phase 6 are formed on the copy
of the slot before (section 2.8).

A grant that finds no open class skips the list and bank accesses. It
presents a dequeue event with ``deq_null`` set and drives eight all-zero
beats, which form a null cell. This happens when the queues of the edge were
flushed, or when every class that holds a cell became blocked between the
copy of B on which the scheduler's eligible count was formed and the copy of
the grant's slot.

2.3 Same slot and same queue
----------------------------

The dequeue of grant g - 1 and the enqueue of slot g act in that order. When
both name one queue and the dequeue removes its only cell, the enqueue treats
the queue as empty and writes the head, and the dequeue writes no head. When
the queue holds more cells, the dequeue rewrites the head and the enqueue
appends after the tail, which is a different cell. Both orders read the
state that the previous slot left in the RAMs, so no bypass is needed.

2.4 Queue events
----------------

Both events are computed from the queue flags and head stamps after the
updates of phase 2, so they describe the edge after every event of the slot.
For an enqueue and a dequeue on one edge, ``enq_head_ts`` and
``deq_head_ts`` are therefore equal. The oldest head is the one with the
largest (T - ts) mod 2^16 among the nonempty classes, the lower class on a
tie. An edge with no cell reports the current slot counter.

Every cell of one input carries its own stamp, because at most one cell is
enqueued per slot. Ties therefore occur only across a wrap of the slot counter.

2.5 Multicast heads
-------------------

The four multicast queues are ordinary lists of the list RAMs. Besides them,
the first two cells of every multicast queue are held in a window of flops
with their pointer, stamp, group and cont bit, and a length counter per
class counts every cell of the queue. A multicast cell registered in phase 0
enters the window in phase 1 when its queue holds fewer than two cells. When
the head of a class leaves, the window of that class shifts by one, and when
two or more cells remain the second entry is refilled from the link word of
the new head. That link word is read in phase 7 and taken in phase 0, so the
window is whole again before the next update and the head of a class can
leave in every slot. At most one head leaves per slot, because the input
receives at most one grant, so one refill per slot is enough.

The head of class c is entry 0 of its window. The head fields of every class
are registers that change only at the end of phase 6, as follows.

===== =========================================================================
Phase Step
===== =========================================================================
0     Multicast enqueue registered, second window entry refilled
1     Multicast enqueue enters the window and its class length
6     Grant applied, group table read, heads, window, lengths and class
      fanouts updated at the end of the phase
7     Link word of the new head read when a refill is due
===== =========================================================================

At the update a class changes its head in one of two ways. The class named
by a leaving grant promotes its entry 1 when its length is two or more and
presents no head otherwise. A class with no valid head and a nonzero length
opens with entry 0, which can only be the cell enqueued in the slot. Both
can happen in one update, in different classes, so the group table is read
twice in phase 6: at the group of entry 1 of the grant's class and at the
group of the registered enqueue.

The fanout of a new head is the group table entry of its group when its
cont bit is clear, and otherwise the class fanout of its class, which is the
fanout latched by the previous head of that class. The class fanout is then
set to the new fanout. The group table is read in phase 6 only, so a write
that takes effect by the end of phase 5 is seen by the update and a write
that takes effect at the end of phase 6 is not. While a head is not valid
its fanout and stamp read zero, and its class fanout is kept.

The path from the grant to the head registers runs through the class select
of entry 1 (a 4-to-1 multiplexer on 7 bits), the group table read (a
64-to-1 multiplexer on N bits) and the cont select. The rest of the update
takes registers that are stable from phase 1 on.

2.6 Multicast and release grants
--------------------------------

The grant names a class in ``mc_class``. It takes the cell of the head of
that class as presented in phase 6, which is entry 0 of its window, and moves
it with the class to the dequeue stage in phase 7, beside the class pick of a
unicast grant. A grant is either unicast, multicast or release, so the
dequeue step of the lists and the read stream of the banks are shared.

============== ============ ============== ===================================
Grant          List dequeue Bank read      Free list
============== ============ ============== ===================================
Multicast      none         slot g + 1, 2  none
Multicast free slot g + 1   slot g + 1, 2  phase 5 of slot g + 2
Release        slot g + 1   none           phase 5 of slot g + 2
============== ============ ============== ===================================

The list dequeue of multicast queue c removes its oldest cell, which is the
head that the grant named, because the window moved on at the end of
phase 6 of slot g and the list follows one slot later. A release drives no
lane beats and no multicast grant presents a dequeue event. A grant is
applied to a head only when the head of its class is valid and its queue
flag is set in phase 6. A grant whose queue has been spliced therefore reads
a null cell and dequeues nothing (section 5.2).

2.7 Statistics
--------------

``stat.cell_enqueued`` pulses in phase 1 of every slot with a transfer that
is not discarded (section 5.3), unicast or multicast. ``stat.cells_held``
counts a cell from the cycle after its transfer until its return to the free
list in phase 5 of slot g + 2, so in phase 0 of slot s it equals the cells
transferred before slot s less those freed by grants of slot s - 3 and
earlier. A queue spliced in slot s leaves the count at the end of phase 0 of
slot s + 1, all its cells at once.

2.8 Eligible counts
-------------------

``qevt.elig[o]`` is e(i, o) = min(3, cells of the open classes of edge
(i, o)) for every output o. It is formed from the queue lengths after the
enqueue, dequeue and splice of the slot and from the copy of B that holds in
phase 5, which is the copy of the previous slot (B_(s-1) in the
specification's terms). It changes only at the start of phase 6, like the
other event fields.

The queue lengths are held in flops of the list. At the end of phase 5 each
length is capped at 3 and loaded into a 2-bit register, the queue spliced in
that slot being loaded as empty because its length clears in the same cycle.
The blocked row of each output is registered beside them as an open-class
mask. In phase 6 the capped lengths of the open classes of each output are
added and the sum is capped at 3. That step is combinational from registers
of this unit that change at the start of phase 6, four 2-bit additions per
output, and the ledger registers the result at the end of phase 6. Taking the
previous copy keeps the slot copy of B off the path into the ledger, which
would otherwise run from the top through every buffer manager in one cycle. The load enable of the
capped lengths is decoded from the next phase into one kept flop per output.

2.9 Class cell counts and XOFF
------------------------------

A counter per class holds the queued cells of that class, unicast and
multicast. It follows the queue lengths of the list, adding the enqueue and
removing the unicast dequeue of the slot at the end of phase 2 and removing
a spliced queue at the end of phase 6, one cycle after its length clears. A
multicast head that leaves by a grant with free set or by a release grant
is removed at the end of phase 6 of the grant's slot, with the head update,
and its list dequeue in the next slot leaves the counter unchanged. The
counts with and without that removal are both formed before the grant
arrives, so the grant only selects one of them. From
phase 7 on the counter therefore counts the queues after every event of the
slot, less a multicast head that left at its update. Cells that have left
their queue but not yet the buffer (a dequeued cell being read, a spliced
queue on its way to the free list) are not counted.

XOFF(i, c) is updated at the end of phase 7 of every slot and holds for the
next slot. The following table gives the rule, where n is the class count.

================ ============================== ==============================
XOFF before      Condition                      XOFF after
================ ============================== ==============================
either           n >= ``xoff_threshold[c]``     high
high             n > ``xon_threshold[c]``       high
either           otherwise                      low
either           threshold 0                    low
either           input inactive in any cycle    low from the next cycle
================ ============================== ==============================

With ``xon_threshold[c]`` at or above ``xoff_threshold[c]`` XOFF is therefore
high exactly while n >= ``xoff_threshold[c]``, and it does not toggle while
n stays put.

``pfc.xoff`` is the register itself. ``stat.xoff_slot`` pulses in phase 0 of
every slot in which any XOFF of the input is high in that cycle. With the XOFF
threshold of a class at its maximum (2,047) its XOFF never rises, because no
input holds that many cells.

The unit presents one multicast head per class. A head that waits for an
output that blocks its class holds only the cells of its own class queue,
and the heads of the other classes keep leaving, so a pause raises XOFF
only of its own class at this input.

2.10 Congestion marking
-----------------------

Every cell that leaves a queue is decided once, by the rule of the interface
specification, and a marked cell leaves with ce set in its header. A unicast
cell is decided in the slot of its grant. A multicast cell is decided in the
slot at whose update it becomes the head of its class, either by promotion
after a leaving grant or by opening an empty class with the enqueue of the
slot. An input takes one grant per slot, so a slot holds at most two
decisions: the decision of the grant (a unicast cell or a promoted head) and
the decision of an opened head. Both use the random value r of the slot.

The decision of slot s takes its inputs as they are in phase 7 of slot s.
The marking registers of all four classes and r are sampled into flops at the
end of phase 7, because the class of a unicast cell is known only from the
pick registered at that edge. The depths are read in phases 0 and 1 of slot
s + 1 instead, which gives their phase-7 values, because the queue lengths
change only at the ends of phases 2 and 5, the class counts at the ends of
phases 2 and 6 and the multicast lengths at the ends of phases 1 and 6. A
bound checker asserts that all three hold through phases 0 and 1. The two
decisions then share one operand stage, one pair of multipliers and one
compare stage, one cycle apart, as the following table shows.

===== ===== ========================================= =========================================
Slot  Phase Decision of the grant                     Decision of an opened head
===== ===== ========================================= =========================================
s     6     New heads registered, a multicast grant
            takes the mark of its head
s     7     Class pick, registers and r sampled,
            LFSR stepped or loaded
s + 1 0     Depths selected, compared with MIN and
            MAX, d - MIN formed and registered
s + 1 1     Products registered                       Depths selected, compared, registered
s + 1 2     r compared, mark registered               Products registered
s + 1 3     ``stat.cell_marked`` pulse                r compared, head mark registered
s + 1 4                                               ``stat.cell_marked`` pulse
===== ===== ========================================= =========================================

The depth q of a unicast decision is the length of the picked queue, taken
from the list's length flops at the registered pick. For a multicast decision
it is the class length of the multicast window after the update, which no
longer counts a head that left and counts the new head. n is the class count
of section 2.9. Each depth is extended to 11 bits. The operand stage forms
d >= MAX and, when d >= MIN, the excess d - MIN in 11 bits, and zero
otherwise. The product stage forms both products (excess x S) to their full
27 bits, each from registers into a register, so a multiplier has a whole
cycle. The compare stage extends r to 27 bits, so a trigger is d >= MAX or
r below its product, and a cell is marked when its class is enabled and
either depth triggers. The unit holds about 480 flops of marking state:
308 for the sampled registers, 32 for the LFSR and the sampled r, 122 for the
operand and product stages and the rest for the marks and new-head flags.

The LFSR advances 16 steps at the end of every phase 7 through one XOR
matrix, or loads its seed state when ``seed_load`` was high in any cycle of
the slot. A request seen before phase 7 is held in a pending flag until the
end of the slot. The seed state is formed from ``mark_seed`` and ``port_id``,
and reset loads that of the reset value of MARK_SEED.

A unicast mark is held in one flop until the read stream takes it in phase 5
of slot s + 1. A multicast mark is held in one flop per class, beside the
head, and a multicast grant takes the mark of its class in phase 6 with the
head cell. Every copy of a head therefore carries the mark of its decision,
and a head that stays after a grant without free keeps its mark. The read
stream registers the mark with the cell in phase 5, cleared for a null read,
and the select is decoded one cycle ahead like the zero select of a null
cell. The mark is ORed into ce (header bit 5) as beat 0 is loaded into the
lane register at the edge that ends phase 7 of slot g + 1, g being the slot
of the grant, and beat 0 with its ce is on the lane in phase 0 of slot
g + 2. Nothing is stored per cell and the banks keep ce = 0.

``stat.cell_marked`` pulses once per decision that marks, in phase 3 or 4 of
slot s + 1. A head that is flushed after its decision is still counted.

Reset clears the sampled registers, the decision stages, the marks and the
pending seed flag, and loads the LFSR. A flush and a port disable change no
marking state. While the input is inactive its heads are cleared at the
update, so no multicast decision is made, but a unicast grant in flight is
still decided.

3. RAM Access Plan
==================

Every RAM is single-port. The tables below give the access of each RAM in
each phase. A cell is counted in the slot in which its step is taken, and an
access is made only when its step has work. No RAM has more than one access
in a cycle, so none has more than eight in a slot. The eligible counts and the
class cell counts read the queue lengths in flops and add no RAM access, and
so does marking, which reads only flops and ORs its bit into the lane
register.

The unit registers the slot phase and the slot counter from the broadcast and
advances both by one cycle, so its copies equal the broadcast in every cycle
after the shared reset. Every phase decode below and the stamp of each cell
come from these copies, which keeps the slot timer's fan-out out of the paths
to the RAM pins. The copies carry the keep attribute, because synthesis would
otherwise join them with the timer's registers. The enables and addresses of
the two cell banks are decoded one cycle ahead, from the next phase and the
next stream state, into flops that drive the macro pins directly.

The update enable of phase 2 and the splice clear enable of phase 5, which
load the flags, lengths and head stamps of every queue, are decoded in the
same way from the next phase. They are held in one kept flop per group of
four queues, which is reset to the decode of phase 0, so the cycle behaviour
is that of a decode of the current phase. A bound checker asserts that every
copy equals that decode.

3.1 Head, tail and link RAMs
----------------------------

The list RAMs are accessed as follows.

===== ========================= ========================= ==================================
Phase Head RAM                  Tail RAM                  Link RAM
===== ========================= ========================= ==================================
0     read head(dequeue queue)  read tail(dequeue queue)  write link(spliced tail) = free head
1                               read tail(enqueue queue)  read link(dequeue head)
2
3     write head(dequeue queue) write tail(enqueue queue) write link(old tail) = (cell, stamp)
4     write head(enqueue queue)
5     read head(spliced queue)  read tail(spliced queue)  write link(retired cell) = free head
6                                                         read link(free head) for the pop
7                                                         read link(new multicast head)
===== ========================= ========================= ==================================

The link word written in phase 3 holds the new cell's pointer, stamp, group
and cont bit. Because the queue of each head and tail access depends on the
phase alone, the address select of both RAMs is decoded from the phase one
cycle ahead and held in flops. The dequeue in phases 0 to 3 serves a unicast grant, a
multicast grant with free set or a release, never two of them. The splice
link write in phase 0 belongs to the queue read in phase 5 of the previous
slot. The head RAM has at most four accesses per slot, the tail RAM four and
the link RAM six.

One splice is made per slot. The link RAM is still idle in phases 2 and 4,
and the head and tail RAMs in phases 6 and 7, so two more splices would fit
with reads in phases 6 and 7 and link writes in phases 2 and 4. They are not
used, because one flush event per slot is presented and a second splice
would only shorten the sequence.

3.2 Cell banks
--------------

The banks are accessed as follows, with b the beat number.

===== ======================= =======================
Phase Even bank               Odd bank
===== ======================= =======================
0     read beat 2             write beat 7 (previous)
1     write beat 0            read beat 3
2     read beat 4             write beat 1
3     write beat 2            read beat 5
4     read beat 6             write beat 3
5     write beat 4            read beat 7
6     read beat 0 (next)      write beat 5
7     write beat 6            read beat 1 (next)
===== ======================= =======================

The write stream runs one cycle behind the cell interface and the read stream
two cycles ahead of the lane, so each bank writes in one parity of phase and
reads in the other. Each bank has eight accesses per slot at full load. The
address of beat b of cell k is 4k + b div 2.

A retired cell returns to the free list in phase 5 of slot g + 2, after its
last read, and a new cell is written from phase 1 of the following slot at
the earliest.

4. Free List
============

The free list is a linked list through the link RAM, pushed and popped at its
head. Cells at and above a high-water mark have never been used and are
handed out first, so reset needs no sweep. Reset preallocates cell 0 and sets
the mark to 1.

The preallocation register is refilled in phase 6 from the high-water mark,
or by a pop from the list that completes in phase 7. A cell therefore returns
to the ingress in slot g + 3 after the grant of slot g that freed it, and
``cell.ready`` in slot s is high exactly when fewer than ``NUM_CELLS`` cells
are held, counting every transfer before slot s and releasing the cells of
grants of slot s - 3 and earlier.

A whole queue is spliced onto the free list in constant time by writing
link(tail) = free head, moving the free head to the queue head and adding
the queue length to the free count (section 5.1).

5. Port Disable
===============

5.1 Splice and flush events
---------------------------

The ACTIVE bits of the input and of every output are sampled in phase 0 of
every slot, together with the cell handshake. A unicast queue 4j + c is
flushed in a slot when input i or output j was inactive at that sample, and
a multicast queue when input i was. In phase 4 the lowest nonempty flushed
queue is taken, on the flags after the enqueue and dequeue of the slot. Its
head, tail and length are read and its flag and length cleared in phase 5,
so the class pick of phase 7 finds it empty. Its tail is linked to the free
head in phase 0 of the next slot. An input with every queue occupied is
therefore flushed in at most 4N + 4 slots.

The ledger samples the ACTIVE bits in phase 6, so the last grant to an
inactive output j is presented in phase 6 of the slot whose ledger update
first sees it. The first splice for output j falls in that same slot only
when the output becomes inactive in phase 7 or phase 0. Otherwise every
grant to output j is answered before its queues are spliced, and its cells
reach the inactive egress and are removed there. A grant that meets the
first splice finds a null cell only when no other class queue of its edge
holds a cell (section 5.2).

An edge owes a flush event from the slot of its first splice until its four
class queues are empty, which a grant in flight can also bring about. In
phase 5 the lowest edge that owes an event and has no cell left after the
splice of the slot is chosen, and its event is presented in phase 6 of the
same slot. An edge that held no cell when its port became inactive gets no
flush event, because its occupancy in the ledger is already zero.

The steps of one splice are placed in the phases below. The queue search of
phase 4 and the edge pick of phase 5 are kept in separate cycles because
each is a priority search over a wide vector (260 queues and 64 edges in the
large build).

===== ==========================================================================
Phase Splice step
===== ==========================================================================
0     ACTIVE bits sampled into the flush mask
4     Lowest nonempty queue of the mask found and registered
5     Head, tail and length of the queue read, its flag and length cleared,
      flush event edge chosen and the owed and clean state of every edge updated
6     Flush event presented, output flush done set
0     Tail linked to the free head, free count and held-cell level updated
      (next slot)
===== ==========================================================================

The edge pick of phase 5 reads the queue flags before the clear at the end
of that phase, and treats the spliced queue as empty.

5.2 Flush meeting an enqueue or a dequeue
-----------------------------------------

The splice acts on the queues after the enqueue and dequeue of its slot. An
enqueue and a splice of one queue never share a slot, because both take the
port state of the same phase 0. The outcomes are given in the following
table.

=================================================== ============================================
Meeting                                             Outcome
=================================================== ============================================
Port made inactive after phase 0 of a slot with a   The cell is enqueued and its enqueue event
cell for one of its queues                          presented. It is flushed with its queue in a
                                                    later slot.
Port inactive at phase 0 of a slot with a cell for  The cell is discarded (section 5.3).
one of its queues
Dequeue of the queue by a grant of the slot before  The cell is read and driven on the lane as
                                                    usual, and the dequeue event is not null.
Grant of the slot to an edge spliced in that slot   The class pick finds the queue empty. Another
                                                    nonempty class of the edge is served,
                                                    otherwise a null cell and a null dequeue
                                                    event follow.
Multicast or release grant to a head whose queue    A multicast grant drives a null cell, a
is already spliced                                  release drives nothing, and neither frees a
                                                    cell.
=================================================== ============================================

The enqueue and dequeue events of a slot describe the queues before its
splice, so their head stamps can name a queue that the flush event of the
same slot empties.

5.3 Discarded cells
-------------------

A cell handed over while input i is inactive, or a unicast cell to an
inactive output, is taken and discarded with the port state of the same
phase 0. The preallocated cell stays in its register, so nothing is written
and the cell is never held. A discarded cell presents no enqueue event,
gives no ``stat.cell_enqueued`` pulse and does not count in
``stat.cells_held``. Multicast cells are discarded only for an inactive
input, because the fill drops an inactive output from the residuals.

5.4 Input drain and termination
-------------------------------

While the input is inactive the multicast heads are updated to invalid at
every phase 6 and the multicast window is emptied. Let s be the first slot
whose phase 6 sees the input inactive, which is the first ledger update that
sees it. Grants can arrive up to phase 6 of slot s + 1, and their lane
cells end in phase 7 of slot s + 3. The last beat reaches every egress in
phase 1 of slot s + 4 and is written by phase 2.

``term_request`` is pulsed in phase 1 of the first slot, from s + 5 on,
whose phase 0 finds every queue empty, no flush event owed and no splice in
flight. ``vbm_flushed`` is high from the next cycle while the input stays
inactive, so the registers never see it without the request. Everything of
the sequence is cleared in the first cycle in which the input is active.

5.5 Output flush status
-----------------------

The flush of output j is done at the end of phase 6 of a slot that sampled
output j inactive and found its edge empty with no flush event owed after
the splice. ``output_flushing`` is the OR over the outputs that were inactive
in the cycle before and whose flush is not done. It is therefore high from
the cycle after an output becomes inactive, even when the edge is empty, and
low from phase 7 of the slot that presents the last flush event of the edge,
or of the first slot that samples the output inactive when the edge is
empty. An output that is active again clears its done state, so a later
disable starts a new flush.

6. Verification
===============

6.1 Assertions
--------------

The checker ``mps_vbm_chk`` holds the following concurrent assertions.

=============== =====================================================================
Assertion       Property
=============== =====================================================================
a_*_port        At most one access per cycle on each list RAM and bank
a_slot_accesses At most eight accesses per slot on each list RAM and bank
a_count         Free cells, preallocated, retiring, spliced and queued cells add up to
                the size
a_ownership     Each cell is unused, free, held or queued, and moves only between
                allowed states
a_order         A followed cell leaves its queue after exactly the cells ahead of it
a_nonempty      The queue flags match the queue lengths
a_deq_queue     A dequeue names a nonempty queue
a_ready_*       Ready only in phase 0, and always when a free cell exists
a_refused       A cell offered without ready is not taken
a_header        Taken cells are unicast to a built output or multicast to one of
                64 groups, from this input
a_mc_grant_head A multicast or release grant finds a valid head of its class
a_one_dequeue   No unicast pick beside a multicast read or dequeue
a_mc_head_cell  A multicast list dequeue removes the cell that its grant named
a_head_stable   Head fields change only at the end of phase 6
a_head_valid    The head of each class is valid exactly when a multicast cell of
                that class is queued after the update
a_cells_held    The held-cell level matches the free list and the mark
a_link_word     The link word of a tagged cell's predecessor names the tagged cell
                with its group and cont bit while the predecessor is queued
a_enq_phase     Events only in phase 6
a_flush_*       Flush events only in phase 6, for an edge of an inactive port,
                and with the four queues of the edge empty
a_splice_*      A splice takes a nonempty queue with its whole length
a_lane_*        Every lane cell has exactly eight beats, sop on the first
a_*_copy        The local phase and stamp equal the slot broadcast
a_pick_open     A unicast pick serves a nonempty class that B leaves open
a_pick_null     A null pick finds no nonempty open class on its edge
=============== =====================================================================

The checker ``mps_vbm_pfc_chk`` holds the assertions of the eligible counts
and XOFF below. Its expected values are formed from the queue lengths, not
from the capped registers.

==================== ================================================================
Assertion            Property
==================== ================================================================
a_blocked_stable     The copy of B changes only at the start of phase 6
a_load_copy          Every load enable copy equals the decode of phase 5
a_elig_value         In phase 6 every e equals min(3, lengths of the unblocked classes)
a_elig_stable        The eligible counts change only at the start of phase 6
a_class_cells        Each class count equals the sum of the lengths of its queues,
                     plus a queue spliced in phase 6, less a multicast head that left
                     at the update until its list dequeue
a_xoff_rule          XOFF of phase 0 follows the hysteresis rule on the counts of
                     phase 7
a_xoff_hold          XOFF changes only at the start of phase 0 or after an inactive
                     cycle
a_xoff_inactive      XOFF is low after every cycle with the input inactive
a_xoff_slot          The slot pulse is high exactly in phase 0 with any XOFF high
==================== ================================================================

6.2 Proof
---------

The list core ``mps_vbm_list`` is proved in a harness that replaces the class
pick by a free choice among nonempty queues, made in phase 7 as the pick is,
and tags a freely chosen enqueued cell. Multicast and release grants use the
same dequeue and return steps, so the free choice covers them. The window
peek is driven freely in phase 7 with any cell. The harness holds the slot
counter at zero, because no proved property reads the stamps. In the flush
tasks the flush mask is driven freely in every cycle, so any queue can be
spliced in any slot, also one with an enqueue or dequeue in that slot. The
other bounded tasks hold the mask at zero and keep their depth. The
properties are
cell conservation, ownership, the order of the tagged cell, the queue flags,
a single access per RAM port and cycle, and the link word of the tagged
cell's predecessor, which names the tagged cell with its group and cont bit
until the predecessor leaves its queue. A splice turns exactly the queued
cells of its queue into free cells, so a free list that hands out a cell of
another queue, or a count that differs, fails ownership or conservation.
The lengths that the list presents to the eligible counts and class counts
are proved equal to the harness's own lengths in every cycle. The proof is
bounded, with the depths below in cycles (eight per slot).

============ ======= ======= ======= ====================================
Task         Queues  Cells   Depth   Purpose
============ ======= ======= ======= ====================================
``cells4``   4       4       56      Free list reuse within the bound
``cells16``  20      16      40      Queue count of four ports
``flush4``   4       4       48      Splices, and reuse of spliced cells
``flush16``  20      16      32      Splices at the queue count of four ports
``cover4``   4       4       56      Reuse, reuse after a splice, ordered dequeue
                                     and peek reached
============ ======= ======= ======= ====================================

The marking decision ``mps_vbm_mark`` is proved alone at 1,024 cells, so the
depths span all 11 bits, in a harness that runs the phase and drives every
register field, ``seed_load``, ``mark_seed``, the depths and the decision
requests freely in every cycle. The depths are only held through phases 0
and 1, as the unit guarantees. The harness samples the registers in phase 7
and forms, for each decision, the two ends of the rule: no mark when the
class is disabled or both depths are below the smaller of MIN and MAX of
their trigger, and a mark when the class is enabled and either depth is at
or above its MAX. It checks them against the mark and the pulse when the
decision completes, and checks that no pulse comes without a decision. The
ends do not depend on r, and r is free in any case, because a seed load
with a free seed reaches every nonzero state within one slot and the
induction step starts from any LFSR state. The proof is unbounded, by
k-induction at depth 20 (``ends_kind``), and takes under a minute of
processor time.

The checker ``mps_vbm_mark_chk`` samples the registers and r in phase 7 and
forms its own decision from the depths with the rule of the interface
specification in integer arithmetic. It holds the following assertions and
cover points.

================= ================================================================
Assertion         Property
================= ================================================================
a_mark_off        No mark and no pulse when the class is disabled or both depths
                  are below the smaller of MIN and MAX of their trigger
a_mark_on         A mark and a pulse when the class is enabled and either depth
                  is at or above its MAX
a_mark_rule       The mark and the pulse of every decision equal the rule
a_marked_pulse    No pulse without a decision
a_mark_stable     The marks change only at the ends of phases 2 and 3
a_depth_stable    Queue lengths, multicast lengths and class counts hold through
                  phases 0 and 1
a_open_arrival    A class opens only with a multicast enqueue of that class
a_one_promote     At most one class promotes per update
a_grant_exclusive A unicast decision and a promoted head never share a slot
a_lfsr_*          The LFSR is never zero, loads the reset seed state, steps or
                  loads only at the end of phase 7, as the rule gives
a_null_unmarked   ce is never set in a null cell on the lane
cov_queue_only    A decision in which only the queue depth triggers
cov_class_only    A decision in which only the class depth triggers
cov_both          A decision in which both depths trigger
cov_ramp_mark     A mark with both depths below their MAX, decided by r
cov_mc_mark       A multicast head marked
================= ================================================================

6.3 Testbench
-------------

The testbench ``tb_vbm`` runs the unit at 16 ports with 512 cells and at 64
ports with 1,024 cells. A reference holds a FIFO per queue, the round robin
state per edge and the count of held cells. It checks every lane beat of every
cell, null cells, every event field, and ``cell.ready`` in every phase.

For multicast it holds a FIFO per class, the head of every class and the
class fanouts, and applies the head rules of the interface specification at
every phase 6 with the group table of that cycle. It checks the head of
every class in every cycle, the lane beats of multicast grants, and the
enqueue pulse and held-cell level. Each multicast or release grant names a
class chosen at random among the valid heads, and its class counts for XOFF
drop at the update of the grant's slot. The group table is written at random
cycles, and cont cells are mixed in so that inherited fanouts differ from the
table. The runs below exercise multicast.

==================== =============================================================
Run                  Traffic
==================== =============================================================
``mc_mixed_s9``      Unicast and multicast, all grant kinds, four groups rewritten
``mc_cont_s10``      Mostly multicast, 60% cont cells, two groups, buffer full
``mc_stream_s11``    One multicast cell in and one head freed per slot
``mc_sustained_s12`` One class, a backlog of 64 cells, then one in and one out
``mc_sustained_s13`` The same over four classes with cont cells and group writes
``mc_full_s14``      Fill and drain with half multicast and 20% release grants
``large_mc_*``       The mixed and sustained runs at 64 ports and 1,024 cells
``mc_hold_s29``      Multicast only, the class 3 head held without a grant in every
                     other period of 600 slots, XOFF thresholds near 48 cells
==================== =============================================================

The stream and sustained runs also require a valid head of some class in
every phase 6 of the run, so a head is available in every slot. The hold
run stands for a head whose outputs are all paused. It fails unless the
heads of the other classes are granted while the held head is valid, the
XOFF of class 3 rises, and the XOFF of no other class rises. A run with
more than one class and more than 20 multicast or release grants fails
unless its grants name two or more classes and, except in the stream run,
some grant chooses among two or more valid heads.

The disable runs below drive the ACTIVE bits at random cycles. The reference
applies the splice rule of section 5.1 to its own queues in every phase 6,
after checking the enqueue and dequeue events and before the grant, and
checks the flush events, the discards, ``output_flushing``, the phase of
``term_request`` and ``vbm_flushed`` in every cycle. An output or input is
made active again only after its flush or termination is done. Grants reach
an inactive port up to phase 6 of the slot after the ledger sees it, and a
share of them names an inactive edge.

======================== ================================================================
Run                      Traffic
======================== ================================================================
``out_disable_s17``      Unicast, single outputs disabled and enabled again
``out_many_s18``         Fill and drain with many outputs inactive at once
``in_disable_s19``       Unicast, the input disabled and enabled again
``in_mc_disable_s20``    Mostly multicast with input disables, null multicast grants
``in_out_disable_s21``   Fill and drain, input and output disables and multicast mixed
``large_disable_s22``    Input and output disables at 64 ports and 1,024 cells
======================== ================================================================

The testbench drives ``block.blocked`` itself. At the start of phase 6 of
every slot each bit of the chosen outputs toggles with a set probability,
and the drain at the end of a run clears every bit. The reference picks
over the open classes with the copy of the grant's slot, checks every e in
phase 6 after its own splice and before the grant, and checks that e holds
in the other seven cycles. It counts the cells of each class after the
events and the splice of the slot, applies the XOFF rule at phase 7 and
clears XOFF after any cycle with the input inactive, and checks
``pfc.xoff`` and ``stat.xoff_slot`` in every cycle. Thresholds can be
rewritten at random cycles. The runs below exercise priority flow control.

======================== ================================================================
Run                      Traffic
======================== ================================================================
``block_s23``            Random unicast, every output and class toggling its block
``block_hot_s24``        Fill and drain on three hot outputs whose classes are blocked
``xoff_s25``             Fill and drain with XOFF thresholds near 96 cells, multicast
                         mixed, thresholds rewritten
``pfc_disable_s26``      Blocking and XOFF with input and output disables
``large_pfc_s27``        Blocking and XOFF at 64 ports and 1,024 cells
``xon_above_xoff_s42``   Twelve slots of cells, then a steady count with XON thresholds
                         at or above XOFF thresholds in two classes
======================== ================================================================

A blocking run fails unless some grant finds only blocked classes and some
e is reduced by blocking. An XOFF run fails unless XOFF both rises and
falls. In every slot whose count has not changed since the last load, with
XON at or above XOFF, XOFF must equal n >= ``xoff_threshold[c]``, and the
steady run fails unless at least half of its slots are such slots with XOFF
high.

For marking, the reference keeps the LFSR of every slot, stepped one bit at
a time, and the seed rule with SEED_LOAD. It records each decision at the
update of phase 6, with q and n on its own queues, and decides it in phase 7
with the registers and r of that cycle. It checks ce in beat 0 of every cell
on the lane, including every copy of a multicast head, and counts the
``stat.cell_marked`` pulses of each slot against the marks of the slot
before. Marking registers can be rewritten at random cycles, or only in
phases 6, 7 and 0, and a reset run resets the unit at a random cycle every
700 slots, after which the reference starts again from slot 0 with the
reset seed state. The runs below exercise marking. Each fails unless it
marks some cells and leaves others unmarked, and unless its own case
occurs, as the table gives.

========================= ======================================================================
Run                       Traffic and required case
========================= ======================================================================
``mark_queue_ramp_s30``   Queue ramp from 4 to 40, class trigger off, ramp decisions both ways
``mark_class_ramp_s31``   Class ramp from 40 to 300, queue trigger off, class marks alone
``mark_step_s32``         MIN = MAX on both depths, marks by each depth alone
``mark_disabled_s33``     Classes 0 and 2 enabled, 1 and 3 never marked though decided
``mark_inverted_s34``     Queue MAX 8 below MIN 30, marks between the two
``mark_same_slot_s35``    Grants to the queue of the cell enqueued in the slot, some marks that
                          the enqueued cell decides
``mark_mc_s36``           Multicast heads of every class, copies of marked heads
``mark_seed_load_s37``    SEED_LOAD pulses and seed writes, including a seed state of zero
``mark_write_s38``        Marking registers rewritten in phases 6, 7 and 0
``mark_reset_s39``        Reset in mid-traffic with marking on, marks after a reset
``mark_mixed_s40``        Blocked classes, XOFF, multicast, writes, seed loads and same-slot
                          grants, class 2 disabled
``large_mark_mixed_s41``  The mixed case at 64 ports and 1,024 cells
========================= ======================================================================
