============
Egress block
============

The egress block (``nt_egress``) holds the transmit queues of every destination, picks the next frame of each transmit MAC by strict priority among the eligible classes, reads the frame's cells from the shared buffer, applies the VLAN edit and drives the transmit streams. It frees every cell once its last copy has read it and returns each copy's cells to admission as a credit. Destinations are the network ports and the host (port 8). A network port has two readers, one for its express MAC (channel ``2p``) and one for its preemptable MAC (channel ``2p + 1``), and the host has one (channel ``2 * NUM_PORTS``).

``nt_egress`` holds the scheduler and remark registers, the line idle counters and the bank read arbitration with its read counts. Each destination is an ``nt_egress_dest`` and each channel an ``nt_egress_channel``. A destination and each of its channels are joined by an ``nt_egress_channel_if``, which carries the frames handed to the reader, the picks, starts and returns, the channel's held classes and taken beats, and the gate states for the start permit. The host's one channel fills both the express and the preemptable place of its destination. Each network port's gate list and shaper reach the scheduler registers through an ``nt_egress_gate_if``. Every channel drives its transmit stream through an ``nt_stream_if`` and keeps flat ports toward the bank read arbitration. The split into these modules changed no behaviour. The glue of the block (``nt_egress`` with ``nt_egress_dest`` and ``nt_egress_channel``, the other eleven modules and the register file macro as black boxes) was proved equal by the equivalence checker both ways against the block before the split, the RTL of each against the other's netlist at four ports and 16 list entries, and the eleven modules were unchanged in their sources. The whole four-port block against its previous netlist got no answer (one run stopped after 1,794 s, the other out of its 10 GB memory budget after 4,370 s).

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Work
   * - ``nt_egress_dest``
     - one a destination
     - queue, scheduler, the gate list and shaper of a network port, class eligibility, overrun
   * - ``nt_egress_channel``
     - one a channel
     - reader, deferred count FIFO, editor, R-TAG stage, frame tracking, start permit
   * - ``nt_egress_queue``
     - one a destination
     - descriptor and link RAMs, eight class lists, descriptor free list
   * - ``nt_egress_desc_free``
     - one a queue
     - never-used counter and a RAM FIFO of freed descriptor indices
   * - ``nt_sched``
     - one a destination
     - strict priority among eligible classes for the express and preemptable readers, link fault discard
   * - ``nt_gate_list``
     - one a network port
     - admin and oper gate control lists, install pass, swap, close times, hold
   * - ``nt_gate_admin``
     - one a gate list
     - admin list RAM, its clear after reset, the read window and the install pass's reads
   * - ``nt_gate_start``
     - two a network port
     - time of a swap, or of a replacement after a time change, from the list's base time, bit-serial remainder
   * - ``nt_sched_cbs``
     - one a network port
     - credit of every class
   * - ``nt_sched_track``
     - one a channel
     - class of every frame handed to a reader until its eop beat
   * - ``nt_sched_regs``
     - one
     - scheduler registers of every port
   * - ``nt_egress_reader``
     - one a channel
     - bank read requests and their urgency keys, cell ring, start threshold, credit, frame return
   * - ``nt_egress_defer``
     - one a channel
     - FIFO of cells read before their frame started, counted once it has
   * - ``nt_egress_defer_arb``
     - one a bank
     - the bank's free count slots for the channels' deferred counts, by turns, and the discard hold
   * - ``nt_egress_edit``
     - one a channel
     - VLAN push, pop and rewrite, beat sequencing, stream output register
   * - ``nt_egress_rtag``
     - one a network channel
     - R-TAG insert, rewrite and strip behind the editor
   * - ``nt_egress_remark_regs``
     - one
     - color remark registers of every network port
   * - ``nt_egress_bank_arb``
     - one a bank
     - urgency arbitration of the bank's read port, shared reads
   * - ``nt_egress_read_count``
     - one a bank
     - multicast read counts, cell frees, post-reset clear

Queues
======

A queue stores descriptors (``desc_t``) in a RAM of 2,048 entries and the link of each descriptor in a second RAM of the same depth. The eight class lists are linked lists through the link RAM, with the head, the tail and the count of every class in flops. An enqueue writes the descriptor at a free index and, when the class is not empty, writes that index into the link entry of the old tail. Every destination named in the enqueue mask takes its copy in the same cycle, so the block takes one enqueue a cycle on every port at once.

A pop reads the descriptor and its link at the class head in the same cycle. The descriptor reaches the scheduler one cycle later, and the pop takes effect in that cycle if the scheduler commits it (section Scheduling). The link then becomes the new head, so a class cannot be popped in the cycle its pop takes effect. An enqueue to a class of one frame in the cycle of its pop writes the link entry that the pop reads, and the read returns the old entry, so the new index is kept aside and becomes the head.

A popped frame keeps its descriptor index until its MAC takes its sop beat, because until then it can come back (section Start permit). The reader passes the index back when the frame starts, and the queue returns it to the free list two cycles later, after a discard's index and the express reader's if they fall in the same cycle. A discarded frame's index returns one cycle after its pop takes effect. The tail of a class writes its link on the next enqueue of the class for as long as its index is held (``tail_live``), whether it is still queued or already popped, so every held frame of a class links to the frame enqueued after it.

A frame that comes back is written into its class head, with its guard duration formed again from its length, and the class count rises by one. Its link still names the frame that was the head, or the frame enqueued after it when the class had emptied, so the class keeps its enqueue order. A reader gives back at most two frames, the older first, and when both are of one class the older becomes the head and links to the younger. The return takes effect in a cycle with no pop in flight, and the scheduler picks nothing from the cycle the reader withdraws until the cycle of the return, so every pop reads the restored heads.

The free list needs no RAM initialization. A counter hands out indices 0 to 2,047 once each, and afterwards indices come from a FIFO of freed indices in a 2,048-entry RAM. A two-entry stash in flops sits in front of the FIFO so that an index can be handed out in every cycle: a freed index goes straight to the stash while the RAM part is empty, and the stash is refilled from the RAM one read ahead. The count is exact in every cycle. An index read from the RAM is handed out as it lands while the stash is empty, so an enqueue finds an index whenever the count is above zero. The admission samples ``desc_avail[q]`` one cycle before the enqueue of the copy it admits, so in each cycle one copy can be on its way that the count does not show yet, and that copy's enqueue is seen in the same cycle. ``desc_avail[q]`` is therefore high while the free count is two or more, or one with no enqueue to q in the cycle, and a port takes exactly its 2,048 copies.

The bridge builds every queue with ``DESC_PER_PORT`` (2,048) descriptors and the read counts with the whole pool of ``TOTAL_CELLS``. ``nt_egress`` takes both as parameters, ``DESC_COUNT`` (8 to 2,048) and ``POOL_CELLS`` (4,096 to 65,536), each a power of two, and the descriptor index and the read count address narrow with them. Only the layout and its unit test set them lower (section Verification).

Scheduling
==========

The scheduler of a network port serves two readers. The express reader takes the highest eligible class whose bit in ``PREEMPT_CLASSES`` is clear and the preemptable reader the highest whose bit is set. A class is eligible when it is non-empty, its gate is open, its head frame fits before the class's close time and, when it is shaped, its credit is zero or more. During a link fault every non-empty class is eligible, so the discard walk never waits for a gate. The host has only the express reader, which serves all eight classes. Class 7 is served first. A queue has one descriptor read port, so at most one reader of a destination is served a cycle, the express reader first.

A reader asks for its next frame from the cycle after the last read of the frame ahead is granted, once that frame has at most four cells left to send, and at once when it holds no frame. A frame of four cells or fewer has at most four cells left from the start, so the reader asks as soon as it is the head frame and its reads are granted, whether or not it has started. The frame's last responses can land after the next descriptor, because every read carries its own ring slot and discard flag to its response. The four-cell point is where a ring of five cells would have read the frame whole, so reading further ahead does not move the choice earlier. The frame is therefore chosen while the frame before it still streams, and back-to-back frames leave with no gap of the block's own.

A pick takes effect only in a cycle in which the frame ahead has started, that is in which its MAC takes the sop beat or has taken it before (``head_started``), so a reader never takes a second frame from its queue before the first has started. A short frame's sop beat is offered before its start, and the reader asks while it waits. The queue reads the head of the class picked in that cycle, and the pick takes effect in the next cycle (``pop_commit``) only when the MAC took the sop beat in the pick cycle (``take_pick``). Otherwise it lapses, the queue is left as it was, and the reader asks again. The pick is thus made in the cycle of the MAC's start, as a pick on the start itself would be, without the MAC's ready on the path into the queue's read address.

