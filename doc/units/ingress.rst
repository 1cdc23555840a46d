=====================
Ingress and host port
=====================

The ingress block, ``nt_ingress``, turns each receive channel into requests for the classification pipeline. Every channel has its own parser, request builder and request queue, and one 8-bit cycle counter serves all channels. The host port, ``nt_host_port``, joins the two AXI4-Stream ports to the host receive channel and the host transmit stream.

.. list-table::
   :header-rows: 1

   * - Module
     - Work
   * - ``nt_ingress``
     - one parser, request builder and request queue a channel, arrival counter
   * - ``nt_parser``
     - header parse of one channel as its beats arrive
   * - ``nt_parser_capture``
     - one header field of up to eight bytes, taken from the beat stream by byte offset
   * - ``nt_host_port``
     - prefix removal and receive timing from ``s_axis``, prefix insertion toward ``m_axis``, port 8 counters

Parser
======

The parser sees the channel's beats, eight bytes a cycle, and keeps the previous beat. The two form a 16-byte window that covers the current beat and the one before it. It parses the frame as it arrives and never holds a beat back.

Layer 2 sits at fixed offsets and is decoded from beats 0 to 3 by a small state machine. It takes the addresses, up to two tags and an R-TAG, and finds the ethertype and the offset of the layer 3 header (14, 18, 20, 22, 24 or 28 bytes). Every header after that starts at an offset known only at run time. Such a header is read by capture units, each of which holds the offset of one field of up to eight bytes. A unit is armed with the field's offset and length by the decision that finds the header, and it takes the field in the beat that holds the field's last byte, from the window. Five units read the IP header and a sixth, the cursor, walks the headers behind it one at a time: IPv6 extension headers, UDP, the PTP header and the end of the PTP header.

The decision that arms a header is made in the beat that holds the field it depends on, and every header after layer 2 is at least eight bytes long. The next header therefore never starts before the current beat, and each of its fields is armed before its last byte arrives. A field is taken in exactly the beat that holds its last byte, and the values that feed a decision in that beat come straight from the window. The first IPv4 unit (bytes 0 to 7) always fires a beat before the second (bytes 8 to 15), which reads the IHL and fragment offset from registers. Every parse result is thus in registers at the end of the eop beat and is read in the next cycle.

The parser gives each capture unit the first and the last octet of its field, each one sum of the current offset, an extension header length and a constant, so the longest path runs from a capture unit's lane select through one such sum to the unit's beat registers.

Parse record
------------

Addresses and multibyte fields are in network order, so the first byte on the wire is in the top bits. IPv4 addresses sit in bits 31:0 of ``ip_src`` and ``ip_dst`` with the upper bits zero. A field not listed as always valid holds only when the flag beside it is set and ``truncated`` is clear.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``da``, ``sa``, ``link_local``
     - destination and source address; ``link_local`` is set for ``01-80-C2-00-00-00`` to ``01-80-C2-00-00-0F``
   * - ``tag_count``
     - number of tags parsed, 0 to 2
   * - ``ctag``
     - the first ethertype after the source address is ``0x8100``; this is the only tag that counts as a VLAN tag for forwarding
   * - ``stag``
     - the first ethertype after the source address is ``0x88A8``
   * - ``pcp``, ``dei``, ``vid``
     - fields of the outer tag, C or S (``tag_count`` of 1 or more)
   * - ``inner_vid``
     - VID of the second tag (``tag_count`` of 2)
   * - ``rtag``, ``rtag_seq``
     - an R-TAG (``0xF1C1``) follows the tags, with its sequence number
   * - ``ethertype``
     - the ethertype after the tags and the R-TAG
   * - ``ipv4``, ``ipv6``
     - a valid IP header follows (version 4 with IHL of 5 or more, or version 6)
   * - ``ip_src``, ``ip_dst``, ``dscp``
     - IP addresses and DSCP
   * - ``ip_proto``
     - IPv4 protocol, or the IPv6 next header after the skipped extension headers
   * - ``udp``, ``l4_sport``, ``l4_dport``
     - a UDP header follows the IP header, with its ports
   * - ``ecpri``
     - ethertype ``0xAEFE``, or UDP destination port ``ECPRI_UDP_PORT``
   * - ``ptp``
     - ethertype ``0x88F7``, or UDP destination port 319 or 320
   * - ``ptp_udp``
     - PTP over UDP on IPv4 or IPv6
   * - ``ptp_msg_type``, ``ptp_two_step``
     - messageType, and bit 1 of the first flagField octet
   * - ``ptp_offset``
     - byte offset of the PTP header from the first byte of the destination address, set with ``ptp`` and valid while ``ptp`` is set even in a ``truncated`` frame
   * - ``ptp_trailer``
     - PTP over UDP whose UDP length is the PTP messageLength plus 10, so the two octets after the message are the last two of the UDP payload
   * - ``truncated``
     - the frame ended before the last byte of a header field that the parser was waiting for; see below

