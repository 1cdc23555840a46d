=====================
Shared buffer manager
=====================

The shared buffer manager (``nt_buffer``) stores every received frame in 32-byte cells, keeps the free cells of each bank, answers admission requests and serves the egress block's cell reads. The buffer has 65,536 cells in ``NUM_BANKS = NUM_PORTS / 2`` banks, so a bank holds 16,384 cells in the eight-port build and 32,768 in the four-port build, and a cell index (``cell_t``) is an index within its bank. Each bank takes one data write, one link write and one read a cycle.

The pool is the parameter ``POOL_CELLS`` of ``nt_buffer``, which defaults to ``TOTAL_CELLS`` and is left there by the bridge. A smaller pool, a power of two of at least 4,096 cells, shrinks the data, link and free list RAMs and the admission limits with it, while ``cell_t`` keeps its width and the unused high bits of a cell index stay zero. Only the reduced layout uses it.

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Work
   * - ``nt_buf_write``
     - one a receive channel
     - cell assembly, bank choice, spare cells, frame handle, pending list, returns
   * - ``nt_buf_line``
     - one a receive line
     - bank queues of the line's cells, writes in the line's bank slots
   * - ``nt_buf_bank``
     - one a bank
     - write select, data RAM and link RAM, reads
   * - ``nt_buf_free``
     - one a bank
     - free list, free count, refill of the channels' spare cells, free and return arbitration
   * - ``nt_buf_balance``
     - one
     - first-bank choice from the banks' free counts
   * - ``nt_buf_admit``
     - one
     - queue, port and pool counts, admission decisions, credits
   * - ``nt_buf_admit_bank``
     - in ``nt_buf_admit``
     - bank counts and the bank limit check
   * - ``nt_buf_arb``
     - in the above
     - round-robin arbiter

Cell writer
===========

Each channel assembles its 64-bit beats into cells of four beats. A frame's last cell may be partial. A frame takes no cell until it reaches 60 stored bytes (64 with its FCS). The first cell is held in the writer until the eighth beat shows the frame has at least 60 bytes, and the frame's first two cells then take their indices together. A frame that ends earlier takes no cell and its handle carries zero cells, so a runt never takes a cell.

The first cell goes to the bank chosen by ``nt_buf_balance`` and cell k to bank ``(b0 + k) mod NUM_BANKS``. The link stored with cell k is the index of cell ``k + NUM_BANKS``, in the same bank. It is written into the bank's link RAM together with the data of cell ``k + NUM_BANKS``, at the address of cell k, so the two writes of one cell share one grant.

The first bank is the bank with the most free cells, counted in units of 64 cells. Banks whose counts fall in the same unit are tied, and a tie goes to the channel's preferred bank, which starts at ``(channel / 2) mod NUM_BANKS`` and advances by one bank with every frame. The coarse count makes channels whose frames end in one cycle spread over the banks instead of all taking the single fullest bank, which would put all their first cells on one bank's write port. Once the banks differ by more than one unit, every new frame starts in the fullest bank until they are even again.

Cell indices are taken from spare cells that each channel holds ahead, two for each bank. A cell is given its index when it is pushed to its line's bank queue, so the handle can name the first cell of every bank one cycle after ``eop`` whatever the state of the bank write ports. The writer pulses ``wr_done.valid[c]`` with the handle exactly one cycle after every ``eop`` beat.

The empty ``eop`` beat of a frame dropped in reassembly (``RX_ABORT``) closes no cell, because that frame is always dropped and the beat can follow an express beat in the next cycle. The handle then counts only the cells completed before it.

A channel refuses a frame (``nobuf``) when a cell finds no spare in its bank, or when the pending list or the line's queue for the cell's bank has no room. The frame then writes no more cells, its handle carries ``nobuf`` and the cells it already took, and its drop verdict returns them. The queues never refuse a cell under the arrival rules below, which is proved.

Bank write slots
================

The two channels of a network port share one receive line, and the host channel has a line of its own, so the buffer has ``NUM_LINES = NUM_PORTS + 1`` lines. Each bank takes its writes from the lines in a fixed rotation of ``NUM_LINES`` cycles. Line l owns bank b in the cycles t, counted from the end of reset, for which ``(t - l - 2b) mod NUM_LINES = 0``. In every cycle the banks therefore belong to different lines, and each line meets its banks in bank order two or three cycles apart, once each a rotation, which is the order in which a frame's cells stripe. A line never waits for another line, so its write wait depends on its own traffic only.

