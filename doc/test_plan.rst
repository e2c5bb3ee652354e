=========
Test plan
=========

Huasco-FH is verified at two levels. Every unit has a self-checking testbench of its own in ``dv/unit/<unit>``, driven by tasks and bus-functional models and checked against a model written from the interface specification. The top-level suite in ``dv/top`` drives ``hfh_top`` through MAC models, a replay source, an AXI4-Lite master and two sinks, and checks every record and event against the behavioral reference model (``tb_model.sv``).

Every test runs on the CI seeds 1, 2 and 3 with random initial state (``+verilator+rand+reset+2``), assertions on, random backpressure on every sink, a reset in mid-traffic and a cycle watchdog. A test prints a ``PASS`` line and exits nonzero on failure.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command
     - Runs
   * - ``make unit-<unit>``
     - one unit testbench on every seed
   * - ``make test``
     - every unit testbench, then the top-level suite (``dv/top/top.mk``, target ``top-tests``)
   * - ``make coverage``
     - both again with coverage counters, then the report and the check below
   * - ``make gate-rtl``
     - the gate-level test on the RTL of the reduced build

Features and tests
==================

The table follows the interface specification from the ports inward. A unit test named in italics is a phase of that unit's single testbench run rather than a task of its own. A dash means no test exercises the feature yet.

.. list-table::
   :header-rows: 1
   :widths: 22 18 34 26

   * - Feature
     - Specification section
     - Unit tests
     - Top-level tests
   * - Receive crossing, frame stamps, FCS mark
     - Receive ports
     - hfh_rx *clean traffic*, *line rate with 75% ready*, stamp histogram
     - ``top_one_port``, ``top_four_ports_ab``
   * - Receive FIFO overflow
     - Receive ports, Errors
     - hfh_rx *overflow cuts and drops*
     - \-
   * - Header checks, VLAN, IPv4 options
     - Frame format
     - hfh_hdr *every error kind*, *random frames with 45% errors*
     - ``top_one_port``
   * - Match table lookup and commands
     - Frame format, Hash functions, Table commands
     - hfh_chan *128 random keys*, *update and delete*, *host commands under lookup load*, *structured keys*, *full refusal*
     - ``top_four_ports_ab``
   * - Packet decision, duplicates, trims
     - Packet decision
     - ``arb_in_order``, ``arb_duplicates``, ``arb_trim_overlap``, ``arb_trim_line_rate``
     - ``top_four_ports_ab``, ``top_ab_overlap``
   * - Arbitration modes
     - Channel state
     - ``arb_modes``
     - ``top_arb_modes``
   * - Holes, fill ahead of the buffered run, heartbeats
     - Packet decision, Wait window
     - ``arb_fill_ahead_of_buffer``, ``arb_loss_both_lines``, ``arb_heartbeat``
     - ``top_fill_before_expiry``
   * - Exact expiry of the wait window
     - Wait window
     - ``arb_window_edge``, hfh_gap ``test_expiry``
     - ``top_fill_before_expiry``
   * - Ahead cap and page reserve
     - Ahead buffer
     - ``arb_cap_starvation``
     - ``top_reserve_fill_count``
   * - Provisional packet refused a page part-way
     - Ahead buffer, Provisional packets
     - ``arb_ahead_refused``
     - \-
   * - Sessions, lagging line, provisional packets
     - Sessions, Provisional packets
     - ``arb_session_skew``, ``arb_corrupt_session``
     - ``top_session_skew``, ``top_first_abort_before``, ``top_first_abort_after``, ``top_session_start_all``
   * - Late aborts, both branches
     - Late aborts
     - ``arb_late_abort_rehole``, ``arb_late_abort_expiry``, ``arb_late_abort_overtaken``, ``arb_report_defer_full``, hfh_split ``test_directed``
     - ``top_fcs_early``, ``top_fcs_mid``, ``top_fcs_last``, ``top_review_27``
   * - Message framing and malformed packets
     - Message framing
     - hfh_split ``test_directed``, ``test_full_rate``, ``test_random``
     - ``top_one_port``
   * - Type table, field extraction, price scaling
     - Fields within a message, Type table
     - hfh_fld *table load*, *traffic with host access*, *configuration change*
     - ``top_venue_clear``
   * - Instrument map, tickers, hitless insert
     - Instrument map, Hash functions, Requests that meet
     - hfh_sym *host writes against lookups*, *fill to the first FULL*, *90% capacity*
     - ``top_ticker_keys``, ``top_ticker_hitless``
   * - Token outcomes and fresh reuse
     - Tokens and outcomes
     - ``book_fresh_reuse``, ``book_reissue_after_flip``, hfh_gap ``test_outcomes``
     - ``top_fcs_early``, ``top_gap_replay_off``
   * - Sweep passes and the follow-up flip
     - Sweep passes
     - hfh_sweep *random passes*, ``book_ce_pass_wrap_in_flight``
     - ``top_recovery``
   * - Gap records, replay admission, recovery and timeout
     - Gap records, Replay
     - hfh_gap ``test_replay``, ``test_timeout``, ``test_random``, ``arb_replay``
     - ``top_replay_epoch``, ``top_recovery``
   * - Replay rule, epoch stamp, replayed halt
     - Replay, Writes
     - ``book_replay_epoch_stamp``, ``book_replayed_halt``
     - ``top_replay_epoch``
   * - Hazard forwarding
     - Requests that meet
     - ``book_ce_forward_after_write``, ``book_shared_bank_burst``, hfh_book *random*
     - ``top_venue_clear``, ``top_venue_burst``
   * - Conflation and the dirty FIFO
     - Records
     - hfh_out *sink held for long stretches*, *marker burst with the sink ready*, ``book_dirty_push_once``
     - ``top_sink_held``, ``top_hole_burst``
   * - Event order behind a held sink
     - Event order
     - hfh_gap ``test_event_hold``, ``test_outcome_burst``, hfh_out *sink stopped then released*
     - ``top_gap_sink_held``, ``top_hole_burst``
   * - Registers, strobes, SLVERR, statistics, interrupt
     - Registers
     - hfh_csr, every phase
     - \-
   * - Reset of one domain, access in the first cycle after it
     - Reset of one domain
     - hfh_rx *receive resets*, *receive resets, live crossing late* and *core resets*, reset phases of hfh_hdr, hfh_chan, hfh_gap, hfh_split, hfh_fld, hfh_sym, hfh_book, hfh_sweep, hfh_csr and ``arb_random``
     - ``top_rx_reset``, ``top_core_reset``
   * - Throughput, latency and recovery targets
     - Performance targets
     - hfh_hdr latency histogram, hfh_split ``test_latency``
     - ``top_throughput``, ``top_throughput_offsets``, ``top_packetized_rate``, ``top_latency``, ``top_latency_release``, ``top_latency_replay``, ``top_review_25``, ``top_review_29``, ``top_recovery``

