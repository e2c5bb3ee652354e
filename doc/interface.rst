=================================
Huasco-FH interface specification
=================================

Huasco-FH takes four 25GbE receive ports of sequenced multicast market data and produces a stream of consolidated top-of-book records. Each of its 64 channels arrives on an A and a B line. We drop duplicate packets before decoding, decode the survivors with host-loaded layout templates, and keep one entry per instrument per venue. A gap marks stale only the sides its channel could have touched, and replay or a full-side refresh makes them live again. Gap events and retransmission requests leave on a second stream.

Everything here is visible at the ports and registers of ``hfh_top``. The testbench and the reference model are written from this document, and where the RTL disagrees with it, this document decides which one is fixed.

Builds
======

Sizes are fields of the configuration struct ``hfh_pkg::hfh_cfg_t``. The full build is the product. The reduced build exists for layout (``+define+HFH_REDUCED``).

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full
     - Reduced
   * - Receive ports
     - 4
     - 4
   * - Channels (each with an A and a B line)
     - 64
     - 16
   * - Venues
     - 8
     - 4
   * - Instruments
     - 8,192
     - 1,024
   * - Templates
     - 8
     - 8
   * - Sequence width
     - 64 bits
     - 64 bits
   * - Ahead-of-sequence buffer
     - 16 KiB
     - 16 KiB
   * - Match-table keys
     - 128
     - 32
   * - Ticker slots
     - 10,240
     - 1,280

Field widths in ports, records, events and registers are those of the full build in both builds. In the reduced build the upper channel, venue and instrument codes do not exist. Table commands that name them answer ``HOST_ERROR``, and their registers, counters and record bits read zero.

Clocks and resets
=================

.. list-table::
   :header-rows: 1

   * - Clock
     - Frequency
     - Reset
     - Logic
   * - ``clk``
     - 600 MHz
     - ``rst_n``
     - everything except the write side of the receive FIFOs
   * - ``rx_clk[p]``, p = 0 to 3
     - 390.625 MHz
     - ``rx_rst_n[p]``
     - write side of port p's receive FIFO and its frame-start counter

Resets are active low and asynchronous. Each is released inside the block through a two-stage reset synchronizer, and each receive reset and the core reset are also carried into the other domain of that port.

A receive clock may stop between frames after the power-up reset. Its port then takes no frames, and the other ports and the core are not affected. A clock that stops in mid-frame leaves that frame open until the port's receive reset is asserted. Until then the next packet of its channel waits behind it, and so does all later traffic of the port that packet arrives on.

Initialization
--------------

After the core reset is released, the block initializes its state. A venue entry resets to price and size 0 on both sides, both sides stale with tag 0 and replayed 0, halted 0 and channel 0. A consolidated entry resets to all zeros, ``stale_venues`` included. The match, type, map and ticker tables are emptied, and every counter is zeroed. ``REG_STATUS.INIT_DONE`` then rises and ``IRQ_STATUS`` bit ``IRQ_INIT_DONE`` is set. Initialization takes at most 70,000 core cycles in the full build and 5,000 in the reduced build. The instrument map sets this bound, because it holds one entry per venue and locate.

Reset of one domain
-------------------

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect
   * - ``rx_rst_n[p]`` alone
     - Port p stops accepting beats and both sides of its receive FIFO are flushed. If the core side had a frame open, it closes it with an abort mark, which is handled as described under `Provisional packets`_ and `Late aborts`_ and counted in ``STAT_PORT_RESET_ABORT``. Channel state, tables, templates, counters and the other ports are unaffected. After release, the first beat the port accepts starts a frame, because the MAC shares the receive reset.
   * - ``rst_n`` (core)
     - Every register, table, template, counter, channel state, gap record and book entry returns to its reset value and initialization runs again. Every receive port stops accepting, flushes its FIFO, and when it resumes it drops the rest of any frame that was in progress at its MAC through that frame's ``tlast`` and counts that frame in ``STAT_INIT_DROP``. Records and events not yet transferred are lost, and AXI4-Lite transactions in flight receive no response.

No port accepts a transfer while the logic behind it is in reset or initializing. In detail:

* ``rx_tready[p]`` is low while either reset of port p is asserted, and until both are released and the flush is complete. It also stays low until ``INIT_DONE`` and while ``REG_CTRL.ACCEPT`` is clear. It rises within 20 cycles of the slower of the two clocks after the last of these conditions ends, and from then on it stays high, because a MAC cannot be stalled. A MAC that cannot hold its frames while ``rx_tready`` is low drops them itself.
* ``replay_tready`` is low from reset until ``INIT_DONE``.
* ``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low during reset and rise at the third clock edge after ``rst_n`` rises. The core reset leaves its two-stage synchronizer at the second edge, and the readies are registered behind it. A transfer offered as ``rst_n`` rises is therefore taken at the fourth edge, and from then on every register can be read and written. Channel and template registers answer once their reset walk, one cycle per channel of the build, has finished. A table command issued before ``INIT_DONE`` stays busy until the table it names has been initialized.
* ``rec_tvalid``, ``evt_tvalid`` and ``irq`` are low during reset and in the first cycle after it.

A transfer offered in the first cycle after a reset therefore waits on its ready signal, as the AXI handshake requires, and completes once ready rises. A test offers a transfer in that cycle on every port and checks that it is neither lost nor taken early.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 12 52

   * - Port
     - Dir
     - Width
     - Clock
     - Description
   * - ``clk``
     - in
     - 1
     -
     - core clock
   * - ``rst_n``
     - in
     - 1
     - async
     - core reset
   * - ``rx_clk[4]``
     - in
     - 1
     -
     - receive clock per port
   * - ``rx_rst_n[4]``
     - in
     - 1
     - async
     - receive reset per port
   * - ``rx_tdata[4]``
     - in
     - 64
     - ``rx_clk[p]``
     - frame bytes, byte 0 in bits 7:0
   * - ``rx_tkeep[4]``
     - in
     - 8
     - ``rx_clk[p]``
     - valid bytes
   * - ``rx_tlast[4]``
     - in
     - 1
     - ``rx_clk[p]``
     - last beat of a frame
   * - ``rx_tuser[4]``
     - in
     - 1
     - ``rx_clk[p]``
     - FCS error, read with ``tlast`` only
   * - ``rx_tvalid[4]``
     - in
     - 1
     - ``rx_clk[p]``
     -
   * - ``rx_tready[4]``
     - out
     - 1
     - ``rx_clk[p]``
     -
   * - ``ptp_time``
     - in
     - 64
     - ``clk``
     - nanoseconds from the PTP clock
   * - ``replay_tdata``
     - in
     - 64
     - ``clk``
     - UDP payload of a retransmitted packet, byte 0 in bits 7:0
   * - ``replay_tkeep``
     - in
     - 8
     - ``clk``
     - valid bytes
   * - ``replay_tlast``
     - in
     - 1
     - ``clk``
     - last beat of a packet
   * - ``replay_tdest``
     - in
     - 6
     - ``clk``
     - channel, constant over a packet
   * - ``replay_tvalid``
     - in
     - 1
     - ``clk``
     -
   * - ``replay_tready``
     - out
     - 1
     - ``clk``
     -
   * - ``s_axil_awaddr``
     - in
     - 20
     - ``clk``
     - byte address
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1
     - ``clk``
     -
   * - ``s_axil_wdata``
     - in
     - 32
     - ``clk``
     -
   * - ``s_axil_wstrb``
     - in
     - 4
     - ``clk``
     - byte strobes
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1
     - ``clk``
     -
   * - ``s_axil_bresp``
     - out
     - 2
     - ``clk``
     - OKAY or SLVERR
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1
     - ``clk``
     -
   * - ``s_axil_araddr``
     - in
     - 20
     - ``clk``
     - byte address
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1
     - ``clk``
     -
   * - ``s_axil_rdata``
     - out
     - 32
     - ``clk``
     -
   * - ``s_axil_rresp``
     - out
     - 2
     - ``clk``
     - OKAY or SLVERR
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1
     - ``clk``
     -
   * - ``rec_tdata``
     - out
     - 320
     - ``clk``
     - one record per beat (`Record format`_)
   * - ``rec_tvalid``, ``rec_tready``
     - out, in
     - 1
     - ``clk``
     -
   * - ``evt_tdata``
     - out
     - 320
     - ``clk``
     - one event per beat (`Event format`_)
   * - ``evt_tvalid``, ``evt_tready``
     - out, in
     - 1
     - ``clk``
     -
   * - ``irq``
     - out
     - 1
     - ``clk``
     - level, active high

The receive signals are unpacked arrays indexed by port (``logic [63:0] rx_tdata [4]``). The record and event streams carry no ``tlast`` or ``tkeep``, because every beat is one whole record or event, and the second beat of a session change has a kind of its own. AXI4-Lite protection signals are not present.

Receive ports
-------------

The MAC strips preamble and FCS and marks an FCS error with ``tuser`` on the last beat. ``tkeep`` is all ones on every beat but the last, where it is contiguous from bit 0 and nonzero. Other patterns are not supported. A frame starts at the first beat after ``tlast`` or after the port's reset.

Each frame is stamped with ``ptp_time`` as sampled in a core cycle between 1 and 6 core cycles after the receive clock edge that wrote its first beat. The delay is fixed by the synchronizers and does not depend on backpressure. Every message of a frame carries the stamp of that frame, and stamps of one port never decrease.

The core side of a receive FIFO may stall while a packet waits for its arbitration decision, or while a live packet waits for the other line's packet of its channel, which lasts at most one maximum frame (1,518 bytes, 292 core cycles at 25 Gb/s). Each receive FIFO holds 512 beats, one of them kept for a close entry, and up to 64 frames. That is room for the waiting frame and one more maximum frame at line rate (380 beats), with the crossing delays to spare, so such a wait loses no beat. If the FIFO is full when a beat arrives, the beat is lost, the frame is closed with an abort mark, its remaining beats are discarded and ``STAT_PORT_OVERFLOW`` counts it.

Replay port
-----------

Host software sends each retransmitted packet as its UDP payload (template header and messages) with the channel in ``tdest``. The block reads ``tdest`` on the first beat. ``tkeep`` follows the rule of the receive ports. A replay packet has no FCS. Its stamp is ``ptp_time`` in the cycle its first beat is accepted. Admission is described under `Replay`_.

Frame format
============

A frame is Ethernet II, at most one 802.1Q tag, IPv4 and UDP, followed by the UDP payload that the channel's template describes. ``hfh_hdr`` checks the headers before any payload leaves it. A frame that fails any check below is dropped whole and counted in ``STAT_PORT_HDR_DROP``.

* The EtherType is 0x0800, or 0x8100 followed by a tag and 0x0800.
* The IPv4 version is 4, IHL is at least 5 and the header checksum is correct. Options are skipped.
* The total length is at most 1,500 and at least IHL × 4 + 8.
* The fragment offset is zero and MF is clear.
* The protocol is 17 (UDP).
* The UDP length is at least 8 and at most the total length less IHL × 4.
* The frame holds the UDP header and at least the first byte of the UDP payload.

MAC addresses, TTL, DSCP, the IPv4 source address and the UDP checksum are not checked. The UDP payload is the UDP length less 8 bytes. Bytes after it (Ethernet padding) are ignored. A frame that ends before its UDP payload does is handled as a malformed packet (`Message framing`_). The bytes it carries are passed on without an abort mark, so the packet is malformed at the first message that ends past them. A packet that ends before its ``seq``, ``count`` or ``session`` field is counted in ``STAT_CHAN_MALFORMED`` and changes no channel state.

