Stream identification
=====================

Stream identification maps a frame to a stream handle by its header, as in the stream identification functions of IEEE 802.1CB. Each frame is looked up under one key type chosen from its ingress port's configuration and its content. A hit gives the handle and the handle's record, which names the stream filter, the replication and elimination functions, the R-TAG actions and the split mask used by the later stages. A miss leaves the frame without a stream. Frames with a directed mask, frames to link-local addresses and PTP frames trapped to the host are not identified.

Key types
---------

.. list-table::
   :header-rows: 1

   * - Type
     - Name
     - Key fields
   * - 1
     - null stream identification
     - destination MAC address, VID
   * - 2
     - source MAC identification
     - source MAC address, VID
   * - 3
     - IP stream identification
     - IP version, source and destination address, DSCP, next protocol, UDP source and destination port

A frame that carries IPv4 or IPv6 is looked up under type 3 when its ingress port has ``IP_ENABLE`` set. Every other frame is looked up under the port's ``MAC_TYPE``, and not at all when that is 0 or 3. The VID of types 1 and 2 is the classified VID, which is the tag's VID for a frame with a non-zero VID in its C-tag and the port's ``PVID`` otherwise. The next protocol of an IPv6 frame is the one that follows its extension headers. A fragment other than the first is keyed without ports, with the IPv4 protocol or the next header field of its IPv6 fragment header as its next protocol, and it is not taken as UDP or PTP. The port fields hold the UDP ports of a UDP frame when the port has ``IP_PORTS`` set, and are zero otherwise, so a port that clears ``IP_PORTS`` identifies streams without their ports.

Every key is written as ten 32-bit words ``K0`` to ``K9`` (a 320-bit vector ``K``, bit 0 is bit 0 of ``K0``). Fields that a type does not use are zero, and bits not listed are zero.

.. list-table::
   :header-rows: 1

   * - Word
     - Types 1 and 2
     - Type 3
   * - ``K0``
     - MAC address bits 31:0
     - source address bits 31:0 (an IPv4 address, first octet in 31:24)
   * - ``K1``
     - 15:0 MAC address bits 47:32, 27:16 VID
     - source address bits 63:32
   * - ``K2``, ``K3``
     - zero
     - source address bits 127:64
   * - ``K4`` to ``K7``
     - zero
     - destination address bits 127:0, in the same order
   * - ``K8``
     - zero
     - 15:0 UDP destination port, 31:16 UDP source port
   * - ``K9``
     - 1:0 type
     - 1:0 type, 2 IPv6, 13:8 DSCP, 23:16 next protocol

MAC addresses are numbered as in the MAC table, with bits 47:40 the first octet on the wire. IPv6 addresses have their first octet in bits 127:120, and an IPv4 address fills bits 31:0 with the rest zero.

Table
-----

The table holds ``STREAM_TABLE_SIZE`` entries (``S``) as a two-way cuckoo hash with a stash. Each way has ``S / 8`` buckets of four slots, and the stash has 16 slots. An entry holds a valid bit, the whole key and a 13-bit handle, so a frame matches only entries of its own key. A key is held in one place, apart from the two cycles of a move described below. A key ``K`` can be held in bucket ``h0(K)`` of way 0, in bucket ``h1(K)`` of way 1 or in the stash, and a lookup compares all of them.

The two hash functions are CRC-32 remainders of ``K`` taken over bits 319 down to 0, with a zero initial value and no final inversion. Way 0 uses the polynomial ``0x04C11DB7`` and way 1 the polynomial ``0x1EDC6F41``. The bucket is the low ``log2(S / 8)`` bits of the remainder (9 bits in the default build).

.. code-block:: c

   uint32_t crc(const uint32_t k[10], uint32_t poly) {
     uint32_t r = 0;
     for (int bit = 319; bit >= 0; bit--) {
       uint32_t in = (k[bit / 32] >> (bit % 32)) & 1;
       uint32_t feedback = (r >> 31) ^ in;
       r <<= 1;
       if (feedback) r ^= poly;
     }
     return r;
   }

   h0 = crc(k, 0x04C11DB7) & (S / 8 - 1);
   h1 = crc(k, 0x1EDC6F41) & (S / 8 - 1);