Each line (``nt_buf_line``) keeps one queue a bank. A pushed cell enters the queue of its bank with its index, data and link write, and in each slot of that bank the oldest cell of the queue is written to the bank's data and link RAMs. A queue takes one cell a cycle. The two cells of a qualifying frame go to two different banks, and a channel gets no room in a cycle in which the other channel of its line has a beat (the express channel keeps the room), which the arrival rules never allow.

.. list-table::
   :header-rows: 1

   * - Build
     - Rotation
     - Queue depth
     - Write bound, push to write
     - Write bound, after the handle
   * - eight ports
     - 9 cycles
     - 2 cells
     - 16 cycles
     - 15 cycles
   * - four ports
     - 5 cycles
     - 3 cells
     - 13 cycles
     - 12 cycles

The four-port build needs the third entry because a frame's cells alternate between two banks, so a 72-byte frame pushes two cells to one bank in consecutive cycles. The depth alone bounds the wait to one rotation a queue entry, 18 cycles in the eight-port build and 15 in the four-port build, whatever the traffic, because a cell that finds its queue full is refused. The bounds in the table are tighter and rest on the arrival rules that the port MACs and the host port keep:

* at most one beat a cycle on a line, the express and preemptable channels together;
* no beat on the line in the cycle after the last beat of an mPacket (a frame, or a fragment of a preemptable frame), because the FCS or mCRC, the receive gap of five bytes and the next preamble take 17 bytes, and a last word held back for its FCS shortens the gap between beats by one cycle;
* the ``eop`` beats of two frames of 64 bytes or more on one line at least 10 cycles apart, the request spacing of the interface reference (Ingress processing);
* a preemptable frame is cut only after seven beats of its fragment, because a fragment other than the last holds at least 60 bytes (MAC merge sublayer, Receive), and a start fragment of 60 to 63 bytes gives seven beats;
* the empty ``eop`` beat of a frame dropped in reassembly may come in any cycle, and takes no cell.

The proof leaves the first bank of each frame free, and lets a channel refuse a frame for another cause (no spare, a full pending list) in any cycle.

``make formal`` proves the bounds on ``nt_buf_line`` for one line, whose pushes are made from free beats by the cell writer's rules. Its jobs are ``buf_line-ports8`` and ``buf_line-ports4`` for a network line and ``buf_line-host8`` and ``buf_line-host4`` for the host line. Each proves for bank 0 that every cell is written within the bound of its push, that no cell is refused for lack of room in its queue, and that the line writes the bank exactly in its slots when it holds a cell for it. The room of the other banks is left free in the proof, which covers every refusal their queues can make. The lines and the banks differ only in their slot phase, and in the place of a bank in the stripe, which a relabeling of the banks maps onto bank 0. An idle line passes through every phase with empty queues, so the proof of bank 0 of line 0 covers every bank of every line. The host line of the four-port build is also proved at 12 cycles. The last cell of a frame is pushed in its ``eop`` cycle, so every cell is written 15 cycles (eight ports) or 12 cycles (four ports) after the handle at the latest, before the earliest verdict 18 cycles after ``eop``.

With fragments of eight beats the four-port bound was 12 cycles. Seven-beat fragments let an express frame follow a fragment one cycle sooner, and the four-port bound of 12 cycles then fails (``buf_line-ports4`` finds a counterexample of 41 cycles from reset), while 13 cycles is proved with the same queue depth of three cells. A queue of two cells fails at 13 cycles. The eight-port bound of 16 cycles still holds.

In simulation ``nt_buf_check`` asserts the arrival rules on every line (``one_beat_a_line``, ``gap_before_new_packet``, ``request_eops_apart``, ``fragment_before_express``), ``nt_buf_line_check`` asserts the proved bound (``cell_written_in_time``), one push a cycle into room in every queue and the queue counts, ``nt_buf_write_check`` asserts that no cell is refused for lack of room (``cell_fifo_never_full``), and ``nt_buf_bank_check`` that at most one line writes a bank in a cycle.

Free list
=========

