Packet decoder (lmb_pktdec)
===========================

The packet decoder turns the read-class and write-class byte streams from
``lmb_link`` into decoded requests for ``lmb_queues``. Each class has a decoder
of its own, and both sit behind the same kind of word aligner. The read decoder
expands up to four read messages per link cycle. The write decoder reads one
message per cycle, holds the message list of a packet until its length has been
checked, and then sends the requests in message order and the write data in
64-byte entries. Both run in the link domain at 575 MHz.

Word aligner
------------

Packets are padded to 8 bytes, so the aligner (``lmb_pktdec_align``) works in
8-byte words. It keeps up to three flit payloads in a ring and shows the eight
words that follow its pointer as a window, together with the number of valid
words in it. In one cycle the decoder can take zero to eight words, skip the
rest of the current flit (after a fill word or a fault) or seek to the word that
the current flit's head offset marks. Taking words only moves pointers, and a
new flit is written into a free slot whatever the decoder does, so the window
logic is all that lies between the pointer and the decoder. The aligner is
ready for a flit whenever it holds fewer than three, which keeps a stream of one
flit per cycle moving while the decoder takes up to eight words per cycle.

Read decoder
------------

``lmb_pktdec_rd`` walks a packet in groups of four message positions. The first
group is decoded in the same cycle as the head, so a packet of eight reads with
16-bit deltas (one flit) takes two cycles and a stream of such packets leaves at
four reads per cycle. To keep the head parse out of the group decision, the head
word of the next packet is taken from the window in the cycle that ends the
packet before it and is checked into a register. Only after a fill word, a skip
or a seek does the decoder spend one cycle fetching a head.

A group starts right after the head or at the byte where the group before it
ended. Four 5-byte messages take 20 bytes, so at full size that is byte 0 or 4
of a word, and the decoder keeps one offset bit. The layout build with fewer
lanes (Physical design, Layout) keeps as many offset bits as its lane count
needs. At two lanes a group of 5-byte messages is 10 bytes long and the next
one can start at any even byte.

A group position is valid when the message count still has it and when the
message ends inside the packet length. For every address mode and start the
number of words that lane *k* needs is a constant, so a position is valid when
the words left in the packet are at least that number. The last group of a
packet takes every word left up to the length, so a packet whose length is
larger than its message list is passed over in the same way as padding.

The next stage expands each address (``base`` plus the sign-extended delta in
33 bits) and checks it, and the group enters an eight-entry FIFO. The verdict of
the packet (length against ``ceil8(8 + count * m)``, destination ID, and whether
any message is a write) is known when its last group enters the FIFO and goes
into a second FIFO. A group leaves on ``rreq_*`` only when the verdict of its
packet is there, with lanes contiguous from lane 0. A packet has at most four
groups, so the oldest packet in a full FIFO is always complete.

Write decoder
-------------

``lmb_pktdec_wr`` reads the messages one per cycle at any byte offset, expands
and checks each address in the next cycle, and writes the result into a 16-entry
holding register while it adds up the write sizes. The last message is read
together with the padding after it, and in the next cycle the words left in the
packet are compared with the sum of the write sizes. When the packet is good,
two walkers run over the held messages. The data walker sends each good write's
data as 64-byte entries from the window, one per cycle, with ``last`` on the
final entry, and drops the data of a write with an address error. The request
walker sends requests in message order and lets a good write go no earlier than
the cycle of its last data entry, so that each write request can be matched with
its data. Reads and errored requests do not wait for data. When the packet is
not good, every held position leaves as an error request and the rest of the
packet is skipped.

For example, a write packet with a 96-byte write at sector 2 and a 32-byte read
sends the write's data as two entries (bytes 0 to 63, then bytes 64 to 95 in the
low half with the high half zero), then the write request, then the read.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Decoder action
   * - Head word of all zeros
     - Rest of the flit skipped, next head at word 0 of the next flit
   * - Type not allowed in the class, address mode 3, length below 2 or above
       529 words
     - ``evt_o.fault`` pulse, rest of the flit skipped, then every flit with
       head offset 7, decoding resumes at the marked head
   * - Destination ID differs from ``cfg_i.dest_id``
     - ``ST_DEST`` for each position that lies wholly inside the length,
       ``evt_o.err_rsp`` pulse
   * - Read packet length not ``ceil8(8 + count * m)`` words, write message in
       a read packet, write packet whose positions or sizes disagree with the
       length
     - ``ST_FORMAT`` for each of the first ``count`` positions that lie wholly
       inside the length, ``evt_o.err_rsp`` pulse
   * - Address out of range, request crossing its 256-byte block, request of
       64 bytes or more at an odd sector
     - ``ST_ADDR`` for that request, its write data dropped

