======================
Port MAC and time base
======================

Each network port has one port block, ``nt_port``. It holds an express and a preemptable receive MAC (``nt_mac_rx``), an express and a preemptable transmit MAC (``nt_mac_tx``), the MAC merge sublayer (``nt_mm_tx``, ``nt_mm_rx``, ``nt_mm_verify``, ``nt_mm_regs``), and ahead of each transmit MAC the transparent clock stage ``nt_tc_patch``, which has its own unit document. Most of the sublayer's data path lives in the preemptable MACs themselves, which cut, resume and reassemble frames, so the merge adds no stage to either path. The time base, ``nt_time_base``, is a separate unit with one instance.

.. list-table::
   :header-rows: 1

   * - Module
     - Work
   * - ``nt_mac_rx``
     - 25GMII decode, realignment, preamble, FCS and length checks, ingress timestamp, link fault detection
   * - ``nt_mac_tx``
     - framing, padding, FCS, deficit idle count, underrun handling, egress timestamp, remote fault
   * - ``nt_crc32``
     - CRC-32 XOR matrix over a parameter number of bytes
   * - ``nt_crc32_tail``
     - CRC-32 of a last word of one to eight bytes, one matrix a length
   * - ``nt_ts_offset``
     - time plus a signed port offset, normalized, two cycles late
   * - ``nt_mm_tx``
     - holds and cut requests between the two transmit MACs, frame and fragment counts, verify and respond requests, line multiplexer
   * - ``nt_mm_rx``
     - recognizes valid verify and respond mPackets on the receive line
   * - ``nt_mm_verify``
     - verify status, verify timer and attempt count
   * - ``nt_mm_regs``
     - the port's MAC merge registers
   * - ``nt_mm_pkg``
     - every delimiter and fragment count code, the SMD decoder and the verify mCRC
   * - ``nt_mac_pkg``
     - line words, pacing record and limits shared by the MACs
   * - ``nt_time_base``
     - the PTP time and the elapsed count of every cycle, computed a cycle ahead
   * - ``nt_time_copy``
     - one consumer's registered copy of the time interface
   * - ``nt_elapsed_offset``
     - elapsed count plus the receive offset, two cycles late

Cycle t below is the cycle in which a character is on ``gmii_rxd`` or ``gmii_txd``.

Receive
=======

The receive MAC is a three-stage pipeline with no back-pressure.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - t
     - the line word is registered together with its lane decode (control characters, start in lane 0 or 4, preamble compares, fault ordered sets)
   * - t + 1
     - frame state, first ending character, alignment of an mPacket by its start lane for the CRC, byte count, cut at the maximum, FCS bytes taken from the last 16 line bytes, error kinds except FCS, the output word's take or hold
   * - t + 2
     - beat assembly from the last 20 line bytes, CRC over the aligned words, FCS and mCRC compare, eop status and counter event
   * - t + 3
     - beat on ``rx``

A frame ends at its first control character other than the error character (``0xFE``). That is the terminate, or for a damaged frame any other control character, a start among them. A start character that ends a frame does not begin a new one. The four bytes before it are taken as the FCS and are never delivered. The eop beat therefore comes exactly 3 cycles after the cycle that holds the ending character (``RX_EOP_LATENCY``), whatever the lane. When the ending character is in the first five bytes of the aligned word, the FCS reaches back into the word before. That word is then held for one cycle and becomes the eop beat, and a gap of one cycle precedes it. Stage t + 2 sees the next line word in the input register, so it knows in time whether to hold.

The CRC is run over the words of each mPacket, aligned by its start lane alone, with a 64-bit matrix, one word a cycle. The last word goes through eight matrices of one to eight bytes in parallel, and the one for its length is compared with the received FCS or mCRC. Each matrix is built at elaboration from the serial definition, so every output bit is a single XOR tree. The first mPacket of a frame restarts the CRC, and the last word of every mPacket is taken into it whatever it ends with, so the compares feed the eop status, a drop and the counters but not the CRC register's select. A continuation carries on from the CRC of the fragments before it, because the CRC does not depend on where the beats are cut.

Output words
------------

The beats are taken from the last 20 line bytes (the input register, the line word before it and the upper half of the one before that) at a byte shift that is fixed for each mPacket and puts frame byte 8k in lane 0 of a beat. For a frame sent whole the shift is 4 bytes for a lane-0 start and 0 for a lane-4 start, and the beats are then the words that the CRC runs over. A continuation that follows r bytes kept from the fragment before has the shift moved back by r, and its first word takes its low r bytes from the residue register, which holds the last word of every mPacket.

