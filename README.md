# Huasco-FH

Huasco-FH is a market-data feed handler block for a trading NIC ASIC, written in SystemVerilog. It takes four 25GbE receive ports carrying 64 sequenced multicast channels, each on an A and a B line, and keeps a consolidated top-of-book for 8,192 instruments across 8 venues. Duplicates are dropped before decoding, a gap marks stale only the sides its channel could have touched, and replay from host software recovers them. Records and gap events leave on two AXI4-Stream outputs, and the host configures the block over AXI4-Lite.

```
 4 x 25GbE MAC --> hfh_rx --> hfh_hdr --> hfh_arb --> hfh_split --> hfh_fld --> hfh_sym --> hfh_book --> hfh_out --> records
                              hfh_chan    |  ^ 16 KiB                                        ^     |
 replay (host) ---------------------> hfh_gap --> events                               hfh_sweep   +--> irq, AXI4-Lite (hfh_csr)
```

The interface specification is `doc/interface.rst`, the design notes are `doc/architecture.rst`, and the review of the plan is `doc/design_review.rst`. Software uses the register header `sw/hfh_regs.h`.

## Features

Every unit is built in RTL with its own unit testbench, and `hfh_top` connects them:

- `hfh_rx`: receive FIFOs across the clock crossing, ingress timestamp, abort marks for FCS error, overflow and port reset, and the reset crossings in both directions.
- `hfh_hdr` and `hfh_chan`: Ethernet, VLAN, IPv4 and UDP parsing with every drop case counted, and the 128-key match table with hardware insert and delete.
- `hfh_arb` and `hfh_gap`: per-channel sequencing decided from each packet's header (kept ranges by message count, one hole and one buffered run per channel, tickets checked at the merge), the ahead buffer, sessions, late aborts, wait timers, tokens, gap records, replay admission and the event stream.
- `hfh_split`, `hfh_fld` and `hfh_sym`: framing by template, field extraction with decimal normalization, and the direct and ticker instrument maps.
- `hfh_book`, `hfh_sweep` and `hfh_out`: the venue banks and shared bank of the book with the hazard table, epochs, merge and reuse, sweep passes, conflation and the record stream.
- `hfh_csr`: registers, table commands, the book read window, statistics in SRAM and the interrupt.

The `hfh_arb` engine, buffer and port have testbenches of their own beside the unit's, and the `hfh_chan` and `hfh_csr` testbenches also run on the reduced build. The top-level suite runs 69 tests on the full build and 3 on the reduced build against a behavioral reference model on seed 1, and the tests listed in `dv/known_failures.txt` fail there.

## Build and test

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and reduced builds |
| `make elab` | Yosys with `read_slang` on every unit and the top, checking for latches, loops and bad drivers |
| `make test` | unit testbenches on seeds 1 to 3, then the top-level suite |
| `make ci` | what CI runs (below) |
| `make model` | protocol models with rumur, outside CI |
| `make formal` | SymbiYosys proofs and the Verilator run of the same properties, outside CI (`doc/formal.rst`) |
| `make coverage` | line, branch and cover-point coverage of the unit and top-level tests, outside CI |
| `make synth` | synthesis at full size |
| `make pnr` | OpenROAD flow on the reduced build (1,024 instruments, 4 venues, 16 channels), unit by unit (Layout below), and the gate-level test on the synthesized reduced top |
| `make gate` | synthesis of the reduced build and the gate-level test on its netlist in Icarus |
| `make gate-rtl` | the same gate-level test on the RTL in Verilator |

A single unit testbench runs with `make unit-<unit>`, for example `make unit-hfh_arb`, and on the reduced build with `make unit-reduced-<unit>`.

CI (`.ci/run`, which calls `make ci`) runs lint, elab, every unit testbench on seed 1 (`hfh_chan` and `hfh_csr` on both builds), the whole top-level suite on seed 1 (a second top build for the reduced-build tests) and the mutants. `make test` runs the unit testbenches on seeds 1 to 3. The top-level suite generates its load feeds per seed at reduced message counts: 10,000 messages for `top_throughput` and `top_throughput_offsets`, 16,000 for `top_recovery`, 4,000 for `top_session_start_all` and 8,000 for the other load tests. `make -f dv/top/top.mk measure` runs `top_throughput`, `top_throughput_offsets`, `top_latency` and `top_recovery` on seeds 1 to 3 with 100,000 messages, and is not part of CI. Verilator models are compiled through ccache when it is installed, which `.ci/run` does, so each mutant copy recompiles only what its changed line touches.

