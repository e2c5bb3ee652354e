===================
Formal verification
===================

We check two properties with SymbiYosys at small sizes: exactly-once sequencing through the ``hfh_arb`` decision engine, and equivalence of the ``hfh_book`` hazard forwarding to an unpipelined update. Every exactly-once property is also written as concurrent SVA and run in Verilator on random traffic. All proofs are bounded. ``make formal`` runs them and is not part of CI.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command
     - Runs
   * - ``make formal``
     - every ``formal/*.sby``, then ``formal-sva``. A proof that fails, times out or ends undecided fails the target unless ``formal/known_failures`` lists it.
   * - ``make formal-sva``
     - ``tb_seq_once`` in Verilator on ``FORMAL_SEEDS`` (1, 2 and 3), ``FORMAL_EPISODES`` (2,000) episodes a seed. ``FORMAL_SVA_DEFINES`` can add the waivers of the open findings (below).

Exactly-once sequencing
=======================

The requirement is that every sequence of every channel is applied exactly once or reported in exactly one gap range. ``seq_once_engine`` checks it for one tracked sequence at a time on ``hfh_arb_engine`` with two ports and two channels. The harness draws a channel, a session and an 8-bit sequence while in reset and holds them, so a bounded proof covers every sequence of both channels and both sessions at once. The engine keeps its 64-bit sequence datapath. The environment only offers packets that start below 256 and end at or below 255.

Deliveries
----------

A delivery is counted where the engine hands a kept range on:

* a ``DECIDE_FORWARD`` decision whose kept range contains the sequence, up to ``k`` of the split report that the environment chose for that packet,
* a packet stored behind (``DEFER_PACKET`` pushed with its kept range written), up to ``k`` in the same way,
* a ``DEFER_RELEASE`` push of a chain that holds the sequence.

The harness follows copies of the tracked sequence through the buffer by first page. An ahead store that holds the sequence keeps its copy until its end operation reaches S4. The copy stays alive only if the engine writes a kept range for that page that contains the sequence. It is delivered at once if a release names the page, and otherwise it joins the run of its channel. A release of the run delivers every copy in it, and a splice of the run drops them. Pages are handed out per port from a count that skips the first page of either channel's run, so every first page the harness follows names one chain.

Declared ranges
---------------

A range is counted when the event sink takes a ``HOLE_DECLARED``, a ``HOLE_SESSION`` or a ``HOLE_ABORT`` with ``declared_now`` of the tracked channel and session that contains the sequence.

Starts of a session
-------------------

A ``TOKEN_SESSION`` whose packet carries the tracked session either starts it or resumes it. We count deliveries and ranges per start of the tracked session, so a token that starts it clears both counts. A resume (header rule 4 of ``hfh_arb``, section Rules) carries on from the previous session's reported end, and its counts carry on with it. With two sessions a channel, the harness takes a token of the tracked session as a resume when the tracked session was current and another session has since taken its place. A first start again 2^31 or more below an unconfirmed start (header rule 7) cannot occur with 8-bit sequences.

Each hole event is tagged with the start it belongs to, where the engine writes the event pair in S3. A report belongs to the start its packet was decided in, and every other operation to the start in effect when it reaches S3. A range is counted only in its own start.

Obligation
----------

The sequence is owed once the tracked session has started at or below it and a packet of that session on an enabled line, not short, has covered or passed it in one of these ways:

* admitted at its header without ``END_CONFIRM`` (forwarded or stored behind), or dropped at its header with no end operation and no abort mark,
* ended without an abort mark,
* cut by a report after delivering at least one message.

The start is taken from the packets themselves. A start with a token begins at the ``s`` of its packet. A start without a token (a forwarded ``END_CONFIRM`` decision that kept the whole packet, or a clean provisional end that released its own packet or was a heartbeat, while the channel may have no session) only ever raises the first owed sequence, because the harness cannot tell it from an admitted packet of a session that still stands.

Packets that cannot oblige anything by design are left out. The end or report of a packet forwarded before the tracked session started again is covered by the token. A packet that ends while its channel may have no session obliges nothing unless it starts one, because a later first start can begin below it. The end of a first packet whose report may have undone its start obliges nothing, and neither does a clean end whose own report of a malformed message with nothing delivered is still owed, because that report undoes the start.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Statement
   * - once delivered
     - the tracked sequence is delivered at most once in a start of its session
   * - once declared
     - it lies in at most one declared or abandoned range of a start
   * - not both
     - it is never both delivered and declared in one start
   * - settled
     - 40 cycles after the input stops (``QUIET_BOUND``), it is delivered or declared if it is owed
   * - no stale range
     - no report of a packet decided before its session started again declares the sequence

The first four are the exactly-once statement. The fifth checks the events that those counts leave out, because ``hfh_gap`` cannot tell which start a range belongs to.

Environment
-----------

The environment follows the specification and the ports of the engine.

* Each port holds one packet at a time: header, decision, then the end request the decision owes (``END_CONFIRM`` and ``END_PREV_TAIL`` from the port, ``END_PROVISIONAL`` from the port for a drop and from the store writer for an ahead store). An ahead store ends with one to three pages and may be refused a further page (``no_page``). Headers return on ``DECIDE_RETRY``.
* Packets carry sessions 0 and 1, and a line never goes back to an earlier session. Counts are 0 to 3, and a packet can be short.
* A forwarded packet or a packet stored behind may be cut by an abort mark or a malformed message. Split then reports it once, with ``k`` anywhere from the first kept sequence to the end of the kept range and with the decision's epoch. Reports of one channel come in decision order, at any time after the decision, and a port takes no new packet while its report is owed.
* A declare command names the hole of the last ``HOLE_OPEN``, or of a ``HOLE_ABORT`` that reopened a range, of its channel, and may come at any time after the sink took that event. It is held until the engine takes it.
* The event sink, the item completions of the merge and the free page count are free. Tokens and deferred items of a channel complete in order, and both queues show as full as all items outstanding together.
* The configuration (enable, arbitration mode, wait window 0 to 3, ahead cap 0 to 7) is drawn in reset and written in the two cycles after it.

After stop the environment offers no header, sends every owed end and report at once, declares every armed hole and never stalls.

What is left out
----------------

* The ports, trim, buffer RAM, release reader and merge. The proof takes a push to the deferred queue as delivery.
* Split reports of released packets, and replay. A replayed message applies a sequence again by design and is not counted.
* Host reads of the channel state, which change nothing.
* The ``hfh_gap`` timers. Declare commands come at any time after their hole opened, which is a superset of the timers.
* More than two sessions, more than one packet in flight per port, and resets after the first cycle.

The harnesses of the old rules (``seq_once_rules`` and its cover run) and the old engine harness with the ``hfh_gap`` wait timers are removed, because the rules and engine they drove are gone.

Waivers
-------

Three open RTL findings (below) make the settled and no-stale-range checks fail. Each has a define that leaves its case out, so that the rest can still be run. ``SEQ_ONCE_STALE_RANGES`` drops the no-stale-range check. ``SEQ_ONCE_PREVIOUS_TAIL`` takes no obligation from a provisional packet that ends after its session became the previous one. ``SEQ_ONCE_UNDONE_START`` takes no obligation from a copy dropped at its header while the first start of its session can still be undone. ``seq_once_engine`` is built with ``SEQ_ONCE_STALE_RANGES`` and leaves that check to ``seq_once_stale``. The other two change only the settled check, which is vacuous at the BMC depth. ``make formal-sva`` uses none of them unless ``FORMAL_SVA_DEFINES`` names them.

Results
-------

Measured on the shared 8-core machine under load (load average 8 to 25), one core a proof.

.. list-table::
   :header-rows: 1
   :widths: 24 24 12 40

   * - Run
     - Kind
     - Time
     - Result
   * - ``seq_once_engine``
     - BMC, depth 18, yices, no-stale-range check off
     - 358 s
     - PASS (119 s of process time)
   * - ``seq_once_stale``
     - BMC, depth 18, yices, all five checks
     - 88 s
     - FAIL at step 15 on the no-stale-range check, the first finding below
   * - ``seq_once_engine_cover``
     - cover, depth 22, yices, ``QUIET_BOUND`` 12
     - 330 s
     - PASS. Live delivery at step 9, a restart at 11, a range declared by a late abort at 15, delivery behind a deferred item and by a release at 16, ranges declared by a window and by a session change at 17, and both settled outcomes at 18
   * - ``formal-sva``, seeds 1 to 3
     - Verilator, 2,000 episodes a seed
     - under 60 s a seed
     - FAIL on seed 1: the no-stale-range check (cycles 105531 and 117033) and the settled check (cycle 308407). Seeds 2 to 6, run alone, each fail one of the two
   * - ``formal-sva`` with the three waivers, seeds 1 to 3
     - Verilator, 2,000 episodes a seed
     - under 60 s a seed
     - PASS. About 38 % of the episodes owe the tracked sequence, and every one settles. Seeds 4 to 12 at 3,000 episodes also pass

The current engine, with the session rules of the interface specification, gives different results. We ran each once on seed 1 of the shared machine.

.. list-table::
   :header-rows: 1
   :widths: 24 24 12 40

   * - Run
     - Kind
     - Time
     - Result
   * - ``seq_once_engine``
     - BMC, depth 18, yices, no-stale-range check off
     - 18 s
     - PASS
   * - ``seq_once_stale``
     - BMC, depth 18, yices, all five checks
     - 22 s
     - PASS
   * - ``seq_once_engine_cover``
     - cover, depth 22, yices, ``QUIET_BOUND`` 12
     - 55 s
     - FAIL. A restart at step 11 and ranges declared by a late abort, a window and a session change by step 18 are reached. Live delivery, delivery behind a deferred item, delivery by a release and both settled outcomes are not, so the two passes above do not exercise delivery
   * - ``formal-sva`` with the three waivers, seed 1
     - Verilator, 2,000 episodes
     - under 60 s
     - FAIL. The engine assertion that an ``item_done`` names a channel with nothing pending fires from cycle 209 on

The engine before the session rules gives the same four results, so the harness is suspected, and the cause is not found.

A depth of 18 is about three packets per port after the configuration writes. It is enough for a first start, its replacement, an ahead store and its fill, a late abort and a declaration, which the cover run reaches by step 17. The settled check waits 40 cycles after stop, so in the BMC runs it is vacuous and only ``formal-sva`` exercises it. In the Verilator runs a sequence that settles does so at most 21 cycles after stop.

The same BMC at depth 26 reached step 19 in its 900 s limit without a counterexample and was stopped. Step 17 took about 2 minutes and step 18 about 9, so each step beyond 16 costs about four times the one before.

To check that the harness can fail, we changed scratch copies of ``hfh_arb_rules`` so that an admitted packet leaves ``next`` where it was, and so that a fill that reaches the run leaves ``next`` below it. With the three waivers, ``formal-sva`` failed both on seed 1 within the first 25 episodes (a sequence declared twice).

Findings
--------

The proof and runs above are on the engine with the three findings below. The engine rules were then changed for each of them, with a directed case in the engine testbench, and the proofs and ``formal-sva`` were not run again on the changed engine, so ``formal/known_failures`` still lists the failing runs.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Finding
     - Case (stimulus, expected, seen)
     - Found by
   * - Report of an earlier start declares a range of the current session
     - S0 has no session. ``[179, 182)`` of S0 starts it cut-through and is cut at ``k = 179``. Before its report is handled, the other line's ``[173, 174)`` of S0 is a first start again (``e`` at or below ``base``), with a ``TOKEN_SESSION`` and ``next = high = 174``. The report then carries the old epoch and is taken as a packet of an old session. Expected: nothing declared, because S0 is still current and the restarted start admits 179 to 181 in order. Seen: ``HOLE_ABORT`` with ``declared_now`` for ``[179, 182)`` naming ``prev_session`` (0, with ``prev_valid`` clear), and 180 later delivered in the restarted start. The epoch test cannot tell a session change from a restart in the same session, and the specification covers neither ``next < e`` nor this case.
     - ``seq_once_stale`` (step 15), ``formal-sva`` seed 1
   * - Tail of a provisional packet lost when its session becomes the previous one
     - S0 is confirmed with ``next = high = 184``. An ahead packet ``[185, 188)`` of S0 is stored. Before it ends, an S1 packet ends clean and changes the session, so S0 becomes the previous session with ``prev_end = 184``. ``[185, 188)`` then ends clean. Expected: ``[184, 188)`` of S0 reported abandoned and ``prev_end = 188``, as for any clean previous-session packet past the reported end. Seen: the packet is spliced as a duplicate, and 184 to 187 of S0 are neither applied nor reported. A heartbeat of S0 past ``prev_end`` that ends after the change is dropped the same way.
     - ``formal-sva`` seeds 1 and 2
   * - Undone first start loses the copy dropped as its duplicate
     - S0 has no session. ``[39, 41)`` of S0 starts it cut-through on one port. The other line's ``[38, 41)`` is decided next and dropped as a duplicate (``e <= next``). The first packet then aborts before its first message (``k = 39``). ``next`` and ``high`` still equal its ``e``, so the start is undone. Expected: 38 to 40 applied or declared, because a clean packet of the session carried them. Seen: the channel has no session and forgets ``[38, 41)``. In the run a later first start at 32 left ``next = 34`` with no hole, so after the input stopped 39 was neither applied nor reported. A later first start above 40 would lose 38 to 40 for good. The check ``next == high == e`` misses a copy dropped as a duplicate.
     - ``formal-sva`` seed 5 at 3,000 episodes, with the other two waivers


Book hazard forwarding
======================

``book_hazard_check`` runs ``hfh_book`` at four instruments, two venues and two channels against an unpipelined copy of the banks. The venue and the consolidated bank are proved in separate runs, each cutting the other's merge free, and a cover run reaches both forwarding paths. The proofs are bounded at depth 12 for the venue banks and 16 for the consolidated bank. They took 364 s and 389 s in the run above.
