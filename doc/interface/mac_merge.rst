MAC merge sublayer
==================

Every network port has the MAC merge sublayer of IEEE 802.3 clause 99 between its two MACs and the 25GMII. The express MAC sends and receives the frames of channel ``2p``, and the preemptable MAC those of channel ``2p + 1``. The classes listed in ``PREEMPT_CLASSES`` go to the preemptable MAC. While preemption is active, a preemptable frame can be interrupted by express frames and sent as several fragments, which the partner reassembles. The host port has no sublayer.

mPackets
--------

Every frame or fragment on the line is an mPacket. It begins with the start character in lane 0 or 4 and ends with the terminate character. The byte after the preamble is the start mPacket delimiter (SMD), which tells the kind of the mPacket.

.. list-table::
   :header-rows: 1

   * - mPacket
     - After the start character
     - Then
     - Ends with
   * - express frame, or preemptable frame while preemption is not active
     - six ``0x55``, SFD ``0xD5``
     - frame
     - FCS
   * - start fragment of frame count n
     - six ``0x55``, SMD-Sn
     - first bytes of the frame
     - mCRC, or the FCS when the frame is sent whole
   * - continuation fragment of frame count n
     - five ``0x55``, SMD-Cn, fragment count code
     - next bytes of the frame
     - mCRC, or the FCS for the last fragment
   * - verify
     - six ``0x55``, SMD-V
     - 60 bytes of zero
     - mCRC
   * - respond
     - six ``0x55``, SMD-R
     - 60 bytes of zero
     - mCRC

The delimiter codes are those of the standard.

.. list-table::
   :header-rows: 1

   * - Count n
     - SMD-Sn
     - SMD-Cn
     - fragment count code n
   * - 0
     - ``0xE6``
     - ``0x61``
     - ``0xE6``
   * - 1
     - ``0x4C``
     - ``0x52``
     - ``0x4C``
   * - 2
     - ``0x7F``
     - ``0x9E``
     - ``0x7F``
   * - 3
     - ``0xB3``
     - ``0x2A``
     - ``0xB3``

SMD-V is ``0x07`` and SMD-R is ``0x19``.

The mCRC of a fragment is the FCS computed over every frame byte sent so far, from the first byte of the start fragment to the last byte of this fragment, with the terms x^15 to x^0 inverted, as the standard's XOR with ``0x0000FFFF`` states. Those terms are the last two of the four bytes sent, so on the value that zlib's ``crc32`` returns, whose low byte is sent first, the mCRC is that value XOR ``0xFFFF0000``. The last fragment carries the ordinary FCS of the whole frame. The mCRC of a verify or respond mPacket is computed the same way over its 60 zero bytes (``0x04128908`` from ``crc32``, so the bytes ``08 89 ED FB`` on the line).

Transmit
--------

The preemptable MAC counts its frames modulo 4 from 0 after reset. A preemptable frame that starts while preemption is active is sent with SMD-Sn, n being this frame count, and the count then advances. Its first continuation carries fragment count 0 and every further one the next count modulo 4. A frame that starts while preemption is not active is sent whole with the SFD and does not advance the frame count. The mode is fixed when the frame starts.

Preemption is active while ``MM_CTRL.PREEMPT_ENABLE`` is set, verification has succeeded or ``MM_CTRL.VERIFY_DISABLE`` is set, and no link fault is present (``MM_STATUS.PREEMPT_ACTIVE``).

Fragments are cut at 8-byte boundaries of the frame. Let ``sent`` be the frame bytes sent so far and ``length`` the frame length without FCS after editing and padding to 60 (``tx`` meta ``length``, which the egress editor gives as sent). A boundary ``sent`` is a valid fragment boundary when the fragment sent since the last start or continuation has at least ``64 * (1 + ADD_FRAG_SIZE) - 4`` bytes and ``length - sent`` is at least 60. The smallest fragment is therefore 64, 128, 192 or 256 frame bytes, and the last fragment carries at least 60 bytes and the FCS. A source whose ``length`` is larger than the frame it sends can leave fewer than 60 bytes after a cut. The MAC checks the bytes of every continuation at its ``eop`` beat, and a last fragment under 60 bytes is ended in place of that beat by an error character and the terminate, as for an underrun. The frame is counted in ``TX_UNDERRUN``, and the partner drops it.