Entry indices, used by the read operation and returned by the others, are ``bucket * 4 + slot`` in way 0, ``S / 2 + bucket * 4 + slot`` in way 1 and ``S + slot`` in the stash. Handle records are addressed as ``0x8000 + handle``. The handle must be below ``S``, so there is a record for every handle.

Handle records
--------------

A hit gives the handle and its record. Every record is zero after initialization, which names filter 0 and no replication, elimination, R-TAG or split action.

.. list-table::
   :header-rows: 1

   * - Word
     - Fields
   * - ``TBL_DATA0``
     - 9:0 stream filter
   * - ``TBL_DATA1``
     - 8:0 sequence generation function, 31 enable
   * - ``TBL_DATA2``
     - 8:0 individual recovery function, 31 enable
   * - ``TBL_DATA3``
     - 8:0 sequence recovery function, 31 enable
   * - ``TBL_DATA4``
     - 8:0 R-TAG insert port mask, 24:16 R-TAG strip port mask
   * - ``TBL_DATA5``
     - 8:0 split port mask

Operations
----------

Table 2 is the stream table. The key of an add, delete or lookup is ``K0`` to ``K7`` from ``TBL_DATA0`` to ``TBL_DATA7``, ``K8`` from ``ID_KEY_PORTS`` and ``K9`` from ``ID_KEY_CTRL``, and the handle of an add is ``ID_KEY_HANDLE``. Bits that the key's type does not use are taken as zero, so software need not clear them. A command takes these registers in the slot that starts it. A read or lookup that finds an entry loads ``ID_KEY_CTRL``, ``ID_KEY_PORTS`` and ``ID_KEY_HANDLE`` with the entry's fields when it answers, and returns ``K0`` to ``K7`` in ``TBL_DATA0`` to ``TBL_DATA7``. A read or write answers with its own index as the result index. Arguments are checked before the table is read, so a command that answers status 3 changes nothing.

.. list-table::
   :header-rows: 1

   * - Operation
     - Meaning
   * - 0 read
     - index below ``S + 16``: the entry, with ``ID_KEY_HANDLE`` bit 31 giving its valid bit (an empty slot reads as zero); index ``0x8000 + handle``: the handle record in ``TBL_DATA0`` to ``TBL_DATA5``; status 3 for any other index
   * - 1 write
     - index ``0x8000 + handle``: write the handle record from ``TBL_DATA0`` to ``TBL_DATA5``; status 3 for any other index
   * - 2 add
     - insert the key with its handle, or give a key already held the new handle in place; the result index is where the entry is; status 2 when it cannot be placed; status 3 for type 0 or a handle not below ``S``
   * - 3 delete
     - remove the key; the result index is where it was; status 1 when it is absent; status 3 for type 0
   * - 4 lookup
     - find the key; its index, key and handle, or status 1; status 3 for type 0
   * - 5 to 7
     - status 3

An add of a key that is not held places it by these rules, which decide the index it gets and when the table is full. ``c0`` and ``c1`` are the two 32-bit remainders of the new key, ``n = log2(S / 8)`` is the number of bucket bits, and ``r[n+1:n]`` names the two remainder bits above the bucket number.

1. The lowest free slot of bucket ``h0(K)`` of way 0, or else the lowest free slot of bucket ``h1(K)`` of way 1.
2. Otherwise a kick path is searched, starting with way ``w = 0``, bucket ``b = h0(K)`` and start slot ``c0[n+1:n]``. Step ``i`` (1 to 64) takes as victim the first slot of bucket ``b`` of way ``w``, trying the start slot and then the following slots cyclically (3 is followed by 0), that is not yet on the path. When all four are on the path the search fails. With ``r`` the victim's remainder for way ``1 - w`` and ``b'`` its low ``n`` bits, the path ends at the lowest free slot of bucket ``b'`` of way ``1 - w`` if it has one. Otherwise the search continues with ``w = 1 - w``, ``b = b'`` and the start slot ``r[n+1:n]`` XOR ``c1[2j+1:2j]``, where ``j = i mod 16``. The search fails after the 64th victim.
3. When a path is found, the last victim moves to the free slot, each earlier victim moves to the slot of the one after it, and the new key takes the slot of the first victim, which is the result index.
4. When the search fails, the key takes the lowest free stash slot. With the stash full the add ends with status 2 and the table is left exactly as it was.

