=====================
Stream identification
=====================

Stream identification (``nt_stream_id``) looks up every picked frame in the stream table beside the forwarding lookups and hands its result to the record in cycle 7. It takes one lookup a cycle and never stalls. Software commands run in an insert engine that shares the table with the lookups, reads only in maintenance slots and writes through the table's own write port, which frames never use.

.. list-table::
   :header-rows: 1

   * - Module
     - Work
   * - ``nt_stream_id``
     - slot RAMs, stash, handle records, clearing after reset, port sharing
   * - ``nt_stream_id_lookup``
     - key of the frame, both hashes, bucket and stash compare, handle record read
   * - ``nt_stream_id_engine``
     - table commands: find, update, delete, kick search steps, stash, reads and writes by index
   * - ``nt_stream_id_path``
     - kick path: victim choice, path positions, victim hash, the path RAM and the moves
   * - ``nt_stream_id_regs``
     - register region ``0x4000``: port configuration, command key registers, table status
   * - ``nt_stream_id_pkg``
     - key, entry and record types, the hash function, key and record word layouts

Storage
=======

Each way is four RAMs of ``S / 8`` words, one a slot, read with one address so that a bucket comes out in one access. A slot word is 319 bits: the valid bit, the 305-bit key and the 13-bit handle. The stash is 16 entries of flip-flops. The handle records are one RAM of ``S`` words of 67 bits. All RAMs are ``nt_ram_1r1w``. After reset the unit writes zero to every slot word and record, one row of every RAM tile a cycle, and raises ``clear_done`` after 128 cycles in every build. The stash valid bits are reset directly.

The key is held in one layout for every type. A MAC key keeps ``{VID, MAC}`` in the low 60 bits of the source address field, and the unused fields of every type are zero, so one comparator serves all types and equal keys always hash alike.

Lookup stages
=============

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - the port and header fields of the pick are registered
   * - 1
     - port configuration, key type, key without the VID, both CRC remainders of that key
   * - 2
     - the VID's share of each remainder is added, both buckets are read
   * - 3
     - the buckets come out of the RAMs and are registered
   * - 4
     - eight slot compares and 16 stash compares of the whole key, handle select
   * - 5
     - handle record read
   * - 6
     - result formed and registered
   * - 7
     - ``out_hit`` and ``out_result``

The classified VID (``in_vid``) is ready late in cycle 1 because it comes out of the port's PVID and the tag. The remainders are linear in the key, so the unit hashes the rest of the key in cycle 1 and adds the VID's share, an exclusive-or of at most 12 bits a remainder bit, in cycle 2. A frame whose port selects no key type is still carried through the stages and misses.

Insert engine
=============

A command arrives in the maintenance slot that ``nt_maint_sched`` gives it and is answered once through ``rsp_valid``. The engine latches the key registers in that slot and holds them for the whole command. It reads the table in a cycle whose slot two cycles earlier was a maintenance slot, because that slot carries no lookup to the read port, and reads a handle record five cycles after a maintenance slot for the same reason. The read port is never taken from a frame.

Every key command first reads both buckets and compares the stash, as a lookup does. A lookup, delete or update then answers. A new key goes to a free slot of its buckets when there is one. Otherwise the engine searches a kick path with reads only: for each victim it hashes the victim's key for the other way, reads that bucket and either finds a free slot there or picks the next victim. Each victim is written into a 64-entry path RAM as it is picked, and its position into a register array that the next picks compare against, so no position is used twice. When a path is found the engine walks it backward. It reads the last victim from the path RAM and writes it into the free slot, then writes each earlier victim into the slot of the one after it, and finally writes the new key into the first victim's slot. Each write is the new place of one entry and overwrites only an entry that has already been written at its own new place. The moves read nothing from the table, so they go on at two cycles a move whatever the frames do. When no path is found within 64 victims the key goes to the stash, and when the stash is full nothing has been written and the command answers ``TBL_FULL``.

Victim choice follows the rule in the interface reference. Each step starts at a slot taken from hash remainder bits, because a start slot fixed by the step number sends many walks around the same few entries and leaves the largest build short of 90%.

A delete that frees a bucket slot takes back a stash entry that belongs there. While the command's find data are out of the RAMs, the engine compares both buckets of the key with the buckets of every stash entry, which it keeps in flops beside the stash when it places an entry there, so nothing is hashed again and no RAM is searched. When the key was found in way ``w`` and a stash entry belongs to the same bucket of that way, the delete writes that entry into the found slot in place of an invalid word, clears the stash slot two cycles later and then answers. A lookup reads the buckets two cycles before it compares the stash, so a lookup that read the bucket before the write still finds the entry in the stash, and one that read it after finds it in the bucket. Since a key goes to the stash only when both its buckets are full, and only a delete frees a slot, every stash entry has both buckets full after each command.

``irq_table`` pulses for one cycle when an add ends in the stash or with ``TBL_FULL``.

Command time
------------

