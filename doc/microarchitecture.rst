============================
Nocera-TSN microarchitecture
============================

The bridge is built of eight port blocks, one ingress block that parses every channel and builds its requests, one classification pipeline, the shared buffer, the egress block with its queues, schedulers, readers and editors, the register file, the statistics block and the time base. The records that pass between them are packed structs in ``nt_pkg`` and every boundary is a SystemVerilog interface with modports.

.. code-block:: text

   gmii_rx ──> nt_port (MAC rx) ──rx──> nt_ingress (parser, request queue) ──req──> nt_classify
                                  └──rx──> nt_buffer (cell writers, banks, free lists, admission)
   nt_classify ──verdict──> nt_buffer         nt_classify <──admit──> nt_buffer
   nt_classify ──enq──> nt_egress (queues, schedulers, readers, editors) ──tx──> nt_port (MAC tx) ──> gmii_tx
   nt_egress <──bank_rd──> nt_buffer           nt_egress ──free, credit──> nt_buffer
   nt_regs ──cfg, table commands──> units      units ──counter events──> nt_stats

Channels
========

Channel ``2p`` is the express MAC of port p, channel ``2p + 1`` its preemptable MAC and channel ``2 * NUM_PORTS`` the host. The same numbering indexes receive channels, transmit streams, readers and credits.

Pipeline order of discards
==========================

A frame carries every discard decided so far down the classification pipeline. Stages that read and later write a table (learning, the flow meters and sequence recovery) skip the write for a frame that is already discarded. The recovery stage is placed after the meter's verdict, so a copy that a bad FCS, a closed gate or a red color drops never marks its sequence number as passed, and the good copy that follows is forwarded.

Reset distribution
==================

``rst_n`` is registered once at the pin and once more for each unit instance of ``nt_bridge``: every port, every copy of the time, the time base, the host port, the ingress block, the classification pipeline, the buffer, the egress block, the statistics block, the register file and the top's decode of the MAC merge registers. Each unit's ``rst_n`` comes straight from a register of its own, and every unit enters and leaves reset two cycles after the pin (Reset and initialization in the interface reference). The unit registers are equal, and synthesis is told to keep them apart.

The synthesis of the bridge (``make synth``) times the reset like any other input, from the pin through both stages to every register of the units, and writes the paths of the reset stages to a report of their own. There the latest path from a unit register, into the ingress block's parsers, keeps 185.4 ps of slack in that report, and the paths from the unit registers to the ports keep 231.2 ps or more by the estimate (``s_axil_arready``). The layout of a unit times the reset inside it from its ``rst_n`` port.

Internal interfaces
===================

All figures below are in cycles and exact unless a bound is given.

Receive channel (``nt_rx_if``, bundled as ``nt_rx_bus_if``)
-----------------------------------------------------------

A frame is a run of beats from ``sop`` to ``eop``, each marked by ``valid``; a frame may have idle cycles between its beats, and there is no back-pressure. Byte k of a beat is ``data[8k+7:8k]`` and the destination address starts at byte 0 of the ``sop`` beat. ``keep`` is all ones except on the ``eop`` beat, where it is contiguous from byte 0 and not zero. The FCS is never part of the stream. ``ts`` is valid with ``sop`` and ``host`` with ``sop`` on the host channel (zero elsewhere). ``status`` is valid with ``eop``: its ``err`` gives the receive error kind and ``length`` the stored bytes delivered.

The ``eop`` beat of a network frame comes exactly 3 cycles (``RX_EOP_LATENCY``) after the cycle holding its terminate character. An oversize frame ends early with an ``eop`` beat marked ``RX_OVERSIZE`` in the cycle its length passes the port's maximum, and the rest of it is not delivered. A runt ends with ``RX_RUNT``. The host channel's ``eop`` beat comes 3 cycles after the cycle in which ``tlast`` is accepted.

Frame handle (``nt_wr_done_if``)
--------------------------------

The buffer pulses ``valid[c]`` exactly 1 cycle after every ``eop`` beat of channel c, with the frame's handle: the first cell of each bank, the bank of the frame's first cell, the cell count and ``nobuf``. ``nobuf`` is set when the frame could not be stored whole, and a frame under 64 bytes carries zero cells. The data and links of every cell of the frame are written to the banks no later than 15 cycles after the pulse in the eight-port build and 12 cycles in the four-port build, while the receive lines keep the arrival rules under which this bound is proved (Shared buffer manager, Bank write slots).

Ingress request (``nt_req_if``)
-------------------------------

