===================
Egress (mps_egr)
===================

1. Design
=========

1.1 Overview
------------

``mps_egr`` is built once per output. It stores every cell that the crossbar
delivers in a 64-cell buffer, reassembles the byte streams of the cells into
packets per context (source, class, cell type) and sends them on the output
stream with TID = {cell type is multicast, class, source}. The buffer keeps one
list per class, and at each cell boundary the oldest head among the classes
that are not paused is sent next, so without pause the cells are processed in
arrival order, by the rules of the Interface Specification (section 9.3).

The unit is split into five modules. The following table lists them.

===================== ==================================================================
Module                Content
===================== ==================================================================
``mps_egr``           Lane input, cell buffer RAM, cell loader, two cell buffers, output
                      queue, credit return, statistics, pause, blocked classes and
                      watchdog
``mps_egr_list``      Slot table, free list, class lists, head selection, discard walk
                      and the cell counts per source and class
``mps_egr_seq``       Context store, context prefetch and the beat sequencer
``mps_egr_align``     Beat pair select, byte shift, residue merge, context write
``mps_egr_pkg``       The sequencer operation passed to the realigner
===================== ==================================================================

1.2 Ports
---------

The ports are listed below. Cells are recognized by ``lane.sop``, so only the
watchdog and the paused-slot statistic read the slot phase.

=================== ============================ ================================================
Port                Type                         Use
=================== ============================ ================================================
``clk``, ``rst_n``  wires                        Clock and synchronous reset
``slot``            ``mps_slot_if.unit``         ``phase``
``cfg``             ``mps_cfg_if.unit``          ``output_enable``, ``pause_enable``,
                                                 ``class_limit``, ``watchdog_slots``
``port_id``         [log2 N - 1:0]               Number of the output
``lane``            ``mps_lane_if.dst``          Cells from the crossbar
``credit``          ``mps_credit_if.egr``        One pulse per credit returned
``stat``            ``mps_stat_if.egr``          Output statistics events and the buffer level
``port``            ``mps_port_if.egr``          ``egr_quiet`` and ``term_pending[N]``
``pfc``             ``mps_pfc_if.egr``           ``pause[4]`` in, ``blocked[4]``, ``paused[4]``
                                                 and ``watchdog[4]`` out
``term_request``    [N-1:0]                      One pulse per source from its buffer manager
``m_axis_*``        flat                         Output stream (tvalid, tready, tdata[255:0],
                                                 tkeep[31:0], tlast, tid[8:0], tuser[1:0])
=================== ============================ ================================================

1.3 Pipeline
------------

The lane is registered on entry. A null cell is removed at its sop. Every other
cell takes a slot from the free list, and every pair of its beats forms one
512-bit word of the cell buffer RAM. When its last word is written the cell
joins the list of its class. The loader copies the head picked by
``mps_egr_list``, word by word, into one of two cell buffers (flops), and the
slot returns to the free list when the last word is read. The sequencer takes
cells from the buffers in the order in which they were loaded, reads the context of the next cell ahead of time, and issues
one operation per cycle. An operation names a 32-byte window of the cell, the
number of residue bytes placed in front of it, the byte count of the beat and
whether the context is written. The realigner turns each operation into an
output beat and, at the end of a cell, into the new residue.

The following table gives the stages of one operation.

========= ====================== ================================================================
Stage     Module                 Work
========= ====================== ================================================================
S         ``mps_egr_seq``        Step decision from the cell state, operation registered
A         ``mps_egr_align``      Two extended beats selected for the beat window and for the
                                 tail window, context residue captured
B         ``mps_egr_align``      Byte shift of both pairs, residue merge, tkeep, beat registered,
                                 new residue registered
C         ``mps_egr_align``      Context RAM write
Q         ``mps_egr``            Beat written to the output queue, head drives ``m_axis_*``
========= ====================== ================================================================

The output queue has six entries. The sequencer issues an operation that
carries a beat only while an entry is free, counting the beats still in stages
A and B, so ``m_axis_tready`` never reaches the sequencer. From issue to the
pop of the beat and the return of its entry takes five cycles, which six entries
cover, so the output sends one beat per cycle for as long as operations are
ready. When tready is low the head entry stays on the output unchanged.

2. Cell Buffer
==============

2.1 Storage
-----------

