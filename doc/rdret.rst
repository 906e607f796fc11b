Read return path (lmb_rdret)
============================

``lmb_rdret`` takes the read data of both sub-channels from the PHY interface,
corrects it, collects it per read tag in the link domain, and builds the
response packets that go back to the host. Write completions and error
responses from admission take the same way out. The unit spans both clock
domains.

.. code-block:: text

   memory domain (550 MHz)                       link domain (575 MHz)

   cmd_i[0], rd_beats_i[0] -> capture 0 --burst--> reassembly --> packer -> rsp_*
   cmd_i[1], rd_beats_i[1] -> capture 1 --burst-->   (tags)        ^
   fwd_data_*  ---------------------------sector-->                |
   tag_info_*  ---------------------------record-->                |
   cpl_*       --------------------------------------------------->+
   tag_free_o  <----------------------------------------------- freed tags

The unit is built of two halves, which ``lmb_rdret`` only connects.
``lmb_rdret_mem`` holds the captures, the ECC events, the scrub check and
every crossing, so it runs on both clocks. ``lmb_rdret_link`` holds the
reassembly and the packer and runs on the link clock alone. The cut is there
so that each half can be laid out on its own (Physical design, Units in parts), and
the two halves together are the logic of the unit as it was before the cut.

Capture and correction
----------------------

Each sub-channel has its own capture (``lmb_rdret_capture``). Every RD on
``cmd_i[sc]`` pushes its tag, first sector, burst length and DRAM address
into a 64-entry queue (``RD_CAPTURE_DEPTH``). The returned beats are handled
in three stages:

#. The valid beats of the cycle are packed to the bottom, because a burst can
   start at any beat.
#. They are appended to the leftover beats of earlier cycles, and eight beats
   make a sector. The sector is paired with the oldest queued RD, which is
   popped after one sector (BC8) or two (BL16).
#. The eight beats are decoded and corrected.

The first sector of a BL16 burst waits for the second, and the burst leaves
as one entry with both sectors, the tag, the first sector index and one
poison flag for an uncorrectable beat in either sector.

A RD takes its entry in the cycle after the RD, and the entry is freed in the
cycle after the last beat, when the second stage pairs the beat's sector. A
full queue takes a new RD in a cycle that frees an entry, so after every
cycle the queue holds just the RDs that were unanswered at the unit's ports
in that cycle, counted from the cycle of the RD to that of its last beat.
Column commands of a sub-channel are at least two memory cycles apart, so a
queue of depth *D* serves any read whose last beat reaches ``rd_beats_i`` at
most 2 x *D* - 1 memory cycles after its RD on ``cmd_i``, 127 at full size.
The PHY interface registers the command on its way to CA and the read data
on its way here, which makes this the bound of 2 x *D* - 3 memory cycles
from a RD on the CA pins to its last beat from the PHY, given in the
interface specification (Timing of the PHY ports). The room assertion of the
queue, ``a_rd_room``, fires at a RD that finds the queue full with no entry
freed in its cycle, which only a longer delay can cause.

The decoder follows the syndrome table of the interface specification. A
flipped data bit is corrected. A flipped check bit leaves the data alone and
still counts as a corrected beat. A beat with an uncorrectable syndrome keeps
its data as received and poisons its sector, and a poisoned sector gives the
whole response status 1.

Patrol scrub reads
~~~~~~~~~~~~~~~~~~

A RD with ``scrub`` set is captured and corrected like any other, but the
burst never enters the crossing. It goes to the scrub checker
(``lmb_rdret_scrub``) instead, which registers three results in the cycle
after the burst is complete.

.. list-table::
   :header-rows: 1

   * - Burst
     - ``scrub_done_o``
     - ``scrub_data_valid_o``
     - ``scrub_evt_o``
   * - Clean
     - valid
     - low
     - none
   * - Corrected beats, no uncorrectable beat
     - valid, ``ce``
     - high, the 64 corrected bytes
     - ``ce`` with the burst address
   * - An uncorrectable beat
     - valid, ``ue``
     - low
     - ``ue`` with the burst address

``scrub_data_o`` holds the first sector in bits 255:0, as a write-data entry
does. A scrub burst adds nothing to the host event counters below. Admission
keeps one scrub in flight, and an assertion checks that the two
sub-channels never finish a scrub burst in the same cycle.

ECC events
~~~~~~~~~~

Each capture counts the corrected beats and the sectors with an uncorrectable
beat of every host burst, and reports them with the DRAM address of the burst
when its last sector is decoded, so the first sector of a BL16 burst waits for
the second here too. A capture ends at most one burst per memory cycle, so one
event on ``ecc_evt_o`` carries every count of a cycle and nothing waits. The
counts of the bursts whose last beat is on ``rd_beats_i`` in memory cycle *m*
leave together in cycle *m* + 4.