Run-time modes and tables
-------------------------

These top-level tests run several modes, templates and table commands at once under traffic, with random backpressure on both output streams.

* ``top_arb_modes`` runs first-arrival, A-only and B-only channels together, changes the mode of four running channels, and checks each gap, the disabled-line counters and ``CHAN_NEXT``.
* ``top_templates`` runs four templates with different header, length and field layouts, price scales 0, 2, 4 and 7, every action, prices at and past 36 bits, a field cut by the field window and a map entry without its valid bit.
* ``top_ticker_keys`` runs locate and ticker channels while the ticker table fills to FULL, and inserts and deletes two tickers in use at held frames.
* ``top_output_modes`` runs every-change and consolidated channels under long record-sink stalls and checks each last view, the suppression of unchanged views and ``STAT_CONFLATED``.
* ``top_header_errors`` sends frames failing each header check, non-UDP frames, fragments, a double tag and an unknown group, and reads back every port counter.
* ``top_truncated_frame`` adds a frame that ends inside its first message, which must count as a malformed packet and be filled by the other line, and a 60-byte frame that ends 6 bytes into its payload, before the packet header's fields, which must count as a malformed packet of its channel and no header drop.
* ``top_match_live`` deletes and inserts match keys of running lines at held frames and fills the match table to FULL with predicted slots.
* ``top_book_window`` reads venue entries and consolidated views through the book read window during updates and places each read between two records.

Session starts, skew, settings and latency under load
-----------------------------------------------------

These tests load every port and measure what the targets leave open: session starts at line rate, lines skewed and packetized differently, message starts that are not 16-byte aligned, settings written while traffic runs, and latency while the deferred source is busy. The latency tests print the distribution of all messages and of first messages separately, and check the 40-cycle target on every message inside it. Replayed messages are outside it, and so are messages of packets decided while an earlier sequence of their channel was still owed, which the model takes to be a sequence that no decided packet covered yet (a hole) or one that arrived more than 40 cycles before the packet's header word and was not yet applied (a release, a packet stored behind a deferred item or a token). Those are printed as a distribution of their own. They also print, for the ten slowest messages, the cycle at which each unit boundary of hfh_top took them (payload into hfh_arb, merged stream into hfh_split, messages into hfh_fld, decodes into hfh_sym and updates into hfh_book), counted from the message's last word, with the merge stalls, the merged beats by source and the book update stalls during its wait.

==================================  ==============================================================================================================================================
Test                                Stimulus and checks
==================================  ==============================================================================================================================================
``top_session_start_all``           all 64 channels start their first session on both lines at once, A and B on all four ports at line rate; no ingress drop, latency of the first packets' messages printed
``top_first_abort_before``          each channel's first packet (on A for two channels, on B for two) cut by an FCS error before its first message ends, then the other line's overlapping packet and a second session; the cut packet changes nothing, the session starts at the other line's packet
``top_first_abort_after``           as above, cut in the packet's last beat after all but its last message; the outcome follows the first-start rule, and the test checks the session events, late aborts, records taken from the cut packet and the session counters
``top_skew_packetized``             eight channels with A and B packetized differently, A leading in the first half and B in the second by 30 ns to 1.2 µs; order per channel and instrument and exactly-once in the model, the wait of later-decided packets printed
``top_throughput_offsets``          as ``top_throughput`` with a 12-byte template header, so the 24-byte messages start at payload offsets 12 and 4 modulo 16, after a heartbeat warm-up; no ingress drop
``top_cfg_change``                  arbitration mode, template and key kind, wait window, replay and output mode of five channels written between phases of their traffic, with 2,000 quiet cycles around each write and eight channels loading every port; the gaps each new setting causes, replay requested only with replay on, one record per message in every-change phases and fewer in consolidated ones
``top_latency_release``             load at about 70% of the book's rate (15% idle beats after each frame) after a warm-up, with holes on six channels filled by a B copy about 3 µs late, so their buffered runs are released while the other channels run
``top_latency_replay``              the same load with a packet lost on both lines of four channels with replay on, each request answered within 800 cycles, so replay and buffer releases share the merge with live traffic
``top_packetized_rate``             16 channels with A and B in packets of 9 messages, B's shifted by 4, so every packet crosses the merge whole, A on ports 0 and 2 and B on ports 1 and 3 at 19.25 Gb/s of UDP payload a port; no ingress drop, exactly-once in the model, trims seen, at least 19.2 Gb/s a port between 5% and 95% of the run
``top_reduced_packetized_abort``    reduced build, eight sub-runs, each after a core reset with quotes of its own seed and its traffic started at a fixed phase of the clocks: channel 10 with A on port 0 and B on port 1, channel 11 on ports 2 and 3, each line 4,000 two-sided quotes in 20-message packets every 200 ns, B's first of 19 messages, so B's packets lead A's by one message and the receive FIFOs overflow now and then; no wait over 6,000 cycles between records while frames arrive, ``CHAN_STATE`` of both channels answered within 100 cycles and ``STAT_RECORDS`` within 250 after the traffic, ``STAT_RECORDS`` equal to the records taken, exactly-once and the gap ledger in the model, and the channel counters
==================================  ==============================================================================================================================================

