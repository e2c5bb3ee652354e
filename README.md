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

Every unit testbench passes on seeds 1 to 3, with one listed known failure in the `hfh_arb` testbench. The top-level suite runs 53 tests against a behavioral reference model on seed 1. The four tests listed in `dv/known_failures.txt` fail there.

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

On a clean clone with an empty HOME, `.ci/run` pinned to two cores (`taskset -c 0,1`) passed in 40 minutes (2,402 s), on the tree with the `hfh_fld` and `hfh_sym` rebuild described under known issues, while other builds ran on the machine's other cores. The mutants took most of it, five of them rebuilding `hfh_arb` at about five minutes each. On this tree, `.ci/run` on six cores ran lint, elab, the unit testbenches and the top-level suite in 16.5 minutes, where `top_latency_replay` failed before it was listed again; the mutants of this tree that differ from that run were run alone.

The installed tools are Verilator 5.052, Yosys with the slang front end, Icarus Verilog, Verible, SymbiYosys, rumur, Python 3 with scapy, and tshark. scapy comes from PyPI, and rumur and tshark are Debian packages.

## Results

| Target | Required | Measured | Make target |
|---|---|---|---|
| Throughput | no ingress drop over 100,000 messages per seed, A and B on all four ports, 24-byte messages back to back at line rate | met: `top_throughput` and `top_throughput_offsets` had no drop over 100,000 messages on seeds 1 to 3 (seeds 2 and 3 on a build with the same RTL and the testbench before the latency trace, seed 1 on this tree). With the `hfh_fld` and `hfh_sym` rebuild also in, they dropped 6, 10 and 3 frames on seeds 2 and 3, so that rebuild is not in this tree (known issues) | `make test` (10,000 messages, seed 1), `make -f dv/top/top.mk measure` for 100,000 |
| Latency | at most 40 core cycles from the receive-FIFO write of a message's last word to record `tvalid`, sink ready | not met: `top_latency` min 26, median 30, 99th percentile 72, maximum 89 over 7,240 messages on seed 1, and first messages of a packet median 35, maximum 72 (maxima 95 and 79 on seeds 2 and 3); `top_latency_release` maximum 135 and `top_latency_replay` maximum 41 for live messages outside holes; the first packets of `top_session_start_all` median 29, maximum 38. The stage budget of the unloaded path totals 32 cycles and the fastest message measured takes 26 | `make test` (`top_latency`, `top_latency_release`, `top_latency_replay`, `top_session_start_all`) |
| Recovery | every affected record reissued within 40,000 core cycles after a gap at 50% offered load | met: 27,504, 27,648 and 27,540 cycles on seeds 1 to 3 | `make test` (`top_recovery`), `make -f dv/top/top.mk measure` |
| Area per venue entry | at most 136 bits | met by construction: 133 bits, stored in 117 bits of 39-bit macros per venue and 16 bits per venue in the shared bank. `make synth` on the tree at the start of this rework counted 136.2 bits, but that count also took in banks of `hfh_csr` and `hfh_chan` named like the book's. The report now counts the book alone and gives 133.6 bits on the same netlist | `make synth` |
| Standard cells | under 120,000 outside the macros at full size | not met: `make synth` gave 496,373 on the tree at the start of this rework; the units of this tree add up to about 437,600 alone (table below) | `make synth`, `make unit-timing` |
| Core clock | 600 MHz at the slow corner | not met: `make synth` on the tree at the start of this rework gave -3,040.5 ps, on a path from an `hfh_arb` port walker into the registered `beat_ready` of `hfh_hdr`. Every unit but `hfh_arb` meets 600 MHz alone | `make synth`, `make unit-timing` |
| Receive clocks | 390.625 MHz at the slow corner | met: +1,430.1 ps on each receive clock in `make synth` on the tree at the start of this rework, and `hfh_rx` alone +849 ps on this tree | `make synth`, `make unit-timing` |
| Coverage | 90% of RTL lines and branches | not run on this tree; a partial run on an older tree gave lines 98.5% and branches 97.2%, with 4 of 139 cover points never hit, so the target reported FAIL (known issues) | `make coverage` |
| Mutants | 30 drawn, at most 2 survivors waived | met: 30 rows, 29 killed and 1 waived (`hfh_csr`, equivalent by inspection, not proved with eqy), in `.ci/run` on the tree with the `hfh_fld` and `hfh_sym` rebuild; the four rows of those units were run again on this tree and killed. Four rows of `hfh_gap` and `hfh_chan` whose lines are gone were replaced by four new draws | `make mutants` |
| Layout | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | not run: the reduced build is far past the size the flow routes in a few hours | `make pnr` |

