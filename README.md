# Nocera-TSN

Nocera-TSN is an eight-port 25GbE time-sensitive bridge for 5G fronthaul, delivered as synthesizable SystemVerilog with a transaction-level C++ reference model and a C++ harness. It runs on one 390.625 MHz clock and stores every frame in a 2 MiB shared buffer before forwarding it.

```
 25GMII rx x8 ─> port MACs ─> ingress channels (parser, request queue) ─> classification pipeline
                     │                                                       │  verdict, admission
                     └──────> shared buffer (4 banks, cell writers, free lists) <──┘
                                   │ bank reads, frees, credits                │ enqueue
 25GMII tx x8 <─ port MACs <─ egress (queues, schedulers, readers, editors) <───┘
 host AXI4-Stream <──> host port (internal port 8)        AXI4-Lite ──> registers, statistics
```

## Features

- Eight 25GMII ports (64-bit data, 8-bit control), start in lane 0 or 4, preamble and FCS checks, runt, oversize and code-error handling, deficit idle count on transmit, link fault signalling, ingress and egress timestamps.
- The IEEE 802.3 clause 99 MAC merge sublayer on every port: verify and respond, preemption at the minimum fragment size with the mCRC, continuation fragments, hold and release, reassembly with frame and fragment count checks, and its counters.
- PTP time base of 48-bit seconds, 32-bit nanoseconds and a 32-bit fraction, with rate trim, set and atomic adjustment.
- A one-step transparent clock on every network port: residence time added to the correction field of Sync, Delay_Req, Pdelay_Req and Pdelay_Resp over Ethernet, IPv4 and IPv6, with the UDP checksum kept by the two octets after the message.
- Parsing of C- and S-tags, the R-TAG, IPv4 with options, IPv6 with extension headers, UDP, eCPRI and PTP.
- A classification pipeline that takes one frame a cycle with a fixed latency of 16 cycles and deterministic arbitration, a 4,096-entry VLAN table, and an 8,192-entry MAC table with learning behind the stream filter and gate verdict, aging, static and multicast entries.
- Null, source-MAC and IP stream identification in a two-way cuckoo table of four-entry buckets with a 16-entry stash, and software insert while traffic runs.
- 1,024 stream filters with maximum SDU and blocked-due-to-oversize state, and 256 stream gates with admin and oper gate control lists, internal priority values and the swap at a base time.
- Flow meters (MEF 10.3 two-rate three-color markers with coupling, drop-on-yellow and mark-all-frames-red), and priority and DEI remarking by color at egress.
- IEEE 802.1CB frame replication and elimination: sequence generation, R-TAG insert, rewrite and strip, splitting to several ports, vector and match recovery with individual recovery, reset timeouts and latent error detection.
- A 2 MiB shared buffer of 32-byte cells in per-bank chains, written in fixed bank slots of each receive line with a proved write bound, with per-bank free lists, multicast read counts, per-port, per-class, pool and per-bank admission limits so that no bank runs dry, and a bounded wait for returned cells.
- Eight traffic classes a port under strict priority, credit-based shaping and IEEE 802.1Qbv gate control lists with guard bands, a start permit at the MAC and hold and release; prefetching buffer readers, VLAN push, pop and rewrite.
- A host port on AXI4-Stream with a prefix header both ways and a transmit timestamp FIFO, an AXI4-Lite register file, 64-bit per-port, per-filter, per-meter and per-function counters in SRAM, and one interrupt.

doc/known_issues.rst lists every known weakness.

## Release 1.0

Release 1.0 holds every feature above in RTL, each with its unit tests and with top-level tests against the reference model, in the default build (eight ports), the minimum build (four ports) and the maximum build. The CI command of section Build and test checks the release on every run: lint and synthesis lint of the three builds, 48 unit tests under the default simulator and 83 top-level tests under Verilator with line, branch and cover point coverage, each test run once, 21 proof jobs of the invariants and the bounds, and 74 mutant rows. The same tests under the other simulator (`make regress`), synthesis (`make synth`), the layout of each unit (`make pnr`, `make pnr-eq`), the netlist checks (`make netlist-test`, `make netlist-xstart`), the protocol models (`make model`) and the equivalence proofs of surviving mutants (`make mutant-proofs`) run outside CI, because they take hours or need the layout flow, and their last figures are in the sections below.

Every target of the requirements is met in this version. `make pnr` lays out all 27 units and own-logic blocks against the port delay budget with no negative slack at either corner, no DRC violation and no unrouted net, and `make pnr-eq` proves every routed netlist equal to its RTL (section Layout). The synthesis estimate of the default build meets the clock at the slow corner (2,411 ps against 2,560 ps). doc/known_issues.rst lists the limits of the design and of its verification, each with its reason, among them the whole egress block's own layout, which has not routed clean and is not part of `make pnr`.