The buffer is one single-port RAM of 256 words of 512 bits (64 slots of four
words) behind ``mps_ram_sp``. Beat b of a cell is counted from ``lane.sop``, so
the datapath does not depend on the slot phase. Even beats are held in a
register and written together with the following odd beat. A fill counter
counts cells from their first beat until their last word is read or they are
discarded, and the credit rule of the Interface Specification (section 8.5)
keeps it at or below 64. A null cell is never counted.

2.2 Access plan
---------------

A cell write takes the cycles of beats 1, 3, 5 and 7 after sop, so two writes
are never in consecutive cycles. The loader reads in every cycle without a
write. The following table gives the plan for cells arriving in every slot,
with beat b of a cell in phase b + 2 on the lane and in phase b + 3 after the
input register.

========== ========== ==================================================
Phase      Access     Word
========== ========== ==================================================
0          write      word 2 of the arriving cell (beats 4 and 5)
1          read       next word of the cell being loaded
2          write      word 3 of the arriving cell (beats 6 and 7)
3          read       next word of the cell being loaded
4          write      word 0 of the next cell (beats 0 and 1)
5          read       next word of the cell being loaded
6          write      word 1 of the next cell (beats 2 and 3)
7          read       next word of the cell being loaded
========== ========== ==================================================

The RAM thus gives four writes and four reads per slot, and a cell load of four
reads keeps pace with one arriving cell per slot. With fewer arrivals the
loader reads in every cycle. Cells that arrive at other phases keep the same
pattern relative to their sop.

2.3 Slot table and lists
------------------------

``mps_egr_list`` keeps the following state for the 64 slots in flops. Every
list update is a fixed set of flop writes, so no update searches or waits.

=================== ============================================================
State               Content
=================== ============================================================
Link                Next slot of the free list or of a class list (6 bits)
Slot fields         Class, source and arrival number (8 bits) of the cell
Flags               Used, listed, stale, marked for a termination, to discard
Free list           Head, tail and count. Reset links slot s to s + 1.
Class lists         Head, tail and length of each of the four classes
Class counts        Cells of each class from sop until their slot is freed
Source counts       Cells of each source from sop on the lane until they start
                    in the sequencer or are discarded, and the wait count of a
                    termination request (section 7.3)
=================== ============================================================

A slot is taken from the head of the free list in the cycle of the sop at the
lane register and returns to its tail when the loader reads the last word of
the cell, or when the discard walk removes the cell. The sop of a cell and the
release of a slot never take the last free slot twice, because a cell is only
granted against a credit that its slot returned earlier. A cell joins the tail
of its class list in the cycle of its last write and leaves from the head when
the loader starts it. A class list thus holds complete cells in arrival order.

2.4 Head selection
------------------

A class is eligible when its list is not empty, its head is not marked for
discard, and it is not paused while the output is active. An inactive output
drains every class whatever the pause. Among the eligible heads the loader
takes the one with the oldest arrival number, compared modulo 256. The
arrival number of each head is kept in a register, loaded with the number of
the next cell of the list whenever the head leaves, so the pick compares four
registers. The loader starts a cell whenever it is idle, a head is eligible and
a cell buffer is free.

A head can be held back behind a pause while more than 128 newer cells arrive,
which would wrap the arrival numbers. Each slot therefore becomes stale once
128 cells have arrived after it, and a stale head goes before every other head,
stale heads among themselves in class order. Without a pause every held cell
has fewer than 64 newer cells, because cells then leave in arrival order, so
no head is stale and the order is exactly the arrival order.

2.5 Cell buffers
----------------

The two cell buffers are used in turn by the loader and the sequencer. A buffer
is taken by the sequencer when its cell starts, and it may be refilled from the
cycle in which the last operation of its cell is issued. A word read from the
RAM in cycle t is written into the buffer at the end of cycle t + 1, and the
last operation reads the buffer in stage A during cycle t + 1, so it still sees
the old cell. The first word carries the header, so the context of the next
cell can be fetched before the rest of the cell has been loaded.

3. Context Store
================

3.1 Contents
------------

The contexts are indexed by {cell type is multicast, class, source}, 128 of
them for 16 ports and 512 for 64 ports. The in-packet flags are held in a flop
array that reset clears, so no RAM sweep is needed after reset. The rest of a
context is held in a single-port RAM of 255 bits per word behind
``mps_ram_sp``: the residue (a 5-bit length and 31 bytes), the congestion mark
of the open packet and a flag that the packet has sent a beat (section 9.1).
Its contents are used only for a context whose in-packet flag is set, and
every such context has been written since reset.

