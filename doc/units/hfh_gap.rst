=======
hfh_gap
=======

The gap unit runs one wait timer per channel, turns token outcomes into events, keeps the gap records, admits replay at each record's frontier and owns the event stream. It has these parts:

* an intake register for hole events, which the timers read as an event is taken and the engine after it (``hfh_gap``),
* a copy of the channel configuration it reads, in a register file written from the ``hfh_csr`` broadcast (``hfh_gap_cfg``),
* the timers, with each channel's deadline in a register file that is scanned one channel a cycle, and the name of each channel's hole in a second register file,
* a token table and an outcome queue, which pair each outcome with the hole event that announced its token (``hfh_gap_tokens``),
* a record engine, one operation at a time over two record RAMs and a register file of per-channel record flags, which also pushes every event (``hfh_gap_engine``),
* the event FIFO, a register file whose read data drives the stream (``hfh_gap_events``),
* the replay port, which holds a packet's header, asks the engine for a decision and forwards or drops the packet.

Every output of the unit is driven by a register or by register-file read data, and no path runs from an input to an output.

Configuration
=============

Every ``chan_cfg_wr_valid`` pulse writes the channel's ``enable``, ``replay_on``, ``template_id``, ``venue``, ``key_kind``, ``every_change``, ``wait_window`` and ``recovery_timeout`` into one 58-bit word of a 64-word register file. Three flags per channel sit beside it in flops (a window of 0 or 1, a window of 2, and a nonzero timeout), because the timer and the timeout walk need them in the cycle they decide. The flags reset to clear, so a hole that arrives before the broadcast has reached its channel is declared late, never early. The register file is not reset.

The register file has one read port. The timer reads the window of a hole it arms, in the cycle it takes the hole event. The engine reads ``replay_on`` before an outcome's announcements and ``recovery_timeout`` before a timeout check, and the replay port reads its packet's channel once the channel is no longer held and before it collects the header. The timer has the port first, then the engine, then the replay port, and a reader that is refused waits in its state.

A write applies to the next read of its channel. The replay port reads the configuration once per packet, so a packet is judged and described by the configuration of that read.

Hole events
===========

Hole events enter through a one-entry intake register. ``hole_evt_ready`` is high when the unit is out of reset, the intake is empty or holds an event that leaves in its first cycle, and the token table has a free slot, or two when the registered event carries a token. Every event waits under this rule, whatever its kind, because the ready cannot look at the event it answers. A token event in the intake therefore always finds its slot in the next cycle, and the tokens held in the unit (table and intake together) never exceed the table's eight.

The timers act on an event in the cycle it is taken, from the port. The engine and the token table take it from the intake register in the next cycle. Token events and events that only move a timer leave the intake in that cycle, so they are taken one a cycle. An event that sends an event of its own (an old-session range or a first session without a token, `Tokens and outcomes`_) stays until the engine is idle and the event FIFO has a free slot, and ``HOLE_REPLAY`` stays until its record has been rewound. The next event is taken in the cycle after such an event has left.

Wait timers
===========

A hole's window starts in the cycle ``t0`` in which ``hfh_gap`` accepts the ``HOLE_OPEN`` event, or a ``HOLE_ABORT`` that is not declared at once and has a non-empty range. ``W`` arrives from the register file in cycle ``t0 + 1``, and the deadline is written then into a 64-word register file as the 32-bit cycle count of that cycle plus ``W``. The same count stamps and ages the gap records.

The scan reads one channel's deadline a cycle, in channel order, and compares it in the next cycle with the count. The deadline was written a cycle after ``t0`` and the offer follows the compare by two cycles, so a channel is due once the count is at most three cycles short of its deadline. A channel that is armed in both cycles and is due is registered as found, unless a hole event or an offer of the same cycle disarms it, and is offered in the cycle after. So a channel is found no earlier than the end of cycle ``t0 + W - 1`` and is offered no earlier than ``t0 + W``. It is offered no later than ``t0 + W + N``, where ``N`` is the number of channels (64, or 16 in the reduced build), when no other offer or event backpressure is ahead of it. A read in the cycle its channel's deadline is written is discarded, and the channel waits for its next visit. When a found channel cannot be offered, because the command is busy or the event FIFO has no room, the scan goes back and reads that channel again, so it waits on the channel instead of leaving it for a whole pass. The 32-bit count keeps a deadline from wrapping while the scan waits.