A pick that lapses still hands its descriptor to the reader (``peek``), and the reader reads that frame's cells ahead, behind the head frame, as a frame not taken from its queue (``spec``). Each later peek or pick that names the same descriptor keeps those cells, and the pick that takes effect at the start turns the frame into an ordinary one. A peek or pick of another frame, because a higher class arrived or a class became eligible, drops the frame read ahead and reads the new one in its place, from the same ring cell, and the reader marks the dropped frame's reads in flight as stale. A frame read ahead that is still not taken when the head frame's eop beat is loaded, which happens only while the scheduler picks nothing (``TX_ENABLE`` clear, a link fault or a return of the other reader), is dropped too. Nothing of a frame read ahead is counted, and it never goes back to its queue, since it never left it. The frames that leave are therefore exactly those of a pick at the start, and the pick at the start finds the first reads of its frame already made when the order of the classes did not change. The R-TAG stage takes the sop beat of a frame marked for strip a cycle before the MAC does, and such a frame counts as started from there, because a pick a cycle later left 16-byte gaps between 64-byte frames at line rate. Its MAC can still hold it after that, so a frame behind a short frame marked for strip can be picked before that frame starts. A frame enqueued after the pick waits for the frame taken, so a higher class can be passed by one frame of a lower class that has not started. A higher class that is waiting when the MAC takes the previous sop beat is never passed.

While a reader withdraws its frames or they wait to go back, the scheduler of that destination picks nothing, and a pick made in the cycle before the withdrawal lapses (section Start permit). A class is picked for one reader only while the other reader holds no frame of it. This matters only after a change of ``PREEMPT_CLASSES``, and it keeps a frame handed back from linking to a frame that the other reader has already sent.

With ``TX_ENABLE`` clear the scheduler starts nothing, frames already handed over are sent, and the queues fill until admission refuses. While ``link_fault[q]`` is high, every frame popped for port q is marked for discard. The reader walks its cells with ordinary bank reads and drops the data, frees its cells, sends its credit and puts no beat on the stream. Each discard pulses ``DROP_LINK`` of port q through ``cnt_ev`` in the cycle its descriptor reaches the reader, at most one a port a cycle. The discard walk also needs ``TX_ENABLE``. A reader takes a discard only while every frame it holds is on the wire, because a frame that has not started can still go back to its queue, and its link would then lead to the discarded frame's freed descriptor. A frame that has not started cannot start during the fault either, so the reader hands it back. The destination passes the fault with ``TX_ENABLE`` set to both readers (``discarding``), and each reader registers it. While the registered fault is high, the reader's head frame has not started and its MAC is between frames, the reader withdraws its frames as after a failed start permit (section Start permit). The MAC must have taken the eop beat of the frame before, because that frame's last beats can still wait in the editor and the R-TAG stage, and a withdrawal drops them. The withdrawal therefore comes 2 cycles after ``link_fault[q]`` rises, or, when a frame was on the wire with another picked behind it, 3 cycles after the MAC takes the eop beat of the frame on the wire. The frames go back to their class heads, and the discard walk then takes them in their queue order. A frame on the wire when the fault begins is sent to its end, so it is the only frame that a reader keeps through a fault. With ``TX_ENABLE`` clear nothing is handed back, and the frames already handed over are sent when the link returns.

Gate control lists
==================