3.2 Access plan
---------------

Each non-null cell reads its context once and writes it once. The read is
issued for the next cell while the current cell is sequenced, and the write
happens in stage C of the last operation of the cell. A write has priority,
and a read waits for a free cycle. Two accesses per cell in an eight-cycle slot
leave the RAM idle for most cycles.

The read of the next cell waits for two conditions:

* the previous cell of the same buffer has written its context (no operation of
  that buffer with a context write in stages A to C), so the RAM holds the state
  of every cell older than the current one,
* the current cell has issued its first operation, because that operation takes
  its residue from the RAM output in stage A, and the RAM output holds until the
  next read.

3.3 Bypass
----------

The current cell writes its context only after the next cell has read it. When
the two cells share a context, the next cell takes the state of the current
cell instead of the RAM data. The sequencer keeps the in-packet flag and the
residue length of the last cell that wrote a context, and the realigner keeps
the residue bytes of the last write in the register that feeds the RAM write.
The bypass is chosen when the next cell starts:

* when the current cell finishes in the same cycle, its final flag and length
  are used directly and compared against its own context,
* otherwise the saved flag and length of the last writer are used when the
  context matches it.

The residue bytes are taken in stage B from the saved residue register, which
by then holds the residue of the previous cell. Back-to-back cells of one
context therefore run without a gap.

4. Sequencer
============

4.1 Cell start
--------------

The next cell starts in the cycle in which the current cell issues its last
operation, or as soon as it is loaded and its context has been read when the
sequencer is idle. Its start state follows from the header and the effective
context state (flag and residue length r), as the following table shows.

========================= =========================================================================
Case                      Start state
========================= =========================================================================
Null cell                 One operation that only frees the buffer
cont set, context idle,   One operation that writes the context idle (orphan discarded whole)
no packet end
cont set, context idle    First end consumed silently, bytes after it start at position 0
cont set, in packet       Residue of r bytes in front of payload byte 0
cont clear, in packet     Termination beat first (r residue bytes, tlast, tuser = 1), then as below
cont clear, idle          Payload byte 0 starts a packet
========================= =========================================================================

An error end cell (cont set, byte count 0, one end at offset 0) follows the
same table. Its end lies before payload byte 0, so the sequencer places the
end one byte lower for a cell whose byte count is 0: the limit of its end beat
is the end offset plus 32 instead of 33. In a context that is in a packet the
cell therefore gives one end beat of the r residue bytes with tlast and tuser
set to the end's error bit (tkeep all zero when r is 0), and the same
operation writes the context idle with an empty residue. In an idle context
the first end is consumed as for any orphan and the cell writes the context
idle without a beat.

4.2 Step rule
-------------

The sequencer keeps the limit ``lim``, the payload index just past the bytes
that a full beat would take (the current position plus 32 minus the residue
bytes in front), and the packet ends not yet consumed, shifted so that the
next end is always entry 0. Each cycle one of the following operations is
issued:

* an end beat when the next end lies before ``lim``, with the bytes up to and
  including the end, tlast and tuser set to the end's error bit,
* a full beat when the cell still holds every byte before ``lim``,
* otherwise a residue write of the remaining bytes and the residue in front.

After a beat the sequencer checks whether the remaining bytes, if any, end the
cell without a further beat. In that case the same operation also writes the
context, with the residue taken from a second window that starts after the
beat (the tail window). A cell of b output beats therefore takes b cycles, or
one cycle when it sends no beat. The beat window starts at cell byte
16 + ``lim`` - 32, and the residue bytes in front of payload byte 0 put that
start up to 31 bytes below the payload, so windows are indexed in a cell
extended by one beat of zeros below beat 0.

5. Realigner
============

Stage A selects, for each of the two windows, the pair of extended beats that
contains it (a 10-to-1 choice of 256-bit beats over both buffers). Stage B
shifts each pair right by the window's byte offset, replaces the first bytes of
the beat window by the residue bytes, and forms tkeep as 2^m - 1 from the byte
count (all ones for 32, all zero for an empty termination beat). The new
residue is the merged beat window for a residue write alone, and the shifted
tail window when it comes with a beat. Bytes outside tkeep and residue bytes
past the residue length are not cleared.

6. Credits and Statistics
=========================