A frame with ``ctag`` set is tagged for forwarding and an S-tagged frame is untagged, whatever follows its S-tag. After either outer tag a second tag is parsed only when its ethertype is ``0x8100``. A third tag, or an S-tag in second place, is not parsed and shows as ``ethertype``. An R-TAG is recognized after zero, one or two tags. Layers after an R-TAG are parsed as after any ethertype.

Headers and limits
------------------

IPv4 options are skipped by the IHL. A later IPv4 fragment (fragment offset not zero) is not parsed past the IP header. An IPv4 header of another version or with an IHL under 5 ends the parse, and ``ipv4`` stays clear.

IPv6 hop-by-hop options (0), routing (43), fragment (44) and destination options (60) headers are skipped, up to four of them (``IPV6_EXT_LIMIT``). A header of another type ends the chain. A fifth extension header is not skipped, and ``ip_proto`` then holds its type with ``udp`` clear. A fragment header whose offset is not zero ends the parse, and ``ip_proto`` holds its next header. The length of an extension header is taken from its length field, eight bytes for a fragment header, so a header of any length is skipped.

eCPRI over UDP is recognized by its destination port, ``ECPRI_UDP_PORT``, a parameter of ``nt_ingress`` and ``nt_parser`` with the default 44,798 (``0xAEFE``). No port is assigned to eCPRI, so a deployment sets the one its radio units use. PTP over UDP is recognized by destination port 319 or 320 only.

A header is needed when the parser has identified it and reads a field from it. The needed bytes are the addresses and ethertypes of layer 2 with every recognized tag and R-TAG, the first 20 bytes of a valid IPv4 header, the 40 bytes of an IPv6 header, the first eight bytes of each skipped extension header, the eight bytes of a UDP header and the 34 bytes of the PTP common header. A frame that ends inside any of them is ``truncated``. IPv4 options are needed only when a UDP header follows them. Nothing after the recognized ethertype is needed for eCPRI.

Request builder
===============

Cycle E below is the cycle of a channel's eop beat.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - sop beat
     - the timestamp and the host header are registered
   * - E
     - the eop status is registered; the parser takes its last fields
   * - E + 1
     - the parse result, the status, the sop fields and the frame handle from the buffer are joined and written to the request queue, unless the status is ``RX_RUNT``
   * - E + 2
     - the request is on ``req`` when the queue held nothing older
   * - until ``ready``
     - the request stays at the head of the queue

``arrival`` is the value of the cycle counter in cycle E + 2, the cycle the request is made. The counter is zero in the first cycle after reset. ``port`` is the channel number halved, or 8 for the host channel, and ``preemptable`` is set on odd channels.

Request queue
-------------