Windows of 0, 1 and 2 are known from their flags in cycle ``t0`` and are offered directly, a window of 0 or 1 in cycle ``t0`` (so the command is up in ``t0 + 1``) and a window of 2 in ``t0 + 1``. A window of 3 read in cycle ``t0 + 1`` is offered directly in ``t0 + 2``. These short windows keep their exact offer cycle when the command is free. A window of 2 or less that is read in cycle ``t0 + 1`` can only follow a flag that the broadcast had not yet written, and it is offered directly in ``t0 + 2``. Every deadline is written in cycle ``t0 + 1``, so a direct offer that finds the command busy leaves its channel armed, and the scan finds it. A hole event of the same channel in cycle ``t0 + 1`` replaces the pending deadline write.

* The declare command for the channel is offered from cycle ``t0 + W``, within the scan bound above. A window of 0 or 1 offers it in cycle ``t0 + 1`` when no other channel is offered then, and windows of 2 and 3 in cycle ``t0 + W``.
* The timer keeps the name of the hole it runs for (``hole_id``, the cycle the hole opened in ``hfh_arb``) and sends it with the command. ``hfh_arb`` declares only the hole a command names, so a command taken after the hole filled declares nothing, even if a new hole opened behind the fill.
* A ``HOLE_FILLED``, ``HOLE_DECLARED`` or token-carrying ``HOLE_SESSION`` of the channel accepted before the offer stops the timer, and no command is offered. Accepted once the offer is up, it withdraws the offer if ``hfh_arb`` has not taken it yet. A new ``HOLE_OPEN`` of the channel also withdraws a pending offer and restarts the window.
* A hole event is accepted in the cycle it is offered when no event waits in the intake and the token table is not full (`Hole events`_), so ``t0`` is then the cycle in which ``hfh_arb`` presents the event.
* One command is offered at a time. Direct offers of short windows come first, then the channel the scan found. When several channels expire together, they are offered in scan order, so a channel can be offered later than ``t0 + W`` but never earlier. A hole event of the offered channel in the cycle of the choice holds that choice back.
* An offer also waits for a free token slot and seven free event slots, so with the event sink held off a declaration waits instead of owing events it has no room for.

``hfh_arb`` decides fills against its own ``t0`` and ``W``, so a command that reaches it late still gives the exact outcome of the wait-window rule. The scan only delays the declaration of a hole that nothing filled, by at most ``N`` cycles.

Tokens and outcomes
===================

A hole event with ``token_sent`` set (``HOLE_DECLARED``, ``HOLE_ABORT``, ``HOLE_SESSION``) takes a slot of the 8-entry token table in the cycle after it is accepted, from the intake register. From that cycle until the token's outcome has been processed, a replay packet of the channel waits at the port.

Outcomes from ``hfh_out`` enter a 4-entry queue and are taken while it has room. The engine serves them in arrival order and pairs each with its channel's oldest token. An outcome whose token's hole event has not been taken yet waits at the head of the queue and holds up the outcomes behind it. This cannot deadlock as long as ``hfh_arb`` sends the hole events of tokens in the order it queues the tokens, because every token in the table then came before the head outcome's token in the stream, and its outcome was served first. A full table also holds up hole events without a token. The table drains by outcomes alone, so this cannot deadlock either. Outcomes and tokens of one channel are paired in order.

The token words are kept in a register file, and only the channel, the valid bit and an 8 × 8 age matrix are flops. The search for the head outcome's token runs in an idle engine cycle and reads the token's word, and both are registered. The engine starts the outcome from the registered pair in a later cycle and works from the register file's read data until the outcome ends, because no new pair is read while it is busy. A registered pair is dropped when a token is taken, freed or added, and searched again.

