=======
hfh_arb
=======

``hfh_arb`` merges the A and B lines of every channel into one stream of messages in sequence order. Each of the four payload ports has a message walker that reads the template's header fields and follows the message length field at eight bytes a cycle. The header goes to a decision engine, which keeps each channel's sequence state in a single-port RAM and decides the packet as a duplicate, a cut-through packet with a head and tail trim, or a packet to store in the ahead buffer. A trim stage per port then keeps exactly the decided messages and packs them into 128-bit beats. Admitted replay packets are not trimmed here. ``hfh_gap`` has already decided their admitted part, so they go to ``hfh_split`` whole from their first message on, and ``hfh_split`` drops the messages outside that part by count. The merge interleaves the four live ports and one deferred source (buffer releases and admitted replay) towards ``hfh_split``, one packet of a channel at a time.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``hfh_arb``
     - top, port instances, configuration copy, input gating after reset
   * - ``hfh_arb_port``
     - one payload port: walker, staging, pending header, packet records, trim
   * - ``hfh_arb_walker``
     - header fields and message boundaries of one port
   * - ``hfh_arb_replay``
     - replay packets cut into payload-aligned beats, with a walker that only predicts the split report
   * - ``hfh_arb_stage``
     - 16-item staging queue that continues in buffer pages when full
   * - ``hfh_arb_trim``
     - kept bytes, 128-bit packing, wait for the channel's turn, stores, end requests
   * - ``hfh_arb_engine``
     - operation issue, state RAM, pipeline E0 to E4, event FIFO, per-channel flags
   * - ``hfh_arb_rules``
     - the sequencing rules of one operation, combinational: declare commands, late aborts, fills and declarations, new holes
   * - ``hfh_arb_rules_decide``, ``hfh_arb_rules_end``
     - the rules proper to a header decision and to a packet end, handed on to ``hfh_arb_rules``
   * - ``hfh_arb_buffer``
     - 16 KiB page RAM, page owners and links, store writers, overflow queues
   * - ``hfh_arb_release``
     - park table and the release reader, inside ``hfh_arb_buffer``
   * - ``hfh_arb_merge``
     - five sources into one stream, deferred credits, channel turns, expected split reports
   * - ``hfh_arb_pkg``
     - internal types and sizes

Pipeline and latency
====================

A payload beat passes four registers on its way to ``hfh_split``. The decision runs beside it, started by the word that carries the last header field.

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Stage
     - Cycles
     - Work
   * - walker input
     - 1
     - beat registered, and on a packet's first beat the channel's template number read from the port's map
   * - template
     - (1)
     - a packet's first beat waits while the packet context is formed from its template
   * - walker step
     - 1
     - header field bytes captured, one or two message boundaries found, pieces written to staging
   * - header register
     - (1)
     - header fields raised the cycle after the word carrying the last of them
   * - engine E0 to E3
     - (4)
     - state read, forwarding, 64-bit compares, rules and state write
   * - engine E4
     - (1)
     - decision, events, parks, relabels and statistics registered
   * - trim
     - 1
     - kept bytes appended, 128-bit beat into the trim output register
   * - merge
     - 1
     - source chosen, beat into the output register

With the engine idle, a decision is ready 6 cycles after the count word is accepted at the port. Two pieces of eight bytes make a merged beat, so a packet's first beat leaves one cycle after its second kept piece. The engine takes one operation every two cycles, so four headers offered in the same cycle wait 0, 2, 4 and 6 cycles. Packet ends, split reports and declarations wait behind headers until one of them has waited 15 cycles.

Measured from the cycle a packet's first payload beat enters the port model to its first merged beat, with a 20-byte header and 24-byte messages:

.. list-table::
   :header-rows: 1

   * - Case
     - Min
     - Median
     - p90
     - p99
     - Max
   * - one channel per port, headers in the same cycle (``arb_header_collision``)
     - 15
     - 20
     - 21
     - 22
     - 22
   * - A and B packetized differently at line rate (``arb_trim_line_rate``, seed 1)
     - 13
     - 15
     - 112
     - 193
     - 217

