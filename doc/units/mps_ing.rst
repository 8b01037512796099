====================================
mps_ing Ingress Segmenter
====================================

1. Design
=========

Each input has one ingress segmenter. It takes the AXI4-Stream input of its
port, drops the packets that the Interface Specification (section 10.1) rejects,
packs the bytes of the accepted unicast and multicast packets into one open cell
per input and hands closed cells to the buffer manager in phase 0 of a slot.
Closed cells wait in a cell FIFO of four entries. The rows of the open and
closed cells are held in a row RAM, and only beat 0 and the row being filled are
held in flops (section 3). The input passes through a registered slice of two
entries (``mps_axis_slice``) before any decision is taken on it, and the unit
accepts one beat per cycle whenever a FIFO entry is free, whatever the alignment
of the beat to the cell.

The unit has the following ports.

=================== ===================== ======================================================
Port                Type                  Use
=================== ===================== ======================================================
``clk``, ``rst_n``  wires                 Clock and synchronous reset
``slot``            ``mps_slot_if.unit``  Slot phase
``cfg``             ``mps_cfg_if.unit``   ``input_enable``, ``output_enable`` (ACTIVE bits),
                                          ``group_mask``, ``pack_timeout``
``port_id``         [log2 N - 1:0]        Number of the input, written to the header source
``s_axis_*``        flat                  Input stream of the port (tuser flat, 9 bits)
``cell``            ``mps_cell_if.ing``   Closed cells to the buffer manager
``stat``            ``mps_stat_if.ing``   Pulses of accepted and dropped packets, bytes per cycle
``port``            ``mps_port_if.ing``   ``ing_quiet`` for the input disable sequence
=================== ===================== ======================================================

The port ``cell`` is declared with the escaped name ``\cell`` because ``cell``
is a keyword of SystemVerilog.

2. Pipeline
===========

2.1 Input slice
---------------

The slice holds tdata, tkeep, tlast and tuser of up to two beats in registers.
Its output entry feeds the segmenter, and its skid entry takes the beat that
arrives while the output entry is stalled. ``s_axis_tready`` is a register that
is high whenever the skid entry is empty, and it is gated with ``rst_n`` so that
it is low from the first cycle of reset and in the cycle after reset. No path
runs through the slice without a register, in either direction. A beat is
offered to the segmenter in the cycle after its handshake on the port, or later
when it queues behind a stalled beat, and the slice passes one beat per cycle
while the segmenter takes them.

2.2 Input cycle
---------------

Every decision on a beat is taken in the cycle in which the segmenter takes the
beat from the slice. The beat is decoded (format check, byte count, tuser on
the first beat), the close decision is formed from the registered state of the
open cell, and the beat is written into the open cell or into its successor at
the end of the same cycle. The segmenter takes a beat from the slice while its
ready register is high, which is whenever at least one FIFO entry is free after
the current cycle.

The beat is rotated by (16 + fill) mod 32 byte lanes, where fill is the payload
byte count of the open cell, so that its byte k lands in the lane of payload
byte fill + k. Row r of a cell is its beat r, so the rotated beat fills the
lanes of the current row from the lane of the fill upwards and the lanes of the
next row below the lane of the new fill. Every lane of the row register selects
between its old value and the same lane of the rotated beat under two 5-bit
compares. A beat that straddles two cells continues at payload byte 0 of the
next cell, which is 240 bytes later and so uses the same rotation with its two
16-byte halves exchanged. A beat that starts a cell uses the rotation of an
empty cell. One rotator therefore serves every case. Its amount is taken from
the registered state and the tuser field alone, so the format check does not
delay it. The byte count of a placed beat is decoded from tkeep as a
thermometer code, because a beat with any other tkeep is never placed. The
longest path runs from the tkeep register of the slice through the byte count,
the fill sum and the close decision to the row register.

2.3 Close decision
------------------

The open cell closes in one of two ways. A close before the beat takes the
open cell as it stands and places the beat, if any, in the next cell. It is
taken on a key change at a first beat, and on an expired timeout or a sealed
cell when a FIFO entry is free. A close after the beat places the beat first.
It is taken when the beat overflows the cell, when the beat ends a packet at
payload byte 239, when a format error marks the fourth end or the end of a full
cell, and for an error end cell. At most one cell closes in a cycle, so one
free FIFO entry is all that any beat needs.