``top_reduced_packetized_abort`` runs on the reduced build with the tests of the next section that need it. Its outcome depends on how the core and receive clocks meet when the traffic starts far more than on the quotes. The clocks meet in the same way every 1,280 core cycles, so each sub-run starts its traffic at a core cycle of its own modulo 1,280, whatever the sub-runs before it did. It checks progress and the ledger, not the record views, which would take minutes to check. Ingress drops are counted and printed, not checked, because ``top_packetized_rate`` checks the rate the specification states.

The reference model starts a channel's first session cut-through from its first packet, as the interface specification states, so in ``top_first_abort_after`` a cut after delivery keeps the session with ``[k, e)`` reported by a late abort. The plusarg ``+first_start_provisional`` selects the earlier rule, in which the first packet was a provisional session change that a cut left without effect.

Instrument map and book at full rate
------------------------------------

These two tests load the map and the book at the rate the ports can bring and check every record against the reference model.

``top_ticker_hitless`` runs eight ticker channels (template 6) at line rate with A and B on all four ports. About 45% of the messages quote three tickers that the host changes while they run, and 40% quote eight neighbours. Four neighbours share the inserted ticker's table 0 bucket and four its table 1 bucket, the latter pushed there by four fillers each in their own table 0 bucket, so the first insert finds both buckets full and must move a neighbour. The buckets are computed from the hash as the interface specification gives it (splitmix64 masks, ``(h × B) >> 16``). Twelve commands, spaced 2,200 cycles apart, insert, delete and move the three tickers.

The model places each message of a changed ticker by the rule of the interface specification. Its key is looked up no earlier than the cycle its last word is written to the receive FIFO, and no later than the record of that message or of any later message of its channel. A lookup wholly before a command's register write must see the old entry, and one after ``BUSY`` was read clear must see the new entry. Between the two, either is accepted, and the test then gives the model the instrument the record showed, or a skip where no record came. Every other message, the neighbours' included, must be applied exactly as the model predicts, and ``STAT_CHAN_SKIPPED`` must count every skip.

``top_venue_burst`` sends 40 rounds in which all eight venues send a packet of 12 updates of one instrument at once, A only and two channels a port. A round offers 96 updates in about 135 cycles, against 192 cycles of book slots, so the book takes them back to back. Venue 3 holds the best bid and venue 5 the best ask, and each clears its side at a different place in every packet before quoting it again. Venue 6 halts and resumes in alternate rounds. The test requires a run of at least 48 records two cycles apart, and at least one update of another venue in the book slot right after each kind of clear.

Recovery tests
--------------

The recovery tests play the host software on the replay port. A responder reads each ``EVENT_REQUEST`` from the event stream and answers it with a retransmitted packet built from the feed: in full, cut inside a message, with a zero-length message, twice, or never. Both output streams have random backpressure, and the reference model checks every record and event as in the other tests.

==============================  =================================================================================================================================================
Test                            Stimulus and checks
==============================  =================================================================================================================================================
``top_replay_on``               one packet lost on both lines of four channels, each request answered in full; one request and one recovery each, replayed sides live with ``replayed`` set, unrefreshed sides stale
``top_replay_timeout``          no answer, a late answer, replay off and no timeout; ``TIMEOUT`` no earlier than window plus timeout, ``REPLAY_OFF`` with its declaration, ``NEW_EPOCH`` at the next flip, dropped replays counted
``top_replay_refresh``          live refreshes of quoted and halted instruments before their replay; refused writes leave the live sides, a replayed halt after a live quote is refused whole, untouched sides take the replay
``top_replay_truncated``        replays cut inside a message or with a zero-length message, then repeated in full or never; every sequence replayed once, recovery only after the repeat, timeout otherwise
``top_session_sweep``           a session change during each channel's pass with the record sink held; the token merges, open records close before the old-session range, and the session event names the new session and its first sequence
``top_gap_merge``               a second gap during the pass and a third after the follow-up flip; ``MERGED`` closures of both ranges, reuse of the epoch while ``fresh`` is set, replays of closed records dropped
``top_abort_replay``            an FCS error in the middle of a long packet, on A alone and with B already past it; the late abort covers the undelivered rest, which is requested and recovered
``top_host_regs``               templates and type table read back, reserved template bits, the interrupt causes raised and cleared, ``CHAN_NEXT`` and ``CHAN_STATE`` read while the channels run, statistics against the ledger
``top_random_recovery``         three fixed random cases of eight channels with losses, replay answers of every kind, FCS errors, sink stalls and session changes; every range closed at the end
``top_replay_cut_record_28``    a record of 30 sequences answered by three back-to-back packets of 10, the first with a zero length at its sixth message; no recovery before split framed the last of them, and the cut part is asked for again and sent, or abandoned with ``REPLAY_CUT``
``top_hole_burst``              56 every-change channels each lose a packet on both lines with the next one-message packet stored ahead, the holes expiring within two cycles of each other and both sinks always ready; every released message has its own ``REASON_UPDATE`` record, ``STAT_CONFLATED`` stays 0, each record leaves the cycle after the book sends it, and each ``EVENT_DECLARED`` is offered only after every record the book sent ahead of its token's marker was taken
==============================  =================================================================================================================================================

``top_hole_burst`` runs with replay off and keeps both sinks ready, so no host answers and nothing but a token can make a record wait. The book's output is followed through the wiring of ``hfh_top``, which gives the records the book sent before each token.

Review cases of the rebuilt arbitration unit
--------------------------------------------

Each case of the review of the rebuilt ``hfh_arb`` plan that shows at the ports has a top-level test of its own. The record sink stays ready in the latency tests, and the reference model checks every record and event.