When an outcome ends, its token is freed, and its channel's bit of ``chan_token_wait`` is cleared unless another token of the channel waits. Whether one does is noted from the pairing search as the outcome is taken, and set by a token of the channel that arrives while the outcome runs. An assertion compares it with a search of the whole table at every release.

An outcome starts only when the event FIFO has a free slot for the most events one outcome can send (seven: four closures, two announcements and the new range), and returns the slots it did not use when it ends. It first reads the channel's record flags, then sends, in this order:

1. ``EVENT_ABANDONED`` for each open record of the channel, in record-slot order, when the outcome is FLIP (cause ``NEW_EPOCH``) or MERGE (cause ``MERGED``), or the token is a session token (cause ``SESSION_RESET``),
2. ``EVENT_ABANDONED`` with cause ``OLD_SESSION`` for a session token with a non-empty old range,
3. ``EVENT_LATE_ABORT``, ``EVENT_SESSION`` or ``EVENT_DECLARED``, then ``EVENT_DECLARED`` with ``late`` set when a late abort was declared at once, or ``EVENT_SESSION_END`` when a session token ended an old session,
4. for a declared range: ``EVENT_ABANDONED`` with cause ``MERGED`` when the outcome is MERGE, else with cause ``REPLAY_OFF`` when ``REPLAY_ON`` is clear, else ``EVENT_REQUEST``, else ``EVENT_ABANDONED`` with cause ``NO_RECORD`` when the channel has four open records.

A REUSE range that starts at the ``hi`` of an open record of the same session and epoch extends that record to the new ``hi`` instead of taking a slot, and its ``EVENT_REQUEST`` names the added range. The first such record in slot order is extended.

``HOLE_ABORT`` declared at once and ``HOLE_SESSION`` without a token carry a range of a session that is no longer current. Each is reported as ``EVENT_ABANDONED`` with cause ``OLD_SESSION`` in the cycle the engine takes it from the intake register.

A ``HOLE_SESSION`` without a token and with ``lo == hi`` announces a first session that ``hfh_arb`` started cut-through. It is reported at once as ``EVENT_SESSION`` with ``new_session``, ``lo == hi`` at the session's first sequence, the channel's current epoch and the REUSE outcome, because the epoch does not move. It has no second beat and touches no record or timer.

The event flags follow the event format of the specification. ``EVENT_SESSION`` carries the new session with ``lo == hi`` at its first sequence, and ``EVENT_SESSION_END`` carries the old session with ``lo == hi`` at its end. Both come from the ``HOLE_SESSION`` event, which carries the new session's first sequence and whether the channel had a session before. The ``epoch`` of an event about a token, and the epoch a new record takes, is the book's ``E[c]`` (the ``chan_epoch`` input) in the cycle the outcome is taken. It is kept with the outcome in the outcome queue, because a later outcome of the same channel can be taken, and move ``chan_epoch`` on, before this one is processed.

A ``DECLARED`` or ``LATE_ABORT`` event enters the event FIFO 6 cycles after its outcome is taken when the channel has no open record and the engine is idle, and reaches the stream two cycles later. Each open record adds 2 cycles.

Gap records
===========

Each channel has four record slots. A record holds ``lo``, ``hi``, the replay frontier, the session, the epoch ``E[c]`` it was opened in and the core cycle of its opening. The fields fixed at opening (``lo``, the session, the epoch and the cycle, 161 bits) sit in one RAM, and ``hi`` with the frontier (128 bits) in a second, both 256 words deep (64 in the reduced build) and addressed together. A new record writes both RAMs. An extension, an admission or a rewind writes only the second, and the first is not selected in that cycle, so it keeps its read data. The open and finished bits of a channel's four records, with the slot of its replay packet in flight and whether that record is still open, form one 11-bit word of a 64-word register file. Every engine operation works on one channel. It reads the channel's flag word in its first cycle, keeps it in a register while it runs and writes it back in its last cycle. The register file is not reset, so the engine clears its 64 words one a cycle after each reset before it takes its first operation. One flop per channel copies whether any record is open, for ``chan_record_open`` and the timeout walk.

