============
Known issues
============

Each entry is a feature not yet built, a target not yet met, a failing test, or a weakness found by a test, a protocol model or by reasoning, with its reason. A failing test is also listed in ``dv/known_failures.txt``; no registered test fails at present.

Features not built
==================

.. list-table::
   :header-rows: 1

   * - Feature
     - State
   * - One-step transparent clock
     - Correction fields pass unchanged, and residence time is not measured.
   * - ``make coverage``, ``make formal`` and ``make pnr``
     - Not provided yet, so no coverage, proof or layout figure is claimed. ``make synth`` gives the synthesis figure of the default build.

Targets not met
===============

.. list-table::
   :header-rows: 1

   * - Target
     - State
   * - Clock at the slow corner
     - ``make synth`` estimates the layout of the default build at 2,644 ps against 2,560 ps (1,913,851 cells, 380,743 registers). The latest path runs inside the credit-based shaper of an egress port, from ``u_egress.g_dest[7].g_used.g_gates.u_cbs.credit[170]`` to ``credit[201]``. The time paths were worked in three steps. Every consumer got its own registered copy of the time with the step registered a cycle ahead, which took the path into the timestamp offset adders off the list and the step path from 2,855 ps to 2,663 ps (the latest path of that run went from ``s_axil_awaddr`` into a gate list's entry RAM). The timestamp offset then tried every seconds carry in parallel, in a run of 2,689 ps whose latest path went from the egress copy's step through a gate list's close logic. Finally the gate lists keep their countdowns and close times less the step of their cycle, taking the next cycle's step from the time interface, so the step no longer precedes the compares; the close path now has 1 ps to spare in the layout estimate. Earlier, the stream table hash missed by 5,850 ps as a 320-step chain and is now a flat exclusive-or network of precomputed columns, and before the per-stream units and the scheduler were merged the estimate was 2,574 ps, with the latest path in the egress bank read arbitration.
   * - Express latency with busy banks
     - Seven egress ports sending long frames, started one cycle apart, can take the first-cell bank of an express frame for the idle eighth port in seven consecutive cycles, so that frame can leave 51 cycles after its last byte against 48. No top-level test makes this case yet.

Weaknesses
==========

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Learning of frames dropped by the meter or frame elimination
     - The learn is committed in cycle 10, behind the filter and gate verdict but before the meter's (cycle 12), so a frame that the meter or frame elimination drops still learns its source address.
   * - Stream filter and gate timing
     - Not synthesized. Cycle 9 holds an 8-to-1 select of a 443-bit gate record, five 80-bit time compares and the record merge, the gate engine's E2 four time additions, and cycle 3 of the MAC table a select among nine pending sets.
   * - Stream gate margins
     - The exactness of every gate change rests on entries of at least 32 cycles, a look-back of 45 cycles and a refresh every 32 cycles. The margins are argued in the unit document for cycle increments up to 2.6 ns and checked by assertion in the unit test, not proved.
   * - Stream gate list storage
     - Operational lists keep two copies and the admin lists a third, 1.8 Mbit of list RAM in the default build.
   * - Stream gate state after a time change
     - A gate shows its admin state from a time set or adjustment until its list restarts, up to one cycle time plus 6,400 cycles and 1,024 ns later.
   * - Stream filter and gate unit test
     - 3,408 frames, of which 3,000 random on lists that do not change during them; swaps and time changes are met by directed frames only, and the IPV class in the decision is not run by any test. The unit's reference was written by the unit's designer from the interface reference.
   * - Simulator builds under heavy load
     - A build of the second simulator once ended without its executable and with exit status 0 while three full test runs shared the machine, so its test failed on the missing file. ``tools/sim2_verilate`` runs such a build once more; the cause in the simulator's build self-check is not known.
   * - Two-entry channel request queue
     - A channel can make a request every 10.5 cycles at most and a request can wait up to 32 cycles, so the depth is not shown sufficient by argument. The ingress checker asserts that no queue overflows, and no test has tripped it.
   * - Cell write bound
     - The bound of 16 cycles from a frame's handle to its last cell write, on which the cell FIFO depth rests, is asserted and measured (15 cycles with every channel ending in one cycle), not proved. The bank imbalance allowed for in the headroom (256 cells a bank) is likewise assumed; the tests saw 34.
   * - Transmit gap after a short last cell
     - The egress reader offers the next frame within two cycles of the MAC's last slot at line rate in every test. A reader whose frame is on the wire ranks its next frame's first cells by the words it has left, so they compete with other readers' urgent cells, but the bound still rests on the grant coming within about three cycles, which is measured, not proved.
   * - Bank read wait in the four-port build
     - Five urgent requests meeting at one bank are served in exactly the five cycles of slack the third cell allows, so the margin is zero. The egress test's worst case passes without underrun.
   * - Bank read arbitration path
     - ``make synth`` puts the latest path of the default build on the path from a reader's ring through the urgency key and the bank arbitration to another reader's state, 14 ps over the clock in the first synthesis (see Targets not met). Registering the urgency key closes it but made the next frame one cycle late in the line-rate check, so it was not adopted.
   * - Bank RAMs need one read and one write a cycle
     - The PDK's large macros have one port, so the bank, link and count RAMs need a two-macro arrangement or register files before layout.
   * - Host frames with ``err``
     - A frame toward the host that the egress block marks bad reaches ``m_axis`` unmarked, because the stream has no error sideband.
   * - IPv6 extension headers
     - The parser skips at most four; a frame with more is not identified as UDP, PTP or eCPRI.
   * - Arbitration age rule
     - No top-level test makes a request wait 16 cycles, so rule 1 of the arbitration is covered only by the classification unit test.
   * - Admission occupancy
     - The reference model does not follow buffer occupancy, so top-level tests check admission only at thresholds that refuse a copy whatever the queue holds.
   * - Learn skip after maintenance writes
     - The reference model does not know which slots table commands, aging and flush steps take, so a learn skipped after one of them is not predicted. No top-level test depends on it.
   * - MAC merge receive of fragments that are not a multiple of 8 bytes
     - The preemptable receive MAC realigns each mPacket by its own start lane, so it takes non-final fragments of a multiple of 8 frame bytes only, which is what this transmitter sends. The standard allows other lengths, and a partner that cuts elsewhere has its cut frames dropped and counted as assembly errors.
   * - MAC merge remainder check
     - The transmitter takes the bytes left in a frame from ``tx.meta.length``. A source whose length is larger than the frame it sends could have a last fragment shorter than 60 bytes; no check in the MAC catches it.
   * - MAC merge timestamps on discarded mPackets
     - Each receive MAC loads ``rx.ts`` at every start it sees, also for mPackets it then discards and for continuations. The channel samples ``ts`` only on the ``sop`` beat, so no frame gets a wrong stamp, but ``ts`` does not hold until the next frame as the receive description states.
   * - MAC merge link model scope
     - The protocol model leaves out hold and release, link fault, reset, disabling and restarting verification, and the whole frames sent while verification runs. These are covered only by the directed and random cases of ``make test-mac_mm``. Its run time (103 seconds on a loaded machine) brings ``make model`` close to its five-minute limit.
   * - MAC merge resume and timing
     - A continuation starts when the stream has its next beat, and the egress reader must then keep up as at a frame start, or the frame underruns. The unit testbench's sources never stall, so only the top-level tests exercise this. No synthesis has been run on the new transmit and receive paths (the mCRC compare feeding the receive CRC register select is one level deeper than the FCS compare before it).
   * - MAC merge unit testbench
     - The line model, the model transmitter and the delimiter table in the testbench were written by the designer of the sublayer, from the standard and the interface reference, not by a separate verifier. The preemption delay bound is measured, not asserted, and no coverage figure is taken.
   * - Egress start permit blocks its MAC
     - A frame whose class no longer fits at the MAC's start keeps its first word and waits for its next window, and the later frames of that MAC wait behind it, whatever their class.
   * - Egress close time conservative
     - During a cycle extended under a pending swap, and for a run from entry 0 that reaches past the cycle end, the close time is earlier than the true close, so a frame that would fit can be held back.
   * - Time jump with an admin swap pending
     - The running egress list keeps its old rhythm until the pending swap, which can be up to two seconds away, instead of being placed again on the new time.
   * - Admin gate list after a swap
     - The admin and oper egress lists share banks, so after a swap the admin list holds the previous oper list, and ``GCL_DATA0`` and ``GCL_DATA1`` read back the last values written rather than the stored entry.
   * - Gate list RAM size
     - Each port keeps 2 x ``GCL_DEPTH`` entries of 296 bits (entry and per-class runs), 37,888 bits a port at the default depth and 151,552 at 256, a cost of deriving close times at install.
   * - Scheduler testbench
     - Its MAC models never preempt, and it checks strict priority among eligible classes only through the bound checker's assertion that a popped class is eligible.
   * - Counters of individual recovery functions
     - The recovery family takes one event a cycle, so a frame updates one row. A frame that passes its individual function and then meets a sequence function is counted in the sequence function's row only, so the passed, out-of-order and lost counts of an individual function leave such frames out.
   * - R-TAG position on transmit
     - The transmit stage looks for the R-TAG behind at most two VLAN tags. A frame received with an S-tag, a C-tag and an R-TAG and given one more C-tag by the VLAN editor is sent with no R-TAG action, and its transmit length in ``tx_meta``, which follows the parser's R-TAG flag, is then six octets off. The MACs of the network ports do not read that length.
   * - Start of a stripped frame
     - A frame whose R-TAG is stripped leaves the transmit stage one cycle later than other frames. The egress unit test measured a worst enqueue-to-sop time of 9 cycles against its limit of 10 (``make test-egress``); the top-level latency test was not run with the stage. The stage's byte selection now lies on the path from the editor's output register to the MAC, and no synthesis has checked that path.
   * - Line rate with R-TAG strip
     - The next frame's sop can leave a port three cycles after the last slot of the frame before, one more than the MAC's earliest start, when the next frame's R-TAG is stripped. A port stripping every frame of a line-rate stream can therefore fall behind by up to one cycle a frame, of which the six removed octets win back most. The egress testbench allows the extra cycle for such frames (``make test-egress_4p`` found it). Insertion keeps the line rate.
   * - Reset timeout resolution
     - A reset takes effect at the first scan visit after its period, and a scan needs 1,024 slots without a pick. Under a load that leaves no free slot the reset waits for one; no bound on that wait is shown.
   * - Recovery pipeline model bound
     - The Murphi model of the recovery pipeline explores runs of four operations with any idle cycles between them, so it is a bounded search, not a proof. Five operations took 265 seconds on two cores without an error.
   * - Recovery decision loop timing
     - The cycle 12 loop holds a state select, a history bit test and shift, and a 20-bit saturating add. No synthesis of the unit has been run, so its timing at 390.625 MHz is not shown.
   * - Meter timing
     - The meter and one counter family met the clock only in a synthesis of the unit alone with the RAM as a black box, whose output time was assumed, and by the synthesis estimate of the layout. The margin left is a few picoseconds, and neither unit has been placed and routed.
   * - Meter refresh bound
     - The refill is exact only while every meter is rewritten within 2^20 cycles. Idle positions refresh the meters in turn, which meets the bound with a large margin at the pipeline's load limit, but the margin is argued, not asserted.
   * - Meter and family RAM ports
     - The meter RAM and every counter family RAM need one read and one write a cycle, like the bank RAMs. The meter family of the largest build holds 4,096 rows of 512 bits.
   * - Meters and remarking through the bridge
     - ``top_meter`` sends frames through meters and checks remarked tags. Meter counts that are not a power of two are not tested.
   * - Family counter carry
     - No test drives a family counter past 2^32, so the carry into bits 63:32 is not exercised.
   * - Shaper accuracy window
     - ``top_sched_cbs`` measures each shaped class over about 6,000 to 8,000 cycles, not over the 400,000 cycles of the shaper's accuracy statement, because the testbench runs at a few hundred cycles a second. The credit term makes the measure exact over any window, but a slow drift would not be seen.
   * - Verify timer in milliseconds
     - The verify tests run the timer in its 1,024-cycle test unit. The millisecond unit (390,625 cycles) is not run by any top-level test.
   * - Transmit-side MAC merge counters
     - ``MM_FRAG_TX`` is predicted from the fragments that the link partner's receiver decodes, and ``TX_OVERRUN`` from the frames seen on the line against the model's gate states, so both rest on observed transmit timing rather than on a cycle model of the transmitter.
   * - Express latency under preemptable load
     - The 48-cycle bound holds for an idle egress port. Behind a preemptable frame the express frame also waits for the preemption delay, and ``top_mm_preempt_delay`` prints that latency (49 cycles in one run) without a bound.
   * - Meter rate test run time
     - ``top_meter_rate`` measures the required window of 400,000 cycles, which takes several minutes under the default simulator, past the two minutes that the other top-level tests keep to.
   * - Stream table fill of the maximum build
     - The fill to the first refused add (design review R3) runs on the default and minimum builds only. The maximum build's 8,192 entries would take over ten minutes of simulation, so its reduced regression does not fill the table.
   * - Table commands in the per-stream model
     - The model applies a table command when the test sees it answered, so a frame of an entry that a command is changing could be predicted wrongly. The tests send no such frame, and the stream table test checks only frames of entries held throughout.
   * - Engine times taken from the design
     - Gate swap and restart times, recovery reset timeouts and latent error tests are decided by engines whose exact cycle the reference bounds but does not fix. The model checks a swap or restart time read back from ``TBL_GATE`` against the window the reference allows and then uses it, and reports any frame of a recovery function inside its timeout window as undecidable.
   * - Traffic class of IPV frames
     - The class chosen by an internal priority value is checked through strict-priority order at a busy egress port, because no register shows a frame's class.
   * - Register and aging unit tests
     - The register model in the register testbench was written by the unit's designer, so it is not independent of the design, and the classification test checks aging only by each entry's lifetime.
   * - Stream table stash
     - An entry never moves from the stash back to a bucket, so stash slots taken by earlier adds stay taken until software deletes those keys.
   * - Stream table commands under full load
     - A stream table command reads the table only in maintenance slots, so it has no time bound while frames are picked in nearly every cycle.
   * - Port fields of IP stream keys
     - Whether the UDP ports belong to an IP key is set per port, not per entry, so one port cannot hold streams identified with and without their ports.
