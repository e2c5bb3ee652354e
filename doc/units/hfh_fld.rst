=======
hfh_fld
=======

The decoder takes framed messages from ``hfh_split``, looks each type code up in the type table, extracts the fields its template names and scales the prices to the block's 36-bit price. Every message and token leaves twice, in order: first its key on the lookup port, so that ``hfh_sym`` can start the instrument lookup, and later its prices and flags as one ``dec_t``. A skipped message still leaves on both ports, so the book sees it and counts it as applied.

Type filtering runs at one message a cycle. A message bound for the book (any action but ``ACT_IGNORE``) takes two cycles, because its bid and ask slots share one price normalizer. The book takes one update every two cycles, so this costs no throughput. Tokens and ignored messages take one cycle.

Pipeline
========

The unit is a stalling pipeline. Every field is gathered from the input window in two steps. The first runs in the cycle the message is taken and leaves a run of the window a few bytes wider than the field's value, so no stage holds the window. Stage A holds these runs while the action arrives from the type table, and finishes the gather for the slot it sends on. A message taken while stage A is busy waits in a two-entry skid queue in front of it, and its type-table row is caught there when it arrives. ``msg_ready`` is therefore driven from flops, and the messages behind a book-bound one are taken in the cycles they are offered. While the queue is full, ``msg_ready`` is low. Under a backlog, stage A runs at the book's rate of one book-bound message every two cycles, so any cycle in which it is empty costs a book slot. The second entry lets ``hfh_split`` frame ahead through the stretches in which its interleaved sources complete no message. Stage C carries one slot a cycle, where a book-bound message fills two slots (bid, then ask with the side or halt flag) and any other message one.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - 0
     - template fields selected, type byte gathered and the type-table row read, every other field gathered to its run, runs registered in A
   * - 1
     - A: action taken from the row, key finished into the lookup register, first slot (bid price and bid size) finished and multiplied by 10,000 in carry-save form into C
   * - 2
     - A, book-bound only: second slot (ask price and ask size, with the side or halt flag) into C in the same way. C: the first slot's times 100 and times 10, its add, into the holding register
   * - 2 or 3
     - C: the last slot's times 100, times 10 and add, the output assembled with the held slot and registered
   * - 3 or 4
     - ``dec_valid``, 3 cycles after the message was taken for a token or an ignored message and 4 for a book-bound one

The key reaches ``lookup_valid`` 2 cycles after the message was taken. ``hfh_sym`` reads its tables in the cycle it takes the key, so its result is ready in cycle 4 with the prices of a book-bound message, and ``upd_valid`` follows 5 cycles after this unit took the message, for every kind of message.

The scaling multiplies by 10,000, 100 and 10 as ``price_scale[2]``, ``[1]`` and ``[0]`` select, in that order, on a price kept as a sum and a carry vector. Each step adds shifted copies of both vectors (five terms for 10,000, taken from the single price, then six for 100 and four for 10) through a tree of 3:2 carry-save adders. Times 10,000 runs in stage A, and times 100 and 10 run in stage C ahead of the one 36-bit add. Only the low 36 bits are summed. Overflow is found by comparing the wire price with the largest value that still fits after the whole scaling, for example 6,871 at scale 7, so nothing is wider than the price.

Field gathers
=============

Each numeric field (the key, the two prices and the two sizes) has its own gather, ``hfh_fld_locate``, which selects its field of the message's template by itself. Its start is formed for all eight templates ahead of that select, so that the adder of a big-endian start is not on the path from ``template_id``. A little-endian field starts at its offset. A big-endian field is read back from its last byte, so it starts at ``offset + bytes - n`` for a value of ``n`` bytes.

* In cycle 0 the window is rotated by the start in steps of 32, 16, 8 and 4 bytes, the largest first, and the run keeps ``n + 3`` bytes. The low two bits of the start and a mask of the value bytes that lie in the field and in the window are registered beside it.
* In stage A, ``hfh_fld_assemble`` shifts the run by the low two bits, puts the bytes in order and applies the mask. Stage A has one such step for the key and one each for the price and size of the slot it sends, shared by bid and ask.

