Lucena-MBC interface specification
==================================

Lucena-MBC connects one host link to one DDR5 RDIMM channel of two 40-bit
sub-channels with two ranks each. The host sends packets of read and write
requests in 512-bit flits. We decode them, map each request onto a
sub-channel, rank, bank and row, schedule DDR5 commands, and return read data,
write completions and error responses in packets. This document describes
what is seen at the ports and registers of ``lmb_top``, in enough detail to
build a testbench and a reference model from it.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - Frequency
   * - link
     - ``clk_link_i``
     - ``rst_link_ni``
     - 575 MHz
   * - memory
     - ``clk_mem_i``
     - ``rst_mem_ni``
     - 550 MHz
   * - register
     - ``pclk_i``
     - ``presetn_i``
     - any, up to the memory clock

Every reset is active low and asynchronous, and is released inside the block
through a synchronizer. The link and memory domains form one datapath. A reset
on either input resets both domains, and both leave reset once both inputs
are high. Every request in flight is lost, the DRAM is initialized again from
the initialization table, and the link goes down and must be brought up again
with the handshake described under `Link bring-up`_. The active settings are
taken again from the committed register copy before the initialization table
runs, so a retired rank stays retired.

The order after a datapath reset is fixed, so that the controller and the
DRAM agree before traffic starts. First the committed settings are loaded
into the controller's own registers, and nothing is sent to the DRAM. Then
the initialization table is played. After the table comes a setup step, in
which the block writes the refresh mode that the committed ``REF_CTRL``
selects to every rank and puts every retired rank into self-refresh. Traffic
and the link start only when setup is done, so a retired rank never gets a
request (admission answers them with status 5).

A reset of the register domain alone returns the APB slave, the shadow
registers and the committed copy to their reset values. Traffic keeps running
on the active settings in the memory domain, which are not changed until the
next commit. A commit in progress when the register reset arrives is either
applied whole or not at all, and ``STATUS.COMMIT_RESULT`` says which.

No port accepts a transfer while the logic behind it is in reset:
``rx_ready_o`` is low, ``tx_valid_o`` is low, ``pready_o`` is low and the DRAM
command outputs are deselected (every ``phy_cs_n_o`` bit high). The first
access after a reset ends is accepted in the first cycle in which the port
shows it is ready.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_link_i``, ``rst_link_ni``
     - in
     - 1
     - Link clock and reset
   * - ``clk_mem_i``, ``rst_mem_ni``
     - in
     - 1
     - Memory clock and reset
   * - ``pclk_i``, ``presetn_i``
     - in
     - 1
     - APB clock and reset
   * - ``rx_valid_i``
     - in
     - 1
     - A received flit is on ``rx_flit_i``
   * - ``rx_ready_o``
     - out
     - 1
     - The block takes the flit in this cycle when ``rx_valid_i`` is high
   * - ``rx_flit_i``
     - in
     - 512
     - Received flit, byte *i* on bits ``[8i+7:8i]``
   * - ``tx_valid_o``
     - out
     - 1
     - A flit to send is on ``tx_flit_o``. Both are held until ``tx_ready_i``
       is high
   * - ``tx_ready_i``
     - in
     - 1
     - The SerDes takes the flit in this cycle
   * - ``tx_flit_o``
     - out
     - 512
     - Flit to send, same byte order
   * - ``link_up_o``
     - out
     - 1
     - The link is up (informational)
   * - ``phy_ca_o``
     - out
     - 2 x 4 x 14
     - CA[13:0] per sub-channel and tCK phase of the memory cycle
   * - ``phy_cs_n_o``
     - out
     - 2 x 4 x 2
     - Chip select per sub-channel, tCK phase and rank, active low
   * - ``phy_wr_en_o``
     - out
     - 2 x 8
     - Beat carries write data, per sub-channel and beat
   * - ``phy_wr_data_o``
     - out
     - 2 x 8 x 40
     - Write beats, 32 data bits and 8 check bits each
   * - ``phy_wr_mask_o``
     - out
     - 2 x 8
     - Data mask per beat, high to mask the beat on all five devices
   * - ``phy_rd_en_o``
     - out
     - 2 x 8
     - Read data is due from the DRAM on this beat
   * - ``phy_rd_valid_i``
     - in
     - 2 x 8
     - Returned read beat is valid
   * - ``phy_rd_data_i``
     - in
     - 2 x 8 x 40
     - Returned read beats
   * - ``dram_reset_n_o``
     - out
     - 1
     - DRAM RESET_n, low after a datapath reset until the initialization
       table releases it
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB control
   * - ``paddr_i``
     - in
     - 12
     - APB byte address, registers are 32-bit aligned
   * - ``pwdata_i``, ``prdata_o``
     - in, out
     - 32
     - APB data
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1
     - APB ready and error
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, ``INT_STATUS & INT_ENABLE`` not zero

Packed port arrays are flattened with the first index most significant. For
example ``phy_ca_o[sc][phase]`` occupies bits ``[(sc*4+phase)*14 +: 14]`` of the
flat vector, and beat *b* of sub-channel *sc* of ``phy_wr_data_o`` occupies
bits ``[(sc*8+b)*40 +: 40]``.

Flits
-----

A flit is 64 bytes. Bytes 0 to 3 are the link header, bytes 4 to 59 the
payload and bytes 60 to 63 the CRC. The CRC is the CRC-32 of zlib
(reflected polynomial 0xEDB88320, initial value and final XOR 0xFFFFFFFF)
over bytes 0 to 59, stored least significant byte first. In Python,
``zlib.crc32(flit[0:60]) == int.from_bytes(flit[60:64], "little")``.

The header is a little-endian 32-bit word.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - kind
     - 0 idle, 1 read class, 2 write class, 3 response class
   * - 9:2
     - seq
     - Sequence number of a class flit. In an idle flit, bits 6:0 hold a
       control code (0 plain, 1 INIT, 2 INIT_ACK) and bit 7 holds the epoch
       bit of INIT and INIT_ACK
   * - 17:10
     - ack
     - Sequence number of the last flit received in order
   * - 18
     - nak
     - The receiver wants a replay from ``ack + 1``
   * - 20:19
     - credit class
     - 0 read, 1 write, 2 response, 3 none
   * - 28:21
     - credit count
     - Cumulative credits of that class granted since the link came up,
       modulo 256
   * - 31:29
     - head offset
     - Payload word (8 bytes) where the first packet head of this flit
       starts, 0 to 6, or 7 when no head starts in this flit. A fill word is
       not a packet head, so a flit whose only head word is fill has head
       offset 7. The block also accepts the fill word's position there

The ack, nak and credit fields are filled in when a flit is transmitted, so a
replayed flit carries current values.

Link bring-up
~~~~~~~~~~~~~

Each end is down, synchronizing or up. A down end sends idle INIT flits. An
end that receives INIT, in any state, clears its link state (next sequence
number 0, expected sequence number 0, replay buffer empty, credit counts 0,
partial packets discarded), enters synchronizing and sends idle INIT_ACK flits
until it receives a valid flit that is not INIT. Whether a response packet
begun before a restart is dropped or finished is free, and the host takes the
stream up at the first flit whose head offset marks a head. An end that
receives INIT_ACK while down clears its link state and goes up. A
synchronizing end that receives any valid flit other than INIT goes up and
processes that flit normally. INIT_ACK received while up is ignored. Flits
with a bad CRC are ignored in every state except up, and ``ERR_LINK_CRC``
counts them in every state.

