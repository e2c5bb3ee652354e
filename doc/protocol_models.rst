Protocol models
===============

Sequencing, gaps, epochs and replay are the part of Huasco-FH where a wrong
rule corrupts data without any visible error, so we checked them with two
small Murphi models before the RTL depends on them. ``model/hfh_seq.m`` works
at message level across hfh_arb, hfh_gap and hfh_book. ``model/hfh_book_pipe.m``
follows the book pipeline cycle by cycle against a copy of the book that
applies the same operations one at a time. Both run with rumur:

.. code-block:: sh

   make -f model/model.mk model

The target generates C into ``build/model/``, compiles it with
``-O2 -mcx16 -fno-strict-aliasing``, runs each checker with two threads and
fails if a checker reports an error, leaves a cover unreached or runs past
300 s. It stops with a message if rumur is not installed (Debian package
``rumur``). It is not part of CI.

Each rule change below is a constant named ``FIX_...`` at the top of its
model. Setting it to false gives the rule as first written and reproduces the
counterexample.

Results
-------

Measured with the command above on a machine with 8 cores, with the checkers
generated for two threads. Times are wall-clock for two runs of the target.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - hfh_seq
     - 3,135,309
     - 18,238,810
     - 82 s, 122 s
     - no error, every cover hit
   * - hfh_book_pipe
     - 1,163,621
     - 4,928,381
     - 16 s, 30 s
     - no error, every cover hit

The same models compiled with ``-O0`` and with plain ``-O2`` reach the same
state counts. While the sequencing model was being written, a checker built
with plain ``-O2`` (gcc 12) reported a state as a deadlock that an ``-O0``
build reported, correctly, as an invariant failure. We turned strict aliasing
off for that reason.

Message-level model
-------------------

What it contains
~~~~~~~~~~~~~~~~

* One channel with an A and a B line in first-arrival mode. The first session
  has sequences 0 to 2 and the second session has sequence 0. A third session
  value exists only as a corrupt header.
* Each line sends packets of one or two messages in order, can lose any
  packet, can send a heartbeat, and can move to the next session at any time,
  which also covers a line that lost the tail of a session.
* One fault per run: an FCS error on the last beat of a real packet, or a
  corrupt header (a session never sent, or a sequence past the end) that
  always carries an FCS error.
* hfh_arb state: ``next``, current and previous session, highest end seen, an
  ahead buffer of two messages, the stream position into split, and one token
  waiting for its stream position. A packet holds its channel from its first
  delivered message to its last beat.
* A merged stream of two entries into the book, one admitted replay message,
  two tokens awaiting their outcome, and one gap record.
* The book: two instruments on one venue, X with bid and ask and Y with bid.
  Two content patterns assign a side or a halt to each sequence. The sweep is
  a pass with a pointer over the two instruments that steps in any order with
  the other rules.
* Decisions P1 to P12 as written, except where a rule change below replaces
  one.

What it checks
~~~~~~~~~~~~~~

* Every sequence is applied at most once, never applied live once declared,
  and declared at most once.
* When everything is quiet, every sequence seen in a clean header is applied
  or declared, and every range reported recovered was applied.
* After any token reaches the book, no side of the channel is live until a
  write refreshes it.
* A side written live and shown live holds the newest message for it among
  those the book has passed.
* A replayed message never overwrites a side that a later live message wrote.
* Live messages are applied in sequence order, the session never goes back,
  and there is no deadlock.
* Covers show that flips, merges, reuses, follow-up flips, late-abort and
  session tokens, replay writes and refusals, record extension, recovery,
  halts and an abort after a session reset are all reached.

What it leaves out
~~~~~~~~~~~~~~~~~~

* A second channel. We did not try it. The book pipeline model does not cover
  it either (see below).
* The A-only and B-only modes, sequence wrap and the 64-bit width.
* Timing. The wait window expires at any point while a hole is open, which
  includes every exact-expiry case of P12 but cannot tell a fill in cycle
  t0 + W - 1 from one in t0 + W. That belongs to the arb unit test. The ahead
  page cap only brings the declaration earlier and is covered by the same
  freedom. Buffer overflow (packet dropped, range becomes a hole) is modeled.
