=============
Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan. Each row gives a case that broke the plan, its severity, the fix now in the specification, and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A running gate list keeps class 3 open in every entry, so its close time is never. A new list closing class 3 in its first entry is installed with swap time T. At T - 200 ns a 1,500-byte class 3 frame is judged eligible and holds the line until about T + 290 ns, inside the new list's protected window.
     - high
     - While a swap is pending, each class's close time is the earlier of the running list's close time and the close time across the swap, and before a port's first swap it is the close time across the swap.
     - ``top_sched_r1`` (class 3 open in every entry of the running list and closed in the new list's first entry, a 1,500-byte frame enqueued about 200 ns before the swap, with preemption off and on); ``sched`` (scenario swap edge: a class 7 frame queued in each of the 64 cycles from 48 before a swap that closes class 7, on four ports, before a port's first swap and from a running list); ``top_sched_gate_frame_end`` (a port's first list swapped in under class 0 traffic at line rate with class 7 frames waiting)
   * - R2
     - A multicast to ports 1, 2 and the host with the host copy refused carried a destination count of three with two readers, so no cell was freed. Queue counts charged on every destination but credited only by the reader that freed the cell leaked. A queue behind a closed gate overran the port's descriptors.
     - high
     - The destination count is the number of copies enqueued. Each reader credits its own queue and port count; pool and bank counts fall at the real free. Admission also needs a free descriptor.
     - ``buffer`` and ``buffer4`` (flood scenario: partial multicast admission, descriptor exhaustion, every count back to zero)
   * - R3
     - With one key a slot, inserting 2,200 IP streams into the 4,096-entry table fails near 2,060 and fills the stash.
     - high
     - Buckets of four entries in each way, read in one access.
     - ``stream_id_min``, ``stream_id`` and ``stream_id_max`` (random keys until the first full answer must reach 90% of 1,024, 4,096 and 8,192 entries, the figures in the stream identification unit document, section Verification; churn of deletes and adds at 85% of the entries for four times the table size, with no add refused up to 90% and the stash drained); ``top_stream_table`` and ``top_min_stream_table`` (random keys to the first refused add); ``top_min_stream_stash`` (a fill until the stash holds eight entries, then deletes and adds at 85% fill for three times the table size, no add refused below 90%, stash entries moved back to their buckets, frames of held keys identified meanwhile); the maximum build is filled by ``stream_id_max`` at the unit level only (96.5% of 8,192 entries at the first full answer)
   * - R4
     - The stream gate state is taken at the frame's last-byte time but read 14 or more cycles later, and some requests could wait without bound, so entries of 25 ns cannot be answered from a three-state record.
     - high
     - Every request has a bounded arbitration wait, the look-back is at most 32 cycles, a stream gate entry lasts at least 32 cycles (a shorter list is refused), and gate lists sit in eight banks.
     - ``classify`` (arbitration wait bound asserted at 32 cycles); ``top_stream_gate_all`` (256 gates every 82 ns); ``top_stream_gate`` (frames one cycle either side of each change, refused 81 ns entry); ``top_reassembly_drops`` (reassembly drops a cycle after express frames on every port at once with the host at full rate, every wait within 26 cycles)
   * - R5
     - In the four-port build a clear of 16,384 cycles leaves half of the 32,768 read counts of a bank stale, and a stale count later frees a multicast cell early and again.
     - high
     - Initialization lasts until the longest clear ends, stated for each build. The read counts are cleared one row of every RAM tile a cycle, so all 32,768 entries take 128 cycles.
     - ``egress_4p`` (count clear of 32,768 entries, reset under traffic), ``ram_1r1w`` and ``ram_1r1w_tiles`` (the clear through every tile row, then every entry read back) and ``buffer4`` (reset in mid-traffic with multicast); ``top_reset_multicast`` (reset while multicast copies wait on held ports with one or no copy read, then 1,161 frames of 60 cells to two ports each, from every express and preemptable channel and the host, which take 17,415 cells of every bank of 16,384, so every cell is written and read again by a multicast frame)
   * - R6
     - Two-cell frames alternating between a congested port and another port, with fixed bank rotation, put every frame of the congested port in two banks, which run out while the pool has room, and an unrelated stream loses frames.
     - high
     - The first cell of each frame comes from the bank with the most free cells, and admission limits every bank to its share of the headroom, so no bank runs out while the headroom is at its minimum.
     - ``buffer`` and ``buffer4`` (imbalance scenario, conforming stream loses nothing; banks scenario, bank limits predicted under random traffic); ``buffer_stripe`` (frames kept by first bank, then long frames refused by bank 0's limit and none for lack of a cell); ``top_bank_admission`` (two-cell frames held by first bank, then 60-cell frames refused by bank 0's limit with the pool at 55,440 of 61,440, none counted in ``DROP_NO_BUFFER``); ``bank_never_empty`` asserted in every test at or above the minimum headroom
   * - R7
     - With cell k linked to cell k + 1 a reader has one read in flight and fetches a cell every three cycles or more against a drain of one every four, and express-first arbitration served a transmitting preemptable reader last.
     - high
     - Per-bank chains (cell k links to cell k + banks), each bank's first cell in the descriptor, up to one read in flight a bank, arbitration by urgency.
     - ``egress`` and ``egress_4p`` (worst case swept over start offsets, no underrun)
   * - R8
     - The stages summed to 47 cycles from the last byte, and an express frame flooded to seven idle ports left at about 54.
     - high
     - First cells issued together, one bank read serving every reader of the same cell, and a budget of 44 cycles.
     - ``top_latency`` (unicast, flooded, eight frames ending together: 34 to 41 cycles)
   * - R9
     - Runts of 8 bytes with a 12-byte gap on seven ports give two requests a cycle and starve conforming frames.
     - high
     - No cell before 64 bytes; runts are discarded and counted inside their channel, so every request carries 64 bytes or more.
     - ``top_runt_storm``; ``mac_port`` (runts); ``ingress`` (no request under 64 bytes)
   * - R10
     - At 100 Mb/s a 400,000-cycle window carries 12,800 bytes, so one 1,000-byte frame is 8% of it and no design meets 0.5% counting green bytes alone.
     - high
     - The realized rate over the window is the green or yellow bytes plus the change in the bucket, with offered load above the rate. The target is unchanged.
     - ``meter`` (100 Mb/s, 1, 10 and 25 Gb/s, green and yellow, at most 0.00023% off); ``top_meter_rate``
   * - R11
     - An incremental update of a zero IPv4 UDP checksum gives a wrong non-zero value, and the IPv6 checksum field passes before the correction field.
     - high
     - The checksum is left alone and the two octets after the PTP message compensate; a zero IPv4 checksum stays zero; without the octets IPv4 gets a zero checksum and IPv6 is forwarded without correction and counted.
     - ``tc_patch`` (every case with each event message type, 0 to 2 tags, even and odd message lengths, through a transmit MAC, with the UDP sum of every datagram sent recomputed); ``parser`` covers the trailing-octet detection; ``top_tc_udp`` (each case with Sync, Delay_Req, Pdelay_Req and Pdelay_Resp, checked by ``tshark`` with UDP checksum validation and by a ones' complement sum over every datagram, corrections read back by ``tshark``); ``top_tc_preempt`` (IPv6 with the trailing octets, cut by express frames)
   * - R12
     - Learning in maintenance slots let two frames from one new source insert it twice; frames toward a briefly unready host were dropped; a software delete during an insert could be undone.
     - medium
     - Learning is inline with a set hazard check; the host queues hold frames; table commands run one at a time in order.
     - ``classify`` (back-to-back new source on two ports, delete during a command); ``top_forwarding`` (learn skip two and three slots apart); ``top_host`` (host back-pressure)
   * - S1
     - Copies of sequence number 100 arrive on ports 0 and 1; the first has a bad FCS. Receive errors were applied only in the decision stage, after the recovery update, so 100 was marked as passed, the bad copy was dropped and the good copy was then discarded as a duplicate. A copy marked red by the meter did the same, and bad frames took meter tokens and taught false source addresses.
     - high
     - Earlier discards travel down the pipeline with the frame, and a discarded frame updates no learning, meter or recovery state. Recovery is placed after the meter's verdict.
     - ``classify`` (discarded frames never learn); ``meter`` (discarded and bypassed frames take no tokens, checked by the levels read back); ``frer`` (the first copy of each number discarded by the meter, the good copy passed); ``top_frer`` (bad FCS and red first copies)
   * - S2
     - A time set or adjustment leaves running stream-gate and egress-gate lists at the wrong position, so an offset of -37 s would close a class for 37 s.
     - high
     - After every set or adjustment, each running list is placed again from its base time and cycle time. An egress list does so at a cycle start, as at a swap, and keeps its old rhythm until then, also while an admin swap is pending, which is placed again on the new time. A stream gate list is placed mid-cycle on the new time within 6,400 cycles and ``PLACE_LEAD`` of the change, and its gate is in its admin state until then.
     - ``top_sched_time_jump`` (egress gates: time set back by 37 s and forward by 37 s while a list runs); ``top_sched_time_swap`` (the same offsets and adjustments of 0.9 s with an admin swap pending, two ports running lists); ``sched`` (egress gates: the same offsets with an admin swap pending, the replacement and the swap in either order, every gate state compared with the reference in every cycle); ``stream_gate`` (stream gates of 1 ms cycles, the same offsets, placement times checked against the rule and the states after them); ``top_stream_gate`` (a list of 1,200 ns, the same offsets, read-back times checked against the rule); ``top_stream_gate_time_change`` (all 256 stream gates on lists of 1 ms, the same offsets, every list placed again within the bound and the admin state before it)
   * - S3
     - A frame judged eligible at selection is sent after its gate closes, because express traffic delays its start.
     - high
     - The gate and completion test is repeated when the MAC starts the frame. A frame that no longer fits goes back to the head of its class queue, and it leaves first of its class in the next window with room for it.
     - ``top_sched_s3`` (a class 2 frame selected while open, waiting behind a 2,000-byte express frame that runs past the class 2 close); ``top_sched_permit`` (the same with class 1 frames queued behind it on its MAC, which must start right after the express frame, and with every class express behind a class 0 frame); ``sched`` (review case S3 on the preemptable MAC behind express frames, the frame starting 8,018 ns after its close, in the next window); ``sched_return`` (the same with frames of an open class and a later frame of its own class behind it)
   * - S5
     - A list swap can create a stream-gate state shorter than the record's look-back: every gate runs 32-cycle entries Z, A, B, B (closed) starts at T and a swap at T+5 starts C (open), and a frame ending at T+6 must see C although some gate records are refreshed only at T+31.
     - high
     - Each gate record holds six states and five change times, and the visit that appends the cut entry appends the new list's first entry in the same visit.
     - ``stream_gate`` (32 gates, frames one cycle each side of T and T+5, a 1,500-byte frame whose last byte is just after the swap); ``top_stream_gate``
   * - E1
     - Seven egress ports send long frames and the eighth is idle. The seven readers, started one cycle apart, use one bank in seven consecutive cycles, and an express frame for the idle port has its first cell there, so with transmitting readers ranked first its first read waits seven cycles and the frame leaves at 44 + 7 = 51 cycles.
     - high
     - A frame enqueued to an empty queue and taken by its reader two cycles later, on a line that has sent nothing for 16 cycles, ranks its first reads ahead of every other bank read, the longest waiting first. Such frames reach a bank at most one a cycle, so the first read waits at most 1 cycle (a held bank cycle). A line that passes a transmitting reader this way cannot also have passed it while sending, so the transmitting readers' worst waits are unchanged. The latency budget of the interface reference now holds a bank read wait of up to 1 cycle.
     - ``egress`` and ``egress_4p`` (``busy banks``: every other port sending long frames started one cycle apart or together, with and without the host, the express frame at every offset over three rounds of the banks and every first bank; no first-rank wait, enqueue to sop at most 9 cycles); ``top_express_busy_banks`` (seven long frames to idle ports, started one cycle apart or together, and a 64-byte express frame to the eighth over every offset and first bank: at most 41 cycles from the last byte and 12 from the enqueue); ``urgent_read_in_time`` asserted in every test
   * - E2
     - A bank's free list takes frees before returns, so a bank freed in every cycle holds back a dropped frame's returns without a bound.
     - medium
     - A return that has waited eight cycles makes the bank skip one read, and the free that read would have made leaves the write port to the return three cycles later, so a return waits at most 12 cycles.
     - ``buffer`` and ``buffer4`` (``frees`` scenario: frees at full rate beside drops, longest wait 11 cycles; the bound and the skipped read are asserted)
   * - S4
     - A one-step Sync is queued when software applies a time offset. A residence taken as the difference of two PTP timestamps then includes the offset, so its correction is wrong by that amount.
     - high
     - Residence is measured on an elapsed count that runs at the trimmed rate and that sets and adjustments never change. The receive MACs and the host port stamp each frame with it, and the frame carries the stamp to the transmit path.
     - ``time_base`` (the elapsed count against an exact model in every cycle, under random sets, adjustments and increments); ``ts_offset`` and ``mac_port`` (receive elapsed stamps with offsets near both ends of the signed range); ``top_tc_s4`` (a Sync received at 1,000,000 ns and held 800 cycles behind long frames with an increment of 2.5 ns, an adjustment of -500 ns while it waits, three pairs of port offsets: the correction grows by 2,000 ns plus ``TX_TS_OFFSET`` less ``RX_TS_OFFSET``)

Cases found in the built design
===============================

These cases were found in the built design by reading it against the interface reference and by its tests. Each row is kept here with its fix and the tests that cover it, as for the review cases.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - Every function of the recovery family has a latent reset period of one tick and every port and the host send minimum frames. Every maintenance slot then carries a frame or a scan reset, and a ``FAMILY_SELECT`` write of the recovery family, whose row copy waited for a cycle with no update of the family, is never answered.
     - high
     - The recovery family keeps each row in two parts whose sum is the row, and a copy reads each part in a cycle in which that part takes no update, so a copy is answered within 340 cycles (45 in the four-port build) at any load the receive rules allow.
     - ``stats_family`` (a copy answered within 8 cycles of the second cycle that leaves a part free, every other cycle carrying two updates); ``top_frer_family_copy`` (full load on every port and the host, every function with a latent reset period of one tick, copies of every family answered within the bound)
   * - D2
     - A frame passes its individual recovery function and then meets a sequence recovery function. The family took one update a cycle, so the frame was counted in the sequence function's row only, and the individual function's passed, out-of-order and lost counts left it out.
     - medium
     - The recovery unit sends two counter events a cycle, one for each function the frame meets, and the family takes both in the same cycle.
     - ``frer`` (both functions on one stream, and one function in both roles); ``top_frer_individual_counters`` (rows of both functions compared with the model)
   * - D3
     - Adds and deletes at 85% fill of the stream table. An entry placed in the stash stayed there until its key was deleted, so the stash filled and adds were refused at low fill.
     - high
     - A delete that frees a bucket slot moves the lowest stash entry of that bucket back into it before it answers, with the same no-miss rule as a move during an insert, so a stash entry always has both its buckets full.
     - ``stream_id``, ``stream_id_min`` and ``stream_id_max`` (churn at the full load of the arrival rule, the stash drained to empty, no add refused below 90%); ``top_min_stream_stash`` (churn of 3,072 deletes and adds, the stash emptied and every frame of a held key identified)
   * - D4
     - A class closes while its selected frame waits behind an express frame, and frames of an open class are queued behind it on the same MAC. The frame without its start permit keeps its first word, and the open-class frames wait for its next window.
     - high
     - The sop beat offered without its permit is withdrawn in the next cycle, and the frame, with the frame picked behind it, goes back to the head of its class queue, and a frame read ahead behind it is dropped, since it never left its queue. Nothing of it is counted, freed or credited before its start, so its cells and multicast counts are unchanged, and its MAC picks again 3 cycles after the failure. The bound checkers follow the returned head's order and that no read of a frame counts before its start.
     - ``sched_return`` (the S3 case with three class 1 frames and a later class 0 frame behind it, with and without preemption, the first class 1 frame 4 cycles after the later of the permit's fall and the line's last frame against 20, the class 0 frame first of its class in the next window); ``top_sched_permit`` (behind a 2,000-byte express frame and, with every class express, behind a class 0 frame on one MAC: the first class 1 frame at most 9 cycles after the later of the failed permit and the line frame's terminate against 24, the class 2 frame 11 cycles after its class reopens)
   * - D5
     - Every frame of a line-rate stream has its R-TAG stripped on its egress port. The R-TAG stage offers a stripped frame a cycle after the editor, so a frame offered at the reader's bound of 2 cycles after the MAC's last slot starts a cycle late.
     - medium
     - The reader asks for its next frame in the cycle after its frame's last read is granted, and the next frame's first read of a bank follows the last read there in the cycle it returns, so the next frame's first cell is in the ring a cycle sooner. A last cell granted within its rank bound now leaves a stripped frame one cycle to spare, and the reader checker asserts that lead. Behind a frame of up to four cells, which is picked behind only at its start, the frame behind is read ahead from the descriptor of a lapsed pick and kept when the pick at the start takes it, and the words ahead count the editor's word index from the oldest ring cell in every cycle. The four-port three-cell frame keeps a shorter lead, and more than four lines whose next frames ask one bank for their first cells at once are not covered by the spare cycle, both listed in the known issues.
     - ``egress``, ``egress_4p``, ``egress_strip``, ``egress_strip_4p``, ``egress_third`` and ``egress_third_4p`` under both simulators with no allowance for a stripped frame, none late, and the fewest rank of a next frame's first read at its grant 4 or more (a cycle to spare) in every scenario but ``egress_strip`` under Verilator at seed 1 and under the default simulator at seed 2, which granted one with a rank of 3 (on time, no cycle to spare); ``top_line_rate_rtag`` (3,640 gaps averaging 11.97 bytes, none outside 9 to 15) and ``top_min_line_rate_rtag``
   * - D6
     - The editor of a frame whose C-tag is popped needs every cell one beat before the words counted by the reader's rank, so in the four-port build an urgent read granted with exactly four words ahead lands a cycle late.
     - high
     - A popped frame's own cells count the editor's need from its sop load, and a cell whose link comes with a response is asked for, and for a frame starting from idle is urgent, in the cycle that response arrives, one cycle before the sop. ``urgent_read_in_time`` checks every urgent grant of the head frame from that cycle. A popped frame's third cell in the four-port build is then served within its slack with no margin, listed in the known issues.
     - ``egress`` and ``egress_4p`` (scenario ``pop``: the worst and aligned cases with every tag popped, 416 urgent grants of popped third cells in the four-port build, the fewest with 7 words ahead of the editor's need, no underrun, ``urgent_read_in_time`` and ``demand_ranked`` on from the cycle before the sop); no test has driven that grant to exactly 4 words ahead