``nt_gate_list`` keeps the admin list in a RAM of its own (``nt_gate_admin``, 40 bits an entry: states, operation, interval) and the oper list in one of two banks, each a pair of RAMs behind ``nt_ram_1r1w``: the entries and the runs (for every class, the open time from the entry's start to the first later entry that closes it, 32 bits a class). Register writes go to the admin RAM only. The install pass copies the admin list into the bank that is not oper, with its runs, and a swap flips the bank bit, so the admin list keeps its entries as written. The runner reads the oper bank.

The admin RAM is cleared after reset, one entry a cycle, to all gates closed, operation 0 and an interval of 32. ``GCL_DATA1`` writes are refused until initialization ends, which comes after the clear, because the egress block raises its ``clear_done`` only once the read counts and every admin list are cleared. ``GCL_DATA0`` and ``GCL_DATA1`` read a window register that holds the entry at ``GCL_INDEX``. Every write that moves the index (``GCL_INDEX``, or an accepted ``GCL_DATA1``) reads the entry at the new index in its own cycle, and in the next cycle a read takes the RAM's output directly, so the window is never behind the index. The window and the install pass share the RAM's read port. The window goes first, and the pass waits a cycle for each window read, which only lengthens the placement of a swap by a few cycles.

The schedule is followed by countdowns rather than by compares with the PTP time. ``entry_step``, ``cycle_step`` and ``swap_step`` hold the nanoseconds from the next cycle's time to the end of the entry, the end of the cycle and the swap, which is the time left at the current cycle less its ``step_ns``. The new values are reduced by ``step_ns_next`` of the time interface, the step of the next cycle, as they are registered, so the test for a change in the next cycle is a sign test of a register. The run, cycle and swap close times are kept in the same form. A countdown that passes zero is reloaded with the overshoot plus the next interval, so no rounding builds up and each change lands in the first cycle whose time reaches it. Entries last at least 32 ns (12 cycles), and the entry after the current one is prefetched with its runs in the cycle after the current one starts. The bank's answer is registered as it arrives, and the close of every class that opens with the fetched entry is formed from those registers in the cycle after, 3 cycles after the entry start. Entry 0 of the oper list is cached with its first and cycle runs for the cycle restart.

A ``CONFIG_CHANGE`` starts two jobs. The install pass reads the admin entries from the last to the first, one a cycle, and writes each entry and its runs, formed from the entry and the runs after it (a run that reaches the list end is infinite, and the cycle close covers it). The runs are registered before the bank write, so each entry is written in the cycle after it is read, and the head of the new list (entry 0 with its first and cycle runs) is formed from registers in that same cycle for entry 0. ``nt_gate_start`` places the swap. It takes the time of the cycle after the acknowledge plus 2,048 ns, subtracts the base time, and when the base time lies ahead uses the difference directly (two seconds or more ahead, it looks again). Otherwise it forms the remainder of the difference by the cycle time bit-serially: 10^9 mod the cycle time over 30 steps, the seconds over 48 steps with that weight, the nanoseconds over 30 steps, each step a doubling, an add and at most two subtractions, then adds the two remainders and reduces the sum in two more cycles. It finishes in 114 cycles, less than the 2,048 ns lead less a 1,500-byte frame, so the swap time it gives is always ahead. The swap is armed once both jobs are done.

Guard bands
===========

Each class has four close times kept as countdowns: the run close, loaded when the class opens at an entry start or a cycle start, the cycle close (next cycle start plus the class's open run from entry 0), the swap close (swap time plus the open run from the new list's entry 0) and the replacement close (replacement time plus the open run from the oper list's entry 0). The registered close time of the class is the least of the four, formed as the least of two pairs. Every value that a list start or an entry change loads into them is kept ready in a countdown of its own, so the close time is selected from registers with no add in front of the compares. The swap and the next cycle start each keep the first close of the list and the close one cycle later, and the run close of every class that opens with the prefetched entry is formed in the cycle after its runs arrive. The head frame's guard duration, ``ceil((length + 22) * 82 / 256) + 18`` ns with the 7 cycles from the pick to the start permit counted as 18 ns, is computed at enqueue and kept in the queue. The 18 ns are folded into the rounding constant of the duration, so no add follows the multiply, and the link RAM carries the successor's duration, so the new head's duration is known in the cycle the head moves. Eligibility is then one compare of two registered values, which keeps the time compare out of the selection path.

An express frame can wait at its MAC for the preemptable MAC of its port, so an express class also needs the wait ``P`` of the interface reference while that MAC may hold the line. ``nt_egress_dest`` keeps a second close time for each class, registered from the close of the cycle before less that cycle's time step and less ``P``, so it is the time left to the close of the cycle before. The lag is conservative where the close moves later, which delays the pick of such a class by a cycle at the opening, and a close that moves earlier by more than a step is a swap or replacement close at least 2,048 ns ahead, which every frame with its wait fits. ``P`` is chosen from the port's ``preempt_state`` record (``nt_mm_pkg``), registered at the port: the wait of the longest whole frame while preemption is not active or a whole frame is on the line, and otherwise the cut wait of the port's ``ADD_FRAG_SIZE``, all constants of ``nt_sched_pkg``. The preemptable MAC may hold the line while the record shows it sending, or while the preemptable channel has a frame picked (``preemptable_picked`` of ``nt_sched``) or held (``nt_sched_track``) unless the hold is in effect at the port and still requested. An express class is then eligible when both compares pass, so the new terms add an AND and an OR after the compares and no add, and with no such wait the eligibility is as before. A preemptable class keeps the one compare.

Review case R1 follows from the swap close. With class 3 open in every entry of the running list its run and cycle closes are infinite, but once the swap at T is armed the swap close is T, because class 3 is closed in the new list's entry 0, and a 1,500-byte frame (488 ns) at T - 200 ns fails the compare. The swap close also applies before the first swap, while no list runs and every gate is open, as long as ``GATE_ENABLE`` is set. A frame picked in the last cycles before that swap would otherwise start with an infinite close time and run into a gate that the new list closes at T. With ``GATE_ENABLE`` clear the gates stay open across the swap, so the close time stays infinite. While the swap time is being placed the swap close is infinite, which is safe because the swap is at least 2,048 ns away and a placement takes at most 260 cycles including the install pass of 256 entries. Each ``GCL_INDEX`` write to the port meanwhile delays the pass by a cycle, so with such a write in every other cycle the placement takes at most 388 cycles (993 ns).

Start permit
============

A frame selected early can wait for the port's other MAC (review case S3) or for the frame ahead of it on its own MAC. The block therefore repeats the test on the sop beat it offers. The selection counts the 7 cycles to the earliest offer in the head frame's guard duration, so a frame picked with its MAC idle and the other MAC quiet passes the permit when it is offered, and an express frame picked while the preemptable MAC may hold the line passes it at the latest start behind that MAC (section Guard bands). ``nt_sched_track`` follows the class of every frame handed to a reader until its eop beat, and the permit ``start_ok`` of each channel is the offered class's gate state and the compare of ``ceil((M + 12) * 82 / 256)`` with the close time, M being the length in the sop beat's ``meta``. The MAC starts a frame only while the permit is high.

A frame whose sop beat is offered with the permit low and not taken goes back to its queue, with the frame picked behind it if there is one. A frame read ahead behind it is dropped and not returned. A link fault hands back a head frame that has not started in the same way (section Scheduling), and the permit is held low in the cycle of that withdrawal too, the host's included. The failure is registered without the MAC's ready (``withdraw_request``), and in the next cycle the permit of the channel is held low so that the MAC cannot take the beat. A MAC that took the beat in the cycle of the failure has started the frame, and that cancels the request. At the end of that cycle the editor and the R-TAG stage drop the frame's beats and state, the reader empties its frame list and its ring, rolls its allocation back to the oldest ring cell, stops the read side unless it walks a discard, and marks the reads still in flight as stale, so their responses are dropped. A pick made in the cycle of the failure lapses. From the next cycle the reader offers its one or two frames (class, index and length) to the queue, which writes them back into their class heads in a cycle with no pop in flight (section Queues). In that cycle ``nt_sched_track`` removes their entries, which were the newest, so the shaper sees the class busy until the frames are queued again. With the queue idle the return takes effect 2 cycles after the failure, the scheduler picks again in the cycle after, and the next frame's sop beat is valid 7 cycles later, as on an idle line. Both readers of a port can give frames back at once, and the express reader's go first.

Nothing of a frame is counted before its start. A read counts toward its cell's copies only when its frame is the reader's head and its MAC has taken the sop beat (``read_counts``, from registers). The other reads of the frame are marked in their ring slots, and when the editor releases such a slot, which happens only after the start, the cell goes into the channel's ``nt_egress_defer`` FIFO and is counted later (section Multicast read counts). A frame that goes back releases no slot, so its cells stay allocated and its multicast counts unchanged, and when it is picked again every cell is read again. Its credit is sent when the frame has both started and been read whole, whichever comes last, and a discarded frame's credit when it has been read whole. A start credit that meets a discard's credit in one cycle waits one cycle.

In the S3 case (class 0 closing at cycle 300, its frame prefetched at cycle 0, express traffic on the line until cycle 250) the frame's 484 ns no longer fit from about cycle 111, the frame goes back, the preemptable MAC takes the next open class, and the class 0 frame leaves first of its class in its next window.

Time set and adjustment
=======================

A set or an adjustment (review case S2) does not disturb the countdowns, because they follow elapsed time. In the first cycle with the new time (``jump`` of the time interface) every port with a list starts a replacement of its oper list by itself, whether or not an admin swap is pending. A second start engine (``u_restart``) places the next cycle start of the oper list at least 2,048 ns after the new time, and at that instant the list restarts at entry 0 from the cached head, with the replacement close applied while it is pending and the cycle time extension counted against it. Until then the list keeps its old rhythm, so an offset of -37 s closes nothing for 37 s and +37 s walks through no entries.

A pending admin swap is placed again in the same cycle by the swap's own engine, so both placements start from the same time. Each has its countdown, and the earlier one fires. A swap drops the replacement, and a replacement leaves the swap armed. Both close times count towards the close of a class while they are pending, so a class that stays open in the oper list is still closed in time for a swap behind the replacement.

Credit-based shaper
===================

``nt_sched_cbs`` keeps a 42-bit credit a class in 2^-16 bit. A class is active while its queue count is non-zero or a reader holds one of its frames, as tracked by ``nt_sched_track``. The queue's count is used rather than ``class_ready``, which drops for a cycle after every pop and would lose one idle slope increment a frame. Each beat a MAC takes is charged in its cycle, and the eop beat also carries the 24 bytes of FCS, preamble and gap. The credit is limited to ``HI_CREDIT`` and ``-LO_CREDIT``, and the bound checker asserts that limit in every cycle.

Hold and release
================

The runner applies each entry's operation in the cycle the entry takes effect: Set-And-Hold-MAC sets the port's hold state and Set-And-Release-MAC clears it. ``hold_request[p]`` is the hold state while the list runs, and the merge sublayer holds the preemptable MAC while it is asserted.

Timing
======

The time compare is a sign test of a countdown register. The close time is registered from the least of three countdowns, and eligibility compares it with the registered head duration. The start permit compares a duration computed from the registered sop beat's length with the registered close time of its class. The frame return keeps the MAC's start decision out of the reader's logic: the permit's failure, the MAC's take of the sop beat and a bank grant each enter a register through a gate or two, and the withdrawal, the descriptor release, the returned heads and the deferred counts are formed from registers. The start engine keeps its lead less the steps so far and forms the start time left in its last cycle as one add, with the cycle's step on the low bits alone, and the install pass does one 32-bit add a class a cycle. ``make synth`` times them with the default build. The close times that a list start or an entry change loads are kept ready in registers, so the longest paths run from the list's state through the start selection or the entry prefetch and the minimum compares into a close register.

The fetched runs are registered after the bank select, and the install pass reads the admin RAM, which has no bank select, forms the head from registers and registers each entry's runs before the bank write, so no bank select or run sum meets a RAM's input. Every close and countdown register takes one sum of a time and an addend, each selected from registers by the list's decisions (the fetched run, the interval, the cycle time or the run of a list head). ``step_ns_next`` comes from the time base's next values without a register and arrives late in the cycle, so it stays out of that sum: the sum and the sum less 512 are formed side by side, the step is subtracted from the low nine bits alone, and their borrow selects the high bits (``sum_less_step`` in the scheduler package). The swap and replacement closes enter the close minimum from their registers, so a close just placed counts from the next cycle, well before its start at least 2,048 ns ahead. The start engine adds and reduces its two remainders in cycles of their own, and finds a base one second ahead by equality compares of the seconds. The figures of ``make synth`` are listed in the known issues (Clock margin at the slow corner).

Readers
=======

Cell k of a frame lies in bank ``(first_bank + k) mod NUM_BANKS``. The descriptor holds the first cell of every bank, and the link returned with each read names the same bank's next cell of the frame. A reader keeps, for every bank, the cell number and address of its next cell there. When a frame is handed over, the first cell of every bank is requested at once. A bank is asked again in the cycle its previous read returns, for the cell named by the link of that response or, when the read names no further cell of its frame, for the next frame's first cell in that bank. The returning link reaches the arbitration only through the cell select, beside the key. Each reader therefore waits for at most one response a bank and up to ``NUM_BANKS`` in all. The frame length gives the cell count and the last cell.

A reader holds its cells in a ring of eight 32-byte slots: the cell being sent and up to seven prefetched cells. A cell may be requested once it fits in the ring, counted from the cell being sent, whatever frame it belongs to, so the next frame's cells are fetched into the slots that the current frame frees. A slot is freed when the editor has taken the last word it needs from it. A read that serves a reader writes the response into the slot picked at grant time. Byte k of a cell is bits ``8k + 7`` to ``8k`` of the read data, so stream word w of a cell is bits ``64w + 63`` to ``64w``.

The start threshold is the set of the frame's first cells, one a bank or the whole frame if that is shorter, that must be in the ring or granted before the reader raises sop. Only the first cell must be in the ring, because a granted read lands 4 cycles after its grant, before the editor needs the cell. The cell after a granted first cell in its bank is requested at most 2 cycles after sop, in the cycle that first cell returns, with at least 18 words ahead in the eight-port build and 10 in the four-port build. That is more than the 9 words of a cell whose bank's previous cell was served at its last cycle, a case the bound below already covers.

.. list-table::
   :header-rows: 1

   * - Build
     - Banks
     - Start threshold
     - In the ring at sop
   * - eight ports
     - 4
     - 4 cells granted
     - the first cell
   * - four ports
     - 2
     - 2 cells granted
     - the first cell

A larger threshold would break the sop latency bound, because any further cell needs a link that returns with a first cell.

The MAC decides its earliest start 2 cycles after its last slot, so the sop of a frame that waits must be valid by then. The next frame's descriptor lands in the cycle after the frame is chosen, its first cells are requested in the next cycle into the slots that the head frame leaves free, and its sop needs only the first of them in the ring. With a ring of five and every first cell in the ring, the next frame's fourth cell could be requested only once the head frame's last cell was being sent, and a short last cell left the next sop up to 4 cycles late. How early the head frame's last read must be granted for the next sop to be on time is given in section Bank read arbitration, Transmit gap.

The frame's reads end with its last response, which comes 3 cycles after its last grant, so the reader times that end from the grant and keeps the frame's class and cell count from it. It pulses ``credit`` with the destination port, the class and the frame's cell count once the frame has been read whole and its MAC has taken the sop beat, whichever comes last (section Start permit). The next frame's descriptor may land before the last response.

Bank read arbitration
=====================

Each bank has one arbiter with one read a cycle. A reader's request for a bank carries an urgency key, and the arbiter grants the smallest key, the lower channel winning a tie:

.. list-table::
   :header-rows: 1

   * - Request
     - Key order
   * - the first cell in the bank of a fresh frame on an idle line, before its sop
     - first, the longest waiting first
   * - a cell at most four cells past the cell being sent, five for a frame's last cell, its MAC taking beats (for the first cells of the next frame, the frame's first cell)
     - next, lowest rank first, express before preemptable at equal rank
   * - any other cell (deeper in the ring, the next frame, a frame not yet started, a frame its MAC holds)
     - next, in the same order, the next frame's words counted from the cell being sent
   * - a cell of a frame being discarded
     - last

The key is 8 bits: a bit that is set for the last two rows, a bit that is clear only in the first row, the rank and a bit that is set for a preemptable reader. The rank is the words ahead, with two exceptions. The first cell of a frame in each bank is ranked, and made urgent, by the words ahead of the frame's first cell, because the sop waits for all of them (the start threshold), and for the frame behind the head by one word fewer, never below zero. The last cell of a frame is ranked by its words ahead less the words its cell lacks to be full (``4 - n`` for a last cell of n words, never below zero). The reasons are given in section Transmit gap. A first-rank key holds only the one's complement of a 2-bit age since the frame was handed over, so it lies below every other key and the oldest first-rank request has the smallest.

A line is a network port's two MACs, or the host. It is idle once neither of its readers has held a frame in its editor for 16 cycles (``IDLE_CYCLES``). A frame is fresh when it was enqueued to an empty queue and its reader takes it two cycles later, which an idle reader always does. The block takes one enqueue a cycle, so the first-rank requests of different cells reach a bank at most one a cycle, and the copies of a multicast frame name the same cells, so one read serves them all. A frame that waited in its queue, for its gate or for ``TX_ENABLE``, is never fresh, so a burst of such frames starting together cannot hold back a fresh one.

The words ahead of a cell are the frame's words still to be sent before the cell's first word, counted from the editor's word index. For readers that send one word a cycle this is the time left before the cell is needed, so the order is earliest deadline first. The oldest ring cell moves a cycle after the word index enters the next cell, so in that cycle the reader counts the 4 words of the cell just left as taken (``cell_entered``). Counted within the cell alone, every request of the reader ranked 4 words late for one cycle in four. The editor of a frame whose tag is popped takes the low half of the next stored word with each beat from beat 1 on, so it needs each cell one beat before the cell's first word. Every words-ahead count of such a frame's own cells, from its sop load and before it, and of the next frame's cells while it is on the wire, is therefore one less (``pop_demand``). A request is urgent from the cycle its reader loads the sop beat, or from the cycle before when the first cell's response completes the start threshold in that cycle, and it stops being urgent in any cycle after one in which the MAC held a loaded beat inside the frame. Every reader whose request names the winner's cell in that cycle is served by the same read. The grant is registered, the bank sees the read in the next cycle and the response two cycles later, and the editor can load the cell's first word in the cycle after that, 4 cycles after the grant, so a read granted with 4 or more words ahead is in time.

The distance of each bank's next cell from the oldest cell of the ring is kept in a register (``read_distance``) that is loaded from the next cycle's values, with the grant only choosing between two sums. The key is therefore formed from registers by a 5-bit subtraction and the urgency terms, and the adders of the cell sequence are off the arbitration path. A second register (``start_distance``) keeps the distance of the frame's first cell in the same way. The words ahead of these cells, less the words that the last cell of the frame on the wire lacks when the reads are for the next frame (``ahead_short``), are registered beside them, so the key still starts with one 5-bit subtraction. Their behaviour is that of the sums they replace, and the bound checker asserts them equal in every cycle.

First-rank wait
---------------

First-rank requests reach a bank at most one a cycle and are served oldest first ahead of every other request. A held bank cycle of the buffer's return rule comes at most once in 12 cycles, and at most ``NUM_PORTS + 1`` lines can become fresh in a row before one of them must first send its frame and then stay idle for 16 cycles. A first-rank request therefore waits at most for one that arrived a cycle earlier behind a held cycle, so its wait is at most 1 cycle. With its first reads granted in the cycle after the frame is handed over, a fresh frame offers its sop 8 cycles after its enqueue, and at most 9 with the wait, 10 with an R-TAG strip.

Urgent wait
-----------

The worst wait of an urgent request R is bounded by counting the reads granted ahead of it, by line. The two MACs of a port take turns on the line, so at most ``NUM_PORTS + 1`` lines (9 or 5) hold a reader that sends, and a reader whose MAC holds it is not urgent. A reader has at most one request at a bank. Once served with 4 or more words ahead, as the bound below gives by induction, it can ask the same bank again in the cycle the response returns, 3 cycles later, and then for a cell ``NUM_BANKS`` places further on, with at least 17 words ahead in the eight-port build and 9 in the four-port build. Its rank is then at least 14 and 6, because only a frame's last cell is ranked up to 3 below its words ahead, and after its last cell a reader asks for no further cell of that frame.

A line passes R with a first-rank read at most once. It cannot also have passed R while sending: a reader that is granted a read with 4 or more words ahead stays in its frame at least 5 more cycles, and the line must then be idle for 16 cycles, longer than R can wait. After the first-rank read the frame's next cell in that bank becomes urgent at the earliest in the cycle before its sop, at least 3 cycles later, with 16 words ahead in the eight-port build, when R has at most 13 left, so in that build it does not pass R. In the four-port build it becomes urgent with 8 words ahead and counts as the line's second pass, like a sending reader's return. The first rank therefore changes no figure below, because the bound counts lines, and a line that is idle sends nothing.

In the eight-port build a request other than a last cell becomes urgent with a rank of at most 16, so 3 cycles later its rank is at most 13, below that of any line coming back. Every other line passes it at most once and the wait is at most 8 cycles. A last cell of n words becomes urgent one cell sooner, with 19 words ahead and a rank of ``15 + n``, and a line first served in one of its first ``n - 1`` cycles can come back with a rank of 14 while its rank is still 14 or more, so it waits at most ``7 + n`` cycles.

In the four-port build a cell whose link comes with the response of the cell two places before it is asked for in the cycle that response arrives. The third cell of a frame starting from idle is therefore asked for, and urgent, from the cycle before the sop beat is loaded, when the first cell's response completes the start threshold, with 9 words ahead, counted as 8 until the sop. A cell whose bank's previous cell was served at its last cycle is asked for with 9 words ahead too. A request with 9 words ahead is granted within 5 cycles, before any line can come back with a lower rank, so five lines whose such requests meet at one bank in one cycle are served with one cycle to spare. A popped frame's third cell has 8 words ahead of the editor's need and is served in exactly its 5 cycles, the last grant leaving 4 words ahead of the need.

A line's requests at one bank are for cells 8 words apart, so in the four-port build their deadlines lie 8 cycles apart, except that a last cell of n words is ranked ``4 - n`` words sooner and the next frame's first cell in the same bank is ranked 4 words after that. A request R that enters the ring with 15 words ahead can wait its 11 cycles for two requests of each of the 4 other lines with earlier deadlines, and up to three of a line that ends a frame on that bank with a short last cell, so that case has no margin.

The slack of a request is set by its rank when it becomes urgent. For a last cell it is the slack of the transmit gap, because its words ahead exceed its rank by its shift:

.. list-table::
   :header-rows: 1

   * - Build
     - Request
     - Words ahead
     - Slack
     - Worst wait
   * - eight ports
     - a cell entering the ring in steady state
     - 15
     - 11 cycles
     - 8 cycles
   * - eight ports
     - the fifth cell, urgent from the cycle before the sop
     - 17
     - 12 cycles
     - 8 cycles
   * - four ports
     - a cell entering the ring in steady state
     - 15
     - 11 cycles
     - 8 cycles, 11 or more at a frame boundary
   * - four ports
     - the third cell, urgent from the cycle before the sop
     - 9
     - 5 cycles
     - 4 cycles
   * - four ports
     - the third cell of a popped frame, counted to the editor's need
     - 8
     - 4 cycles
     - 4 cycles
   * - four ports
     - a cell whose bank's previous cell was served at its last cycle
     - 9
     - 5 cycles
     - 4 cycles
   * - eight ports
     - a frame's last cell of n words, steady state
     - 19
     - ``11 + n`` cycles
     - ``7 + n`` cycles
   * - four ports
     - a frame's last cell of n words, steady state
     - 19
     - ``11 + n`` cycles
     - ``11 + n`` cycles
   * - four ports
     - the last cell of a three-cell frame, urgent from the cycle before the sop
     - 9
     - ``1 + n`` cycles
     - 4 cycles

The slack counts the cycles in which a grant still lets the editor load the cell's first word on time, less one, and for a last cell the cycles in which it is granted with a rank of 4 or more, less one. The four-port last cell of a three-cell frame can miss its slack by up to ``3 - n`` cycles, which delays the next sop (section Transmit gap) but not the frame's own data, since its words ahead stay 4 or more. The four-port steady-state last cell is counted as the other four-port steady-state cells, with its words ahead one cell longer, and has no margin. In the four-port build a cell needs the link of the cell two places before it, so a late cell can hand its lateness to the next cell of its bank. That cell then has 5 cycles of slack plus whatever the earlier cell had left, so the lateness never grows. The bound checker asserts the result directly (``urgent_read_in_time``): an urgent read of the head frame is never granted with fewer than 4 words ahead of its editor's need. The testbench also measures the worst wait of an urgent request and of a first-rank request (``make test-egress``, ``make test-egress_4p``).

At a frame boundary the next frame's first cell in a bank can lie closer than ``NUM_BANKS`` places, and it is asked for as early as the cycle in which the last read of the frame before returns. A line that ends one frame and starts the next can therefore pass R once more with that cell, which is ranked by the frame's first word. For the words ahead, the margin of 3 cycles in the eight-port build covers three such lines, and that of 4 ranks covers four for an eight-port last cell. The four-port steady case has no margin for them, as above. This is argued, not proved.

Transmit gap
------------

The last read of a frame frees its reader for the next frame. When that read is granted in cycle g, the reader asks for its next frame in g + 1, the scheduler pops the frame in that cycle and the descriptor lands in g + 2. The first reads are requested in g + 3, in a bank whose last read of the frame before returns in that cycle as well, so the next frame's first cell can be granted in g + 3 and is in the ring in g + 7. The sop waits for the first cell in the ring and for the first cell of every other bank to be granted, so all of these are ranked by the words ahead of the frame's first word. Ranked by their own words ahead, the later ones were not urgent behind a short frame and could hold the sop back by several cycles.

While the MAC takes every beat of a frame that is not edited, the editor loads the eop beat in cycle D = g + W + n - 1, W being the words ahead at the grant and n the words of the last cell, and the MAC takes it in D + 1. The editor loads the next sop beat no earlier than D + 1, when its output register frees, and the sop is then valid at the MAC in D + 2, 1 cycle after the eop. A frame whose R-TAG is stripped reaches the MAC a cycle later, because the R-TAG stage offers it with its next beat, so it meets the MAC's earliest start only when its sop beat is loaded in D + 1, and any other frame when it is loaded by D + 2.

Ranked as if its cell were full, a last cell granted with a rank of 4 or more has W + n of at least 8, so D is at least g + 7 and the next frame's first cell is in the ring by D. The first reads of a stripped frame then have one cycle to spare and those of any other frame two. A push ends the frame a word later in this count. A pop ends it a word sooner, because the editor takes half of the next stored word with each beat, and the words ahead of a popped frame are counted one less for that reason, so its last cell is ranked by its true end and keeps the same cycles. The next frame's first reads are ranked by one word fewer than the words to its first word, so one granted with a rank of 4 or more is in the ring by D, a cycle before a stripped frame needs it. Behind a frame H of up to four cells the pick comes only at H's start, but the frame behind is read ahead from the peek (section Scheduling). In the eight-port build every cell of H is a first cell, granted by its sop, so the reader asks in the cycle after the eop beat of the frame before H is loaded (D' + 1), the peek lands in D' + 2 and the first reads are asked for in D' + 3. H's sop beat is loaded in D' + 1 and, after the MAC's gap, taken in D' + 4 at the earliest, so behind an 8-beat H (D = D' + 10) a first read granted by D' + 6 is in the ring a cycle before a stripped frame needs it. That leaves 4 cycles, against 2 when the reads waited for the pick at H's start, and one more for a frame that keeps its R-TAG. The first 2 of them are not urgent, because H's sop beat waits for its MAC, so they give way to every urgent read, and nine lines whose next frames ask one bank for their first cells in the same 4 cycles cannot all be served in them. In the four-port build H's third and fourth cells need a link and are asked for from the cycle before H's sop, so the peek waits for their grant. When the pick at H's start takes another frame than the one read ahead, its first reads come 2 cycles after the pick, as before.

The reader checker asserts the reader's share of the rule. The frame's last read is granted at least 7 cycles before its eop beat is loaded (``last_read_in_time``, counted whether or not the next frame has been handed over since), and a reader that holds only the frame on the wire asks for its next frame at least 6 cycles before that load (``next_frame_in_time``). Both leads are shorter by the beats that a frame of fewer than 8 beats lacks, because the MAC pads it, and neither applies when the MAC held the frame or a discard walk was loaded during it. In the four-port build the last cell of a three-cell frame (65 to 96 bytes) becomes urgent at sop with a rank of ``4 + n`` and can be passed by the 4 other lines, so the checker holds that frame to leads 2 cycles shorter, enough for a frame that keeps its R-TAG. Whether a queued frame is popped at once, and whether its first reads wait, is checked by the testbench's eop-to-sop measure.

The rule rests on the rank bound of the last cell, which the table above gives for the steady state, and it assumes that the next frame's first reads are ranked by their true deadline. Their words ahead are counted from the cell being sent, so the words that the last cell of the frame on the wire lacks (``4 - n``, the shift of that cell's own rank) are subtracted from every rank of the next frame. Without this they ranked up to 3 words late after a short last cell, and ``make test-egress_seed21`` offered a sop 3 cycles after the eop. A last cell is urgent from 19 words ahead, one cell sooner than other cells, so in the eight-port build it keeps a margin of 4 ranks over its worst wait, which also covers lines that pass it at a frame boundary.

