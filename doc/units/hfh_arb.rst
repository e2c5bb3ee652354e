=======
hfh_arb
=======

``hfh_arb`` decides every live packet from its header and never walks its messages. Each of the four payload ports captures the sequence, count and session fields at the template's offsets, asks the decision engine, and then forwards the packet cut-through, stores it in the ahead buffer or drops it, at line rate. The decision names the messages to skip and to keep, and ``hfh_split``, whose framer finds every message boundary anyway, drops the rest. Items of one channel (live packets, releases of buffered runs, stored packets and tokens) enter the merged stream in the order they were decided, by a ticket that the merge checks against a serve count per channel.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``hfh_arb``
     - top, configuration copy, input gating after reset, port instances
   * - ``hfh_arb_port``
     - one payload port: template map, header capture, decision wait, word pairing, forward, store or drop, end requests
   * - ``hfh_arb_engine``
     - operation issue, channel state register file, stages S0 to S4, same-channel bypass, rules, hole event FIFO, token queue pushes, deferred item pushes, per-channel pending counts, statistics
   * - ``hfh_arb_buffer``
     - 16 KiB page RAM, page links and free list, one store writer per port, kept-range and packet-end tables, deferred item queue and its reader
   * - ``hfh_arb_replay``
     - admitted replay packets from ``hfh_gap`` cut into payload-aligned beats
   * - ``hfh_arb_merge``
     - four live sources, the token queue, the deferred reader and the replay source into one stream, serve counts, deferred credits
   * - ``hfh_arb_pkg``
     - internal types and sizes

Port front
==========

A port takes one 64-bit word a cycle from ``hfh_hdr``. Its ready is a register, and two words of skid sit behind it, so no combinational path runs from the engine or the merge back into ``hfh_hdr``. A waiting port simply stops taking words, and the receive FIFO of ``hfh_rx`` holds the frame.

On a packet's first word the port reads the channel's template number from its own 64 × 3-bit map, written from the configuration broadcast, and takes the template's ``header_bytes``, ``seq``, ``count``, ``session`` and ``little_endian`` from its copy of those fields. The copy is a flop per bit, loaded from the ``templates`` input every cycle, so the field plan is worked out from a register and sees a template write one cycle after the input does. Each field byte is captured from the word that carries it. In the cycle after the word that carries the last byte of the three fields, the port raises ``head`` with ``s``, the count and the session. The engine forms ``e = s + count`` itself. A packet whose last word comes first raises ``head`` with ``short_packet`` at that word. When that word carries the abort mark, the port raises no ``head`` and drops the frame itself, because nothing of its header is known and only the receive counter of its abort may count it.

The port then waits for the decision. Words that arrive meanwhile stay in the skid or in the receive FIFO.

* ``DECIDE_DROP``: the rest of the packet is consumed at one word a cycle.
* ``DECIDE_FORWARD``: words are paired into 128-bit beats aligned to the UDP payload, so byte ``j`` of the payload sits at byte ``j mod 16`` of a beat. Beats that hold only packet-header bytes are dropped, and the first beat sent has ``lead = header_bytes mod 16``. The first beat carries the descriptor built from the decision, the port's template number, the line and the packet's stamp. Beats go to the merge under the decision's ticket. A packet that ends before its first kept byte still sends one beat, of one byte with its abort mark or with ``bytes == lead``, so that ``hfh_split`` sees and reports it.
* ``DECIDE_STORE``: the same beats go to the port's store writer in the buffer, from the decision's first page on. The first page is the free list head in the cycle of the decision, which the port takes from the buffer itself.
* ``DECIDE_RETRY``: the port raises the same ``head`` again. The engine gives this when a fill meets a hole whose window has run out, after it has declared the hole.

At the packet's last word the port raises an end request when the decision's ``end_kind`` is ``END_CONFIRM`` or ``END_PREV_TAIL``, or ``END_PROVISIONAL`` with ``DECIDE_DROP`` (a heartbeat or a packet with no pages). The store writer raises ``END_PROVISIONAL`` for a stored packet, once the packet's last row is in the RAM. A port takes the next packet's first word only when the engine has taken its end request.

