=======
hfh_hdr
=======

Each receive port has its own ``hfh_hdr``. It takes a frame from ``hfh_rx`` one beat a cycle, checks the Ethernet, VLAN, IPv4 and UDP headers, looks the destination up in ``hfh_chan`` and passes the UDP payload on with its first byte in byte 0 of a beat. A frame that fails a check or misses in the table is dropped before any of its payload leaves. A frame that ends inside its payload passes on what it carries. The frame is expected without its FCS, with byte 0 of the destination MAC address in bits 7:0 of the first beat.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 30 10 25 35

   * - Port
     - Dir
     - Type
     - Notes
   * - ``clk``, ``rst_n``
     - in
     - ``logic``
     - core clock and reset
   * - ``beat_valid``, ``beat_ready``, ``beat``
     - in, out, in
     - ``rx_beat_t`` (type parameter ``beat_t``)
     - from ``hfh_rx``
   * - ``chan_req_valid``, ``chan_req_ready``, ``chan_req``
     - out, in, out
     - ``chan_req_t`` (``lookup_req_t``)
     - held until accepted
   * - ``chan_rsp_valid``, ``chan_rsp``
     - in
     - ``chan_rsp_t`` (``lookup_rsp_t``)
     - one answer per request, always taken
   * - ``pay_valid``, ``pay_ready``, ``pay``
     - out, in, out
     - ``pay_beat_t`` (``pay_t``)
     - to ``hfh_arb``
   * - ``info``
     - out
     - ``pkt_info_t`` (``info_t``)
     - valid with the first payload beat and held to the last
   * - ``stat_inc``
     - out
     - ``stat_inc_t [1:0]``
     - lane 0 ``STAT_PORT_HDR_DROP``, lane 1 ``STAT_PORT_MISS``

Parameters are ``CFG``, the five types and ``PORT``. ``beat_ready`` stays low until the first clock edge after reset.

Pipeline
========

The unit has two registers on the data path. The item register holds one input beat, and bytes 2 to 7 of the beat before it are kept beside it. From these two the unit forms one view, shifted by 2 bytes or by 6. The IPv4 header starts at frame byte 14, or 18 behind a tag, and the view is shifted to give the IPv4 header 8 bytes at a time with its byte 0 in byte 0 while header items are parsed. The payload starts at frame byte 42, plus 4 for a tag and 4 for each option word, so it always begins at byte 2 or 6 of a beat, and from the first payload item on the view is shifted to give the realigned payload. The head register holds the beat offered to ``hfh_arb`` and drives ``pay`` and ``pay_valid`` with no logic after it. A beat sent while the head waits goes into a hold register behind it and moves to the head when the head is taken, so ``pay_ready`` drives only these two registers and the input ready register. The queue adds no latency. A parked last beat stays in the register it entered until the frame end releases or drops it.

``beat_ready`` is a register. An item can wait for only three things: for its lookup to be sent while an earlier one is outstanding, for the decision at the first payload beat, and for room at the output. The unit works out from the next state of its registers whether the item register will hold a waiting item in the next cycle, and raises ``beat_ready`` only when it will not, so every beat taken goes straight into the item register. No path runs from ``pay_ready`` or from the parser to ``hfh_rx``.

After a frame's last beat is taken, ``beat_ready`` stays low until nothing of the frame is left in the unit and no lookup request is waiting. The next frame's first beat therefore meets an empty unit. Its stamp goes straight into ``info``, and the lookup address, the answer and the UDP length of the next frame are written into ``info`` and the request as they arrive, with no copies per frame. The gap costs two cycles a frame when ``hfh_arb`` takes the last payload beat at once.

The UDP ports and length are read from the raw beat that holds frame byte P − 4, where P is the payload's first byte. The realigned IPv4 view can complete one beat too late for them with a tag or an odd IHL.

The 4 header words of a beat are added into a 16-bit carry-save pair as they pass, with the carry out of bit 15 wrapped into bit 0, so the pair holds the ones' complement sum without a carry-propagate adder. The header is good when the two halves of the pair add to 0 modulo 0xFFFF, which is the case exactly when one is the complement of the other or both are all zeros or all ones. The result is registered two cycles after the last header beat.

Checks
======

Every check is made on the beat that carries its field. The first failing check drops the frame, which is counted once as ``STAT_PORT_HDR_DROP``.

.. list-table::
   :header-rows: 1
   :widths: 65 35

   * - Check
     - Input beat
   * - EtherType at bytes 12 and 13 is 0x0800, or 0x8100 with 0x0800 at bytes 16 and 17
     - 1, and 2 with a tag
   * - version 4, IHL at least 5, MF clear, fragment offset 0, total length from 4 × IHL + 9 to 1,500
     - 2, or 3 with a tag
   * - protocol 17
     - 3, or 4 with a tag
   * - UDP length equal to total length − 4 × IHL
     - the beat with byte P − 4
   * - header checksum, including options
     - before the first payload beat
   * - table hit, counted as ``STAT_PORT_MISS`` instead
     - before the first payload beat
   * - the frame holds the UDP header and at least one payload byte
     - the frame's last beat

