===============================
Register file and statistics
===============================

The register file, ``nt_regs``, is the AXI4-Lite subordinate of the management port. It holds every control register of the bridge and drives them to the units as the configuration record ``cfg``. It also drives the time base controls, sequences table commands, fetches counters from the statistics block and holds the transmit timestamp FIFO and the interrupt status. The statistics block, ``nt_stats``, keeps the 64-bit port counters in SRAM.

.. list-table::
   :header-rows: 1

   * - Module
     - Work
   * - ``nt_regs``
     - register core: global, time and table registers, interrupts, counter fetch, read multiplexer
   * - ``nt_regs_axil``
     - AXI4-Lite channels, holding slots and responses
   * - ``nt_regs_port``
     - the registers of one port, instantiated for every port that exists and for the host
   * - ``nt_regs_txts``
     - transmit timestamp FIFO
   * - ``nt_regs_pkg``
     - register addresses, reset values and the address decode
   * - ``nt_stats``
     - counter SRAM, accumulators, sweep and counter reads

Management port
===============

Writes
------

The write address and write data channels each have a holding slot of one entry. ``awready`` and ``wready`` are high while their slot is empty, so the address and the data of a write may arrive in either order and in any cycles. A write is performed in the cycle after both slots are full, once the write response channel is empty (``bvalid`` low). It is always taken from the slots and never straight from the bus, so no input of the port reaches the address decode or a unit in the cycle it arrives. The register takes its new value at the end of that cycle and both slots are emptied. ``bvalid`` rises in the next cycle, or in the cycle after a unit region answers, and stays high until ``bready``. With ``bready`` held high the port takes one write every two cycles.

A write to ``TIME_CMD`` pulses ``set`` or ``adjust`` toward the time base in the cycle after the write is performed, so the time changes in the second cycle after it, as the interface reference requires. A write with bit 0 and bit 1 both set pulses both in the same cycle.

Reads
-----

One read is in flight at a time. ``arready`` is high while no read is open. A read whose address is taken in cycle a is decoded in cycle a + 1, and ``rvalid`` rises in cycle a + 2 with the data, which stays until ``rready``. The next read address is taken in the cycle after the read data handshake, so back-to-back reads take three cycles each. Reads and writes run independently of each other.

The side effects of a read take place in its decode cycle, exactly once for every read address taken: a read of ``TIME_NS`` returns the nanoseconds of that cycle and latches the seconds of the same cycle, a read of ``TXTS_INFO`` with an entry present pops it, and a read of a counter low word fetches the counter.

A counter low word read sends the counter index (port × 32 + counter) to the statistics block in cycle a + 2. The statistics block answers 3 cycles after it takes the request, so with no wait ``rvalid`` rises in cycle a + 6. The low word is returned, and bits 63:32 go to one latch shared by all counters, which every high word read returns. A read of a port that does not exist in the build returns zero without a fetch and zeroes the latch.

Addresses and responses
-----------------------

The two low address bits are ignored, because ``wstrb`` selects the bytes of a write. An address outside the register map returns ``SLVERR`` on either channel, with zero read data, and a write to it changes nothing. The registers of ports 4 to 7 in the four-port build read as zero, ignore writes and answer ``OKAY``. ``awprot`` and ``arprot`` are accepted and not checked.

While ``rst_n`` is low, ``awready``, ``wready``, ``arready``, ``bvalid`` and ``rvalid`` are held low, so nothing is accepted or answered during reset. All of them come from registers that reset, and the port takes transfers from the first cycle after reset.

Table commands
==============

A write of ``TBL_CMD`` with bit 31 set while no command is busy starts a command. The table and operation fields are written with the same write, and ``TBL_INDEX`` and ``TBL_DATA0`` to ``TBL_DATA7`` are copied into the command at that moment, so software may rewrite them while the command runs without changing it. The command is presented on the table command interface once initialization has ended and is held there until ``req_ready``. It stays busy until ``rsp_valid``, which may come in the cycle of ``req_ready`` or later. The response then loads the status, the result index and all eight data registers, and sets ``IRQ_STATUS`` bit 2. A write of ``TBL_CMD`` while a command is busy is ignored as a whole, fields included. A data register write in the cycle of the response is lost to the response.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Leaves when
   * - idle
     - no command
     - a start; to request once initialization has ended, to hold before
   * - hold
     - started during initialization
     - ``init_done``
   * - request
     - ``req_valid`` high
     - ``req_ready``; to idle when ``rsp_valid`` comes in the same cycle
   * - run
     - taken by the server
     - ``rsp_valid``