## Measured results

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Line rate, 64 to 2,000 bytes, all eight ports | no loss, no underrun, gaps of 12 bytes on average | no loss, no underrun; 1,777 gaps averaging 11.93 bytes, none outside 9 to 15 | `make test-top_line_rate` |
| Line rate, random mix | as above | no loss, no underrun; 1,111 gaps averaging 12.00 bytes | `make test-top_line_rate` |
| Line rate with the R-TAG stripped from every frame, all eight ports, 64, 65, 127 and 1,500 bytes, with and without a popped C-tag, and a random mix | no loss, no underrun, gaps of 12 bytes on average, none outside 9 to 15 | no loss, no underrun; 3,640 gaps averaging 11.97 bytes, none outside 9 to 15; four-port build 1,820 gaps averaging 11.97 bytes, none outside 9 to 15 | `make test-top_line_rate_rtag`, `make test-top_min_line_rate_rtag` |
| Express 64-byte latency, idle egress | at most 48 cycles from the last byte in | 34 cycles alone, 34 to 41 with eight frames ending in one cycle | `make test-top_latency` |
| Express 64-byte latency to an idle port, seven other egress ports starting long frames on one bank (design review E1) | at most 48 cycles from the last byte | worst 41 cycles over 128 trials, every frame 12 cycles from enqueue to start | `make test-top_express_busy_banks` |
| One-step correction fields, every event message over Ethernet, IPv4 and IPv6 with 0 to 2 tags, rate trim, time set and adjusted while frames wait | equal to the model, decoded by tshark | every corrected frame equal to the model byte for byte, every UDP checksum valid by tshark and by an independent sum, every correction read back by tshark | `make test-top_tc`, `make test-top_tc_udp`, `make test-top_tc_preempt` |
| Residence across a time adjustment (design review S4) | elapsed time, not time of day | Sync held 2,000 ns across a -500 ns adjustment gets 2,000 ns plus the port offsets | `make test-top_tc_s4` |
| Preemption delay of an express frame, `ADD_FRAG_SIZE` 0, unit test | at most 160 byte times (20 cycles) | 17 cycles at every offset against preemptable frames | `make test-mac_mm` |
| Preemption delay of an express frame, `ADD_FRAG_SIZE` 0, top level | at most 160 byte times (20 cycles) | worst 13 cycles over every offset against a 127-byte and a 1,000-byte preemptable frame | `make test-top_mm_preempt_delay` |
| Express 64-byte latency behind a preemptable frame on its egress port | at most 48 cycles plus the preemption delay of 160 byte times (68 cycles) from the last byte in | worst 49 cycles over every offset against a 127-byte and a 1,000-byte preemptable frame | `make test-top_mm_preempt_delay` |
| Express 64-byte latency with a preemptable frame cut around it on its ingress port, idle egress | at most 48 cycles from the last byte in | worst 34 cycles over every fragment boundary of a 400-byte frame | `make test-top_mm_preempt_delay` |
| Frames of an open class behind a frame held at its start permit, same MAC (design review S3 and D4) | start within 24 cycles of the later of the frame ahead's end and the held frame's permit failure | 2 to 9 cycles over two rounds behind express traffic and eight rounds with every class express; the held frame starts 11 cycles after its class reopens | `make test-top_sched_permit` |
| Maximum build line-rate burst | gaps of 9 to 15 bytes | 285 gaps, none outside 9 to 15 | `make test-top_max_regression` |
| Flow meter rates, unit test, 100 Mb/s, 1, 10 and 25 Gb/s, green and yellow | within 0.5% of CIR and EIR over 400,000 cycles | at most 0.00023% off | `make test-meter` |
| Stream table fill with random keys, default build | at least 90% of 4,096 entries | 3,993 held (97.5%) at the first refused add, 16 in the stash | `make test-top_stream_table` |
| Stream table fill with random keys, minimum build | at least 90% of 1,024 entries | 1,018 held (99.4%) at the first refused add, 16 in the stash | `make test-top_min_stream_table` |
| Meter rates over 400,000 cycles (green or yellow bytes plus the change of the bucket) | within 0.5% of CIR and EIR at 100 Mb/s, 1, 10 and 25 Gb/s | 100 Mb/s, 1 and 10 Gb/s within 0.0001%; 25 Gb/s CIR -0.070%, EIR -0.092% | `make test-top_meter_rate` |
| Stream table fill with random keys, unit test | at least 90% of the entries | 98.8% of 1,024, 96.8% of 4,096 and 96.5% of 8,192 at the first full answer | `make test-stream_id_min`, `make test-stream_id`, `make test-stream_id_max` |
| Stream gate change timing | within one cycle of the scheduled time, across a swap | every frame ending in the cycle before a change saw the old state and every frame ending in its cycle the new one (43 and 57 frames), with all 256 gates on 82 ns entries | `make test-top_stream_gate_all` |
| Egress lists after time sets of +37 s and -37 s and adjustments of +0.9 s and -0.9 s with an admin swap pending (design review S2) | every running list placed again on the new time | every frame of two gated ports inside the model's windows and every `GATE_STATUS` read equal to the model, 192 frames | `make test-top_sched_time_swap` |
| Egress gate change timing, transmitter idle | within one cycle of the scheduled time | the first waiting frame of a class that opens starts exactly 11 cycles after the open time; no frame started in a closed window, and no express frame ran in one | `make test-top_sched_gates` |
| Guard band against the start permit, 17 frame lengths across the edge of a 300 ns window | a frame is sent in its window or not picked there | every length sent by the opening + 11 cycles of its first eligible opening or never picked, no frame started without its permit | `make test-top_guard_band_permit` |
| Guard band of an express frame under preemptable load, `ADD_FRAG_SIZE` 0 and 3 | as above | no express frame returned and no start without its permit over 165 frames; longest wait behind the preemptable MAC 10 and 31 cycles against the 18 and 42 of the guard band | `make test-top_guard_band_preempt` |
| Credit-based shaper rate under overload | equal to the idle slope | 0.0000% off over 400,000 cycles in the unit test; 0.000% and -0.001% over about 8,000 cycles at the top level | `make test-sched`, `make test-top_sched_cbs` |
| Replicated stream across two paths with injected loss | no duplicate, no loss | every sequence number delivered once and in order, with the model's counters | `make test-top_frer` |
| Wait of a returned cell behind frees | a stated bound (12 cycles) | 11 cycles with frees at full rate | `make test-buffer` |
| Wait of a cell for its bank write slot, push to write | a stated bound (16 cycles, 12 in the four-port build) | proved for every line under the receive arrival rules; longest measured 16 and 12 cycles | `make formal`, `make test-buffer`, `make test-buffer4` |
| Long frames after short frames held by their first bank, all eight ports (design review R6) | no frame lost for lack of a cell | 824 of 920 long frames admitted and 96 refused by the bank limit as the model predicts, none counted in `DROP_NO_BUFFER` | `make test-top_bank_admission` |
| Reassembly drops right after express frames on every port, host at full rate | every request picked within the stated bound (26 cycles) | longest pick wait 15 cycles, at most two requests in a channel queue | `make test-top_reassembly_drops` |
| Clock at the slow corner, default build, layout estimate of synthesis aimed at 96% of the period | 2,560 ps (390.625 MHz) | 2,411 ps; the least listed path keeps 24.9 ps and every reset path to a port 231.2 ps or more (doc/known_issues.rst, Clock margin at the slow corner) | `make synth` |
| Line and branch coverage, from CI's own runs (the top-level tests, under Verilator) | at least 90% of the RTL's lines and of its branches | 99.0% of lines (6,715 of 6,786) and 97.9% of branches (2,731 of 2,790) over 83 tests, in the two-core run of section Build and test | `make coverage` |
| Cover points of the test plan | every point hit | 60 of 60 hit by CI's runs | `make coverage` |
| Invariants: every cell freed exactly once, frames of a class in order, a sequence number passed at most once within the recovery history, no bucket above its burst | proved at small sizes, each also asserted in every simulation | 21 proof jobs pass, every one unbounded (induction or property-directed reachability); assumptions and what is not proved in doc/known_issues.rst | `make formal` |
| Mutant table, 74 deliberate test bugs drawn by script | each killed, proved equivalent or waived, at most two waived | 71 killed, 1 proved equivalent, 2 waived | `make mutants` |

