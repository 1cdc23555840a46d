=====================================
Nocera-TSN bridge interface reference
=====================================

Nocera-TSN is an eight-port 25GbE time-sensitive bridge for 5G fronthaul. Every frame is received whole into a 2 MiB shared buffer, classified by one pipeline that accepts a frame a cycle (with stream identification, per-stream filters, gates and flow meters, and frame replication and elimination), queued per egress port and traffic class, and transmitted under strict priority, credit-based shaping and scheduled gates, through the MAC merge sublayer. The block runs on one clock, ``clk`` at 390.625 MHz (2.56 ns), with one synchronous active-low reset ``rst_n``. The 25GMII ports, the host stream port and the management port all run on ``clk``, because the PCS models do their own rate matching.

This reference states what is seen at the ports and registers. The cycle figures in it are exact unless a bound is given, and the reference model in ``dv/model`` predicts the bridge from them.

Builds
======

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - ``NUM_PORTS``
     - 8
     - 4 or 8
     - network ports; the buffer has ``NUM_PORTS / 2`` banks
   * - ``STREAM_TABLE_SIZE``
     - 4,096
     - 1,024, 2,048, 4,096 or 8,192
     - stream identification entries
   * - ``METER_COUNT``
     - 1,024
     - 256 to 4,096
     - flow meters
   * - ``FRER_HISTORY``
     - 32
     - 2 to 32
     - recovery history length
   * - ``GCL_DEPTH``
     - 64
     - 16 to 256
     - entries of each gate control list

A value outside its range stops elaboration. Three builds are linted, tested and elaborated: the default, the minimum build (4, 1,024, 256, 2, 16) and the maximum build (8, 8,192, 4,096, 32, 256).

Top-level ports
===============

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock, 390.625 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``gmii_rxd[p]``
     - in
     - 64 per port
     - 25GMII receive data, lane 0 in bits 7:0
   * - ``gmii_rxc[p]``
     - in
     - 8 per port
     - 25GMII receive control, bit k for lane k
   * - ``gmii_txd[p]``
     - out
     - 64 per port
     - 25GMII transmit data
   * - ``gmii_txc[p]``
     - out
     - 8 per port
     - 25GMII transmit control
   * - ``s_axis_*``
     - in, ``tready`` out
     - 64-bit ``tdata``, 8-bit ``tkeep``, ``tlast``, ``tvalid``, ``tready``
     - host frames into the bridge
   * - ``m_axis_*``
     - out, ``tready`` in
     - as ``s_axis_*``
     - frames to the host
   * - ``s_axil_*``
     - in, except ``awready``, ``wready``, ``bvalid``, ``bresp``, ``arready``, ``rvalid``, ``rdata`` and ``rresp``, which are out
     - 16-bit address, 32-bit data
     - AXI4-Lite management subordinate with ``awprot``, ``arprot`` and ``wstrb``
   * - ``irq``
     - out
     - 1
     - interrupt, active high, level

Ports are numbered 0 to ``NUM_PORTS - 1``. The host is internal port 8 in every build, so a port mask has nine bits and bit 8 is the host. In the four-port build bits 4 to 7 of every mask are zero.

Reset and initialization
========================

``rst_n`` is registered at the pin and once more in front of every unit, so all units enter and leave reset together, two cycles after ``rst_n`` falls and two cycles after it rises.

.. list-table::
   :header-rows: 1

   * - Edge of ``rst_n``
     - Cycle n
     - Units
   * - falls
     - first cycle with ``rst_n`` low
     - run in cycles n and n + 1, in reset from cycle n + 2
   * - rises
     - first cycle with ``rst_n`` high
     - in reset in cycles n and n + 1, running from cycle n + 2

One cycle of ``rst_n`` low is a complete reset. The first cycle after reset is cycle n + 2 of the rising edge, and every figure in this reference that counts from reset counts from that cycle. In the two cycles after ``rst_n`` falls the ports work as before, and what they accept is lost with the reset.

While the units are in reset every control register takes its reset value, every 25GMII transmit lane carries idle (``0x07`` with its control bit set) from the cycle after the units enter reset until the first cycle after reset, ``s_axis_tready`` and ``m_axis_tvalid`` are low and the management port accepts nothing. No port accepts a transfer from the cycle in which the units enter reset until the first cycle after reset.

After reset, the block clears the RAMs whose contents matter (table valid bits, multicast read counts, counters, free lists). The tables, the multicast read counts and the counter families are cleared one row of every register file tile a cycle, so each of those clears takes 128 cycles at any depth (129 for the VLAN table, which then writes VID 1). The recovery and sequence generation functions, the port counters and the gate lists are cleared one entry a cycle. Initialization ends when the longest clear ends. ``STATUS.INIT_DONE`` is set at that point, which is at most ``INIT_CYCLES`` cycles after the first cycle after reset.

