=========================
Stream filters and gates
=========================

The stream filter and gate stage (``nt_filter_gate``) takes the record in cycle 7 of its slot and returns it in cycle 10 with the filter and gate verdict, the internal priority value and the flow meter. It never stalls. The filters are a table read once a frame, and the gates are records that a list engine keeps ahead of the time, so that a frame needs one record read and five time compares whatever its list holds.

.. list-table::
   :header-rows: 1

   * - Module
     - Work
   * - ``nt_filter_gate``
     - stage wrapper: ``FILTER_PORT`` registers, command routing and answer register, verdict merge, counter events
   * - ``nt_stream_filter``
     - filter table, SDU check, blocked-due-to-oversize state, filter commands
   * - ``nt_stream_gate``
     - time input register, time ring, gate lookup at the last-byte time, closed-due-to-invalid-receive state, eight engine banks
   * - ``nt_gate_engine``
     - one bank of 32 gates: visit pipeline, operational lists, gate records, swap and restart
   * - ``nt_gate_search``
     - first cycle start at or after a time, without a divide, one a bank
   * - ``nt_gate_cmd``
     - gate and gate list commands: admin lists and parameters, list check and copy, status
   * - ``nt_filter_gate_pkg``
     - record layouts and constants

Stages
======

.. list-table::
   :header-rows: 1

   * - Cycle
     - Frame slot
     - Filter command slot
   * - 7
     - filter read by ``rec.stream.filter``, time ring read by ``rec.arrival - 5``
     - filter read and write
   * - 8
     - SDU check, blocked state read and set, gate record read (bank ``gate % 8``, index ``gate / 8``), ``meter_early_*``
     - blocked state written, answer formed
   * - 9
     - five change-time compares, state select, invalid-receive state read and set, verdict merge
     - answer registered at the output
   * - 10
     - record out; MAC learn committed in ``nt_fdb`` unless ``discard``
     -
   * - 13
     - meter color joins the counter event (``late_rec``)
     -
   * - 14
     - ``filter_ev``
     -

A frame is checked when it is valid, not ``stream_bypass`` and not ``discard``. A frame that is not checked leaves the stage as it came and changes no state. Both sticky states live in flops and are read and written in the same cycle, so back-to-back frames of one filter or gate need no forwarding. A filter command reads and writes in cycle 7 of its own slot, which has no frame, and writes the blocked state in cycle 8, so frames and commands on one filter are ordered by their slots. Every table answer, of the filters and of the gates, is registered once more at the unit's output, so a filter command is answered in cycle 10 of its slot.

Last-byte time
==============

The unit registers the PTP time and ``jump`` at its input, and every part of the unit takes them from there, a cycle late. The time ring holds the PTP time of each of the last 64 cycles and is written every cycle with the registered time, at the cycle counter less one, so each entry holds the time of its own cycle. The counter is zero in the first cycle after reset, as the arbiter's is, so the last byte of a frame is the cycle ``arrival - 5`` and its time is one RAM read away. The look-back is at most 45 cycles (5 of receive, 32 of arbitration wait, 8 to the gate read), inside the ring's 64.

Gate records
============

Each gate record holds an epoch, the admin state and six states with five change times. State k + 1 starts at change time k, and the frame's state is states[n], where n is the number of change times at or before the last-byte time. The engine keeps the change times ascending and fills unused ones with zero, so the count is exact. The compares of seconds and nanoseconds run in parallel, and none of them depends on the list.

Engine
======

The 256 gates sit in eight banks by gate number. Each bank visits one gate a cycle in a fixed order, so each gate is visited every 32 cycles and all 256 gates can change in one cycle. A visit reads the gate's state (E0), reads the list entry that comes next (E1), updates the state and the record (E2) and writes both RAMs (E3). The time compares that decide a visit are split in E1 into a seconds compare and a nanoseconds compare and joined in E2, because the state comes late out of the RAM. The operational lists have two copies a gate in the bank's list RAM, and a swap only changes which copy runs.

A visit appends the next entry to the record when its start time is within ``AHEAD_NS`` (100 ns) of the time. The start of entry k + 1 is the start of entry k plus its interval, and the last entry ends at the cycle start plus the cycle time, so only additions are needed. A pending swap is appended in the same way at its swap time. When the swap falls inside the entry being appended, the entry and the first entry of the new list are appended in one visit, which holds the short remainder of the cut entry.

Rules that keep the records exact:

