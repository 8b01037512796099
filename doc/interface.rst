======================================
Mariposite-IQS Interface Specification
======================================

1. Overview
===========

Mariposite-IQS is an input-queued cell switch with N ports. Packets enter on
per-port AXI4-Stream inputs, are cut into 256-byte cells and wait in virtual
output queues (VOQs) at their input. Every slot of eight clock cycles a
scheduler computes one matching of inputs to outputs, and a crossbar moves one
cell for every matched pair. Each output reassembles the byte streams of its
cells into packets and sends them on an AXI4-Stream output. One clock runs the
whole block at 425 MHz, so a slot lasts 18.82 ns and the 240 payload bytes of a
cell give each port 102 Gb/s.

Two builds are shipped. They differ only in the parameters of ``mps_top`` listed
below.

============================ ============== ===========
Parameter                    Small          Large
============================ ============== ===========
``NUM_PORTS`` (N)            16             64
``NUM_SEARCHERS`` (S)        4              8
``NUM_CELLS`` per input      512            1,024
Unicast queues per input     64             256
Multicast queues per input   4              4
Egress FIFO per output       64 cells       64 cells
Egress contexts per output   128            512
============================ ============== ===========

Unicast and multicast traffic pass through every unit, and every port can be
disabled and enabled again under traffic. Priority flow control pauses single
classes of an output and asks the sources of an input to pause single classes
(section 13).

2. Top-Level Ports
==================

2.1 Port list
-------------

All ports are flat. Port arrays are packed with port p in element p. Every
input is sampled on the rising edge of ``clk``.

======================== ===== ============================ ==========================================
Signal                   Dir   Width                        Description
======================== ===== ============================ ==========================================
``clk``                  in    1                            Clock, 425 MHz
``rst_n``                in    1                            Reset, active low, asynchronous assertion
``s_axis_tvalid``        in    [N-1:0]                      Input stream valid
``s_axis_tready``        out   [N-1:0]                      Input stream ready
``s_axis_tdata``         in    [N-1:0][255:0]               Input data, byte k in bits 8k+7:8k
``s_axis_tkeep``         in    [N-1:0][31:0]                Input byte qualifiers
``s_axis_tlast``         in    [N-1:0]                      Last beat of a packet
``s_axis_tuser``         in    [N-1:0][8:0]                 Packet attributes, read on the first beat
``m_axis_tvalid``        out   [N-1:0]                      Output stream valid
``m_axis_tready``        in    [N-1:0]                      Output stream ready
``m_axis_tdata``         out   [N-1:0][255:0]               Output data
``m_axis_tkeep``         out   [N-1:0][31:0]                Output byte qualifiers
``m_axis_tlast``         out   [N-1:0]                      Last beat of a packet
``m_axis_tid``           out   [N-1:0][8:0]                 Stream identifier of the packet
``m_axis_tuser``         out   [N-1:0][1:0]                 [0] error flag with tlast, [1] mark of the packet
``pfc_pause``            in    [N-1:0][3:0]                 Class c of output o paused by the link partner, level
``pfc_xoff``             out   [N-1:0][3:0]                 Request to pause class c of input i upstream, level
``psel``                 in    1                            APB select
``penable``              in    1                            APB enable
``pwrite``               in    1                            APB write
``paddr``                in    [15:0]                       APB byte address
``pwdata``               in    [31:0]                       APB write data
``pstrb``                in    [3:0]                        APB write strobes
``pprot``                in    [2:0]                        APB protection, ignored
``prdata``               out   [31:0]                       APB read data
``pready``               out   1                            APB ready
``pslverr``              out   1                            APB error
``irq``                  out   1                            Interrupt, active high, level
======================== ===== ============================ ==========================================

2.2 Input stream
----------------

The input user field is read on the first beat of every packet and ignored on
later beats.

=============== ====== ==============================================================
tuser bits      Name   Meaning
=============== ====== ==============================================================
[5:0]           dest   Output port for unicast, group number for multicast
[7:6]           class  Traffic class 0 to 3
[8]             mcast  1 for a multicast packet
=============== ====== ==============================================================

A packet is one or more beats ending with tlast. Every beat other than the last
must have tkeep all ones. The last beat must have tkeep of the form 2^m - 1
with m from 1 to 32, so the packet holds 32 (b - 1) + m bytes for b beats. Bytes
are taken in order of increasing byte lane. A beat that breaks these rules is a
format error (section 10.1).

``s_axis_tready`` may be low in any cycle. It is low throughout reset and while
the input register is full. There is no minimum input rate. The input can
accept one beat per cycle while the ingress has a free place for a cell.

Every beat passes through an input register of two beats. The ingress takes
the beats from it in order, from the cycle after the handshake, except in
cycles in which it takes none (section 4.2). Every rule of sections 4.2, 10.1
and 10.2 and the byte count of RX_BYTES apply to a beat in the cycle in which
it is taken. Outside reset ``s_axis_tready`` is low in a cycle exactly when the
register held two beats at the end of the cycle before.

2.3 Output stream
-----------------

An output sends packets one beat at a time. Every beat of a packet carries the
same tid, and every beat other than the last has tkeep all ones. The last beat
has tkeep of the form 2^m - 1 with m from 1 to 32, except for a termination
beat (section 10.3), which may have tkeep all zero. tuser[0] is 1 on the last
beat of a packet that ends in error and 0 on every other beat. tuser[1] is the
congestion mark of the packet, equal on every beat of it (section 14.5). Data
bytes whose tkeep bit is 0 are undefined.

================ ============== =============================================
tid bits         Name           Meaning
================ ============== =============================================
[5:0]            source         Input port of the packet
[7:6]            class          Traffic class
[8]              mcast          1 for a multicast packet
================ ============== =============================================

Packets of one tid leave in the order in which their first beats were accepted
at the input, and the beats of one packet are never interleaved with beats of
another packet of the same tid. Packets of different tids can interleave at cell
boundaries, so a packet of one tid can be split by whole packets or packet
fragments of other tids. The sink must therefore reassemble per tid. tvalid,
once high, stays high with stable data until the beat is accepted. tlast and
tuser are 0 while tvalid is 0, and tdata, tkeep and tid are then undefined.

2.4 APB
-------

The APB slave follows AMBA APB4. ``pready`` is high in the access phase of every
access once reset has ended, so accesses have no wait states. It is low while
the block is in reset, so no access completes then. Register accesses are 32
bits wide at word-aligned addresses. Writes use ``pstrb`` per byte. A read
returns the register as it is in the setup cycle of the access. An access to
an address that section 3 does not list completes with ``pslverr`` high, reads
then return zero and writes change nothing. Writes to read-only registers are
ignored without an error.

3. Registers
============

3.1 Register map
----------------

The following table lists every register. Reset values are for the small
build where they depend on the build. Bits not listed read as zero and ignore
writes.

========== ==================== ====== ============ ===================================================
Offset     Name                 Access Reset        Fields
========== ==================== ====== ============ ===================================================
0x0000     ID                   RO     0x4D505331   Identification ("MPS1")
0x0004     BUILD                RO     build        [7:0] N, [15:8] S, [31:16] cells per input
0x0008     CONTROL              WO     0            [0] SEED_LOAD, reads 0
0x000C     WEIGHT_MODE          RW     0            [0] 0 queue length, 1 oldest-cell age
0x0010     CLASS_WEIGHT         RW     0x1111       [4c+3:4c] weight of class c
0x0014     AGE_THRESHOLD        RW     0x0400       [15:0] age in slots for the boost
0x0018     AGE_BOOST            RW     0x40         [7:0] weight added to an aged edge
0x001C     MC_AGE_THRESHOLD     RW     0x0400       [15:0] multicast head age in slots
0x0020     PACK_TIMEOUT         RW     0x0040       [15:0] packing timeout in cycles
0x0024     RND_SEED             RW     0x2545F491   Seed of the random-candidate LFSRs
0x0028     SEARCH_SEED          RW     0x9E3779B9   Seed of the searcher LFSRs
0x0030     INT_STATUS           W1C    0            [0] DEST, [1] FORMAT, [2] GROUP, [3] DISABLED,
                                                    [4] INPUT_DONE, [5] OUTPUT_DONE, [6] WATCHDOG
0x0034     INT_ENABLE           RW     0            Same bits as INT_STATUS
0x0040     INPUT_ENABLE_LO      RW     ones         [31:0] enable of inputs 0 to 31
0x0044     INPUT_ENABLE_HI      RW     ones         [31:0] enable of inputs 32 to 63
0x0048     OUTPUT_ENABLE_LO     RW     ones         [31:0] enable of outputs 0 to 31
0x004C     OUTPUT_ENABLE_HI     RW     ones         [31:0] enable of outputs 32 to 63
0x0050     INPUT_ACTIVE_LO      RO     ones         [31:0] inputs 0 to 31 active
0x0054     INPUT_ACTIVE_HI      RO     ones         [31:0] inputs 32 to 63 active
0x0058     OUTPUT_ACTIVE_LO     RO     ones         [31:0] outputs 0 to 31 active
0x005C     OUTPUT_ACTIVE_HI     RO     ones         [31:0] outputs 32 to 63 active
0x0060     INPUT_DONE_LO        RO     0            [31:0] disable of inputs 0 to 31 complete
0x0064     INPUT_DONE_HI        RO     0            [31:0] disable of inputs 32 to 63 complete
0x0068     OUTPUT_DONE_LO       RO     0            [31:0] disable of outputs 0 to 31 complete
0x006C     OUTPUT_DONE_HI       RO     0            [31:0] disable of outputs 32 to 63 complete
0x0070     PAUSE_ENABLE_LO      RW     0            [31:0] pause enable of outputs 0 to 31
0x0074     PAUSE_ENABLE_HI      RW     0            [31:0] pause enable of outputs 32 to 63
0x0078     CLASS_LIMIT          RW     0x10         [6:0] class limit L in cells, 1 to 16
0x007C     WATCHDOG_SLOTS       RW     0            [15:0] pause watchdog time in slots, 0 off
0x0080+8c  XOFF_THRESHOLD[c]    RW     0x0040       [10:0] cells of class c at an input that raise XOFF
0x0084+8c  XON_THRESHOLD[c]     RW     0x0020       [10:0] cells of class c at an input that drop XOFF
0x00A0     MARK_ENABLE          RW     0            [3:0] marking enable of class c (section 14)
0x00A4     MARK_SEED            RW     0xACE1       [15:0] seed of the marking LFSRs
0x00C0+16c MARK_QUEUE_LIMITS[c] RW     0x00400010   [10:0] MIN, [26:16] MAX of the queue depth q of class c
0x00C4+16c MARK_QUEUE_SLOPE[c]  RW     0x0555       [15:0] slope S of the queue depth q of class c
0x00C8+16c MARK_CLASS_LIMITS[c] RW     0x01000040   [10:0] MIN, [26:16] MAX of the class depth n of class c
0x00CC+16c MARK_CLASS_SLOPE[c]  RW     0x0155       [15:0] slope S of the class depth n of class c
0x0100+16p RX_PACKETS[p]        RC     0            Packets accepted whole at input p
0x0104+16p RX_DROPS[p]          RC     0            Packets dropped or truncated at input p
0x0108+16p TX_PACKETS[p]        RC     0            Packets sent without error at output p
0x010C+16p TX_ERRORS[p]         RC     0            Packets sent with the error flag at output p
0x0600+4w  PAUSE_STATUS[w]      RO     0            Bit 4q+c: class c of output 8w+q paused
0x0620+4w  XOFF_STATUS[w]       RO     0            Bit 4q+c: XOFF of class c of input 8w+q
0x0640+4w  WATCHDOG_STATUS[w]   W1C    0            Bit 4q+c: watchdog of class c of output 8w+q fired
0x0800+8g  GROUP_LO[g]          RW     0            [31:0] outputs 0 to 31 of multicast group g
0x0804+8g  GROUP_HI[g]          RW     0            [31:0] outputs 32 to 63 of multicast group g
0x2000+8p  TX_PAUSED_SLOTS[p]   RC     0            Slots in which a class of output p was paused
0x2004+8p  RX_XOFF_SLOTS[p]     RC     0            Slots in which an XOFF of input p was high
0x2400+8p  RX_MARKED_CELLS[p]   RC     0            Cells marked at input p (section 14.6)
0x2404+8p  TX_MARKED_PACKETS[p] RC     0            Marked packets sent at output p (section 14.6)
========== ==================== ====== ============ ===================================================

Enable, ACTIVE, DONE, pause enable and group bits of ports that the build does
not have read as zero and ignore writes, and their reset value is zero. The
first statistics block spans N ports, so offsets from 0x0100 + 16N to 0x05FC
are unmapped. The status words PAUSE_STATUS, XOFF_STATUS and WATCHDOG_STATUS
have N/8 words each (w from 0 to N/8 - 1), and the words past them up to
0x07FC are unmapped. The group table spans all 64 groups of both builds. The
threshold registers exist for the four classes c = 0 to 3. In the large build
XOFF_THRESHOLD resets to 0x0080 and XON_THRESHOLD to 0x0040 (section 13.9).

The extended statistics of port p lie at 0x1000 + 64p, with the offsets within
the block given below. Offsets from 0x1000 + 64N to 0x1FFC are unmapped, and so
are offsets from 0x2000 + 8N to 0x23FC, past the pause statistics, and offsets
at and above 0x2400 + 8N, past the marking statistics. Input
counters count at input p and output counters at output p.

====== ==================== ====== =====================================================================
Offset Name                 Access Counts
====== ==================== ====== =====================================================================
0x00   RX_BYTES_LO          RC     Bits [31:0] of the payload bytes placed into cells (beats taken
                                   from the input register; beats that an input disable discards
                                   there are not counted)
0x04   RX_BYTES_HI          RC     Bits [63:32] of RX_BYTES, read through the holding register
0x08   RX_MCAST_PACKETS     RC     Multicast packets accepted whole (also counted in RX_PACKETS)
0x0C   RX_DROP_DEST         RC     Packets dropped for a destination the build does not have
0x10   RX_DROP_FORMAT       RC     Packets dropped or truncated for a format error
0x14   RX_DROP_DISABLED     RC     Packets dropped for an inactive input or output
0x18   RX_DROP_GROUP        RC     Multicast packets dropped for an empty group
0x1C   RX_CELLS             RC     Cells placed in a queue, unicast and multicast (not those discarded)
0x20   BUF_CELLS            RO     Cells held by the buffer manager now
0x24   BUF_HWM              RC     Highest BUF_CELLS since reset or the last write
0x28   TX_BYTES_LO          RC     Bits [31:0] of the bytes with tkeep set in beats accepted at the output
0x2C   TX_BYTES_HI          RC     Bits [63:32] of TX_BYTES, read through the holding register
0x30   TX_MCAST_PACKETS     RC     Packets of a multicast tid ended at the output, with or without error
0x34   EGR_FIFO_HWM         RC     Highest egress FIFO occupancy in cells since reset or the last write
0x38   TX_NO_CREDIT_SLOTS   RC     Ledger updates that leave the output's credit counter at zero,
                                   counted in phase 7
0x3C   TX_NULL_CELLS        RC     Null cells that reached the egress, flushed or blocked edges
====== ==================== ====== =====================================================================

RX_DROPS counts every packet dropped or truncated at the input, so it equals
the sum of the four drop counters while they are cleared together. A packet
with several drop causes is counted once, in the first of a format error on its
first beat, DEST, GROUP and DISABLED that applies, and the beats discarded
after a drop are not checked.

3.2 Field behavior
------------------

**CONTROL.SEED_LOAD.** Writing 1 requests that every random-candidate,
searcher and marking LFSR reloads from its seed register at the end of the
slot in which the write acts (sections 7.4 and 14.3).

**CLASS_WEIGHT.** A weight of 0 acts as 1.

