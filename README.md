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
- `hfh_book`, `hfh_sweep` and `hfh_out`: the venue banks and shared bank of the book with the hazard table, epochs, merge and reuse, sweep passes, conflation and the record stream.
- `hfh_csr`: registers, table commands, the book read window, statistics in SRAM and the interrupt.

Every unit testbench passes on seeds 1 to 3, with one listed known failure in the `hfh_arb` testbench. The top-level suite runs 49 tests against a behavioral reference model, and all but the five listed in `dv/known_failures.txt` pass.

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
| Throughput | no ingress drop over 100,000 messages per seed, A and B on all four ports, 24-byte messages back to back at line rate | not met: no drop over 10,000 messages on seed 1 in `top_throughput` and `top_throughput_offsets`; over 100,000 messages, measured before the last units were merged and not repeated on this tree, `top_throughput` had no drop on seeds 1 and 3 and 18 on seed 2, and `top_throughput_offsets` 28 on seed 1 | `make test`, `make -f dv/top/top.mk measure` for 100,000 |
| Latency | at most 40 core cycles from the receive-FIFO write of a message's last word to record `tvalid`, sink ready | not met on seed 1: `top_latency` min 29, median 37, maximum 2,597 over 7,240 messages (first messages of a packet median 40, maximum 2,519), with each session's first packets counted; `top_latency_release` maximum 138 and `top_latency_replay` maximum 54 for live messages outside holes | `make test` (`top_latency`, `top_latency_release`, `top_latency_replay`) |
| Recovery | every affected record reissued within 40,000 core cycles after a gap at 50% offered load | met: 27,508 cycles on seed 1 (27,505, 27,655 and 27,567 cycles on seeds 1 to 3 before this rework) | `make test` (`top_recovery`), `make -f dv/top/top.mk measure` |
| Area per venue entry | at most 136 bits | met by construction: 133 bits, stored in 117 bits of 39-bit macros per venue and 16 bits per venue in the shared bank (133.6 bits of macro width per entry) | `make synth` (not run on this tree) |
| Standard cells | under 120,000 outside the macros at full size | not met: the units alone add up to about 495,000 (table below); `make synth` was not run to its end on this tree | `make unit-timing`, `make synth` |
| Core clock | 600 MHz at the slow corner | not met: every unit but `hfh_arb` meets 600 MHz alone, `hfh_arb` has -2,347 ps worst setup slack alone; the whole block was not timed on this tree | `make unit-timing`, `make synth` |
| Receive clocks | 390.625 MHz at the slow corner | met by `hfh_rx` alone (+927 ps); the whole block was not timed on this tree | `make unit-timing`, `make synth` |
| Coverage | 90% of RTL lines and branches | not rerun after the area rework; an earlier tree gave lines 98.8% and branches 97.9%, with 4 of 139 cover points never hit, so the target reported FAIL | `make coverage` |
| Mutants | 30 drawn, at most 2 survivors waived | met: 30 rows, 29 killed and 1 waived (`hfh_csr`, equivalent by inspection, not proved with eqy). In the full run the 4 `hfh_arb` rows hit the old 600 s limit, which includes the build of the copy, on a loaded machine; rerun alone under the new 1,800 s limit, all 4 were killed | `make mutants` |
| Layout | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | not run: the reduced build is far past the size the flow routes in a few hours | `make pnr` |

Cells and worst setup slack of each unit synthesized alone at full size (`make timing-<unit>`, ASAP7 cells outside the macros, slow corner), against the lines of the area plan in `doc/architecture.rst`:

| Unit | Line | Before the rework | Now | Worst slack now (ps) |
|---|---|---|---|---|
| `hfh_rx`, each of 4 | 2,000 | 3,055 | 1,169 | +927 |
| `hfh_hdr`, each of 4 | 3,000 | 4,258 | 3,381 | +672 |
| `hfh_chan` | 4,000 | 8,302 | 4,971 | +634 |
| `hfh_arb` | 22,000 | 295,848 | 273,520 | -2,347 |
| `hfh_gap` | 7,000 | 75,694 | 38,171 | +189 |
| `hfh_split` | 9,000 | 61,041 | 29,855 | +92 |
| `hfh_fld` | 10,000 | 25,172 | 21,354 | +322 |
| `hfh_sym` | 6,000 | 22,260 | 16,114 | +357 |
| `hfh_book` | 20,000 | 51,874 | 33,322 | +182 |
| `hfh_sweep` | 2,000 | 5,035 | 1,264 | +889 |
| `hfh_out` | 4,000 | 10,488 | 3,583 | +774 |
| `hfh_csr` | 6,000 | 79,881 | 30,636 | +406 |
| total | 111,000 | about 665,000 | about 495,000 | |

