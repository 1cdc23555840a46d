=====================================================
Flow meters, counter families and color remarking
=====================================================

The flow meters sit in cycles 8 to 12 of the classification pipeline. The counter families are part of the statistics block, and color remarking is part of the egress editor. The behaviour seen at the registers and table commands is in the interface reference, under Flow meters, Counter families and Color remarking.

.. list-table::
   :header-rows: 1

   * - Module
     - Work
   * - ``nt_meter``
     - pipeline positions, forwarding, idle refresh, meter RAM, commands, verdict and counter events
   * - ``nt_meter_terms``
     - refill products and the terms formed ahead of the loop
   * - ``nt_meter_mark``
     - the loop: refill, color and new levels
   * - ``nt_meter_regs``
     - ``METER_INFO`` and ``METER_READ_TIME``
   * - ``nt_meter_pkg``
     - formats, the entry and term records, table word layout
   * - ``nt_stats_family``
     - one counter family: row RAM, read-modify-write with forwarding, row copy
   * - ``nt_stats_family_regs``
     - ``FAMILY_SELECT`` and the sixteen holding registers
   * - ``nt_egress_remark_regs``
     - per-port remark registers
   * - ``nt_egress_edit``
     - tag priority and DEI chosen by color when the frame starts

Flow meters
===========

Meter RAM
---------

Each meter is one row of an ``nt_ram_1r1w`` of ``METER_COUNT`` rows by 222 bits. Reads return one cycle after the address, and a read of a row written in the same cycle returns the old contents. After reset the RAM is zeroed one row of every tile a cycle, in 128 cycles (``METER_COUNT`` cycles below 128 meters), and no position starts before the clear ends.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``cir``, ``eir``
     - 28 each
     - rates, bytes a cycle with 24 fraction bits
   * - ``cbs``, ``ebs``
     - 20 each
     - bursts in bytes
   * - flags
     - 13
     - ``yellow_pcp``, ``dei_yellow``, ``mark_red_enable``, ``drop_yellow``, ``coupling``, ``color_aware``
   * - ``committed``, ``excess``
     - 44 each
     - levels, bytes with 24 fraction bits
   * - ``mark_red``
     - 1
     - sticky mark-all-frames-red state
   * - ``stamp``
     - 24
     - low bits of the cycle count at the last update

Positions
---------

Every pipeline slot is a position in the meter, whatever it carries. A position is a frame when ``early_valid`` names a meter below ``METER_COUNT``, a command when the slot held a meter table command, and otherwise a refresh of the next meter in turn. Positions are handled the same way in every cycle, so frames, commands and refreshes of one meter are applied in slot order.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 8
     - position kind and meter chosen, RAM read
   * - 9
     - configuration and elapsed time from the nearest write in flight or from the RAM; refill products, each rate times the low and the high ten bits of the elapsed time
   * - 10
     - record joins (``in_rec``); length with FCS, input color, the terms ahead of the loop; levels of the write two positions ahead
   * - 11
     - the loop, fed by the write one position ahead when there is one; record verdict
   * - 12
     - ``out_rec``, counter event, RAM write, command answer

A position writes its meter when it is a frame that takes tokens, a refresh or a configuration write. Reads of the RAM miss the writes of the four positions ahead, so they are forwarded. In cycle 9 the nearest of those writes to the same meter gives the configuration and an elapsed time of 1 to 4 cycles. The levels of the writes three and four ahead are already in registers and replace the RAM levels in cycle 9. The write two ahead leaves the loop at the end of cycle 9 and replaces the levels in cycle 10. The write one ahead leaves the loop in the cycle before, so its levels enter the loop through a two-way multiplexer. No other path crosses the loop.

The elapsed time is the difference of the 24-bit stamps, saturated at 2^20 - 1 cycles. Refresh positions keep it far below that bound. With the pipeline load of at most 0.87 requests a cycle, every 4,096 slots carry at least 530 refreshes, so a meter is refreshed within about 31,000 cycles in the largest build. Because the refill of two updates equals the refill of their sum, refreshes change no color, and the refill is exact for any idle time.

Arithmetic
----------

The refill products are formed in cycle 9 as two products of ten bits by 28 bits, which the adder trees of cycle 10 join. Cycle 10 forms, with ``C`` and ``E`` the bursts, ``N`` the frame length and ``Rc``, ``Re`` the refills:

.. list-table::
   :header-rows: 1

   * - Term
     - Value
     - Used for
   * - ``committed_full``
     - ``C - Rc``
     - committed bucket full after refill
   * - ``committed_fit``
     - ``N - Rc``
     - green fit and green level
   * - ``committed_left``
     - ``C - N``
     - green level from a full bucket
   * - ``overflow``
     - ``Rc + Re - C``
     - coupled excess refill
   * - ``coupled_full``
     - ``C + E - Rc - Re``
     - coupled excess full
   * - ``coupled_fit``
     - ``N + C - Rc - Re``
     - coupled yellow fit and level
   * - ``excess_full``
     - ``E - Re``
     - uncoupled excess full
   * - ``excess_fit``
     - ``N - Re``
     - uncoupled yellow fit and level
   * - ``excess_left``
     - ``E - N``
     - yellow level from a full bucket

The loop compares the old committed level with two terms, the old excess level with two terms, and the sum of both levels with two terms (one carry-save stage ahead of the compare). The new levels are the matching differences, computed in parallel, and the selection follows from the committed compare, the excess compare and the color. Terms are 51 bits signed, which holds every refill of 2^20 cycles at the largest rate.

Timing
------

