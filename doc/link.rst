Link layer (lmb_link)
=====================

The link layer sits between the host SerDes and the packet units. On the
receive side it checks the CRC and the sequence number of every flit, runs
the bring-up handshake, takes the host's acknowledges, naks and response
credits, and writes accepted read-class and write-class flits into two
64-flit receive buffers that feed ``lmb_pktdec``. On the transmit side it
sends response flits from the packer under the host's response credits,
keeps them in a 64-flit replay buffer for go-back-N replay, and fills in the
ack, nak and credit fields of every flit as it leaves.

The unit is split into five files under ``rtl/link``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``lmb_link``
     - Top level, joins receiver and transmitter, ``link_up_o``, ``evt_o``
   * - ``lmb_link_rx``
     - Input register, CRC check, bring-up state machine, sequence check
   * - ``lmb_link_rxbuf``
     - One class receive buffer and its credit counter (two instances)
   * - ``lmb_link_tx``
     - Response queue, replay buffer, select stage, CRC and output register
   * - ``lmb_link_crc``
     - Two-stage CRC-32 over bytes 0 to 59
   * - ``lmb_link_pkg``
     - Link state type and the status the receiver passes to the transmitter

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - Link clock (575 MHz) and synchronized reset
   * - ``cfg_i``
     - in
     - ``replay_timeout`` is used here, ``dest_id`` belongs to the decoder
   * - ``mem_ready_i``
     - in
     - Memory side initialized. The link stays down while it is low
   * - ``link_up_o``
     - out
     - Link state is up
   * - ``rx_valid_i``, ``rx_ready_o``, ``rx_flit_i``
     - in, out, in
     - Flits from the host. ``rx_ready_o`` is high from the first cycle after
       reset and never falls
   * - ``tx_valid_o``, ``tx_ready_i``, ``tx_flit_o``
     - out, in, out
     - Flits to the host, one every cycle out of reset
   * - ``rd_*``, ``wr_*``
     - out, in, out
     - Accepted read-class and write-class payloads to the decoder
   * - ``rsp_*``
     - in, out, in
     - Response payloads from the packer
   * - ``evt_o``
     - out
     - One-cycle pulses: ``crc_error``, ``seq_error``, ``replay``, ``dup_drop``

Receive path
------------

A flit taken on ``rx_flit_i`` passes four stages.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - input
     - Flit registered
   * - CRC 1
     - Eight 60-bit groups of the first 60 bytes folded into eight 32-bit
       partials, registered
   * - CRC 2
     - Partials folded with the all-zero offset and compared with bytes 60
       to 63, result registered
   * - protocol
     - Bring-up, ack, nak and credit fields, sequence check, write into the
       class buffer
   * - buffer
     - Register file read into the output register on ``rd_*`` or ``wr_*``

A read-class or write-class flit is therefore on ``rd_*`` or ``wr_*`` five
cycles after the cycle in which it was taken, when its buffer was empty.

The CRC is linear in the data, so every data bit has a constant 32-bit
column and the CRC is the XOR of the columns of the set bits and of the CRC
of 60 zero bytes. ``lmb_link_crc`` computes the columns at elaboration time
from the reflected polynomial, so there is no generated table. The same
module is used on the transmit side.

The protocol stage accepts a class flit only when its CRC is good, the link
is up and its sequence number equals the expected one. With
``behind = (expected - seq) mod 256``, a flit with ``behind`` from 1 to 128
is a duplicate. It is dropped and counted in ``dup_drop`` and the next flit
we send acknowledges it again. Any other sequence number is a gap. A gap or
a bad CRC while up starts an error episode. The first event of an episode
sets one nak, which goes out in the next flit we send, of whatever kind.
Further errors send no nak until a flit has been accepted again. A bad CRC
pulses ``crc_error`` in every state, a gap pulses ``seq_error`` only while up.

The receive buffers are 448-bit register files (``lmb_ram_1r1w``, seven
``fakeregfile_64x64`` each) with the three head-offset bits of each entry in
flops beside them. An entry is freed, and one credit added to the cumulative
count of its class, when the decoder takes the flit. Both counts restart at
64 when the link state is cleared, so the host holds 64 credits of each
class after bring-up. The SerDes cannot be stalled, so a flit that arrives
in order for a full buffer is dropped. It is handled like a gap, with
``seq_error`` and a nak, and the host replays it later. This happens only
when the host sends without a credit.

