=========
hfh_split
=========

The framer cuts the merged 128-bit stream from ``hfh_arb`` into messages and hands ``hfh_fld`` one framed message or token a cycle. Beats of up to five sources (four live ports and the deferred source) arrive interleaved, so the unit keeps one context per source with the position inside the current message and the messages still to come. One framing datapath serves all five sources. The beats of each source's partial message sit in register files and are read back only when the message's last beat arrives.

A message is taken three cycles after the beat that completes it: a beat accepted in cycle 0 sets ``msg_valid`` in cycle 3 when the message register is free.

Pipeline
========

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - 0
     - beat accepted into a two-beat input queue with the length layout of its template and the lane of its length field, and the packet fields of a first beat written to their register file
   * - 1
     - length scan: for each of the 16 lanes, the message that would start there gets its length, whether its length field lies in the beat, whether it ends in the beat and where. The source's context, stored beats and packet fields are read on the edge that loads the scan register.
   * - 2
     - framer: one step of the source's context, which ends at most one message and may open the next one in the same beat. Beside it, the ending message is extracted from its beats into the message register, its sequence is added up, and the beat is stored if a message continues past it.
   * - 3
     - ``msg_valid``

The length scan looks only at the beat and the template, so it sits ahead of the framer and is registered. The scan takes most of a cycle at the slow corner, so it starts from the input queue rather than from the merged stream. The length layout of each beat's template (the ``msg_len`` field, ``msg_len_adjust`` and the byte order) and the lane of its length field are decoded from the template port as the beat enters the input queue, and travel with the beat, so the byte shift of the scan starts straight from a queue register. A template is changed only while no enabled channel uses it, so no beat in flight sees a template write. The framer then needs a 16:1 pick of the scan result at the current lane, a short compare and a decrement of the bytes still to come, which is the only loop that must close in one cycle. It computes the remainder and the window length only for the lanes it picks, not for all 16.

The scan result waits in one register, loaded whenever the framer finishes with the beat it holds. That load enable is a late signal, but it meets the clock because the framer reads the register with no queue select in front of it. The same signal picks the source whose stored beats and packet fields are read, the input queue head when the scan register loads and the held beat otherwise, so a beat that takes several steps reads them again each cycle.

A message ends only in a step that starts at the current lane or continues the message in progress, so the extraction is steered by registers loaded beside the context (start lane and ending slot) and by the lane pick (``window_bytes``). The step decision only sets ``msg_valid``, and the framer closes its loop with the extraction running beside it.

Contexts
========

The context of a source is split in two. The fields that decide a step or steer the extraction (phase, messages left, bytes still to come, window length, start lane and slot, and whether messages are still to be skipped) are kept in flops. The others (messages delivered and still to skip, bytes seen, position of a pending length field, the upper half of the last stored beat and the captured field value) are kept in a register file with one word per source. The token queue has no context, because a token never opens one.

Both halves are read as the beat enters the scan register, with the input queue head as the address, so the step starts from a context register and the register file output instead of a select among five contexts. The source stepped in the same cycle is bypassed, because its register file write lands on the same edge as the read, and a first beat opens its context in place. A beat that waits for the message register keeps the word it read. The lane where the beat's next step starts, and the start lane and slot of a message that can end in that step, are registers of their own.

Message beats
=============

Each source has five beat slots, one register file per slot, with one word per source. Slot ``j`` holds the beat ``j`` beats after the one where the message in progress started. A 64-byte window starting at lane ``s`` covers bytes ``s`` to ``s + 63`` of slots 0 to 4, so a longer message stores nothing past slot 4. A beat is written when a message continues past it, as slot 0 when the message starts in it, and is never read back by a message that ends in it.

When a message ends, the framer cycle has the five words read for the source, the beat of the step and the start lane ``s``. It takes the step's beat for the ending slot and the words read for the others, and one shared select shifts the 80 bytes down by ``s`` into the 64-byte window. The window is then cut to ``window_bytes``, so bytes past the message are zero. A token steps with ``window_bytes`` zero, which clears its window in the same cut.

