============
Known issues
============

Each entry is a target not yet met, a failing test, or a weakness found by a test, a protocol model or by reasoning, with its reason. A failing test is also listed in ``dv/known_failures.txt``.

Targets not met
===============

None. ``make pnr`` meets every layout target of the requirements on every unit and own-logic block, and ``make synth`` meets the clock by its estimate (README, sections Layout and Measured results).

Weaknesses
==========

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Output hold repair of the stream filters and gates
     - The stream filters and gates, the buffer and the read counts take a second hold repair of their outputs at the end of the clock tree stage against a neighbour 100 ps later than the port delays', and the egress destination one 50 ps later (``PNR_PORT_HOLD_MARGIN``, syn/pnr/port_hold.tcl), because the repair before the router works on estimates of the clock tree and the routed tree comes out faster. The margin of 100 ps was chosen from the 53 ps after the tree in a run of the stream filters and gates stopped in the router and the -29.0 ps of an earlier routed run with the same settings, a drop of 82 ps, and no smaller margin was tried. It was chosen before the repair on routed wires (tools/pnr_route_repair.tcl) was added, and whether that repair alone would now meet hold on those outputs was not tried.
   * - Clock margin at the slow corner
     - ``make synth`` estimates the layout of the default build at 2,411 ps against 2,560 ps (2,303,246 cells, 476,557 registers), with its latest path within a gate list's start engine in the egress block (``future`` into ``start_left``). Synthesis aims at 96% of the period (tools/README.rst), and the slacks of the listed paths are against the period. The least of them keep 24.9 ps (a gate list's admin window into its ``admin_entry`` output, which the scheduler's register read takes), 90.2 ps (the read counts' ``clear_done``) and 97.9 ps (a beat's byte count into the credit-based shaper's credit), and every other listed path keeps more than 98 ps. The reset paths from the unit reset registers to the ports keep 231.2 ps or more (``s_axil_arready``). Three runs of nearly the same design have put different paths 30 to 45 ps apart, so a margin under about 50 ps is not firm. The nets of many loads, the unit resets among them, are left unbuffered by synthesis, which counts their buffers as built, so their timing rests on the estimate and on each unit's layout. Units flattened into the top (the stream filters and gates, the recovery functions and the meters) show only when they hold one of the top's listed paths. The synthesis of the whole design takes more than 11 GB of memory.
   * - Coverage measure
     - ``make coverage`` reports from CI's own runs, in which only the top-level tests run under Verilator, so the unit tests add no coverage data. It reached 99.0% of the RTL's lines (6,715 of 6,786) and 97.9% of its branches (2,731 of 2,790) over the 83 top-level tests, against 90% of each, and hit all 60 cover points (the ``.ci/run`` under ``taskset -c 0,1`` of the README, section Build and test), leaving 59 arms untaken. The earlier count over every unit and top-level test (99.7% and 99.4%, on the release before this one) left 16 arms untaken, so most of the arms that CI's runs leave untaken are taken only by unit tests. A branch is every arm of an if, an else-if chain, a case and a conditional operator, counted once for its place in the source. Seven arms begin with a ``return``, which Verilator 5.052 never counts, so they stay missed whatever the tests do (``reduce_step``, ``charged`` and ``family_rows``). The test plan lists the untaken arms by file.
   * - Unknown values accepted by the layout equivalence check
     - The equivalence check of a routed unit lets an output or net that the reference's findings name as unknown take any value. In ``make pnr-eq-ingress`` these are the request outputs of channels 9 to 16, which the ingress laid out alone leaves undriven because the request interface takes its default size of 17 channels at four ports. A check of a copy of the routed netlist limited to the 9 driven channels showed every driven output equal under the strict rule, and that check is not a make target. In ``make pnr-eq-streamid`` it is the read one entry past the end of the cuckoo path in ``nt_stream_id_path`` (``move_dest``), whose value the select on the last index discards in every state the path reaches, by a reading of the RTL, not by a proof. Under the strict rule the check of the routed stream identification had no answer at a budget of 900 seconds on earlier layouts, and it was not run on the present one. The host port and the port have ``unique case`` statements whose unlisted values the reference leaves unknown, so ``make pnr-eq-host`` and ``make pnr-eq-port`` take the same rule. Copies of those two checks under the strict rule, which are not make targets, proved the host port's routed netlist and the port's before it gave its preemption state to the egress block equal, and were not run on the port's present layout. In ``make pnr-eq-buffer`` the unknowns are the outputs of lines 9 to 16 and of banks 2 and 3, which the four-port buffer laid out alone leaves undriven because its interfaces take their default sizes, and the read of a line's three-entry bank queue at the fourth value of its pointer, which the pointer never takes after reset, by a reading of the RTL. No strict check of the buffer was run. In ``make pnr-eq-filter`` it is the read of the 9-entry ``no_match_drop`` by a 4-bit index, by a register read address in ``nt_filter_gate`` and by a frame's port in ``nt_stream_filter``, which synthesis flags as able to pass the end. Only mapped register addresses and ports 0 to 8 reach it, by a reading of the RTL, not by a proof, and the routed filter was not checked under the strict rule. In ``make pnr-eq-egress_dest`` they are an ``x`` constant and an ``x`` index in ``nt_egress_dest``, in ``make pnr-eq-egress_channel`` an ``x`` constant in ``nt_egress_channel`` and in ``make pnr-eq-classify_maint`` one in ``nt_maint_sched``, as the check printed them, and none of these was examined further. In ``make pnr-eq-egress`` it is the reads that synthesis flags as able to pass the end of ``credit`` in ``nt_sched_regs`` and of the operands of ``nt_gate_start``'s bit-serial steps, which were not checked further.
   * - Layout by units
     - The bridge is laid out by 27 units, each alone against the port delay budget (README, section Layout), and no layout of the whole bridge, or of the whole classification pipeline or egress block, is claimed. Paths from one unit to another are timed by the budget's shares in each unit and whole only by ``make synth``, by its estimate. The other channels and destinations of the egress block, which differ from the laid-out ones by constants, are not laid out apart, and the host destination's own logic is laid out inside the egress block's. Three units meet setup at WC by less than 2 ps (the stream filters and gates 1.5 ps, the ingress and the egress destination 1.9 ps), so a change of tool version, seed or settings can turn them into misses. The repair on routed wires is laypnr's own step (tools/README.rst), and the OpenROAD flow has no step of its own that does it. ``make formal`` proves the properties listed in the test plan, not the whole design.
   * - Port delays of the unit layouts
     - Units are laid out against the budget of README, section Port delays. No step checks that the units of the bridge keep joined pins within the 0.4 mm that the wire's 300 ps allows, because the bridge is not laid out whole. The fast corner's minimum input delay of 80 ps also serves WC, and a neighbour latency's early value is taken as half its WC value without a measurement, so inputs are padded for hold beyond what a slow neighbour needs, which costs setup on the padded inputs. A unit with a neighbour latency has its outputs checked for hold at BC against the late value, and its routed tree comes out 13 to 18 % faster than the estimates that the repairs before the router work on, so the outputs meet hold only by the repair on the routed wires (tools/pnr_route_repair.tcl). A latency for each corner, or port delays taken from the routed tree's own latency, would remove the cause, and neither is built. The stream filters and gates and the egress destination keep the neighbour latency of an earlier tree (436 ps, from a tree of 536 ps, and 307 ps, from the class queue's tree of 407 ps), under the value that their own bounded trees give by the rule of that section (514 and 368 ps); the larger value would add to the arrival of every input by more than it takes from their hold padding, and it was not tried. Two units that both have a neighbour latency are not covered when joined to each other. Combinational paths from an input to an output get 800 ps by an exception and are timed whole only by ``make synth``, for setup at WC. In the layout of a module's own logic every pin of a unit that it instantiates is a port with the budget's delays, so a path from one unit through that logic into another is timed as a path from an input to an output.
   * - Egress block layout
     - ``make pnr`` lays out the egress block by its channel, its destination, its arbiters, registers and read counts, and its own logic (README, section Layout), because the layout of the whole block (``make pnr-egress``, four ports with a pool of 4,096 cells and 512 descriptors a port) has not routed clean. Its one run, before the port delays of README, section Port delays and before the repair on routed wires, resumed from its own global route after the machine ran out of memory in the router, stopped with 277 router violations, 201 of them in the channel west of one macro column near the die's bottom edge, and the extraction refused the layout, so it gives no routed timing. After global routing it missed setup at WC by 61.1 ps on a path within channel 2 from the reader's frame entry into the editor's data register, which the layout of the egress channel now times (70.5 ps of setup slack at WC for the whole channel), and by 31.8 ps on an editor's output against the port delay of 850 ps. ``make pnr-eq-egress`` proved its routed netlist equal to the RTL in 247 seconds, with the reads past the end that the entry Unknown values accepted by the layout equivalence check names taken as free. It was not run again. The host's scheduler, shaper and editor, the express channels and the channels and destinations of ports 1 to 3 are forms of the laid-out modules that differ by a constant and are not laid out apart. A synthesis of the whole ``nt_egress`` alone misses the clock on a path from an input of the time interface into a gate list's restart engine, which the port's input delay of 850 ps starts late: by 311 ps from ``time_in.step_ns`` at the full sizes (481,178 cells) and by 292 ps from ``time_in.jump`` at the layout's sizes (458,546 cells). In the bridge these inputs come from the time base's registers (``step_ns_next`` through the adder of the entry below), and in ``make synth`` the latest listed path from ``step_ns_next``, into a gate list's ``cycle_next_close_step``, keeps 118.1 ps. The reduced pool and descriptor count are built only by that layout and by ``make test-egress_4p_reduced``, which runs the fill, random and reset scenarios of the testbench.
   * - Read count RAM use
     - The read counts of a bank are 4 bits wide and sit in tiles of the 64-bit register file macro, one count a row, so at four ports 512 of the egress block's 1,072 macros hold a sixteenth of their capacity. Sixteen counts a row would need a write of one count within a row.
   * - Step of the next cycle into the gate lists
     - ``step_ns_next`` of the time interface is formed without a register, from the increment registers and the fraction, because a new increment is used from the third cycle after its write (interface reference, section Time) and the step of the next cycle already uses it in the cycle the increment register shows it. Each gate list register that subtracts it forms its sum and the sum less 512 without it, so the step meets a 9-bit subtract and a select. In ``make synth`` its latest listed paths, into the next cycle's close step (``cycle_next_close_step``) and an entry's close step (``entry_close_step``), keep 118.1 and 104.0 ps.
   * - Fast corner timing of exclusive-or cells
     - When the router reads the platform's fast-corner Liberty file of simple cells, it warns that the A-to-Y timing group of the XNOR2 and XOR2 cells has no match in the cell it links and passes it by. How paths through that pin are timed at the BC corner was not checked, so the BC hold slack of the layout table may leave them out.
   * - Clears after reset
     - The tables, the multicast read counts and the counter families are cleared one row of every RAM tile a cycle, 128 cycles at any depth. The recovery and sequence generation functions (512 entries) and the port counters (288) are still cleared one entry a cycle, so the recovery clear sets ``INIT_CYCLES`` at 528 cycles in every build. The recovery clear writes one value and could take the tile-row clear, but the recovery proof's wrapper assumes that the clear goes in entry order. The egress block's ``clear_done`` waits for the admin list clears of up to 256 cycles as well as the read counts, so ``GCL_DATA1`` writes, which are refused until initialization ends, never meet an admin list being cleared.
   * - Write to every tile of a RAM
     - No proof job covers the write to one row of every tile in ``nt_ram_1r1w``, because every proof wrapper holds arrays of one tile row, where it is a plain write. It is covered by ``make test-ram_1r1w`` and ``make test-ram_1r1w_tiles`` (a flop array of two tile rows and a tiled array of three rows and two columns, each checked against a model) and by the unit and top-level tests, which start from the clear.
   * - Reduced buffer pool
     - ``POOL_CELLS`` of ``nt_buffer`` below ``TOTAL_CELLS`` is built by the layout, which synthesizes it with 4,096 cells at four ports, and ``make test-buffer4_pool`` runs the buffer testbench on that build, with the scenarios' cell figures divided by 16 (unit document Shared buffer manager, section Verification). Other pool sizes, the eight-port build with a reduced pool and the stripe scenario at a reduced pool are not simulated, and no top-level test or proof job takes a reduced pool.
   * - One-port RAM wrapper
     - ``nt_ram_1rw`` has no mapping to the PDK's one-port macros and keeps its array in registers at any size. No unit instantiates it, so no top-level test or proof job reaches it; it is checked alone at its ports by ``make test-ram_1rw`` and ``make test-ram_1rw_two`` (microarchitecture, section One-port RAM).
   * - Run time of the per-stream bound tests
     - On a shared machine under the default simulator ``top_stream_command_bounds`` (111,184 cycles) took 386 seconds, ``top_stream_gate_time_change`` (89,694 cycles) 399 seconds and ``top_frer_family_copy`` (47,481 cycles) 289 seconds, and ``top_min_stream_stash`` (211,816 cycles on the minimum build) 258 seconds of processor time, past the two minutes that most top-level tests keep to. The loaded windows are short (15,528 cycles of commands, about 6,000 cycles of copies), and most of the time goes to filling the table to 87%, to writing the 512 recovery functions to setting up and reading back 256 gates, and in the stash test to the 7,300 table commands of the churn.
   * - Start slot of a timed table command
     - ``top_stream_command_bounds`` times a command from the first cycle at or after its ``TBL_CMD`` write in which the model picks no frame, and to the cycle in which ``irq`` is first seen high. The slot that starts the command is the first after the write, and ``irq`` rises a cycle after the answer (interface reference, Table commands), so the test counts up to one gap between maintenance slots and one cycle more than the bounds do, and a design that met the bounds could fail it under a load with long gaps between slots.
   * - Cover point sampling
     - ``cover_frer_wrap`` compares each sequenced frame with the last sequenced frame of any recovery function, so a wrap is seen only when no frame of another function falls between 65,535 and 0, and ``cover_frer_wrap_lost_reset`` counts a reset timeout of any function after such a wrap and a later lost count, not of the same function. The gate points take frame ends and frames in flight from the beats the MACs take from the egress stream, a few cycles ahead of the line. ``cover_mm_express_at_minimum`` reads the transmit MAC's ``fragment_long`` register through a hierarchical name, the meter points the meter's cycle 12 registers and the stream identification points the lookup's cycle 4 match, so a change of those names breaks the build of the cover modules. Covergroups are not used (test plan, section Coverage), so a cross of two features is written as one point a pair and only the pairs that the test plan names are counted.
   * - Learning of frames dropped by the meter or frame elimination
     - The learn is committed in cycle 10, behind the filter and gate verdict but before the meter's (cycle 12), so a frame that the meter or frame elimination drops still learns its source address.
   * - Stream filter and gate timing
     - Cycle 9 holds an 8-to-1 select of a 443-bit gate record, five 80-bit time compares side by side and the record merge, and the gate engine's E2 four time additions side by side ahead of the record shift, so neither has two compares or adds in series. The stream gate search orders its two times a cycle before it forms their difference, splits the seconds differences in two halves and forms its result in two cycles (115 cycles a search), and the engine's E1 time compares are split in two and joined in E2. The search forms the seconds on either side of its target in halves in its first two cycles, so no cycle holds two adds in series, and the unit takes its time from a register at its input and gives its table answer from a register at its output. In ``make synth`` the unit is flattened into the top, so its paths are known to keep at least the top's least listed slack (Clock margin at the slow corner). Synthesized alone at 256 meters and 16 list entries by ``make pnr-filter``, ``nt_filter_gate`` reaches 1,613 ps by the layout estimate, its latest path running from the filter table's read to ``meter_early_valid``. Cycle 3 of the MAC table holds a select among nine pending sets. The unit is laid out at 256 meters and 16 list entries, not at the default size (README, section Layout).
   * - Stream gate margins
     - The exactness of every gate change rests on entries of at least 32 cycles, a look-back of 45 cycles and a refresh every 32 cycles. The margins are argued in the unit document for cycle increments up to 2.6 ns and checked by assertion in the unit test, not proved.
   * - Stream gate list storage
     - Operational lists keep two copies and the admin lists a third, 1.8 Mbit of list RAM in the default build.
   * - Stream gate state after a time change
     - A gate is in its admin state from a time set or adjustment until its list is placed again on the new time, up to 6,400 cycles plus ``PLACE_LEAD`` later (22.8 us in the default build, 38.9 us at a list depth of 256), rather than keeping its old rhythm until then. A gate with a config change pending at the time change stays in its admin state until that change's swap, which can be a cycle time or more away.
   * - Stream filter and gate unit test
     - 3,496 frames, of which 3,000 random on lists that do not change during them; swaps and time changes are met by directed frames only, and the IPV class in the decision is not run by any test. The unit's reference was written by the unit's designer from the interface reference.
   * - Simulator builds under heavy load
     - A build of the second simulator once ended without its executable and with exit status 0 while three full test runs shared the machine, so its test failed on the missing file. ``tools/sim2_verilate`` runs such a build once more; the cause in the simulator's build self-check is not known.
   * - Unit builds shared by the two simulators
     - ``make test SIM=verilator`` builds each unit test in the same folder as ``make test`` (``build/NAME``). When the second simulator built it there first, Verilator finds its own outputs up to date and compiles nothing, so the test runs the second simulator's executable while its log names Verilator. A run under Verilator therefore needs a folder of its own, such as ``TEST_BUILD=build/vl``. The coverage step has its own folder and is not affected.
   * - Channel request queue
     - The queue depth (three requests, two in the four-port build) rests on two proved lemmas and two hand arguments. ``make formal`` proves the pick properties of the arbiter (``ingress_arb`` jobs) and that a queue of that depth never overflows under the pick bound and the spans of a preemptable channel (``ingress_depth`` jobs). The arrival rule of the ports, reassembly drops included, is argued from the receive MAC and the reassembly rules, and the pick bound of 26 and 16 cycles is counted from it and the pick properties, both in the ingress unit document. No tool checks those two. ``nt_ingress_arrival_check`` asserts the arrival rule for three and four requests of a port, and the spans of each channel, in the top-level tests, and ``nt_ingress_check`` asserts that no queue overflows in every test.
   * - Cell write bound
     - The write bounds of 16 and 13 cycles from push to write are proved for one receive line's write logic under its arrival rules: one beat a cycle on the line, an idle cycle after an mPacket, the eops of frames of 64 bytes or more 10 cycles apart, and a preemptable frame cut only after seven beats of its fragment. The four-port bound was 12 cycles while fragments held eight beats, and grew by one cycle when the MAC merge receiver began to take fragments from 60 octets. Every cell is still written before the earliest verdict. That the port MACs and the host port keep these rules is asserted at the buffer's input in every simulation, not proved. A partner that sends non-final fragments shorter than 60 bytes breaks the last rule, and its cells can then wait up to 18 cycles (15 in the four-port build) or have their frame refused. The proof's wrapper restates the cell writer's push rules (a cell every four beats and at ``eop``, the first two at the eighth beat, banks in stripe order) instead of instantiating ``nt_buf_write``.
   * - Proofs of the invariants
     - The invariants are proved at reduced sizes and widths, which each job takes by editing its own copy of the package: four cells a bank for the buffer's free list and for the read counts, two recovery functions with histories of 2 and 4 and sequence numbers of 3 and 4 bits, meter rates, bursts and lengths of 3 to 7 bits, two meters with 3-bit bursts for the forwarding, and two classes with four and eight descriptors for the class queues. At the design's widths the meter property was not decided in 10 minutes. The class queue is proved with its free list's outputs cut, and the free list on its own, each on the other's property (test plan, section Formal proofs). The class queue proof assumes that a reader takes a discard only while it holds no frame that has not started. Without that assumption a frame that a reader holds can keep a link to a discarded frame that has been freed, and handing it back then puts the freed descriptor back in its class. The reader asks for discards only while every frame it holds is on the wire (``want_discard``), and at a link fault it first hands back the frames that have not started. The assumption is not proved of the reader itself, and the return checker asserts it in every simulation (``discard_behind_started``). Not proved: the order of one queue's frames through the egress reader, recovery with the match algorithm, the reset timer or the latent error test, and the meter's elapsed times. In simulation the recovery is checked frame by frame by its decision rules and by the forwarding of its state (``a_slot_on_latest``), not over a history.
   * - Transmit gap after a short last cell
     - A reader asks for its next frame in the cycle after its frame's last read is granted, and the next frame's first read of a bank can follow the last read there in the cycle it returns, so the next frame's first cell is in the ring 7 cycles after that grant. A last cell granted with a rank of 4 or more therefore leaves a frame whose R-TAG is stripped one cycle to spare and any other frame two (unit document, section Transmit gap), and a last cell is urgent one cell sooner than other cells, which gives it a margin of 4 ranks in the eight-port build. The reader checker asserts the leads in every test (``last_read_in_time``, ``next_frame_in_time``). Behind a frame of up to four cells, which is picked behind only at its start, the frame behind is read ahead from the peek of a lapsed pick, so in the eight-port build its first reads have 4 cycles behind an 8-beat frame to be granted with a cycle to spare for a stripped frame. The first 2 of those cycles are not urgent, because the frame ahead still waits for its MAC, so other lines' urgent reads go first, and by reasoning more than four lines whose next frames ask one bank for their first cells in the same cycles cannot all keep the spare cycle, and nine lines in step behind 8-beat frames on one bank could leave a stripped frame late. The spare cycle is measured, not asserted: the testbench reports the fewest rank of a next frame's first read at its grant, and a rank of 4 keeps it. Every scenario of ``make test-egress``, ``make test-egress_4p`` and the strip and third-cell tests kept it under the default simulator (fewest rank 4, in ``make test-egress_strip``), but ``make test-egress_strip``, in which every line starts together and sends the same sizes, granted such a read with a rank of 3 under Verilator at seed 1 and under the default simulator at seed 2: the frame was on time with no cycle to spare, and no frame was late. When the pick at the start of a frame of up to four cells takes another frame than the one read ahead from the peek, the read ahead is dropped and the new frame's first reads are asked for 2 cycles after the pick, as without the peek, so behind an 8-beat frame they have 3 cycles to be granted for a frame that keeps its R-TAG. In the reset scenario of ``make test-egress_seed21`` under the default simulator, a 580-byte frame picked in place of a 1,024-byte frame read ahead behind a 60-byte frame had two of its first cells passed for 3 cycles and granted at rank 2, and its sop came 3 cycles after the eop, one cycle late. The test stays in with its seed, fails and is listed in ``dv/known_failures.txt``. In the four-port build the last cell of a three-cell frame (65 to 96 bytes) needs the link of the first cell and becomes urgent in the cycle before the sop, with a slack of ``1 + n`` cycles against a worst wait of 4, so the checker holds that frame to leads 2 cycles shorter, and the frame behind it is read ahead only once that cell is granted. In the four-port steady state, lines that end frames on a bank with a short last cell can pass a cell there three times, and a pass at a frame boundary is not covered by the four-port margins (section Urgent wait).
   * - Bank reads of a frame whose tag is popped
     - The editor of a frame whose C-tag is popped takes the low half of the next stored word with each beat, so it needs every cell one beat sooner than its stored words say. The reader counts the words of such a frame's own cells from the editor's need from its sop load and before it, and ``urgent_read_in_time`` checks every urgent grant of the head frame, from the cycle before its sop, against that need. In the four-port build a popped frame's third cell is asked for and urgent from the cycle before the sop with 8 words ahead of the editor's need, so five such requests meeting at one bank are served in exactly their 5 cycles, the last with 4 words ahead: in time, with no margin. No test has driven that grant to exactly 4 words ahead: over the pop scenario of ``make test-egress_4p`` (416 urgent grants of popped third cells) and the third-cell scenario the fewest was 6 and 7, under both simulators, with no underrun.
   * - Bank read wait in the four-port build
     - A cell whose link comes with a response is asked for in the cycle that response arrives, and the third cell of a frame starting from idle is urgent from the cycle before its sop, so five urgent requests with 9 words ahead meeting at one bank are served with one cycle to spare. A popped frame's third cell has no margin (entry above). A cell in steady state can wait its whole slack of 11 cycles for two requests of each other line and a third of a line that ends a frame on that bank with a short last cell, and a pass at a frame boundary is not covered. The bound checker asserts in every test that an urgent read of the head frame is granted with at least 4 words ahead of the editor's need (``urgent_read_in_time``).
   * - Bank read rank of fresh frames
     - The first rank and its 1-cycle wait hold only for a fresh frame: enqueued to an empty queue on a line that has sent nothing for 16 cycles. A frame enqueued within 16 cycles of its line's last frame, or one that waited for its gate, can wait behind urgent reads of other ports as before. The wait bounds are argued from the arbitration rules and checked by the busy-bank, worst and aligned scenarios, not proved. A first-rank read can pass a next frame's first cell and so take the cycle that the next frame's first reads have to spare for a stripped frame. ``make test-egress_4p`` and ``make test-egress``, scenario pop gap, send fresh frames to an idle port while every other line sends popped frames with one-word last cells back to back, and met no late sop.
   * - Bank RAMs need one read and one write a cycle
     - The PDK's large macros have one port, so the bank, link and count RAMs are built from tiles of the 128-by-64 register file macro, the only one with a read and a write port: 3,072 tiles in the four-port build. A buffer of that many macros is not laid out. The layout takes the buffer with a pool of 4,096 cells (``POOL_CELLS``, 192 macros), and the egress block by its parts, whose read counts keep the full pool in 512 macros. A larger two-port macro or a two-macro arrangement of the one-port RAMs is needed for the full pool.
   * - IPv6 extension headers
     - The parser skips at most four; a frame with more is not identified as UDP, PTP or eCPRI.
   * - Arbitration age rule
     - No top-level test makes a request wait 16 cycles, so rule 1 of the arbitration is covered only by the classification unit test.
   * - Admission occupancy
     - The reference model follows buffer occupancy only in ``top_bank_admission``, whose traffic keeps every first-bank choice a tie and keeps frees away from the admissions they could change (verification plan, section Buffer occupancy). The other top-level tests check admission only at thresholds that refuse a copy whatever the queue holds.
   * - Learn skip after maintenance writes
     - The reference model does not know which slots table commands, aging and flush steps take, so a learn skipped after one of them is not predicted. No top-level test depends on it.
   * - MAC merge continuation after a short gap
     - A continuation that keeps 5 to 7 bytes from the fragment before it, starts in lane 0 and follows an express frame's terminate by 5 to 8 bytes gives its first beat in the cycle after the express frame's eop beat, against the buffer's rule of an idle cycle after an mPacket (``gap_before_new_packet``). A transmitter's gap is at least 9 bytes, so only idle removal on the way can bring it this short. ``make test-mac_mm`` makes the case 256 times on purpose and counts it, and no top-level test sends a continuation after so short a gap. Placing such a continuation a cycle later would make the eop beat of a last fragment that ends in lane 6 or 7 a cycle late.
   * - MAC merge link model scope
     - The protocol model leaves out hold and release, link fault, reset, disabling and restarting verification, and the whole frames sent while verification runs. These are covered only by the directed and random cases of ``make test-mac_mm``. Its run time (103 seconds on a loaded machine) brings ``make model`` close to its five-minute limit.
   * - MAC merge resume and timing
     - A continuation starts when the stream has its next beat, and the egress reader must then keep up as at a frame start, or the frame underruns. The unit testbench's sources never stall, so only the top-level tests exercise this. In ``make synth`` the port is built apart. Its latest listed paths are the preemptable receive stream's data output (110.4 ps), the egress streams' data into the preemptable transmit MAC's slot register (116.0 ps) and through the transparent clock stage into the express transmit MAC's (121.0 ps), and the transmit and receive timestamp offsets (125.1 and 131.0 ps). A synthesis of the port alone at the slow corner (the synthesis script pointed at ``nt_port`` in a scratch run, not a make target), before this version's timing changes, estimated 1,252 ps.
   * - MAC merge unit testbench
     - The line model, the model transmitter and the delimiter table in the testbench were written by the designer of the sublayer, from the standard and the interface reference, not by a separate verifier. The preemption delay bound is measured, not asserted. The coverage of the MAC unit tests is in the coverage entry above.
   * - Egress frame return
     - A frame offered without its start permit goes back to its queue (unit description Egress block, section Start permit). The cells it read before its start are counted and freed only when the editor releases them after the start, through a FIFO of 16 cells a channel. A bank gives its free count slots, the cycles whose read counts no reader, to the channels' FIFO heads by turns and grants no discard read while a head of the bank waits, so a head is counted within ``NUM_CHANNELS`` free slots of its bank, which the bound checker asserts. How many cycles pass between free slots depends on the reads of frames on the wire, and no bound in cycles is asserted. The FIFO cannot overflow, because a frame's sop is loaded only while the FIFO holds at most 8 cells, but a channel whose FIFO stayed above 8 would hold its next sop back. Before the turns and the discard hold, ``make test-egress_4p SIM=verilator`` filled a FIFO to all 16 and ``make test-egress SIM=verilator`` to 15. The figures of the present design are in the unit document's results. These frees come later than a count at the read would, which raises the buffer's pool and bank counts for that time. A frame that goes back is read again whole when it is picked again, and a frame read ahead behind a short frame and then dropped, because the pick at the start took another frame, costs the bank reads it made. After a change of ``PREEMPT_CLASSES`` a class is not picked for one reader while the other still holds a frame of it, so that a frame handed back never links to a frame the other reader has sent.
   * - Guard band of an express frame under preemptable load
     - While the preemptable MAC may hold the line, an express class is eligible only with the longest wait ``P`` behind it in its guard band (interface reference, Egress scheduler, Guard bands). ``P`` is a worst case, so such a frame is not picked in a window that its actual wait would fit, and a window for express frames under preemptable load is sized with ``P`` or kept clear by a hold set ahead of it. The port's preemption state reaches the scheduler a cycle late and the pick cannot foresee a change, so a change of ``MM_CTRL``, of the verification result, of ``ADD_FRAG_SIZE``, a link fault, or a release of the hold within 7 cycles after the pick can still return an express frame. A preemptable class keeps the guard band without a wait: a preemptable frame picked while express frames hold or are about to take the line waits for them past its permit and goes back, and under steady express load it can go back at every opening. No wait bound like the express one can be added for it, because express frames take the line ahead of a waiting preemptable frame at every frame boundary, so its wait has no limit while express frames keep coming. A schedule avoids it by keeping the windows of express classes apart from those of preemptable classes or by a hold. This is found by reasoning and by the S3 scenarios of ``make test-sched``, and no test makes the repeated case. A frame picked while the frame ahead of it on its own MAC is still being sent can also go back, once in its window.
   * - Discards at a link fault
     - The interface reference gives no rate at which the heads of a faulted port's queues are discarded. In a run of the long faults of ``top_link_fault_discard`` with six senders at line rate, under Verilator, the faulted port discarded 913 to 925 frames of 60 to 129 bytes in a fault of 3,128 cycles, about one frame every 3.4 cycles, so its backlog outlasted the fault and about 80 frames that had not reached the head were sent after it. The test's long faults therefore take their load from two senders, whose backlog is discarded within the fault.
   * - Reset registers shared by a unit's parts
     - Each unit instance of ``nt_bridge`` has one reset register, so the parts of the classification pipeline and of the egress block share one net each. The synthesis of the bridge times those nets from the register (microarchitecture, Reset distribution), and the layout of each part times its own reset from its port.
   * - Gates enabled on an installed list
     - A write that sets ``GATE_ENABLE`` while a list is installed takes effect two cycles later. While the bit was clear every close time was never, so a frame that started just before then can still be on the line when the list's gates apply, and ``CNT_TX_OVERRUN`` counts it if its gate closes. The interface reference states this case and asks software to set the bit while the gated classes are idle. Found by reasoning, and no test makes the case. Before the first swap of a port, with the bit set, the swap's close applies as it does with a list running (``make test-sched``, scenario swap edge).
   * - Egress close time conservative
     - During a cycle extended under a pending swap, and for a run from entry 0 that reaches past the cycle end, the close time is earlier than the true close, so a frame that would fit can be held back. In the cycle after a time change the close of a pending swap or replacement that is being placed again still counts, which can hold a frame back for that cycle.
   * - Gate list RAM size
     - Each port keeps 2 x ``GCL_DEPTH`` entries of 296 bits (entry and per-class runs) and an admin copy of 40 bits an entry, 40,448 bits a port at the default depth and 161,792 at 256, a cost of deriving close times at install. Each port also has two start engines, one for a swap and one for the replacement after a time change, so that both are placed from the same time.
   * - Scheduler testbench
     - Its MAC models never preempt, and it checks strict priority among eligible classes only through the bound checker's assertion that a popped class is eligible. Its reference schedule, including the replacement and swap after a time change with a swap pending and the admin entries read back, was written by the unit's designer from the interface reference.
   * - Start of a stripped frame
     - A frame whose R-TAG is stripped leaves the transmit stage one cycle later than other frames. The egress unit test measured a worst enqueue-to-sop time of 9 cycles against its limit of 10 (``make test-egress``); the top-level latency test was not run with the stage. The stage's byte selection lies on the path from the editor's output register to the MAC. In ``make synth`` the port's part of that path, from the egress stream into a transmit MAC's slot register, keeps 116.0 ps. The stage is flattened into the top, so its own paths are known only to keep at least the top's least listed slack, 24.9 ps (Clock margin at the slow corner).
   * - Reset timeout bound
     - The bound of the interface reference (10,554 cycles in the eight-port build after the period ends, 2,076 with four ports, plus 10 or 2 cycles a command of tables 7 and 8) is counted from the receive arrival rule and the ingress pick bound, which rest on the arguments and proofs of the ingress unit. ``nt_frer_scan_check`` asserts it for every scan in the top-level tests, none of which loads the pipeline near the rule's limit. ``make test-frer`` drives nine frames in every ten slots, the rule's long-run limit, and measured the last of 64 resets 8,274 cycles after the first frame against 10,842; the bursts of up to 161 picks that the rule allows are not driven by any test.
   * - Latent steps after a decision on the same state
     - A scan visit in the slot right after a decision that changed the same sequence state leaves its latent test and latent reset to the next scan, because the balance and times it prepared may have moved. A stream whose frames kept landing in the slot just ahead of its function's visit could defer them a scan at a time. The reset timeout is not affected. Found by reading the visit rule, and no test makes the case.
   * - Counter family copy bound
     - The 340 and 45 cycles of the interface reference are counted from the receive arrival rule, as the scan bound is. ``make test-stats_family`` checks the rule they rest on, that a copy is answered within 8 cycles of the second cycle that leaves one of the recovery family's parts free while every other cycle carries two updates, but no test copies rows while the frame load reaches the bursts the arrival rule allows.
   * - Egress list set back before its base time
     - A replacement after a time change starts at the first cycle start of the oper list no earlier than the new time plus 2,048 ns, and the cycle starts are counted from the base time on. When a set or adjustment moves the time before the running list's base time, the first such start is the base time itself, so the list keeps its old rhythm until the new time reaches its base, which after a set of -37 s can be 37 s. The model reads the rule this way, and ``top_sched_time_swap`` keeps the time past the base times so that every replacement falls within one list cycle; ``top_sched_time_jump`` sets the time back before its list's base and checks only the old rhythm that follows.
   * - Recovery pipeline model bound
     - The Murphi model of the recovery pipeline explores runs of four operations with any idle cycles between them, so it is a bounded search, not a proof. With the timer a scan visit takes from the decision before it, four operations take 1,354,679 states and 54 seconds; five operations took 265 seconds on two cores without an error before that rule was added, and have not been run since.
   * - Recovery decision loop timing
     - The cycle 12 loop holds a state select, a history bit test and shift, and a 20-bit saturating add, and stays in one cycle. A synthesis of ``nt_frer`` alone at history 32, on the design before a scan visit took the timer of the decision before it, reached 898 ps with its latest path in the cycle 11 preparation (``s11`` into ``s12_test_due``), not in the loop. A synthesis of ``nt_frer_recovery`` alone (history 32, RAMs as macros, ports given 1,000 ps of the period) estimated 1,299 ps, set by its ports. In ``make synth`` the unit is flattened into the top, so the paths of the loop are known only to keep at least the top's least listed slack, 24.9 ps, and the run names none of its own.
   * - Meter timing
     - The meter and one counter family met the clock in a synthesis of the unit alone with the RAM as a black box, whose output time was assumed, and by the synthesis estimate of the layout. In ``make synth`` the counter families are built apart and keep at least 107.6 ps (``s4_data`` into the ``snap_data`` output), while the meter is flattened into the top, so its paths are known only to keep at least the top's least listed slack, 24.9 ps, and none is named. The meter unit, laid out alone with 256 meters, keeps 355.4 ps of setup slack at the slow corner, and the statistics unit, which holds the counter families, 13.4 ps with four ports and 256 meters, on the path from the event input of a counter family into its first stage (README, section Layout).
   * - Meter refresh bound
     - The refill is exact only while every meter is rewritten within 2^20 cycles. Idle positions refresh the meters in turn, which meets the bound with a large margin at the pipeline's load limit, but the margin is argued, not asserted.
   * - Meter and family RAM ports
     - The meter RAM and every counter family RAM need one read and one write a cycle, like the bank RAMs. The meter family of the largest build holds 4,096 rows of 512 bits.
   * - Meters and remarking through the bridge
     - ``top_meter`` sends frames through meters and checks remarked tags. Meter counts that are not a power of two are not tested.
   * - Shaper accuracy window
     - ``top_sched_cbs`` measures each shaped class over about 6,000 to 8,000 cycles, not over the 400,000 cycles of the shaper's accuracy statement, because the testbench runs at a few hundred cycles a second. The credit term makes the measure exact over any window, but a slow drift would not be seen.
   * - Verify timer in milliseconds
     - The verify tests run the timer in its 1,024-cycle test unit. The millisecond unit (390,625 cycles) is not run by any top-level test.
   * - Transmit-side MAC merge counters
     - ``MM_FRAG_TX`` is predicted from the fragments that the link partner's receiver decodes, and ``TX_OVERRUN`` from the frames seen on the line against the model's gate states, so both rest on observed transmit timing rather than on a cycle model of the transmitter.
   * - Meter rate test run time
     - ``top_meter_rate`` measures the required window of 400,000 cycles, which takes several minutes under the default simulator, past the two minutes that the other top-level tests keep to.
   * - Stream table fill of the maximum build
     - The fill to the first refused add (design review R3) runs on the default and minimum builds only. The maximum build's 8,192 entries would take over ten minutes of simulation, so its reduced regression does not fill the table.
   * - Table commands in the per-stream model
     - The model applies a table command when the test sees it answered, so a frame of an entry that a command is changing could be predicted wrongly. The tests send no such frame, and the stream table test checks only frames of entries held throughout.
   * - Engine times taken from the design
     - Gate swap and restart times, recovery reset timeouts and latent error tests are decided by engines whose exact cycle the reference bounds but does not fix. The model checks a swap or restart time read back from ``TBL_GATE`` against the window the reference allows and then uses it, and reports any frame of a recovery function inside its timeout window as undecidable. The placement time of a list after a time change is not read back at all (only the cycle start before it), so frames of a gate between the earliest and latest placement are decided only where the admin state and the list agree, and the tests keep the others out of that window.
   * - Traffic class of IPV frames
     - The class chosen by an internal priority value is checked through strict-priority order at a busy egress port, because no register shows a frame's class.
   * - Register and aging unit tests
     - The register model in the register testbench was written by the unit's designer, so it is not independent of the design, and the classification test checks aging only by each entry's lifetime.
   * - Stream table command bound
     - The bound of a kick search, ``32 v + 176`` cycles for ``v`` victims, is counted by hand from the arrival rule of the ports, which is itself argued in the ingress unit document and asserted, not proved. ``nt_stream_id_check`` asserts the bound wherever it is bound, and the unit test drives a model of the rule, so the worst case of the count (every maintenance slot in a run of three or more) is approached but not shown to be met.
   * - Stash returns
     - A stash entry goes back to a bucket only when a delete frees a slot of one of its buckets. A kick path never frees a slot, so this keeps every stash entry's buckets full, but an entry whose buckets stay full stays in the stash however long the table runs.
   * - Port fields of IP stream keys
     - Whether the UDP ports belong to an IP key is set per port, not per entry, so one port cannot hold streams identified with and without their ports.
   * - Counters loaded near 2^32
     - ``make test-stats_family`` and ``make test-regs`` load their byte counters near 2^32 by a write into the RAM tiles before the carry phase, in place of counting there at 8,191 bytes an event (671,000 and 524,000 cycles). The load relies on the tile layout of ``nt_ram_1r1w`` and on the statistics sweep's write-back signals, so a change of either must be followed in the two testbenches. The carry phase of ``stats_family`` now makes about 820 copies under the carry load where it made about 12,900, so the copy bound under that load is sampled less, and a byte counter's low bits are no longer counted through every value below the load. A dropped carry on the port write-back, the port read and the recovery family's copy sum is still caught by both tests.
   * - Latent error resets in the model
     - The reference model does not follow scan visits, so it never counts latent error resets (recovery counter 7). ``top_stats`` checks that counter against its own count from the reset rule, at read times where the count is certain, and no other test moves it.
   * - Reset under multicast
     - ``top_reset_multicast`` does not see cell indices. That its traffic after reset takes every cell follows from the free list order of the buffer unit document (never-used cells in index order before any freed cell) and from the frame count, not from an observation. A cell whose read count came out of reset wrong and was never freed would not be found at the top level, because the buffer's checkers catch a cell freed twice, not a cell left out of the free list.
   * - Buffer exhaustion in the model
     - The model does not predict a frame that finds no cell. ``top_no_buffer`` names the frames that find no cell from the buffer unit's spare cells (two a bank for each channel), and it reads ``RX_FRAMES`` and ``RX_BYTES`` of such a frame as counting it, which the interface reference does not state. The held frames are cleared by a reset, so their transmission is not checked.
   * - Counter audit
     - The table of counters and tests in the verification plan was drawn up by reading the tests and the model, not from a coverage run of the counter values.
   * - Run time of the busy-bank, statistics and multicast reset tests
     - ``top_express_busy_banks``, ``top_no_buffer`` and ``top_stats`` took about 3.5, 2.8 and 2.3 minutes under the default simulator on a shared machine, and ``top_reset_multicast`` (115,909 cycles) 261 seconds of processor time, past the two minutes that most top-level tests keep to. The busy-bank sweep runs 128 trials of about 350 cycles, the buffer fill needs 2 MiB on the receive lines, and the multicast traffic after reset sends two copies of 2.1 MiB through eight ports.
   * - Bank imbalance
     - Admission limits every bank to its share of the headroom, so no bank runs out of cells while ``HEADROOM_CELLS`` is at least 3,808 (eight ports) or 1,476 (four ports), as counted in the buffer unit document (section Headroom). The price is that frames are refused while the pool has room when the banks are used unevenly: in ``make test-buffer_stripe`` the 60-cell frames are refused by bank 0's limit with 8,248 cells of the pool unused. The count bounds the free cells of a bank, not the wait of a channel for a refill from a list that holds cells, and it rests on the writer's depths typed into ``nt_buf_headroom_check``.
   * - R-TAG behind three received tags
     - The transmit stage looks behind a third tag only when the VLAN editor pushed one, as the parser finds an R-TAG behind at most two tags. A frame received with three tags and an R-TAG is sent with no R-TAG action, as the parser's flag says, and an R-TAG inserted in a frame received with three tags goes between its second and third tag.
   * - One-step transparent clock timing
     - The residence is summed over two cycles, as one carry-save row of the two counts and the offset followed by two 24-bit halves. In ``make synth`` no register path of the stage is among the port's listed paths, and the stage lies on the port's path from the egress stream's data into the express transmit MAC's slot register (121.0 ps). A port synthesized alone, before this version's changes, reached 1,129 ps.
   * - Transparent clock tests take the egress start from the line
     - The scoreboard applies the correction for the start character it saw, so the tests check the residence given the start, and the start itself only by the scheduling rules every test applies.
   * - Run time of the bank admission test
     - ``top_bank_admission`` runs 91,435 cycles, which took 3.8 to 4.0 minutes of processor time under the default simulator (5 to 7 minutes on a shared machine) and under one minute under Verilator, past the two minutes that most top-level tests keep to. Bank 0 reaches its limit only with 55,440 cells in the pool, and every admitted frame must then leave.
   * - Request queue depth reached at the top level
     - ``top_reassembly_drops`` places a reassembly drop's request a cycle after an express frame's and two requests of a preemptable channel 8 cycles apart, the closest the arrival rule allows short of a link fault, on every port at once with the host at full rate. The model measured a longest wait of 15 cycles for a pick and at most two requests in a channel queue (``make test-top_reassembly_drops``), so no top-level test fills the third entry of the eight-port queue, and no request waits the 16 cycles of the arbitration's age rule. The depth rests on the pick bound of the ingress unit document, not on a test.