A credit is owed for every null cell at its sop, for every cell whose last
word is read from the buffer RAM, and for every cell that the discard walk
removes. Up to three can fall in one cycle. They are added to a pending-return
counter, and ``credit.ret`` pulses in every cycle that follows a cycle in which
the counter, with that cycle's returns added, is not zero, taking one from it.
A single return therefore pulses in the next cycle, as before, and no return is
lost. The credits returned plus the counter plus a pulse on the line always
equal the cells received minus those held.

The statistics events are registered, so each follows its cause by one
cycle. The following table lists them.

==================== ==================================================================
Event                Source
==================== ==================================================================
``tx_packet``        Accepted last beat with tuser clear
``tx_error``         Accepted last beat with tuser set, termination and error end beats
                     included
``tx_multicast``     Accepted last beat whose tid has bit 8 set, with or without error
``tx_bytes``         Number of tkeep ones of every accepted beat, 0 to 32
``tx_marked``        Accepted first beat of a packet with ``m_axis_tuser[1]`` set
``null_cell``        Null cell removed at its sop
``fifo_level``       The fill counter, cells from their first beat until their last
                     word is read or they are discarded (0 to 64)
``paused_slot``      High in the phase-0 cycle of a slot when a bit of ``pfc.paused``
                     is set in that cycle
==================== ==================================================================

7. Disable and Termination
==========================

7.1 Termination scan
--------------------

Both sequences end packets with the same mechanism, a scan of the in-packet
flags that runs between cells while the sequencer is idle. It visits every
context after an output disable, and the eight contexts of one source (four
classes, unicast and multicast) for a source termination, one context per
cycle. A context whose flag is set is read from the context RAM once no context
write is in flight, and its termination beat is issued as one operation: the
residue of r bytes with tlast and tuser set (tkeep all zero when r is 0), which
also writes the context idle with an empty residue. The flag is cleared when
the operation issues. The operation needs a free output queue entry like any
beat, so the scan waits while tready is low. Because a termination changes a
context outside the cell order, it drops the prefetched state of the next cell
and the saved state of the last writer, and the next cell reads its context
again once the termination writes have landed.

A scan of all contexts takes 128 cycles at 16 ports and 512 at 64 ports, plus
one cycle per termination beat and the wait for earlier context writes. A
source scan takes 8 cycles plus the same.

7.2 Output disable
------------------

The unit reads the ACTIVE bit of its output (``cfg.output_enable[port_id]``). When
it falls, no further cell starts. The cell that the sequencer is sending
completes, and its beats and every beat already in the output queue leave as
the sink takes them. The scan of all contexts then ends every open packet.
From then on every cell that starts, whether it was in a buffer, in the FIFO or
arrives later, is removed with one operation that frees its buffer and writes
no context, and its credit is returned when the loader reads it as usual, null
cells included. No credit is set or restored by an enable. After the
termination beats have left, ``m_axis_tvalid`` stays low until the output is
active again. When the ACTIVE bit rises, cells are processed by the rules of
section 4 again, with every context idle.

7.3 Source termination
----------------------

A pulse of ``term_request[i]`` marks every cell of source i whose sop has
reached the lane up to and including the request cycle: the cells in the
slots, a cell whose sop is at the lane register, and the cells loaded in the
two cell buffers and not yet started. The wait count of source i is loaded with
the number of these cells, which the source count gives, and every marked cell
of source i that starts in the sequencer or is discarded takes one from it.
Cells of source i that arrive later are not marked and are never waited for.

While the termination is open (pending and not yet scanned), every marked cell
of source i in the list of a paused class is marked for discard, in the cycle
of the request or later when its class becomes paused during the wait. A walk
of the class list then unlinks these cells one per cycle, frees their slots
and returns their credits (section 8.2). A marked cell that is already loaded
is sent, like any loaded cell.

When the wait count of a pending source is zero, no further cell starts. Once
the current cell has issued its last operation, the scan of the eight contexts
of source i runs, so their termination beats follow every beat of the marked
cells that were sent. The termination thus waits only for the cells of the
source in classes that are served, and never for a link partner. The request
must follow the sop of the last cell of source i on the lane, which the buffer
manager ensures by requesting only after every grant it received has been
answered on its lane. Several sources can be pending, and their scans run in
turn, lowest source first when several become due together. A source must not
be requested again while it is pending.

``term_pending[i]`` is set in the cycle after the request. After the scan the
unit counts the beats then held in the realigner and the output queue, and the
bit clears once that many beats have been taken by the sink, so the termination
beats have left. A request while the output is inactive and its disable scan
has completed needs no scan, and the bit is set only until the beats already
queued have left. A request that arrives before the disable scan completes is
taken over by that scan.