Decision engine
===============

The engine takes one operation a cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Operation
     - Source
   * - header
     - the four ports, first in priority, round robin among them
   * - end
     - the four ports and the four store writers
   * - report
     - ``abort_rpt`` from ``hfh_split``
   * - declare
     - ``declare_cmd`` from ``hfh_gap``
   * - read
     - host read of a channel's state from ``hfh_csr``

Reports, declarations and host reads come from other units. One that is not issued in the cycle it arrives waits in a one-entry register, and its ready is a flop that is set while the register is empty, so no ready path runs from the engine's choice back into ``hfh_split``, ``hfh_gap`` or ``hfh_csr``. An input issued in the cycle it arrives loses no cycle, and the ready is low only while the register is full. The readies of headers and ends are flops too, raised in the cycle after the operation is issued, so no path runs from one port's word state through the choice into another port or into the buffer. The source keeps its request up in that cycle, and it is not issued again because its channel clashes with the operation then in S1. The decision still comes four cycles after the issue. A port end or a store end holds its source for that extra cycle, so store ends reach the engine at most every other cycle.

A port's header and end share one term of the gather, because the end carries the head that the port raised. The buffer shows one store end at a time, with its own valid per port and one set of fields.

Other operations take the cycles that no header wants. An operation is never issued when it names the channel of the operation issued in the previous cycle. Two operations on one channel are therefore at least two cycles apart, and A and B copies of one channel are decided in consecutive free cycles.

An operation is also issued only when the hole event FIFO (``EVENT_DEPTH`` pairs), the token queue (``TOKEN_DEPTH``) and the deferred queue (``DEFER_DEPTH``) have room for what its kind can produce, on top of what the operations already in flight may push. An operation counts what its kind can produce until its pushes show in the queue's own count, which for the event FIFO is from S4 on and for the token and deferred queues the cycle after S4. A kind that lacks room lets the next kind in priority go.

.. list-table::
   :header-rows: 1

   * - Operation
     - Event pairs
     - Tokens
     - Deferred items
   * - header, store end
     - 1
     - 1
     - 2
   * - port end
     - 1
     - 1
     - 0
   * - declaration
     - 1
     - 1
     - 1
   * - report
     - 1
     - 1
     - 0
   * - host read
     - 0
     - 0
     - 0

Every kind except a report also leaves ``REPORT_RESERVE`` (2) token slots and event pairs free. Tokens and deferred items drain only through ``hfh_split``, and so do token events, which ``hfh_gap`` takes only while the outcomes of earlier tokens free its table. ``hfh_split`` stops framing while its report head and spare are full, so a report that waited for those queues would stop the block. A report therefore needs no deferred slot, and the reserve keeps the other kinds from taking the last token slots and event pairs while ``hfh_split`` waits for it. A port's end carries no pages, so it releases nothing. A host read that has waited 15 cycles goes ahead of every other operation.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - S0
     - operation chosen, state and configuration register files read
   * - S1
     - read data registered, state taken from S3 or S4 when either holds the same channel
   * - S2
     - 64-bit compares of ``s`` and ``e`` against ``next``, ``high``, ``run_lo``, ``run_hi`` and ``prev_end``, of ``e`` against ``base - 2^31``, the session compares, ``s - next`` and the hole age ``now - hole_id``
   * - S3
     - rules: new state and the result slots (decision, up to two hole events, up to two queue pushes, one kept-range write, one link, one splice, one page take, up to two statistics increments)
   * - S4
     - state written, results registered and sent

Channel state
-------------