**INT_STATUS.** A bit is set when any input counts a drop of its kind. DEST is a
destination port that the build does not have. FORMAT is a format error. GROUP
is a multicast packet to a group whose mask holds no output of the build.
DISABLED is a packet dropped for an inactive input or output (section 10.2).
INPUT_DONE and OUTPUT_DONE are set when any bit of INPUT_DONE or OUTPUT_DONE
rises. WATCHDOG is set when any bit of WATCHDOG_STATUS is set by a watchdog
(section 13.10). Writing 1 clears a bit. A set and a clear of one bit in the same cycle leave the
bit set. ``irq`` is the OR over the bits of INT_STATUS AND INT_ENABLE, taken from a register,
so it follows a change of either register by one cycle.

**Statistics counters (RC).** Each is 32 bits and wraps, except RX_BYTES and
TX_BYTES, which are 64 bits. A write of any value with any strobe clears the
counter, and a write to either word of a 64-bit counter clears all 64 bits.
When a write and an increment meet in one cycle, the counter is cleared and
then incremented, so it holds the increment afterwards and no event is lost.
A read of a LO word returns bits [31:0] and copies bits [63:32] into the
counter's own holding register in the same access. A read of the HI word
returns the holding register, so reading LO and then HI gives one consistent
64-bit value. The holding register is zero after reset and after a clear.
Reads change nothing else.

**High-water marks.** BUF_HWM and EGR_FIFO_HWM take the maximum of themselves
and their level in every cycle. A write loads the current level, so a write and
a rise of the level in one cycle leave the new level.

**GROUP_LO, GROUP_HI.** Bit j of group g is set when output j receives the
group's packets. A write takes effect for every multicast cell that becomes a
multicast head after it (section 9.1), so a packet that has started keeps the
fanout of its first cell.

**Enables.** The enable registers hold the requested state of every port and
read back what was written. The ACTIVE registers give the state that the block
uses, and every other section that speaks of an enabled or disabled port means
the ACTIVE bit. A write that clears an enable bit clears the ACTIVE bit in the
next cycle and starts the disable sequence of section 10.2. A write that sets
an enable bit of an inactive port makes the port active in the cycle after the
first cycle in which its enable and DONE bits are both 1, and DONE returns to 0
in that cycle, so the enable waits for the sequence to complete.
While it waits the enable bit reads 1 and the ACTIVE and DONE bits read 0. A
write that clears the bit again cancels the wait. An ACTIVE change takes
effect on the scheduler at the next ledger update (section 6.2). On the ingress
a disable takes effect at once and an enable at the next packet boundary. The
ingress sees the enables and the group masks of the cycle in which it takes a
beat from its input register.

**INPUT_DONE, OUTPUT_DONE.** A bit is 1 while its port is inactive and its
disable sequence has completed, and 0 otherwise. It rises no earlier than 16
cycles after the port became inactive, and within three cycles after the last
condition of section 10.2 holds. Every buffer manager starts the flush of an
inactive output within 16 cycles, so that the 16-cycle rule covers it. Reset leaves every port active and every
DONE bit 0.

**PAUSE_ENABLE_LO, PAUSE_ENABLE_HI.** Bit o lets ``pfc_pause`` pause the
classes of output o. A class is paused only while both its pause input and
this bit are set (section 13.2). Clearing the bit ends the pause of every class
of the output at once, whatever the port shows.

**CLASS_LIMIT.** The register holds the class limit L of every output. A write
of a value from 1 to 16 in bits [6:0] stores it, a value above 16 stores 16,
the largest limit that meets the rule of section 13.3, and a value of 0 stores
1, because a limit of 0 would block every class of every output. Bits [31:7]
of the write are ignored, so a write of 0x80 stores 1. A read returns the stored
value. The egresses compare their class counts with the stored value from the
cycle after the write.

**WATCHDOG_SLOTS.** The pause time in slots after which the watchdog of a
class fires (section 13.10). The value 0 turns every watchdog off.

**XOFF_THRESHOLD, XON_THRESHOLD.** Class c of every input uses
XOFF_THRESHOLD[c] and XON_THRESHOLD[c] (section 13.9). Both read back what was
written. An XOFF_THRESHOLD of 0 keeps XOFF of the class low at every input. An
XON_THRESHOLD at or above XOFF_THRESHOLD is accepted, and XOFF then falls as
soon as the count drops below XOFF_THRESHOLD, so the level never toggles while
the count stays put.

**MARK_ENABLE, MARK_SEED, MARK_QUEUE_LIMITS, MARK_QUEUE_SLOPE,
MARK_CLASS_LIMITS, MARK_CLASS_SLOPE.** The marking registers of section 14.
Each reads back what was written in its listed fields, with no clamp between
MIN and MAX. They are taken by the decisions in phase 7 of every slot
(section 14.4).

**RX_MARKED_CELLS, TX_MARKED_PACKETS.** Statistics counters with the rules
above (section 14.6).

**PAUSE_STATUS, XOFF_STATUS.** Bit 4q + c of word w shows the paused bit
P(o, c) of output o = 8w + q and the level XOFF(i, c) of input i = 8w + q in the
cycle of the read.

**WATCHDOG_STATUS.** A bit is set when the watchdog of its output and class
fires and stays set until software writes 1 to it. A set and a clear of one bit
in the same cycle leave the bit set. Writing 0 changes nothing.

**TX_PAUSED_SLOTS, RX_XOFF_SLOTS.** Statistics counters with the rules above.
TX_PAUSED_SLOTS[p] counts the slots whose phase-0 cycle sees any paused bit
P(p, c) set, and RX_XOFF_SLOTS[p] the slots whose phase-0 cycle sees any level
XOFF(p, c) high.

4. Cells
========

4.1 Cell format
---------------

A cell is eight beats of 256 bits. Cell byte m lies in beat m div 32, in byte
lane m mod 32. Bytes 0 to 15 hold the header and bytes 16 to 255 hold payload
bytes 0 to 239. Payload bytes past the byte count are zero. The header
fields are listed below, with bit 0 at bit 0 of beat 0.

=========== =============== =================================================================
Bits        Field           Meaning
=========== =============== =================================================================
[1:0]       cell_type       0 null, 1 unicast, 2 multicast, 3 reserved
[3:2]       cls             Traffic class
[4]         cont            Payload byte 0 continues a packet begun in an earlier cell
[5]         ce              Congestion experienced, set as the cell leaves its buffer (section 14.4)
[7:6]       reserved        Zero
[15:8]      source          Input port
[23:16]     dest            Output port (unicast) or group (multicast)
[31:24]     byte_count      Payload bytes, 1 to 240 (0 in an error end cell, section 10.1)
[34:32]     end_count       Packet ends in the cell, 0 to 4
[35]        reserved        Zero
[39:36]     end_error       Bit e set when packet end e closes a truncated packet
[71:40]     end_offset      Byte e at [47+8e:40+8e]: payload index of the last byte of end e
[127:72]    reserved        Zero
=========== =============== =================================================================

End offsets of one cell are strictly increasing. Entries e at or above
end_count are zero. A null cell has every header bit zero and stands for a grant
that found no cell.

4.2 Flow keys and packing
-------------------------

Each input keeps one open cell. The flow key of a packet is (unicast, dest,
class) or (multicast, group, class). The ingress places the bytes of every
accepted packet, in order, into the open cell, starting at the first free
payload byte. When a packet does not fit, its remaining bytes continue at
payload byte 0 of the next cell of the same key, whose cont bit is set.

The open cell is closed and queued toward the buffer manager when the first of
these occurs:

1. It holds 240 payload bytes.
2. It holds its fourth packet end.
3. The next packet has a different flow key. The cell closes before any byte
   of that packet is placed.
4. PACK_TIMEOUT cycles have passed since its first byte was placed, also when
   it holds bytes of an unfinished packet. The count starts in the cycle after
   the first byte is taken from the input register, and the cell closes in the
   first cycle in which the count has reached PACK_TIMEOUT as it was in the
   cycle before, so a lower value written while a cell is open closes that cell
   as soon as its count has reached it. A PACK_TIMEOUT of 0 acts as 1.
5. Its input is disabled. The cell is then discarded (section 10.2).

A multicast cell whose cont bit is set also closes after its first packet end,
so every multicast packet begins in a cell with cont clear.

A cell that takes its fourth packet end from a beat, or a multicast cell with
cont set that takes its first packet end from a beat or from a format error
(section 10.1), is sealed. A sealed cell takes no further byte and closes in
the first later cycle with a free place, before any beat of that cycle is
placed. Such a cell closes in the cycle of the beat instead, and is not
sealed, when the beat ends a packet at payload byte 239, when the format error
marks the end of a full cell, and when rule 4 closes the cell in that cycle. A
format error that marks the fourth end of a cell closes the cell in the cycle
of its beat.

The ingress has four places for cells, and a closed cell keeps its place until
the end of phase 4 of the slot of its handshake. Closed cells are handed over
in the order in which they closed, at most one in phase 0 of each slot in which
the buffer manager of the input is ready (section 9.1). A cell that closed in
phase 0 to 5 of slot s is handed over in slot s + 1 at the earliest, and one
that closed in phase 6 or 7 in slot s + 2 at the earliest. In a cycle after
one at whose end all four places are taken, the ingress takes no beat from its
input register. A cell that reaches its timeout while all four places are taken
closes in the first cycle with a free place, before any beat of that cycle is
placed, so an input held back for longer than PACK_TIMEOUT sends cells of one
beat.

4.3 Throughput envelope
-----------------------

A cell carries one flow key only, so a packet whose neighbours have other keys
uses ceil(L / 240) cells, and a port reaches its rate only with long enough
packets. At 90% of 100 Gb/s a port offers 211.8 bytes per slot. With packet
lengths drawn uniformly from 64 to 9,216 bytes the mean packet is 4,640 bytes
and takes 19.83 cells, which is 0.905 cells per slot. This is the acceptance
mix of the whole-chip test. Short packets to changing destinations fall well
below the port rate: a 64-byte packet to a random destination takes a cell of
its own and one cell per slot carries 64 bytes, which is 27.2 Gb/s.

5. Slot Timing
==============

5.1 Slots and phases
--------------------

A free-running phase counter counts 0 to 7 and a 16-bit slot counter T
increments when the phase returns to 0. Both start at 0 in the first cycle after
the internal reset ends, which is slot 0. Every per-slot transfer happens in a
fixed phase.

============================================= ==================================
Transfer                                      Phase
============================================= ==================================
Cell handshake from ingress to buffer manager 0 (beat b in phase b)
Queue events from buffer manager to scheduler 6
Grants from scheduler to buffer manager       6
Ledger update (section 6.2)                   end of 6
Weight snapshot computed and loaded           7, loaded at its end
Crossbar select                               0 (with beat 0 of the lane)
============================================= ==================================

5.2 Computation pipeline
------------------------

Computation k uses snapshot k, which is loaded at the end of slot k - 1 and
holds through slot k. Cycles below count from the first cycle of slot k as
cycle 0.

======= ================================================================= ==========
Cycle   Step                                                              Unit
======= ================================================================= ==========
0       Snapshot k valid, random candidate k valid (drawn in slot k - 1)  mps_wgt
0-5     Three swap iterations from chosen matching k - 2                  mps_srch
0-6     Greedy candidate k from snapshot k                                mps_grd
6       Grants of computation k - 1 presented and applied to the ledger   mps_fill
7       Weights of ledger k computed, loaded as snapshot k + 1            mps_wgt
4-7     Candidate weights read from snapshot k                            mps_sel
8-11    Corrections, candidate sums and argmax                            mps_sel
9-13    Multicast heads and reservations, edge drop, round, fanout        mps_fill
14      Grants of computation k presented and applied (slot k + 1)        mps_fill
15-23   Class pick, head lookup, cell read                                mps_vbm
22      Dequeue event of the grant (phase 6 of slot k + 2)                mps_vbm
24      Crossbar select with beat 0 (phase 0 of slot k + 3)               mps_xbar
======= ================================================================= ==========

The distance from snapshot to crossbar select is 24 cycles and one
computation completes every slot. The crossbar adds two cycles, so beat b of a
cell granted by computation k reaches its egress in phase b + 2 of slot k + 3.

6. Scheduler State and Weights
==============================

6.1 Ledger
----------

The scheduler keeps, for every edge (i, j), the occupancy occ (cells of the
four unicast queues of input i for output j that have been reported enqueued and
not dequeued), the grants in flight gif (grants issued and not yet answered by a
dequeue event) and the head timestamp ts (enqueue slot of the head cell with
the largest age (T - ts) mod 2^16 among the four classes in the slot of the
event, the lower class on a tie). It also keeps the eligible count e of every
edge (section 13.4), a credit counter for every output and the sampled
configuration. Together these are the ledger. The available occupancy is
avail = occ - gif when occ > gif and 0 otherwise. After a flush occ can be
below gif until the null dequeue events of the grants in flight arrive.

6.2 Ledger update
-----------------

The ledger changes only at the end of phase 6 of each slot s. Ledger s is its
state after that update, and ledger -1 is the reset state (every count zero,
every credit 64). The update applies, in any order because they commute:

* every enqueue event of slot s: occ + 1, and ts takes the event's head
  timestamp,
* every dequeue event of slot s: gif - 1, occ - 1 unless the event is null, and
  ts takes the event's head timestamp,
* every grant presented in slot s: gif + 1 on its edge and credit - 1 at its
  output,
* every credit return received since the previous update, in the cycles from
  phase 7 of slot s - 1 to phase 6 of slot s: credit + 1 at its output,
* every flush event of slot s: occ becomes 0 on its edge, after the other
  events of the slot on that edge,
* the eligible counts presented in slot s: e takes them on every edge,
* the configuration registers as they are in phase 6.

When an enqueue and a dequeue event of one slot name the same edge, the dequeue
event's head timestamp already accounts for both and is the one taken.

A cell is stamped with T of the slot in which its enqueue event is presented.

6.3 Weight function
-------------------

The weight of edge (i, j) under ledger s is 8 bits. It is 0 when avail is 0,
when the edge is not eligible (section 13.4), when input i or output j is
disabled, or when output j has no credit.
Otherwise, with T_s the slot counter of slot s and age the head age defined
below:

* queue-length mode: w = sat(C(avail) + B), where B is AGE_BOOST when
  age >= AGE_THRESHOLD and 0 otherwise,
* age mode: w = sat(1 + C(age)),

where sat() clamps at 255 and C() compresses a 16-bit value:

============== ===========================
x              C(x)
============== ===========================
0 to 63        x
64 to 191      64 + floor((x - 64) / 2)
192 to 447     128 + floor((x - 192) / 4)
448 to 959     192 + floor((x - 448) / 8)
960 and above  255
============== ===========================

The head age under ledger s is (T_s - ts) mod 2^16, except that it saturates.
Once that value reaches 65,535 while avail is above 0, the age stays 65,535 and
does not wrap, until a queue event loads a head timestamp that differs from ts
or avail returns to 0. A cell that waits longer than 65,535 slots (1.23 ms), for
example behind a paused or disabled output, so keeps the largest age.

Snapshot k + 1 holds the weights of every edge under ledger k. Snapshot 0 is
all zero.

7. Candidates
=============

7.1 Held matching
-----------------

A matching is a full permutation, written as the output m(i) of every input
i. Chosen matching k is written C(k), and C(-1) = C(-2) is the identity. The held
candidate of computation k is C(k-1).

7.2 Searchers
-------------

Searcher s (s = 0 to S - 1) starts computation k from C(k-2) and runs three
iterations on snapshot k. An iteration draws a pairing d from 1 to N - 1 and
pairs every input a with a XOR d. For the pair (a, b) the gain is
w(a, m(b)) + w(b, m(a)) - w(a, m(a)) - w(b, m(b)) on snapshot k, and both
members exchange their outputs when the gain is greater than 0. Every pair of
an iteration decides on the matching as it was at the start of the iteration.