.. list-table::
   :header-rows: 1

   * - Field of ``ecc_count_evt_t``
     - Width at two sub-channels
     - Meaning
   * - ``ce_count``
     - 6
     - corrected beats of the bursts that end in the cycle, 0 to 32
   * - ``ue_count``
     - 3
     - sectors of those bursts with an uncorrectable beat, 0 to 4
   * - ``log_ue``
     - 1
     - the logged burst has an uncorrectable beat
   * - ``daddr``
     - 32
     - the latest of those bursts with an error

The widths follow the sub-channel count (``ECC_CE_COUNT_W`` and
``ECC_UE_COUNT_W`` in ``lmb_pkg``), so at one sub-channel they are 5 and 2.
An event with both counts zero carries nothing.

The register block logs the address of the last event it receives, so each
event names the latest burst with an error among those it counts, and the log
follows the order in which bursts end. Two bursts that end in the same memory
cycle are taken in sub-channel order, so that the one of sub-channel 1 counts
as the later, even when its RD was issued 2 tCK earlier. A burst with an
uncorrectable beat in either sector is logged as uncorrectable. For example,
a BL16 burst on sub-channel 1 with an error in its second sector, and a BL16
burst on sub-channel 0 issued 4 tCK later with a corrected beat in its first
sector only, end a memory cycle apart. They give two events, and the log ends
on the burst of sub-channel 0.

The register block adds the counts in the memory domain into sums of 32 bits
that saturate, and sends the sums to the register clock over one held-data
handshake, as it does for its other events. A handshake takes at most eight
memory cycles and eight register cycles. Corrected beats arrive at 16 per
memory cycle at most, one sector per sub-channel, even though one event can
carry 32, so a sum can only saturate when the register clock runs below
about 16 Hz, and the counter it feeds would then saturate as well. The counts are therefore exact at any register clock up to the memory
clock. What a counter write, a register reset and a datapath reset do to
counts on their way is given in the interface specification (SEC-DED).

Crossings
---------

Every crossing is an ``lmb_async_fifo``.

.. list-table::
   :header-rows: 1

   * - Crossing
     - Entry
     - Entries
     - Why it never overflows
   * - Bursts of sub-channel 0 and 1
     - one or two sectors, 524 bits
     - 4 each
     - Column commands are 8 tCK apart, so a sub-channel sends at most one
       burst per two memory cycles on average, and the link side takes at
       least one burst per link cycle.
   * - Forwarded sectors
     - ``rd_sector_t``
     - 4
     - Backpressure on ``fwd_data_ready_o``
   * - Tag records
     - ``tag_info_t``
     - 8
     - At most one per memory cycle, drained every link cycle
   * - Completions
     - ``cpl_t``
     - 8
     - Backpressure on ``cpl_ready_o``
   * - Freed tags, back to memory
     - tag
     - 8
     - The packer waits for room

Carrying whole bursts is what keeps the DRAM side safe. Sectors with one
index land in one reassembly bank, so two sub-channels that return the same
sector index at the same time compete for a write port. With one sector per
entry, each lost write port would cost a slot that a fully loaded bus never
gives back. A burst entry halves the entry rate, which leaves the link side
enough spare cycles to take one lane at a time when two bursts clash.

Reassembly
----------

The reassembly buffer (``lmb_rdret_reasm``) holds 128 tags x 256 bytes in
eight sector banks, each an ``lmb_ram_1r1w`` of 128 x 256 bits made of four
``fakeregfile_128x64``. Sector *s* of tag *t* is at address *t* of bank *s*.
Each link cycle we take the heads of both burst lanes and the forwarded sector
as long as their banks do not overlap. When the two lanes clash, the one that
lost last time goes first, and the forwarded sector only takes banks that are
left over.

Each tag has a record written from ``tag_info_*`` (ID, first sector, size)
and a sector count that every written sector increments. A tag is complete
when it has a record and its count equals its size. The record and the
sectors travel on different crossings, so either may arrive first. A
rotating pick over the 128 complete flags hands one complete tag per cycle to
the packer. The poison flag is cleared when the packer takes the tag.

The count and record flag of a picked tag are cleared in the cycle after the
pick, from the registered tag, and the pick of that cycle leaves the tag out
because its complete flag is still set. Clearing in the cycle of the pick put
the 128-way pick in front of the count and complete update of every tag,
which was the longest path of the link domain. The tags reach the packer in
the same order and the same cycles as with an immediate clear. The pick
itself is two trees of two-way picks, seven levels deep, one over the tags at
or above the pointer and one over all tags.

Packer
------

