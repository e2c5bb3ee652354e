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
     - map entry selected, or the key compared with the eight slots read, the stash and the key in motion, and the result written to the result queue
   * - 2 or later
     - prices taken together with the oldest result, ``upd_valid`` in the next cycle

The table address comes straight from the lookup register of ``hfh_fld`` through the hash, so no stage holds a key before its read. A key is taken only while the result queue has room for it and for the key in stage 1. The queue holds eight results, so keys can run ahead of the prices while the book holds off updates. A key without ``lookup`` set, a token's for example, passes the stages without a table read.

``dec_ready`` is high when a result is waiting and the output register is free, so a set of prices is taken in the cycle it arrives if its lookup is done. It follows ``upd_ready`` through one gate. A skid register behind the output would stop ``upd_ready`` here, but it cost 2,096 cells in ``make timing-hfh_sym`` (15,163 to 17,259) for a path of four gates from the book's registers to those of ``hfh_fld``, so we left it out. ``lookup_ready`` is a register, loaded with the next value of the room test, the initialization walks, the host's forced read and map write, and the cycles the ticker engine takes. From ``hfh_fld`` taking a message to ``upd_valid`` there are 5 cycles for every message, against 7 for a book-bound message when each key spent a cycle in a stage register before its read. The key reaches this unit 2 cycles after ``hfh_fld`` takes the message, and its result is ready 2 cycles later, in the cycle the prices of a book-bound message arrive. The prices of a token or an ignored message arrive one cycle earlier and wait that cycle for their result.

A message needs an instrument when its prices are not a token and not ``ACT_IGNORE``. If it does not get one, it leaves as ``ACT_IGNORE`` with instrument 0, and ``stat_inc`` pulses ``STAT_CHAN_SKIPPED`` of its channel in the cycle after it leaves. This covers an entry whose valid bit is clear, a locate at or above the instrument count, a venue outside the build and a ticker that is not in the map. The other fields are passed on unchanged. The book counts such an update as applied, clears ``fresh[c]`` and sends no record for it. Tokens and ``ACT_IGNORE`` messages also leave with instrument 0 and are not counted here, even when their key was looked up (a price overflow found by ``hfh_fld`` after the key was sent).

Direct map
==========

Each entry is 14 bits, a valid bit above the 13-bit instrument. A row holds as many entries as fill one row of 2,048-deep macros, and at least 16. The full build has 32 entries in a 448-bit row and 2,048 rows, and the reduced build 16 entries in a 224-bit row and 256 rows. The entry index is ``{venue, locate}``, its row is the index without the low entry-select bits (five in the full build, four in the reduced build), and those bits select the entry.

After reset both the map and the ticker tables are written empty. The map walk is the longer one, 2,048 cycles in the full build and 256 in the reduced build. ``lookup_ready``, ``dec_ready`` and ``host_req_ready`` stay low until both walks end. The ticker walk clears only the valid bits, because nothing reads the rest of an empty slot.

Ticker map
==========

Each table has ``B = ticker_slots / 8`` buckets, 1,280 in the full build and 160 in the reduced build. A bucket has four slots of a valid bit, the 13-bit instrument and the 64-bit ticker, and each slot of a table has a RAM of its own, so a write replaces one slot without reading its bucket. Each table hashes the ticker to 16 bits ``h`` with a fixed XOR matrix, one bit of ``h`` being the parity of the key ANDed with one 64-bit mask, and the bucket is ``(h × B) >> 16``. Mask ``i`` of table ``t`` is splitmix64 of ``16t + i``. The stash is eight entries in flops.

A lookup reads both buckets, and in the next cycle compares the key with the eight slots, the stash and the key in motion. One pair of hash units serves both the lookups and the insert engine. The engine reads only in a cycle with ``lookup_ready`` low, so the hash input is selected by that register and not by ``lookup_valid``. It writes in the next cycle, while the rows it read are still on the macro outputs, and ``lookup_ready`` is held low in that cycle too. The engine asks for a cycle when the lookup port was idle in the cycle before, or after 7 refused cycles, and it also takes any cycle in which ``lookup_ready`` is low for another reason.

The engine changes a slot, the stash and the key in motion only at the end of its write cycle, which never takes a key, so a key sees every place as it was when its buckets were read. An eviction writes the key in motion into the victim's slot and loads the victim into the key in motion on the same clock edge, so a present key is always in exactly one place, and an assertion checks that no lookup hits twice. During the probe the key in motion holds the command's key with its valid bit clear, so the probe compares it on the lookup's own comparators and every write takes its data from that one register.

An insert or delete runs as follows:

#. Both buckets of the key are read in a cycle with no lookup, and the key is compared with the slots and the stash on the lookup's own comparators.
#. A key found in a bucket or the stash is updated in place (insert) or its valid bit is cleared (delete). A delete that finds nothing answers ``HOST_NOT_FOUND``.
#. A new key goes to the first free slot of its table 0 bucket, then of its table 1 bucket.
#. With both buckets full and the stash full, the insert answers ``HOST_FULL`` and changes nothing.
#. Otherwise the key replaces a victim slot in its table 0 bucket, chosen by a free-running LFSR, and the victim becomes the key in motion. The engine reads the victim's bucket in the other table and either settles it in a free slot or swaps it with a new victim, for at most 64 moves. A key still in motion after that goes to a free stash entry, which the check in step 4 guarantees.

Stash entries stay where they are until deleted. The 64-move limit sets the capacity. With random keys the first ``HOST_FULL`` came at 9,735 to 9,780 keys of the full build's 10,240 slots on seeds 1 to 3, above the specification's 9,216.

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