.. list-table::
   :header-rows: 1

   * - ``ADD_FRAG_SIZE``
     - Smallest non-final fragment (frame bytes)
     - Longest frame that is never cut (bytes without FCS)
   * - 0
     - 64
     - 123
   * - 1
     - 128
     - 187
   * - 2
     - 192
     - 251
   * - 3
     - 256
     - 315

A preemptable frame sent with an SMD-S is cut at the first valid fragment boundary reached while an express frame is waiting or ``hold_request`` is asserted. An express frame is waiting when the express MAC has the ``sop`` beat of a frame at the head of its stream, transmit is enabled and no link fault is present. At the cut the fragment is closed by the mCRC and the terminate, and the gap and the deficit idle count follow as after any frame. The mCRC goes in the word after the last data word.

The line is given at each free point in this order:

1. an express frame,
2. the continuation of a cut frame, when no express frame is waiting and ``hold_request`` is not asserted (or preemption is no longer active),
3. a verify or respond mPacket, never inside a cut frame,
4. a new preemptable frame, when ``hold_request`` is not asserted or preemption is not active.

While preemption is not active, ``hold_request`` has no effect. While it is active, ``hold_request`` stops the preemptable frame at the next valid fragment boundary and keeps every new preemptable frame and continuation back until it is released. Express frames and verify or respond mPackets are not held.

Every mPacket keeps the transmit gap and deficit idle count of the port, so each gap is 9 to 15 bytes from the terminate to the next start character and 12 on average. A continuation starts in lane 0 or 4 as the gap allows. ``TX_FRAMES`` and ``TX_BYTES`` count a preemptable frame once, when its last fragment is sent, with the frame length and FCS (preamble, SMD, fragment counts and mCRC excluded). Verify and respond mPackets are not counted as frames. The egress timestamp of a preemptable frame is taken at the start character of its start fragment.

Preemption delay
----------------

The preemption delay of an express frame is the number of cycles from the first cycle in which it is waiting to its start character on ``gmii_txd``, less the 4 cycles it takes on an idle line. With ``ADD_FRAG_SIZE`` at 0 it must not exceed 20 cycles (160 byte times). The worst case is an express frame that begins to wait one cycle after a 123-byte preemptable frame has started: 16 data slots, two cycles of gap and half a word of lane offset, 17.5 cycles. Behind a cut, the express frame waits at most for the rest of the fragment up to the boundary, the mCRC word and the gap. The egress scheduler counts the longest such wait in the guard band of an express frame (Egress scheduler, Guard bands), and the port gives it the state of its preemptable MAC for that purpose.

Verification
------------

The verify process runs as in the standard, with a verify attempt limit of 3.

.. list-table::
   :header-rows: 1

   * - ``VERIFY_STATUS``
     - Value
     - Meaning
   * - ``DISABLED``
     - 0
     - ``PREEMPT_ENABLE`` is clear or ``VERIFY_DISABLE`` is set
   * - ``INITIAL``
     - 1
     - a link fault is present
   * - ``VERIFYING``
     - 2
     - a verify mPacket has been sent and no respond has arrived
   * - ``SUCCEEDED``
     - 3
     - a respond arrived
   * - ``FAILED``
     - 4
     - three verify mPackets went unanswered

When ``PREEMPT_ENABLE`` is set, ``VERIFY_DISABLE`` is clear and no link fault is present, a verify mPacket is queued and the status becomes ``VERIFYING``. The verify timer starts when the verify mPacket is sent and runs for ``MM_VERIFY_TIME`` milliseconds (390,625 cycles each), or units of 1,024 cycles while ``MM_CTRL.FAST_TIMER`` is set. It counts whole units of a free-running tick, so it expires between ``MM_VERIFY_TIME`` and ``MM_VERIFY_TIME + 1`` units after the verify mPacket started. A valid respond received in ``VERIFYING`` makes the status ``SUCCEEDED``, also after the timer has expired and before the next verify is sent. When the timer expires, the next verify is queued, unless three have been sent, in which case the status becomes ``FAILED``. A respond in ``SUCCEEDED``, ``FAILED``, ``DISABLED`` or ``INITIAL`` is ignored. A link fault returns the status to ``INITIAL`` and clearing ``PREEMPT_ENABLE`` or setting ``VERIFY_DISABLE`` to ``DISABLED``. Verification starts again from the first attempt when the condition ends, which is also how software restarts it after ``FAILED``. Every change of ``VERIFY_STATUS`` sets ``IRQ_STATUS`` bit 10 (``IRQ_MM_VERIFY``).