=================  ======================================================================================================================================================
Test               Stimulus and checks
=================  ======================================================================================================================================================
``top_review_25``  one channel alone on each pair of ports, A and B back to back at line rate with B about two and four packets behind, and three packets lost on A; every hole filled by B, and from the fifth A packet after each fill every message within 40 cycles, with the distribution printed
``top_review_26``  full load on all four ports, B of channel 3 five rounds behind A so that B's fill releases a run of about four packets, and the leading copies of two other channels of the same ports cut by an FCS error during that release; no receive FIFO overflow, MAC stall or full buffer, every record checked by the model, one late abort per cut and gaps only of their undelivered rest
``top_review_27``  eight channels whose long packet on A is cut by an FCS error, with B behind by 60 ns to 2.5 µs; a lag more than 8 cycles short of the leading frame's duration must declare the rest and recover it by replay, and one more than 40 cycles beyond it must fill it live with no gap
``top_review_29``  A and B copies of two streams in lockstep, so each slot brings a header on all four ports within two core cycles, at about 67% of line rate; every message and every first message of a packet within 40 cycles, printed separately
=================  ======================================================================================================================================================

Protocol-model counterexamples
------------------------------

Each counterexample that the protocol models found at the top level has a directed test of its own. The channels run A only, so a lost or cut packet can be recovered only by replay, and the reference model checks every record and event as in the recovery tests.

===============================  ==========================================================================================================================================
Test                             Stimulus and checks
===============================  ==========================================================================================================================================
``top_ce_reuse_extends_record``  a packet cut inside its first message flips the epoch, then five heartbeats each open a one-message hole before any message is applied; every hole reuses the epoch and extends the open record, each extension is requested alone with the record's epoch, and one ``EVENT_RECOVERED`` reports the whole range
``top_ce_recovered_then_merge``  the first record's replay is sent only when the second loss is near, and the packet that opens the second hole is released 20 to 70 cycles after the replay's first beat on four channels; the second gap merges, at least one first record is recovered before the merge, and replayed messages that reach the book after the merge token are dropped
``top_ce_replay_two_flips``      as above with the second gap after the first pass, so it flips while the replay is on its way, then a live bid of instrument 12 and a third gap that merges; the follow-up flip restores the replay's epoch, and the book read window shows the live bid, never the replayed one
===============================  ==========================================================================================================================================

Ownership, provisional packets, table commands and session starts
------------------------------------------------------------------

These directed tests each give one rule of the interface specification an input of its own, checked at the ports and registers as well as by the reference model. Two of them need the reduced build. The testbench builds it a second time with ``+define+HFH_REDUCED`` into ``build/top/reduced``, and ``top-tests`` runs them there after the full suite (``make -f dv/top/top.mk top-reduced`` runs them alone).

=============================  ==================================================================================================================================================
Test                           Stimulus and checks
=============================  ==================================================================================================================================================
``top_replay_merge_owner``     channels 7 and 15 share venue 1, and 15 is merge-stale in its pass when it quotes instrument 300 live after 7's gap; 7's replay of its lost quote must be refused whole, and the book read window must show 15's quote, not replayed
``top_provisional_filled``     A's [9, 11) lies beyond a second break at its header, and B's [3, 5), decided three cycles later, fills the hole before A's packet ends; no gap, no full-buffer drop and no ``IRQ_DROP``, sequences 9 and 10 applied once
``top_reserve_fill_count``     channels 6 and 7 hold 48 and 8 ahead pages, so channel 5's 40-message [9, 49) on A gets no page, and B's [5, 9) starts 12 receive cycles behind it and fills the hole below it; the packet is dropped at its end with ``STAT_CHAN_BUFFER_FULL`` 1 and ``IRQ_DROP`` set, B's held copy fills the hole [9, 49) with no gap, no other drop is counted, and channels 6 and 7 declare only after their 60,000-cycle windows
``top_table_unknown_op``       operation codes 0, 11 and 15 each answer ``HOST_ERROR`` and set ``IRQ_TABLE_DONE`` and ``irq``, then the case runs unchanged
``top_heartbeat_fcs``          a heartbeat five beyond ``next`` with an FCS error on the word that completes its header; only ``STAT_PORT_FCS`` counts it, no gap, ``STAT_CHAN_MALFORMED`` stays 0
``top_reset_cut_header``       two four-message packets cut by a reset of port 2, one on the word that completes its header and one six beats later, after its first message; no ``STAT_CHAN_MALFORMED``, the first is counted by its port alone, and the second is decided and reported as a late abort, so B's copy 5 ns behind is a duplicate and the rest of the range is declared
``top_reduced_book_read``      reduced build, ``HOST_BOOK_READ`` of venue 5 and of instrument 1500 answer ``HOST_ERROR`` and leave the window as the read before loaded it
``top_reduced_match_insert``   reduced build, ``HOST_MATCH_INSERT`` of a new key naming channel 20 answers ``HOST_ERROR``, a frame to the key counts as a match miss, and a delete of the key finds nothing
``top_restart_below_first``    B's [1, 2) cut and undone, B's [2, 7) starting the session, and A's [1, 2) and [2, 7) while that start is unconfirmed; one ``EVENT_SESSION`` [2], sequences 2 to 12 applied once, sequence 1 not applied
``top_lagging_session``        A starts 0x51 with [1, 51), B's [7000, 7002) of 0x50 replaces the start, and B's copy of [1, 51) resumes 0x51 from 51; session events 0x50 [7000] and 0x51 [51] with their ends, every live message applied once, two sessions counted
``top_held_session_resume``    A's [1, 4) and [4, 7) start 0x51, which takes hold (``CHAN_STATE`` 0x10, one session counted), B's [7000, 7002) of 0x50 then changes the session, and B's [1, 4) of 0x51 resumes 0x51 from 7 at its last beat, each step decided before the next; session events 0x51 [1], 0x50 [7000] and 0x51 [7] with end beats 0x51 [7] and 0x50 [7002], no old-session range, sequences 1 to 24 applied once, three sessions counted, ``CHAN_NEXT`` 25
``top_malformed_first``        the first packet's first message has length zero and its FCS is good; no session, hole or event after its window, ``STAT_CHAN_MALFORMED`` 1, then a clean start at 5003
``top_replaced_start``         B's [10, 12) of 0x52 replaces A's unconfirmed start of 0x51 [900, 950) 46 cycles after its first beat; one ``EVENT_SESSION`` (0x52 [10]) whose end beat names 0x51 [950], one session counted
=============================  ==================================================================================================================================================

