=========
hfh_sweep
=========

The sweep owns one walk pointer over the instruments and offers one step at a time to the book, which grants it only in a slot that nothing else waits for. After reset the pointer walks every instrument once with ``init`` set, and the book writes the reset entry to every bank. The walk takes one slot per instrument, so at least 16,384 cycles in the full build and 2,048 in the reduced build. The pointer then rests at instrument 0.

Stale passes
============

A flip in the book arrives as ``pass_start``. From then on every step carries the channel in its mask, and the pointer moves on whenever the book grants a step and any pass runs.

* A pass starts at the first step issued after the sweep sees ``pass_start``. When a step is granted in that same cycle, the pass starts at the step after it.
* A pass ends after exactly one step for every instrument, when the pointer comes back to its start. The channel leaves the mask at once and its end is offered on ``pass_end``.
* Several channels share the pointer. A channel whose pass starts later simply ends later.

Because every step carries every running pass, passes end in the order they start. The sweep therefore keeps no start per channel. Passes that start before the same step share their start and gather in an open group, a channel mask. At the next step the group is queued with the pointer as its start. The oldest queued group ends at the step that brings the pointer back to its start, and all its channels leave the mask together. The queue sits in a register file whose read port holds the oldest group. A group is queued at least two steps before it can end, so the next one is always read in time.
The mask is fixed when a step is granted, so a step already in the book's pipeline when a flip lands does not count for the new pass. Those instruments come round again at the end of the pass. This is why the book can apply steps with the epoch of their merge cycle and still see every side of the channel once.

Pass ends wait in a flag per channel. The lowest waiting channel is offered, and the offer is held until the book takes it, because a lower channel can finish while a higher one waits. The book takes a pass end in a read cycle and may answer it at once with a new ``pass_start`` for the same channel, which is the follow-up flip of a merged pass.

A waiting step keeps its instrument and ``init`` bit. Its mask can gain a channel that starts while it waits, and never loses one.

State
=====

.. list-table::
   :header-rows: 1

   * - Register
     - Size (full build)
     - Reset
   * - initialization walk running
     - 1
     - 1
   * - walk pointer
     - 13 bits
     - 0
   * - sweeping channels
     - 64 bits
     - 0
   * - open group
     - 64-bit mask and a valid bit
     - 0
   * - queued groups
     - 64 × 77 bits in two ``fakeregfile_64x64``, with pointers and a count
     - pointers and count 0
   * - pass ends waiting
     - 64 bits
     - 0

The queue holds one group for each channel at most, because a channel is in one pass at a time. Channels past ``CFG.channels`` have no state.

``make timing-hfh_sweep`` gives 1,379 cells outside the two register files and a worst setup slack of 774.1 ps at 600 MHz, against a line of 2,000 cells. Every output leaves a register. ``sweep_valid``, ``pass_end_valid`` and ``pass_end`` are loaded from the next state of the channel flags, which cost 115 cells over deriving them from the flags after the registers (1,264 cells, 888.8 ps), and the worst path now runs from ``pass_end_ready`` through the next ending flags into the ``pass_end`` register.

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
   * - ``sweep_valid``, ``sweep_ready``, ``sweep``
     - out
     - ``sweep_req_t``
     - step to the book: instrument, ``init``, and the mask of channels whose pass covers it
   * - ``pass_start_valid``, ``pass_start``
     - in
     - ``pass_start_t``
     - a flip in the book, never for a channel whose pass runs or waits to end
   * - ``pass_end_valid``, ``pass_end_ready``, ``pass_end``
     - out
     - ``chan_t``
     - end of a channel's pass

Verification
============

``tb_hfh_sweep`` grants steps at random with 15% or 80% of cycles ready, starts passes on random channels, answers some pass ends with a new pass at once and resets the unit twice in mid-pass. It checks that the walk covers every instrument in order, that each pass covers every instrument exactly once with no gap in its run, and that its end comes only then. ``make unit-hfh_sweep`` passes on seeds 1, 2 and 3 with about 5,300 passes each. ``tb_hfh_book`` also runs the unit against the book.
