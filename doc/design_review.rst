=============
Design review
=============

The architecture plan was reviewed before any design work by reviewers who had only the requirements and the plan. They worked concrete cases through it and reported the faults they could show. A second review then worked six more cases through the fixed plan. Every fault of the first two reviews is fixed in the plan and in the interface specification, and each row names the tests that cover it. Of the review of the area and timing plan, the first-start rule of its last row is in the plan but not yet in the specification or the design, as its section says. Tests that still fail are listed as known issues in the README.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 34 10 32 24

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - Hole fill queued behind the data it precedes. With ``next`` at 100 and A's [110,120) and [120,130) buffered, B's [100,110) went into the buffer behind them, so 110 to 129 were applied before 100 to 109 and an older bid overwrote a newer one.
     - high
     - A packet that fills the hole goes to decode ahead of the channel's buffered run, and releases start after its last beat.
     - arb test ``arb_fill_ahead_of_buffer``, top test ``top_fill_before_expiry``.
   * - Trimmed bytes used merge and buffer bandwidth. With A packetized [100,160), [160,220) and B [130,190), [190,250) on all ports at line rate, whole packets were admitted and the merge carried about 96 Gb/s against 76.8.
     - medium
     - Per-port message walkers remove trimmed messages before the merge and the buffer. The order check is made when a packet's first delivered message reaches the merge, with a short wait in staging before any spill.
     - arb test ``arb_trim_line_rate``, top tests ``top_ab_overlap``, ``top_throughput`` and ``top_skew_packetized``.
   * - Replay admitted in one epoch and applied in the next. After a first gap and its pass, live 150 refreshed X.bid, replay 103 was queued, a second gap flipped the epoch back, and replay 103 overwrote the live refresh and showed the side live.
     - high
     - Each replay descriptor carries its record's epoch, the book drops replay of another epoch or of a merge-stale channel, and admission stops once the channel's token is placed.
     - book test ``book_replay_epoch_stamp``, top test ``top_replay_epoch``, the message model (``make model``), and the bounded exactly-once proof of ``hfh_arb_rules`` (``make formal``).
   * - Conflated reissue showed a gapped channel as live. X was dirty behind a held sink, a gap flipped the channel holding X's best bid, and the reissue copied the stored view with a clear stale mask long before the sweep reached X.
     - high
     - Every book operation, a reissue included, reads all nine banks, applies the liveness check and runs the compare tree.
     - book test ``book_reissue_after_flip``, top test ``top_gap_sink_held``.
   * - A lagging line toggled the session. A moved to session S2 while B, 20 µs behind, still sent S1, and each packet reset the channel to its own session.
     - high
     - Each channel keeps its current and previous session. A packet of the previous session is a duplicate unless it comes on the line that started the current session, at or below the previous session's reported end. Such a packet shows that the previous session is the newer one and resumes it, at the packet's clean last beat when that session had taken hold. The lagging line's old packets are duplicates, and only a third session resets.
     - arb tests ``arb_session_skew``, ``arb_lagging_old_session`` (a start replaced by the lagging line) and ``arb_held_resume`` (a start replaced after it took hold), top test ``top_session_skew``.
   * - FCS error after messages were published. A 1,000-byte frame carries [100,140), a bit error hits message 101, and its record leaves about 150 cycles before the last beat brings the error.
     - high, resolved by definition
     - Cut-through stays, because the latency target needs it. Delivered messages stand, a token makes the channel's sides stale at once, and the rest becomes a hole. The specification states that published records cannot be recalled.
     - hdr unit test (FCS aborts early, mid-frame and on the last beat), top tests ``top_fcs_early``, ``top_fcs_mid`` and ``top_fcs_last``.
   * - A reset of one domain desynchronized the receive FIFO. Port 1 was mid-frame with write pointer 9 and read pointer 7 when its reset asserted, and the core read stale entries as the rest of the frame. A core reset alone is the mirror case.
     - high
     - Each side's reset crosses to the other. Either reset flushes both sides and holds them until both are released, the core closes an open frame with an abort mark, and the receive side restarts at the next frame.
     - rx unit test (each reset alone in mid-traffic), top tests ``top_rx_reset`` and ``top_core_reset``.
   * - The match table could not hold 64 channels with A and B. 128 keys hashed once into 64 rows of two ways leave about 21 rows with three or more keys.
     - medium
     - 128 rows of two slots under two hash functions and a small stash, filled by a hardware insert that refuses only when every candidate slot is taken.
     - chan unit test (128 random keys inserted and looked up on fixed seeds), top test ``top_four_ports_ab``.
   * - Deferred traffic pushed live messages past 40 cycles. At full load the deferred source added 0.25 messages a cycle to 0.41 live against a drain of 0.5, and a live message arrived after about 47 cycles.
     - medium
     - Deferred beats enter the merge only on credit from the message pipeline, so a live message waits behind at most one deferred message.
     - top tests ``top_latency``, ``top_latency_release`` (during a buffer release) and ``top_latency_replay`` (during replay), all three missing the target (known issues).
   * - Beat packing and the first message's decision were missing from the latency budget. Packing adds up to 3 cycles and the decision chain took 5 to 11 cycles after the count field, for about 44 in the worst case.
     - medium
     - The budget counts packing, the decision starts from the raw word that carries the count field, and a header waits at most two cycles for the decision engine.
     - top test ``top_latency``, which prints first messages separately (misses the target, a known issue).
   * - The dirty bitmap had no spare port cycles. Without a write mask every mark and clear is a read and a write, about 1.18 accesses a cycle at full load.
     - high if a mark is lost
     - The dirty bit lives in the consolidated entry, which every operation writes anyway, and the instrument is pushed into a FIFO only when the bit goes from 0 to 1.
     - book test ``book_dirty_push_once``, out unit test, top tests ``top_sink_held`` and ``top_venue_burst`` (one instrument updated by every venue back to back at the book's full rate).
   * - The 133-bit venue entry took 156 bits of macro width, because the only 2,048-deep macro is 39 bits wide.
     - medium
     - The RAM wrapper composes the width from three 39-bit and two 8-bit macros, 133 bits in all.
     - Not run yet: ``make synth`` report of macros and stored bits per bank.
   * - One channel's long hole starved the shared buffer. With a window longer than about 5 µs at 25 Gb/s, one channel's ahead data filled the buffer and other channels' waiting packets were dropped.
     - medium
     - A per-channel cap on ahead pages, eight pages reserved for in-sequence data, and declaration at once when a channel reaches its cap.
     - arb test ``arb_cap_starvation`` (fails, a known issue).

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 34 10 32 24

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A corrupt session field silenced a channel. A bit error in the session field of a frame with an FCS error looked like a third session and reset the channel, after which every packet of the real session was a previous-session duplicate.
     - high
     - A packet that would change the session or open a hole is stored whole and takes effect only at a clean last beat. An aborted one changes nothing.
     - arb test ``arb_corrupt_session``. The top test is not written.
   * - An abort rewound ``next`` behind admitted packets. A's [100,110) was cut-through, B's [110,120) was admitted after it, and A then aborted at 105. Returning ``next`` to 105 would admit [110,120) twice.
     - high
     - ``next`` returns to ``k`` only if nothing after the packet was admitted. Otherwise ``[k, e)`` is declared at once. A token follows whenever a message was delivered.
     - arb tests ``arb_late_abort_overtaken`` and ``arb_late_abort_rehole``, top test ``top_abort_replay`` (an FCS error in a long packet with B already past it).
   * - A replayed halt overrode newer live status. Live 150 resumed a venue with a one-sided bid while the ask was still stale, and replayed halt 105 passed the replay rule on the ask and halted the venue again.
     - high
     - A halt writes both sides empty and counts as a refresh of both. A replayed halt is applied only if both sides pass the replay rule, and any applied quote or clear clears ``halted``.
     - book test ``book_replayed_halt``, top test ``top_replay_refresh`` (a replayed halt after a live quote).
   * - An FCS error always caused a double gap. A frame [100,140) aborted at 120, its token flipped the epoch, and the hole [120,140) then expired while the pass ran, so its token merged and the range was never replayed.
     - medium
     - The book keeps ``fresh`` per channel, set at a flip and cleared by any message taken. A token that finds it set reuses the epoch and its record opens with replay allowed.
     - book test ``book_fresh_reuse``, the message model (``make model``), top tests ``top_gap_merge`` and ``top_ce_reuse_extends_record`` (the second fails, a known issue).
   * - A session reset discarded sequences unreported. With ``next`` at 100 and [110,130) buffered, a new session flushed the buffer and [100,130) was neither applied nor reported.
     - high
     - Before the restart, the old session's unapplied and undeclared range up to the highest end seen is reported as abandoned, followed by the session event.
     - arb test ``arb_ce_prev_session_tail``, top test ``top_session_sweep``, and the exactly-once harnesses (``make formal``), which found and now cover the previous session's heartbeat tail.
   * - The gap event was sent before the channel's sides stopped being live. Records computed before the token, still showing the channel live, sat behind a held sink while the gap event left.
     - high
     - Token events leave only after the book has applied the token and every record computed before it has been sent. The outcome travels as a marker through ``hfh_out``.
     - top test ``top_gap_sink_held``.

Review of the area and timing plan
==================================

The first full-size synthesis led to per-unit cell budgets and a reworked data path. One review of that plan raised the cases below. A fifth case, a late abort that rewound ``next`` behind an admitted packet, repeats the second-review row above, and the specification already follows it. The interface specification states the first-start rule of the last row, and the reference model follows it unless ``+first_start_provisional`` selects the earlier provisional first packet.

.. list-table::
   :header-rows: 1
   :widths: 34 10 32 24

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - Switching merge sources only at message boundaries could not carry the unique rate. With 24-byte messages at payload offsets 4 or 12 modulo 16 on A and B of all four ports, every switch sent again the beat that two messages share, about 614 million beats a second against 600 million.
     - high
     - The merge interleaves by 128-bit beat, and ``hfh_split`` keeps each source's partial message in a register file.
     - top test ``top_throughput_offsets`` (``make -f dv/top/top.mk measure`` runs it at 100,000 messages).
   * - ``hfh_fld`` could not fit 7,000 cells, with seven fields shifted out of a 64-byte window, two three-stage normalizers and five stages of message state.
     - medium
     - Only type filtering runs at one message a cycle. Extraction and normalization of book-bound messages run at one every two cycles with one normalizer, and the budget moves 3,000 cells from ``hfh_arb`` to ``hfh_fld``.
     - ``make unit-timing`` figures against the budget table.
   * - A later-decided packet could enter decode ahead of an earlier one. With B leading A and packetized differently, B's [100,120) reached an idle channel before A's admitted [90,100) had delivered, and ``hfh_split`` saw 100 before 90.
     - high
     - A channel's items enter decode in decision order by ticket, idle or not. The wait this causes for skewed lines packetized differently is measured.
     - top test ``top_skew_packetized``.
   * - Undoing a first session start after delivery applied messages twice. A channel's first packet started session X cut-through, delivered [100,160) and failed its FCS. Forgetting X let B's [130,190) restart it at 130 and apply 130 to 159 again.
     - high
     - A start is undone only when nothing was delivered. Otherwise X stays current but unconfirmed until a clean packet of X arrives, and a packet of another session meanwhile is taken as a first start.
     - ``hfh_arb`` test ``arb_first_start_abort``, top tests ``top_first_abort_before`` and ``top_first_abort_after``, and ``top_session_start_all`` for session starts at line rate.

Review of the rebuilt hfh_arb plan
==================================

The second full measurement (about 457,000 cells, ``hfh_arb`` 279,035 at -2,389 ps) led to a smaller plan for ``hfh_arb``: no message walkers, one hole and one run per channel, 32-bit sequences relative to ``next``, tickets checked at the merge, pages owned per packet and replay admitted at its last beat. One review of that plan raised the cases below. The plan is not yet built in this tree, so the fixes stand in the architecture notes and only the covering runs named here exist.

.. list-table::
   :header-rows: 1
   :widths: 34 10 32 24

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A channel at line rate stayed store-and-forward after a hole. A loses [100,140) and B fills it, every later A packet is decided while the release is pending and is stored behind it, and the reader took a packet only after its last beat, so first messages were about 180 cycles late for good.
     - high
     - A packet stored behind a release in sequence has its kept range fixed at its header, the reader follows it while it is written, and the release ends when the reader catches up at a packet end.
     - top test ``top_review_25``.
   * - A live packet waited in its receive FIFO for a token queued behind another channel's release, about 1,800 cycles at full load, and the port overflowed.
     - high
     - Tokens have their own queue at the merge, and a packet decided while its channel has any deferred item outstanding is stored behind it.
     - top test ``top_review_26``.
   * - A corrupt first packet silenced its channel. The bit error that fails the FCS turns sequence 100 into 100 + 2^40, the channel takes its base from it, and every real packet is a duplicate.
     - high
     - A first start stays unconfirmed until a clean packet, and while unconfirmed a packet of another session or far below the first start is a new first start. The line skew below which a leading copy's late abort is declared rather than filled is to be stated with the rebuilt unit.
     - top test ``top_review_27`` for the line skew, arb tests ``arb_review_27`` and ``arb_restart_below_start`` (a packet less than 2^31 below the start is a duplicate).
   * - A replay record closed as recovered before ``hfh_split`` had checked its packets. Three back-to-back replay packets of [100,130) are admitted, the record closes, then message 105 is found malformed.
     - high
     - A record closes as recovered only when its frontier reached ``hi`` and every packet admitted to it was reported.
     - top test ``top_replay_cut_record_28`` (passes on this tree, where ``hfh_gap`` waits for the last admitted packet to reach ``hfh_split`` whole).
   * - Four coincident headers could not be decided before the first message's last word. ``hfh_chan`` took two reads per lookup and the engine one operation every two cycles, so the fourth header waited 6 to 8 cycles.
     - medium
     - ``hfh_chan`` reads its two hash banks in the same cycle, and the engine takes one operation a cycle with header decisions first.
     - ``hfh_chan`` unit test of four lookups answered in four consecutive cycles, and top test ``top_review_29``.