Each channel presents a request exactly 2 cycles after its ``eop`` beat (5 cycles after the terminate character), except for frames under 64 bytes (``makes_request`` in ``nt_pkg``), which make none. A request stays on ``req[c]`` with ``valid[c]`` until the cycle in which ``ready[c]`` picks it. ``arrival`` holds the value of an 8-bit cycle counter, zero in the first cycle after reset, in the cycle the request was made. A channel queues three requests (two in the four-port build), and the arbitration bound keeps it from overflowing.

Verdict (``nt_verdict_if``)
---------------------------

The pipeline gives each request one verdict exactly 16 cycles (``PIPE_LATENCY``) after the cycle in which it was picked. ``enqueue`` set means the frame's cells now belong to the queues of ``copies`` destinations; clear means the buffer returns them to the free lists. A request with ``nobuf`` always gets a drop verdict. Verdicts of one channel come in the order of its requests.

Admission (``nt_admit_if``)
---------------------------

The pipeline asks once for every frame it will enqueue if admitted, and never for a frame it drops, with its destination mask, the class for each destination, the cell count and the first bank from the frame's handle. The answer, the admitted subset of the destinations, comes exactly 2 cycles (``ADMIT_LATENCY``) later, and one request can be made every cycle. Admission charges the queue and port counts of every admitted copy when it answers, and counts the frame's cells in the pool and in each bank's count.

Descriptor availability
-----------------------

``desc_avail[q]`` is high while port q has two or more free descriptors with an enqueue to q in the cycle, or one or more without.

Enqueue (``nt_enq_if``)
-----------------------

In the cycle of an enqueue verdict the pipeline drives ``valid`` with the admitted destination mask, the class for each destination and the descriptor, whose ``copies`` is the number of destinations. The egress block takes one enqueue every cycle.

Bank read (``nt_bank_rd_if``)
-----------------------------

A read of cell ``req_cell[b]`` requested in cycle t returns ``rsp_data[b]`` and ``rsp_link[b]`` in cycle t + 2 (``BANK_READ_LATENCY``) with ``rsp_valid[b]``. Every request is accepted, at most one a bank a cycle. The link of a cell is the index of the frame's cell ``NUM_BANKS`` places later, which sits in the same bank; it is undefined for the last cell of the frame in that bank.

Cell free (``nt_free_if``)
--------------------------

The egress block frees a cell by pulsing ``valid[b]`` with its index, at most one a bank a cycle, and every free is accepted. Unicast cells are freed as they are read; a multicast cell is freed by the read that brings its read count to the frame's ``copies``.

Credit (``nt_credit_if``)
-------------------------

When reader r has read the last cell of a frame copy, or discarded it at the head of a queue, it pulses ``valid[r]`` with the port, class and cell count of that copy, and admission lowers the queue and port counts by that number of cells.

Transmit stream (``nt_stream_if``, bundled as ``nt_stream_bus_if``)
-------------------------------------------------------------------

The egress block drives edited frames, destination address first, without FCS, with ``meta`` valid on ``sop``. The MAC raises ``ready`` in every cycle in which it takes a beat. Once a frame has started, the MAC takes a beat in every cycle until ``eop`` except where it inserts nothing, and a cycle with ``ready`` high and ``valid`` low inside a frame is an underrun. On an underrun, or a beat with ``err`` set, the MAC ends the frame on the line with an error character, counts it, and takes and discards the remaining beats of the frame. A frame's ``sop`` beat is valid at most 10 cycles after its enqueue on an idle port. The MAC starts a frame only in a cycle in which ``start_ok`` is high. A ``sop`` beat that is offered with ``start_ok`` low and not taken can be withdrawn: the egress block keeps it one more cycle with ``start_ok`` low and then drops ``valid``, and the frame goes back to its queue. The port's transparent clock stage takes the ``sop`` beat in the cycle in which the MAC decides to start the frame, and every later beat one cycle before the MAC takes it, so the start character is on ``gmii_txd`` exactly 4 cycles after the ``sop`` beat is taken. The stage reads ``meta.edit`` and ``meta.ingress_elapsed`` at the ``sop`` beat.

Port preemption state (``preempt_state_t``)
-------------------------------------------

Each port gives the egress block the state of its preemptable transmit MAC, which the guard band of express frames needs (Egress scheduler, Guard bands, in the interface reference). The record is defined in ``nt_mm_pkg`` and registered at the port, so each field shows the state of the cycle before. It has no handshake, and the ports a build lacks drive zero.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``active``
     - 1
     - preemption active (``MM_STATUS.PREEMPT_ACTIVE``)
   * - ``add_frag_size``
     - 2
     - ``MM_CTRL.ADD_FRAG_SIZE``
   * - ``sending``
     - 1
     - the preemptable MAC is making the slots of an mPacket or its padding, or has a verify or respond mPacket queued
   * - ``whole``
     - 1
     - the preemptable MAC is making the slots of a frame that started while preemption was not active
   * - ``hold``
     - 1
     - ``hold_request`` asserted while preemption is active

