====================================
Nocera-TSN top-level verification
====================================

The top-level testbench drives the whole bridge through its ports and compares what leaves it with a transaction-level reference model. The model (``dv/model``) and the tests were written from the interface reference alone. The harness (``dv/harness``) is C++ around the Verilated design, so the same harness builds under Verilator and under the team's simulator through its Verilator-compatible front end.

Testbench
=========

.. list-table::
   :header-rows: 1

   * - Component
     - Role
   * - 25GMII driver
     - Sends frames from pcap files or the C++ generators with the start character in lane 0 or 4, six preamble bytes, the SFD, the frame, its FCS (zlib ``crc32``) and the terminate. A gap is either held to a minimum (five bytes and more) or kept at an exact 12-byte average by a deficit idle count, which is full line rate. Errors are planted per frame: a bad preamble byte or SFD, an error or other control character, a missing terminate and a wrong FCS.
   * - 25GMII monitor
     - Checks the start lane, preamble, SFD, FCS (zlib ``crc32``), the 64-byte minimum, a gap of at least 9 bytes, idle between frames and idle on every lane from the second cycle of reset. It writes one pcap file a port into the test's build folder.
   * - AXI4-Stream source and sink
     - Send host frames with their prefix and random gaps in ``tvalid``, and take frames toward the host under random ``tready``. The sink checks ``tkeep``, decodes the prefix and writes the frames into a pcap file of their own.
   * - AXI4-Lite driver
     - One transfer at a time, with random delays of 0 to 3 cycles on the address, data and response channels. It checks ``BRESP`` and ``RRESP``.
   * - Reference model
     - Takes every frame with its port and the cycle of its terminate (or of the accepted ``tlast`` and of the first word after the prefix) and every register write and table command. It runs the arbitration cycle by cycle and decides each frame in pick order, so learning, station moves and table commands meet the frames as the pipeline orders them.
   * - Scoreboard
     - Matches every frame at every egress port, and the host prefix with its ingress timestamp, against the model. At the end of a test it reads every counter of every port and the transmit timestamp FIFO, whose entries must come in start order with ports that start in one cycle in ascending order, and it runs ``tshark -r`` on every capture, the host's included.
   * - Watchdog
     - Every test has a cycle limit. A test that reaches it fails.

Frames of one egress port are compared in order per traffic class, because the order across classes depends on transmit timing. Strict priority is checked separately on every test and every network port from the start cycles, by the rule of the egress scheduling section. Each MAC of a port picks its next frame once the frame ahead of it on that MAC has started, so a frame of a lower class of the same MAC may start ahead of a frame of a higher class enqueued in cycle t only when the frame before it on that MAC started by cycle t + 4, and on a port that was idle at the enqueue no lower frame may start more than 15 cycles after it. A class that was not eligible is not counted as passed: a shaped class, a class whose gate in the model closes between the enqueue and the lower frame's start plus the higher frame's own duration, and a preemptable class while the model's hold is in effect. A frame that arrives at a port while an older frame of its class is still expected there is reported as out of order. A frame that no queue expects, a frame left in the model at the end, an underrun, a wrong counter, a wrong prefix or timestamp, a malformed packet in ``tshark``, a missing ``tshark`` and a failed assertion each fail the test. A test that cuts a frame short on purpose names it to the scoreboard, and ``tshark`` must then report that frame, and only it, as malformed.

Model readings
==============

The model follows the interface reference. Where the reference is silent, the model takes the reading below.

.. list-table::
   :header-rows: 1

   * - Topic
     - Reading in the model
   * - PTP detection
     - The ethertype ``0x88F7`` and the IPv4 or IPv6 UDP ports are looked for behind one S-tag and one C-tag.
   * - Skipped learn
     - A learn that is skipped writes nothing: no insert, no move and no hit update.
   * - Hit updates
     - Every source lookup that finds the key with the ingress port writes its set, whether or not the hit flag was already set. A source that finds a static entry writes nothing. A destination lookup never sets the hit flag.
   * - Table results
     - Only reads and lookups define ``TBL_DATA*`` after the command. Add, delete and flush are checked by status, and add and delete by result index as well.
   * - Flooding
     - Floods to every port that exists, the host included, before the ingress port and the non-members of the VID are removed.
   * - Host frame counts
     - ``RX_FRAMES`` of port 8 counts only frames within the length limits. A host frame under 60 bytes, like a short 25GMII frame, makes no pipeline request.
   * - Host ingress timestamp
     - The timestamp of a host frame is the time of its first word after the prefix without ``RX_TS_OFFSET`` of port 8, as the host port section defines it, although the register table describes that offset as added to ingress timestamps.
   * - Host byte counts
     - ``RX_BYTES`` and ``TX_BYTES`` of port 8 count the frame plus four bytes, as though it had an FCS, so that a frame counts the same bytes at both ends.
   * - Write cycle
     - The write of ``TIME_CMD``, ``TIME_INC_NS`` or ``TIME_INC_FRAC`` is the cycle in which the later of its address and data handshakes completes.
   * - Frames that found no buffer
     - A good frame dropped for lack of cells counts in ``RX_FRAMES`` and ``RX_BYTES`` as well as in ``DROP_NO_BUFFER``, like a frame dropped by any later rule. The model does not follow buffer occupancy, so the test names the frames that find no cell.

The model follows the reference, with no reading of its own, in the learn rule of the stream filter and gate reference (a learn written late in its slot, skipped after a pending write of its set in any of the nine slots before it, and seen by destination lookups from the eighth slot after), the reset value ``0x007`` of ``PORT_CTRL`` for the host, frames under 64 bytes that make no request whatever else is wrong with them, the admission rule with ``HEADROOM_CELLS``, the order of the transmit timestamp FIFO, the shared high-word latch of the counters, the ignored low address bits, ``ACCEPT_TYPES`` 3, the hit flag set by a learn and written by an add, an aging period of zero, a flush of a port above 8, the host ingress timestamp, the new increment used from the third cycle after its write, and a time command with both bits set.

Test plan
=========

Every test builds once per build and is selected by a plusarg. Each one starts from random register and memory contents (``+verilator+rand+reset+2`` with its own seed), waits for ``STATUS.INIT_DONE`` and checks that it came within ``INIT_CYCLES``, and ends by draining the traffic and checking the counters, the timestamp FIFO and the captures.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Target or case
     - Cover points
   * - ``top_line_rate``
     - Eight ports at full line rate (12-byte average gap) into eight other ports, each egress port fed by one ingress port. A sweep sends every frame length from 64 to 2,000 bytes exactly once, spread over the ports, then a random mix of minimum, 1,518-byte, 2,000-byte and uniform lengths. Nothing may be lost and no underrun may occur. A frame that was queued when the frame ahead of it ended must follow it after a gap of 9 to 15 bytes, and these gaps must average 12 bytes. The last frame of each port must leave within 48 cycles plus two maximum frame times of its arrival, which bounds the backlog. The offered and achieved rates between the first and last start are printed per port and in aggregate.
     - Full line rate at every frame length and for random mixes
     - every length 64 to 2,000; starts in lane 0 and lane 4; DIC gaps 9 to 15
   * - ``top_latency``
     - A 64-byte unicast and a 64-byte flooded frame on idle ports start at most 48 cycles after their last byte, and at most 15 cycles after their enqueue. Eight 64-byte frames whose terminates fall in one cycle, each to its own idle port, meet the same bounds.
     - Express 64-byte latency of 48 cycles; arbitration of eight requests in one cycle
     - unicast; flood to seven ports; eight simultaneous requests
   * - ``top_forwarding``
     - Flooding and learning, unicast to learned stations, a station move, multicast by static entries, a static entry that learning cannot change, two new sources of one set picked nine slots apart (the second is not learned until a later frame) and ten slots apart (both learned), adds with the hit flag clear and set, lookup, delete, per-port flush and a flush of ports 9, 15 and 264 (status 3), admission with a class that holds no cells, a class reserve, a port limit of two cells and a headroom that leaves the pool two cells, a station still held more than three sweeps' time after its last hit while the aging period is zero, and aging with a short period (present within one period, gone after two, static entries kept).
     - MAC table rules, set hash, table commands, admission, aging
     - move; static over learn; learn skipped and not skipped; lookup hit and miss; flush by port; bad flush port; copy refused; headroom; aged entry; aging stopped
   * - ``top_vlan``
     - PVID and default priority, tagged and priority-tagged frames, egress tag insert, rewrite and removal with padding to 60 bytes, DEI kept, acceptable frame types 1, 2 and 3, ingress filtering, a VID without members, a remapped ``PCP_CLASS``, a frame with an S-tag and a C-tag taken as untagged, and eCPRI frames.
     - VLAN classification and egress tagging
     - insert; remove; rewrite; each drop reason
   * - ``top_vlan_stag``
     - Frames with an S-tag alone of 64 to 1,500 bytes, half of them with an R-TAG behind it, from two ports whose PVID is 40, flooded to every port of VID 40 as broadcast and as unknown unicast. Two ports send VID 40 tagged, so a C-tag is pushed ahead of the S-tag, and the others send the S-tag as received. The broadcast frames hit a null stream that inserts or rewrites the R-TAG on a pushing port and a plain port and strips it on two others, with its generator wrapping from 65,535 to 0. The generator row is compared with the model.
     - An S-tag alone is untagged for forwarding; the R-TAG behind an S-tag and a pushed C-tag
     - ``cover_tags_s``; ``cover_tags_s_rtag``; strip to under 64 bytes
   * - ``top_host``
     - PTP over Ethernet, IPv4 and IPv6 and link-local frames trapped to the host with reason, length and ingress timestamp (with positive and negative ``RX_TS_OFFSET``), the same frames forwarded where trapping is off, directed host frames with and without a class and with egress timestamp requests (tags, ports and times in the FIFO with ``TX_TS_OFFSET``), a directed mask limited to the ports that exist, a directed copy back to the host whose prefix carries the time of its first word after the prefix plus ``RX_TS_OFFSET`` of port 8, a link-local frame from the host without a directed mask (``DROP_NO_DEST``), transfers whose ``tlast`` comes on the first or second prefix word followed by a good frame, host frames forwarded by the tables, host length limits and a table entry toward the host. Time set and adjust commands are checked through the timestamps of trapped frames, and a read of ``TIME_NS`` must fall between its address and data cycles. The host sink holds back at random throughout.
     - Host port, traps, timestamps, time base
     - reasons 1, 2 and 3 and forwarded; back-pressure; directed mask; host to host; link-local from the host; tlast in the prefix; runt and oversize from the host
   * - ``top_rx_errors``
     - Every receive error kind on one port with five-byte gaps: bad preamble byte, bad SFD, error character, another control character, missing terminate, oversize, runt, FCS error, and pairs that check the order of the rules. A port with ``RX_ENABLE`` clear counts nothing, and ``MAX_FRAME`` is inclusive. Good frames between the bad ones must all arrive.
     - Receive error rules and their order
     - each counter; each precedence pair; both start lanes
   * - ``top_runt_storm``
     - Seven ports send runts back to back at five-byte gaps while the eighth sends a conforming stream at full rate. A quarter of the runts carry an error character, an eighth a bad preamble byte and an eighth a wrong FCS. The stream must lose nothing and every runt is counted by its first rule.
     - Runts never reach the pipeline
     - 2,500 runts a port; runts with an error character, a bad preamble and a wrong FCS
   * - ``top_link_fault``
     - Local fault ordered sets received on one port make it send remote fault and drop the frames toward it in ``DROP_LINK``, remote fault on another port makes it send idle, ``PORT_STATUS`` follows the fault and clears 128 cycles after it, ``IRQ_STATUS`` bit 3 is set, and frames pass again afterwards. A 2,000-byte frame on the line when local fault begins is sent whole before remote fault is sent, and remote fault received right after local fault on one port turns the remote fault it sends into idle while ``PORT_STATUS`` stays set until 128 cycles after the last set. A port with ``TX_ENABLE`` clear sends nothing while frames queue for it, and sends them in order once enabled.
     - Link fault signalling, ``TX_ENABLE``
     - local fault; remote fault; local then remote; fault during a frame; recovery; transmit held
   * - ``top_priority``
     - Three ports send 1,500-byte frames of classes 0 to 2 to one egress port at three times its rate, so its queues fill, while a fourth port sends short frames of classes 4 to 7 to it. No frame may start while a frame of a higher class has waited more than 15 cycles since its enqueue, and every class keeps its order.
     - Strict priority, eight classes a port
     - higher class overtaking a backlog; four high classes
   * - ``top_arbitration``
     - Every port sends 64- to 72-byte frames at five- to nine-byte gaps, and the host a steady stream of directed frames, nearly all into one egress port and one class, so the order at that port is the pick order of the pipeline and must equal the model's. Runts with an error character among the frames must not move a pick; the test fails when the model lets them make requests. The test fails when the model is altered to give the host the priority of an express channel, so it covers the order of rules 2 and 3. The age rule cannot be reached while every frame arrives on an express channel, because those channels make fewer than one request a cycle.
     - Arbitration order, enqueue in pick order
     - express ahead of an older host request; 90% pipeline load
   * - ``top_reset``
     - Reset alone with idle lines and ports that accept nothing, a read and a write in the first cycle after reset ends, register reset values (``PORT_CTRL`` of port 8 included), byte strobes, accesses with the two low address bits set, writes to read-only registers, ``SLVERR`` outside the map, ``IRQ_STATUS`` write-one-to-clear, then reset in mid-traffic followed by the same checks, clean traffic with counters from zero, and high words of other counters read after one counter's low word.
     - Reset alone, in mid-traffic, access in the first cycle after reset
     - receive and transmit lines cut mid-frame; both host streams cut mid-frame
   * - ``top_reset_one_cycle``
     - After initialization ``rst_n`` is held low for 1, 2 and 6 cycles in turn while every port receives a 1,500-byte frame, and every port then sends frames whose start characters come 121, 199 and 472 cycles after ``rst_n`` rises, the last of 1,500 bytes so that it ends after initialization. ``STATUS.INIT_DONE`` must read 0 after the last of them has started, so every one starts before initialization ends. The model is given none of them, because receive ignores the line until the first start after initialization. Each width runs once with a bad FCS on every frame and once with a good FCS. A broadcast frame from every port then follows, and every counter of every port must equal the model's (``RX_FCS_ERR`` 0, ``RX_FRAMES`` 1), with no frame of the case forwarded.
     - Reset of any width, frames started during initialization
     - reset of 1, 2 and 6 cycles; frames across the fall of ``rst_n``, during and across the end of initialization
   * - ``top_random_init``
     - The mixed traffic of the smoke test, at a larger count, from a second random initial state, on the Verilator build.
     - Random initial state
     - as ``top_smoke``
   * - ``top_min_regression``
     - Mixed unicast, multicast, VLAN, host trap and inject, receive errors and a line-rate burst on the minimum build (4 ports, 1,024 stream entries, 256 meters, history 2, 16 gate entries).
     - Minimum build
     - every unit carries traffic
   * - ``top_max_regression``
     - The same on the maximum build (8 ports, 8,192 stream entries, 4,096 meters, history 32, 256 gate entries).
     - Maximum build
     - every unit carries traffic
   * - ``top_verilator_smoke``
     - A short mixed run of the default build compiled by Verilator, which the coverage step uses; every other test runs under the team's simulator.
     - Second simulator cross-check
     - unicast; flood; multicast; host
   * - ``top_bank_admission``
     - Every port sends 750 two-cell frames in step with the others, so the banks stay tied and each frame starts in its channel's preferred bank. Frames that start in the first or the last bank go to ports 0, 1, 4 and 5 and the others to ports 2, 3, 6 and 7, all held with ``TX_ENABLE`` clear. The second four are released until their frames have left, which leaves 3,000 cells in bank 0, 1,500 in banks 1 and 3 and none in bank 2. Meanwhile 920 frames of 60 cells (15 a bank) start toward every port and fill the banks evenly, so bank 0 reaches its limit of 15,360 cells with the pool at 55,440 of 61,440. The model predicts 824 admitted and 96 refused. No port may count ``DROP_NO_BUFFER``, ``DROP_ADMISSION`` must equal the model at every port, and every admitted frame must leave whole and in order once the ports are released. A headroom of 65,476 then leaves a bank limit of 15 cells and a pool limit of 60, so a 61-cell frame is refused and a 60-cell frame is admitted only when every count has returned to zero. Under both simulators the counters equalled the model's 824 and 96 and no frame counted in ``DROP_NO_BUFFER`` (``make test-top_bank_admission``). Without the bank limit the same traffic leaves 32 frames without a cell.
     - Bank limit at the reset headroom; no frame without a cell
     - refusal by a bank with the pool below its limit; refusals in pick order; counts back to zero; the limits met with equality
   * - ``top_reset_multicast``
     - Ports 4 to 7 hold their queues with ``TX_ENABLE`` clear while every port sends 1,924-byte frames (60 cells, 15 a bank) to a sending and a held port, and every fourth frame to two held ports, so copies wait with one or no copy read. Reset falls with frames on every receive line and on the sending ports' transmit lines. After initialization every port sends 144 frames at line rate, each to the next two ports, then each preemptable channel and the host send one. Every frame is checked against the model, and the buffer's checkers (every cell leaves its free list once and comes back once) must not fire. After reset each bank hands out its cells in index order before any freed cell (buffer unit document, section Free list), so the 1,161 frames, which take 17,415 cells of every bank of 16,384, pass every never-used cell of each bank with frames of every express channel to spare. The spares that each channel holds from reset are used only by a frame of that channel, which is why the preemptable channels and the host send last.
     - Review case R5: a reset under multicast followed by traffic through every cell
     - read counts cleared under queued copies; every cell of every bank written and read again by a multicast frame
   * - ``top_reassembly_drops``
     - MAC merge on every port's receive side. In each round a port receives a start fragment of 64 bytes left open, a 71-byte express frame whose terminate is in lane 3, and a start fragment in lane 0 of the next cycle that drops the open frame and is sent whole, so the port's requests come at c + 5, c + 6 and c + 15. Rounds of a second kind add another open fragment before the last start fragment (c + 5, c + 6, c + 17 and c + 26), and rounds of a third kind send twice an open fragment and a start fragment sent whole with no express frame, so the preemptable channel's requests come 8, 12, 9 and 12 cycles apart. Every port runs 24 rounds of each kind back to back in step with the others, then eight phases of 24 rounds of random kinds from a random offset a port, while the host sends 60-byte frames ten cycles apart. Every frame is checked against the model, which takes each drop's request five cycles after the cycle of the delimiter that drops it, and ``MM_ASSEMBLY_ERR`` counts each drop. The bridge's checkers, the request queue's overflow assertion and the arrival rule among them, must not fire. The model's deepest channel queue must stay within three requests and its longest wait for a pick within 26 cycles. Under both simulators the model measured at most two requests in a queue and a longest wait of 15 cycles (``make test-top_reassembly_drops``).
     - Requests of reassembly drops at the closest spacings the arrival rule allows without a link fault, on every port at once
     - drop a cycle after an express frame; two drops a round; preemptable requests 8 cycles apart; host at full rate