.. list-table::
   :header-rows: 1

   * - Build
     - Longest clear
     - ``INIT_CYCLES``
   * - eight ports, 4,096 streams (default)
     - 512 recovery and sequence generation functions
     - 528
   * - four ports, 1,024 streams
     - 512 recovery and sequence generation functions
     - 528
   * - eight ports, 8,192 streams
     - 512 recovery and sequence generation functions
     - 528

The top-level tests read ``INIT_DONE`` set 512 to 517 cycles after reset in the default build (``make test-top_reset``, ``test-top_latency``, ``test-top_egress_reset``, ``test-top_reset_multicast`` and ``test-top_stats``), 513 in the four-port build (``make test-top_min_regression``) and 515 in the build of 8,192 streams (``make test-top_max_regression``), so each figure leaves a margin of at least 11 cycles.

Until initialization ends, 25GMII receive ignores the line up to the first start character that follows the end of initialization, ``s_axis_tready`` stays low, and table commands wait. The management port accepts register transfers from the first cycle after reset ends, and reads of counters return zero during initialization.

Clock and time
==============

The PTP time is 48 bits of seconds and 32 bits of nanoseconds, plus a 32-bit fraction of a nanosecond that is not visible in timestamps. In the first cycle after reset the time is zero. Each later cycle adds the increment ``TIME_INC_NS + TIME_INC_FRAC / 2^32`` nanoseconds; its reset value is 2.56 ns (``TIME_INC_NS`` 2, ``TIME_INC_FRAC`` ``0x8F5C28F6``). The nanoseconds wrap at 10^9 into the seconds. Every timestamp is the time of the cycle named with it. A set loads seconds and nanoseconds and clears the fraction; an adjustment adds a signed nanosecond offset. Both take effect in the second cycle after the write of ``TIME_CMD``, atomically. A new increment is used from the third cycle after its write. ``TIME_SET_NS`` must be below 10^9 and the magnitude of ``TIME_ADJUST_NS`` below 10^9; other values give an undefined time.

Elapsed count
-------------

Residence times are measured on a second count, the elapsed count, which runs at the same trimmed rate as the time but is never loaded by a set and never moved by an adjustment. A time change while a frame waits in the bridge therefore does not change the residence time given to that frame. The count is not visible in any register. It is kept as 32 bits of nanoseconds and a 32-bit fraction, and it is carried with a frame as the nanoseconds and the upper 16 bits of the fraction. The nanoseconds wrap at 2^32 (about 4.3 s), so a difference of two counts is taken modulo 2^32 and is exact for any residence below that.

The count is defined by two values of each cycle c. ``E(c)`` is the count of cycle c, and ``A(c)`` is the count of cycle c + 4, which the transmit path reads four cycles ahead of the start character. With ``INC(c)`` the increment that the time adds in the step from cycle c to c + 1 (``TIME_INC_NS + TIME_INC_FRAC / 2^32``, including a step that a set or an adjustment replaces):

.. list-table::
   :header-rows: 1

   * - Value
     - Rule
   * - ``A(0)``, the first cycle after reset
     - four reset increments, 10 ns and the fraction ``0x3D70A3D8``
   * - ``A(c + 1)``
     - ``A(c) + INC(c)``, modulo 2^32 ns
   * - ``E(c)``, c of 4 or more
     - ``A(c - 4)``
   * - ``E(c)``, c below 4
     - c reset increments, so ``E(0)`` is zero

``A`` therefore takes a new increment in the same step as the time, in the third cycle after the write of ``TIME_INC_NS`` or ``TIME_INC_FRAC``, and ``E`` takes it four cycles later. Sets and adjustments change neither.

The ingress elapsed stamp of a frame received on port p is ``E(t)`` of the cycle t in which its start character is on ``gmii_rxd``, plus ``RX_TS_OFFSET`` of port p added to the nanoseconds modulo 2^32 (the fraction is unchanged). It is the cycle of the ingress timestamp. A host frame carries ``E`` of the cycle in which its first word after the prefix is accepted, without an offset.

For example, a one-step Sync whose start character is received when the time is 1,000,000 ns, and whose start character leaves 2,000 ns of elapsed count later, has elapsed counts 2,000 ns apart at its two start characters (ignoring the port offsets and the 2.56 ns steps of the count). An adjustment of -500 ns while it is queued moves the time of its egress start by -500 ns, but the counts stay 2,000 ns apart, so its residence is 2,000 ns and not 1,500 ns.

25GMII receive
==============

Receive follows the reconciliation sublayer with the 25GMII character set. A frame begins with the start character (``0xFB``, control) in lane 0 or lane 4, followed by six preamble bytes ``0x55`` and the SFD ``0xD5``, and ends with the terminate character (``0xFD``, control) in any lane. Frames may follow each other with a gap of five bytes or more. The FCS is checked over destination address to the end of the payload and stripped, so the bridge stores the frame without its FCS. The frame length in this reference counts destination address to FCS.

A frame is discarded and counted once, by the first rule that applies in this order:

.. list-table::
   :header-rows: 1

   * - Order
     - Condition
     - Counter
   * - 1
     - a preamble byte is not ``0x55`` or the SFD is not ``0xD5``
     - ``RX_PREAMBLE``
   * - 2
     - an error character (``0xFE``) or any other control character before the terminate, or a start without a terminate (that start does not begin a frame)
     - ``RX_CODE_ERR``
   * - 3
     - length over the port's ``MAX_FRAME``
     - ``RX_OVERSIZE``
   * - 4
     - length under 64 bytes
     - ``RX_RUNT``
   * - 5
     - FCS mismatch
     - ``RX_FCS_ERR``

A frame under 64 bytes is discarded inside its receive channel, whatever else is wrong with it, and never reaches the classification pipeline or the buffer; it is counted by the first rule of the table that applies. Every other frame, good or bad, is passed to the pipeline, which drops the bad ones, so a channel's frames are decided in order. A good frame is counted in ``RX_FRAMES`` and ``RX_BYTES`` (destination address to FCS). A frame that is oversize stops being stored and checked when it passes ``MAX_FRAME``, so a later error character in it is not seen. A port with ``PORT_CTRL.RX_ENABLE`` clear receives nothing and counts nothing.

The ingress timestamp of a frame is the time of the cycle in which its start character is on ``gmii_rxd``, plus ``RX_TS_OFFSET``.

Link fault signalling follows the reconciliation sublayer. Receiving the local fault ordered set (``0x9C`` control in lane 0 or 4, then ``0x00 0x00 0x01``) makes transmit send remote fault ordered sets in place of idle and frames. Receiving remote fault makes transmit send idle in place of frames. The state follows the last fault ordered set received and ends 128 cycles after it. A frame already on the line when a fault begins is sent to its end, and no frame starts while the fault lasts. While either is present, frames reaching the head of the port's queues are discarded and counted in ``DROP_LINK``, and ``PORT_STATUS`` bit 0 is set.

25GMII transmit
===============

Transmit sends the start character in lane 0 or lane 4, six preamble bytes and the SFD, the frame after editing, padding to 60 bytes where an edit made it shorter, the FCS and the terminate character. The idle gap uses a deficit idle count, so every gap, counted from the terminate character to the start character, is between 9 and 15 bytes and the average over any run of frames is exactly 12 bytes. Transmit therefore keeps up with a receiver at full rate for every frame length. The egress timestamp is the time of the cycle in which the start character is on ``gmii_txd``, plus ``TX_TS_OFFSET``.

A frame whose data is not ready in time (an underrun) is ended with an error character in place of the rest of its data and its FCS, counted in ``TX_UNDERRUN``, and not counted in ``TX_FRAMES``. The specification requires that an underrun never occurs while the buffer manager meets its bank budgets. ``TX_FRAMES`` and ``TX_BYTES`` count the frames sent whole, with their transmitted length. A port with ``PORT_CTRL.TX_ENABLE`` clear sends idle and leaves its queues to fill; frames are then dropped by admission.

Host port
=========

The host is internal port 8. Frames cross the two AXI4-Stream ports with a prefix header of two 64-bit words ahead of the frame, and without FCS. Byte k of a word is ``tdata[8k+7:8k]``. ``tkeep`` is all ones except on the last word of a frame, where it is contiguous from byte 0.

.. list-table:: Prefix toward the host (``m_axis``)
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 3:0
     - ingress port
   * - 0
     - 11:8
     - reason: 0 forwarded, 1 PTP trap, 2 link-local trap, 3 table entry toward the host
   * - 0
     - 31:16
     - frame length in bytes, without FCS
   * - 0
     - 63:32
     - ingress timestamp, nanoseconds
   * - 1
     - 47:0
     - ingress timestamp, seconds
   * - others
     -
     - zero

.. list-table:: Prefix from the host (``s_axis``)
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 8:0
     - directed port mask; zero forwards the frame by the tables
   * - 0
     - 16
     - request an egress timestamp
   * - 0
     - 31:24
     - timestamp tag
   * - 0
     - 35:32
     - bit 35 set selects the traffic class in bits 34:32
   * - others
     -
     - ignored

A host frame is 60 to ``MAX_FRAME - 4`` bytes of port 8 after its prefix. A shorter one, or a transfer whose ``tlast`` comes within the prefix, is discarded and counted in ``RX_RUNT`` of port 8, and a longer one in ``RX_OVERSIZE``. With a ``MAX_FRAME`` below 64 a frame that is both short and long counts as oversize, as on the network ports, while a transfer that ends within its prefix is always a runt. The ingress timestamp of a host frame is the time of the cycle in which its first word after the prefix is accepted. A frame with a directed mask goes to those ports, limited to the ports that exist, without VLAN rules, learning or table lookup, and leaves every port as the host wrote it. Its class is the one in the prefix or, without it, the class of its priority. A frame without a directed mask is forwarded as though received on port 8, and the class bits of its prefix are ignored.