7.4 Status
----------

The following table gives the status outputs. Both are registered and low while
their port is active.

===================== ============================================================================
Signal                High when
===================== ============================================================================
``egr_quiet``         The output is inactive, its disable scan has completed, no beat is held,
                      and no cell is on the lane, in the FIFO or in a buffer
``term_pending[i]``   From the cycle after the request of source i until its termination beats
                      have been taken
===================== ============================================================================

A source count and a wait count are seven bits, enough for the 64 slots, the
two cell buffers and one cell on the lane.

8. Priority Flow Control
========================

8.1 Pause and blocked classes
-----------------------------

The pause of class c is ``pfc.pause[c]`` AND ``cfg.pause_enable[port_id]``,
registered once into ``pfc.paused``. The loader does not start a cell of a
paused class, so a pause acts at cell boundaries. The cell being sent and the
cell already loaded into the other cell buffer complete, and termination beats
are sent whatever the pause state. A packet of a paused class may stay open
while other classes are sent.

``pfc.blocked[c]`` is registered from the same qualified pause and the class
count (section 2.3), as B(c) = paused OR class count >= ``cfg.class_limit``. It
follows a change of the pause or of the count by one cycle. The class limit
does not stop the loader.

8.2 Discard walk
----------------

The walk removes the cells marked for discard. When it is idle and a
class list holds such a cell, it starts at the head of the lowest such class
and visits one cell per cycle, keeping the last cell it kept as the
predecessor. A marked cell is unlinked by pointing its predecessor, or the
class head, at its successor, and its slot and credit are freed. The walk
stops at the tail and starts again while marked cells remain. It waits in any
cycle in which the loader pops a head, a cell joins a list or the loader frees
a slot, so it never meets another update of a link, head, tail or the free
list. When the loader pops the predecessor of the walk, the walk continues
from the new head.

8.3 Watchdog and statistics
---------------------------

A counter per class counts the phase-0 cycles in which the class is paused,
holds at 65,536, and is cleared with a fired flag after any cycle in which the
class is not paused. ``pfc.watchdog[c]`` is high in the first paused cycle in
which the flag is clear, ``cfg.watchdog_slots`` is not 0 and the count exceeds
it, and sets the flag, so the pulse comes once per unbroken pause whatever is
written to the register meanwhile. The pulse is not registered, so it follows
a write of the register in the next cycle, as it follows a phase-0 step. The
register block registers it first. A value of 0 turns the watchdog off.
``stat.paused_slot`` is high in a phase-0 cycle in which any bit of
``pfc.paused`` is set.

9. Congestion Mark
==================

9.1 Context mark
----------------

The mark of a packet is the ce bit (header bit 5) of the cell that holds its
first byte, by the rules of the Interface Specification (section 14.5). Each
context keeps, in its RAM word, the mark of its open packet and a started
flag that is set once the packet has issued a beat. The last operation of a
cell writes both for the packet left open, and writes 0 for both when the
cell leaves the context idle, as does a termination. The prefetch reads them
with the residue length and clears them unless the in-packet flag is set, so
the reset of the flags clears every mark without a RAM sweep, and a context
word that was never written is never used. The bypass of section 3.3 carries
both beside the flag and the residue length.

9.2 Sequencer
-------------

At the start of a cell the sequencer registers the ce bit of the cell, the
mark and started flag of its context, and a new-packet flag that is set
unless the cell continues an open packet (cont set, context in a packet). The
mark of every operation follows from these, as the following table shows.

========================= ==========================================================
Operation                 Mark
========================= ==========================================================
Termination beat          Mark of the context
Beat of a continued       Mark of the context, up to and including the first end
packet
Beat of a packet that     ce bit of the cell
began in the cell
========================= ==========================================================

The new-packet flag is set by every end beat, so a packet that starts after an
end takes the cell's ce bit, and so does the packet that follows the bytes that
an orphan cell discards. An orphan with no end writes its context idle and
changes no mark. Every operation also carries a first flag, set while the
packet has issued no beat, and the started flag is cleared by every last beat.
The termination scan takes the mark and the started flag from the RAM word
that it reads for the residue, so the termination beats of an output disable
and of a source termination carry the mark of the packet that they end.

The mark reaches the context state through the same three-way choice as the
residue length (prefetch, saved writer or finishing cell), not through the
in-packet decision, and the in-packet flag feeds only the new-packet flag.
The cell start path of section 4.1 thus keeps its depth.

