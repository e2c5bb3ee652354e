========
hfh_book
========

The book keeps one 133-bit entry per instrument and venue, and the last consolidated view and latest trigger of each instrument in two banks of their own. A venue entry is split at the last whole 39-bit macro column. The first 117 bits sit in the venue's own bank, and the remaining 16 bits of all eight venues sit side by side in one shared bank. Every bank is a single-port RAM behind ``hfh_ram_sp``. The core clock is split into two-cycle slots. A slot starts in an even cycle, in which one operation is granted and all venue banks are read for its instrument. Odd cycles are write cycles. One operation therefore enters every two cycles, which is 300 million a second at 600 MHz.

Every operation with an instrument reads all venue entries of it, applies the read-time liveness check to each side, runs the compare tree and produces a fresh view. An update, a reissue, a host read and a sweep step differ only in what they change and in what they send.

Pipeline
========

Cycle numbers count from the grant, which is always in an even cycle. The port that gets the slot is chosen in the odd cycle before it (Operations).

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Cycle
     - Stage
     - Work
   * - 0
     - read
     - handshake on the one ready port, read of the eight venue banks and the shared bank, hazard lookup against the row merged in the cycle before
   * - 1
     - merge
     - state fields from the bank outputs or the row register, liveness from ``E[c]`` and ``merge_stale[c]``, the operation applied to its venue entry, sweep marking, quoted bit of each tree leaf, token outcome and epoch update, row register loaded
   * - 2
     - tree 1
     - first two tree levels on the bid leaves, bid sizes taken
   * - 3
     - write, tree 2
     - venue banks written where the row changed, the shared bank written if any venue changed, trigger bank written if a message was taken, first two tree levels on the ask leaves, last level and sum of the bid, ask sizes taken
   * - 4
     - tree 3
     - last level and sum of the ask, consolidated and trigger banks read, hazard lookup against the result of the cycle before
   * - 5
     - result
     - consolidated bank output or the forwarded entry, trigger bank output, locked and crossed, change check against the stored view, record and dirty decision, ``rec_credit`` sampled
   * - 6
     - out
     - record, marker, dirty push or read response leaves
   * - 7
     - write
     - consolidated bank written

Reset clears every ready and leaves the book in a write cycle, so the first read cycle is the second cycle after it. The venue and trigger banks are written in cycle 3 and the consolidated bank in cycle 7, all odd. The merge and the result take their data straight from the bank outputs in the cycle after the read, before the write at the end of that cycle. So no bank output has to survive a write or an idle cycle. The consolidated bank is read in cycle 4 instead of cycle 0, so that its read and its write are only three cycles apart, as for the venue banks.

Each stage carries only what the stages after it use. The venue row lives in one register, the row register, from the merge to the bank write. The tree reads its leaves from it in cycles 2 and 3. After the tree, only the two best nodes go on. The trigger of a message (channel, sequence and stamp) goes through two plain registers to the trigger bank write in cycle 3. From there the record takes it from the trigger bank output in cycle 5, so it rides through no stage register. The stage registers between merge and result carry only the kind, the instrument, the token channel and outcome, the stale-venue mask and a few flags. A record leaves six cycles after its grant. With one cycle of slot wait and the handshake from ``hfh_sym``, the book takes eight cycles of the latency budget. A message that first reaches the port in a read cycle waits one more slot when that slot was given to another port, or was not offered to messages (Operations).

One compare tree serves both sides. It ranks by price only, and each node carries a valid bit, a 36-bit price and an eight-bit venue mask. Equal prices merge by or-ing masks, and a child that does not pass adds an empty mask. The leaves take their prices from the row register, which holds an operation for the two cycles after its merge, so the first two levels rank the bid leaves in cycle 2 and the ask leaves in cycle 3. Only the quoted bits of the leaves have registers of their own. The last level runs one cycle behind on the registered second-level nodes, and its mask selects the sizes that one eight-term sum adds up to 27 bits. Synthesis builds that sum as a carry-save tree with one carry chain. The row register has moved on when the ask finishes in cycle 4, so the sizes of the side being summed are taken into a register of their own in the cycle before. The bid result is held over cycle 4. The tree has seven rankers and one adder in all, where the architecture notes planned a tree of seven comparators with an adder in each for every side.