The RAMs keep their read data until their next read, and the engine uses it in place of a copy. A record that a REUSE range extends is read again in the announcement step before its write, because the closure loop may have read other records since.

A record closes in one of these ways:

* Recovered, after ``hfh_arb`` reports that the replay packet that moved its frontier to ``hi`` reached ``hfh_split`` whole. Each report puts its channel into a 64-entry completion queue, which never fills because a channel has at most one packet in flight. The engine takes the queue's head, reads the channel's flags and, if the packet's record is still open and finished, reads the record and sends ``EVENT_RECOVERED``. The channel's next replay packet waits at the port until then.
* Rewound, not closed, when ``hfh_arb`` sends ``HOLE_REPLAY`` for a packet cut short at ``k``. The event is held in the intake register until the engine has read the channel's flags and, if the packet's record is still open, has read the record, set its frontier to ``k``, cleared its finished bit and sent ``EVENT_REQUEST`` for ``[k, hi)``. A record that a token or the timeout closed while the packet was in flight is left alone. The packet took the frontier to its own end, so ``k`` always lies in ``[lo, frontier)``, which an assertion checks.
* Abandoned by timeout. A background walk visits one channel in each engine cycle with nothing else to do, and reads the open records of a channel that has one and a nonzero ``recovery_timeout``. A record is abandoned when ``recovery_timeout`` cycles or more have passed since its opening, at a visit. A channel costs one cycle of the walk, plus two and three per open record when it is read, so with no other work and room in the event FIFO a record is abandoned between ``recovery_timeout`` and ``recovery_timeout + 960`` cycles after its opening in the full build.
* Abandoned by a token outcome, as listed above.

Every closure needs one free event slot, which it reserves before it reads the record.

Replay admission
================

After initialization the port takes a packet's first beat whatever its channel, so that ``replay_tready`` does not depend on ``replay_tdest``. A channel beyond the build drops the packet (``STAT_REPLAY_NO_CHAN``) at once. Otherwise the packet waits with no further beat taken while the channel in ``tdest`` has a token waiting, in the token table or the intake register, or an admitted packet in flight. A packet is in flight from its admission until ``hfh_arb`` reports it whole (``replay_done_valid``) or cut short (``HOLE_REPLAY``). The port then reads the channel's configuration, which takes two cycles without a stall, and takes no beat meanwhile. A channel with ``enable`` clear drops the packet (``STAT_REPLAY_NO_CHAN``), and one with ``REPLAY_ON`` clear drops it (``STAT_CHAN_REPLAY_DROP``). Otherwise the header layout of the channel's template is registered, and the first beats go into an 8-beat hold buffer, a register file, until the ``seq``, ``count`` and ``session`` fields of that layout are in. Each field is formed from two reads, the beat that holds its first byte and the next one, so the three fields take six cycles. Widths above 8 are taken as 8, a missing session is read as zero, and ``e = s + count`` follows.

The engine then reads each candidate record (open and not finished), one every four cycles, and admits the packet to the first one in slot order whose epoch is the book's current ``E[c]``, whose session matches and whose frontier ``f`` satisfies ``s <= f < e``. A record of an older epoch is open only between the book's flip and the outcome that closes it, and the channel's token holds its replay at the port in that time. The admitted part is ``[f, min(e, hi))``, and the frontier moves to its end. The packet is forwarded unchanged, each beat as a ``pay_beat_t``, with ``replay_desc`` valid with its first beat. The descriptor gives the channel, the record epoch, ``first_seq = f``, ``skip = f - s``, ``count = min(e, hi) - f``, the channel's ``template_id``, ``venue``, ``key_kind`` and ``every_change``, and the ``ptp_time`` of the cycle its first beat was taken. ``hfh_split`` drops the ``skip`` messages ahead of the admitted part and the messages after it by count. A packet that matches no record, or whose header does not fit in its payload or in the first 64 bytes, is dropped (``STAT_CHAN_REPLAY_DROP``). A dropped packet is consumed at one beat a cycle.