Each cycle offers the word whose fifth byte after its last lies in the input register. It is taken when no ending character comes at or before that byte, which the lane decode of the input register tells at once. Otherwise it holds the mPacket's end and is kept for a cycle, and an ending character after that byte makes the next cycle's word the last one. Either way the last word is ready in stage t + 2 when the decode of the ending character gets there, with the FCS check, and every word before it has already been taken. The last word is the eop beat of a frame, a full beat of a fragment whose bytes with r come to a multiple of 8, or else is left in the residue register with its byte count. A count of the mPacket's bytes, r included, offers no word until 13 bytes are in, so no byte from before the data is taken. The preemptable MAC also counts the aligned words of each mPacket and drops a frame whose fragment, or continuation, has fewer than 60 frame bytes.

Errors are decided in the order of the interface reference: preamble or SFD, code error, oversize, runt, FCS. A frame whose FCS-inclusive length passes ``MAX_FRAME`` before it ends is cut at the first aligned word that passes it, word floor(``MAX_FRAME`` / 8) + 1 of the frame. That word is delivered as the eop beat with ``RX_OVERSIZE``, or with the kind of an earlier preamble or code error, and the rest of the frame is dropped. Errors after the cut are not seen. The cut eop beat comes in cycle S + 3 + w for a lane-0 start in cycle S and S + 4 + w for a lane-4 start, w being the number of the cut word.

A frame with four bytes or fewer before its ending character, including a frame that ends inside the preamble, has no data to deliver. It is passed as a single beat with ``sop``, ``eop``, ``keep`` of one byte (zero) and length 1, so that its error is still reported and counted.

``status.length`` is the number of bytes delivered. The ``RX_BYTES`` event carries the FCS-inclusive length.

Start of reception
------------------

After reset a start character is accepted only in a cycle in which ``init_done`` is high or has been high since reset. A frame whose start came earlier is ignored. The register that samples ``init_done`` is reset with the decode state, so one cycle of ``rst_n`` low is a complete reset. ``RX_ENABLE`` is sampled at the start character, so a frame that has started is received whole and a disabled port counts nothing.

Ingress timestamp
-----------------

``nt_ts_offset`` adds ``RX_TS_OFFSET`` to the time and normalizes nanoseconds and seconds for the whole 32-bit signed range (at most three seconds either way). Its result for cycle t is ready in cycle t + 2, where the receive MAC keeps it for the mPacket whose start was on the line in cycle t. ``ts`` and ``elapsed`` are loaded from that copy with the ``sop`` beat (cycle S + 3 at the earliest, taken straight from the offset stage in that case) and hold until the next frame's ``sop`` beat. An mPacket that the MAC discards, and the continuation fragments of a preemptable frame, leave them unchanged, so a reassembled frame keeps the stamp of its start fragment. ``nt_mac_rx_check`` asserts that the stamps change only with a ``sop`` beat.

Link fault
----------

A fault ordered set is the control character ``0x9C`` in lane 0 or 4 followed by the data bytes ``0x00 0x00 0x01`` (local fault) or ``0x00 0x00 0x02`` (remote fault). The state follows the kind last received and ends after 128 cycles without either. At the port's ``link_fault`` output the state is raised in cycle t + 2 after the first ordered set in cycle t and lowered in cycle t + 130 after the last one.

Transmit
========

The transmit MAC makes one slot of eight frame-aligned bytes a cycle and passes it down a fixed pipeline, so the wire order and timing are decided in the first stage and nothing stalls afterwards.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - c
     - slot generator: start decision, beat taken from ``tx``, padding, underrun, pacing
   * - c + 1
     - CRC over the data slots, FCS of the last slot
   * - c + 2
     - FCS and terminate placed after the last byte, the rest spilling into the next slot, idle or remote fault outside frames
   * - c + 3
     - line word, shifted by four bytes for a frame that starts in lane 4
   * - c + 4
     - word on ``gmii_txd``

A frame starts when its ``sop`` beat is valid, pacing allows and the line is free. The generator then makes the preamble slot in cycle c and takes the ``sop`` beat in cycle c + 1, so the start character is on ``gmii_txd`` exactly 3 cycles after the ``sop`` beat is taken. ``ready`` is high in every cycle of a frame's data slots, one beat a slot, and low in the cycles of the preamble, padding and gap. A frame under 60 bytes is padded with zeros to 60. The slot after a last slot of four or more bytes is always free for the FCS spill, because the next start is at least two cycles after the last slot.