A synthesis of ``nt_meter`` alone at 256 meters, at the slow corner with the RAM left as a black box whose outputs are taken to settle at 0.4 of the period, met the 2.56 ns clock by the synthesis estimate of the layout. Its latest path is the refill terms of cycle 10, not the loop. ``nt_stats_family`` at 4,096 rows met the clock the same way, with its latest path from the RAM through the forwarding multiplexer and a 64-bit add. Neither has been placed and routed.

Commands
--------

A command's fields wait in one register from its slot, because the next command starts only after the answer. The command becomes a position eight cycles later. A write enters its configuration in cycle 9, where later positions find it through forwarding, and stores both buckets full with the stamp of its own cycle. A read computes the refill like a refresh and answers with it, but does not write. Both answer in cycle 12 of their slot. A bad argument passes the pipeline without a RAM access and answers in the same cycle.

Checks
------

``nt_meter_check`` asserts that no level written to the RAM or entering the loop exceeds its burst, that commands come only in free slots and are answered once, and that ``early_valid`` and ``early_index`` match the record two cycles later.

Counter families
================

Each family is one ``nt_ram_1r1w`` of one row of eight 64-bit counters an entity, cleared after reset one row of every RAM tile a cycle, in 128 cycles or in one cycle a row for a family of fewer rows. An event reads its row in the cycle it arrives, and the next cycle registers the read data with no logic in front, so the wires from the macros have a cycle of their own. The cycle after forms the low 16 bits of each counter plus one, or plus the byte count, and registers them with their carries and the high 48 bits as read. The next adds each carry to its high bits and writes the row back. The step is at most 13 bits, so that stage holds a 17-bit add behind the forwarding select, and the write stage a 48-bit increment. The three writes made after the read and before the add are forwarded, the newest from the increment's output and the two older from registers of the written rows, so events on one row in consecutive cycles are all counted. The row compares that choose the forwarded data are made in the cycle the read data is registered, so the add starts from registered selects.

The recovery family holds every row in two parts, each a RAM with its own pipeline, and the row is their sum. It takes two events a cycle, one for each part, because a frame can update the rows of its individual and its sequence function in one cycle. A lone event goes to the part that a copy in progress has already read, or to part 0.

A ``FAMILY_SELECT`` write with a valid row starts a copy. The copy reads each part in a cycle in which that part takes no event, and passes the same stages with no increment. From then on, every write of that part to the copied row replaces the part held for the copy, so the held parts stay equal to the row's parts. Once every part is held they are summed, the low 32 bits in one cycle and the high 32 bits with the carry in the next, into a register from which the row is loaded whole into the holding registers, after which the write is answered. The copy therefore sits between two events of the row, never inside one, and is answered seven cycles after its last part is read (four in a family of one part). A maintenance slot carries no update of the filter, meter and generator families and at most one of the recovery family (a scan visit), so a copy is taken by the second maintenance slot after its write. The deepest family is the meter family of 4,096 rows, so clearing ends well inside the initialization time of either build.

``nt_stats_family_check`` asserts that event rows are in range, that no event arrives while the family is cleared, that one copy runs at a time, that a copy has read every part by the time the family has seen as many cycles as it has parts with fewer events than parts, and that every copy is answered exactly four (one part) or seven (two parts) cycles after its last part is read.

Color remarking
===============

``nt_egress_remark_regs`` holds the three registers of every network port and hands each editor its port's table as a ``remark_cfg_t``. The editor picks the priority and DEI of the tag when it takes the first beat of a frame, from the frame's color and priority, and sends them in beat 1 with the tag. Frames that leave untagged or unedited pass as before.

Verification
============

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Result
   * - ``make test-meter``
     - An integer model written from the interface reference decides every frame. Random traffic over 32 meters with random configurations (fractional and whole rates, small and large bursts, both modes, coupling, drop-on-yellow, mark-all-frames-red), frames close together on one meter, discarded and bypassed frames, configuration writes and reads between frames, bad arguments and other tables' commands; 972 boundary scenarios with two ports on one coupled meter in consecutive cycles, in both orders, blind and aware, each frame sized at a level plus -1, 0 or +1 byte and the committed bucket full, exactly full or one byte short; a meter idle for 1,200,000 cycles; the rate windows below. Every record, counter event and table answer is compared bit for bit.
     - passes under both simulators, 348,428 frames compared
   * - ``make test-meter_min``, ``make test-meter_max``
     - the same at 256 and 4,096 meters, with short idle and rate windows
     - pass
   * - ``make test-regs``, ``make test-regs_p4``
     - family events on hot and random rows of every family, row copies compared with a reference of each row's values while the copy was asked for, refused rows, rows after reset
     - pass
   * - ``make test-remark``, ``make test-remark_p4``
     - remark registers (reset values, strobes, refused ports and offsets) and the tag of rewritten and pushed tags under random tables and colors, against a reference from the register table
     - pass

Rates measured by ``make test-meter`` over a window of 400,112 cycles, each with offered load far above the rate. Green is measured with ``EIR`` zero, and yellow with coupling clear and a committed rate of half the rate. The realized rate is the bytes of the color plus the change of its bucket over the window.

.. list-table::
   :header-rows: 1

   * - Rate
     - Green error
     - Yellow error
   * - 100 Mb/s
     - -0.00023%
     - 0.00002%
   * - 1 Gb/s
     - 0.00002%
     - 0.00002%
   * - 10 Gb/s
     - 0.00000%
     - 0.00000%
   * - 25 Gb/s
     - 0.00000%
     - 0.00000%

The target is 0.5%. The model's integer arithmetic and the design agree on every frame, so the errors are those of the rate fields' rounding and of tokens lost at a full bucket.