An end sends INIT with its epoch bit, which it changes every time it
restarts, and sends INIT_ACK with the epoch bit of the last INIT it received.
Control codes are compared on bits 6:0. An end that is down goes up on
INIT_ACK only when the INIT_ACK's epoch bit equals its own. Without the epoch
bit, a host that restarts within a round trip of coming up could take an
INIT_ACK of the older handshake and come up alone, and the two ends would then
disagree on credits. The block always sends INIT with epoch bit 0. It is
protected against INIT_ACKs of an older handshake because it stays down,
ignoring every flit, until the memory side has finished initialization.

The block stays down, sending INIT, from the end of a datapath reset until
the memory side has finished initialization. A host that sees INIT from an
up link must treat every request outstanding on that link as lost. The two
ends may also start together, in which case both send INIT, both move to
synchronizing and both go up on the first INIT_ACK.

Reliability
~~~~~~~~~~~

Read-class, write-class and response-class flits carry sequence numbers from
one counter per direction, starting at 0 and wrapping at 256. Idle flits carry
none and are never replayed. The receiver accepts only the expected sequence
number. A flit with a bad CRC, or one ahead of the expected number, is dropped
and answered with one nak, with ``ack`` naming the last flit accepted. No
further nak is sent until a flit has been accepted again. A flit behind the
expected number (``(expected - seq) mod 256`` from 1 to 128) is a duplicate.
It is dropped and acknowledged again, so a replayed flit whose requests were
already accepted is never decoded twice.

The transmitter keeps up to 64 unacknowledged flits. On a nak it sends again
every stored flit after ``ack``, in order, then continues with new flits. When
no acknowledge has arrived for ``LINK_REPLAY_TIMEOUT`` link cycles while flits
are stored, it replays the same way. An acknowledge frees every stored flit up
to and including ``ack``. The block acknowledges in every flit it sends, and
sends an idle flit when it has nothing else, so an acknowledge is never held
back by a lack of traffic.

Credits
~~~~~~~

Credits count flits per class. The block grants read-class and write-class
credits, one per free entry of its two 64-flit receive buffers, so the host
starts with 64 of each after bring-up. The host grants response credits. Each
flit carries one credit field. The block alternates between the read and
write classes and the host always sends the response class (or none). The
count is the total granted since bring-up, modulo 256, so a lost or repeated
field does no harm. A sender may send a new class flit only while it has a
credit of that class, and a replayed flit uses no new credit. The block frees a
receive-buffer entry when the packet decoder has consumed the flit. A host
has at most 128 response credits outstanding.

Packets
-------

The class flits of one class form one byte stream: payload byte *k* of a flit
is flit byte 4 + *k*. Packets are padded to a multiple of 8 bytes and follow
each other in that stream with no gap, so a packet can start at any payload
word and can span flits. A head word of all zeros means that the rest of this
flit is fill, and the next packet of the class starts at word 0 of the next
flit of that class. A sender uses fill to send a partly filled flit without
waiting for more packets.

Every multi-byte field is little-endian and every bit field is numbered from
bit 0 of the first byte.

Packet head
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - type
     - 1 read, 2 write, 3 response. Type 0 is used only in the fill word,
       which is all zeros
   * - 3:2
     - address mode
     - 0 full 32-bit address, 1 signed 16-bit delta, 2 signed 8-bit delta,
       3 reserved
   * - 7:4
     - count
     - Number of messages minus one (1 to 16 messages)
   * - 15:8
     - destination ID
     - Must equal ``DEST_ID``. In a response packet, the block's ``DEST_ID``
   * - 25:16
     - length
     - Packet length in 8-byte words, head and padding included
   * - 31:26
     - reserved
     - Sent as 0, ignored
   * - 63:32
     - base
     - Base address in 32-byte units (byte address bits 36:5)

Read packets travel only in the read class. Write packets travel only in the
write class and may mix read and write messages. Response packets travel in
the response class.

Request messages
~~~~~~~~~~~~~~~~

A request message is a 32-bit fixed part followed by an address field of 4, 2
or 1 bytes as the packet's address mode says. Messages follow each other with
no padding, so a message is 8, 6 or 5 bytes long.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - op
     - 0 read, 1 write
   * - 10:1
     - request ID
     - Chosen by the host, unique among its outstanding requests
   * - 13:11
     - size
     - Bytes / 32 minus one (32 to 256 bytes)
   * - 15:14
     - priority
     - 0 lowest, 3 highest
   * - 23:16
     - thread ID
     - Carried for the host, not used for scheduling
   * - 31:24
     - timeout
     - Age limit in units of 64 memory cycles, 0 for none

The request address, in 32-byte units, is the full field in mode 0 and
``base + delta`` in modes 1 and 2, with the delta sign-extended. The sum is
formed in 33 bits. A sum below 0 or at or above 2^32 is out of range.

After the messages the packet continues at the next 8-byte boundary with the
write data of its write messages, in message order, each exactly its size
long. So a read packet is ``ceil8(8 + count * m)`` bytes and a write packet is
``ceil8(8 + count * m) + sum of write sizes``, where *m* is the message length
and ``ceil8`` rounds up to a multiple of 8. A packet of eight reads with
16-bit deltas is 56 bytes, one flit.

A request must not cross a 256-byte block, and a request of 64 bytes or more
must start on a 64-byte boundary. Request ``sector = address mod 8`` is its
32-byte sector in its block.

Response packets
~~~~~~~~~~~~~~~~

A response packet has the same head with type 3, address mode 0, base 0 and
the block's ``DEST_ID``, followed by 32-bit response messages, padding to 8
bytes, and then the read data of the messages of kind 0, in message order.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 9:0
     - request ID
     - ID of the request answered
   * - 12:10
     - status
     - 0 OK, 1 poisoned (data carries an uncorrectable error), 2 format
       error, 3 destination mismatch, 4 address error, 5 retired rank
   * - 15:13
     - size
     - Size field of the request
   * - 17:16
     - kind
     - 0 read data follows, 1 write completion, 2 error without data
   * - 31:18
     - reserved
     - 0

A response of kind 0 has status OK or poisoned and carries exactly its size
of data. Every other response carries none. The block puts several responses
in one packet when several are ready, and never holds a ready response back to
wait for more.

Request processing
------------------

Address map
~~~~~~~~~~~

The byte address is mapped by programmable bit selects. The two fields of
``MAP_SC_RANK`` name the byte address bit that selects the sub-channel and
the rank, ``MAP_BG`` and ``MAP_BA`` name one bit per bank-group and bank bit, and
``MAP_COL`` names the bits for column bits C9 to C6. Byte address bits 7:5 are
always C5:C3, so a request stays in one row and one burst group. The row is 18
bits starting at byte address bit ``MAP_ROW_BASE``. C2:C0 are always 0.
Within a 32-byte sector, byte address bits 4:2 select the beat, in order on
the data bus, and bits 1:0 select the byte of ``d``, with byte 0 in
``d[7:0]`` (see `SEC-DED code`_). Each select must name a bit from 8 to 36
and the selects must be distinct. The block does not check this. A request
whose byte address is at or above ``CAPACITY`` x 64 KB gets an address error.

A request is served as bursts of 64 bytes (BL16) on one sub-channel, one per
64-byte half of its span, and a lone 32-byte sector is served as a BC8 burst
with C3 choosing the half.