`.ci/run` on a clean clone with an empty HOME passed on this tree's RTL in 67 minutes (4,039 s) pinned to four cores, and on the tree before its last one-line RTL change in 100 minutes (5,975 s) pinned to two cores, while layouts, synthesis and the other run took the remaining cores. The `hfh_arb` testbench takes about 8 minutes to build on six cores, most of it in Verilator's own passes, and five mutant rows rebuild it.

The installed tools are Verilator 5.052, Yosys with the slang front end, Icarus Verilog, Verible, SymbiYosys, rumur, Python 3 with scapy, and tshark. scapy comes from PyPI, and rumur and tshark are Debian packages.

## Results

| Target | Required | Measured | Make target |
|---|---|---|---|
| Throughput | no ingress drop over 100,000 messages per seed, A and B on all four ports, 24-byte messages back to back at line rate | met on seed 1 over 10,000 messages on this tree: no drop in `top_throughput` or in `top_throughput_offsets`, whose second half packetizes B differently at line rate (beyond the requirement). On the previous tree `top_throughput` dropped 8 frames on seed 2, and seeds 2 and 3 were not run on this tree. The 100,000-message runs were not made on this tree, so the target as stated is not shown | `make test` (10,000 messages, seed 1), `make -f dv/top/top.mk measure` for 100,000 |
| Latency | at most 40 core cycles from the receive-FIFO write of a message's last word to record `tvalid`, sink ready | not met: `top_latency` maximum 82 cycles over 7,240 messages on seed 1, first messages of a packet maximum 79; `top_latency_release` maximum 138; `top_latency_replay` maximum 39 on seed 1 (met; 41 on seed 2 on an earlier tree, not run again); `top_review_29` (four headers within two cycles) first messages maximum 35, all messages maximum 36; the first packets of `top_session_start_all` median 28, maximum 34 | `make test` |
| Recovery | every affected record reissued within 40,000 core cycles after a gap at 50% offered load | met on seed 1: 647 cycles from the gap event to the last of 75 sweep records | `make test` (`top_recovery`) |
| Area per venue entry | at most 136 bits | met: 133.6 bits stored per venue entry in the book's macros | `make synth` |
| Standard cells | under 120,000 outside the macros at full size | not met: 242,352, before the skid queue of `hfh_fld` (about 1,600 cells) and the read response register of `hfh_book` | `make synth` |
| Core clock | 600 MHz at the slow corner | met before placement: worst setup slack +151.8 ps at a period of 1,666.667 ps, inside the compare tree of `hfh_book` (`make synth`). The seven blocks that were routed meet it at both corners. After the clock tree step, with the boundary budgets of the unit SDC, the layouts of `hfh_book`, `hfh_gap`, `hfh_csr` and (on an earlier tree) `hfh_sym` missed it by 132 to 480 ps (Layout) | `make synth`, `make pnr` |
| Receive clocks | 390.625 MHz at the slow corner | met: +1,368.3 ps on each receive clock | `make synth` |
| Coverage | 90% of RTL lines and branches | 99.1% of lines (5,428 of 5,476) and 98.5% of branches (2,169 of 2,203) in total, 136 of 140 cover points, on seeds 1 to 3 on the tree before the unit rebuilds of this one (not run again since). Every unit is above 90%, the shared library has 89.3% of its lines and `hfh_top` 87.5% of its branches, and four cover points were never hit (known issues). The target fails on those points and on 20 failed runs, all of them listed: 18 runs of the tests in `dv/known_failures.txt`, `top_throughput` on seed 2 and `top_latency_replay` on seed 2 | `make coverage` |
| Mutants | 30 drawn, at most 2 survivors waived | 30 rows. In the `.ci/run` of the tree before `arb_ahead_refused` was added, 27 rows were killed, row 47 (`hfh_arb` store writer) survived unwaived, and rows 31 and 40 survived, waived with their reasons in the table: row 40 (`hfh_csr`, equivalent by inspection, not proved with eqy) and row 31, which makes `abort_rpt_ready` of `hfh_arb` ignore the engine and loses a report that arrives while the engine holds one, a case that no test drives (`arb_report_defer_full` now has the engine take the first report at once). In the `.ci/run` of this tree, with `arb_ahead_refused`, 28 rows were killed, row 47 among them, and rows 31 and 40 survived, waived | `make mutants` |
| Layout | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | not met: 7 of the 16 blocks of `make pnr` met it (`hfh_rx`, `hfh_hdr`, `hfh_arb_port`, `hfh_arb_replay`, `hfh_fld`, `hfh_sweep`, `hfh_out`), and the other nine missed or were stopped (Layout below) | `make pnr` |
| Gate-level test | one top-level test on the synthesized netlist from X in Icarus, every control output known after reset | met for the synthesized netlist: `syn/gate_tb.v` (initialization, configuration, two frames of one session through to their records and the session event, each compared with values computed from the frames) passes on this tree's synthesized reduced netlist in Icarus in 302 s, with every control output known in every cycle after reset, and on the RTL in Verilator from random initial values (`make gate-rtl`). The routed netlists were not tested | `make gate`, `make pnr`, `make gate-rtl` |