`make synth` maps the full build module by module (`SYNTH_HIERARCHICAL`), because flat it had not left ABC after 80 minutes. On the tree at the start of this rework it ran to its end in 101 minutes, with the machine shared by other builds and the flow at low priority. It was not run on this tree. Its report gives the total, cells by unit against the area plan, macros by unit and shape, stored bits per venue entry and the worst slack of each clock, and it fails when a section is missing or a target is missed.

Cells and worst setup slack of each unit synthesized alone at full size (`make timing-<unit>`, ASAP7 cells outside the macros, slow corner), against the lines of the area plan in `doc/architecture.rst`. Figures in the last two columns were measured on this tree, except those of `hfh_arb`, `hfh_fld` and `hfh_sym`, whose RTL is as it was before this rework:

| Unit | Line | Before the rework | `make synth`, start of this rework | Now | Worst slack now (ps) |
|---|---|---|---|---|---|
| `hfh_rx`, each of 4 | 1,500 | 3,055 | 1,261 | 1,269 | +849 |
| `hfh_hdr`, each of 4 | 3,000 | 4,258 | 3,189 | 2,991 | +603 |
| `hfh_chan` | 4,000 | 8,302 | 5,233 | 3,486 | +471 |
| `hfh_arb` | 24,000 | 295,848 | 313,105 | 279,035 | -2,389 |
| `hfh_gap` | 9,000 | 75,694 | 27,805 | 14,027 | +336 |
| `hfh_split` | 12,000 | 61,041 | 30,591 | 29,855 | +92 |
| `hfh_fld` | 10,000 | 25,172 | 23,717 | 23,002 | +115 |
| `hfh_sym` | 7,000 | 22,260 | 14,892 | 15,194 | +278 |
| `hfh_book` | 20,000 | 51,874 | 35,215 | 27,762 | +203 |
| `hfh_sweep` | 1,500 | 5,035 | 1,221 | 1,264 | +889 |
| `hfh_out` | 3,500 | 10,488 | 3,509 | 3,583 | +774 |
| `hfh_csr` | 6,000 | 79,881 | 23,185 | 23,341 | +618 |
| top | 1,000 | | 100 | | |
| total | 116,000 | about 665,000 | 496,373 | about 437,600 | |

Macros by unit are in `doc/architecture.rst`.

## Known issues