Request IDs
~~~~~~~~~~~

The block keeps a flag per request ID. A request, including one that will be
answered with an error, whose ID is already in flight is dropped without a
response. The drop is counted in ``ERR_DROPPED_ID``, its ID is logged in
``LOG_DROPPED_ID`` and ``INT_STATUS.DROPPED_ID`` is set. An ID stops being
in flight when its response has been queued for the packer: at admission for
write completions and error responses, and when the read data has been read
out of the reassembly buffer for reads. The host must not reuse an ID before
it has received the response.

Errors
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Fault
     - Outcome
   * - Head word of all zeros where a head is expected, which is fill and
       not a fault
     - The rest of the flit is skipped
   * - Head type not allowed in its class, address mode 3, length below 2
       words or above 529 words
     - No response. ``ERR_PKT_FAULT`` counts it, ``INT_STATUS.PKT_FAULT`` is
       set, and the decoder discards its class stream up to the next flit whose
       head offset marks a head. Packets lost that way get no response.
   * - Destination ID differs from ``DEST_ID``
     - Error response (status 3) for every message, nothing executed, the
       next packet starts at the length
   * - Read packet whose length differs from ``ceil8(8 + count * m)``, write
       packet whose length differs from the sum above, or a write message
       in a read packet
     - Error response (status 2) for each of the first ``count`` message
       positions that lie wholly inside the length, nothing executed, the next
       packet starts at the length
   * - Address out of range, a request crossing a 256-byte block, a request
       of 64 bytes or more not 64-byte aligned, an address at or above
       the capacity
     - Error response (status 4) for that request only, and its write data
       is dropped. Capacity is checked before retirement, so an address at
       or above the capacity gets status 4 on any rank.
   * - Request to a retired rank
     - Error response (status 5) for that request only

Every error response passes the request-ID check. Error responses carry the
request's size field and no data. ``ERR_PKT_ERRRSP`` counts packets answered
with status 2 or 3.

Ordering
--------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests that meet
     - Outcome
   * - Two requests in one class
     - Executed in packet order and message order
   * - A read-class and a write-class request
     - Order is free. A host that needs a read to see a write waits for the
       write completion before sending the read.
   * - Write then read of one 256-byte block, same class
     - The read returns the write's data for every sector the write covered
   * - Read then write of one block, same class
     - The read returns the data from before the write
   * - Write then write of one block, same class
     - The later write wins byte for byte, and a read after both sees the
       later data where they overlap
   * - A write completion and the data write to DRAM
     - The completion may be sent before the data reaches DRAM. A read
       admitted after the write, in either class, still returns the new data.
   * - Responses in one response packet or in consecutive packets
     - Any order. Write completions are queued at admission, read responses
       when their data is complete.
   * - Credits and acknowledges
     - Cumulative, so their order relative to data flits is free

Memory interface
----------------

Timing of the PHY ports
~~~~~~~~~~~~~~~~~~~~~~~

One memory cycle is four tCK and eight data beats (unit intervals). tCK *T*
is phase ``T mod 4`` of memory cycle ``T div 4``, and beat *U* is beat
``U mod 8`` of memory cycle ``U div 8``. A command is sent in tCK phase 0 or 2,
so at most two commands leave per memory cycle and sub-channel. A one-cycle
command drives CA and pulls the rank's chip select low in its tCK. A two-cycle
command pulls chip select low in its first tCK only and drives the second half
of CA in the next tCK. Chip select is high on every other tCK. CA is 0 when no
command is sent.

A RD sent in tCK *T* is answered by the DRAM on the beats from
``2 * (T + CL)``: 16 beats for BL16, 8 beats for BC8. The block raises
``phy_rd_en_o`` on exactly those beats. The PHY returns the beats on
``phy_rd_data_i`` with ``phy_rd_valid_i``, in order, after a fixed delay of at
least one memory cycle. The block relies only on the order and the valid bits.

The delay also has an upper bound. The last beat of a RD sent in tCK *T*
must be on ``phy_rd_data_i`` by memory cycle ``T div 4 + 2 * D - 3``, where *D*
is the number of RDs that the read capture of a sub-channel holds (64). So the
block supports up to 125 memory cycles from a RD to its last beat. The bound
relies on the column commands of a sub-channel being at least 8 tCK apart,
which the block keeps. At the largest CL of 120 tCK, a BL16 RD sent in tCK
phase 2 has its last beat on ``phy_rd_en_o`` 32 memory cycles after the RD,
which leaves a PHY delay of at most 93 memory cycles. A longer delay is not
supported.

A WR sent in tCK *T* takes its data on the beats from ``2 * (T + CWL)``, where
the block drives ``phy_wr_en_o``, ``phy_wr_data_o`` and ``phy_wr_mask_o``. CL and
CWL are registers (``LAT``) and CWL must be at least 28 tCK.

DDR5 command encoding
~~~~~~~~~~~~~~~~~~~~~

The encoding follows the DDR5 command truth table. CA bits not listed are 0.
CID bits are 0. ``H`` is 1 and ``L`` is 0, listed as CA0, CA1, CA2, CA3, CA4.

.. list-table::
   :header-rows: 1
   :widths: 12 16 36 36

   * - Command
     - CA0 to CA4
     - First tCK, other bits
     - Second tCK
   * - ACT
     - L L (CA2 to CA4 are R0 to R2)
     - CA5 = R3, CA7:6 = BA, CA10:8 = BG
     - CA12:0 = R16:R4, CA13 = R17
   * - WR
     - H L H H L
     - CA5 = 1 for BL16 and 0 for BC8, CA7:6 = BA, CA10:8 = BG
     - CA8:1 = C10:C3, CA10 = 0 for auto-precharge, CA11 = 1
   * - RD
     - H L H H H
     - CA5 = 1 for BL16 and 0 for BC8, CA7:6 = BA, CA10:8 = BG
     - CA0 = C2, CA8:1 = C10:C3, CA10 = 0 for auto-precharge
   * - MRW
     - H L H L L
     - CA12:5 = mode register address
     - CA7:0 = operand
   * - PRE
     - H H L H H
     - CA7:6 = BA, CA10:8 = BG
     - one tCK only
   * - PREsb
     - H H L H L
     - CA7:6 = BA, CA10 = 1
     - one tCK only
   * - PREab
     - H H L H L
     - CA10 = 0
     - one tCK only
   * - REFab
     - H H L L H
     - CA10 = 0
     - one tCK only
   * - REFsb
     - H H L L H
     - CA7:6 = BA, CA10 = 1
     - one tCK only
   * - SRE
     - H H H L H
     - CA9 = 1
     - one tCK only
   * - PDE
     - H H H L H
     - CA9 = 0, CA10 = 1
     - one tCK only
   * - MPC
     - H H H H L
     - CA12:5 = opcode
     - one tCK only
   * - NOP
     - H H H H H
     - none
     - one tCK only, also used to leave power-down and self-refresh

Note that ACT uses CA2 to CA5 for R0 to R3, as in the truth table. The second
tCK of a two-cycle command is in the tCK after the first, so a two-cycle
command in phase 0 occupies phases 0 and 1 and one in phase 2 occupies phases
2 and 3.

Timing constraints
~~~~~~~~~~~~~~~~~~

Every constraint is a minimum number of tCK from the first tCK of one command
to the first tCK of the next, held in a register of the active timing set.
The device model checks each of these and flags any command that comes early.