A delete that frees a slot of bucket ``b`` of way ``w`` moves a stash entry whose key ``K`` has ``h_w(K) = b`` into the freed slot before it answers, the one in the lowest stash slot when there are several. The delete still answers with the index where the deleted key was. A delete from the stash, and every other command, moves nothing out of the stash. Because a key goes to the stash only when both its buckets are full, every stash entry has both its buckets full after every command, and the stash drains as deletes make room.

Commands and frames
-------------------

A move, a move out of the stash included, writes the entry at its new place before its old place is overwritten or cleared, and a lookup reads both buckets and the stash together, so a frame always finds a key that is held before and after a command, whatever the command moves. Between the two writes of a move the key is held in two places with the same handle, and a frame that sees both gets that handle. A frame picked before the slot that starts a command sees the table as it was before the command. A frame picked in or after the cycle in which the command answers sees it as the command left it. A frame picked in between finds the added, updated or deleted key either as before or as after the command. A write of a handle record takes effect for a frame as a whole, never for part of the record.

Command time
------------

A command is started by a maintenance slot, a cycle in which no frame is picked, and its answer is counted in cycles from that slot (cycle 0). Every command except an add that searches a kick path answers within 9 cycles, whatever the frames do, because its one table read uses the slot that started it.

The kick search of an add reads the table once for each victim, and each read needs a maintenance slot of its own at least three cycles after the slot of the read before it (four after the first). An add that searches ``v`` victims (1 to 64) answers within ``32 v + 176`` cycles, at most 2,224 cycles, while the ports and the host keep the receive rules. The bound follows from the arrival rule of the ports. In any ``n`` consecutive cycles the eight ports and the host make at most ``9 ceil(n / 10) + 8`` requests, so at least ``ceil((n - 1) / 10) - 16`` of those cycles are maintenance slots. A search that has not read its last victim ``n`` cycles after its slot has used at most ``3 v + 1`` of them, so ``n`` is at most ``30 v + 171``. The moves of a path that was found read nothing and take two cycles each. The four-port build leaves more maintenance slots, and the same bound holds.

Registers
---------

The stream identification registers are at ``0x4000`` plus the offset below. An offset not listed answers ``SLVERR``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x000 + 4 * p``
     - ``ID_PORT_CFG`` of port ``p`` (0 to 8)
     - RW
     - 0
     - 1:0 ``MAC_TYPE`` (0 none, 1 null stream identification, 2 source MAC identification, 3 none), 4 ``IP_ENABLE``, 5 ``IP_PORTS``
   * - ``0x040``
     - ``ID_KEY_CTRL``
     - RW
     - 0
     - ``K9`` of a command key: 1:0 type, 2 IPv6, 13:8 DSCP, 23:16 next protocol
   * - ``0x044``
     - ``ID_KEY_PORTS``
     - RW
     - 0
     - ``K8`` of a command key: 15:0 UDP destination port, 31:16 UDP source port
   * - ``0x048``
     - ``ID_KEY_HANDLE``
     - RW
     - 0
     - 12:0 handle, 31 valid (read-only, loaded by a read or lookup)
   * - ``0x04C``
     - ``ID_TABLE_STATUS``
     - RO
     - 0
     - 13:0 entries held, bucket and stash slots together; 20:16 stash entries held

Ports 0 to ``NUM_PORTS - 1`` and the host (8) have a configuration register. Those of ports that a build does not have read and write as storage but are never used.

``IRQ_STATUS`` bit 11 is set when an add places its key in the stash or ends with status 2.
