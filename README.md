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

The unit testbenches of every unit but `hfh_arb` pass in full. The top-level suite builds and runs against `hfh_top`, but no top-level test passes yet (see the known issues).

## Build and test

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and reduced builds |
| `make elab` | Yosys with `read_slang` on every unit and the top, checking for latches, loops and bad drivers |
| `make test` | unit testbenches on seeds 1 to 3, then the top-level suite |
| `make ci` | what CI runs |
| `make model` | protocol models with rumur, outside CI |
| `make synth` | synthesis at full size |
| `make pnr` | OpenROAD flow on the reduced build (1,024 instruments, 4 venues, 16 channels) |

A single unit testbench runs with `make unit-<unit>`, for example `make unit-hfh_arb`.

The installed tools are Verilator 5.052, Yosys with the slang front end, Icarus Verilog, Verible, SymbiYosys, rumur, Python 3 with scapy, and tshark. scapy comes from PyPI, and rumur and tshark are Debian packages.

## Results

| Target | Required | Measured | Make target |
|---|---|---|---|
| Throughput | no ingress drop over 100,000 messages per seed, A and B on all four ports, 24-byte messages back to back at line rate | not measured: `top_throughput` fails against the current `hfh_arb` | `make -f dv/top/top.mk measure` |
| Latency | at most 40 core cycles from the receive-FIFO write of a message's last word to record `tvalid`, sink ready | not measured: `top_latency` fails against the current `hfh_arb` | `make -f dv/top/top.mk measure` |
| Recovery | every affected record reissued within 40,000 core cycles after a gap at 50% offered load | not measured: `top_recovery` fails against the current `hfh_arb` | `make -f dv/top/top.mk measure` |
| Area per venue entry | at most 136 bits | 133 bits of entry, stored in 133 bits of macro width (3 x 39 + 2 x 8, from the RAM wrapper's plan) | `make synth` (not run to its end) |
| Standard cells | under 120,000 outside the macros at full size | not measured | `make synth` |
| Coverage | 90% of RTL lines and branches | not met: 60.9% of lines and 63.1% of branches, with `hfh_arb` at 0% because its testbench failed; the other units reach 99.2% and 97.8% | `make coverage` |
| Mutants | 30 drawn, at most 2 survivors waived | 25 rows in the table (`hfh_arb` not yet drawn), every one killed | `make mutants` |
| Layout | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | not run | `make pnr` |

## Known issues

- No top-level test passes yet. With the `hfh_arb` of this landing they stop at `hfh_arb` assertions or mismatch the reference model, so no end-to-end figure is measured. The tests stay in the suite and are listed in `dv/known_failures.txt`.
- The `hfh_arb` unit testbench stops at the `hfh_arb_port` assertion "owed end operations overflow" in a line-rate test, and `arb_cap_starvation` (one channel in a long hole starves another channel's in-sequence packets) and `arb_trim_line_rate` (A and B packetized differently at line rate stall an ingress port) fail. The whole testbench is listed in `dv/unit/hfh_arb/known_failures`, and the `hfh_arb` share of the mutants is not drawn until its tests pass.
- `hfh_arb` drops split's abort reports for replay packets, so a record's replay frontier does not move back when a replayed packet is malformed or ends early.
- `hfh_arb` declares on a stale declare command without checking that the hole is at least one wait window old.
- `EVENT_SESSION` carries the old session's end in `lo` and `hi`, because the hole event has no field for the new session's first sequence.
- When several channels' wait windows expire in one cycle, the later declarations come after their exact expiry cycle.
- The statistics engine folds one increment every two cycles. Bursts of distinct counters beyond what the per-source queues hold are lost and counted in `REG_STATUS[31:16]`.
- `CHAN_NEXT` and `CHAN_STATE` read as zero, and `STAT_INIT_DROP` never counts, because the receive ports refuse frames while the book initializes.
- The direct instrument map is stored in 256 `fakeram_512x8` macros at full size, which is area-efficient but hard to place.
- The hazard-forwarding proofs are bounded (depth 12 for the venue banks, 16 for the consolidated bank) and take about 12 minutes each, so `make formal` is outside CI. The exactly-once proof at two channels with 8-bit sequences is not written.
- `make coverage` misses its 90% target, `make synth` and `make pnr` have not been run to their end, and the latency, throughput and recovery figures are not measured.