The queue holds three requests in a build of more than four ports and two in the four-port build (``REQ_QUEUE_DEPTH``), and it never refuses one. Every request is picked no later than 26 cycles after it is made (16 cycles with four ports), and the requests of one channel are spread so that the request after the ones already queued is written only once the oldest has left. The bound rests on the four steps below, for a line that keeps the receive rules of the interface reference (a start character in lane 0 or 4, at least five bytes from a terminate to the next start) and any ``MAX_FRAME``.

.. list-table::
   :header-rows: 1

   * - Step
     - Rests on
   * - arrival rule of a port and of a channel
     - the receive MAC and the reassembly rules as built, argued below; in the top-level tests ``nt_ingress_arrival_check`` asserts the spans of three and four requests of a port and the spans of each channel
   * - pick properties of the arbiter
     - ``make formal``, jobs ``ingress_arb-ports8`` and ``ingress_arb-ports4``
   * - pick bound of 26 and 16 cycles
     - the count below, from the two steps above
   * - queue depth from the pick bound and the channel rule
     - ``make formal``, jobs ``ingress_depth-ports8`` and ``ingress_depth-ports4``

Request points
^^^^^^^^^^^^^^

A byte of the line is named by its position, eight times the cycle plus the lane. Every request of a network port is made five cycles after the line cycle that holds the point that causes it, and belongs to one frame, whose request it is. A frame whose bytes reach the channel without a request (fewer than 60) is not counted.

.. list-table::
   :header-rows: 1

   * - Point
     - Frame whose request it is
   * - the character that ends an mPacket (terminate, or any other ending control character)
     - a frame sent whole, the last fragment of a reassembled frame, or a fragment whose mCRC follows a part word
   * - the last byte of the word at which an oversize frame is cut
     - the oversize frame
   * - the SMD of a start mPacket, or of a continuation whose counts do not match
     - the open frame, dropped
   * - a fault ordered set while a frame is open
     - the open frame, dropped
   * - the cycle after the terminate of a fragment that leaves its frame open while a fault is present
     - the open frame, dropped
   * - the line cycle two before the preemptable MAC finds ``PREEMPT_ENABLE`` clear while a frame is open
     - the open frame, dropped

A frame is open from the end of a fragment with a valid mCRC to its next continuation. The SMD of a lane-0 start lies in lane 6 of the start word, and that of a lane-4 start in lane 2 of the next word. The last point is one cycle after the terminate because the frame is found open one cycle after the fragment's end. A drop by clearing ``PREEMPT_ENABLE`` is not caused by the line, so its point is placed where a fault ordered set would have to be for a request in the same cycle. It lies one cycle after the terminate of the fragment at the earliest, and only the mPacket on the line in that cycle can hold bytes of a later request's frame, as for a drop by fault, so the facts and the arrival rule below take it unchanged. A dropped frame has delivered whole words only, so it makes a request only with 64 bytes or more.

Three facts about the line follow from the receive rules.

* An mPacket that starts at position s and carries D frame bytes has its terminate at s + D + 12, and the next start is at s + D + 17 or later, rounded up to a multiple of 4. No line cycle holds bytes of two mPackets.
* The mPackets of a frame that makes a request carry at least 60 frame bytes before its point. They therefore take at least 80 bytes from each start to the next one (77 rounded up for one mPacket, 60 + 2 × 17 for two or more), and the point lies at least 72 bytes after the frame's first start. The end of a whole frame of 64 bytes is the nearest case. A cut is later, because ``MAX_FRAME`` of 64 or more cuts at word 9 or later, and a drop follows a fragment of 64 frame bytes and its mCRC. A ``MAX_FRAME`` below 64 is taken up after the arrival rule.
* The receiver holds one preemptable frame at a time. A new start fragment ends the frame before it, so the frames of a preemptable channel follow each other on the line.

Arrival rule
^^^^^^^^^^^^

Any k + 2 consecutive requests of a port, on either of its channels, span at least 10k cycles. A port therefore makes at most ceil(n / 10) + 1 requests in any n consecutive cycles, and two of its requests can fall in one cycle (an express frame ended by a local fault ordered set while a preemptable frame is open).

