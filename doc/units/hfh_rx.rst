======
hfh_rx
======

Each receive port has its own ``hfh_rx``. The receive side takes the MAC's AXI4-Stream on ``rx_clk`` and writes every beat it keeps into a 512-entry FIFO. The core side reads the FIFO on ``clk``, stamps each frame with ``time_now`` and hands the beats to ``hfh_hdr``. The MAC is never held off by the core side. ``s_axis_tready`` is low only while either domain is in reset or the flush after a reset is in progress, and while ``accept_enable`` is low.

The FIFO is the only place a port waits, for its header decision or for its channel's turn in ``hfh_arb``. A live packet waits at most for the other line's packet of its channel, one maximum frame, so the FIFO must hold one maximum frame of wait and the waiting frame itself. We size it as follows:

* IPv4 limits the total length to 1,500 bytes, so a frame with a VLAN tag is at most 1,518 bytes without its FCS, or 190 beats.
* At 25 Gb/s a beat arrives every receive cycle, so the frame takes 486 ns, or 292 core cycles at 600 MHz.
* The waiting frame and one maximum frame of wait come to 380 beats. The receive side sees reads up to about 5 cycles late through the pointer crossings, and one slot is kept for a close entry.
* The Gray pointers need a power of two, so the FIFO has 512 entries. After the wait the core side reads a beat a cycle against 0.65 written, so the backlog of 380 beats drains in about 1,100 core cycles.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 25 10 25 40

   * - Port
     - Dir
     - Type
     - Notes
   * - ``clk``, ``rst_n``
     - in
     - ``logic``
     - core clock and reset
   * - ``rx_clk``, ``rx_rst_n``
     - in
     - ``logic``
     - receive clock and the port's own asynchronous reset
   * - ``s_axis_tdata``
     - in
     - ``logic [63:0]``
     - byte 0 in bits 7:0
   * - ``s_axis_tkeep``
     - in
     - ``logic [7:0]``
     - all ones except on the last beat, where the valid bytes start at byte 0
   * - ``s_axis_tlast``, ``s_axis_tvalid``
     - in
     - ``logic``
     -
   * - ``s_axis_tuser``
     - in
     - ``logic``
     - FCS error, read on the last beat only
   * - ``s_axis_tready``
     - out
     - ``logic``
     -
   * - ``time_now``
     - in
     - ``time_t``
     - core-clock PTP time
   * - ``accept_enable``
     - in
     - ``logic``
     - core side, low while the book initializes
   * - ``beat_valid``, ``beat_ready``, ``beat``
     - out, in, out
     - ``rx_beat_t`` (type parameter ``beat_t``)
     - to ``hfh_hdr``
   * - ``stat_inc``
     - out
     - ``stat_inc_t [4:0]``
     - one lane per counter, see below

Parameters are ``CFG``, ``beat_t``, ``PORT`` (0 to 3) and ``DEPTH`` (512, a power of two from 8).

Crossing
========

An entry is 75 bits: data, keep, last, an FCS error bit and an overflow bit. The write and read pointers are 10-bit Gray counters that cross through ``hfh_sync``. On the receive side every Gray copy is registered one receive edge after the binary count it follows, so a word is written a receive cycle before its pointer is shown. The reason is given under `Resets`_. The storage is four banks of 128 words in two-clock register files (eight ``fakeregfile_128x64`` macros), written on ``rx_clk`` and read on ``clk`` at the read pointer. An entry is read only after its write pointer has crossed, so it is stable when read. The bank of the word shown is held one-hot, so the output mux is an and-or of the four banks.

The register file output is the output beat. A word is read when the FIFO holds one and the beat shown has been taken or none is shown, and the output holds until the next read. There are no head or output registers on the core side, and ``beat_ready`` reaches only the read enable and the read pointer.

Three Gray counters cross beside the pointers:

* frame starts written (7 bits), from which the core side takes stamps,
* frame starts read (7 bits), returned to the receive side,
* frames dropped or cut by overflow (4 bits), counted on the core side.