With one candidate record and no stall, the first beat leaves 16 cycles after the last header beat is taken. Each further candidate adds four cycles.

Events
======

Events wait in a 16-entry FIFO that stores 274 bits of each ``event_t`` and leaves the reserved bits out. Its entries sit in a register file, and the read data of the register file is the stream's data register. The next event is read when the sink takes the presented one, so events leave back to back, and an event reaches the stream two cycles after it is pushed. ``stamp`` is ``ptp_time`` in the cycle the event enters the FIFO. Every state that sends events reserves its slots first: an outcome at its start, a closure before its read, and an old-session range in the cycle the engine takes it from the intake register. A held sink therefore stalls outcomes, closures, declare offers and finally all hole events, and no event is lost.

Reset
=====

``hole_evt_ready``, ``outcome_ready`` and ``replay_tready`` are low during reset and in the first cycle after it, and ``replay_tready`` stays low until the cycle after ``init_done`` is first seen high, because ``init_done`` is registered. ``evt_tvalid``, ``declare_cmd_valid`` and ``replay_beat_valid`` are low in those cycles. The hole event intake, timers, tokens, outcomes, the replay port and the event FIFO are reset. The timer loads the channel and flags of an arm only with the arm, because the hole event's fields are unknown in other cycles. The engine clears the record flag words after reset, one channel a cycle. In those cycles hole events and outcomes are still taken, but no engine operation starts, so an event that sends one of its own, or a rewind, waits in the intake. The record RAMs are not reset, because a record is only read while its open flag is set.

Storage
=======

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
   * - Hole event intake
     - 334 bits of ``hole_evt_t`` (all but ``hole_id``) and 3 flag bits
   * - Configuration copy
     - 64 × 58 bits in a register file, 64 × 3 flag bits
   * - Timer deadlines
     - 64 × 32 bits in a register file
   * - Timer flags (armed, due)
     - 64 × 2 bits
   * - Hole names
     - 64 × 24 bits in a register file
   * - Replay in flight, any record open
     - 64 × 2 bits
   * - Completion queue
     - 64 × 6 bits in a register file, 2 × 6 bits of head registers
   * - Token table
     - 8 × 333 bits in a register file, 8 × 7 bits of search fields, 8 × 8 bits of age matrix
   * - Outcome queue
     - 4 × 11 bits
   * - Record flags (open, finished, packet in flight and its record)
     - 64 × 11 bits in a register file
   * - Record RAMs
     - 256 × 161 and 256 × 128 bits in three macros
   * - Event FIFO
     - 16 × 274 bits in a register file
   * - Replay hold buffer
     - 8 × 73 bits in a register file, 37 bits of header layout

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 36 8 18 38

   * - Port
     - Dir
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - logic
     - core clock, active-low asynchronous reset
   * - ``chan_cfg_wr_valid``, ``chan_cfg_wr``
     - in
     - logic, ``chan_cfg_wr_t``
     - configuration broadcast from ``hfh_csr``, of which ``enable``, ``replay_on``, ``template_id``, ``venue``, ``key_kind``, ``every_change``, ``wait_window`` and ``recovery_timeout`` are kept
   * - ``templates``
     - in
     - ``template_t [8]``
     - ``seq``, ``count``, ``session`` and ``little_endian`` of replay headers
   * - ``chan_epoch``
     - in
     - ``logic [64]``
     - ``E[c]`` from ``hfh_book``
   * - ``ptp_time``
     - in
     - ``time_t``
     - event stamps
   * - ``init_done``
     - in
     - logic
     - book initialized, replay port may accept from the next cycle
   * - ``hole_evt_valid``, ``hole_evt_ready``, ``hole_evt``
     - in
     - ``hole_evt_t``
     - hole changes from ``hfh_arb``
   * - ``declare_cmd_valid``, ``declare_cmd_ready``, ``declare_cmd``
     - out
     - ``declare_cmd_t``
     - expired windows to ``hfh_arb``
   * - ``outcome_valid``, ``outcome_ready``, ``outcome``
     - in
     - ``outcome_t``
     - token outcomes from ``hfh_out``
   * - ``replay_tvalid``, ``replay_tready``, ``replay_tdata``, ``replay_tkeep``, ``replay_tlast``, ``replay_tdest``
     - in
     - 64, 8, 1, 6 bits
     - replay port, one UDP payload per packet
   * - ``replay_beat_valid``, ``replay_beat_ready``, ``replay_beat``, ``replay_desc``
     - out
     - ``pay_beat_t``, ``replay_desc_t``
     - admitted replay packets to the deferred source of ``hfh_arb``
   * - ``replay_done_valid``, ``replay_done_channel``
     - in
     - logic, ``chan_t``
     - an admitted packet reached ``hfh_split`` whole
   * - ``chan_record_open``, ``chan_token_wait``
     - out
     - ``logic [64]``
     - per channel, an open record and a token waiting for its outcome, for ``CHAN_STATE``
   * - ``evt_tvalid``, ``evt_tready``, ``evt_tdata``
     - out
     - 320 bits
     - event stream
   * - ``stat_inc``
     - out
     - ``stat_inc_t``
     - ``STAT_REPLAY_NO_CHAN`` and ``STAT_CHAN_REPLAY_DROP``, one pulse per dropped packet

