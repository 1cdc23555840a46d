=======================
Classification pipeline
=======================

The classification pipeline (``nt_classify``) takes one ingress request a cycle, decides where the frame goes, asks the buffer for admission and returns the verdict and the enqueue exactly ``PIPE_LATENCY`` (16) cycles after the pick. It never stalls. Every cycle is a slot: a cycle in which a request is picked carries that frame down the pipeline, and a cycle with no request is a maintenance slot that carries at most one table command step, flush step or aging step. Because frames and maintenance operations share the slots and every table is read and written at a fixed cycle of its slot, a frame sees exactly the table changes made by the slots before it.

The unit is built of these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Work
   * - ``nt_ingress_arb``
     - picks one request a cycle among the 17 channels
   * - ``nt_maint_sched``
     - takes table commands, runs flush and aging sweeps, fills maintenance slots
   * - ``nt_vlan``
     - VLAN classification, acceptable frame types, the VLAN table and ingress filtering
   * - ``nt_fdb``
     - the MAC table: destination lookup, learning, commands, flush, aging
   * - ``nt_fwd_decide``
     - decision order, class per destination, descriptor and edit fields
   * - ``nt_pipe_delay``
     - register stages that carry the record through reserved cycles
   * - ``nt_classify``
     - the stage chain, admission client, verdict, enqueue and counter events

Stages
======

Cycle 0 is the cycle in which ``req.ready`` picks a request. A record "in cycle n" is held in the registers that cycle n reads.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Frame slot
     - Maintenance slot
   * - 0
     - arbitration, one-hot pick and record select
     - command accepted, or flush or aging step issued
   * - 1
     - VID, priority and DEI, acceptable types, learning rules of the port, both set indices
     - set index of the operation
   * - 2
     - reads: DA set from the DA copy, SA set from the SA copy, VLAN entry
     - set read from the SA copy, VLAN command read or write
   * - 3
     - forwarding of the nine pending writes, way compare, learn decision, ingress filter
     - add, delete, lookup, read, flush or aging applied to the set, pending learns of the set cancelled
   * - 4
     - lookup results join the record
     - command answer
   * - 1 to 6
     - stream identification: key and hashes, bucket and stash reads, key compares, handle record; the result joins the record in cycle 7
     - stream table command or insert engine step
   * - 7 to 9
     - stream filter and gate
     - filter command applied in cycle 7
   * - 10
     - learn committed unless the filter or gate dropped the frame
     - table write committed
   * - 11
     - table write
     - table write
   * - 8 to 11
     - flow meter: read from cycle 8 by the filter's early meter index, marking in cycle 11, color and drop in the record of cycle 12
     - meter command or refresh
   * - 7 to 12
     - frame replication and elimination: state reads from cycle 7, decision committed in cycle 12 behind the meter's verdict
     - recovery command or reset scan visit
   * - 13
     - decision
     -
   * - 14
     - admission request
     -
   * - 15
     - admission in the buffer
     -
   * - 16
     - admission answer, verdict and enqueue
     -
   * - 17
     - counter events
     -

Stream identification (``u_stream_id``) runs beside the forwarding lookups and its result joins the record in cycle 7. Cycles 7 to 9 are the stream filter and gate (``u_filter_gate``), 10 and 11 the flow meter (``u_meter``) and 12 frame replication and elimination (``u_frer``), each described in its own unit document. The record crosses the remaining cycles in ``nt_pipe_delay`` instances: ``u_lookup_delay`` from cycle 2 to 4, ``u_stream_id_stages`` from 4 to 7 and ``u_admit_delay`` from 14 to 16. The record's ``discard`` flag is set in cycle 4 for a receive error, a frame without buffer and a VLAN drop, and the meter and recovery stages read it, so a discarded frame takes no meter tokens and marks no sequence number as seen.