The flow key is (multicast, dest or group, class), so unicast and multicast
packets with equal numbers never share a cell. The seal of the Interface
Specification (section 4.2) is a registered flag. A beat sets it when it places
the fourth packet end of a cell or the first end of a multicast cell with cont
set, also when that end lands in a cell started by the same beat, and a format
error sets it when it marks the end of a multicast cell with cont set. The flag
closes the cell before the beat in the next cycle with a free FIFO entry. The
fourth end seals rather than closes because its beat can complete one row and
start the next, and the row RAM takes one write per cycle.

A cell that becomes full in the middle of a packet, with its last byte not a
packet end, stays open until the next beat of that packet arrives. A format
error on that beat then marks the end in the cell that holds the last good
byte. A good beat instead overflows the full cell with none of its bytes placed
there. The close is later than the moment the cell became full, never earlier,
and the timeout still applies.

When a format error on a later beat finds the open cell empty, the timeout has
closed the cell with the last good byte. The unit then closes an error end cell
in the same cycle, with the key of the packet, cont set, byte count 0, one end
at offset 0 and end error bit 0 set.

2.4 Timeout count
-----------------

A counter holds the number of cycles since the first byte of the open cell was
taken from the slice into the cell, counting 1 in the cycle after. A registered
flag is high in every cycle in which the count has reached PACK_TIMEOUT as it
was in the cycle before, so a lower value that the count has already reached
closes the cell in the cycle after the register holds it. The cell closes
before the beat in the first such cycle with a free FIFO entry, and a beat
taken in that cycle starts the next cell. A PACK_TIMEOUT of 0 acts as 1. The
count saturates at 65,535.

2.5 Cell output
---------------

A cell is not copied when it closes. Its beat 0 is written in the close cycle,
and its rows are already in its slot of the row RAM. The FIFO is read one beat
per cycle, two cycles ahead of the interface, from an entry pointer latched in
phase 5. Beat 0 comes from the beat 0 entries and beats 1 to 7 from the row RAM.
A row that starts at or past the byte count of the cell was not written for it
and is sent as zeros. The following table gives the schedule of one slot.

========= =============================================================
Phase     Step
========= =============================================================
5         Entry pointer latched from the FIFO head
6         Beat 0 read, offer flag set when a closed cell was waiting
7         Beat 1 read, beat 0 registered, valid registered from the flag
0         Handshake, beat 2 read, beat 0 on the interface
1 to 5    Beats 3 to 7 read, beats 1 to 5 on the interface
4 (end)   Entry of a cell handed over in phase 0 released
========= =============================================================

A cell that closes in phase 6 or later waits for the next slot. The entry of a
handed-over cell stays in use until beat 7 has been read in phase 5. It is
released at the end of phase 4. A cell that closes in phase 5 writes only its
own slot, and the next cell placed in the released slot writes its first row
in phase 6 at the earliest, so no write meets the read of row 7.

2.6 Drops and statistics
------------------------

A first beat is dropped with the rest of its packet for a format error, then
for a multicast packet whose group mask is zero, for a unicast packet with a
destination at or above N or a disabled output, and for an inactive input, in
that order. One statistics pulse of the first kind found is given. A multicast packet is not checked
against the output enables. A format error on a later beat gives a
``drop_format`` pulse, marks the end of the packet at its last good byte with
the end error bit (or closes an error end cell), and discards the beats up to
tlast. The output enables and the group mask are read in the cycle in which the
segmenter takes the first beat.

The following table lists the statistics events. Each is registered once, so it
follows its beat by one cycle.

================== ==================================================================
Event              Given for
================== ==================================================================
``rx_packet``      Last beat of a packet accepted whole
``rx_multicast``   Last beat of a multicast packet accepted whole
``rx_bytes``       Bytes of every beat placed into a cell, 0 to 32 per cycle
``drop_format``    Format error on a first beat, or truncation on a later beat
``drop_group``     Multicast first beat whose group mask is zero
``drop_dest``      Unicast first beat with a destination at or above N
``drop_disabled``  Unicast first beat to a disabled output, first beat taken while the
                   input is inactive, or a packet in progress when the input becomes
                   inactive
================== ==================================================================

2.7 Input disable
-----------------

The unit reads the ACTIVE bit of its own input (``cfg.input_enable``) in every
cycle. While the bit is low the segmenter takes every beat from the slice and
places none, so the slice empties and ``s_axis_tready`` is high from the second
cycle of the disable. The packet state still follows tlast, so a beat is a
first beat only after a tlast, whatever the ACTIVE bit was when the packet
began.