* An entry lasts at least 82 ns, 32 cycles at 2.56 ns. A list with a shorter entry, or whose intervals sum to more than its cycle time, is refused by the command before it can be installed.
* After a visit the next change is more than 100 ns past the time that the visit compared in E1, which is two cycles old there. That covers the 35 cycles (90 ns) from that time until the next visit's write is read, so every change that frames can see before the next refresh is in the record.
* The oldest change time kept is at least three entries before the newest, less one short entry at a swap, so it lies 146 ns or more before the visit and every last-byte time of the 45-cycle look-back falls after it or in the state before it.
* Swaps of one gate are at least 1,024 ns apart, because a swap time is computed at least 1,024 ns after its command, so one record never holds two short entries.

These margins hold for cycle increments up to 2.6 ns. They are argued here and checked by ``nt_stream_gate_check`` (the list is always ahead of the time after a visit), not proved.

Swap case S5
------------

Every gate runs 32-cycle entries Z, A, B, B (closed) starts at T and a swap at T + 5 cycles starts C (open). The visit that appends B at T finds the swap due within ``AHEAD_NS`` and appends C at T + 5 in the same visit, so the record holds B for five cycles and C after, whenever in the 32-cycle round the gate is refreshed. The unit test runs this on 32 gates with frames ending on each side of T and T + 5, one cycle apart.

Cycle starts without a divide
-----------------------------

``nt_gate_search`` finds the first ``base + n * cycle_time`` at or after ``now + 1,024 ns`` for a config change. It orders the two times into registers in one cycle and forms their difference ``D = s * 10^9 + d`` in the next, so the 80-bit compare and the subtractors are never in series. It then finds ``s mod cycle_time`` one seconds bit a cycle, and ``(s mod cycle_time) * 10^9 + d`` by Horner's rule over the 30 bits of 10^9 and of d, two steps a bit. Each step is one add or subtract of 31 bits and a select, and the seconds remainder less the cycle time, which the second pass adds, is formed in that pass's first step. The seconds on either side of the target are formed in halves in the search's first two cycles. The result is formed in two cycles, the nanoseconds moved by the gap first and then the carry into the seconds, so no cycle holds two adds in series. A search takes 115 cycles. A base ahead of the target is taken as it is for a config change. For a placement after a time change the target is ``now + PLACE_LEAD`` and the search gives the last cycle start at or before it, counting back from a base ahead of it by the same remainder, so the list keeps its phase on both sides of its base time.

Time changes (case S2)
----------------------

``nt_time_if.jump`` marks the first cycle of a set or adjusted time, and each jump steps an 8-bit epoch. The time ring stores the epoch of each cycle and each record the epoch in which it was written. A frame whose last-byte epoch differs from its gate record's takes the admin state. A visit that finds its record from an older epoch replaces it with the admin state, turns a running list into a pending restart of the same list copy with its own base time and cycle time, and restarts the bank's search.

The restart's search starts at time T and gives the placement time ``P = T + PLACE_LEAD`` and the last cycle start C at or before P. The next visit installs the list at C with entry 0, marked as placing, and every later visit appends one entry, the next one starting at or before P, without showing it in the record. A list's entries fit in one cycle, so the walk ends within ``LIST_LENGTH`` visits, at the first visit whose next change lies after P. That visit writes the record with the admin state up to P and the state of the entry in effect at P from P on, so the list is placed mid-cycle exactly at P. ``PLACE_LEAD`` is 1,024 ns plus 84 ns an entry of ``GCL_DEPTH``. The 1,024 ns cover the search (115 cycles), the visit that takes its result, the visit that installs the list, the pipeline, the cycle by which the time reaches the engine late and the look-ahead of 100 ns, 224 cycles or 582 ns at 2.6 ns a cycle, and the 84 ns an entry cover one visit a walked entry. The walk therefore ends before P with a visit to spare, and ``nt_stream_gate_check`` asserts that every placing list is written at least 200 ns before its placement time.

The engines see a time change a cycle after it, and the last of a bank's 32 gates starts its search at most 33 + 31 * 179 cycles after the time change, below the 6,400 cycles of the interface reference. In the unit test under the default simulator every list of 1 ms cycles was placed within 16.9 us of -37 s and 11.6 us of +37 s (upper estimates, from the time at which each placement time was read back).

Commands
========

``nt_gate_cmd`` runs one command at a time. A gate write stores the admin parameters and hands ``ENABLE`` and the admin state to the engine at the gate's next visit. With ``CONFIG_CHANGE`` it then checks the ranges, walks the admin list once to check every interval and the sum, cancels a pending change, waits one cycle for the engine's copy select, walks the list again to copy it into the free operational copy, and hands the change to the engine. The engine starts the swap time search at the following visit. The admin lists are kept in eight banks so that their clear takes ``32 * GCL_DEPTH`` cycles (8,192 in the maximum build). A ``TBL_GATE`` read takes the gate's status flags in the cycle in which it reads the swap time RAM, because the engine writes both in one cycle. A config change takes three visits of its gate (the admin write, the cancel and the change) with a walk of the list before each of the last two, and its answer leaves the unit at most ``2 * GCL_DEPTH + 106`` cycles after its slot (100 cycles at 16 entries).