The record's ``ptp_event`` marks a message that the transparent clock corrects: PTP of type 0 to 3 with ``twoStepFlag`` clear, over Ethernet or UDP port 319, in a frame that reaches the end of the correction field. The message fields are tested in cycle 0. The frame length must be at least ``ptp_offset`` plus 16, which is compared in cycle 1 from the registered record to keep the compare off the pick path. The parser sets ``ptp_offset`` with ``ptp``, so a frame cut before PTP octet 8 is judged by its real offset.

Arbitration
===========

The arbiter ranks each valid request as aged (age of ``ARB_AGE_LIMIT`` or more), express (an even channel below the host channel) or other, and orders requests of one rank by age, ties going to the lower channel. Age is the 8-bit cycle counter minus ``arrival``, and the counter is zero in the first cycle after reset.

The pairwise order is formed without a subtraction ahead of the comparators. An arrival above the counter was made before the counter wrapped, so it is older than any arrival at or below the counter, and two arrivals on the same side of the counter compare directly. The age itself is only needed for the rank, which is computed in parallel. Each channel's grant is the AND of its 16 pairwise wins, and the record is selected by an AND-OR of the one-hot grant. The path is one 8-bit compare, the rank merge, a 16-input AND and the 17-way select. It has been synthesized only within the whole design (``make synth``), not alone.

Wait bound
----------

No request waits more than 32 cycles, provided that every window of W cycles holds at most W + 17 requests. This holds when each channel makes at most one request more than its line-rate share in any window and the shares sum to at most one request a cycle. Eight ports of 64-byte frames give 0.762 requests a cycle, and the host port adds at most one request every 9.5 cycles.

Take a request R made in cycle t0 that is still waiting at the end of cycle t0 + 32, and let t1 be the first cycle of the busy period that contains t0, so that a request is pending in every cycle from t1 and none is pending in cycle t1 - 1. Each of the t0 + 33 - t1 cycles from t1 to t0 + 32 picks a request other than R. From cycle t0 + 16 R is aged, so every later pick is an aged request at least as old as R, made no later than t0. Every pick before t0 + 16 is a request made before t0 + 16. All picks are therefore requests made in the t0 + 16 - t1 cycles from t1 to t0 + 15, and with R that window holds at least t0 + 34 - t1 requests, which is its length plus 18. This contradicts the assumption.

A request queued behind an older one of its channel is covered by the same count, since its channel's head is valid and older. ``nt_classify_arb_check`` asserts the bound on every valid request. In ``make test-classify`` all 17 channels request in one cycle every 18 to 24 cycles, and the longest wait measured is 16 cycles.

VLAN table
==========

``nt_vlan`` holds 4,096 entries of a member mask and an untagged mask, nine bits each, in one ``nt_ram_1r1w``. After reset it zeroes one row of every RAM tile a cycle for 128 cycles and then writes VID 1 alone, with every network port a member and untagged, so every other VID is empty and done is reported after 129 cycles. The MAC table clears its valid bits in the same way, in 128 cycles.

A frame is tagged when the parser reports a C-tag and no S-tag in front of it. A tagged frame with a non-zero VID keeps its VID, and any other frame takes the port's ``PVID``. Only an untagged frame takes ``DEFAULT_PCP``, and DEI is zero for it. ``ACCEPT_TYPES`` 1 drops frames without a non-zero VID, 2 drops frames with one, and 0 and 3 accept all. Ingress filtering drops a frame whose VID does not have the ingress port as a member. Frames from the host with a directed mask skip these rules.

A VLAN write command writes in cycle 2 of its slot, so the frame picked in the next slot reads the new entry and no forwarding is needed. Written masks are limited to the ports that exist.

MAC table
=========

Each of the two copies (``u_da_copy``, ``u_sa_copy``) holds 2,048 sets of four 72-bit entries in one RAM word (valid, static, hit, nine-bit port mask, VID, MAC address), so a set is read in one access. Both copies take every write. The set of a key is the XOR of the 11-bit slices of ``{VID, MAC}`` from bit 0 upward. MAC address bit 47 is the first bit of the first octet on the wire, so bit 40 is the multicast bit.