In the first inactive cycle a packet in progress that was being accepted is
marked for discard and gives one ``drop_disabled`` pulse, whether or not a beat
arrives in that cycle. Its remaining beats up to tlast are discarded, also
when the input becomes active again before its tlast. Every first beat taken
while inactive is dropped and counted with the order of section 2.6. Bytes that
are discarded do not enter ``rx_bytes``. A packet whose tlast was taken from
the slice before the input became inactive has already been counted in
``rx_packet``, and its bytes are lost with its cell.

In every inactive cycle the open cell is cleared and the FIFO head is set to
the tail, which drops the closed cells and the offer of the current slot. The
ACTIVE bit also gates ``cell.valid``, so no cell is handed over in the cycle in
which the input becomes inactive. A cell handed over before the disable is
still read out to the buffer manager, because its entry is released only in
phase 4 and no cell closes while the input is inactive. The following table
gives the status output.

=============== ==========================================================================
Signal          High when
=============== ==========================================================================
``ing_quiet``   The input is inactive, the open cell is empty, no closed cell is held and
                the last cell handed over has left the interface (phase 7 has passed)
=============== ==========================================================================

``ing_quiet`` is registered and gated with the ACTIVE bit, so it is low in every
cycle in which the input is active. It rises at most 12 cycles after the
disable.

3. Storage
==========

The unit registers the slot phase from the broadcast and advances it by one
cycle, so its copy equals the broadcast in every cycle after the shared reset.
The read enables and the row address of both RAMs are decoded one cycle ahead
into flops of their own, so no path from the slot timer reaches a RAM pin.

Payload byte p of a cell lies in row (p + 16) div 32, in lane (p + 16) mod 32.
The open cell holds payload bytes 0 to 15 and the row being filled in flops.
Every other row goes to the row RAM, one ``mps_ram_1r1w`` of 64 words by 256
bits, addressed by a slot of three bits and the row. A row is written in the
cycle in which it completes, and a partial last row in the cycle in which the
cell closes. Row 0 is never written to the RAM, because it shares beat 0 with
the header, which is known only at the close. When a cell closes, its beat 0
(the header and payload bytes 0 to 15) is written into one of four beat 0
entries, a second ``mps_ram_1r1w`` of four words, indexed by the low two bits of
the slot. The open cell takes the slot after the last closed cell, and eight
slots leave it apart from the four closed cells, so a cell never moves when it
closes. Bytes past the fill are held at zero in the row register, because the
first byte of every cell starts from an empty row, so no state relies on its
reset value. Rows past the byte count are masked on the read.

The following table gives the storage of one input. The row RAM holds more than
4,096 bits, so the wrapper maps it to four register file macros of 64 x 64.

========================== ============ ============ ==============================
Item                       Before       After        Kind
========================== ============ ============ ==============================
Open cell payload          1,920        384          Flops (bytes 0 to 15, one row)
Closed cell FIFO           8,192        1,024        Flops (four beat 0 entries)
Total in flops             10,112       1,408        Per input
Row RAM                    0            16,384       Four 64 x 64 macros
Total in flops, large      647,168      90,112       64 inputs
========================== ============ ============ ==============================

The control state (fill, ends, key, timer, pointers, output register) and the
input slice are not counted. They grow by seven flops for the multicast key,
the seal, the fourth end and the wider pointers, by seven for the new statistics
events, by eight for the byte count read back, and by two for the disable
status.

4. Timeout Bound
================

An open cell is due in every cycle in which its age has reached PACK_TIMEOUT as
it was in the cycle before. With ready high in phase 0 of every slot, a partial
cell leaves the open cell within 11 cycles of the first cycle in which it is
due, so within PACK_TIMEOUT + 11 cycles of the cycle in which its first byte was
taken from the slice while PACK_TIMEOUT is steady, and every closed cell is
handed over within 31 cycles of its close. A PACK_TIMEOUT of 0 counts as 1. Counted from the handshake of
that byte on the port, the first bound grows by one cycle for the slice, and by
the time the byte waits there while no FIFO entry is free.

The 11 cycles are spent waiting for a FIFO entry. In the worst case the offer of
phase 6 finds the FIFO empty, four short cells close in phases 6, 7, 0 and 1,
and the cell started in phase 1 expires in phase 2. The first handshake is in
phase 0 of the next slot, and its entry becomes free in phase 5 of that slot.
The 31 cycles are the same case seen from the fourth of those cells, closed in
phase 1 and handed over three slots after the first handshake.

Both bounds are maxima over PACK_TIMEOUT and are reached only at 1. Two
further properties pin the timeout for every value. The timeout flag of the
unit is set exactly when the open cell is due by its independent age, and a
cell that was due in the cycle before is still open only when no FIFO entry was
free in that cycle (the ready register of the segmenter low).