The `hfh_arb` figure was taken just before a one-bit fix in its replay source. The "before" figures were measured at the start of the rework, so some differ from the ones of the last full `make synth` (611,779 cells, -2,247 ps), which still stands as the last whole-block figure. Macros by unit are in `doc/architecture.rst`. The book no longer uses the 256 `fakeram_512x8` of the old build: its shared bank takes 12 `fakeram7_2048x39` and 32 `fakeram_512x8`, and `hfh_out` keeps its dirty FIFO in 2 `fakeram7_2048x39`.

## Known issues

- The block is about four times its cell budget. `hfh_arb` alone is 273,520 cells against 22,000: its four live port paths still stage beats in flops and repack bytes, the decision engine's rules are procedural blocks over a wide state word, and the buffer writers and release reader keep their queues in flops. Its walker, staging and buffer path to `pay_beat_ready` misses 600 MHz by 2.3 ns. Every other unit meets 600 MHz alone, but `hfh_gap` (38,171), `hfh_split` (29,855), `hfh_fld` (21,354), `hfh_sym` (16,114), `hfh_book` (39,259) and `hfh_csr` (30,636) are each two to five times their lines, and `hfh_hdr` (3,381) and `hfh_chan` (4,971) are slightly over theirs.
- The first session of a channel is still a provisional session change that is stored whole, not started cut-through as the area plan asks, and the specification still describes it that way. So `top_session_start_all` drops frames when all 64 channels start together at line rate, `top_latency` counts a backlog of first packets (tail 1,680 cycles on seed 1), and the `hfh_arb` unit tests `arb_session_start_line_rate` and `arb_abort_line_rate` lose a few beats at ingress on some seeds. `top_first_abort_after` checks the present rule; run with `+first_start_cut_through` its model expects the planned rule, which the design fails.
- The replay source in `hfh_arb` still runs a message walker of its own (about 7,000 generic cells), because it must tell which replayed packets `hfh_split` will report as aborted or malformed. The plan's replay path without a walker is not reached.
- A header can wait up to six cycles for the decision engine when four headers arrive together, against two in the plan, because every decision reads and writes the channel's state word in one single-port RAM.
- Buffer releases and replay hold up live messages of other channels beyond the 40-cycle target (`top_latency_release`, `top_latency_replay`).
- `top_ce_reuse_extends_record`: a packet cut by an FCS error before any message was delivered does not start its own wait window, so its range is declared only with the next hole. The declared range [21, 24) on seed 1 suggests that the report of the cut packet reached `hfh_arb` only with the next frame on the port, about 1,800 cycles after the cut, so the wait window started late.
- The later-decided packet's wait with lines packetized differently and skewed is printed by `top_skew_packetized` but has no bound in the specification.
- The `hfh_chan` stash holds eight entries as the specification states; with four it would meet its cell line (3,817 cells).
- `make synth`, `make pnr`, `make coverage` and `make formal` were not run on this tree. `make synth` now fails when a target is missed, so it will fail on this tree.
- The deferred source may hold up to six beats in the message pipeline while no live packet is due, and two while one is due. That a live message then waits behind at most one deferred message is argued in the `hfh_arb` unit notes, not proved, and `top_latency_replay` shows it does not hold in every case.
- A frame that ends inside its UDP payload before any beat leaves `hfh_hdr` is counted as a header drop rather than a malformed packet.
- Replay runs one packet at a time per channel, which lowers replay throughput.
- The exactly-once proofs are bounded: `hfh_arb_rules` at depth 10 and the `hfh_arb` engine with the `hfh_gap` wait timers at depth 16, and abc pdr did not converge, so neither is unbounded. The rules proof passed alone in 758 s but hits its 900 s limit when other proofs share the machine. Since the first start went cut-through, the engine proof still passes at depth 16 but took 2,039 s of wall-clock time on a machine loaded near 40, past its 900 s limit. `formal/known_failures` lists both. The check that a sequence is settled after the input stops is reached only in the Verilator run of the same properties, which passes.
- `make coverage` and `make formal` are not part of CI.