The table is read in cycle 2 and written in cycle 11 of every slot, as the next section describes. The read-modify-write loop is the forwarding select over nine pending writes (its set compares run in parallel with the RAM access), the four 60-bit key compares, the update and the first register of the write chain.

Learning
--------

A frame learns when it comes from a network port with learning enabled on the port and globally, its source address is unicast, it reaches forwarding by the table or flooding (no receive error, no buffer shortage, no VLAN drop, no link-local destination, no PTP trap), it is not dropped by the stream filter or gate, and no learn is skipped. The learn is decided in cycle 3 from the set as read, carried with the slot and committed in cycle 10, when the filter and gate verdict (``s10_rec.discard``) is known. The RAM is written in cycle 11, so a write of slot j reaches the read data of slot j + 10. Every write goes through the same register chain, one a slot, so the table keeps one write port.

The writes of the nine slots before a slot are therefore missing from its read data. Cycle 3 forwards the newest of them that is certain: a command, flush or aging write from cycle 4 on, and a learn only once committed (cycles 11 and 12). A learn still in cycles 4 to 10 is not forwarded, because its frame may yet be dropped. Three rules keep one entry a key:

* A learn is skipped when any of the nine slots before it has a pending write of the same set, whatever the write is (a learn, a hit flag, a station move, a command, a flush step or an aging step) and whether or not it is later committed. The skip makes the second of two back-to-back frames from one new source leave the table alone, so the key is held once and the first frame's port keeps it.
* A command, flush or aging write cancels every learn of the same set still in cycles 4 to 10 (the seven slots before it), so no learn writes back a set read before the command.
* A destination lookup sees the forwarded writes, so it sees every command, flush and aging step before it and the learns of frames picked eight or more slots before it.

A frame dropped by the flow meter or by frame elimination (cycles 10 to 12) still learns, because its verdict comes after the commit.

.. list-table::
   :header-rows: 1

   * - Set contents for the key
     - Write
   * - static entry
     - none
   * - dynamic entry on another port
     - port mask becomes the ingress port, hit set (station move)
   * - dynamic entry on the ingress port, hit clear
     - hit set
   * - dynamic entry on the ingress port, hit set
     - none
   * - no entry, a free way
     - new dynamic entry in the lowest free way, hit set
   * - no entry, set full
     - none

Commands
--------

``nt_maint_sched`` takes a command in a maintenance slot, once initialization is done and the previous command has answered, so a command issued while another runs (a delete behind a flush, for instance) waits in the register file. An add writes the port mask, static flag and hit flag of the data. A read, lookup, add or delete answers in cycle 4 of its slot, a VLAN write in cycle 3 and a VLAN read in cycle 4. An argument outside its range, or an unknown table or operation, answers "bad argument" in the next cycle and changes nothing. A flush visits set 0 in its own slot and one more set in each later maintenance slot, and answers after set 2,047.

Aging
-----

A prescaler counts 256 cycles while ``AGING_ENABLE`` is set, and a sweep starts every ``AGING_PERIOD`` units (never with a period of zero). A sweep visits one set a maintenance slot, behind commands and flushes. Each step removes every dynamic entry with its hit flag clear and clears the hit flag of the others. A sweep that comes due while one is running starts when it ends, so the removal window stretches by the sweep time when the period is shorter than the sweep.

Decision
========

``nt_fwd_decide`` applies the order of the interface reference. A receive error is dropped with reason ``DROP_RX_ERROR`` and not counted here. A frame without buffer is dropped next (``DROP_NO_BUFFER``), then VLAN drops. A directed host frame goes to its mask limited to the ports that exist, with the class from its prefix when bit 35 is set and ``no_edit`` set. A link-local destination goes to the host when the ingress port traps it and is dropped otherwise. A PTP frame goes to the host when the ingress port traps PTP. Otherwise the entry's port mask or all existing ports are limited to the VID's members and lose the ingress port. An empty mask is dropped (``DROP_NO_DEST``). The host reason is the trap, or "table entry" when a table entry sends the frame to the host.