The IPv4 destination address and UDP destination port are looked up in the match table, which gives the channel and the line (A or B). A miss drops the frame (``STAT_PORT_MISS``). A frame for a disabled channel, or for a line the channel's arbitration mode does not use, is dropped and counted in ``STAT_PORT_DISABLED`` and ``STAT_CHAN_DISABLED``.

Templates
=========

A template describes the packet header and the messages of a venue's feed. Eight templates are loaded by the host. All numeric fields are unsigned and big-endian, or little-endian when the template's ``little_endian`` bit is set. A field is given by an offset and a width in bytes. Width 0 means the field is absent and reads as zero. Widths above 8 are not supported.

Packet header
-------------

The packet header is the first ``header_bytes`` bytes of the UDP payload. It contains the sequence number of the packet's first message (``seq``), the message count (``count``) and the session (``session``, at most 8 bytes). The offsets of these three fields are from UDP payload byte 0 and the fields must lie within the header. ``seq`` and ``count`` must be present. A template without a ``session`` field has a constant session of zero.

A packet covers the sequences ``[s, e)``, where ``s`` is ``seq`` and ``e`` is ``s + count``. A packet with ``count`` 0 is a heartbeat. It carries no messages and its ``seq`` is the next sequence the line will send. Sequences never wrap within a session. A channel whose sequence number goes backwards without a session change sees duplicates until it passes its old position again.

Message framing
---------------

Message 0 starts at byte ``header_bytes`` of the UDP payload and message ``i + 1`` starts where message ``i`` ends. The length of a message is the value of its ``msg_len`` field plus ``msg_len_adjust``, as a 16-bit sum, and ``msg_len.offset`` is counted from the start of the message. Fixed-length messages have no ``msg_len`` field and their length is ``msg_len_adjust``. Message ``i`` has sequence ``s + i``. Bytes after message ``count - 1`` are ignored.

A message is malformed when its length is zero, when its length does not cover its own ``msg_len`` field, or when it ends past the UDP payload. A packet whose header does not fit in its UDP payload is malformed at message 0. The first malformed message and every later one in the packet are not applied. The packet is then handled as an abort with ``k`` equal to the malformed message's sequence (`Late aborts`_), and ``STAT_CHAN_MALFORMED`` counts it.

Fields within a message
-----------------------

Message fields are read from the specification's 64-byte field window, the first 64 bytes of the message. Field bytes past the window or past the end of the message read as zero. Bytes of the message past the window are skipped but still count in its length.

.. list-table::
   :header-rows: 1

   * - Field
     - Use
   * - ``msg_type``
     - 1 byte. With the template number it selects an action in the type table.
   * - ``key``
     - The instrument key. A locate is 1 to 4 bytes and numeric. A ticker is 8 bytes and taken as a 64-bit value with the first byte in bits 63:56, whatever the byte order of the template.
   * - ``side``
     - 1 byte, for a one-sided quote and a side clear. The value ``side_bid_code`` means bid, any other value means ask.
   * - ``bid_price``, ``bid_size``
     - Two-sided quote bid. A one-sided quote also takes its price and size from these two fields.
   * - ``ask_price``, ``ask_size``
     - Two-sided quote ask.
   * - ``halt``
     - Halt status. Nonzero means halted, zero means resumed.

The channel's ``CHAN_CFG.KEY_KIND`` says whether the key is a locate or a ticker. The channel's ``CHAN_CFG.VENUE`` gives the venue.

Prices are normalized to the block's 36-bit price as ``price36 = wire × 10**price_scale``, with ``price_scale`` from 0 to 7. A message whose price does not fit in 36 bits is skipped but counts as applied (``STAT_CHAN_SKIPPED``). Only the prices that the action writes are checked for overflow. Sizes saturate at 2**24 − 1.

Type table
----------

The type table maps ``{template, msg_type}`` to an action. The reset value of every entry is ``ACT_IGNORE``.

.. list-table::
   :header-rows: 1

   * - Code
     - Action
     - Effect in the book
   * - 0
     - ``ACT_IGNORE``
     - none, the message is skipped and counts as applied (``STAT_CHAN_SKIPPED``)
   * - 1
     - ``ACT_QUOTE2``
     - two-sided quote, writes both sides
   * - 2
     - ``ACT_QUOTE1``
     - one-sided quote, writes the side named by ``side``
   * - 3
     - ``ACT_CLEAR``
     - side clear, writes price 0 and size 0 to the side named by ``side``
   * - 4
     - ``ACT_HALT``
     - halt status, writes both sides empty and sets ``halted`` to the halt value

Instrument map
--------------

A locate key maps through the direct map at ``{venue, locate}`` to an instrument. A locate at or above the instrument count, or an entry whose valid bit is clear, is unmapped. A ticker key maps through the ticker table, which is shared by every venue because a ticker names the same instrument wherever it trades. An unmapped key skips the message, which counts as applied (``STAT_CHAN_SKIPPED``).

Sequencing and arbitration
==========================

Channel state
-------------

In first-arrival mode both lines of a channel feed one sequence state and the first copy of each message wins. In A-only or B-only mode the other line is treated as disabled. Each channel keeps ``next`` (the first sequence not yet admitted), the highest end seen in the session (``high``), a current session with the line whose packet started it, a previous session with the highest end reported for it and whether it ever took hold, at most one hole and at most one buffered run above it. A hole is open while ``high`` is above ``next``, and its lower end is ``next``. A channel has no session after a core reset. Its first packet starts a session cut-through (`Sessions`_). Sequences of a session below the first one the block sees are outside its accounting.

Packet decision
---------------

``hfh_arb`` decides each live packet from its header fields and never walks its messages. The decision gives the packet's kept range as a number of messages to skip, a number to keep and the sequence of the first kept one, and ``hfh_split`` frames the whole packet and drops the messages outside that range. For a packet ``[s, e)`` of session ``S`` on an enabled line, the cases are:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - The channel has no session, ``count > 0``
     - First start, admitted whole and cut-through (`Sessions`_).
   * - ``S`` is the previous session, ``count > 0``, the packet is on the line that started the current session and ``s`` is at or below the previous session's reported end
     - The previous session resumes from its reported end (`Sessions`_), cut-through when it never took hold and as a provisional packet when it took hold.
   * - ``S`` is the previous session, in any other case
     - Duplicate, dropped (``STAT_CHAN_DUPLICATE``). If it carries no abort mark and ``e`` is beyond the end reported for the previous session, the sequences between are reported at its last beat (`Sessions`_).
   * - ``S`` is neither current nor previous, current session unconfirmed, ``count > 0``
     - First start that replaces the current session, cut-through (`Sessions`_).
   * - ``S`` current, session unconfirmed, ``e`` 2^31 or more sequences below the first packet's ``s``
     - First start again in the same session, cut-through (`Sessions`_).
   * - ``S`` is neither current nor previous, in any other case
     - Provisional session change (`Provisional packets`_).
   * - ``S`` current, ``e <= next``
     - Duplicate, dropped before decode (``STAT_CHAN_DUPLICATE``).
   * - ``S`` current, ``s <= next < e``
     - Admitted as ``[next, e)`` and ``next`` becomes ``e``, or trimmed at the buffered run (below). A head or tail trim is counted in ``STAT_CHAN_TRIMMED``. The packet is cut-through unless its channel has a deferred item outstanding (`Per-channel ordering`_).
   * - ``S`` current, ``s > next``
     - Provisional ahead packet (`Provisional packets`_).

While a hole waits, a packet that covers ``next`` fills it from the bottom and goes to decode ahead of the buffered run, trimmed at the run's start. If it reaches the run, the hole closes (``HOLE_FILLED``), ``next`` moves to the run's end and the run is released after the filling packet's last beat. A fill that stops short of the run leaves the rest of the hole open with its original expiry. A packet that copies buffered data is a duplicate.

``STAT_CHAN_PACKETS`` counts every packet that is admitted or stored. Heartbeats (``count = 0``) are counted in neither ``STAT_CHAN_PACKETS`` nor ``STAT_CHAN_DUPLICATE``. A packet that ends before its header fields without an abort mark is dropped and counted in ``STAT_CHAN_MALFORMED``. A frame whose abort mark comes before its header fields have arrived is dropped without a decision, and only the port counter of the abort records it.

Provisional packets
-------------------

A packet that would open a hole (``s > next``) or change the session is provisional. It is stored whole in the ahead buffer and takes effect only when its last beat arrives without an abort mark. It is then decided again against the channel's state in that cycle. A heartbeat that would reveal a hole is handled the same way but stores nothing. A provisional packet that aborts is discarded with no change to ``next``, sessions or holes, and only its port's abort counter records it. A bit error in a sequence or session field, which the IPv4 checksum does not cover, therefore never opens a false hole or resets a running channel.

When a provisional ahead packet takes effect:

* With no hole open, it opens the hole ``[next, s)`` (``HOLE_OPEN``), it becomes the channel's buffered run, and ``high`` becomes ``e``.
* With a hole open and no run (the hole came from a late abort or a full buffer), it becomes the run.
* A packet that extends the run (``run_lo <= s <= run_hi < e``) is appended to it, trimmed at the run's end.
* A packet that starts inside the hole above ``next``, or beyond a second break past the run, is dropped and only raises ``high``.
* A packet that ``next`` has reached by the time it ends, because the other line filled the hole meanwhile, is a fill. It is released in sequence from ``next`` on exactly as a packet that covers ``next`` at its header is admitted, trimmed at the run and releasing the run after it when it reaches it.
* A packet whose session is the previous one when it ends resumes that session if the conditions of a resume hold in that cycle, and is otherwise a previous-session packet, whose sequences beyond the reported end are reported as for any such packet (`Sessions`_).
* A packet 2^31 or more sequences beyond ``next`` declares ``[next, s)`` at once (``HOLE_DECLARED``, ``TOKEN_GAP``), because no buffer could hold what would fill it, and is then released in sequence.

Whenever a hole fills or is declared and ``high`` is still above the new ``next``, the range seen but not buffered opens at once as the next hole with a fresh window (``HOLE_OPEN``), so the other line or replay can still supply it.

Wait window
-----------

Each channel has a wait window ``W`` in core cycles (``CHAN_WINDOW.WAIT_WINDOW``). A hole opened by a decision that takes effect in core cycle ``t0`` is declared no earlier than cycle ``t0 + W``, unless a fill decision took effect in a cycle before ``t0 + W``. The wait timers are scanned one channel a cycle, so their resolution is ``N`` cycles, where ``N`` is the number of channels (64, or 16 in the reduced build). With the event sink ready and no other declaration ahead, a window of 4 or more is declared by cycle ``t0 + W + N`` and a shorter one in cycle ``t0 + W``. A fill whose decision takes effect in cycle ``t0 + W - 1`` fills silently. A fill decided in cycle ``t0 + W`` or later declares the hole itself first and is then decided against the new ``next``, usually as a duplicate. A window of 0 declares the hole in the cycle it opens.

The declared range is ``[next, b)``, where ``b`` is the run's first sequence, or ``high`` if nothing is buffered. ``next`` becomes ``b`` and moves on over the run, which is then released in order after the gap token. ``STAT_CHAN_GAPS`` counts each declared range.

