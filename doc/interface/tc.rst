One-step transparent clock
==========================

Every network port acts as the egress of an end-to-end one-step transparent clock. When a one-step PTP event message leaves a network port, the residence time of the frame in the bridge is added to the message's correction field. The FCS, and the mCRC of every fragment of a preempted frame, is computed over the corrected bytes. Frames toward the host are passed to it unchanged.

Messages corrected
------------------

A frame is corrected on a network port when all of the following hold:

* it was found to be PTP at ingress (ethertype ``0x88F7``, or UDP destination port 319 over IPv4 or IPv6), after at most two VLAN tags and an R-TAG;
* its ``messageType`` (low four bits of PTP octet 0) is 0 (Sync), 1 (Delay_Req), 2 (Pdelay_Req) or 3 (Pdelay_Resp);
* its ``twoStepFlag`` (bit 1 of PTP octet 6) is clear;
* it reaches the end of its correction field (P + 16 octets or more, see Positions);
* it is not a host frame with a directed port mask.

A two-step message, every general message, a PTP message on UDP port 320, a frame shorter than P + 16 octets and a directed host frame leave the port as they would without the transparent clock. A host frame without a directed mask is corrected like a frame from a network port, its ingress count being taken when its first word after the prefix is accepted.

Residence time
--------------

The bridge keeps an elapsed count of nanoseconds and 16 bits of fraction that runs at the trimmed rate of the time base and is never set or adjusted. Let I be the count of the cycle in which the frame's start character was on its ingress ``gmii_rxd``, with the ingress port's ``RX_TS_OFFSET`` added to its nanoseconds, and E the count of the cycle in which the frame's start character is on the egress ``gmii_txd`` (for a preempted frame, that of its start fragment), whatever the start lane. Both are taken as 48-bit values, nanoseconds in bits 47:16 and the fraction in bits 15:0. The residence in scaled nanoseconds (nanoseconds times 2^16) is

    R = (E + TX_TS_OFFSET * 2^16 - I) mod 2^48

with ``TX_TS_OFFSET`` the egress port's signed offset. R is a value from 0 to 2^48 - 1, so a residence that comes out negative through the offsets wraps to a large positive value. The correction field (PTP octets 8 to 15, most significant octet first) becomes

    C' = (C + R) mod 2^64

C being read as an unsigned 64-bit value, which is the same as signed addition with wrap. Every other octet of a PTP over Ethernet message is left alone.

Positions
---------

Offsets below count from the first octet of the destination address of the frame as transmitted, after every VLAN tag push, pop or rewrite and every R-TAG insert or strip on that port. Let P be the offset of PTP octet 0, which is the first octet after the ethertype ``0x88F7`` or the first octet of the UDP payload.

.. list-table::
   :header-rows: 1

   * - Field
     - Octets
   * - correction field
     - P + 8 to P + 15
   * - ``messageLength`` (L)
     - P + 2 to P + 3
   * - UDP checksum
     - P - 2 to P - 1
   * - trailer
     - P + L to P + L + 1

For an untagged PTP over Ethernet frame P is 14 and the correction field is octets 22 to 29.

UDP
---

A correction over UDP leaves the UDP checksum field alone wherever it can. The frame has a trailer when its UDP length, as received, equals L + 10, so that exactly two octets follow the PTP message in the datagram.

.. list-table::
   :header-rows: 1

   * - Encapsulation
     - Trailer
     - Action
     - ``TC_NO_UPDATE``
   * - IPv4
     - yes
     - correction updated, trailer adjusted, checksum unchanged (zero stays zero)
     - no
   * - IPv4
     - no
     - correction updated, UDP checksum set to zero
     - no
   * - IPv6
     - yes
     - correction updated, trailer adjusted, checksum unchanged
     - no
   * - IPv6
     - no
     - frame sent unchanged
     - counted

The trailer adjustment keeps the ones' complement sum of the datagram unchanged. Let c0 to c3 be the correction field before the update as four 16-bit words, most significant octet first, c0'...c3' after it, and T the trailer read as a 16-bit value, first octet as the high octet when L is even and as the low octet when L is odd. The new trailer T' is the value from ``0x0001`` to ``0xFFFF`` for which

    T' = T + (c0 + c1 + c2 + c3) - (c0' + c1' + c2' + c3')   (mod 0xFFFF)

and it is written back in the order T was read. Note that T' is never ``0x0000``, so a trailer of zero becomes ``0xFFFF`` even when R is zero. The trailer is adjusted whatever the value of the UDP checksum. It is left alone when L is under 44 or the frame ends before its second octet, and the correction is still updated.

Counter
-------

``TC_NO_UPDATE`` (port counter 27) of the egress port counts every frame that would be corrected but is sent unchanged because it is IPv6 without a trailer. It counts once for each port the frame leaves, when the frame starts on that port, whether or not it is later cut off by an underrun.
