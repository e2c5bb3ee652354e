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

A first start that replaces an unconfirmed start of the same session (rule 6 of the engine) sends a ``TOKEN_SESSION`` and begins the session again below its earlier start. The token voids what the earlier start delivered, and the restarted session delivers those sequences again. We therefore count deliveries and ranges per start of the tracked session. Every ``TOKEN_SESSION`` whose packet carries the tracked session begins a new start and clears both counts.

Each hole event is tagged with the start it belongs to, where the engine writes the event pair in S3. A report belongs to the start its packet was decided in, and every other operation to the start in effect when it reaches S3. A range is counted only in its own start.

Obligation
----------

The sequence is owed once the tracked session has started at or below it and a packet of that session on an enabled line, not short, has covered or passed it in one of these ways:

* admitted at its header (forwarded or stored behind outside an unconfirmed session), or dropped at its header with no end operation and no abort mark,
* ended without an abort mark,
* cut by a report after delivering at least one message.

The start is taken from the packets themselves. A start with a token begins at the ``s`` of its packet. A start without a token (a forwarded ``END_CONFIRM`` decision that kept the whole packet, or a clean provisional end that released its own packet or was a heartbeat, while the channel may have no session) only ever raises the first owed sequence, because the harness cannot tell it from an admitted packet of a session that still stands.

Packets that cannot oblige anything by design are left out. The end or report of a packet forwarded before the tracked session started again is covered by the token. A packet that ends while its channel may have no session obliges nothing unless it starts one, because a later first start can begin below it. The end of a first packet whose report may have undone its start obliges nothing.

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

RESULTS_PLACEHOLDER

Book hazard forwarding
======================

``book_hazard_check`` runs ``hfh_book`` at four instruments, two venues and two channels against an unpipelined copy of the banks. The venue and the consolidated bank are proved in separate runs, each cutting the other's merge free, and a cover run reaches both forwarding paths. The proofs are bounded at depth 12 for the venue banks and 16 for the consolidated bank. They took 364 s and 389 s in the run above.