The tree keeps its own copies of the slot phase for its leaf and size selects, its rank order and its held result. A single phase register reached the leaf selects at the end of a long buffer chain before placement, and the first two levels missed the period by 80 ps.

A host read ranks only its own venue. Its leaves are marked quoted whatever their liveness, so the tree passes that venue's prices and sizes on, and the view in the record register holds them when the response is read in cycle 6. The state fields and the read-time liveness of the venue are taken at the merge.

Hazard forwarding
=================

Because a row is written two cycles after its merge, after the next operation has read the banks, only the operation one slot ahead can be missing from a bank read. The hazard table therefore has two entries, one in front of each write port. For the venue banks the entry is the row register with the instrument and the mask of banks to write. For the consolidated bank it is the stored form of the entry (view and dirty bit) with its instrument. Each entry is held whether or not any bank changed, so a forwarded entry is always the current one.

The merge decides only on the state fields of a venue entry (the three state bits of each side, ``halted`` and ``channel``, 13 bits) and on whether each size is zero. A price and size pair is either replaced whole or kept. So the merge gives one write select per side and venue, and the row register takes the new quote, the bank output or its own value through one three-way select. A forwarded quote never leaves the register, and only the 104 state bits and the 16 zero-size flags go through a forward select.

* In cycle 0 the instrument being granted is compared with the instrument merged in the cycle before. On a match the state fields and zero-size flags come from the row register in cycle 1, and every quote the operation does not replace stays in the register instead of being loaded from the bank.
* In cycle 4 the instrument is compared with the one whose result was in the cycle before. On a match the table's consolidated entry is used in cycle 5.

The trigger bank needs no entry. An operation writes it in cycle 3 and reads it in cycle 4, and the next operation of the instrument writes it only in its own cycle 3, after that read. The read therefore returns the trigger as the operation left it.

The whole row as the operation saw it and as it left it (``merge_entries`` and ``entries_next``) is built in the top level only for the assertions and the proofs, and synthesis removes it. The hazard table gives only its forward flag for this, because a port carrying the whole row kept its selects in the flow's hierarchical synthesis. An assertion checks that the row register equals ``entries_next`` after every merge.

The shared bank is written with every venue's leftover bits whenever any venue of the instrument changes. The venues that did not change write back what the merge read, which forwarding keeps current.

Tokens and ``ACT_IGNORE`` messages name no instrument. They skip the banks and never forward.

The architecture notes planned a table of about four entries with forwarding at the merge stage. Writing each bank as soon as its data is final cuts that to one entry per bank group and keeps row storage out of the later stages. The book pipeline model found that an entry must stay in the table for one slot after its write when the write comes late in the following slot. Here the write lands in the very cycle in which the next operation takes the forwarded row, and the operation after that reads the bank after the write, so the one-entry table covers that case.

Operations
==========

The slot is given in the write cycle before it, to the first of these that is waiting in that cycle:

1. a message, or a token that may be granted (below), from ``hfh_sym``,
2. a host read from ``hfh_csr``, while none is outstanding,
3. a reissue from ``hfh_out``,
4. a sweep step from ``hfh_sweep``.

Only the port that gets the slot is ready in the read cycle, and the readies are registers, so no ready depends on an input of its own cycle. Every port keeps its valid and request while it waits, so the chosen operation is taken in that read cycle. When no port is waiting and a token may be granted, ``upd_ready`` is offered anyway, and a message or token that arrives in the read cycle is taken at once. Any other request that arrives in a read cycle is first seen waiting in the next write cycle. A message that arrives in a read cycle therefore waits one slot when a sweep step, reissue or host read was waiting before it, or when a token is in flight or ``marker_credit`` was low in the write cycle. Among waiting requests the order is the priority above, and the book still takes one operation every two cycles while any port waits.

