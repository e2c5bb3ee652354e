==============================
Huasco-FH architecture notes
==============================

Huasco-FH is built as one decode pipeline fed by four receive ports and a replay port, with the sequencing decision made before anything is decoded. Duplicates and overlaps are cut at packet level in ``hfh_arb``, so the shared message pipeline only sees unique data. The book keeps one 133-bit entry per instrument per venue in single-port SRAM and computes the consolidated view on every operation. Staleness is tracked with per-channel epochs checked at read time, so a gap costs one bit flip at once and a background sweep later.

Sizes, encodings and port behaviour are in the interface specification.

Block diagram
=============

::

   rx_clk[0..3] domains          | core clock domain
                                 |
   MAC0 --> hfh_rx0 ==FIFO==>    | hfh_hdr0 --+
   MAC1 --> hfh_rx1 ==FIFO==>    | hfh_hdr1 --+--> hfh_arb ------------------+
   MAC2 --> hfh_rx2 ==FIFO==>    | hfh_hdr2 --+    |  ^  | walkers, staging   |
   MAC3 --> hfh_rx3 ==FIFO==>    | hfh_hdr3 --+    |  |  | 16 KiB buffer      |
                                 |    |            |  |  v                    |
                                 |  hfh_chan       |  | merged 128-bit stream |
                                 |  (match table)  v  |                       |
   replay port ----------------->|-------------> hfh_gap --> event stream     |
                                 |      hole events, declares, replay admit   |
                                 |                    ^                       v
                                 |                    | outcomes        hfh_split
                                 |                    |                       |
                                 |  hfh_out <------- hfh_book <-- hfh_sym <-- hfh_fld
                                 |    |  ^  reissue    ^   |
                                 |    |  +-------------+   +--> hfh_sweep
                                 |    v                         (init, passes)
                                 |  record stream
                                 |
                                 |  hfh_csr: AXI4-Lite, tables, statistics, irq

The double line is the only crossing between clock domains. Everything to its right runs on the core clock.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Unit
     - Job
     - Storage
   * - ``hfh_rx``
     - Receive FIFO per port, frame-start counter and timestamp, abort marks for FCS errors, overflow and reset
     - flop FIFO
   * - ``hfh_hdr``
     - Ethernet, VLAN, IPv4 and UDP checks, match lookup, payload realigned to byte 0
     - none
   * - ``hfh_chan``
     - Two-hash match table of destination address and port, shared by the four parsers, host insert and delete
     - one SRAM
   * - ``hfh_arb``
     - Per-channel ``next`` and sessions, header decisions, message walkers, ahead buffer, per-channel ordering, token insertion, merge into the 128-bit stream
     - channel state SRAM, buffer SRAM
   * - ``hfh_gap``
     - Wait timers, gap records, replay admission, record closure, the event stream
     - record SRAM, configuration and token register files, deadlines in flops
   * - ``hfh_split``
     - Message framing by template, one context per source, abort reports
     - context registers, register files for the message beats and packet fields
   * - ``hfh_fld``
     - Type lookup, field extraction, decimal normalization
     - type-table SRAM
   * - ``hfh_sym``
     - Instrument map, direct for locates and cuckoo hash for tickers
     - map SRAM, two ticker SRAMs
   * - ``hfh_book``
     - Nine banks read and written on alternate cycles, liveness check, compare tree, hazard table, token outcomes
     - nine SRAMs, per-channel bits in flops
   * - ``hfh_sweep``
     - Initialization walk and stale passes in idle book slots
     - walk pointer and pass state
   * - ``hfh_out``
     - Record formatting, change filter, skid buffer, dirty FIFO, reissue requests, marker outcomes to ``hfh_gap``
     - dirty FIFO SRAM
   * - ``hfh_csr``
     - AXI4-Lite decode, channel and template registers, table commands, statistics engine, interrupt
     - statistics SRAM and channel counter banks, channel configuration RAM, template register file, templates in flops

Clocks and resets
=================

Each receive port has its own clock and reset. Everything else runs on the core clock, including AXI4-Lite, the replay port, both output streams and the PTP time. The receive FIFO is the only data crossing. Its write side counts frame starts in a Gray-coded counter that is synchronized into the core domain, and the core side samples the PTP time when the count moves, so the stamp does not depend on how long the FIFO waits.

Each reset reaches its own domain through ``hfh_reset_sync``, and each receive reset and the core reset also cross into the other side of that port. A port is flushed when either side enters reset and stays idle until both sides are out of reset and have seen each other's release. The core side closes any open frame with its own abort mark, and the receive side, which keeps a frame-in-progress bit in its own domain, discards the rest of a frame it was in. This is what keeps a one-sided reset from reading stale FIFO entries as data.