The state sits in a 1R1W register file of 64 words (``hfh_ram_rf``). A flop per channel marks the words written since reset, and an unwritten word reads as all zero.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Use
   * - ``started``, ``confirmed``, ``announced``, ``prev_valid``, ``lone_start``
     - 5
     - a session exists, a clean packet of it has ended, it has been reported to ``hfh_gap`` (it took hold), a previous session exists, no header of the session has been decided since its first start
   * - ``prev_unheld``, ``start_line``
     - 2
     - the previous session was replaced before it took hold, line of the packet that started the current session
   * - ``epoch``
     - 1
     - session generation, toggled at every session change and at a first start that replaces another session
   * - ``session``, ``prev_session``
     - 128
     - current and previous session
   * - ``prev_end``
     - 64
     - highest end reported for the previous session
   * - ``base``
     - 64
     - ``s`` of the packet that started the session
   * - ``next``, ``high``
     - 128
     - first sequence not yet admitted, highest end seen; a hole is open when ``high > next``
   * - ``hole_id``
     - 24
     - cycle the open hole took effect
   * - ``run_valid``, ``run_lo``, ``run_hi``
     - 129
     - the buffered run above the hole
   * - ``run_first``, ``run_last``, ``run_pages``, ``run_packets``
     - 26
     - the run's first and last page, its pages and packets
   * - ``ticket``
     - 8
     - next ticket of the channel

Beside it, flops hold per channel the number of tokens and deferred items not yet through the merge (``pending``, 5 bits). The engine adds its pushes in S4, the merge subtracts each item whose last beat it sent, and S3 sees a push from S4 of the same channel through the bypass.

Rules
-----

Header, for ``[s, e)`` of session ``S`` with ``count`` messages on line ``L``:

1. ``short_packet``: dropped, ``STAT_CHAN_MALFORMED``.
2. Line disabled (channel disabled, or A-only with ``L = B``, or B-only with ``L = A``): dropped, ``STAT_PORT_DISABLED`` and ``STAT_CHAN_DISABLED``.
3. No session: with ``count > 0`` a first start, forwarded whole with ``END_CONFIRM``. ``session = S``, ``base = s``, ``next = high = e``, unconfirmed and unannounced. A heartbeat is dropped with ``END_PROVISIONAL``.
4. ``S`` is the previous session, ``L = start_line``, ``count > 0`` and ``s <= prev_end``: the previous session resumes. ``TOKEN_SESSION``, ``HOLE_SESSION`` (token sent) for the old ``[next, high)`` with ``new_first = prev_end``, the run spliced back, ``prev_session = session``, ``prev_end = high``, ``prev_unheld = !announced``, ``epoch`` toggled, confirmed and announced, ``STAT_CHAN_SESSIONS``. With ``e > prev_end`` the packet's ``[prev_end, e)`` goes to decode under the ticket after the token (``STAT_CHAN_TRIMMED`` when ``s < prev_end``) and ``next = high = e``. Otherwise it is dropped as a duplicate and ``next = high = prev_end``. With ``prev_unheld`` the resume happens at the header and the packet is forwarded. Otherwise the packet is stored like a session change (``END_PROVISIONAL``, dropped with ``END_PROVISIONAL`` when no first page is free), and the resume is decided at its end.
5. ``S`` is the previous session otherwise: duplicate. ``END_PREV_TAIL`` when ``e > prev_end``.
6. ``S`` is another session: while unconfirmed and ``count > 0``, a first start that replaces the current one, with a ``TOKEN_SESSION`` ahead of it and ``HOLE_SESSION`` (token sent) for the old ``[next, high)``. ``prev_unheld = !announced``, and an unannounced old session is never announced. Otherwise provisional (stored, ``END_PROVISIONAL``; a heartbeat is dropped with ``END_PROVISIONAL``).
7. ``S`` current, unconfirmed, ``base - e >= 2^31``: a first start again, as in 6 with the same session, ``HOLE_SESSION`` with an empty old range. ``epoch`` is kept, because the session has not changed.
8. ``S`` current, ``e <= next``: duplicate (a heartbeat is not counted).
9. ``S`` current, ``s <= next < e``: admitted as ``[next, k)`` with ``k = run_lo`` when a run is buffered and ``e > run_lo``, otherwise ``k = e``. If a hole is open and its age has reached the wait window, the operation declares the hole instead and answers ``DECIDE_RETRY``. A run reached closes the hole (``HOLE_FILLED``), ``next = run_hi``, and the run is released after the packet. If ``high`` is then above ``next``, ``[next, high)`` opens as a new hole (``HOLE_OPEN``). Without a run, ``next = e`` and the hole closes when ``e >= high``. The packet is forwarded, or stored behind with its kept range fixed now when ``pending > 0``. Stored behind with no free page at all, it is dropped and ``[next, e)`` opens as a hole (``STAT_CHAN_BUFFER_FULL``).
10. ``S`` current, ``s > next``: a heartbeat is dropped with ``END_PROVISIONAL``. A copy of the buffered run (``run_lo <= s`` and ``e <= run_hi``) is a duplicate. Everything else is provisional and stored with ``END_PROVISIONAL``, also when it lies inside the hole or beyond a second break, because a fill or a declaration before its last beat can change its class. It is decided at its end. An ahead store takes a page only while more than ``RESERVE_PAGES`` are free, and is otherwise dropped with ``END_PROVISIONAL``.

