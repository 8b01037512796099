==========================
Cell Link (mps_link)
==========================

1. Design
=========

1.1 Overview
------------

``mps_link`` is one end of a cell link, by the rules of the Interface
Specification (section 15). The top level registers the receive inputs once,
synchronizes the release of ``rst_n`` and joins four units through interfaces.
The transmitter and the receiver each own one RAM and one CRC instance and run
without stalls of their own. Only ``phy_tx_ready`` and ``cell_out_ready`` hold
their pipelines. The link state unit and the register block hold no RAM.

The following table lists the modules.

===================== ==================================================================
Module                Content
===================== ==================================================================
``mps_link``          Reset synchronizer, boundary registers of ``phy_rx_*`` and
                      ``phy_rx_up``, unit instances
``mps_link_tx``       Cell input, replay buffer, sequence numbers, credits, frame choice,
                      replay timer and retry count, framing and CRC
``mps_link_rx``       Frame delimiting, CRC check, sequence check, NAK, receive buffer
                      ring, credit count, cell output
``mps_link_init``     Link state, hold-off, loss of ``rx_up``, silence, handshake epochs
``mps_link_csr``      APB4 registers, interrupt status, sixteen event counters
``mps_link_crc``      CRC-32 of one 288-bit beat, one XOR tree per remainder bit
===================== ==================================================================

1.2 Interfaces
--------------

The units exchange the signals below. Every event to the register block is a
pulse of one cycle, except the discard count and the level ``retry_over``.

====================== ===================== ===================================================
Interface              Driven by             Content
====================== ===================== ===================================================
``mps_link_state_if``  ``mps_link_init``     State, epoch, peer epoch, ``seen``, and the pulses
                                             ``enter_init`` and ``leave_active``
``mps_link_frame_if``  ``mps_link_rx``       Good frame pulse with its fields, and ``beat``
                                             (a valid beat with ``rx_up`` high)
``mps_link_ack_if``    ``mps_link_rx``       Received acknowledgement, NAK and credit count,
                                             and the values to send; ``nak_sent`` back
``mps_link_cfg_if``    ``mps_link_csr``      Register values
``mps_link_event_if``  tx, rx and init       Counter and interrupt events
====================== ===================== ===================================================

2. Pipelines
============

2.1 Transmitter
---------------

A frame is chosen in the cycle in which beat 7 of the frame before is read from
the replay buffer (or would be, for an idle or init frame), or in the first
cycle of INIT when no frame is under way. The
choice, the acknowledgement and NAK of the receiver, the replay timer and the
pointer updates all resolve in that cycle from registered pointers. The frame
then moves through three registered stages, all held together while the PHY
holds a beat. The following table gives the cycles of one frame chosen in
cycle c.

========= ===================================================================
Cycle     Step
========= ===================================================================
c         Frame chosen, header fields formed, read stage loaded
c + 1     Beat 0 read from the replay buffer (data frames only)
c + 2     Read data and sideband in the data stage, CRC of the beat
c + 3     Beat 0 on ``phy_tx``, beats 1 to 7 in the seven cycles after
========= ===================================================================

The CRC of a beat is formed in the data stage and the remainder of beat 7 is
inverted into its sideband on the way to the output register. A cell from the
core is written beat by beat into the slot at ``fill`` as it arrives, and
``cell_in_ready`` is a register computed from the pointers that the same edge
loads. The input therefore never waits on the choice logic.

2.2 Receiver
------------

The receive inputs are registered once in ``mps_link``. A beat is written into
the receive buffer, in the slot after the last held cell, at the end of the
cycle in which it sits in the boundary register, and its CRC is accumulated at
the same edge. The frame is
judged in the cycle of its eighth beat, where the CRC match, the kind, the
state and the epochs give the good pulse, the commit and the events in that one
cycle. With zero channel delay and a frame chosen in cycle c at the far end,
the cycles are as follows.

========= ===================================================================
Cycle     Step
========= ===================================================================
c + 4     Beat 0 in the boundary register, written into the free slot
c + 11    Beat 7 judged, cell committed, acknowledgement and credit captured
c + 12    Acknowledgement and credit at the far transmitter, beat 0 read
c + 13    Read data registered
c + 14    Beat 0 on ``cell_out``
========= ===================================================================

The cell output has one register stage after the RAM read and a second one on
the port, and the read runs ahead of the port by one beat, so the output keeps
one beat per cycle while the core takes it.

2.3 Link States
---------------

``mps_link_init`` holds the state in a register. The next state is formed in
the cycle of the event that causes it, and the state changes at the following
edge. The pulses ``enter_init``, ``leave_active`` and ``link_up`` are registered
with the state. They mark the first cycle of INIT, the first cycle after ACTIVE
and the first cycle of ACTIVE. The following table gives
the counts that the unit keeps. Each compares with the register value of the
current cycle.