Multicast read counts
=====================

A cell of a copy with ``copies`` equal to 1 is freed when that copy's read counts. For more copies, each bank has a count RAM of one 4-bit entry a cell (16,384 entries in the eight-port build, 32,768 in the four-port build) behind ``nt_ram_1r1w``. A counted read of such a cell reads the count in the cycle the bank sees the read, adds the number of counting readers the read served in the next cycle and writes the sum back, or zero when the sum equals ``copies``. That read frees the cell, and the free is pulsed with the read's response, so a cell is never freed before its data has left the bank. Two counts of one cell in consecutive cycles meet the RAM's old-data read, so the second takes the first one's sum from a forwarding register. A discarded copy's reads count like any others.

A read counts only the readers whose frame had started at the grant (section Start permit). The cells that a frame read before its start reach the count through the channel's FIFO of 16 entries (``nt_egress_defer``), at most two a cycle as the editor releases them. A bank's count slot is free in a cycle whose bank read counts no reader and that follows no held bank cycle, so the count pipeline and the buffer's free port see at most one count a cycle, and the free port's slot after a held cycle stays free for a return. Every free slot of a bank goes to a FIFO head that names the bank, and the channels take them by turns (``nt_egress_defer_arb``): the channels after the one served last go first, the lower first. A FIFO head therefore waits for at most one count of every other channel and is counted within ``NUM_CHANNELS`` free slots of its bank (17, and 9 in the four-port build). A discard walk reads as fast as its bank allows and every discard read counts, so a bank grants no discard read in the cycle after one in which a FIFO head naming it was left waiting (``hold_discard``). The free slots are then taken from the deferred counts only by the reads of frames on the wire, which no line makes faster than it sends. A frame's sop is loaded only while its channel's FIFO holds at most 8 entries, and a frame reads at most 8 cells before its start (the ring) and releases nothing else before the next sop, so the FIFO never overflows. Every cell is counted once for every copy, by a read or through the FIFO, so the counts and frees are those of a read-time count, and only a little later. The bound checker asserts that a free slot is never left idle while a FIFO head names its bank, that a head is served within ``NUM_CHANNELS`` free slots (``served_by_turns``) and that no discard read is granted while the hold is set. The bound is in free slots, not cycles, because the reads of frames on the wire set how often a slot is free. The testbench measures the wait in cycles (section Verification).