9.3 Output
----------

The realigner passes the mark and the first flag with each beat, and every
output queue entry holds both. ``m_axis_tuser[1]`` is the mark of the head
entry, gated by ``m_axis_tvalid`` like ``m_axis_tuser[0]``, so it is 0 while
tvalid is 0 and constant over the beats of a packet. ``stat.tx_marked`` is
registered from an accepted beat whose first flag and mark are set, so it
pulses in the cycle after the handshake of the first beat of a marked packet,
whether the packet then ends normally, in error or by a termination. A
termination beat that is the only beat of its packet (every byte held in the
residue) is that first beat.

10. Throughput
==============

A full cell of 240 payload bytes gives seven or eight beats, so one cell per slot
is sent at the arrival rate. The loader keeps pace with one cell per slot
(section 2.2). Cells that hold several packet ends, or that start with a
termination beat, can need more than eight cycles, and the FIFO then takes up
the difference and the credits stop the scheduler.

11. Verification
================

11.1 Assertions
---------------

The checker ``mps_egr_chk`` is bound into every instance. The following table
lists its assertions.

==================== ============================================================================
Assertion            Property
==================== ============================================================================
a_stall_stable       A beat that is not accepted stays on the output unchanged
a_keep_inner         Beats without tlast have tkeep all ones and the error flag clear
a_keep_last          Last beats have tkeep of the form 2^m - 1, zero only with tuser set
a_valid_known        tvalid is never unknown, and the other controls are known with tvalid
a_idle_low           tlast and tuser are 0 while tvalid is 0
a_mark_constant      Every beat of a packet of one tid has the mark of its first beat
a_tx_marked          ``tx_marked`` pulses exactly in the cycle after an accepted first beat
                     with the mark set
a_no_overflow        A cell never starts while 64 cells are in the FIFO
a_credit_pulse       A credit is returned only for a cell received and not yet returned
a_credit_bound       Cells received without a credit returned never exceed 64
a_credit_quiet       After the lane has been idle for a cell and the FIFO has been empty for two
                     cycles, the credits returned equal the cells received
a_null_removed       A null cell event follows the removal of a null cell
a_bytes_bound        At most 32 bytes are counted in a cycle
a_multicast_last     A multicast packet event comes with a packet end event
a_level_bound        The FIFO level never exceeds 64 cells
a_request_once       No source is requested while it is pending
a_no_beat_after_ends No beat is issued once the disable scan of an inactive output has completed
a_quiet              ``egr_quiet`` only while inactive, after the scan, with no beat on the
                     output and an empty FIFO
a_credit_account     Cells received less credits returned equal the held cells plus the
                     pending returns plus the pulse on the line
a_returns_bound      Held cells and pending returns never exceed 64
a_slots_held         Slots taken and the sum of the class counts equal the held cells
a_slot_free          A cell never arrives while the free list is empty
a_pick_served        The loader never starts a cell of a class paused at an active output
a_discard_open       A cell is discarded only by the walk and while a termination is open
a_paused             ``pfc.paused`` is the registered qualified pause
a_blocked            ``pfc.blocked`` is the registered B of every class
a_head_seq           The arrival number kept for a class head is that of its slot
a_watchdog_paused    A watchdog pulse follows a cycle in which its class was paused
a_watchdog_once      A watchdog pulse lasts one cycle
a_watchdog_per_pause A second watchdog pulse of a class follows a cycle without its pause
==================== ============================================================================

11.2 Unit test
--------------

``tb_egr`` drives cells directly on the lane, at most one per slot, within the
64 credits that it counts itself from ``credit.ret``. Contexts are drawn from a
pool of random (source, class, cell type) triples. Cells have random byte
counts, up to four packet ends at random positions with random error marks,
continuation flags that usually follow the context and otherwise form orphans
and packet starts into open contexts, and null cells. The sink drives random
tready with optional long stalls. A reference model applies the rules of the
Interface Specification (sections 9.3 and 10.3) byte by byte and keeps the
expected beats per TID. Every output beat is checked against it for bytes,
tkeep, tlast and tuser in order per TID, and at the end the credits returned,
the beat count and the ``tx_packet``, ``tx_error`` and ``tx_multicast`` pulses
are compared with the cells sent and the expected packets. The sum of
``tx_bytes`` must equal the bytes of the expected beats and the ``null_cell``
pulses the null cells sent. In every cycle ``fifo_level`` must lie between the
cells whose last beat has arrived and the cells whose first beat has arrived,
each less the credits returned (with one cycle of slack for the credit
register), and its highest value must be within one cell of the highest count
of cells sent and not returned.