Each bank keeps its free cells as a counter of never-used cells and a FIFO of freed cells. After reset the counter hands out cells 0, 1, 2 and so on, and the FIFO is used once the counter reaches the end of the bank. The FIFO sits in a RAM of one entry a cell, and four entries are held ready in flops, so the list gives one cell every cycle and no RAM is cleared after reset. ``clear_done`` rises once every channel holds its spare cells, which takes about 40 cycles after reset.

The free list gives at most one cell a cycle, to the channel picked by round robin among those whose spares for the bank are not full. The FIFO's write port takes one cell a cycle. A free from the egress block always takes it, and a channel's return waits for a cycle without a free, the returning channels being served by round robin.

Every free comes exactly three cycles after an arbitration cycle of its bank (``FREE_LATENCY``), either from the read granted in it or from the count of a cell that a frame read before its start, which the egress block makes only in a cycle that has no counted read and is not held. When a return has waited eight cycles (``RETURN_PATIENCE``) without a grant, the free list asserts ``hold`` on the bank read interface for one cycle, the egress block grants no read of that bank in that cycle, and three cycles later the write port has no free and takes a return. While any return waits for a bank, one is therefore granted at least every 12 cycles (``RETURN_WAIT_BOUND``), whatever the egress block reads. A held cycle costs that bank one read slot in 12 only while returns wait behind a free in every cycle. ``nt_buf_free_check`` asserts the bound and that no free arrives three cycles after a held cycle; the ``frees`` scenario of ``make test-buffer`` frees at full rate beside drops and reaches a wait of 11 cycles.

The bank's free count, used for the first-bank choice, is the number of cells in the list. Cells in the channels' spares are not in it.

Pending lists
=============

Each channel keeps every cell it has written for frames still without a verdict in a pending list of 128 entries, one per cell, in the order written. The list's RAM is written a cycle after the cell is taken, because the take decision comes late in the beat, and a frame's cells are read back only after its verdict. A list of frame records (32 entries) holds each frame's cell count and ``nobuf``, and verdicts queue in the same order, because every frame except a runt gets exactly one verdict and a channel's verdicts come in the order of its frames.

An enqueue verdict releases the oldest frame's cells to the queues in one cycle. A drop verdict returns them to their banks' free lists, one cell a cycle read from the list, each waiting for its bank's write port as above.

The list must hold the largest frame, 64 cells, plus the cells of the frames that follow it before its verdict returns and its return ends. The verdict comes at most 2 + 32 + 16 = 50 cycles after ``eop``, in which the channel writes at most 50 / 4 + 3 cells, about 16. A 64-cell return takes at least 64 more cycles, adding about 16 cells, so 64 + 16 + 16 = 96 entries cover the line-rate case with room for returns delayed by frees. A frame that meets a full list is refused (``nobuf``).

Admission
=========

The pipeline asks once a frame with the destination mask, each destination's class, the frame's cell count n and its first bank b0 from the handle. The answer comes two cycles later and admits each destination separately.

A frame holds ``n_b = floor(n / NUM_BANKS)`` cells of bank b, plus one more when ``(b - b0) mod NUM_BANKS < n mod NUM_BANKS``. Every bank's share is a shift, a mask and a compare, computed in the request cycle. The bank limit is ``BANK_CELLS - (HEADROOM_CELLS >> log2(NUM_BANKS))``, with ``BANK_CELLS`` 16,384 in the eight-port build and 32,768 in the four-port build.

The bank limit and the pool limit ``65,536 - HEADROOM_CELLS`` are registered from the configuration and floored at zero. A ``HEADROOM_CELLS`` above 65,536 puts the reference's limits below zero, and a limit of zero refuses every copy as well, because every frame holds at least one cell.

A copy for port q and class c is admitted when ``desc_avail[q]`` is high, ``bank[b] + n_b`` is within the bank limit for every bank b, ``pool + n <= 65,536 - HEADROOM_CELLS``, and either

* the reserved rule holds: ``queue[q][c] + n <= CLASS_MIN_CELLS[q][c]``, or
* the shared rule holds: ``queue[q][c] + n <= CLASS_MAX_CELLS[q][c]``, ``port[q] + n <= PORT_MAX_CELLS[q]`` and ``pool + n <= POOL_CELLS``.

``desc_avail`` is sampled in the cycle after the request. A port that is not built (ports 4 to 7 in the four-port build) is never admitted.