After reset every count RAM is cleared a row of its tiles at a time, so the same row of every 128-entry tile is written in one cycle (the ``write_all_tiles`` input of ``nt_ram_1r1w``). No bank read is granted until the clear ends, and ``clear_done`` rises after 128 cycles in every build, within the ``INIT_CYCLES`` figure of the interface reference.

Editor
======

The editor of a reader for port q applies the frame's edit record. ``untagged[q]`` clear means the frame leaves tagged and ``tagged_in`` says whether it carries a C-tag at byte 12 now. Frames with ``no_edit`` set, and every frame toward the host, leave unchanged.

.. list-table::
   :header-rows: 1

   * - ``tagged_in``
     - Leaves tagged
     - Edit
     - Length
   * - 0
     - 0
     - none
     - unchanged
   * - 0
     - 1
     - push: ``81 00``, then ``pcp``, ``dei`` and ``vid`` inserted at byte 12
     - plus 4
   * - 1
     - 1
     - rewrite: bytes 12 to 15 replaced by the same tag
     - unchanged
   * - 1
     - 0
     - pop: bytes 12 to 15 removed
     - minus 4

Byte 14 of the tag is ``{pcp, dei, vid[11:8]}`` and byte 15 is ``vid[7:0]``. Output word 0 is stored word 0. From word 2 on, a push takes the upper half of stored word i - 1 and the lower half of stored word i, and a pop the upper half of word i and the lower half of word i + 1, so the editor reads two words of the ring a cycle and needs no buffer of its own. The stream carries the frame without FCS. ``meta`` on the sop beat holds the source port, the edited length, the ingress timestamp and the edit record, and ``keep`` of the eop beat covers the edited length. A pop can leave a frame under 60 bytes, which the MAC pads.

