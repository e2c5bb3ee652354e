=======
hfh_sym
=======

The instrument map turns the key of each decoded message into a book instrument. A locate key goes through a direct map indexed by ``{venue, locate}``. A ticker key goes through two cuckoo tables of four-slot buckets and an eight-entry stash, which the host fills with hitless inserts. Tokens and ``ACT_IGNORE`` messages pass through without a lookup. Every input leaves as one ``book_upd_t``, in order.

The unit is a stalling pipeline of three registers. A message taken in cycle 0 reads its table in cycle 1 at the earliest and is offered to the book in cycle 3. The book takes at most one update every two cycles, so the pipeline stalls under load and the host gets the cycles in between. There is no skid buffer, and ``dec_ready`` follows ``upd_ready`` through the stage enables in the same cycle.

Pipeline
========

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Work
   * - 0
     - message classified as map lookup, ticker lookup or none, and both ticker bucket indexes hashed
   * - 1
     - map row or both ticker buckets read, ticker key compared with the stash and the key in motion
   * - 2
     - map entry selected, or the key compared with the eight slots read, and the hit decided
   * - 3
     - ``upd_valid``

Table data is valid only in the cycle after the read. When stage 2 cannot advance in that cycle it keeps the hit and the instrument in its own register, so host accesses can use the port while it waits.

A message that needs an instrument and does not get one leaves as ``ACT_IGNORE`` with instrument 0, and ``stat_inc`` pulses ``STAT_CHAN_SKIPPED`` of its channel in the cycle after it leaves. This covers an entry whose valid bit is clear, a locate at or above the instrument count, a venue outside the build and a ticker that is not in the map. The other fields are passed on unchanged. The book counts such an update as applied, clears ``fresh[c]`` and sends no record for it. Tokens and messages that were already ``ACT_IGNORE`` also leave with instrument 0 and are not counted here.

Direct map
==========

Each entry is 14 bits, a valid bit above the 13-bit instrument. Sixteen entries share a 224-bit row, so the map is 4,096 rows in the full build and 256 in the reduced build. The entry index is ``{venue, locate}``, its row is the index without the low four bits, and the low four bits select the entry.

After reset both the map and the ticker tables are written empty. The map walk is the longer one, 4,096 cycles in the full build and 256 in the reduced build. ``dec_ready`` and ``host_req_ready`` stay low until both walks end.

Ticker map
==========

Each table has ``B = ticker_slots / 8`` buckets, 1,280 in the full build and 160 in the reduced build. A bucket row holds four slots of a valid bit, the 13-bit instrument and the 64-bit ticker, 312 bits in all. Each table hashes the ticker to 16 bits ``h`` with a fixed XOR matrix, one bit of ``h`` being the parity of the key ANDed with one 64-bit mask, and the bucket is ``(h × B) >> 16``. Mask ``i`` of table ``t`` is splitmix64 of ``16t + i``. The stash is eight entries in flops.

A lookup reads both buckets and, in the same cycle, compares the key with the stash and with the key in motion. All four places are therefore seen at one instant. The engine changes a row and the key in motion on the same clock edge, so a present key is always in exactly one of them, and an assertion checks that no lookup hits twice.

An insert or delete runs as follows:

#. Both buckets of the key are read in a cycle with no lookup, and the key is compared with the rows and the stash on the lookup's own comparators.
#. A key found in a bucket or the stash is updated in place (insert) or its valid bit is cleared (delete). A delete that finds nothing answers ``HOST_NOT_FOUND``.
#. A new key goes to the first free slot of its table 0 bucket, then of its table 1 bucket.
#. With both buckets full and the stash full, the insert answers ``HOST_FULL`` and changes nothing.
#. Otherwise the key replaces a victim slot in its table 0 bucket, chosen by a free-running LFSR, and the victim becomes the key in motion. The engine reads the victim's bucket in the other table and either settles it in a free slot or swaps it with a new victim, for at most 64 moves. A key still in motion after that goes to a free stash entry, which the check in step 4 guarantees.

Stash entries stay where they are until deleted. The 64-move limit sets the capacity. With random keys the first ``HOST_FULL`` came at 9,760 to 9,780 keys of the full build's 10,240 slots on seeds 1 to 3, above the specification's 9,216. At 32 moves it came at about 9,530.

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

The map macro has no write mask, so a map write reads its row, replaces one entry and writes the row back. Host accesses use cycles in which the table has no lookup. A map access or an engine access that has waited 8 cycles takes its table and holds the lookup in stage 1 for that cycle. In the test a map write took at most 13 cycles from acceptance to answer, and an insert at full lookup rate with a long move chain up to 964 cycles.

A command is accepted only when stage 1 is empty or moving on, so every message taken before the command has read its table before the command changes anything. The outcome of a command and a lookup of the same entry is then:

* a message taken before the command is accepted sees the old entry,
* a message taken in or after the cycle of ``host_rsp_valid`` sees the new entry,
* a message taken in between sees either,
* during an insert no lookup misses a key that is present, including the keys it moves.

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
   * - ``dec_valid``, ``dec_ready``, ``dec``
     - in
     - ``dec_t``
     - decoded messages and tokens from ``hfh_fld``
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
   * - ticker table, two of them
     - 1,280 × 312
     - 160 × 312

``hfh_ram_sp`` chooses the macros. In the full build the map takes twelve ``fakeram7_2048x39`` and each ticker table five ``fakeram7_256x256`` and five ``fakeram_256x64``. A generic Yosys synthesis of the full build, before technology mapping, gives about 16,500 cells outside the macros, 2,600 of them flops.

Verification
============

``tb_hfh_sym`` keeps a model of the map and of the ticker table as an associative array, and predicts every update and skipped-counter pulse from the rules above. For a command in progress the model accepts either entry, but only for a message taken after the command was accepted. Lookups of every other key must match exactly, which is how the test checks that inserts are hitless.

The test first holds a message and a host command through the reset walk and checks that neither is taken early. It maps locate 0 and the last locate of every venue, so a range error would show as a hit, and runs map writes against lookups of three entries with the book ready 15% and 5% of cycles. It then fills the ticker map to the instrument count with lookups running, and on to the first ``HOST_FULL``. During that fill every message is a ticker lookup and the output is always ready, which starves the engine so that keys stay in motion. A quarter of the lookups then name the key in motion, read from inside the design. After two resets in mid-traffic it fills the map from empty with 9,216 random keys, which must insert without ``HOST_FULL``.

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``make unit-hfh_sym`` (seeds 1, 2, 3)
     - PASS, 83,000 to 99,000 table reads a seed that found their key in motion, 9,216 random keys inserted without ``HOST_FULL``
   * - the same testbench with ``HFH_REDUCED`` (seeds 1, 2, 3)
     - PASS, 1,152 random keys inserted without ``HOST_FULL``