The tail of the second case is the wait of a packet for the other line's packet of the same channel, which holds the channel until its last beat.

Decision engine
===============

Six kinds of operation share the engine: a header decision, a packet end (a stored packet takes effect, a heartbeat reveals a hole, an admitted packet reports its own abort, a packet of an unconfirmed session ends), a split report, a replay packet that ended before its first message byte, a declare command, and a host read of the channel state for ``CHAN_NEXT`` and ``CHAN_STATE``. A read changes nothing and answers in E4 with ``next``, whether a session started, whether a hole is open, the ahead pages and the ahead pages plus the pages waiting for release. Each reads the channel's state word in E0, gets it forwarded from E3 when the previous operation was on the same channel, compares ``s``, ``e`` and the packet end against ``next``, the highest end seen, the two buffered runs and the previous session's reported end in E2, and applies the rules and writes the word in E3. An operation may start two cycles after the previous one, or four or more, but never three, when its read would meet the write. An operation starts only when the event FIFO has room for two events and the park table for two entries for every operation in flight.

The engine has four statistics lanes. The first increment of an operation goes to the lane given by the two low bits of its channel, and the others follow in turn. The statistics block queues four distinct counters per lane, and a lane that carried the main count of every channel lost increments in ``top_four_ports_ab``.

The wait window is exact. A hole's opening cycle is stored in the state word, and an operation that would fill it compares its own effect cycle with ``t0 + W``. A fill that takes effect in ``t0 + W`` or later declares the hole itself before it is decided, so a declare command that arrives afterwards finds no hole. The opening cycle also names the hole. ``HOLE_OPEN`` and a ``HOLE_ABORT`` that reopens a range carry it, and a declare command declares only when it names the open hole, so a command that arrives after a fill never declares a hole that opened behind it.

Configuration
-------------

The unit keeps its own copy of the channel configuration, written from the broadcast of ``hfh_csr``. A write is registered once and then lands in two places in the same cycle:

* A 64-word register file holds the fields the engine reads (enable, arbitration mode, template, venue, key kind, output mode, wait window and ahead cap, 43 bits). It is read in E0 beside the state RAM and its word is registered in E1.
* Each live port keeps a 64 × 3-bit map from channel to template number, read when the port takes a packet's first beat. The port takes no beat in the cycle a write lands, so a read never meets a write.

The header carries the template number its walker used to the engine, and the decision names that template, so a packet is framed by the template it was walked with even when a write lands between the two reads. Replay packets take their template, venue, key kind and output mode from ``replay_desc``.

The unit relies on ``hfh_csr`` writing every channel after a core reset before any frame is let in.

Channel state
-------------

The state RAM holds 64 words of 674 bits (``hfh_ram_sp``). The channel's first packet initializes the word, and a flop per channel marks the words written since reset.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Use
   * - ``started``, ``prev_valid``
     - 2
     - a current and a previous session exist
   * - ``confirmed``, ``announced``
     - 2
     - a clean packet of the session has ended, and the session has been reported to ``hfh_gap``
   * - ``start_ticket``
     - 8
     - ticket of the packet that started the session
   * - ``session``, ``prev_session``
     - 128
     - current and previous session
   * - ``prev_end``
     - 64
     - highest end reported for the previous session, or the first sequence of a first session not yet reported
   * - ``next``
     - 64
     - first sequence not yet admitted, the lower end of the hole when one is open
   * - ``high``
     - 64
     - highest end seen in the session
   * - ``opened``
     - 24
     - cycle the open hole took effect
   * - ``first``, ``second``
     - 310
     - buffered runs above the hole and past a second break: valid, ``[lo, hi)``, head and tail page, packets, pages
   * - ``issue``
     - 8
     - next ticket of the channel

A hole is open when ``high`` is above ``next``. With two runs buffered, a packet past a third break declares the current hole at once, the second run becomes the first and the packet starts the second.

First starts
------------