The reference model checks the resume rule of the interface specification on every channel. Each session event that returns to the previous session must follow a packet that may resume it, and a packet of the previous session that meets the rule must be followed by its resume. A packet decided within 400 core cycles of a session change is not judged, because a live packet can wait for one frame of the other line before its decision. The model does not know when a resuming packet is refused its pages, which resumes nothing, so a test that starves such a packet would fail the check falsely. No test in the suite does.

Cover points
============

Cover points are ``cover property`` statements in bind modules under ``dv/cover``, one file per unit (``hfh_<unit>_cover.sv``). They attach to the RTL by ``bind``, so they count in the unit testbench and in the top-level suite alike. Every point must be hit by at least one run. Error counters are recognized by their counter index, whatever the port or channel.

==================================  =========  ===============================================================
Cover point                         Unit       Condition
==================================  =========  ===============================================================
rx_fcs_error                        hfh_rx     a last beat with ``tuser`` set is written to the receive FIFO
rx_overflow_cut                     hfh_rx     a frame in progress is closed by overflow
rx_overflow_refused                 hfh_rx     a frame is refused at its first beat for lack of room
rx_reset_alone_mid_frame            hfh_rx     ``rx_rst_n`` asserts alone while the MAC is in mid-frame
rx_core_reset_alone_mid_frame       hfh_rx     ``rst_n`` asserts alone while the core side has a frame open
rx_reset_closes_frame               hfh_rx     the core side closes an open frame with an abort mark
rx_beat_waits_for_ready             hfh_rx     a beat offered while ``tready`` is low is taken when it rises
hdr_header_drop                     hfh_hdr    ``STAT_PORT_HDR_DROP`` counts
hdr_match_miss                      hfh_hdr    ``STAT_PORT_MISS`` counts
hdr_vlan_accepted                   hfh_hdr    a frame with an 802.1Q tag passes every check
hdr_options_accepted                hfh_hdr    a frame with IPv4 options passes every check
hdr_padding_skipped                 hfh_hdr    Ethernet padding after the UDP payload is consumed
hdr_abort_after_payload             hfh_hdr    an abort mark leaves on a later payload beat
hdr_reset_in_traffic                hfh_hdr    core reset while a beat is offered
chan_insert_full                    hfh_chan   an insert answers ``HOST_FULL``
chan_not_found                      hfh_chan   a command answers ``HOST_NOT_FOUND``
chan_insert_in_stash                hfh_chan   an insert places its key in the stash
chan_lookup_stash_hit               hfh_chan   a lookup hits a stash entry only
chan_all_ports_look_up              hfh_chan   all four ports request a lookup in one cycle
chan_host_waits_for_lookups         hfh_chan   a host access waits a cycle for lookups
chan_reset_in_traffic               hfh_chan   core reset while a lookup is requested
arb_hole_filled                     hfh_arb    a hole closes by a fill
arb_declared_at_expiry              hfh_arb    a hole is declared at the end of its window
arb_declared_at_cap                 hfh_arb    a hole is declared at the ahead cap
arb_late_abort_rehole               hfh_arb    a late abort that delivered messages reopens ``[k, e)`` as a hole (``next == e``)
arb_late_abort_declared             hfh_arb    a late abort is declared at once with a token (``next > e``)
arb_late_abort_old_session          hfh_arb    a late abort of a session that is no longer current
arb_abort_nothing_delivered         hfh_arb    an abort that delivered no message
arb_session_reset_abandons          hfh_arb    a session change reports a nonempty old-session range
arb_session_old_tail                hfh_arb    a previous-session packet extends the reported end
arb_duplicate                       hfh_arb    ``STAT_CHAN_DUPLICATE`` counts
arb_trimmed                         hfh_arb    ``STAT_CHAN_TRIMMED`` counts
arb_buffer_full                     hfh_arb    ``STAT_CHAN_BUFFER_FULL`` counts
arb_disabled_line                   hfh_arb    ``STAT_CHAN_DISABLED`` counts
arb_malformed                       hfh_arb    ``STAT_CHAN_MALFORMED`` counts
arb_replay_beside_live              hfh_arb    replay and live beats wait together on a held merge
arb_reset_in_traffic                hfh_arb    core reset while a payload beat is offered
arb_fill_last_cycle                 hfh_arb    a fill takes effect in cycle ``t0 + W - 1``
arb_fill_at_expiry_declares         hfh_arb    a fill decided in cycle ``t0 + W`` finds the hole declared
arb_first_arrival_a                 hfh_arb    first-arrival mode decides a packet of line A
arb_first_arrival_b                 hfh_arb    first-arrival mode decides a packet of line B
arb_a_only_refuses_b                hfh_arb    A-only mode refuses a packet of line B
arb_b_only_refuses_a                hfh_arb    B-only mode refuses a packet of line A
arb_b_only_takes_b                  hfh_arb    B-only mode decides a packet of line B
arb_previous_session_copy           hfh_arb    a lagging line sends a packet of the previous session
gap_event_declared                  hfh_gap    ``EVENT_DECLARED`` leaves
gap_event_declared_late             hfh_gap    ``EVENT_DECLARED`` with ``late`` set
gap_event_declared_at_cap           hfh_gap    ``EVENT_DECLARED`` with ``at_cap`` set
gap_event_request                   hfh_gap    ``EVENT_REQUEST`` leaves
gap_event_recovered                 hfh_gap    ``EVENT_RECOVERED`` leaves
gap_event_late_abort                hfh_gap    ``EVENT_LATE_ABORT`` leaves
gap_event_session                   hfh_gap    ``EVENT_SESSION`` leaves
gap_abandoned_replay_off            hfh_gap    ``EVENT_ABANDONED`` with cause ``REPLAY_OFF``
gap_abandoned_timeout               hfh_gap    ``EVENT_ABANDONED`` with cause ``TIMEOUT``
gap_abandoned_merged                hfh_gap    ``EVENT_ABANDONED`` with cause ``MERGED``
gap_abandoned_new_epoch             hfh_gap    ``EVENT_ABANDONED`` with cause ``NEW_EPOCH``
gap_abandoned_session_reset         hfh_gap    ``EVENT_ABANDONED`` with cause ``SESSION_RESET``
gap_abandoned_old_session           hfh_gap    ``EVENT_ABANDONED`` with cause ``OLD_SESSION``
gap_abandoned_no_record             hfh_gap    ``EVENT_ABANDONED`` with cause ``NO_RECORD``
gap_event_sink_held                 hfh_gap    the event sink holds off while a hole event waits
gap_replay_admitted                 hfh_gap    a replay packet is admitted against a record
gap_replay_refused                  hfh_gap    a replay packet matches no record or frontier
gap_replay_waits_for_outcome        hfh_gap    replay waits with ``replay_tready`` low while its channel's token is pending
gap_replay_off_dropped              hfh_gap    ``STAT_CHAN_REPLAY_DROP`` counts
gap_replay_no_channel               hfh_gap    ``STAT_REPLAY_NO_CHAN`` counts
gap_reset_in_traffic                hfh_gap    core reset while a hole event or replay beat is offered
gap_fill_in_expiry_cycle            hfh_gap    a fill reaches the timer in the cycle its channel expires
gap_declaration_waits_for_room      hfh_gap    an expired window waits for an event slot
gap_zero_window                     hfh_gap    a hole opens with a window of 0
split_malformed                     hfh_split  an abort report for a malformed packet
split_abort_after_delivery          hfh_split  an abort mark after some messages were delivered
split_abort_before_delivery         hfh_split  an abort report with nothing delivered
split_token_in_order                hfh_split  a token leaves in the message stream
split_replay_message                hfh_split  a replayed message leaves
split_full_window                   hfh_split  a message fills the 64-byte field window
split_report_held                   hfh_split  an abort report waits for ``hfh_arb``
split_reset_in_traffic              hfh_split  core reset in the middle of a packet
fld_quote_two_sided                 hfh_fld    ``ACT_QUOTE2`` decoded
fld_quote_one_sided                 hfh_fld    ``ACT_QUOTE1`` decoded
fld_side_clear                      hfh_fld    ``ACT_CLEAR`` decoded
fld_halt                            hfh_fld    ``ACT_HALT`` with a nonzero halt field
fld_resume                          hfh_fld    ``ACT_HALT`` with a zero halt field
fld_ticker_key                      hfh_fld    a message of a ticker channel decoded
fld_little_endian                   hfh_fld    a message of a little-endian template decoded
fld_price_overflow                  hfh_fld    a price past 36 bits turns the message into a skip
fld_skipped                         hfh_fld    ``STAT_CHAN_SKIPPED`` counts
fld_host_under_traffic              hfh_fld    a type-table command is taken while a message waits
fld_reset_in_traffic                hfh_fld    core reset while a message is offered
sym_ticker_hit                      hfh_sym    a ticker lookup hits
sym_unmapped_skipped                hfh_sym    ``STAT_CHAN_SKIPPED`` counts for an unmapped key
sym_ticker_full                     hfh_sym    a ticker insert answers ``HOST_FULL``
sym_ticker_not_found                hfh_sym    a ticker delete answers ``HOST_NOT_FOUND``
sym_host_under_traffic              hfh_sym    a map command is taken while a message waits
sym_reset_in_traffic                hfh_sym    core reset while a message is offered
sym_lookup_sees_key_in_motion       hfh_sym    a lookup compares against the key in motion
sym_stash_used                      hfh_sym    a lookup hits the ticker stash
sym_eviction_chain                  hfh_sym    an insert evicts a key
book_outcome_flip                   hfh_book   a token's outcome is FLIP
book_outcome_merge                  hfh_book   a token's outcome is MERGE
book_outcome_reuse                  hfh_book   a token's outcome is REUSE
book_session_merge_sink_held        hfh_book   a session token merges into a running pass with no record credit
book_follow_up_flip                 hfh_book   a merged pass ends and flips the epoch again
book_replay_applied                 hfh_book   a replayed message writes its sides
book_replay_refused                 hfh_book   a replayed message is refused by the replay rule
book_replay_halt_refused            hfh_book   a replayed halt is refused
book_replay_epoch_drop              hfh_book   a replayed message of another epoch is dropped
book_replay_merge_stale_drop        hfh_book   a replayed message of a merge-stale channel is dropped
book_halt_applied                   hfh_book   a halt is applied
book_clear_behind_other_venue       hfh_book   a side clear follows an update of another venue of the same instrument in the next slot
book_read_behind_update             hfh_book   a host read follows an update of the same instrument in the next slot
book_sweep_behind_update            hfh_book   a sweep step follows an update of the same instrument in the next slot
book_dirty_push                     hfh_book   an instrument is pushed into the dirty FIFO
book_update_while_dirty             hfh_book   an operation needs a record for an instrument that is already dirty
book_reissue_record                 hfh_book   a CONFLATED record is sent
book_sweep_record                   hfh_book   a SWEEP record is sent
book_replay_record                  hfh_book   a REPLAY record is sent
book_locked                         hfh_book   a record shows a locked book
book_crossed                        hfh_book   a record shows a crossed book
book_reset_in_traffic               hfh_book   core reset while an update is offered
book_forward_venue_entries          hfh_book   venue entries are forwarded by the hazard table
book_forward_consolidated           hfh_book   the consolidated entry is forwarded by the hazard table
sweep_step_serves_two_passes        hfh_sweep  one step carries two channels' passes
sweep_pass_over_wrap                hfh_sweep  a pass steps over the last instrument and wraps
sweep_start_during_pass             hfh_sweep  a pass starts in a cycle a step is taken
sweep_pass_end_waits                hfh_sweep  a pass end waits for the book
sweep_reset_in_pass                 hfh_sweep  core reset while a pass is stepping
out_dirty_push_sink_held            hfh_out    a dirty push arrives while the record sink holds off
out_marker_behind_held_record       hfh_out    a token marker waits behind a held record
out_reissue_taken                   hfh_out    a reissue is taken by the book
out_reissue_waits_for_book          hfh_out    a reissue waits for a book slot
out_outcome_held                    hfh_out    an outcome waits for ``hfh_gap``
out_record_passes_due_marker        hfh_out    a record leaves while a due marker waits for ``hfh_gap``
out_reset_in_traffic                hfh_out    core reset while a record is in flight
csr_write_slverr                    hfh_csr    a write is answered with SLVERR
csr_read_slverr                     hfh_csr    a read is answered with SLVERR
csr_command_while_busy              hfh_csr    a table register is written while ``BUSY`` is set
csr_irq_set_and_clear               hfh_csr    an interrupt cause and its W1C clear meet in one cycle
csr_read_meets_write                hfh_csr    a read and a write of one register are taken in one cycle
csr_irq_raised                      hfh_csr    ``irq`` rises
csr_access_after_reset              hfh_csr    an access is offered at the first clock edge after ``rst_n`` rises
==================================  =========  ===============================================================