Error end cells are drawn on contexts of the pool whether they are in a packet
or idle, so both the end of an open packet and the orphan are exercised. Runs
with error end cells begin with a directed sequence on one unicast and one
multicast context: an error end after a 32-byte packet start (empty residue),
a second error end in the now idle context, and an error end after 340 bytes
(a residue of 20 bytes). With ``+pairs`` every second context of the pool is
the other cell type of the same source and class as the one before it, so
unicast and multicast cells of one source and class interleave and any
sharing of their contexts corrupts the bytes.

The following table describes the run settings.

================== ================================================================ =========
Plusarg            Meaning                                                          Default
================== ================================================================ =========
``+seed``          Stimulus seed                                                    1
``+cells``         Cells sent                                                       2,000
``+ctxs``          Contexts in the pool                                             6
``+ready``         Percentage of cycles with tready high                            100
``+stall``         Weight of long tready stalls (20 to 320 cycles)                  0
``+rate``          Percentage of slots offered a cell                               100
``+anyphase``      Cells start after random gaps of 0 to 3 cycles, not in phase 2   0
``+null``          Percentage of null cells                                         5
``+short``         Percentage of cells with a random byte count below 240           50
``+ends``          Percentage of cells with packet ends                             60
``+min_credit``    Lowest credit count allowed during the run                       0
``+errend``        Percentage of cells that are error end cells                     0
``+pairs``         Contexts drawn in unicast and multicast pairs                    0
``+disables``      Percentage of cells preceded by an output disable                0
``+terms``         Percentage of cells preceded by source termination requests      0
``+pause``         Mean cycles between pause toggles of a random class (0 off)      0
``+pause_enable``  Pause enable of the output                                       1
``+limit``         Class limit in cells                                             64
``+watchdog``      Watchdog time in slots                                           0
``+wdog_write``    Percentage of cells preceded by a watchdog write episode         0
``+pterm``         Percentage of cells preceded by a termination with a paused      0
                   class
``+limit_test``    Percentage of cells preceded by a class limit episode            0
``+pdis``          Percentage of cells preceded by an output disable with a paused  0
                   class holding cells
``+walk``          Percentage of cells preceded by a termination whose discard walk 0
                   meets the end of the pause
``+ce``            Percentage of non-null cells with the ce bit set                 0
``+markdir``       Directed mark sequence before the random cells                   0
``+resets``        Percentage of cells preceded by a reset in mid-traffic           0
================== ================================================================ =========

The rate runs send full cells without packet ends in every slot with tready
high and require at least 56 credits throughout, which holds only while the
egress keeps up with one cell per slot.

An output disable starts once every cell sent has been processed. In half of
them the sink then holds tready low, one cell of 240 bytes without packet ends
is sent, which needs at least seven beats and so stays in the sequencer behind
the full output queue, and 3 to 10 more cells wait in the FIFO when the output
is disabled. The reference processes the held cell and removes the waiting
ones. At the disable it ends every context in a packet with a termination beat
(section 10.3 of the Interface Specification). Up to 11 cells then arrive while
the output is inactive, with tready still low for the first four, and are
removed. The output is enabled again once ``egr_quiet`` is high, which must
happen with every expected beat sent and every credit returned. Every beat on
the output is checked against the reference throughout, ``m_axis_tvalid`` must
stay low once the expected beats of an inactive output have been sent, and
``egr_quiet`` must be low while the output is active. The runs fail unless both
kinds of disable occurred and cells were removed.

Termination requests are made between cells for one to three sources of the
pool, in one cycle or in consecutive ones, and never for a source that is still
pending. The reference ends the open contexts of the source at that point of
the cell order, and cells of the source sent later start new packets or are
orphans. A source must be pending in the cycle after its request, except for
a request to a quiet output, and when its bit clears every beat that the
reference expected on its contexts up to the termination must have been taken.
The runs with requests fail unless termination beats were sent and several
sources were pending at once. Every source must be idle at the end.