Data path
=========

``hfh_hdr`` works on 64-bit beats at one beat a core cycle, which is faster than the 390.625 MHz receive rate, so each port's FIFO drains between frames. The parsers share ``hfh_chan`` through a small round-robin arbiter, one lookup per frame.

``hfh_arb`` decides a packet from the raw payload word that carries the count field, because the decision has to be ready before the first message's last word. One decision engine serves the four ports and takes a decision every two cycles. Each port then runs a message walker that follows the template's length field and removes the messages that the decision trims, so overlapping packets from the two lines cost bandwidth only for what they deliver. The walker also packs the 64-bit beats into 128-bit beats.

The merge has five sources, the four ports and a deferred source that carries buffer releases and admitted replay. Live ports have priority. Deferred beats enter only on credit from the message pipeline, so a live message waits behind at most one deferred message. A channel has at most one packet in flight into ``hfh_split``, checked when the packet's first delivered message reaches the merge. A busy channel's packet waits in port staging and goes to the buffer only if staging would overflow.

The ahead buffer is one 256-bit single-port SRAM organized as 256-byte pages linked per channel, with a free list. Writes are bounded by the unique data rate (50 Gb/s) and reads by the merge (76.8 Gb/s), and together they fit in the 153.6 Gb/s of one 256-bit port at the core clock.

Tokens are single beats in the merged stream with ``desc.token`` set. They pass through ``hfh_split``, ``hfh_fld`` and ``hfh_sym`` in order with messages, so the book sees each channel's token exactly between the messages before and after the hole.

Message pipeline
================

``hfh_split`` keeps a context per source and emits one framed message a cycle, with its first 64 bytes as the field window. ``hfh_fld`` gathers the fields of each message and reads the type table as it takes the message, one message a cycle, and sends the key of each message to ``hfh_sym`` in the next cycle. The bid and ask of a book-bound message then pass one shared normalizer on two cycles, which multiplies by 10,000, 100 and 10 by shift-and-add in carry-save form and finishes with one add. This covers scales 0 to 7 with no multiplier. ``hfh_sym`` reads the direct map or both ticker tables in the cycle it takes the key, while the prices are scaled, joins each result with its prices and forwards one update every two cycles to the book.

Gap control
===========

``hfh_arb`` owns ``next``, sessions, holes and the buffer, and reports every hole change to ``hfh_gap`` as a ``hole_evt_t``. ``hfh_gap`` runs the wait timers and sends ``declare_cmd_t`` back when one expires, so a window expiry and a fill are resolved in ``hfh_arb`` in one place. Tokens go from ``hfh_arb`` into the stream, their outcomes come back from ``hfh_out`` as ``outcome_t`` once every earlier record has left, and only then does ``hfh_gap`` emit the events and open or close records. Each state that owes an event holds a reserved slot in the event FIFO before it is entered.

RAMs
====

Every array goes through ``hfh_ram_sp``. Arrays of 4,096 bits or less are flops. Larger ones are built by the wrapper from the ASAP7 fakeram macros, choosing the cheapest kind for the width, or whole columns of one kind plus the remainder in another. The 133-bit venue entry keeps 117 bits in three ``fakeram7_2048x39`` columns of its venue bank, and the other 16 bits of all eight venues share one bank of 128 bits, which comes to 133.6 bits of macro width per entry. The table gives the wrapper's choice for the full build. Widths marked planned depend on the unit's own layout.

