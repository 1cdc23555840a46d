Egress scheduler
================

Every network port has a scheduler with eight traffic classes. A class is eligible for transmission selection when its queue holds a frame, its transmission gate is open, its head frame completes before the gate next closes, and, for a shaped class, its credit is zero or more. The express MAC takes the highest eligible class whose bit in ``PREEMPT_CLASSES`` is clear and the preemptable MAC the highest eligible class whose bit is set, as in strict priority. The host port has no gates and no shapers.

Time in the scheduler
---------------------

The scheduler counts time in whole nanoseconds of the PTP time. It follows the time by the elapsed nanoseconds of every cycle, so the schedule keeps its rhythm across a set or an adjustment of the time and is then placed again on the new time (see `Gate lists after a time change`_). A scheduled instant ``E`` takes effect in the first cycle whose PTP time (``time_in``) is ``E`` or later, and every figure below names the cycle in which it is seen at the scheduler.

Gate control lists
------------------

A port holds an administrative (admin) list and an operational (oper) list of up to ``GCL_DEPTH`` entries each, together with a base time, a cycle time, a cycle time extension and a list length. An entry holds:

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``states``
     - 8
     - gate state of class c in bit c, 1 open
   * - ``op``
     - 2
     - 0 Set-Gate-States, 1 Set-And-Hold-MAC, 2 Set-And-Release-MAC, 3 as 0
   * - ``interval``
     - 30
     - time interval in nanoseconds, 32 to 10^9; a smaller value written is stored as 32

The oper list runs its entries in order from entry 0 at every cycle start. An entry takes effect at the sum of the intervals before it, counted from the cycle start. When the list length is reached before the cycle time has elapsed, the last entry stays in effect until the cycle ends. When the cycle time elapses first, the entry in effect is cut and the next cycle starts at entry 0, so later entries never run. The cycle start times are ``base + n * cycle_time``.

While no list runs (after reset, before the first swap, or while ``GATE_ENABLE`` is clear) every gate is open and the hold request is clear. A list installed keeps its position while ``GATE_ENABLE`` is clear, so setting the bit shows the list where it runs. A write of ``GATE_ENABLE`` takes effect in the second cycle after the unit sees the write.

``op`` 1 asserts ``hold_request`` of the port in the cycle its entry takes effect and ``op`` 2 clears it in that cycle. ``op`` 0 leaves it as it is. The merge sublayer holds the preemptable MAC while ``hold_request`` is asserted.

Swap from admin to oper
-----------------------

Writing 1 to ``CONFIG_CHANGE`` asks for the admin list to become the oper list. The swap time ``T`` is the first cycle start of the admin list, ``ADMIN_BASE + n * ADMIN_CYCLE_TIME`` with ``n >= 0``, that is no earlier than ``t_w + 2,048 ns``, where ``t_w`` is the PTP time of the cycle in which the write is acknowledged. A base time in the future at least 2,048 ns ahead is therefore used as it is, and a base time in the past is moved on by whole cycles. ``CONFIG_PENDING`` is set from the acknowledge until the swap.

At ``T`` the oper list becomes the admin list as written, with its base time, cycle time, extension and length, and it starts at entry 0. ``IRQ_EGRESS_GATE_SWAP`` (interrupt bit 7) is raised in that cycle. A frame on the wire is never cut, so a swap can fall inside a frame.

If the running list reaches the end of one of its cycles at a time ``t`` while a swap is pending and ``T - t`` is no more than the oper cycle time extension, the running list does not start a new cycle. The gate states in effect stay until ``T``.

The admin list is a copy of its own. An accepted ``CONFIG_CHANGE`` copies it for the swap, and it keeps its entries as written before and after the swap, so software rewrites only the entries it changes before the next ``CONFIG_CHANGE``. The admin scalar registers keep their values as well. After initialization every admin entry holds all gates closed, ``op`` 0 and an interval of 32.

A ``CONFIG_CHANGE`` is refused, and ``IRQ_EGRESS_GATE_ERROR`` (interrupt bit 8) is raised with ``ERROR`` set in ``GATE_STATUS``, when ``ADMIN_LIST_LENGTH`` is 0 or above ``GCL_DEPTH``, when ``ADMIN_CYCLE_TIME`` is below 1,024 or above 10^9, or when a swap is already pending. A write of ``GCL_DATA1`` while a swap is pending, or before initialization ends, is dropped with the same error.

Guard bands
-----------

A class whose gate is open is eligible only if its head frame completes before the close time ``G`` of the class. The frame's duration in nanoseconds is

``D(L) = ceil((L + 22) * 82 / 256)``