Verification
============

``tb_hfh_gap`` plays ``hfh_arb``, ``hfh_book``, ``hfh_out``, the host and the event sink. As ``hfh_csr`` does, it broadcasts every changed channel word, one channel a cycle, and every channel after a reset, and a directed case waits for its broadcast before it relies on the change. A model in the testbench keeps every channel's records and the events each hole event and outcome must produce in the order above. Events of one token are checked in order, record closures in any order among them, and every stamp against the cycle of its cause. Forwarded replay beats and descriptors are checked against the model's admission decision, and the statistics pulses are counted.

Directed cases:

* a fill accepted in cycle ``t0 + W - 1`` stays silent, a window of 20 is offered between ``t0 + W`` and ``t0 + W + N``, a fill accepted while the offer is up withdraws it, windows of 0 and 1, and ten channels due together are each offered once,
* FLIP, REUSE and MERGE outcomes, a REUSE that extends a record and its replay, replay off, a fifth record on a channel with four, late aborts reopened and declared at once, old-session ranges, and a session token closing a record under REUSE,
* replay packets cut short inside a record, at its last packet and before any message, each moving the frontier back and asking for the rest, and a second packet of a channel held at the port while the first is in flight,
* replay recovered in pieces with strays, copies, wrong sessions and overlaps dropped, a little-endian template without a session, a packet held at the port after its first beat while its channel's token is out, and drops for a disabled channel, replay off and a header past 64 bytes,
* windows of 2 and 3 offered in cycle ``t0 + W`` and windows of 4 and 5 within the scan bound, which covers the flag, the direct due path and the deadline scan,
* two records abandoned by timeout, checked against their opening and the walk bound,
* the event sink held off for 3,000 cycles across outcomes on 20 channels,
* 16 outcomes of as many channels offered back to back with the event sink ready, as ``hfh_out`` offers a burst of due markers, so that the outcomes past the eighth token arrive ahead of their hole events.

A random phase then runs four stories on every channel at once (declared gaps with random outcomes and replay, late aborts, sessions and timers filled or expiring) with backpressure on every port. Before it, tokens, outcomes and replay are left in flight and the unit is reset. After the run a replay packet and a hole event are offered in the first cycle after a reset.

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``make unit-hfh_gap`` (seeds 1, 2, 3)
     - PASS, 629 to 662 events, 308 to 382 forwarded and 144 to 202 dropped replay packets a seed
   * - the same testbench with ``HFH_REDUCED`` (seeds 1, 2, 3)
     - PASS, 268 to 285 events a seed
   * - ``make -f dv/top/top.mk top-run`` (seed 1) with ``top_fill_before_expiry``, ``top_gap_replay_off``, ``top_replay_on``, ``top_replay_timeout``, ``top_gap_merge``, ``top_hole_burst``, ``top_recovery``, ``top_fcs_mid``, ``top_session_sweep``, ``top_ab_overlap``, ``top_replay_epoch``, ``top_abort_replay``, ``top_sink_held``, ``top_gap_sink_held``, ``top_output_modes`` and ``top_latency_replay``
     - PASS, ``top_latency_replay`` at a maximum of 39 cycles, and tshark finds every feed well formed. The rest of the suite was not run on this version