Take requests r(0) to r(k + 1), with r(0) caused by a point in cycle b, so that r(0) is made in cycle b + 5. If r(0)'s frame ended or was cut by its own mPacket, cycle b lies in that mPacket, and of the frames of r(1) to r(k + 1) only the preemptable frame that is open can have a byte in cycle b or before. If r(0)'s frame was dropped, it was the open frame, and only the frame whose mPacket holds cycle b can have such a byte. In both cases at least k of these frames lie wholly after cycle b, so their first start is at 8b + 8 or later. By the second fact their mPackets take 80 bytes each from start to start, except the frame of the last of them, whose point lies at least 72 bytes after its own first start. The last point lies at 8b + 8 + 80(k - 1) + 72 or later, which is in cycle b + 10k or later, and r(k + 1) is made no earlier than r(0) + 10k.

The same count gives the rule of each channel. An express channel's requests are at least 10 cycles apart, because the next express frame lies wholly after the cycle of the point before. The host channel's requests are at least 10 cycles apart, because a host frame of 60 bytes or more takes ten words with its prefix and ``s_axis`` takes one word a cycle. For a preemptable channel take four consecutive requests r(0) to r(3) with r(0) in cycle b + 5. The frames of r(2) and r(3) lie after the frame of r(1) by the third fact. When the frame of r(1) lies wholly after cycle b as well, r(1), r(2) and r(3) come at least 10, 20 and 30 cycles after r(0). Otherwise r(0) was the drop of the open frame at the SMD of r(1)'s start fragment, or a drop by fault just before that start, and the SMD lies at 8b + 2 or later. The frame of r(1) then ends at 8b + 68 or later (60 frame bytes, the FCS and the terminate after the SMD and the byte that follows it), the next frame starts at 8b + 76 or later, and its point and that of the frame after it lie at 8b + 148 and 8b + 228 or later. Two consecutive requests of a preemptable channel are therefore at least 8 cycles apart, three span at least 18 cycles and four at least 28.

With ``MAX_FRAME`` below 64 the frame word that holds bytes 57 to 64 is already over the limit. A frame that makes a request on such a port is cut at that word, its eighth, or ends after a lane-4 start with its terminate in lanes 4 to 7 of the line word that holds the cut word's last byte. No frame stays open with 64 bytes, so no drop makes a request. A cut after a lane-0 start puts the point 71 bytes after the start, one byte before the terminate of a whole 64-byte frame, but that line word holds no ending character, so the mPacket runs into the next word. Either way the next start is at 8b + 12 or later, and the last point of the port count lies at 8b + 12 + 80(k - 1) + 71 or later, again in cycle b + 10k. Every request of a preemptable channel is then made by its own frame's mPacket, so its requests keep the spans of an express channel. The rule, the spans and the bound therefore hold for every ``MAX_FRAME``.

Pick bound
^^^^^^^^^^

In n consecutive cycles a port makes at most ceil(n / 10) + 1 requests and the host at most ceil(n / 10), so the eight-port build makes at most 9 ceil(n / 10) + 8 and the four-port build at most 5 ceil(n / 10) + 4.

Take a request R made in cycle t0 and still waiting at the end of cycle t0 + B, with B of 16 or more, and let t1 be the first cycle of the busy period that holds t0. No request is pending in cycle t1 - 1, so every request picked from t1 on was made in cycle t1 or later, and the pipeline picks a request other than R in every cycle from t1 to t0 + B. From cycle t0 + 16 R is aged, and so is the older head of its channel if R is not at the head. The picks in cycles t0 + 16 to t0 + B are then aged requests that come before R by age or by channel, made no later than t0. Every other pick is made no later than its own cycle. With n = t0 + 16 - t1, which is 16 or more:

* the n cycles from t1 to t0 + 15 hold R and all t0 + B + 1 - t1 picks, n + B - 14 requests;
* the n - 15 cycles from t1 to t0 hold R, the n - 15 picks of those cycles and the B - 15 aged picks, n + B - 29 requests.

For the eight-port build with B = 26 the first count needs n + 12 requests in n cycles, which 9 ceil(n / 10) + 8 allows only for n of 21 to 23, 31, 32 and 41. The second count then needs n - 3 requests in n - 15 cycles, that is 18 to 20 requests in 6 to 8 cycles, 28 and 29 in 16 and 17 cycles, and 38 in 26 cycles, against at most 17, 26 and 35. Neither count can be met, so R is picked by cycle t0 + 26. For the four-port build with B = 16 the first count needs n + 2 requests in n cycles, more than 5 ceil(n / 10) + 4 for every n of 16 or more, so R is picked by cycle t0 + 16. The count does not give 25 cycles for the eight-port build: 8 ports with two requests each and the host's one fill the 6 cycles of the second count for n = 21.

Queue depth
^^^^^^^^^^^

A request made in cycle t is written into the queue in cycle t - 1. Let c(0) to c(D) be consecutive requests of a channel, D being the depth. The write of c(D) finds c(0) gone when c(0) was picked by cycle c(D) - 2, which the pick bound gives when B is at most the span from c(0) to c(D) less 2. The spans of four requests (eight ports, depth 3) are 30 cycles for the express and host channels and 28 for a preemptable channel, against B = 26. The spans of three requests (four ports, depth 2) are 20 and 18, against B = 16. The ``ingress_depth`` jobs of ``make formal`` check this step on ``nt_fifo`` itself: a channel that writes with the spans of a preemptable channel, and a head that is taken at any time but no later than B cycles after it was made, never writes into a full queue. With a pick bound one cycle longer both jobs find a write into a full queue.

``nt_ingress_check`` asserts that no request is written into a full queue in every test. ``nt_ingress_arrival_check`` is bound only in the top-level builds, because the ingress testbench drives its channels faster than any line. It asserts for every port that three consecutive requests span at least 10 cycles and four at least 20, and the spans of each channel: 10 cycles between requests of an express or host channel, and 8, 18 and 28 cycles for two, three and four requests of a preemptable channel.

Host port
=========

From the host
-------------

``s_axis_tready`` is a register that follows ``init_done``, gated by ``rst_n``, so it is low in every reset cycle and until initialization ends. The channel has no back-pressure, so the port is otherwise always ready.

The first two words of a transfer are the prefix. Word 0 gives the host header, which goes with the frame's ``sop`` beat, and word 1 is ignored. Every later word is a frame word and is passed to the host receive channel exactly 3 cycles after the cycle it is accepted. The frame's timestamp is ``time_in.now`` of the cycle in which its first frame word is accepted. The eop beat comes 3 cycles after ``tlast`` is accepted, with ``status.length`` the number of bytes passed.

.. list-table::
   :header-rows: 1

   * - Frame bytes after the prefix
     - Status
     - Counter of port 8
   * - none (``tlast`` on a prefix word)
     - nothing passed to the channel
     - ``RX_RUNT``
   * - 1 to 59
     - ``RX_RUNT`` on the eop beat
     - ``RX_RUNT``
   * - 60 to ``MAX_FRAME - 4``
     - ``RX_OK``
     - ``RX_FRAMES``, and ``RX_BYTES`` by the length plus 4
   * - over ``MAX_FRAME - 4``
     - ``RX_OVERSIZE``
     - ``RX_OVERSIZE``

The limit is ``MAX_FRAME`` of port 8 less the FCS, because the host sends no FCS, and zero for a ``MAX_FRAME`` under 4. A frame over the limit is oversize even when it is shorter than 60 bytes, as on the network ports. Only a ``MAX_FRAME`` under 64 allows such a frame, and every frame with a byte after its prefix is then counted in ``RX_OVERSIZE``. The limit is registered from the port's configuration and is 1,996 bytes at reset. An oversize frame stops being passed at the word that takes it over the limit. That word is held and passed as the eop beat 3 cycles after ``tlast`` is accepted, and the words between are dropped. A first frame word that passes the limit is passed alone, as a beat with both ``sop`` and ``eop`` and the frame's timestamp. Counter events leave with the eop beat.