A host read has only one request outstanding, so it cannot starve reissues. Until ``init_done`` only sweep steps are taken, and ``hfh_sweep`` sends only initialization steps then.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Operation
     - Venue banks
     - Consolidated entry and output
   * - quote, clear, halt
     - the named sides written (see below)
     - view and trigger stored, record by the channel's mode
   * - replay
     - as a quote, or nothing when refused or dropped
     - as a quote when taken, view stored only when dropped
   * - ``ACT_IGNORE``
     - none
     - none, clears ``fresh[c]``
   * - token
     - none
     - outcome marker
   * - reissue
     - none
     - view stored, dirty bit cleared, CONFLATED record
   * - host read
     - none
     - none, read response
   * - sweep step
     - stale marking for channels in the step's mask
     - view stored, SWEEP record if a side changed
   * - initialization step
     - every venue entry reset
     - entry cleared

A live write sets ``stale = 0``, ``tag = E[c]`` and ``replayed = 0`` on each side it writes. A side clear writes price 0 and size 0. A halt writes both sides with price 0 and size 0 and sets ``halted`` to the message's halt value. Any quote or clear that writes clears ``halted``. A write from a channel other than the entry's sets ``stale`` on every side it does not write and moves the entry to the writer.

A replayed message is dropped when its epoch stamp differs from ``E[c]`` or ``merge_stale[c]`` is set, and ``STAT_CHAN_REPLAY_STALE`` is counted. Otherwise it is refused whole when any side it names has ``stale == 0``, ``tag == E[c]`` and ``replayed == 0``, where ``c`` is the entry's own channel. This test has no merge-stale term, because a side that a merge-stale channel wrote live is still newer than any replay, even though it is not shown live. A replayed write sets ``replayed = 1``. A refused replay counts as taken, so it still clears ``fresh[c]``, moves the trigger and can send a record.

Epochs and passes
=================

``E[c]``, ``merge_stale[c]``, ``fresh[c]`` and a pass-running bit are flops for each built channel, reset to zero. They are read and written only in the merge cycle, so every operation sees the state left by the operations granted before it.

.. list-table::
   :header-rows: 1

   * - Event in the merge cycle
     - Effect
   * - token, ``fresh[c]`` set
     - REUSE
   * - token, pass running
     - MERGE, ``merge_stale[c]`` set
   * - token otherwise
     - FLIP, ``E[c]`` flips, ``fresh[c]`` and pass running set, pass start to ``hfh_sweep``
   * - message of ``c`` taken
     - ``fresh[c]`` cleared
   * - pass end of ``c``
     - pass running cleared, and if ``merge_stale[c]`` is set: ``E[c]`` flips, ``merge_stale[c]`` clears, ``fresh[c]`` and pass running set, pass start

A pass end is taken only in a read cycle, and every merge falls in a write cycle. It takes effect at the end of that cycle, so it is ordered after every operation granted before it and before the operation granted in the same cycle. This matters because a step of the pass granted just before the end must still see the old epoch.

A flip of a pass end reaches ``hfh_sweep`` one cycle later, and the sweep adds the channel to the masks of steps it issues from then on. A step already granted keeps the mask it was granted with, so it does not count for the new pass, and the pass still takes exactly one step per instrument.

The token outcome leaves as a marker (``book_rec_t.marker = 1``) in order with the records. ``hfh_out`` counts markers only as they arrive, so the book keeps at most one token between grant and output, and grants a token only when ``marker_credit`` was high in the write cycle before the slot. A credit sampled a cycle early is safe, because no other marker is on its way while no token is in flight, and ``hfh_out`` asks for two free entries. A token can wait up to eight cycles behind another, which delays the messages behind it as well. Tokens are rare, so we accepted this.