Transmit timestamp FIFO
=======================

The FIFO holds 16 entries in flops, each with the port, the tag and the 80-bit time. Every network port may report one timestamp a cycle, so up to eight arrive in one cycle. They are stored in ascending port order, port 0 first, behind every entry of earlier cycles. When the FIFO has room for only some of them, the lower ports are stored and the others are lost. An arrival in the cycle of a pop does not use the slot that the pop frees. ``IRQ_STATUS`` bit 0 is set in the cycle after any entry is stored and bit 1 in the cycle after any is lost.

A read of ``TXTS_INFO`` returns the valid bit, port and tag of the oldest entry and pops it, loading its time into ``TXTS_NS``, ``TXTS_SEC_LO`` and ``TXTS_SEC_HI``. A read with the FIFO empty returns zero and changes nothing.

Interrupts
==========

.. list-table::
   :header-rows: 1

   * - Bit
     - Set by
   * - 0
     - an entry stored in the timestamp FIFO
   * - 1
     - an entry lost because the FIFO was full
   * - 2
     - a table command response
   * - 3
     - any change of ``link_fault`` of a port that exists, in either direction
   * - 4
     - the rise of ``init_done``
   * - 5, 6, 9, 11
     - the stream gates, sequence recovery and the stream table, through the classification pipeline's ``irq_event``
   * - 7, 8
     - the egress gate lists, through the egress block's ``irq_event``
   * - 10
     - a change of any port's verify status, through the ports

A status bit set by its source in the cycle in which software writes one to clear it stays set, so no event is lost. ``irq`` is a register loaded with the OR of the enabled status bits of the next cycle, so in every cycle it equals the OR of the enabled bits that ``IRQ_STATUS`` and ``IRQ_ENABLE`` hold.

Statistics
==========

Counter SRAM
------------

The port counters are one counter family. They sit in one ``nt_ram_1r1w`` of 288 rows of 64 bits, one row a counter, and row port × 32 + counter is the counter index of the read interface. The counter families of filters, meters, recovery and sequence generation functions take their own RAMs of one wide row an entity, updated once a frame (the recovery family up to twice), and are read through their own region at 0x3000 rather than through the read interface. They are described with the flow meters.

Accumulators and sweep
----------------------

Counter events land in one accumulator a counter in flops. A sweep visits the rows in order, one a cycle. In the cycle it visits a row it reads the row, takes the accumulator as a snapshot and restarts the accumulator with that cycle's event. One cycle later it adds the snapshot to the low half, and one cycle after that it carries into the high half and writes the row back. A row is thus written 2 cycles after it is read, and read again no sooner than 288 cycles later.

A counter read takes the RAM read port for one cycle, and the sweep waits for that cycle. The block accepts a read at most once in 4 cycles, so in any 384 cycles the sweep makes at least 288 visits, and every row is visited at least once in 384 cycles. An accumulator therefore gathers the events of at most 384 cycles. An event adds at most one to a counter, or at most 8,191 bytes (the 13-bit byte fields), which fixes the widths.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - sweep bound between visits of a row
     - 384 cycles
   * - accumulator of a frame or drop counter
     - 9 bits (at most 384)
   * - accumulator of ``RX_BYTES`` and ``TX_BYTES``
     - 22 bits (at most 3,145,344)
   * - counter read latency, request taken to ``rsp_valid``
     - 3 cycles
   * - clear after reset
     - 288 cycles, then ``clear_done``

The bound and the widths are derived from the row count and read spacing in ``nt_stats``, and the statistics checker asserts both, for every row and every accumulator.

Counter reads
-------------

A read taken in cycle t returns the counter with every event before cycle t: the RAM row, plus the accumulator, plus a snapshot that the sweep took from that row in cycle t - 1 or t - 2 and has not yet written back. At most one such snapshot exists, because the sweep visits consecutive rows. The accumulator and the snapshot are added in cycle t, the low half in cycle t + 1 and the high half in cycle t + 2, and ``rsp_valid`` is high in cycle t + 3. A frame counted in cycle t is therefore in the next read, never split between two.

Clear after reset
-----------------

The first sweep after reset writes every row with its accumulator alone, ignoring the RAM contents, so the RAM is cleared in 288 cycles without losing any event. ``clear_done`` rises in the cycle after the last row is written. Reads taken before it return zero and do not stall the sweep.

Verification
============