``s_axis_tready`` is low while the host channel cannot take a word, and during reset and initialization. The host's egress queues hold frames while ``m_axis_tready`` is low; only the admission thresholds drop frames toward the host. An egress timestamp request is answered, when the frame starts on each port it leaves, by an entry in the transmit timestamp FIFO (``TXTS_*`` registers) holding the tag, the port and the egress timestamp.

Ingress processing
==================

Each port has two receive channels, express and preemptable, and the host has one. Channel ``2p`` is the express channel of port ``p``, channel ``2p + 1`` its preemptable channel, and channel ``2 * NUM_PORTS`` the host. A preemptable frame arrives on the preemptable channel only while the port's MAC merge sublayer is enabled (see MAC merge sublayer); otherwise every frame of a port arrives on its express channel.

The end of a frame of 64 bytes or more makes one request to the classification pipeline exactly five cycles (``RX_REQ_LATENCY``) after the cycle that holds its terminate character; the host channel makes its request five cycles after the cycle in which ``tlast`` is accepted. A frame that passes ``MAX_FRAME`` makes its request five cycles after the cycle that holds its first byte past ``MAX_FRAME``, and not at its terminate. A channel queues up to three requests, two in the four-port build. This is enough because every request is picked no later than 26 cycles after it is made, 16 cycles in the four-port build, when every port's line keeps the receive gap of five bytes. A frame dropped in reassembly makes its request when the drop is seen, at the SMD that drops it or at the link fault, so a port's requests can come 1 cycle apart or in the same cycle. A port still makes at most ceil(n / 10) + 1 requests in any n consecutive cycles. The requests of an express channel and of the host are at least 10 cycles apart, and any two, three and four consecutive requests of a preemptable channel span at least 8, 18 and 28 cycles. The pipeline takes one request a cycle and picks by these rules, in order:

1. a request that has waited 16 cycles or more (``ARB_AGE_LIMIT``), oldest first;
2. a request of an express channel, oldest first;
3. a request of a preemptable channel or the host, oldest first.

Age is counted from the cycle the request was made, and ties go to the lower channel number. The request's verdict and its enqueue on every destination take effect exactly 16 cycles (``PIPE_LATENCY``) after the cycle in which it was picked, and frames are enqueued in the order picked. Cycles with no request are maintenance slots, in which table commands and aging run.

Forwarding
==========

VLAN classification
-------------------

A frame is tagged when its first ethertype after the source address is ``0x8100``. Its VID and priority come from that tag. A frame with VID 0 in the tag (priority-tagged) or without a tag takes the port's ``PVID``; an untagged frame takes the port's ``DEFAULT_PCP``. An S-tag (``0x88A8``) is not a VLAN tag for forwarding, so an S-tagged frame is untagged here. A port's ``ACCEPT_TYPES`` admits all frames (0), only tagged frames with a non-zero VID (1) or only untagged and priority-tagged frames (2). With ``INGRESS_FILTER`` set, a frame whose VID does not have the ingress port as a member is dropped. Both drops count in ``DROP_VLAN`` of the ingress port.

The VLAN table holds, for each of the 4,096 VIDs, a member mask and an untagged mask of nine bits. After initialization VID 1 has every network port as a member and untagged, and every other VID is empty.

Decision
--------

The decision applies these rules in order; the first that decides the frame ends it:

1. a receive error drops the frame (counted by its receive counter);
2. a frame refused by the acceptable frame types or ingress filtering is dropped (``DROP_VLAN``);
3. a frame from the host with a directed mask goes to that mask;
4. a frame whose destination address is ``01-80-C2-00-00-00`` to ``01-80-C2-00-00-0F`` goes to the host when the ingress port's ``TRAP_LINK_LOCAL`` is set, and is dropped otherwise (``DROP_NO_DEST``);
5. a PTP frame (ethertype ``0x88F7``, or UDP destination port 319 or 320 over IPv4 or IPv6) goes to the host when the ingress port's ``TRAP_PTP`` is set;
6. a destination address found in the MAC table for the frame's VID goes to the entry's port mask;
7. any other frame is flooded.

A frame dropped by rule 1 or 2 changes no table state, so it learns nothing. A frame with a receive error is dropped by rule 1 even when it also found no buffer, and is counted only by its receive counter; a frame that found no buffer is dropped by rule 1 as well and counted in ``DROP_NO_BUFFER``. Rules 6 and 7 then remove the ingress port and every port that is not a member of the VID. A frame left with no destination is dropped (``DROP_NO_DEST``). Trapped frames count in ``HOST_TRAP`` of the ingress port.

MAC table
---------

The MAC table holds 8,192 entries in 2,048 sets of four ways. Each entry holds a MAC address, a VID, a port mask, a static flag and a hit flag. The set of a key is the exclusive-or of the 11-bit slices of the 60-bit key ``{VID, MAC}``, taken from bit 0 upward (the last slice has five bits).