The bank checks imply the pool headroom check when ``HEADROOM_CELLS`` is a multiple of ``NUM_BANKS``, because the bank counts sum to the pool and the bank limits then sum to ``65,536 - HEADROOM_CELLS``. For any other value the bank limits sum to up to ``NUM_BANKS - 1`` cells more, so the pool check is kept.

The counts are kept as follows.

.. list-table::
   :header-rows: 1

   * - Count
     - Rises
     - Falls
   * - ``queue[q][c]``
     - by n for each admitted copy to port q in class c, in the answer cycle
     - by the credit's cells when reader 2q or 2q + 1 (or the host reader for port 8) credits class c
   * - ``port[q]``
     - by n for each admitted copy to port q
     - by the cells of every credit of port q's readers
   * - ``pool``
     - by n once a frame when at least one copy is admitted
     - by one for every cell freed by the egress block
   * - ``bank[b]``
     - by n_b once a frame when at least one copy is admitted
     - by one for every cell freed in bank b (``free_valid[b]``)

The pool and bank counts therefore count every cell held by an enqueued frame once, whatever the number of copies. Cells of frames without an answer, and cells returned by a drop verdict, are never in them. The classification pipeline enqueues exactly the frames with an admitted copy, so every enqueued frame has been charged.

A request reads its counts in the cycle it is made and adds the charges of the two requests before it, whose answers have not yet reached the counters, so back-to-back frames are counted exactly. Credits and frees reach the counters two cycles after they are presented, which only makes a request see a count higher than it is.

Headroom
--------

Every cell of bank b is, at any time, in exactly one of four places:

* the bank's free list, whose size is ``free_count[b]``,
* a channel's spares for the bank, or on its way there from the free list,
* a channel's pending list, including the entry that waits a cycle to be written (a returned cell leaves the list in the cycle its return is granted, when it enters the free list),
* an enqueued frame that has left its pending list and has not yet been freed.

A cell waiting for its bank write is in the third or the fourth group, whatever queue holds it until the write, because it enters the pending list in the cycle it takes its index.

The cells of the last group number at most ``bank[b]``. A frame is charged in its answer cycle, which is no later than its enqueue verdict, so before it leaves the pending list, and a freed cell leaves ``bank[b]`` one cycle after it enters the free list. A frame between its answer and its release is counted twice, in ``bank[b]`` and in its pending list. Admission keeps ``bank[b]`` within the bank limit, because every request adds its share to the count and to the shares still in flight, and frees only lower it.

The cells of the second and third groups, P_b, are counted per channel from the writer's limits.

.. list-table::
   :header-rows: 1

   * - Place
     - Limit
     - Cells of one bank, four banks
     - Cells of one bank, two banks
   * - spares
     - two a bank, counting a cell on its way (``SPARE_DEPTH``)
     - 2
     - 2
   * - pending list
     - 128 cells, 32 frame records plus the frame being received
     - 54
     - 80
   * - channel
     -
     - 56
     - 82

The pending count follows from the frames in the list. There are at most 33 of them, and every frame holds at least two cells, because a frame takes its first two cells together. Only the frame at the head of the list can hold fewer, while it is being returned one cell a cycle. Any m consecutive cells of a frame hold at most ``ceil(m / NUM_BANKS)`` cells of one bank. With four banks this is at most ``(m + 1) / 3`` for m of two or more, and at most ``(m + 2) / 3`` for m of one, so 33 frames in 128 cells hold at most ``(128 + 33 + 1) / 3 = 54`` cells of one bank. One frame of one cell, 21 of five cells and 11 of two cells reach it. With two banks it is at most ``(m + 1) / 2``, so the list holds at most ``(128 + 33) / 2``, rounded down to 80. Thirty-two frames of three cells and one of 32 cells reach it.

P_b is 17 x 56 = 952 cells in the eight-port build and 9 x 82 = 738 in the four-port build. When a channel asks for a spare of bank b its own spares for b are short of two, so the other groups hold at most ``P_b - 1`` cells and

``free_count[b] >= BANK_CELLS - bank limit - (P_b - 1) = floor(HEADROOM_CELLS / NUM_BANKS) - P_b + 1``