The cut-replay cases use channels 16 and 17, which the reduced build folds onto channels 0 and 1. Seeds 4 to 8 were not run again after the configuration moved into the register file.

Seven one-line faults were tried by hand on copies of the RTL before this rebuild (deadline one cycle late, frontier compared strictly, closure causes swapped, offers not withdrawn, no replay stall at the port, no record extension, a fixed timeout). The testbench caught each one, the replay stall only after its check was tightened to count the beats taken. They were not tried again on the rebuilt engine and timer.

Verilator ``-Wall`` and slang are clean on both builds, and Yosys elaborates the unit with no latch, loop or multiple driver.

Synthesized alone at full size (``make timing-hfh_gap``), with unit inputs arriving and unit outputs due at 40% of the period, the unit has 14,101 cells outside 24 macros and a worst setup slack of +110.8 ps at 600 MHz. The worst path runs from ``hole_evt`` through the range compare of a reopening late abort into the timer's found register. The worst paths to outputs run from the token table's valid flags to ``hole_evt_ready`` (+150.7 ps) and from the replay port's field ends to ``replay_tready`` (+207.7 ps). A query of every path from an input to an output of that netlist finds none. The flow's hierarchical synthesis was not run on this version.

A generic synthesis with the hierarchy kept (before mapping) puts the cells as follows.

.. list-table::
   :header-rows: 1

   * - Part
     - Generic cells
   * - ``hfh_gap_engine`` (operation registers, event field and record write selects, compares, channel flags)
     - 6,133
   * - ``hfh_gap_replay`` (field extraction, header layout, packet state)
     - 3,088
   * - ``hfh_gap_timer`` (scan, armed flags, direct offers, cycle count)
     - 2,133
   * - ``hfh_gap_tokens`` with the outcome queue (search fields, age matrix, waiting channels)
     - 1,443
   * - top level (hole event intake, token channels held from the intake)
     - 953
   * - ``hfh_gap_cfg``, the completion queue, the event FIFO and the RAM wrappers
     - 859
   * - Total
     - 14,609

Open points
===========

* Replay is admitted one packet at a time per channel, which costs replay throughput on a channel by the time a packet takes from the port to ``hfh_split``.
* The unit is still above its 9,000-cell line. The hole event intake and the replay header registers add about 1,450 mapped cells. What is left is mostly the 64-bit selects of the event fields, the frontier write and the 64-bit compares of the record engine, the per-channel flags of the timer, the tokens and the configuration copy with their writers, and the replay field extraction, which alone costs about 970 mapped cells.
* The reduced layout fails in clock tree synthesis on hold. An input port drives the data pins of a register file directly (``replay_tdata`` into the hold buffer), and with the clock latency at the macros the repair runs out of buffers. ``hole_evt`` reaches the token words through the intake register. The layout was not run on this version.

For the specification
=====================

* The wait-window rule in this unit's terms: ``t0`` is the cycle ``hfh_gap`` accepts the event, offers start in ``t0 + W`` (``t0 + 1`` for a window of 0) and, for windows of 4 or more, within ``N`` cycles of it, one offer at a time in rotating channel order, an offer is withdrawn by a later hole event of its channel, and offers wait for a token slot and seven event slots.
* ``EVENT_RECOVERED`` is sent once the last admitted packet has been forwarded. This is correct only with the token rule of the protocol models (a token waits until none of its channel's admitted replay is ahead of the book).
* At most 8 tokens, a token in the intake register included, may wait for their outcomes and 4 outcomes for their tokens. With more outstanding in an adverse order, hole events and outcomes stall each other.
* Replay is admitted to the first matching record in slot order, and a REUSE range that continues a record extends it, with ``EVENT_REQUEST`` for the added range only.