Error requests carry the ID, size, priority, thread and timeout fields and the
operation bit as decoded. Their address is not defined for ``ST_DEST`` and
``ST_FORMAT``. A destination mismatch takes precedence over a format error. A
fault and an error response from both classes in the same cycle are sent one
after the other, so the counters see every event.

Link drop
---------

While ``link_up_i`` is low both aligners are emptied and the decoders wait for
a flit with a marked head, as they also do after reset. A read packet whose
groups are in the FIFO without a verdict is closed with a drop verdict and its
groups are discarded. A write packet that is still reading its message list is
dropped. A write packet that is already sending stops at the next write whose
data has not started. A write whose data has started is completed with zero
bytes and its request is sent, because ``lmb_wdata`` must find every entry of
a request that admission takes. Requests after it are dropped. The host treats
every request in flight on a dropped link as lost.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 8 67

   * - Port
     - Dir
     - Description
   * - ``cfg_i``
     - in
     - Link settings, ``dest_id`` is checked against each packet head
   * - ``link_up_i``
     - in
     - Low discards partial packets
   * - ``rd_valid_i``, ``rd_ready_o``, ``rd_flit_i``
     - in, out, in
     - Read-class flit payloads with their head offset
   * - ``wr_valid_i``, ``wr_ready_o``, ``wr_flit_i``
     - in, out, in
     - Write-class flit payloads with their head offset
   * - ``rreq_valid_o[3:0]``, ``rreq_ready_i``, ``rreq_o[3:0]``
     - out, in, out
     - Up to four read requests per cycle, lanes contiguous from lane 0
   * - ``wreq_valid_o``, ``wreq_ready_i``, ``wreq_o``
     - out, in, out
     - Requests of write packets in message order
   * - ``wdat_valid_o``, ``wdat_ready_i``, ``wdat_o``
     - out, in, out
     - Write data, 64 bytes per entry, ``last`` on each request's final entry
   * - ``evt_o``
     - out
     - ``fault`` and ``err_rsp`` pulses, one per packet

Throughput and latency
----------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - One-flit packets of eight reads, back to back
     - 4 reads per link cycle (512 reads in 128 cycles in the unit test)
   * - Write data
     - One 64-byte entry per cycle while flits arrive, a held read costs one
       cycle of the data walker
   * - Write message list
     - One message per cycle, plus one cycle per packet for the length check
   * - One-write packets of 64 bytes, back to back
     - 4 link cycles per packet (head, message, length check, data entry with
       its request)
   * - One-read packet in one flit, flit taken to request valid
     - 5 link cycles
   * - One-write packet, last flit taken to request valid
     - 3 link cycles

Verification
------------

The testbench in ``dv/unit/pktdec`` drives ``lmb_pktdec`` with cocotb on
Verilator. Its packet builder picks the narrowest address mode that fits each
packet, lays packets into flits with fill words and marked heads, and its
reference decoder is written from the interface specification (Packets and
Request processing). The tests cover random read and write packets in all
address modes with sizes from 32 to 256 bytes and backpressure on every output,
read packets of every message count from 1 to 16 in each address mode, each
malformed packet of the Errors table followed by valid packets, the
four-per-cycle read rate, and link drops. The link-drop tests also cut a good
write inside its data, whose missing entries must arrive as zero bytes, and the
dropped data of a write with an address error, after which decoding must resume
at the next marked head. ``test_pktdec_two_lanes`` runs the same tests on the
two-lane build of the layout, where the read rate is two per cycle. The tests
of ``test_pktdec_abort.py`` drop the link one, two and three entries before
the end of a write's data, once after the decoder has taken every word and
once with ``wdat_ready_i`` low across the drop while the next packets arrive,
so that the zero entries wait in front of their data. A third test drops the link in the cycle after the last flit,
while data is still being taken. The requests and entries are checked against
the link-drop rules above, and the packets after the drop against the
reference decoder. Seeds are fixed in ``dv/tests/cases/pktdec_seeds.json`` and
``dv/tests/cases/pktdec_abort_seeds.json``, and every test has a cycle
watchdog.