DF, the IPv4 addresses other than the destination, options and the UDP checksum are not checked. A second VLAN tag fails the EtherType check. A frame that ends before a beat carrying a check is a runt and is counted when its last beat arrives. Bytes after the UDP payload (Ethernet padding or a trailer) are dropped.

The lookup for ``{destination address, destination port}`` is sent as soon as the beat with byte P − 4 is taken, unless a check has failed. Only one lookup is outstanding. A frame whose ports arrive before the previous answer waits on that beat. An answer for a frame that was dropped in the meantime is discarded.

Payload beats and the abort mark
================================

For a payload of L bytes starting at frame byte P, output beat m holds payload bytes 8m to 8m + 7 and is formed when input beat ⌊P / 8⌋ + m + 1 is taken. If the frame's last beat is ⌊P / 8⌋ + m, beat m is formed in the cycle after it. The checksum result and the lookup answer are needed when beat 0 is formed, and the item waits for them there.

The payload's last beat leaves only with or after the frame's last input beat, so ``hfh_hdr`` can still mark it. These rules say exactly what leaves:

* A good frame gives ⌈L / 8⌉ beats, the last one with ``last`` and keep for the remaining bytes.
* When the frame's last beat carries the abort mark, every beat formed on an earlier input beat leaves except the payload's final one, and then an empty beat with ``last``, ``aborted`` and keep 0. If no beat would leave, nothing leaves and nothing is counted here, because ``hfh_rx`` counted the abort.
* A frame that ends inside its payload without an abort mark gives every payload byte it carries, in ⌈C / 8⌉ beats for C bytes, the last one with ``last`` and keep for the remaining bytes and no abort mark. It is not counted here. Downstream it is a malformed packet (``STAT_CHAN_MALFORMED``), and one that ends before its packet header's fields changes no channel state in ``hfh_arb``.
* A frame that carries no payload byte, because it ends with its UDP header, is a runt. It is dropped and counted as ``STAT_PORT_HDR_DROP``, because no beat could carry it.
* A frame whose abort mark comes on beat ⌊P / 8⌋ + 1 or earlier is dropped without a decision. A check that failed on an earlier beat is still counted.

Bytes of a beat outside its keep are not defined. ``info`` gives the channel and line from the table, L as ``udp_bytes`` and the frame's stamp.

Latency
=======

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Cycles
   * - input beat that completes an output beat, to ``pay_valid``
     - 2
   * - frame's last beat, to the final beat it leaves in the high bytes
     - 3
   * - first payload beat
     - also waits for the lookup, which ``hfh_chan`` answers in the cycle after it takes the request, and the answer is used one cycle later
   * - padded frame's final beat
     - held until the frame's last beat

Within a frame the unit takes and sends one beat a cycle. Between frames it loses the cycles spent waiting for the lookup answer and the two cycles in which the frame leaves the unit.

Size and timing
===============

``make timing-hfh_hdr`` synthesizes one port alone at full size. It gives 3,078 ASAP7 cells against a budget of 3,000, and a worst setup slack of +554 ps at the slow corner, on the path from the frame registers to the ``beat_ready`` register. The output queue that drives ``pay`` from its head register cost 87 cells and 49 ps of slack over the skid select it replaced (2,991 cells and +603 ps), so the unit is now 78 cells over its line. Most of the cells are the registered stages of the data path (item, previous beat, head, hold and ``info``), because every flop that holds its value maps to a flop and a multiplexer. The two largest blocks are the output queue with the look-ahead of the input ready, and the checksum. Synthesized without one or the other, the unit came to about 470 and 460 cells less. The second output register stays, because with a registered ready on the input and a ready on the output that is not known a cycle ahead the unit needs a second output entry to take a beat a cycle. The checksum was rebuilt. Summed per beat and accumulated with two carry-propagate adders it was the larger block of arithmetic, and the carry-save pair with its adder-free check saved 139 cells.

Verification
============

``make unit-hfh_hdr`` runs ``tb_hfh_hdr`` on seeds 1 to 3 from random initial state. A frame builder writes Ethernet, optional VLAN, IPv4 with 0 to 10 option words and a correct checksum, UDP and a payload of 1 to 400 bytes, padded to 60 bytes and sometimes followed by a trailer. It then injects one fault of the table above, a truncation, an FCS abort on any beat or a close beat. A separate model reads the frame's bytes as software would and applies the beat rules above to predict the output, the lookups and both counters. A table model answers lookups after 0 to 8 cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Phase
     - Checked
   * - each fault kind 4 times
     - output beats, info, abort marks, drops, misses and lookups exactly
   * - 150 good frames, no backpressure
     - payload beats back to back, latency 2 cycles (3 for a beat after the last input beat)
   * - 1,500 frames, 45% with faults, backpressure on every interface
     - as the first phase. Over a whole run 53 to 61 packets end in an abort mark, about 330 carry padding and 24 to 40 come from frames that end inside their payload.
   * - 20 resets in mid-traffic
     - the next frame waits from the first cycle after reset, is taken at the second edge and passes whole
   * - all phases
     - ``beat_ready`` is never high while the item register is kept, no lookup answer arrives while a packet is in the output, the unit's assertions

All three seeds pass.