Transmit path
-------------

The transmitter is a four-stage pipeline that advances whenever the output
register is empty or taken. The select stage picks the flit in this order:

#. INIT while down, INIT_ACK while synchronizing.
#. A replay, while the send pointer is behind the next sequence number. The
   flit is read from the replay buffer at its sequence number modulo 64.
#. A new response flit from the response queue. It is written into the
   replay buffer and gets the next sequence number.
#. An idle flit.

Every flit gets the current ``ack`` (the last sequence number accepted),
the owed nak and a credit field. The credit field alternates between the
read and write classes with every flit sent, replays and control flits
included. The next stage takes the replay data from the SRAM and computes
the CRC partials over the final header and payload, and the third stage
folds them into the output register. The replay buffer is one
``lmb_ram_sp`` of 64 x 512 bits (two ``fakeram7_64x256``). It has one port,
so a replay read and a new write are never needed in one cycle, because a
replay always has priority over new flits.

A response taken on ``rsp_*`` is on ``tx_flit_o`` four cycles later when
nothing is replayed and the SerDes takes every flit.

Responses enter a two-entry queue so that ``rsp_ready_o`` depends only on
flops. A response credit is spent when the packer hands over a flit, and
``rsp_ready_o`` is high only while the link is up, a credit is left and the
stored flits plus the queued ones stay below 64. The host's response credit
count is taken from every good flit with credit class 2, and a replay spends
no credit.

An acknowledge that names a stored flit frees it and every older one. An
acknowledge outside the stored range is ignored. A nak moves the send
pointer back to the oldest stored flit. The replay timer counts link cycles
while flits are stored, restarts on every acknowledge that frees a flit and
on every replay, and starts a replay when it reaches ``replay_timeout``.
``replay`` pulses when a replay starts with flits stored. Note that a
timeout of 0 replays on every cycle and must not be programmed.

Bring-up
--------

The state machine follows the specification (Link bring-up). A link clear
resets the next and expected sequence numbers, the acknowledge state, both
receive buffers and their credit counts, the host's response credit count,
the replay buffer occupancy and the response queue. Flits queued for
response at that moment are dropped, because the host treats everything
outstanding as lost.

.. list-table::
   :header-rows: 1

   * - State
     - Sends
     - Leaves on
   * - down
     - INIT
     - INIT (clear, to synchronizing), INIT_ACK with epoch bit 0 (clear, to
       up)
   * - synchronizing
     - INIT_ACK
     - INIT (clear again), any other good flit (to up, flit processed
       except INIT_ACK)
   * - up
     - class and idle flits
     - INIT (clear, to synchronizing)

INIT and INIT_ACK are matched on the low seven bits of the code. Bit 7 is
an epoch bit (see `Model findings`_). We send INIT with bit 7 clear and
INIT_ACK with bit 7 equal to that of the last INIT received.

We made these choices where the specification leaves room:

* While ``mem_ready_i`` is low the link is held down and every received
  flit is ignored, INIT included. When ``mem_ready_i`` falls in another
  state the link state is cleared and the link goes down.
* INIT and INIT_ACK flits carry the current ack and credit values, which
  after a clear are 255 and 64. The host ignores them.
* A flit of kind 3 (response class) from the host is not a class flit for
  us. Its ack and credit fields are taken and its payload is dropped.

When the link state is cleared while the decoder has not yet taken the flit
on ``rd_*`` or ``wr_*``, the buffer is emptied and the valid falls in the
same cycle as ``link_up_o``. The decoder discards partial packets when
``link_up_o`` falls, so no stale flit reaches it after a clear. This is the
one case where a valid falls without ready.

Model findings
--------------

The protocol model (Link protocol model) found two ways for the ends to
come up with different link states. In both, an INIT_ACK that answered an
older INIT reaches an end that is down, and that end goes up while the other
end keeps its old sequence numbers and credit counts. The next class flit
is then taken as a duplicate or is accepted twice, and credits are counted
twice.

#. The host restarts within a round trip after it came up. The block sends
   INIT_ACK on every cycle while synchronizing, so the host, now down,
   still receives INIT_ACKs of the old handshake. To avoid this, INIT
   carries an epoch bit in bit 7 of its code, which the host changes at
   every restart, and INIT_ACK returns the bit of the INIT it answers. A
   down end takes only an INIT_ACK that carries its own bit. The block
   echoes the bit and, for its own INIT, always uses 0. A host that never
   sets the bit sees exactly the codes 1 and 2.