An underrun (``ready`` high and ``valid`` low inside a frame) or a beat with ``err`` replaces that slot by an error character and a terminate. The frame is counted in ``TX_UNDERRUN``, and the remaining beats of the frame are taken and dropped.

Gap and deficit idle count
--------------------------

The gap is counted in bytes from the terminate up to the next start character. When the last slot is made, the position of the terminate is known, and with it the earliest next start. A nominal gap of 12 bytes is rounded down to a start in lane 0 or 4 while the deficit, kept between 0 and 3, allows it, and rounded up otherwise. Every gap between frames that are waiting is therefore 9 to 15 bytes, and over any run of n such frames the gaps add up to 12n within 3 bytes. A frame that arrives after the earliest start begins in lane 0.

The pacing record (cycles to wait, start lane, deficit) is written by the MAC whose frame ends and copied by the other MAC of the port in the same cycle, so both always agree on when the line is free. ``nt_mm_tx`` holds the preemptable MAC while the express MAC is busy or wants to start, and the express MAC while the preemptable one is busy. The frames of the two never share a line word, so the merge is a word multiplexer.

Link fault, enable and reset
----------------------------

While local fault is received, no frame starts and every idle slot carries two remote fault ordered sets. While remote fault is received, no frame starts and the line carries idle. A frame that has started when a fault arrives is finished. ``TX_ENABLE`` is sampled at the start of a frame in the same way. During reset every slot register and the line register hold idle, so the line is idle from the first cycle after ``rst_n`` is sampled low.

Egress timestamp
----------------

When a frame with ``meta.edit.ts_request`` starts, the MAC waits until its start character is on ``gmii_txd`` in cycle t, takes the offset time of cycle t two cycles later and pulses ``tx_ts_valid`` in cycle t + 3 with the tag.

Counters
--------

.. list-table::
   :header-rows: 1

   * - Counter
     - Event
   * - ``RX_FRAMES``, ``RX_BYTES``
     - eop beat of a good frame, FCS-inclusive length
   * - ``RX_FCS_ERR`` to ``RX_PREAMBLE``
     - eop beat of a frame with that error
   * - ``TX_FRAMES``, ``TX_BYTES``
     - last slot of a frame sent whole, padded length with FCS
   * - ``TX_UNDERRUN``
     - error slot of a cut frame

The two receive MACs never report in the same cycle, and neither do the two transmit MACs, so the port ORs their events.

Time base
=========

The time is held as 48 bits of seconds, 32 bits of nanoseconds and a 32-bit fraction. The fraction runs one step ahead of the visible time, so the carry it gives into the nanoseconds of the step from cycle c to c + 1 is a register at the start of cycle c. The increment from ``ctl`` is registered for the same reason, and a value of ``ctl.inc_ns`` and ``ctl.inc_frac`` in cycle c is added in the step from cycle c + 1 to c + 2. Reset leaves the increment at its register reset value (2 ns and ``0x8F5C28F6``).

Each step forms the sum of the nanoseconds, the whole increment, the fraction carry and the adjustment in one three-input add, and in parallel the same sum less 10^9, less 2 * 10^9 and plus 10^9. The signs of these pick the nanoseconds, and with them one of the seconds plus 2, plus 1, minus 1 or unchanged, each formed in parallel from the seconds register. There is no add across the seconds and nanoseconds in one path.

A set in cycle c makes the time of cycle c + 1 equal to the value set, with the fraction cleared. An adjustment in cycle c adds its signed value to the step into cycle c + 1. ``ctl.now`` is the time register itself, zero in the first cycle after reset. The adjustment must lie within plus or minus (10^9 - 1) ns, as the register reference states, and a set value should have its nanoseconds below 10^9. A value of 10^9 or more is shown for one cycle and folded into the seconds in the next step.

Elapsed count
-------------

The elapsed count of the interface reference is a 64-bit accumulator (32 bits of nanoseconds, 32 of fraction) that adds ``ctl.inc_ns`` and ``ctl.inc_frac`` in every cycle and has no other input. It holds ``A(c + 1)`` in cycle c, one cycle ahead of ``elapsed_ahead``, because the value of ``ctl`` in cycle c is the increment of the time's step from c + 1 to c + 2. A shift register of four stages, 48 bits each, delays its upper 48 bits to ``E(c + 1)``. The accumulator and the stages reset to five, four, three, two and one reset increments, so that ``E(0)`` is zero and ``A(0)`` is four increments. The count has no wrap logic: the nanoseconds roll over at 2^32.