Learning: a frame from a network port that reaches rule 6 or 7 learns its source address in its VID when learning is enabled on the port and globally, the source address is not a multicast address, and the stream filter and gate do not drop the frame. A dynamic entry that holds the key with another port moves to the ingress port; a hit sets the entry's hit flag. A key that is missing takes the lowest free way of its set; when the set is full nothing is learned. Static entries are never learned over or aged. A learn sets the entry's hit flag. When a learn is written, and when it is skipped so that a key is never held twice, is stated in the section "MAC table learning" of the stream filters and gates; a later frame learns a skipped source.

Aging: every ``AGING_PERIOD`` units of 256 cycles, a sweep visits every set. It removes each dynamic entry whose hit flag is clear and clears the hit flag of the others, so an entry last hit at time t is removed between one and two periods after t. A period of zero stops aging.

Egress tagging and class
------------------------

A frame leaves a port tagged when the port is not in the VID's untagged mask, and untagged otherwise. A tag that is sent carries ``0x8100``, the frame's priority, its DEI (zero for a frame that arrived untagged) and its VID. A tag is inserted after the source address, or removed, as needed. Frames from the host with a directed mask leave unchanged, and frames toward the host are passed to it as they were received.

The traffic class at egress port q is ``PCP_CLASS[q]`` applied to the frame's priority. Class 7 is served first. Frames of one class from one ingress port to one egress port leave in the order received.

.. include:: interface/stream_id.rst

.. include:: interface/filter_gate.rst

.. include:: interface/meter.rst

.. include:: interface/frer.rst

Buffer admission
================

The buffer holds 65,536 cells of 32 bytes in ``NUM_BANKS = NUM_PORTS / 2`` banks of ``BANK_CELLS = 65,536 / NUM_BANKS`` cells. A frame takes ``n = ceil(length / 32)`` cells, the length being the stored length without FCS. Cell k of a frame whose first cell is in bank b0 is placed in bank ``(b0 + k) mod NUM_BANKS``, so the frame holds ``n_b = floor(n / NUM_BANKS)`` cells of bank b, plus one more in the ``n mod NUM_BANKS`` banks from b0 on.

A frame is admitted to each destination separately, when its admission request is answered. A copy of the frame for port q and class c is admitted when port q has a free descriptor (2,048 a port), every bank b holds ``bank[b] + n_b <= BANK_CELLS - HEADROOM_CELLS / NUM_BANKS`` (the quotient rounded down), the pool holds ``pool + n <= 65,536 - HEADROOM_CELLS``, and either

* the class queue with the copy stays within ``CLASS_MIN_CELLS``, or
* the class queue stays within ``CLASS_MAX_CELLS``, the port's queues within ``PORT_MAX_CELLS``, and the pool within ``POOL_CELLS``.

The class and port counts hold the cells of every copy queued there and fall when that port's reader has read or discarded the copy. The pool holds the cells of every enqueued frame once, whatever its number of copies, and falls as each cell is freed. ``bank[b]`` holds the cells of bank b in the pool and falls as each of them is freed, so the pool is the sum of the bank counts. The pool check is implied by the bank checks when ``HEADROOM_CELLS`` is a multiple of ``NUM_BANKS``, and is otherwise stricter by fewer than ``NUM_BANKS`` cells. A copy that is refused counts in ``DROP_ADMISSION`` of the ingress port, once a frame. A frame with no admitted copy is dropped.

A frame that finds no free cell while it is received, or whose channel cannot hold more pending cells, is dropped and counted in ``DROP_NO_BUFFER``. ``HEADROOM_CELLS`` keeps cells of every bank for frames being received or awaiting their verdict. No frame finds a bank without a free cell while ``HEADROOM_CELLS`` is at least the minimum below, whatever the traffic. Below it a bank can run out while frames are received, and a frame that meets an empty bank is dropped and counted in ``DROP_NO_BUFFER``.

.. list-table::
   :header-rows: 1

   * - Build
     - ``NUM_BANKS``
     - ``BANK_CELLS``
     - Bank limit at reset
     - Minimum ``HEADROOM_CELLS``
   * - eight ports
     - 4
     - 16,384
     - 15,360
     - 3,808
   * - four ports
     - 2
     - 32,768
     - 30,720
     - 1,476

Egress scheduling
=================

Each port has eight class queues. Frames are picked for each MAC of the port on its own: for the express and the preemptable MAC of a network port (see MAC merge sublayer), or for the one MAC of the host. A MAC picks its next frame from the highest eligible class with a frame waiting (see Egress scheduler) once the frame ahead of it on that MAC has started and the buffer has granted its last read, and, when that frame is longer than four 32-byte cells as stored, once at most four of its cells are left to send, the one being sent included. A frame has started in the cycle in which the MAC takes its ``sop`` beat, which is exactly 4 cycles before its start character on ``gmii_txd``, so the pick can be made in that cycle. A frame enqueued in cycle t takes part in the picks from cycle t + 1.

