========
hfh_chan
========

The match table maps a 48-bit key, the IPv4 destination address above the UDP destination port, to a channel and a line. It holds the 128 keys of 64 channels with A and B lines in 256 slots and an 8-entry stash in flops. The slots form two banks of 64 rows with 2 slots each. Bank 0 is indexed by hash h0 of the key and bank 1 by hash h1, and both banks are read in the same cycle, so a key's 4 candidate slots and the stash are compared in one cycle and the table answers one lookup a cycle. The four ``hfh_hdr`` instances share the table through a round-robin arbiter. Host commands use the RAM cycles that lookups leave.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 35 10 30 25

   * - Port
     - Dir
     - Type
     - Notes
   * - ``clk``, ``rst_n``
     - in
     - ``logic``
     -
   * - ``lookup_req_valid``, ``lookup_req_ready``
     - in, out
     - ``logic [3:0]``
     - one per port, a request is held until taken, ``lookup_req_ready`` is a register
   * - ``lookup_req``
     - in
     - ``chan_req_t [3:0]`` (``lookup_req_t``)
     -
   * - ``lookup_rsp_valid``, ``lookup_rsp``
     - out
     - ``logic [3:0]``, ``chan_rsp_t [3:0]`` (``lookup_rsp_t``)
     - a miss gives channel 0 and line 0
   * - ``host_req_valid``, ``host_req_ready``, ``host_req``
     - in, out, in
     - ``host_req_t`` (``table_req_t``)
     - one command at a time, held until ``host_req_ready``, which comes with the answer
   * - ``host_rsp_valid``, ``host_rsp``
     - out
     - ``host_rsp_t`` (``table_rsp_t``)
     - one pulse per command
   * - ``init_done``
     - out
     - ``logic``
     - rows cleared after reset
   * - ``stat_inc``
     - out
     - ``stat_inc_t``
     - ``STAT_MATCH_FULL`` on each refused insert

The table size is ``CFG.match_entries`` rows, 128 in the full build and 32 in the reduced build, half of them in each bank. Each slot of each bank is a RAM of its own (64 × 56 bits), so a host write replaces one slot without reading its row first. A full-size slot column is under the wrapper's flop limit, so it is placed on two ``fakeram7_64x28`` macros through ``hfh_ram_grid`` directly, eight macros in all. The reduced build's 16-row columns sit in flops.

Hash functions
==============

Bit i of hash s is the parity of the key ANDed with mask M[s][i]. The reduced build uses bits 0 to 3.

.. list-table::
   :header-rows: 1

   * - i
     - M[0][i]
     - M[1][i]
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

Each hash has full rank on each 16-bit field of the key, and so do the twelve masks together. Keys that differ only in the port, or only in the low half of the address, therefore spread over the rows.

Lookups
=======

The key is registered at arbitration, so a request only has to stay at its port until ``lookup_req_ready``, which is a register.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Work
   * - 0
     - arbitration among the ports whose ready is low, both hashes of the granted key, both banks read, key registered
   * - 1
     - the four slots and the stash compared with the registered key, answer registered, ``lookup_req_ready`` to the port
   * - 2
     - ``lookup_rsp_valid`` for the requesting port

A new lookup can start every cycle, which is 600 million a second. A port is not taken again in the cycle its ready is high, so one port gets at most one lookup every two cycles, and four ports asking together are all answered by cycle 5. Answers come in request order. No lookup starts before ``init_done``.

One set of comparators serves every reader, because the RAM outputs and the registered key belong to one of them: a lookup in its cycle 1, or a host command in the cycle after its key read.

Stash
=====

The stash entries move one place along a ring of flops every cycle, and only place 0 is ever loaded, either from the host command or from place 7. Entry e is in place 0 when a 3-bit turn counter equals e, so place p holds entry turn − p. A lookup compares all eight places with the key, and the motion does not matter to it. A host write of entry e is loaded in the cycle before the entry reaches place 0, and a host read takes place 0 in the cycle the entry is there, so either waits up to seven cycles. Because no entry is ever held in place and none is read through a select, an entry needs neither a hold multiplexer nor a share of a read multiplexer, which saves about 110 cells an entry. The cost is switching power: the 440 data flops move every cycle.

Host commands
=============

