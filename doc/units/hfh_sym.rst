=======
hfh_sym
=======

The instrument map turns the key of each message into a book instrument. A locate key goes through a direct map indexed by ``{venue, locate}``. A ticker key goes through two cuckoo tables of four-slot buckets and an eight-entry stash, which the host fills with hitless inserts. The key of every message and token arrives on the lookup port from ``hfh_fld`` before its prices, so the lookup runs while ``hfh_fld`` normalizes the prices. Each set of prices on ``dec`` is then joined with the oldest lookup result and leaves as one ``book_upd_t``, in order.

Pipeline
========

Keys and prices take separate paths that meet at the output register.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - 0
     - key taken from the lookup port, classified as map lookup, ticker lookup or none, both ticker bucket indexes hashed, and the map row or both ticker buckets read
   * - 1
     - map entry selected, or the ticker key compared with the eight slots read, the stash and the key in motion, and the result written to the result queue. No key is taken
   * - 2 or later
     - prices taken together with the oldest result, ``upd_valid`` in the next cycle

The table address comes straight from the lookup register of ``hfh_fld`` through the hash, so no stage holds a key before its read. A key is taken only while the result queue has room for it and for the key in stage 1. The queue holds four results, so keys can run ahead of the prices while the book holds off updates. A key without ``lookup`` set, a token's for example, passes the stages without a table read, and such keys are taken one a cycle.

No key is taken in the cycle after a table read, so lookups that read a table come at most one every two cycles, as fast as ``hfh_fld`` sends book-bound messages. The cycle after each read belongs to the ticker insert engine, or to the write-back of a host map command, so neither ever has to force its way in.

``dec_ready`` is high when a result is waiting and the output register is free, so a set of prices is taken in the cycle it arrives if its lookup is done. From ``hfh_fld`` taking a message to ``upd_valid`` there are 5 cycles for every message, against 7 for a book-bound message when each key spent a cycle in a stage register before its read. The key reaches this unit 2 cycles after ``hfh_fld`` takes the message, and its result is ready 2 cycles later, in the cycle the prices of a book-bound message arrive. The prices of a token or an ignored message arrive one cycle earlier and wait that cycle for their result.

A message needs an instrument when its prices are not a token and not ``ACT_IGNORE``. If it does not get one, it leaves as ``ACT_IGNORE`` with instrument 0, and ``stat_inc`` pulses ``STAT_CHAN_SKIPPED`` of its channel in the cycle after it leaves. This covers an entry whose valid bit is clear, a locate at or above the instrument count, a venue outside the build and a ticker that is not in the map. The other fields are passed on unchanged. The book counts such an update as applied, clears ``fresh[c]`` and sends no record for it. Tokens and ``ACT_IGNORE`` messages also leave with instrument 0 and are not counted here, even when their key was looked up (a price overflow found by ``hfh_fld`` after the key was sent).

Direct map
==========

Each entry is 14 bits, a valid bit above the 13-bit instrument. Sixteen entries share a 224-bit row, so the map is 4,096 rows in the full build and 256 in the reduced build. The entry index is ``{venue, locate}``, its row is the index without the low four bits, and the low four bits select the entry.

After reset both the map and the ticker tables are written empty. The map walk is the longer one, 4,096 cycles in the full build and 256 in the reduced build. ``lookup_ready``, ``dec_ready`` and ``host_req_ready`` stay low until both walks end.

Ticker map
==========

Each table has ``B = ticker_slots / 8`` buckets, 1,280 in the full build and 160 in the reduced build. A slot holds a valid bit, the 13-bit instrument and the 64-bit ticker, 78 bits in all, and each of the four slots of a bucket sits in a RAM of its own, so the engine writes one slot without reading the bucket back. Each table hashes the ticker to 16 bits ``h`` with a fixed XOR matrix, one bit of ``h`` being the parity of the key ANDed with one 64-bit mask, and the bucket is ``(h × B) >> 16``. Mask ``i`` of table ``t`` is the AND of splitmix64 of ``16t + i`` and of ``32 + 16t + i``, so each hash bit depends on about 16 key bits. The stash is eight entries in flops.

A lookup reads both buckets in the cycle its key is taken and compares the key with the eight slots read, the stash and the key in motion in the next cycle. One pair of hash units serves both the lookups and the insert engine, which uses the tables only in cycles without a lookup read and keeps the buckets of its last read for the slot write that follows. A key enters a table only through a write, which can not fall in a lookup's read cycle, and it leaves the key in motion on the edge of that write. So a key present in the tables when they are read, or in the stash or in motion one cycle later, is always found, and an assertion checks that no lookup hits twice.