The proof (``dv/formal/ing``) runs the unit at four ports in two tasks, one
with PACK_TIMEOUT held constant at any value from 0 to 4 and one with it free
from 0 to 4 in every cycle, reset in the first cycle only, ready assumed
high in phase 0, and every other input free except the beat data, which is tied
to zero because no control decision reads it. The input enable is free in every
cycle. Independent counters in the harness time the open cell from its first
byte and each closed cell from its close, and forget both when the input is
inactive, since the cells are then discarded. The four properties, a fifth that
the row RAM gets at most one write per cycle, and two for the inactive input (no
cell offered or closed, and ``ing_quiet`` only when inactive with no open or
closed cell) are proved unbounded by PDR in about a minute per task. Without the seal of
the fourth end the fifth fails. With either bound lowered by one cycle the
prover returns a counterexample, so both are exact at these sizes, and a timeout
that fires one cycle early or late fails the timer properties. The checker
carries the same properties as concurrent assertions. The two bounds are enabled
there while ready has been high in every phase 0 since reset.

5. Verification
===============

The unit testbench (``dv/ing``) drives random packets of 1 to 600 bytes, with a
share up to 9,216 bytes, in runs of equal flow keys, with random gaps inside and
between packets, random tkeep errors on any beat, unicast and multicast keys,
missing and disabled destinations, empty and written group masks, and random
ready from the buffer manager side. Its reference is written from sections 4 and
10.1 of the specification. It queues every accepted byte under its flow key and
matches each cell that leaves against the front of that queue: bytes, cont bit,
packet ends and their error bits, header fields, zero bytes past the count, and
the close rule that justifies a cell that is neither full nor at its fourth end
(a key change at the next accepted packet, a multicast cell with cont set that
ends at its first packet end, or a handshake later than PACK_TIMEOUT after its
first byte). A truncated packet whose last good byte has left without its end,
in a cell that the timeout closed, must be followed by an error end cell of its
key. At the end every queue must be empty, and the seven event counts and the
byte count must equal those of the reference. Runs cover ready always high,
random and with long stalls, PACK_TIMEOUT of 0, 1, random and 2,000, a heavy
error mix, a reset in mid-traffic, the 64-port build, multicast keys with group
writes, and error beats held back past the timeout. The multicast and error end
runs fail when no cell was sealed or no error end cell was produced. Byte counts
are compared from the end of the reset in the reset run, because beats held in
the input slice are lost at the reset. The timeout write runs start PACK_TIMEOUT
at 100 to 400 and write it 20 to 90 cycles after the first beat of a short
packet, below the cell's age, above it or between the two, with a one-beat
packet of the same key taken before, in or after the close cycle. The
reference computes the close cycle of each cell from its log of the writes, and
the runs fail unless every kind of write and both timings of the following beat
occur.

The disable runs clear and set the input enable at random beats and between
packets. A change is made once the segmenter has taken every beat and outside
phase 0, so the reference knows which beats see it. Half of the disables are
made just after the negative edge of a phase 0 in which a cell is offered, so
the offer must be withdrawn. At a disable the reference counts the packet in
progress as dropped and discards every byte not yet handed over in a cell. While
the input is inactive it drops every packet with the cause order of section 2.6,
and a packet started then has its tail discarded after the enable. The enable
waits for ``ing_quiet``, which must rise within 16 cycles. The testbench checks
that ``s_axis_tready`` is high from the cycle after a disable, that no cell is
valid while the input is inactive and that ``ing_quiet`` is low while it is
active. The runs fail unless disables mid-packet, disables between packets,
enables mid-packet, flushed bytes and withdrawn offers all occur.

The checker adds four assertions for the inactive input: tready high after one
inactive cycle, no cell valid and no close while inactive, ``ing_quiet`` only
while inactive with no closed cell, and ``ing_quiet`` high after 12 inactive
cycles. ``a_ready_full`` allows ready while the input is inactive.

The checker of the slice keeps a reference queue of the beats it has accepted.
Every beat must leave in order, unchanged and once, at most two may be held,
the output must hold its beat while stalled, and ``s_axis_tready`` must be high
outside reset whenever fewer than two beats are held.

Synthesis of the unit alone at the slow corner (ASAP7 RVT, 16-port build) with
input and output delays of 588 ps meets the 2,353 ps clock by the estimate of
the layout, with 11,696 cells of which 2,310 are registers. The unit with the
cell FIFO in flops had 36,785 cells and 12,769 registers.