.. list-table::
   :header-rows: 1
   :widths: 12 22 18 48

   * - Unit
     - Array
     - Depth × width
     - Macros
   * - ``hfh_chan``
     - match slots, one RAM per bank and slot
     - 4 of 64 × 56
     - 8 ``fakeram7_64x28``, placed through ``hfh_ram_grid`` directly
   * - ``hfh_arb``
     - ahead buffer
     - 512 × 256
     - 2 ``fakeram7_256x256``
   * - ``hfh_arb``
     - channel state and configuration, buffer tables, event FIFO, token queue and port template maps
     - register files of 64 and 32 rows
     - 19 ``fakeregfile_64x64`` and 20 ``fakeregfile_32x46`` in all, as counted by ``make synth``
   * - ``hfh_gap``
     - gap records (planned)
     - 256 × 256
     - 1 ``fakeram7_256x256``
   * - ``hfh_fld``
     - type table
     - 256 × 24
     - 1 ``fakeram7_256x32``
   * - ``hfh_sym``
     - direct map
     - 4,096 × 224
     - 12 ``fakeram7_2048x39``
   * - ``hfh_sym``
     - ticker table, two of them
     - 2,048 × 312, 1,280 rows used
     - 8 ``fakeram7_2048x39`` each
   * - ``hfh_book``
     - venue bank, eight of them
     - 8,192 × 117
     - 12 ``fakeram7_2048x39`` each
   * - ``hfh_book``
     - shared bank
     - 8,192 × 128
     - 12 ``fakeram7_2048x39`` and 32 ``fakeram_512x8``
   * - ``hfh_book``
     - consolidated bank, view and dirty bit
     - 8,192 × 155
     - 16 ``fakeram7_2048x39``
   * - ``hfh_book``
     - trigger bank, 134 bits padded to whole columns
     - 8,192 × 156
     - 16 ``fakeram7_2048x39``
   * - ``hfh_out``
     - dirty FIFO, three instruments a word
     - 2,731 × 39
     - 2 ``fakeram7_2048x39``
   * - ``hfh_csr``
     - statistics
     - 1,152 × 64
     - 5 ``fakeram_256x64``
   * - ``hfh_csr``
     - channel counter banks, 9
     - 64 × 20 to 64 × 60
     - 9 ``fakeregfile_64x64``
   * - ``hfh_csr``
     - channel configuration
     - 64 × 76
     - fakeram macros chosen by the RAM wrapper
   * - ``hfh_csr``
     - templates
     - 8 × 172
     - 4 ``fakeregfile_32x46``

The host copy of the channel configuration (64 × 76 bits) sits in a RAM in ``hfh_csr``, which broadcasts every written word, and every channel's reset value after a core reset, to the units that keep their own copy beside their per-channel state. Templates (8 × 172 bits) are held the same way. Their host copy sits in a register file in ``hfh_csr``, one template a row, which broadcasts the whole template after every word write, and every template's reset value after a core reset, to the units that keep the fields they use. The template flops in ``hfh_csr`` only drive the template outputs that the units still read, and they go once every reader keeps its own fields. The direct map is the largest array by macro count, and its initialization sets the length of the initialization walk. Packing several entries per word would shorten both, and that choice is left to ``hfh_sym``.

Book
====

The book runs one operation every two cycles. Even cycles read the instrument's entry from all nine banks, and odd cycles write the banks that changed. The banks are separate macros, so one odd cycle can write venue entries of one operation and the consolidated entry of an older one.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 0
     - wait for the next read slot
   * - 1
     - read all nine banks
   * - 2
     - bank data out, hazard table lookup by instrument
   * - 3
     - merge forwarded entries, read-time liveness check
   * - 4
     - modify, with the replay rule, halts and the write from another channel
   * - 5 to 7
     - compare tree of 4, 2 and 1 comparators per side, each carrying price, summed size and venue mask
   * - 8
     - consolidated result, change check against the stored view, writes and record out

The hazard table holds the entries of every operation between its read and its last write, about four operations at this rate, keyed by instrument. A later operation on the same instrument takes the newest forwarded data at stage 3 instead of the bank read, so back-to-back updates of one instrument run at full rate. A sweep step can change state bits of several venue entries at once, so a hazard entry covers the whole instrument and not only one venue. The hazard pipeline must be equivalent to applying operations one at a time, which is proved formally.

``E[c]``, ``merge_stale[c]`` and ``fresh[c]`` are flops in the book, because every operation checks all of them for eight venues in one stage. Tokens are decided at stage 4 with the same ordering as messages. The outcome travels to ``hfh_out`` as a marker in the record pipeline.

Operations are chosen by priority: message updates and tokens first, then reissues and host book reads, then sweep steps. Every operation, a reissue included, reads all nine banks and runs the liveness check and the compare tree, because a flip or a merge changes liveness without writing a bank.

Output
======

The book never waits for the record sink. ``hfh_out`` gives the book a credit per free skid entry. Without credit the book sets the instrument's dirty bit in the consolidated entry, which it writes anyway, and pushes the instrument into the dirty FIFO when the bit goes from 0 to 1. The FIFO therefore never holds an instrument twice and one entry per instrument is enough. When the sink drains, ``hfh_out`` requests reissues in FIFO order, and each one recomputes the view and clears the bit.

Configuration and statistics
============================