Verify and respond mPackets are sent only while ``TX_ENABLE`` is set, so with it clear the status stays ``VERIFYING`` and a respond stays queued. A valid verify received while ``PREEMPT_ENABLE`` is set queues one respond mPacket. A verify received while a respond is still queued is answered by that respond. A verify or respond is valid when its 60 bytes are zero, its mCRC is right and the terminate follows the mCRC. An invalid one is discarded and not counted.

Receive
-------

While ``PREEMPT_ENABLE`` is clear, every frame goes to the express MAC as on a port without the sublayer. An mPacket with an SMD other than the SFD then counts as ``RX_PREAMBLE``, and no respond is sent.

While it is set, each mPacket is passed by its delimiter:

.. list-table::
   :header-rows: 1

   * - Delimiter
     - Outcome
   * - SFD
     - to the express MAC, untouched also between the fragments of a preemptable frame
   * - SMD-Sn
     - opens a preemptable frame with frame count n in the preemptable MAC; a frame that was open is dropped and counted in ``MM_ASSEMBLY_ERR``
   * - SMD-Cn with an open frame, n its frame count and the next fragment count
     - appended to the open frame, counted in ``MM_FRAG_RX``
   * - SMD-Cn with an open frame and another frame count or fragment count
     - the open frame is dropped and counted in ``MM_ASSEMBLY_ERR``, the mPacket is discarded
   * - SMD-Cn with no open frame
     - discarded, counted in ``MM_SMD_ERR``
   * - SMD-V, SMD-R
     - to the verify process, never to a MAC
   * - any other byte
     - discarded, counted in ``MM_SMD_ERR``

A bad byte among the first five after the start character counts ``RX_PREAMBLE``, and a sixth byte that is neither ``0x55`` nor an SMD-C, or a seventh that is no known delimiter, counts ``MM_SMD_ERR``.

At the end of a start or continuation mPacket the preemptable MAC compares the CRC of every frame byte received so far with the last four bytes. If they equal the FCS, the frame ends and is checked and counted like any frame. If they equal the mCRC, the fragment ends and the frame stays open for its next continuation. Otherwise the frame ends with ``RX_FCS_ERR``. A fragment can end after any octet. A fragment that ends with a valid mCRC must hold at least 60 frame bytes, the smallest the standard lets a transmitter send (64 octets with the mCRC at ``addFragSize`` 0), and a continuation must hold at least 60 frame bytes whatever it ends with. A shorter one drops the frame and counts ``MM_ASSEMBLY_ERR``. A frame that ends whole after at least one continuation is counted in ``MM_ASSEMBLY_OK`` as well as in ``RX_FRAMES``. The other receive checks (code errors, ``MAX_FRAME`` over the reassembled length, runt) apply to the reassembled frame. An open frame stays open while express frames, verify and respond mPackets and idle pass, however long.

The beats of a frame run on across its fragments. The bytes at the end of a fragment that do not fill a beat are kept and lead the first beat of the next continuation, so every beat but the last carries 8 bytes. A fragment of n bytes that follows r kept bytes gives floor((r + n) / 8) beats, which is at least 7 for the smallest fragment (a start fragment of 60 to 63 bytes gives exactly 7). A beat other than the last leaves 2 cycles after the line word that holds the fifth byte after its own last byte, and the eop beat of a frame 3 cycles after its terminate, as for a frame sent whole.

A continuation that keeps 5 to 7 bytes from the fragment before it, starts in lane 0 and follows the terminate of an express frame by 5 to 8 bytes gives its first beat in the cycle after that express frame's eop beat, with no idle cycle between. A transmitter keeps gaps of at least 9 bytes, so only idle removal between the partner and the port can bring the gap this short.