A channel whose run reaches its cap declares its hole at once instead of waiting (``STAT_CHAN_CAP``, and the event carries ``AT_CAP``). Declaration also waits for a free slot in the event FIFO, so with the event sink held off a hole can be declared later than ``t0 + W`` but never earlier.

A hole is declared only by its own expiry. Every hole is named by its ``t0``, and the expiry of a hole that has since filled, been declared or been reopened by a late abort declares nothing. A hole that opens in the cycle an older one resolves, or in the cycles after, therefore always waits its own full window. The outcome of a fill depends only on the cycle of its decision against ``t0 + W`` of the hole it meets.

The decision cycles are inside ``hfh_arb``. The arb testbench checks the exact expiry. At the top level a test moves a fill across the expiry one cycle at a time and checks that the outcome changes exactly once, from a silent fill to a declared gap.

Per-channel ordering
--------------------

A channel's items enter decode in the order they were decided: live packets, buffer releases, stored packets and gap tokens. Each item takes the channel's next ticket when it is decided, and the merge serves each channel's tickets in order, so an item starts only when the one before it has sent its last beat. Live messages of a channel therefore reach the book in increasing sequence order, with the token of a hole between the last message before it and the first message after it.

A packet decided while its channel has any deferred item outstanding (a token, a release or a stored packet) is stored in the ahead buffer behind it instead of waiting, with its kept range fixed at its header. The buffer's reader follows such a packet while it is still being written, so a channel at line rate is cut-through again as soon as the reader has caught up at a packet end. A live packet therefore waits in its port's receive FIFO only for the other line's live packet of the same channel, at most one frame.

Replayed packets keep their order within a channel and have no order against live packets.

Ahead buffer
------------

The ahead buffer is 16 KiB in 64 pages of 256 bytes. A stored packet starts on a page of its own and owns whole pages, so a provisional packet that aborts, or that is dropped when it takes effect, gives its pages back at once. It takes its bytes from the first 16-byte beat that holds a message byte, rounded up to whole 32-byte rows.

Pages are ahead pages while they hold a run above an open hole, and in-sequence pages otherwise. Eight pages are reserved for in-sequence data, so an ahead store takes a page only while more than eight are free. A provisional packet that cannot get its pages, or a packet decided behind a deferred item that finds no free page at its header, is dropped and its range becomes a hole (``STAT_CHAN_BUFFER_FULL``); a provisional one of the current session whose ``e`` ``next`` has reached by its last beat is a duplicate instead (``STAT_CHAN_DUPLICATE``). A packet stored behind a deferred item that runs out of pages ends at its last stored beat with an abort mark, and the late-abort rules handle the rest.

Each channel has a cap on its run's pages (``CHAN_WINDOW.AHEAD_CAP``). The cap is checked each time the run grows, so a cap of 0 declares the hole at the first ahead store. A cap above 56 acts as 56, the pages left by the reserve.

The relation of the wait window to the buffer follows from the line rate. One channel at 25 Gb/s delivers at most 5.21 bytes a core cycle. Page rounding wastes at most 255 bytes per packet, so with packets of at least 1,000 bytes the stored bytes are at most 1.26 times the bytes on the wire. The whole buffer is then about 4.1 µs, or 2,490 core cycles, of one channel's data. A channel at line rate reaches its cap before its window expires unless::

    W <= 256 × AHEAD_CAP / (1.26 × 5.21)

With the full share of 56 pages this is 2,180 core cycles (3.6 µs). A channel with a longer window declares at its cap, so a single channel never loses data to a full buffer. Several channels with holes at once lose none as long as the caps of those channels add up to at most 56.

Sessions
--------

A channel that has no session starts one from its first packet with a count, cut-through. The packet is admitted whole, ``next`` becomes its ``e``, and the new session is current but unconfirmed. No token goes into the stream, because no side of the channel has been written since the core reset. The session is confirmed when a packet of it ends without an abort mark.

The start takes hold when a packet of the session ends without an abort mark. The first packet is the exception when it ends clean while no other header of the session has been decided and no hole is open, because ``hfh_split`` may still find it malformed. The start then takes hold at the next header of the session that is decided (any packet or heartbeat, a duplicate included), or when a hole opens. A late-abort report of the session that does not undo the start also makes it take hold (`Late aborts`_). ``STAT_CHAN_SESSIONS`` then counts the start, and an ``EVENT_SESSION`` names the session and the first packet's ``s``.

While the start has not taken hold or the session is unconfirmed, the following rules apply.

* If the first packet is reported with a late abort that delivered nothing while no other header of the session has been decided, the channel returns to having no session, nothing is reported, and only ``STAT_CHAN_PACKETS`` and the counter of its abort count it. This holds for a malformed first packet with a good FCS as well as for one cut by an FCS error.
* If it delivered messages, the session stays current, it takes hold, and ``next`` follows the late-abort rule (`Late aborts`_).
* While the session is unconfirmed, a packet of another session (other than a resumed previous session, below) is taken as a new first start, cut-through, with a ``TOKEN_SESSION`` ahead of it. It reports and keeps the old session exactly as in steps 1 to 4 below, and it has taken hold although it is unconfirmed.
* While the session is unconfirmed, a packet of the same session whose ``e`` lies 2^31 or more sequences below the first packet's ``s`` is taken as a new first start in the same way. It keeps the session generation, so the earlier packet's report is judged in the current session. Nothing is reported abandoned, the ``EVENT_SESSION_END`` names the same session with end ``next``, and ``next`` and ``high`` become the packet's ``e``.

A packet of the same session at or above that bound is decided against ``next`` like any other packet of the session, so a copy of the first packet, or a packet below it on the other line, is a duplicate. No decision moves ``next`` back below sequences that were delivered, except the restart 2^31 below. The restart covers a bit error that the FCS catches but that has already raised the first packet's ``seq`` by 2^31 or more (for example 100 becoming 100 + 2^40). The following weaknesses remain.

* A bit error that raises the first packet's ``seq`` by less than 2^31 leaves the channel dropping every real packet as a duplicate until the session passes the corrupt value. Those sequences lie below the session's first start and are outside its accounting.
* If a real packet of the session lies 2^31 or more below the first packet, the sequences the first packet delivered are admitted again when the session reaches them.

A bit error in the first packet's session field, which only an FCS error can carry, is a packet of another session to the real packets that follow, so they replace it.

A heartbeat of a channel with no session, and a packet of another session while the current one is confirmed, are provisional (`Provisional packets`_). A change from one running session to another is therefore stored whole and decided at its last beat, so a corrupt session field cannot reset a running channel. When it takes effect, the channel resets:

1. The old session's sequences that were neither applied nor declared, ``[next, high)``, are reported in an ``EVENT_ABANDONED`` with cause ``OLD_SESSION`` that names the old session. It leaves with the events of the session token, and nothing is reported if the range is empty.
2. The old session's buffered run is given back to the free list. Packets of the old session already admitted, and its stored packets and releases, still go to decode ahead of the session token.
3. A ``TOKEN_SESSION`` goes into the stream, the current session becomes the previous one with end ``high``, the packet that changed the session is released after the token, and ``next`` becomes its ``e``. The previous session keeps a mark when it never took hold. A session that takes effect on a channel with no session has no old session to report or keep, and sends no token. A provisional session change confirms its session.
4. ``STAT_CHAN_SESSIONS`` counts the reset, and an ``EVENT_SESSION`` names the new session and its first sequence once the token's outcome is known, and the new session has taken hold. Its second beat, ``EVENT_SESSION_END``, names the old session and its end. An old session that never took hold is named only there, and no ``EVENT_SESSION`` of its own is sent for it, before or after.

A packet of a previous session that does not resume it (below) is a duplicate, so a lagging line cannot toggle the session back. If such a packet arrives without an abort mark and ends beyond the end reported for the previous session, the sequences from that end to the packet's ``e`` are reported in an ``EVENT_ABANDONED`` with cause ``OLD_SESSION``, and the reported end moves to ``e``.

A line moves from an old session to a new one and never back, so a packet of the previous session on the line whose packet started the current session shows that the previous session is the newer one. This happens at start-up when the first packets come from the leading line and the lagging line then sends a last packet of the old session, which replaces the start whether or not it had taken hold. Such a packet, with ``count > 0`` and ``s`` at or below the previous session's reported end ``p``, resumes the previous session. A previous session that never took hold resumes at the packet's header, cut-through. One that took hold resumes at the packet's last beat, if the packet arrives without an abort mark and the conditions of a resume still hold, because a corrupt session field must not reset a running channel. Such a packet is stored whole like any provisional packet, and one that cannot get its pages and has ``e > p`` is dropped (``STAT_CHAN_BUFFER_FULL``) without a resume. A resume proceeds as follows:

* The channel resets as in steps 1 to 4, with the resumed session as the new one. The session it replaces becomes the previous one, marked when it never took hold.
* When ``e > p`` the packet's ``[p, e)`` goes to decode after the token, and a head trim is counted in ``STAT_CHAN_TRIMMED``. Otherwise it is dropped as a duplicate. ``next`` and ``high`` become the larger of ``p`` and ``e``.
* The resumed session is confirmed and has taken hold. ``STAT_CHAN_SESSIONS`` counts the reset, and its ``EVENT_SESSION`` names the session with first sequence ``p``.

Every sequence of the resumed session below ``p`` was applied or reported before it was replaced, or after by the rule above, so nothing is admitted twice. A packet of the previous session on the other line, or one starting beyond ``p``, is handled as a previous-session packet as above. Its range is then reported and ``p`` moves up, so the next packet on the line that started the current session resumes the session from there.

Late aborts
-----------

A cut-through packet can abort after some of its messages were decoded, because of an FCS error, a FIFO overflow, a port reset or a malformed message. The abort mark leaves ``hfh_arb`` with the packet's last beat, and ``hfh_split`` reports the channel, the first sequence it did not deliver (``k``), the end of the kept range (``e``), whether any message was delivered and the session generation the packet was decided in. An abort after the packet's last message was delivered reports the empty range ``[e, e)`` in the same way. Delivered messages count as applied, and records already published for them cannot be recalled. The report is handled as follows.

* If the packet is the first packet of a session that has not taken hold and it delivered nothing while no other header of the session was decided, the start is undone (`Sessions`_). Any other abort in a session that has not taken hold first makes the session take hold, and the rules below apply.
* If the packet was decided in a session that is no longer current, ``[k, e)`` is reported at once in an ``EVENT_ABANDONED`` with cause ``OLD_SESSION``. The session token that follows the packet covers what it delivered.
* Otherwise, if ``next == e``, nothing after the packet has been admitted. ``next`` returns to ``k`` and ``[k, e)`` becomes the channel's hole with a fresh wait window, so the other line can fill it.
* If ``next > e``, ``[k, e)`` is declared at once because it can no longer be filled in order.
* If ``next < e``, which only a restart 2^31 or more below the first packet's ``s`` leads to, nothing is declared. The range lies above ``next`` and is admitted in sequence when the session reaches it.
* If any message was delivered, a ``TOKEN_ABORT`` goes into the stream at once, ``STAT_CHAN_ABORTS`` counts it, and an ``EVENT_LATE_ABORT`` reports ``[k, e)``. When nothing was delivered and the range is declared at once, the token is a ``TOKEN_GAP``.