where ``L`` is the frame length as stored (without FCS). The 22 bytes cover the FCS, the preamble with its start delimiter, one VLAN tag push and one R-TAG, and 82/256 ns a byte is the 25 Gb/s byte time (0.32 ns) rounded up. A picked frame reaches its MAC 7 cycles (17.92 ns) after the pick at the earliest, and its start permit is tested there (see `Start of a frame`_), so the test at the pick covers that lead as 18 ns. The class is eligible when

``S(L) = D(L) + 18 <= G - t``

at the pick cycle's time ``t``. A frame that passes this test and is offered 7 cycles later passes the start permit, because its length as it leaves is at most ``L + 10`` bytes. The test holds for a time increment of up to 18/7 ns a cycle.

An express frame can also wait at its MAC for the preemptable MAC of its port, which may take the line in the cycles between the pick and the offer or hold it already. While the preemptable MAC may hold the line at the pick, an express class (its bit in ``PREEMPT_CLASSES`` clear) is eligible only when it also passes

``S(L) + P <= G' - t``

where ``P`` bounds the wait of the express frame from its offer to its start and ``G'`` is the close time of the class in the cycle before the pick. ``G'`` equals ``G`` except in a cycle in which ``G`` changes, so in the cycle in which its gate opens such a class is not yet eligible. ``P`` is the longest wait in cycles at 18/7 ns a cycle, rounded up to whole nanoseconds:

.. list-table::
   :header-rows: 1

   * - Frame on the preemptable MAC
     - Longest wait (cycles)
     - ``P`` (ns)
   * - cut, ``ADD_FRAG_SIZE`` 0
     - 18
     - 47
   * - cut, ``ADD_FRAG_SIZE`` 1
     - 26
     - 67
   * - cut, ``ADD_FRAG_SIZE`` 2
     - 34
     - 88
   * - cut, ``ADD_FRAG_SIZE`` 3
     - 42
     - 108
   * - sent whole
     - 259
     - 666

The worst case of a frame that can be cut is a preemptable frame or continuation that starts in the cycle before the express frame is offered. It is cut after ``64 * (1 + ADD_FRAG_SIZE)`` frame bytes at the earliest, so a frame of up to ``64 * (1 + ADD_FRAG_SIZE) + 59`` bytes is sent whole, and its last slot comes ``8 * ADD_FRAG_SIZE + 15`` cycles after the offer. The gap and the lane alignment add up to 2 cycles, and the express frame starts in the cycle after. A verify or respond mPacket ends sooner. The row sent whole applies when preemption was not active in cycle ``t - 2`` of a pick in cycle ``t``, or when the preemptable MAC was then sending a frame that started while preemption was not active. Its wait is that of the longest frame as it leaves (2,054 bytes, a ``MAX_FRAME`` of 2,048 with a tag pushed and an R-TAG inserted), 257 slots and the same 2 cycles and start cycle. Otherwise the row of the port's ``ADD_FRAG_SIZE`` in cycle ``t - 2`` applies.

The preemptable MAC may hold the line when, at the pick in cycle ``t``, either of these holds:

* in cycle ``t - 1`` the preemptable MAC was sending an mPacket (a frame or fragment up to its last slot, its padding, or a verify or respond mPacket) or had a verify or respond mPacket waiting to be sent,
* a frame of the port's preemptable channel was picked before cycle ``t`` and its eop beat had not been taken by the preemptable MAC before cycle ``t``, unless the port's hold was in effect in cycle ``t - 1`` and ``hold_request`` is still asserted in cycle ``t``.

The hold is in effect while ``hold_request`` is asserted and preemption is active. A frame that has not started, or that has been cut, cannot take the line while it lasts. Without the preemptable MAC holding the line, and for a preemptable class, the rule is ``S(L) <= G - t`` alone.

A window is sized for a frame from ``S(L)``. A gate event takes effect up to 2 ns after its instant, so a frame of length ``L`` that waits while its gate opens, with its MAC idle, is sent in a window of ``W`` ns (from the opening to the close ``G``) when ``D(L) + 20 <= W``. In a window of 300 ns, frames of up to 852 bytes are sent, frames of 853 to 858 bytes only at an opening whose first cycle leaves at least ``S(L)``, and longer frames are not picked. An express frame picked while the preemptable MAC may hold the line is picked a cycle after the opening at the earliest and needs ``D(L) + 23 + P <= W``, so with ``ADD_FRAG_SIZE`` 0 frames of up to 696 bytes are sent in a window of 300 ns.

``G`` is the earliest of three times:

1. The run close. When the gate of class c opens at the start of entry i, or is open in the entry that starts a cycle or a swap, the run close becomes that entry's start time plus ``R_i[c]``, the sum of the intervals of entry i and the following entries up to the first entry in which class c is closed. If c stays open through the last entry of the list, ``R_i[c]`` is infinite. A value at or above 2^31 - 1 ns is held at 2^31 - 1.
2. The cycle close. The next cycle start of the running list plus ``W[c]``, where ``W[c]`` is 0 when c is closed in entry 0 and ``R_0[c]`` otherwise.
3. The swap close, while a swap or a replacement is pending at ``T``: ``T`` plus ``W[c]`` of the list that takes over. While both are pending it is the earlier of the two values.