In runs without pause, disables and termination requests, every beat must also
leave in the order in which the reference produced it, which is the arrival
order of the cells. With ``+pause`` a process toggles the pause of a random
class at random intervals, which changes no per-TID order, so the reference
ignores it. The toggling stops while a source is pending and during the
episodes below. In every cycle the testbench requires ``pfc.paused`` to be the
pause it drove one cycle before, qualified by the enable, ``pfc.blocked`` to be
set for every paused class and clear for a class that is not paused while
fewer cells than the class limit are outstanding, ``stat.paused_slot`` to be
high exactly in phase-0 cycles with a paused class, and ``pfc.watchdog`` to
pulse exactly as section 8.3 gives. At most 40 beats of a class may leave
while it stays paused, which covers the cell being sent, the loaded cell, the
output queue and termination beats.

A watchdog write episode (``+wdog_write``) pauses one class with the other
classes released. In half of them the watchdog time is 40, and after 6 to 12
slots of pause it is written to 1 to 4, below the pause time, so the watchdog
must pulse in the first cycle with the new value. In the
other half the time w is 1 to 4, the pause lasts w + 3 slots and fires once,
and after a write of w + 6 it lasts 12 slots more without a second pulse. The
runs fail unless both kinds occurred.

A termination episode with a paused class c (``+pterm``) starts with the output
empty. In one half c is paused first, one to four cells of a source in class c
are sent, in half of these episodes together with cells of class c from
another source and a cell of the source in another class, the source is
requested, and zero to two more cells of the source in class c follow. The
request must complete while c stays paused. In the other half the sink holds
tready low, three full cells of the source in another class d and one to four
in class c are sent, the source is requested, and c is paused only after 30
cycles in which the source must stay pending. The sink then takes the beats
and the request must complete. The reference never applies the source's
cells of class c sent before the request, and applies the other cells of class
c when the pause ends. The runs fail unless each kind of episode occurred.

A class limit episode (``+limit_test``) holds tready low while the limit plus
three full cells of one class arrive. Twenty cycles later only that class may
be blocked, and once the output is empty no class may be.

An output disable with a paused class c (``+pdis``) starts with the output
empty. Two to four packets of class c are opened, c is paused, and two to nine
cells of class c wait in its list, continuing these packets or starting new
ones, while cells of the other classes pass. In half of these episodes the sink
then holds tready low with a full cell of another class d in the sequencer. The
output is disabled, zero to five more cells arrive and are removed, and the
output must become quiet with every expected beat sent and every credit
returned. The reference ends every open packet at the disable and never sees
the waiting cells. The output is enabled again with c still paused, three to
twelve cells follow, of class c in most cases and many of them orphans, and no
beat of class c may leave until c resumes 100 to 500 cycles later. The random
toggling of the other classes goes on throughout. The runs fail unless such
episodes occurred, cells were removed and orphans were sent.

The reference keeps a mark and a started flag per context by the rules of the
Interface Specification (section 14.5), independently of the sequencer: a
packet takes the ce bit of the cell in which its first byte is appended, and
its termination beat carries its mark. Every beat must carry the mark of its
packet on ``m_axis_tuser[1]``, ``m_axis_tuser[1]`` must be 0 in every cycle
without tvalid, and ``tx_marked`` must pulse exactly in the cycle after the
acceptance of a beat that the reference gives as the first beat of a marked
packet. The pulses are counted against the marked packets at the end. Without
``+ce`` every ce bit is 0 and the runs draw the same stimulus as before. With
``+ce`` the ce bit of each cell is drawn after its other fields, and the runs
fail unless marked and unmarked packets, marked packets ended by a
termination, continuations whose ce differs from the mark of their packet and
(with packet ends) marked cells that start several packets all occurred.

The directed sequence (``+markdir``) sends, on two contexts of one source and
class and one of another source, a marked packet continued by unmarked cells
and ended in one of them, unmarked packets started in mid-cell, an orphan with
no end and one with two ends whose later packets are marked, terminations of
marked and unmarked packets by a packet start, a marked packet whose bytes all
lie in the residue when it is terminated (its termination beat is its first
beat), a marked cell with four packet ends, error end cells into an idle
context and into a marked packet, and null cells between them.

A reset episode (``+resets``) sends one to six cells, with the sink stalled in
half of the episodes, and asserts reset between cells for one to four cycles
while beats, cells and open packets are held. The reference drops every beat
not yet taken, with its counts, and every context state. In the first cycle
after the reset a cell goes to a context that held a marked packet, when one
did, as a cell that starts a packet or as an orphan with an end at byte 0,
both with ce clear, so a mark kept across the reset would show. The runs fail
unless resets occurred, beats were lost and a marked packet was open at a
reset.
