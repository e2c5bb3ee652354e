===================
Formal verification
===================

We check two properties with SymbiYosys at small sizes: exactly-once sequencing through the ``hfh_arb`` rules and engine and the ``hfh_gap`` wait timers, and equivalence of the ``hfh_book`` hazard forwarding to an unpipelined update. Every exactly-once property is also written as concurrent SVA and run in Verilator on random traffic. All proofs are bounded. ``make formal`` runs them and is not part of CI.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command
     - Runs
   * - ``make formal``
     - every ``formal/*.sby``, then ``formal-sva``. A proof that fails, times out or ends undecided fails the target unless ``formal/known_failures`` lists it.
   * - ``make formal-sva``
     - ``tb_seq_once`` in Verilator on ``FORMAL_SEEDS`` (1, 2 and 3), ``FORMAL_EPISODES`` (2,000) episodes a seed

Exactly-once sequencing
=======================

The requirement is that every sequence of every channel is applied exactly once or reported in exactly one gap range. We check it for one tracked sequence at a time. The harness draws a channel, a session and an 8-bit sequence number while in reset and holds them. It keeps a count of deliveries of the tracked sequence and a count of the declared or abandoned ranges that contain it. Because the tracked values are free, a bounded proof covers every sequence of both channels and both sessions at once.

A delivery is counted in two places:

* a decision with ``PLAN_LIVE`` whose kept range contains the sequence, up to the first message a late abort did not deliver,
* a relabel that moves a buffer chain holding the sequence to the release queue.

The harness follows the copies of the tracked sequence through the buffer owners. A stored packet that holds it joins its writer tag at its end operation, and each relabel moves whole chains in list order. A move to the free list drops the copy. A range is counted when a ``HOLE_DECLARED``, a ``HOLE_SESSION`` or a ``HOLE_ABORT`` with ``declared_now`` of the tracked channel and session contains the sequence.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - once delivered
     - the tracked sequence is delivered at most once
   * - once declared
     - it lies in at most one declared or abandoned range
   * - not both
     - it is never both delivered and declared
   * - settled
     - a bound after the input stops, it is delivered or declared if it is owed

The sequence is owed when a packet of its channel and session on an enabled line, not a runt, has covered it or passed it, either admitted at its header or ended without an abort mark, and the session began at or below it. A session begins where the design reports it to ``hfh_gap``, at the first sequence named by the ``HOLE_SESSION`` of its session token, or by the ``HOLE_SESSION`` without a token and with an empty range that reports a first start once it takes hold. Sequences below that are outside the accounting, as the specification says. A packet seen before its session is reported obliges nothing, because a first start can still be undone and the session can then begin below that packet. Taking the start from the report is weaker than taking it from the packet, because a report that named too high a first sequence would hide a loss below it.

Harnesses
---------

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Harness
     - RTL
     - Environment
   * - ``seq_once_rules``
     - ``hfh_arb_rules``, one operation a cycle on a state word per channel kept by the harness
     - two packet slots, free choice each cycle of a header, an owed end operation, an owed late abort report or a declare command
   * - ``seq_once_engine``
     - ``hfh_arb_engine`` with its state RAM, pipeline, forwarding and event FIFO, and ``hfh_gap_timer``
     - two ports with one packet each in flight, split reports, park room, page releases and the gap backpressure all free

The rules harness covers every rule of one operation in ``hfh_arb_rules`` and its two parts, ``hfh_arb_rules_decide`` and ``hfh_arb_rules_end``. The engine harness adds the issue logic, RAM forwarding and event FIFO of ``hfh_arb_engine`` and the timers of ``hfh_gap_timer``.

The sequence width is the package constant ``SEQ_W`` (64) and not a parameter, so both harnesses keep the 64-bit datapath and draw 8-bit values. Both use two channels, two sessions, arbitration modes, enables, wait windows of 0 to 3 cycles and ahead caps of 0 to 7 pages drawn in reset, and packets of 0 to 3 messages starting at any 8-bit sequence. The environment follows the specification:

* A line never goes back to an earlier session. Sessions take the values 0 and 1.
* Every decision owes what the trim would send: an end operation for an end kind other than ``END_NONE``, with the stored range, the packet end, the abort mark and, for a stored packet, the page count or a refused page, and a late abort report for an admitted packet that aborts after its first kept byte. A live packet that kept nothing ends with ``END_ABORT``. A packet of an unconfirmed session (``END_CONFIRM``) always ends with its end operation, marked aborted when nothing was kept, and a packet of it that aborted after keeping bytes is reported as well, after its end operation.
* Reports of one channel arrive in ticket order.
* A declare command names the hole it was armed for (``hole_id``). A command whose hole has closed since declares nothing.
* A session token is never reported sent. A packet ticketed before a session token holds its channel until its abort is handled, so the token cannot have left when that report is judged.

After stop the environment takes no headers and sends owed ends and reports at once. In the rules harness it then declares the two channels in turn, naming the open hole, which stands in for the expiry of every wait window. Before stop a declare command of the rules harness names either the open hole or another one, a free choice each time. In the engine harness the timers declare. They are armed with the ``hole_id`` of each opening event, as in ``hfh_gap``, and the event and declare paths never stall. The replay end port and the host channel read port of the engine are tied off.

The rules harness stores ten bits of each sequence field and one bit of each session, and asserts that the rules never write a bit above. The solver then works on ten-bit compares. It recomputes the engine's second-stage compares from their definitions in ``compare_t``.

What is left out
----------------

* The ports, trim, buffer RAM, release reader and merge. The proof takes a relabel to the release queue as delivery and trusts the park's page and packet count.
* Replay and gap records, replay cut reports included. A replayed message applies a sequence again by design and is not counted.
* Host reads of the channel state (``CHAN_NEXT`` and ``CHAN_STATE``), which change nothing.
* The gap engine that turns hole events into ``EVENT_*`` records. Ranges are counted at the ``hfh_arb`` to ``hfh_gap`` interface.
* Pipelined headers within a port, session tokens leaving the stream, more than two sessions, and resets after the first cycle.
* In the rules harness, the engine pipeline and the wait timers. Declare commands come at any time, which is a superset of the timer.

Results
-------

Measured on the shared 8-core machine under load, one core a proof, with ``make formal`` and two further proof runs side by side.

.. list-table::
   :header-rows: 1
   :widths: 26 20 12 42

   * - Run
     - Kind
     - Time
     - Result
   * - ``seq_once_rules``
     - BMC, depth 10, bitwuzla
     - 901 s
     - TIMEOUT in step 9 with no counterexample. A rerun passed in 758 s. After the first start went cut-through, a run under a load average near 40 reached step 7 in its 900 s, with no counterexample.
   * - ``seq_once_rules_cover``
     - cover, depth 14
     - 281 s
     - PASS, each settling path by step 6 and the settled state first at step 10
   * - ``seq_once_engine``
     - BMC, depth 16, yices
     - 90 s
     - PASS. After the first start went cut-through, a run under a load average near 40 reached step 14 in its 900 s, and a copy with a 2,700 s limit passed in 2,039 s of wall-clock time and 668 s of process time.
   * - ``formal-sva``, seeds 1 to 3
     - Verilator, 2,000 episodes a seed
     - under 40 s a seed
     - PASS on both harnesses. About a third of the episodes owe the tracked sequence, and every one of them settles. Also PASS after the first start went cut-through.

The whole of ``make formal``, with the hazard proofs, took 2,143 s. It failed on the rules proof timeout, which ``formal/known_failures`` now lists.

A depth of 10 is nine operations after reset. That is enough for a session start, an ahead store and its fill, a late abort behind a later admission and a declaration, which the cover run reaches by step 6. It is not enough for the settled check, which the cover run first reaches at step 10, so in the proof that check is vacuous and only ``formal-sva`` exercises it. The same holds for the engine harness, whose settled check waits 40 cycles after stop. Steps 0 to 8 of the rules proof take about 3 minutes, and in the run above step 9 did not finish within the 900 s timeout while two other proofs shared the machine. Run again after ``make formal`` had ended, the same proof passed in 758 s. It took 420 to 623 s in earlier runs, before declare commands named their hole. Naming the hole appears to add time, and the proof has little margin under the timeout.

The search time grows about threefold with each step beyond eight on yices, bitwuzla and abc ``bmc3`` alike. On the engine harness at depth 22 with yices, steps 16 and 17 took 2.5 and 9 minutes, and step 18 had not finished after 31 minutes when the run timed out, so the engine proof stands at depth 18. Abc ``pdr`` on the engine harness was still undecided after 30 minutes, at frame 10, when we stopped it.

To check that the rules harness can fail, we changed a scratch copy of ``hfh_arb_rules`` so that an admitted packet leaves ``next`` where it was. The proof failed the "not both" property at step 6 in 6 s. Outside ``make formal``, ``formal-sva`` also passes seeds 4 to 7 at 5,000 episodes a seed.

Findings
--------

Both RTL findings are fixed, and the proofs and runs above are on the fixed RTL.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Finding
     - Case (stimulus, expected, seen) and fix
     - Found by
   * - Signed round-robin index
     - ``hfh_arb_engine`` picked a port with ``head_valid[PORT_IDX_W'(int'(head_rr)+offset)]``. The size cast keeps the sign of ``int``, so Yosys reads any index with its top bit set as negative and out of range. With two ports and ``end_rr`` at 0, the second offset read an undefined bit and the engine took an end operation no port offered. Expected: the rotated port. Seen: a free value. Verilator reads the index unsigned, so simulation hid it. The same cast was in ``hfh_gap_timer``, ``hfh_arb_merge`` and ``hfh_arb_release``. All four now cast to ``unsigned`` before the size cast.
     - ``seq_once_engine``
   * - Previous-session heartbeat tail lost
     - S0 has ``next`` and ``high`` at 190. A heartbeat of S0 at 196 is decided ``END_HEARTBEAT``. An S1 packet then takes effect, reports the empty S0 range [190, 190) and leaves the reported end at 190, and the heartbeat's end operation follows. Expected: [190, 196) of S0 reported as abandoned, as for any clean previous-session packet past the reported end. Seen: the end operation did nothing, and sequences 190 to 195 of S0 were neither applied nor reported. ``hfh_arb_rules_end`` now sends the end operation of a heartbeat whose session is no longer current to the previous-session branch.
     - ``formal-sva``, both harnesses
   * - Harness behind the declare command
     - After the rules were split, a declare command names the hole it was armed for and the engine gained replay end and channel read ports. The rules harness sent declarations with no hole name and never set ``same_hole``, and the engine harness left the timer's ``hole_id`` and the new engine inputs undriven. Every declaration then named a stale hole and declared nothing, so the settled check failed on seed 1 (cycles 1365 and 2125). The harnesses now name the hole and tie the new ports off. This was a harness fault, not an RTL one.
     - ``formal-sva``

Book hazard forwarding
======================

``book_hazard_check`` runs ``hfh_book`` at four instruments, two venues and two channels against an unpipelined copy of the banks. The venue and the consolidated bank are proved in separate runs, each cutting the other's merge free, and a cover run reaches both forwarding paths. The proofs are bounded at depth 12 for the venue banks and 16 for the consolidated bank. They took 364 s and 389 s in the run above.
