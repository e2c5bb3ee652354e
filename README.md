# Huasco-FH

Huasco-FH is a market-data feed handler block for a trading NIC ASIC, written in SystemVerilog. It takes four 25GbE receive ports carrying 64 sequenced multicast channels, each on an A and a B line, and keeps a consolidated top-of-book for 8,192 instruments across 8 venues. Duplicates are dropped before decoding, a gap marks stale only the sides its channel could have touched, and replay from host software recovers them. Records and gap events leave on two AXI4-Stream outputs, and the host configures the block over AXI4-Lite.

```
 4 x 25GbE MAC --> hfh_rx --> hfh_hdr --> hfh_arb --> hfh_split --> hfh_fld --> hfh_sym --> hfh_book --> hfh_out --> records
                              hfh_chan    |  ^ 16 KiB                                        ^     |
 replay (host) ---------------------> hfh_gap --> events                               hfh_sweep   +--> irq, AXI4-Lite (hfh_csr)
```

The interface specification is `doc/interface.rst`, the design notes are `doc/architecture.rst`, and the review of the plan is `doc/design_review.rst`. Software uses the register header `sw/hfh_regs.h`.

## Features

No feature works end to end yet. The shared package `rtl/hfh_pkg.sv` (configuration, types, record, event and template layouts, register map, statistics ids), the single-port RAM wrapper with its ASAP7 fakeram models, the synchronizers and the flop FIFO exist.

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

| Target | Required | Measured |
|---|---|---|
| Throughput | no ingress drop over 100,000 messages per seed, A and B on all four ports, 24-byte messages back to back at line rate | not measured |
| Latency | at most 40 core cycles from the receive-FIFO write of a message's last word to record `tvalid`, sink ready | not measured |
| Recovery | every affected record reissued within 40,000 core cycles after a gap at 50% offered load | not measured |
| Area per venue entry | at most 136 bits | not measured |
| Standard cells | under 120,000 outside the macros at full size | not measured |
| Coverage | 90% of RTL lines and branches | not measured |
| Mutants | 30 drawn, at most 2 survivors waived | not measured |
| Layout | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | not measured |

## Known issues

- Units not yet built: every unit from `hfh_rx` to `hfh_csr`, and the top level.
- Protocol models pending: the message model of sequencing, gaps, epochs and replay, and the book pipeline model, have not been run.
- No unit or top-level test exists, so `make test` checks nothing yet.
- Formal proofs, coverage, mutants, synthesis and layout have not been set up or run.