The synthesis figure is from this version, with the reset registered at the pin and for each unit and every equal register of the bridge kept apart so that those reset registers stay apart (2,303,246 cells and 476,557 registers). Synthesis buffers no net of many loads and leaves that to layout, and the estimate counts such buffers as built. Every unit and own-logic block meets the port delay budget of section Layout.

The line rate, latency, preemption delay and start permit rows and the maximum build's burst were measured under the default simulator on this version, by `top_line_rate`, `top_line_rate_rtag`, `top_min_line_rate_rtag`, `top_latency`, `top_express_busy_banks`, `top_mm_preempt_delay`, `top_sched_permit` and `top_max_regression`. The stream gate change timing and the two guard band rows were measured under Verilator on this version, the guard band under preemptable load at three seeds, and `top_stream_gate_all`, `top_guard_band_permit`, `top_guard_band_preempt`, `top_sched_gates` and `top_sched_time_swap` also passed under the default simulator with the same figures.

## Layout

The table gives the figures of `make pnr` (`make pnr-NAME` for one unit, by the names in syn/pnr/units.mk) and `make pnr-eq`. The default build has about 2.3 million cells, so it is laid out unit by unit. Every module that the bridge instantiates is laid out, alone or inside a unit that holds it, and the own logic of the three modules that instantiate units (the classification pipeline, the egress block and the bridge) is laid out with those units taken out. `make pnr` synthesizes each unit alone and has the OpenROAD flow scripts place and route it on the ASAP7 platform, timed at the slow (WC) and fast (BC) corners, from one configuration and one SDC (syn/pnr/config.mk with the unit table syn/pnr/units.mk and syn/pnr/bodies.mk, and syn/pnr/constraint.sdc). Each unit takes the smallest sizes its parameters allow, which are the least the bridge accepts, so that it runs in minutes on four cores: four ports, 1,024 streams, 256 meters, a recovery history of 2 and 16 gate list entries. The buffer also takes a pool of 4,096 cells (`POOL_CELLS` of `nt_buffer`, which the bridge leaves at 65,536), because its RAMs follow the pool and no other parameter reduces them. `make test-buffer4_pool` simulates that build. Arrays over 4,096 bits become tiles of the PDK's 128-by-64 register file macro (one read and one write a cycle). Synthesis turns each interface port of a unit top into flat ports named `bus.signal`, so no wrapper is needed. After the router every unit is repaired once more on its extracted wires (tools/pnr_route_repair.tcl), because the routed clock tree comes out 13 to 18 % faster at BC than the estimates that the repairs before the router work on, and outputs that met hold after global routing missed it once routed. The report script syn/pnr/report fails a unit with negative setup or hold slack at either corner, a DRC violation left by the router or found by a check of the final layout, or an unrouted net, and `make pnr-eq` proves each routed netlist equal to its RTL with the equivalence checker. Plain `make pnr` lays out one unit at a time, and `make -j N pnr` lays out N at once.