.. list-table::
   :header-rows: 1
   :widths: 16 44 12 28

   * - Register
     - From, to
     - Reset
     - Scope
   * - ``T_RCD``
     - ACT to RD or WR
     - 36
     - bank
   * - ``T_RP``
     - PRE (or auto-precharge point) to ACT or REF
     - 36
     - bank
   * - ``T_RAS``
     - ACT to PRE
     - 71
     - bank
   * - ``T_RC``
     - ACT to ACT
     - 107
     - bank
   * - ``T_RRD_S``
     - ACT to ACT, other bank group
     - 8
     - rank
   * - ``T_RRD_L``
     - ACT to ACT, same bank group
     - 11
     - rank
   * - ``T_FAW``
     - window holding at most four ACT
     - 32
     - rank
   * - ``T_CCD_S``
     - RD to RD or WR to WR, other bank group
     - 8
     - rank
   * - ``T_CCD_L``
     - RD to RD, same bank group
     - 11
     - rank
   * - ``T_CCD_L_WR``
     - WR to WR, same bank group
     - 44
     - rank
   * - ``T_WTR_S``
     - WR to RD, other bank group
     - 48
     - rank
   * - ``T_WTR_L``
     - WR to RD, same bank group
     - 64
     - rank
   * - ``T_RTP``
     - RD to PRE
     - 17
     - bank
   * - ``T_WR``
     - WR to PRE
     - 108
     - bank
   * - ``T_RTW``
     - RD to WR, any rank
     - 14
     - sub-channel
   * - ``T_RTR_RANK``
     - RD to RD, other rank
     - 10
     - sub-channel
   * - ``T_WTW_RANK``
     - WR to WR, other rank
     - 10
     - sub-channel
   * - ``T_WTR_RANK``
     - WR to RD, other rank
     - 10
     - sub-channel
   * - ``T_PPD``
     - PRE to PRE (any kind)
     - 2
     - rank
   * - ``T_RFC1``
     - REFab to any command but NOP, 1x mode
     - 650
     - rank
   * - ``T_RFC2``
     - REFab to any command but NOP, 2x mode
     - 353
     - rank
   * - ``T_RFCSB``
     - REFsb to ACT or REFsb of the refreshed bank index
     - 254
     - rank
   * - ``T_RRD_SB``
     - REFsb to ACT of another bank
     - 66
     - rank
   * - ``T_XP``
     - power-down exit to any command
     - 17
     - rank
   * - ``T_CPDED``
     - PDE to any command
     - 11
     - rank
   * - ``T_XS``
     - self-refresh exit to any command
     - 672
     - rank
   * - ``T_MRD``
     - MRW to any command
     - 31
     - rank

The smallest legal value of ``T_CCD_S``, ``T_CCD_L``, ``T_CCD_L_WR``,
``T_RTR_RANK`` and ``T_WTW_RANK`` is 8, one BL16 burst. A smaller programmed
value is applied as 8, so two RD or two WR commands of one sub-channel are
always at least 8 tCK apart, which the write buffer and the read return path
rely on.

Since every limit runs from command to command, the ones that end or start
at a data transfer hold the latency of that data. ``T_RTW``, ``T_WTR_S``,
``T_WTR_L``, ``T_WTR_RANK`` and ``T_WR`` therefore grow with CL or CWL, and
their reset values are those of the reset ``LAT`` (CL 36, CWL 34). With
other latencies a timing set raises them as the DRAM's rules give for that
pair. The block keeps to the values as programmed and does not derive them
from ``LAT``.

An auto-precharge takes effect at the earliest tCK at which a PRE to that bank
would have been legal, that is ``T_RAS`` after its ACT and ``T_RTP`` or
``T_WR`` after every RD or WR to the bank, and ``T_RP`` runs from there. The
ACT that follows an auto-precharge waits for ``T_RAS`` + ``T_RP`` after the
bank's ACT and ``T_RTP`` + ``T_RP`` or ``T_WR`` + ``T_RP`` after each RD or WR
to the bank, each under the limits in force at that ACT, so after a swap
window has closed the new set alone times it. An ACT or a column command needs
its bank closed or open as in DDR5, and REFab needs every bank of the rank
closed for ``T_RP``.

REFab, SRE, MRW and MPC wait ``T_RFCSB`` after any REFsb of their rank,
because they act on the banks that are still refreshing. The block keeps the
commands it issues clear of every limit above and of ``ZQ_TIME.T_ZQCAL``,
``ZQ_TIME.T_ZQLAT`` and ``PWR_CTRL.T_PD`` (see `ZQ calibration`_ and
`Power-down`_). It does not count the commands of the initialization table.

A timing-set swap takes effect on a sub-channel at once, and until the
largest constraint of either set has elapsed every limit of that sub-channel
is the larger of its old and new value, field by field. A command issued just
before the swap is therefore measured against the larger limit as well.

Refresh
~~~~~~~

Refresh is counted per rank from the first tCK of the first memory cycle in
which traffic runs after initialization. The interval *I* is ``REF_TREFI``
tCK in 1x mode and ``REF_TREFI``/2 (rounded down) in 2x mode. The ranks of a
sub-channel are staggered by half an interval, so that they never fall due
together: with traffic starting at tCK *S*, rank 0 falls due at
``S + I + k * I`` and rank 1 at ``S + I + I div 2 + k * I`` for every
*k* >= 0. For example, with the reset value ``REF_TREFI`` = 8580 in 1x mode,
rank 0 is due 8580 tCK after the start and rank 1 is due 12870 tCK after it.
A new ``REF_TREFI`` takes effect from a rank's next due point on. That due
point keeps its time and the new interval runs from it, at the rate of the
mode the rank is in until its mode write.

The debt of a rank is the number of due points passed minus the refreshes
issued to it. It must stay between ``-REF_CTRL.PULLIN`` and
``REF_CTRL.POSTPONE`` + 1 at every tCK, and the device model flags any tCK at
which it does not. A REFab pays one.

Refreshes of one rank follow one another no closer than its ``T_RFC``
rounded up to whole memory cycles (356 tCK for ``T_RFC2`` and 652 tCK for
``T_RFC1`` of the reset timing set). A rank can therefore keep its debt within
the limits only while the interval of its mode is longer than that, and a rank
under load also needs the time to close its banks before each REFab. With the
reset timing set, 2x mode needs a ``REF_TREFI`` above 712.

The block refreshes a rank early, down to the pull-in limit, while nothing is
queued for it, and gives an early refresh up when a request of the rank is
queued before the REFab issues. While requests of the rank are queued, it
waits until the debt reaches ``POSTPONE`` (1 when ``POSTPONE`` is 0). From
then on the rank gets no ACT and no RD or WR, its open banks are closed with
PREab and the REFab issues as soon as the timing allows. A stream of row hits
therefore cannot hold off a refresh at its limit. Other ranks keep being
served meanwhile.

A commit that lowers ``PULLIN`` or ``POSTPONE`` does not undo refreshes
already issued. A debt below the new ``-PULLIN`` is left to rise with the
due points, and no refresh is pulled in until it is above it again. A debt
above the new ``POSTPONE`` is refreshed at once, as at the limit, but each
REFab takes ``T_RFC``, so a due point can pass before the debt is paid down.
Until the debt is down to the new ``POSTPONE``, it is bounded by the larger of
the old and new ``POSTPONE`` + 1, where the old value is the one in force
before the commit, and by the new limits from then on.