MAC table learning
==================

``nt_fdb`` decides a learn in cycle 3 and commits it in cycle 10 with ``commit_discard``, the ``discard`` flag of the record leaving this stage. The pending writes, their forwarding, the nine-slot skip and the cancel by commands are described with the classification pipeline.

Assertions
==========

.. list-table::
   :header-rows: 1

   * - Checker
     - Property
   * - ``nt_stream_gate_check``
     - change times of every written record ascending, a running list and a known swap time ahead of the time after each visit (the cycle of a time change left out), a placement time at least 200 ns ahead while its list is placed, an engine request taken only when offered and held until taken
   * - ``nt_stream_filter_check``
     - a filter command's cycle 7 carries no frame, every filter command answered once 9 cycles after it, a gate lookup only for a checked frame

Verification
============

``make test-stream_gate`` (``GCL_DEPTH`` 64, ``METER_COUNT`` 1,024) and ``make test-stream_gate_min`` (16 and 256) run ``tb_nt_stream_gate`` on ``nt_filter_gate`` alone. The testbench drives the time (2.56 ns a cycle from 1,000 s, with jumps), the cycle-7 records with their arrival, the commands in maintenance slots and the cycle-13 color. Its reference (``stream_gate_ref_pkg``) is written from the interface reference: it finds a gate's state by the remainder of the time since the list's cycle start and a walk over the intervals, with no records or visits.

The run has these parts, in order:

* ``FILTER_PORT`` write and an unmapped read;
* filters: SDU limits on each side, an oversize frame that sets the blocked state and a later frame it blocks, software clearing it, a frame already dropped that must not set it (case S1), a bypassed frame, no-match drop and pass, meters, a red frame, refused arguments;
* all 256 gates on lists of three 82 ns entries from one base time, with frames ending one cycle before and at each of twelve changes;
* a list with an 81 ns entry refused with the error interrupt while the old list runs on;
* case S5 on 32 gates, including a 1,500-byte frame whose last byte is the first cycle after the swap (a swap mid-frame);
* a base time in the past, with the swap time checked against the rule;
* 3,000 frames of random length on random gates at random last-byte times, and ``meter_early_*`` for every frame;
* case S2 on eight gates with lists of 1 ms cycles, sixteen 8 us entries and a long last entry, -37 s and then +37 s while the short entries run: admin state right after the change, the cycle start read back checked against the placement rule, and two entry changes of every gate after its latest placement time;
* closed-due-to-invalid-receive set by a frame and cleared by software, and a disabled gate.

Every output record, every counter event and every command answer is compared. The figures are for the default seed.

.. list-table::
   :header-rows: 1

   * - Target
     - Frames
     - Judged by a gate
     - Counter events
     - Result
   * - ``make test-stream_gate``
     - 3,508
     - 3,501
     - 3,504
     - pass, also with ``SIM=verilator``
   * - ``make test-stream_gate_min``
     - 3,508
     - 3,501
     - 3,504
     - pass, also with ``SIM=verilator``

Limitations
===========

In ``make synth`` the unit is flattened into the top and none of its paths is among the listed ones (known issues, Clock margin at the slow corner). The deepest stages are cycle 9 (the 8-to-1 bank select of a 443-bit record, five 80-bit compares side by side, the state select and the record merge) and the engine's E2 (a time addition on the list entry as it comes out of the RAM, beside three others, then the record shift). Synthesized alone at 256 meters and 16 list entries, as ``make pnr-filter`` does, the unit reaches 1,613 ps by the layout estimate. Its latest path runs from the filter table's read to ``meter_early_valid``, which the meter takes in cycle 8, so it leaves through the table's tile select without a register. The latest path inside the unit, from a search's ``extend`` into its ``result``, keeps 157 ps more.

The operational lists take two copies and the admin lists a third, so the list RAMs hold ``3 * 256 * GCL_DEPTH`` entries of 37 bits (1.8 Mbit in the default build).

The swap interrupt is raised when the engine installs the new list, up to 40 cycles before the swap time, and one pulse can stand for the gates of all eight banks.

After a time change a gate is in its admin state until its list is placed again, up to 6,400 cycles plus ``PLACE_LEAD`` later, instead of keeping its old rhythm until then. A gate with a config change pending at the time change waits for that change's swap.

The unit test's random frames run on lists that do not change during them; swaps and time changes are met only by directed frames. The unit test checks the internal priority value at the stage output only. Its use for the class in ``nt_fwd_decide`` runs only at the top level, where frames pass list entries with an internal priority value in ``make test-top_stream_gate`` and ``make test-top_min_stream``.