Distribution
------------

Every value on ``nt_time_if`` is a register in the consumer's own copy. The time base computes the values of the next cycle (``time_next``, a ``time_view_t``): the next time from the step logic above, ``jump`` from the set and adjust pulses, ``step_ns`` from ``ctl.inc_ns`` and the carry of the fraction sum (zero after a set), and the two counts from the accumulator and the last delay stage. ``nt_time_copy`` registers ``time_next`` and drives one ``nt_time_if``. The top level places one copy in each port, one for the host port and one for the egress block, and the classification pipeline takes the time base's own copy (``time_out``). A consumer therefore starts every time path at a register with a small fan-out, and sees in each cycle exactly the values that it saw when the interface was driven by the time registers directly. The copies carry the ``keep`` attribute, because synthesis would otherwise join equal registers again. The one value that is not a register is ``step_ns_next``, the step of the next cycle, which the copy passes on from ``time_next``, because it is known only in the cycle before. The egress gate lists subtract it at the end of their countdown paths.

Timestamp offsets
-----------------

``nt_ts_offset`` adds a port's 32-bit signed offset to the time in two stages. Cycle t + 1 holds the 35-bit sum of the nanoseconds and the offset and the seconds of cycle t. Cycle t + 2 holds the normalized result. The sum less k * 10^9 is formed in parallel for every k from -3 to 3, and the largest k whose remainder is not negative is the carry. The carry is added to the low three bits of the seconds, and the high bits are taken unchanged, one up or one down, both formed beside the selection, so no 48-bit add is behind the compare. ``nt_elapsed_offset`` adds the receive offset to the nanoseconds of the elapsed count modulo 2^32 with the same timing, so the receive MACs take the time stamp and the elapsed stamp of the start character's cycle together in cycle t + 2. The host port takes ``elapsed`` of the cycle in which it takes ``now`` for a frame.

Tests
-----

The time base test also compares the step, the jump flag, the elapsed count and its lead in every cycle with its exact model, and ``elapsed`` with ``elapsed_ahead`` of four cycles before. A frame held 782 cycles from the time 1,000,000 ns across an adjustment of -500 ns must keep an elapsed residence of 2,000 to 2,003 ns while the time moves 500 ns less. ``make test-ts_offset`` checks 20,000 time stamps on both sides of every seconds boundary that an offset can reach, and as many elapsed stamps, about a quarter of them wrapping, and the port test checks the elapsed stamp of every received frame, on an elapsed count that wraps every 4,096 cycles, with receive offsets near both ends of the signed range. ``nt_time_check`` is bound to every copy of the time. It asserts that the time moves by the announced step between changes and that ``elapsed`` is ``elapsed_ahead`` of four cycles before.

Latencies
=========

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - ending character on ``gmii_rxd`` to eop beat
     - 3 exactly
   * - start character on ``gmii_rxd`` to first data beat
     - 4 (lane 0) or 5 (lane 4), one more when that beat is held as eop beat
   * - start character on ``gmii_rxd`` to ``ts`` valid
     - 3
   * - fault ordered set on ``gmii_rxd`` to ``link_fault`` and to transmit
     - 2
   * - ``sop`` beat taken by the MAC to start character on ``gmii_txd``
     - 3 exactly
   * - ``sop`` beat taken from the port's transmit stream to start character on ``gmii_txd``
     - 4 exactly
   * - start character on ``gmii_txd`` to ``tx_ts_valid``
     - 3
   * - ``ctl`` set or adjust to ``now``
     - 1
   * - ``ctl`` increment to the step that uses it
     - 1
   * - ``ctl`` increment to the step of ``elapsed_ahead`` that uses it, and of ``elapsed``
     - 1 and 5
   * - start character on ``gmii_rxd`` to elapsed stamp taken by the receive MAC
     - 2

MAC merge
=========

The formats, rules, counters and registers are those of the interface reference (MAC merge sublayer). This section describes how the port builds them.

Transmit
--------

Both transmit MACs keep their slot generator and pipeline. The preemptable MAC has four more things to do, all decided in its generator stage:

* It makes the preamble slot from a byte given by ``nt_mm_tx``, the SFD or SMD-Sn for a frame, SMD-V or SMD-R for a verify or respond mPacket. A continuation preamble slot (``SLOT_RESUME``) carries SMD-Cn and the fragment count code and does not clear the CRC.
* It cuts a frame. In ``GEN_DATA``, when ``cut_request`` is high, the frame started as a start fragment, and the bytes of the current fragment and the bytes left (from the latched ``tx.meta.length``) both meet the limits of ``ADD_FRAG_SIZE``, it takes no beat in that cycle and makes a zero-byte last slot with the mCRC flag instead, so the mCRC goes in the word after the data. The slot loads the shared pacing record as a frame end does, and the generator enters ``GEN_SUSPEND`` with ``ready`` low. The two limits are compared one beat ahead, as each beat is taken, and held in the flags ``fragment_long`` and ``rest_long``, so ``ready`` depends on registers and ``cut_request`` only.
* It resumes. In ``GEN_SUSPEND`` it makes a continuation preamble slot once the pacing allows, the stream has a beat and neither hold is set. The byte count runs on across fragments, so the FCS, padding and ``TX_BYTES`` cover the whole frame.
* It sends a verify or respond mPacket as a frame of no data in ``GEN_PAD``, which gives 60 zero bytes, with the mCRC flag on its last slot. These are counted nowhere and never timestamped.

``cut_request`` is registered in ``nt_mm_tx`` from the express MAC's ``waiting`` output (an express frame at the head of its stream, whatever the pacing) or an active hold, which costs one cycle of reaction and keeps the express stream's ``valid`` out of the preemptable stream's ``ready``. The slot 1 FCS takes the running CRC directly for the zero-byte slot, because ``nt_crc32_tail`` has no zero length, and XORs ``MCRC_XOR`` into it for mCRC slots.

``nt_mm_tx`` holds the preemptable MAC entirely (``hold``) while the express MAC is busy or has a frame waiting, and holds only its frames and continuations (``frame_hold``) while ``hold_request`` is active. The express MAC is held while the preemptable MAC is busy, which no longer includes a suspended frame. The line multiplexer is the one of the frame-boundary merge, selected by the preemptable MAC's ``on_line``. Express frames therefore take no more cycles than before: a waiting express frame on an idle line starts its preamble slot in the cycle its ``sop`` beat is offered, and its start character is on the line 4 cycles later.

The port registers the state of the preemptable MAC for the egress scheduler (``preempt_state``, microarchitecture, Port preemption state): preemption active, ``ADD_FRAG_SIZE``, the generator in ``GEN_DATA`` or ``GEN_PAD`` or a verify or respond mPacket queued (``sending``), the hold in effect, and whether the frame being sent started while preemption was not active (``whole``), which the port latches from ``merge_frame`` when the preemptable MAC starts a frame. ``make test-mac_mm`` checks every delay of its sweep (section Preemption delay) against the longest wait that the scheduler's guard band allows for a frame that can be cut (interface reference, Egress scheduler, Guard bands). That wait is one cycle longer than the worst delay measured, for a preemptable frame that starts in lane 4 and ends where the deficit rounds the gap up.

Preemption delay
----------------

The delay of an express frame behind a preemptable frame, measured by ``make test-mac_mm`` at every offset of the express frame from 2 cycles before the preemptable frame to 6 cycles after its end, for preemptable frames of ``64 * (1 + ADD_FRAG_SIZE) + 59`` bytes (never cut), one byte more (cut once at the minimum), 64 bytes more and 1,500 bytes:

.. list-table::
   :header-rows: 1

   * - ``ADD_FRAG_SIZE``
     - Worst delay (cycles)
     - Delay when the express frame arrives as the fragment reaches its minimum
   * - 0
     - 17 (target 20)
     - 3
   * - 1
     - 25
     - 3
   * - 2
     - 33
     - 3
   * - 3
     - 41
     - 3

The worst case is the longest frame that cannot be cut, sent whole after the express frame arrives one cycle after its preamble slot. Only ``ADD_FRAG_SIZE`` 0 has a target.

Receive
-------

Both receive MACs see the line. In the first stage each decodes the two bytes before the data with ``smd_decode`` for a start in lane 0 and in lane 4. While ``PREEMPT_ENABLE`` is set, the express MAC takes only frames with the SFD and discards the rest in ``RX_DISCARD``, counting ``MM_SMD_ERR`` for an unknown delimiter, and the preemptable MAC takes only SMD-S and SMD-C mPackets. While it is clear, the express MAC behaves as before and the preemptable MAC takes nothing.