When the crossed frame-start count moves, the core side writes ``time_now`` into a 64-entry stamp register file (one ``fakeregfile_64x64``), one stamp a cycle. The stamp is read together with the frame's first word, and its register file output then holds, so every beat of the frame carries the stamp, a close beat included. The count and the write pointer are shown on the same receive edge, so the stamp is taken at a fixed synchronizer delay after the first beat is written, whatever ``beat_ready`` does. In simulation the stamp is the core time three or four cycles after the write. The core clock must be at least as fast as the receive clock, because the counters are followed one step a cycle.

With an empty FIFO and ``beat_ready`` high, ``beat_valid`` rises four or five core clock edges after the receive edge that writes a beat, and one edge later for the first beat of a frame, which waits one cycle for its stamp to be written.

Overflow and FCS errors
=======================

The receive side works from a fill level that can only overstate the truth, and it keeps one slot spare for a close entry:

* A first beat is written only when fewer than 511 entries are in use and fewer than 64 frames have an unread first beat. Otherwise the whole frame is dropped.
* A later beat is written when fewer than 511 entries are in use, or when it is the frame's last beat. Otherwise the spare slot takes a close entry and the rest of the frame is dropped.
* A close entry has keep 0, last and the abort mark, so ``hfh_hdr`` always sees the frame end.

Each dropped or cut frame counts once as an overflow. The core side reads about 1.5 beats for every beat written, so with the sink ready nothing is lost. The limit of 64 waiting frames is reached before the FIFO fills only by frames shorter than 8 beats, which are runts that ``hfh_hdr`` drops anyway.

``s_axis_tuser`` on the last beat sets ``aborted`` on that beat. Its data and keep pass unchanged, because the frame has already started to flow.

Resets
======

Either reset holds the receive-side FIFO logic until both are released. It is held through ``hfh_reset_sync`` on ``rst_n & rx_rst_n``, so a pulse of any length asserts it at once and it stays held for at least two receive edges after release. The write pointer, the frame-start, drop and orphan counts and their Gray copies take only the core reset, through a reset synchronizer of their own on ``rx_clk``. After a receive reset they are cleared in a handshake with the core side, because the core side samples them and a clear to zero is not a Gray step.

The core side holds its read side with ``read_rst_n``, a reset synchronizer on ``clk`` fed from the crossed ``rx_live``. It covers the read pointers, the stamp and drop tallies and the synchronizers of the write-side counts, and while it is asserted no word is fetched, no stamp is written and no drop is counted. The output stage (the beat shown, the close beat and the statistics lanes) takes only ``rst_n``. It keeps running through a receive reset and sees ``read_rst_n`` change just after a core edge, like a registered signal.

A receive reset runs through these steps:

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Step
     - Receive side
     - Core side
   * - 1
     - ``rx_rst_n`` falls. ``s_axis_tready`` and ``rx_live`` fall at once, and the Gray copies stop following the counts.
     -
   * - 2
     -
     - ``rx_live`` is seen low, and ``read_rst_n`` asserts. A frame begun at the output is closed.
   * - 3
     - ``read_rst_n`` is seen asserted. The counts and their Gray copies are cleared, and ``rx_live`` rises one edge after the clear once the receive reset is released.
     -
   * - 4
     -
     - ``rx_live`` is seen high, and ``read_rst_n`` releases two edges later. The synchronizers then sample counts that were cleared at least one receive period before ``rx_live`` rose.
   * - 5
     - The release of ``read_rst_n`` is seen, and ``s_axis_tready`` follows ``accept_enable`` again.
     -

Every step waits for the one before it to cross, so the order does not depend on the skew between two crossings or on how fast a synchronizer resolves. A few cases need care:

* A beat taken at the receive edge where a reset lands can be counted without its register file write, because the reset reaches the write enable and the counter at slightly different times. The Gray copies follow one edge late and are frozen by then, so that beat is never shown to the core side. This costs one receive cycle of latency on every beat.
* If a reset arrives while the core side still shows the hold of the previous one, the receive side does not clear on that old hold. It waits for the release and a new hold.
* The read pointers cross back and jump to zero in step 2. The receive side holds its synchronizers of them in reset until step 5 and for two edges after, and meanwhile counts nothing as read, which can only overstate the fill level.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Event
     - Receive side
     - Core side
   * - ``rx_rst_n`` low
     - FIFO logic and frame tracker reset, ``s_axis_tready`` low until step 5. The MAC must share this reset, because the first beat after it is taken as a start of frame.
     - read side held two to three cycles later until step 4. A frame already begun at the output is closed with an empty aborted beat before any new data, and counted as a reset abort. Beats read before the hold are genuine beats of that frame. The close beat shows the data of the word before it with keep 0.
   * - ``rst_n`` low
     - FIFO logic and counts reset and ``s_axis_tready`` low. The frame tracker keeps running, so the rest of a frame the MAC was sending is dropped and the next start of frame is taken. The handshake then runs from step 3.
     - everything reset. No close beat is sent, because ``hfh_hdr`` is reset with it.
   * - ``accept_enable`` low
     - ``s_axis_tready`` falls within three receive edges. The FIFO is kept and a frame in progress resumes when the MAC is let go.
     - unaffected

Statistics
==========

.. list-table::
   :header-rows: 1

   * - Lane
     - Counter
     - Pulsed when
   * - 0
     - ``STAT_PORT_FRAMES``
     - a first beat is handed to ``hfh_hdr``
   * - 1
     - ``STAT_PORT_FCS``
     - a last beat with an FCS error is read for ``hfh_hdr``
   * - 2
     - ``STAT_PORT_OVERFLOW``
     - a frame was dropped or cut by overflow
   * - 3
     - ``STAT_PORT_RESET_ABORT``
     - the core side closes a frame after a receive reset
   * - 4
     - ``STAT_INIT_DROP``
     - the rest of a frame in progress at a core reset was dropped

Size and timing
===============

``make timing-hfh_rx`` synthesizes one port alone at full size. It gives 1,357 ASAP7 cells outside the macros, against a budget of 1,500, with nine register file macros (eight for the FIFO and one for the stamps) and a worst setup slack of +849 ps at the slow corner. The worst path runs from a FIFO register file output through the frame-end test and the read enable to the frame-start counter returned to the receive side.

Verification
============

``make unit-hfh_rx`` runs ``tb_hfh_rx`` on seeds 1 to 3 from random initial state. A MAC model sends numbered frames, each beat carrying its frame and beat number, with random lengths, gaps, partial last beats and FCS errors. The checker follows every output frame against what was sent.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Phase
     - Checked
   * - clean traffic, line rate with 75% ready
     - every frame whole and in order, abort mark equal to the FCS error, no overflow counted
   * - 1,518-byte frames back to back at line rate, the sink held for 584 core cycles (the frame itself and one maximum frame of wait) at 6 frame starts
     - every frame whole, no overflow counted (the same phase cuts a frame with 256 entries)
   * - bursts of 0 to 40% ready
     - every frame whole, cut by a close beat, or absent, and overflows counted equal cut plus absent (42 to 65 cut and 32 to 41 dropped a seed)
   * - 24 receive resets and 24 core resets in mid-traffic, 8 receive reset pulses shorter than a receive cycle
     - no stale beat, every frame begun after a reset arrives whole, reset aborts counted equal the close beats seen, the waiting beat moves in the first cycle ``s_axis_tready`` is high
   * - 72 receive resets in 20-beat frames (four messages), from the cycle after beat 1, 3, 5, 8, 12 or 15, held 4 to 15 receive cycles, the next frame offered in the first cycle after release, with the route of ``rx_live`` into its synchronizer 600 ps late for 36 resets and 1,700 ps late for the other 36
     - as above, with no overflow or initialization drop counted. The delay is a copy of ``rx_live`` forced onto the synchronizer input. 600 ps is within the crossing constraint, and 1,700 ps stands for a synchronizer that resolves a cycle late
   * - core resets at a frame boundary with the next beat waiting
     - that frame arrives whole
   * - ``accept_enable`` pulses
     - ``s_axis_tready`` low within three receive edges, no frame lost
   * - all phases
     - stamp 1 to 5 core cycles after the first beat's write (3 or 4 in every case seen), ``s_axis_tready`` low in reset and up within 20 receive edges of a release, the unit's assertions

A frame must have arrived 480 core cycles after it was sent, once the sink is ready again. All three seeds pass. The late crossing phase closes 30 or 31 open frames at each delay, and ``s_axis_tready`` rises at most 11 receive edges after a reset is released.