================ ============ =====================================================
Count            Width        Use
================ ============ =====================================================
Hold-off         16 bits      Cycles since the end of reset, stopped at HOLDOFF
Low run          17 bits      Cycles in a row with ``rx_up`` low, saturating
Silent run       17 bits      Cycles in a row without ``beat``, saturating
================ ============ =====================================================

The end is DOWN in the first HOLDOFF cycles after reset and leaves DOWN in the
cycle after the last of them. A run of LOSS_TIME + 1 low cycles of ``rx_up``
sends it to DOWN at the next edge. In ACTIVE, a run of LOSS_TIME cycles without
a beat sends it to INIT. A LOSS_TIME of 0 acts as 1 for the silence. When
``rx_up`` falls in ACTIVE and no beat arrives, the silence is reached one cycle
before the loss, and the end spends one cycle in INIT before DOWN. The link
reset is taken once, at the exit from ACTIVE.

2.4 Registers
-------------

Writes take effect at the edge that ends the access phase. For reads, the
address and the direction are sampled into registers in every cycle, reset
included. APB holds both from the setup phase to the end of the access. In the
access phase ``prdata`` and ``pslverr`` are therefore decoded from registers and no
path runs from ``paddr`` to ``prdata``. A counter read returns the value before
an event of the access cycle. ``pready`` is ``psel`` and ``penable`` gated with
the synchronized reset. An access waits while the end is in reset and
completes in the first cycle after it. ``irq`` is formed from the status and
enable registers without a further register.

3. Storage
==========

Both buffers are ``mps_ram_1r1w`` wrappers of 256-bit words, one word per beat,
addressed by the slot and the beat. The replay buffer is written from
``cell_in`` and read by the frame choice. The receive buffer is written by every
arriving beat and read by the cell output. The following table gives their size
at the default parameters.

================== ============== ============= ===================================
Buffer             Words          Bits          Mapping
================== ============== ============= ===================================
Replay buffer      8P = 1,024     262,144       64 register file macros 64 x 64
Receive buffer     8(R + 1) =     264,192       68 register file macros 64 x 64
                   1,032
================== ============== ============= ===================================

The receive buffer has R + 1 slots. Its depth is not a power of 2,
and its last macro row holds one slot. The sixteen counters hold 512 bits in
flops.

4. Reset
========

``rst_n`` is asserted asynchronously into a two-stage synchronizer, and every
unit resets synchronously from its output. The pointers of both buffers, the
state, the epochs, the registers and the counters have reset values. The RAM
contents, the boundary data registers, the receive CRC accumulator, the data
registers of both pipelines and the sampled APB address have none, because
each is written before it is read. ``cell_in_ready`` and ``phy_tx_valid`` are gated with the synchronized
reset and fall with its assertion. ``cell_out_valid`` is low from the first
edge in reset.

5. Timing
=========

The clock is 425 MHz (2,353 ps). The paths below are expected to be the
longest.

============================================ ==========================================
Path                                         Content
============================================ ==========================================
Replay buffer read data to ``phy_tx_side``   Macro output, data select, CRC tree of
                                             288 bits, inversion, output register
Receive boundary register to the commit      CRC tree of 288 bits, 32-bit compare,
                                             kind and epoch checks, next state and
                                             expected number
Frame choice                                 Compares and differences of the 10-bit
                                             pointers, acknowledgement window, rewind
Discard count to its counter                 10-bit difference, increment, 32-bit add
============================================ ==========================================

The 32-bit counters each take one adder from a register, and the register read
mux is fed only by registers.

6. Assertions
=============

``mps_link_chk`` is bound to ``mps_link``. The following table lists its
assertions.

========================= ==================================================================
Assertion                 Checks
========================= ==================================================================
``a_cell_out_held``       A stalled beat on ``cell_out`` is held unchanged
``a_phy_tx_held``         A stalled beat on ``phy_tx`` is held unchanged, unless the end has
                          entered DOWN
``a_outputs_known``       Control outputs are known outside reset
``a_quiet_in_reset``      From the second cycle of reset, ``cell_in_ready``,
                          ``cell_out_valid`` and ``phy_tx_valid`` are low
``a_ready_in_access``     ``pready`` and ``pslverr`` only in an access phase
``a_error_with_ready``    ``pslverr`` only with ``pready``
``a_no_wait_state``       Every access phase outside reset completes
``a_read_known``          Read data known when a read completes
``a_state_legal``         The state is DOWN, INIT or ACTIVE
``a_down_silent``         No beat is offered to the PHY in DOWN
``a_no_down_to_active``   ACTIVE is entered only from INIT
========================= ==================================================================

The units carry checkers of their own for the pointers, credits and buffers.
The transmitter's checker keeps its own replay-in-progress flag from the
rule of specification section 15.4 and requires every NAK to be ignored
exactly when it does not advance ``una`` and a rewind is pending or a replay
is in progress (``a_nak_ignored``).