The other line's copy of a cut-through packet is dropped at its header as a duplicate, so it can repair a late abort only if its header is decided after the report. The report is handled about 16 core cycles after the aborted packet's last word enters ``hfh_arb``, and the trailing copy's header is decided only some cycles after its own first word. Measured between the first words of the two copies at their ports, a trailing copy that lags by less than the leading frame's duration less 8 core cycles is therefore a duplicate, and ``[k, e)`` is declared and recovered by replay. A copy that lags by more fills the reopened hole within the window. The figure holds to within a cycle for frames of about 850 and 1,260 bytes, measured with the testbench of ``top_review_27`` at lags stepped by about one core cycle. Store-and-forward would avoid this at the cost of a frame time on every message but the last, which the latency target rules out.

The token enters the stream under the channel's next ticket, so no later packet of the channel overtakes it. Nothing is applied twice.

Gaps, epochs and replay
=======================

Side state and liveness
-----------------------

Each side of a venue entry holds a price, a size and three state bits: ``stale``, ``tag`` (the epoch of its last write) and ``replayed`` (the last write came from replay). The entry also holds ``halted`` and the channel ``c`` that last wrote it. Each channel ``c`` has an epoch bit ``E[c]``, a ``merge_stale[c]`` bit and a ``fresh[c]`` bit, all reset to zero.

A side is live when ``stale == 0``, ``tag == E[c]`` for the entry's channel, and ``merge_stale[c] == 0``. Every book operation (update, reissue, host read and sweep step) reads all banks of its instrument and applies this check at read time. A flip of ``E[c]`` or a merge therefore changes the liveness of every side of the channel at once without writing any bank.

Tokens and outcomes
-------------------

``hfh_arb`` places a token in the merged stream in order with the channel's packets. The book alone decides the token's outcome when the token reaches its update stage.

.. list-table::
   :header-rows: 1

   * - Token
     - Sent for
   * - ``TOKEN_GAP``
     - a declared range
   * - ``TOKEN_ABORT``
     - a late abort that delivered at least one message
   * - ``TOKEN_SESSION``
     - a session change, and a first start that replaces an unconfirmed session

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - State of channel c
     - Outcome
     - Effect
   * - ``fresh[c]`` set
     - ``OUTCOME_REUSE``
     - nothing changes
   * - no pass running, ``fresh[c]`` clear
     - ``OUTCOME_FLIP``
     - ``E[c]`` flips, ``fresh[c]`` is set and a sweep pass starts
   * - pass running, ``fresh[c]`` clear
     - ``OUTCOME_MERGE``
     - ``merge_stale[c]`` is set

``fresh[c]`` is cleared when the book takes a message of channel ``c``, live or replayed, skipped and refused messages included. A replayed message dropped by the epoch check does not clear it. REUSE is safe because no side of the channel has been written since the flip. A flip cannot happen while the channel's pass runs.

Sweep passes
------------

``hfh_sweep`` keeps one walk pointer over the instruments and advances it in idle book slots while any pass runs. A pass for channel ``c`` starts at the pointer's position when ``E[c]`` flips and ends when the pointer wraps back to that position. A step at instrument ``i`` serves every channel whose pass is running. For each venue entry of ``i`` whose channel is in that set, it marks each side that is not stale and whose ``tag`` differs from ``E[c]`` by setting ``stale``, ``tag = E[c]`` and ``replayed``. A side that is already stale keeps its tag and replayed bit. A step that marks a side sends a record with reason ``SWEEP``, and a step that marks no side sends no record. After the pass every side of the channel is stale or was written in the current epoch, so the next flip cannot alias.

When a pass ends with ``merge_stale[c]`` set, the book flips ``E[c]``, clears ``merge_stale[c]``, sets ``fresh[c]`` and starts a new pass. Live writes during the merge carry the old epoch and the follow-up flip makes them stale as well. Without the follow-up flip, sides refreshed between the two gaps would stay live after the second one.

Gap records
-----------

``hfh_gap`` opens a gap record ``[lo, hi)`` for a declared range when the token's outcome is FLIP or REUSE and ``CHAN_CFG.REPLAY_ON`` is set. The record carries the session, the epoch ``E[c]`` after the token and a replay frontier that starts at ``lo``. An ``EVENT_REQUEST`` asks the host to retransmit the range. A channel has at most the specification's four open records. A range that finds no free record is abandoned at once with cause ``NO_RECORD``.

A REUSE range that starts where an open record of the channel ends, in the same session and epoch, extends that record to the range's end instead of opening a new one. Its ``EVENT_REQUEST`` names the new range only and carries the record's epoch. The record then closes once, and its closing event reports the whole extended range. Because no message of the channel was applied between the two tokens, each REUSE range of an epoch starts where the previous one ended, so one record per channel and epoch is enough under repeated REUSE.

A record closes as follows.

* Recovered, when its frontier has reached ``hi`` and the packet that took it there has reached ``hfh_split`` whole. ``EVENT_RECOVERED`` reports it. A token can still flip or merge the channel while those messages are on their way to the book, which then drops them by the epoch check although the record was reported recovered. Their sequences stay reported by the record's ``EVENT_DECLARED``, and the token leaves the sides they would have written stale.
* Abandoned after ``CHAN_RECOVERY`` core cycles from its opening, unless it closed before (cause ``TIMEOUT``). A timeout of 0 disables this.
* Abandoned by a later token of the channel with outcome FLIP (cause ``NEW_EPOCH``) or MERGE (cause ``MERGED``), or by a session token (cause ``SESSION_RESET``). A REUSE outcome leaves open records as they are, apart from the extension above.

An ``EVENT_ABANDONED`` for a record reports the record's whole range, although part of it may have been applied.

Replay
------

A replay packet is checked against the open records of the channel in ``tdest``, using the channel's template. It is admitted when its session matches a record's session and ``s <= f < e`` for that record's frontier ``f``. Its admitted part is ``[f, min(e, hi))`` and the frontier moves to the end of it. Other messages of the packet are dropped. A packet that matches no record, starts beyond the frontier or arrives while ``REPLAY_ON`` is clear is dropped whole (``STAT_CHAN_REPLAY_DROP``). A packet for a disabled channel or a channel beyond the build is dropped (``STAT_REPLAY_NO_CHAN``). The beats of a replay packet up to the end of its ``seq``, ``count`` and ``session`` fields are taken first, and ``replay_tready`` stays low while its admission is decided. A dropped packet is then consumed at one beat a cycle.

Each admitted replay packet carries its record's epoch to the book. ``hfh_gap`` stops admitting replay for a channel in the cycle it takes the hole event of the channel's token, and admits it again only after it has processed the token's outcome, which closes or keeps the channel's records. In between, a replay packet of that channel waits at the port after its first beat, with ``replay_tready`` low. A replay packet admitted earlier can reach the book after the token. It keeps the epoch of its record, and if the token flipped or merged the channel the book drops its messages by the epoch check below.

A channel has at most one admitted replay packet in flight. The next replay packet of the channel waits at the port after its first beat until the previous one has reached ``hfh_split`` whole or has been reported cut short. A replay packet is cut short when it turns out malformed or ends before its admitted part does, which includes a packet that ends inside its first admitted message. Its messages before the first one not delivered (``k``) count as applied, and ``STAT_CHAN_MALFORMED`` counts the packet. The record's frontier moves back to ``k``, and an ``EVENT_REQUEST`` asks for ``[k, hi)``. The record then stays open under the usual rules, so the rest is admitted when the host sends it again, or the record is abandoned by its timeout or a later token. A record is recovered only when its last admitted packet has reached ``hfh_split`` whole, so a record whose last packet is cut short is never reported as recovered. ``hfh_split`` tells ``hfh_gap`` the outcome of every admitted replay packet, whole or cut short, so nothing in the block predicts it.

The book drops a replayed message whose epoch stamp differs from ``E[c]`` or whose channel is merge-stale (``STAT_CHAN_REPLAY_STALE``). Otherwise the replay rule applies. A replayed message is applied only if every side it writes passes it, and it is refused whole otherwise. A side passes unless ``stale == 0 && tag == E[c] && replayed == 0``, where ``c`` is the entry's channel, merge-stale or not. A replayed write sets ``tag = E[c]``, ``replayed = 1`` and ``stale = 0``. A refused message still counts as applied.

Event order
-----------

The events of a token (``EVENT_DECLARED``, ``EVENT_LATE_ABORT``, ``EVENT_SESSION`` and the record closures the token causes) are sent only after the book has applied the token and every record computed before the token has completed its handshake on the record stream. The book passes the token's outcome down the record pipeline as a marker, and ``hfh_gap`` emits the events when the marker leaves ``hfh_out``. After a gap event, no record shows the channel's sides as live until they are refreshed.

The events of one token leave in this order:

1. ``EVENT_ABANDONED`` for each record the token closes,
2. ``EVENT_ABANDONED`` with cause ``OLD_SESSION`` (session tokens),
3. ``EVENT_LATE_ABORT``, ``EVENT_SESSION`` or ``EVENT_DECLARED``, then ``EVENT_DECLARED`` after ``EVENT_LATE_ABORT`` when a late abort was declared at once, or ``EVENT_SESSION_END`` after ``EVENT_SESSION`` when an old session ended,
4. ``EVENT_REQUEST`` for the new record, or ``EVENT_ABANDONED`` with cause ``REPLAY_OFF``, ``MERGED`` or ``NO_RECORD`` for the new range.

Events of one channel leave in the order of their causes. Events of different channels have no order. No event is ever dropped. A unit reserves an event FIFO slot before it enters a state that owes an event, so a held event sink stalls declarations and record closures instead.

Book and consolidation
======================

Writes
------

An update writes the sides its action names (`Type table`_). A live write sets ``stale = 0``, ``tag = E[c]`` and ``replayed = 0`` on each side it writes. A side clear and a halt count as full-side refreshes. An empty side (size 0) is live but has no quote.

* A quote or side clear that is applied clears ``halted``.
* A halt message writes both sides with price 0 and size 0 and sets ``halted`` to the halt value. A replayed halt is applied only if both sides pass the replay rule.
* A write from a channel other than the entry's channel makes the side it does not write stale and sets the entry's channel to the writer.

Consolidated view
-----------------

For each instrument the book computes the view over the build's venues. A venue's bid contributes when the entry is not halted, the bid side is live and its size is nonzero, and the same holds for the ask.

* The best bid is the highest contributing bid price and the best ask the lowest contributing ask price. ``bid_valid`` and ``ask_valid`` say whether any side contributes. An invalid side has price 0, size 0 and an empty mask.
* The size at best is the 32-bit sum of the contributing sizes at the best price. The venue mask has a bit for each venue at the best price.
* ``stale_venues`` has bit ``v`` set when either side of venue ``v`` is not live. Halted venues are marked stale only by their liveness. Venues that no channel writes stay stale after initialization.
* ``locked`` is ``bid == ask`` and ``crossed`` is ``bid > ask``, both only when both sides are valid.

Records
-------

.. list-table::
   :header-rows: 1

   * - Reason
     - Code
     - Sent for
   * - ``REASON_UPDATE``
     - 0
     - a live message taken by the book
   * - ``REASON_REPLAY``
     - 1
     - a replayed message taken by the book, applied or refused
   * - ``REASON_SWEEP``
     - 2
     - a sweep step that changed a side, always sent
   * - ``REASON_CONFLATED``
     - 3
     - the reissue of a dirty instrument, always sent