``hfh_csr`` serves one AXI4-Lite access at a time. Table commands go to the owning unit as one ``host_req_t`` and come back as one ``host_rsp_t``. Units apply them in spare cycles. Counters live in SRAM. Units pulse ``stat_inc_t`` increments on lanes that each name a known set of counters. Global and port counters gather in fixed counters of a few bits, one per counter and shared by the lanes that name it, and the statistics engine folds their counts into the SRAM with one read-modify-write every two cycles. Channel counters keep their low 16 bits in register-file banks with one row per channel and up to three indices per row, which hand their carries to the same engine.

Unit notes
==========

Each unit's designer records its pipeline depths, RAM geometry, internal encodings and any deviation from these notes in its section when the unit lands.

hfh_rx
------

One instance per port. The FIFO write side runs on the receive clock and never applies backpressure once out of reset. FCS errors, overflow and reset mid-frame all end the frame with the same abort mark on its last beat.

hfh_hdr
-------

One instance per port. It holds the frame until the headers are checked and the match lookup has answered, so a failed frame leaves no payload behind it, and then streams the UDP payload realigned to byte 0 with the packet's channel, line and stamp.

hfh_chan
--------

A 128-row table of two slots each in two banks, indexed by two XOR hashes, and an eight-entry stash whose entries move along a ring. Both banks are read in the same cycle, so it answers one lookup a cycle. Inserts place a key in the emptier candidate row and never move other keys.

hfh_arb
-------

The central unit of sequencing. It makes one header decision every two cycles, stores provisional and ahead packets in the paged buffer, trims with per-port walkers, keeps the per-channel order, places tokens and merges five sources into the 128-bit stream. This unit has its own testbench.

hfh_gap
-------

It runs one wait timer per channel against the exact expiry rule, keeps up to four gap records per channel in SRAM, admits replay at each record's frontier, and turns token outcomes into events in the specified order.

hfh_split
---------

It keeps a context per source, holds the beats of each source's partial message in register files, and emits one framed message or token a cycle. It reports aborted and malformed packets with ``k``, ``e`` and whether anything was delivered.

hfh_fld
-------

The type-table read and every field gather run in the cycle a message is taken, so type filtering runs at one message a cycle. A book-bound message spends two cycles in the normalizer, bid first, and its key goes to ``hfh_sym`` with the bid. Price scaling takes one carry-save cycle and one add for bid and ask alike, and flags overflow past 36 bits. Sizes saturate at 24 bits.

hfh_sym
-------

Locates go through the direct map. Tickers go through two bucketed cuckoo tables and an eight-entry stash. The tables are read in the cycle the key arrives, ahead of the prices, and up to eight results wait for their prices. During a host insert the key in motion is compared on every lookup, so no lookup misses a key that is present.

hfh_book
--------

Eleven banks on alternate read and write cycles (eight venue banks, the shared bank, the consolidated bank and the trigger bank), the liveness check, the compare tree, the hazard table and the per-channel epoch bits. This unit has its own testbench and a formal proof of the hazard forwarding.

hfh_sweep
---------

It walks every instrument once after reset to initialize the banks, then runs stale passes with one walk pointer shared by all sweeping channels, in the book slots left idle.

hfh_out
-------

It formats records, applies the per-channel change filter, holds four skid entries, runs the dirty FIFO and reports token outcomes to ``hfh_gap`` when their markers leave.

Records and markers are queued apart. A marker is due once every record the book sent before it has completed its handshake, and ``hfh_gap`` takes due markers in book order from a 20-entry marker queue in a register file. A record never waits for a marker, so with the sink ready it leaves the cycle after the book sends it, and the book conflates only under the sink's backpressure. Markers that are not yet due are counted in eight 5-bit counters, one for each value of the wrapping count of records entered, and in every cycle the markers counted at the present count of records left become due at once.

The marker queue is sized from the tokens that can be outstanding, because a channel can have several:

* 8 in the token table and the intake register of ``hfh_gap``, which never hold more together,
* 10 whose hole events ``hfh_arb`` still holds (8 in its event FIFO, one in its output register and one in the spare).

These 18 and two entries for the credit margin make 20, so ``marker_credit`` never falls and the book never holds a token for ``hfh_out``.

hfh_csr
-------

It decodes AXI4-Lite into the register regions, holds channel configuration and templates, sequences table commands, runs the statistics engine and drives the interrupt. A write of a channel word is a read-modify-write of its RAM, answered when the merged word is stored. A write of a template word reads the whole template from its register file, stores it with the merged word, and broadcasts it with the write response. The units that read a channel's configuration (``hfh_arb`` and ``hfh_gap``) keep their own copies from the broadcast, and the packet descriptor carries what the decode units need, so no configuration array leaves ``hfh_csr``.