Same-bank refresh
~~~~~~~~~~~~~~~~~

Same-bank refresh is used in 2x mode with ``REF_CTRL.SAME_BANK`` set, and
REFsb is never issued in 1x mode. The debt is then kept per bank index
(rank and bank address, covering that bank in all eight bank groups): every
due point adds one to each of the four indexes of the rank, a REFsb pays its
own index and a REFab pays all four. Each index must stay within the same
limits as above, so a rank needs four REFsb, one per index, every interval.

An index whose debt reaches ``POSTPONE`` while the rank has requests queued
is refreshed on its own: its eight banks get no ACT and no RD or WR, those
that are open are closed with PREsb, and the REFsb issues once the timing
allows. The other banks of the rank keep serving requests meanwhile, subject
to ``T_RRD_SB`` after the REFsb and ``T_RFCSB`` for the refreshed index. A
rank with nothing queued is refreshed early with REFab, as in all-bank mode.

The indexes of a rank are refreshed in turn. When several indexes are at
``POSTPONE``, they take turns in index order, starting after the index of
the rank's last REFsb, and an index above ``POSTPONE`` goes before those at
it. For example, after a REFsb of index 2 with indexes 0, 1 and 3 at the
limit, the order is 3, 0, 1.

Refresh mode
~~~~~~~~~~~~

The refresh mode of a rank is set in DDR5 mode register MR4, bit OP[4] (0 for
the normal 1x mode, 1 for the 2x fine granularity mode). The block writes it
with MRW to address 4 and the operand ``OP[4] << 4``, every other operand bit
0. MRW, like MPC, is issued only with every bank of the rank idle.

After a datapath reset the sequencer starts the rank setup once the
initialization table has finished and before traffic starts. Every rank,
retired or not, gets the MRW of the committed mode, and every retired rank
then gets SRE. Traffic starts after that. The timing checks of the block do
not see the commands of the table, so a table must end with a WAIT that
covers ``T_MRD`` after its last MRW and ``ZQ_TIME.T_ZQLAT`` after a ZQCal
Latch.

When a commit changes ``REF_CTRL.MODE_2X``, each rank that is awake changes
mode on its own while the other rank keeps serving:

#. The rank gets no ACT and no RD or WR, and its open banks are closed with
   PREab.
#. It gets REFab, in the old mode, until the debt of every index is at most
   0 (REFsb for single indexes where a REFab would pass the pull-in limit).
   A rank that leaves 2x mode gets a REFab only while every index owes.
   Otherwise it gets a REFsb for an index that owes, one with an odd count
   first, which pays that index and evens its count at once. Such an index is
   closed with PREsb and refreshed before step 1 closes the other banks, so
   that a commit in the middle of a round of same-bank refreshes does not
   delay the rest of the round.
#. When it leaves 2x mode and some index has had an odd number of refreshes
   in 2x mode since the last mode write, it gets extra refreshes until every
   index has an even number: a REFab while all four indexes are odd, a REFsb
   of an odd index while only some are. An extra REFab pays one of every
   index when some index owes a refresh and no index is at the pull-in limit,
   and an extra REFsb pays its own index when that index owes one. Otherwise
   an extra refresh pays no debt.
#. It gets the MRW of the new mode. The rank's next due point is one
   interval of the new mode after the first tCK of the memory cycle that
   holds the MRW. A debt of at most 0 restarts at 0.

A rank that leaves 2x mode does not go back to step 2 once step 2 has ended.
From then until its MRW, every REFab pays one of every index when some index
owes a refresh and no index is at the pull-in limit, and every REFsb pays its
own index when that index owes one. A debt still owed at the MRW is carried
into 1x mode index by index, halved and rounded up, as for a rank that wakes
from self-refresh (see `Self-refresh`_). The extra refreshes and the MRW
follow one another, each waiting ``T_RFC`` at most once.

The block counts the debt per memory cycle. Step 2 ends in the first memory
cycle in which the block counts every index of the rank at most 0, and a due
point is counted in the memory cycle that holds it, after a refresh issued in
that cycle. An extra refresh that pays nothing and the MRW are not issued in
the three memory cycles before a due point of the rank.

A rank that enters 2x mode has no extra refreshes. A due point that passes
before its MRW sends it back to step 2.

A commit that restores the rank's own mode before its MRW does not end the
change at once. The rank still pays its debt and then gets an MRW of its own
mode, with no extra refreshes, which comes with every debt at most 0 and, like
any MRW of MR4, starts the rank's next interval.

Each rank is timed by the mode it is set to, that is the mode of the last
MRW of MR4 that it got. Its ``T_RFC`` is ``T_RFC2`` from its MRW into 2x mode
until its MRW out of it, and ``T_RFC1`` otherwise, and it gets REFsb only while
it is set to 2x mode. During a change the two ranks of a sub-channel can
therefore be timed differently, and each rank pays step 2 at the rate of its
old mode. The ``T_RFC`` in force counts from the rank's last REFab, so after
the MRW that leaves 2x mode the next command waits ``T_RFC1`` from the last
REFab of 2x mode. This is up to ``T_RFC1`` - ``T_RFC2`` longer than DDR5
needs, once per change.

For example, with the reset timing set and ``REF_TREFI`` 1,096, a loaded rank
leaving 2x mode with a debt of 3 gets a REFab every 356 tCK (``T_RFC2``
rounded up to memory cycles) while its due points come every 548 tCK, so its
debt falls by one about every 1,000 tCK.

The commit completes once every awake rank of the sub-channel has had its
MRW. A rank in self-refresh gets the MRW when it leaves (see
`Self-refresh`_).

Self-refresh
~~~~~~~~~~~~

A rank in self-refresh refreshes itself. A due point of a rank that falls in
a memory cycle strictly between the cycle of its SRE and the cycle of its SRX
is not counted, and a due point in either of those two cycles is. The debt of
the rank is kept across self-refresh, so refreshes postponed before the SRE
are still owed after the SRX.

The rank enters self-refresh with PREab if a bank is open, then REFab until
no index owes a refresh (as far as the pull-in limit allows), then SRE. It
leaves with SRX, and gets no command for ``T_XS`` after it. Then come, in
this order:

#. If the refresh mode was changed from 2x to 1x meanwhile, the extra
   refreshes of step 3 of `Refresh mode`_, issued in 2x mode, until every
   index has an even number of 2x refreshes since the last mode write: a
   REFab while all four indexes are odd, a REFsb of an odd index while only
   some are. They pay no debt.
#. If the refresh mode was changed meanwhile, the MRW of the new mode.
#. A REFab, the exit refresh. It covers the refresh that the DRAM may have
   missed internally at the exit, and it pays no debt.

Only then does the rank get other commands. A rank gets no REFab or REFsb
between its SRE and its SRX. For example, a rank that enters self-refresh in
2x mode after an odd number of REFab since its last mode write, and sleeps
through a commit of 1x mode, gets SRX, REFab, MRW of MR4 with operand 0x00
and REFab.

A rank that gets the MRW after its SRX can owe refreshes, from a due point
in the memory cycle of its SRE or SRX or from debt it could not pay before
the SRE. At that MRW a debt of at most 0 restarts at 0, as for an awake rank,
while a positive debt stays owed in the new mode. It is doubled when the rank
enters 2x mode and halved, rounded up, when it leaves it, so a debt of 1 in
2x mode is still 1 in 1x mode. The next due point is one interval of the new
mode after the first tCK of the memory cycle that holds the MRW.