A price keeps 5 bytes and a size 3. Only the nonzero flag of each window byte is gathered for the bytes above them, 8 flags from the field's offset, so a price overflow or a saturated size needs no gather of those bytes. The type and side bytes are gathered whole in cycle 0, and the halt field only as nonzero flags.

Field rules
===========

The specification gives the rules for templates and fields. The unit settles these details:

* A field byte at or past ``window_bytes``, or past byte 63, reads as zero. A field width above 8 is taken as 8.
* The type code is the byte at ``msg_type.offset``. An absent ``msg_type`` field gives code 0.
* A locate key follows the template's byte order. A ticker key is always read with its first byte most significant, so an 8-byte ticker has its first byte in bits 63:56.
* ``side`` is ``SIDE_BID`` when the side byte equals ``side_bid_code``. It is decoded for a one-sided quote and a side clear, and is ``SIDE_BID`` for every other action.
* ``halted`` is set when any byte of the halt field is nonzero. It is decoded for a halt message only, and is 0 for every other action.
* A two-sided quote fills both sides. A one-sided quote reads the ``bid_price`` and ``bid_size`` fields and places them on the side named by ``side``. Every other action, and the unused side of a one-sided quote, carries price 0 and size 0.
* Only the prices the action uses are checked for overflow, so a side clear or a halt is never skipped for a price field it does not have.
* A skipped message (type-table ``ACT_IGNORE`` or price overflow) leaves as ``ACT_IGNORE`` with all prices and sizes zero.
* A token keeps ``token_kind``, channel, origin, epoch, sequence and stamp. Every other field is zero and its action is ``ACT_IGNORE``.

The lookup port carries the key, its kind and the venue for every message, with ``lookup`` set when the type table gave an action other than ``ACT_IGNORE``. A token sends key 0 with ``lookup`` clear. A message later skipped for a price overflow has already sent its key with ``lookup`` set. ``hfh_sym`` then reads the instrument but leaves the update as ``ACT_IGNORE``, because the prices say so.

``stat_inc`` pulses ``STAT_CHAN_SKIPPED`` of the message's channel in the cycle after a skipped message leaves on ``dec``. Tokens are not counted.

Type table
==========

The table holds 8 templates × 256 codes × 3 bits, which is over the flop limit and sits in one ``fakeram7_256x32`` through ``hfh_ram_sp``. A row holds the eight codes that share ``{template, code[7:3]}``, and ``code[2:0]`` picks the 3-bit slot. The read is issued in the cycle the message is taken, with the type byte straight from the input, so the action is ready in stage A.

After reset the unit writes every row to ``ACT_IGNORE``, which takes 256 cycles. ``msg_ready`` and ``host_req_ready`` stay low until then.

Host access
===========

``HOST_TYPE_WRITE`` and ``HOST_TYPE_READ`` use ``addr[7:0]`` as the code and ``addr[10:8]`` as the template, with ``data[2:0]`` as the action. Any other operation, an address bit above 10, or an action above ``ACT_HALT`` is answered with ``HOST_ERROR`` and changes nothing.

The macro has no write mask, so a write reads the row, replaces one slot and writes the row back. Both accesses use cycles in which no message is taken. A host access that has waited 8 cycles takes the port and holds ``msg_ready`` low for that cycle, so a command finishes in a bounded time even at full message rate.

A message taken before the command is accepted sees the old action, because its row is read in the cycle it is taken. A message taken in or after the cycle of ``host_rsp_valid`` sees the new action. A message taken in between sees either.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 30 8 20 42

   * - Port
     - Dir
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - logic
     - core clock, active-low asynchronous reset
   * - ``msg_valid``, ``msg_ready``, ``msg``
     - in
     - ``msg_t``
     - framed messages and tokens from ``hfh_split``, with the venue and key kind of their packet
   * - ``lookup_valid``, ``lookup_ready``, ``lookup``
     - out
     - ``lookup_t``
     - key, key kind and venue of every message and token to ``hfh_sym``, ahead of its prices
   * - ``dec_valid``, ``dec_ready``, ``dec``
     - out
     - ``dec_t``
     - decoded messages and tokens to ``hfh_sym``
   * - ``templates``
     - in
     - ``template_t [8]``
     - templates from ``hfh_csr``, read in the cycle a message is taken
   * - ``host_req_valid``, ``host_req_ready``, ``host_req``
     - in
     - ``host_req_t``
     - type-table command from ``hfh_csr``, one at a time
   * - ``host_rsp_valid``, ``host_rsp``
     - out
     - ``host_rsp_t``
     - one-cycle answer, with the action in ``data[2:0]`` for a read
   * - ``stat_inc``
     - out
     - ``stat_inc_t``
     - ``STAT_CHAN_SKIPPED`` of the skipped message's channel