Each searcher has a 31-bit Fibonacci LFSR (section 7.4) with taps 31 and 28. At
the end of every slot it advances by 3 log2 N steps. Computation k draws its
three pairings from the state q held in slot k - 1: pairing i is the low
log2 N bits of the state after (i + 1) log2 N steps from q, and a value of 0
stands for N - 1. The seed state of searcher s is the low 31 bits of
SEARCH_SEED XOR (0x9E3779B9 (s + 1) mod 2^32), with bit 0 set if those bits are
all zero.

7.3 Random candidate
--------------------

The random candidate is a permutation drawn from a Benes network of 2n - 1
stages for N = 2^n. Every stage is controlled by its own LFSR, and the LFSRs of
one build have distinct prime lengths, which makes their periods pairwise
coprime. The lengths are the first 2n - 1 primes greater than N / 2.

====== ==========================================================
N      Stage LFSR lengths, stage 0 first
====== ==========================================================
4      3, 5, 7
8      5, 7, 11, 13, 17
16     11, 13, 17, 19, 23, 29, 31
32     17, 19, 23, 29, 31, 37, 41, 43, 47
64     37, 41, 43, 47, 53, 59, 61, 67, 71, 73, 79
====== ==========================================================

The feedback taps of each length are given below. Each polynomial is primitive.

======= =================== ======= =================== ======= ===================
Length  Taps                Length  Taps                Length  Taps
======= =================== ======= =================== ======= ===================
3       3, 2                19      19, 6, 2, 1         53      53, 52, 38, 37
5       5, 3                23      23, 18              59      59, 58, 38, 37
7       7, 6                29      29, 27              61      61, 60, 46, 45
11      11, 9               31      31, 28              67      67, 66, 58, 57
13      13, 4, 3, 1         37      37, 5, 4, 3, 2, 1   71      71, 65
17      17, 14              41      41, 38              73      73, 48
                            43      43, 42, 38, 37      79      79, 70
                            47      47, 42
======= =================== ======= =================== ======= ===================

Stage t's control word c_t is the low N/2 bits of its LFSR state. The network
takes x[p] = p at position p. Stage t works on bit b = t for t < n and
b = 2n - 2 - t otherwise. Its switch q (0 to N/2 - 1) pairs the positions p0,
formed by inserting a 0 at bit b of q, and p1 = p0 + 2^b, and exchanges x[p0]
and x[p1] when bit q of c_t is 1. After the last stage, position o holds the
value v, and the candidate matches input v to output o.

Random candidate 0 is the identity. Random candidate k for k >= 1 is drawn from
the LFSR states r held in slot k - 1.

7.4 LFSR stepping and seeds
---------------------------

One LFSR step with state s[L-1:0] and taps t1, t2, and so on computes
f = s[t1 - 1] XOR s[t2 - 1] XOR ..., and the new state is {s[L-2:0], f}. At the
end of every slot each random-candidate LFSR advances by N/2 steps, so every
control word is made of new feedback bits. In a slot in which a write of 1 to
CONTROL.SEED_LOAD acts, every LFSR instead loads its seed state at the end of
that slot. A SEED_LOAD write acts in the slot of the cycle after its access
phase, so one whose access phase is phase 7 of slot s loads every LFSR at the
end of slot s + 1. Reset loads the seed states of the reset value of the seed
registers.

The seed state of stage t is the low L bits of {u, u, u}, where u is
RND_SEED XOR (0x9E3779B9 (t + 1) mod 2^32), with bit 0 set if those L bits are
all zero.

7.5 Reachability of every permutation
-------------------------------------

Each LFSR has the maximal period 2^L - 1, and N/2 is a power of two and so is
coprime with that period. Stepping by N/2 therefore still visits every nonzero
state. The periods of one build are pairwise coprime because
gcd(2^a - 1, 2^b - 1) = 2^gcd(a,b) - 1 = 1 for distinct primes a and b, so by the
Chinese remainder theorem the joint state visits every combination of nonzero
stage states. Every length exceeds N/2, so every N/2-bit control word is the
low part of some nonzero state, and every combination of control words occurs.
The Benes network is rearrangeable, so every one of the N! permutations is drawn
in some slot, and its probability over the seed and start time is nonzero. The
joint state has at least log2(N!) bits (45 for N = 16 and 296 for N = 64). The
draw is not uniform because a Benes network has more settings than
permutations and gives different permutations different numbers of settings.

7.6 Greedy candidate
--------------------

The greedy candidate G(k) of computation k is formed from snapshot k in one
request-grant round, followed by a completion that makes it a full
permutation. It reads the weights of snapshot k as loaded, without the
corrections of section 8.2, because those exist only from cycle 8 of the
computation (section 5.2). The steps are:

1. **Request.** Every input i whose row of snapshot k holds a nonzero weight
   requests the output r(i) with the largest weight w(i, j), the lowest j among
   equal weights. An input whose row is all zero does not request.
2. **Grant.** Every output j that is requested by at least one input grants
   the requesting input with the largest w(i, j), the lowest i among equal
   weights, and that input is matched to j. Every input requests at most one
   output and therefore accepts every grant it receives.
3. **Completion.** The inputs left unmatched, in increasing index order, are
   matched to the outputs left ungranted, in increasing index order. The
   unmatched input of rank r (counted from 0) takes the ungranted output of
   rank r.

G(k) holds no state, draws no random bits and depends on snapshot k alone.
SEED_LOAD and the seed registers do not affect it. An edge of weight 0 (empty,
disabled input or output, output without credit) is never requested, so it can
enter G(k) only through the completion. The fill then treats it as an edge of
any candidate (section 8.4): it is dropped unless ledger k makes it valid, for
example after a credit return or an enqueue in slot k, in which case it is
granted. Outputs reserved by aged multicast
heads are not seen by any candidate and are taken out of C(k) by the fill. A
snapshot that is all zero gives the identity. Snapshot 0 is all zero, so G(0)
is the identity, and computation 0 keeps the held identity by the tie rule of
section 8.3.

When G(k) is chosen it becomes C(k), so the searchers of computation k + 2
start from it (section 7.2) and it is the held candidate of computation k + 1.

The greedy candidate is there because the swap search alone stays below 0.90
of the maximum-weight matching on diagonal traffic. On the diagonal load every
input's heaviest edge is on the diagonal or the shifted diagonal, and one
round finds nearly all of them at once. The model gives the following figures
at 64 ports, load 0.95 and 20,000 slots. They are runs of row 13 of the study
in the unit note of the selector at each seed (``make quality-study``), and
the RTL gives the same figures at seed 7 (``make quality BUILD=large``).

========= ==== ================ =============== ================================
Traffic   Seed Served / offered Occupancy trend Chosen / maximum matching weight
========= ==== ================ =============== ================================
diagonal  7    0.9968           1.0250          0.9305
diagonal  1    0.9965           1.0381          0.9302
diagonal  2    0.9965           1.0106          0.9296
uniform   7    0.9957           1.0171          0.6875
uniform   1    0.9956           0.9928          0.6858
uniform   2    0.9958           1.0008          0.6812
========= ==== ================ =============== ================================

8. Selection and Fill
=====================

8.1 Candidate indices
---------------------

Candidate 0 is the held matching, candidates 1 to S are the searchers,
candidate S + 1 is the random candidate and candidate S + 2 is the greedy
candidate. Computation k has S + 3 candidates (7 for 16 ports and 11 for 64
ports).

8.2 Corrected weights
---------------------

Computation k - 1 grants edges that snapshot k still counts as full. Every
candidate of computation k is therefore scored on corrected weights: for every
edge (i, j) granted by computation k - 1, the weight is that of snapshot k + 1
(ledger k, which applies those grants), and every other edge keeps its weight in
snapshot k. Computation 0 has no corrections.

8.3 Argmax
----------

The sum of a candidate is the sum over every input i of the corrected weight of
(i, m(i)), a 14-bit value for N = 64. The chosen matching C(k) is the candidate
with the largest sum, and among equal sums the one with the lowest index, so a
tie keeps the held matching and the greedy candidate is chosen only when its
sum is above that of every other candidate.

8.4 Fill
--------

Fill turns C(k) into the grants of computation k. It works on ledger k (avail,
eligibility, credit counters and enables as sampled at the update), on the
multicast heads as presented after the update of slot k (section 9.1) and on
the blocked copy B_k (section 13.2). T is the slot
counter of slot k + 1, and MC_AGE_THRESHOLD is taken as sampled with ledger k.
Below, input i and output j are enabled when their
enable bits are set in ledger k, and output j has credit when its credit
counter is above 0 in ledger k. Every input i keeps, for each class c, a
residual R(i, c), a set of outputs, a loaded flag and a held age flag, and one
nomination pointer p(i), a class. All are cleared by reset. The steps run in
this order:

1. **Residuals and ages.** For every enabled input i and class c whose
   multicast head is valid and whose loaded flag is clear, R(i, c) becomes the
   head's fanout and the flag is set. Then every residual drops the outputs
   that are disabled. A dropped output stays dropped when it is enabled again.
   The age of every valid head is (T - ts) mod 2^16 until a computation finds
   it at 65,535, and 65,535 from then on (the held age flag) until the head
   leaves or a ledger update finds its input inactive (section 10.2). A head
   is old when its age is at least MC_AGE_THRESHOLD.
2. **Nomination.** The head of class c of an enabled input i is ready when it
   is valid and R(i, c) is empty, or when R(i, c) holds an output that has
   credit and is not blocked for class c in B_k. When a ready head is old,
   input i nominates the old ready head with the largest age, and among equal
   ages the first in the class order p(i), p(i) + 1, p(i) + 2, p(i) + 3
   (mod 4). Otherwise it nominates the first ready head in that order. It has
   no nominated head when none is ready. Below, the head of input i, its class
   c(i) and R(i) = R(i, c(i)) are those of the nominated head. Heads that are
   not nominated get no grant and reserve nothing in this computation.
3. **Release.** An input whose nominated head has an empty R(i) gets a release
   grant and no other grant in this computation.
4. **Aged heads.** An input whose nominated head is old and has a nonempty
   R(i) is aged. It reserves the outputs of R(i) that have credit and are not
   blocked for class c(i) (section 13.6). A nominated head with a nonempty
   R(i) holds at least one such output (step 2), so an aged input always
   reserves.
5. **Edge drop.** Input i keeps its edge to j = C(k)(i) when input i is enabled,
   is neither released nor reserving, output j is enabled, has credit and is
   not reserved, avail(i, j) > 0 and the edge is eligible (section 13.4). A
   kept edge is a unicast grant.
6. **Round.** An input is free when it is enabled, keeps no edge and is
   neither released nor reserving. An output is free when it is enabled, has
   credit, and is neither the output of a kept edge nor reserved. Every free
   input i requests every free output j with avail(i, j) > 0 whose edge is
   eligible. Every output
   with requests grants the first requesting input in the order g(j),
   g(j) + 1, ... modulo N, and every input with grants accepts the first
   granting output in the order a(i), a(i) + 1, ... modulo N. An accepted pair
   (i, j) is a unicast grant and sets g(j) = i + 1 and a(i) = j + 1 modulo N.
   Pointers of grants that are not accepted do not move. Every pointer is 0
   after reset.
7. **Multicast.** An output remains when it is enabled, has credit and has no
   unicast grant. An input is a multicast candidate when it has a nominated
   head with a nonempty R(i), is not released and has no unicast grant.
   Every remaining output j with candidates that hold j in their residual,
   and whose nominated class c(i) is not blocked at j in B_k (section 13.6),
   grants one of them: the first aged candidate in the order m(j), m(j) + 1,
   ... modulo N, or, when none is aged, the first candidate in that order. The
   grant sets m(j) to the granted input plus 1 modulo N. m(j) is 0 after
   reset.
8. **Residual update.** Every input granted a set G(i) of outputs by step 7
   gets one multicast grant of class c(i) and R(i) loses G(i). The grant's
   free bit is set when R(i) is then empty. A grant with free set and a
   release grant clear the loaded flag and the held age flag of the class.
   p(i) becomes c(i) + 1 (mod 4) after a grant with free set, after a release
   grant, and when the nominated head is not aged and gets no grant, so a
   head that waits for outputs taken by unicast grants does not hold the
   other classes of its input until it is old. After a multicast grant
   without free set, and when an aged head gets no grant, p(i) becomes c(i).
   An input with no nominated head keeps p(i).

After computation k, every input that is disabled in ledger k has every R(i, c)
empty and every loaded and held age flag clear. Every output is therefore granted to at most one input, and every input gets
at most one grant, which is unicast, multicast or release. A multicast grant
can serve many outputs, and a reserved output always goes to an aged head.
The free bit is set only on a multicast grant, output_port is meaningful
only on a unicast grant, and the grant's class (``mc_class``) only on a
multicast or release grant. Each is 0 on every other grant and when there is
no grant. Grants are presented in phase 6 of slot k + 1, and the crossbar select of
output j is the input granted j in phase 0 of slot k + 3. An output granted to
no input has no select. The unicast grants of steps 5 and 6 are the grants of
computation k for the ledger (section 6.2) and for the corrected weights of
computation k + 1 (section 8.2). Multicast and release grants do not enter the
ledger's occupancy and grant counts.

8.5 Credits
-----------

Every output has a credit counter set to 64 by reset and never loaded again.
A unicast grant and every output of a multicast grant take one credit at that
output when they are applied to the ledger. A release grant takes none. The
egress returns one credit for every cell that leaves its buffer, null and
discarded cells included, through the pending count of section 13.7. A granted
cell therefore always finds buffer space, and the counter obeys the credit
invariant of section 13.7.

9. Datapath
===========

9.1 Buffer manager
------------------

The buffer manager of input i stores cells in its cell RAM and keeps a linked
list for each of the N x 4 unicast and 4 multicast queues and a linked free list.
It offers ready in phase 0 when a free cell exists and the ingress can hand it a
cell, takes one cell per slot, and presents the enqueue event in phase 6 of the
same slot.

After a unicast grant to output j in phase 6 of slot g, it picks the class by
weighted round robin among the classes that are not blocked (section 13.5),
presents the dequeue event in phase 6 of slot g + 1 and drives the cell on its
lane in phases 0 to 7 of slot g + 2. A grant that finds every class of the
edge empty or blocked drives a null cell and presents a null dequeue event.

The weighted round robin keeps, per edge, a class pointer c and a count n, both
zero after reset. Below, a class is available when it is nonempty and not
blocked in B_g. On a grant, when class c is available and n is below its
weight, class c is served and n increments. Otherwise the first available class
in the order c + 1, c + 2, c + 3, c (mod 4) is served, c becomes that class and
n becomes 1. The class pick of a grant presented in slot g uses CLASS_WEIGHT as
it is in phase 7 of slot g.

Multicast cells go to the multicast queue of their class and present no queue
events to the scheduler. The buffer manager presents to the fill one multicast
head per class, in fields that change only at the end of phase 6. The head of
class c is the oldest cell of multicast queue c, taken on the queues after the
update of the slot, so a multicast cell enqueued in slot s can be the head of
its class from the end of phase 6 of slot s. A head leaves by a multicast
grant of its class with free set or by a release grant of its class, and the
next cell of its queue is the head from the same update. Each head carries its
enqueue slot T and its fanout, both 0 while the head is not valid. The fill
grants only a valid head.

When a cell becomes the head of its class its fanout is latched. It is the
group table entry of the cell's group when its cont bit is clear, and otherwise
the fanout latched for the previous head of the same class at this input (zero
after reset). The group table is taken as written up to phase 5 of the slot of
the update.

After a multicast grant of class c in phase 6 of slot g the buffer manager
drives the head cell of class c, as presented in slot g, on its lane in phases
0 to 7 of slot g + 2. With free set the cell returns to the free list once it
is read. A release grant of class c returns the head of class c to the free
list and drives nothing. Neither presents a dequeue event.