Table command (``nt_tbl_cmd_if``)
---------------------------------

The register file presents one command at a time, held until ``req_ready``. The server runs it in maintenance slots and pulses ``rsp_valid`` once with the status, the result index and the result data.

Counter events
--------------

Every unit reports per-port events as ``port_cnt_ev_t``: a one-cycle pulse on ``inc[n]`` adds one to counter n of that port, and the byte fields go with ``RX_FRAMES`` and ``TX_FRAMES``. Each counter has exactly one source: the port block for counters 0 to 9, 20 to 25 and 27 of network ports, the host port for counters 0 to 9 of port 8, the pipeline for 10 to 13 and 15 to 19, and the egress block for 14 and 26.

Counter family events (``family_ev_t``)
---------------------------------------

Each counter family takes its events from exactly one source: the stream filter for family 0, the meter for family 1 and the recovery unit for families 2 and 3. Families 0, 1 and 3 take at most one event a cycle. The recovery family takes two, the sequence function's update of a frame or a scan visit's on its ``family_ev`` entry and the individual function's update of a frame on ``recovery_individual_ev``, and keeps each row in two parts, one for each. An event names a row and adds one to each counter named in ``inc``, or the 13-bit ``bytes`` where ``add_bytes`` is also set. No event is ever held back.

Unit register region (``nt_reg_bus_if``)
----------------------------------------

The register file decodes the region of an access and passes it to its unit with a 12-bit offset. The unit answers a write with one ``wr_ack`` pulse and a read with one ``rd_ack`` pulse, each in a later cycle, with ``wr_err`` or ``rd_err`` for an offset it does not map and ``rd_data`` with the read. At most one write and one read are outstanding. Every unit answers through ``nt_reg_bus_ack`` in the cycle after the request, except that the counter family registers hold a ``FAMILY_SELECT`` write until its row is copied. The error flags and read data are zero outside an answer. ``nt_reg_bus_null`` answers every access of a region without registers with an error.

Time
----

``nt_time_if.now`` is the PTP time of the current cycle. A ``set`` or ``adjust`` pulse on ``nt_time_ctl_if`` in cycle c is seen in ``now`` from cycle c + 1.

``elapsed`` is the elapsed count of the current cycle and ``elapsed_ahead`` the count of the cycle ``ELAPSED_LEAD`` (4) cycles later, exactly, so a transmit MAC can read at its start decision the count of its start character. Every consumer gets its own ``nt_time_if``, driven by a register copy (``nt_time_copy``) of the values that the time base computes a cycle ahead. ``step_ns_next`` is ``step_ns`` of the next cycle, taken from those values before the copy.

One-port RAM (``nt_ram_1rw``)
-----------------------------

``nt_ram_1rw`` has one port. With ``enable`` high and ``write`` low it returns the addressed word on ``read_data`` in the next cycle, and with both high it stores ``write_data`` and leaves ``read_data`` as it was. With ``enable`` low it stores nothing and leaves ``read_data`` as it was, whatever ``write`` is.

``make test-ram_1rw`` (100 entries of 37 bits) and ``make test-ram_1rw_two`` (two entries of one bit) check these rules at its ports against a model of the entries written: cycles with ``enable`` low before any write, a write of every entry, every entry read back in order and again in reverse, each just after a disabled write of its inverse, 20,000 cycles of random writes, reads and disabled cycles that often keep the address of the cycle before, and every entry read back at the end. Every read of a written entry is compared in the next cycle, and ``read_data`` is compared with its value of the cycle before after every write and every disabled cycle.

Protocol rules from the models
==============================

The protocol models of the MAC merge link and the recovery pipeline (``model/``, run by ``make model``) settled the rules below before either unit was designed. They bind both designs, and each rule has a test case in the test plan.

* A respond mPacket that arrives after a verify timer expired, but before the next verify is sent, completes verification.
* A respond that arrives after the last verify attempt timed out, or after verification already succeeded, is ignored.
* The one-fragment bound on an express frame's wait holds only while preemption is active. After a failed verification an express frame can wait for a whole preemptable frame.
* A preemptable frame whose every mPacket is lost leaves no trace at the receiver and moves no counter.
* When the last fragment of a preempted frame is lost, the reassembly stays open, and the next start or continuation fragment closes it and raises the assembly error counter.
* In the recovery pipeline every write made between the state read and the compute stage is forwarded to the compute stage, including a write at the edge of the read itself, so frames of one function one, two or three cycles apart see each other's updates.

Units
=====

.. toctree::
   :maxdepth: 1

   units/mac
   units/tc
   units/ingress
   units/classify
   units/stream_id
   units/filter_gate
   units/meter
   units/frer
   units/buffer
   units/egress
   units/regs