A header of a channel with an unconfirmed session that is forwarded carries ``END_CONFIRM``. Any valid header of the current session that finds it confirmed but unannounced announces it first (``HOLE_SESSION`` without a token, ``lo = hi = base``, ``STAT_CHAN_SESSIONS``).

End:

* ``END_CONFIRM``: a clean end confirms the session. If it is unannounced, ``HOLE_SESSION`` without a token and with ``lo = hi = base`` announces it and ``STAT_CHAN_SESSIONS`` counts it, unless ``lone_start`` is set and no hole is open. The start then stays unannounced, so that a malformed report of its first packet can still undo it. An aborted end changes nothing, and the split report follows.
* ``END_PREV_TAIL``: a clean end in the same previous session with ``e > prev_end`` sends ``HOLE_SESSION`` without a token for ``[prev_end, e)`` of the old session, and ``prev_end = e``.
* ``END_PROVISIONAL`` clean of a packet that meets the conditions of header rule 4 in that cycle, whether or not the previous session took hold: the previous session resumes as in rule 4. With ``e > prev_end`` the stored packet is released after the token with ``skip = prev_end - s`` and ``count = e - prev_end``. A packet with ``e > prev_end`` that has no pages (``no_page``, or dropped at its header) resumes nothing. It counts ``STAT_CHAN_BUFFER_FULL`` and is handled as in the next rule. A stored packet with ``e <= prev_end`` is a duplicate, and when the old session holds a run, the run's last page is linked to the packet and both go back in one splice.
* ``END_PROVISIONAL`` clean of any other packet whose session is the previous one (stored, dropped for lack of pages, or a heartbeat): its pages are spliced back, and with ``e > prev_end`` the range is reported as for ``END_PREV_TAIL``.
* ``END_PROVISIONAL`` aborted: the packet's pages are spliced back, nothing else changes.
* ``END_PROVISIONAL`` with ``no_page``, or dropped for lack of pages: pages spliced back, ``high = max(high, e)``, and ``HOLE_OPEN`` for ``[next, high)`` if no hole was open. With ``e <= next`` it is a duplicate (``STAT_CHAN_DUPLICATE``). Otherwise ``STAT_CHAN_BUFFER_FULL`` counts it when the writer was refused a page, when the packet has become a fill (``s <= next``), or when it is still ahead of ``next`` and would be kept (no hole, a hole with no run, or an extension of the run).
* ``END_PROVISIONAL`` clean is decided again. No session: the session starts, confirmed and announced (``HOLE_SESSION`` without a token), ``next = e``, and the packet is released. Another session: a session change, ``TOKEN_SESSION``, ``HOLE_SESSION`` (token sent, old ``[next, high)``), the run spliced back, ``prev_session = session``, ``prev_end = high``, ``prev_unheld = !announced``, the packet released after the token, ``next = high = e``, ``epoch`` toggled, ``STAT_CHAN_SESSIONS``. Current session with ``e <= next``: a duplicate, pages spliced back. Current session with ``s <= next < e``: a fill whether or not a hole is open, released in sequence under the next ticket as ``[next, k)`` with ``k`` chosen as in header rule 9 (kept range ``skip = next - s``, ``count = k - next``, ``STAT_CHAN_TRIMMED`` when trimmed). A run reached closes the hole (``HOLE_FILLED``), ``next = run_hi``, the run is released after the packet, and ``[next, high)`` opens as a new hole if ``high`` is still above ``next``. Without a run, ``next = e`` and the hole closes when ``e >= high``. If a hole is open and its age has reached the wait window, the hole is declared first as by a declaration. The end cannot be retried, so the packet's pages are then spliced back, ``high = max(high, e)``, and ``[next, high)`` opens as a new hole if ``high`` is above the new ``next``. ``s - next >= 2^31``: ``[next, s)`` is declared at once (``HOLE_DECLARED``, ``TOKEN_GAP``) and the packet is released. No hole: ``HOLE_OPEN`` for ``[next, s)``, the packet becomes the run, ``high = e``. A hole with no run: the packet becomes the run, ``high = max(high, e)``. A packet that extends the run is appended with ``skip = run_hi - s`` and ``count = e - run_hi``. Anything else is spliced back and raises ``high``. A run that reaches ``ahead_cap`` pages (above 56 acts as 56) declares the hole at once (``HOLE_DECLARED`` with ``at_cap``, ``STAT_CHAN_CAP``). A heartbeat with ``s > next`` raises ``high`` to ``s``, and first announces a confirmed start that is still unannounced, because the hole it opens rules out the undo.