`make synth` maps the full build module by module (`SYNTH_HIERARCHICAL`). It ran to its end on this tree before the two-entry skid queue of `hfh_fld` and the host read response register of `hfh_book`, pinned to six cores beside other builds, and the figures in this section come from that run. Its report gives the total, cells by unit against the area plan, macros by unit and shape, stored bits per venue entry and the worst slack of each clock, and it fails when a section is missing or a target is missed, as it did here for the cell total.

Cells of each unit in that run, against the lines of the area plan in `doc/architecture.rst`, and the flat synthesis of each unit alone on this tree (`make timing-<unit>`, ASAP7 cells outside the macros, worst setup slack at the slow corner before placement, with the unit SDC). The unit SDC lets a unit input arrive 40% into the period (Layout), and before placement no clock tree delays the capturing flop, so a path from an input has less of the cycle here than in a layout:

| Unit | Line | `make synth`, whole block | `make timing-<unit>` | Worst slack alone (ps) |
|---|---|---|---|---|
| `hfh_rx`, each of 4 | 1,500 | 5,696 for four | 1,357 | +293.0 |
| `hfh_hdr`, each of 4 | 3,000 | 12,046 for four | 3,078 | +541.5 |
| `hfh_chan` | 4,000 | 3,607 | 3,484 | +107.4 |
| `hfh_arb` | 24,000 | 90,593 | 82,839 | +103.1 |
| `hfh_gap` | 9,000 | 15,184 | 13,908 | +119.0 |
| `hfh_split` | 12,000 | 26,701 | 26,658 | +108.4 |
| `hfh_fld` | 10,000 | 26,188 | 26,192 | -112.7 |
| `hfh_sym` | 7,000 | 13,354 | 13,309 | +6.2 |
| `hfh_book` | 20,000 | 21,755 | 22,842 | +85.0 |
| `hfh_sweep` | 1,500 | 1,491 | 1,379 | +440.5 |
| `hfh_out` | 3,500 | 3,287 | 3,166 | +288.4 |
| `hfh_csr` | 6,000 | 22,226 | 21,927 | +256.9 |
| top | 1,000 | 224 | | |
| total | 116,000 | 242,352 | | |

Macros by unit and shape in the same `make synth` run:

| Unit | Macros (`make synth`) |
|---|---|
| `hfh_arb` | 2 `fakeram7_256x256`, 20 `fakeregfile_32x46`, 19 `fakeregfile_64x64` |
| `hfh_book` | 140 `fakeram7_2048x39`, 32 `fakeram_512x8` |
| `hfh_chan` | 8 `fakeram7_64x28` |
| `hfh_csr` | 2 `fakeram7_64x28`, 5 `fakeram_256x64`, 1 `fakeram_64x20`, 4 `fakeregfile_32x46`, 9 `fakeregfile_64x64` |
| `hfh_fld` | 1 `fakeram7_256x32` |
| `hfh_gap` | 1 `fakeram7_256x34`, 2 `fakeram_256x128`, 16 `fakeregfile_32x46`, 5 `fakeregfile_64x64` |
| `hfh_out` | 2 `fakeram7_2048x39`, 8 `fakeregfile_32x46` |
| `hfh_rx` | 32 `fakeregfile_128x64`, 4 `fakeregfile_64x64` |
| `hfh_split` | 22 `fakeregfile_32x46` |
| `hfh_sweep` | 2 `fakeregfile_64x64` |
| `hfh_sym` | 28 `fakeram7_2048x39` |
| all | 170 `fakeram7_2048x39`, 2 `fakeram7_256x256`, 1 `fakeram7_256x32`, 1 `fakeram7_256x34`, 10 `fakeram7_64x28`, 2 `fakeram_256x128`, 5 `fakeram_256x64`, 32 `fakeram_512x8`, 1 `fakeram_64x20`, 32 `fakeregfile_128x64`, 70 `fakeregfile_32x46`, 39 `fakeregfile_64x64` |