A command's first table read takes the slot that started it, because that slot left the read port free two cycles later, when the engine reads. Every command but a kick search therefore answers within 9 cycles of its slot (5 for a lookup, delete, update or add into a free slot, at most 7 for a handle record read and for a delete that takes back a stash entry). A kick search needs a maintenance slot for each further read, and between the read of one victim and the next the engine spends two cycles picking the victim and hashing its key, so slots that come in a run are used one in three. The bound of the interface reference counts the worst case of both: the fewest maintenance slots the arrival rule of the ports leaves, all of them in runs.

Rules
=====

1. A key is held in one place. During a move it is held in two places with the same handle, from the write of its new place to the write that overwrites its old place, which is two cycles later.
2. Every entry of way ``w`` sits in the bucket that ``h_w`` of its key gives.
3. A key that is held before and after a command is found by every frame, whatever the command moves. A move writes the new place before the old place is overwritten, moves involve only the two ways, and a lookup reads both buckets in one cycle.
4. An add that answers ``TBL_FULL``, and every command that answers other than ``TBL_OK``, leaves the table and the stash exactly as they were.
5. Commands run one at a time. A command starts only while the engine is idle and is answered exactly once, never in the slot of a new command, so a delete never meets a half-finished insert.
6. The engine reads the table only in cycles that a maintenance slot left free, and a frame and a command never read the table or the handle records in the same cycle.
7. Random keys fill every build (1,024, 4,096 and 8,192 entries) to at least 90% of its entries before the first ``TBL_FULL``. This is review case R3.
8. Clearing after reset takes 128 cycles in every build.
9. A command answers within the bound of the interface reference: 9 cycles after its slot, or ``32 v + 176`` cycles for a kick search of ``v`` victims.

The bound checker ``nt_stream_id_check`` asserts rules 1, 2, 4, 5, 6 and 9 and the end of clearing. Rule 9 holds only while the frames keep the arrival rule of the ports. Every top-level test keeps it, and so does the full-load phase of the unit test, while the random picks of the other phases leave more maintenance slots on average without keeping the rule in every window. Rule 1 is checked on every lookup: at most one of the 24 compares matches, or two within six cycles after a move. It is also checked on every command find, where exactly one or no compare may match. Rule 2 is checked on every table write of a valid entry against the hash of the key written. Rule 4 is checked as no write of any kind between the start and a failed answer of a command.

Verification
============

The unit testbench ``tb_nt_stream_id`` drives the unit alone: frames in the picked cycles, the classified VID a cycle later, and commands in maintenance slots as ``nt_maint_sched`` gives them. Its reference is a map from the 320-bit key of the interface reference to the handle, and the handle records that it wrote. It builds each frame from a key through the port configuration (port 0 null and IP with ports, port 1 source MAC without IP, port 2 null and IP without ports, port 3 nothing, the host source MAC and IP with ports) and checks every lookup result in cycle 7. A lookup of the key of a command in flight may give the old or the new result. Every other lookup must give exactly the reference result.

The test covers the register region (reset values, masks, read-only status, ``SLVERR``), record writes with reserved bits set and record reads, argument errors, each key type added, looked up by frames and by command, read by index, updated and deleted, and then these cases:

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus and check
   * - fill
     - random keys of all types with random handles, with frames in 60% of the cycles, until the first ``TBL_FULL``; the count must reach 90% of ``S``; every answer's stash index and interrupt must agree
   * - full table unchanged
     - after adds that end in four ``TBL_FULL`` answers in a row, every slot and stash entry is read back by index; each later add is followed by a full read, and those that answer ``TBL_FULL`` must leave every entry, key, handle and valid bit as it was; each read also checks that every key is held once and with its reference handle
   * - moves under frames
     - ``S / 16`` deletes to make room, then ``S / 16`` adds while frames are picked in 85% of the cycles and in every cycle in which the engine moves entries; every victim of a kick path becomes a hot key, looked up in 40% of the frames; none may be missed
   * - full load and churn
     - frames at the full load of the arrival rule: eight ports and the host, each requesting as often as the rule allows, and all falling quiet together now and then so that requests come back in bursts and maintenance slots in runs; adds until the stash is full, deletes down to 85% of ``S``, then ``4 S`` pairs of a delete and an add of random keys, and adds up to 90%; no add may be refused, the stash must drain to empty, every key taken back from the stash becomes a hot key, every command must answer within its bound, and at the end every stash entry must have both buckets full by the interface reference's hash

.. list-table:: Fill before the first ``TBL_FULL`` (seed 1)
   :header-rows: 1

   * - Build
     - Make target
     - Default simulator
     - Verilator
   * - 1,024 entries
     - ``make test-stream_id_min``
     - 1,012 (98.8%)
     - 1,015 (99.1%)
   * - 4,096 entries
     - ``make test-stream_id``
     - 3,969 (96.8%)
     - 3,964 (96.7%)
   * - 8,192 entries
     - ``make test-stream_id_max``
     - 7,908 (96.5%)
     - 7,886 (96.2%)

The two simulators draw different random keys from one seed, so the figures differ. Each run prints its figure.

Known weaknesses
================

The port fields of an IP key are chosen per port (``IP_PORTS``), not per entry, so one port cannot mix streams identified with and without their UDP ports.

The testbench reads the engine's victim key, move state and the key taken back from the stash by hierarchical reference to choose which keys to look up and when to pick frames, and counts the victims of a search there to choose the bound it checks. It takes no expected value from the design.