Report (``abort_rpt`` of a live packet):

* ``epoch`` differs from the channel's: the packet belongs to an old session. ``HOLE_ABORT`` with ``declared_now`` and the previous session, no token.
* The session is unannounced, no other header of it has been decided since the first start (``lone_start``), nothing was delivered, ``k = base`` and ``next = high = e``: the start is undone (``started = 0``, ``confirmed = 0``), nothing is sent. A duplicate dropped after the start clears ``lone_start``, because the start must then stay for the range that copy carried.
* ``next < e``, which only a first start again 2^31 or more below the reported packet leaves: no range changes and nothing is declared. When anything was delivered, ``TOKEN_ABORT`` and ``HOLE_ABORT`` with ``lo = hi = k`` (token sent) go out and ``STAT_CHAN_ABORTS`` counts it.
* An unannounced session is announced first (``HOLE_SESSION`` without a token), then:
* ``next == e``: ``next = k``, ``HOLE_ABORT`` with a new ``hole_id`` reopens ``[k, e)`` with a fresh window.
* ``next > e``: ``HOLE_ABORT`` with ``declared_now``.
* A token goes into the stream when anything was delivered (``TOKEN_ABORT``, ``STAT_CHAN_ABORTS``) or when the range is declared at once (``TOKEN_GAP``). ``malformed`` counts ``STAT_CHAN_MALFORMED``.

A report of a replay packet (``abort_rpt.replay``) sends ``HOLE_REPLAY`` for ``[k, e)`` and counts ``STAT_CHAN_MALFORMED`` when malformed.

Declare: when a hole is open and ``hole_id`` matches, ``[next, b)`` is declared with ``b = run_lo`` or ``high``, ``TOKEN_GAP``, ``STAT_CHAN_GAPS``, the run is released after the token and ``next`` moves to its end, and ``[next, high)`` opens as a new hole if ``high`` is still above ``next``. Otherwise ``HOLE_NONE``.

Every token, release and stored-behind packet takes the channel's next ticket, in the order listed in its rule.

Ahead buffer
============

The buffer is a single-port RAM of 512 rows of 256 bits (``hfh_ram_sp``) in 64 pages of 8 rows. A stored packet owns whole pages, starting on a fresh page, two merge beats a row. Pages are chained by a link per page, and a channel's run is one chain from ``run_first`` to ``run_last`` with its packets back to back, so a run or a packet goes back to the free list in one step (``splice``).