With ``PWR_CTRL.SR_EN`` set, a rank that has had nothing queued for
``PWR_IDLE.SR_IDLE`` memory cycles enters self-refresh, and leaves it as soon as
a request of the rank is queued.

A rank that is in self-refresh when its ``RETIRE`` bit reaches the memory
side stays there if none of its requests is queued. Requests of the rank
that were admitted before the bit wake it about 20 memory cycles after the
bit arrives, because admission may still pass such requests on until then.
They are served, the rank enters self-refresh again as described under `Rank
retirement`_, and the commit completes only after that SRE.

Power-down
~~~~~~~~~~

With ``PWR_CTRL.PD_EN`` set, a rank that has had nothing queued for
``PWR_IDLE.PD_IDLE`` memory cycles, and has no refresh, ZQ calibration or mode
change pending, gets PDE. Its banks may stay open. It gets PDX as soon as a
request of the rank is queued, a refresh falls due (debt 1 or more), ZQ
calibration is due, the rank is retired, the refresh mode changes or
self-refresh is due. PDX comes no earlier than ``T_CPDED`` and ``PWR_CTRL.T_PD``
tCK after the PDE, and the next command no earlier than ``T_XP`` after the
PDX. The rank gets no other command while it is in power-down.

The PDE also waits until the data of the rank's last RD and WR is off the bus.
It comes no earlier than ``CL`` + 9 tCK after the last RD to the rank and
``T_WR`` + 1 tCK after its last WR, so a short ``PD_IDLE`` cannot cut a burst
short.

A read to a rank in power-down is delayed by ``T_XP`` and about four memory
cycles more, about 9 link cycles with the reset values. A read to a rank in
self-refresh is delayed by ``T_XS``, ``T_RFC`` of the exit refresh and about
four memory cycles more. The latency target excludes the time the rank was
held (see `Latency`_).

ZQ calibration
~~~~~~~~~~~~~~

With ``PWR_CTRL.ZQ_EN`` set, each rank is calibrated every ``ZQ_CTRL.ZQ_INTERVAL`` x 1,024
memory cycles, counted from its previous ZQCal Start (from the datapath
reset for the first one), and the other rank
keeps serving meanwhile. The rank gets no ACT, RD or WR while its banks are
closed with PREab and the MPC ZQCal Start (opcode 0x05) issues, and then
serves requests again. ``ZQ_TIME.T_ZQCAL`` tCK (rounded up to whole memory cycles,
plus one) later it is held again, closed with PREab, and gets the MPC ZQCal
Latch (opcode 0x04). No command goes to the rank for ``ZQ_TIME.T_ZQLAT`` tCK after
the Latch. Calibration waits while the rank is in self-refresh, and a rank in
power-down leaves it first.

Once the Start is due, it goes before every refresh of the rank that has
room, which is the case while no bank index owes more than ``POSTPONE`` and
``POSTPONE`` is not 0. Such a refresh issues after the Start and still has a
whole interval in hand. A refresh for which the rank is already held when the
Start falls due is completed first, and so is a refresh without room. The
Start can therefore issue later than it otherwise would by the time to close
the rank for that refresh (up to ``T_WR`` and ``T_RP``) and its ``T_RFC``.
A Start or Latch that falls due while the rank changes its refresh mode waits
until the rank has had its MRW.
An early refresh of an idle rank that has not issued yet gives way to the
Start instead.

Rank retirement
~~~~~~~~~~~~~~~

A rank is retired by its bit in ``RETIRE``. Admission answers every request
to a retired rank with status 5 from the cycle the bit reaches the memory
side. Requests of the rank that were admitted before are served as usual,
including writes of a drain in progress. Once none is left, the rank enters
self-refresh as described under `Self-refresh`_ (PREab, REFab while
refreshes are owed, SRE) and gets nothing else after that: no refresh and no
other command. A refresh at its limit may still issue while the queued
requests drain, but no refresh is pulled in.

Clearing the bit returns the rank to service. The rank gets SRX and the exit
sequence described under `Self-refresh`_, and requests to it are admitted
again from the cycle after the exit refresh is on the command port. A commit
that retires a rank completes once the rank is in self-refresh, and a commit
that clears the bit completes once the exit refresh has issued.

While a return to service is being committed, a request to the rank has one
of two outcomes. It is either answered with status 5 and not executed, so a
write answered that way leaves the memory as it was, or it is served as
usual. Which one depends only on the cycle in which admission takes it. A
request taken up to the cycle of the exit refresh gets status 5, and one taken
after it is served. Admission takes the requests of one class in order, so the requests of one class to the rank
get a run of status 5 followed by a run of served ones, and a request sent
after one that was served in its class is served too. A request that the host
sends after it has seen the commit answered (``COMMIT_DONE`` or
``COMMIT_BUSY`` low) is served. A request admitted before the commit's image
reaches the memory domain gets status 5. Note that the host cannot see
admission, and a request sent before the ``COMMIT`` write may still wait in
the block (for a credit or a write slot) and be admitted after the exit
refresh, so such a request can also get either answer.

For example, the host sends a write of a block and then a read of it in
one write packet while the return is in flight. The answers can be status 5
for both, status 5 for the write and data from before the write for the read,
or a completion for the write and the new data for the read. The write is
never completed with the read answered with status 5.

A retirement is the same the other way round. The requests of a class to
the rank are served up to the cycle the bit reaches the memory side and
answered with status 5 from then on, so a request sent after one that got
status 5 gets status 5 too.

A datapath reset with the bit set leaves the rank retired: the rank setup
puts it into self-refresh before traffic starts.

SEC-DED code
~~~~~~~~~~~~

Every 40-bit beat holds 32 data bits ``d`` in bits 31:0 and eight check bits
``c`` in bits 39:32. Data bit *j* has the 7-bit column ``H[j]`` below, the
32 smallest 7-bit values with exactly three bits set. Check bit *i* for
*i* from 0 to 6 is the XOR of every ``d[j]`` whose ``H[j]`` has bit *i* set, and
``c[7]`` is the XOR of all 32 data bits and ``c[6:0]``, so a clean beat has even
parity over all 40 bits.

.. code-block:: text

   H[0..15]  =  7  11  13  14  19  21  22  25  26  28  35  37  38  41  42  44
   H[16..31] = 49  50  52  56  67  69  70  73  74  76  81  82  84  88  97  98

On a read the syndrome ``s`` is the recomputed ``c[6:0]`` XOR the received one
and ``p`` is the XOR of all 40 received bits.

.. list-table::
   :header-rows: 1

   * - p
     - s
     - Outcome
   * - 0
     - 0
     - clean
   * - 1
     - 0
     - ``c[7]`` was flipped, data is correct
   * - 1
     - one bit set, bit *i*
     - ``c[i]`` was flipped, data is correct
   * - 1
     - equal to ``H[j]``
     - ``d[j]`` was flipped and is corrected
   * - 1
     - any other value
     - uncorrectable
   * - 0
     - not 0
     - uncorrectable (two bits flipped)

A beat with one flipped bit, data or check, is a corrected beat, both for
``ERR_ECC_CE`` and for the scrub write-back. Every corrected beat counts one
in ``ERR_ECC_CE``. A read sector with an uncorrectable beat counts one in
``ERR_ECC_UE`` and its whole response gets status 1 (poisoned). The
uncorrectable beats are returned as read, while the other beats of the
response are still corrected and their corrected beats count in
``ERR_ECC_CE`` as usual.