| Unit | Top and sizes | Cells | Macros | Setup slack WC / BC (ps) | Hold slack WC / BC (ps) | DRC | Unrouted | Equivalence | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| Time base | `nt_time_base` | 5,126 | 0 | 28.9 / 396.4 | 17.7 / 7.9 | 0 | 0 | equal | met |
| Port: MAC, MAC merge, transparent clock stages | `nt_port`, port 0 | 39,050 | 0 | 371.2 / 601.0 | 41.3 / 7.6 | 0 | 0 | equal | met |
| Host port | `nt_host_port` | 4,575 | 0 | 561.9 / 660.4 | 8.5 / 4.0 | 0 | 0 | equal | met |
| Ingress channels and parsers | `nt_ingress`, 4 ports | 134,909 | 0 | 1.9 / 587.4 | 42.4 / 10.5 | 0 | 0 | equal | met |
| Ingress arbiter | `nt_ingress_arb`, 4 ports | 17,805 | 0 | 52.4 / 378.4 | 74.3 / 36.6 | 0 | 0 | equal | met |
| Maintenance slot scheduler | `nt_maint_sched` | 6,304 | 0 | 326.3 / 547.9 | 52.0 / 12.7 | 0 | 0 | equal | met |
| Classification delay line | `nt_pipe_delay`, 456 bits, 3 stages | 5,111 | 0 | 857.5 / 960.7 | 33.3 / 4.7 | 0 | 0 | equal | met |
| Forwarding decision | `nt_fwd_decide`, 4 ports | 3,744 | 0 | 801.7 / 951.7 | 29.9 / 18.1 | 0 | 0 | equal | met |
| Classification pipeline, own logic | `nt_classify`, minimum build, units taken out | 15,818 | 0 | 148.4 / 452.5 | 0.0 / 0.0 | 0 | 0 | equal | met |
| VLAN table | `nt_vlan`, 4 ports | 17,928 | 32 | 148.7 / 524.8 | 42.2 / 8.0 | 0 | 0 | equal | met |
| MAC table | `nt_fdb` | 93,789 | 160 | 114.1 / 649.2 | 41.0 / 6.4 | 0 | 0 | equal | met |
| Stream identification | `nt_stream_id`, 4 ports, 1,024 streams | 136,239 | 61 | 224.3 / 705.1 | 38.5 / 8.3 | 0 | 0 | equal | met |
| Stream filters and gates | `nt_filter_gate`, 256 meters, 16 entries | 474,722 | 302 | 1.5 / 356.9 | 72.0 / 31.5 | 0 | 0 | equal | met |
| Meters | `nt_meter`, 256 meters | 25,915 | 8 | 355.4 / 743.5 | 31.9 / 5.2 | 0 | 0 | equal | met |
| FRER | `nt_frer`, history 2 | 53,236 | 36 | 65.1 / 571.5 | 44.6 / 35.1 | 0 | 0 | equal | met |
| Buffer | `nt_buffer`, 4 ports, pool of 4,096 cells | 318,611 | 192 | 4.0 / 326.4 | 71.6 / 32.2 | 0 | 0 | equal | met |
| Egress channel: reader, deferred counts, class tracker, editor, R-TAG stage | `nt_egress_channel`, preemptable channel of port 0 | 24,029 | 0 | 70.5 / 505.0 | 37.7 / 11.0 | 0 | 0 | equal | met |
| Egress destination: class queue, gate control list, transmission selection, shaper | `nt_egress_dest`, port 0, 16 entries, 2,048 descriptors | 187,399 | 112 | 1.9 / 221.9 | 44.2 / 9.5 | 0 | 0 | equal | met |
| Egress bank read arbiter | `nt_egress_bank_arb`, 9 readers | 2,212 | 0 | 240.0 / 506.7 | 50.7 / 6.2 | 0 | 0 | equal | met |
| Egress deferred count arbiter | `nt_egress_defer_arb`, 9 readers | 621 | 0 | 416.1 / 588.0 | 76.7 / 30.9 | 0 | 0 | equal | met |
| Egress remark registers | `nt_egress_remark_regs`, 4 ports | 2,147 | 0 | 809.9 / 956.1 | 35.3 / 11.1 | 0 | 0 | equal | met |
| Egress read counts | `nt_egress_read_count`, 32,768 cells a bank | 119,461 | 256 | 99.9 / 434.6 | 55.6 / 14.5 | 0 | 0 | equal | met |
| Scheduler registers | `nt_sched_regs`, 4 ports, 16 entries | 23,823 | 0 | 96.8 / 419.2 | 53.8 / 13.8 | 0 | 0 | equal | met |
| Egress block, own logic | `nt_egress`, 4 ports, 16 entries, units taken out | 8,643 | 0 | 495.8 / 625.5 | 0.0 / 0.0 | 0 | 0 | equal | met |
| Register file | `nt_regs`, minimum build | 37,620 | 0 | 377.1 / 597.2 | 42.4 / 4.3 | 0 | 0 | equal | met |
| Statistics | `nt_stats`, 4 ports, 256 meters | 172,705 | 179 | 13.4 / 372.7 | 63.0 / 31.1 | 0 | 0 | equal | met |
| Bridge, own logic | `nt_bridge`, minimum build, units taken out | 3,328 | 0 | 541.9 / 648.9 | 28.1 / 12.6 | 0 | 0 | equal | met |

