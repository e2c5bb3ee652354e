=========
hfh_split
=========

The framer cuts the merged 128-bit stream from ``hfh_arb`` into messages and hands ``hfh_fld`` one framed message or token a cycle. Beats of up to five sources (four live ports and the deferred source) arrive interleaved, so the unit keeps one context per source with its packet descriptor, the position inside the current message, the messages still to come and the partial 64-byte field window.

A message is taken four cycles after the beat that completes it: a beat accepted in cycle 0 sets ``msg_valid`` in cycle 4 when the output queue is empty.

Pipeline
========

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - 0
     - beat accepted into a two-beat input queue
   * - 1 to 2
     - length scan: for each of the 16 lanes, the message that would start there gets its length, whether its length field lies in the beat, whether it ends in the beat, where, and how many bytes follow the beat
   * - 2
     - framer: one step of the source's context, which ends at most one message and may open the next one in the same beat
   * - 3
     - window stage: the beat is rotated twice and merged into the source's window by lane masks, and an ending message enters the output queue
   * - 4
     - ``msg_valid``

The length scan looks only at the beat and the template, so it sits ahead of the framer and is registered. It reads a registered copy of the template length layouts, so a template write takes effect one cycle later. It takes most of a cycle at the slow corner, so it starts from the input queue rather than from the merged stream. Its results wait in a two-entry queue instead of a single register, so the framer's ``scan_done`` moves only the queue pointers and is not a load enable for every scan flop. The framer then needs a 16:1 pick of the scan result at the current lane, a short compare and a decrement of the bytes still to come, which is the only loop that must close in one cycle. The window stage places the bytes of the message in progress at window offset ``w`` with a 16-lane rotation by ``w - lane`` and a mask, and the head of a new message at offset 0 with a second rotation, so no 64-byte shifter is needed.

Contexts and windows live in flops.

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
   * - Contexts (phase, descriptor fields, sequence, messages left, bytes to come, pending length field, upper half of the last beat)
     - 5 × 283 bits
   * - Field windows
     - 5 × 512 bits
   * - Scan queue (beat and 16 lane results)
     - 2 × 810 bits
   * - Input queue
     - 2 × 298 bits
   * - Output queue (``msg_t`` and a deferred bit)
     - 4 × 663 bits
   * - Report queue
     - 2 × 136 bits

The output queue is filled on credit. The framer takes an emitting step only while the queue, counting the step in the window stage, has a free slot, so ``msg_ready`` drives nothing but the queue. Four entries keep one message a cycle flowing with ``msg_ready`` high.

Merged stream
=============

The unit relies on these properties of the stream from ``hfh_arb``:

* A beat carries the payload bytes from ``lead`` up to ``bytes - 1``. Beats are cut from the UDP payload on 16-byte boundaries and never repacked, so a packet's first beat may start at any ``lead`` and its last may end at any ``bytes``. Every other beat carries all 16 bytes.
* The first byte of a packet is the first byte of a message. The header and whole beats before that message have been dropped by ``hfh_arb``.
* The descriptor gives ``skip``, ``count`` and ``first_seq``. The first ``skip`` messages are framed and dropped, the next ``count`` are delivered with sequences from ``first_seq``, and anything after them up to ``last`` is dropped without a report. Live packets come with ``skip`` zero and end at their last delivered message. A replayed packet comes whole after its header, with ``skip`` and ``count`` from the admission in ``hfh_gap``.
* Each packet's descriptor carries the template, venue, key kind and output mode of its decision, and every message of the packet is passed on with them.
* A token is a single beat with ``first``, ``last`` and ``desc.token`` set. Its data is ignored.
* A first beat arrives only for a source with no packet open, and other beats only for a source with one open. Assertions check both.

Message framing
===============

A message's length is its ``msg_len`` value plus ``msg_len_adjust`` as a 16-bit sum. A ``msg_len`` field wider than 8 bytes is taken as 8, and the two least significant bytes give the value. A template with no ``msg_len`` field frames fixed messages of ``msg_len_adjust`` bytes. The window carries the first 64 bytes of the message, and ``window_bytes`` is the length up to 64. Window bytes past the message are zero.

When the length field of a message lies wholly in the beat where the message starts, the message costs one framer step. When it crosses into a later beat, the framer keeps the upper half of each beat it passes, captures the field in the beat where it completes, and spends one more step on the addition, so such a message costs two extra cycles. With 2-byte length fields at offset 0 this happens only to messages starting in lane 15. A beat that ends two or more messages takes one cycle per message. Messages of 16 bytes or more frame at one beat a cycle unless a length field crosses a beat edge, and the test checks that 24-byte messages never stall the input.

The first step of a packet starts at lane ``lead`` of its first beat. A skipped message is framed and checked like a delivered one but does not leave the unit, and it does not advance the sequence, so ``first_missing`` stays at ``first_seq`` until a message is delivered. Bytes after the last counted message are ignored, and a packet with a count of zero is not framed at all.