The free list is a linked list of pages with a head, a tail and a count. The engine takes a stored packet's first page from its head in S4, and a store writer takes each further page when it starts the page. The engine never sends the first page itself. Each port registers the head with its decision, and the buffer writes the kept range and queues the deferred item of a packet stored behind at the head when the engine flags them as taken (``keep_taken``, ``defer_taken``). The head is a register, so no path runs from the free list through the engine. A store that is not behind (``behind == 0``, a session change or a resume included) takes a further page only while more than ``RESERVE_PAGES`` are free, and a store behind only while one is free. The first page of a session change or a resume needs only a free page. A writer that is refused stops writing, drops the rest of the packet and reports ``no_page`` in its end request. A stored-behind packet that is refused ends with its last stored beat marked aborted, so ``hfh_split`` reports it.

Two tables of 64 entries are indexed by a packet's first page: the kept range (``keep_t``, written by the engine when the range is fixed) and the packet end (stamp, lead, beats, last beat's bytes, abort mark, written by the writer with the packet's last row).

RAM cycles go to the reader and the four writers in turn. A writer holds one row. Each port's beats reach its writer through a one-entry skid, and the port's ``store_ready`` is a flop that is set while the skid is empty. A beat taken while it is set goes to the writer in the same cycle or waits in the skid, which the writer then sees in its place. No path runs from one port's beat through the grants to another port's ready, and a port waits only while its skid holds a beat.

The tables are register files, and a few details follow from that:

* The kept range, the store head (the header fields of a provisional store), the packet start (stamp and lead, written with the first beat) and the packet end (beats, last bytes and abort mark, written with the last row) are four tables by first page.
* First beats of several ports take the start table one port a cycle, so a first beat can wait in its skid for a cycle when ports start together.
* Store ends go to the engine one at a time, with the header fields read back from the store head table.
* A writer keeps its pending end in registers of its own. A packet stored behind may start while the end waits, and a provisional packet may not. The deferred reader can be waiting for the packet stored behind while the engine waits for room in the deferred queue, so holding it back would stop both.
* A writer takes no page in a cycle with ``link_valid``, because the engine and the writers share the link write port.
* The engine writes a packet's kept range no later than the cycle it pushes the packet's deferred item.
* The descriptor of a deferred packet leaves straight from the register-file outputs, which hold their data between reads in the simulation models. The macro behind ``hfh_ram_rf`` must hold its read data the same way.

Deferred reader
---------------

Deferred items (``defer_item_t``) are queued in decision order. The reader takes the head item and sends its packets as beats of the deferred source, the first beat of each packet with its descriptor and the item's ticket, the last beat of the item with ``item_last``. A release walks its run's chain page by page. A stored-behind packet is read while its writer is still filling it: the reader reads a row only once the writer has written it, and learns the packet's end from the writer's status in the cycle the last row is written. A page goes back to the free list when the reader leaves it.

Merge
=====

The merge takes one beat a cycle into its output register. Live ports come first, round robin among them, then the token queue, then the deferred reader and the replay source, which share the deferred credits. The first beat of a ticketed item is taken only when the channel's serve count equals its ticket, and the count advances after the item's last beat. A beat in progress of one item may be interleaved with beats of other sources. Replay packets carry no ticket. Each token or deferred item whose last beat leaves is reported to the engine (``item_done``).

Each live port has a turn flop. The merge takes the engine's decisions itself, and the flop is set from one read of the serve counts in the cycle the port's decision lands, against the count after that cycle's advance. Afterwards it follows the advances of the port's channel. A live packet therefore loses no cycle at the merge. Tokens and deferred items share one registered check, which costs each of them one cycle. The token queue keeps only the token fields, in a register file.

Every ready of the merge is a flop, so no path runs from a source or from ``mrg_beat_ready`` into a ready. Each live port has a one-entry skid, and its ready is set while the skid is empty. A beat taken while the ready is set is picked in the same cycle or held in the skid, and the held beat is offered in the port's place until it is picked. A held first beat keeps a turn flop of its own, because the port may already show its next packet, whose decision reloads the port's turn. The deferred reader and the replay source share one skid, and only one of them has its ready at a time. The ready stays with the source whose packet is in progress. Between packets it goes to the source that has a packet to start, to the one whose turn it is when both have, and stays where it is when neither has. The reader gets it only once its item's ticket is served, so an item that waits for its turn never holds the skid against replay. The skids add no cycle to a beat that is picked when it is offered, and a source that is picked every cycle keeps its ready.