The classification pipeline is laid out by its tables and functions (the VLAN table, the MAC table, stream identification, the stream filters and gates, the meters and FRER), its own stages (the ingress arbiter, the maintenance slot scheduler, the forwarding decision and the longest of its delay lines, three stages of the 456-bit frame record) and its own logic. The egress block is laid out by the preemptable channel of port 0 (`nt_egress_channel`, with its reader, deferred counts, class tracker, editor and R-TAG stage), the destination of port 0 (`nt_egress_dest`, with its class queue, gate control list, transmission selection and credit-based shaper), the bank read arbiter, the deferred count arbiter, the remark and scheduler registers, the read counts and its own logic. The other channels and destinations differ from the laid-out ones only by constants and are not laid out apart. The host's destination takes both of its channel links from one interface, which synthesis can't leave out as a black box, so its own logic is laid out inside the egress block's.

The own logic of a module that instantiates units (`PNR_BOXES_<unit>` in syn/pnr/bodies.mk) is synthesized with those units as black boxes, and syn/pnr/body_netlist then takes their instances out of the netlist. Each pin of a unit whose net meets a cell of the module becomes a port of the module, a unit's input an output and a unit's output an input, so the logic is timed against the same budget as every unit. The clock, constants and nets that join only units get no port. `make pnr-eq` puts the units back into the routed netlist as black boxes and proves it equal to the RTL with the same boxes. The classification pipeline's, the egress block's and the bridge's own logic have 9,067, 13,496 and 2,110 port bits for 3,508, 16,713 and 755 cells before layout, so the die is sized by its edge, at 1 to 3 % utilization, as for the ingress arbiter (13,393 ports for 5,251 cells). A hold slack of 0.0 ps is that of a wire from an input straight to an output, which the budget allows exactly (section Port delays).

The register file macros are placed by syn/pnr/macros.tcl, which the flow sources as its macro placement script, with the halo kept at 2 µm. The macros stand in columns spread evenly over the core, each with its pin edge facing west, and every column sits at the east end of its slot, so the open core west of a column is a routing channel that only that column's pins reach. The channel is sized from the 210 pins of the edge and the 48 nm pitch of M5, plus the halo on both sides (14.1 µm). The script takes a row fewer when the slots come out too short for the macros with both halos, and stops the run when the core can't hold the columns. The pin edge is kept 0.080 µm past a multiple of 0.144 µm, where no M5 track runs through the pins. Every pin edge also lies inside a pair of M5 supply stripes, where the macro cuts the stripes: the script moves it west into a pair, or where that leaves too narrow a channel, east into the first pair past the channel, because a column whose edge lay 0.07 µm east of a pair left the router about 2,200 violations at its pins. The meters' four columns need 35 % utilization for that, the destination 22 %, the read counts 24 %, the statistics 27 % and the buffer 34 %. With the flow's own macro placer, which packs the macros 2 µm apart with pin edges facing each other, the VLAN table ended with 1,929 and 3,068 router DRC violations, FRER with 3,731 and stream identification with 5,375 when it was stopped, every one within 1 µm of a macro, and a hand placement in back-to-back pairs with 10 µm channels gave 4,722 on the VLAN table. The first run of the columns, without the track offset, routed the VLAN table clean, but FRER still had 4,147 after the router's third pass, 6 to 25 times as many at the columns whose pins an M5 track crossed as at the others, so that run was stopped and the offset added. Stream identification at 30 % utilization had a global route 17,069 tracks over capacity and 3,439 router faults after the third pass, almost all at the macros' pins, and was stopped. At 20 % it routed clean before the clear of every tile, but at 20 % with the clear it ended with the global route 4,029 tracks over capacity and 234 router faults, 232 of them within 1 µm of a macro at its pin edge. At 15 % with the port delays of section Port delays the hold buffers on its inputs left the router with 9,708 violations after 40 minutes, and it routes clean at 12 % (syn/pnr/units.mk).

The statistics, the buffer, the stream filters and gates and FRER are repaired for hold with a margin of 30 ps (`PNR_HOLD_MARGIN_<unit>` in syn/pnr/units.mk), because after a repair to 0 ps their routed wires left a path from a macro's read data short of hold (FRER by 6.7 ps at BC, the statistics by 13.2 ps at WC).

Units with many macros take a skew bound for their clock tree (`PNR_TREE_SKEW`, tools/pnr_tree.tcl). Without it the tree builder spends skew on timing and placed the registers 250 to 400 ps behind the macros: the statistics' tree ran from 434 to 757 ps at WC, the buffer's from 401 to 768 ps, the class queue's from 407 to 813 ps, the read counts' from 481 to 903 ps and that of the stream filters and gates from 526 to 962 ps. The hold repair then padded every input to the latest register, which took setup from those inputs. With the bound the trees span 527.7 to 599.0 ps for the statistics, 539.1 to 608.3 ps for the buffer, 468.2 to 486.6 ps for the destination, 533.6 to 554.5 ps for the read counts and 614.0 to 691.9 ps for the stream filters and gates at WC. The statistics and the buffer repair setup with 70 ps in hand from the clock tree on (`PNR_SETUP_MARGIN`), because the routed tree reaches the input registers sooner than its estimate. The buffer takes a hold buffer limit of 50 % of its cells and the statistics one of 40 % (`PNR_HOLD_BUFFER_PERCENT`, syn/pnr/repair.tcl), and reaching it stops the run, where the flow's own limit of 20 % only warns.