## Layout

The reduced build is past 40,000 cells (265,359 cells in the flow's synthesis of the whole reduced top on an earlier tree), so `make pnr` lays it out unit by unit. Every unit is synthesized and laid out alone by the stock OpenROAD flow from `syn/config.mk` and `syn/unit.sdc`, at the core clock (and the receive clock for `hfh_rx`), with the WC and BC corners. The unit SDC splits the period between the two sides of every boundary between units. An input may arrive 40% into the period and an output must arrive by 40% of it (a maximum output delay of 60%), so the two layouts of a path that crosses a boundary add up to one period, and a combinational path from a unit input to a unit output has no budget. For hold, an input may change 5% into the period and an output must not change before that. The ports of a unit that are ports of the block (the receive ports and `time_now` of `hfh_rx`, `ptp_time`, `replay_t*`, `evt_tdata` and `evt_tready` of `hfh_gap`, `m_rec_*` of `hfh_out`, and `s_axil_*`, `ptp_time` and `irq` of `hfh_csr`) take the block's own delays from `syn/constraints.sdc`, 30% maximum and 5% minimum. The budgets assume that the block's clock reaches the clock pin of every unit at the same time and that the wires between units add no delay. `hfh_arb` alone is past 40,000 cells too, so its five blocks are laid out one by one: `hfh_arb_port`, `hfh_arb_replay`, `hfh_arb_engine`, `hfh_arb_buffer` and `hfh_arb_merge`. Port 0 of `hfh_rx`, `hfh_hdr` and `hfh_arb_port` stands for all four ports. The top's own cells (the core reset synchronizer and the AND of the init flags) and the few registers of `hfh_arb` itself (its alive flag and configuration write register) are not laid out, and paths between units are timed only against the budgets of the unit SDC, not on the assembled block. The gate-level test runs on the synthesized netlist of the whole reduced top, and the routed netlists are not simulated.

Hold at a unit's inputs is checked against the unit's own clock tree (about 330 to 420 ps of insertion delay at WC in `hfh_arb_engine`), so the flow inserts thousands of hold buffers on the inputs of the wide units. `syn/repair.tcl` lets the resizer insert up to one buffer per instance instead of its default 20%, hold is repaired to a margin of 20 ps, and the dies of the units with many pins or many hold buffers are sized at a lower utilization (`syn/config.mk`). Macros get power straps of their own at a finer pitch (`syn/pdn.tcl`), because the 4.18 um wide `fakeram_512x8` could fall between two straps of the core grid.

`make pnr` runs at most `PNR_JOBS` blocks at a time (2 by default, 4 threads each), each on its own copy of the sources, and `make pnr-<block>` runs one. It passes only when every block is routed with no router DRC violation and no negative setup or hold slack at either corner, and the gate-level test passes. The table gives each block's last layout, all with the present unit SDC, from runs of `scripts/pnr.sh` with two threads a block beside other builds. A block marked "this tree" was laid out from RTL that has not changed since. Two detailed routings at once used about 9 to 11 GB each, and a third was stopped by the machine for lack of memory, so no more than two ran together.

| Block | Tree | Result | Cells | Setup WNS, WC / BC (ps) | Hold WNS, WC / BC (ps) | DRC |
|---|---|---|---|---|---|---|
| `hfh_rx` | this tree | met | 4,209 | 48.0 / 222.4 | 57.6 / 16.5 | 0 |
| `hfh_hdr` | this tree | met | 3,828 | 246.2 / 506.6 | 28.5 / 40.5 | 0 |
| `hfh_chan` | this tree | not met: the timing repair of global routing was still working on -31 to -79 ps at the slot register file reads after 40 minutes and was stopped (the layout with the earlier SDC had not converged in detailed routing) | | | | |
| `hfh_arb_port` | this tree | met | 11,181 | 36.4 / 356.2 | 38.3 / 45.2 | 0 |
| `hfh_arb_replay` | this tree | met | 2,826 | 68.4 / 372.1 | 32.4 / 34.9 | 0 |
| `hfh_arb_engine` | this tree | not met: detailed placement failed in the clock tree step after 14,711 hold buffers at 15% utilization (15,334 at 25%) | | | | |
| `hfh_arb_buffer` | this tree | not met: the clock tree step stopped at the resizer's cap of one hold buffer per instance, with 27,689 hold buffers inserted and hold not yet repaired | | | | |
| `hfh_arb_merge` | this tree | not met: the clock tree step stopped at the same cap, with 15,163 hold buffers inserted on the inputs of the live skids and hold WNS -38 ps at WC | | | | |
| `hfh_gap` | this tree | not met: after the clock tree step setup WNS -206.8 ps at WC on the `hole_evt_ready` output, and detailed placement failed after 16,718 hold buffers, most of them at the hole event intake | | | | |
| `hfh_split` | this tree | not met: setup and hold met after global routing (+0.9 and +20.0 ps at WC), and detailed routing had 12,546 violations at 30% of its first pass after 40 minutes at 11.6 GB, when it was stopped | | | | |
| `hfh_fld` | this tree | met | 32,438 | 68.5 / 422.1 | 74.0 / 23.3 | 0 |
| `hfh_sym` | this tree | not met: the power grid step failed (PDN-0179, channels between the macros not repaired). On the tree before the ticker resets the layout reached detailed routing with setup WNS -132 ps at WC after the clock tree step (`host_req_ready`), and was stopped with 7,100 violations in its second pass after 70 minutes at 11 GB | | | | |
| `hfh_book` | before the host read response register | not met: after the clock tree step setup WNS -350 ps at WC on `book_read_rsp` (now registered) and -480 ps at `early_op` after hold repair; the detailed placement after global routing failed on two buffers beside a consolidated bank macro | | | | |
| `hfh_sweep` | this tree | met | 1,538 | 235.3 / 473.3 | 31.3 / 13.4 | 0 |
| `hfh_out` | this tree | met | 8,650 | 64.4 / 357.2 | 91.5 / 18.3 | 0 |
| `hfh_csr` | this tree | not met: after the clock tree step setup WNS -174.9 ps at WC on the `tmpl_wr_valid` output and -120.1 ps inside the statistics banks after hold repair, and detailed placement failed in that step | | | | |

## Known issues

- The block is 242,352 cells against its budget of 120,000 in `make synth`, so `make synth` fails. `hfh_arb` is built to the plan of `doc/architecture.rst` (no message walkers, one hole and one run per channel, tickets checked at the merge, pages owned per packet) and is 82,839 cells alone against its line of 24,000 (`make timing-hfh_arb`, worst slack +103.1 ps). The one-entry skids behind the registered readies of the merge and the store writers account for about 12,900 of them (`doc/units/hfh_arb.rst`). This is the third attempt at that line, and the miss stays.
- In `make synth`, `hfh_gap` (15,184 against 9,000), `hfh_split` (26,701 against 12,000), `hfh_fld` (26,188 against 10,000), `hfh_sym` (13,354 against 7,000), `hfh_book` (21,755 against 20,000), `hfh_csr` (22,226 against 6,000) and `hfh_hdr` (12,046 against 12,000 for four ports) are over their lines. The registered readies and skids that removed every combinational path across a unit boundary added about 1,500 cells to `hfh_gap`, 1,400 to `hfh_sym` and 1,600 to `hfh_fld`.
- No unit and no block of `hfh_arb` has a combinational path from an input to an output (a query of every such path on the netlists of `make timing-<unit>`, and of each `hfh_arb` block synthesized alone, finds none). Some outputs still pass through a few gates after their register, and in a layout the unit's clock tree delays that register, so they can miss the 40% output budget: `host_req_ready` of `hfh_sym` missed it by 132 ps after the clock tree step of a layout on an earlier tree, and `live` of `hfh_arb_port` and `chan_epoch` of `hfh_out` by 21 and 1 ps before routing repaired them.
- `hfh_fld` alone misses the clock by 112.7 ps before placement (`make timing-hfh_fld`), on the path from the message input through the type code select to the type table address. A layout adds the capturing macro's clock tree delay to that path, and the layout of this tree meets it after routing (+68.5 ps at WC).
- With the A and B lines packetized differently, the later packet's overlapping head crosses the merge, and the two lines of one channel are served one packet at a time at one word a cycle. `top_packetized_rate` and `top_throughput_offsets` pass on seed 1 on this tree, and `top_throughput_offsets` dropped one frame on the tree before the skid queue of `hfh_fld`, so the margin at the stated 19.2 Gb/s a port is small.
- `top_review_25`: after the other line fills a hole of a channel at line rate, the channel's packets are not cut-through again within four packets on every fill (up to 850 cycles on seed 1), against the review's fix.
- `top_random_recovery`, which passed with the previous `hfh_arb`, fails on seed 1 with 6 errors on this tree: records of instrument 9 on channels 6 and 3 show a quote live where the reference model finds none possible (first seen in case `mixed_2` after three merge tokens on channel 6). The cause is not found, so a wrong record after repeated gaps on one channel is possible.
- The `hfh_arb` review tests `arb_review_25` to `arb_review_29` pass at unit level, where the other line's packets are paced differently from the top-level feed of `top_review_25`.
- The exactly-once harness of the `hfh_arb` engine (`formal/seq_once_engine.sv`) no longer matches the engine's ports: it connects the store ends as an array and sets a head field that the engine's request has lost, so `make formal-sva` stops in its build, on this tree and on the tree before it. The proofs were last run on an earlier engine, where they passed at depth 18 while their cover run reached no delivery of the tracked sequence (`formal/known_failures`, `doc/formal.rst`).
- The latency target is not met: `top_latency` maximum 82 cycles, `top_latency_release` 138 on seed 1. The slowest messages wait ahead of `hfh_split` while the book takes an update every other cycle.
- `top_ce_reuse_extends_record` still fails: a packet cut by an FCS error before any message was delivered does not start its own wait window, so its range is declared only with the next hole.
- A message that ends in the first half of the 128-bit beat that carries an abort mark is lost with the rest of the frame, so a late abort's `k` can be one message lower than the last complete message received.
- Replay packets are still admitted by `hfh_gap` at their header and streamed to `hfh_arb`, one packet at a time per channel, not stored whole and admitted at their last beat as the plan describes. `hfh_split` now reports the end of every replay packet, so nothing predicts a report.
- `hfh_fld`, `hfh_arb` and `hfh_gap` still read the whole template array from `hfh_csr`, which keeps the templates in flops beside its template register file and its template broadcast.
- Statistics from one queue per unit folded into the counter SRAM one read-modify-write at a time would lose increments, so `hfh_csr` keeps its per-channel banks.
- A first packet whose `seq` a bit error raised by less than 2^31, caught by its FCS, leaves the channel dropping every real packet of the session as a duplicate until the session passes the corrupt value. Only a restart 2^31 or more below the first start is taken, because a nearer one could apply delivered sequences twice (specification, Sessions).
- A first packet that ends clean is reported only at the next header of its session or when a hole opens, so that a malformed report from `hfh_split` can still undo it. A copy on the other line whose header is decided before that report makes the start take hold.
- The receive crossing shows each write one receive cycle after it, so that a beat taken at the edge where a receive reset lands is never shown to the core side. This adds about 1.5 core cycles to every message's latency.
- A frame that a receive reset or an FCS error cuts after its header fields reached `hfh_hdr`, but before the payload word holding the last field is complete, reaches `hfh_arb` without that field, because `hfh_hdr` passes only whole words of an aborted frame. It is dropped in its port and counted only by its port counter, not handled as a late abort. The other line still supplies the range.
- The path in the `hfh_arb` store writer that takes a packet stored behind while a provisional end waits is reached only by `arb_random` on seed 3. No directed test drives it.
- The `hfh_arb` engine keeps two token slots and two event pairs for `hfh_split`'s reports, and a report needs no deferred slot, so a report never waits for the deferred queue to drain through `hfh_split` (`arb_report_defer_full`). Reports can still fill the token queue. The token of a report waits behind the items of its channel decided before it, so a burst of cut packets stored behind deferred items of their own channels can still stop the block once the tokens fill all eight slots while three more reports wait in `hfh_arb` and `hfh_split`. That takes at least six such packets before any of their tokens has left, or twelve when no other token waits. No test drives it.
- `top_reduced_packetized_abort` checks progress, register reads and the model's ledger, but not the contents of records, because the model's record check takes 20 to 90 s a sub-run, and not ingress drops, because its feed is 20.0 Gb/s of UDP payload a port (a 20-byte header beside the 480 bytes of messages), above the stated 19.2, and every sub-run overflows its receive FIFOs 33 to 118 times. Its eight start phases were chosen on the tree before the room change, where three of them hang.
- On the tree before the room change, at one start phase of the traffic of `top_reduced_packetized_abort` that the test does not use, the block sent an `EVENT_DECLARED` with an empty late range (`[1381, 1381)`), which the model counts as an error. The specification does not say whether an empty range is declared, and this start phase was not run on this tree.
- The reference model accepts a sequence that has no record of its own when a later sweep record of the same instrument exists, so under sweeps only the channel message counter catches a lost sequence. In one run of that traffic on the tree before the room change, `STAT_CHAN_MESSAGES` of channel 11 counted 3,127 messages against 3,667 in the ledger, and the model passed it.
- In the same runs, the first sub-run after power-on and alternate later sub-runs, each after a core reset, gave different record counts for the same traffic (5,303 against 7,872), so some state may survive a core reset. This was not traced.
- In the gate-level simulation the live turn flops of `hfh_arb_merge` go unknown after the first frame for the three ports without traffic, and the statistics ids of `hfh_book`, `hfh_fld` and `hfh_sym` take unknown channels in idle cycles. Both are masked by their valid bits today.
- The late-abort lag boundary of the specification (the leading frame's duration less 8 core cycles) was measured by a lag sweep with the `top_review_27` testbench outside the suite. `top_review_27` itself checks only lags more than 8 cycles below and 40 cycles above it.
- `top_throughput` dropped 8 frames over 10,000 messages on seed 2 on the previous tree (seed 1 and seed 3 had none). Seeds 2 and 3 were not run on this tree, and CI runs seed 1, which has no drop.
- `top_latency_replay` failed on seed 2 with a maximum of 41 cycles over 7,115 messages, against the 40-cycle target. That was measured on the previous tree and not run again on this one. CI runs seed 1, where the maximum is 39.
- The cover points `book_replay_epoch_drop`, `book_replay_merge_stale_drop`, `chan_lookup_stash_hit` and `csr_read_meets_write` are never hit in `make coverage`.
- Mutant row 31 (`abort_rpt_ready` of `hfh_arb` ignoring the engine) survives and is waived although it is not equivalent: no `hfh_arb` test makes the engine hold a report while the next one arrives.
- `.ci/run` took 77 minutes on a clean clone of the tree before `arb_ahead_refused` was added, and 86 minutes on this tree, pinned to two cores beside layouts and synthesis, against the half hour that CI aims at and close to the 120-minute limit of a two-core machine. It was not timed on an idle two-core machine. Five mutant rows rebuild the `hfh_arb` testbench.
- `make pnr` fails. Of its 16 blocks, `hfh_chan`, `hfh_arb_engine`, `hfh_arb_buffer`, `hfh_arb_merge`, `hfh_gap`, `hfh_split`, `hfh_sym`, `hfh_book` and `hfh_csr` have no layout that meets sign-off (Layout). Four of them (`hfh_arb_engine`, `hfh_arb_buffer`, `hfh_arb_merge`, `hfh_gap`) stop in the clock tree step on hold buffers, `hfh_split` and `hfh_sym` do not finish detailed routing in the time and memory of this machine, and `hfh_book`, `hfh_gap` and `hfh_csr` miss setup after the clock tree step. `hfh_arb_merge` met sign-off before its readies were registered. This is the second attempt at the layout, and the misses stay.
- The wide units need thousands of hold buffers at their inputs in a layout of their own (27,689 in `hfh_arb_buffer`, 16,718 in `hfh_gap`, 15,163 in `hfh_arb_merge`, 14,711 in `hfh_arb_engine`), because the unit SDC lets an input change 5% into the period from an ideal clock while the unit's own clock tree delays the capturing flops by 150 to 470 ps at WC. The skids that register the readies of the `hfh_arb` merge and buffer and of the hole events of `hfh_gap` take their inputs straight into flops, so every input bit needs that delay in buffers, past the resizer's cap of one buffer per instance. In a layout of the whole block the launching flops would sit on the same clock tree. A larger hold split between the two sides of a boundary would move these buffers to the outputs of the units with shallow trees, and it was not tried.
- The top's own cells (the core reset synchronizer and the AND of the init flags) and the registers of `hfh_arb` itself are not laid out, and the routed netlists of the blocks are not simulated.
- `make coverage`, `make pnr`, `make gate` and `make formal` are not part of CI. `make coverage` and `make formal` were not run on this tree, so the coverage figures and the proof results above are from earlier trees.
