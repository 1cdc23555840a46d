Flow meters
===========

The bridge has ``METER_COUNT`` flow meters (1,024 in the default build). Each is a two-rate three-color marker as defined by MEF 10.3, with a committed rate ``CIR`` and burst ``CBS``, an excess rate ``EIR`` and burst ``EBS``, color-blind or color-aware operation, the coupling flag, drop-on-yellow and mark-all-frames-red. A stream filter names the meter that its frames use.

Frames that are metered
-----------------------

A frame is metered when its stream filter names a meter below ``METER_COUNT``, no earlier rule has discarded it (receive error, no buffer, VLAN drop, filter or gate) and it is not a frame with a directed mask, a frame to a link-local address or a PTP frame trapped to the host. A frame that is not metered takes no tokens, keeps the color green and is counted in no meter counter. A metered frame that a later rule drops (no destination, admission, replication and elimination) has taken its tokens and is counted by its color.

A metered frame leaves the meter green, yellow or red. A red frame is dropped. A yellow frame is dropped when the meter's ``DROP_YELLOW`` is set. Both drops count in ``DROP_METER`` (port counter 18) of the ingress port. A frame that is forwarded keeps its color to the egress editor, which may remark its priority and DEI by color.

Time and units
--------------

Meters use the cycle count as their clock. The meter time of a frame is the number of cycles from the first cycle after reset to the cycle in which the frame was picked by the pipeline (cycle 0 of its slot), and the meter time of a table command is the cycle of its maintenance slot. Frames and commands are applied to a meter in slot order.

Bucket levels and rates are fixed-point numbers in units of 2^-24 byte. A rate is bytes a cycle with 4 integer and 24 fraction bits, so its field holds ``round(bit_rate / 8 / 390.625e6 * 2^24)``. The largest rate is just under 16 bytes a cycle (about 50 Gb/s), and one unit is about 186 b/s.

.. list-table::
   :header-rows: 1

   * - Rate
     - Bytes a cycle
     - Field value
   * - 100 Mb/s
     - 0.032
     - ``0x0083127`` (536,871)
   * - 1 Gb/s
     - 0.32
     - ``0x051EB85`` (5,368,709)
   * - 10 Gb/s
     - 3.2
     - ``0x3333333`` (53,687,091)
   * - 25 Gb/s
     - 8
     - ``0x8000000`` (134,217,728)

Bursts are whole bytes, up to 1,048,575. A frame's length ``L`` is counted from the destination address to the FCS, which is the stored length plus 4.

Marking
-------

Each meter holds a committed level ``Bc``, an excess level ``Be`` (both in units of 2^-24 byte), the meter time ``t0`` of its last update and the sticky ``MARK_RED`` state. With ``C = CBS * 2^24``, ``E = EBS * 2^24`` and ``N = L * 2^24``, a frame at meter time ``t`` is marked as follows, in exact integer arithmetic:

1. Refill. ``d = t - t0`` is the exact number of cycles since the last update, whatever it is. ``Rc = d * CIR`` and ``Re = d * EIR``. When ``Bc + Rc >= C`` the committed level becomes ``C`` and the overflow is ``O = Bc + Rc - C``; otherwise it becomes ``Bc + Rc`` and ``O = 0``. The excess level becomes ``min(E, Be + Re + O)`` with the coupling flag set and ``min(E, Be + Re)`` with it clear.
2. Input color. In color-blind mode every frame is green. In color-aware mode a frame is yellow when ``DEI_YELLOW`` is set and its DEI is 1, or when bit ``p`` of ``YELLOW_PCP`` is set for its priority ``p``, and green otherwise. Priority and DEI are the ones used for forwarding: those of the C-tag, and the port's ``DEFAULT_PCP`` and DEI 0 for an untagged or S-tagged frame.
3. Color. When ``MARK_RED_ENABLE`` and ``MARK_RED`` are both set the frame is red. Otherwise a green input frame with ``N`` at most the committed level is green, and the committed level falls by ``N``. Otherwise a frame with ``N`` at most the excess level is yellow, and the excess level falls by ``N``. Any other frame is red.
4. Sticky state. A red frame sets ``MARK_RED`` when ``MARK_RED_ENABLE`` is set. Only a table write clears it.
5. The levels are stored with ``t0 = t``. A yellow frame dropped by ``DROP_YELLOW`` has taken its tokens from the excess level.