Every RAM of the buffer manager is single-port with at most eight accesses per
slot. The access plan of every RAM is in the microarchitecture document.

9.2 Crossbar
------------

The crossbar steers lane beats from the buffer managers to the egresses with a
latency of two cycles. Several outputs may select one input.

9.3 Egress
----------

The egress of output j stores every cell that reaches it, except null cells,
in its 64-cell buffer and processes the cells in the read order of section
13.7, which is their arrival order while no class of the output is paused.
Each context
(source, class, cell type) has an in-packet flag and a residue of up to 31 bytes,
both cleared by reset. For each cell:

1. A null cell is removed on arrival and its credit returned.
2. A cell with cont clear that finds its context in a packet first terminates the
   open packet (section 10.3).
3. A cell with cont set that finds its context idle is an orphan. Its bytes up
   to and including its first packet end are discarded, and the whole cell when
   it has no packet end.
4. The remaining bytes are appended to the context's residue. Full 32-byte
   beats are sent as they form. At each packet end the rest is sent as the last
   beat with tlast, and tuser[0] set to the end's error bit. At the end of the
   cell fewer than 32 bytes remain and stay as the residue.

The cell's credit is returned when the cell leaves the buffer (section 13.7).
When ``m_axis_tready`` is low the buffer stops, fills and the credits stop the
scheduler. The class limit of section 13.3 caps the cells of each class in
the buffer.

10. Errors and Mode Changes
===========================

10.1 Ingress errors
-------------------

The following table gives every ingress error. Every dropped or truncated
packet increments RX_DROPS of its input.

======================================== ================================================= ===========
Event                                    Behavior                                          INT_STATUS
======================================== ================================================= ===========
Unicast dest >= N                        Whole packet dropped                              DEST
Multicast group mask holds no output      Whole packet dropped                              GROUP
of the build
Unicast dest output disabled             Whole packet dropped                              DISABLED
Format error on the first beat           Whole packet dropped                              FORMAT
Format error on a later beat             Packet ends after its last good beat with the     FORMAT
                                         end_error bit, rest up to tlast discarded. When
                                         that beat finds the open cell empty, the end is
                                         an error end cell.
======================================== ================================================= ===========

The end of a truncated packet is marked in the cell that holds its last good
byte while that cell is open. A format error on the beat taken in the cycle in
which the timeout closes the cell marks the end in that cell. A full cell whose
last byte ends no packet stays open until the next beat of its packet is taken,
so a format error on that beat still marks the end there. When the timeout has
closed the cell before the format error and no later byte of the packet was
placed, the open cell is empty, and the ingress closes an error end cell in the
cycle in which it takes the beat. This is a cell of the packet's flow key with
cont set, byte_count 0, end_count 1, end_error bit 0 set and end_offset 0, and
it is the only cell whose byte_count is 0. Its end follows the last byte of the
earlier cells of its context, so the egress ends the open packet with the
residue it holds, tlast and tuser[0] = 1, and with tkeep all zero when the
residue is empty.

A truncated packet therefore leaves its output as the bytes of its good beats
with tuser[0] set on the last beat. The drop decision for dest, group and enables
is taken on the first beat. A multicast packet is not checked against the
enables, because the fill drops disabled outputs from its residual.

10.2 Port disable and enable
----------------------------

An inactive input or output gets no grants and its edges weigh 0. Disabling a
port also removes the cells held for it and ends every packet that it had
started at an output, in the sequences below. Each sequence ends with its DONE
bit, and the port becomes active again only after it (section 3.2).

**Input disable.** When input i becomes inactive:

1. From the second cycle after the input becomes inactive, the ingress holds
   ``s_axis_tready`` high, discards the rest of a packet in progress up to its
   tlast and every later packet, and discards its open cell and the closed
   cells it holds. The packet in progress and every packet discarded count in
   RX_DROP_DISABLED. A packet whose tlast was taken from the input register
   before the input became inactive stays counted in RX_PACKETS, although its
   cells may be discarded. When input i becomes active again, the ingress
   takes the next beat that follows a tlast as a first beat.
2. The buffer manager flushes every unicast and multicast queue of the input
   by splicing it onto the free list, and presents a flush event for every
   unicast edge that holds a cell when it is flushed (an empty edge needs none,
   because its occupancy is already zero). Its multicast heads are presented
   invalid from the update at the end of phase 6 of the slot whose cell
   handshake first finds the input inactive. It discards a cell that the ingress hands it
   while the input is inactive. Grants keep arriving until the ledger has seen
   the input inactive and the grants of the computation before have been
   presented, that is up to phase 6 of the slot after the first ledger update
   that sees it. A unicast grant picks among the class queues of its edge that
   are still queued after the flush of its slot, and drives a null cell with a
   null dequeue event only when all four are empty. A multicast or release
   grant presented in phase 6 of slot g finds its class queue as left by the
   splices of slot g. When that queue has been spliced, a multicast grant
   drives a null cell, a release grant drives nothing, and neither returns a
   cell to the free list. Otherwise a grant with free set or a release grant
   takes the head out of its queue at the update of slot g, so no later splice
   holds it, and the head is read and driven once and returned to the free
   list once. A multicast grant without free set leaves the head in its queue,
   and a later splice returns it to the free list with its queue. The grant
   still reads and drives the cell, because no cell of the input is written
   while it is inactive.
3. Once its queues are flushed and every grant it received has been answered
   on its lane, the buffer manager asks every egress to terminate the source,
   once per disable and after its last lane beat. Each egress shows the source
   as pending from the cycle after the request and then ends each
   packet of source i that is open in one of its contexts, after every cell
   of source i that reached the egress in or before the cycle of the request
   and is sent, with a termination beat (section 10.3). Cells of the source in
   paused classes are discarded and not waited for (section 13.8).
4. The fill clears the residual, the loaded flag and the held age flag of
   every class of the input at every ledger update while it is inactive, and
   keeps its nomination pointer, so the first head of a class after the enable
   is old only once its own age, (T - ts) mod 2^16, reaches
   MC_AGE_THRESHOLD.

INPUT_DONE[i] rises when the ingress holds no cell of the input, the buffer
manager has completed steps 2 and 3, and every egress has ended the open
packets of source i.

**Output disable.** When output j becomes inactive:

1. The fill grants nothing to output j and drops it from every residual
   (section 8.4). A multicast head whose residual empties takes a release
   grant when it is nominated, which the empty residual makes it ready for.
2. Every buffer manager flushes its four unicast queues for output j, all
   inputs in parallel, with a flush event for edge (i, j), and discards a
   unicast cell for output j that the ingress hands it while the output is
   inactive. The ingress drops new unicast packets to output j (section 10.1).
3. The egress of output j completes the cell that it is sending, which takes at
   most twelve beats after the output becomes inactive because the residue
   of the cell before joins it (section 13.7), and no packet starts after
   those beats except one whose bytes are all held in the residue, which its
   termination beat alone ends. It ends every packet open in its contexts
   with a termination beat, then removes every cell of every class, paused
   or not, in its buffer and cell buffers and every cell that arrives while
   the output is inactive, returning one credit for each, null cells
   included. A termination request that reaches an inactive output completes
   once the termination beats already queued have been taken.
   After the terminations ``m_axis_tvalid`` stays low until the output is
   active again.

credit_full of output j is 1 from the cycle after a ledger update in which
output j is inactive and its credit counter is 64, and 0 otherwise.
OUTPUT_DONE[j] rises when every buffer manager has flushed its queues for
output j, the egress has ended its packets and holds no cell, and the credit
counter of output j is back at 64, so no grant to it is in flight. Credits are
never set by an enable, so the counter stays exact across the sequence.

A termination beat needs ``m_axis_tready``, so a disable of an output whose
sink holds tready low completes only when the sink takes the beats.

10.3 Egress termination
-----------------------

A packet start into a context that is in a packet terminates the open packet
with a beat carrying the residue, tlast and tuser[0] = 1. When the residue is
empty the beat has tkeep all zero. The egress increments TX_ERRORS for it.
Termination beats are sent whatever the pause state of their class (section
13.8).

10.4 Reset
----------

The block has one clock and one reset. ``rst_n`` is synchronized by a wrapper
(asynchronous assertion, release through two flops) and distributed as a
synchronous reset. Every control state resets. ``s_axis_tready`` and
``pready`` are low from the first rising edge of ``clk`` at which ``rst_n`` is
sampled low. Counting the rising edges at which ``rst_n`` is sampled high
again from 1, the synchronized reset ends after edge 2, the units leave reset
at edge 3, and ``s_axis_tready`` and ``pready`` rise after edge 3. An APB
access or input beat presented earlier waits, and the first transfer completes
at edge 4 at the earliest. The first input beat accepted after reset starts a
packet, because the logic attached to the ports shares the reset. The free
list needs no sweep after reset. Section 13.11 gives the reset of the pause
state.

11. Resource Conflicts
======================

The following table gives the outcome wherever two requests meet on one
resource.

========================================================== ===============================================================
Meeting                                                    Outcome
========================================================== ===============================================================
Enqueue and grant to one edge in one slot                  The class pick of the grant sees the cell enqueued in that slot.
Two grants for one output in one computation               Cannot occur: a matching is a permutation.
APB write and increment of one counter in one cycle        Counter is cleared, then incremented (reads 1).
INT_STATUS set and clear of one bit in one cycle           Bit stays set.
SEED_LOAD in the same slot as the LFSR step                Load wins.
Credit return and grant of one output in one update        Both apply.
Enable write and packet first beat in one cycle            The packet sees the enable of the cycle in which its first beat
                                                           is taken from the input register, so a write that completes in
                                                           the cycle of the handshake or while the beat waits there is
                                                           seen.
Group write and multicast first beat in one cycle          The ingress drop check sees the group mask of the cycle in which
                                                           the first beat is taken from the input register, so a write
                                                           that completes in the cycle of the handshake or while the beat
                                                           waits there is seen.
Group write and a cell becoming a multicast head           The head latches the old fanout.
Flush and unicast grant of one edge in one slot             The class pick sees the queues of the edge after the splice of that slot, and the grant is answered by a null dequeue event only when all four are then empty.
Counter LO read and increment in one cycle                 The read and the holding register see the old value.
Paused bit rise and a cell load start in one cycle         The load sees the new paused bit and takes no cell of that class.
B rise between an eligible count and the class pick        The grant drives a null cell (section 13.5).
Null cell arrival and a cell read in one cycle             Both returns enter the pending count, pulses follow one per cycle.
Termination request and a pause rise in one cycle          The class counts as paused, and the source's cells in it are discarded.
CLASS_LIMIT write and a blocked bit update in one cycle    The update uses the old limit.
WATCHDOG_STATUS set and clear of one bit in one cycle      Bit stays set.
Threshold write and an XOFF update in one cycle            The update uses the old threshold.
========================================================== ===============================================================

12. Scheduler Harness Ports
===========================

``mps_sched`` can run alone in a slot-level harness that plays the buffer
managers and egresses. Its ports are the interfaces below.

=================== ========================= ================================================
Port                Interface and modport     Use
=================== ========================= ================================================
``clk``, ``rst_n``  wires                     Clock and synchronous reset
``slot``            ``mps_slot_if.unit``      Phase and slot counter
``cfg``             ``mps_cfg_if.unit``       Register fields
``qevt[N]``         ``mps_qevt_if.sched``     Queue events per input
``grant[N]``        ``mps_grant_if.sched``    Grants per input
``mchead[N]``       ``mps_mchead_if.sched``   Multicast heads per input
``credit[N]``       ``mps_credit_if.sched``   Credit returns per output
``xsel``            ``mps_xsel_if.sched``     Crossbar selects
``stat[N]``         ``mps_stat_if.fill``      TX_NO_CREDIT_SLOTS events per output
``port[N]``         ``mps_port_if.fill``      credit_full per output
``obs``             ``mps_sched_obs_if``      Snapshot, candidates, sums, corrections, choice
``block``           ``mps_block_if.unit``     Blocked copy B_s (section 13.2)
=================== ========================= ================================================

``obs.snapshot`` holds snapshot k throughout slot k. ``obs.result_valid`` pulses
once per computation, starting with computation 0, while the other observation
fields hold that computation's S + 3 candidates in the index order of section
8.1, candidate sums, corrected weights
(per input: valid, output and weight of the edge granted by the previous
computation, with output and weight zero for an input that it did not grant)
and choice.

13. Priority Flow Control
=========================

13.1 Operation
--------------

The MAC of output o reports on ``pfc_pause[o][c]`` that its link partner has
paused class c, and the block asks the MAC of input i on ``pfc_xoff[i][c]`` to
pause class c upstream when that class holds too many cells of the input's
buffer. A paused class waits in the egress while the other classes of the
output keep their rate.

Each egress forms a blocked bit for each of its classes, which is set while the
class is paused or holds the class limit of cells. A slot copy of the blocked
bits of every output reaches every buffer manager and the fill. A blocked class
is not served. Its cells do not make an edge eligible for a grant, the class
pick after a unicast grant skips it, and no multicast copy of that class goes
to the output. The egress keeps one list
per class and always sends the oldest cell among the classes that are not
paused, so with no pause the output order is the arrival order of section 9.3.

Both ports are levels on ``clk``. ``pfc_pause`` is sampled into the pause
register at every rising edge, and the egress of output o sees that register.
``pfc_xoff[i]`` is driven from a register that takes the XOFF levels of the
buffer manager of input i at every rising edge. In this section t0 names the
cycle at whose end ``pfc_pause[o][c]`` is sampled high.

13.2 Blocked bits
-----------------

The egress of output o keeps a class count n(o, c) for each class. Beat 0 of a
cell granted by computation k reaches the egress in phase 2 of slot k + 3
(section 5.2) and is held in the egress input register in phase 3. A cell of
class c counts from phase 4 of that slot until its last operation has been
issued and every beat that it issued has been accepted, or until it is
discarded. Null cells are never counted.

The egress forms in registers, for every class, the paused bit and the blocked
bit:

* P(o, c) = pause(o, c) AND PAUSE_ENABLE[o],
* B(o, c) = P(o, c) OR n(o, c) >= L,

where pause(o, c) is the pause register and L is CLASS_LIMIT. Both bits follow
their inputs by one cycle, so with PAUSE_ENABLE[o] set, P(o, c) and B(o, c)
are 1 from cycle t0 + 2. A write of PAUSE_ENABLE or CLASS_LIMIT acts in the
same way, from the second cycle after the write.

The top registers B of every output in every cycle and copies that register at
the end of phase 5. The copy B_s, held from phase 6 of slot s through phase 5
of slot s + 1, therefore holds the egress bits of phase 4 of slot s, and a
pause sampled from phase 3 of slot s - 1 through phase 2 of slot s appears
first in B_s. The copy is zero after reset. The following table lists its
readers.

=========================================================== ================= ============
Reader                                                      Cycle             Copy
=========================================================== ================= ============
Eligible count e presented by a buffer manager              phase 6, slot s   B_(s-1)
Class pick after a unicast grant presented in slot g        phase 7, slot g   B_g
Multicast grants and reservations of fill computation k     phases 1-5,       B_k
                                                            slot k + 1
=========================================================== ================= ============

The buffer manager registers its eligible counts at the end of phase 5, while
the copy of the previous slot still holds, so the counts of ledger s are formed
with B_(s-1), one copy older than the one that fill computation s reads for
multicast (section 6.2).

13.3 Class limit
----------------

When B(o, c) rises, cells of output o and class c can still be on their way
from grants that were decided with an older copy. K is the largest number of
such cells that are not yet counted in n(o, c) in the cycle t in which B(o, c)
rises in the egress, whether granted and in flight or still to be granted by
a fill that read an older copy. A cell granted in slot g
counts from phase 4 of slot g + 2. The following table takes a rise at any
cycle from phase 5 of slot s - 1 through phase 4 of slot s, so that B_s is the
first copy that holds it.