The order of the frames of one MAC of a network port follows from this rule. Let a frame H be enqueued in cycle t, with its class eligible from then on. A frame L of a lower class of the same MAC starts ahead of H only when the frame before L on that MAC had its start character on ``gmii_txd`` no later than cycle t + 4. At most two frames of lower classes that start after cycle t therefore pass H, and the second of them only when the first started by cycle t + 4. One exception applies: a frame of at most 128 bytes as stored whose stream entry has the port in its strip mask and not in its insert mask, whether or not it carries an R-TAG (see Frame replication and elimination), counts as started when it is offered to its MAC, which can be earlier than its start, so the frame behind it can be picked before it starts.

A frame enqueued on a port that holds no other frame and has sent nothing in the 16 cycles before starts on ``gmii_txd`` at most 15 cycles after its enqueue, whatever the other ports send. A port with ``TX_ENABLE`` clear holds its queues even during a link fault.

.. include:: interface/sched.rst

.. include:: interface/mac_merge.rst

.. include:: interface/tc.rst

Latency
=======

An express 64-byte frame whose last byte arrives at cycle t on an idle path starts on its egress ``gmii_txd`` no later than cycle t + 48. The budget is: terminate 1, receive 5, arbitration wait up to 7, pipeline 16, bank read wait up to 1 and egress 12, or 13 for a frame whose R-TAG is stripped, so at most 43 cycles. An idle path includes an egress port that holds no other frame and has sent nothing in the 16 cycles before the enqueue. The first reads of such a frame rank ahead of every other bank read except those of an earlier such frame, so the bank read wait holds whatever the other ports send.

Registers
=========

Registers are 32 bits wide at 32-bit aligned byte addresses, and the two low address bits are ignored. Writes to read-only registers and to reserved bits are ignored, reserved bits read as zero, and an address outside the map returns ``SLVERR`` on both channels. ``wstrb`` is honoured per byte. A field is stored as written, so software must keep to the ranges given here. A status bit that is set by its source in the cycle software clears it stays set. A write takes place in the cycle after the one in which the management port has taken both its address and its data, and every cycle figure counted from a write in this reference counts from that cycle. Access types: RW read-write, RO read-only, W1C write one to clear, WO write-only (reads zero), RC read with side effect.

Global registers
----------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x0000``
     - ``ID``
     - RO
     - ``0x4E540001``
     - block identifier and version
   * - ``0x0004``
     - ``BUILD``
     - RO
     - build
     - 3:0 ports, 7:4 banks, 11:8 log2 stream table size, 15:12 log2 meter count rounded up, 21:16 recovery history, 31:24 log2 gate list depth rounded up
   * - ``0x0008``
     - ``STATUS``
     - RO
     - 0
     - 0 ``INIT_DONE``
   * - ``0x000C``
     - ``SCRATCH``
     - RW
     - 0
     - 31:0 free for software
   * - ``0x0010``
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 transmit timestamp captured, 1 timestamp FIFO overflow, 2 table command done, 3 link fault changed, 4 initialization done, 5 stream gate swap, 6 stream gate list error, 7 egress gate swap, 8 egress gate list error, 9 FRER latent error, 10 MAC merge verify status changed, 11 stream table add to the stash or full
   * - ``0x0014``
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable a status bit; ``irq`` is the OR of enabled status bits
   * - ``0x0018``
     - ``FDB_CTRL``
     - RW
     - ``0x3``
     - 0 learning enable, 1 aging enable
   * - ``0x001C``
     - ``AGING_PERIOD``
     - RW
     - ``0x1B48EB58``
     - 31:0 period in units of 256 cycles (300 s at reset)
   * - ``0x0020``
     - ``POOL_CELLS``
     - RW
     - 61,440
     - 16:0 shared pool size in cells
   * - ``0x0024``
     - ``HEADROOM_CELLS``
     - RW
     - 4,096
     - 16:0 cells kept for frames being received, split evenly over the banks

Time registers
--------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x0100``
     - ``TIME_INC_NS``
     - RW
     - 2
     - 7:0 whole nanoseconds a cycle
   * - ``0x0104``
     - ``TIME_INC_FRAC``
     - RW
     - ``0x8F5C28F6``
     - 31:0 fraction of a nanosecond a cycle
   * - ``0x0108``
     - ``TIME_SET_NS``
     - RW
     - 0
     - 29:0 nanoseconds to load
   * - ``0x010C``
     - ``TIME_SET_SEC_LO``
     - RW
     - 0
     - 31:0 seconds to load, low word
   * - ``0x0110``
     - ``TIME_SET_SEC_HI``
     - RW
     - 0
     - 15:0 seconds to load, high bits
   * - ``0x0114``
     - ``TIME_ADJUST_NS``
     - RW
     - 0
     - 31:0 signed offset in nanoseconds, magnitude under 10^9
   * - ``0x0118``
     - ``TIME_CMD``
     - WO
     - 0
     - 0 set, 1 adjust; with both set the set is applied and then the adjustment
   * - ``0x0120``
     - ``TIME_NS``
     - RC
     - 0
     - 31:0 nanoseconds; the read latches the seconds
   * - ``0x0124``
     - ``TIME_SEC_LO``
     - RO
     - 0
     - seconds latched by the last ``TIME_NS`` read, low word
   * - ``0x0128``
     - ``TIME_SEC_HI``
     - RO
     - 0
     - 15:0 latched seconds, high bits