For UPDATE and REPLAY, the mode of the message's channel applies. In every-change mode (``CHAN_CFG.EVERY_CHANGE`` set) each message produces one record. In consolidated-changes mode a record is sent only when the new view differs from the stored view. A replayed message dropped by the epoch check produces nothing. Every operation except a host read updates the instrument's stored view, and every message taken updates its stored trigger.

An UPDATE or REPLAY record carries the message's channel, sequence and stamp. SWEEP and CONFLATED records carry the instrument's latest trigger. A record equals the view computed from the venue state in the operation that produced it, which for an update is the state just after its message.

The book never waits for the record sink. ``hfh_out`` holds four records. When a record must be sent and there is no room, or the instrument is already dirty, the book sets the instrument's dirty bit, pushes the instrument into the dirty FIFO if the bit was clear, and counts ``STAT_CONFLATED``. While the dirty bit is set, operations on the instrument update its stored view and trigger but send nothing. When the sink drains, ``hfh_out`` asks for a reissue of each instrument in the FIFO, which recomputes the view, sends it with reason CONFLATED and clears the bit. Records of one instrument are never reordered, and once the sink is ready every instrument's latest view is eventually sent.

Record format
=============

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Content
   * - 319:256
     - ``stamp``
     - trigger's ingress stamp
   * - 255:192
     - ``seq``
     - trigger's sequence
   * - 191:156
     - ``bid_price``
     - best bid
   * - 155:120
     - ``ask_price``
     - best ask
   * - 119:88
     - ``bid_size``
     - size at best bid
   * - 87:56
     - ``ask_size``
     - size at best ask
   * - 55:48
     - ``bid_venues``
     - venues at best bid
   * - 47:40
     - ``ask_venues``
     - venues at best ask
   * - 39:32
     - ``stale_venues``
     - venues with a side not live
   * - 31:16
     - ``instrument``
     - instrument number, upper bits zero
   * - 15:8
     - ``channel``
     - trigger's channel, upper bits zero
   * - 7:6
     - reserved
     - zero
   * - 5
     - ``bid_valid``
     -
   * - 4
     - ``ask_valid``
     -
   * - 3
     - ``locked``
     -
   * - 2
     - ``crossed``
     -
   * - 1:0
     - ``reason``
     - ``reason_e``

Event format
============

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Content
   * - 319:256
     - ``stamp``
     - ``ptp_time`` when the event was created
   * - 255:192
     - ``session``
     - session the range belongs to, or the new session
   * - 191:128
     - ``hi``
     - end of the range, exclusive
   * - 127:64
     - ``lo``
     - start of the range
   * - 63:24
     - reserved
     - zero
   * - 23:21
     - ``cause``
     - why a range was abandoned (``EVENT_ABANDONED`` only)
   * - 20:19
     - ``outcome``
     - token outcome (``EVENT_DECLARED``, ``EVENT_LATE_ABORT``, ``EVENT_SESSION``)
   * - 18
     - ``late``
     - ``EVENT_DECLARED`` for a late abort declared at once
   * - 17
     - ``at_cap``
     - ``EVENT_DECLARED`` at the ahead cap
   * - 16
     - ``epoch``
     - ``E[c]`` after the token, or the record's epoch
   * - 15:8
     - ``channel``
     - upper bits zero
   * - 7:4
     - reserved
     - zero
   * - 3:0
     - ``kind``
     - ``event_e``

Bits 23:17 are the ``flags`` field of ``hfh_pkg::event_t``. Flags not listed for a kind are zero.

A session change is reported in two beats. The ``EVENT_SESSION`` beat names the new session and its first sequence, which is the ``s`` of the packet that started it, or the reported end of a resumed session. The ``EVENT_SESSION_END`` beat follows it directly on the stream and names the old session and its end ``h``, the highest end seen in that session when the change took effect. Sequences of the old session from ``h`` on that arrive later are reported by ``EVENT_ABANDONED`` with cause ``OLD_SESSION`` (`Sessions`_). A channel's first session has no old session, so its ``EVENT_SESSION`` has no second beat. A first session that ``hfh_arb`` starts cut-through sends no token, and its ``EVENT_SESSION`` leaves as soon as the start takes hold, with the REUSE outcome and the channel's current epoch.

.. list-table::
   :header-rows: 1

   * - Kind
     - Code
     - Range and session
   * - ``EVENT_DECLARED``
     - 1
     - the declared range, current session
   * - ``EVENT_REQUEST``
     - 2
     - the record to retransmit, or ``[k, hi)`` of it after a replay packet was cut short
   * - ``EVENT_RECOVERED``
     - 3
     - the recovered record
   * - ``EVENT_ABANDONED``
     - 4
     - the abandoned record or range
   * - ``EVENT_LATE_ABORT``
     - 5
     - ``[k, e)`` of the aborted packet
   * - ``EVENT_SESSION``
     - 6
     - new session, with ``lo == hi`` equal to its first sequence
   * - ``EVENT_SESSION_END``
     - 7
     - second beat of ``EVENT_SESSION``, the old session with ``lo == hi`` equal to its end

.. list-table::
   :header-rows: 1

   * - Cause
     - Name
     - Abandoned because
   * - 0
     - ``REPLAY_OFF``
     - replay is off for the channel
   * - 1
     - ``TIMEOUT``
     - the recovery timeout expired
   * - 2
     - ``MERGED``
     - a token merged into a running pass
   * - 3
     - ``NEW_EPOCH``
     - a token flipped the epoch
   * - 4
     - ``SESSION_RESET``
     - a session token closed the channel's records
   * - 5
     - ``OLD_SESSION``
     - the range belongs to a session that is no longer current and was never declared
   * - 6
     - ``NO_RECORD``
     - the channel had four open records

Registers
=========

AXI4-Lite addresses are byte addresses of 32-bit registers. The read and write channels are served independently, one access each at a time, so a read that meets a write to the same register returns the old or the new value. Byte strobes are honoured, and a byte lane whose strobe is clear keeps its value. A write to ``REG_TABLE_CMD`` or ``REG_IRQ_STATUS`` acts only on the lanes it writes, so a command starts only when ``wstrb[0]`` is set. An access to an unmapped address, including one with address bits 1:0 nonzero, and a write to a read-only register are answered with SLVERR and have no effect, and such a read returns zero. Reserved bits read as zero and ignore writes.

.. list-table::
   :header-rows: 1

   * - Region
     - Addresses
   * - Global registers
     - 0x00000 to 0x00057
   * - Book read window, 16 words
     - 0x00100 to 0x0013F
   * - Channel registers, 32 bytes a channel
     - 0x01000 to 0x017FF
   * - Template registers, 64 bytes a template
     - 0x02000 to 0x021FF
   * - Statistics, 8 bytes a counter
     - 0x10000 to 0x123FF

A 64-bit value is read low word first. Reading the low word returns bits 31:0 and latches bits 63:32 of the same value, and reading the high word returns the latched half. There are three latches. ``REG_TIME_HI`` returns the half latched by the last ``REG_TIME_LO`` read, ``CHAN_NEXT_HI`` the half latched by the last ``CHAN_NEXT_LO`` read of any channel, and the high word of a counter the half latched by the last low-word read of any counter.

Global registers
----------------

.. list-table::
   :header-rows: 1
   :widths: 20 10 8 14 48

   * - Register
     - Offset
     - Access
     - Reset
     - Content
   * - ``REG_ID``
     - 0x00
     - RO
     - 0x48464831
     - "HFH1"
   * - ``REG_VERSION``
     - 0x04
     - RO
     - 0x00010000
     - major in 31:16, minor in 15:0
   * - ``REG_CTRL``
     - 0x08
     - RW
     - 0x00000001
     - bit 0 ``ACCEPT``, receive ports may take frames
   * - ``REG_STATUS``
     - 0x0C
     - RO
     - 0
     - bit 0 ``INIT_DONE``, bit 1 ``TABLE_BUSY``, bit 2 ``STATS_CLEARING``
   * - ``REG_IRQ_STATUS``
     - 0x10
     - W1C
     - 0
     - one bit per cause
   * - ``REG_IRQ_ENABLE``
     - 0x14
     - RW
     - 0
     - one bit per cause
   * - ``REG_TIME_LO``
     - 0x18
     - RO
     -
     - ``ptp_time[31:0]``
   * - ``REG_TIME_HI``
     - 0x1C
     - RO
     - 0
     - holding register
   * - ``REG_TABLE_ADDR``
     - 0x40
     - RW
     - 0
     - bits 23:0, table address
   * - ``REG_TABLE_DATA0``
     - 0x44
     - RW
     - 0
     - table data bits 31:0
   * - ``REG_TABLE_DATA1``
     - 0x48
     - RW
     - 0
     - table data bits 63:32
   * - ``REG_TABLE_DATA2``
     - 0x4C
     - RW
     - 0
     - table data bits 95:64
   * - ``REG_TABLE_CMD``
     - 0x50
     - RW
     - 0
     - bits 3:0, ``host_op_e``. A write starts the command.
   * - ``REG_TABLE_STATUS``
     - 0x54
     - RO
     - 0
     - bit 0 ``BUSY``, bits 2:1 ``RESULT`` (``host_status_e``)

Global offsets 0x20 to 0x3C hold no register and are unmapped. ``STATS_CLEARING`` is set while the counters are zeroed after a core reset. Clearing ``ACCEPT`` stops the receive ports as described under `Reset of one domain`_, and a frame in progress when it is cleared is stalled until it is set again.

Interrupt
---------

``irq`` is high while any bit of ``REG_IRQ_STATUS & REG_IRQ_ENABLE`` is set. A status bit is set by its cause and cleared by writing 1. If a cause and a clear meet in one cycle, the bit stays set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - ``IRQ_EVENT``
     - in every cycle in which ``evt_tvalid`` is high
   * - 1
     - ``IRQ_TABLE_DONE``
     - a table command finishes
   * - 2
     - ``IRQ_INIT_DONE``
     - initialization finishes
   * - 3
     - ``IRQ_DROP``
     - port counters 1 to 6 or ``STAT_CHAN_BUFFER_FULL`` count

Table commands
--------------

Tables are reached indirectly. Software writes ``REG_TABLE_ADDR`` and the data words, then the operation code to ``REG_TABLE_CMD``, and polls ``REG_TABLE_STATUS.BUSY`` or waits for ``IRQ_TABLE_DONE``. Match, type and map reads return their data in ``REG_TABLE_DATA0`` to ``REG_TABLE_DATA2`` when they finish, and a book read loads the book read window instead. While ``BUSY`` is set, a write to the address, data or command registers is answered with SLVERR and ignored. An unknown operation code, or an address or value outside the build, finishes at once with ``HOST_ERROR`` and changes nothing. The owning unit applies the command in its spare cycles.