The editor keeps one beat in its output register and loads the next beat in the cycle the current one is taken. A beat is loaded only when its words are in the ring, so an underrun shows as ``valid`` low inside the frame and never as wrong data.

R-TAG stage
===========

On every network channel ``nt_egress_rtag`` follows the editor. It inserts, rewrites or strips the R-TAG as the interface reference's section Frame replication and elimination states, from the insert and strip masks and the sequence number of the edit record. It looks for the R-TAG behind up to two tags, and behind a third when the editor pushed one, which it tells from the edit record as the editor does, so every R-TAG that the parser flagged is found whatever the tag edit. It adds no register to the stream, but a frame whose R-TAG is stripped leaves one cycle after the editor offers it, because each of its beats needs bytes of the next and the transparent clock stage takes the sop beat in the MAC's start cycle. The frame still meets the MAC's earliest start when the editor loads its sop beat in the cycle the MAC takes the eop beat of the frame before, and the reader has the frame's first cell in the ring by then with a cycle to spare behind a last cell granted within its bound, and behind a frame of up to four cells when its first reads read ahead are granted within 4 cycles (section Transmit gap). The host channel has no R-TAG stage. No stage of the egress path marks a frame bad, since an underrun shows as ``valid`` low, so the egress stream's ``err`` is held low. The unit description Frame replication and elimination, section Transmit stage, gives the data path.

Latency
=======

On an idle port the sop beat is valid 8 cycles after the enqueue cycle (e), against the limit of 10:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - e
     - enqueue, descriptor and list written
   * - e + 1
     - class seen non-empty, pop, descriptor read
   * - e + 2
     - descriptor handed to the reader
   * - e + 3
     - first cells requested and granted
   * - e + 4
     - bank reads
   * - e + 6
     - responses written into the ring
   * - e + 7
     - start threshold met, sop beat loaded
   * - e + 8
     - sop beat valid

A frame enqueued on an idle line with nothing queued is fresh, so its first reads rank first and wait at most 1 cycle (section Bank read arbitration). The spare cycles cover that wait and the R-TAG strip. A frame that is not fresh, for example one that waited for its gate or one enqueued within 16 cycles of its line's last frame, ranks its first reads with the other requests of a frame not yet started and can wait longer under bank load from other ports.

In the latency budget of the interface reference the egress share is 12 cycles from the enqueue to the start character on ``gmii_txd``: the 8 cycles above and 4 from the valid sop beat to the start character (``make test-top_latency`` prints enqueue +12 for every frame). The bank read wait of up to 1 cycle and the R-TAG strip come on top.

Verification
============

The testbench (``dv/unit/egress``) drives ``nt_egress`` with a behavioural buffer that keeps every frame in per-bank chains and answers each read exactly two cycles later, and with behavioural MACs. The two MACs of a port share the line with express first, every MAC takes a beat in each cycle of a frame and fails the test on an underrun, and the line idles two or more cycles after every eop. A MAC starts no frame without its permit or during its port's link fault. The reference in the testbench predicts every frame byte for byte with its edit and meta, the order in each class queue, strict priority, the credits of every port and class and the ``DROP_LINK`` count. The buffer model checks that every read names a cell in use and that every cell is freed exactly once, and it overwrites a freed cell at once and hands it to the next frame first, so a cell freed early corrupts a later read.

For every frame that was queued for a reader before that reader's previous sop was offered, the testbench measures the cycles from the previous eop to the next sop beat. The sop must be valid at most 2 cycles after the MAC's last slot, which is the eop beat or, for a frame under 60 bytes, the last pad slot, because that is where the MAC decides its earliest start. Frames held by their MAC inside the frame and frames around a link fault are left out. A stripped frame is held to the same limit, so the measure shows no spare cycle for it, and the spare cycle is measured instead by the rank of every first read of the next frame at its grant while the frame ahead is on the wire and its MAC takes every beat: a rank of 4 or more puts the cell in the ring a cycle before a stripped frame needs it (section Transmit gap).

The testbench also measures, per scenario, the fill of the deferred count FIFOs, the longest wait of a FIFO head for its count in cycles, and the cycles in which a sop beat met its start threshold but waited for room in its channel's FIFO.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Stimulus and check
   * - latency
     - 200 single frames, unicast and multicast, on an idle block, sop at most 10 cycles after the enqueue
   * - fill
     - ``TX_ENABLE`` clear, 2,056 copies offered to one queue in consecutive cycles, each admitted by ``desc_avail`` sampled a cycle before its enqueue, exactly 2,048 taken, then all sent in order
   * - worst
     - a 2,044-byte preemptable frame sending on port 0 while seven express readers and a flood start on one bank, swept over 24 start offsets, both first banks and both flood orders
   * - busy banks
     - design review case E1: every port but the last sends 2,044-byte frames with one first bank, their MACs started one cycle apart, then again with the host sending as well, then with all of them started in one cycle; a 60-byte express frame for the idle last port is enqueued at each of ``12 * NUM_BANKS`` offsets from the first start, with each first bank, and must offer its sop within the enqueue-to-sop limit while no first-rank read waits
   * - aligned
     - every express reader and the host hold long frames on one first bank, and their MACs start in the same cycle
   * - random
     - 3,000 frames of random length, class, destination and edit, random line stalls and gaps, random preemptable classes
   * - full load
     - long and short frames on every express and preemptable reader and the host at once
   * - link fault
     - two ports in fault for a whole run, then a fault raised and cleared under traffic
   * - fault behind
     - 20 frames queued on ports 1 and 2 and the host with ``TX_ENABLE`` clear, then a fault a few beats into each port's first frame, for 600 cycles with 128-byte frames and 3,000 cycles with random lengths; every frame not yet on the wire is discarded and counted, and at most one frame a reader starts after the fault
   * - line rate
     - every destination queues 279 frames, every length from 60 to 260 bytes and longer ones in steps of 23, with ``TX_ENABLE`` clear, then all lines start in the same cycle; again with 60-byte frames alternating with random lengths
   * - pop
     - the worst and aligned scenarios again with every frame's tag popped, so every urgent read is checked against the editor's earlier need
   * - third cells (``make test-egress_third_4p``, ``make test-egress_third``)
     - every line sends three-cell frames back to back, the n-th frame of every line with its first cell in bank n, so that the third cells, urgent from the cycle before the sop in the four-port build, meet at one bank and every next frame waits for such a last cell's grant; lines started together and 1 to 7 cycles apart, for last cells of 1 to 4 words, without and with a popped tag, with random R-TAG edits and then every R-TAG kept, reporting the fewest words ahead of the editor's need at an urgent third-cell grant, the fewest rank at a last-cell grant and the fewest rank at a first read of the next frame
   * - boundary
     - every line sends frames of 3 to 9 cells whose first cell lies in the bank of the last cell of the frame before and whose last cell holds one word, so a line asks the bank it was just served by again at every frame boundary; lines started together and 1 to 3 cycles apart
   * - pop gap
     - frames with a popped tag and a one-word last cell back to back on every line but the last, while the idle last port is sent a fresh frame whenever its line has been idle for 24 cycles, so that first-rank reads pass the first reads of the frames that follow a popped one
   * - tag stack
     - frames received with an S-tag, a C-tag and an R-TAG, and without the R-TAG, given a pushed C-tag on every port, then stripped, rewritten and inserted
   * - strip rate (``make test-egress_strip``, ``make test-egress_strip_4p``)
     - every port queues 40 frames of each of 64, 65, 127 and 1,500 bytes with FCS and 40 of random lengths, every one with its R-TAG stripped and random VLAN edits, then all lines start; every queued frame's sop must be valid within 2 cycles of the MAC's last slot, with no allowance for the strip
   * - reset
     - reset in mid-traffic, the clear runs again, then traffic passes