Records and conflation
======================

The result stage stores the new view in the consolidated entry for every operation but a host read. A taken message also stores its channel, sequence and stamp as the latest trigger.

* An UPDATE or REPLAY record is needed for every taken message of a channel in every-change mode, and otherwise only when the view differs from the stored one.
* A SWEEP record is needed when the step changed a side, whatever the mode.
* A CONFLATED record is always sent for a reissue, because ``hfh_out`` asks for one only with a slot reserved for its answer.

A needed record is sent when ``rec_credit`` is high in the result cycle and the dirty bit is clear. Otherwise the dirty bit is set, nothing is sent, and the instrument is pushed to the dirty FIFO only if the bit was clear. A reissue clears the bit and sends the current view with the stored trigger. So the FIFO never holds an instrument twice, and once the sink drains every dirty instrument's latest view is sent.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 26 8 22 44

   * - Port
     - Dir
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - in
     - logic
     - core clock, active-low asynchronous reset
   * - ``upd_valid``, ``upd_ready``, ``upd``
     - in
     - ``book_upd_t``
     - messages and tokens from ``hfh_sym``, ready only in read cycles after ``init_done``
   * - ``reissue_valid``, ``reissue_ready``, ``reissue_instrument``
     - in
     - ``inst_t``
     - reissues from ``hfh_out``
   * - ``book_read_valid``, ``book_read_ready``, ``book_read_req``
     - in
     - ``book_read_req_t``
     - host read from ``hfh_csr``, one outstanding
   * - ``book_read_done``, ``book_read_rsp``
     - out
     - ``book_read_rsp_t``
     - venue entry of the requested venue with read-time liveness, and the consolidated entry, seven cycles after the grant, from a register, valid in the cycle of ``book_read_done``
   * - ``sweep_valid``, ``sweep_ready``, ``sweep``
     - in
     - ``sweep_req_t``
     - steps from ``hfh_sweep``, only in slots left free
   * - ``pass_start_valid``, ``pass_start``
     - out
     - ``pass_start_t``
     - a flip, one cycle after the merge cycle that made it
   * - ``pass_end_valid``, ``pass_end_ready``, ``pass_end``
     - in
     - ``chan_t``
     - end of a channel's pass from ``hfh_sweep``
   * - ``rec_credit``
     - in
     - logic
     - ``hfh_out`` has room for a record sent in the next cycle
   * - ``marker_credit``
     - in
     - logic
     - ``hfh_out`` has room for a marker, sampled in the write cycle before a token's slot
   * - ``rec_valid``, ``rec``
     - out
     - ``book_rec_t``
     - records and markers, no ready
   * - ``rec_epoch``
     - out
     - logic
     - with a marker, ``E[c]`` as its token left it
   * - ``dirty_push_valid``, ``dirty_push_instrument``
     - out
     - ``inst_t``
     - instrument whose dirty bit went from 0 to 1
   * - ``conflate_valid``
     - out
     - logic
     - a record was due and is held back, counted by ``hfh_out`` as ``STAT_CONFLATED``
   * - ``stat_inc``
     - out
     - ``stat_inc_t``
     - ``STAT_CHAN_REPLAY_STALE`` of the dropping channel
   * - ``init_done``
     - out
     - logic
     - rises when the initialization step of the last instrument has been written

RAMs
====

.. list-table::
   :header-rows: 1

   * - Bank
     - Full build
     - Reduced build
   * - venue, one per built venue
     - 8,192 × 117, 12 ``fakeram7_2048x39``
     - 1,024 × 117, 4 ``fakeram_256x128``
   * - shared, 16 bits per built venue
     - 8,192 × 128, 12 ``fakeram7_2048x39`` and 32 ``fakeram_512x8``
     - 1,024 × 64, 4 ``fakeram_256x64``
   * - consolidated, view and dirty bit
     - 8,192 × 155, 16 ``fakeram7_2048x39``
     - 1,024 × 155, 4 ``fakeram_256x128`` and 4 ``fakeram7_256x32``
   * - trigger, 134 bits padded to 156
     - 8,192 × 156, 16 ``fakeram7_2048x39``
     - 1,024 × 156, 4 ``fakeram_256x128`` and 4 ``fakeram7_256x32``