The stream filters and gates have 225,500 cells and 302 macros before layout at the least sizes the bridge accepts, because the 1,024 filters and the 256 gates with their lists are package constants. The filter table's read leaves the unit as the meter index (`meter_early_index`, `meter_early_valid`) in cycle 8, the cycle in which the meter takes it as its RAM read address, so those outputs are placed on the west edge beside the table's macros (`PNR_EDGE_PINS_filter`, syn/pnr/pins.tcl), and the clock input at the middle of the south edge. Placed freely, the outputs stood on the far edge, about 600 µm of repeated wire after the read, and missed setup at WC by 97.9 ps with the tree's skew bound and by 303.6 ps without it. With the outputs held, the placer put the clock input in a corner, and the tree reached its registers 871 to 939 ps after the edge. Their port delays follow a neighbour 436 ps down the tree, and their outputs are repaired for hold once more at the end of the clock tree stage against a neighbour 100 ps later (`PNR_PORT_HOLD_MARGIN_filter`, syn/pnr/port_hold.tcl). The flow stages took 22 minutes on four cores.

Every row of the table above is from `make -j2 pnr` and then `make pnr-eq` on a clean checkout of this version, with four cores a unit (the default `PNR_CORES`), on a machine that ran `make synth` and the CI command beside it for part of the time (63.9 minutes for `make -j2 pnr` and 7.7 for `make pnr-eq`). The times below are those of the flow stages and of the check as `make` printed them, and the last column names what the reference leaves unknown (below), as the check printed it.

| Unit | Flow stages (s) | Equivalence check (s) | Unknown in the reference |
| --- | --- | --- | --- |
| Time base | 74 | 2 | none |
| Port: MAC, MAC merge, transparent clock stages | 121 | 21 | an `x` constant in `nt_port` |
| Host port | 66 | 1 | the fourth value of a three-state register in a `unique case` |
| Ingress channels and parsers | 375 | 24 | the undriven requests of channels 9 to 16 |
| Ingress arbiter | 148 | 4 | none |
| Maintenance slot scheduler | 67 | 2 | an `x` constant in `nt_maint_sched` |
| Classification delay line | 73 | 1 | none |
| Forwarding decision | 75 | 1 | none |
| Classification pipeline, own logic | 104 | 4 | none |
| VLAN table | 107 | 7 | none |
| MAC table | 613 | 16 | none |
| Stream identification | 699 | 53 | an `x` index in `nt_stream_id` and an `x` constant in `nt_stream_id` |
| Stream filters and gates | 1,324 | 97 | an `x` index in `nt_filter_gate` and an `x` constant in `nt_filter_gate` |
| Meters | 141 | 47 | none |
| FRER | 165 | 8 | none |
| Buffer | 840 | 61 | the outputs of lines 9 to 16 and of banks 2 and 3, and a bank queue read at its pointer's fourth value |
| Egress channel: reader, deferred counts, class tracker, editor, R-TAG stage | 68 | 7 | an `x` constant in `nt_egress_channel` |
| Egress destination: class queue, gate control list, transmission selection, shaper | 491 | 36 | an `x` constant in `nt_egress_dest` and an `x` index in `nt_egress_dest` |
| Egress bank read arbiter | 42 | 1 | none |
| Egress deferred count arbiter | 42 | 1 | none |
| Egress remark registers | 42 | 1 | none |
| Egress read counts | 238 | 7 | none |
| Scheduler registers | 69 | 6 | an `x` index in `nt_sched_regs` |
| Egress block, own logic | 61 | 8 | none |
| Register file | 85 | 9 | an `x` index in `nt_regs` |
| Statistics | 465 | 34 | none |
| Bridge, own logic | 44 | 2 | none |

Every unit takes a hold uncertainty of 20 ps, the value in syn/pnr/constraint.sdc, which gives the reason. The ingress needed the smaller value: with 50 ps its hold repair reached the flow's buffer limit and left -22.4 ps at BC.

The equivalence check of a routed unit (`make pnr-eq-NAME`, after `make pnr-NAME`) takes the inner stages that synthesis writes beside the netlist as hints, which let it pair the registers of the RTL with those of the netlist, and it fails when they are missing. Without them the routed ingress and stream identification got no answer, the ingress after 42 minutes with a budget of 3,000 seconds, and the gate control list's check had none after 1,652 seconds. An output or net that the RTL leaves unknown may take any value in the check when the reference's findings name it, because no netlist can match an unknown value whatever it holds (tools/README.rst). The table above names the units with such findings, and doc/known_issues.rst (Unknown values accepted by the layout equivalence check) gives what is known of each. The ingress laid out alone takes the request interface at its default size of 17 channels, and at four ports it drives 9 of them, so the others are undriven there (in the bridge the interface is sized to the channels present). Every driven output of the routed ingress was also shown equal under the strict rule, on an earlier layout, by a check of a copy of the routed netlist limited to those 9 channels that is not a make target. The host port and the port have `unique case` statements whose unlisted values the reference leaves unknown, and copies of their checks under the strict rule, which are not make targets, proved earlier layouts of both equal; they were not run on the present layouts. The check of a module's own logic puts the units back into the routed netlist as black boxes named by their parameters and compares them at their pins; the egress block's destinations go back as their synthesized netlists, whose own units are black boxes. A copy of the classification pipeline's routed own logic with one input of a delay line tied low was found to differ, so the check can fail there. Every unit of the table was checked with the hints.