A red frame takes no tokens, but the refill of step 1 is kept. The levels never exceed ``C`` and ``E``. The refill does not depend on how often the meter is updated, so a meter idle for any time refills to full and no further. The unit refreshes idle meters in pipeline slots that carry no metered frame, which keeps this exact. Envelopes, ranks and the ``CIRmax`` and ``EIRmax`` limits of MEF 10.3 are not provided, so with coupling the excess bucket takes the whole overflow.

One meter may be hit by frames of any ports in consecutive cycles, and every frame sees the levels left by the frame before it.

Meter table
-----------

Meters are table 6 of the table commands, with the meter number in ``TBL_INDEX``. Operation 1 writes a meter's configuration and operation 0 reads it with its state. Any other operation, or an index at or above ``METER_COUNT``, ends with status 3 (bad argument) and changes nothing.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - ``TBL_DATA0``
     - 27:0
     - ``CIR``, bytes a cycle, 4.24 fixed point
   * - ``TBL_DATA1``
     - 27:0
     - ``EIR``, bytes a cycle, 4.24 fixed point
   * - ``TBL_DATA2``
     - 19:0
     - ``CBS``, bytes
   * - ``TBL_DATA3``
     - 19:0
     - ``EBS``, bytes
   * - ``TBL_DATA4``
     - 0
     - ``COLOR_AWARE``
   * - ``TBL_DATA4``
     - 1
     - ``COUPLING``
   * - ``TBL_DATA4``
     - 2
     - ``DROP_YELLOW``
   * - ``TBL_DATA4``
     - 3
     - ``MARK_RED_ENABLE``
   * - ``TBL_DATA4``
     - 4
     - ``DEI_YELLOW``
   * - ``TBL_DATA4``
     - 15:8
     - ``YELLOW_PCP``, bit ``p`` makes priority ``p`` yellow in color-aware mode
   * - ``TBL_DATA4``
     - 16
     - ``MARK_RED`` sticky state (read only)
   * - ``TBL_DATA5``
     - 31:0
     - committed level, bits 31:0 (read only)
   * - ``TBL_DATA6``
     - 31:0
     - excess level, bits 31:0 (read only)
   * - ``TBL_DATA7``
     - 11:0, 27:16
     - committed level bits 43:32, excess level bits 43:32 (read only)

Other bits are ignored on a write and read as zero. A write sets the committed level to ``C``, the excess level to ``E``, ``t0`` to the command's meter time, and clears ``MARK_RED``. A frame picked before the write's slot is marked with the old configuration and levels, and a frame picked after it with the new ones.

A read returns the configuration and the levels refilled by step 1 to the command's meter time, without changing the meter. That meter time is loaded into ``METER_READ_TIME``, so software or a model can compare the levels with its own. A read reflects exactly the frames picked before its slot.

After reset every meter has all fields and levels zero, so a frame sent to a meter that was never written is red.

Meter registers
---------------

The meter registers are at ``0x6000``. Other offsets of the region return ``SLVERR``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x000``
     - ``METER_INFO``
     - RO
     - build
     - 15:0 ``METER_COUNT``, 23:16 fraction bits of rates and levels (24), 31:24 integer bits of bursts (20)
   * - ``0x004``
     - ``METER_READ_TIME``
     - RO
     - 0
     - 31:0 meter time of the last meter table read, modulo 2^32

Meter counters
--------------

Every meter has a row of eight counters in the counter families (family 1). Each metered frame is counted once, in the cycle after its color is decided, with its length ``L``.