Transmit timestamp FIFO
-----------------------

The FIFO holds 16 entries. Entries that arrive in one cycle are stored in ascending port order; an entry that finds the FIFO full is lost and sets ``IRQ_STATUS`` bit 1, and a pop in the same cycle does not make room for it. ``TXTS_INFO`` reads zero when the FIFO is empty.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - ``0x0180``
     - ``TXTS_INFO``
     - RC
     - 31 valid, 11:8 port, 7:0 tag; a read with valid set pops the entry into the three registers below
   * - ``0x0184``
     - ``TXTS_NS``
     - RO
     - nanoseconds of the popped entry
   * - ``0x0188``
     - ``TXTS_SEC_LO``
     - RO
     - seconds, low word
   * - ``0x018C``
     - ``TXTS_SEC_HI``
     - RO
     - 15:0 seconds, high bits

Table commands
--------------

Tables are read and written through a command register. Software writes the data and index registers, then ``TBL_CMD`` with bit 31 set. The command runs in maintenance slots once the bridge is initialized and earlier commands are done; commands run one at a time and in order. The command starts in the first maintenance slot after the cycle in which its ``TBL_CMD`` write takes place (during initialization, the first after initialization ends). ``TBL_STATUS`` and ``IRQ_STATUS`` bit 2 show its answer from the cycle after it answers, and ``irq`` rises in that cycle when the bit is enabled. A write of ``TBL_CMD`` while a command is busy is ignored. ``TBL_STATUS`` shows busy until the command ends, then its status and result index, and ``TBL_DATA*`` then hold the result.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - ``0x0200``
     - ``TBL_CMD``
     - RW
     - 3:0 table, 6:4 operation, 31 start (reads as busy)
   * - ``0x0204``
     - ``TBL_INDEX``
     - RW
     - 15:0 entry index
   * - ``0x0208``
     - ``TBL_STATUS``
     - RO
     - 0 busy, 2:1 status (0 done, 1 not found, 2 table full, 3 bad argument), 31:16 result index
   * - ``0x0220`` to ``0x023C``
     - ``TBL_DATA0`` to ``TBL_DATA7``
     - RW
     - command data, then result data

.. list-table:: Tables and operations
   :header-rows: 1

   * - Table
     - Operation
     - Meaning
   * - 0 MAC table
     - 0 read
     - read the entry at index ``set * 4 + way``
   * - 0 MAC table
     - 2 add
     - insert or update the entry with the key in the data; the result index is where it went; status 2 when the set is full
   * - 0 MAC table
     - 3 delete
     - remove the entry with the key; status 1 when it is absent
   * - 0 MAC table
     - 4 lookup
     - find the key; data and index of the entry, or status 1
   * - 0 MAC table
     - 5 flush
     - remove every dynamic entry, or only those whose port mask is the single port in ``TBL_INDEX`` when ``TBL_DATA2`` bit 31 is set (status 3 when that port is above 8)
   * - 1 VLAN table
     - 0 read, 1 write
     - the entry of VID ``TBL_INDEX``

.. list-table:: Entry data
   :header-rows: 1

   * - Table
     - Word
     - Fields
   * - MAC table
     - ``TBL_DATA0``
     - MAC address bits 31:0; bits 47:40 are the first octet on the wire
   * - MAC table
     - ``TBL_DATA1``
     - 15:0 MAC address bits 47:32, 27:16 VID
   * - MAC table
     - ``TBL_DATA2``
     - 8:0 port mask, 16 static, 17 valid (read and lookup), 18 hit (an add writes it)
   * - VLAN table
     - ``TBL_DATA0``
     - 8:0 member mask, 24:16 untagged mask

Table numbers 9 to 15, operations that the tables above do not list, a MAC table read index of 8,192 or more and a VLAN table index of 4,096 or more answer status 3 and change nothing.

A frame and a command that meet on one MAC table entry are ordered by their pipeline slot: a frame picked before the command's slot sees the old entry, and one picked after sees the new one. A learn that meets a software add or delete of the same set in flight is skipped. Aging never removes an entry that software added as static.

Port registers
--------------