Clearing ``PREEMPT_ENABLE`` drops an open frame at once and counts ``MM_ASSEMBLY_ERR``. While the bit is clear the preemptable MAC takes no new mPacket, so the first mPacket after it is set again must be a start fragment, and a continuation before it is discarded and counted in ``MM_SMD_ERR``. A start or continuation whose delimiter was taken before the bit was cleared is received to its end. It ends its frame as a last fragment would, or drops the frame and counts ``MM_ASSEMBLY_ERR`` if it ends with a valid mCRC.

A dropped frame reaches its receive channel as an eop beat with status ``RX_ABORT`` after the beats it had delivered, and no receive error counter moves. Its status length is the bytes delivered plus one. A frame of fewer than 60 bytes in all is discarded in the channel as a runt, and a longer one makes its request and is dropped by the pipeline as a frame with a receive error. A reassembled frame reaches the pipeline like any frame of channel ``2p + 1``. Its ingress timestamp is that of the start character of its start fragment, and its eop beat comes 3 cycles after the terminate of its last fragment, as for a frame sent whole. The timestamp on the receive stream changes only with a ``sop`` beat, so continuations, discarded mPackets and verify or respond mPackets leave it unchanged.

Link fault and reset
--------------------

A link fault that begins while a fragment is on the line lets that fragment run to its end or to its next cut, as for any frame. A preemptable frame that is cut when a link fault is present, or that is waiting for its continuation when one begins, is not continued. The rest of its beats are taken from the stream and discarded, nothing more of it is sent, and it is counted in ``TX_UNDERRUN``. A received link fault drops an open preemptable frame in the receiver and counts ``MM_ASSEMBLY_ERR``. The partner of a port that receives local fault therefore drops its open frame as soon as the remote fault ordered sets reach it, and a partner that sees no fault drops it at its next start fragment, counting one assembly error either way. A queued verify or respond is cleared by a link fault.

A port reset clears the frame count, the verify process and any cut or open frame without counting. The line carries idle during reset. After it the partner receives the next start fragment with frame count 0, drops its open frame and counts ``MM_ASSEMBLY_ERR``, and a continuation from the partner that arrives before its next start fragment is discarded and counted in ``MM_SMD_ERR``. Verification starts again after reset.

Counters
--------

The counters are port counters.

.. list-table::
   :header-rows: 1

   * - Counter
     - Number
     - Event
   * - ``MM_ASSEMBLY_ERR``
     - 20
     - preemptable frame dropped in reassembly (frame count or fragment count mismatch, new start, fragment under 60 bytes, link fault, ``PREEMPT_ENABLE`` cleared)
   * - ``MM_SMD_ERR``
     - 21
     - mPacket discarded for an unknown SMD or a continuation with no open frame
   * - ``MM_ASSEMBLY_OK``
     - 22
     - frame received from two or more fragments without error
   * - ``MM_FRAG_RX``
     - 23
     - continuation fragment accepted
   * - ``MM_FRAG_TX``
     - 24
     - continuation fragment sent
   * - ``MM_HOLD``
     - 25
     - rising edge of ``hold_request`` while preemption is active

Registers
---------

The registers of port p (0 to ``NUM_PORTS - 1``) sit at ``0x9000 + 0x100 * p``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x00``
     - ``MM_CTRL``
     - RW
     - 0
     - 0 ``PREEMPT_ENABLE``, 1 ``VERIFY_DISABLE``, 5:4 ``ADD_FRAG_SIZE``, 8 ``FAST_TIMER`` (verify time in units of 1,024 cycles, for tests)
   * - ``0x04``
     - ``MM_VERIFY_TIME``
     - RW
     - 10
     - 7:0 verify time in milliseconds, 1 to 128
   * - ``0x08``
     - ``MM_STATUS``
     - RO
     - 0
     - 2:0 ``VERIFY_STATUS``, 4 ``PREEMPT_ACTIVE``, 5 ``HOLD`` (``hold_request`` in effect)

Other offsets of the region, and the ports that do not exist in the build, return ``SLVERR``. A change of ``MM_CTRL`` takes effect at the next frame start. ``ADD_FRAG_SIZE`` is read when a fragment boundary is checked, so it should only be changed while preemption is not active. ``MM_VERIFY_TIME`` is read when a verify mPacket is sent.