The read for a step and the write of the step before it fall on the same edge, and the register file then returns the old word. The unit therefore keeps a copy of the last beat it wrote, with its source and slot, and uses the copy when both match. Stored words are never cleared, because every byte a window keeps was written by its own message.

Packet fields
=============

The fields that every message of a packet repeats (first sequence, count, channel, origin, epoch, venue, key kind, output mode and timestamp) never enter the input queue. They are written to a register file as the first beat, or a token, arrives, and read beside the stored beats. Each source has four slots, used in turn. The input queue and the scan register can hold first beats of three packets of one source while the framer still reads for the oldest, and the fourth slot takes the arriving one. The slot travels with the beat.

The context counts delivered messages instead of holding the sequence. The message's sequence is ``first_seq`` plus the count before the step, which does not wait for the step decision. A report is registered with a copy of ``first_seq``, ``count`` and the channel, and its ``first_missing`` and ``packet_end`` are added up in the next cycle. So neither the framer loop nor the arrival path holds a 64-bit add.

Output
======

The framed message goes into a single message register. The register loads whenever it is empty or being taken, and the framer takes an emitting step only then. With ``msg_ready`` high the unit frames one message a cycle.

Every output leaves straight from a flop: the message register, the report head register, ``replay_done_valid`` beside the channel register of the reports, and ``deferred_credit``. ``mrg_beat_ready`` is a flop loaded with the room the input queue will have in the next cycle, so ``hfh_arb`` sees it with no logic after the register.

Storage
=======

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
     - Kind
   * - Context steering fields (phase, skip flag, left count, bytes to come, window length, start lane and beat slot), and the copy for the beat in the scan register
     - 6 × 51 bits
     - flops
   * - Other context fields (delivered and skip counts, bytes seen, pending length field, upper half of the last stored beat, field value)
     - 5 × 131 bits
     - register file
   * - Message beats
     - 5 slots × 5 × 128 bits
     - register files, one per slot
   * - Copy of the last beat written
     - 128 bits
     - flops
   * - Packet fields
     - 4 slots × 5 × 158 bits
     - register file
   * - Scan register (beat, framing fields of the descriptor, slot, length layout and 16 lane results)
     - 568 bits
     - flops
   * - Input queue (beat, framing fields, template, slot, length layout and length field lane)
     - 2 × 220 bits
     - flops
   * - Message register (``msg_t`` and a deferred bit)
     - 668 bits
     - flops
   * - Report register with its packet fields
     - 105 bits
     - flops
   * - Report head and spare registers
     - 2 × 138 bits
     - flops

Merged stream
=============

The unit relies on these properties of the stream from ``hfh_arb``:

* A beat carries the payload bytes from ``lead`` up to ``bytes - 1``. Beats are cut from the UDP payload on 16-byte boundaries and never repacked, so a packet's first beat may start at any ``lead`` and its last may end at any ``bytes``. Every other beat carries all 16 bytes. A packet with no byte to frame is one beat with ``bytes`` equal to ``lead``.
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

Reports and replay ends
=======================

A packet that is cut short is reported on ``abort_rpt``. Every other replay packet ends with a pulse on ``replay_done_valid``, so each replay packet gives exactly one of the two. Tokens give neither. A packet is cut short when:

* its last beat carries the abort mark,
* one of the ``skip + count`` messages it frames is malformed, or
* it ends before all of them were framed. This includes a packet that ends inside or before its first delivered message, and a single beat with ``bytes`` equal to ``lead``, which a port or the replay source sends for a packet that ends before its first kept byte.

