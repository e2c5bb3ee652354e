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

Every unit testbench passes on seeds 1 to 3, with one listed known failure in the `hfh_arb` testbench. The top-level suite runs 53 tests against a behavioral reference model on seed 1. The three tests listed in `dv/known_failures.txt` fail there.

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
| `make pnr` | OpenROAD flow on the reduced build (1,024 instruments, 4 venues, 16 channels) |

A single unit testbench runs with `make unit-<unit>`, for example `make unit-hfh_arb`.

CI (`.ci/run`, which calls `make ci`) runs lint, elab, every unit testbench on seed 1, the whole top-level suite on seed 1 and the mutants. `make test` runs the unit testbenches on seeds 1 to 3. The top-level suite generates its load feeds per seed at reduced message counts: 10,000 messages for `top_throughput` and `top_throughput_offsets`, 16,000 for `top_recovery`, 4,000 for `top_session_start_all` and 8,000 for the other load tests. `make -f dv/top/top.mk measure` runs `top_throughput`, `top_throughput_offsets`, `top_latency` and `top_recovery` on seeds 1 to 3 with 100,000 messages, and is not part of CI. Verilator models are compiled through ccache when it is installed, which `.ci/run` does, so each mutant copy recompiles only what its changed line touches.

The installed tools are Verilator 5.052, Yosys with the slang front end, Icarus Verilog, Verible, SymbiYosys, rumur, Python 3 with scapy, and tshark. scapy comes from PyPI, and rumur and tshark are Debian packages.

## Results

| Target | Required | Measured | Make target |
|---|---|---|---|
| Throughput | no ingress drop over 100,000 messages per seed, A and B on all four ports, 24-byte messages back to back at line rate | met: `top_throughput` and `top_throughput_offsets` had no drop over 100,000 messages on seeds 1 to 3 (seeds 1 and 2 measured one `hfh_hdr` area change and the testbench reset fix before this tree, seed 3 on it) | `make test` (10,000 messages, seed 1), `make -f dv/top/top.mk measure` for 100,000 |
| Latency | at most 40 core cycles from the receive-FIFO write of a message's last word to record `tvalid`, sink ready | not met: `top_latency` min 26, median 31, 99th percentile 73, maximum 91 over 7,240 messages on seed 1, and first messages of a packet median 37, maximum 74 (maxima 97 and 79 on seeds 2 and 3 in `make -f dv/top/top.mk measure`); `top_latency_release` maximum 151 and `top_latency_replay` maximum 49 for live messages outside holes; the first packets of `top_session_start_all` median 31, maximum 40. The stage budget of the unloaded path totals 32 cycles and the fastest message measured takes 26 | `make test` (`top_latency`, `top_latency_release`, `top_latency_replay`, `top_session_start_all`) |
| Recovery | every affected record reissued within 40,000 core cycles after a gap at 50% offered load | met: 27,506, 27,650 and 27,546 cycles on seeds 1 to 3 | `make test` (`top_recovery`), `make -f dv/top/top.mk measure` |
| Area per venue entry | at most 136 bits | met by construction: 133 bits, stored in 117 bits of 39-bit macros per venue and 16 bits per venue in the shared bank (133.6 bits of macro width per entry) | `make synth` (not run on this tree) |
| Standard cells | under 120,000 outside the macros at full size | not met: the units alone add up to about 457,000 (table below); `make synth` was not run to its end on this tree | `make unit-timing`, `make synth` |
| Core clock | 600 MHz at the slow corner | not met: every unit but `hfh_arb` meets 600 MHz alone, and `hfh_arb` has -2,389 ps worst setup slack alone; the whole block was not timed on this tree | `make unit-timing`, `make synth` |
| Receive clocks | 390.625 MHz at the slow corner | met by `hfh_rx` alone (+927 ps); the whole block was not timed on this tree | `make unit-timing`, `make synth` |
| Coverage | 90% of RTL lines and branches | not run on this tree; a partial run on the tree before this rework gave lines 98.5% and branches 97.2%, with 4 of 139 cover points never hit, so the target reported FAIL (known issues) | `make coverage` |
| Mutants | 30 drawn, at most 2 survivors waived | met: 30 rows, 29 killed and 1 waived (`hfh_csr`, equivalent by inspection, not proved with eqy), in `.ci/run` on the tree before the `hfh_hdr` area change and the testbench reset fix; the two `hfh_hdr` rows were rerun on this tree and killed. Two `hfh_fld` rows whose lines are gone were replaced by two new draws | `make mutants` |
| Layout | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | not run: the reduced build is far past the size the flow routes in a few hours | `make pnr` |

Cells and worst setup slack of each unit synthesized alone at full size (`make timing-<unit>`, ASAP7 cells outside the macros, slow corner), against the lines of the area plan in `doc/architecture.rst`:

| Unit | Line | Before the rework | Now | Worst slack now (ps) |
|---|---|---|---|---|
| `hfh_rx`, each of 4 | 2,000 | 3,055 | 1,169 | +927 |
| `hfh_hdr`, each of 4 | 3,000 | 4,258 | 3,262 | +506 |
| `hfh_chan` | 4,000 | 8,302 | 4,971 | +634 |
| `hfh_arb` | 22,000 | 295,848 | 279,035 | -2,389 |
| `hfh_gap` | 7,000 | 75,694 | 26,110 | +182 |
| `hfh_split` | 9,000 | 61,041 | 29,855 | +92 |
| `hfh_fld` | 10,000 | 25,172 | 23,002 | +115 |
| `hfh_sym` | 6,000 | 22,260 | 15,194 | +278 |
| `hfh_book` | 20,000 | 51,874 | 33,322 | +182 |
| `hfh_sweep` | 2,000 | 5,035 | 1,264 | +889 |
| `hfh_out` | 4,000 | 10,488 | 3,583 | +774 |
| `hfh_csr` | 6,000 | 79,881 | 23,341 | +618 |
| total | 111,000 | about 665,000 | about 457,000 | |

Each figure was taken on its unit's own tree before the units were merged. The RAM grid wrapper now selects a row one-hot, which lowers the cells of every unit with multi-row RAMs, and only `hfh_book` and `hfh_out` were measured with it. The "before" figures were measured at the start of the rework, and the last whole-block `make synth` (611,779 cells, -2,247 ps) is older than all of them. Macros by unit are in `doc/architecture.rst`.

## Known issues

- The block is about four times its cell budget. `hfh_arb` is 279,035 cells against 22,000: its four live port paths stage beats in flops and repack bytes, the decision engine's rules are procedural blocks over a wide state word, and the buffer writers and release reader keep their queues in flops. The cut-through first session grew the engine and rules from 75,854 to 92,327 generic cells, because its new paths also write at run-time indices. A port path without staging flops or repacking was built (197,672 cells, -2,285 ps) but is not in this tree: with it `top_four_ports_ab` ends packets with abort marks, and together with the present framer `top_cfg_change`, `top_arb_modes` and `top_fill_before_expiry` see corrupted messages. `hfh_gap` (26,110), `hfh_split` (29,855), `hfh_fld` (23,002), `hfh_sym` (15,194), `hfh_book` (33,322) and `hfh_csr` (22,911) meet 600 MHz alone but are 1.7 to four times their lines, and `hfh_hdr` (3,262) and `hfh_chan` (4,971) are over theirs.
- `hfh_arb` misses 600 MHz alone by 2.4 ns on the path from a port walker's state through staging to `pay_beat_ready`.
- The latency target is not met. With the first session cut-through, the session-start backlog is gone and `top_latency` has a median of 31 cycles, but 1% of messages take over 73 cycles and the maximum is 91. That tail has not been traced. Buffer releases and replay hold up live messages of other channels beyond the target (`top_latency_release` 151, `top_latency_replay` 49).
- A header can wait up to six cycles for the decision engine when four headers arrive together, against two in the plan, because every decision reads and writes the channel's state word in one single-port RAM.
- The replay source in `hfh_arb` still runs a message walker of its own (about 7,000 generic cells), because it must tell which replayed packets `hfh_split` will report as aborted or malformed.
- `top_ce_reuse_extends_record`: a packet cut by an FCS error before any message was delivered does not start its own wait window, so its range is declared only with the next hole. The declared range [21, 24) on seed 1 shows that the report of the cut packet reached `hfh_arb` only with the next frame on the port, about 1,800 cycles after the cut.
- `arb_abort_line_rate` in the `hfh_arb` testbench loses 4 and 2 beats at ingress on seeds 2 and 3, where aborts at line rate on all four ports open holes and the packets stored behind them share one RAM port with the overflow rows, the store writers and the reader.
- A first start that another session replaces before it has taken hold is reported ahead of the session change but not counted in `STAT_CHAN_SESSIONS`.
- The later-decided packet's wait with lines packetized differently and skewed is printed by `top_skew_packetized` but has no bound in the specification.
- The `hfh_chan` stash holds eight entries as the specification states; with four it would meet its cell line (3,817 cells).
- `make synth` and `make pnr` were not run on this tree, and `make formal` was run only in part (below). `make synth` fails when a target is missed, so it will fail on this tree.
- `make coverage` was last run on the tree before this rework and did not finish: over every unit testbench and 26 of the 51 top-level tests it gave lines 98.5%, branches 97.2% and 135 of 139 cover points (`arb_replay_beside_live`, `csr_irq_set_and_clear`, `csr_read_meets_write` and `gap_event_declared_at_cap` never hit). Six exclusion ranges of `dv/cover/exclusions.txt`, among them those of `hfh_csr`, no longer match their lines.
- The deferred source may hold up to six beats in the message pipeline while no live packet is due, and two while one is due. That a live message then waits behind at most one deferred message is argued in the `hfh_arb` unit notes, not proved, and `top_latency_replay` shows it does not hold in every case.
- A frame that ends inside its UDP payload before any beat leaves `hfh_hdr` is counted as a header drop rather than a malformed packet.
- Replay runs one packet at a time per channel, which lowers replay throughput.
- The exactly-once proofs are bounded: `hfh_arb_rules` at depth 10 and the `hfh_arb` engine with the `hfh_gap` wait timers at depth 16, and abc pdr did not converge, so neither is unbounded. Both hit their 900 s limit on a loaded machine without a counterexample (the engine proof passed in 2,039 s with a longer limit), and `formal/known_failures` lists them. Both harnesses now take a session's start from its report to `hfh_gap`, which is weaker than checking the start itself (`doc/formal.rst`). The check that a sequence is settled after the input stops is reached only in the Verilator run of the same properties, which passes.
- `make coverage` and `make formal` are not part of CI.