Gate-level test
===============

``syn/gate_tb.v`` is a plain Verilog testbench that Icarus compiles against a netlist of the reduced build, with the ASAP7 cell models and the macro models of ``rtl/macros/sim``. ``make gate`` and ``make pnr`` run it on the synthesized netlist of the reduced top, and a run passes only when it prints its ``PASS gate_tb`` line and no ``FAIL`` line. ``make gate-rtl`` runs the same testbench on the RTL in Verilator through ``syn/gate_rtl_top.sv``, which flattens the receive port arrays as synthesis does.

Every flop and macro starts at X. After both resets are released, the testbench does the following:

* polls ``REG_STATUS`` until ``INIT_DONE``, and fails if a read taken more than 5,000 cycles after reset still shows it low or if a stream port was ready at such a read
* loads template 3, one type table entry, a match key for channel 5 on line A and a map entry for venue 2, then enables the channel in A-only, every-change mode (the match insert must answer the lower slot of the key's ``h0`` row)
* sends one frame with one two-sided quote on port 1 at that port's receive clock, and compares every field of its record with a value computed from the frame and the specification
* checks that no event has been sent, because a first packet that ends clean alone takes hold only at the next header of its session
* sends the next packet of the session with the same quote, compares its record in the same way, and compares the one event with the ``EVENT_SESSION`` of a first session
* waits 200 more cycles, fails on any further record or event, and reads ``CHAN_NEXT`` back

The record must carry the prices times 100, both venue masks set for venue 2, the other three venues stale and a stamp from 1 to 6 cycles after the first beat was written. In every cycle after reset the handshake outputs, both valids and ``irq`` must be known, and ``irq`` must stay low because no interrupt is enabled. Inputs change at the falling clock edge and outputs are read 50 ps before the rising edge, because a zero-delay netlist changes its outputs in the time step of the edge. The test takes about 2,450 core cycles, most of them initialization.

Coverage measurement
====================

``make coverage`` (rules in ``dv/coverage.mk``) rebuilds every unit testbench with ``--coverage-line --coverage-user`` and the bind modules of the units it contains, and runs it on the CI seeds. Each run writes its own counts to ``build/coverage/dat``. The top-level suite is built the same way once ``rtl/hfh_top.f`` exists, after ``dv/top/top.mk`` has written its cases for every seed (target ``top-cases``). Every test of the suite's list (``make -f dv/top/top.mk top-list``) then runs on every seed with the same case directories as ``top-run``, two at a time (``COV_TOP_JOBS``). At most three builds run at once.

``scripts/coverage.py`` merges the runs with ``verilator_coverage`` into ``build/coverage/merged.dat`` and writes the annotated sources (``annotated/``), an lcov file (``merged.info``), the report (``report.txt``) and every missed line range and branch arm (``uncovered.txt``). The figures are counted as follows.

* Only files under ``rtl/`` count, except the macro models in ``rtl/macros/sim``. The library and the package form the row ``lib``.
* A line counts when a Verilator line or branch point names it, and it is hit when any such point has a nonzero count. Continuous assignments carry no point.
* A branch is every arm that Verilator instruments: ``if`` and ``else`` (the implied one included), each case item, and both sides of ``?:``.
* Instances of one module and runs of one test add up.
* A unit whose testbench is missing, does not build or fails on every seed is verilated alone and run for no cycles, so all of its lines and branches count as missed.

An exclusion is marked in the RTL beside the code it removes, between ``// verilator coverage_off`` and ``// verilator coverage_on``, with its reason in the comment right above. Verilator then creates no point there. ``scripts/coverage.py`` finds every such region by scanning ``rtl/`` and lists it with its reason in the report. It fails on a region without a reason or without its closing pragma. A point that still falls inside a region, from a build older than its pragmas, is dropped as excluded and counted in the report. Three kinds are excluded:

* an ``if`` or case arm that leaves its function by ``return``, which Verilator 5.052 does not count even when it is taken, together with the decision it belongs to
* the default arm of a state register that is reset and loaded only with named states, which cannot be reached
* a constant function that runs during elaboration only, to build a localparam

The check passes when the RTL reaches 90% of its lines and 90% of its branches, every cover point above is hit, and every run passes.

Measured results
================

We measured with ``make -f dv/top/top.mk measure``, which runs ``top_throughput`` and ``top_throughput_offsets`` at 100,000 messages and ``top_latency`` and ``top_recovery`` at their usual sizes. Seeds 1 and 2 were run on the tree before the ``hfh_hdr`` area change and the testbench reset fix, and seed 3 on the tree with both. Seed 3 had stopped in initialization before that fix, because the testbench held its resets low from time 0, so the reset synchronizers saw no falling edge and kept their random start values through the first clock edge.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Test
     - Seed 1
     - Seed 2
     - Seed 3
   * - ``top_throughput``
     - no ingress drop over 100,000 messages
     - no ingress drop over 100,000 messages
     - no ingress drop over 100,000 messages
   * - ``top_throughput_offsets``
     - no ingress drop over 100,000 messages
     - no ingress drop over 100,000 messages
     - no ingress drop over 100,000 messages
   * - ``top_latency``, all messages
     - 7,240 messages, min 26, median 31, 99th percentile 73, max 91
     - 7,248 messages, min 26, median 31, 99th percentile 75, max 97
     - 7,259 messages, min 26, median 30, 99th percentile 65, max 79
   * - ``top_latency``, first messages of a packet
     - 226 messages, min 35, median 37, max 74
     - 235 messages, min 35, median 37, max 78
     - 232 messages, min 35, median 37, max 66
   * - ``top_recovery``
     - 27,506 cycles
     - 27,650 cycles
     - 27,546 cycles

Throughput and recovery meet their targets on every seed. Latency does not, since its target is a maximum of 40 cycles. With the first session of each channel started cut-through the session-start backlog is gone, and the tail that remains has not been traced.

``make test-top`` passes 47 of the 51 tests on seed 1. The four that fail are the ones listed in ``dv/known_failures.txt`` (``top_latency``, ``top_latency_release``, ``top_latency_replay`` and ``top_ce_reuse_extends_record``). The two newest tests also passed on seed 2, run alone with the suite's binary before the testbench reset fix.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Result on seeds 1 and 2
   * - ``top_ticker_hitless``
     - 12 commands, 3,251 messages of changed tickers, 697 of them looked up while a command could take effect (14 took the new entry), every other message applied as the model predicts
   * - ``top_venue_burst``
     - 3,464 pairs of updates of one instrument from two venues in adjacent book slots, 40 right after a clear of the best bid and 40 after a clear of the best ask, longest run 48 records two cycles apart

We ran the gate-level test on the RTL with ``make gate-rtl`` and on the synthesized netlist of the reduced build (``1_2_yosys.v`` of ``make gate``) in Icarus 13. The routed netlist was not tested, because no layout of this tree has been finished.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Design
     - Result
     - Run time
   * - RTL, Verilator
     - pass, 2,445 cycles
     - 2 s
   * - Synthesized netlist, Icarus
     - pass, 2,445 cycles, every control output known in every cycle after reset
     - 280 s
   * - Routed netlist
     - not run
     -

The initialization write of a venue entry selects its constant word after the rest of the merge logic. Otherwise the netlist carries the unknown word that a macro returns before its first write into the written tag through paths of both polarities, and the ask side of the record comes out unknown in a four-state simulation, although the logic is correct.

The framer of ``hfh_split`` loads its kept details only from a first beat or a bypassed step, and its scan and context registers only with a beat present. Before that, those registers took the unknown words of an empty input queue, synthesis merged the zero that a first beat loads into the adders of the details, and the unknown old value reached the sequence field of every record. After the change the only reset flops that are unknown in some cycle of the test are the statistics identifiers of idle increments in ``hfh_fld``, ``hfh_sym`` and ``hfh_book``, whose valid bits are clear then, and the turn flags of the ports without traffic in the merge of ``hfh_arb``.

We ran ``make coverage JOBS=3`` on seeds 1, 2 and 3. Every unit testbench passed on all three seeds, and 152 of the 171 top-level runs passed. The 19 that failed wrote no counts: every seed of ``top_latency``, ``top_latency_release``, ``top_ce_reuse_extends_record``, ``top_packetized_rate`` and ``top_review_25``, seeds 1 and 2 of ``top_throughput_offsets``, seed 1 of ``top_random_recovery``, all listed in ``dv/known_failures.txt``, and seed 2 of ``top_throughput`` with 15 ingress drops over 10,000 messages, which is not listed. The build predates the marking of the statistics map functions, so their three regions were applied at the line numbers of that build.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Unit
     - Lines
     - Branches
     - Cover points
   * - ``hfh_rx``
     - 157 of 157 (100%)
     - 47 of 47 (100%)
     - 7 of 7
   * - ``hfh_hdr``
     - 317 of 322 (98.4%)
     - 153 of 155 (98.7%)
     - 7 of 7
   * - ``hfh_chan``
     - 209 of 209 (100%)
     - 91 of 92 (98.9%)
     - 6 of 7
   * - ``hfh_arb``
     - 1,557 of 1,568 (99.3%)
     - 534 of 542 (98.5%)
     - 24 of 24
   * - ``hfh_gap``
     - 748 of 752 (99.5%)
     - 327 of 330 (99.1%)
     - 24 of 24
   * - ``hfh_split``
     - 431 of 431 (100%)
     - 137 of 138 (99.3%)
     - 8 of 8
   * - ``hfh_fld``
     - 276 of 284 (97.2%)
     - 138 of 138 (100%)
     - 11 of 11
   * - ``hfh_sym``
     - 341 of 341 (100%)
     - 159 of 159 (100%)
     - 9 of 9
   * - ``hfh_book``
     - 318 of 318 (100%)
     - 135 of 135 (100%)
     - 22 of 24
   * - ``hfh_sweep``
     - 57 of 57 (100%)
     - 34 of 34 (100%)
     - 5 of 5
   * - ``hfh_out``
     - 123 of 124 (99.2%)
     - 47 of 48 (97.9%)
     - 6 of 6
   * - ``hfh_csr``
     - 683 of 689 (99.1%)
     - 289 of 300 (96.3%)
     - 6 of 7
   * - library
     - 75 of 84 (89.3%)
     - 37 of 40 (92.5%)
     -
   * - ``hfh_top``
     - 21 of 22 (95.5%)
     - 14 of 16 (87.5%)
     -
   * - Total
     - 5,313 of 5,358 (99.2%)
     - 2,142 of 2,174 (98.5%)
     - 135 of 139

The cover points never hit are ``book_replay_epoch_drop``, ``book_replay_merge_stale_drop``, ``chan_lookup_stash_hit`` and ``csr_read_meets_write``. The check fails, because of those four and the 19 failed runs. The library row is below 90% of its lines (``hfh_fifo.sv`` 42, 62 to 63 and 140 to 145), and the ``hfh_top`` row below 90% of its branches.