#. The block restarts while the host is still synchronizing. The host's
   INIT_ACKs that answered the block's old INIT are still on their way.
   The block ignores every flit until ``mem_ready_i`` rises, which happens
   only after the DRAM initialization, many round trips later, so those
   INIT_ACKs are gone by then. This is why the block needs no epoch of its
   own. The model checks it with the assumption that the memory side
   becomes ready only after the host has seen the new INIT and every flit
   sent before has arrived.

Each finding has a directed test (``test_model_host_reset_stale_init_ack``
and ``test_model_block_reset_in_sync``).

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Module
     - Checks
   * - ``lmb_link``
     - No ``rd_*``, ``wr_*`` valid or ``rsp_ready_o`` while not up, ``rd_*`` and
       ``wr_*`` stable while up
   * - ``lmb_link_rx``
     - ``rx_ready_o`` never falls, accepts only while up and in one class,
       no accept in a clear cycle
   * - ``lmb_link_rxbuf``
     - Output stable except on a clear, no write to a full buffer,
       occupancy at most 64
   * - ``lmb_link_tx``
     - ``tx_*`` and ``rsp_*`` stable, replay occupancy at most 64, send
       pointer inside the stored window, response credits never negative
       (at most 128 outstanding), one flit source per cycle

Timing
------

Every stage holds at most one 8-bit add or compare chain or one XOR tree of
60 inputs. The pipeline enable of the transmitter comes from ``tx_ready_i``
and fans out to about 1,500 flops, so it needs a buffer tree. The replay
buffer read data goes through a 60-input XOR tree in the cycle after the
read, which leaves the SRAM access time and about six XOR levels in one
link cycle.

Verification
------------

The testbench in ``dv/unit/link`` drives the unit from a host model written
from the specification (``link_host.py``). Every flit the block sends is
checked with ``zlib.crc32``. The host checks that no acknowledge names an
unsent flit, that no class is granted more than 64 credits, that no
response flit arrives without a credit and that the block sends one nak per
error episode. It also checks the response stream, and the decoder
stand-in compares the ``rd_*`` and ``wr_*`` streams with what the host
sent. Every test stops with a failure when its cycle limit is reached. Seeds are in
``dv/tests/cases/link/seeds.txt``.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``test_bringup``
     - INIT only while ``mem_ready_i`` is low, then up, 64 credits per class
   * - ``test_bringup_host_late``
     - Host silent first, bring-up and traffic afterwards
   * - ``test_random_traffic``
     - 700 request and 600 response flits, both sequence counters past 255,
       no error events
   * - ``test_errors_both_ways``
     - Bit errors and lost flits both ways, ``crc_error`` equals the
       corrupted flits, naks and replays, exact delivery
   * - ``test_replay_full_buffer``
     - 64 stored flits, ``rsp_ready_o`` low, one nak replays all 64
   * - ``test_replay_timer``
     - Held acknowledges, timer replays, duplicates at the host
   * - ``test_credit_exhaustion``
     - Three response credits and a stalled decoder, exactly 64 flits per
       class, a response held with ``rsp_ready_o`` low once the credits are
       used, then recovery
   * - ``test_duplicates``
     - Host replays 50 accepted flits, ``dup_drop``, no double delivery
   * - ``test_reset_mid_traffic``
     - Reset of the block in traffic, host sees INIT while up, bring-up after
       ``mem_ready_i``, traffic afterwards
   * - ``test_host_reset``
     - Host restarts, buffers emptied, valid falls with ``link_up_o``, fresh
       credits
   * - ``test_model_host_reset_stale_init_ack``
     - Host restarts right after coming up, ignores stale INIT_ACKs, the
       block echoes epoch 1 (code 0x82), exact delivery afterwards
   * - ``test_model_block_reset_in_sync``
     - Block restarts while the host synchronizes, bring-up after
       ``mem_ready_i``, exact delivery and no error events

The unit test reaches every line and branch point of the link except the
constant functions of ``lmb_link_crc``, which run only at elaboration and are
excluded in the coverage report (Coverage, What is measured). It is also the
evidence, with ``random_data_backpressure``, for the test plan's cover point
of exhausted response credits.