.. list-table::
   :header-rows: 1

   * - n
     - Counts
   * - 0
     - green frames
   * - 1
     - green bytes
   * - 2
     - yellow frames, dropped or not
   * - 3
     - yellow bytes
   * - 4
     - red frames
   * - 5
     - red bytes
   * - 6
     - frames dropped by the meter (red, and yellow under ``DROP_YELLOW``)
   * - 7
     - bytes of frames dropped by the meter

Counter families
================

The counter families hold 64-bit counters for stream filters, meters, recovery functions and sequence generation functions. Each entity (a filter, a meter, a function) has one row of eight counters, and each family defines what its counters count. Every family takes one update a cycle. Counters wrap at 2^64, are cleared only by reset and are not cleared by reads.

.. list-table::
   :header-rows: 1

   * - Family
     - Entities
     - Rows
   * - 0
     - stream filters
     - 1,024
   * - 1
     - flow meters
     - ``METER_COUNT``
   * - 2
     - recovery functions
     - 512
   * - 3
     - sequence generation functions
     - 512

A row is read whole. Software writes ``FAMILY_SELECT`` with the family and the row. The write is answered once the row has been copied into the sixteen ``FAMILY_COUNT`` registers, which then hold that snapshot until the next ``FAMILY_SELECT`` write. The 64 bits of every counter, and the eight counters of the row, are taken at one point in the row's sequence of updates, so a frame that updates the row in the cycle of the copy is in all sixteen words or in none, and a carry out of bit 31 is never split between them. A copy waits for a cycle in which the family has no counter update. A maintenance slot carries no update in the filter, meter and generator families. The recovery family holds each row in two parts whose sum is the row, and takes up to two updates a cycle, one for each part (two recovery functions deciding one frame). A copy of that family reads each part in a cycle in which that part has no update, and the maintenance slots, which carry at most one update of the family (a scan visit), give it one part each. A copy of any family is therefore taken by the second maintenance slot after the write, and the write is answered no later than 340 cycles after it is taken in a build of eight ports and 45 cycles in the four-port build, at every frame load the receive rules allow.

During initialization a ``FAMILY_SELECT`` write loads zeros. A family or row that does not exist answers ``SLVERR`` and leaves the snapshot unchanged.

The counter family registers are at ``0x3000``. Other offsets of the region return ``SLVERR``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x000``
     - ``FAMILY_SELECT``
     - RW
     - 0
     - 12:0 row, 17:16 family; a write copies the row
   * - ``0x100 + 8n``
     - ``FAMILY_COUNT_LO[n]``
     - RO
     - 0
     - counter n of the snapshot, bits 31:0
   * - ``0x104 + 8n``
     - ``FAMILY_COUNT_HI[n]``
     - RO
     - 0
     - counter n of the snapshot, bits 63:32

Color remarking
===============

The egress editor of every network port can rewrite the priority and DEI of a frame by its meter color. Remarking applies to every frame that leaves the port with a C-tag, whether the tag was received or pushed, and takes the frame's priority and DEI as they would otherwise be sent. Frames that leave untagged, frames from the host with a directed mask and frames to the host are not remarked. A frame that no meter has marked is green.

The remark registers of port p (0 to ``NUM_PORTS - 1``) are at ``0xA000 + 0x100 * p``. Other offsets of the region, and the ports that do not exist in the build, return ``SLVERR``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x00``
     - ``REMARK_CTRL``
     - RW
     - 0
     - 0 green remark enable, 1 yellow remark enable
   * - ``0x04``
     - ``REMARK_GREEN``
     - RW
     - ``0x76543210``
     - 4k+2:4k priority and 4k+3 DEI sent by a green frame of priority k
   * - ``0x08``
     - ``REMARK_YELLOW``
     - RW
     - ``0xFEDCBA98``
     - 4k+2:4k priority and 4k+3 DEI sent by a yellow frame of priority k

When the enable of the frame's color is clear, the tag carries the frame's own priority and DEI. A red frame never reaches the editor. A register write applies to the frames that start in the editor after the write is answered.