Toward the host
---------------

The host transmit stream is a sink with ``meta`` on the ``sop`` beat. When a ``sop`` beat is offered, the port holds it (``ready`` low) while it sends the two prefix words built from ``meta``, then passes the frame words. An output register holds the word on ``m_axis``, and it loads whenever it is empty or ``m_axis_tready`` is high, so the stream's ``ready`` follows ``m_axis_tready`` combinationally in the frame phase. A word is held unchanged while ``m_axis_tvalid`` is high and ``m_axis_tready`` low. ``m_axis_tvalid`` is gated by ``rst_n`` as well. ``TX_FRAMES`` and ``TX_BYTES`` (length plus 4) count a frame when its last word is accepted by the host. The ``err`` flag of the stream is not carried to the host, since the port has no user sideband.

Checkers
========

``nt_ingress_check`` is bound to ``nt_ingress``. It asserts the receive stream rules (``sop`` only between frames, full ``keep`` before ``eop`` and contiguous ``keep`` on it), the frame handle one cycle after every eop beat, the request build one cycle and the request two cycles after every eop beat that is not a runt, the ``arrival`` value, a request held unchanged until ``ready``, and a queue that never overflows. Its history is held in explicit registers because Verilator 5.052 mixed up the channels of ``$past`` inside a generate loop. ``nt_ingress_arrival_check`` is bound to ``nt_ingress`` in the top-level builds and asserts the arrival rule of the request queue section. ``nt_ingress_capture_check`` is bound to every capture unit and asserts that no field is armed after its last byte has passed. ``nt_ingress_parser_check`` is bound to every parser and asserts that the first two IP units never fire in one beat and that nothing is captured or armed outside the beats of a frame. ``nt_host_check`` is bound to ``nt_host_port`` and asserts the AXI4-Stream rules on both ports (data held while valid and not ready, ``tkeep`` full before the last word and contiguous on it), ``s_axis_tready`` low in reset and before initialization, the eop beat exactly 3 cycles after a frame's ``tlast``, and a transmit ``sop`` beat held with its ``meta`` until taken.

Verification
============

.. list-table::
   :header-rows: 1

   * - Test
     - Make target
     - What it checks
   * - parser
     - ``make test-parser``
     - every field of the parse record against scapy's dissection of 242 frames and 984 frames cut short at every length, and ``ptp_offset`` in copies of each whole PTP frame cut 0, 7, 8 and 15 octets after PTP octet 0, each sent back to back, with random gaps, and with random gaps and resets inside frames
   * - ingress
     - ``make test-ingress``, ``make test-ingress_min``
     - every request of 17 (or 9) channels with random frames, runts, gaps and arbiter picks, its exact cycle and ``arrival``, with a reset in mid-traffic; picks are rare in every other phase of 2,000 cycles, so the queues fill, and a full queue is always picked from before it could be written
   * - host
     - ``make test-host``
     - both host streams with random gaps on ``s_axis`` and random ``m_axis_tready``, prefix fields, receive timing, runts, oversize frames and the port 8 counters, frames of 60 and 100 bytes and runts with ``MAX_FRAME`` 0 to 4 and 64, a reset in mid-traffic and traffic waiting at the port from the first cycle after it

The parser's frames come from ``dv/tests/cases/parser/gen_parser_frames.py``, which writes ``parser_frames.txt`` with the expected fields and ``parser_frames.pcap`` with the whole frames. The expected values are scapy's field values. The script reads the PTP two-step flag from the flag bits as they are on the wire, because scapy's names for the two flag octets are swapped.