The free list of a bank is therefore never empty while a channel waits for one of its cells, provided ``floor(HEADROOM_CELLS / NUM_BANKS) >= P_b``. The minimum ``HEADROOM_CELLS`` is 4 x 952 = 3,808 in the eight-port build and 2 x 738 = 1,476 in the four-port build, both within the reset value of 4,096. The bound needs ``HEADROOM_CELLS`` at or above the minimum since reset, because a bank count admitted under a lower value can lie above a later bank limit. ``nt_buf_headroom_check`` asserts, while that holds, that no bank's free list is empty in a cycle in which a channel asks for a spare of that bank (``bank_never_empty``). With the bank check taken out of a copy of ``nt_buf_admit`` and of the testbench's prediction, the stripe scenario makes ``bank_never_empty`` fail on bank 0 with ``HEADROOM_CELLS`` at 4,096.

The count is about the number of free cells, not the refill rate. A free list gives one cell a cycle, by round robin, and a cell that has just been freed takes a few cycles to reach the flops that feed the refill, so a channel with no spare can wait for a list that holds cells. The count does not bound that wait. An assertion that no channel ever wants a cell while its spares for that bank are empty was run once on a copy of the writer's checker, and held in ``make test-buffer``, ``make test-buffer4`` and ``make test-buffer_stripe`` under the default simulator. It is not among the checkers, because the writer does not see ``HEADROOM_CELLS`` and the assertion holds only above the minimum.

``make test-buffer_stripe`` shows the bank limit at work in the eight-port build. Eight channels send 1,024 two-cell frames each while the banks are even, so every frame starts in its channel's preferred bank. The frames that start in the first or the last bank go to one blocked port and the others to a second blocked port. Once the second port is released, the first port's frames hold 4,096 cells of bank 0, 2,048 of banks 1 and 3 and none of bank 2. Frames of 60 cells, 15 in every bank, then go to a third blocked port. After 750 of them bank 0 holds 15,346 cells, and the next one is refused by admission because it would take bank 0 past its limit of 15,360, with the pool at 53,192 of 61,440 cells. The 236 frames refused in the run are all refused by that limit, and no frame is refused for lack of a cell.

Reads
=====

A read of cell ``req_cell[b]`` reads the bank's data RAM and link RAM in the request cycle, and the RAM outputs are registered once more, so ``rsp_valid[b]``, ``rsp_data[b]`` and ``rsp_link[b]`` come exactly two cycles later. Every read is accepted.

Verification
============

The checkers in ``nt_buf_check``, ``nt_buf_write_check``, ``nt_buf_line_check``, ``nt_buf_bank_check``, ``nt_buf_free_check``, ``nt_buf_admit_check`` and ``nt_buf_headroom_check`` are bound by ``nt_buf_bind``. They check that every cell leaves its free list once and comes back once (a shadow bit a cell), that no count falls below zero or passes its limit, that the bank counts sum to the pool, that the bank and pool limits follow ``HEADROOM_CELLS`` a cycle later, floored at zero, that no bank's free list runs out while the headroom is at its minimum, that no FIFO or queue overflows, the handle one cycle after ``eop``, the read answer two cycles after its request, the arrival rules and the write bound, that a bank queue takes one cell a cycle, that a ``nobuf`` frame gets a drop verdict, and that each reader credits its own port.

The testbench ``tb_nt_buffer`` drives ``nt_buffer``'s interfaces directly. A behavioural pipeline picks each frame 16 to 40 cycles after ``eop``, one a cycle, oldest first and in channel order, asks for admission, and gives the verdict with the answer three cycles after the pick. It predicts every admission answer from its own counts, placing each frame's cells in its banks from the handle's first bank. A behavioural egress block reads every enqueued copy back through the bank read port, following the links, checks every byte, frees each cell on its last read and sends credits. It keeps the owner of every cell it has learned and fails when two live frames hold one cell. After each scenario the testbench checks that every cell is back in a free list or a spare, that every pending list is empty and that every count is zero. ``make test-buffer`` and ``make test-buffer4`` play every scenario below except stripe, each from reset:

.. list-table::
   :header-rows: 1

   * - Scenario
     - Traffic
     - Passes when
   * - random
     - random lengths with runts and short frames on both channels of every port, preemptable fragments cut for express frames, receive errors, multicast, random drops, blocked ports, tight thresholds on port 2, descriptor shortages, reset in mid-traffic
     - every answer matches the prediction and every byte read matches
   * - align
     - every preemptable channel and the host end minimum frames in one cycle for six frames, then every express channel and the host at line rate with aligned ends, 60 and 65 stored bytes
     - no frame is refused or dropped
   * - line
     - every express channel and the host at line rate with aligned ends, 60 and 65 stored bytes
     - no frame is refused or dropped
   * - imbalance
     - two-cell frames alternating between a blocked port 3 and port 1, with a 1,500-byte stream at line rate to a third port
     - the stream loses no frame
   * - flood
     - floods to every port, ports 1 and 8 blocked for a time, tight class and port limits, descriptor shortage on ports 0 and 2
     - every answer matches the prediction (partial multicast admission) and all counts return to zero
   * - hold
     - 1,500-byte frames on one channel with verdicts held for 1,500 cycles
     - the pending list fills and frames are refused (``nobuf``)
   * - frees
     - as random, with frees at full rate
     - as random
   * - banks
     - as random, with ``HEADROOM_CELLS`` at 64,001, so that the bank limits bind before the pool and the pool headroom check is not implied
     - as random, and at least one frame is refused by a bank limit
   * - headroom
     - frames of two to six cells from two channels and the host to one or two ports, with ``HEADROOM_CELLS`` stepped every 700 cycles through 65,534, 65,535, 65,536, 65,536 + ``NUM_BANKS`` - 1, 65,536 + ``NUM_BANKS``, 131,071, 65,536 - 4 x ``NUM_BANKS`` - 1 and 4,096
     - every answer matches the prediction, every step makes requests, the steps from 65,535 to 131,071 admit no frame and the others admit some
   * - stripe (``make test-buffer_stripe`` only)
     - two-cell frames sent to two blocked ports by their first bank, one port released, then 60-cell frames to a third blocked port
     - every answer matches the prediction, at least one frame is refused by a bank limit and no frame is refused for lack of a cell (see Headroom)

``make test-buffer4_pool`` plays the same scenarios at four ports with a pool of 4,096 cells (``POOL_CELLS``), the build that the layout takes. The testbench gives the scenarios' pool, headroom, port and class figures for the full pool and divides them by 16 there, except the headroom of the banks scenario and of the headroom steps, which are set against the pool itself (``POOL_CELLS`` - 1,535, and the steps above with 4,096 in place of 65,536). The step of 4,096, which is the reset value and equals the whole pool there, then admits no frame.

The receive drivers keep the arrival rules of the bank write slots on every line, at their limits. A preemptable frame yields its line to a waiting express frame after eight beats of its fragment when at least eight beats remain, every change of channel on a line and every new frame comes after one idle cycle, and the ``eop`` of a frame of 64 bytes or more waits until 10 cycles after the line's last one.

The results below are from ``make test-buffer`` (eight ports) and ``make test-buffer4`` (four ports) with ``TEST_SEED=1`` under the default simulator. The wait is the longest time from a cell's push to its write, and the imbalance the largest difference between two banks' free counts.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Wait, eight ports
     - Imbalance, eight ports
     - Wait, four ports
     - Imbalance, four ports
   * - random
     - 16
     - 25
     - 12
     - 33
   * - align
     - 9
     - 5
     - 9
     - 5
   * - line
     - 9
     - 5
     - 9
     - 6
   * - imbalance
     - 9
     - 26
     - 6
     - 3
   * - flood
     - 9
     - 47
     - 9
     - 18

The longest waits come from cells of both channels of a line meeting at one bank, in the random scenario, and stay within the proved bounds of 16 and 13 cycles.

Limitations
===========

* The write bounds are proved for the line's write logic under the arrival rules of the bank write slots. That the port MACs and the host port keep those rules is asserted at the buffer's input in every simulation, not proved. A partner that sends non-final fragments shorter than 60 bytes breaks the fragment rule. Its cells can then wait up to the depth bound (18 and 15 cycles) or have their frame refused.
* The bank limit refuses frames while the pool still has room when the banks are used unevenly (8,248 cells of the pool left in the stripe scenario). It is the price of a bound that holds for every traffic pattern.
* The minimum headroom bounds the free cells of a bank, not the wait for a refill (see Headroom). The wait is not bounded.
* The minimum headroom is counted from the writer's depths (128 pending cells, 32 frame records, two spares a bank). ``nt_buf_headroom_check`` holds the count as typed-in constants and must be updated if those depths change.