.. list-table::
   :header-rows: 1
   :widths: 8 26 66

   * - Code
     - Operation
     - Result
   * - 1
     - ``HOST_MATCH_INSERT``
     - OK, or FULL when every candidate slot is taken (``STAT_MATCH_FULL``). An existing key is updated.
   * - 2
     - ``HOST_MATCH_DELETE``
     - OK or NOT_FOUND
   * - 3
     - ``HOST_MATCH_READ``
     - OK with the entry, or NOT_FOUND
   * - 4
     - ``HOST_TYPE_WRITE``
     - OK, or ERROR for an action code above 4
   * - 5
     - ``HOST_TYPE_READ``
     - OK with the entry
   * - 6
     - ``HOST_MAP_WRITE``
     - OK
   * - 7
     - ``HOST_MAP_READ``
     - OK with the entry
   * - 8
     - ``HOST_TICKER_INSERT``
     - OK, or FULL when no slot can be freed. An existing key is updated.
   * - 9
     - ``HOST_TICKER_DELETE``
     - OK or NOT_FOUND
   * - 10
     - ``HOST_BOOK_READ``
     - OK, with the book read window loaded

``RESULT`` codes are 0 ``HOST_OK``, 1 ``HOST_FULL``, 2 ``HOST_NOT_FOUND`` and 3 ``HOST_ERROR``.

Packing of each table:

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Table
     - ``REG_TABLE_ADDR``
     - Data words
   * - Match
     - insert and delete: unused, write 0. Read: ``[8:0]`` slot index
     - ``DATA0[15:0]`` UDP destination port, ``DATA1[15:0]:DATA0[31:16]`` IPv4 destination (first octet in ``DATA1[15:8]``), ``DATA1[21:16]`` channel, ``DATA1[22]`` line (0 A, 1 B). Insert and delete return the slot index in ``DATA0[8:0]``. A read returns the slot in the same packing with ``DATA1[23]`` set when it holds a key.
   * - Type
     - ``[7:0]`` message type code, ``[10:8]`` template
     - ``DATA0[2:0]`` action (``action_e``)
   * - Direct map
     - ``[12:0]`` locate, ``[15:13]`` venue
     - ``DATA0[12:0]`` instrument, ``DATA0[13]`` valid
   * - Ticker
     - unused, write 0
     - ``DATA1`` ticker bits 63:32 (first four bytes), ``DATA0`` ticker bits 31:0, ``DATA2[12:0]`` instrument
   * - Book read
     - ``[12:0]`` instrument, ``[15:13]`` venue, ``[16]`` consolidated (no effect)
     - none, the result goes to the book read window

Book read window
----------------

A ``HOST_BOOK_READ`` is a book operation. It loads the book read window with the named venue entry and the instrument's stored consolidated entry, together, as they stand after every earlier update. It changes nothing and sends no record. The window holds the 434-bit ``hfh_pkg::book_read_rsp_t`` from bit 0 upward, so the word at ``BOOK_WINDOW_BASE + 4 × w`` (``BOOK_WINDOW_BASE`` is 0x00100) holds bits ``32w + 31`` to ``32w``. Words 14 and 15 read bits above 433 as zero. The window keeps its contents until the next book read, so all its words describe one state. ``live_bid`` and ``live_ask`` are the read-time liveness of the venue entry's sides. Address bit 16 is accepted for compatibility and has no effect, because both entries are always returned.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Field
     - Bits
     - Notes
   * - venue bid price
     - 433:398
     -
   * - venue bid size
     - 397:374
     -
   * - venue bid stale, tag, replayed
     - 373, 372, 371
     -
   * - venue ask price
     - 370:335
     -
   * - venue ask size
     - 334:311
     -
   * - venue ask stale, tag, replayed
     - 310, 309, 308
     -
   * - venue halted
     - 307
     -
   * - venue entry channel
     - 306:301
     -
   * - ``live_bid``, ``live_ask``
     - 300, 299
     - read-time liveness
   * - consolidated ``bid_valid``, ``ask_valid``
     - 298, 297
     - stored view
   * - consolidated bid price
     - 296:261
     -
   * - consolidated ask price
     - 260:225
     -
   * - consolidated bid size
     - 224:193
     -
   * - consolidated ask size
     - 192:161
     -
   * - bid venues, ask venues, stale venues
     - 160:153, 152:145, 144:137
     -
   * - locked, crossed
     - 136, 135
     -
   * - trigger channel
     - 134:129
     -
   * - trigger sequence
     - 128:65
     -
   * - trigger stamp
     - 64:1
     -
   * - dirty
     - 0
     -

Hash functions
--------------

The match table has 128 rows of two slots in the full build (32 in the reduced build) and a stash of eight entries. Its key is the 48-bit value with the IPv4 destination address in bits 47:16 and the UDP destination port in bits 15:0. Rows 0 to 63 are indexed by hash ``h0`` of the key and rows 64 to 127 by hash ``h1`` (rows 0 to 15 and 16 to 31 in the reduced build). Bit ``i`` of hash ``s`` is the parity of the key ANDed with mask ``M[s][i]``, and the reduced build uses bits 0 to 3.

.. list-table::
   :header-rows: 1

   * - i
     - ``M[0][i]``
     - ``M[1][i]``
   * - 0
     - 0xb4f05bf05b25
     - 0xb5c641026483
   * - 1
     - 0xeef589167314
     - 0x783b0c7def51
   * - 2
     - 0xe124dce825d7
     - 0x5350dd8a2a7b
   * - 3
     - 0x9c1e6f1eb3a5
     - 0x4ee789b77a30
   * - 4
     - 0x25eaefb5f6b8
     - 0x1b73d526005b
   * - 5
     - 0xc17367ccb7cc
     - 0xd7ec3544fb14

An insert of a key already present updates it in place. A new key goes to the candidate row with more free slots (the ``h0`` row on a tie), into its lower free slot, else to the lowest free stash entry, else the insert answers FULL. Keys never move, so a test can predict every slot index and every FULL answer. The slot index of slot ``s`` of row ``r`` is ``2r + s``, and stash entry ``e`` has index ``2 × rows + e``. A miss answers channel 0 and line 0. The table clears itself in 64 cycles after reset (16 in the reduced build).

The rows of ``h0`` and ``h1`` are read in the same cycle, so the table answers one lookup a cycle. A command that writes or reads a stash entry takes up to seven cycles more than one on a row slot.