A key waiting on the lookup port holds the next message in stage A, and a message can reach ``dec_valid`` before ``hfh_sym`` has taken its key. ``hfh_sym`` must therefore take keys without waiting for prices.

Area and timing
===============

.. list-table::
   :header-rows: 1

   * - ``make timing-hfh_fld``, full build
     - Cells outside the macro
     - Worst setup slack at 600 MHz
   * - seven gathers and two normalizers, every message in one cycle
     - 25,172
     - +400.0 ps
   * - shared gathers and normalizer, no skid register
     - 16,992
     - +446.3 ps
   * - shared gathers and normalizer, with the skid register
     - 21,354
     - +321.5 ps
   * - every field gathered on the input, one carry-save cycle and one add
     - 23,002
     - +114.6 ps
   * - the same, ``msg_ready`` loaded into a register
     - 23,626
     - +28.9 ps
   * - this tree, stage A and the skid register with their actions reset
     - 24,565
     - +265.7 ps
   * - the same with the present unit SDC
     - 24,565
     - -67.7 ps
   * - two-entry skid queue, present unit SDC
     - 26,192
     - -112.7 ps

The flow's own synthesis of this unit alone with ``syn/unit.sdc``, before placement at the slow corner, gives these figures.

.. list-table::
   :header-rows: 1

   * - Layout
     - Build
     - Cells outside the macro
     - Worst setup slack at 600 MHz
   * - every field gathered whole on the input
     - full
     - 23,196
     - -453.9 ps
   * - gathers in two steps, template select per gather
     - full
     - 25,684
     - +356.2 ps

The budget in the architecture's area plan is 10,000 cells, which this unit still misses, by more than before. The old worst path ran from ``template_id`` through the template select, the start of a field, a whole byte gather and the byte-order shift into stage A. Both the select and the gather drive hundreds of loads, and before placement each of them cost about 500 ps of buffering, so together they did not fit in the cycle with 20% of it given to the input. Splitting the gather across the input register costs the wider runs in stage A and in the skid register, and the starts formed for every template add five sets of eight small adders. With the earlier unit SDC the worst path ran in stage C, from the held sum through times 100, times 10 and the add into the output register. The present unit SDC lets an input arrive 40% into the period, and the worst path then runs from the type byte of the input window to the address of the type table, which misses the clock. No path runs from an input to an output.

Verification
============

``tb_hfh_fld`` builds eight random templates, one per price scale, with fields in either byte order, absent or wider than 8 bytes, and one template in eight scatters its fields past the window. Messages carry prices just below, at and just above the largest wire value that fits after scaling, sizes around 2**24, short windows and tokens. A model in the testbench decodes each message from the rules above with 128-bit arithmetic and checks every output field, every key on the lookup port, and the skipped-counter pulse one cycle after each output.

The host loads and reads the table while traffic runs. Commands are aimed at the 16 codes the messages use most, so lookups meet writes of the same entry, and the model accepts either action only for a message taken while the write is in progress. The test runs at full rate, at 55% and 30% ready on ``dec`` and down to 40% on the lookup port, with and without host traffic, and resets the unit three times in mid-traffic. After each reset it offers a message in every cycle and checks that none is taken before the table walk ends. It checks that 300 ignored messages offered back to back are all taken without a refused cycle, that every scale saw in-range prices and overflows, that every action and both byte orders were seen, and that the shortest latency is 3 cycles for ignored messages and 4 for book-bound ones.

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``make unit-hfh_fld`` (seeds 1, 2, 3)
     - PASS, about 31,600 messages and 4,300 table writes a seed, longest table write 15 cycles
   * - the same testbench with ``HFH_REDUCED`` (seeds 1, 2, 3)
     - PASS