``hfh_ram_sp`` chooses the macros, and the venue entry keeps the 133-bit layout of ``venue_entry_t``. In the full build the venue banks and the shared bank take 1,069 bits of macro width for eight 133-bit entries, or 133.6 bits per venue entry against the budget of 136. The shared bank is built with a read-mux weight (``MUX_BITS``), because the cheapest macros by storage alone would be 32 rows of ``fakeram_256x128`` behind a 32-way read mux of 128 bits. The full build has 172 macros in the book, against 384 when each venue bank held its own 16 bits in 32 ``fakeram_512x8``.

The consolidated entry of 299 bits is kept in two banks because its parts are written at different times. The view keeps its sums at 27 bits, which is enough for eight 24-bit sizes, so the view and the dirty bit fit in four 39-bit columns. The trigger bank is padded to four columns, because the cheapest fit by storage alone puts its last 17 bits in 16 rows of ``fakeram_512x8``. Together they take the eight columns of the single bank they replace, so the full build keeps its macro count. The reduced build has 16 macros for the two banks where the single bank had 8.

Size and timing
===============

``make timing-hfh_book`` synthesizes the unit alone at full size, flat, and times it before placement at the slow corner. The flow's own synthesis, which ``make synth`` and ``make pnr`` use, keeps the larger submodules apart. We ran it on the unit alone and timed the result before placement in the same way, before the port readies became registers and with the earlier unit SDC, which gave every port 20% of the period.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Plan
   * - cells outside the macros, ``make timing-hfh_book``
     - 21,814
     - 20,000
   * - cells outside the macros, flow's synthesis, full build
     - 22,225
     - 20,000
   * - cells outside the macros, flow's synthesis, reduced build
     - 18,849
     -
   * - worst setup slack at 600 MHz, ``make timing-hfh_book``
     - 40.3 ps, ``pass_end_valid`` to the ``fresh`` flag of channel 0
     - 0 or more
   * - worst setup slack at 600 MHz, flow's synthesis, full build
     - 176.8 ps, forward flag through the merge to the liveness of a host read
     - 0 or more
   * - worst setup slack at 600 MHz, flow's synthesis, reduced build
     - 186.7 ps, second tree level to the held bid result
     - 0 or more
   * - macros
     - 140 ``fakeram7_2048x39`` and 32 ``fakeram_512x8``
     -

Every output of the unit is driven by registers, and no path runs from an input to an output. The unit SDC lets an input arrive 40% into the period and asks an output to leave by 40%, so such a path has no budget. Each port ready is a register of its own, loaded in the write cycle with the grant of the next slot, and the one-hot readies select the granted operation and the bank read address without the valids.

The flow's synthesis of the unit alone divided its cells as follows at 21,523 cells. The venue bank grids are folded into the top level, because each is under the flow's keep size.

.. list-table::
   :header-rows: 1

   * - Part
     - Cells
   * - top level (grant, stage registers, result, record, the read muxes of the eight venue banks, about 2,000)
     - 6,146
   * - hazard table (row register with its three-way quote selects, consolidated entry, forward selects)
     - 5,159
   * - compare tree
     - 4,470
   * - epoch flags
     - 1,569
   * - owner flag lookups
     - 1,542
   * - merge
     - 1,326
   * - shared bank read muxes
     - 510
   * - trigger and consolidated bank read muxes
     - 801