========================== ======================================== ================
Grant presented in slot    Class decided with                       Class c possible
========================== ======================================== ================
s - 2                      Class pick, B_(s-2)                      Yes
s - 1                      Class pick, B_(s-1)                      Yes
s, unicast                 Class pick, B_s                          No
s, multicast               Fill computation s - 1, B_(s-1)          Yes
s + 1 and later            Class pick or fill, B_s or later         No
========================== ======================================== ================

An output takes at most one cell per slot, and the cell of slot s - 2 is not
yet counted when t lies before phase 4 of slot s, so K = 3. A rise that the
limit itself causes (n reaches L in phase 4 of slot x, B rises in phase 5 and
B_(x+1) holds it) is followed by the cells of the grants of slots x - 1, x
and x + 1 in the same way. While L does not change, every class count
therefore stays at or below L + 3, and the class holds at most L + 3 credits,
counting its cells in flight.

R is the number of credits that one class needs for one cell per slot. A
credit is found by the fill, taken when the grant enters the ledger, and back
in the ledger after the cell has left the egress buffer. The following table
gives the loop for the grant of computation k, in cycles from the first cycle
of slot k as in section 5.2, with ``m_axis_tready`` high.

====== ====================================================================
Cycle  Step
====== ====================================================================
6      Ledger k, in which fill computation k finds the credit
14     Grant presented, credit taken by ledger k + 1
24-31  Cell on the lane
27-34  Beats 0 to 7 in the egress input register, last word written in 34
35-41  Four words read from the egress buffer in phases 3, 5, 7 and 1,
       between the writes of the next cell
42     ``credit.ret`` pulse
46     Ledger k + 5 applies the return
====== ====================================================================

The loop takes 40 cycles, five slots, so R = 5. The egress must return the
credit of a cell at most 12 cycles after its beat 7 is held in the egress input
register while the output sends one cell per slot, which the buffer read above
meets with 4 cycles to spare.

The class limit must leave the fourth class its full rate while three classes
hold their limit, which is the rule

    3 (L + K) + R <= 64.

With K = 3 and R = 5 this gives L <= 16. CLASS_LIMIT resets to 16 and stores
16 for any larger write (section 3.2). At L = 16 three blocked classes hold at
most 57 credits and the fourth keeps 7, two more than it needs. A class at one
cell per slot holds up to four cells between arrival and its last beat, so a
limit below 5 can lower the rate of a class that runs alone.

13.4 Eligible count
-------------------

Each buffer manager presents with its queue events, in phase 6 of slot s, an
eligible count for every output j:

    e(i, j) = min(3, cells of the unicast queues (i, j, c) of every class c
    with B_(s-1)(j, c) = 0).

The queues are taken after the updates of slot s, that is with the enqueue of
slot s, the dequeue whose event is presented in slot s and a flush of slot s.
The cell that the grant presented in slot s will take is still counted. The
ledger takes e at the update of slot s with the other events (section 6.2).

The grants in flight of an edge are its gif in the ledger of section 6.1, the
unicast grants applied to the ledger and not yet answered by a dequeue event.
After the update of slot s this is the unicast grant presented in slot s, when
there is one, so gif is 0 or 1. Edge (i, j) is eligible under ledger s when
e(i, j) > gif(i, j). An edge that is not eligible has weight 0 (section 6.3)
and is treated as empty by the edge drop and the round of fill computation s
(section 8.4). The weight of an eligible edge still counts the cells of its
blocked classes through avail.

A grant issued by fill computation s is presented in slot s + 1, and its class
pick reads B_(s+1), two copies newer than the B_(s-1) of the e that made the
edge eligible. The grant therefore takes one of the cells that e counted
unless a class of those cells became blocked in between or the edge was
flushed after the count. In either case it drives a null cell (section 13.5).
Multicast cells are not counted in e.

13.5 Class pick and null cells
------------------------------

After a unicast grant presented in slot g to output j, the buffer manager runs
the weighted round robin of section 9.1 over the classes of the edge that are
nonempty and not blocked in B_g. When there is none, the grant drives a null
cell and presents a null dequeue event, as for a flushed edge, and the class
pointer and count of the edge do not change.

A unicast grant presented in slot g was made eligible by e of ledger g - 1,
formed with B_(g-2). It can meet only blocked classes when B(j, c) is 0 in
B_(g-2) and 1 in B_g for a class c whose cells that count held. A rise of B in
the egress in cycle t is first seen by the pick in phase 7 of the first slot
whose phase 4 is at or after t, 3 to 10 cycles later. When B_s is the first
copy that holds the rise, the grants presented in slots s and s + 1 were made
eligible with older copies. One rise of B(j, c) in the copy can thus turn at
most two grants into null cells, and since an output takes at most one grant
per slot, that is at most two null cells per rise at each output.

Every null cell that reaches an egress is counted in TX_NULL_CELLS of that
output, whether it stands for a flushed edge or for a blocked one. Without
flushes, output j receives a null cell from the grant presented in slot g
only when some B(j, c) is 0 in B_(g-2) and 1 in B_g, and at most one in each
such slot.

13.6 Multicast
--------------

Each input presents one multicast head per class (section 9.1), and the fill
nominates one of them per computation (section 8.4). An old head is nominated
ahead of younger ones whenever it is ready, so a head that is ready only in
some slots is not passed over for ever. In fill computation k,
with the copy B_k:

1. A head of class c is nominated only when its residual R(i, c) is empty or
   holds an output with credit that is not blocked for class c. A head whose
   residual outputs are all blocked or without credit is passed over, and the
   next ready head of another class of the input is nominated.
2. Output o is not granted to a nominated head of class c in step 7 of
   section 8.4 while B_k(o, c) is set. Output o stays in the residual
   R(i, c).
3. An aged head reserves in step 4 only the outputs of R(i, c) that have
   credit and are not blocked for class c.
4. A release grant is issued only when R(i, c) is empty (step 3). An output
   that is only blocked never empties the residual, so it never causes a
   release.

A head of a paused class therefore waits at its input until an output left in
its residual is unblocked, or every output left in it is disabled, while the
heads of the other classes of
that input are nominated and served. A pause of class c at one output holds
only the multicast cells of class c behind the head, so it raises XOFF only
for class c at that input. Unicast traffic of the input is not held by a
head.

13.7 Egress
-----------

The 64-cell buffer of each egress holds one list per class, in arrival order,
and a free list of cell slots. A null cell is recognized by its beat 0,
is not stored and returns its credit at once. The order of arrival is the order
in which the beats 0 of the cells are registered at the egress input.

A cell boundary is the start of a cell load from the buffer. At each cell
boundary the egress takes, among the classes whose paused bit P is 0, the head
cell that arrived first, once all its beats have been written. The class limit
does not stop this read. A cell whose load started before P of its class rose
completes, so a pause never splits a cell, and at most two cells of a class
start sending after its pause has reached the egress: the cell being sent and
the cell already loaded or being loaded. A packet of a paused class can stay
open while other classes run, as the tid rules of section 2.3 allow.

A load that starts in cycle t0 + 2 or later takes no cell of class c. When
PAUSE_ENABLE[o] is set while the pause is already high, t0 is the cycle at
whose end the write completes. The following table gives the bound from t0 to
the last beat of class c accepted at output o, with ``m_axis_tready`` high
from t0 on. A cell gives at most 12
beats (a termination beat and four packet ends in 240 bytes), and the egress
issues one operation per cycle.

===================== ==============================================================
Cycle                 Step
===================== ==============================================================
t0                    ``pfc_pause[o][c]`` sampled high
t0 + 1                Pause register set, last cycle in which a class-c load can
                      start
t0 + 2                P(o, c) and B(o, c) set
t0 + 2 to t0 + 13     Cell being sent, up to 12 operations
t0 + 14 to t0 + 25    Cell already loaded, up to 12 operations
t0 + 29               Last beat accepted, 4 cycles after its operation
===================== ==============================================================

No beat of class c is accepted at output o after cycle t0 + 29, except the
termination beats of section 13.8. With ``m_axis_tready`` low the bound in
cycles is open-ended: the two cells wait for the sink, and the rule is then
only that no further cell of class c starts until P(o, c) falls.

Credits are returned through a pending count of 0 to 64. A stored cell adds 1
when its last word is read from the buffer, a null cell when its beat 0 is in
the egress input register, and a discarded cell when it is discarded. Several
can add in one cycle. ``credit.ret`` pulses in every cycle in which the count
is above 0 at the start of the cycle, and the count then decreases by 1, so
there is at most one pulse per cycle and no return is lost. At every rising
edge of ``clk`` and for every output o:

    credit(o) + collected(o) + in_flight(o) + held(o) = 64,

where credit(o) is the credit counter of section 8.5, collected(o) the returns
received by the fill and not yet applied at a ledger update, in_flight(o) the
unicast grants and multicast copies to o applied to the ledger whose beat 0 has
not yet been loaded into the egress input register, null cells included, and
held(o) the cells whose beat 0 has been loaded there and whose ``credit.ret``
pulse has not yet been sent, whether stored, being written, discarded or
null.

13.8 Termination and disable under pause
----------------------------------------

The egress keeps the source of every stored cell. A termination request for
source i (section 10.2, input disable step 3) marks every cell of source i
whose beat 0 reached the egress in or before the cycle of the request, which
is every cell of the source that will reach the output before the input is
enabled again. While source i is pending:

1. Every marked cell of source i that waits in the list of a class whose P is
   1 is discarded and returns its credit. This applies from the first cycle
   in which the source is pending, the cycle after the request, with P as it
   is in that cycle, and again whenever a class becomes paused during the
   wait. A class whose P falls in that first cycle has its cells sent.
2. Marked cells of source i in classes whose P is 0 are sent in the read order
   of section 13.7. A cell already loaded when its class becomes paused is
   sent.
3. Once no marked cell of source i remains, the packets of source i open in
   the contexts of the output are ended with termination beats (section 10.3).

The termination waits only for the source's own cells in classes that are
served, never for a link partner or for cells of other sources, and no cell of
source i opens or continues a packet after its termination beats. A packet
whose cells were discarded ends with the termination beat of its context, with
tuser[0] set.

Termination beats, whether of a source termination, an output disable or a
packet start into an open context, are sent whatever the pause state of their
class, and they need ``m_axis_tready`` like any beat. An output disable
removes the cells of every class, paused or not, after the cell being sent and
the termination beats, as section 10.2 states.

13.9 Pause toward the sources
-----------------------------

Each buffer manager keeps a class count N(i, c) of the cells of class c that
it holds. A cell counts from the update of the slot of its handshake. A unicast
cell counts until its dequeue event, a multicast cell until the update of the
slot in which it leaves as the head of its class by a grant with free set or
by a release grant, and a flushed cell until its flush. Cells that the buffer
manager discards are never counted.

At the end of phase 7 of slot s the level XOFF(i, c) is loaded with

    XOFF(i, c) = A(i) AND T_off(c) != 0 AND
                 (N(i, c) >= T_off(c) OR (XOFF(i, c) AND N(i, c) > T_on(c))),

where N(i, c) is the count after the update of slot s, A(i) the ACTIVE bit of
input i, T_off(c) = XOFF_THRESHOLD[c] and T_on(c) = XON_THRESHOLD[c], all as
they are in phase 7. XOFF therefore rises when the count reaches T_off, falls
when it drops to T_on, and falls as soon as the count is below T_off when
T_on >= T_off. XOFF(i, c) is cleared at the end of the first cycle in which
input i is inactive. ``pfc_xoff[i][c]`` follows XOFF(i, c) one cycle later, so
the port changes at the start of phase 1, except that it falls two cycles after
ACTIVE falls.

The thresholds must leave headroom for the cells that a source still sends
after XOFF rises. A source that honours XOFF, as the sources of the testbench
do where a run says so, presents no first beat of a class-c packet 64 or more
cycles after ``pfc_xoff[i][c]`` rises, and finishes the packet it has started,
delivering every further 240 bytes of it within PACK_TIMEOUT cycles so that the
packing timeout closes no cell early. When N(i, c) reaches T_off at the update
of slot s, the port rises in phase 1 of slot s + 1, and the last class-c packet
of such a source begins by phase 0 of slot s + 9. The following table counts
the class-c cells that can still join after the update of slot s.

============================================================== =====
Source of cells                                                Cells
============================================================== =====
Handshakes of slots s + 1 to s + 9, one per slot               9
Closed cells in the ingress after the handshake of slot s + 9  4
Open cell in the ingress                                       1
Beats in the ingress input register (section 2.2)              2
Further cells of a 9,216-byte packet, ceil(9,216 / 240)        39
============================================================== =====

A class thus holds at most T_off(c) + 55 cells while its source honours XOFF
at that rate. A source that finishes its last packet more slowly can have each
of its beats closed into a cell of its own by the timeout, up to 288 cells for
a 9,216-byte packet instead of 39, and software that sizes the thresholds for
such sources must allow for it. With sources that honour XOFF at that rate,
the buffer of an input never fills when the sum over the four classes of
T_off(c) + 55 is at most NUM_CELLS. XOFF_THRESHOLD resets to NUM_CELLS / 8 and
XON_THRESHOLD to NUM_CELLS / 16 (64 and 32 cells in the small build, 128 and 64
in the large), which meets the rule in both builds. A source that ignores XOFF
is stopped by ``s_axis_tready`` as before, and nothing is dropped.

13.10 Watchdog and statistics
-----------------------------

Each egress keeps a pause time W(o, c) for each class. W is cleared in every
cycle in which P(o, c) is 0 and increases by 1, saturating at 65,536, in every
phase-0 cycle in which P(o, c) is 1. In the first cycle of a pause in which
WATCHDOG_SLOTS is not 0 and W(o, c) exceeds it, the watchdog of (o, c) fires
once: WATCHDOG_STATUS bit 4q + c of word w = o div 8, q = o mod 8, is set, and
so is INT_STATUS.WATCHDOG. The WATCHDOG_STATUS bit reads 1 from the second cycle
after the firing cycle. A pause is a run of cycles in which P(o, c) is 1, so the
watchdog fires again only after P(o, c) has been 0. W takes 17 bits, so a
WATCHDOG_SLOTS of 65,535 can still be exceeded. The watchdog changes no traffic.
Software can end a pause by clearing the enable of the output or disable the
output, which removes its cells as usual.

TX_PAUSED_SLOTS and RX_XOFF_SLOTS (section 3.2) count the slots of pause and of
XOFF per port. TX_NULL_CELLS counts the null cells of section 13.5.

13.11 Reset
-----------

A reset clears the pause register, the paused and blocked bits, the top's B
register and the copy, every class count and pause time, the pending credit
count and every list of the egress buffers, the XOFF levels and the
``pfc_xoff`` register. ``pfc_xoff`` is low from the first rising edge at
which ``rst_n`` is sampled low. PAUSE_ENABLE, WATCHDOG_STATUS and the pause
statistics reset to 0, CLASS_LIMIT to 16 and the thresholds to the values of
section 13.9.

The pause register samples ``pfc_pause`` at every edge at which the units are
out of reset, from edge 3 in the count of section 10.4. A pause present in the
first cycle after reset is therefore seen at once, but PAUSE_ENABLE is 0, so it
pauses nothing and PAUSE_STATUS reads 0 until software sets the enable. The
first write of PAUSE_ENABLE completes at edge 4 at the earliest, and P(o, c) is
then 1 from the second cycle after that write. The first APB access after
reset, to any register of this section, completes as section 10.4 states, and a
read returns the reset value. XOFF can first rise at the end of phase 7 of slot
1, because no cell is handed to the buffer manager in slot 0.