The depth of the buffer's data, link and free list RAMs follows its pool, which fewer ports only fold into fewer and deeper banks. At four ports the full pool of 65,536 cells gives the buffer 3,072 macros (248,802 cells before layout), so the layout takes a pool of 4,096 cells (`POOL_CELLS`), which leaves 192 macros. Its reference leaves unknown the outputs of lines 9 to 16 and of banks 2 and 3, which the buffer's interfaces hold at their default sizes and the four-port buffer does not drive, and a read of a line's three-entry bank queue at the fourth value of its 2-bit pointer, which the pointer never takes after reset, by a reading of the RTL.

At its full sizes the egress block holds 1,072 macros and 481,178 cells before layout at four ports, because its read counts follow the pool of 65,536 cells (`TOTAL_CELLS` in nt_pkg) and its queues hold 2,048 descriptors a port (`DESC_PER_PORT`). `nt_egress` takes the pool and the descriptors a port as parameters (`POOL_CELLS`, `DESC_COUNT`), which the bridge leaves at the package constants, and `make pnr-egress`, which `make pnr` does not run, lays out the whole four-port block with 16 gate list entries, the buffer's pool of 4,096 cells and 512 descriptors a port, the least count at which each queue RAM passes 4,096 bits and so stays in macros as in the bridge (`make test-egress_4p_reduced` simulates that build). Synthesis gives 458,546 cells (109,255 registers) and 172 macros, and its estimate misses the clock by 292 ps on a path from the input `time_in.jump` into a gate list's restart engine, which the input delay of 850 ps starts late (doc/known_issues.rst, Egress block layout). Its one run, with port delays earlier than those of section Port delays, without the repair on routed wires and with its macro columns placed before their pin edges were moved into the supply stripe pairs, stopped in the router with 277 violations, 201 of them in the channel west of one macro column near the die's bottom edge, and the extraction refused the layout, so it gives no routed timing. `make pnr-eq-egress` proved the routed netlist of that run, written before the extraction, equal to its RTL in 247 seconds, with the reads past the end of `credit` in the scheduler registers and of the remainder engine's operands in `nt_gate_start` taken as free, which synthesis flags there. It was not run again. The bank read arbiter compares every pair of request keys at once and takes the winner one-hot, so its path from a key to a grant takes 510 ps of the 800 ps of the exception. The read count RAM uses 4 of the 64 bits of each macro, so 512 of the block's macros are a sixteenth full.

`make netlist-test` runs the synthesized transparent clock stage (`nt_tc_patch`) in its unit test in place of the RTL, with the kit's cell models, and it passes. `make netlist-xstart` synthesizes the four-port build (about 1.18 million cells) and starts it in the four-state simulator with every register and memory unknown: after 16 cycles of reset every control output (stream valid and ready, the transmit control lanes, the management port's ready, valid and response, and the interrupt) is known in each of the 2,000 cycles checked. The whole default build was not simulated as a netlist.

### Port delays

Each unit is laid out against port delays that share every path between two units out among the driving unit, the wire and the receiving unit, so that units laid out alone add up to the bridge (syn/pnr/constraint.sdc). The values count from the clock's ideal edge at the unit's clock input.

| Budget | Value (ps) | Basis |
| --- | --- | --- |
| Driver's share, from the edge to its output | 1,130 | half of the period after the wire |
| Wire between two units | 300 | a repeated wire of about 0.4 mm at WC |
| Receiver's share, from its input to the next edge | 1,130 | the other half |
| Maximum input and output delay | 1,430 | the neighbour's share and the wire |
| Minimum input delay | 80 | the earliest register of a neighbour at BC |
| Minimum output delay | -60 | the neighbour's minimum input delay, less the hold uncertainty that its own check takes |
| Combinational path from an input to an output | 800 | an exception, below |

The two shares and the wire add up to the period, and each unit takes the setup uncertainty of 50 ps from its own share. The wire's 300 ps is what a repeated wire of about 0.4 mm takes at WC with the platform's wire resistance and capacitance (about 0.75 ps/µm), so units joined by a port must be placed with the two pins that close, and a longer connection needs a register in the RTL. A combinational path from an input to an output joins two other units' registers, and the shares leave it no time, so a maximum delay exception gives it 800 ps. The whole path from register to register is timed only by `make synth`.

The earliest change at an input comes from a neighbour's register at the low end of a clock tree like the unit's own (100 ps at WC, about half that at BC) after its clock-to-output time (33 ps at BC). One SDC times both corners, so the fast corner's 80 ps serves both, which costs hold buffers on inputs at WC. Every output is checked for hold against the same 80 ps, the hold uncertainty of 20 ps being taken once by the receiving unit, so an output never changes before the receiving unit assumes, and the wire between them, whose delay only adds, needs no hold check of its own. A wire from an input straight to an output then meets hold with no delay.

Beside a unit whose own tree is far deeper than 100 to 200 ps, the neighbours' registers hang as deep on the chip's tree, so such a unit takes its port delays against a virtual clock whose source latency is the neighbours' extra latency at WC (`PNR_NEIGHBOUR_LATENCY` in syn/pnr/units.mk: 436 ps for the stream filters and gates, the statistics and the whole egress block, 426 ps for the buffer, 381 ps for the read counts and 307 ps for the egress destination). The value is the unit's own earliest register at WC less 100 ps, except that the stream filters and gates and the egress destination keep the value of an earlier tree (the unbounded tree's 536 ps, and the class queue's 407 ps when it was laid out alone), where their bounded trees give 514 and 368 ps. That tree is about half as deep at BC too, and one SDC holds one early and one late latency for both corners, so the early latency is half the value and the late latency the value. Input hold and output setup take the early latency, input setup and output hold the late one, and no check sees a neighbour more favourable than at either corner, at the cost of hold buffers on inputs at WC and on outputs at BC. The second hold repair of the outputs (`PNR_PORT_HOLD_MARGIN`, syn/pnr/port_hold.tcl) raises the late latency by its margin for that repair alone and then sets it back, so the final checks are against the budget. The budget does not cover two such units joined to each other, whose clocks are offset by neither one's latency.