The run values are derived once when a list is installed, never per frame. The cycle close is conservative during a cycle extended under a pending swap, because the running list then never restarts.

Start of a frame
----------------

The test is repeated when the MAC starts the frame, because a frame can wait after selection for the frame ahead of it on its MAC, or for the other MAC of its port. A MAC may start a frame only in a cycle in which the scheduler's start permit for that MAC is asserted. The permit is asserted when the class of the offered sop beat has its gate open and ``ceil((M + 12) * 82 / 256) <= G - t``, where ``M`` is ``length`` in the sop beat's ``meta`` (the frame as it leaves, without FCS) and 12 bytes cover the FCS, preamble and delimiter.

A frame whose permit is low while it is offered is not started and does not hold its MAC. It goes back to the head of its class queue, ahead of the frames of its class enqueued after it, with its buffer cells and its other copies unchanged, and it is picked again by the rules of the egress scheduling section once its class is eligible. Its MAC picks again as though it had not been picked, so a frame of another eligible class waiting on that MAC starts on ``gmii_txd`` no later than 24 cycles after the later of two cycles: the first cycle whose time fails the permit of the returned frame, and the cycle of the terminate character of the frame on the line, whichever MAC sent it. A returned frame keeps its place in the order of its class, so it leaves ahead of every later frame of its class in the class's next window with room for it.

With the transmitter idle, a frame waiting in a queue whose gate opens in cycle ``t`` and whose class is eligible in that cycle is offered to its MAC with the permit asserted in cycle ``t + 7``, which on an idle line is the MAC's start decision. A frame picked with its MAC idle is therefore sent in its window and never returned. An express frame that waits for the preemptable MAC starts within the wait ``P`` of the guard band and passes its permit too. The exceptions are a preemptable frame that waits for the end of express frames on the line, a write that sets ``GATE_ENABLE`` taking effect between the pick and the start, and, for an express frame, a change of the port's preemption state (``MM_CTRL``, the verification result, a link fault or ``ADD_FRAG_SIZE``) or a release of the port's hold within the 7 cycles after the pick. A swap or a replacement is placed at least 2,048 ns ahead, so its close is part of ``G`` at the pick. A frame picked while the frame ahead of it on its MAC is still being sent is offered when that frame ends, and if its permit then fails it goes back once, because its next pick finds the MAC idle. The permit reaches the MAC as ``start_ok`` of the transmit stream.

Credit-based shaper
-------------------

A class with ``CBS_ENABLE`` set is shaped as in the credit-based shaper algorithm of IEEE 802.1Q. Its credit is held in units of 2^-16 bit. In every cycle in which the class's gate is open:

* while the class has a frame queued, waiting in a reader or being sent, the credit rises by ``IDLE_SLOPE`` (in 2^-16 bit a cycle),
* when the class has nothing queued, waiting or being sent, a positive credit is set to 0 and a negative credit rises by ``IDLE_SLOPE`` up to 0.

In every cycle, whatever the gate, each beat of a frame of the class taken by a MAC lowers the credit by 8 bits a byte of the beat, and the eop beat lowers it by a further 192 bits (FCS, preamble and the 12-byte gap). The send slope is therefore ``IDLE_SLOPE - 64`` bits a cycle while the class sends full beats, 64 bits a cycle (25 Gb/s) being the port rate. While the gate is closed the idle slope is frozen. The credit is limited to ``HI_CREDIT`` above and ``-LO_CREDIT`` below, both in bits. Software sets them from the standard's hiCredit and loCredit, and with those values the limits are never reached. A shaped class is eligible while its credit is zero or more. The idle slope in bits a second is ``IDLE_SLOPE * 2^-16 / 2.56 ns``. Over any window of 400,000 cycles in which the class is never without a frame, the bytes sent plus 24 bytes a frame, times 8, plus the change of the credit, equal the idle slope times the window within 0.5%.

Gate lists after a time change
------------------------------

A set or an adjustment of the PTP time leaves a running list at a position that no longer matches its base time. In the first cycle that shows the new time (``t_j``), the port starts a replacement of the oper list by itself, placed like a swap: the list starts at entry 0 at the first cycle start of the oper list no earlier than ``t_j + 2,048 ns``. This happens after every set or adjustment, whether or not an admin swap is pending, and a replacement still pending is placed again. Until the replacement the running list keeps running at its old rhythm, counted in elapsed time, so a class is neither closed for the length of the offset nor walked through its entries. The replacement time counts as a swap time for the swap close and for the cycle time extension of the running list.