13.12 Operation without pause
-----------------------------

With PAUSE_ENABLE 0 for every output no class is paused, and the read order is
the arrival order. Apart from an order between tids that section 2.3 leaves
free, the changes in behaviour from the block without priority flow
control are the class limit and the multicast heads. Each input presents one
multicast head per class and the fill nominates one per computation (section
8.4), where the block without priority flow control kept one current head per
input until it left, so a head whose outputs have no credit no longer holds
the multicast cells of the other classes of its input. A class of output o whose count reaches L is
blocked until a cell of it leaves, and its grants follow the rules of sections
13.4 and 13.5, including the null cells of section 13.5. An output whose sink
holds ``m_axis_tready`` low therefore fills its buffer with at most L + K = 19
cells of each class, not 64, and the other cells of that output wait in the
input queues. XOFF is still formed and shown on ``pfc_xoff``, and a source
that ignores it is stopped by ``s_axis_tready`` as before. The order between
tids that changes is that of termination beats, which no longer wait for cells
of other sources that arrived before the termination request.

14. Congestion Marking
======================

14.1 Operation
--------------

The block marks cells that leave a deep queue so that the senders can slow
down before the buffers fill, in the manner of ECN marking for DCTCP. Each
buffer manager decides once per cell whether the cell is marked and sets the
header bit ce of beat 0 as the cell leaves on its lane. The egress marks every
packet whose first byte lies in a marked cell and shows the mark on
``m_axis_tuser[1]`` (section 14.5). The MAC or packet editor after the output
rewrites the ECN field of a marked packet. Marking changes no scheduling,
credit, flow control or statistics rule of the other sections. While every
bit of MARK_ENABLE has been 0 since reset, no cell and no packet is marked.
Clearing an enable stops new decisions of its class from marking, but a
multicast head decided marked before keeps its mark, and so does an open
packet whose first cell was marked.

14.2 Decision rule
------------------

A decision for a cell of class c at input i takes two depths:

- q, the length of the queue that the cell leaves, counted with the cell. For
  a unicast cell this is the queue (i, o, c), and for a multicast cell the
  multicast queue of class c of input i.
- n, the class count N(i, c) of section 13.9, which counts the cell itself.

Each depth d has a minimum MIN, a maximum MAX and a slope S per class,
taken from MARK_QUEUE_LIMITS[c] and MARK_QUEUE_SLOPE[c] for q and from
MARK_CLASS_LIMITS[c] and MARK_CLASS_SLOPE[c] for n. With the random value r of
section 14.3, the depth triggers when

    d >= MAX  OR  (d >= MIN AND r < (d - MIN) x S),

and the cell is marked when

    MARK_ENABLE[c] AND (trigger of q OR trigger of n).

The following table gives the widths. Every quantity is unsigned, and the
product is formed to its full width of 27 bits, so it never wraps or
saturates. A product of 65,536 or more therefore marks at any r. Because r
takes each value from 1 to 65,535 once per period, a product x from 1 to
65,535 marks with probability (x - 1) / 65,535, so a depth d on the ramp marks
with probability close to (d - MIN) x S / 65,536.

============= ====== ================================================
Quantity      Bits   Range
============= ====== ================================================
q, n          11     0 to NUM_CELLS
MIN, MAX      11     0 to 2,047
S             16     0 to 65,535
r             16     1 to 65,535, never 0
d - MIN       11     formed only when d >= MIN
(d - MIN) x S 27     compared with r extended to 27 bits
============= ====== ================================================

The registers are not clamped against each other. MIN = MAX gives a step at
that depth. With MAX below MIN the ramp never decides, because every depth at
or above MIN is also at or above MAX. No cell is marked while both depths are
below the smaller of MIN and MAX of their own trigger, and every cell of an
enabled class is marked while either depth is at or above its MAX. S = 0 turns
the ramp off, and a MAX above NUM_CELLS turns the step off.

14.3 Random value
-----------------

Each input keeps a 16-bit LFSR with the polynomial
x^16 + x^15 + x^13 + x^4 + 1, stepped as in section 7.4 with taps 16, 15, 13
and 4: f = s[15] XOR s[14] XOR s[12] XOR s[3], and the new state is
{s[14:0], f}. At the end of phase 7 of every slot the LFSR advances 16 steps,
so all 16 bits are new in every slot whatever the traffic. The value r(i, T)
used by every decision of input i in slot T is the state held during slot T.
Two decisions of one input in one slot share r(i, T), so their marks are
correlated. An input receives at most one grant per slot, so a slot holds at
most one decision for its grant (a unicast cell, or the head that a
multicast or release grant promotes) and one for a head opened by the
enqueue of the slot (section 14.4). Decisions of one queue fall in different slots and draw
independent bits.

The seed state of input i is u = MARK_SEED[15:0] XOR (0x9E37 (i + 1) mod
2^16), with bit 0 set if u is zero. Reset loads the seed state of the reset
value of MARK_SEED, so r(i, 0) is that state. In a slot in which a write of 1
to CONTROL.SEED_LOAD acts, every marking LFSR loads its seed state from
MARK_SEED, as held in phase 7, at the end of that slot instead of stepping, in
the same slot as the LFSRs of section 7.4.

14.4 Time of the decision
-------------------------

Every decision of slot s takes q, n, the marking registers and r(i, s) as they
are in phase 7 of slot s. A register write that completes at the rising edge
that ends phase 6 is seen by the decisions of that slot, and one that completes
at the rising edge that ends phase 7 is not. Software that changes MIN, MAX
and S of one class in several writes should clear the class enable first.

A unicast cell is decided in the slot g of its grant, when its class is
picked among the available classes (section 9.1). q and n are then the values after every enqueue,
dequeue and splice of slot g, so they count a cell enqueued in slot g and
still count the granted cell, which leaves its queue in slot g + 1. The cell
enqueued in the slot of its own grant is therefore counted in q. A grant that
finds no open class drives a null cell and makes no decision.

A multicast cell is decided once, in the slot s at whose update it becomes
the head of its class (section 9.1). q and n are then the values after the
update of slot s, which no longer count a head that left at that update and
count the new head. The mark is kept with the head until the head leaves, so
every copy of the cell carries the same mark in whatever slot it is sent. A
multicast grant that finds its queue spliced drives a null cell, and a
release grant drives nothing.

The buffer manager sets ce in beat 0 of a marked cell as the cell is driven on
its lane. The cell RAM holds ce = 0 and is never rewritten. A null cell has
ce = 0.

14.5 Packets and the output
---------------------------

Header bit 5 (ce) is 1 in a marked cell (section 4.1). The ingress writes it
as 0. Each egress context keeps a mark beside its in-packet flag. When a
packet starts in a cell, at payload byte 0 of a cell with cont clear or after
an earlier packet end in the cell, the context's mark is set to the ce bit of
that cell. A packet that continues from an earlier cell keeps the mark that
its first cell gave it, whatever the ce bit of the later cells. The bytes of
an orphan cell that are discarded (section 9.3) change no mark, and a packet
that starts after them in the same cell takes the cell's ce bit.

``m_axis_tuser[1]`` is the mark of the packet on every beat of it, so it is
constant over a packet and can be used from the first beat. A termination
beat (section 10.3) carries the mark of the packet that it ends, including
the terminations of a port disable (section 10.2) and of a source
termination under pause (section 13.8). ``m_axis_tuser[1]`` is 0 while ``m_axis_tvalid`` is
0. ``m_axis_tuser[0]`` keeps its meaning.

14.6 Statistics
---------------

RX_MARKED_CELLS[p] counts the decisions at input p that mark a cell, one per
marked unicast cell and one per marked multicast cell whatever its number of
copies. A marked multicast head that is flushed before it leaves is still
counted. The increment for a decision of slot s takes effect at an edge in
phases 3 to 7 of slot s + 1, so a counter write that completes by the edge
ending phase 2 of slot s + 1 is followed by the increment, and one that
completes at or after the edge ending phase 7 of slot s + 1 clears it.

TX_MARKED_PACKETS[p] counts the marked packets at output p, at the accepted
first beat of each, whether the packet ends normally, in error or by
termination.

Both follow the rules of the statistics counters in section 3.2.

14.7 Port disable and reset
---------------------------

A port disable and a flush change no marking state, but a splice changes q
and n. Section 10.2 bounds the slot of each splice rather than fixing it, so
a decision of a cell of an input or output that is being flushed, or of any
cell of that input while the flush of its queues is under way, may see the
depths before or after a splice, and its mark is free within the two
outcomes. A marked packet cut by an output or input disable ends with a
termination beat that carries its mark. A reset clears every head mark, every context mark and the pipeline of
the decisions, loads every marking LFSR from the reset value of MARK_SEED and
resets the registers to the values of section 3.1. The first access after
reset to a register of this section completes as section 10.4 states and a
read returns the reset value.

14.8 Conflicts
--------------

The following table gives the outcome where marking meets another request in
one slot or cycle.

========================================================== ===============================================================
Meeting                                                    Outcome
========================================================== ===============================================================
Enqueue and unicast grant of one queue in one slot         q and n count the enqueued cell.
Grant decision and an opened head in one slot              Both decisions use r(i, s), each with its own q and n.
Marking register write and a decision in one cycle         The decision of phase 7 uses the old value.
SEED_LOAD in the same slot as the marking LFSR step        Load wins.
Counter write and a marked cell or packet in one cycle     Counter is cleared, then incremented (reads 1).
Head leaving by grant and its mark                         Every copy of the head carries the mark of its decision.
========================================================== ===============================================================

15. Cell Link
=============

15.1 Operation
--------------

``mps_link`` is a companion block of the switch with its own top level. One
instance sits at each end of a serial link between two chips and carries a
stream of cells in each direction. Its cell side speaks the lane format of
section 9.2 (eight beats of 256 bits, beat 0 the header) with valid and ready
on every beat. Its PHY side sends and receives one 288-bit beat per cycle: 256
bits of cell data and a 32-bit sideband. The PHY adapter, which is outside the
block, delivers received beats in order with a start flag and an ``rx_up``
level on the block's clock. Any bit of a received beat, the start flag
included, may be wrong, and a beat may be missing.

Every frame is eight beats and carries one cell, so one frame per slot gives
the full lane rate. Data frames carry cells, idle frames fill the link when
no cell is due, and init frames carry the handshake. Every frame carries the
receiver's acknowledgement and credit count back to its peer. The transmitter
keeps every cell in a replay buffer until it is acknowledged and goes back to
the oldest unacknowledged cell on a NAK or a timer expiry (go-back-N). The
receiver accepts only the next expected cell and delivers the cells it has
committed, in order, to the core.

While the link stays ACTIVE every cell accepted from the core reaches the
other core once, in order and unchanged. A restart of either end is a link
reset, which discards the cells that were not yet acknowledged and counts
them.

The block has two parameters. Both ends of a link must use the same values.

=================== ======= ======================================================
Parameter           Default Meaning
=================== ======= ======================================================
``REPLAY_CELLS`` P  128     Replay buffer in cells, a power of 2 from 4 to 512
``RX_CREDITS`` R    128     Receive credits, 2 to 1,022; the receive buffer has
                            R + 1 cell slots
``SEQ_BITS``        10      Sequence number bits, 3 to 10, with P at most
                            2^(SEQ_BITS - 1); values below 10 serve the proofs
=================== ======= ======================================================

Three further parameters, ``REPLAY_TIMER_RESET``, ``LOSS_TIME_RESET`` and
``HOLDOFF_RESET``, give the reset values of those registers (section 15.10)
and are changed only for the proofs.

Sequence numbers count modulo 2^SEQ_BITS, written Q below (1,024 in the
product). On the wire they take the 10 bits of their fields, with the bits
above SEQ_BITS zero.

15.2 Ports
----------

The following table lists the ports of ``mps_link``. Every input is sampled
and every output driven on the rising edge of ``clk``. The receive inputs
``phy_rx_*`` are registered once at the boundary.

======================= ===== ======= ===================================================
Port                    Dir   Width   Meaning
======================= ===== ======= ===================================================
``clk``                 in    1       Block clock, 425 MHz
``rst_n``               in    1       Reset, active low; assertion may be asynchronous,
                                      release is synchronized inside
``cell_in_valid``       in    1       Beat of a cell from the core
``cell_in_ready``       out   1       The link takes the beat
``cell_in_sop``         in    1       Beat 0 of a cell
``cell_in_data``        in    256     Beat data
``cell_out_valid``      out   1       Beat of a cell to the core
``cell_out_ready``      in    1       The core takes the beat
``cell_out_sop``        out   1       Beat 0 of a cell
``cell_out_data``       out   256     Beat data
``phy_tx_valid``        out   1       Beat to the PHY
``phy_tx_ready``        in    1       The PHY takes the beat
``phy_tx_start``        out   1       Beat 0 of a frame
``phy_tx_data``         out   256     Beat data
``phy_tx_side``         out   32      Beat sideband
``phy_rx_valid``        in    1       Received beat
``phy_rx_start``        in    1       Start flag of the received beat
``phy_rx_data``         in    256     Received data
``phy_rx_side``         in    32      Received sideband
``phy_rx_up``           in    1       The PHY receives from the peer
``psel`` ... ``pprot``  in            APB4 requester signals, 12-bit ``paddr``
``prdata``              out   32      APB4 read data
``pready``              out   1       APB4 ready
``pslverr``             out   1       APB4 error
``irq``                 out   1       Interrupt, level, active high
======================= ===== ======= ===================================================

A beat moves on ``cell_in``, ``cell_out`` and ``phy_tx`` in a cycle where valid
and ready are both high. While valid is high and ready low, the sender holds
the beat unchanged, with one exception: entering DOWN withdraws a beat held
on ``phy_tx`` (``phy_tx_valid`` falls although ``phy_tx_ready`` was low), and the
rest of that frame is not sent. ``cell_in_sop`` must be set on beat 0 of every
cell and clear on beats 1 to 7. The link counts the beats of the cell input
and realigns to sop. Outside a cell, a beat with sop clear is taken and
dropped. Inside a cell, a beat with sop set ends the partial cell, which is
dropped, and starts a new cell. Either sets the CELL interrupt bit, and a
dropped beat or partial cell is not counted as a cell. ``cell_out_sop`` is
set on beat 0 of every cell.

15.3 Frames
-----------

Every frame is eight beats. Beat 0 carries the start flag and the frame's
header, beat 1 its credit count and beat 7 its CRC. The data of a data frame
is the cell, beat b of the frame carrying beat b of the cell. Idle and init
frames carry data of zero. The following table gives the sideband of every
beat. Fields that a frame type does not carry, the reserved bits, and the
sidebands of beats 2 to 6 are sent as zero and ignored on receipt.

========= ========= =========== ================================================
Beat      Bits      Field       Meaning
========= ========= =========== ================================================
0         31:30     ``kind``    0 idle, 1 data, 2 init, 3 reserved
0         29:20     ``seq``     Sequence number of a data frame
0         19:10     ``ack``     Data and idle frames: next sequence number that
                                the sender's receiver expects
0         9         ``nak``     Data and idle frames: rewind to ``ack``
0         8         ``epoch``   Sender's handshake epoch, every frame
0         7         ``echo``    Data and idle frames, and init frames with
                                ``seen``: the peer's epoch as the sender holds it
0         6         ``seen``    Init frames: the sender has received a good init
                                frame of the peer since it entered INIT
1         31:22     ``credit``  Sender receiver's cumulative credit count
7         31:0      ``crc``     CRC-32 of the frame
========= ========= =========== ================================================

The CRC is CRC-32 with the polynomial 0x04C11DB7, initial value 0xFFFFFFFF,
no reflection and a final inversion of all 32 bits. It covers all eight beats.
Each beat is the 288-bit word {side, data}, fed from bit 287 down to bit 0,
and beat 7 is fed with its sideband at zero. The ``crc`` field holds the
inverted remainder, with bit 31 the first bit of the remainder register.