``LOG_ECC_ADDR`` names the host burst with an error whose last beat was on
``phy_rd_data_i`` last. Of two such bursts whose last beats are in the same
memory cycle, the one of sub-channel 1 counts as the later. Bit 31 is set when
the burst has an uncorrectable beat in either of its sectors.

The ECC and scrub counters and their address logs lag the data. The counts
of every memory cycle are gathered in the memory domain and sent to the
register clock over a handshake that carries everything gathered meanwhile,
so ``ERR_ECC_CE`` and ``ERR_ECC_UE`` lose no count at any register clock rate,
however many errors the reads bring, as long as no reset comes between. An
event shows in its register at most 64 register clock cycles after the last
beat of its burst was on the PHY read port, provided the register clock is no
faster than the memory clock. A response can therefore reach the host before
its events are counted, so a count read right after the last response may
still be short.

Counts on their way are added after a write to their counter. A counter
written while errors arrive can therefore also count bursts whose last beat
came up to 64 register clock cycles before the write. The same holds after a
register reset, from which a counter can start with the counts of up to one
handshake from before the reset. A datapath reset can lose the counts of the
bursts whose last beat came up to 64 register clock cycles before it, like
the requests in flight.

Patrol scrub
~~~~~~~~~~~~

Patrol scrub reads the DRAM in the background, one 64-byte block at a time,
checks every beat with the SEC-DED code above and writes corrected data back.
Maintenance offers admission one 64-byte aligned address at a time. Only one
scrub is in flight: the next address is taken once the previous scrub has
been skipped, has returned clean or uncorrectable data, or has had its
write-back dropped or copied into its write slot. A scrub in flight is lost
in a datapath reset.

Scrub walk and rate
^^^^^^^^^^^^^^^^^^^

The walker offers block addresses in address order. It starts at address 0
after a datapath reset, goes up by 64 bytes to the last block below
``CAPACITY`` x 64 KB and then starts over at 0. Each address is offered until
admission takes it, whether the scrub is then read or skipped, so a pass
offers every block below the capacity exactly once.

Scrub reads are paced by ``SCRUB_RATE``. No scrub RD leaves the scheduler
less than ``SCRUB_RATE`` memory cycles after the previous scrub RD, whatever
the page policy and the timing set. Admission takes the next address
``SCRUB_RATE`` - 18 memory cycles after the cycle in which the previous scrub
RD left the scheduler, and only once the previous scrub has ended. An
unloaded scrub read under the closed page policy at the reset timing takes 17
cycles from its take to its RD, and the rate holds it back for the one cycle
left, so unloaded scrub RDs are exactly ``SCRUB_RATE`` memory cycles apart. A scrub read that is ready
sooner, for example because its row is open, waits in the read queue until
the rate allows its RD. A scrub RD that a refresh or host reads held back
pushes the following ones back with it instead of letting the next one
catch up. When ``SCRUB_RATE`` is shorter than the round trip of one scrub,
the round trip sets the pace instead.

After a datapath reset the first address is taken as soon as traffic starts.
An address that is skipped puts no wait on the next one, so a block of a
retired or sleeping rank adds only the few cycles of its take and decision to
a pass.

For example, a channel of 16 GB holds 2^28 blocks, so at the reset rate of
4,096 memory cycles a pass takes about 2,000 s.

``SCRUB_RATE`` 0 stops the walk. The address on offer stays on offer, and it
is the first one taken when a commit makes the rate non-zero again. A scrub
read that is already queued still issues. A new rate applies at once, to the
next take and to the next scrub RD.

Scrub read
^^^^^^^^^^

Admission takes a scrub address only in a memory cycle in
which neither request class offers a request, so host requests always go
first. The address is mapped like a host request. The scrub is skipped, with
no DRAM access and no event, when at its admission

- the address is at or above ``CAPACITY`` x 64 KB,
- its rank is retired, not yet back in service, or in self-refresh, or
- its 256-byte block has a write slot, that is, a host write (or an earlier
  write-back) to the block has been admitted and its slot has not yet been
  freed after its last WR.

Otherwise a BL16 read of the 64 bytes is queued in the read queue of its
sub-channel. It uses no read tag, gives no response and is scheduled in the
lowest class.

Scrub outcome
^^^^^^^^^^^^^

The returned beats are checked and corrected exactly like host
read data.

.. list-table::
   :header-rows: 1

   * - Read data
     - Write-back
     - Scrub event
   * - Clean
     - None
     - None
   * - At least one corrected beat, no uncorrectable beat
     - The 64 corrected bytes
     - ``ce``
   * - At least one uncorrectable beat
     - None
     - ``ue``

Each scrub read with an error gives exactly one scrub event, carrying the
DRAM address of its burst (sub-channel, rank, bank group, bank, row and
column C9:C3). Scrub events are counted and logged apart from host reads, so
``ERR_ECC_CE`` and ``ERR_ECC_UE`` count host reads only. A block with an
uncorrectable beat is never written back. Re-encoding it would store wrong
data under a matching check byte, whereas left alone it keeps its old check
bits and still reads as poisoned.

Scrub write-back
^^^^^^^^^^^^^^^^

The corrected bytes are written back as an internal write of
64 bytes. Admission opens a write slot for them with no request ID and no
completion, and the slot is filled from a 64-byte scrub buffer in the write
buffer instead of from the link. The write-back is admitted ahead of host
requests once a slot is free. It is dropped, and nothing is written, when

- a host write to the same 256-byte block was admitted after the scrub read
  was admitted (whatever the read returned, the block now holds newer data),
- the block has a write slot when the write-back is admitted, or
- the rank has been retired or taken out of service since the read.

An admitted write-back is an ordinary write slot from then on. It drains
under the water marks like any slot, a later host write to the block merges
into it while it is open or opens a slot chained after it, and a later host
read of the block is forwarded from it or waits for it, as for any write.

Scrub and host traffic
^^^^^^^^^^^^^^^^^^^^^^

Scrub never changes data that the host can see, because a
write-back only ever writes what the block held when it was read, and only
when no host write to the block came in between.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Requests that meet
     - Outcome
   * - Host read and scrub read of one block
     - Independent. Both return the DRAM contents.
   * - Host write admitted before the scrub, slot not yet freed
     - The scrub is skipped
   * - Host write admitted after the scrub read
     - The write slot does not wait for the scrub read, so the scrub may
       read the old or the new data. The write-back is dropped either way,
       and the block ends with the host's data.
   * - Host write admitted after the write-back
     - Merges into the write-back slot or is chained after it. The block
       ends with the host's bytes where they overlap and the corrected bytes
       elsewhere.
   * - Host read admitted after the write-back
     - Returns the corrected data, forwarded from the slot or read from
       DRAM after the slot is written
   * - Scrub of a rank being retired
     - A queued scrub read drains like any queued read. No new scrub read
       and no write-back reaches the rank once it is retired.

A scrub read waits in the read queue below every host read: it issues only
when no host read can use the command slot, its priority field is ignored and
its timeout never expires.

Live reconfiguration
--------------------