A channel with no session is started by its first packet with a count, which is admitted whole and cut-through with the end kind ``END_CONFIRM``. No token goes into the stream and nothing is reported yet. While the session is unconfirmed, every packet of it that goes cut-through carries ``END_CONFIRM`` too, so its port raises an end operation at the last piece whether or not a byte was kept, and holds its next header until the engine has taken it. The end operation carries ``aborted`` and ``kept`` (a kept byte reached the merge). The engine acts on it as follows.

* A clean end confirms the session. If the session was not yet reported, a ``HOLE_SESSION`` without a token and with ``lo = hi`` = the first sequence goes to ``hfh_gap``, which announces it at once, and ``STAT_CHAN_SESSIONS`` counts it.
* An abort with nothing kept is a late abort that delivered nothing. An abort with bytes kept waits for the report of ``hfh_split``.

A late abort of the session's first packet (its ticket is ``start_ticket``) that delivered nothing, while the session is unreported and ``next`` and ``high`` still equal the packet's ``e``, undoes the start. ``started`` is cleared and no event or count is sent. Any other abort in an unreported session reports the session first, in the same operation, and is then handled as a late abort. A stored packet or heartbeat whose end finds no session takes the session-change path, so a provisional packet decided before the undo starts the session.

A packet of another session while the session is unconfirmed is a first start with a token. It parks a ``TOKEN_SESSION`` ahead of itself, reports the old session as a session change does (``HOLE_SESSION`` with the token, preceded by the report of the old session's start if that was still unreported), frees the buffered runs and goes cut-through. A session that takes effect from a provisional packet is confirmed.

Flops beside the RAM hold per channel: the ticket now served (8 bits), a pending session token and its ticket (9 bits), the number of admitted packets still being stored (4 bits) and the pages waiting for release (7 bits).

Ordering
========

Every item of a channel's stream (cut-through packet, released run, token) takes a ticket when it is decided. The merge serves each channel's tickets in order. A cut-through packet waits in the trim with its first kept byte until its ticket is served, and passes the turn on at its last beat. A packet that ``hfh_split`` will report (its last beat is aborted or it may be malformed) keeps the turn until the engine has handled the report, so no later item of the channel overtakes the abort token. Tokens and released runs wait in the park table of the buffer until their ticket is served.

While a channel has more than two pages waiting for release (``BEHIND_PAGES``), or an admitted packet still being stored, its next admitted packets are stored behind them instead of waiting in staging. They are released in turn like any other run. A live packet therefore waits at most for the release of two pages, or for the other line's packet of its channel, and the port goes on taking beats while it waits. The engine reads both conditions in E3 of each decision, so the first packet decided after the backlog has drained goes cut-through.

We tried a looser rule, storing behind only while more than six pages wait and ignoring packets still being stored. It made the ports wait in staging far more often, and overflow rows carry the whole UDP payload at 16 bytes a row against 32 for a stored packet. In ``top_latency`` ports overflowed, and after the aborts that followed the reference model found sequences of one channel neither applied nor declared, so the rule above stays.

A waiting port keeps taking beats. Its staging holds 16 pieces in flops, and further pieces go in pairs into overflow rows in a page chain of the port's own. The queue reads them back in order once it has room, two rows in flight.

Ahead buffer
============

The buffer is a single-port RAM of 512 rows of 256 bits (``hfh_ram_sp``), in 64 pages of 8 rows.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Row
     - Contents
   * - stored packet, row 0 of its first page
     - descriptor: ``desc_t`` as it will leave, kept bytes, abort mark, report flag (177 bits)
   * - stored packet, following rows
     - the kept message bytes, 32 a row, continued on linked pages
   * - overflow row
     - two staging pieces (196 bits)

Each page has an owner in flops (a store writer, an ahead run of a channel, waiting for release, an overflow queue, or free) and a link to the next page. A store writer allocates pages as the packet arrives and writes the descriptor last, once the length and abort mark are known. A packet is done only when its last row is in the RAM, because the engine may free its pages right after. The engine moves a whole chain from one owner to another in one cycle by relabeling, and links chains by rewriting one link.

Eight pages are kept for in-sequence data. An ahead store gets a page only while more than eight are free. Overflow queues and packets stored behind buffered data may use the reserve. A channel's ahead pages are checked against its cap after every store, and a cap above 56 acts as 56.

Releases are read one packet at a time. Released items of different channels take turns at packet boundaries, so a long run does not hold back other channels. Each row leaves as two beats through the deferred source. The first beat of a row leaves straight from the RAM output, so back-to-back rows take two cycles each.

RAM cycles go to two classes in turn when both have work: staging rows of the ports (spills and fetches) and the other users (the release reader and the store writers). Within a class the users take turns.

Merge
=====

The merge takes a beat from a live port whenever one is offered, in turn among the ports, and a deferred beat only when no live beat is offered and a credit is held. It starts with ``DEFERRED_CREDITS`` (6) credits and spends one per deferred beat, tokens included. A credit that ``hfh_split`` returns in a cycle can be spent in that cycle. The deferred source switches between releases and replay at packet boundaries.

While a live packet is due, the deferred source keeps at most ``DEFERRED_LIVE_CREDITS`` (2) beats outstanding, the bound that ``hfh_split`` gives for a live message. A port holds this limit from the cycle its header is offered to the engine until the trim takes the last piece of the admitted packet, so the limit is in force at least six cycles before the packet's first beat can reach the merge (E0 to E4, the trim and the merge register). Beats sent beyond two before that have left the framer by then unless the message pipeline is stalled. The other credits are spent only while no port has a packet due, which is when the buffer carries whole channels, as after sessions start at line rate. A port whose live packet holds its first kept byte in the trim, waiting for its channel's turn, is not counted as due. Everything behind it on the port waits too, and its turn comes from another source, usually the release of its own channel, which would otherwise be held to two beats in flight. The flag is registered, so the full limit stays open one cycle after the turn is served, and a packet that has waited for its turn can find up to six deferred beats ahead of it. A token is one beat with ``first``, ``last`` and ``desc.token`` set, ``desc.first_seq`` at the range's lower end and no bytes.

Reports from ``hfh_split`` are paired in order with the packets the merge saw leave with a report expected, through a 4-entry FIFO. A report for a replayed packet releases nothing and changes no channel state. It goes to ``hfh_gap`` as ``HOLE_REPLAY``, and so does a replay packet that ended before its first message byte, which the replay source sends to the engine as a packet end. A replayed packet that leaves the merge with no report expected is announced on ``replay_done_valid``.

Replay source
=============

A replay packet arrives in 64-bit words with its ``replay_desc`` on the first word. The replay source pairs the words into 16-byte beats aligned to the UDP payload and never moves a byte within a beat. Beats that hold only header bytes are dropped. The first kept beat is the one holding byte ``header_bytes`` of the packet's template, and its ``lead`` is ``header_bytes`` modulo 16. The descriptor carries ``skip``, ``first_seq`` and ``count`` from ``replay_desc``, so ``hfh_split`` frames and drops the ``skip`` messages ahead of the admitted ones and drops whatever follows the ``count`` admitted messages. A packet that ends at or before ``header_bytes`` sends no beat and goes to the engine as a replay packet end. An empty last word, which closes an aborted frame, ends the beat it falls in, or opens a beat of one byte with the abort mark when it falls on a beat edge. ``hfh_split`` never frames a beat with the abort mark, so that byte is never read.

Reports of ``hfh_split`` are paired with packets by order, so the merge must know which packets will be reported. A replay packet is reported when its last word carries the abort mark or when one of its ``skip + count`` framed messages is malformed. A walker of its own follows the packet's message lengths beside the beats and gives this at the last word. The last beat waits for it in the output register, and the next packet's first word waits until it is known. The walker takes the template number from ``replay_desc``.

Gap interface
=============

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Event
     - Sent when
   * - ``HOLE_OPEN``
     - a decision opens a hole ``[lo, hi)``, stamped with the cycle it took effect
   * - ``HOLE_FILLED``
     - a packet reaches the buffered run or ``high`` before the window ends
   * - ``HOLE_DECLARED``
     - a declare command finds the hole open, the cap is reached (``at_cap``), a third break forces it, or a fill comes at or after ``t0 + W``. The declared range is ``[next, b)``. A ``TOKEN_GAP`` enters the stream in its place.
   * - ``HOLE_ABORT``
     - a report of ``hfh_split`` or an admitted packet that ended before its first kept byte. ``declared_now`` and ``token_sent`` follow the late-abort rules below.
   * - ``HOLE_SESSION``
     - a session change (``token_sent`` set, old range ``[next, high)``), or a previous-session packet past the reported end (``token_sent`` clear, range from the reported end to its ``e``)
   * - ``HOLE_NONE``
     - a declare command found no hole, or not the hole it names
   * - ``HOLE_REPLAY``
     - a replay packet was cut short, ``[k, e)`` of its admitted part

Late aborts and sessions
========================

A report is judged in the session it names. When the aborted packet came before a session token that has not yet entered the stream, the range ``[k, e)`` belongs to the old session and is reported at once with ``declared_now`` and the old session. If old-session packets were admitted after it, a ``TOKEN_ABORT`` (or ``TOKEN_GAP`` when nothing was delivered) enters the stream in the packet's place, ahead of them. Otherwise no token is sent and the session token follows. In the current session, ``next == e`` makes ``[k, e)`` the hole again with a fresh window, and ``next > e`` declares it at once.

A packet stored behind buffered data that ends with an abort mark, a malformed message or no pages is dropped whole. It was admitted at its header, so it is handled as an aborted packet that delivered nothing.

A stored ahead packet that ``next`` has moved into by the time it ends is dropped, and its part above ``next`` becomes a hole for the other line to fill.

Storage
=======

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
   * - State RAM
     - 64 × 664 bits
   * - Configuration register file
     - 64 × 43 bits
   * - Template map, per live port
     - 64 × 3 bits
   * - Buffer RAM
     - 512 × 256 bits
   * - Staging, per live port
     - 16 × 98 bits
   * - Packet records, per live port
     - 12 × 185 bits
   * - Park table
     - 16 × 105 bits
   * - Page owners and links
     - 64 × 15 bits
   * - Per-channel flops (turn, session token, stored and release counts)
     - 64 × 28 bits
   * - Event FIFO
     - 8 × 269 bits

No flop array exceeds 4,096 bits.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 34 8 20 38

   * - Port
     - Dir
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - logic
     - core clock, active-low asynchronous reset
   * - ``pay_beat_valid[4]``, ``pay_beat_ready[4]``, ``pay_beat[4]``, ``pkt_info[4]``
     - in
     - ``pay_beat_t``, ``pkt_info_t``
     - UDP payloads from ``hfh_hdr``, ``pkt_info`` with the first beat
   * - ``chan_cfg_wr_valid``, ``chan_cfg_wr``
     - in
     - logic, ``chan_cfg_wr_t``
     - channel configuration writes from ``hfh_csr``
   * - ``templates[8]``
     - in
     - ``template_t``
     - layout templates
   * - ``replay_beat_valid``, ``replay_beat_ready``, ``replay_beat``, ``replay_desc``
     - in
     - ``pay_beat_t``, ``replay_desc_t``
     - admitted replay from ``hfh_gap``, descriptor with the first beat
   * - ``hole_evt_valid``, ``hole_evt_ready``, ``hole_evt``
     - out
     - ``hole_evt_t``
     - hole events to ``hfh_gap``
   * - ``declare_cmd_valid``, ``declare_cmd_ready``, ``declare_cmd``
     - in
     - ``declare_cmd_t``
     - expired windows from ``hfh_gap``
   * - ``mrg_beat_valid``, ``mrg_beat_ready``, ``mrg_beat``
     - out
     - ``mrg_beat_t``
     - merged stream to ``hfh_split``
   * - ``abort_rpt_valid``, ``abort_rpt_ready``, ``abort_rpt``
     - in
     - ``abort_rpt_t``
     - aborted and malformed packets from ``hfh_split``
   * - ``replay_done_valid``, ``replay_done_channel``
     - out
     - logic, ``chan_t``
     - a replay packet reached ``hfh_split`` whole
   * - ``chan_read_valid``, ``chan_read_ready``, ``chan_read_channel``, ``chan_read_done``, ``chan_read_rsp``
     - in, out
     - ``chan_t``, ``chan_read_rsp_t``
     - host reads of a channel's state from ``hfh_csr``
   * - ``deferred_credit``
     - in
     - logic
     - one deferred beat credit back from ``hfh_split``
   * - ``stat_inc[4]``
     - out
     - ``stat_inc_t``
     - statistics increments, four a cycle

No input is taken during reset or in the first cycle after it.

Verification
============

The testbench ``tb_hfh_arb`` drives the four ports with models that send frames at 390.625 MHz beat rate into a 24-beat receive FIFO, so a stall longer than the FIFO shows up as an ingress drop, or as fast as the unit takes them. A split model frames the merged stream, checks every message's bytes against the session the token order says is current, reports aborts and returns credits after a random delay. Like ``hfh_split``, it starts a packet at its first beat's ``lead``, frames and drops the ``skip`` messages, and ignores what follows the counted messages of a replayed packet. A gap model arms a timer on ``HOLE_OPEN`` and issues ``declare_cmd`` in cycle ``t0 + W``. A ledger written from the rules checks that every sequence is delivered at most once, in order per channel, and that every sequence not delivered lies in exactly one declared or abandoned range. The channel configuration reaches the unit as ``hfh_csr`` sends it: every channel is written after reset, and a channel is written again whenever a test changes its word. A test queues a frame only once the writes have landed.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Case
   * - ``arb_in_order``, ``arb_duplicates``
     - one line in order, then B a copy of A
   * - ``arb_trim_overlap``, ``arb_short_messages``
     - overlapping packetization, and messages of 9 to 13 bytes with several ends in a beat
   * - ``arb_fill_ahead_of_buffer``
     - finding 1: B fills the hole while A's later packets are buffered behind it
   * - ``arb_loss_both_lines``, ``arb_heartbeat``
     - losses on one and both lines, holes revealed by heartbeats
   * - ``arb_session_skew``
     - finding 5: A changes session while B lags far behind
   * - ``arb_late_abort_rehole``, ``arb_late_abort_expiry``, ``arb_late_abort_overtaken``
     - both branches of the late abort rule
   * - ``arb_corrupt_session``
     - corrupt session and sequence fields in aborted frames change nothing
   * - ``arb_ce_abort_old_session``, ``arb_ce_prev_session_tail``, ``arb_ce_fcs_after_last_message``
     - the counterexamples and decisions of the protocol model
   * - ``arb_modes``, ``arb_header_collision``
     - A-only and B-only modes, finding 10 with four headers at once
   * - ``arb_window_edge``
     - a fill in ``t0 + W - 1`` fills, one in ``t0 + W`` finds the hole declared
   * - ``arb_replay``
     - admitted replay on the deferred source, with skipped messages before the admitted range and trailing ones after it, in packets of 500 and 1,100 bytes
   * - ``arb_cap_starvation``
     - finding 13: one channel held in a hole at line rate reaches its cap while two others wait and spill
   * - ``arb_trim_line_rate``
     - finding 2: A and B packetized differently at line rate on all ports
   * - ``arb_session_start_line_rate``
     - as above, with the sessions starting at line rate
   * - ``arb_abort_line_rate``
     - an FCS abort in mid-packet closed by an empty beat with the abort mark, as ``hfh_hdr`` sends it, then random aborts on both lines at line rate on all four ports
   * - ``arb_declare_stale``
     - a hole filled in the cycles around its deadline, with a new hole opened behind the fill and the old command arriving after it
   * - ``arb_expiry_all_channels``
     - every channel expiring in one cycle, with fills in ``T - 1`` and ``T + 1`` on each channel in turn
   * - ``arb_replay_cut``
     - replay packets truncated, malformed and cut inside their first message, each reported as ``HOLE_REPLAY``, and a whole one on ``replay_done_valid``
   * - ``arb_random``
     - random packetization, losses, aborts, heartbeats and a session change on six channels, with backpressure from ``hfh_split`` and ``hfh_gap`` and a reset in mid-traffic

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``make unit-hfh_arb`` (seeds 1, 2, 3)
     - PASS, 29 tests. ``arb_abort_line_rate`` fails on seeds 2 and 3 (4 and 2 beats lost at ingress) and is listed as a known failure.
   * - seeds 4 to 12
     - not run since the release path changed

Verilator ``-Wall`` and slang are clean on both builds, and Yosys elaborates the unit with no latch, loop or multiple driver. Timing has not been run. The paths we expect to be longest are the rules in E3 (64-bit compares are registered in E2, but the rules select among about 20 outcomes) and the page allocation, which finds the lowest of 64 free pages.

Known issues
============

* Aborts at line rate on all four ports (``arb_abort_line_rate``) open holes, and the packets stored behind them share the one RAM port with the overflow rows of all four ports, the store writers and the reader. Seed 1 loses no beat, and seeds 2 and 3 lose 4 and 2 at ingress. The counts move with small changes of timing. Session starts at line rate (``arb_session_start_line_rate``) lose nothing now that a first packet goes cut-through.
* The top-level latency tail (``top_latency``) is 93 cycles on seed 1 with a median of 35. The backlog of first packets that once pushed it past 1,500 cycles is gone, and the remaining tail has not been traced.
* While traffic is queued, ``hfh_split`` takes about three merged beats in four in ``top_throughput``. The limit is the message rate of ``hfh_sym`` and ``hfh_book``, not the deferred credits or the 128-bit path. A 24-byte message takes 1.5 beats of 16 bytes, so 0.5 messages a cycle is 0.75 beats a cycle. In the first 10,588 busy cycles of seed 1, 5,333 messages left ``hfh_split`` (0.50 a cycle) in 8,037 merged beats (0.76 a cycle), and ``hfh_book`` refused an update from ``hfh_sym`` in 4,093 of those cycles. The feed offers two unique streams of packets of 24 to 40 messages with 86 bytes of preamble, gap, headers and FCS each, which is 117 million messages a second per stream, 0.39 messages or 0.59 beats a cycle in all. The headroom left for a backlog is 0.11 messages a cycle (22 percent).
* A first start that another session replaces before it has taken hold is reported ahead of the session change but not counted in ``STAT_CHAN_SESSIONS``.
* A stored packet starts on a page of its own rather than directly behind the previous one of its channel.
* A packet stored behind buffered data that aborts is dropped whole, including messages before the fault.

For the specification
=====================

* Four headers offered together wait 0, 2, 4 and 6 cycles for the engine, not at most 2. Each operation reads and writes the channel's state word, so the single-port state RAM allows one operation every two cycles, and two headers together meet the rule. A 1R1W state array would allow one operation a cycle and still give 0, 1, 2 and 3 cycles. Four headers within 2 cycles need two operations a cycle, which takes two reads and two writes a cycle (a second engine pipeline on a two-port state RAM, with a check that the two operations are on different channels).
* The deferred source holds 6 beat credits but keeps at most 2 outstanding while a live packet is due, counted from the header. A live message therefore waits behind at most two deferred beats once the credits spent before its header have returned, which takes the credit loop of ``hfh_split`` (about five cycles) against the six cycles from header to first merged beat. The specification's rule of one deferred message should be read with this lead time.
* The rule that stores admitted packets behind more than two pages of buffered data, in place of a wait in staging.
* Stored packets are page aligned, so a channel may hold several partly filled pages.
* A fill at or after ``t0 + W`` declares the hole itself with ``HOLE_DECLARED``, and the later declare command gets ``HOLE_NONE``.
* A late abort in an old session is reported with ``HOLE_ABORT``, ``declared_now`` and the old session. It carries a token only when old-session packets were admitted after it. This follows the protocol model, which found the rule without a token unsafe.
* A token beat has ``desc.first_seq`` at its range's lower end and ``bytes`` of zero.
* ``hfh_split`` must report exactly the packets whose last beat is aborted, or that it finds malformed, in stream order, because reports are paired with packets by order. For a replayed packet that means a malformed message among the ``skip + count`` it frames, and never one among the trailing messages it drops.