* A corrupt header that happens to be in sequence, whose garbage messages are
  applied before the FCS error. The epoch flip covers it by design.
* Replay packets outside the record or out of order, which hfh_gap drops
  before they reach the book.
* Record and event ordering at the output (P6 is reduced to the outcome
  report reaching hfh_gap after the book applied the token).
* P10, which needs two channels on one venue entry.

Book pipeline model
-------------------

We chose this pipeline, with one operation issued per two-cycle slot:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Action
   * - even cycle of slot n
     - read
     - all banks are read for the instrument of the operation issued in slot n
   * - even cycle of slot n + 1
     - merge and update
     - forwarded entry or bank data, liveness check, replay rule, halt, token
       outcome, sweep step and pass bookkeeping, record view
   * - odd cycle of slot n + 2
     - write
     - the merged entry is written back

The compare tree and the consolidated result are folded into the update
stage, since they hold no state of their own. E[c], ``fresh``, merge-stale
and the pass state are registers written at the update stage, and every
operation reads them there. The sweep pointer advances when a step is issued.
A sweep step is issued only in a slot with no other operation and sweeps every
channel whose pass is running when the step reaches the update stage.

At the update stage the model compares the entry the stage starts from with
the one-at-a-time copy, then the merged entry, the record view and the
channel state. It also checks that the banks equal the copy whenever no write
of that instrument is pending, and that after a pass ends every side of the
channel is stale or tagged with E[c], so the next flip cannot alias.

The model has two instruments, one venue with one side, and one channel. The
environment offers, in every even cycle, a live quote, a replayed quote
carrying E[c] at issue, a halt, a gap token, a sweep step while a pass runs,
or an idle slot. With two channels the checker had passed 11 million states
after 200 s on 8 threads without finishing, so P10 and two passes sharing the
walk pointer are left out. A second side, eight venues, the consolidated bank
with its dirty bit, host reads and output backpressure are also left out. The
consolidated bank is forwarded exactly like a venue entry, and host reads use
the read-modify path of a sweep step.

Counterexamples
---------------

Each row gives the shortest case the checker returned, the rule change that
removes it, and the directed top-level test written for it.

