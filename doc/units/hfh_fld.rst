=======
hfh_fld
=======

The decoder takes one framed message a cycle from ``hfh_split``, looks its type code up in the type table, extracts the fields its template names and scales both prices to the block's 36-bit price. Tokens pass through in order with the messages. Every message leaves as one ``dec_t``, so a skipped message is still seen by the book and counts as applied.

The unit is a stalling pipeline of five registers. A message taken in cycle 0 is offered to ``hfh_sym`` in cycle 5, and a new message can be taken every cycle. There is no skid buffer, so ``msg_ready`` follows ``dec_ready`` through the stage enables in the same cycle.

Pipeline
========

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Work
   * - 0
     - template and channel configuration selected, window bytes past ``window_bytes`` zeroed, type byte picked and its type-table row read, eight bytes gathered from the offset of each field
   * - 1
     - action taken from the row, fields assembled in the template's byte order, sizes saturated, prices checked against 36 bits, fields routed by action
   * - 2
     - both prices times 10 when ``price_scale[0]`` is set
   * - 3
     - both prices times 100 when ``price_scale[1]`` is set
   * - 4
     - both prices times 10,000 when ``price_scale[2]`` is set, overflow turns the message into ``ACT_IGNORE``
   * - 5
     - ``dec_valid``

The byte gather shifts the window by 32, 16, 8, 4, 2 and 1 bytes in that order, so each step carries only the bytes the later steps still need. A generic Yosys synthesis, before technology mapping, gives about 19,000 cells outside the type-table macro, 2,000 of them flops, and a plain variable shift of the 512-bit window would nearly double that.

Each scaling stage is a sum of shifted copies of the price (two terms for 10, three for 100, five for 10,000). Only the low 36 bits are summed. Overflow is found by comparing the stage input with the largest value that still fits, for example 6,871,947 before the times-10,000 stage, so no stage is wider than the price.

Field rules
===========

The specification gives the rules for templates and fields. The unit settles these details:

* A field byte at or past ``window_bytes``, or past byte 63, reads as zero. A field width above 8 is taken as 8.
* The type code is the byte at ``msg_type.offset``. An absent ``msg_type`` field gives code 0.
* A locate key follows the template's byte order. A ticker key is always read with its first byte most significant, so an 8-byte ticker has its first byte in bits 63:56.
* ``side`` is ``SIDE_BID`` when the side byte equals ``side_bid_code``, and ``halted`` is set when any byte of the halt field is nonzero. Both are decoded for every message.
* A two-sided quote fills both sides. A one-sided quote reads the ``bid_price`` and ``bid_size`` fields and places them on the side named by ``side``. Every other action, and the unused side of a one-sided quote, carries price 0 and size 0.
* Only the prices the action uses are checked for overflow, so a side clear or a halt is never skipped for a price field it does not have.
* A skipped message (type-table ``ACT_IGNORE`` or price overflow) leaves as ``ACT_IGNORE`` with all prices and sizes zero.
* A token keeps ``token_kind``, channel, origin, epoch, sequence and stamp. Every other field is zero and its action is ``ACT_IGNORE``.

``stat_inc`` pulses ``STAT_CHAN_SKIPPED`` of the message's channel in the cycle after a skipped message leaves. Tokens are not counted.

Type table
==========

The table holds 8 templates × 256 codes × 3 bits, which is over the flop limit and sits in one ``fakeram7_256x32`` through ``hfh_ram_sp``. A row holds the eight codes that share ``{template, code[7:3]}``, and ``code[2:0]`` picks the 3-bit slot. The read is issued in the cycle the message is taken, with the type byte straight from the input, so the action is ready when the fields are assembled.

After reset the unit writes every row to ``ACT_IGNORE``, which takes 256 cycles. ``msg_ready`` and ``host_req_ready`` stay low until then.

Host access
===========

``HOST_TYPE_WRITE`` and ``HOST_TYPE_READ`` use ``addr[7:0]`` as the code and ``addr[10:8]`` as the template, with ``data[2:0]`` as the action. Any other operation, an address bit above 10, or an action above ``ACT_HALT`` is answered with ``HOST_ERROR`` and changes nothing.

The macro has no write mask, so a write reads the row, replaces one slot and writes the row back. Both accesses use cycles in which no message is taken. A host access that has waited 8 cycles takes the port and holds ``msg_ready`` low for that cycle, so a command finishes in a bounded time even at full message rate. The longest write in the test took 21 cycles from acceptance to answer.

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
     - framed messages and tokens from ``hfh_split``
   * - ``dec_valid``, ``dec_ready``, ``dec``
     - out
     - ``dec_t``
     - decoded messages and tokens to ``hfh_sym``
   * - ``templates``
     - in
     - ``template_t [8]``
     - templates from ``hfh_csr``, read in the cycle a message is taken
   * - ``chan_cfg``
     - in
     - ``chan_cfg_t [64]``
     - ``venue`` and ``key_kind`` of each channel, read in the cycle a message is taken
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

Verification
============

``tb_hfh_fld`` builds eight random templates, one per price scale, with fields in either byte order, absent or wider than 8 bytes, and one template in eight scatters its fields past the window. Messages carry prices just below, at and just above the largest wire value that fits after scaling, sizes around 2**24, short windows and tokens. A model in the testbench decodes each message from the rules above with 128-bit arithmetic and checks every output field, and the skipped-counter pulse one cycle after each output.

The host loads and reads the table while traffic runs. Commands are aimed at the 16 codes the messages use most, so lookups meet writes of the same entry, and the model accepts either action only for a message taken while the write is in progress. The test runs at full rate, at 55% and 30% ready, with and without host traffic, and resets the unit three times in mid-traffic. After each reset it offers a message in every cycle and checks that none is taken before the table walk ends. It also checks that every scale saw in-range prices and overflows, that every action and both byte orders were seen, and that the shortest latency is 5 cycles.

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``make unit-hfh_fld`` (seeds 1, 2, 3)
     - PASS, about 31,700 messages and 3,200 table writes a seed
   * - the same testbench with ``HFH_REDUCED`` (seeds 1, 2, 3)
     - PASS