An insert or delete runs as follows:

#. Both buckets of the key are read in a cycle with no lookup, and in the next cycle the key is compared with the slots and the stash on the lookup's own comparators.
#. A key found in a bucket or the stash is updated in place (insert) or its valid bit is cleared (delete). A delete that finds nothing answers ``HOST_NOT_FOUND``.
#. A new key goes to the first free slot of its table 0 bucket, then of its table 1 bucket.
#. With both buckets full and the stash full, the insert answers ``HOST_FULL`` and changes nothing.
#. Otherwise the key replaces a victim slot in its table 0 bucket, chosen by a free-running LFSR, and the victim, caught from the read, becomes the key in motion. The engine reads the victim's bucket in the other table and either settles it in a free slot or swaps it with a new victim, for at most 64 moves. A key still in motion after that goes to a free stash entry, which the check in step 4 guarantees.

Stash entries stay where they are until deleted. The 64-move limit sets the capacity. With random keys the first ``HOST_FULL`` came at 9,719 to 9,773 keys of the full build's 10,240 slots on seeds 1 to 3, above the specification's 9,216. At 32 moves it came at about 9,530 with the denser masks used before.

Host access
===========

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - Operation
     - ``addr``
     - ``data``
   * - ``HOST_MAP_WRITE``, ``HOST_MAP_READ``
     - ``[12:0]`` locate, ``[15:13]`` venue
     - ``[12:0]`` instrument, ``[13]`` valid
   * - ``HOST_TICKER_INSERT``
     - unused
     - ``[63:0]`` ticker, ``[76:64]`` instrument
   * - ``HOST_TICKER_DELETE``
     - unused
     - ``[63:0]`` ticker

A map read answers with the entry in ``data[13:0]``. An address bit above 15, a venue or locate outside the build, an instrument outside the build, or any other operation is answered with ``HOST_ERROR`` and changes nothing.

The map macro has no write mask, so a map write reads its row in a cycle without a lookup read, and writes it back with one entry replaced in the next cycle, straight from the row just read. No key is taken in that next cycle, so it is always free. The engine likewise finds a cycle without a lookup read within two. In the test a map command took at most 5 cycles from acceptance to answer, and an insert at full lookup rate with a long move chain up to 272 cycles.

A key reads its table in the cycle it is taken, so every key taken before the command has read its table before the command changes anything. The outcome of a command and a lookup of the same entry is decided by the cycle the key was taken, not the prices:

* a key taken before the command is accepted sees the old entry,
* a key taken in or after the cycle of ``host_rsp_valid`` sees the new entry,
* a key taken in between sees either,
* during an insert or a delete no lookup misses a key that is present, including the keys it moves.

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
   * - ``lookup_valid``, ``lookup_ready``, ``lookup``
     - in
     - ``lookup_t``
     - key, key kind and venue of every message and token from ``hfh_fld``, ahead of its prices
   * - ``dec_valid``, ``dec_ready``, ``dec``
     - in
     - ``dec_t``
     - prices and flags of the same messages and tokens, in the same order
   * - ``upd_valid``, ``upd_ready``, ``upd``
     - out
     - ``book_upd_t``
     - updates and tokens to ``hfh_book``
   * - ``host_req_valid``, ``host_req_ready``, ``host_req``
     - in
     - ``host_req_t``
     - map and ticker commands from ``hfh_csr``, one at a time
   * - ``host_rsp_valid``, ``host_rsp``
     - out
     - ``host_rsp_t``
     - one-cycle answer, with the entry in ``data[13:0]`` for a map read
   * - ``stat_inc``
     - out
     - ``stat_inc_t``
     - ``STAT_CHAN_SKIPPED`` of an unmapped message's channel

RAMs
====

.. list-table::
   :header-rows: 1

   * - Table
     - Full build
     - Reduced build
   * - direct map
     - 4,096 × 224
     - 256 × 224
   * - ticker slot column, four per table and eight in all
     - 2,048 × 78, of which 1,280 rows are used
     - 256 × 78, of which 160 rows are used

``hfh_ram_sp`` chooses the macros. Each slot column is declared with its bucket count rounded up to a power of two. In the full build it then sits in one row of two ``fakeram7_2048x39``, which removes the read multiplexer across five rows of 256-deep macros at the cost of 768 unused rows. The sixteen of them equal the macros of the two 312-bit tables used before. The map takes twelve ``fakeram7_2048x39``, so the full build uses 28 of them. In the reduced build ``hfh_ram_sp`` places each slot column in 256-deep macros.