The preemptable MAC keeps its byte count across the fragments of a frame and clears it at a start fragment. Whether a fragment ended with an mCRC is only known in the assembly stage, one cycle after the frame decode stage sees the next start, so the decode stage passes every start and continuation on with its delimiter (``dec_begin``), and the assembly stage decides:

* At a start fragment, an open frame is dropped with an ``RX_ABORT`` eop beat.
* At a continuation, the frame count and the next fragment count are compared with the open frame's. On a mismatch, or with no open frame, the mPacket is skipped to its end in the assembly stage.
* At the end of an mPacket, the CRC of the tail is compared with the received bytes both as an FCS and as an mCRC. An mCRC on a full last word leaves the frame open and sends that word as an ordinary beat, continuing the CRC from the tail CRC. An mCRC after a part word drops the frame.
* A link fault seen by the preemptable MAC drops an open frame.
* A clear ``PREEMPT_ENABLE`` drops an open frame unless a continuation's delimiter is in the same stage, and turns an mCRC at the end of an mPacket into a drop. The drop is decided in the assembly stage in the first cycle the bit is seen clear, and its eop beat follows one cycle later.

The preemptable MAC keeps ``assembly_skip`` and ``assembly_continued`` while ``PREEMPT_ENABLE`` is clear, so a rejected continuation stays skipped to its end and the last fragment of a frame still counts ``MM_ASSEMBLY_OK``. Its decode stage takes no delimiter while the bit is clear, also after a lane-4 start character that came in the cycle before.

``nt_mm_rx`` follows the line in a separate small state machine and compares a verify or respond mPacket word by word with its fixed contents: seven words of zeros, four zeros and ``CONTROL_MCRC``, then the terminate. ``CONTROL_MCRC`` is worked out at elaboration from the CRC definition in ``nt_mm_pkg``.

Verification
------------

``nt_mm_verify`` runs the status of the interface reference from ``PREEMPT_ENABLE``, ``VERIFY_DISABLE``, the link fault, the verify mPackets sent and the responds received. Its timer is a count of ticks of a free-running prescaler of 390,625 cycles, or 1,024 with ``FAST_TIMER``, loaded with the verify time plus one when a verify mPacket starts, so it expires between the set time and one tick more. A respond pending in ``nt_mm_tx`` goes ahead of a verify.

Checks
======

Bound checkers (``nt_mac_rx_check``, ``nt_mac_tx_check``, ``nt_mac_port_check``) assert the stream rules on both streams (marks only with ``valid``, no beat outside a frame, ``keep`` full inside a frame and contiguous on the eop beat, a waiting beat held stable), the eop latency and its cause, the start within 4 cycles of the ``sop`` beat, that the two transmit MACs are never busy or on the line together, that the port's counter sources never meet, and idle on the line during reset.

The unit tests are ``make test-mac_port`` and ``make test-time_base``. The port test checks every FCS against zlib's CRC-32, receives every FCS-inclusive length from 64 to 2,048 bytes in both start lanes with random gaps of 5 to 24 bytes, every error kind and their precedence, runts down to an empty frame, oversize cuts, the shortest and a long gap, and the first start after initialization. It sends every length from 1 to 2,044 bytes back to back through a loopback into the receiver, checks the gap bounds and the average of exactly 12 bytes, both sources, underruns and error beats, disabled ports, link fault entry and exit in mid-frame with the exact timing, reset in mid-frame, a reset of one cycle across a frame followed by three frames during initialization that must not be received or counted, and every timestamp with offsets near both ends of the signed range. It offers the sop of 400 frames of 60 to 459 bytes 1 to 5 cycles after the previous eop is taken, so a sop arrives in every cycle of the gap. The port's transparent clock stage takes each ``eop`` beat a cycle before its MAC, so a sop offered within 3 cycles is there by the earliest start and must keep a gap of 9 to 15 bytes, and a later one must be taken in the cycle it is offered, which is the MAC's start decision. The start character must be on the line exactly 4 cycles after the port takes the sop beat. The time base test compares every cycle of 400,000 with an exact integer model under random sets, adjustments and increments, and checks the nominal rate over 189,999 cycles to within 1 ns.