.. list-table::
   :header-rows: 1
   :widths: 18 44 26 12

   * - Finding
     - Case (stimulus, expected, seen)
     - Rule change
     - Test (suite)
   * - Previous-session tail never reported
     - The channel has seen S0 up to sequence 0 when line A sends S1
       sequence 0, which resets the channel and reports [next, 1) as
       ABANDONED. Line B lags and then delivers S0 [1, 2). Expected: S0
       sequence 1 applied or reported in a gap range. Seen: the packet is
       dropped as a previous-session duplicate and sequence 1 is neither
       applied nor reported.
     - hfh_arb keeps the end it reported for the previous session. A clean
       previous-session packet that ends past it is reported as ABANDONED in
       the previous session from that end to the packet end, and the end
       moves up.
     - ``arb_ce_prev_session_tail`` (arb)
   * - Recovered range whose replay is dropped
     - Hole [0, 1) flips E, its record opens, replay of 0 is admitted and the
       record closes as recovered. Hole [2, 3) is declared while the pass
       runs and merges. Replay 0 reaches the book while the channel is
       merge-stale. Expected: 0 applied, or the record abandoned. Seen:
       RECOVERED reported and 0 dropped.
     - A channel's token enters the merged stream only when none of that
       channel's admitted replay messages is still ahead of the book.
     - ``top_ce_recovered_then_merge`` (top)
   * - One-bit replay stamp aliases
     - Replay admitted in epoch 1 is held in the deferred source. A flip takes
       E to 0, live traffic writes X bid in epoch 0, and a second flip (or
       the follow-up flip of a merged pass) takes E back to 1. Expected: the
       replay dropped. Seen: its stamp equals E, X bid is not live, and the
       replay writes the older message over the live refresh and shows it
       live.
     - Same rule as the previous row. With it, no flip or merge happens while
       a replay of the channel is in flight, and the P7 stamp check is never
       exercised in the model.
     - ``top_ce_replay_two_flips`` (top)
   * - Unbounded gap records under REUSE
     - A's [0, 2) aborts with nothing delivered, ``next`` returns to 0, the
       hole expires and flips E, and a record opens. Before any message is
       applied a heartbeat shows 3, and hole [2, 3) expires with ``fresh``
       still set. Expected: a bounded number of records per channel. Seen: a
       second record in the same epoch, and one more for each further hole.
     - A REUSE range always starts where the channel's open record of the
       same epoch ends, since no message was applied in between, so it
       extends that record. One record per channel is then enough.
     - ``top_ce_reuse_extends_record`` (top)
   * - Late abort judged in the wrong session
     - Content X bid, X bid, Y bid. B's S0 [0, 2) delivers 0, A's first S1
       packet resets the session while B's packet is in flight, then B's FCS
       error arrives (k = 1, e = 2). P2 compares e with ``next``, which now
       belongs to S1. Our first repair declared [1, 2) abandoned and left the
       flip to the session token. Expected: X bid not live after message 0,
       since message 1 wrote it and is lost. Seen: the buffered S0 message 2
       was applied ahead of the session token and X bid showed message 0
       live.
     - The report is judged in the session it names. For the previous
       session the position of the waiting session token stands for
       ``next``. If the aborted packet ends there, the session token moves
       up to k and its ABANDONED range starts at k. Otherwise the ABORT (or
       GAP) token for [k, e) goes into the old session's stream at k.
     - ``arb_ce_abort_old_session`` (arb)
   * - Write lost between read and merge
     - Halt of instrument 1 issued in slot n, live quote of instrument 1 in
       slot n + 2. The quote reads the banks in the even cycle of slot
       n + 2, the halt writes in the odd cycle of that slot, and at the
       quote's update stage the halt is no longer in flight. Expected: the
       quote merges onto the halted entry. Seen: it merges onto the bank
       value from before the halt.
     - A hazard-table entry stays valid for one slot after its write, so the
       table holds the two operations ahead of the update stage.
     - ``book_ce_forward_after_write`` (book)
   * - Pass ends early after an in-flight step
     - A merged pass ends and its follow-up flip starts a new pass at pointer
       1, because the step for instrument 0 was already issued. That step
       reaches the update stage next, (0 + 1) mod 2 equals the start, and
       the pass ends after one step. Instrument 1, written live while the
       channel was merge-stale, keeps the old tag. Expected: it is swept
       stale. Seen: it is never swept, and the next flip makes it live again
       without a refresh.
     - A pass ends after it has taken as many steps at the update stage as
       there are instruments, counted from its flip, rather than when the
       pointer wraps.
     - ``book_ce_pass_wrap_in_flight`` (book)

With the rule as written in P2 (``next`` of the new session), the message
model at this size shows no violation, because the second session holds a
single sequence. The rule still names the wrong session, and we model the
change above.

Decisions taken while writing the models
----------------------------------------

These are not counterexamples, but the models depend on them and the
specification must state them.

* A packet holds its channel from its first delivered message until its last
  beat, when the FCS result is known. Without that, a later packet of the
  channel enters split ahead of the late-abort token. The first model did
  exactly that, and we propose ``arb_ce_fcs_after_last_message`` (arb) to
  cover it.
* After a session reset ``next`` restarts at the session's first sequence
  number, not at the first packet seen, so a loss at the start of a session is
  a hole.
* A session reset flushes only ahead data. In-sequence buffered data and
  packets already admitted in the old session go into the stream ahead of the
  SESSION token, which waits for the old stream to reach its ``next``. Read
  literally, "buffered packets of the old session are flushed" would lose
  admitted sequences that no range reports.
* While a token of the channel waits for its stream position, a stored packet
  of a new session waits in the buffer before it resets the channel.
* The token outcome marker carries E[c] as the token left it, and hfh_gap
  stamps the record with it. hfh_gap cannot follow the follow-up flip of a
  merged pass on its own.
* REUSE applies to SESSION tokens as well as GAP and ABORT tokens.
* A replayed message that passes the stamp check clears ``fresh`` even when
  the replay rule refuses it.
* The replay rule judges a side by the epoch of the entry's channel and not
  by its merge-stale bit. A side written live while that channel merges is
  not live, but it is newer than any replay.
* A record closes as recovered when its last message is admitted. This is
  only safe with the token rule of the second counterexample.