A frame starts at a beat with the start flag set. The receiver judges it at
its eighth beat, and it is good when its CRC matches and its ``kind`` is not
3. A frame is bad when any of the following holds:

1. Its CRC does not match (a CRC error).
2. Its ``kind`` is 3 with a matching CRC (a frame error).
3. A beat with the start flag arrives before its eighth beat (a frame error,
   judged at that beat).
4. ``rx_up`` is low in a cycle before its eighth beat (a frame error, judged in
   the first such cycle).

A beat with the start flag always starts a new frame, whatever came before
it. Beats without the start flag that arrive when no frame is open, after the
eighth beat of a frame or after a bad frame, are stray beats. A run of stray
beats is one bad frame (a frame error), judged at its first beat, and nothing
of it is written. The run ends at the next start flag, at a cycle with
``rx_up`` low and on entering DOWN. A beat that arrives with ``rx_up`` low is
ignored. A cycle without a valid beat changes nothing, so a frame may take
more than eight cycles. Entering DOWN closes an open frame without judging
it. Frames are delimited in every state and judged in the state of the cycle
in which they are judged, so a frame whose eighth beat arrives in INIT is
judged there although it began in DOWN.

15.4 Transmitter
----------------

Cells from the core are written beat by beat into the replay buffer, P cells
of eight beats. The cell with sequence number n lives in slot n mod P. The
transmitter keeps the following sequence numbers, all modulo Q and compared
as offsets from ``una``:

=========== =================================================================
Name        Meaning
=========== =================================================================
``una``     Oldest unacknowledged sequence number
``rd``      Next frame to send when no rewind is pending
``nxt``     Next new sequence number
``fill``    Sequence number of the next cell from the core
``sent``    Count of first transmissions, modulo 1,024
``credit``  Last credit count received from the peer
=========== =================================================================

The pointers keep ``una`` <= ``rd`` <= ``nxt`` <= ``fill`` <= ``una`` + P.
``cell_in_ready`` is high only in ACTIVE, while the buffer has a free slot
(``fill`` - ``una`` < P) and the slot at ``fill`` is not the slot of a data
frame being read for transmission, and in the beats of a cell already
started (section 15.7). ``fill`` advances when beat 7 of a cell is taken in
ACTIVE. A cell whose beat 7 is taken in the last cycle of ACTIVE is accepted
and then discarded with the replay buffer.

A frame is chosen in the cycle in which the beat 7 of the previous frame is
read from the replay buffer (or, for an idle or init frame, would be), or in
the first cycle of INIT when no frame is under way. In ACTIVE the transmitter
takes the first of these rules that applies:

1. A rewind is pending and frames are outstanding (``una`` != ``nxt``): the
   frame ``una`` is sent again. This is a replay start, and ``rd`` becomes
   ``una`` + 1.
2. ``rd`` != ``nxt``: the frame ``rd`` is sent again and ``rd`` advances.
3. A cell waits (``fill`` != ``nxt``) and a credit is left (``credit`` !=
   ``sent``): the frame ``nxt`` is sent for the first time, and ``rd``, ``nxt``
   and ``sent`` advance.
4. Otherwise an idle frame is sent.

In INIT every frame is an init frame, and in DOWN no beat is sent
(``phy_tx_valid`` is low). Every field of a frame (``kind``, ``seq``, ``ack``,
``nak``, ``epoch``, ``echo``, ``seen`` and ``credit``) is fixed in the cycle the
frame is chosen, from the transmitter, the receiver and the link state of
that cycle. A frame judged in cycle J counts in the fields of the frames chosen
from cycle J + 1 on. A frame chosen with ``nak`` set clears the receiver's
waiting NAK. A frame under way when the end enters INIT is sent to its end as
chosen.

Acknowledgements, NAKs and credits come from the good frames of the peer
(section 15.6 gives which frames count). An acknowledgement a with
``una`` < a <= ``nxt`` frees the slots before a and sets ``una`` to a (an
advance). If ``rd`` is behind the new ``una`` it is raised to it. Any other
acknowledgement changes nothing. A NAK is
applied after the acknowledgement of its own frame and asks for a rewind to
``una`` when frames remain outstanding. It is ignored when its
acknowledgement does not advance ``una`` and a rewind is pending or a replay
is in progress. A replay is in progress from a replay start until a frame
choice finds ``rd`` = ``nxt`` or an acknowledgement advances; a NAK in the
cycle of that choice is still ignored. A rewind asked for in the cycle of a
frame choice waits for the next choice. A pending rewind is dropped at a frame
choice that finds no frame outstanding.

The replay timer runs only while frames are outstanding. It is loaded with
REPLAY_TIMER cycles when a data frame is sent for the first time with none
outstanding, when an acknowledgement advances with frames still outstanding,
and at a replay start. It stops when no frame is outstanding and otherwise
counts down to zero and holds there. It expires in a cycle in which it is
running and at zero, no rewind is pending and no acknowledgement advances; an
expiry asks for a rewind to ``una``. Without other events the expiry falls T
cycles after the cycle of the load, T being the period. Replay starts since
the last advance are counted in a 9-bit count that holds at 511. When a
replay start takes the count above RETRY_LIMIT the RETRY interrupt bit is set
(once per run of replays) and STATUS.RETRY_OVER is high until the next
advance or INIT. Replays go on.

A replay takes no credit. A first transmission takes one, so a cell sent
always has a slot at the receiver.

15.5 Receiver
-------------

The receive buffer has R + 1 cell slots, used as a ring. Committed cells are
held in ring order from the head, and every arriving frame, whatever its type,
is written into the slot after the last held cell, beat b into beat b of the
slot. Beats after the eighth are not written. Because the peer sends a new
cell only on a credit, at most R cells are held, so the slot written is always
free.

In ACTIVE a good data frame of the current link-up period is checked against
the expected sequence number e (0 after INIT). With d = ``seq`` - e modulo
Q:

=============== ===============================================================
d               Action
=============== ===============================================================
0               Committed. The cell is held, e advances, and the NAK is armed
                again; a NAK not yet sent is withdrawn.
1 to Q/2 - 1    Ahead. Dropped, counted as a sequence error, and a NAK is sent
                if armed.
Q/2 to Q - 1    Behind, a duplicate of a committed frame. Dropped without a
                NAK and counted.
=============== ===============================================================

A bad frame in ACTIVE also sends a NAK if armed. Sending a NAK disarms it, so
one NAK goes out per error until e arrives. The NAK is armed on entering INIT.
The NAK and ``ack`` = e ride on the next data or idle frame that the local
transmitter chooses. Bad frames in INIT and DOWN change nothing but the
counters (in INIT) and the frames received in DOWN are ignored.

Held cells are sent to the core in order on ``cell_out``, beats 0 to 7 of the
slot. A slot is freed when the core takes its beat 7, and the receiver's credit
count then advances by one. The credit count, modulo 1,024, is set to the free
space (R minus the held cells) on entering INIT and advances with every cell
delivered, in every state. The held cells are delivered in every state and
kept over a disable and a loss of ``rx_up``.

15.6 Link States and Handshake
------------------------------

An end is in one of three states.

======== ======================================================================
State    Meaning
======== ======================================================================
DOWN     After reset for HOLDOFF cycles, while CONTROL.ENABLE is 0, and while
         ``rx_up`` has been low for more than LOSS_TIME cycles in a row. No
         beat is sent, received frames are ignored, and the cell input takes
         no new cell.
INIT     Init frames are sent, each with ``seen`` and the receiver's credit
         count. The cell input takes no new cell.
ACTIVE   Cells flow.
======== ======================================================================

DOWN ends in the first cycle in which none of its causes holds, and the end is
in INIT from the next cycle. Every end has a 1-bit epoch, 0 after reset, which
is inverted whenever the end leaves ACTIVE for any reason. It is kept over a
disable, a loss of ``rx_up`` and every stay in INIT. The end also records the
peer epoch. Entering INIT clears ``seen``, the transmitter's pointers, ``sent``
and ``credit`` (all to 0), a pending rewind, the replay in progress, the replay
timer, the retry count and RETRY_OVER, and the receiver's expected number (to
0) and waiting NAK. It arms the NAK and sets the receiver's credit count to the
free space after any delivery of that cycle, which is then not counted again.
The replay buffer is discarded. Epoch, peer epoch and ``seen`` are 0 after
reset.

The following table gives the action on every good frame in INIT and ACTIVE.

======= ============================ ===========================================
State   Good frame                   Action
======= ============================ ===========================================
INIT    init                         Record the peer epoch and take its credit
                                     count, set ``seen``. Enter ACTIVE if the
                                     frame has ``seen`` and echoes the own epoch.
INIT    data or idle echoing the     Record the peer epoch, enter ACTIVE and
        own epoch                    handle the frame as in ACTIVE
INIT    data or idle echoing the     Dropped as stale
        other epoch
ACTIVE  init with an epoch other     The peer restarted. Enter INIT with
        than the recorded one        ``seen`` set, the peer epoch recorded and
                                     the frame's credit count taken.
ACTIVE  init with the recorded       None, a trailing init frame
        epoch
ACTIVE  data or idle with the        Handled: its ``ack``, ``nak`` and ``credit``
        recorded epoch echoing the   go to the transmitter, and a data frame
        own epoch                    is checked as in section 15.5.
ACTIVE  other data or idle           Dropped as stale
======= ============================ ===========================================

In ACTIVE, an end that receives no beat for LOSS_TIME cycles in a row takes
the peer as lost and enters INIT. Bad beats count as received, so an error
burst alone never ends ACTIVE, but beats that arrive with ``rx_up`` low do not.
LOSS_TIME values of 0 act as 1. Leaving ACTIVE for INIT or DOWN is a
link reset: the cells in the replay buffer are discarded and counted, with the
RESET interrupt bit. Any of them may already have been committed by the peer,
so the stream at the peer loses at most that many cells at a link reset, and
keeps its order.

15.7 Reset, Disable and Loss of rx_up
-------------------------------------

A reset clears the whole end: the replay and receive buffers are emptied, the
epoch is 0, the registers take their reset values and the end stays DOWN for
HOLDOFF cycles. The cells that the receive buffer held are lost without being
counted. The hold-off lets the peer see silence for LOSS_TIME, leave ACTIVE,
and let its frames of the old link-up period arrive and be ignored before the
reset end sends again, because the reset end no longer knows its old epoch.
The link therefore needs HOLDOFF of each end to exceed the peer's LOSS_TIME
plus the channel round trip plus the longest stall of the peer's
``phy_tx_ready`` plus 16 cycles. The reset values (4,096 and 1,024) allow a
round trip and stall of up to 3,055 cycles together. The hold-off after a
reset uses the reset value of HOLDOFF unless software writes HOLDOFF during
it, so a link longer than that needs a larger ``HOLDOFF_RESET`` at
integration. HOLDOFF values of 0 act as 1.

A disable by CONTROL.ENABLE and a loss of ``rx_up`` longer than LOSS_TIME
take the end to DOWN, which is a link reset when it leaves ACTIVE, and keep the
held cells of the receive buffer. A loss of ``rx_up`` that ends, and is
followed by a beat, before LOSS_TIME cycles without a beat have passed only
makes the frames under way bad, and retry recovers them. A longer loss ends
ACTIVE by the silence rule of section 15.6 first, and DOWN follows once
``rx_up`` has been low for more than LOSS_TIME cycles.

The cell input stops only at a cell boundary. A cell whose beat 0 was taken
is taken to its beat 7 whatever the state. If the end left ACTIVE after its
beat 0 was taken, the beats taken after that are not written into the replay
buffer, and the cell is discarded when its beat 7 is taken and counted with
the cells discarded by the link reset.

No port takes a transfer in reset: ``cell_in_ready`` and ``phy_tx_valid`` and
``cell_out_valid`` are low. APB accesses follow section 15.10.

15.8 Latency and Round Trip
---------------------------

With zero channel delay (``phy_rx_*`` of one end equal to ``phy_tx_*`` of the
other in the same cycle, with ``phy_rx_valid`` = ``phy_tx_valid`` and
``phy_tx_ready``), both ends ACTIVE, the PHY always ready, credits left and no
replay due, beat 0 of a cell leaves ``cell_out`` of the far end 15 + w cycles
after the cycle in which its beat 7 was taken at ``cell_in``, where w (0 to
7) is the wait for the next frame choice. The stages are:

=========================================================== ==================
Event                                                       Cycle
=========================================================== ==================
Beat 7 of the cell taken at ``cell_in``                     t
Earliest frame choice that can take it                      t + 1
Frame chosen                                                c = t + 1 + w
Beat b on ``phy_tx``                                        c + 3 + b
Beat 7 judged at the far end                                c + 11
Cell held, read of beat 0 addressed                         c + 12
Beat 0 on ``cell_out``                                      c + 14
=========================================================== ==================

A frame's acknowledgement takes effect at its sender's transmitter one cycle
after the frame is judged. With a one-way channel delay of D cycles, a cell
holds its replay slot for at most 2D + 48 cycles after its beat 7 is taken,
and a credit is away from the transmitter for at most 2D + 56 cycles. One cell
per slot in each direction therefore needs 8P >= 2D + 56 and 8R >= 2D + 56,
so P = R = 128 carry full rate up to a channel round trip 2D of 968 cycles.
REPLAY_TIMER must exceed 2D + 40, or a timer expiry replays frames whose
acknowledgement is on its way.

15.9 Meetings of Events
-----------------------

Any of the events below can fall in one cycle. The following table gives the
outcome.

================================================ ==============================================
Events in one cycle                              Outcome
================================================ ==============================================
Acknowledgement and NAK in one frame             The acknowledgement is applied first, then the
                                                 NAK asks for a rewind to the new ``una`` if
                                                 frames remain outstanding.
NAK(``una``) with a rewind pending or a replay   Ignored
in progress
NAK with nothing outstanding after its           No rewind, the timer stops
acknowledgement
Timer expiry and an acknowledgement advance      No expiry, the timer is loaded again or stops
Timer expiry and NAK                             One rewind
Timer expiry or NAK at a frame choice            The frame chosen in that cycle goes out, the
                                                 replay starts at the next choice
Replay start and an acknowledgement advance      The replay starts at the old ``una``, ``rd`` is
                                                 raised to the new ``una``, the timer is
                                                 loaded, the retry count is 1, and no replay
                                                 is in progress afterwards
New cell from the core and a rewind              Independent; the cell goes to the slot at
                                                 ``fill``
Acknowledgement freeing the slot of the frame    The frame is read to its end; the core waits
being read                                       for that slot
Init frame of a restarted peer during a replay   Link reset: INIT, the replay buffer and the
                                                 replay are discarded
Commit and a NAK not yet sent                    The NAK is withdrawn
Commit and the core taking beat 7 of a cell      The held count is unchanged, the credit count
                                                 advances
Entering INIT and the core taking beat 7         The credit count is the free space after the
                                                 delivery
Leaving ACTIVE and beat 7 taken at ``cell_in``   The cell is accepted, then discarded with the
                                                 replay buffer
Register write and the event it configures       The event of that cycle uses the old value
Counter event and a read of that counter         FRAMES_SENT, DATA_SENT, DATA_REPLAYED,
                                                 NAKS_SENT, TIMER_EXPIRIES, CELLS_ACCEPTED and
                                                 CELLS_DISCARDED take the event at the end of
                                                 the next cycle, so a read in the event's cycle
                                                 or the next returns the value before it. The
                                                 other counters take it one cycle later, and
                                                 the event of LINK_RESETS is in the last cycle
                                                 in ACTIVE
================================================ ==============================================

15.10 Registers
---------------