We took these steps from 31,730 cells (flow's synthesis, +259.4 ps):

* One compare tree serves both sides and ranks by price only, and one carry-save sum adds the sizes under the final mask. The hazard table gives its forward flag instead of the whole forwarded row. This came to 25,845 cells, but the first two tree levels missed the period by 80 ps at the end of the phase register's buffer chain. With phase copies of its own in the tree it came to 25,370 cells and +260.4 ps.
* A host read takes its quotes through the tree and the record register instead of a select of one 133-bit entry out of the row and a register for it (22,898 cells).
* The epoch flags take all three events from one decoded channel, and the view no longer clears the sum and mask of an empty side. The flow's figure did not move (23,127 cells).
* The owner flags of all eight venues are looked up in one module, through the channel decoded in two halves. A lookup module per venue was folded back into the merge, because it is under the flow's keep size (22,050 cells).
* The epoch flags are kept inverted, which saved the inverter on each flag's port bit (21,523 cells, +213.1 ps). ``make timing-hfh_book`` and the reduced build were measured here.
* The bank read address is chosen without the token and marker-credit terms, because the layout of the reduced build had its worst path after placement from the update port through the grant to a venue bank address (+74.1 ps after repair). The flow's figure rose to 22,225 cells, although the change adds one 13-bit select. The epoch flags, which did not change, went from 1,569 to 1,992 cells in the same run, so the flow's figure varies by several hundred cells with edits elsewhere in the unit.

Tried and not kept:

* A compare written as one tree of greater and equal terms over the price bits, in place of a magnitude compare and an equality, saved about 45 cells in the shared tree.
* A ranker in a module of its own changed nothing.
* Taking each term of the sum with an and-or between the row register and a register of ask sizes, instead of a select before one register of sizes, made the tree 624 cells larger.

Earlier steps, which took the unit down from 39,259 cells:

* The RAM grid keeps its row select one-hot, so a four-row read mux costs about two cells a bit instead of seven.
* Prices and sizes no longer pass through the merge or a forward select. The row register takes each quote through one three-way select.
* The trigger has a bank of its own, written in cycle 3 and read in cycle 4, so no stage register, result select or forward select carries its 134 bits. The consolidated entry kept in the hazard table is its 155-bit stored form.
* Tree sums carry 27 bits, enough for eight 24-bit sizes, and widen to 32 bits only in the view.
* The early stage and the record registers load in every cycle, because they are read only in the merge cycle or with their valid.
* The slot phase is kept in two registers. With one, the port readies came at the end of the buffer tree of the wide enables and the worst slack was -32 ps.

Verification
============

``tb_hfh_book`` runs the book with ``hfh_sweep`` at 32 instruments, eight venues and eight channels, so that passes end often and instruments meet in the pipeline. A model written from the rules above applies each operation alone, in grant order, and predicts every record, marker, dirty push, read response, pass start and replay drop to the cycle. The testbench stands in for ``hfh_out`` with a dirty list that fails on a second push of one instrument. ``rec_credit`` is withheld for stretches of up to 2,200 cycles.

The directed tests run first:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``book_replay_epoch_stamp``
     - a flip and its pass, a live refresh, a second flip, then a replay stamped with the first epoch, which must be dropped and leave the side as it was
   * - ``book_reissue_after_flip``
     - a dirty instrument whose best venue's channel flips before the reissue, which must show that venue stale
   * - ``book_dirty_push_once``
     - 24 missed records give one push, a dirty instrument sends nothing with credit back, and a later miss pushes again
   * - ``book_replayed_halt``
     - a replayed halt over one live-refreshed side is refused whole, and over two stale sides it is applied
   * - ``book_fresh_reuse``
     - a second token right after a flip reuses the epoch, a token after a message merges, and the pass end flips again
   * - ``book_ce_forward_after_write``
     - a halt and a quote of one instrument one to four slots apart, where the quote must merge onto the halted entry
   * - ``book_ce_pass_wrap_in_flight``
     - an instrument written while its channel is merge-stale must be swept by the follow-up pass, which takes one step per instrument
   * - ``book_shared_bank_burst``
     - every venue of one instrument quoted by its own channel, then six updates of it in back-to-back slots across venues while the best venue clears both its sides, with each venue entry and the view read back
   * - ``book_replay_merge_stale_owner``
     - channel b flips, merges and then quotes two instruments that channel a wrote, and a replays both after its own flip, one in the next slot (forwarded) and one from the bank. Both replays must be refused and leave the quotes of b in place

Then come 60,000 random operations in every-change mode with a reset in each half, and 20,000 in consolidated-changes mode. Half of the instruments are drawn from three, and traffic alternates between bursts that fill every slot and quiet stretches for the sweep. After a reset an update and a host read are offered in the first cycle, and the test checks that neither is taken before ``init_done``. Every pass seen at the sweep ports must take exactly one step per instrument. The test ends by draining the dirty list and checking that every instrument's last record is its stored view.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``make unit-hfh_book`` (seeds 1, 2, 3)
     - pass, about one second per seed
   * - seeds 1 to 10
     - pass
   * - eleven hand-made RTL faults (forwarding off on either bank, replayed bit, sweep stale check, follow-up flip, repeated push, other-side stale, replay refusal, pass end outside a read cycle, pass start pointer, marker epoch), on the pipeline before the row register took the quotes and the trigger bank was added
     - each fails ``tb_hfh_book`` or ``tb_hfh_sweep``
   * - ``make unit-hfh_book`` with ``+define+HFH_RAM_NO_HOLD`` added to ``VFLAGS``, so that every RAM output is lost in a cycle without a read, as in the flow's stock macro model
     - pass on seeds 1 to 3, where the earlier pipeline, which merged two cycles after the read, fails seed 1

The proofs in ``formal/`` check the forwarding at four instruments, two venues and two channels, with free inputs apart from their ranges and four values for each price, size, sequence and stamp. Every row an operation finishes with is kept in an unpipelined copy, and the next operation of the instrument must see exactly that row, for the venue banks at its merge and for the consolidated entry at its result. The row register must hold the merged row after every merge, and every operation must read from the trigger bank the trigger it left, which the harness works out at the merge from its own copy. The merge and result logic are cut free for the proofs (the merge at its state fields and write selects), keeping only their promises that an unwritten venue keeps its state fields and has no quote replaced, and that an unwritten consolidated entry comes out unchanged. The book asserts these promises in simulation.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``formal/book_hazard_venue.sby``, BMC to depth 12 with yices
     - pass, 408 s
   * - ``formal/book_hazard_cons.sby``, BMC to depth 16 with yices
     - pass, 175 s
   * - ``formal/book_hazard_cover.sby``
     - both forwarding paths reached, at steps 6 and 10
   * - either forwarding path turned off
     - counterexample at step 6 (venue) and 10 (consolidated)

The first three runs are of the current pipeline. The runs with a forwarding path turned off were made on an earlier one and not repeated. Reset ends at step 1 and the first grant comes at step 2, so both depths check the first five operations after reset, against a hazard window of one slot. The proofs are bounded. An unbounded run of both properties with ``abc pdr`` had not converged after 40 minutes (frames 9 and 13) on the pipeline before the row register took the quotes, and was stopped, so no unbounded proof exists yet.

Open issues
===========

* The unit is 22,225 cells in the flow's synthesis of it alone against its line of 20,000 (see Size and timing). The top level with the venue bank read muxes, the hazard table and the compare tree are the largest parts left.
* A marker's ``trigger`` field now carries whatever the trigger bank last read, not the token's sequence and stamp. ``hfh_out`` and ``hfh_gap`` read only the channel, kind, outcome and epoch of a marker.
* The protocol models require the marker to carry ``E[c]`` as the token left it, so that ``hfh_gap`` can stamp a new gap record after a follow-up flip it cannot see. ``book_rec_t`` and ``outcome_t`` have no field for it, so the book drives it on ``rec_epoch`` beside the marker, and ``hfh_out`` does not yet pass it on.