.. list-table::
   :header-rows: 1
   :widths: 20 35 45

   * - ``op``
     - Request
     - Answer
   * - ``HOST_MATCH_INSERT``
     - ``data[47:0]`` key (address in 47:16, port in 15:0), ``data[53:48]`` channel, ``data[54]`` line
     - ``HOST_OK`` with the slot index in ``data[8:0]``, or ``HOST_FULL``. ``HOST_ERROR`` with slot 0 for a channel outside the build.
   * - ``HOST_MATCH_DELETE``
     - ``data[47:0]`` key
     - ``HOST_OK`` with the freed slot index, or ``HOST_NOT_FOUND``
   * - ``HOST_MATCH_READ``
     - ``addr[8:0]`` slot index
     - ``HOST_OK`` with ``data[47:0]`` key, ``data[53:48]`` channel, ``data[54]`` line and ``data[55]`` valid. ``HOST_ERROR`` past the stash.
   * - other
     -
     - ``HOST_ERROR``

Slot index 2r + s is slot s of row r, and index 256 + e is stash entry e (2 × rows + e in a reduced build). Row r is row r of bank 0 below 64 and row r − 64 of bank 1 from 64.

An insert or a delete reads both candidate rows in one cycle, compares them and the stash in the next, decides, and writes one slot or one stash entry. An insert places the key as follows:

* If the key is present in a row or the stash, its slot is updated in place.
* Otherwise it goes to the candidate row with more free slots, the h0 row on a tie, in its lower free slot.
* If both rows are full it takes the lowest free stash entry.
* If the stash is full too, the insert is refused with ``HOST_FULL``.

An insert whose channel is not in the build is answered with ``HOST_ERROR`` straight from the idle state. It reads no row and changes nothing.

Keys never move once placed. A stash key stays in the stash until it is deleted, and software can delete and insert it again to bring it back into a row that has room.

A command is read from ``host_req`` while it runs, and ``host_req_ready`` is high in the cycle before ``host_rsp_valid``. A host read or write takes a RAM cycle in which no lookup starts. If the host has waited a cycle, no new lookup starts until it is served, so every host access is served within 2 cycles. With no lookups running, ``host_rsp_valid`` rises 5 clock edges after the first edge that sees ``host_req_valid`` for an insert or delete that writes a row slot, 4 for one that finds nothing to do, 3 for a read of a row slot, and 2 for an insert refused for its channel. A command that writes a stash entry takes 5 to 12 edges and a read of a stash entry 2 to 9, because each waits for the entry to reach ring place 0.

Because keys never move, a lookup that overlaps an insert or a delete of its own key finds either the old or the new state, and lookups of other keys are never affected. A stash entry is loaded at the end of a cycle in which a lookup may be comparing, and that lookup sees the old entry.

After reset the rows of both banks are written to zero one a cycle, and ``init_done`` rises after 64 cycles (16 in the reduced build). Neither interface takes a request before that.

Size and timing
===============

``make timing-hfh_chan`` synthesizes the table alone at full size. It gives 3,486 ASAP7 cells outside the eight macros, against a budget of 4,000, and a worst setup slack of +471 ps at the slow corner, on the path from ``lookup_req_valid`` through the arbiter and a hash to a bank address. The stash and its insert logic were the largest block. With the stash entries held in place, each one cost about 380 cells (55 flops with their hold multiplexers, a 48-bit comparator, its share of the answer select and of the host read select), and the same table came to 5,088 cells with eight entries and 3,554 with four. The ring brings eight entries to less than the held four.

Verification
============

``make unit-hfh_chan`` runs ``tb_hfh_chan`` on seeds 1 to 3 from random initial state, and ``make unit-reduced-hfh_chan`` runs it on the reduced build. The testbench keeps its own table and places keys by the rules above, so it predicts each slot index and each answer.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Checked
   * - lookups waiting on all ports from the first cycle after reset
     - held through initialization, then answered as misses
   * - 128 random keys inserted and looked up from four ports at once
     - no refusal, every slot index as predicted, every answer, every slot read back (0 to 3 keys in the stash)
   * - inserts of new and held keys naming channels outside the build (reduced build only)
     - ``HOST_ERROR`` with slot 0, no slot changed, every lookup and slot read as before
   * - updates, deletes, repeated deletes
     - slot indices, ``HOST_NOT_FOUND``, misses after delete
   * - 6 rounds of lookups on all ports without gaps while 64 keys are inserted or deleted
     - host commands complete, every lookup of an untouched key is right
   * - 64 channels on A and B with consecutive addresses and ports
     - no refusal, every answer
   * - 16 rounds of one lookup on each of the four ports in the same cycle
     - the four answers come in four consecutive cycles
   * - 14 keys with the same h0 and h1
     - 4 in the rows, 8 in the stash, 2 refused and counted, accepted again after a delete
   * - 360 lookups of three stash keys on all ports while the other five stash keys are deleted and written again three times
     - every answer, every slot read back
   * - 4 resets in mid-traffic with a command in flight
     - table empty after each reset and served from ``init_done``
   * - all tests
     - a port waits at most 24 cycles for its ready (5 measured), the unit's assertions

Seeds 1 to 10 pass on both builds.