The registers are 32 bits wide at word addresses on a 12-bit APB4 address. An
access completes in its access phase with ``pready`` high and no wait state.
A read returns the register as it is in the access phase of the access.
A read of an unmapped address returns 0, and a write to it or to a read-only
register is ignored; both complete with ``pslverr`` high. ``pstrb`` selects the
bytes written, and ``pprot`` is ignored. ``rst_n`` is synchronized as in
section 10.4. Counting the rising edges at which ``rst_n`` is sampled high
again from 1, the synchronized reset ends after edge 2. An access presented
earlier waits with ``pready`` low, and the first access completes at edge 3 at
the earliest, as any other, with a read returning the reset value.

====== ================ ==== ========= ============================================
Offset Name             Type Reset     Fields
====== ================ ==== ========= ============================================
0x000  CONTROL          RW   0x1       0 ENABLE
0x004  REPLAY_TIMER     RW   2,048     15:0 period in cycles; values below 64 act as
                                       64
0x008  RETRY_LIMIT      RW   8         7:0 replay starts without progress allowed
0x00C  LOSS_TIME        RW   1,024     15:0 cycles
0x010  HOLDOFF          RW   4,096     15:0 cycles DOWN after reset
0x014  STATUS           RO   0x0       1:0 STATE (0 DOWN, 1 INIT, 2 ACTIVE),
                                       2 RX_UP (registered), 3 EPOCH, 4 PEER_EPOCH,
                                       5 SEEN, 6 RETRY_OVER
0x018  INT_STATUS       W1C  0x0       0 UP (entered ACTIVE), 1 RESET (link
                                       reset), 2 RETRY, 3 CELL (sop error)
0x01C  INT_ENABLE       RW   0x0       Same bits as INT_STATUS
0x020  PARAMS           RO             9:0 R, 25:16 P
0x040  Counters         RO   0         Sixteen 32-bit counters, below
====== ================ ==== ========= ============================================

``irq`` is high while any bit of INT_STATUS AND INT_ENABLE is set. An event
in the cycle of a write of 1 to its bit sets the bit again. A write to
REPLAY_TIMER, RETRY_LIMIT, LOSS_TIME or HOLDOFF takes effect at the next load
or comparison. Writing HOLDOFF in the hold-off after reset changes the
hold-off under way.

The counters wrap at 2^32 and are cleared only by reset. Each counts the
events below in INIT and ACTIVE, except CELLS_DISCARDED, CELLS_ACCEPTED and
CELLS_DELIVERED, which count in every state.

====== ==================== ======================================================
Offset Counter              Counts
====== ==================== ======================================================
0x040  FRAMES_SENT          Frames whose beat 7 was taken by the PHY
0x044  FRAMES_RECEIVED      Good frames
0x048  DATA_SENT            Data frames chosen for a first transmission
0x04C  DATA_REPLAYED        Data frames chosen as a replay (rules 1 and 2)
0x050  CRC_ERRORS           Bad frames of rule 1 of section 15.3
0x054  FRAME_ERRORS         Bad frames of rules 2 to 4 and runs of stray beats
0x058  SEQ_ERRORS           Good data frames ahead of the expected number
0x05C  DUPLICATES           Good data frames behind the expected number
0x060  NAKS_SENT            Frames chosen with ``nak`` set
0x064  NAKS_RECEIVED        Good frames handled as in ACTIVE (in ACTIVE, or the
                            frame that takes INIT to ACTIVE) with ``nak`` set,
                            applied or ignored
0x068  TIMER_EXPIRIES       Replay timer expiries
0x06C  LINK_RESETS          Exits from ACTIVE
0x070  CELLS_DISCARDED      Cells discarded from the replay buffer at a link reset
                            and cells discarded at their beat 7 (section 15.7)
0x074  CELLS_ACCEPTED       Cells whose beat 7 was taken and kept for sending
0x078  CELLS_DELIVERED      Cells whose beat 7 the core took at ``cell_out``
0x07C  STALE_FRAMES         Good data and idle frames dropped as stale
====== ==================== ======================================================

In any state, CELLS_ACCEPTED minus the cells sent and acknowledged, minus
CELLS_DISCARDED other than those discarded at beat 7, equals the cells in the
replay buffer.

16. Two Crossbar Planes
=======================

16.1 Operation
--------------

``mps_sched`` and ``mps_top`` take a parameter ``PLANES`` of 1 or 2. With 1,
sections 5 to 12 hold as written. With 2, the scheduler runs two matching
pipelines, plane 0 and plane 1, each with its own searchers, random and greedy
candidates, selector and crossbar, around one weight unit and one fill state.
Every input can then send and every output receive up to two cells per slot.
This section gives the scheduler, the crossbars and the registers at
``PLANES`` = 2. It is not yet built: ``mps_top`` and ``mps_sched`` run with one
plane, and the buffer manager and the egress take one cell per slot. The
cycle formulas below in 4c hold at ``PLANES`` = 2 only.

16.2 Plane time
---------------

Plane 0 keeps the phase and slot counter of section 5.1. Plane 1 runs four
cycles later. Its units leave reset four cycles after the internal reset
ends, in phase 4 of slot 0, and enter reset in the same cycle as plane 0. From
then on its phase is (phase + 4) mod 8 and its slot counter T1 is T in phases 4
to 7 and T - 1 in phases 0 to 3, modulo 2^16. Every step of sections 5.2, 7
and 8 that is timed in a phase or a slot is timed for plane 1 in its own phase
and slot, so its cycle table is that of section 5.2.

Computations are numbered in grant order. Computation k of plane p is
computation c = 2k + p, and its cycle x is cycle 4c + x counted from the
first cycle of slot 0. The following table gives the cycles of computation c.

=========== ================================================ =====================
Cycle       Step                                             Plane 0, plane 1
=========== ================================================ =====================
4c - 1      Snapshot (k, p) loaded at the end                phase 7, phase 3
4c + 2      Grants of computation c - 3 presented            phase 2, phase 6
4c + 6      Grants of computation c - 2 presented, the       phase 6, phase 2
            update that the fill of c reads
4c + 8      Corrections, sums and argmax start               phase 0, phase 4
4c + 9-13   Fill of computation c                            phases 1-5, 5-1
4c + 10     Grants of computation c - 1 presented            phase 2, phase 6
4c + 14     Grants of computation c presented                phase 6, phase 2
4c + 24     Crossbar select with beat 0                      phase 0, phase 4
=========== ================================================ =====================

Grants are therefore presented every four cycles, in the order plane 0 of slot
s, plane 1 of slot s, plane 0 of slot s + 1, and the distance from snapshot to
crossbar select is 24 cycles in each plane.

16.3 Ledger
-----------

The ledger updates at the end of phase 2 and at the end of phase 6. Each
update applies the events of section 6.2 that are presented in its phase:
enqueue, dequeue and flush events, eligible counts, the grants presented in
that phase (plane 1's in phase 2, plane 0's in phase 6) and the credit
returns received since the previous update. The configuration registers,
PLANE_ENABLE among them, are sampled at the update of phase 6 only. The head
age of section 6.3 uses the slot counter T of the slot of the update.

Queue events come on the interfaces of section 12 in phases 2 and 6, each time
with at most one enqueue, one dequeue and one flush per input and the eligible
counts. The eligible counts presented in phase 2 of slot s are formed with
the blocked copy B_(s-1), as those of phase 6. The dequeue event of a grant
presented in some phase of slot g is presented in the same phase of slot g + 1.
The multicast head fields of section 9.1 change at the end of phase 2 and of
phase 6, and a head that leaves by a grant presented in one of these phases is
replaced from the update of that phase. After an update, gif therefore
counts the grants of that update and of the one before, at most 2. The
eligible count e saturates at 7 (3 at ``PLANES`` = 1) and edge (i, j) is
eligible when e(i, j) > gif(i, j).

The credit counter of every output is set to 128 by reset (64 at ``PLANES`` =
1). A unicast grant and every output of a multicast grant take one credit in
the update that applies the grant. Where section 10.2 tests the counter for 64
(``credit_full`` and OUTPUT_DONE), it tests it for its reset value. TX_NO_CREDIT_SLOTS counts in phase 7, as
in section 3.1, after the update of phase 6.

16.4 Snapshots and candidates
-----------------------------

Snapshot (k, p) is loaded at the end of cycle 4c - 1 with the weights of
section 6.3 under the ledger of the update in the cycle before. It therefore
holds every grant up to computation c - 4. Snapshot (0, p) is all zero.
Beside each weight it holds two bits per edge for the fill, under the same
ledger: ``avail_nonzero`` (avail > 0 and e > gif) and ``avail_second``
(avail > 1 and e > gif + 1).

Each plane keeps its own chosen matchings C_p(k), with C_p(-1) = C_p(-2) the
identity. The held candidate of computation (k, p) is C_p(k - 1), its
searchers start from C_p(k - 2), and its greedy candidate is formed from
snapshot (k, p). Plane 0 keeps the seeds of sections 7.2 and 7.4. The seed of
searcher s of plane 1 is formed from SEARCH_SEED XOR (0x9E3779B9 (s + 17) mod
2^32), and that of random stage t of plane 1 from RND_SEED XOR (0x9E3779B9
(t + 17) mod 2^32), by the rules of those sections. The LFSRs of plane 1
advance at the end of every plane 1 slot. A write of CONTROL.SEED_LOAD loads
the seeds of each plane at the end of that plane's slot in which the write
acts (section 7.4). A write in the four cycles in which plane 1 is still in
reset is not seen by plane 1. Random candidate 0 of each plane is the identity.

16.5 Corrected weights
----------------------

Snapshot (k, p) does not hold the grants of computations c - 3 and c - 2,
which are presented before the adder trees of computation c start. Every
candidate of computation c is scored on corrected weights: for every edge
with a unicast grant, as presented, of computation c - 3 or c - 2, the weight
is that of snapshot (k + 1, p), which holds both, and every other edge keeps
its weight in snapshot (k, p). Grants of computations below 0 do not exist.
At ``PLANES`` = 1 computation c - 2 is computation k - 1 of the only plane,
and this is the rule of section 8.2. The argmax and the tie rule of section
8.3 are unchanged. At ``PLANES`` = 2 the observation interface carries a second set of
correction fields (valid, output, weight per input), and the port of each
plane reports the corrected edges of computation c - 3 in the first set and
those of c - 2 in the second. At ``PLANES`` = 1 the second set is absent.

16.6 Fill
---------

The credit counters, the residuals R(i, c), the loaded flags and the held age
flags are shared by the planes. The pointers g(j), a(i), m(j) and p(i) are kept
per plane. Computation c of plane p runs in four steps.

1. **View.** It reads the ledger of the update at the end of cycle 4c + 6,
   which applies the grants of computation c - 2. It takes the edges from
   ``avail_nonzero`` and ``avail_second`` of snapshot (k + 1, p), and the
   credits, the enables and MC_AGE_THRESHOLD from that ledger, the multicast
   heads as presented after that update, the residuals and flags as left by
   computation c - 2, the blocked copy B_k and T the slot counter of slot
   k + 1, for both planes. Plane 1 reads B_k after the top has replaced it
   (section 13.2), so it reads a copy of B_k held from phase 6 of slot k + 1
   through phase 1 of slot k + 2.
2. **Computed grants.** Steps 1 to 8 of section 8.4 run on the view with the
   plane's own pointers and give the computed grants of computation c. The
   pointers of the plane move as section 8.4 states, on the computed grants.
   The shared state is not written in this step.
3. **Issue check.** The computed grants are checked against the grants
   presented by computation c - 1, in this order:

   a. A multicast or release grant of input i is dropped when computation
      c - 1 presented a release grant of input i, or a multicast grant of
      input i with free set, of the same class.
   b. A multicast grant of input i and class d loses every output of the
      multicast grant of input i presented by computation c - 1 when that
      grant is of class d.
   c. A unicast grant on edge (i, j) is dropped when computation c - 1
      presented a unicast grant on (i, j) and ``avail_second`` of (i, j) is 0
      in the view.
   d. An output j that computation c takes, by a unicast grant or as an
      output of a multicast grant, and that computation c - 1 took too, is
      dropped when the credit of j is below 2 in the view. The unicast grant
      is dropped, or j leaves the multicast grant.
   e. A multicast grant left without an output is dropped.

   The grants that remain are the presented grants of computation c, in
   cycle 4c + 14. They enter the ledger (section 16.3), the corrections of
   section 16.5 and the crossbar selects.
4. **State write.** At the end of cycle 4c + 14 the shared state is written,
   starting from the state as left by computation c - 1. Step 1 of section
   8.4 (load of the residuals whose loaded flag is clear, drop of disabled
   outputs, held age flags) runs on that state with the heads and the ledger
   as they are after the update of cycle 4c + 10. Then every presented
   multicast grant removes its outputs from its residual, and a presented
   multicast grant with free set or release grant clears the residual, the
   loaded flag and the held age flag of its class. The free bit of a presented
   multicast grant is set when its residual, after the load and drop of this
   step, holds no output outside the grant. The inputs that are disabled in
   that ledger are cleared as section 8.4 states.

A multicast head can take a grant from each plane of one slot, and a VOQ with
two or more cells a unicast grant from each. Steps c and d keep the presented
grants of computations c - 1 and c within the availability and the credits
of the view of computation c, and steps a and b keep a head from being sent
to one output twice. At ``PLANES`` = 1 computation c - 1 does not exist and
step 3 drops nothing, so the fill is that of section 8.4.

16.7 Plane enable
-----------------

Computation (k, p) runs with plane p disabled when bit p of PLANE_ENABLE is 0
in the configuration sampled at the update of phase 6 of slot k, which both
planes' computation k read. It then presents no grant, moves no pointer and
keeps its held matching: C_p(k) = C_p(k - 1). Its state write (step 4 of
section 16.6) still runs, with no grant, so residuals are loaded, disabled
outputs dropped and disabled inputs cleared while both planes are disabled. Its
searchers, random and greedy candidates and sums still run and its LFSRs
still advance. Grants presented before the change complete as usual. The
crossbar of the plane keeps running with no select valid, and its lanes keep
their stamps (section 16.8). Either plane can be the one left enabled.

16.8 Crossbars and stamps
-------------------------

Each plane has its own ``mps_xbar``, which takes its selects and beats in the
plane's own phases. The parameter ``XBAR_STAGES`` of each plane, 0 to 16, adds
that many register stages, so beat b of a cell granted by computation (k, p)
leaves the plane's crossbar 2 + ``XBAR_STAGES`` cycles after plane phase b of
slot k + 3.

Every output lane of a crossbar carries a 4-bit ``stamp`` and a
``stamp_valid`` bit. ``stamp_valid`` is set in the cycle of beat 0 of every
slot, whether or not the output is selected, and ``stamp`` then holds
(2 (T_p - 3) + p) mod 16, where T_p is the plane's slot counter of the
select. This is the number of the computation whose select the slot carries,
modulo 16, so the stamps of both planes follow the grant order. The lanes
from the buffer managers drive both fields 0.

16.9 Registers and harness ports
--------------------------------

The following register is added to the map of section 3.1.

========== ==================== ====== ============ ===================================================
Offset     Name                 Access Reset        Fields
========== ==================== ====== ============ ===================================================
0x002C     PLANE_ENABLE         RW     0x3          [0] plane 0, [1] plane 1 enabled
========== ==================== ====== ============ ===================================================

At ``PLANES`` = 1 PLANE_ENABLE reads 0x1 and ignores writes.

At ``PLANES`` = 2 the harness ports of section 12 change as follows. The other
ports are shared by the planes.

=================== ========================= ================================================
Port                Interface and modport     Use
=================== ========================= ================================================
``grant[2N]``       ``mps_grant_if.sched``    Grant of plane p to input i at index pN + i
``xsel[2]``         ``mps_xsel_if.sched``     Crossbar selects of each plane
``obs[2]``          ``mps_sched_obs_if``      Observation of each plane
=================== ========================= ================================================