MAC merge and egress scheduler
==============================

These tests drive the MAC merge sublayer and the egress scheduler of every network port through the 25GMII lines and the registers. Their expected values come from the egress part of the model (``dv/model/nt_model_egress.*``) and from an independent MAC merge link model in the harness (``dv/harness/mm_link.*``), both written from the interface reference.

.. list-table::
   :header-rows: 1

   * - Component
     - Role
   * - Link partner transmitter
     - Cuts a frame after chosen octets, or after random ones among every octet the standard allows (fragments of 60 frame bytes or more and a last one of 60 or more), into a start fragment (SMD-S of its frame count) and continuations (SMD-C with fragment counts), each closed by the mCRC, the last by the FCS, all from zlib ``crc32``. Express frames can be placed between the fragments. It plants one fault a frame: a wrong mCRC, a skipped fragment count, a missing start, another frame count or a wrong last FCS, and sends verify and respond mPackets.
   * - Link partner receiver
     - Decodes a port's transmit line by its delimiters once ``MM_CTRL.PREEMPT_ENABLE`` is written, checks the mCRC and FCS of every mPacket with zlib, the frame and fragment counts, the 8-byte boundaries, the smallest fragment of ``ADD_FRAG_SIZE`` and the last fragment of 64 bytes or more, reassembles preemptable frames for the scoreboard and the port's capture, answers verify when set to respond (optionally after ignoring some), and logs every mPacket with its start and end cycles.
   * - Loop
     - Drives a port's receive line with another port's transmit line one cycle later, so the bridge's own fragments are reassembled by the bridge.
   * - Egress model
     - Holds the MAC merge and scheduler registers, places every swap and every replacement after a time set by the rules of the interface reference, and answers the gate state, the hold request and the entry of any port at any cycle. It predicts ``MM_ASSEMBLY_OK`` and ``MM_FRAG_RX`` from the partner's frames, the error counters from the planted faults, ``MM_HOLD`` from the lists, and ``TX_OVERRUN`` from the gate states over the frames seen on the line.