- The block is about 3.6 times its cell budget. `hfh_arb` is 279,035 cells against 24,000: its four live port paths stage beats in flops and repack bytes, the decision engine's rules are procedural blocks over a wide state word, and the buffer writers and release reader keep their queues in flops. The plan in `doc/architecture.rst` replaces it whole (no walkers, one hole and one run per channel, tickets at the merge, replay admitted at its last beat); a rebuild to that plan reached 69,726 cells at +330 ps alone but fails 14 of the top-level tests, so it is not in this tree, and the `hfh_split` and `hfh_gap` interfaces of that plan (replay admission, replay reports, the token queue) are not either.
- `hfh_gap` (14,027 against 9,000), `hfh_split` (29,855 against 12,000), `hfh_fld` (23,002 against 10,000), `hfh_sym` (15,194 against 7,000), `hfh_book` (27,762 against 20,000), `hfh_csr` (23,341 against 6,000) and `hfh_out` (3,583 against 3,500) are over their lines. A rebuild of `hfh_split` to 20,977 cells lengthened the latency tail (`top_latency` maximum 102, `top_latency_release` 180, `top_latency_replay` 41), and a rebuild of `hfh_fld` (18,375) and `hfh_sym` (11,883) made the 100,000-message throughput runs drop frames on seeds 2 and 3 together with the other rebuilt units, so neither is in this tree.
- `hfh_fld`, `hfh_arb` and `hfh_gap` still read the whole template array from `hfh_csr`, which therefore keeps the templates in flops beside its template register file and its template broadcast. `hfh_fld` needs its type-field, price and size offsets in the cycle it takes a message, one cycle before a register file could answer.
- Statistics from one queue per unit folded into the counter SRAM one read-modify-write at a time would lose increments: the specification allows about four per-channel increments a cycle to different channels, and one single-port counter SRAM folds one every two cycles. `hfh_csr` keeps its per-channel banks.
- `hfh_arb` misses 600 MHz alone by 2.4 ns, and the whole block by 3.0 ns in `make synth`, on the path from a port walker's state through staging to `pay_beat_ready` and on into the registered `beat_ready` of `hfh_hdr`. That ready crosses the unit boundary without a register.
- The latency target is not met. `top_latency` has a median of 30 cycles and a maximum of 89 on seed 1 (95 and 79 on seeds 2 and 3). The top testbench prints the stage cycles of the ten slowest messages: they wait ahead of `hfh_split` while the book takes an update every other cycle with the next always waiting, and the stall runs back through `hfh_fld` and `hfh_split` into the merge. Buffer releases hold up live messages of other channels beyond the target (`top_latency_release` 135, `top_latency_replay` 41).
- The offered unique rate of the latency load is about 0.43 messages a cycle against the book's 0.5, so queueing ahead of the book alone makes a tail above 40 cycles. The unloaded path budget (32 cycles) leaves too little for it.
- A header can wait up to six cycles for the decision engine when four headers arrive together, against two in the plan, because every decision reads and writes the channel's state word in one single-port RAM.
- The replay source in `hfh_arb` still runs a message walker of its own (about 7,000 generic cells), because it must tell which replayed packets `hfh_split` will report as aborted or malformed.
- `top_ce_reuse_extends_record`: a packet cut by an FCS error before any message was delivered does not start its own wait window, so its range is declared only with the next hole. The declared range [21, 24) on seed 1 shows that the report of the cut packet reached `hfh_arb` only with the next frame on the port, about 1,800 cycles after the cut.
- `arb_abort_line_rate` in the `hfh_arb` testbench loses 4 and 2 beats at ingress on seeds 2 and 3, where aborts at line rate on all four ports open holes and the packets stored behind them share one RAM port with the overflow rows, the store writers and the reader.
- A first start that another session replaces before it has taken hold is reported ahead of the session change but not counted in `STAT_CHAN_SESSIONS`.
- The later-decided packet's wait with lines packetized differently and skewed is printed by `top_skew_packetized` but has no bound in the specification. `top_packetized_rate` runs A at about 84% of line rate against B at line rate, below a stated sustained rate, because the specification states none for this tree's `hfh_arb`.
- `make synth` took 101 minutes on the tree at the start of this rework, over the 90 minutes it should take, and was not run on this tree. `make pnr` was not run, and `make formal` was run only in part (below).
- `make coverage` was last run on an older tree and did not finish: over every unit testbench and 26 of the then 51 top-level tests it gave lines 98.5%, branches 97.2% and 135 of 139 cover points (`arb_replay_beside_live`, `csr_irq_set_and_clear`, `csr_read_meets_write` and `gap_event_declared_at_cap` never hit). Exclusion ranges of `dv/cover/exclusions.txt` for `hfh_csr` and the rebuilt units no longer match their lines.
- The deferred source may hold up to six beats in the message pipeline while no live packet is due, and two while one is due. That a live message then waits behind at most one deferred message is argued in the `hfh_arb` unit notes, not proved.
- A frame whose UDP payload is empty is still dropped in `hfh_hdr` as a header drop, because no payload beat can carry it.
- Replay runs one packet at a time per channel, which lowers replay throughput.
- The exactly-once proofs are bounded: `hfh_arb_rules` at depth 10 and the `hfh_arb` engine with the `hfh_gap` wait timers at depth 16, and abc pdr did not converge, so neither is unbounded. Both hit their 900 s limit on a loaded machine without a counterexample (the engine proof passed in 2,039 s with a longer limit), and `formal/known_failures` lists them. Both harnesses take a session's start from its report to `hfh_gap`, which is weaker than checking the start itself (`doc/formal.rst`). The check that a sequence is settled after the input stops is reached only in the Verilator run of the same properties. After the `hfh_gap` timer rebuild, `make formal-sva` passes on seeds 1 to 3, and the engine proof was not run again.
- `make coverage` and `make formal` are not part of CI.