Port p (0 to 7, and 8 for the host) has its registers at ``0x1000 + 0x100 * p``. In the four-port build the registers of ports 4 to 7 read as zero and ignore writes.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x00``
     - ``PORT_CTRL``
     - RW
     - ``0x207``, and ``0x007`` for port 8
     - 0 ``RX_ENABLE``, 1 ``TX_ENABLE``, 2 ``LEARN_ENABLE``, 3 ``INGRESS_FILTER``, 5:4 ``ACCEPT_TYPES`` (3 acts as 0), 8 ``TRAP_PTP``, 9 ``TRAP_LINK_LOCAL``
   * - ``0x04``
     - ``PORT_VLAN``
     - RW
     - ``0x001``
     - 11:0 ``PVID``, 14:12 ``DEFAULT_PCP``
   * - ``0x08``
     - ``MAX_FRAME``
     - RW
     - 2,000
     - 11:0 largest frame in bytes with FCS, at most 2,048
   * - ``0x0C``
     - ``RX_TS_OFFSET``
     - RW
     - 0
     - signed nanoseconds added to ingress timestamps; not used for port 8
   * - ``0x10``
     - ``TX_TS_OFFSET``
     - RW
     - 0
     - signed nanoseconds added to egress timestamps; not used for port 8
   * - ``0x14``
     - ``PCP_CLASS``
     - RW
     - ``0xFAC688``
     - 3k+2:3k class of priority k (identity at reset)
   * - ``0x18``
     - ``PREEMPT_CLASSES``
     - RW
     - 0
     - 7:0 classes sent by the preemptable MAC
   * - ``0x1C``
     - ``PORT_STATUS``
     - RO
     - 0
     - 0 link fault (local or remote fault present)
   * - ``0x20``
     - ``PORT_MAX_CELLS``
     - RW
     - 65,536
     - 16:0 cells the port's queues may hold
   * - ``0x40 + 4c``
     - ``CLASS_MIN_CELLS[c]``
     - RW
     - 0
     - 16:0 cells reserved for class c
   * - ``0x60 + 4c``
     - ``CLASS_MAX_CELLS[c]``
     - RW
     - 65,536
     - 16:0 cells class c may hold

Port counters
-------------

Port p's counters sit at ``0x2000 + 0x100 * p + 8 * n``, 32 counters a port. Each is 64 bits and can count one frame every cycle. Reading the low word (offset 0) returns bits 31:0 and latches bits 63:32 of the same value in one latch shared by all counters, which a read of any high word (offset 4) returns until the next low-word read. Counters wrap at 2^64 and are cleared only by reset. The counters of ports 4 to 7 read as zero in the four-port build. The 64 bits are taken at one point in the counter's sequence of updates, so a frame that updates the counter in the cycle of the read is in both words or in neither, and a carry out of bit 31 is never split between them.

.. list-table::
   :header-rows: 1

   * - n
     - Counter
     - Counts
   * - 0
     - ``RX_FRAMES``
     - good frames received
   * - 1
     - ``RX_BYTES``
     - bytes of good frames, destination address to FCS
   * - 2
     - ``RX_FCS_ERR``
     - frames with a wrong FCS
   * - 3
     - ``RX_RUNT``
     - frames under 64 bytes
   * - 4
     - ``RX_OVERSIZE``
     - frames over ``MAX_FRAME``
   * - 5
     - ``RX_CODE_ERR``
     - frames with an error or misplaced control character, or no terminate
   * - 6
     - ``RX_PREAMBLE``
     - frames with a bad preamble or SFD
   * - 7
     - ``TX_FRAMES``
     - frames transmitted whole
   * - 8
     - ``TX_BYTES``
     - their bytes, destination address to FCS
   * - 9
     - ``TX_UNDERRUN``
     - frames cut off by an underrun
   * - 10
     - ``DROP_VLAN``
     - frames dropped by acceptable types or ingress filtering
   * - 11
     - ``DROP_NO_BUFFER``
     - frames dropped for lack of cells while received
   * - 12
     - ``DROP_ADMISSION``
     - frames with at least one copy refused by admission
   * - 13
     - ``DROP_NO_DEST``
     - frames left with no destination
   * - 14
     - ``DROP_LINK``
     - frames discarded at the head of a queue during a link fault (egress port)
   * - 15
     - ``HOST_TRAP``
     - frames trapped to the host
   * - 16
     - ``DROP_FILTER``
     - frames dropped by a stream filter (no match on a port that drops unmatched frames, or the SDU check)
   * - 17
     - ``DROP_GATE``
     - frames dropped by a closed stream gate
   * - 18
     - ``DROP_METER``
     - frames dropped by a flow meter (red, or yellow with drop-on-yellow)
   * - 19
     - ``DROP_FRER``
     - frames discarded by sequence recovery (duplicates, rogue and tagless frames as the recovery rules state)
   * - 20 to 25
     - MAC merge
     - ``MM_ASSEMBLY_ERR``, ``MM_SMD_ERR``, ``MM_ASSEMBLY_OK``, ``MM_FRAG_RX``, ``MM_FRAG_TX`` and ``MM_HOLD``, as the MAC merge section states
   * - 26
     - ``TX_OVERRUN``
     - transmission overruns of the scheduled gates, as the egress scheduler section states
   * - 27
     - ``TC_NO_UPDATE``
     - one-step PTP event messages sent without correction, as the transparent clock section states (egress port)
   * - 28 to 31
     - reserved
     - read as zero

Counters 0 to 6, 10 to 13 and 15 to 19 count at the ingress port, and 7 to 9, 14, 26 and 27 at the egress port; the MAC merge counters count at their own port. For the host (p = 8) ``RX_FRAMES`` counts frames taken from ``s_axis`` and ``TX_FRAMES`` frames passed to ``m_axis``.

