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
- `hfh_arb` and `hfh_gap`: per-channel sequencing with trims, holes, the ahead buffer, sessions, late aborts, wait timers, tokens, gap records, replay admission and the event stream.
- `hfh_split`, `hfh_fld` and `hfh_sym`: framing by template, field extraction with decimal normalization, and the direct and ticker instrument maps.
- `hfh_book`, `hfh_sweep` and `hfh_out`: the nine-bank book with the hazard table, epochs, merge and reuse, sweep passes, conflation and the record stream.
- `hfh_csr`: registers, table commands, the book read window, statistics in SRAM and the interrupt.

Every unit testbench passes on seeds 1 to 3, with two listed known failures in the `hfh_arb` testbench. The top-level suite runs 49 tests against a behavioral reference model, and all but the five listed in `dv/known_failures.txt` pass.

## Build and test

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and reduced builds |
| `make elab` | Yosys with `read_slang` on every unit and the top, checking for latches, loops and bad drivers |
| `make test` | unit testbenches on seeds 1 to 3, then the top-level suite |
| `make ci` | what CI runs |
| `make model` | protocol models with rumur, outside CI |
| `make formal` | SymbiYosys proofs and the Verilator run of the same properties, outside CI (`doc/formal.rst`) |
| `make coverage` | line, branch and cover-point coverage of the unit and top-level tests, outside CI |
| `make synth` | synthesis at full size |
| `make pnr` | OpenROAD flow on the reduced build (1,024 instruments, 4 venues, 16 channels) |

A single unit testbench runs with `make unit-<unit>`, for example `make unit-hfh_arb`.

The installed tools are Verilator 5.052, Yosys with the slang front end, Icarus Verilog, Verible, SymbiYosys, rumur, Python 3 with scapy, and tshark. scapy comes from PyPI, and rumur and tshark are Debian packages.

## Results

| Target | Required | Measured | Make target |
|---|---|---|---|
| Throughput | no ingress drop over 100,000 messages per seed, A and B on all four ports, 24-byte messages back to back at line rate | not met: no drop over 10,000 messages on seed 1 in `top_throughput` and `top_throughput_offsets`, but 28 over 100,000 in `top_throughput_offsets` on seed 1 | `make test` (`top_throughput`), `make -f dv/top/top.mk measure` for 100,000 |
| Latency | at most 40 core cycles from the receive-FIFO write of a message's last word to record `tvalid`, sink ready | not met: median 39, maximum 1,576 over 6,758 messages on seed 1, 1,516 for first messages of a packet; seeds 2 and 3 give medians 41 and 40 and maxima 3,038 and 1,645 | `make test` (`top_latency`), `make -f dv/top/top.mk measure` for seeds 2 and 3 |
| Recovery | every affected record reissued within 40,000 core cycles after a gap at 50% offered load | met: 27,505, 27,655 and 27,567 cycles on seeds 1 to 3 | `make test` (`top_recovery`), `make -f dv/top/top.mk measure` |
| Area per venue entry | at most 136 bits | met: 133 bits, stored in 133 bits of macro width (3 x 39 + 2 x 8) | `make synth` |
| Standard cells | under 120,000 outside the macros at full size | not met: 611,779 | `make synth` |
| Core clock | 600 MHz at the slow corner | not met: worst setup slack -2,247 ps before placement | `make synth` |
| Receive clocks | 390.625 MHz at the slow corner | met: worst setup slack +1,400 ps before placement | `make synth` |
| Coverage | 90% of RTL lines and branches | lines 98.8% and branches 97.9%, measured on an earlier commit of this landing. The target still reports FAIL, because 4 of the 139 cover points were never hit and some runs failed under coverage (the two listed `hfh_arb` unit tests, and five top-level tests, `top_sink_held`, `top_gap_sink_held`, `top_throughput`, `top_latency` and `top_recovery`, of which the first two and the last pass in `make test`, so their failure under coverage is not yet looked into). The coverage target still selects the top-level tests by an older list | `make coverage` |
| Mutants | 30 drawn, at most 2 survivors waived | met: 30 rows, every one killed, none waived | `make mutants` |
| Layout | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | not run to its end | `make pnr` |