Every frame leaving a port is matched against the model as before; a preemptable frame is compared once reassembled. A frame of a port with gates must lie, from 4 cycles before its start character to its last beat, in cycles where the model has its class's gate open. The common strict priority check runs on every port, gated and shaped ones included, and ``top_sched_priority`` adds its own check of classes whose gate stayed open.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Target or case
   * - ``top_mm_link``
     - MAC merge on every port with verification disabled: the partner sends frames cut into up to four fragments with express frames between them into every port, the bridge cuts long preemptable frames for express frames toward every port, and port 0's transmit is looped to port 1, which reassembles the bridge's own fragments and forwards them to port 2. ``PREEMPT_CLASSES`` selects classes 0 to 3. Counters 20 to 25 of every port are compared with the model.
     - Case 1: preemptable classes, fragments and reassembly between two bridge ports and from the link model, mCRC and FCS, counters
   * - ``top_mm_verify``
     - A port whose partner responds reaches ``SUCCEEDED`` and cuts frames, a port whose partner never answers stays ``VERIFYING`` and sends preemptable frames whole with the SFD, the bridge answers one valid verify and ignores one with a non-zero byte, a port without the sublayer enabled counts an SMD-V in ``RX_PREAMBLE`` and does not answer, and clearing ``PREEMPT_ENABLE`` returns the status to ``DISABLED``.
     - Case 1: verify with and without a responding partner
   * - ``top_mm_verify_timeout``
     - With ``MM_CTRL.FAST_TIMER`` (a verify time of 2 units of 1,024 cycles), a lost verify followed by a respond to the second, and a partner that never answers until ``FAILED`` after three verify mPackets, each 2 to 3 units after the one before. A respond after ``FAILED`` is ignored, frames of the failed port leave whole, and clearing and setting ``PREEMPT_ENABLE`` restarts verification. The millisecond timer itself is not run.
     - Case 1: lost verify, partner that never answers
   * - ``top_mm_verify_window``
     - With ``MM_CTRL.FAST_TIMER`` and a verify time of 2 units, the partner answers five ports at chosen cycles. On two ports the retry after the first verify is held back by 2,000-byte express frames from two other ports, which keep the line busy from before the earliest end of the timer to past the respond, and the respond ends 16 and 512 cycles after the latest end of the timer. On a third port the retry is held back by ``TX_ENABLE`` clear, ``VERIFYING`` is read 1,000 cycles after the latest end of the timer, and the respond ends 500 cycles later. Each of the three must reach ``SUCCEEDED`` with no verify mPacket sent ahead of the respond. A fourth port answers only the third verify, 32 cycles before the earliest end of its timer, and must reach ``SUCCEEDED`` after exactly three verify mPackets. The fifth port's respond ends 16 cycles after the latest end of the third timer, and the port must stay ``FAILED``. Every port that succeeded then cuts a 1,500-byte preemptable frame for an express frame. Under both simulators every port reached the status expected, and by the end of the test the three ports whose retry was held back had sent no verify mPacket after the first, also with ``TX_ENABLE`` set again (``make test-top_mm_verify_window``).
     - Protocol model cases: respond after a verify timeout, respond to the last attempt and after it
   * - ``top_mm_failed_express``
     - One port's partner never answers, so its verification ends ``FAILED``, and another port's partner answers. A 1,000-byte preemptable frame and a 64-byte express frame go to each port, the express frame's arrival moved 12 cycles later each time from before the preemptable frame's start to past its end. On the failed port every express frame enqueued while the preemptable frame is on the line must start 1 to 3 cycles after the preemptable frame's terminate, which is the gap of 9 to 15 bytes, and no SMD-S or SMD-C may be sent. On the other port the same express frames must start within 32 cycles of their enqueue (12 on an idle port plus the preemption delay of 20), and the preemptable frames must be cut. Under both simulators the 10 express frames enqueued during the preemptable frame on the failed port started 2 or 3 cycles after its terminate, after waits of up to 119 cycles, and on the other port 15 cycles after their enqueue, a preemption delay of 3 cycles (``make test-top_mm_failed_express``).
     - Protocol model case: an express frame after a failed verification waits for the whole preemptable frame
   * - ``top_mm_lost_frame``
     - With verification disabled, the partner sends preemptable frames into one port and loses mPackets on the line, so its frame counts skip the frames lost: a frame of one mPacket lost whole, a frame cut in two whose fragments are both lost while the express frame between them arrives, a frame whose last fragment is lost and which then stays open for 3,000 cycles of idle and an express frame before the next start fragment, and a frame whose last fragment is lost followed by the continuations of a frame whose start fragment is lost. ``RX_FRAMES``, ``RX_FCS_ERR`` and counters 20 to 23 are read after each step and compared with the model, which takes a frame lost whole as never sent, counts the accepted continuation of a frame dropped later in ``MM_FRAG_RX``, and counts ``MM_ASSEMBLY_ERR`` when the next start or continuation arrives. A good frame follows each loss and must arrive. Under both simulators ``MM_ASSEMBLY_ERR`` and ``MM_SMD_ERR`` stayed at 0 through the frames lost whole and the 3,000 cycles of the open frame, ``MM_ASSEMBLY_ERR`` moved to 1 at the next start fragment, and to 2 with ``MM_SMD_ERR`` at 1 at the continuations that followed the second open frame (``make test-top_mm_lost_frame``).
     - Protocol model cases: a frame lost whole, a last fragment lost
   * - ``top_mm_rx_errors``
     - A wrong mCRC (the frame ends with ``RX_FCS_ERR`` and its continuations count ``MM_SMD_ERR``), a skipped fragment count, a missing start, another frame count, a wrong last FCS, a start fragment of 40 bytes (under the smallest), a new start while a frame is open, an unknown delimiter and a link fault received while a frame is open, each with good frames after it that must arrive.
     - Case 1: mCRC, fragment-count and start errors, link fault in a preempted frame
   * - ``top_mm_tx_fault``
     - A link fault that begins while the bridge has cut a 2,000-byte preemptable frame for an express frame: the rest is not sent, the frame counts as ``TX_UNDERRUN``, remote fault is sent, and later frames pass.
     - Case 1: link fault in the middle of a preempted frame
   * - ``top_mm_preempt_delay``
     - Four egress ports at a time take a preemptable frame and a 64-byte express frame, the express frame's enqueue swept one cycle at a time from before the preemptable frame's start to past its end, for a 127-byte frame (never cut) and a 1,000-byte frame. The preemption delay is the express frame's start less its enqueue, less the same figure on an idle port. The worst delay must stay within 20 cycles and the worst latency from the last byte within 68 cycles, the idle-port bound of 48 plus the preemption delay. A second sweep places a 64-byte express frame between the two fragments of a 400-byte preemptable frame entering a port, at every boundary, with the egress port idle.
     - Case 2: preemption delay of 20 cycles, express latency of 48 cycles on an idle port and 68 behind a preemptable frame
   * - ``top_mm_min_fragment``
     - For ``ADD_FRAG_SIZE`` 0 to 3, express frames swept over 20 offsets around the cycle in which a 600-byte preemptable frame reaches its smallest fragment. At least one must wait within a cycle of that cycle (the preemptable frame's start lane moves it by half a cycle). No fragment may be shorter than the smallest one, and the delay may not exceed 20 cycles plus the extra fragment length in words.
     - Case 2 corner case at every ``ADD_FRAG_SIZE``
   * - ``top_sched_gates``
     - The first frame of a closed express class and of a closed preemptable class starts 11 cycles after its gate opens (7 to the permit, 4 to the line). Mixed traffic of every class and length through a list of four entries, a swap while a 2,000-byte frame is on the line, a class that never opens while other classes pass, a list of ``GCL_DEPTH`` entries and a refused list of ``GCL_DEPTH + 1``. Every express frame must lie in an open window of its class from its permit to its last beat, and every preemptable frame must start in one. Express frames can hold a preemptable frame past its close, so each close that falls on one is added to the model's ``CNT_TX_OVERRUN``.
     - Case 3: gate timing, guard bands, swaps, a swap mid-frame, gates that never open, one and ``GCL_DEPTH`` entries
   * - ``top_sched_r1``
     - A list with every gate open, then a new list closing class 3 for 5 us from its swap time, with a 1,500-byte class 3 frame enqueued about 200 ns before the swap, once with class 3 express and once preemptable with preemption active.
     - Review case R1
   * - ``top_sched_s3``
     - Class 2 on the preemptable MAC with preemption off, selected while its gate is open, behind a 2,000-byte express frame that runs past the close of class 2.
     - Review case S3
   * - ``top_sched_time_jump``
     - The time is set to 100 s, a list runs, then the time is set back by 37 s and forward by 37 s while frames of three classes flow. Frames must follow the old rhythm until the replacement and the new time after it, and the alternating class must keep passing.
     - Review case S2
   * - ``top_sched_cbs``
     - Class 5 shaped at 16 bits a cycle alone, then classes 5 and 6 at 16 and 6.4 bits a cycle together, each offered the whole line from its own port, class 1 filling the rest. ``CREDIT`` is read right after a frame of the class ends, at both ends of the window, and the bytes sent plus 24 a frame, times 8, plus the change of the credit must equal the idle slope times the window within 0.5%. The credit must not be positive once the queue is empty.
     - Case 3: credit-based shaping
   * - ``top_sched_priority``
     - Class 7 gated, class 5 shaped, classes 2 and 0 plain, all overloaded. Every frame lies in an open window, and no frame passes a waiting higher class (other than the shaped one) whose gate stayed open.
     - Case 3: strict priority with the shaper and the gates
   * - ``top_sched_hold``
     - A list whose first entry is Set-And-Hold-MAC and second Set-And-Release-MAC, with 1,500-byte preemptable frames and express frames. No preemptable fragment starts while the hold has been in effect for 40 cycles, fragments are ended by the hold, ``GATE_STATUS.HOLD`` and ``MM_STATUS.HOLD`` follow the list, and ``MM_HOLD`` matches the model.
     - Case 3: hold and release at the MAC merge transmitter
   * - ``top_sched_overrun``
     - A 1,500-byte preemptable frame that fits its window with 100 ns to spare is cut by express frames and runs past its class's close; ``TX_OVERRUN`` must count each close on a frame on the line.
     - Case 3: transmission overrun counter
   * - ``top_egress_reset``
     - Reset while a list runs, a preemptable frame is cut on one port and the partner has a frame open on another; register reads in the first cycle after reset; the partner's continuation after reset counts ``MM_SMD_ERR``; gates and preemption work again.
     - Case 3: reset in mid-traffic with an access in the first cycle after reset
   * - ``top_min_egress_regression``, ``top_max_egress_regression``
     - Fragments with express frames between them into one port, toward a port with a list of ``GCL_DEPTH`` entries, on the minimum and maximum builds.
     - Case 3: minimum and maximum builds
   * - ``top_line_rate_rtag``
     - Every port sends frames that carry an R-TAG to one other port at full line rate, and a null stream for each destination strips the R-TAG on its port. The egress ports hold their first frames with ``TX_ENABLE`` clear until the backlog covers the six octets each stripped frame saves, so every frame after a port's first is queued when the frame ahead ends. Phases of 64, 65, 127 and 1,500 bytes as received, untagged and again with a C-tag in VID 1 that every port pops, and a random mix of 64 to 2,000 bytes. No frame may be lost or underrun, every gap must lie within 9 to 15 bytes and the gaps must average 12 bytes. ``top_min_line_rate_rtag`` runs the same on the minimum build.
     - Line rate with R-TAG strip on every frame, with and without a tag pop
   * - ``top_sched_time_swap``
     - Two ports run lists of 10 us and 7 us cycles, and the first has an admin list pending 1.5 s ahead. The time is set by +37 s and -37 s and adjusted by -0.9 s and +0.9 s, each with 3,300 ns more so that the old rhythm is off the new one, while frames of three classes flow. Every frame must lie in the model's windows, class 1 must keep passing, and ``GATE_STATUS`` read five times after each replacement must show the model's gate states.
     - Review case S2 with an admin swap pending
   * - ``top_sched_permit``
     - On a 5 us list that closes class 2 for 1 us, a 200-byte class 2 frame is enqueued while its gate is open with room, and a 2,000-byte frame is still on the line when the class 2 frame no longer fits before the close, with three class 1 frames queued behind it on the same MAC. This is run twice with classes 1 and 2 on the preemptable MAC, preemption off and the long frame express (review case S3), and eight times with every class express and a class 0 long frame placed 6 cycles later each time, so that the class 2 frame is picked near the long frame's end and its permit fails before or after the pick. The first class 1 frame must start ahead of the class 2 frame and no later than 24 cycles after the later of the long frame's terminate and the first cycle in which the class 2 frame fails its permit, and the class 2 frame must start within 11 cycles of its class reopening.
     - Start permit: a held frame does not block the open classes of its MAC
   * - ``top_sched_gcl_readback``
     - ``GCL_DATA0`` and ``GCL_DATA1`` of every admin entry after initialization (all gates closed, interval 32), after a list is written, after writes of single bytes, after a ``GCL_DATA0`` write alone, while a swap is pending and after a write refused then, and after the swap. A second list that rewrites three of its four entries and the interval of the fourth by two bytes then runs, and ``GATE_STATUS`` and every frame must follow the model's list.
     - Admin list read-back before and after a swap
   * - ``top_sched_gate_frame_end``
     - One port sends class 0 frames of 64 to 160 bytes at line rate to a port whose list closes class 7 for 100 ns and opens it for 120 ns, and another port sends a class 7 frame every ten of them, so gate changes fall in the cycle in which the MAC takes a frame's last beat. Every frame must lie in the model's windows, and the test fails when no frame's last beat, taken two cycles before its terminate leaves the line, falls in a cycle of a gate change.
     - ``cover_gate_change_at_frame_end``
   * - ``top_link_fault_discard``
     - Six ports send twenty 128-byte frames at line rate to one port with its MAC merge sublayer off, and local fault is received on that port for 600 cycles while it sends one of them. Then, in three rounds of random traffic of 60 to 129 bytes from two of the ports, a fault of 3,000 cycles begins with about 60 frames queued. At the fault begin the model discards every queued frame except the frame on the line and the one frame its MAC may hold picked, and frames enqueued during the fault are discarded at once. The frame held may leave after the fault or be discarded. No frame may start between the first remote fault sent and the end of the fault, every frame sent must be one the model expects, and ``DROP_LINK`` and ``TX_FRAMES`` must equal the model's. Traffic to the port stops 400 cycles before each fault ends, so no enqueue meets the end of a fault.
     - Frames at the head of the queues are discarded during a link fault, with at most one frame of the MAC held
   * - ``top_guard_band_permit``
     - One port runs a list of 1,300 ns whose entry 0 opens classes 5 and 2 for 300 ns. A tagged class 5 frame that leaves tagged is enqueued while the gate is closed, with a 60-byte class 2 frame after it, on an idle line, for 17 lengths from 850 to 920 bytes as stored. Every cycle of up to three openings is tested as a pick against the eligibility rule ``S(L) <= G - t`` of the guard band, and the openings stop once both frames are sent. The class 5 frame must start by the opening + 11 cycles of the first opening at which it is eligible and at no opening before, and the class 2 frame must start by the first opening + 11 cycles when the class 5 frame is not eligible there, or after it when it is. A frame never eligible is released by clearing ``GATE_ENABLE``. Every frame of the port must start with its permit at its offer.
     - Guard band against the start permit: a frame is sent in its window or not picked there
   * - ``top_guard_band_preempt``
     - The same port with MAC merge on and classes 0 to 3 preemptable and open in both entries. First, 1,000 to 1,500-byte class 1 frames from two ports hold the line without a hold while an 848-byte class 7 express frame waits for a 300 ns window, in four rounds. Then, at ``ADD_FRAG_SIZE`` 0 and 3, express heads at the largest length that the rule with the wait ``P`` admits in the window, and 6 and 16 bytes longer, wait in their closed gate while one 1,000-byte preemptable frame starts at offsets from 133 cycles before the opening to 30 after it, so that the express pick meets the preemptable frame just after its start, at its last boundary that leaves a 60-byte fragment, and after its end. The model places the preemptable MAC's hold from the line's mPackets and accepts either rule in the two cycles either side of each end of the hold, and in no other cycle. A head must start in the first window in which it is surely eligible, within the wait its pick allows, and a head eligible in no window must stay queued while the gates run. Every preemptable cut must be followed by an express frame, so that no express frame goes back, and every frame of the port must start with its permit. Each ``ADD_FRAG_SIZE`` must show a head sent and a head refused while the preemptable MAC holds the line, a load cut at its smallest first fragment, one cut at its last boundary and a head that waited for a load too short to cut.
     - Guard band of an express frame under preemptable load: the longest wait behind the preemptable MAC is part of the express pick
   * - ``top_desc_count``
     - With ``TX_ENABLE`` clear on one port and every threshold at reset, the other ports send it 2,100 frames of 60 to 200 bytes. The buffer model follows the descriptors, so it admits exactly the port's 2,048 and refuses 52, and ``DROP_ADMISSION`` of every ingress port must equal the model's. ``TX_ENABLE`` is then set and exactly 2,048 frames must leave, and a second fill after the drain must give the same figures. The test runs in either build.
     - Admission uses every descriptor of a port

Frame sources
=============

``dv/tests/cases/top/gen_frames.py`` writes ``ptp.pcap`` (PTP Sync, Delay_Req, Follow_Up and Pdelay_Req over Ethernet, IPv4 and IPv6, one tagged), ``link_local.pcap`` (STP and LLDP) and ``vlan.pcap`` (S-tagged, priority-tagged and eCPRI frames) with scapy. The pcap files are committed beside it and are rewritten by running it in a Python environment with scapy 2.8. The other frames come from the C++ generator in ``frame_builder.cpp``: IPv4 UDP frames of an exact length that carry a frame number in their payload, and raw frames of any length for runts. PTP frames for the transparent clock come from ``ptp_frames.cpp`` (see One-step transparent clock).

Per-stream features
===================

The model's per-stream stages (``dv/model/nt_model_stream.h`` and the two files beside it) follow the stream identification, stream filter and gate, flow meter, and frame replication and elimination references, and are called from the decision of each frame in pick order. A frame that is not bypassed is looked up under its one key type, checked by its filter and its gate at the PTP time of its terminate cycle, marked by its meter at its pick cycle, and passed through its individual and sequence recovery functions and its generator. The stream table places keys by the exact insert rules (both buckets, the kick path with its start slots and 64 victims, the stash), and a delete from a bucket moves the lowest stash entry of that bucket into the freed slot, so the index of every add and the first refused add are predicted exactly. The model also gives the number of victims an add searched, which sets the add's time bound. Meter levels are kept in exact integers of 2^-24 byte. The learn of a frame is decided behind the filter and gate and written into the model's table eight slots after its pick.

Table commands are applied when the test sees them answered, so the tests send no frame of an entry while a command changes that entry. Where the reference leaves a time to the engine, the model takes the bounds the reference gives and, where they allow more than one outcome, reads the design's answer and checks it against the rule:

.. list-table::
   :header-rows: 1

   * - Topic
     - Reading in the model
   * - Gate swap and restart times
     - A swap time is the base time when the base is at least 600 cycles plus 1,024 ns after the command's answer. Otherwise the test reads the time back from ``TBL_GATE`` and the model accepts it only when it is a cycle start of the base time inside the window the reference allows.
   * - Gates after a time change
     - A running list is placed at a time P between the change plus ``PLACE_LEAD`` and 6,400 cycles later. The model keeps the admin state until the earliest P and the list from the latest, and reports a frame between them as undecidable unless the admin state and the list agree there. The swap time read back must be a cycle start of the list's base time and the last one at or before some P inside that window, which narrows the window.
   * - Recovery reset timeout
     - A timeout is certain once the period has surely ended (the last passed frame plus the period) and then either 1,024 maintenance slots, plus one for each command of tables 7 and 8, have passed or the bound of the reference under load has (10,554 cycles with eight ports and 2,076 with four, plus 10 or 2 for each such command). A frame of the function between the earliest end of the period and that point is reported by the model as undecidable, so the tests keep frames out of it.
   * - Latent error detection
     - The balance is predicted exactly and compared through the recovery table. The error flag, ``FRER_LATENT`` and ``IRQ_STATUS`` bit 9 are checked by the test after waiting more than one test period plus one scan.
   * - Meter reads
     - A meter read is compared on its configuration. The levels are used by the rate test together with ``METER_READ_TIME``.
   * - Counter families
     - A row is read after the traffic has drained, so the snapshot holds every frame, except in ``top_stats`` and ``top_frer_family_copy``, which place each snapshot among the values the row took. A frame counts in the row of its individual function and, when it reaches its sequence function, in that row too.

Every test below runs on its own seed, checks every frame at every egress port against the model (R-TAG, remarked priority and DEI, split copies, drops), the 20 port counters of every port and the counter family rows it names, and fails on any frame that the model cannot decide.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Cases
   * - ``top_stream_id``
     - Null, source-MAC and IP identification chosen by ``ID_PORT_CFG`` and frame content: an IPv4 key with UDP ports, an IPv6 key without them, a frame on a port with ``IP_ENABLE`` that finds only a null entry for its address (no match), another DSCP and another UDP port (no match). R-TAG insert from a generator and a split to two more ports. Lookup, read of an entry, of a handle record and of an index past the stash, write outside the records, operation 5, an add with a handle not below the table size and with type 0, an add of a held key with stray bits (new handle in place), delete twice and lookup of a deleted key. Filter and generator counters, ``ID_TABLE_STATUS``.
     - identification types, table operations, filter and generator counters
   * - ``top_stream_table``
     - Random null-type keys added to the first refused add, every status and index checked against the model. From half the table on, every port sends at full rate to a stream already held whose frames get an R-TAG from the stream's own generator, so a frame that misses its entry while the engine moves keys leaves without its R-TAG and fails; every eighth add is followed by a delete. At least 90% of the entries must be held at the first refused add, the stash must be full, and ``IRQ_STATUS`` bit 11 set.
     - insert and delete under full traffic, stash full; R3
   * - ``top_min_stream_table``
     - The same on the minimum build.
     - R3
   * - ``top_stream_filter``
     - ``MAX_SDU`` at 199, 200 and 201 bytes, the blocked-due-to-oversize state set by an oversize frame, holding later frames and cleared by software, a closed gate with ``CLOSE_ON_INVALID`` that stays closed until software clears the state, ``NO_MATCH_DROP`` on one port and not on another, a filter write with a meter number out of range, no learn from a frame the gate dropped, and the filter counters.
     - filters, SDU, blocked state, unmatched frames, filter counters
   * - ``top_stream_gate``
     - A list swapped in at its base time from the admin state, its changes, a change to an entry with IPV 7 while class 0 frames hold the port (the IPV frame must pass them), a swap that cuts an open entry short with 1,500-byte frames whose last bytes fall on either side of it (mid-frame swap), a swap five nanoseconds after an entry starts, a base time long past, a refused list with an 81 ns entry (status 3, ``ERROR``, ``IRQ_STATUS`` bit 6, the running list goes on), and time sets of +37 s and -37 s while the list runs. At every change two frames of one stream end one cycle apart on either side of it, and each frame's outcome and class are checked against the model.
     - gate lists, swap, base time in the past, IPV class, change and swap timing, refused list; S2; S5
   * - ``top_stream_gate_all``
     - All 256 gates switch together every 82 ns (32 cycles), half of them opening while the other half close, and every port sends frames of 32 of the gates at full rate, so that frames end in the cycle before and the cycle of many changes. The test counts the frames within one cycle of a change on each side and fails with fewer than 20 of each.
     - R4
   * - ``top_meter``
     - Random configurations of meters (rates from 25 Mb/s to 25 Gb/s, bursts of 64 to 6,000 bytes, color-blind and color-aware with ``DEI_YELLOW`` and ``YELLOW_PCP``, coupling, drop-on-yellow, mark-all-frames-red) under random traffic with random priority and DEI. Every egress port sends a C-tag and remarks yellow frames with DEI set, so each frame's color is compared with the model bit for bit. Two ports hit one coupled meter in consecutive cycles, in both orders, with the committed burst one byte short of, equal to and above what both frames need. A meter with mark-all-frames-red and a committed burst of 64 bytes then meets three 200-byte frames, the first red by its levels and the others by the sticky state. Meter and filter counters, ``METER_INFO``, a meter write outside the build.
     - colors bit for bit, coupling on consecutive cycles, remarking, meter counters
   * - ``top_meter_rate``
     - CIR and EIR of 100 Mb/s, 1, 10 and 25 Gb/s on eight meters at once, each offered more than its rate (the 25 Gb/s meters by two ports), yellow with coupling clear. The realized rate over 400,000 cycles is the green or yellow bytes from the meter counters plus the change of the level read through the meter table, over the difference of the two ``METER_READ_TIME`` values, and must be within 0.5%.
     - realized rates; R10
   * - ``top_frer``
     - A talker stream numbered by a generator and split to two ports with an R-TAG, looped back by the testbench into two other ports with independent random loss on each path (never both copies of a number), eliminated by vector recovery and stripped toward the listener, which must hear every number once and in order. The generator is set to 65,530 so the numbers wrap with one number lost on both paths, and a pause past the reset period resets the function. The number lost on both paths is 0, so the function never sees 0 right after 65,535. Copies of one number on two ports whose first has a bad FCS, or is red at a meter that was never written, with the good copy forwarded. Vector recovery at history 2 and at the build's history and match recovery with old, duplicate, rogue and tagless frames, take-no-sequence, individual recovery, and latent error detection raising ``FRER_LATENT`` and ``IRQ_STATUS`` bit 9 on one path and staying quiet after a clear with both paths. Recovery and generator counters.
     - generation, R-TAG, splitting, two-path elimination, wrap, recovery algorithms, latent errors; S1
   * - ``top_frer_wrap``
     - A vector function of history 4 with a reset period of 10 ticks of 100 cycles on one path receives 65,532, 65,533, 65,535, 0, 2 and 5 to 8, so it sees 0 right after 65,535 and counts 65,534, 1, 3 and 4 as lost as they leave the history, after the wrap. A pause past the period resets it. Two paths then cross the wrap, each losing other numbers, with 65,535 and 2 lost on both, and a match function receives 65,534, 65,535 twice, 0 twice, 1, 65,535 and 2. The listener must hear each number once, in order on one path, and the passed, out-of-order, lost and resets counters of the vector function must equal counts worked out from the algorithm as well as the model's.
     - wrap at 65,535 with a loss and a reset timeout on one function; elimination across the wrap; match across the wrap
   * - ``top_frer_back_to_back``
     - Three ports send frames of one stream whose terminates fall one to five cycles apart, so that the model picks them exactly that far apart, to a vector function of history 4, a vector function of the build's history with take-no-sequence, a match function, and an individual vector function ahead of a match sequence function. Each group of two or three frames is chosen so that a frame decided on the state from before the frame ahead of it would get another outcome or other counts: a duplicate of the first number after ``TakeAny`` and of a number just passed, three copies of one number, a skipped number and then its duplicate, two steps of ``history - 1`` (the second rogue on the old state), a tagless frame between a number and its duplicate, and, for the match function, the number before the last one passed. Every function is written again before each distance. Each frame's outcome is checked against the one the recovery rules give and against the model, and after each distance the states of the functions are read back and their counter rows compared. The test fails when two frames of a group are not picked exactly the planned distance apart. The picks are the model's, because the pipeline's picks are not visible at the ports. Under both simulators 23 pairs were picked at each distance, 25 frames passed and 15 were discarded at each, all as the rules give, and every state and row equalled the model's (``make test-top_frer_back_to_back``).
     - frames of one recovery function picked one to five cycles apart (protocol model case for one to three)
   * - ``top_frer_match_history``
     - Three streams from one port, one to a sequence function and one to an individual function on the match algorithm and one to a sequence function on the vector algorithm, all written with latent error paths 2 and history 8, 26 and 30 in turn. After each write the test sends one frame with an R-TAG to each (the ``TakeAny`` pass), then the next number twice, and reads both states of every function after each step, then their counter rows. ``TBL_DATA4`` of a match function must read 0 in both states.
     - history of the match algorithm after ``TakeAny``
   * - ``top_stream_reset``
     - Reset in mid-traffic with every per-stream stage in use, reads and writes of the per-stream regions from the first cycle after reset, counter families reading zero during initialization, every table back to its initial state, then clean traffic with the counters from zero.
     - reset in mid-traffic, access in the first cycle after reset, counter families
   * - ``top_min_stream``, ``top_max_stream``
     - Identification, filters with an SDU limit, a running gate list with IPV, meters, generators with R-TAG insert and a recovery function at the build's history length, on the minimum and maximum builds.
     - every per-stream unit carries traffic
   * - ``top_stream_verilator``
     - The reduced regression on the default build compiled by Verilator.
     - Verilator cross-check
   * - ``top_frer_family_copy``
     - Every port and the host send minimum frames back to back to a station behind themselves, so nearly every cycle picks a frame, and every frame passes a filter with a meter, a generator and a recovery function of its own source (take-no-sequence, tagless). All 512 recovery functions run latent error detection with a latent reset period of one tick of one cycle, so every scan visit of a sequence state makes a latent reset. ``FAMILY_SELECT`` writes of the four families in turn must be answered within 340 cycles of being taken (45 in the four-port build), and every snapshot must be a state the row held at or after the one before, with counter 7 not falling. The longest answers measured were 13, 10, 12 and 13 cycles for the filter, meter, recovery and generator families.
     - family copy bound under full load
   * - ``top_frer_individual_counters``
     - Two paths, one identified by destination and one by source, each with an individual function (vector with take-no-sequence, and match) in front of one sequence function, first with repeats, gaps and tagless frames on each path, then both paths at full rate with minimum frames carrying one numbered stream with some numbers lost on each. The three rows and the individual and sequence states are compared with the model, in which a frame counts in the row of each function that decides it.
     - counters of individual recovery functions
   * - ``top_stream_command_bounds``
     - Every port and the host at full rate with minimum frames, all identified, while stream table deletes and adds of random keys run on a table 87% full. Each command is timed by the table done interrupt from the first maintenance slot at or after its write, which the model's picks give, and must answer within 9 cycles, or 32 v + 176 cycles for an add that searched v victims. Eight recovery functions with a period of five ticks of 600 cycles each see a numbered frame, its repeat 1,000 cycles later (a duplicate, no reset yet) and the number again once the period and the reset bound have passed, which must pass on ``TakeAny``; the resets counters must read one. With 89.9% of the cycles picking a frame, 355 plain commands answered within 7 cycles of their slot and 99 kick searches within 282 cycles (23 victims), at most 31% of their bound, and no command waited more than 9 cycles for its slot.
     - table command and reset timeout bounds under full load
   * - ``top_min_stream_stash``
     - The minimum build's table filled with random keys until the stash holds eight entries, thinned to 85% by deletes, then three times its size of deletes, each followed by adds back to 85%, while port 0 sends frames of held keys that must leave with the R-TAG of their handle. Every index is predicted, no add may be refused below 90% fill, and stash entries must be moved back to buckets. At 85% alone no random key reaches the stash, so the fill goes further first. In the run measured the fill reached 1,004 keys with 8 in the stash, the deletes to 870 keys moved 7 of them back, the churn of 3,072 deletes refused no add, and the stash ended empty after 8 moves while 3,653 frames of held keys were identified.
     - stash drain; R3
   * - ``top_stream_gate_time_change``
     - All 256 gates run two-entry lists of 1 ms from one base time, half of them closed in admin state and open at the start of their cycle, the other half the reverse. The time is set 37 s forward and then 37 s back, 20 us into a cycle, so the second base lies ahead of the new time. Frames of every eighth gate end in the admin interval before the earliest placement and again after the latest, and every gate's swap time is read back with ``RESYNC`` clear after the bound.
     - stream gates after a time change; S2

The five per-stream bound tests (``top_frer_family_copy``, ``top_frer_individual_counters``, ``top_stream_command_bounds``, ``top_min_stream_stash`` and ``top_stream_gate_time_change``) also pass under Verilator, run on the builds of ``make coverage`` with ``make test TESTS=... SIM=verilator COVERAGE=1 TEST_BUILD=build/coverage``, in 47,526, 27,673, 111,338, 211,816 and 89,694 cycles. The figures stated above for the family copies, the table commands and the stash churn came out the same under both simulators.

.. list-table:: Review cases
   :header-rows: 1

   * - Case
     - Test
   * - R3
     - ``top_stream_table``, ``top_min_stream_table``, ``top_min_stream_stash``
   * - R4
     - ``top_stream_gate_all``, and ``top_stream_gate`` for the refused short list
   * - R10
     - ``top_meter_rate``
   * - S1
     - ``top_frer``
   * - S2
     - ``top_stream_gate``, ``top_stream_gate_time_change``
   * - S5
     - ``top_stream_gate``

Port counters 16 to 19 are checked at the end of every test above: ``DROP_FILTER`` and ``DROP_GATE`` are reached in ``top_stream_filter`` and ``top_stream_gate``, ``DROP_METER`` in ``top_meter`` and ``top_frer``, and ``DROP_FRER`` in ``top_frer``. Every family is read in ``top_stream_reset``: filters in every test, meters in ``top_meter`` and ``top_meter_rate``, recovery functions and generators in ``top_frer``.

Express latency with busy banks
===============================

``top_express_busy_banks`` builds design review case E1. Ports 0 to 6 send 1,156-byte frames to ports 1 to 7, which are idle, and port 7 then sends a 64-byte frame to port 0, also idle. The long frames end either one cycle apart on the receive lines (staggered) or all in one cycle (aligned), so that the pipeline picks them one a cycle in both cases and the express frame waits behind all of them in the aligned case. The express frame's terminate is swept over the 16 cycles after the first long frame's terminate, which is every offset of the 16-cycle rotation in which a sending reader visits the four banks. Every trial starts from an empty buffer, and the sweep is run for each of the four first banks of the express frame relative to the long frames' first bank, so 128 trials in all.

The first banks are placed by the buffer's rule: the bank with the most free cells in units of 64, with ties going to the channel's preferred bank, which starts at the port number modulo the bank count and advances with every frame. A long frame takes 36 cells, 9 in every bank, so the banks stay even. At a long frame's choice the buffer holds only the first cells of the trial (about 16,350 free cells a bank, inside one unit), and at the express frame's choice it holds the seven long frames, leaving 16,287 free cells a bank, 31 from the edge of its unit. Every choice is therefore a tie, decided by the preferred bank. The test sends warm-up frames to port 0 until all seven long channels prefer one bank and the express channel the bank wanted, counts every frame each port sends, and reports its first-bank prediction in each error.

Each trial checks three bounds: the express frame starts on ``gmii_txd`` at most 48 cycles after its last byte (Latency), it starts at most 13 cycles after its enqueue (the bank read wait of 1 and egress of 12 in the latency budget, for a port idle for 16 cycles), and so does every long frame, because each is an express frame on a port idle that long. The enqueue cycle is the model's. The model checks every frame, and the counters are compared at the end. The test prints the latency of every trial as a table of offset against relative bank, the worst latency, the worst enqueue-to-start time of the express and the long frames, and how much later than one cycle apart the long frames started.

Buffer occupancy
================

``top_bank_admission`` gives the model a buffer model (``dv/model/nt_model_buffer.*``), written from the buffer admission section of the interface reference and the first-bank rule of the buffer unit document. It follows every bank's free cells, the class, port, pool and bank counts and the copies held a port, and the model then admits each copy by the full rule in pick order. Where the references leave a choice open, the model reads them as below.

.. list-table::
   :header-rows: 1

   * - Topic
     - Reading in the model
   * - Free count of a bank
     - The bank's cells less two spares a channel less the cells of every frame received and not yet freed. Frames that end in one cycle see the counts of that cycle's start, which holds when every refill of the spares is done before the next frame's choice.
   * - Preferred bank
     - ``(channel / 2 + frames of the channel since reset) mod NUM_BANKS``, counting every frame that makes a request. No test that uses the buffer model sends runts.
   * - First bank outside the tie
     - When the preferred bank is not among the banks tied for the most free cells, the rule leaves the choice open. The model takes the first tied bank after the preferred one and counts the choice, and ``top_bank_admission`` fails on any such choice.
   * - Frees
     - A copy frees its cells when the scoreboard matches it, later than the bridge's reads. Only the other ports' two-cell frames leave while long frames are admitted, and they hold no cell of bank 0 and bring no other count near its limit, so no decision depends on the cycle of a free.
   * - Descriptors
     - A copy needs fewer than 2,048 copies queued at its port. The test keeps under 900 a port.

The test checks the model against its own plan as well: every two-cell frame in its preferred bank, bank counts of 3,000, 1,500, 0 and 1,500 after the release, and exactly 96 refusals.

Statistics
==========

Every test ends by comparing all 28 modelled counters of every port with the model, but a counter that stays at zero in a test is not checked by it. The table below names, for each counter, the tests in which the model predicts it to move and the test compares it. It was drawn up by reading the tests and the model, not from coverage. Two tests were added for the gaps.

``top_stats`` runs four streams into the upper ports (metered with an SDU limit of 1,000 bytes, gated shut, numbered by a generator, and recovered by a vector function from R-TAGs with repeats, gaps and swaps) while the upper ports send plain frames back with runts, FCS errors and frames to their own stations. While the traffic runs it reads port counters (low word, then high word) and family rows through ``FAMILY_SELECT``. A harness hook records every value each counter and each watched row takes in the model, and after the run each read must equal one of them, at or after the value of the previous read of that counter. A read that mixes two updates, or a snapshot that holds a frame in some of its counters only, fails. The test fails when fewer than 20 port reads or 5 snapshots fall between a counter's first and last value, and when a watched counter or row never moves. It then checks latent error resets (see below) and that counters 28 to 31 of every port read zero in both words.

``top_no_buffer`` clears ``HEADROOM_CELLS``, sets ``POOL_CELLS`` to the whole buffer and holds ports 0 to 3 with ``TX_ENABLE`` clear. Every port sends 1,924-byte frames (60 cells, 15 a bank) to them until 1,088 frames are held, then port 7 sends five more. The buffer unit's spare cells (two a bank for each of the 17 channels) leave port 7's channel 32 cells a bank, so two of the five fit and three find no cell. The test marks those three, the model counts them in ``RX_FRAMES``, ``RX_BYTES`` and ``DROP_NO_BUFFER``, and the receive and drop counters of every port are compared. The held frames are never sent, so the transmit counters are not compared; a reset then clears the buffer and clean traffic ends the test with the usual checks.

.. list-table:: Port counters
   :header-rows: 1

   * - n
     - Counter
     - Tests that move it and compare it with the model
   * - 0, 1
     - ``RX_FRAMES``, ``RX_BYTES``
     - every test; ``top_stats`` while moving
   * - 2
     - ``RX_FCS_ERR``
     - ``top_rx_errors``, ``top_stats``
   * - 3
     - ``RX_RUNT``
     - ``top_rx_errors``, ``top_runt_storm``, ``top_host``, ``top_stats``
   * - 4
     - ``RX_OVERSIZE``
     - ``top_rx_errors``, ``top_host``
   * - 5
     - ``RX_CODE_ERR``
     - ``top_rx_errors``, ``top_runt_storm``
   * - 6
     - ``RX_PREAMBLE``
     - ``top_rx_errors``, ``top_runt_storm``, ``top_mm_verify``
   * - 7, 8
     - ``TX_FRAMES``, ``TX_BYTES``
     - every test; ``top_stats`` while moving
   * - 9
     - ``TX_UNDERRUN``
     - ``top_mm_tx_fault``, where the test moves the frame cut at the fault from ``TX_FRAMES`` to ``TX_UNDERRUN`` in the model
   * - 10
     - ``DROP_VLAN``
     - ``top_vlan``
   * - 11
     - ``DROP_NO_BUFFER``
     - ``top_no_buffer``
   * - 12
     - ``DROP_ADMISSION``
     - ``top_forwarding``, ``top_bank_admission``
   * - 13
     - ``DROP_NO_DEST``
     - ``top_vlan``, ``top_host``, ``top_stats``
   * - 14
     - ``DROP_LINK``
     - ``top_link_fault``, ``top_mm_tx_fault``
   * - 15
     - ``HOST_TRAP``
     - ``top_host``
   * - 16
     - ``DROP_FILTER``
     - ``top_stream_filter``, ``top_stats``
   * - 17
     - ``DROP_GATE``
     - ``top_stream_filter``, ``top_stream_gate``, ``top_stats``
   * - 18
     - ``DROP_METER``
     - ``top_meter``, ``top_frer``, ``top_stats``
   * - 19
     - ``DROP_FRER``
     - ``top_frer``, ``top_stats``
   * - 20
     - ``MM_ASSEMBLY_ERR``
     - ``top_mm_rx_errors``, ``top_reassembly_drops``
   * - 21
     - ``MM_SMD_ERR``
     - ``top_mm_rx_errors``, ``top_egress_reset``
   * - 22, 23
     - ``MM_ASSEMBLY_OK``, ``MM_FRAG_RX``
     - ``top_mm_link``
   * - 24
     - ``MM_FRAG_TX``
     - ``top_mm_link``, predicted from the fragments the link partner decodes
   * - 25
     - ``MM_HOLD``
     - ``top_sched_hold``
   * - 26
     - ``TX_OVERRUN``
     - ``top_sched_overrun``, predicted from the frames on the line against the model's gate states
   * - 27
     - ``TC_NO_UPDATE``
     - the transparent clock tests; compared at zero in every other test
   * - 28 to 31
     - reserved
     - ``top_stats`` (read as zero)

.. list-table:: Counter families
   :header-rows: 1

   * - Family
     - Counters
     - Tests that move them and compare them with the model
   * - 0, stream filters
     - 0 to 5
     - ``top_stream_filter`` (0, 1, 2, 3, 5), ``top_meter`` (4), ``top_stats`` (0 to 5 while moving)
   * - 1, flow meters
     - 0 to 7
     - ``top_meter``, ``top_meter_rate``, ``top_stats`` (0 to 7 while moving)
   * - 2, recovery functions
     - 0, 1, 2, 4
     - ``top_frer``, ``top_stats`` (while moving)
   * - 2, recovery functions
     - 3, 5
     - ``top_frer``
   * - 2, recovery functions
     - 6 (resets)
     - ``top_frer``
   * - 2, recovery functions
     - 7 (latent error resets)
     - ``top_stats``, against the rule and not the model
   * - 3, sequence generation
     - 0
     - ``top_stream_id``, ``top_frer``, ``top_stats`` (while moving)

Counters 6 and 7 of the filter family and 1 to 7 of the generator family are compared at zero wherever a row is read. The model does not follow scan visits, so it never counts latent error resets, and ``top_frer`` runs latent detection with a reset period of 0. ``top_stats`` therefore writes a latent-enabled function with a reset period of 30 ticks of 100 cycles and reads its row where the count is certain: each reset comes at the first scan visit at least the period after the one before, so between 2,901 and 4,024 cycles after it while no frame is picked. The row must show one reset 4,024 to 5,802 cycles after the write and two resets 8,048 to 8,703 cycles after it, and its other counters must match the model.

Formal proofs
=============

``make formal`` runs one SymbiYosys job a property group, on the module that holds the property, with the environment stated as assumptions in a wrapper under ``dv/formal``. Every property is an immediate assertion over the design's signals and the wrapper's registers, and every job proves it for all reachable states, with no bound. A job passes only on a proof, and a counterexample, an error, an undecided result or its time limit (``FORMAL_TIME_LIMIT``, 900 s) fails it. An induction job proves its property together with the strengthening assertions of its wrapper, which are properties of the design as well, and its depth is the length of the induction step. The times below are from one ``make -j1 formal`` run on a shared machine, which took 17 minutes for the whole target, and the times of the ``egress_*``, ``meter_update-forward`` and ``frer_recovery`` jobs from runs of ``make formal-JOB``, three at a time, on the same machine under a load of about 30. ``ingress_arb-ports8`` is the only job over 5 minutes, and ``egress_queue-desc8`` the next longest.

.. list-table::
   :header-rows: 1

   * - Job
     - Module
     - Properties
     - Assumptions
     - Engine
     - Time
   * - ``buf_arb-ports8``, ``buf_arb-ports4``
     - ``nt_buf_arb`` with 17 and 9 requesters
     - at most one grant a cycle, a grant only to a requester, a grant in every cycle with a request, and every request granted within ``N - 1`` cycles of waiting
     - reset in the first cycle; a request stays raised until its grant
     - ``abc pdr``
     - 7 s, 3 s
   * - ``buf_line-ports8``, ``buf_line-ports4``, ``buf_line-host8``, ``buf_line-host4``
     - ``nt_buf_line`` of a network line (two channels) and of the host line, with queues of 2 and 3 cells, and the cell writer's push rules in the wrapper
     - for bank 0: every cell written within 16 (eight ports) or 13 (four ports) cycles of its push (12 on the four-port host line), no cell refused for lack of room in its queue, a write in exactly the slots of the bank whenever its queue holds a cell, and the queue count kept
     - reset in the first cycle; the arrival rules of the buffer unit (one beat a cycle on the line, an idle cycle after an mPacket, eops of frames of 64 bytes or more 10 cycles apart, a preemptable frame cut only after seven beats of its fragment); free first banks, free room in the other banks, refusals for other causes and empty eop beats of aborted frames
     - ``abc pdr``
     - 52 s, 29 s, 4 s and 3 s
   * - ``ingress_arb-ports8``, ``ingress_arb-ports4``
     - ``nt_ingress_arb`` with 17 and 9 channels
     - the pick is one-hot, valid and present whenever a request is, carries the picked channel's request, and beats every other valid request by the rules of the interface reference (aged at an age of ``ARB_AGE_LIMIT``, then express, then age, then the lower channel), with age taken from the arbiter's cycle counter
     - reset in the first cycle; any requests and arrivals in every cycle
     - induction with ``smtbmc bitwuzla``, depth 2
     - 501 s, 54 s
   * - ``ingress_depth-ports8``, ``ingress_depth-ports4``
     - ``nt_fifo`` as the request queue, 3 and 2 entries
     - no write into a full queue
     - reset in the first cycle; writes that keep the spans of a preemptable channel (8, 18 and 28 cycles for two, three and four); the head taken at any time and no later than 26 and 16 cycles after it was made
     - ``abc pdr``
     - 24 s, 5 s
   * - ``buf_free-cells4``
     - ``nt_buf_free`` with four cells a bank, two channels and four ready entries
     - no cell handed out while a user holds it or while it is on its way back to the list, every cell handed out within the bank, and the free count and the cells outside the list adding up to the bank
     - reset in the first cycle; a free or a return names a cell that its user holds and gives it back once; a return stays offered with its cell until its grant
     - ``abc pdr``
     - 171 s
   * - ``frer_recovery-hist2``, ``frer_recovery-hist4``
     - ``nt_frer_recovery`` with histories of 2 and 4, sequence numbers of 3 and 4 bits, two functions and no latent error test
     - a sequence number of a watched function passes at most once from its pass until a pass at least a history length ahead of it, or a write of the function; a slot on the watched function starts from its stored state with every earlier decision written
     - reset in the first cycle; the default configuration of sequence recovery (vector algorithm, no reset timer); time held at zero; no slot until the table is cleared; any slots, functions, numbers and commit enables after that
     - induction with ``smtbmc bitwuzla``, depth 8
     - 15 s, 23 s
   * - ``meter_update-narrow``, ``meter_update-medium``
     - ``nt_meter_terms`` and ``nt_meter_mark`` with rates of 3 and 6 bits, bursts of 3 and 6 bits, 2 and 4 fraction bits, elapsed times of 4 and 6 bits and frame lengths of 5 and 7 bits
     - the new committed and excess levels within ``CBS`` and ``EBS``
     - the old levels within ``CBS`` and ``EBS``; every refill half over its whole width, which covers every rate and elapsed time; every frame length, coupling, colour mode and consume
     - ``abc pdr``, one step
     - 3 s, 26 s
   * - ``meter_update-forward``
     - ``nt_meter`` whole with 2 meters, bursts of 3 bits, 30 fraction bits, rates of 31 bits (up to 2 bytes a cycle), elapsed times of 4 bits, stamps of 6 bits and frame lengths of 5 bits
     - a frame, refresh or read position in the loop starts from the latest state and configuration of its meter, which is the RAM entry, or the state written in the cycle before when that write hits the same meter; both levels within ``CBS`` and ``EBS`` in the loop, in every RAM write and in every RAM entry once cleared
     - reset in the first cycle; the register bus idle; any frames, early indices, records, commands and maintenance slots in every cycle
     - induction with ``smtbmc bitwuzla``, depth 8
     - 54 s
   * - ``egress_queue-desc8``, ``egress_queue-desc4``
     - ``nt_egress_queue`` with 8 and 4 descriptors, 2 classes and two readers, the outputs of its free list cut
     - a marked frame, any one of the enqueues, is taken by the pop of its class that follows the pops of every frame of its class ahead of it, so a frame handed back keeps its place ahead of every later frame of its class; no other pop returns its mark; ``class_queued`` follows the count of enqueues and returns less pops; an index is freed only when held and only once its frame started or was discarded
     - reset in the first cycle; a read only of a ready class and never while a return waits; an enqueue only with ``alloc_ok``; ``pop_commit`` and ``pop_discard`` free; a reader holds at most two frames that have not started, takes a discard only while it holds none, takes a frame of a class only while the other reader holds none of that class, starts its oldest or hands back all of them, never both in one cycle, and starts a frame only when the descriptor of its last start can leave (``start_release_room``); the free list hands out only indices not held
     - induction with ``smtbmc bitwuzla``, depth 3
     - 347 s, 50 s
   * - ``egress_desc_free-desc8``, ``egress_desc_free-desc4``
     - ``nt_egress_desc_free`` with 8 and 4 descriptors
     - an index handed out is not held, the free count equals the descriptors less those held, and four free descriptors always give one (``desc_avail`` implies ``alloc_ok``)
     - reset in the first cycle; a free names an index that the queue holds; any requests
     - induction with ``smtbmc bitwuzla``, depth 3
     - 48 s, 7 s
   * - ``egress_read_count-cells4``
     - ``nt_egress_read_count`` with 4 cells a bank
     - a watched cell is freed exactly by the read that serves its last copy, with that read's response two cycles later, and at no other time
     - reset in the first cycle; no read before the clear ends; for the watched cell, fixed after reset, every read serves at least one copy, ``copies`` stays the same through the cell's use, the copies served never pass ``copies``, and the next use begins after the free; reads of the other cells free in every field
     - ``abc pdr``
     - 107 s

The arbiter's 8-bit cycle counter is cut to a free value in every cycle of the ``ingress_arb`` jobs. That covers every count it can reach, and the pick depends on nothing else held in the arbiter, so the proof covers one cycle of its logic for all inputs. Without the cut, ``abc pdr`` took 191 s on the four-port build and had not finished the eight-port build after 9 minutes. A planted fault (aging at an age above ``ARB_AGE_LIMIT`` in place of at it) fails ``ingress_arb-ports4``, and a round robin that passes over the requester after each winner fails ``buf_arb-ports8``. Both faults were applied to copies.

The ``buf_free``, ``frer_recovery``, ``meter_update`` and ``egress_*`` jobs take sizes and widths that are package constants in the design (``TOTAL_CELLS``, ``FRER_COUNT``, ``FRER_W``, ``SEQ_NUM_W``, ``HIST_LEN_W``, ``LEN_W``, ``DESC_PER_PORT``, ``DESC_W``, ``NUM_CLASSES``, ``CLASS_W`` and the meter widths). Each job edits its own copy of the package before reading it, and the design files are read unchanged. Four cells a bank keep every part of the free list in use: the never-used counter, the RAM FIFO, the read in flight and the four ready entries. The recovery property is checked by a watched function and number, both free after reset. The watched number is held from its pass until a pass of a number a history length or more ahead of it, or until a write of the function, and the first pass after a write may take any number. Those proofs hold in every reachable state, so they cover the wrap of the 3-bit and 4-bit sequence numbers. The meter jobs leave the refill halves free over their whole width, so every product of a rate and an elapsed time is among their values. At the design's widths (51-bit terms) induction with ``smtbmc bitwuzla`` did not decide the meter property in 10 minutes, and ``abc pdr`` met solver time-outs in its first minute and was stopped. ``meter_update-forward`` needs levels of at least 33 bits, because the table read answer takes bits 31 to 0 of a level and the bits above, so its fractions are 30 bits wide. Its rates and elapsed times stay narrow, which keeps the multipliers small.

The induction jobs rest on strengthening assertions in their wrappers. For the recovery jobs these state that the watched function's stored state holds ``TakeAny`` exactly while the wrapper's first-pass flag is set, that a held number is less than a history length behind the stored ``RecovSeqNum`` with its history bit set, that the function's configuration entry is the default, and that a slot on the function starts from its stored state (the forwarding of the four decisions still on their way to the RAM). For the meter job they bound every RAM entry once cleared. For the descriptor free list they state that every index is either held or in exactly one part of the list (the never-used range, the RAM FIFO, the RAM read in flight or a stash entry), that the write pointer leads the read pointer by the FIFO count, that the stash and the read in flight hold at most two indices together, and that the FIFO holds an index only while the stash or the read in flight holds one. For the queue job the wrapper keeps, beside the queue, the owner, class and place of every descriptor and the frames each reader holds: a held index is in its class, with a reader, waiting to leave after its start or being freed, and in only one of them; a class's head is at place 0 and its tail at its count less one; every link of a listed descriptor that is not its class's tail names the descriptor at the next place; the newest frame of a class that a reader holds links to its class's head, or is its class's tail with the tail kept live; a read in flight names its class's head; and the kept-aside link of an enqueue in the cycle of a read of a one-frame class is the head's link entry.

The queue and its free list are proved apart. The queue job cuts the free list's outputs and assumes that an index handed out is not held, which the ``egress_desc_free`` jobs prove on the condition that only held indices are freed, which the queue job proves in turn. An index handed out in a cycle depends only on frees in earlier cycles, and a free is a register, so each proof rests only on the other's property in earlier cycles and the two together cover the queue with its list. An earlier wrapper that carried each frame's class and place in its length, with no strengthening, ran 5 minutes under ``abc pdr`` without an answer at 4 and at 8 descriptors. ``abc pdr`` proved the free list with 4 descriptors in 17 s in one run and in 724 s in another under a heavier load, and ran 800 s without an answer with 8, so its jobs use induction instead.

Each of these jobs fails on a deliberate test bug applied to a copy of the design file: ``buf_free-cells4`` on a FIFO read pointer that stays on the last entry (a cell handed out twice, step 11) and on a never-used counter that runs one cell past the bank, ``frer_recovery-hist2`` on a decision that ignores the state written one cycle earlier, ``meter_update-narrow`` on a committed refill without its clamp at ``CBS``, ``meter_update-forward`` on a loop that takes the state read from the RAM in place of the state written one cycle earlier, ``egress_queue-desc4`` on a new head taken from the link read when it should be the kept-aside link and on a return that makes the newer of two frames of one class its head, ``egress_desc_free-desc4`` on a stash pop that moves the incoming index to the front in place of the second entry, and ``egress_read_count-cells4`` on a count update without its forwarding register. The recovery, meter forwarding, queue and free list bugs fail their jobs in the induction step. Run as bounded checks from reset on the same copies, the recovery bug breaks the slot's starting state at step 10, the meter bug the loop's starting state at step 14, the two queue bugs the head's place at steps 5 and 8, and the free list bug hands out a held index at step 7. The read count bug gives a counterexample at step 9 in the proof job itself.

In simulation, ``nt_buf_free_check`` asserts that no cell is handed out twice or freed while free (``cell_allocated_once``, ``cell_freed_once``), ``nt_frer_check`` asserts the decision rules that the recovery job proves over a history (``a_vector_once``, ``a_passed_is_seen``, ``a_back_to_back_once``) and that a slot starts from its function's latest state (``a_slot_on_latest``), ``nt_meter_check`` asserts the bucket bounds on every state written and every state in the loop (``committed_in_burst``, ``excess_in_burst``) and that the loop starts from its meter's latest state and configuration (``loop_state_is_latest``, ``loop_cfg_is_latest``), ``nt_egress_queue_check`` asserts the order of each class (``pop_in_enqueue_order``, and ``returned_last_popped`` for frames handed back), that no descriptor is freed while in its class (``released_out_of_class``), the free count (``free_count_exact``) and a descriptor whenever one is free (``free_gives_one``), and ``nt_egress_count_check`` asserts that a cell is freed exactly by the read that serves its last copy (``freed_by_last_copy``).

The ``buf_arb`` jobs cover the round robins of the free lists. The ``buf_line`` jobs prove the buffer's cell write bound and queue depth whole, for one bank of one line, which covers the others as the buffer unit document explains. A write bound one cycle shorter fails on both builds, as does a queue one cell shallower. The request queue depth follows from the pick properties of the ``ingress_arb`` jobs, the arrival rule of the ports and the count of the ingress unit document (section Request queue), which give a pick bound of 26 cycles (eight ports) and 16 cycles (four ports), and from the ``ingress_depth`` jobs, which take that bound and the spans of a preemptable channel as assumptions. The arrival rule and the count are argued by hand, not by a tool. A pick bound one cycle longer fails both ``ingress_depth`` jobs, applied to a copy of the job file. A proof of the queues and the arbiter together was tried before the arrival rule was known and did not finish (pdr ran 15 minutes on the four-port build without an answer), and it has been removed. ``nt_buf_check`` asserts the arrival rules of the ``buf_line`` jobs and ``nt_buf_line_check`` their properties in every simulation. Of the pick properties only the one-hot pick, the valid pick and the pick in every cycle with a request are asserted in simulation (``nt_classify_arb_check``), and ``nt_ingress_arrival_check`` asserts the arrival rule for three and four requests of a port, and the spans of each channel, in the top-level tests.

One-step transparent clock
==========================

The model keeps the elapsed count of the time section of the interface reference beside the time of day: it follows every change of the increment four cycles after the time does and ignores sets and adjustments. Each frame that leaves a network port carries, in the model's queue, its ingress elapsed stamp (32 bits of nanoseconds and 16 of fraction, with ``RX_TS_OFFSET`` of its ingress port) and the place of its PTP message after the editor's tag and R-TAG changes. The correction cannot be known before the frame starts, so the scoreboard finishes it when a frame arrives at the port's monitor: it takes the cycle of the start character that the monitor saw (of the start fragment for a preempted frame), adds ``TX_TS_OFFSET`` and applies the correction, trailer and checksum rules of the transparent clock reference to the expected bytes before comparing them. Every test that sends one-step event messages to a network port therefore checks their correction fields and checksums byte for byte. ``top_host`` is the only earlier test that forwards one (a Delay_Req over IPv4 without the trailing octets, flooded to every port from port 2).

The PTP frames come from the C++ builder in ``ptp_frames.cpp``: every message type with or without the two-step flag, over Ethernet, IPv4 and IPv6, with up to two tags, IPv4 options or an IPv6 hop-by-hop header, an organization extension TLV of any length (odd lengths give an odd ``messageLength``), the two trailing octets with a chosen value, and a zero or computed UDP checksum. Correction values are drawn from zero, small values, values whose low words carry into the upper ones, negative values, values with every word near ``0xFFFF`` and any 64-bit value.

Three checks are made on every frame the transparent clock tests see on the line, apart from the model. Every UDP datagram is summed with its pseudo header in the test itself, and the sum must be ``0xFFFF`` (a zero checksum passes over IPv4 and fails over IPv6). ``tshark -o udp.check_checksum:TRUE`` must report no bad or illegal checksum, and its fields ``ptp.v2.correction.ns`` and ``ptp.v2.correction.subns`` must equal the model's correction of the same frame in capture order. Each test also fails when fewer frames than it planned reach a case.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Cases
   * - ``top_tc``
     - Every message type, one- and two-step, over Ethernet, IPv4 and IPv6, untagged, C-tagged, S- and C-tagged and with two C-tags, with the trailing octets or without and with zero or computed IPv4 checksums, an R-TAG behind the tags of every third frame (not behind an S-tag and a C-tag), unicast and flooded. VID 1 leaves ports 0 and 2 tagged and VID 20 leaves ports 1 and 3 untagged, so tags are pushed, popped and rewritten on the way. Long frames of random classes from other ports queue ahead of a third of the PTP frames. ``TIME_INC_FRAC`` is trimmed before the traffic and changed twice during it (once to 3 ns a cycle), the time is set and adjusted by -700 us and +0.4 s while frames wait, and every port has random receive and transmit offsets from -3,000 to 3,000 ns, so some residences come out negative and wrap as the reference states. Event messages on UDP port 320 and one-step Syncs from the host, directed (left alone) and forwarded by the tables (corrected from the host stamp), complete it.
     - message types, encapsulations, tag layouts, edits, residence under load, rate trim, time changes, offsets
   * - ``top_tc_s4``
     - The review case exactly. The increment is set to 2.5 ns so that 2,000 ns is 800 cycles, the time is set so that the Sync's start character is received at 1,000,000 ns, four long frames from other ports queue ahead of it on its egress port, and the shortest of them is resized until the Sync starts exactly 800 cycles after it was received. An adjustment of -500 ns is made while it waits. The correction must grow by exactly 2,000 ns plus ``TX_TS_OFFSET`` less ``RX_TS_OFFSET``, while the time of day moved 1,500 ns, with offsets of zero, (37, -120) and (-250, 400).
     - S4
   * - ``top_tc_udp``
     - The four cases of review case R11 and IPv6 with the trailing octets, for Sync, Delay_Req, Pdelay_Req and Pdelay_Resp, eight rounds of each with random tags, correction values and trailers (``0x0000``, ``0xFFFF``, ``0xFFFE`` and ``0x0001`` in the first four rounds, odd message lengths in the last two), IPv4 options or an IPv6 hop-by-hop header on every Delay_Req and on the Syncs of every third round, random port offsets and a trimmed rate: 96 frames with the octets, 64 IPv4 frames without them (half with a zero checksum) and 32 IPv6 frames without them, which must count in ``TC_NO_UPDATE``.
     - R11
   * - ``top_tc_preempt``
     - MAC merge on the egress port with classes 0 to 3 preemptable. A one-step Sync of 512 bytes over IPv6 with the trailing octets, in class 1, is followed by a 64-byte express frame from another port whose arrival moves two cycles later each time over 48 frames, so the cut falls before, across and after the correction field. Three more Syncs arrive already cut into two fragments on their own ingress port (at 64, 72 and 128 bytes) and are cut again on the way out. The partner's receiver reassembles each one, and its correction and checksum are compared after reassembly. At least 24 of the first 48 must be cut, one of them ahead of the correction field and one inside it.
     - correction in a preempted frame
   * - ``top_tc_rtag``
     - One-step Syncs over Ethernet, IPv4 and IPv6 behind an S-tag, a C-tag and an R-TAG, sent to a port that pushes one more C-tag ahead of them, to one that does not, to one that pushes the C-tag and whose null stream strips the R-TAG, and to one that pushes the C-tag and whose null stream inserts an R-TAG. Apart from the model, the test counts the R-TAGs behind the VLAN tags of every frame on the line: none on the stripping port and one on every other port.
     - corrected field after a tag pushed ahead of an R-TAG, with an R-TAG strip and with an insert that rewrites the R-TAG
   * - ``top_tc_verilator``
     - ``top_tc_udp`` on the default build compiled by Verilator.
     - Verilator cross-check
   * - ``top_min_tc``
     - ``top_tc_udp`` on the minimum build, with four rounds in place of eight.
     - minimum build
   * - ``top_tc_cut_ptp``
     - One-step Syncs to UDP port 319 cut by the end of their frame, with a good FCS, forwarded to one network port with no tag change. Each encapsulation is cut at every end from P to P + 15 octets that makes a frame of 60 octets or more, at P + 16, P + 17, P + 25, P + 33 and P + 38, and sent whole: IPv4 with 16 and 20 octets of options, C-tagged IPv4 with 16 and 40, IPv6, and C-tagged IPv6 with a hop-by-hop header, each with a UDP length that claims the trailing octets and one that does not. PTP over Ethernet cannot end before P + 16 in a frame of 60 octets, so it is sent untagged at 60 octets and with two C-tags cut at 60. A frame that ends before P + 16 must leave unchanged, its UDP checksum included, and a longer one is corrected. Apart from the model, ``tshark`` reads the ethertype, VID, IP header length or IPv6 payload length and UDP checksum of every frame of the case and the correction field of every whole one, and must report every cut frame as malformed.
     - correction field not wholly inside the frame

Coverage
========

``make coverage`` runs every test that CI runs under Verilator (the top-level tests, section Build and test of the README) with line coverage (``--coverage-line``, which also places a point on every arm of a branch) and cover point coverage (``--coverage-user``), each test writing its own data file, merges the files and reports the lines and branches of the design (``rtl/``, without the bound checkers) in total and by unit. It fails when either total is below the requirement's 90%. Time limits are three times those of ``make test``, because the instrumented builds run slower.

The line figure is Verilator's own conversion of the merged points to lcov, in which a line is hit when every point that covers it is hit. The branch figure counts the arms that Verilator instruments: both arms of every if, the implicit else included, every arm of an else-if chain, every case item and both arms of a conditional operator. lcov sums both figures. Verilator's conversion is not used for branches, because it lists as branches every point of a line that holds more than one, so a statement block that shares a line with an arm counts as a branch, and a long arm counts again on every line of its body that holds another point.

A line or branch is counted once for its place in the source, and it is hit when any instance in any test hits it. Verilator keys each point by file, line, column, kind and arm, and also by the instance path and by the module name, which carries the parameter set (``nt_mac_rx`` and ``nt_mac_rx__Pz1``). ``dv/scripts/coverage_report`` removes these last two from the key before the files are merged, so the copies of one point in every build and instance add up to one count. Points of different places are never joined, so a branch that no copy takes stays missed. Without this step every copy of a point would count as a point of its own.

Code that has no gates in the netlist is left out through ``dv/coverage_exclusions.txt``, which names the file, the function and the reason. The report lists every exclusion and the number of lines and branches it removes, and it fails when a named function is not found or when any excluded point was hit. Three functions are excluded, all run only at elaboration to give a constant: the XOR matrix of the MAC's CRC (``build_matrix`` in ``nt_crc32``), the hash columns of the stream table (``crc_columns`` in ``nt_stream_id_pkg``) and the mask of present ports of buffer admission (``present_ports`` in ``nt_buf_admit``).

Verilator 5.052 never counts an arm whose first statement is a ``return``, as a small module with a case of returns in a function shows, so such an arm reads 0 in every test. Seven arms of the design are written so (``reduce_step`` in ``nt_gate_start``, ``charged`` in ``nt_sched_cbs`` and ``family_rows`` in ``nt_stats_family_regs``), and they are counted as missed.

The ``make coverage`` of a clean-clone ``.ci/run`` on this version reached 99.0% of the lines (6,715 of 6,786) and 97.9% of the branches (2,731 of 2,790) over the 83 top-level tests and hit all 60 cover points. By unit:

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``buf``
     - 100.0% (428 of 428)
     - 99.5% (185 of 186)
   * - ``chan``
     - 97.1% (297 of 306)
     - 88.9% (104 of 117)
   * - ``common``
     - 100.0% (42 of 42)
     - 100.0% (20 of 20)
   * - ``egress``
     - 99.3% (1,484 of 1,494)
     - 98.8% (670 of 678)
   * - ``filter``
     - 99.1% (672 of 678)
     - 98.0% (288 of 294)
   * - ``frer``
     - 99.5% (433 of 435)
     - 98.7% (155 of 157)
   * - ``host``
     - 87.0% (141 of 162)
     - 89.4% (59 of 66)
   * - ``mac``
     - 99.4% (876 of 881)
     - 98.9% (358 of 362)
   * - ``macro``
     - 100.0% (6 of 6)
     - 100.0% (4 of 4)
   * - ``meter``
     - 100.0% (260 of 260)
     - 98.9% (89 of 90)
   * - ``pipe``
     - 99.7% (608 of 610)
     - 99.5% (192 of 193)
   * - ``regs``
     - 97.9% (603 of 616)
     - 95.5% (294 of 308)
   * - ``streamid``
     - 99.5% (647 of 650)
     - 99.1% (231 of 233)
   * - ``tc``
     - 100.0% (129 of 129)
     - 100.0% (57 of 57)
   * - ``time``
     - 100.0% (57 of 57)
     - 100.0% (21 of 21)
   * - ``top``
     - 100.0% (32 of 32)
     - 100.0% (4 of 4)
   * - total
     - 99.0% (6,715 of 6,786)
     - 97.9% (2,731 of 2,790)

The untaken arms of that run, by file: ``nt_parser`` 13, ``nt_regs`` 11, ``nt_host_port`` 7, ``nt_gate_cmd``, ``nt_gate_start``, ``nt_mac_rx`` and ``nt_stats_family_regs`` 3 each, ``nt_gate_search``, ``nt_sched_cbs`` and ``nt_stream_id_engine`` 2 each, and one each in ``nt_buf_free``, ``nt_egress_reader``, ``nt_egress_rtag``, ``nt_fdb``, ``nt_frer``, ``nt_frer_recovery``, ``nt_gate_engine``, ``nt_meter``, ``nt_mm_rx`` and ``nt_sched_regs`` (``build/coverage/report/arms``, 59 in all). Unit tests add no data now that they run under the default simulator, so arms that only unit tests take are counted as missed. They were not listed one by one.

Before each test ran once, every test also ran under Verilator with coverage. That count, on the release before this one, with the present report and exclusions, is kept below, with the arms it left untaken, as the reference for what the unit tests add. It was made over the data of 98 tests, as ``make coverage TESTS="..."`` with these names gives it: the unit tests ``buffer``, ``buffer4``, ``buffer_stripe``, ``classify``, ``classify_min``, ``egress``, ``egress_4p``, ``egress_seed21``, ``egress_strip_4p``, ``fifo``, ``frer``, ``frer_min``, ``host``, ``ingress``, ``ingress_min``, ``mac_mm``, ``mac_port``, ``meter``, ``meter_max``, ``meter_min``, ``parser``, ``regs``, ``regs_p4``, ``remark``, ``remark_p4``, ``sched``, ``sched_gcl16``, ``sched_gcl256``, ``stats_family``, ``stats_family_p4``, ``stream_gate``, ``stream_gate_min``, ``stream_id``, ``stream_id_max``, ``stream_id_min``, ``tc_patch``, ``time_base`` and ``ts_offset``, and the top-level tests ``top_arbitration``, ``top_bank_admission``, ``top_egress_reset``, ``top_express_busy_banks``, ``top_forwarding``, ``top_frer``, ``top_frer_family_copy``, ``top_frer_individual_counters``, ``top_host``, ``top_latency``, ``top_line_rate``, ``top_line_rate_rtag``, ``top_link_fault``, ``top_meter``, ``top_meter_rate``, ``top_min_regression``, ``top_min_stream``, ``top_mm_link``, ``top_mm_min_fragment``, ``top_mm_preempt_delay``, ``top_mm_rx_errors``, ``top_mm_tx_fault``, ``top_mm_verify``, ``top_mm_verify_timeout``, ``top_no_buffer``, ``top_priority``, ``top_random_init``, ``top_reassembly_drops``, ``top_reset``, ``top_runt_storm``, ``top_rx_errors``, ``top_sched_cbs``, ``top_sched_gates``, ``top_sched_gcl_readback``, ``top_sched_hold``, ``top_sched_overrun``, ``top_sched_permit``, ``top_sched_priority``, ``top_sched_r1``, ``top_sched_s3``, ``top_sched_time_jump``, ``top_sched_time_swap``, ``top_stats``, ``top_stream_command_bounds``, ``top_stream_filter``, ``top_stream_gate``, ``top_stream_gate_all``, ``top_stream_gate_time_change``, ``top_stream_id``, ``top_stream_reset``, ``top_stream_table``, ``top_stream_verilator``, ``top_tc``, ``top_tc_preempt``, ``top_tc_rtag``, ``top_tc_s4``, ``top_tc_udp``, ``top_tc_verilator``, ``top_verilator_smoke`` and ``top_vlan``. The other 10 registered tests are not in it. A test can only add hits, so the figures are a lower bound of the whole target's.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``buf``
     - 100.0% (416 of 416)
     - 99.4% (176 of 177)
   * - ``chan``
     - 100.0% (306 of 306)
     - 100.0% (117 of 117)
   * - ``common``
     - 100.0% (42 of 42)
     - 100.0% (20 of 20)
   * - ``egress``
     - 99.5% (1,202 of 1,208)
     - 99.1% (556 of 561)
   * - ``filter``
     - 99.5% (644 of 647)
     - 98.6% (277 of 281)
   * - ``frer``
     - 100.0% (435 of 435)
     - 100.0% (155 of 155)
   * - ``host``
     - 99.4% (153 of 154)
     - 98.5% (64 of 65)
   * - ``mac``
     - 100.0% (851 of 851)
     - 100.0% (354 of 354)
   * - ``macro``
     - 100.0% (6 of 6)
     - 100.0% (4 of 4)
   * - ``meter``
     - 100.0% (260 of 260)
     - 100.0% (90 of 90)
   * - ``pipe``
     - 100.0% (608 of 608)
     - 100.0% (189 of 189)
   * - ``regs``
     - 99.3% (595 of 599)
     - 98.7% (298 of 302)
   * - ``streamid``
     - 100.0% (650 of 650)
     - 99.6% (232 of 233)
   * - ``tc``
     - 100.0% (116 of 116)
     - 100.0% (57 of 57)
   * - ``time``
     - 100.0% (50 of 50)
     - 100.0% (18 of 18)
   * - ``top``
     - 100.0% (16 of 16)
     - 100.0% (4 of 4)
   * - total
     - 99.8% (6,350 of 6,364)
     - 99.4% (2,611 of 2,627)

The 16 arms that this count leaves untaken are listed below.

.. list-table::
   :header-rows: 1

   * - Place
     - Arms
     - Reason
   * - ``nt_gate_start`` (``reduce_step``), ``nt_sched_cbs`` (``charged``), ``nt_stats_family_regs`` (``family_rows``)
     - 7
     - arms that begin with a ``return``, which Verilator does not count
   * - ``nt_gate_cmd``, ``nt_gate_engine``, ``nt_gate_search``, ``nt_regs``
     - 4
     - the default arm of a state machine whose every encoding is a named state
   * - ``nt_host_port``
     - 1
     - the default arm of the receive counter case, since the host port's receive path marks a frame only good, runt or oversize
   * - ``nt_buf_free``
     - 1
     - the return wait counter held at its largest value, which the grant of a return within ``RETURN_WAIT_BOUND`` cycles keeps it from reaching
   * - ``nt_sched_regs``
     - 1
     - a write of ``GATE_STATUS`` whose byte 1 strobe or ``ERROR`` bit is clear
   * - ``nt_gate_search``
     - 1
     - a search whose result falls exactly on a cycle start after the base, which no stream gate test has placed
   * - ``nt_stream_id_engine``
     - 1
     - the table engine's wait for a free read port after a hash, which a command started in a maintenance slot never meets

Cover points
------------

The cover points are counted cover properties in the bound cover modules (``rtl/check/nt_cover_*.sv``, bound by ``nt_cover_bind``). They sample the records and events that pass between units: the per-port counter events, the pipeline's picked request, the recovery family's events, the meter's result stage, the stream table's match, the MAC merge sublayer's cut and delimiter events, the gate states and swaps of the egress gate lists, and the scheduler's picks and shaper. Every instance of a point adds to one count. After the line and branch figures, ``make coverage`` runs ``dv/scripts/cover_points``, which merges the data files of every test with ``verilator_coverage``, lists every point declared in the cover modules with its count, and fails when a point was not hit, when no data file exists or when a line of the merged data cannot be read.

Covergroups are not used. Verilator runs them under ``--coverage-user``, but in a trial it reported the members it generates for a covergroup as unused under the ``-Wall`` of ``make lint``, and it ignores ``binsof``, so every bin is written as a point of its own.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Counts
     - Test expected to hit it
   * - ``cover_length_64``
     - a received frame of 64 bytes counted in ``RX_FRAMES``
     - ``top_line_rate``
   * - ``cover_length_65_127``
     - a received frame of 65 to 127 bytes
     - ``top_line_rate``
   * - ``cover_length_128_1518``
     - a received frame of 128 to 1,518 bytes
     - ``top_line_rate``
   * - ``cover_length_1519_2000``
     - a received frame of 1,519 to 2,000 bytes
     - ``top_line_rate``
   * - ``cover_length_runt``
     - an increment of ``RX_RUNT``
     - ``top_rx_errors``
   * - ``cover_length_oversize``
     - an increment of ``RX_OVERSIZE``
     - ``top_rx_errors``
   * - ``cover_tags_none``
     - an untagged request picked by the pipeline, no R-TAG
     - ``top_tc``
   * - ``cover_tags_none_rtag``
     - an untagged request with an R-TAG
     - ``top_tc``
   * - ``cover_tags_c``
     - a C-tagged request, no R-TAG
     - ``top_tc``
   * - ``cover_tags_c_rtag``
     - a C-tagged request with an R-TAG
     - ``top_tc``
   * - ``cover_tags_s``
     - a request with an S-tag alone, no R-TAG
     - ``top_vlan_stag``
   * - ``cover_tags_s_rtag``
     - a request with an S-tag alone and an R-TAG
     - ``top_vlan_stag``
   * - ``cover_tags_s_c``
     - an S- and C-tagged request, no R-TAG
     - ``top_tc``
   * - ``cover_tags_s_c_rtag``
     - an S- and C-tagged request with an R-TAG
     - ``top_tc_rtag``
   * - ``cover_tags_c_c``
     - a request with two C-tags, no R-TAG
     - ``top_tc``
   * - ``cover_tags_c_c_rtag``
     - a request with two C-tags and an R-TAG
     - ``top_tc``
   * - ``cover_stream_id_null``
     - a stream table hit on a null key
     - ``top_stream_id``
   * - ``cover_stream_id_source_mac``
     - a hit on a source MAC key
     - ``top_stream_id``
   * - ``cover_stream_id_ip``
     - a hit on an IP key
     - ``top_stream_id``
   * - ``cover_meter_blind_green``
     - a green frame of a color-blind meter
     - ``top_meter``
   * - ``cover_meter_blind_yellow``
     - a yellow frame of a color-blind meter
     - ``top_meter``
   * - ``cover_meter_blind_red``
     - a red frame of a color-blind meter
     - ``top_meter``
   * - ``cover_meter_aware_green``
     - a green frame of a color-aware meter
     - ``top_meter``
   * - ``cover_meter_aware_yellow``
     - a yellow frame of a color-aware meter
     - ``top_meter``
   * - ``cover_meter_aware_red``
     - a red frame of a color-aware meter
     - ``top_meter``
   * - ``cover_meter_coupling_yellow``
     - a yellow frame of a meter with the coupling flag
     - ``top_meter``
   * - ``cover_meter_drop_yellow``
     - a yellow frame of a meter with ``DROP_YELLOW``
     - ``top_meter``
   * - ``cover_meter_mark_all_red``
     - a red frame of a meter with ``MARK_RED_ENABLE``
     - ``top_meter``
   * - ``cover_meter_coupled_back_to_back``
     - one coupled meter hit in consecutive cycles by frames of two ports
     - ``top_meter``
   * - ``cover_recovery_passed``
     - recovery counter 0 (passed), either function
     - ``top_frer``
   * - ``cover_recovery_discarded``
     - recovery counter 1 (discarded)
     - ``top_frer``
   * - ``cover_recovery_out_of_order``
     - recovery counter 2 (out of order)
     - ``top_frer``
   * - ``cover_recovery_rogue``
     - recovery counter 3 (rogue)
     - ``top_frer``
   * - ``cover_recovery_lost``
     - recovery counter 4 (lost)
     - ``top_stats``
   * - ``cover_recovery_reset``
     - recovery counter 6 (reset timeout)
     - ``top_frer``
   * - ``cover_frer_wrap``
     - a frame with sequence number 0 right after 65,535 at one recovery function
     - ``top_frer_wrap``
   * - ``cover_frer_wrap_lost_reset``
     - a reset timeout after such a wrap and a lost count
     - ``top_frer_wrap``
   * - ``cover_mm_fragment_rx``
     - an increment of ``MM_FRAG_RX``
     - ``top_mm_preempt_delay``
   * - ``cover_mm_continuation_tx``
     - an increment of ``MM_FRAG_TX`` (a continuation fragment sent)
     - ``top_mm_preempt_delay``
   * - ``cover_mm_assembly_ok``
     - an increment of ``MM_ASSEMBLY_OK``
     - ``top_mm_preempt_delay``
   * - ``cover_mm_assembly_error``
     - an increment of ``MM_ASSEMBLY_ERR``
     - ``top_mm_rx_errors``
   * - ``cover_mm_smd_error``
     - an increment of ``MM_SMD_ERR``
     - ``top_mm_rx_errors``
   * - ``cover_mm_hold``
     - an increment of ``MM_HOLD``
     - ``top_sched_hold``
   * - ``cover_mm_cut_add_frag_0``
     - a preemptable frame cut with ``ADD_FRAG_SIZE`` 0
     - ``top_mm_preempt_delay``
   * - ``cover_mm_cut_add_frag_1``
     - a cut with ``ADD_FRAG_SIZE`` 1
     - ``top_mm_min_fragment``
   * - ``cover_mm_cut_add_frag_2``
     - a cut with ``ADD_FRAG_SIZE`` 2
     - ``top_mm_min_fragment``
   * - ``cover_mm_cut_add_frag_3``
     - a cut with ``ADD_FRAG_SIZE`` 3
     - ``top_mm_min_fragment``
   * - ``cover_mm_express_at_minimum``
     - an express frame that starts waiting in the cycle the preemptable fragment reaches its minimum length
     - ``top_mm_preempt_delay``, ``top_tc_preempt``
   * - ``cover_tc_ipv6_preempted``
     - a cut in a one-step PTP event message over IPv6
     - ``top_tc_preempt``
   * - ``cover_time_set``
     - a time set command
     - ``top_tc``
   * - ``cover_time_adjust``
     - a time adjustment
     - ``top_tc``
   * - ``cover_gate_change_at_frame_end``
     - a port's gate states change in the cycle its MAC takes a frame's last beat
     - ``top_sched_gate_frame_end``
   * - ``cover_gate_swap_mid_frame``
     - a port's gate list swaps while a frame is being sent
     - ``top_sched_gates``, ``top_sched_hold``
   * - ``cover_sched_strict_priority``
     - a pick while a lower class is ready
     - ``top_sched_priority``
   * - ``cover_sched_class_held``
     - a pick while a ready class is held by its gate or shaper
     - ``top_sched_gates``, ``top_sched_cbs``
   * - ``cover_sched_shaped_beat``
     - a beat of a class under the credit-based shaper
     - ``top_sched_cbs``
   * - ``cover_sched_shaper_wait``
     - a waiting class with an open gate held by its credit
     - ``top_sched_cbs``
   * - ``cover_sched_gate_closed``
     - a waiting class whose gate is closed
     - ``top_sched_gates``
   * - ``cover_sched_hold``
     - hold requested toward a MAC
     - ``top_sched_hold``
   * - ``cover_sched_release``
     - hold released
     - ``top_sched_hold``

The tests named are those whose traffic made the case in the runs below. The whole ``make coverage`` in CI hit all 60 points. They were counted on 22 top-level tests of the default build (``top_line_rate``, ``top_rx_errors``, ``top_vlan``, ``top_link_fault``, ``top_stats``, ``top_tc``, ``top_tc_rtag``, ``top_tc_preempt``, ``top_stream_id``, ``top_stream_gate_all``, ``top_stream_reset``, ``top_meter``, ``top_frer``, ``top_mm_preempt_delay``, ``top_mm_min_fragment``, ``top_mm_rx_errors`` and the ``top_sched_gates``, ``top_sched_cbs``, ``top_sched_priority``, ``top_sched_hold``, ``top_sched_r1`` and ``top_sched_s3`` tests) in two runs of ``make coverage TESTS=...``, every test passing, and ``dv/scripts/cover_points`` over the merged data found 55 of the 60 points hit. The five points left were then made by the three tests written for them, in one run of ``make coverage TESTS="top_vlan_stag top_frer_wrap top_sched_gate_frame_end"`` with every test passing: ``cover_tags_s`` and ``cover_tags_s_rtag`` 12 times each by ``top_vlan_stag``, ``cover_gate_change_at_frame_end`` 11 times by ``top_sched_gate_frame_end``, and ``cover_frer_wrap`` twice and ``cover_frer_wrap_lost_reset`` three times by ``top_frer_wrap``. ``top_vlan`` makes no S-tag point of its own, because its S-tagged frame carries a C-tag behind the S-tag and counts as ``cover_tags_s_c``, and ``top_frer`` makes no wrap, because the number it loses on both paths is 0. The unit tests bind none of the cover modules.

Running
=======

``make test`` runs every test, ``make test-top_line_rate`` runs one. The first test of a build compiles it into ``build/top/<simulator>/<build>/`` under a lock, and the other tests of that build reuse it. A test writes its captures into ``build/top_<name>/``. A binary can be run by hand with ``+test=NAME``, ``+seed=N``, ``+out=DIR`` and ``+cases=DIR``, plus Verilator's ``+verilator+seed+N`` and ``+verilator+rand+reset+2``.

Limits
======

The model applies the admission rule with the class, port, pool and bank counts taken as empty, so admission is checked only at the reset thresholds and at thresholds that decide a copy alone (a class that holds no cells, a class reserve, a port limit of two cells, a headroom that leaves the pool two cells). With every bank count empty the bank limits follow from the pool headroom check, because a frame that fits within ``65,536 - HEADROOM_CELLS`` holds at most ``BANK_CELLS - floor(HEADROOM_CELLS / NUM_BANKS)`` cells of one bank, so the model leaves them out. A copy enqueued toward a port in link fault is counted in ``DROP_LINK`` at once, which holds because the tests keep that port otherwise idle. The model does not know the slots of table commands, aging steps and flush steps, so it cannot predict a learn skipped after one of them; the tests keep learning away from table commands, and a learn that meets an aging step of its set while a short period runs would be reported falsely. Every count in the tests stays under 2^32, so the shared high-word latch is checked with a latch that holds zero. Admission drops of a port with ``TX_ENABLE`` clear are not driven by any test, and a change of the time increment only by the transparent clock tests.

The MAC merge and scheduler tests have limits of their own:

* The shaper rate is measured over windows of about 6,000 to 8,000 cycles, not the 400,000 of the shaper's accuracy statement, because the testbench runs at a few hundred cycles a second. The credit term keeps the measure exact over any window, and the read of ``CREDIT`` is placed where the class has no beat in flight, so only the cycle of the read itself is uncertain.
* ``MM_FRAG_TX`` is predicted from the continuation fragments that the partner's receiver decodes on the line, and ``TX_OVERRUN`` from the frames seen on the line against the model's gate states, taking each frame from 4 cycles before its start character to 4 cycles before its terminate.
* The preemption delay is the express frame's start less its enqueue, less the same figure on an idle port (12 cycles), which equals the interface reference's measure from the waiting cycle when the express path is fixed. The waiting cycle itself is not visible at the ports.
* The swap time is placed from the PTP time of the cycle after the management write completes. Every test keeps its base times at least 1 us away from the edge of that rule.
* A frame dropped in reassembly takes a pipeline slot in the design, and in the model only where the test names the drop (``top_reassembly_drops``). Elsewhere a pick right after one can be a cycle late in the model, and no check depends on the cycle of such a pick.
* A fragment that starts within 40 cycles after the hold takes effect is not reported, to allow for the fragment that was on the line and the latency of the hold.
* The verify timer is run only in its 1,024-cycle test unit (``MM_CTRL.FAST_TIMER``); the millisecond timer would take about nine minutes a verify.
* The common strict priority check excuses a pass of a gated class when the model closes its gate in any cycle between its enqueue and the lower frame's start plus its own duration, which is wider than the guard band, so a pass just before a close on a gated port is not reported.
* ``top_sched_time_swap`` was run only on the design that replaces the running list under a pending swap. Whether it fails on a design that keeps the old rhythm rests on the 3,300 ns it adds to every change and was not shown by a run.

The transparent clock tests have limits of their own:

* The egress start of a corrected frame is taken from the line, so the tests check the correction for the start that was seen, not the cycle of the start itself. The start is checked against the scheduling rules as for every other frame.
* No test makes a residence longer than the 2^32 ns wrap of the elapsed count or sends a message shorter than 44 octets with trailing octets (``tshark`` reports such a Sync as malformed). The model follows the reference in both. Only ``top_tc_cut_ptp`` sends frames that end before their trailing octets.