The ticker table has two tables of four-slot buckets with ``B = ticker_slots / 8`` buckets each, and a stash of eight entries. Each table hashes the 64-bit ticker to 16 bits ``h`` with its own fixed XOR matrix, and the candidate bucket is ``(h × B) >> 16``. An insert may move other keys between their candidate buckets, so its FULL answer depends on the order of earlier inserts and is not predicted bit for bit. The specification requires that 9,216 random keys (90% of the full build's slots) insert without a FULL answer on every fixed seed of the test.

Channel registers
-----------------

Channel ``c`` has its registers at ``CHAN_BASE + 32 × c`` (``CHAN_BASE`` is 0x01000). Offsets 0x0C and 0x1C are reserved and read zero. Writes to them are answered with SLVERR and have no effect. Channels beyond the build are unmapped.

.. list-table::
   :header-rows: 1
   :widths: 20 10 8 14 48

   * - Register
     - Offset
     - Access
     - Reset
     - Content
   * - ``CHAN_CFG``
     - 0x00
     - RW
     - 0
     - layout below
   * - ``CHAN_WINDOW``
     - 0x04
     - RW
     - 0
     - ``[15:0]`` ``WAIT_WINDOW`` in core cycles, ``[31:16]`` ``AHEAD_CAP`` in pages
   * - ``CHAN_RECOVERY``
     - 0x08
     - RW
     - 0
     - recovery timeout in core cycles, 0 disables
   * - ``CHAN_NEXT_LO``
     - 0x10
     - RO
     - 0
     - ``next[31:0]``
   * - ``CHAN_NEXT_HI``
     - 0x14
     - RO
     - 0
     - holding register
   * - ``CHAN_STATE``
     - 0x18
     - RO
     - 0
     - layout below

.. list-table:: ``CHAN_CFG``
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``ENABLE``
     - channel accepts packets
   * - 2:1
     - ``ARB_MODE``
     - 0 first arrival of A or B, 1 A only, 2 B only, 3 neither line
   * - 6:4
     - ``TEMPLATE``
     - template number
   * - 10:8
     - ``VENUE``
     - venue bank the channel writes
   * - 12
     - ``KEY_KIND``
     - 0 locate, 1 ticker
   * - 13
     - ``REPLAY_ON``
     - open gap records and admit replay
   * - 14
     - ``EVERY_CHANGE``
     - 1 a record per message, 0 consolidated changes only

.. list-table:: ``CHAN_STATE``
   :header-rows: 1
   :widths: 12 24 64

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``EPOCH``
     - ``E[c]``
   * - 1
     - ``MERGE_STALE``
     - ``merge_stale[c]``
   * - 2
     - ``SWEEPING``
     - a pass runs for the channel
   * - 3
     - ``FRESH``
     - ``fresh[c]``
   * - 4
     - ``STARTED``
     - the channel has a current session
   * - 5
     - ``HOLE``
     - a hole is open
   * - 6
     - ``RECORD_OPEN``
     - at least one gap record is open
   * - 7
     - ``TOKEN_WAIT``
     - ``hfh_gap`` has taken the hole event of a token of the channel and has not yet processed its outcome. The token's events can still wait on the event stream after the bit clears.
   * - 15:8
     - ``AHEAD_PAGES``
     - ahead pages held
   * - 23:16
     - ``BUFFER_PAGES``
     - pages held ahead or waiting for release, without those of a packet still being stored

A read of ``CHAN_NEXT_LO`` or ``CHAN_STATE`` is carried out as an operation of the decision engine in ``hfh_arb``, in decision order with the channel's own operations. ``CHAN_NEXT_LO`` returns ``next`` as it stands after every packet decision, packet end, abort and declaration of the channel that the engine took before the read, and before any that it took after. It latches the upper half for ``CHAN_NEXT_HI``. A read that meets traffic of the channel therefore returns ``next`` from before or after each of its packets, never a value from inside one. ``STARTED``, ``HOLE``, ``AHEAD_PAGES`` and ``BUFFER_PAGES`` come from the same operation. ``EPOCH``, ``MERGE_STALE``, ``SWEEPING`` and ``FRESH`` are the book's flags, and ``RECORD_OPEN`` and ``TOKEN_WAIT`` those of ``hfh_gap``, in the cycle the engine answers, so the bits of one read are not all sampled in one cycle. A read needs no room in the engine's queues, and the other operations go ahead of it only until it has waited 15 cycles.

``ENABLE`` gates the admission of new packets only. A disabled channel keeps its sequence state, its holes keep their windows, and its buffered packets and records go on as before.

Every field of ``CHAN_CFG``, ``CHAN_WINDOW`` and ``CHAN_RECOVERY`` may be written while the channel runs. The new value applies to every packet of the channel whose first beat reaches ``hfh_arb`` after the write response, and a packet already in flight at the write may be handled with the old or the new value. Each packet takes its template, venue, key kind and output mode from its decision and carries them through decode, so every message of one packet is decoded and recorded under one configuration. A new ``WAIT_WINDOW`` applies to holes that open after the write response. ``REPLAY_ON``, the recovery timeout and ``AHEAD_CAP`` apply to the tokens, record checks and page counts that follow the write response. A replayed packet takes its template, venue, key kind and output mode when its header is admitted. A template may be changed only while no enabled channel uses it. Other channels are never affected by a write.

The configuration is held where it is read. ``hfh_csr`` keeps the host-visible copy, and each unit that reads a channel's configuration keeps its own copy in the RAM that already holds its per-channel state. A register write is passed to those units as one word per channel, and after a core reset ``hfh_csr`` writes every channel's reset value to them before ``INIT_DONE`` rises.

The host copy is a RAM. A write of ``CHAN_CFG``, ``CHAN_WINDOW`` or ``CHAN_RECOVERY`` is merged into the channel's word under its byte strobes and stored, and ``bvalid`` rises in the third cycle after the write is taken when nothing waits. The whole new word is passed on once for every such write, in the cycle ``bvalid`` rises. After a core reset the channels are written and passed on in channel order, and a channel or template write taken during that walk waits until it has ended.

Templates are held the same way. ``hfh_csr`` keeps the host-visible copy in a register file of one template a row, and each unit that reads templates keeps its own fields of them. A template word write reads the template, merges the word under its byte strobes and stores the template, with ``bvalid`` in the third cycle after the write is taken when nothing waits. The whole new template (``hfh_pkg::tmpl_wr_t``) is passed on once for every such write, in the cycle ``bvalid`` rises. After a core reset every template's reset value is passed on in template order before ``INIT_DONE`` rises.

Template registers
------------------

Template ``t`` occupies ``TMPL_BASE + 64 × t`` (``TMPL_BASE`` is 0x02000). The 172-bit ``hfh_pkg::template_t`` is split into six 32-bit words from bit 0 upward, so word ``w`` at offset ``4 × w`` holds bits ``32w + 31`` to ``32w``. Bits 31:12 of word 5 are reserved, and words 6 to 15 are unmapped. Every word resets to zero. The field positions below are in the 172-bit vector. A field written as ``offset`` and ``bytes`` holds the offset in its upper eight bits and the width in its lower four.

.. list-table::
   :header-rows: 1
   :widths: 30 20 25 25

   * - Field
     - Bits
     - Word and bits
     - Notes
   * - ``little_endian``
     - 171
     - 5, 11
     -
   * - ``header_bytes``
     - 170:163
     - 5, 10:3
     -
   * - ``seq`` offset, bytes
     - 162:155, 154:151
     - 5 2:0 and 4 31:27, 4 26:23
     - offset spans two words
   * - ``count`` offset, bytes
     - 150:143, 142:139
     - 4, 22:15 and 14:11
     -
   * - ``session`` offset, bytes
     - 138:131, 130:127
     - 4 10:3, 4 2:0 and 3 31
     - width spans two words
   * - ``msg_len`` offset, bytes
     - 126:119, 118:115
     - 3, 30:23 and 22:19
     -
   * - ``msg_len_adjust``
     - 114:107
     - 3, 18:11
     -
   * - ``msg_type`` offset, bytes
     - 106:99, 98:95
     - 3 10:3, 3 2:0 and 2 31
     - width spans two words
   * - ``key`` offset, bytes
     - 94:87, 86:83
     - 2, 30:23 and 22:19
     -
   * - ``side`` offset, bytes
     - 82:75, 74:71
     - 2, 18:11 and 10:7
     -
   * - ``side_bid_code``
     - 70:63
     - 2 6:0 and 1 31
     - spans two words
   * - ``bid_price`` offset, bytes
     - 62:55, 54:51
     - 1, 30:23 and 22:19
     -
   * - ``bid_size`` offset, bytes
     - 50:43, 42:39
     - 1, 18:11 and 10:7
     -
   * - ``ask_price`` offset, bytes
     - 38:31, 30:27
     - 1 6:0 and 0 31, 0 30:27
     - offset spans two words
   * - ``ask_size`` offset, bytes
     - 26:19, 18:15
     - 0, 26:19 and 18:15
     -
   * - ``halt`` offset, bytes
     - 14:7, 6:3
     - 0, 14:7 and 6:3
     -
   * - ``price_scale``
     - 2:0
     - 0, 2:0
     -

Statistics
----------

Counters are 64 bits at ``STAT_BASE + 8 × id`` (``STAT_BASE`` is 0x10000), and they do not wrap in practice. Global counters have ids 0 to 63, port ``p`` counters ``64 + 16p + index`` and channel ``c`` counters ``128 + 16c + index``. Ids without a counter read zero.

Each unit output that counts is a lane, and a lane pulses at most one increment a cycle. Every counter has a 64-bit word in a single-port SRAM, and the engine folds increments into it one read-modify-write at a time. Pulses reach the engine through fixed counters and through banks that keep the low bits of channel counters:

* A fixed counter holds a count for one counter id. It takes the pulses of its lanes that name that id, up to four in a cycle. Each lane of ``hfh_rx`` and ``hfh_hdr`` has one, the init drops of the four ports share one, and the four lanes of ``hfh_arb`` share one per port for ``STAT_PORT_DISABLED``. Each global counter of ``hfh_chan``, ``hfh_gap`` and ``hfh_out`` and the event count has one. ``hfh_top`` has 34.
* A bank is a two-port register file (ASAP7 ``fakeregfile_64x64``) with one row per channel. A row keeps up to three counter indices side by side, each as the low 16 bits of the counter and a 4-bit count of the carries out of them. The bank takes the pulses of its lanes that name its indices, reads the row in the cycle after the pulse and writes the sums in the next. A write still in flight is forwarded to a read of the same row.
* In a cycle in which a bank reads nothing else, it drains the next row in turn. The row's carry counts are handed to the engine one index at a time and written back as zero. A bank starts no drain while it holds a count that the engine has not yet taken.
* The fixed counters, the banks and host reads take turns in a fixed rotation. A party that holds a count (or, for the host, a read that is ready) uses its turn for two cycles and folds one fixed counter's count, or one carry count worth ``2**16`` for each carry. A party with nothing to fold passes in one cycle, and the turn stays with the host while no other party holds a count. With ``F`` fixed counters and ``B`` banks, a party gets a turn at least every ``T = 2(F + B + 2)`` cycles. ``hfh_top`` has 34 fixed counters and 9 banks, so ``T`` is 90 cycles.

``hfh_csr_stats`` can also give a lane a queue of one or four entries, each a counter id and a count, for lanes that name several counters outside the banks. Each queue is one more party in ``T``. ``hfh_top`` gives no lane a queue.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Bank
     - Indices
     - Lanes
   * - Four banks
     - 0 to 2, 3 to 5, 9 with 11 and 12, 13
     - the four statistics lanes of ``hfh_arb``
   * - ``STAT_CHAN_SKIPPED``, two banks
     - 6
     - ``hfh_fld`` in one, ``hfh_sym`` in the other
   * - ``STAT_CHAN_REPLAY_DROP``
     - 7
     - ``hfh_gap``
   * - ``STAT_CHAN_REPLAY_STALE``
     - 8
     - the epoch-check lane of ``hfh_book``
   * - ``STAT_CHAN_MESSAGES``
     - 10
     - the message lane of ``hfh_book``

No increment is lost while three rules hold:

* Every pulse names a fixed counter of its lane or a banked counter of its lane. A fixed counter waits at most one turn, and its count is wide enough for a pulse of each of its lanes in every cycle of that time, so it never saturates.
* The lanes of one bank that pulse in the same cycle all name counters of one channel. The bank then adds their pulses to that row in one read-modify-write, whatever the rate.
* A row is drained before any of its indices carries 16 times. A bank of three indices drains all 64 rows within 192 turns of the engine, about 17,300 cycles, or within 64 reads when the host reads counters of its indices back to back. Sixteen carries take at least 2**20 increments, over 250,000 cycles at the four pulses a cycle of the busiest bank.

The sources of ``hfh_top`` keep these rules at the following rates.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Source
     - Counters
     - Rate
   * - ``hfh_rx``, 5 lanes a port
     - one fixed counter a lane
     - one a cycle
   * - ``hfh_hdr``, 2 lanes a port
     - one fixed counter a lane
     - one a cycle
   * - ``hfh_chan``, ``hfh_out`` (2 lanes), event count
     - one fixed counter a lane
     - one a cycle
   * - ``hfh_arb``, 4 lanes
     - channel counters of the one channel an operation names, and ``STAT_PORT_DISABLED`` of the four ports
     - one operation in two cycles
   * - ``hfh_gap``
     - ``STAT_CHAN_REPLAY_DROP`` of any channel, and ``STAT_REPLAY_NO_CHAN``
     - one per replay packet, never in two cycles in a row
   * - ``hfh_fld``
     - ``STAT_CHAN_SKIPPED`` of any channel
     - one per message passed to ``hfh_sym``, at most three cycles in a row
   * - ``hfh_sym``
     - ``STAT_CHAN_SKIPPED`` of any channel
     - one in two cycles
   * - ``hfh_book``, 2 lanes
     - ``STAT_CHAN_REPLAY_STALE`` and ``STAT_CHAN_MESSAGES`` of any channel
     - one in two cycles a lane

The runs of ``hfh_fld`` are bounded because ``hfh_sym`` holds at most two sets of prices and passes one update to the book every other cycle. A bank's lanes must not pulse in more than 15 cycles in a row, which bounds the wait of a host sample. Assertions in ``hfh_csr_stats`` and ``hfh_csr_bank`` fire when a pulse finds no fixed counter, bank or free queue entry, a count saturates, one bank takes two channels in a cycle, a carry count overflows or a run of pulses is too long.

A counter read marks every fixed counter and queue entry that holds a count when the request reaches the engine, and the banks of the counter's index start no drain until the read is answered. The host's turn comes once every marked count and every carry count of those banks has been folded. In that turn the SRAM word is read. Each bank of the index is then sampled in the first cycle from the turn on in which it reads no increment, and the answer is the sum of the word and the row fields. It holds every increment presented up to the cycle the request reaches the engine and none presented after the answer, so a read includes every increment pulsed before its address was accepted and none pulsed after its data was returned. Counters are therefore exact as soon as traffic stops. A read waits up to about two rounds of turns, some 180 cycles at full load.

The zeroing walk after a core reset takes 1,152 cycles in the SRAM and, in parallel, one cycle per channel in the banks. A pulse to a fixed counter or a queue during the walk waits there until the walk ends. A bank must not be pulsed during its own walk. No unit of ``hfh_top`` counts that early, because both walks end long before ``INIT_DONE``.

.. list-table::
   :header-rows: 1
   :widths: 10 32 58

   * - Id
     - Global counter
     - Counts
   * - 0
     - ``STAT_INIT_DROP``
     - frames in progress at a port's MAC when a core reset began, whose rest the port drops after initialization
   * - 1
     - ``STAT_MATCH_FULL``
     - match inserts refused with FULL
   * - 2
     - ``STAT_RECORDS``
     - records sent
   * - 3
     - ``STAT_EVENTS``
     - events sent
   * - 4
     - ``STAT_CONFLATED``
     - records not sent at once because of conflation
   * - 5
     - ``STAT_REPLAY_NO_CHAN``
     - replay packets for a disabled or absent channel

.. list-table::
   :header-rows: 1
   :widths: 10 32 58

   * - Index
     - Port counter
     - Counts
   * - 0
     - ``STAT_PORT_FRAMES``
     - frames whose first beat reached the core side, cut frames included
   * - 1
     - ``STAT_PORT_FCS``
     - frames with ``tuser`` set on the last beat
   * - 2
     - ``STAT_PORT_OVERFLOW``
     - frames cut by a full receive FIFO
   * - 3
     - ``STAT_PORT_RESET_ABORT``
     - frames that a reset of either domain cut while the core side had them open
   * - 4
     - ``STAT_PORT_HDR_DROP``
     - frames failing a header check
   * - 5
     - ``STAT_PORT_MISS``
     - match-table misses
   * - 6
     - ``STAT_PORT_DISABLED``
     - frames of a disabled channel or line

.. list-table::
   :header-rows: 1
   :widths: 10 32 58

   * - Index
     - Channel counter
     - Counts
   * - 0
     - ``STAT_CHAN_PACKETS``
     - packets admitted or buffered
   * - 1
     - ``STAT_CHAN_DUPLICATE``
     - packets dropped as duplicates
   * - 2
     - ``STAT_CHAN_TRIMMED``
     - packets admitted with a head or tail trim
   * - 3
     - ``STAT_CHAN_CAP``
     - holes declared at the ahead cap
   * - 4
     - ``STAT_CHAN_BUFFER_FULL``
     - packets dropped for lack of buffer pages
   * - 5
     - ``STAT_CHAN_MALFORMED``
     - packets with a malformed message or an early end
   * - 6
     - ``STAT_CHAN_SKIPPED``
     - messages skipped (ignore action, unmapped key, price overflow)
   * - 7
     - ``STAT_CHAN_REPLAY_DROP``
     - replay packets dropped by admission
   * - 8
     - ``STAT_CHAN_REPLAY_STALE``
     - replayed messages dropped by the book's epoch check
   * - 9
     - ``STAT_CHAN_GAPS``
     - ranges declared
   * - 10
     - ``STAT_CHAN_MESSAGES``
     - sequences applied, live or replayed, skipped ones included
   * - 11
     - ``STAT_CHAN_DISABLED``
     - packets of a disabled channel or line
   * - 12
     - ``STAT_CHAN_ABORTS``
     - late aborts that delivered a message
   * - 13
     - ``STAT_CHAN_SESSIONS``
     - session changes, and first starts once they take hold

Errors
======

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Condition
     - Action
     - Counter
   * - Header check failure, non-UDP, fragment, runt
     - frame dropped in ``hfh_hdr``
     - ``STAT_PORT_HDR_DROP``
   * - FCS error
     - abort mark on the last beat, handled as a late abort or a discarded provisional packet
     - ``STAT_PORT_FCS``
   * - Receive FIFO overflow
     - frame cut with an abort mark
     - ``STAT_PORT_OVERFLOW``
   * - Reset of either domain mid-frame
     - frame cut with an abort mark
     - ``STAT_PORT_RESET_ABORT``
   * - Match-table miss
     - frame dropped
     - ``STAT_PORT_MISS``
   * - Disabled channel or line
     - frame dropped
     - ``STAT_PORT_DISABLED``, ``STAT_CHAN_DISABLED``
   * - Duplicate
     - dropped before decode
     - ``STAT_CHAN_DUPLICATE``
   * - Overlap with admitted or buffered data
     - trimmed before decode
     - ``STAT_CHAN_TRIMMED``
   * - Channel at its ahead cap
     - hole declared at once
     - ``STAT_CHAN_CAP``
   * - Ahead buffer full
     - packet dropped, its range becomes a hole
     - ``STAT_CHAN_BUFFER_FULL``
   * - Match table full on insert
     - insert refused with ``HOST_FULL``
     - ``STAT_MATCH_FULL``
   * - Malformed message length, count or early frame end
     - rest of the packet handled as an abort. A frame cut by an abort mark (FCS error, FIFO overflow or reset) is counted by its port counters only, never in ``STAT_CHAN_MALFORMED``.
     - ``STAT_CHAN_MALFORMED``
   * - Ignore action, unmapped key, price overflow
     - message skipped, counts as applied
     - ``STAT_CHAN_SKIPPED``
   * - Replay outside an open record or out of order
     - replay packet dropped
     - ``STAT_CHAN_REPLAY_DROP``
   * - Replayed message of an old epoch or a merge-stale channel
     - message dropped in the book
     - ``STAT_CHAN_REPLAY_STALE``
   * - Replay for a disabled or absent channel
     - replay packet dropped
     - ``STAT_REPLAY_NO_CHAN``
   * - Book initializing or ``ACCEPT`` clear
     - ``rx_tready`` low
     - none
   * - Frame in progress at a core reset
     - rest of the frame dropped after initialization
     - ``STAT_INIT_DROP``
   * - No free gap record
     - range abandoned with cause ``NO_RECORD``
     - none

FCS errors after publication
----------------------------

Frames are processed cut-through, because store-and-forward would add up to a frame time (about 290 core cycles for 1,500 bytes) to every message but the last. An FCS error arrives with the last beat, after earlier messages of the frame may already have produced records. Those records cannot be recalled. The delivered messages stand and count as applied, the token of the late abort makes every side of the channel stale, and the undelivered rest becomes a hole that the other line can fill.

Requests that meet
==================

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Meeting
     - Outcome
   * - Host table write and a lookup of the same entry
     - A lookup made before the command is issued sees the old entry, one made after ``BUSY`` clears sees the new entry, and one in between sees either, never a mix. During a ticker insert no lookup misses a key that is present.
   * - Replay and live writes on one side
     - The replay rule decides. The final state of the side is the same in either order, only the records between differ.
   * - Sweep step and update on one instrument
     - Serialized in the book with hazard forwarding. The order is free and the final state is the same.
   * - Two operations on one instrument back to back
     - Equivalent to applying them one at a time in book order.
   * - Packets of one channel on two ports
     - Decided in either order, with the same sequences applied.
   * - Hole declaration and fill in one cycle
     - The exact expiry rule decides (`Wait window`_).
   * - Expiry of many channels in one cycle
     - Each channel's fills are judged against its own ``t0 + W`` (`Wait window`_).
   * - Expiry of a hole and a new hole on the same channel
     - The expiry declares nothing, and the new hole waits its own window.
   * - Token and admitted replay of one channel
     - Replay admitted before ``hfh_gap`` takes the token's hole event reaches the book before or after the token. After a FLIP or MERGE the epoch check drops it. New replay waits until the outcome is processed.
   * - Two replay packets of one channel
     - The second waits at the port after its first beat until the first has reached ``hfh_split`` whole or has been reported cut short.
   * - Two channels' passes on one instrument
     - One sweep step serves both.
   * - Session change during a sweep pass
     - The session token merges (``OUTCOME_MERGE``), unless ``fresh`` is set.
   * - Update of a dirty instrument
     - Updates the stored view and trigger and sends nothing until the reissue.
   * - Host book read and an update of one instrument
     - The read returns the entry before or after the update, never a mix.
   * - Interrupt cause and W1C clear of the same bit
     - The bit stays set.
   * - AXI4-Lite read and write of one register together
     - The read returns the old or the new value.
   * - Table command while ``BUSY``
     - SLVERR, ignored.
   * - Counter read and increment
     - An increment pulsed by the cycle in which the read address is accepted is included. A later one is served in either order.
   * - ``CHAN_NEXT_LO`` or ``CHAN_STATE`` read and packets of the channel
     - The read is ordered with the channel's engine operations and returns ``next`` from between two of them.
   * - Token outcome and a held record sink
     - The token's events wait for the earlier records.
   * - Declaration and a full event FIFO
     - The declaration waits for a slot.

Performance targets
===================

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Target
     - Requirement
   * - Throughput
     - With A and B copies on all four ports and 24-byte messages back to back at line rate, no ingress drop over 100,000 messages per seed.
   * - Latency
     - At most 40 core cycles from the receive-FIFO write of a message's last word to its record's ``tvalid``, with the sink ready. The test prints the distribution.
   * - Recovery
     - After a gap at 50% offered load, every affected record reissued within 40,000 core cycles.
   * - Area
     - At most 136 bits per venue entry, and under 120,000 standard cells outside the macros at full size.

The book takes one operation every two core cycles (300 million a second). Two unique streams of 24-byte messages at 25 Gb/s come to at most 260 million. Duplicates never reach decode, and the merged stream carries 128 bits a cycle (76.8 Gb/s) for at most 50 Gb/s of unique payload.

With the A and B lines packetized differently, a later packet's overlapping head crosses the merge before ``hfh_split`` drops it, and in the worst case every unique byte crosses twice. The block then sustains 19.2 Gb/s of UDP payload per port on all four ports, a quarter of the merged stream, with no ingress drop (``top_packetized_rate``).

Latency budget
--------------

Latency is measured in every-change mode from the receive clock edge that writes the beat holding a message's last byte to the first core edge with ``rec_tvalid`` high for that message's record, rounded up to whole core cycles. Messages that wait for earlier sequences of their own channel (a hole, the release after it, a packet stored behind a deferred item, or a late-abort token) and replayed messages are outside the target, and the latency tests report them separately. The test compares its distribution against this budget and prints first messages of a packet separately.

The receive crossing takes one cycle more than a flop FIFO would, because the FIFO words sit in a two-clock register file whose read is registered. Framing takes three cycles because merged beats are registered ahead of the length scan to meet the core clock, and the message is extracted beside the framer step.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Stage
     - Unit
     - Core cycles
   * - Crossing and timestamp
     - ``hfh_rx``
     - 5
   * - Header parse and realignment
     - ``hfh_hdr``
     - 2
   * - Header capture and word pairing
     - ``hfh_arb``
     - 3
   * - Merge
     - ``hfh_arb``
     - 1
   * - Framing
     - ``hfh_split``
     - 3
   * - Type lookup, extraction and normalization
     - ``hfh_fld``
     - 4
   * - Instrument map, beside the normalization
     - ``hfh_sym``
     - 1
   * - Book, slot wait included
     - ``hfh_book``
     - 8
   * - Record formatting
     - ``hfh_out``
     - 2
   * - Packing wait where a message ends early in a 128-bit beat
     - ``hfh_arb``
     - up to 3
   * - Total
     -
     - 32

The header decision must be ready before the first message's last word arrives, which leaves about four core cycles after the count field. The decision therefore starts from the raw word that carries the count field. The engine takes one header a cycle, so four headers that arrive together are decided within four cycles. A deferred message (buffer release or replay) enters the merge only on credit from the message pipeline, so a live message waits behind at most one of them.

Recovery budget
---------------

Recovery is measured from the ``EVENT_DECLARED`` of a single gap to the last SWEEP record of the pass it started. A pass takes 8,192 sweep steps of one book slot each. At 50% offered load at least half of the slots are idle, so a pass takes at most ``4 × (8,192 + N)`` core cycles, where ``N`` is the number of messages released from the ahead buffer after the hole. The target therefore holds while ``N`` is at most 1,700. The full ahead share of 56 pages holds at most ``14,336 / L`` messages of ``L`` bytes, which is below 1,700 for messages of 9 bytes or more, so the target holds for any window and cap the registers allow. A double gap that merges takes up to two passes and is outside the target.

Invariants
==========

1. Every sequence number of every channel is either applied exactly once or reported in exactly one gap range. In the terms above, every sequence number is applied at most once, declared ranges never overlap, and a number that is never applied lies in exactly one reported range. A reported range is the range of an ``EVENT_DECLARED`` or of an ``EVENT_ABANDONED`` with cause ``OLD_SESSION``.
2. Each record equals the maximum bid and minimum ask over the live, non-halted venue sides with nonzero size after the sequence it names.
3. After a gap event, no record shows that channel's sides as live until they are refreshed.
4. A replayed message never overwrites a side that live traffic refreshed after the gap.

The reference model checks each record against its sequence ledger and venue books, including the epoch, merge-stale and fresh state of every channel.