``nt_mm_tx_check`` is bound to every port. It asserts that nothing preemptable starts or resumes while an express frame is waiting or being sent, that no frame or continuation starts while a hold is active, that verify and respond mPackets start only between frames, and that the verify status leaves ``SUCCEEDED`` and ``FAILED`` only for ``DISABLED`` or ``INITIAL``. ``nt_mm_rx_check`` is bound to both receive MACs. It asserts the eop beat one cycle after a frame end that is not a fragment end, no eop beat after a fragment end, a drop only of an open frame or of a fragment ending with an mCRC, the eop beat one cycle after every drop, a drop of the open frame whenever the sublayer is off, no open frame in the cycle after, continuations only into an open frame, and no new frame's ``sop`` while a frame is open. ``nt_mac_rx_check`` allows an eop beat with the sublayer off one cycle after such a drop.

The MAC merge test is ``make test-mac_mm``. It joins two ports line to line, with a tap that can drop a verify mPacket, send local fault to a port or replace the line with mPackets from a model transmitter in the testbench. A line model parses every mPacket that each port sends, checks its delimiter, frame count and fragment count, its FCS or mCRC against zlib's ``crc32``, the 8-byte multiple and minimum of every non-final fragment and the 60 bytes of every last one, and the frames reaching the partner's two MACs are compared with those sent. The delimiter codes and the mCRC rule are typed into the testbench from the standard, not taken from ``nt_mm_pkg``. The test runs, in order: the registers of both ports (unmapped offsets, a write to the status, byte strobes), the idle-line start latency, verify and respond mPackets from the model transmitter into each port in both lanes (a valid verify must be answered and a respond must end ``VERIFYING``, while a verify with a wrong byte, a wrong mCRC, 59 or 61 bytes or a wrong preamble byte, and a respond with a control character in it, must be ignored), verification with a responding partner, with a partner whose sublayer is off (three verify mPackets, then ``FAILED``, and ordinary frames still pass), with the first verify lost, and with verification disabled, the preemption delay sweep above at every ``ADD_FRAG_SIZE``, a hold in mid-frame, a frame whose meta length is larger than its beats (cut by a hold at 64 bytes, its last fragment of 36 bytes must end with an error character, count ``TX_UNDERRUN`` and be dropped by the partner), 300 random preemptable frames from each port with express frames and 200 holds, receive errors from the model transmitter in both start lanes (an express frame between fragments, mCRC errors in a start and a continuation, a missing start, fragment count and frame count errors, a new start inside an open frame, an unknown delimiter), ``PREEMPT_ENABLE`` cleared after the first two fragments of a frame in both start lanes (the open frame must reach the channel as an ``RX_ABORT`` eop beat after its 256 delivered bytes and count one ``MM_ASSEMBLY_ERR``, and a frame of two fragments after the bit is set again must arrive whole, with ``MM_ASSEMBLY_OK`` and ``RX_FRAMES`` counted and no FCS error, and a start fragment on the line when the bit is cleared must be dropped at its mCRC or, as a whole frame, received at its FCS), 2,048 frames from the model transmitter cut at every octet from 60 bytes (a first fragment of 60 to 75 bytes, a second and a last of 60 to 67, both start lanes, an express frame in every gap, the gaps the shortest the receive rules allow or 9 bytes), each of which must arrive whole with its counters, 200 random frames from the model transmitter cut at random octets in random lanes with express frames between and about one error in seven frames (a bad CRC, a wrong fragment or frame count, a lost mPacket, a first fragment under 60 bytes), checked against a receiver model of the delimiter rules, the cases found by the link model (see the model notes), a link fault while a cut frame waits, and a reset of the sending port while a cut frame waits. Throughout, monitors check the buffer's arrival rules on each port's two receive channels (one beat a cycle, an idle cycle after an eop or the other channel's beat, seven beats of a fragment before an express beat) and the stamp of every good frame, which must be the time of its start character, or its start fragment's, plus one fixed offset and change only with a ``sop`` beat. The continuations after a short gap of the known issues are counted, not failed.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Make target
   * - preemption delay at ``ADD_FRAG_SIZE`` 0, target 20 cycles
     - at most 17 cycles
     - ``make test-mac_mm``
   * - express start on an idle line after its ``sop`` is offered
     - 4 cycles, as with the frame-boundary merge
     - ``make test-mac_mm``
   * - express 64-byte latency, idle egress, target 48 cycles
     - 34 cycles alone, 34 to 41 with eight frames ending together
     - ``make test-top_latency``
