==========================
One-step transparent clock
==========================

Every transmit MAC of a network port has its own correction stage, ``nt_tc_patch``, placed in ``nt_port`` between the egress stream and ``nt_mac_tx``. It is the last stage to change a frame, so the MAC computes the FCS, and the mCRC of every fragment, over the corrected bytes. The rules it applies are those of the interface reference (One-step transparent clock). The host port has no stage.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``in``
     - sink
     - egress stream of the channel
   * - ``out``
     - source
     - stream into the MAC
   * - ``mac_start``
     - input
     - the MAC's start decision for the ``sop`` beat on ``out`` (``start`` of ``nt_mac_tx``)
   * - ``start_elapsed``
     - input
     - ``time_in.elapsed_ahead``, the elapsed count of the cycle ``ELAPSED_LEAD`` cycles later
   * - ``tx_ts_offset``
     - input
     - the port's ``TX_TS_OFFSET``
   * - ``no_update``
     - output
     - one-cycle pulse for ``TC_NO_UPDATE``, ORed into the port's counter events

Data path
=========

The stage holds one beat. Between frames it is empty and shows the egress stream's ``sop`` beat, ``meta`` and ``start_ok`` to the MAC unchanged, so the MAC decides a start from the same signals in the same cycle as it would without the stage. In that cycle c the stage takes the ``sop`` beat into its register. From then on it takes each beat from the egress stream one cycle before the MAC takes it, and the beat that the MAC takes always has the next beat of the frame waiting behind it at the stage's input. A field that crosses two beats is therefore whole when its first beat leaves, and the carry of the correction from the later beat into the earlier one is formed in that cycle. The low octets of the sum are written into the register together with the next beat.

A beat whose field needs the next beat is offered to the MAC only when that beat is there. The egress stream has to supply one beat a cycle from the ``sop`` beat on, as before, so this only moves an underrun by a beat. A ``sop`` beat enters the register only with ``mac_start``, and a ``sop`` beat at the input while the register still holds the end of the previous frame waits, so the egress stream never sees a frame taken before its MAC starts it.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - c
     - the MAC decides the start and makes the preamble slot; the stage takes the ``sop`` beat, the frame's plan from ``meta.edit``, ``start_elapsed``, ``meta.ingress_elapsed`` and ``TX_TS_OFFSET``
   * - c + 1
     - the MAC takes beat 0; E, the negated I and the offset are reduced to two rows and the low 24 bits summed, and a cycle later the high 24 bits give the residence R = (E - I) + offset, 48 bits
   * - c + 1 + k
     - the MAC takes beat k; the correction, checksum and trailer octets of beat k and of beat k + 1 are written
   * - c + 4
     - start character on ``gmii_txd``, in lane 0 or lane 4

E is ``start_elapsed`` in cycle c, which is the elapsed count of cycle c + 4. ``ELAPSED_LEAD`` (4) was checked against the MAC: the preamble slot is made in cycle c, passes slot 0, slot 1 and slot 2, and the line register puts the start character on ``gmii_txd`` in cycle c + 4. A lane-4 start is shifted by half a word in that register, so both lanes start in the same cycle. The earliest correction field, octets 22 to 29 of an untagged PTP over Ethernet frame, is in beats 2 and 3, and beat 2 leaves in cycle c + 3 at the earliest, the first cycle in which R is ready. Every tag, R-TAG and IP header only moves the field later.

The trailer adjustment is the ones' complement sum of the four old words and the complements of the four new words, folded to 16 bits over the two cycles after the correction's first beat leaves. A trailer is only adjusted when ``messageLength`` is 44 or more, so it is at least four beats behind the correction field and the sum is ready. ``messageLength`` is read from the frame as its beat leaves, and the trailer position is formed a cycle later, at least four beats before the trailer.

The plan flags (correct, zero the checksum, adjust the trailer) are set at the start and cleared when the MAC takes the ``eop`` beat. ``meta`` is passed from the egress stream unregistered, because the egress stream holds a frame's ``meta`` over all its beats and the MAC reads it only in its start cycle. Directed host frames (``edit.no_edit``) are passed unchanged. ``edit.ptp_event`` is set by the classification pipeline for a PTP message of type 0 to 3 with ``twoStepFlag`` clear, over Ethernet or UDP port 319, in a frame that reaches the end of the correction field (P + 16 octets or more). The stage checks ``meta.length`` against ``edit.ptp_offset`` at the start as well, and a shorter frame is sent unchanged, its checksum included, and is not counted. ``edit.ptp_offset`` is moved by the VLAN editor (plus or minus 4) and by the R-TAG stage (plus or minus 6, following the length), so it is the offset in the frame as sent. The R-TAG stage looks behind a third tag when the editor pushed one, so it finds every R-TAG that the parser flagged and the length and offset follow the frame it sends.