Aborts and malformed packets
============================

A packet is reported on ``abort_rpt`` when its last beat carries the abort mark or when it is malformed. The report leaves at the packet's last beat, after every message it delivered.

* ``first_missing`` (``k``) is the sequence of the first message not delivered, and ``packet_end`` (``e``) is the descriptor's first sequence plus its count.
* ``delivered_any`` is set when at least one message of the packet left the unit.
* A beat with the abort mark is not framed at all, so a message that ends in it is not delivered.
* A message is malformed when its length is zero, when it does not cover its own length field, or when it or its length field runs past the packet's last byte. A packet that ends on a message boundary before ``count`` messages is malformed at the next message. The malformed message and the rest of the packet are dropped.
* ``malformed`` is set when the fault was found in a beat without the abort mark. A packet whose abort mark comes after an earlier fault is reported as malformed.

Deferred credit
===============

``deferred_credit`` returns one beat credit to the deferred source. ``hfh_arb`` starts with ``hfh_split_pkg::DEFERRED_CREDITS`` (2) credits after reset and spends one per deferred beat, tokens included. The unit returns the credit of a deferred beat once the beat has left the framer and no deferred message framed so far is still waiting for ``hfh_fld``. So at most two deferred beats, and the messages they complete, are inside the unit ahead of a live message. A beat that completes nothing returns its credit as soon as it leaves the framer, and a beat of an aborted or malformed packet always returns its credit.

Reset
=====

``mrg_beat_ready`` is low during reset and in the first cycle after it. Contexts, queues and credits are reset. Windows and data registers are not, because every message clears its window with its first bytes.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 34 8 18 40

   * - Port
     - Dir
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - logic
     - core clock, active-low asynchronous reset
   * - ``mrg_beat_valid``, ``mrg_beat_ready``, ``mrg_beat``
     - in
     - ``mrg_beat_t``
     - merged stream from ``hfh_arb``
   * - ``msg_valid``, ``msg_ready``, ``msg``
     - out
     - ``msg_t``
     - framed messages and tokens to ``hfh_fld``
   * - ``abort_rpt_valid``, ``abort_rpt_ready``, ``abort_rpt``
     - out
     - ``abort_rpt_t``
     - aborted and malformed packets to ``hfh_arb``
   * - ``deferred_credit``
     - out
     - logic
     - one-cycle pulse, one deferred beat credit
   * - ``templates``
     - in
     - ``template_t [8]``
     - only ``msg_len``, ``msg_len_adjust`` and ``little_endian`` are used

Verification
============

``tb_hfh_split`` writes packets of random message lengths under random templates (length field of 0 to 15 bytes, offsets up to 40, either byte order, fixed lengths) and interleaves the beats of five sources one beat at a time. Half of the random packets start at a random ``lead``, and about a third carry skipped messages ahead of the delivered ones or undelivered messages behind them. A model in the testbench frames each packet byte by byte from the rules above and decides, per beat, which messages and which report that beat releases. It checks every field of every message, token and report, in order.

Directed cases cover several message ends in one beat, length fields across a beat edge and deep in the message, messages past the window, aborts after two messages and on a first beat, a zero length, counts above and below the messages present, and tokens between packets of one source and on other sources. Every ``lead`` from 0 to 15 is run with 24-byte messages, with short messages whose length field crosses a beat edge, and with packets that fit in one beat, each with skipped and trailing messages. Aborts and malformed messages among the skipped ones are reported with nothing delivered. Random phases add aborts and corrupted packets (count changed, a byte changed, bytes removed or appended) with ``msg_ready`` and ``abort_rpt_ready`` at 30% to 100% and the deferred source on credit. The unit is reset twice in mid-traffic, and a beat is offered in the first cycle after a reset. The test also checks the 4-cycle latency, that 24-byte messages are taken with no input stall, and that every deferred credit comes back.

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``make unit-hfh_split`` (seeds 1, 2, 3)
     - PASS, about 23,000 messages, 300 tokens and 500 reports a seed
   * - the same testbench with ``HFH_REDUCED`` (seeds 1, 2, 3)
     - PASS
   * - seeds 4 to 15
     - PASS

Verilator ``-Wall`` and slang are clean on both builds, and Yosys elaborates the unit with no latch, loop or multiple driver. Timing has not been run. The longest paths we expect are the framer step and the window merge, each a few levels of 16:1 and 5:1 multiplexing and one short add.

For the specification
=====================

* The merged-stream properties listed above, including that the header is removed before ``hfh_split``.
* The definition of ``deferred_credit`` and the initial count of 2.
* A message whose length field crosses a beat edge costs two extra cycles, and a beat that ends several messages takes a cycle for each.
* ``malformed`` in the report means a fault found before the abort mark.