``make test-egress_4p_reduced`` runs the fill, random and reset scenarios on the build that the layout takes: four ports, 16 gate list entries, a pool of 4,096 cells (``POOL_CELLS``, so 2,048 read counts a bank) and 512 descriptors a port (``DESC_COUNT``). The behavioural buffer then hands out only the cells of the reduced pool, and the fill scenario fills a queue to its 512 descriptors. ``+scenario`` takes a list of scenarios separated by commas, and a name that is not a scenario stops the test.

Results of ``make test-egress`` and ``make test-egress_4p`` at seed 1, and of the strip and third-cell tests named in the table, under the default simulator and under Verilator (``SIM=verilator``). Where the two differ, both figures are given. No run allows a stripped frame a cycle more. At seed 2 under the default simulator ``make test-egress``, ``make test-egress_4p``, ``make test-egress_strip`` and ``make test-egress_third`` pass with no frame late, and the strip scenario granted a first read of a next frame with a rank of 3. At seed 2 under Verilator ``make test-egress``, ``make test-egress_4p``, ``make test-egress_third_4p`` and ``make test-egress_strip_4p`` pass with no frame late and every such rank 5 or more. Seeds other than 1, 2 and 21 (``make test-egress_seed21``, which passes under both simulators) have not been run on this design.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Eight ports
     - Four ports
   * - enqueue to sop, idle port
     - at most 10 cycles
     - 9
     - 9
   * - enqueue to sop of the express frame, busy banks
     - at most 10 cycles
     - 9
     - 9
   * - wait of a first-rank read
     - at most 1 cycle, 0 without a held bank cycle
     - 0
     - 0
   * - ``clear_done`` after reset
     - at most ``INIT_CYCLES``
     - 128
     - 128
   * - underruns in every scenario
     - none
     - 0
     - 0
   * - worst wait of an urgent bank read request
     - within the slack of the table above
     - 8
     - 4
   * - eop to sop of a queued frame, from the MAC's last slot
     - at most 2 cycles
     - 2 (21,684 frames, 4,173 stripped); Verilator 2 (21,590 frames, 4,112 stripped)
     - 2 (15,862 frames, 2,699 stripped); Verilator 2 (15,990 frames, 2,685 stripped)
   * - eop to sop with every frame stripped (``make test-egress_strip``, ``make test-egress_strip_4p``)
     - at most 2 cycles
     - 2 (1,560 frames), also under Verilator
     - 2 (780 frames), also under Verilator
   * - eop to sop in the third-cell scenario (``make test-egress_third``, ``make test-egress_third_4p``)
     - at most 2 cycles
     - 2 (8,064 frames, 841 stripped); Verilator 2 (8,064 frames, 856 stripped)
     - 2 (4,480 frames, 424 stripped); Verilator 2 (4,480 frames, 421 stripped)
   * - fewest rank of a first read of the next frame at its grant while the frame ahead is sent, scenarios line rate, pop, boundary, pop gap, strip and third cells
     - 4 or more, a cycle to spare for a stripped frame
     - 4 in the strip scenario, 5 or more in the others; Verilator 3 in the strip scenario (on time, no cycle to spare), 5 or more in the others
     - 5 or more; Verilator 4 in the strip scenario, 5 or more in the others
   * - fill of a deferred count FIFO, scenarios full load, line rate and link fault
     - at most 8, so that no sop waits for room
     - 4, 5 and 4; Verilator 4, 5 and 5
     - 6, 4 and 4; Verilator 4, 3 and 3
   * - longest wait of a FIFO head for its count, the same scenarios
     - measured (the bound is in free count slots)
     - 10, 12 and 11 cycles; Verilator 12, 10 and 10 cycles
     - 26, 12 and 11 cycles; Verilator 9, 10 and 13 cycles
   * - cycles in which a sop beat met its start threshold and waited for FIFO room, every scenario
     - none
     - 0, also under Verilator
     - 0, also under Verilator
   * - fewest words ahead of the editor's need at an urgent grant of a third cell, scenario pop, without and with the tag popped
     - at least 4
     - none urgent (a first cell of its bank)
     - 8 and 7 (104 and 416 grants), also under Verilator
   * - fewest rank at the grant of a last cell, scenarios boundary and pop gap
     - 4 or more
     - 12; Verilator 12
     - 4, also under Verilator

The enqueue-to-sop figure of 9 is that of a frame whose R-TAG is stripped, one cycle more than the 8 of the table in section Latency.

The bound checkers (``rtl/check/nt_egress_*``) hold the concurrent assertions: per-class enqueue order at every pop that takes effect, a frame handed back being the last popped of its class and popped again first, its descriptor held from its pop to its start, no descriptor handed out or freed twice, no start losing its descriptor, a returned frame never meeting a pop, a frame withdrawn only before its start and never while the reader takes a frame, a discard taken only while every frame of its reader is on the wire, a frame that has not started handed back within 3 cycles of a link fault while its MAC is between frames, a frame read ahead held only behind the head frame, never returned to its queue, replaced rather than joined by a third frame and dropped when the head frame ends, no read counted and no cell released to its count before its frame's start, every stale read answered, the deferred count FIFO never overflowing, every free count slot of a bank given to a waiting FIFO head, a head served within ``NUM_CHANNELS`` free slots, no discard read granted while a head waited, at most two ring cells released a cycle, an enqueue always finds a descriptor, one cell a bank a cycle with every served reader naming it, the most urgent request first, at most one read in flight per reader and bank except in the cycle its response arrives, the distance and words registers equal to the sums they replace, the next frame's ranks shortened by the words the last cell of the frame on the wire lacks, an urgent read of the head frame granted with at least 4 words ahead of the beat in which its editor first needs the cell, the ranks of the head frame counting those same words from the editor's word index in every cycle, a pop taking effect only in the cycle after its read, a frame's last read granted at least 7 cycles and the next frame asked for at least 6 cycles before its eop beat is loaded (section Transmit gap), read counts never past ``copies`` and no read before the clear ends, and the stream rules (a beat held until taken, except a sop beat offered without its permit, which is held or withdrawn whole, sop only outside a frame, ``keep`` full before eop and contiguous on it, no ``err``). ``nt_sched_wait_check``, bound to every network destination, asserts that an express frame loaded while its reader held no frame is never handed back before it starts. It is excused for a link fault, transmit disabled, a write that sets ``GATE_ENABLE``, a release of the port's hold, and a change of the port's preemption state or ``ADD_FRAG_SIZE`` from 3 cycles before the load to the start, which are the exceptions of the interface reference.