.. list-table::
   :header-rows: 1

   * - ``make timing-hfh_sym``, full build
     - Cells outside the macros
     - Macros
     - Worst setup slack at 600 MHz
   * - before the lookup port and the deep ticker tables
     - 22,260
     - 32
     - +382.6 ps
   * - lookup port and deep ticker tables
     - 16,114
     - 28
     - +357.2 ps
   * - tables read from the lookup port, one pair of hash units
     - 15,194
     - 28
     - +278.2 ps
   * - a RAM per slot column, lookups paced at one table read every two cycles, map write-back from the row read
     - 13,071
     - 28
     - +213.9 ps
   * - sparse hash masks and four results
     - 12,228
     - 28
     - +245.9 ps
   * - now, one map entry select for lookups and host reads
     - 11,883
     - 28
     - +334.1 ps

The budget in the architecture's area plan is 7,000 cells, which this unit still misses by about 4,900. About 1,430 of the cells are flops, of which the stash takes 624 (8 × 78 bits), the output register about 330 and the engine's key in motion, victim and operation about 230. The seventeen 64-bit comparators (eight slots, eight stash entries and the key in motion) take about 1,100 XNOR cells and their trees. Sharing them between the stash and the slots over the two cycles of a lookup would save about 90 cells each but add a 64-bit multiplexer in front of each, so it was not done. The worst path runs from ``lookup_valid`` through the take decision and the hash to the address of a ticker slot column.

Verification
============

``tb_hfh_sym`` drives the two ports as ``hfh_fld`` does. Each message's key is offered first and its prices are queued behind it and offered on their own random schedule, sometimes before the key is taken. The testbench keeps a model of the map and of the ticker table as an associative array, and predicts every update and skipped-counter pulse from the rules above, with the tables as they were when the key was taken. For a command in progress the model accepts either entry, but only for a key taken after the command was accepted. Lookups of every other key must match exactly, which is how the test checks that inserts and deletes are hitless. One message in twenty has its key looked up and its prices turned to ``ACT_IGNORE``, as a price overflow in ``hfh_fld`` would do.

The test first holds a key, a set of prices and a host command through the reset walk and checks that none is taken early. It maps locate 0 and the last locate of every venue, so a range error would show as a hit, and runs map writes against lookups of three entries with the book ready 15% and 5% of cycles. It then fills the ticker map to the instrument count with lookups running.

Next, 20,000 ticker lookups run at one key a cycle with the output always ready, while the host inserts new tickers and deletes others with no gap between commands. The lookups name 32 present tickers, or the key in motion when there is one, read from inside the design. The engine gets the tables only in the cycle after each table read, so keys stay in motion for long stretches. A lookup of a ticker that was present and had no command in progress when its key was taken must hit, and the test fails if any misses or if the run saw no insert, no delete or no lookup of a key in motion.

The same run is then repeated with the prices paced as ``hfh_fld`` sends them, so that every lookup runs while its prices are normalized. The prices of a book-bound message are offered one cycle after its key is taken, and those of any other message in the cycle it is taken, with the host inserting and deleting tickers beside lookups at one key a cycle. Besides the checks above, the prices of a book-bound message must be taken in the cycle they are offered, without waiting for their lookup, and each such update must leave exactly 3 cycles after its key was taken.

It then fills the map on to the first ``HOST_FULL`` in the same way. After two resets in mid-traffic it fills the map from empty with 9,216 random keys, which must insert without ``HOST_FULL``. The shortest time from a key to its update is 3 cycles, and from prices to their update 1 cycle.

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``make unit-hfh_sym`` (seeds 1, 2, 3)
     - PASS, 10,300 to 11,000 table reads a seed that found their key in motion, 9,216 random keys inserted without ``HOST_FULL``. In the lookup run beside inserts and deletes, 15,600 to 17,100 lookups of present tickers, none missed, beside 2,200 to 2,240 inserts and 1,530 to 1,600 deletes. In the paced run, 16,300 to 16,700 lookups of present tickers, none missed, beside 2,170 to 2,190 inserts and 1,340 to 1,370 deletes, and about 18,000 book-bound updates, every one 3 cycles after its key with no wait for the lookup
   * - the same testbench with ``HFH_REDUCED`` (seeds 1, 2, 3)
     - PASS, 1,152 random keys inserted without ``HOST_FULL``, first ``HOST_FULL`` at 1,246 to 1,249 keys