The packer (``lmb_rdret_packer``) keeps complete reads and completions in two
16-entry queues. When it is free and either queue holds something, it opens a
packet with everything queued at that moment, up to 16 messages. Reads come
first, but completions keep at least half the packet when there are enough of
them, so a steady read stream cannot starve write completions. Every read
entry keeps a running total of the data words queued so far, so the packet
length is one subtraction:

.. code-block:: text

   length = 1 + ceil(messages / 2) + (total at the last read - total at the last packed read)

The packet is then produced in groups of up to eight words:

#. the head (type 3, address mode 0, ``link_cfg_i.dest_id``, count, length,
   base 0) and the first eight messages,
#. the next eight messages, if any,
#. the data of each read in message order, two sectors per cycle from two
   banks.

The tag of the read at the head of the queue is kept in a register of its
own. It is the read address of all 32 register files of the reassembly
buffer, so a read of the queue in front of that fan-out would cost most of the
link-side cycle. The register takes the next entry's tag when the head read
leaves, and the pushed tag when the queue is empty.

A data cycle never mixes two reads, so a 32-byte read takes a whole cycle
for four words. The packer still keeps up with the DRAM, because BC8
bursts come at most once per 8 tCK on each sub-channel.

For example, one 64-byte read (ID 5) and one write completion (ID 9) give a
packet of ten words: the head with count 1 and length 10, one word with both
messages, and eight words of read data. Completion messages carry the kind,
status and size from ``cpl_t``. Read messages carry kind 0, the size and
status 0, or 1 if a sector was poisoned.

After the last read of the last sector of a tag, the tag is sent back to the
memory domain, where ``tag_free_o`` pulses with it. The data has left the
reassembly bank by then, so admission can reuse the tag at once.

Word buffer and payloads
~~~~~~~~~~~~~~~~~~~~~~~~

Groups collect in a word buffer of 26 words. Whenever it holds seven words
and ``rsp_*`` is free, the first seven go out as one 56-byte payload, so
packets follow each other with no gap and can start anywhere in a payload.
``head_offset`` is the word of the first packet head in the payload, or 7.
When fewer than seven words are left, the packer is between packets and
nothing is ready (both queues, the pick and the completion crossing are
empty), the words go out at once and the rest of the payload is zero. The
zero word after the last packet is the fill word, and the next packet starts
at word 0 of the next payload.

A group is only made when its words fit in the buffer in the next cycle,
counting this cycle's payload and the group in flight. The buffer is two and
a half payloads deep, so the rule never starves it, and with enough data
queued the packer sends one payload per link cycle.

Latency
-------

With the unit idle, a read from the DRAM spends three memory cycles in
capture and correction after its last beat arrives on ``rd_beats_i``, about
three link cycles in the crossing, three in reassembly and the pick, and the
rest in the packer and its output register. Each case of ``test_rdret`` logs
the shortest wait of its read responses, from the last beat or the last
forwarded sector to the response on ``rsp_*``, as ``min read wait``. In the
``make test`` of the ``.ci/run`` of commit 730cb82, which holds the read
return path of this version, the shortest over all cases was 9.1 link cycles.

Assertions
----------

The unit checks the hold rule on ``fwd_data_*``, ``cpl_*``, ``rsp_*``, the
freed-tag handshake and the hand-over from the reassembly buffer to the
packer, no second pick of a tag that still waits for the packer, room in the
burst and tag-record crossings, one RD per cycle and sub-channel, a read
queued for every returned sector, the leftover beat count, disjoint banks for the lanes taken together, the per-tag count (never
above the size of its record, never above eight), one record per tag use, no
sector for a tag that the packer already holds, the queue and word buffer
bounds, and packets of 1 to 16 messages within the length limit.

Verification
------------

The SEC-DED encoder (``lmb_secded_enc``, used by the write buffer) and
decoder (``lmb_secded_dec``) have their own testbench in ``dv/unit/secded``.
A Python implementation of the code, written from the H-matrix and syndrome
table of the interface specification, checks the encoder on 2,004 data words
and the decoder on ten beats with every single-bit and every double-bit
error (8,210 cases), including the outcome flags and the corrected data.

``dv/unit/rdret`` drives both clocks (1,818 and 1,740 ps, whose falling
edges never meet). A stand-in for admission and the scheduler sends tag
records, issues RD commands at least 8 tCK apart, places the encoded beats at
``2 * (T + CL)`` plus a PHY delay with single and double bit errors injected,
sends forwards and completions, and frees tags on ``tag_free_o``. Here *T* is
the tCK of the RD on ``cmd_i``, so the delay also covers the two registers of
the PHY interface and is two memory cycles longer than the PHY's own. On the link
side a Python parser, written from the interface specification, splits the
payloads into packets and checks the head fields, ``head_offset``, the
message padding, the length, the fill words, and each response's ID, kind,
status, size and data against the expected response. The ECC event counts
are compared with the errors the model injected, and every event address with
the addresses of the bursts that had errors.