The scheduler testbench (``dv/unit/sched``) drives the four-port ``nt_egress`` with a buffer model that answers reads with correct links, MAC models that start a frame only with the permit (express first at frame boundaries, the preemptable MAC held while ``hold_request`` is asserted, no preemption, each port's preemption state showing preemption not active and its preemptable frames sent whole), and a PTP time of 2.56 ns a cycle with the time base's fraction and requested sets and offsets. Its reference schedule is written from the interface reference: it predicts the swap time of every ``CONFIG_CHANGE``, the entry in effect at any time with cycle truncation and extension, the replacement after a time jump and the hold state. In every cycle the gate states of every port and ``hold_request`` are compared with it, and at every frame start the reference must show the class open for the frame's whole duration.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Stimulus and check
   * - open latency
     - a queued class opens, the permit is seen exactly 7 cycles later
   * - window
     - a 300 ns window of classes 5 and 2 in a cycle of 1,300 ns with the line idle at every opening: an 852-byte class 5 frame starts 7 cycles after the opening, an 891-byte one is never picked and never offered without its permit in three openings, and a 60-byte class 2 frame queued behind it starts 7 cycles after each opening
   * - preempt wait
     - the window's list on port 3 with classes 6 and 5, the port's state showing the preemptable MAC sending frames that can be cut at ``ADD_FRAG_SIZE`` 0, and the express MAC starting a frame 18 cycles after its sop is offered with the permit: an 852-byte class 6 frame is not picked in two openings and never offered without its permit, and a 696-byte class 5 frame behind it starts 26 cycles after the first opening; with the preemptable MAC idle the 852-byte frame starts 7 cycles after the opening; then one class 6 frame of 696 to 708 bytes at each opening is sent 26 cycles after it exactly when ``S(L) + P`` fits the time left in the cycle after the opening, and is held otherwise
   * - gates
     - four entries with hold and release, 600 random frames, every frame sent
   * - swap mid-frame
     - a list with a cycle extension, a swap that falls in the extension while a 1,500-byte frame of a class open on both sides is on the wire, then a list with a base time three cycles in the past under random traffic
   * - R1
     - class 3 open in every entry, a new list closes it for 1,000 ns at T, a 1,500-byte frame queued at T - 200 ns starts no earlier than T + 1,000 ns, with class 3 preemptable and again express
   * - S3
     - preemptable class 0 closes 768 ns after its 1,500-byte frame is queued behind express frames that hold the line about 280 cycles, the frame is offered without a permit, goes back to its queue and leaves in the next window
   * - S3 return
     - ``make test-sched_return`` only: the S3 case with three class 1 frames of the same MAC and a second class 0 frame queued behind the class 0 frame, then the same case without preemption behind a 1,500-byte frame of the same MAC; the class 1 frames must start before the class 0 frame, the first within 20 cycles of the later of the permit's fall and the end of the line's last frame, and the class 0 frame must leave first of its class in the next window
   * - S2
     - offsets of -37 s and +37 s under traffic on a running list
   * - S2 with a swap pending
     - offsets of -37 s and +37 s with an admin swap pending, first with the swap's base time ahead so the replacement comes first, then with a base time in the past so the swap can come first and drop the replacement, and a last offset with a swap pending behind a fresh list
   * - admin read
     - every admin entry of every port read as cleared after reset, a list read back with a swap pending and after it, the window after a ``GCL_DATA1`` write, two entries rewritten alone and the list read back and swapped again
   * - lists
     - a list of one entry and a list of ``GCL_DEPTH`` entries of 32 to 64 ns, class 4 closed in every entry and never sent
   * - swap edge
     - a list that closes class 7 for 500 ns at T is installed on all four ports, and a 100-byte class 7 frame is queued on each port in each of the 64 cycles from 48 cycles before T, four cycles a swap. Every frame must end before T or start once class 7 opens again, with no overrun, first with no list running before T (a reset before each swap) and then from a running list that keeps class 7 open
   * - reset
     - reset in mid-traffic, then traffic with every gate open
   * - mixed
     - a shaped class, strict priority and a gate list together, 400 random frames
   * - shaper
     - a shaped class kept backlogged with an unshaped higher class now and then, at 20 bits a cycle (7.8 Gb/s) on port 1 and 0.4 bits a cycle (156 Mb/s) on port 2 in the same window, realized rate over 400,000 cycles, and the credit in every cycle against the standard's hiCredit and loCredit for these frames with 16 cycles of idle slope as margin

The realized rate is the bits the class sent (8 a byte and 192 a frame) plus the change of its credit over the window, against the idle slope times the window. ``sched_gcl16`` and ``sched_gcl256`` run the same testbench with the smallest and largest list depth.

Results at seed 1 in Verilator (``make test-sched SIM=verilator`` and ``make test-sched_return SIM=verilator``). The same runs under the default simulator (``make test-sched``, ``make test-sched_return``) pass. Their stimulus is drawn differently, so ``make test-sched`` checks 4,069,268 port-cycles with 2,143 gate changes and its S3 frame starts 8,017 ns after the close. The other figures are the same.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Result
   * - open time to permit, idle port
     - 7 cycles
     - 7
   * - gate states and hold against the reference
     - no difference
     - 3,963,476 port-cycles, 2,093 changes, none differ
   * - frame starts into a closed gate
     - none
     - 0 of 3,060
   * - swap edge, class 7 frames on the line while class 7 is closed, with no list before the swap and from a running list
     - none
     - 0 of 64 and 0 of 64
   * - S3 frame start after its gate closed
     - in the next window, which opens 8,000 ns after the close
     - 8,018 ns
   * - S3 return, first class 1 frame after the later of the permit's fall and the line's last frame, with and without preemption
     - at most 20 cycles
     - 4 and 4
   * - S3 return, class 0 frame start after its gate closed
     - first of its class in the next window
     - 8,018 ns, ahead of the later class 0 frame
   * - fill of a FIFO of cells read before their frame started
     - at most 16
     - 2
   * - realized rate at 20 bits a cycle
     - within 0.5%
     - 0.0000%
   * - realized rate at 0.4 bits a cycle
     - within 0.5%
     - 0.0000%
   * - credit at 20 bits a cycle, 1,000-byte frames
     - -5,952 to 4,190 bits
     - -5,532 to 3,952
   * - credit at 0.4 bits a cycle, 400-byte frames
     - -3,377 to 84 bits
     - -3,369 to 50
   * - ``CNT_TX_OVERRUN`` events
     - none
     - 0

Limitations
===========

The bank wait bounds above, for urgent and for first-rank reads, are arguments on the arbitration rules, checked by the worst-case and busy-bank scenarios in simulation and by the bound checker's in-time assertion. They are not formal proofs, and the four-port steady case and a popped frame's third cell have no margin. Only a fresh frame gets the first rank, so a frame enqueued within 16 cycles of its line's last frame, or one that waited in its queue, can wait behind other ports' urgent reads.

A reader commits to its next frame while the current frame still streams, so a higher class that arrives in that window is sent one frame later. The interface reference, section Egress scheduling, states the exact rule.

A discard during a link fault also needs ``TX_ENABLE``. With both a fault and ``TX_ENABLE`` clear, frames stay queued and are neither sent nor counted.

The bank arbitration path runs from a reader's registers through the urgency key, the compares of every pair of keys, the one-hot winner and its cell match back into the reader's grant registers. The distance register took the two adders of the cell sequence off it. ``make synth`` on the default build lists no path through the arbitration among the block's latest, and the bank read arbiter laid out alone takes 510 ps from a key to a grant (README, section Layout). Registering the whole key was tried earlier and made 7 of 18,121 queued frames in the eight-port build offer their sop 3 cycles after the MAC's last slot, so it was not adopted.

The eop-to-sop bound follows from the rank of a frame's last cell (section Transmit gap). A last cell granted within its bound leaves the next frame's first reads one cycle to spare for a stripped frame and two for any other, also after a frame whose tag is popped, because its ranks count the editor's need. Behind a frame of up to four cells the frame behind is read ahead, and its first reads have 4 cycles behind an 8-beat frame to be granted with a cycle to spare for a stripped frame, the first 2 of them not urgent. A first-rank read or urgent reads of other lines with lower ranks can take those cycles, and more than four lines whose next frames ask one bank for their first cells in the same cycles cannot all keep the spare cycle. The last cell of a four-port three-cell frame is held to a lead 2 cycles shorter, and the frame behind it is read ahead only once that cell is granted. The testbench measures the spare cycle as the rank of every first read of a next frame at its grant, which is not asserted, because a frame that reaches its queue late is read late by right and the checker cannot tell it apart (known issues, Transmit gap after a short last cell).

A frame whose tag is popped needs each cell one beat sooner than its stored words say, because the editor takes half of the next stored word with each beat. Its ranks count this from its sop load and before it, and ``urgent_read_in_time`` counts the words to the editor's need. A popped frame's third cell in the four-port build is served within its slack, with no margin (known issues, Bank reads of a frame whose tag is popped).

Line and branch coverage has not been taken on the testbench.

A frame that goes back is read again whole when it is picked again, so each return costs up to the 8 cells of the ring in bank reads, and a frame read ahead and dropped costs the cells it had read. The cells a frame read before its start are counted and freed only as the editor releases them, and the buffer's pool and bank counts stay that much higher until their counts are made. The count of such a cell waits for a free count slot of its bank, within ``NUM_CHANNELS`` free slots. The cycles between free slots are not bounded by an assertion, and while a channel's FIFO holds more than 8 cells its next sop waits (known issues, Egress frame return).

The close time is conservative in two cases: during a cycle extended under a pending swap the cycle close still assumes a restart, and a run from entry 0 that reaches past the cycle end counts only to the list as written. A frame can then be held back while it would have fit, never sent into a closed gate.

The scheduler testbench's MAC models do not preempt, and the reference checks the gate schedule and the frame starts but not the order among eligible classes, so strict priority together with the gates and the shaper is checked only by the bound checker's rule that a frame is taken from an eligible class.