The class at port q is ``PCP_CLASS[q]`` of the frame's priority. The admission request in cycle 14 carries the mask, the classes, the cell count and the first bank from the frame's handle. The verdict in cycle 16 enqueues on the admitted subset, with ``copies`` its population count. A frame with no admitted copy is dropped with ``DROP_ADMISSION``. The verdict and the enqueue are formed from the admission answer in its own cycle (an AND with the mask and a nine-bit population count), so the buffer and the egress block must register them before further logic. Counter events for ``DROP_VLAN``, ``DROP_NO_BUFFER``, ``DROP_ADMISSION`` (at least one copy refused), ``DROP_NO_DEST`` and ``HOST_TRAP`` pulse once a frame at the ingress port in cycle 17.

Assertions
==========

.. list-table::
   :header-rows: 1

   * - Checker
     - Property
   * - ``nt_classify_arb_check``
     - at most one pick a cycle, the picked channel had a request, a pick whenever a request waits, no valid request older than 32 cycles
   * - ``nt_classify_check``
     - verdict exactly 16 cycles after each pick and for the picked channel, admission answer 2 cycles after its request and a subset of it, enqueue with a non-empty mask and matching ``copies`` only with an enqueue verdict, command held until taken, one command at a time, one answer a command
   * - ``nt_classify_fdb_check``
     - no table write holds two valid entries with one key in a set

Verification
============

``make test-classify`` (eight ports) and ``make test-classify_min`` (four ports) run ``tb_nt_classify``. The testbench acts as the ingress block with two-entry channel queues, as the buffer with an admission responder that refuses random copies, and as the register file. Its reference (``classify_ref_pkg``) is written from the interface reference and the rules above and follows every slot, so it predicts each pick, verdict, enqueue, descriptor, edit field, table answer and counter pulse exactly. Six in ten PTP requests place PTP octet 0 within 24 octets of the frame's end, so the correction field is cut in some of them, and the run fails unless one-step messages with the field whole and cut are both enqueued.

The run has these parts, in order:

* initialization, and the VID 1 entry it leaves;
* two frames of one new source on two ports in one cycle, which must leave one entry on the first port;
* a frame setting the hit flag of its own entry twelve cycles after the add, clear of the learn window;
* frames from new sources with a receive error, without buffer, dropped by ingress filtering, dropped by the stream filter (``NO_MATCH_DROP`` of the port) and with a multicast source, none of which may learn;
* static unicast and multicast entries, and a frame setting the hit flag of its own dynamic entry;
* a delete issued behind a flush, which must wait for the flush's answer;
* a preemptable request that reaches the age limit behind a stream of express requests;
* six phases of random traffic at full and partial load with random port configuration, receive errors, buffer shortages, admission refusals and random table commands (flushes included);
* a phase in which every channel requests in the same cycle every 18 to 24 cycles (two requests a channel in the four-port build);
* aging with a period of 16 units, checked by the entry's lifetime only.

The figures below are for the default seed (``TEST_SEED=1``).

.. list-table::
   :header-rows: 1

   * - Target
     - Picks
     - Aged picks
     - Longest wait
     - Table answers
     - Result
   * - ``make test-classify``
     - 200,503
     - 1,911
     - 16
     - 1,150
     - pass
   * - ``make test-classify_min``
     - 127,860
     - 3,817
     - 17
     - 1,589
     - pass

Limitations
===========

A frame that the flow meter or frame elimination drops still learns its source address, because its learn is committed in cycle 10.

The forwarding select of cycle 3 chooses among nine 288-bit pending sets by 11-bit set compares. It has been synthesized only within the whole design, not alone.

The testbench reference does not follow aging sweeps slot by slot. With aging enabled it checks only that an entry learned once is removed between one and two periods (plus one sweep) later, and it compares no table answers or verdicts in that phase.

The arbitration path has not been measured alone by a make target of the project.