The synthesis figures come from a run on an earlier commit of this landing. Per unit, synthesized alone at full size with `make unit-timing`, the cells are `hfh_arb` 295,848, `hfh_csr` 79,881, `hfh_split` 59,943, `hfh_gap` 58,201 (38,171 on the current commit, see the known issues), `hfh_book` 52,007, `hfh_fld` 25,248, `hfh_sym` 22,855, `hfh_chan` 8,302, `hfh_out` 5,661, `hfh_sweep` 5,035, and per port `hfh_hdr` 4,302 and `hfh_rx` 2,814. The full build uses 514 macros: 288 `fakeram_512x8` (book 256, out 32), 140 `fakeram7_2048x39` (book 128, sym 12), 47 `fakeregfile_32x46`, 13 `fakeram7_256x256`, 11 `fakeram7_128x64`, 10 `fakeram_256x64`, 3 `fakeram7_64x256` and 2 `fakeram7_256x32`. The statistics engine adds 15 `fakeregfile_64x64` for the channel counters.

## Known issues

- Throughput and latency miss their targets. Every channel's first packet starts a session, so it is stored whole in the ahead buffer, and in the load tests all of them reach `hfh_split` together. The backlog of about 500 messages drains only at the 0.11 messages a cycle that the book's one message every two cycles leaves over the offered load, so the latency tail reaches about 2,500 cycles (`top_latency`). A header can also wait up to six cycles for the decision engine when four headers arrive together, against two in the plan, because every decision reads and writes the channel's state word in one single-port RAM.
- The `hfh_arb` unit tests `arb_session_start_line_rate` and `arb_abort_line_rate` lose beats at ingress on some seeds for the same reason.
- Starting all 64 channels at once at line rate (`top_session_start_all`) overflows 63 frames and drops a packet for lack of pages, and the first packets' messages wait up to about 1,400 cycles.
- Buffer releases and replay hold up live messages of other channels beyond the 40-cycle target: up to 141 cycles while holes filled by a lagging B line are released at about 70% load (`top_latency_release`), and up to 49 cycles while a released run and its replay pass (`top_latency_replay`).
- `top_ce_reuse_extends_record`: a packet cut by an FCS error before any message was delivered does not start its own wait window, so its range is declared only with the next hole.
- The design is about five times the cell budget, mainly in `hfh_arb` (staging, buffer writers and the release path in flops), `hfh_csr` (statistics engine and the `chan_cfg` array) and `hfh_split` (framing windows), and the core clock misses by about 2.2 ns on the ready chain from the message walkers back through `hfh_hdr` into `hfh_rx` and in the `hfh_fld` scale stage.
- The book uses 256 `fakeram_512x8` macros for the 16 bits of each venue entry that do not fit the 39-bit macros, which the 136-bit budget forces and which is hard to place.
- `make pnr` has not been run to its end. An earlier run stopped in synthesis on a 4,368-bit flop array, which is now behind the RAM wrapper.
- The deferred source may hold up to six beats in the message pipeline while no live packet is due, and two while one is due. That a live message then waits behind at most one deferred message is argued in the `hfh_arb` unit notes, not proved.
- A frame that ends inside its UDP payload before any beat leaves `hfh_hdr` is counted as a header drop rather than a malformed packet.
- Replay runs one packet at a time per channel, which lowers replay throughput.
- The exactly-once proofs are bounded: `hfh_arb_rules` at depth 10 and the `hfh_arb` engine with the `hfh_gap` wait timers at depth 16, and abc pdr did not converge, so neither is unbounded. The rules proof passed alone in 758 s but hits its 900 s limit when other proofs share the machine, and `formal/known_failures` lists it. The check that a sequence is settled after the input stops is reached only in the Verilator run of the same properties, which passes.
- `hfh_csr` is 52,443 cells in `make timing-hfh_csr` (worst setup slack +516 ps), against its 6,000-cell budget. The `chan_cfg` array, 4,864 flops that follow the configuration broadcast until `hfh_arb` and `hfh_gap` keep their own copies, is a large share of them. Most of the rest is the statistics engine (lane queues, turn order, host read and the 15 channel counter banks), the template flops and the book read window.
- `hfh_gap` is 38,171 cells in `make timing-hfh_gap` (worst setup slack +188.5 ps), against 7,000 in the plan. Its channel configuration, token words and hole names sit in register files, and the 64 deadlines, the 64-bit sequence datapaths of its record engine and the replay hold buffer make up most of the rest. It uses two `fakeregfile_64x64` and eight more `fakeregfile_32x46` than the macro count above, which predates them.
- `make coverage` and `make formal` are not part of CI.