A commit changes the live settings while traffic runs. Its image reaches
the memory domain at most two register clock cycles plus three memory cycles
after the register clock edge that completes the ``COMMIT`` write. It settles
there for five memory cycles, so that a register reset under the handshake
can abort it, and then the sequencer applies the named groups one after
another in the order below. An image that has settled while the previous
answer has not yet been taken by the register domain, as after a register
reset, waits for it (see `Commits`_). Each group is applied to all of its
sub-channels in one memory cycle, so no unit ever acts on part of a group.
The next group starts in the memory cycle after the previous one is
complete, and the commit is answered when the last one is. A commit that
arrives before traffic has started after a datapath reset waits until it
has. A ``COMMIT`` written just after a datapath reset, before the register
domain has taken the request for the committed copy, is held in that copy.
It is applied whole with the copy before the initialization and answered in
the first memory cycle of traffic (see `Commits`_).

.. list-table::
   :header-rows: 1
   :widths: 8 18 40 34

   * - Step
     - Group
     - Applied in one memory cycle
     - Complete when
   * - 1
     - 0, timing set
     - the set in force moves to the previous set, the new set takes its
       place and the timing window opens
     - the window has closed, W memory cycles later
   * - 2
     - 1, refresh and power
     - refresh settings of the named sub-channels, and the power-down,
       self-refresh and ZQ settings of the channel
     - the DRAM of every named sub-channel runs at the committed refresh
       rate (the block writes the mode register)
   * - 3
     - 2, scheduling
     - page policy, water marks and QoS map, between two scheduler decisions
     - at once
   * - 4
     - 3, scrub
     - ``SCRUB_RATE`` of the channel
     - at once
   * - 5
     - 4, retirement
     - ``RETIRE`` bits of the ranks of the named sub-channels
     - each of these ranks is out of service if its bit is set, and back in
       service if it is clear
   * - 6
     - 7, link
     - link settings, handed to the link domain
     - at once

Groups 5 and 6 only update the committed copy for the next initialization.
A skipped group costs one memory cycle. Steps 2 and 5 wait for the ranks
for at most the ``COMMIT_WAIT`` limit that the commit carries (see
`Commits`_). When it runs out the commit ends there, timed out, and the
steps behind it are not applied.

Timing-set swap
~~~~~~~~~~~~~~~

While the window is open on a sub-channel, every constraint is enforced at
the larger of its value in the previous and the new set, so a command keeps
its distance to earlier commands under both sets. The window stays open for
exactly

.. code-block:: text

   W = ceil(L / 4) + 2 memory cycles

where L is the largest of the 27 constraints, in tCK, of the previous and
the new set of every named sub-channel. The 2 covers the memory cycle in
which the timing unit takes the new limits and a command issued in the last
cycle of the previous set. When the window closes the new set alone is in
force. For example, a swap from the reset set (largest constraint ``T_XS`` =
672) to a set with ``T_XS`` = 901 keeps the window open for 226 + 2 = 228
memory cycles.

The timing unit registers the larger set, its limits and its permissions,
and the scheduler registers its picks, so a change of the limits reaches the
command bus four memory cycles later. The swap therefore takes effect for
commands issued from the fourth memory cycle after the window opens. Commands
issued before then follow the previous set alone, and commands issued up to
four memory cycles after the window closes still follow the larger limits.

The commit target (a timing-set commit under full load within 1,000 memory
cycles) is counted from the memory cycle in which the image reaches the
memory domain to the first memory cycle with the window closed on every
named sub-channel and the new set alone in force, with traffic flowing
throughout. The window opens seven memory cycles after the image arrives
(five to settle, one step, one to apply), so a timing commit takes 7 + W
memory cycles, and at most two register clock cycles plus 10 + W memory
cycles from the ``COMMIT`` write. With constraints below 3,900 tCK it meets
the target.

Refresh rate and retirement
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A new refresh rate takes effect in the controller at once, and the block
then writes the refresh mode register of every rank of the named
sub-channels. Step 2 is complete when the DRAM of every named sub-channel
runs at the new rate. Retirement and return to service follow `Rank
retirement`_. Step 5 is complete when every rank whose bit was set is in
self-refresh and every rank whose bit was cleared has had its exit refresh,
so a request to a rank in either change may get status 5 or a normal answer
until the commit is answered, and only the new outcome after that.

Latency
-------

Unloaded read latency is counted in link cycles from the cycle the last flit
of a read packet is taken on ``rx_flit_i`` to the cycle the first flit holding
its response is taken on ``tx_flit_o``, less the DRAM time of the read. The
target is at most 48 link cycles for a read of any size to a closed bank with
the link and the DRAM idle. The PHY read delay is not part of the DRAM time,
and the target holds with a PHY delay of two memory cycles.

The DRAM time is the time that the read's own commands need at the DRAM. It
runs from its ACT to the end of its last burst: ``T_RCD`` to the first RD,
``T_CCD_L`` from each RD to the next, ``CL`` from the last RD to its data and
the last burst itself (8 tCK for BL16, 4 tCK for BC8). The bursts of a request
are in one bank, so ``T_CCD_L`` applies between them, and a value below 8
counts as 8 (see `Timing constraints`_). Commands leave only in tCK phases 0
and 2, so ``T_RCD`` and ``T_CCD_L`` are each rounded up to an even number of
tCK. For a read of *n* bursts

.. code-block:: text

   DRAM time = ceil2(T_RCD) + (n - 1) * ceil2(max(T_CCD_L, 8)) + CL + burst  tCK

where ``ceil2`` rounds up to an even number. The time is converted to link
cycles by the ratio of the clocks, 575 / 2,200 (0.2614 link cycles per tCK).

For example, a 256-byte read at the reset timing set is four BL16 bursts.
Its DRAM time is 36 + 3 x 12 + 36 + 8 = 116 tCK, where the ``T_CCD_L`` of 11
tCK is rounded up to 12. That is 52.7 ns or 30.3 link cycles, so the read
meets the target when its first response flit is taken at most 78.3 link
cycles after its request flit. A 32-byte read (one BC8) has 76 tCK of DRAM
time, a 64-byte read 80 tCK and a 128-byte read 92 tCK.

A read that meets a refresh or a wake-up of its rank is judged against the
same target, with the time its rank was held excluded as well. The commands
below hold the rank, as seen on the DRAM command pins.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Command of the read's rank
     - Held from
     - Held until
   * - REFab
     - the REFab
     - ``T_RFC`` after it (``T_RFC1`` in 1x mode, ``T_RFC2`` in 2x mode)
   * - REFsb of the read's bank index
     - the REFsb
     - ``T_RFCSB`` after it
   * - PREab that closes the rank for a refresh or a self-refresh entry
     - the PREab
     - ``T_RP`` after it
   * - PDE
     - the PDE
     - ``T_XP`` after the PDX that ends the power-down
   * - SRE
     - the SRE
     - ``T_XS`` after the SRX that ends the self-refresh
   * - MRW of the refresh mode after an SRX
     - the MRW
     - ``T_MRD`` after it

The held time is the length of the union of these spans that lies after the
read's arrival and before its ACT. The arrival is the rising edge of
``clk_link_i`` at which the last flit of the read's packet is taken on
``rx_flit_i``, compared with the command pins in absolute time. Where a span
began before the arrival only the part after it counts, and where it began
later all of it counts. For example, a read taken 100 tCK after a REFab in 1x
mode is held for ``T_RFC1`` - 100 tCK. The held time is converted to link
cycles like the DRAM time. Note that the part of the read's own path through
the block that overlaps a span is excluded with it. A read that waits for any
other command, such as a ZQ calibration, a mode change of an awake rank or
another request, is not an unloaded read.

Registers
---------

.. include:: registers.rst