A message is malformed when its length is zero, when it does not cover its own length field, or when it or its length field runs past the packet's last byte. The malformed message and the rest of the packet are dropped. A beat with the abort mark is not framed at all, so a message that ends in it is not delivered. The rules are the same for live and replay packets. A live packet has ``skip`` zero, so one that ends before its first message is reported with ``delivered_any`` clear, and so is one whose only beat carries the abort mark.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Report field
     - Value
   * - ``channel``
     - ``desc.channel``
   * - ``first_missing`` (``k``)
     - ``first_seq`` plus the number of messages delivered
   * - ``packet_end`` (``e``)
     - ``first_seq`` plus ``count``
   * - ``delivered_any``
     - at least one message of the packet left the unit
   * - ``malformed``
     - the fault was found in a beat without the abort mark, which includes a packet whose abort mark comes after an earlier fault
   * - ``replay``
     - ``desc.origin`` is ``ORIGIN_REPLAY``
   * - ``epoch``
     - ``desc.epoch``

The report leaves at the packet's last beat, after every message it delivered. Reports wait in a head and a spare register, and a step that ends a reported packet waits until one of them will be free for it.

``replay_done_valid`` is a one-cycle pulse with the packet's channel on ``replay_done_channel``. It is raised in the cycle after the framer finishes the packet's last beat, which is 3 cycles after that beat is accepted when nothing stalls. A replay packet with ``count`` zero is not framed, so it ends with a pulse unless it carries the abort mark. The framer finishes at most one packet a cycle, so at most one pulse is raised a cycle, and the pulses and reports each keep the order of the packets' last beats.

Deferred credit
===============

``deferred_credit`` returns one beat credit to the deferred source. ``hfh_arb`` starts with ``hfh_split_pkg::DEFERRED_CREDITS`` (2) credits after reset and spends one per deferred beat, tokens included. The unit returns the credit of a deferred beat once the beat has left the framer and no deferred message framed so far is still waiting for ``hfh_fld``. So at most two deferred beats, and the messages they complete, are inside the unit ahead of a live message. A beat that completes nothing returns its credit as soon as it leaves the framer, and a beat of an aborted or malformed packet always returns its credit.

Reset
=====

``mrg_beat_ready`` is low during reset and in the first cycle after it. The steering fields of the contexts, the details a waiting beat keeps, the queues and the credits are reset. The register files and data registers are not, because a packet writes its fields and its context word before any step reads them and a window is cut to the message length.

The input queue holds unknown words until both of its entries have been written, and a step that is not taken leaves unknown details. So the scan register, the context registers of the next beat and the last-write copy of the extraction load only a beat that is present, and the kept details load only a first beat, which opens them as zero, or a bypassed step. The context word read from the register file is selected only for a beat that continues a packet, whose word its earlier beats wrote. In a four-state simulation of the netlist no unknown value then reaches the framer's flops, which matters because synthesis can merge the select of a first beat into the adders of the details, where it no longer blocks an unknown old value.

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
     - packets cut short, to ``hfh_arb``
   * - ``replay_done_valid``, ``replay_done_channel``
     - out
     - logic, ``chan_t``
     - one-cycle pulse, a replay packet framed whole, to ``hfh_gap``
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

``tb_hfh_split`` writes packets of random message lengths under random templates (length field of 0 to 15 bytes, offsets up to 40, either byte order, fixed lengths) and interleaves the beats of five sources one beat at a time. Half of the random packets start at a random ``lead``, and about a third carry skipped messages ahead of the delivered ones or undelivered messages behind them. A model in the testbench frames each packet byte by byte from the rules above and decides, per beat, which messages and which report that beat releases. It checks every field of every message, token and report, and the channel of every replay end, in order. The origin of each packet is drawn at random, so about a third are replay packets.