Deferred beats need a credit. The merge holds ``DEFERRED_CREDITS`` after reset, gets one back on ``deferred_credit`` for each deferred beat ``hfh_split`` has taken, and keeps at most ``DEFERRED_LIVE_CREDITS`` outstanding while any port holds a forwarded packet.

Replay source
=============

Admitted replay packets come from ``hfh_gap`` in 64-bit words with ``replay_desc`` on the first word. The replay source pairs the words into beats aligned to the UDP payload exactly as a port does and sends them, from the beat holding byte ``header_bytes`` on, with ``skip``, ``first_seq`` and ``count`` from ``replay_desc``. ``hfh_split`` reports every replay packet that ends short of its count, aborts or is malformed, and signals ``replay_done`` to ``hfh_gap`` for every other one.

Results
=======

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Command
     - Result
   * - ``make timing-hfh_arb``
     - 83,406 cells outside the macros (41 macros), worst slack +158.3 ps at 600 MHz, from ``deferred_credit`` into a turn flop of the merge's live skids, against a line of 24,000 cells
   * - ``make unit-hfh_arb_engine``, ``unit-hfh_arb_buffer``, ``unit-hfh_arb_port``
     - the engine, buffer and port alone, each against a model of its own
   * - ``make unit-hfh_arb``
     - the whole unit against the rules of this document (``dv/unit/hfh_arb/known_failures`` lists the tests that fail)

The flow's hierarchical synthesis, as ``make synth`` and ``make pnr`` map the unit, was also run on each block alone with ``syn/unit.sdc``. The slack is the worst setup slack before placement at the slow corner.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells, full
     - Slack, full
     - Cells, reduced
     - Slack, reduced
   * - ``hfh_arb_engine``
     - 25,505
     - +394.2 ps
     - 22,679
     - +394.2 ps
   * - ``hfh_arb_buffer``
     - 13,494
     - +279.7 ps
     - 13,494
     - +279.7 ps
   * - ``hfh_arb_merge``
     - 8,356
     - +496.4 ps
     - 5,705
     - +532.5 ps
   * - ``hfh_arb_port`` (one of four)
     - 7,733
     - +219.3 ps
     - 6,874
     - +147.4 ps
   * - ``hfh_arb_replay``
     - 1,930
     - +910.3 ps
     - 1,930
     - +910.3 ps
   * - ``hfh_arb`` with its blocks kept
     - 78,680
     - +136.6 ps
     -
     -

The table was taken before the merge and the buffer had registered readies and before the ports copied the templates. Each block was later synthesized alone at full size with the unit timing script and ``syn/unit.sdc``, which gives a path from a block input to a block output no time at all:

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Worst slack
     - Paths from an input to an output
   * - ``hfh_arb_port`` (one of four)
     - 7,333
     - +130.3 ps
     - none
   * - ``hfh_arb_replay``
     - 1,862
     - +257.8 ps
     - none
   * - ``hfh_arb_merge``
     - 15,086
     - +170.2 ps
     - none
   * - ``hfh_arb_buffer``
     - 17,062
     - +133.8 ps
     - none
   * - ``hfh_arb_engine``
     - 23,894
     - +128.8 ps
     - none

The worst paths are a header field into the engine's S1 register, the deferred reader's beat index into ``deferred_valid`` in the buffer, the word index into the live beat in the port and in the replay source, and the shared skid's flag into ``replay_ready`` in the merge.

The engine holds most of its cells in the 64-bit compares, the rules and three copies of the 578-bit state word. The buffer holds its links in flops and muxes the writers' rows and first beats into the RAM and the tables. The skids in front of the merge and the writers cost about 6,600 cells in the merge and 6,300 in the buffer, because each holds a whole beat with its descriptor. Each port holds its own template map, the header capture and the skid. A port at the line of the plan would need one template map and one capture plan shared by the four ports.