The unit testbench, ``dv/unit/regs/tb_nt_regs.sv``, runs ``nt_regs`` with ``nt_stats`` behind it, a behavioural time base, table server, timestamp sources and counter event sources, and the checkers bound. Its register model is written from the interface reference. It checks every register's reset value and access type, reserved bits, ``SLVERR`` for unmapped addresses, ``wstrb``, write one to clear, address and data in either order with random gaps, random back-pressure on B and R, reads and writes at once, an access in the first cycle after reset, reset in the middle of traffic, the table command rules, the timestamp FIFO order and overflow, the ``TIME_CMD`` pulse cycle, ``TIME_NS`` latching and ``irq``. Every counter read is compared with the event count before the cycle in which the statistics block took it. A pipelined phase presents a second read address while the first read's data is held back, and one write-one-to-clear coincides with a new event on the same bit. One phase counts every counter of every port in every cycle while counters are read back to back, so reads meet the sweep's write-back of the same row. Another drives ``RX_BYTES`` of port 0 past 2^32 while reading it. That counter is first loaded at ``0xFEF0_0000`` by a write into its RAM row, made in the cycle after the sweep has written the row back while no event counts, because counting there from zero would take 524,000 cycles.

.. list-table::
   :header-rows: 1

   * - Target
     - Build
     - Result
   * - ``make test-regs``
     - eight ports
     - passes, 101,336 cycles
   * - ``make test-regs_p4``
     - four ports, minimum sizes
     - passes

The checkers ``nt_regs_check``, ``nt_regs_txts_check`` and ``nt_stats_check`` assert the AXI4-Lite rules on both channels (valid held until ready with a stable payload, responses only for taken requests, one read open), the table and counter read handshakes (held until ready, one open, none before initialization), the ``irq`` level, the FIFO fill, the sweep bound and accumulator overflow.

The statistics testbench, ``dv/unit/stats_family/tb_nt_stats_family.sv``, runs ``nt_stats`` alone with its checkers and the register bus checker bound. Its reference of every family row and every port counter is written from the interface reference. It first drives every family and every port at one event a cycle, leaving about one cycle in eight free of events as a maintenance slot would, except that the recovery family takes two events in every other cycle and one, as a scan visit, in each free cycle. Each family puts 15 of every 16 events on one row with all eight counters counting, the odd ones 8,191 bytes at a time, and every port counts all 32 counters with 8,191 bytes on ``RX_BYTES`` and ``TX_BYTES``. Those byte counters start at 2^32 minus 256 MiB, loaded into the RAM tiles before the phase (the first part of the recovery family, and a port row in the cycle after the sweep has written it back), so the phase lasts about 40,000 cycles instead of the 671,000 that counting from zero takes. While the byte counters pass 2^32 it copies the rows of the four families in turn and reads the port byte counters back to back. A copy must equal a value its row held between the ``FAMILY_SELECT`` write and the answer, and must be answered within 8 cycles of the first cycle after the write that leaves the family a part free (the second such cycle for the two-part recovery family, which never goes a cycle without an event in this phase). A port counter read must equal a value the counter held between the request and the answer. Every family must be copied at least once in the 4 MiB below 2^32 and once in the 4 MiB above. A phase of random events on random rows follows, with copies of random rows and of each family's last row, refused rows and offsets, and a write to a count register. The test also copies a row during the clear, which must read zero, and reads every counter exactly once events stop. The offsets of ``include/nt_regs.h`` are compared with the interface reference through a C++ file compiled into the testbench.

.. list-table::
   :header-rows: 1

   * - Target
     - Build
     - Result
   * - ``make test-stats_family``
     - eight ports, 1,024 meters
     - passes, 76,926 cycles
   * - ``make test-stats_family_p4``
     - four ports, 256 meters
     - passes, 35,449 cycles without the carry phase

Both also pass under Verilator (``SIM=verilator``). The four-port build skips the carry phase. With the counters loaded near 2^32, ``make test-stats_family`` took 24 s of processor time under the default simulator, against 300 to 500 seconds when the phase counted from zero.

Every unit register block answers through ``nt_reg_bus_ack``, and ``nt_reg_bus_ack_check`` is bound to it in the unit tests of those blocks and at the top level. It asserts that every request is answered in the next cycle (a held ``FAMILY_SELECT`` write in the cycle after its copy), that nothing is answered without a request or in the cycle after reset, that no write arrives while one is held, and that the error flags and read data are zero outside an answer.