Directed cases cover several message ends in one beat, length fields across a beat edge and deep in the message, messages past the window, aborts after two messages and on a first beat, a zero length, counts above and below the messages present, and tokens between packets of one source and on other sources. Every ``lead`` from 0 to 15 is run with 24-byte messages, with short messages whose length field crosses a beat edge, and with packets that fit in one beat, each with skipped and trailing messages. Aborts and malformed messages among the skipped ones are reported with nothing delivered. Replay packets framed whole, with skipped and trailing messages, with a count of zero and on either epoch, each give one replay end, 3 cycles after the last beat when nothing stalls. Replay packets cut in each way are reported with ``replay`` set and their epoch: the abort mark on a longer packet and on a single beat, a malformed message among the skipped and among the delivered ones, an end on a message boundary before the count, an end inside the first delivered message and inside a skipped one, and a single beat with ``bytes`` equal to ``lead``. Live packets whose only beat has ``bytes`` equal to ``lead``, with and without the abort mark, and live packets that end before their count are reported with ``delivered_any`` clear when nothing was delivered. Random phases add aborts and corrupted packets (count changed, a byte changed, bytes removed or appended) with ``msg_ready`` and ``abort_rpt_ready`` at 30% to 100% and the deferred source on credit. The unit is reset twice in mid-traffic, and a beat is offered in the first cycle after a reset. The test also checks the 3-cycle latency, that 24-byte messages are taken with no input stall from a ``lead`` of 0, 4 and 12, and that every deferred credit comes back.

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``make unit-hfh_split`` (seeds 1, 2, 3)
     - PASS, about 18,200 messages, 310 tokens, 520 reports (180 of them of replay packets) and 1,060 replay ends a seed
   * - the same testbench with ``HFH_REDUCED`` (seeds 1, 2, 3)
     - PASS
   * - seeds 4 to 12
     - PASS
   * - ``make test-top``
     - not run since the replay reports and ends were added

Verilator ``-Wall`` and slang are clean on both builds, and Yosys elaborates the unit with no latch, loop or multiple driver.

``make timing-hfh_split`` synthesizes the unit alone at full size and times it at the slow corner. Each row below is one landed change, measured on its own commit.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells outside macros
     - Macros
     - Worst setup slack at 600 MHz
     - Framing cycles
   * - Windows and contexts in flops
     - 61,041
     - 0
     - -69.4 ps, input queue through the length scan
     - 4
   * - Windows and packet fields in register files
     - 46,808
     - 17 ``fakeregfile_32x46``
     - +92.1 ps, framer step
     - 4
   * - Raw beats in five slot register files, one shared extraction
     - 47,256
     - 20
     - +81.7 ps, input queue to the packet field write
     - 4
   * - One message register in place of the 4-entry output queue
     - 35,690
     - 20
     - +109.9 ps, input queue to the packet field write
     - 4
   * - One scan register, packet fields written on arrival
     - 30,611
     - 19
     - +237.3 ps, scan register to the context of the framer
     - 4
   * - Extraction beside the framer step
     - 29,855
     - 19
     - +91.7 ps, scan register to the read address of the beat slots
     - 3
   * - Replay reports and ends, reports sent from a head and a spare register
     - 29,834
     - 19
     - +130.7 ps, scan register to the read address of the beat slots
     - 3
   * - ``mrg_beat_ready`` from a flop
     - 29,612
     - 19
     - +92.3 ps, scan register to the read address of the beat slots
     - 3
   * - Kept details reset, scan and context registers loaded only with a beat
     - 26,658
     - 22
     - +271.7 ps, context of the framer to the read address of the beat slots
     - 3

The macros are all ``fakeregfile_32x46``: three for each of the five beat slots and four for the packet fields. A two-entry output queue with the taken message counted as free was also built on the way, but it was not timed on its own.

We measured where the cells go with a generic hierarchical synthesis. The length scan (16 lanes, each with its own length add and compares) and the framer (five contexts in flops, their 5:1 read and two 16:1 lane picks) are about 30% each, and the extraction about 20% (the slot select, the last-write copy, the 80-byte shift and the cut). The unit is still about two and a half times its line of 12,000 cells, and the scan and the contexts are where the rest would have to come from. The contexts cannot move to a register file as they are, because its read would land on the framer loop, which closes in one cycle.

For the specification
=====================

* The merged-stream properties listed above, including that the header is removed before ``hfh_split``.
* The definition of ``deferred_credit`` and the initial count of 2.
* A message whose length field crosses a beat edge costs two extra cycles, and a beat that ends several messages takes a cycle for each.
* ``malformed`` in the report means a fault found before the abort mark.
* A replay packet gives either a report with ``replay`` set or a ``replay_done_valid`` pulse, never both, and every report carries the packet's ``epoch``.