## Documents

| Document | Contents |
| --- | --- |
| doc/interface.rst | ports, registers and behaviour seen from outside |
| doc/microarchitecture.rst | units and the interfaces between them |
| doc/verification.rst | test plan |
| doc/design_review.rst | review cases and the tests that cover them |
| doc/known_issues.rst | targets not met and known weaknesses |
| include/nt_regs.h | register header for software |
| model/README.rst | protocol models run by `make model` |

## Build and test

The test command is:

```
make lint test elab coverage formal mutants
```

`.ci/run` installs the packages it needs (tshark, zlib, lcov and scapy) and runs that command: lint and synthesis lint of three builds, the tests, the coverage report of their runs, 21 proof jobs and 74 mutant rows. It closes with the wall and processor time of the command and the count of checks that passed and failed. `CI_STEPS` replaces the list of steps for a run by hand. Tests that fail for a reason listed in doc/known_issues.rst are named in `dv/known_failures.txt` and reported apart without failing the run.

Every test runs once in CI, with its assertions on, under the simulator that is cheaper for it (dv/ci_sim.mk). The unit tests run under the default simulator, which builds a unit testbench in seconds where Verilator with coverage takes up to minutes. The top-level tests run under Verilator with line, branch and cover point coverage, because they share three builds of the design and run about four times faster there, and the coverage step reports from their data. The unit tests add no coverage data, and the coverage target and every cover point are met by the top-level tests alone. `make regress` runs every test under the other simulator (the unit tests under Verilator and the top-level tests under the default simulator), with the same list of known failures, and is run outside CI. The four tests of the Verilator check build (`top_random_init`, `top_verilator_smoke`, `top_stream_verilator`, `top_tc_verilator`) exist to run the default build under Verilator and have no run there. `make test SIM=sim2` or `SIM=verilator` runs every test under one simulator. Outside CI, `make model` runs the protocol models, `make synth` the synthesis, `make pnr` and `make pnr-eq` the layout of each unit and its equivalence check, and `make netlist-test` and `make netlist-xstart` the netlist checks.

Every step runs its jobs in parallel on all cores, the longest first. When `test` is asked together with `formal`, the proof jobs join the test step's pool right after its longest runs, so that the long runs of every step overlap, and with `coverage` that step only reports. The three Verilator builds of the design compile one at a time, each with every core. Unit tests of one design and testbench share a build: a test that names another in `NAME_BUILD` runs that test's executable with its own plusargs (`NAME_ARGS`) and seed, and keeps its own log, and a lock lets one test compile the build while the others wait. The mutant step runs each row's unit test under the default simulator and takes its result on clean RTL from the test step when that ran on the same sources. Every result line of the pool gives the wall and processor time of its run, which `build/test/NAME.status` (`build/coverage/test/NAME.status` for a run under coverage) also holds.

The CI must end within 120 minutes on a two-core machine. A run of `.ci/run` on a clean clone of this version with an empty HOME under `taskset -c 0,1` took 3,655 s (60.9 minutes; the make command 3,648 s and 7,085 s of processor time) and reported 236 passes, no failure and the one listed failure (`egress_seed21`, under the default simulator). For its first eight minutes the equivalence checks of the layout ran on the machine's other six cores. An earlier run on an idle machine, on the version before this one's two changes to the RTL, which add no test, took 2,741 s (45.7 minutes; the make command 2,727 s and 5,302 s of processor time). The processor time of that earlier run by part, as the result lines give it:

| Part | Processor time |
| --- | --- |
| lint, synthesis lint and elaboration | 116 s |
| unit tests, default simulator, builds included, less the listed failure, whose line gives no time | 972 s |
| top-level tests, Verilator with coverage | 2,834 s |
| proof jobs | 605 s |
| coverage report and cover points | 34 s |
| mutant rows | 358 s |
| the whole command, with the Verilator builds of the design and the runs not itemized above | 5,302 s |

| Command | Two cores (`taskset -c 0,1`) | Eight cores |
| --- | --- | --- |
| `.ci/run` on this version | 3,655 s (60.9 min), measured beside the layout's equivalence checks for eight minutes; 236 passed, 0 failed, 99.0% of lines (6,715 of 6,786), 97.9% of branches (2,731 of 2,790), 60 of 60 cover points | 1,951 s for the make command beside a layout run, not measured on an idle machine (aim: 30 minutes) |

`make regress` was not run whole on this version. The 13 top-level tests that section Measured results names ran on this version under the default simulator, each passing, and `make test-stream_gate`, `make test-ram_1rw` and `make test-ram_1rw_two` passed under Verilator. An earlier whole run of `make regress`, before the changes of the egress block, the stream filters and gates and the guard band, passed 113 of its 116 runs, and the three that failed have passed under both simulators since.

Which tool runs each step, and the tool versions, are in tools/README.rst.