Stream timing
=============

The MAC's start decision is unchanged, so the start of every frame on the line is as before. The egress stream sees the ``sop`` handshake in the start cycle instead of the cycle after it, and every later beat a cycle ahead of the MAC's slot. At the port the start character is on ``gmii_txd`` exactly 4 cycles after the ``sop`` beat is taken.

.. list-table::
   :header-rows: 1

   * - Check
     - Result with the stage
     - Make target
   * - express 64-byte latency, idle egress, target 48 cycles
     - 34 cycles alone, 34 to 41 with eight frames ending together, as before
     - ``make test-top_latency``
   * - preemption delay at ``ADD_FRAG_SIZE`` 0, target 20 cycles
     - at most 17 cycles in the unit test and 13 at the top level, as before
     - ``make test-mac_mm``, ``make test-top_mm_preempt_delay``
   * - line rate, gaps of 9 to 15 bytes averaging 12
     - 1,777 gaps averaging 11.93 bytes and 1,114 averaging 11.98, none outside 9 to 15
     - ``make test-top_line_rate``

Two combinational paths come with the stage, and ``make synth`` times them only within the whole design (known issues, One-step transparent clock timing). The MAC's start decision now drives the stage's ``ready`` for the ``sop`` beat, so the path runs from the egress start permit (gate state and the fit of the frame) through the MAC's start to the egress stream's ``ready``. The carry of the correction runs from the egress stream's data through the octet select and a 64-bit add into the MAC's slot register.

Checks
======

``nt_tc_patch_check`` is bound to every stage. It asserts that at most one beat is inside the stage, that no beat passes the stage without entering its register, that a ``sop`` beat enters only with the MAC's start, that a waiting output beat holds, that every beat leaves with its ``keep``, ``sop``, ``eop`` and ``err`` and in frame order, that no octet changes outside the correction field, the two octets before the PTP message and the trailer of a frame the stage may correct (one that reaches the end of its correction field), that the plan lives only inside a frame, and that ``no_update`` follows a start.

The unit test is ``make test-tc_patch`` (also under ``SIM=verilator``). It runs 1,500 random frames through each of two stages. The first feeds a model MAC that starts only when a random permit allows and pauses at random inside frames, with a source that pauses after a beat. The second feeds a transmit MAC with random holds, whose line output is decoded, so E is taken from the cycle in which the start character is on the line and both start lanes are met, and every FCS is checked against zlib's CRC-32. The frames carry every message type, general messages, two-step messages, UDP port 320, directed host frames, PTP over Ethernet, IPv4 with 0 to 2 option words and IPv6 with and without a hop-by-hop header, 0 to 2 VLAN tags and an optional R-TAG, even and odd message lengths, a tenth of the frames cut before the end of the correction field (among them an untagged IPv4 Sync with 16 octets of options cut at 60 octets), and corrections chosen to carry through all 64 bits, wrap and be negative. A quarter of the frames has a shim of odd length after the ethertype, which no real header makes, so every field also meets every lane. The elapsed count of the line path starts near its wrap, and offsets are random per cycle including both ends of the signed range. The last 100 frames meet the first stage with a fixed elapsed count and no offset, and their corrections and ingress counts are chosen so that the trailer sum needs its second fold, which random values almost never do. The expected frame comes from a reference written from the interface reference that works on octets and reduces the trailer modulo 0xFFFF, and every UDP datagram sent is summed again, pseudo-header included. The test fails unless every case has been met.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Make target
   * - frames equal to the reference, FCS, UDP sums and ``TC_NO_UPDATE`` events, both paths
     - 3,000 frames, no error
     - ``make test-tc_patch``
   * - corrected UDP frames over both paths (seed 1)
     - IPv4 with the trailer 338 and 82 more with a zero checksum, IPv4 without it 172, IPv6 with it 436, IPv6 without it 162, trailer sums folded twice 100
     - ``make test-tc_patch``
   * - start lanes on the line path (seed 1)
     - 1,215 in lane 0 and 285 in lane 4
     - ``make test-tc_patch``