.. list-table::
   :header-rows: 1

   * - Test
     - Traffic
     - Checked beyond the responses
   * - ``random_mix``
     - reads of 1 to 8 sectors, 20% forwards, completions, 80% response credit
     - every response within 1,500 link cycles
   * - ``no_response_held_back``
     - light load, response credit always there
     - every response within 30 link cycles of its last data or its
       completion entering the unit
   * - ``full_bus_reads``
     - BL16 reads back to back on both sub-channels
     - no crossing overflows
   * - ``small_reads_backpressure``
     - 32-byte reads, 30% response credit
     -
   * - ``error_storm``
     - single-bit errors on 4% and double-bit errors on 1% of the beats, reads
       at up to the full bus rate
     - ECC counts exact with several corrected beats in most cycles
   * - ``link_throughput``
     - 64-byte reads at full bus rate, no errors
     - at least 0.99 payloads per link cycle between cycles 1,000 and 5,000
       (1.000 in ``make test``)
   * - ``reset_mid_traffic``
     - both domains reset after 1,500 busy memory cycles, then fresh traffic
       from the first cycle after reset
     - nothing from before the reset comes out
   * - ``scrub_reads``
     - one scrub read at a time between host reads, errors on 3% (single)
       and 1% (double) of scrub beats
     - scrub outcome, data and event address against the SEC-DED model, and
       host ECC counts and responses unaffected
   * - ``rd_queue_near_depth``
     - 256-byte reads, an RD every two memory cycles in slot 0 on every
       sub-channel, CL 120 and a PHY delay of 2 x depth - 36 memory cycles,
       so that each RD's last beat comes 2 x depth - 5 cycles after it
     - two RDs fewer than the RD queue's depth are unanswered at the ports
       (from the cycle of the RD to that of its last beat) in at least half
       of the 1,500 cycles, and never more
   * - ``rd_queue_at_depth``
     - the same with a PHY delay of 2 x depth - 32 memory cycles, so that
       each RD's last beat comes 2 x depth - 1 cycles after it (a read
       latency of 64 memory cycles at 32 entries, counting the RD's own)
     - as many RDs unanswered as the queue has entries in at least half of
       the cycles, and never more
   * - ``rd_queue_past_depth``
     - the same with a PHY delay of 2 x depth - 31 memory cycles, one past
       the bound
     - the run stops on ``a_rd_room`` of a capture (see below)

The testbench takes the sub-channel count, the tag count and the depth of
the capture's RD queue from the ``LMB_LAYOUT_*`` defines of its build, as
``lmb_pkg`` does, and checks its port widths against them. ``test_rdret``
runs the cases at full size. ``test_rdret_layout`` runs them on the build
that ``make pnr`` lays out, with the defines of ``PNR_SIZES_lmb_rdret`` in the
Makefile (one sub-channel, 16 tags and 32 entries), all but
``link_throughput``, because one sub-channel does not offer enough read data
to fill the link. With one sub-channel ``error_storm`` doubles its error
rates per beat, so that errors come as often per memory cycle as with two.

``rd_queue_at_depth`` and ``rd_queue_past_depth`` share one node at each
size (``test_rdret_at_depth`` and ``test_rdret_layout_at_depth``). The node
passes when the first case passes and the second fails with ``a_rd_room``
in its log. Past the bound, the RD that follows the first depth RDs comes in
the cycle of the first RD's last beat, so depth + 1 RDs are unanswered, and
the assertion stops the run there. In the ``make test`` of the ``.ci/run``
of commit 730cb82 that was 130.9 ns into the test at layout size and
247.2 ns at full size. The two cases show that the queue holds exactly
its depth.

``test_rdret_ecc_limit.py`` runs BL16 reads at the full bus rate on both
sub-channels with a single-bit error in every beat (``corrected_flood``), a
double-bit error in every beat (``uncorrectable_flood``), or single-bit errors
on 80% and double-bit errors on 8% of the beats with 15% of the RDs left out
at random (``mixed_flood``). From the injected beats the test works out, for
every memory cycle, the bursts that end in it and the event that must leave
four cycles later, and every event on ``ecc_evt_o`` must be that one, counts,
kind and address. The corrected flood must reach 32 corrected beats in a
cycle and the uncorrectable one four poisoned sectors, each well past 4,095
in all. The mixed one must log some bursts as uncorrectable through their
first sector only, and must have some cycles in which sub-channel 0 finishes
the first sector of a burst with an error while sub-channel 1 ends a burst
with an error, so that the burst of sub-channel 0 is logged a cycle later.