A pending admin swap is placed again in the same cycle, by the rule of ``CONFIG_CHANGE`` with ``t_j`` in place of ``t_w``. When its new swap time is no later than the replacement, the swap takes place and the replacement is dropped. Otherwise the replacement takes place first and the swap follows at its own time. ``CONFIG_PENDING`` stays set until the swap, and a replacement alone never sets it. A replacement does not raise interrupt bit 7.

Registers
---------

The registers of port p sit at ``0x8000 + 0x100 * p``. Offsets of unused ports and unlisted offsets answer with ``SLVERR``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x00``
     - ``GATE_CTRL``
     - RW
     - 0
     - 0 ``GATE_ENABLE``, 1 ``CONFIG_CHANGE`` (write 1, reads 0)
   * - ``0x04``
     - ``GATE_STATUS``
     - RO, bit 10 W1C
     - ``0xFF``
     - 7:0 oper gate states, 8 ``CONFIG_PENDING``, 9 ``RUNNING`` (a list is installed and ``GATE_ENABLE`` is set), 10 ``ERROR``, 11 ``HOLD``, 23:16 oper entry index
   * - ``0x08``
     - ``ADMIN_BASE_NS``
     - RW
     - 0
     - 29:0 base time nanoseconds
   * - ``0x0C``
     - ``ADMIN_BASE_SEC_LO``
     - RW
     - 0
     - base time seconds 31:0
   * - ``0x10``
     - ``ADMIN_BASE_SEC_HI``
     - RW
     - 0
     - 15:0 base time seconds 47:32
   * - ``0x14``
     - ``ADMIN_CYCLE_TIME``
     - RW
     - 0
     - 29:0 nanoseconds
   * - ``0x18``
     - ``ADMIN_CYCLE_EXT``
     - RW
     - 0
     - 29:0 nanoseconds
   * - ``0x1C``
     - ``ADMIN_LIST_LENGTH``
     - RW
     - 0
     - 8:0 entries
   * - ``0x20``
     - ``GCL_INDEX``
     - RW
     - 0
     - 7:0 admin entry written next, below ``GCL_DEPTH``
   * - ``0x24``
     - ``GCL_DATA0``
     - RW
     - 0
     - 7:0 ``states``, 9:8 ``op``; a read returns those of admin entry ``GCL_INDEX``
   * - ``0x28``
     - ``GCL_DATA1``
     - RW
     - ``0x20``
     - 29:0 ``interval``; a write stores the last value written to ``GCL_DATA0`` and this value in admin entry ``GCL_INDEX`` and adds 1 to ``GCL_INDEX``, wrapping from ``GCL_DEPTH - 1`` to 0; a read returns the interval of admin entry ``GCL_INDEX``
   * - ``0x2C``
     - ``OPER_CYCLE_TIME``
     - RO
     - 0
     - 29:0 nanoseconds
   * - ``0x40 + 4c``
     - ``IDLE_SLOPE[c]``
     - RW
     - 0
     - 22:0 idle slope in 2^-16 bit a cycle, 31 ``CBS_ENABLE``
   * - ``0x60 + 4c``
     - ``HI_CREDIT[c]``
     - RW
     - ``0xFFFF``
     - 23:0 bits
   * - ``0x80 + 4c``
     - ``LO_CREDIT[c]``
     - RW
     - ``0xFFFF``
     - 23:0 bits
   * - ``0xA0 + 4c``
     - ``CREDIT[c]``
     - RO
     - 0
     - 31:0 credit in whole bits, two's complement, rounded toward minus infinity

A read of ``GCL_DATA0`` or ``GCL_DATA1`` returns admin entry ``GCL_INDEX`` as stored, after every write seen before the read, before and after a swap. A value written to ``GCL_DATA0`` is kept for the next ``GCL_DATA1`` write and is not read back, and bytes of a ``GCL_DATA0`` or ``GCL_DATA1`` write whose strobe is clear take the value read back. A register write is acknowledged in the cycle after it is seen and a read in the cycle after it is seen.

Counters
--------

``CNT_TX_OVERRUN`` (port counter 26) counts transmission overruns as the standard defines them: a gate that closes while a frame of its class is still being sent on either MAC of the port. Because the permit is tested at the start of every frame, only a cycle time extension, a swap, a replacement, a preemptable frame held by ``hold_request`` or cut by express frames past its gate's close, or a write that sets ``GATE_ENABLE`` on an installed list can cause one. The last takes effect two cycles after the write, and a frame that started while the bit was clear is not held back by the gates it then meets, so software should set ``GATE_ENABLE`` while the port's gated classes are idle.

.. list-table::
   :header-rows: 1

   * - Counter
     - Event
   * - ``CNT_TX_OVERRUN`` (26)
     - cycle in which a class's gate goes from open to closed while a frame of that class is between its sop beat and its eop beat on either MAC of the port, at most one a cycle