The map macro has no write mask, so a map write reads its row and, in the next cycle, writes it back from the macro outputs with one entry replaced. ``lookup_ready`` is low in that write cycle. The row read uses a cycle in which the map has no lookup, or takes the map after waiting 8 cycles, with ``lookup_ready`` low for that cycle. A map read answers from the same entry select as the lookups, which it can share because the cycle after a host read holds no map lookup. In the test a map write took at most 12 cycles from acceptance to answer, and an insert at full lookup rate with a long move chain up to 664 cycles.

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
     - 2,048 × 448
     - 256 × 224
   * - ticker slot, eight of them
     - 2,048 × 78, of which 1,280 rows are used
     - 256 × 78, of which 160 rows are used

``hfh_ram_sp`` chooses the macros. Each slot RAM is declared with the bucket count rounded up to a power of two. In the full build it then sits in one row of two ``fakeram7_2048x39``, which avoids a read multiplexer across rows of 256-deep macros at the cost of 768 unused rows. The map takes twelve ``fakeram7_2048x39``, and its read-mux weight keeps the macro plan from choosing eight rows of ``fakeram7_256x256`` instead, so the full build uses 28 of them. In the reduced build each slot RAM is one ``fakeram_256x64`` and one ``fakeram7_256x32``, and the map one ``fakeram_256x128`` and three ``fakeram7_256x32``, 20 macros in all.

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
   * - registered room test in ``lookup_ready``
     - 15,140
     - 28
     - +107.7 ps
   * - ``lookup_ready`` loaded into a register
     - 14,733
     - 28
     - +226.9 ps
   * - a RAM per slot, writes in the cycle after the read, one-row map
     - 11,925
     - 28
     - +320.0 ps
   * - now, the engine's kick count, status, delete flag and table reset
     - 11,922
     - 28
     - +345.5 ps

The flow's own hierarchical synthesis of the unit alone, with the boundary budgets of the unit constraints, maps differently, and its figures are given below (cells outside the macros, worst setup slack at the slow corner before placement).

.. list-table::
   :header-rows: 1

   * - Flow synthesis of ``hfh_sym`` alone
     - Full build
     - Reduced build
   * - ``lookup_ready`` loaded into a register
     - 15,035, -68.9 ps
     - about 14,500 (layout run), not timed here
   * - now, a RAM per slot, writes in the cycle after the read, one-row map
     - 12,335, +192.9 ps
     - 10,228, +174.8 ps

The line of this unit in the area plan is 7,000 cells, which it still misses. In a generic synthesis of the full build the ticker map is about 4,600 cells, of which the stash (8 × 78 bits in flops) and its eight 64-bit compares are the largest part, then the eight slot compares, the victim select and the two hash units (about 450 each). The rest of the unit holds the output register, the result queue and the map's entry select and row write. The worst path runs from the key on the lookup port through the hash and its scaling to the address of a ticker slot RAM.

Verification
============

``tb_hfh_sym`` drives the two ports as ``hfh_fld`` does. Each message's key is offered first and its prices are queued behind it and offered on their own random schedule, sometimes before the key is taken. The testbench keeps a model of the map and of the ticker table as an associative array, and predicts every update and skipped-counter pulse from the rules above, with the tables as they were when the key was taken. For a command in progress the model accepts either entry, but only for a key taken after the command was accepted. Lookups of every other key must match exactly, which is how the test checks that inserts and deletes are hitless. One message in twenty has its key looked up and its prices turned to ``ACT_IGNORE``, as a price overflow in ``hfh_fld`` would do.

The test first holds a key, a set of prices and a host command through the reset walk and checks that none is taken early. It maps locate 0 and the last locate of every venue, so a range error would show as a hit, and runs map writes against lookups of three entries with the book ready 15% and 5% of cycles. It then fills the ticker map to the instrument count with lookups running.

Next, 20,000 ticker lookups run at one key a cycle with the output always ready, while the host inserts new tickers and deletes others with no gap between commands. The lookups name 32 present tickers, or the key in motion when there is one, read from inside the design. The engine only gets the tables when it forces them, so keys stay in motion for long stretches. A lookup of a ticker that was present and had no command in progress when its key was taken must hit, and the test fails if any misses or if the run saw no insert, no delete or no lookup of a key in motion.

The same run is then repeated with the prices paced as ``hfh_fld`` sends them, so that every lookup runs while its prices are normalized. The prices of a book-bound message are offered one cycle after its key is taken, and those of any other message in the cycle it is taken, with the host inserting and deleting tickers beside lookups at one key a cycle. Besides the checks above, the prices of a book-bound message must be taken in the cycle they are offered, without waiting for their lookup, and each such update must leave exactly 3 cycles after its key was taken.

It then fills the map on to the first ``HOST_FULL`` in the same way. After two resets in mid-traffic it fills the map from empty with 9,216 random keys, which must insert without ``HOST_FULL``. The shortest time from a key to its update is 3 cycles, and from prices to their update 1 cycle.

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``make unit-hfh_sym`` (seeds 1, 2, 3)
     - PASS, 9,216 random keys inserted without ``HOST_FULL``. On seed 1, in the lookup run beside inserts and deletes, 16,775 lookups of present tickers, none missed, and 1,399 of a key in motion, beside 726 inserts and 548 deletes. In the paced run, 16,542 lookups of present tickers, none missed, beside 780 inserts and 515 deletes, and 18,010 book-bound updates, every one 3 cycles after its key with no wait for the lookup
   * - the same testbench with ``HFH_REDUCED`` (seeds 1, 2, 3)
     - PASS, 1,152 random keys inserted without ``HOST_FULL``
