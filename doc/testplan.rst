Lucena-MBC top-level test plan
==============================

The top-level testbench drives ``lmb_top`` only through its ports, as the host,
the SerDes, the DDR5 devices and the firmware would. Everything it expects
comes from its own models, written from the interface specification and the
register description. It never reads a signal inside the block.

Testbench
---------

The testbench is cocotb on Verilator. Each clock domain has one loop that
samples the block's outputs and drives its inputs on the falling edge, so a
transfer is counted in the cycle in which valid and ready are both high. We
assume that ``rx_ready_o`` and ``tx_valid_o`` do not depend on the inputs of
the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Component
     - What it does
   * - Reference model (``dv/model``)
     - Decodes every packet the host sends, as the block must, and gives the
       expected responses, statuses and data. It holds a byte image of the
       memory, a table of request IDs in flight, the address map and capacity.
       Requests of one class are applied in packet and message order.
   * - Host link (``dv/env/lmb_link_host.py``)
     - Builds read and write packets in all three address modes, picking the
       narrowest delta that reaches every address, frames them into flits with
       zlib's CRC-32, runs the bring-up handshake and go-back-N replay (64
       flits, nak and timer), obeys the read and write credits and grants
       response credits. It parses response packets and checks every upstream
       CRC and head offset.
   * - SerDes
     - Fixed latency each way, random or targeted bit errors and lost flits,
       gaps on ``rx_valid_i`` and backpressure on ``tx_ready_i``.
   * - DDR5 devices and PHY
     - One model per sub-channel with two ranks. It decodes CA and chip select
       per tCK, keeps bank state, checks every constraint of the active timing
       set, the refresh debt, ``phy_rd_en_o`` and ``phy_wr_en_o`` against the
       command timing and the check bits of every written beat. Read beats
       come back on ``phy_rd_data_i`` a fixed number of memory cycles after
       their cycle on ``phy_rd_en_o``, two unless a test sets a longer PHY
       delay. Stored beats can have bits flipped.
   * - APB
     - cocotbext-apb drives the port. A monitor flags an access that is not
       ready in its first access cycle.
   * - Reset monitors
     - ``rx_ready_o`` and ``tx_valid_o`` low, every chip select high and
       ``pready_o`` low while the reset behind the port is asserted.

Every test brings the block up the same way. The register domain leaves reset
with the datapath, the shadow registers are written (``DEST_ID``, the timing
set, ``LAT``, the address map and a short initialization table of RESET,
WAIT, two MRW per rank and two MPC ZQ commands), all groups are committed, and
the datapath is reset once more so that groups 5 and 6 apply. The test then
waits for ``STATUS.INIT_DONE`` and a link that is up at both ends.

Memory starts with a pattern that is a hash of the physical location (sub-
channel, rank, bank group, bank, row and column) with valid check bits. The
reference model computes the same pattern through its own address map, so a
read of unwritten memory also checks the map.

Decisions on open points
------------------------

The specification leaves some points open. We settled them as follows, and
the tests depend on these choices.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Question
     - Decision in the testbench
   * - Which bytes of a burst does each beat carry?
     - Beat *k* of a BL16 burst carries bytes 4k to 4k+3 of its 64-byte half
       block, least significant byte in bits 7:0. Byte address bits 4:2 are
       the beat within a sector, so column bits C2:C0 count beats.
   * - When does refresh counting start?
     - At the last MRW or MPC of the initialization table, or at the release
       of DRAM RESET_n if the table sends none. The debt check allows
       ``T_MRD`` + 256 tCK of slack either way for the block's own start.
   * - Destination mismatch and a count that disagrees with the length in
       one packet
     - The destination check wins (status 3). No test depends on it.
   * - Are the link fields of a duplicate or out-of-order flit used?
     - Yes. Acknowledges and credit counts are cumulative and current in every
       flit with a good CRC, so the host takes them from every such flit.
   * - How is a reset of the register domain alone seen by traffic?
     - Traffic goes on with the active settings, the link stays up and
       ``DEST_ID`` reads its reset value although the old value still
       applies.
   * - What does a cross-class hazard expect?
     - Nothing. The random generators never send a read-class request to a
       block with an unfinished write-class write, or the other way round, as
       the ordering table asks of the host.
   * - Where on the command pins does a latency trial's read arrive?
     - Both clocks rise at time 0 and the testbench counts falling edges, so
       the flit taken in link cycle *k* is taken at *k* link periods, and tCK
       *T* of the device model begins at (*T* - 4) tCK periods. The test
       checks this time base before its trials. The held time of the
       specification (Latency) is then counted from that instant, over the
       spans that the device model's record of the rank's commands gives.
   * - Do the error counters survive a datapath reset?
     - Yes. They, the logs and ``INT_STATUS`` are register state, and only a
       register reset clears them.

Tests
-----

Every test is self-checking. A test fails on any scoreboard mismatch, any
device-model violation, any link protocol problem, a request left unanswered,
or its watchdog. Seeds are fixed in ``dv/tests/cases/seeds.txt``.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Test
     - Stimulus and check
     - Review finding
   * - ``test_data::random_data``
     - 500 random reads and writes of 32 to 256 bytes in both classes (reads
       in write packets too). Every accepted ID gets exactly one response
       with the model's data.
     -
   * - ``test_data::short_data``
     - One write of each size from 32 to 256 bytes to four blocks, reads of
       each size from all four, then 24 random reads and writes of both
       classes on the same blocks, each response checked against the model.
       It is the shorter test of ``make gls`` on the synthesized netlist,
       which ``make gls-selftest`` runs.
     -
   * - ``test_data::random_data_backpressure``
     - As above with three response credits released slowly, 40% SerDes
       backpressure, gaps on ``rx_valid_i`` and a slower timing set that the
       device model checks. The host model counts the response flits that
       use the last credit it granted, and the test fails if there are none.
     -
   * - ``test_top_link::link_errors``
     - Random traffic with bit errors and lost flits in both directions.
       ``ERR_LINK_CRC`` and ``INT_STATUS.LINK_CRC`` must show the errors.
     -
   * - ``test_top_link::replayed_flit``
     - Every upstream flit is lost for a while, so the host replays flits whose
       requests were already accepted. Each request is answered exactly once.
     -
   * - ``test_order::same_address``
     - One write-class packet per case: write and read in both orders, full
       and partial overlap, write-write-read, the three R1 cases and the two
       R2 sequences, each followed by a read of the whole block. Water marks
       are set so that no drain starts from occupancy.
     - R1, R2
   * - ``test_order::random_few_blocks``
     - Random write-class traffic on four blocks.
     - R2
   * - ``test_order::drain_pressure``
     - High water mark 48 with a steady read stream. Every write completes
       within 10,000 link cycles.
     - R4
   * - ``test_format::delta_modes``
     - The builder's mode choice, a hand-built delta field too narrow for the
       intended address (decoded as written), and a negative sum (status 4).
     -
   * - ``test_format::count_and_length``
     - Count above and below the length, a write message in a read packet, a
       write packet with a short length, a destination mismatch and address
       errors, each followed by valid traffic. ``ERR_PKT_ERRRSP`` is checked.
     - R5
   * - ``test_format::unframeable``
     - Length below 2 and above 529 words, a write head in the read class and
       address mode 3, each alone in its flits, then valid traffic.
       ``ERR_PKT_FAULT`` counts each one.
     - R5
   * - ``test_format::reused_id``
     - A malformed packet reuses the ID of a read in flight. The ID gets one
       response, and ``ERR_DROPPED_ID``, ``LOG_DROPPED_ID`` and
       ``INT_STATUS.DROPPED_ID`` record the drop.
     - R10
   * - ``test_reset::link_reset``, ``mem_reset``
     - Each datapath reset alone in mid-traffic. The host must see INIT, no
       request from before the reset may be answered, the initialization
       table must play again, and new traffic must be answered.
     -
   * - ``test_reset::link_reset_first_flit``, ``mem_reset_first_flit``
     - Each datapath reset alone, held for 40 cycles of its clock with
       requests in flight. Halfway through it a read-class flit with sequence
       number 0 and a whole read packet replaces every flit on its way down,
       so it is on ``rx_flit_i`` in the first cycle after the reset. The block
       must take exactly that flit in the first cycle in which ``rx_ready_o``
       is high, and must never answer its read, because the link is down until
       the memory side has initialized. The link must then come up again and
       serve new traffic.
     -
   * - ``test_mend::second_datapath_reset``
     - With a short initialization table and the link up, ``rst_mem_ni`` or
       ``rst_link_ni`` is held low for 5 to 65 memory cycles and released, and
       a second datapath reset on either input, 5 to 65 cycles long, follows
       1 to 12 memory cycles after the release. The spacing is swept over
       every value at a register clock of 2 ns and then of 20 ns, with both
       inputs in each position. After each second reset, within 5,000 memory
       cycles, DRAM RESET_n must be pulsed for the table's time, every rank
       must get the table's MRW and the MRW of its refresh mode, ``link_up_o``
       must rise only after them, ``STATUS.INIT_DONE`` and ``LINK_UP`` must be
       set, the host must have seen INIT, and 16 requests must be answered as
       the reference model expects. ``make test`` runs the first seed of
       ``dv/tests/cases/mend_seeds.txt``, and ``make regress`` the others.
     -
   * - ``test_reset::register_reset``
     - Register reset in mid-traffic, then reads of ``ID``, ``DEST_ID``,
       ``LAT`` and ``STATUS`` right after it, which return their reset values
       and ``INIT_DONE``. Traffic continues and the link stays up.
     -
   * - ``test_reset::register_reset_first_access``
     - Register reset in mid-traffic, with a ``DEST_ID`` write driven by hand
       whose setup phase is in the first register cycle after ``presetn_i``
       rises. ``pready_o`` must rise by the fourth register cycle, without
       ``pslverr_o``, and ``DEST_ID`` must then read the new value while the
       traffic runs on with the old one. The link stays up.
     -
   * - ``test_perf::latency``
     - Twelve unloaded reads of each of 32, 64, 128 and 256 bytes to closed
       banks, in random order, 300 link cycles apart, with patrol scrub
       stopped. Every trial must take at most 48 link cycles less its DRAM
       time and the time its rank was held for a refresh or a wake-up, both
       as the specification (Latency) defines them. The test computes them
       from the programmed timing set and the device model's record of the
       rank's commands. Any other command on the read's sub-channel between
       its arrival and its last RD fails the test, since the read was then
       not unloaded. The worst trial of each size is printed as
       ``latency_32``, ``latency_64``, ``latency_128`` and ``latency_256``
       before any check fails.
     - P3
   * - ``test_perf::bandwidth_read``, ``bandwidth_mix``
     - Random 64-byte reads over every bank of both ranks, and a random 2:1
       read and write mix, over 3,000 memory cycles. Prints the data-bus
       occupancy per sub-channel and the upstream link occupancy.
     - R9
   * - ``test_perf::link_overhead``
     - Packets of eight reads in a 64 KB window. Prints downstream link bytes
       per read.
     -
   * - ``test_perf::single_bank_stream``
     - 256-byte reads over the 16 blocks of one row of one bank (only the
       column selects of the address map differ), 32 outstanding, with
       patrol scrub stopped. Over 2,000 memory cycles after a warm-up of 300,
       prints the data-bus occupancy of the sub-channel as
       ``single_bank_read_stream`` beside the DRAM limit of 8 tCK of data
       every ``T_CCD_L`` rounded up to an even number (2/3 at the reset
       timing), and the median RD spacing inside a request and between
       requests. No target is set for this stream. Every
       ACT, RD and PRE of the window must go to the stream's bank, and the
       occupancy must reach 95% of the limit, scaled down by the share of the
       window in which a refresh held the rank. A design that issues every
       burst at that spacing fills the bus to the limit.
     - P2
   * - ``test_phy_delay::longest_delay_data``, ``middle_delay_data``,
       ``longest_delay_data_largest_cl``
     - 500 random reads and writes of 32 to 256 bytes in both classes, as in
       ``random_data``, with the PHY delay at the longest that the bound of
       the specification (Timing of the PHY ports) allows for the programmed
       CL, 114 memory cycles at CL 36 and 93 at CL 120, and at half of 114.
       At CL 120, ``T_RTW`` is raised to 96 tCK so that WR data stays clear
       of the RD data before it. The test matches the returned beats to the
       RDs on CA in order, and fails if a last beat comes later than the
       bound allows, or if at the longest delay no RD takes the whole bound.
       It also matches the write beats on ``phy_wr_en_o`` to the sectors of
       the WRs on CA, fails if they differ in number, and prints the most WR
       sectors between their WR and their last beat.
       ``make test`` runs seed 1 of every ``test_phy_delay`` case, and
       ``make regress`` seeds 2 and 3 as well.
     -
   * - ``test_phy_delay::longest_delay_data_largest_cl_and_cwl``
     - As above at CL 120 and CWL 118 with the reset timing set, so that
       WR sectors wait in the PHY interface for up to 27 memory cycles
       (PHY interface, Beat queue).
     -
   * - ``test_phy_delay::longest_delay_read_bandwidth``
     - The random 64-byte read load of ``bandwidth_read`` with a PHY delay of
       114 memory cycles at CL 36. Prints the data-bus occupancy of the lower
       sub-channel as ``long_delay_read_bandwidth``, with the most RDs of a
       sub-channel unanswered at the PHY ports. The specification states no
       bandwidth at a long PHY delay, so the figure has no target, and the
       test checks the data and the bound as above.
     -
   * - ``test_latency_range::smallest_cwl``, ``cwl_40``, ``cwl_64``,
       ``odd_latencies``, ``cwl_96``, ``largest_cl_and_cwl``,
       ``smallest_cwl_largest_cl``, ``largest_cwl_cl_30``
     - The block is brought up at a CL and CWL of 30 and 28, 42 and 40, 66 and
       64, 81 and 79, 98 and 96, 120 and 120, 120 and 28, and 30 and 120 tCK,
       and ``LAT`` must read back as written. The timing set is the reset set
       with the limits that DDR5 counts from the data of a column command
       raised where the pair needs more, ``T_RTW`` to CL - CWL + 12,
       ``T_WTR_RANK`` to CWL - CL + 12, and ``T_WTR_S``, ``T_WTR_L`` and
       ``T_WR`` to CWL + 14, CWL + 30 and CWL + 74 tCK. Each rule gives the
       reset value at CL 36 and CWL 34. The host first queues 96 64-byte writes
       per sub-channel to one row of one bank in each bank group of rank 0 in
       turn, the two sub-channels alternating, then 200 writes of 32 to 256
       bytes to fresh blocks, and sends each batch as fast as its write
       credits allow. Then come 500 random reads and writes of both classes
       over those blocks and as many fresh ones, and a 256-byte read of every
       block. The reference model checks every response, and the device model
       every command, read enable and write beat at the programmed CL and CWL.
       The test also matches the write beats on ``phy_wr_en_o`` to the sectors
       of the WRs on CA and prints the most WR sectors of each sub-channel
       between their WR and their last beat. It fails unless each sub-channel
       had at least 16 WRs in a row 8 tCK apart, the fastest WR rate, at which
       CWL 120 fills the beat queue of the PHY interface, and unless the two
       runs overlap in time for at least as many WRs of each as fill the queue
       at the programmed CWL. That count is half the longest wait of a sector
       in tCK phase 2 (PHY interface, Beat queue), rounded up, so 3 at CWL 28
       and 14 at CWL 120. A run in tCK phase 0 keeps one sector fewer waiting
       than the queue holds, so only a run in phase 2 fills it.
       ``make test`` runs seed 1 of every case, and ``make regress`` seeds 2
       and 3 as well.
     -
   * - ``test_apb::registers``
     - Reset value, writable bits and access type of every register, and
       ``pslverr_o`` on unlisted offsets and on writes to read-only registers.
     -
   * - ``test_apb::counters_after_reset``
     - One event of each host-side kind (a corrupted flit, an unframeable
       packet, a destination mismatch, a reused ID, a corrected and an
       uncorrectable beat), then a memory-domain reset, then the same again
       and a link-domain reset. Every counter and log must read the model's
       value before each reset and the same value after it, the event bits
       of ``INT_STATUS`` must stay set and ``INIT_DONE`` must be set again.
       A clearing write then returns every counter to 0.
     -
   * - ``test_ecc::injected_errors``
     - Single-bit flips in data and check bits of stored beats, and double
       flips, each on unwritten memory. Single errors return clean data and
       count in ``ERR_ECC_CE``. Double errors return status 1 with the data as
       read, count in ``ERR_ECC_UE`` and are logged in ``LOG_ECC_ADDR``.
     -
   * - ``test_top_sched::refresh_row_hits``
     - Open page, a stream of row hits on one bank with tREFI of 2,400 tCK and
       a postponement limit of 2. The device model flags any late refresh.
     - R7

The bursts of a 256-byte request follow one another in the scheduler's issue
stage (scheduler document, Burst chain), and the top-level tests above do not
control when a refresh hold meets such a chain or how requests spread over the
bank groups. The scheduler's unit tests cover both (scheduler document,
Verification). ``test_refresh_chain_hold`` and ``test_same_bank_chain_hold``
run 256-byte row hits while REFab, or REFsb in 2x mode, falls due, and bound the
time from each hold to its refresh. ``test_chain_streams`` sets a floor on the
data-bus share of 256-byte reads and writes spread over eight bank groups.

The environment has its own tests, which run without a simulator
(``dv/env/test_env_selftest.py``). They check the host link against a
loopback of itself with errors and lost flits, the device model against
directed command sequences that each break one constraint, and the reference
model against hand-worked packets, addresses and check bits.
``dv/env/test_ddr5_reconfig.py`` does the same for the device model's timing
swaps, refresh modes and self-refresh rules.

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Where it is hit
   * - Each address mode (full, 16-bit, 8-bit delta)
     - ``delta_modes``, random tests
   * - Request sizes 32, 64, 128 and 256 bytes, each sector offset
     - Random tests
   * - Read in a write packet
     - Random tests, ``same_address``
   * - Packet spanning flits, several packets in one flit, fill word
     - Random tests (write packets of 256-byte writes span five flits)
   * - Response packet with several responses, spanning flits
     - Random tests, checked by the response parser
   * - Nak, timer replay, duplicate flit
     - ``link_errors``, ``replayed_flit``
   * - Response credits exhausted
     - ``random_data_backpressure``, ``test_link`` (``test_credit_exhaustion``)
   * - Every error status (2, 3, 4) and the fault path
     - ``count_and_length``, ``unframeable``, ``delta_modes``
   * - Dropped ID
     - ``reused_id``
   * - Write-read, read-write and write-write on one block in one packet
     - ``same_address``, ``random_few_blocks``
   * - Refresh postponed to its limit under row hits
     - ``refresh_row_hits``
   * - Each reset alone with traffic in flight
     - ``link_reset``, ``mem_reset``, ``register_reset``
   * - A transfer offered in the first cycle after each reset
     - ``link_reset_first_flit``, ``mem_reset_first_flit``,
       ``register_reset_first_access``
   * - Beat queue of the PHY interface full, and a backlog sector placed as
       it joins the head
     - ``dv/unit/phyif`` (``c_queue_full`` and ``c_backlog_just_in_time`` of
       ``lmb_phyif_beats``). At the top level ``largest_cl_and_cwl`` and
       ``largest_cwl_cl_30`` of ``test_latency_range`` hit ``c_queue_full``
       as well, with both sub-channels at the fastest WR rate at once.

Live reconfiguration
--------------------

The tests in ``test_reconfig`` change settings while the bandwidth test's load
runs: random 64-byte requests over every bank of both ranks, as many as the
read tags and write credits allow, either all reads or a 2:1 mix. The
reference model checks every response, so a request lost, duplicated or
answered with the wrong data across a commit fails the test. Seeds are in
``dv/tests/cases/reconfig_seeds.txt``.

Set B differs from set A (the reset values) both ways. It is longer in
``T_RCD``, ``T_RP``, ``T_RAS``, ``T_RC``, ``T_RRD_L``, ``T_FAW``, ``T_CCD_L``,
``T_WTR_L``, ``T_RFC1`` and ``T_PPD``, and shorter in ``T_RRD_S``, ``T_RTP``,
``T_WR``, ``T_CCD_L_WR``, ``T_WTR_S``, ``T_RTR_RANK``, ``T_WTW_RANK``,
``T_RFC2``, ``T_RFCSB``, ``T_RRD_SB``, ``T_XS`` and ``T_MRD``.

The device model checks a pair of commands on one side of a swap against the
set of that side, and a pair that straddles the swap against the larger of
the two values. The swap instant is not seen at the ports, so the model
starts from the range that the specification allows and narrows it with
every pair: a pair that is legal only under the old set moves the earliest
instant past it, and one that is legal only under the new set moves the
latest instant before it. A pair that no instant left in the range makes
legal is a violation. The same model follows the refresh mode that each rank
was given by MRW to MR4 (OP[4] set for the 2x rate), counts the REFab
interval and ``T_RFC`` of that mode, rejects REFsb in the 1x mode, expects the
debt of the old rate to be paid when the mode changes, and rejects any
command but the exit to a rank in self-refresh or power-down. The exit from
power-down must also keep ``T_CPDED`` after the PDE.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Test
     - Stimulus and check
     - Review finding
   * - ``swap_read_load``, ``swap_mix_load``
     - Set A to B and back, twice, under the random-read load and under the
       2:1 mix, 1,500 link cycles apart. Prints the commit time of each.
     -
   * - ``commit_latency``
     - Six timing-set commits under the bandwidth test's random-read load at
       random intervals. Each commit is timed from its ``COMMIT`` write to
       the first command that only the new set allows, less four memory
       cycles, or to the rise of ``irq_o`` for ``COMMIT_DONE`` if that comes
       sooner. The slowest is printed as the ``commit_latency`` figure and
       checked against 1,000 memory cycles, and a commit that shows the new
       set alone sooner than 7 + W cycles after its write fails.
     -
   * - ``refresh_rate_load``
     - 1x to 2x and back, twice, under the 2:1 mix with a tREFI of 3,900 tCK,
       and a last commit to 2x. Every rank's DRAM must be in the new mode
       when the commit ends. The REFab between two refresh-mode writes of a
       rank belong to one phase, because the debt of a phase is paid before
       the next write, and the 2x phases must carry more of them than the 1x
       phases.
     -
   * - ``refresh_bank_mode_load``
     - In 2x mode, all-bank to same-bank refresh, back, and to same-bank
       again, by commits of group 1 under the 2:1 mix with a tREFI of 3,900
       tCK. Each commit must be applied, the three intervals after a commit
       to same-bank refresh must carry REFsb, and those after the commit back
       must carry REFab and no REFsb. The device model checks tRFCsb, tRRD_SB
       and the precharge rules of every REFsb.
     -
   * - ``power_settings_load``
     - Under the 2:1 mix with two ranks left idle in turn, a commit of group
       1 turns on power-down (idle 32 cycles), self-refresh (idle 600 cycles)
       and ZQ calibration every 1,024 cycles. Every rank must get PDE, SRE
       and ZQCal Start. A second commit turns them off, and from 16 memory
       cycles after it ends no rank gets PDE, SRE or ZQCal Start. This test
       runs on the device model with the maintenance checks.
     -
   * - ``scheduling_changes``
     - Page policy open, closed, idle timeout and closed again, each
       committed with new water marks and a new QoS table under the 2:1 mix.
       After a commit of closed page every column command carries
       auto-precharge, and after open page at most one in twenty does.
     -
   * - ``commit_refresh_postponed``
     - Open page and a row-hit stream on one bank with a postponement limit
       of 2. Each time the device model sees that rank's debt at the limit, a
       timing-set commit (to B, then back to A) or a refresh-rate commit (to
       2x, then back) is made.
     - R7
   * - ``retire_during_drain``
     - Water marks 8 and 24. Forty writes and 16 reads to one rank, then a
       retirement once its write drain has started and every write has been
       admitted. The rank must be in self-refresh when the commit ends.
       Queued reads are served, every write answered OK is found in the
       device model's memory, 24 later requests get status 5, and the rank
       gets nothing but drain commands, refresh and SRE, then nothing at all.
     -
   * - ``return_under_traffic``
     - A rank of sub-channel 1 with 16 written blocks is retired under the
       2:1 mix, and while its return is committed the host keeps sending it
       a write and a read of one block in each write-class packet and a read
       of another block in the read class, every 4 link cycles. The rank must
       get SRX and then the exit REFab. Some request sent after the
       ``COMMIT`` write must get status 5, because the rank stays out of
       service for ``T_XS`` after its SRX, and some request sent before the
       answer was seen must be served, because the answer follows the exit
       refresh. The model checks every answer as described below, and the 16
       blocks are read back.
     -
   * - ``retire_writes_below_low_mark``
     - Four writes to one rank, below the low water mark, while the load
       keeps reads to every other rank ready. The rank is then retired. The
       commit must be answered 1 with the writes issued and the rank in
       self-refresh, or 3 (timed out) no sooner than the reset value of
       ``COMMIT_WAIT`` (65,536 memory cycles) after the ``COMMIT`` write with ``COMMIT_DONE`` and
       ``COMMIT_TIMEOUT`` set. Either way later requests to the rank get
       status 5 and the written data is in the device model.
     -
   * - ``retire_and_return``
     - Under the 2:1 mix on every rank, a rank is retired and put into
       self-refresh, then returned to service. When the return's commit ends
       the rank must have had SRX and then the exit REFab as its first
       command. Data written before the retirement reads back, and every
       later request to the rank is served.
     -
   * - ``commit_timeout_rate``
     - Under the 2:1 mix with a tREFI of 4,092 tCK, ``POSTPONE`` 15,
       ``PULLIN`` 0 and ``COMMIT_WAIT`` at 3,000 memory cycles, once both
       ranks of sub-channel 0 owe four refreshes, one commit on sub-channel 0
       names set B with ``T_RFC1`` and ``T_RFC2`` at 4,095 tCK, the 2x rate,
       open page and the retirement of rank 1. A REFab then takes as long as
       a due point, so the rate change never pays the debt. A write to
       ``COMMIT_WAIT`` while the commit is busy must get PSLVERR and leave
       it at 3,000. The answer must come no sooner than 7 + W + 3,000 memory
       cycles after the ``COMMIT`` write and no later than 25 + W + 3,002
       memory cycles and four register cycles after it, and read 3 with
       ``COMMIT_DONE``, ``COMMIT_TIMEOUT`` and ``irq_o`` set. The device
       model checks set B from then on. A commit of set A must then be answered 1 without
       ``COMMIT_TIMEOUT``, both ranks must reach the 2x mode, sub-channel 0
       must keep closed page and serve rank 1, and every request sent before
       and during the wait must be answered. A memory-domain reset must then
       apply the whole committed copy: open page and rank 1 retired.
     -
   * - ``commit_timeout_retire``
     - The same stimulus with a commit of set B, the retirement of rank 0 of
       sub-channel 0 and a new ``DEST_ID``. The rank cannot pay its debt
       before its SRE, so the commit must time out as above. After a commit
       of set A the rank must enter self-refresh and get no command after
       it, requests to it must get status 5 and the old ``DEST_ID`` must
       still apply. The requests are sent only then, because under set B
       rank 1 refreshes at its limit all the time and its queued reads hold
       up the read class. The rank is then returned to service under the
       same ``COMMIT_WAIT``, and that commit, whose wait ends with the exit
       refresh long before the limit, must be answered 1 after SRX and the
       exit REFab.
     -
   * - ``commit_timeout_register_reset``
     - The rate commit of ``commit_timeout_rate`` without groups 2 and 4,
       with a register reset halfway through its 3,000-cycle wait. After the
       reset ``COMMIT_WAIT`` must read its reset value of 65,536, and until
       the answer ``COMMIT_BUSY`` must read 1, a ``COMMIT`` write must get
       PSLVERR and a shadow write must be taken. The answer must read 3 at
       the time-out of the limit the commit started with, from
       7 + W + 3,000 to 25 + W + 3,002 memory cycles and ten register cycles
       after the ``COMMIT`` write. A commit of set A must then let both ranks
       reach the 2x mode.
     -
   * - ``commit_wait_register_reset``
     - A commit of set A with ``T_RFC1`` and ``T_RFC2`` at 4,095 tCK, whose
       window is open for 1,026 memory cycles, and a register reset halfway
       through it under the random-read load. While ``COMMIT_BUSY`` still
       reads 1, ``COMMIT_WAIT`` must read 65,536, and a write to it must be
       taken without PSLVERR, because the register domain holds no commit
       after its reset. The commit must be answered 1.
     -
   * - ``commit_every_group``
     - Under the 2:1 mix, one commit of all eight groups on both
       sub-channels: set B, the 2x rate, open page and water marks 4 and 12,
       a scrub rate of 1,024, the retirement of rank 0 of sub-channel 1, a
       capacity of 32 GB, CWL 38 and a replay timeout of 600. It must be
       answered 1 with the rank in self-refresh and every awake rank in the
       2x mode, the traffic must show set B and open page, and reads between
       32 GB and 128 GB must still be served. After a memory-domain reset the
       same reads must get status 4 and the rest must still apply. The device
       models take WR data at CWL 34 until that reset and at 38 after it.
     - B4
   * - ``commit_link_reset``
     - With set B and open page in the shadows, a ``COMMIT`` write while
       ``rst_link_ni`` is held low. After the reset the commit must be
       answered 1, not before ``STATUS.INIT_DONE``, and the traffic must show
       set B and open page. Then a commit back to set A and closed page
       written right after a memory-domain reset, while the link is still
       down, must be answered 1 only after ``INIT_DONE``, no sooner than
       7 + W memory cycles after its write, and show in the traffic.
     -
   * - ``commit_protocol``
     - Two commits back to back, a shadow write and a ``COMMIT`` write while a
       commit is busy (both get PSLVERR and are ignored), and a commit that
       names no group (answered 1 with ``COMMIT_DONE``).
     -
   * - ``commit_while_busy``
     - A commit of set B while the shadow page policy says open page. Two
       ``COMMIT`` writes during it, one of them naming group 2, get PSLVERR.
       The commit is answered 1 with ``COMMIT_DONE``, and the traffic that
       follows shows set B with closed page.
     -
   * - ``commit_no_group``
     - With set B and open page in the shadows, a commit that names no group
       is answered 1 with ``COMMIT_DONE`` within 200 memory cycles and the
       traffic keeps set A and closed page. A commit of groups 0 and 2 then
       applies both.
     -
   * - ``commit_go_low``
     - A ``COMMIT`` write with GO low completes without PSLVERR, leaves
       ``COMMIT_BUSY`` and ``COMMIT_DONE`` low and changes nothing.
     -
   * - ``commit_shadow_write``
     - Writes to ``PAGE_POLICY``, ``TIMING_SELECT`` and a register of set B
       during a commit of groups 0 and 2 get PSLVERR and read back unchanged.
       The commit applies the values of the ``COMMIT`` write.
     -
   * - ``commit_register_reset``
     - A timing-set change and a page-policy change in one commit, with a
       register reset 0 to 20 register cycles after the ``COMMIT`` write,
       under the random-read load. Both changes apply or neither does, and
       ``COMMIT_RESULT`` must agree (1 applied, 0 or 2 not). Until the
       outcome is known the device model checks the shorter value of each
       constraint.
     - R11
   * - ``commit_register_reset_late``
     - A register reset 29 memory cycles after a ``COMMIT`` write of groups 0
       and 2, after the image has settled in the memory domain. The commit
       must be applied whole and answered 1, while the shadows read their
       reset values.
     - R11
   * - ``commit_register_reset_in_access``
     - With set B and open page in the shadows, ``COMMIT`` is written by hand
       and ``presetn_i`` falls inside its access cycle, with ``pready_o``
       high, before the rising edge that would complete it. The write never
       happened, so ``COMMIT_RESULT`` must read what it read before, and the
       traffic must keep set A and closed page.
     -
   * - ``commit_datapath_reset``
     - A memory-domain reset four memory cycles after a ``COMMIT`` write of
       groups 0 and 2. After the reset ``COMMIT_RESULT`` reads 1, the
       registers read back as committed, and the traffic shows set B and open
       page.
     - R6
   * - ``mem_reset_after_commits``, ``link_reset_after_commits``
     - Set B, the 2x rate and a retired rank are committed under traffic,
       with an initialization table that leaves the refresh mode alone. After
       a datapath reset, every other rank must get the 2x mode by MRW after
       the table and before ``link_up_o`` rises, the retired rank must be in
       self-refresh by then, the device model checks set B from the reset
       on, and the registers read back as committed.
     - R6, S3

These tests depend on the following decisions.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Question
     - Decision in the testbench
   * - When is a register access complete?
     - At the rising edge of ``pclk_i`` after the cycle in which ``pready_o``
       is seen high. The testbench returns from an access only after that
       edge, so a register reset that follows a ``COMMIT`` write never cuts
       the write itself.
   * - When may a timing swap take effect?
     - From 7 to 25 memory cycles after the memory cycle in which the
       testbench sees the ``COMMIT`` write complete. That is the
       specification's bound (image within two register cycles plus three
       memory cycles, window seven memory cycles later), with a register
       cycle counted as six memory cycles and three more for sampling the
       write half a register cycle early.
   * - How is the commit target measured at the ports?
     - Neither event of the specification's count is seen at the ports. The
       image arrives after the ``COMMIT`` write, and the new set is alone in
       force once a command keeps a distance that only the new set allows,
       four memory cycles after the window has closed at the latest. The
       answer also comes after the window has closed. We time each commit
       from the write to the sooner of that command less four cycles and the
       rise of ``irq_o`` for ``COMMIT_DONE``. The span holds the
       specification's count, so the figure bounds it from above. A command
       that shows the new set alone, or an answer, sooner than 7 + W memory
       cycles after the write fails.
   * - How is the time-out of the refresh-rate and retirement steps
       (``COMMIT_WAIT``) provoked at the ports?
     - By settings the specification allows but the ranks cannot meet: a
       ``T_RFC`` of 4,095 tCK and a tREFI of 4,092 tCK, committed while a
       rank owes refreshes, with ``COMMIT_WAIT`` at 3,000 memory cycles so
       that a test runs in minutes. Traffic cannot do it. The read-return path holds
       all 128 tags, so withholding response credits or ``tx_ready_i`` does
       not keep a read in its rank's queue, and a write request leaves the
       decoder only with its data. In ``retire_writes_below_low_mark`` four
       writes below the low water mark with reads always ready elsewhere
       drained in 2,233 memory cycles.
   * - What state follows a timed-out commit?
     - The specification names only the settings. We expect the controller
       to go on towards the committed state, so the rank finishes its rate
       change or enters self-refresh once a later commit makes that
       possible, and no request is lost meanwhile.
   * - What does a request to a rank whose retirement or return is being
       committed get?
     - Status 5 without being executed, or served, for a request sent from
       just before the ``COMMIT`` write until the answer is seen. The model
       keeps the writes of that window apart until their answers come, so a
       write answered with status 5 leaves the data as it was and one
       completed takes effect in its place in the class order. A read behind
       such a write returns one of the two, and its data must agree with the
       write's answer. In each class the answers must be one run of the old
       outcome and then one of the new. Before the ``COMMIT`` write the
       testbench waits for the requests to the rank sent before the window,
       which expect the old outcome, while new traffic to the rank goes on.
       The other commits of ``RETIRE`` in ``test_reconfig``, all but the one
       of ``retire_during_drain`` and the return of ``return_under_traffic``,
       let a request in flight at the ``COMMIT`` write get either answer as
       well, and a write among them answered with status 5 leaves its sectors
       unchecked.
   * - How is the refresh debt counted across self-refresh and a rate
       change?
     - As the specification says for self-refresh: due points inside it are
       not owed, earlier debt still is, and the exit REFab pays nothing. At
       a refresh-mode MRW the debt of the old rate must be at most 1 (every
       bank index at most 0 in the model with the maintenance checks), and
       the count starts again with the first due point one new interval
       after the memory cycle of the MRW. A rank that leaves the 2x mode must
       have had an even number of 2x refreshes of every bank index since its
       last mode change, checked at that MRW also when it follows an SRX.
       While the test has a change to 1x in progress, a REFab with the debt
       paid and every bank index odd is taken as the extra refresh of that
       change, which pays nothing. After an SRX the extra refreshes are told
       by their order, and a REFab with every index odd counts as an extra if
       the MRW leaving 2x mode follows and as the exit refresh otherwise.

Review cases
------------

A later review of this plan worked further cases through the block, and each
one that concerns built logic has a directed test in ``test_review``. The
seeds are in ``dv/tests/cases/review_seeds.txt``. These tests use a device
model that records every command, so that a test can measure the gaps that
the block leaves, and that owes no refresh for a rank in self-refresh. Scrub
write-back over an uncorrectable beat is not tested because scrub is not
built yet.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Test
     - Stimulus and check
     - Review finding
   * - ``review_drain_read_write_pairs``
     - Water marks 8 and 24 and a tREFI of 1,300 tCK. Right after a REFab to
       rank 0 of sub-channel 0, the write class carries 24 pairs of a 128-byte
       read and an overlapping 64-byte write, each pair on its own block of
       that rank. Every request is answered within 10,000 link cycles and each
       read returns the data from before its write. Two rounds, then every
       block is read back.
     -
   * - ``review_link_reset_keeps_settings``, ``review_mem_reset_keeps_settings``
     - Set B, longer than set A in most constraints, is committed and rank 1
       of sub-channel 1 is retired with the link idle. The retired rank must
       enter self-refresh. One datapath reset alone in mid-traffic follows.
       DRAM RESET_n must be pulsed again, the table's MRW and MPC must reach
       every rank, the device model checks set B, the retired rank is back in
       self-refresh, and every request to it gets status 5.
     - R6
   * - ``review_restart_unacked``
     - The host sends class flits up to sequence 190, then loses every
       upstream flit while it sends 12 more, so it holds flits 190 to about
       210 unacknowledged when the memory domain is reset. The host must see
       INIT and bring the link up. 150 new requests, with IDs not used before
       the reset, are each answered once with the model's data, and no
       response arrives for an earlier ID.
     -
   * - ``review_partial_flit``
     - An idle host sends one 64-byte read as a 16-byte packet with a full
       address, in one flit ended by fill. The read is answered within 2,000
       link cycles with no further class flit and ``ERR_PKT_FAULT`` stays 0.
       The 80-byte response ends in its second flit, whose head offset is 7
       and whose next payload word is the fill word.
     -
   * - ``review_timeout_behind_row_hits``
     - Open page, a tREFI of 40,000 tCK and a stream of 64-byte reads to one
       row of one bank. A read with timeout 1 to another row of the same bank
       is answered within 2,064 memory cycles of being sent. Without its
       timeout that read waits past the bound.
     -
   * - ``review_commit_register_reset``
     - Sets A and B differ in every constraint the traffic exercises. We
       measure how long a commit of group 0 reads busy, then reset the
       register domain at several points inside a commit, alternating the
       target set. ``STATUS.COMMIT_RESULT`` must be 1 or 2, the device model
       checks the set it names, and the shortest ACT to column gap in the
       traffic that follows must belong to that set.
     - R11
   * - ``review_errors_under_load``
     - A capacity of 128 MB and rank 1 of sub-channel 1 retired. 1,500
       random requests of every size in both classes over 256 MB, beside
       150 write-class packets that mix good requests with a request
       crossing its block, a 64-byte request at an odd sector, one above the
       capacity, one on the retired rank, or a 16-bit or 8-bit delta whose
       sum is below 0 or at or above 2^32. Every request must get the model's
       status and data, and 256 touched blocks are read back. A request that
       is both above the capacity and on the retired rank is never sent,
       because the specification gives no order between the two checks.
     -
   * - ``review_r4_write_pool``
     - Water marks 40 and 48, a read stream of up to 120 outstanding reads and
       160 writes of 64 bytes to both sub-channels, sent as fast as the credits
       allow. Every write completes within 10,000 link cycles, and 48 written
       blocks are read back. More writes than the 64 slots are needed because
       a completion leaves at admission, so only a write that waits for a slot
       can show the hang.
     - R4

The review tests depend on these decisions.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Question
     - Decision in the testbench
   * - Does a rank retired by a commit enter self-refresh, or only after a
       datapath reset?
     - Both. The rank must be in self-refresh 400 link cycles after the
       commit ends with the link idle.
   * - Is refresh owed to a rank in self-refresh?
     - No. The device model leaves such a rank, and a retired rank, out of
       the refresh debt.
   * - May a response to a request sent before a datapath reset arrive after
       the host has seen INIT?
     - No. Every request in flight is lost and the link state is cleared, so
       no flit from before the reset can carry it.
   * - From when is a new timing set checked?
     - Commits are made with the link idle, and the device model takes the
       new set 400 memory cycles after the commit ends, once every constraint
       of an earlier command has run out.
   * - What if ``STATUS.COMMIT_RESULT`` reads 0 after a register reset that
       arrived while the commit still read busy?
     - It fails. The traffic that follows is then checked only against what
       both sets forbid, and the set in use is inferred from the gaps.
   * - What bound applies to a read whose timeout has expired?
     - 2,000 memory cycles after the expiry, counted from when the host queues
       the read, so link and DRAM time are inside the bound.

Maintenance, scrub and ECC
--------------------------

These tests use a device model with further checks on top of the one above.
It keeps the refresh debt of every rank and bank index at every tCK, so a
REFab pays all four indices and a REFsb pays its own, and it flags a debt
above ``POSTPONE`` + 1 or below ``-PULLIN``. Each rank's due points are
shifted by its stagger offset, and no refresh falls due while the rank is in
self-refresh. It also checks the minimum power-down time, a PDE while data of
the rank is still due on the bus, tRP before SRE, tZQCAL from ZQCal Start to
ZQCal Latch and tZQLAT after the latch, and it logs every read and write
burst with the raw beats that the DRAM returned or stored. The tests flip one
or two bits of chosen beats, data or check bits, and never flip a beat that
already holds an error, so every stored beat is within two bits of its code
word.

Each refresh test also measures, for every rank and bank index, the longest
time without a refresh that covers it (a REFab covers all four indices). A
debt held between ``-PULLIN`` and ``POSTPONE`` + 1 lets at most ``POSTPONE``
+ ``PULLIN`` + 1 due points pass between two refreshes of an index, so the
gap must stay under ``POSTPONE`` + ``PULLIN`` + 2 intervals plus the
counting slack. For example, with limits of 2 at the 2x rate and a tREFI of
2,400 tCK the bound is 6 x 1,200 tCK plus the slack.

The reference model predicts a read's status and data from the bursts that
the DRAM actually served. A host read is matched to the RD of each of its
bursts between its admission and its response, and no RD means that it was
forwarded from the write buffer. A sector whose matched burst has an
uncorrectable beat must come back poisoned, with that beat's data as read
and every other beat corrected, and a response with status OK must carry
exactly the model's data. RD bursts
left unmatched were scrub reads. When scrub and the host read one burst in
the same window and saw different outcomes, the model cannot tell which read
was the host's, so the counters are then checked against a range. A read
forwarded from a scrub's write-back slot can also find that scrub's RD in its
window, when scrub read the block after the read was sent and the write-back
was admitted before it. A write slot serves a read only when it holds every
sector of the read and issues its last WR after the read is admitted, and a
scrub read is BL16. A read matched to BL16 bursts whose sectors were all
written again after it was sent may therefore have counted nothing, and its
bursts may count as scrub events instead. The counters are
held to a range for such a read as well. The seeds are in
``dv/tests/cases/maint_seeds.txt``.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Test
     - Stimulus and check
     - Review finding
   * - ``test_maint::same_bank_load``, ``same_bank_idle``
     - Same-bank mode at the 2x rate with a tREFI of 2,400 tCK, for eight
       refresh intervals, under random traffic of every size and with the
       link idle. The debt of every bank index stays within the limits and
       every index gets its refreshes. Under load each sub-channel must get
       REFsb, and idle ranks may be refreshed early with REFab.
     - R8
   * - ``test_maint::row_hits_limit_all_bank``, ``row_hits_limit_same_bank``
     - Open page and a stream of row hits to one bank while refreshes fall
       due, postponement limit 2, in all-bank mode at the 1x rate and in
       same-bank mode at the 2x rate. No refresh may come late, the busy
       rank's debt must reach the limit, and in same-bank mode the busy rank
       must get REFsb.
     - R7
   * - ``test_maint::stagger``
     - Random traffic on every rank with ``POSTPONE`` and ``PULLIN`` at 0, so
       that each REFab follows its due point. The REFab phases of each rank
       must lie within 400 tCK of each other, and rank 1 must refresh half an
       interval after rank 0.
     -
   * - ``test_maint::no_same_bank_1x``
     - ``SAME_BANK`` set at the 1x rate, traffic and then an idle link. Not
       one REFsb, and every rank refreshed on time.
     - R8
   * - ``test_maint::power_down``
     - Power-down on idle. A read to a rank is sent 0 to 13 link cycles after
       its PDE is seen, so that it reaches the rank in the first cycles of
       power-down, and then a second read while the rank is awake. A read
       sent in the cycle the PDE is seen (SRE in ``self_refresh``) must find
       the rank asleep. Data,
       ``T_CPDED``, ``T_XP`` and the minimum power-down time are checked. The
       worst read that woke its rank may take at most ``T_PD`` + ``T_XP`` and
       four memory cycles, plus two link cycles of crossing phase, longer
       than the median awake read.
     -
   * - ``test_maint::self_refresh``
     - Self-refresh on idle with an idle time longer than three refresh
       intervals. A read follows each SRE within a few link cycles. A rank
       that already sleeps when its turn comes is woken by a read first,
       because an idle rank in self-refresh shows no further entry. ``T_XS``
       and the exit REFab are checked, no refresh reaches a rank in
       self-refresh, refreshes are on time again after the exit, and a read
       that woke its rank may take ``T_XS`` + ``T_RFC1`` and four memory
       cycles longer than an awake one. Once every rank sleeps, scrub at its
       reset rate must leave them asleep for three scrub periods.
     -
   * - ``test_maint::power_down_data_due``
     - Power-down on idle with an idle time of 4 memory cycles, scrub at a
       rate of 300 and lone host reads and writes, with ``T_RCD`` of 38 tCK
       so that a RD after its ACT sits in tCK phase 2. Every scrub read and
       host request wakes its rank, which then goes back to power-down. No
       PDE may come while data of the rank is still due on the bus.
     -
   * - ``test_maint::retired_rate_change``, ``retired_rate_change_zq``
     - The 2x rate with a tREFI of 3,900 tCK and a pull-in limit of 2, without
       and with periodic ZQ calibration every 1,024 memory cycles. Rank 0
       of sub-channel 1 is retired, a commit of the 1x rate follows while it
       sleeps, and the rank is returned to service, so after its SRX it gets
       any extra refreshes that pair its 2x counts and then the MRW of the new
       mode, ahead of the exit REFab. The link then stays idle for six
       intervals, so that every rank is refreshed early up to the limit. Every
       rank must end in the 1x mode, and the debt of every rank stays within
       its limits from the MRW on, with a positive debt carried into the new
       mode as the specification's Self-refresh section states.
     -
   * - ``test_mend::retire_asleep``
     - Self-refresh on idle (``SR_IDLE`` 60, ``PD_IDLE`` 10, ``T_PD`` 17),
       scrub stopped. Once a rank has had SRE, ``RETIRE`` names it and group
       4 is committed, and three reads of 32 or 64 bytes to the rank, in
       random classes, are placed on ``rx_flit_i`` 0 to 24 memory cycles after
       the ``COMMIT`` write completes, one cycle further in each of 25 trials
       over the four ranks. The sweep must cross the cycle in which the bit
       reaches admission, so some reads must be served and some must get
       status 5. At the reset timing that cycle lies 8 to 9 memory cycles after
       the write here. Each read may be served or get status 5, in one run of
       each per class, and must be answered within 20,000 memory cycles of the
       write. The commit
       must be answered 1, and at the rise of ``irq_o`` for ``COMMIT_DONE``
       the rank must be in self-refresh, with its last SRE after the RD of
       every served read. The rank is then returned to service.
     -
   * - ``test_mend::sleep_through_1x``
     - The 2x rate with a tREFI of 3,900 tCK and self-refresh on idle
       (``SR_IDLE`` 60). A rank that sleeps is woken by reads and kept busy
       for its exit refresh and four more REFab, then left to sleep, and
       woken again by a single read until it enters self-refresh with an odd
       count of 2x refreshes. The 1x rate is committed while it sleeps and a
       read wakes it. At the MRW of MR4 with operand 0, every bank index must
       have had an even number of 2x refreshes since the rank's last
       refresh-mode write, counted by the test from the command bus (Refresh
       mode, step 3).
     -
   * - ``test_maint::zq_periodic``
     - Periodic ZQ every 1,024 memory cycles under random traffic. Every
       rank gets ZQCal Start and Latch once per interval, with tZQCAL and
       tZQLAT checked, and the other rank of the sub-channel gets commands
       while one calibrates. Two Starts of a rank are at least an interval
       apart and at most ``T_WR`` + ``T_RP`` + ``T_RFC1`` + 16 tCK more,
       which covers a write's recovery, the PREab and a REFab that goes
       first.
     -
   * - ``test_scrub::scrub_walk``
     - Scrub at a gap of four memory cycles over a 64 KB capacity with rank
       1 of sub-channel 1 retired and no host traffic. Every 64-byte block of
       the ranks in service is read with BL16 in address order, nothing of
       the retired rank or above the capacity is read. A rate of 200 is then
       committed while scrub runs. Under the closed page policy at the reset
       timing the scrub RDs must be at least 200 memory cycles apart, and
       most exactly 200.
     -
   * - ``test_scrub::scrub_correct``
     - One to three single-bit errors in each of twelve blocks. After a pass
       every block has been written back and holds clean beats, the scrub CE
       count covers the twelve blocks, and host reads of them afterwards are
       clean with ``ERR_ECC_CE`` still 0.
     -
   * - ``test_scrub::scrub_uncorrectable``
     - Six blocks with an uncorrectable beat, three of them also with a
       correctable one. None is written, each counts as one scrub UE event
       and no CE, the scrub log names the last one, ``INT_STATUS.SCRUB_UE``
       and ``irq_o`` rise, ``ERR_ECC_UE`` stays 0, and host reads of the
       blocks are then poisoned and counted in ``ERR_ECC_UE``.
     - S1
   * - ``test_scrub::scrub_pending_write``
     - A single-bit error in a block, then a host write of that 64-byte
       block. In half the cases the write goes first and is held in its slot
       by reads queued behind tRC. In the others it is sent as soon as the
       DRAM serves the scrub read, so that it races the write-back. Every
       block must read back with the host's data.
     - R3
   * - ``test_scrub::scrub_bandwidth_read``, ``scrub_bandwidth_mix``
     - The random-read and 2:1 mix bandwidth runs of ``test_perf`` with scrub
       on at its reset rate. The targets of 70% and 60% must still be met.
     -
   * - ``test_scrub::scrub_open_walk``
     - Scrub alone at a rate of 100 under the open page policy, with an
       address map that keeps four blocks of 64 bytes in one row, spreads the
       next ones over the four ranks and changes the row every 16 blocks, so
       that the walk meets closed banks, row hits and row conflicts. Five
       256-byte blocks ahead of the walk get errors: three with corrected
       beats in their last 64 bytes, one with an uncorrectable beat and one
       with both. Over 160 scrub reads the walk must go in address order from
       block 0, every scrub RD must be at least 100 memory cycles after the
       one before, and a row hit with no other command on its sub-channel
       exactly 100. The scrub and host counters and the scrub log must match
       the five blocks, the corrected ones must be written back clean and
       the others left alone.
     - P1
   * - ``test_scrub::scrub_open_host``
     - The same map and policy at a rate of 80, with host reads of 32 bytes
       and writes of every size to the rows from one row behind the walk to
       two ahead of it for 8,000 memory cycles, and a single-bit error a
       little ahead of the walk every 500 cycles. Host reads are served as
       BC8, so every BL16 RD is a scrub read. Every response is checked with
       the reference model, and every block the host wrote is read back
       whole once scrub has stopped. Scrub RDs must be at least 80 memory
       cycles apart and follow the walk, leaving out only blocks with a
       write slot (a write sent before the next scrub read and a WR to the
       block after the previous one). Host and scrub reads must each include
       row hits and row conflicts, a corrected block that no host write
       reached must be written back clean, and the host and scrub counters
       must match the model.
     -
   * - ``test_scrub::scrub_open_rate``
     - Scrub alone under the open page policy at 120, then commits of 400
       late in a period, of 120 and of 0 right after a scrub RD, and of 200.
       A commit of group 3 is taken to apply 8 to 30 memory cycles after its
       ``COMMIT`` write is seen. The first RD after the commit of 400 must be
       400 or more memory cycles after the one before, the first after the
       commit of 120 at least 120 and less than 382, no scrub read may follow
       the commit of 0, and after the commit of 200 the walk must go on with
       the next block without waiting a new period. Every gap is checked
       against the rate in force, and a row hit exactly at it.
     -
   * - ``test_scrub::scrub_idle_walk``
     - The walk of ``scrub_open_walk`` under the idle-timeout page policy
       with an idle time of 160 memory cycles. The four scrub reads of a row
       come 100 cycles apart and find it open, and the walk comes back to
       a bank twelve scrub reads later, long after its idle time. Besides the
       checks of ``scrub_open_walk``, every PRE must come at least 160 memory
       cycles after the last ACT, RD or WR of its bank, no scrub read may
       find another row open, and at least 20 scrub reads must find their
       bank closed.
     -
   * - ``test_scrub::scrub_idle_host``
     - The host traffic and checks of ``scrub_open_host`` under the
       idle-timeout policy with an idle time of 70 memory cycles. That lies
       between the rate of 80 and the 62 cycles after a scrub RD at which
       admission takes the next scrub, so a precharge can come while a
       scrub read of the open row waits for the rate.
     -
   * - ``test_scrub::scrub_closed_host``
     - The host traffic and checks of ``scrub_open_host`` under the closed
       page policy, except that row hits and row conflicts are not required.
     -
   * - ``test_scrub::scrub_slow_walk``, ``scrub_slow_host``
     - ``scrub_open_walk`` and ``scrub_open_host`` on a slower timing set,
       the one of ``test_data`` (``T_RCD`` and ``T_RP`` of 40 tCK, ``T_RC``
       of 118, ``T_WR`` of 116 and others) with ``T_RFC1`` of 902 tCK,
       ``T_XS`` of 924, CL 40 and CWL 38, with the same checks.
     -
   * - ``test_ecc_random::ecc_mixed_burst``
     - Six host reads with scrub off, each of one burst or two that hold a
       corrected data beat and an uncorrectable beat: in one sector, in the
       two sectors of a BL16 burst, with a corrected beat in each sector,
       read as a BC8 of the clean or the poisoned half, and split over the
       two bursts of a 128-byte read. After each read ``ERR_ECC_CE`` and
       ``ERR_ECC_UE`` must have grown by the model's count and
       ``LOG_ECC_ADDR`` must name the burst. Five of the six are poisoned.
     -
   * - ``test_ecc_random::ecc_random_host``
     - Random reads and writes of every size over 128 KB, while one to four
       beats of a random burst get one or two flipped bits about every 60
       link cycles, then a read of every block that was hit. Every response
       is checked as described above, and ``ERR_ECC_CE``, ``ERR_ECC_UE`` and
       ``LOG_ECC_ADDR`` must match the model. Twelve seeds.
     -
   * - ``test_ecc_random::ecc_random_scrub``
     - The same with scrub on, followed by a quiet scrub pass, so that some
       errors are found by scrub and some by host reads. Scrub is then
       stopped by a commit of rate 0. The scrub counters must match the
       model as well, and a block that scrub corrected after its last flip,
       with no host write near the scrub read, must read clean afterwards.
     - S1
   * - ``test_ecc_counts::ecc_counts_paced``
     - 64 blocks of 256 bytes get a corrected data beat and an uncorrectable
       beat in every sector, and 520 reads of them are sent one every 24
       memory cycles with scrub off. Each read brings 8 corrected beats and
       8 poisoned sectors. ``ERR_ECC_CE`` and ``ERR_ECC_UE`` must both reach
       4,160, the count of the injection and of the model. ``INT_STATUS.ECC_CE`` and ``ECC_UE`` must be
       set and ``LOG_ECC_ADDR`` must name the model's last burst. A write of
       any value must then clear both counters, and four more reads must
       count 32 in each.
     -
   * - ``test_ecc_counts::ecc_flood_responses``
     - All 256 blocks of 256 bytes get seven corrected data beats and one
       uncorrectable beat in every sector, and 512 reads of them are kept in
       flight, up to 112 at a time, so that corrected beats arrive many times
       faster than one per memory cycle. Every response is checked with the model, all 512
       must be poisoned, and ``LOG_ECC_ADDR`` must name the model's last
       burst.
     -
   * - ``test_ecc_counts::ecc_counts_flood``
     - The same flood with the same checks, and then the counters must reach
       28,672 and 4,096, one per corrected beat and per poisoned sector as
       the interface specification counts.
     -
   * - ``test_ecc_count_resets::ecc_counts_written``
     - 48 blocks of 256 bytes spread over 32 rows get a corrected beat, an
       uncorrectable beat or both in every sector, and reads of them are
       sent one every 16 memory cycles with scrub off. For 16,000 memory
       cycles one of the two counters is read and then written at a random
       register cycle, and both counters and ``LOG_ECC_ADDR`` are read before
       and after every write. Each value must lie in the range described
       below. Over the whole run no count may be lost or counted twice, so the
       total of the bursts, less the values read before the writes and the
       value after the last one, must lie between none and the counts of
       the bursts that could show between each read and its write.
     - E8
   * - ``test_ecc_count_resets::ecc_counts_register_reset``
     - The same blocks and reads, with six pulses of ``presetn_i`` of 2 to
       20 register cycles, 600 to 1,200 memory cycles apart, while reads
       return. Both counters and the log are read right after each reset
       and every few register cycles in between, and each value must lie in
       the range for a register reset.
     - E9
   * - ``test_ecc_count_resets::ecc_counts_mem_reset``,
       ``ecc_counts_link_reset``
     - Twice the same reads for 2,500 memory cycles and then a datapath
       reset through ``rst_mem_ni`` or ``rst_link_ni`` with reads in flight,
       and 2,500 memory cycles of reads after the second. The counters and
       the log are read during each reset, after it, once the link is up
       again and every few register cycles under the reads, and each value
       must lie in the range for a datapath reset.
     - E10

The maintenance tests depend on these decisions.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Question
     - Decision in the testbench
   * - From when are refreshes counted?
     - From the last MRW or MPC of the initialization table, with
       ``T_MRD`` + 256 tCK of slack either way, as for the other tests. Rank 1
       of each sub-channel falls due half an interval after rank 0.
   * - Does a REFab right after SRX pay debt?
     - No. After SRX a rank that left 2x mode while asleep first gets the
       extra REFab or REFsb that pair its 2x counts, then the MRW of the new
       mode, and every rank then gets the exit REFab. None of these pays debt,
       and the model flags any other command before the exit REFab, as the
       specification's Self-refresh section orders them.
   * - How is a scrub read told from a host read at the DRAM?
     - It is not, directly. An RD that no host read can claim, by place and
       by time between the host read's admission and its response, is a
       scrub read.
   * - What is an access in the first cycle after a power-down entry?
     - The host sends the read as soon as the PDE is seen at the PHY port, or
       a few link cycles later, so that it reaches the rank in the first
       cycles of power-down. The host cannot place it closer than the link
       and admission latency.
   * - Which bits are flipped?
     - Any of the 40 bits of a beat, at most two per beat, and only in a beat
       that holds no error yet, so that every flip is one that SEC-DED must
       correct or flag.
   * - When are the error counters read?
     - The counts may follow the response. ``ecc_mixed_burst`` reads them 64
       register cycles after each response, the specification's bound. The
       random tests read them with the link idle once two reads 500 memory
       cycles apart agree.
   * - What may ``ERR_ECC_CE``, ``ERR_ECC_UE`` and ``LOG_ECC_ADDR`` read
       around a counter write or a reset?
     - The ``test_ecc_count_resets`` cases take the counts of every RD burst
       from the beats the DRAM returned and place the burst at the memory
       cycle of its last beat on ``phy_rd_data_i``. A counter read at a
       given time must hold at least the bursts that ended after its last
       clear and 64 register cycles before the read, and at most those that
       ended from 64 register cycles before the clear up to the read. A
       counter write is a clear. A register reset is a clear from its start
       for the upper bound and from three register cycles after its end for
       the lower bound, because the specification does not say whether the
       bursts that end during the reset count. A datapath reset clears
       nothing, but the bursts that end in the 64 register cycles before it
       may or may not count, and the bursts cut by it never do. The log
       must name a burst that ended no earlier than the latest burst that
       must have shown. Until a burst has shown after a register reset, any
       burst or 0 is accepted, because the specification does not say
       whether the reset clears the log. Every time is taken to the memory
       cycle in which the testbench saw the access or the reset edge, and
       every bound is widened by a register cycle and a memory cycle.
   * - Does a corrected beat of a poisoned sector count in ``ERR_ECC_CE``?
     - Yes. Every corrected beat counts, whatever the other beats of its
       sector hold.
   * - Is the saturation of the error counters at 0xFFFFFFFF tested?
     - No. At the fastest rate of 16 corrected beats per memory cycle,
       2^32 of them take about 0.49 s of memory clock, and a write clears a
       counter rather than loading it. The top-level tests run
       ``ERR_ECC_CE`` to 28,672 and ``ERR_ECC_UE`` to 4,160 and check that
       a write clears them. The unit test of ``lmb_cfg`` runs the counts
       past the 65,535 that a 16-bit sum of one handshake would hold, with
       the register clock at 500 kHz, and ``test_cfg_evt`` saturates the
       gathered sum of an event crossing built 8 bits wide. Its
       ``resets_of_either_side`` resets either side of that crossing at
       random under a stream of events, and no count may arrive twice.
   * - How late may the idle-timeout precharge come?
     - The register description gives no latest time, so the tests take the
       idle time as a lower bound only. ``scrub_idle_walk`` instead requires
       that no bank is still open when the walk comes back to it, about
       1,200 memory cycles after its last read.


Refresh-mode changes near twice T_RFC
-------------------------------------

The tests in ``test_mend_refresh`` change the refresh mode of both
sub-channels under traffic with 2x intervals close to ``T_RFC``, where a rank
that went back to paying after each due point would never reach its MRW, or
where a rank timed by the wrong mode cannot keep its debt. They run with the
reset timing set, scrub off and the device model with the maintenance checks.
Each case commits a mode change of group 1 under random reads and writes. The
answer must be result 1 within a bound from the interface specification
(Refresh mode), worked out per rank from the device model's debts and due
points at the ``COMMIT`` write. Until its MRW a rank is timed by its old mode:
its banks are closed, step 2 pays every index down to 0 with REFab at the
``T_RFC`` of that mode (REFsb where a REFab would pass the pull-in limit)
while the due points of the old interval keep coming, a rank leaving 2x mode
gets one round of extra refreshes, and a rank entering 2x mode goes back to
step 2 if a due point passes before its MRW. Each refresh and the MRW get 10
memory cycles of offer and issue, the commit 60 to reach the memory domain and
the answer 300. With ``REF_TREFI`` 1,000 the bound is about 3,000 memory
cycles for a debt of ``POSTPONE`` 4, so a rank held to ``T_RFC1`` while it
pays in 2x mode fails it.

Every rank must get exactly one MRW of MR4 with the new operand, an ACT after
it, and an answer to fresh writes and reads. Two idle 1x intervals then
follow, so a debt that the block carried larger than the device model shows up
as a refresh pulled in past its limit. Throughout the run a rank at its limit
must get its refresh as soon as the timing allows (interface specification,
Refresh): after a REFab with no later command to the rank, the next refresh
must come within 10 memory cycles of the later of ``T_RFC`` of that REFab's
mode and the debt of some index reaching ``POSTPONE`` (1 when ``POSTPONE`` is
0).

The full-load cases keep 100 reads and writes outstanding, 30 % of them
writes, on all four ranks. In the entering cases each rank has its own share
of 25, because held ranks whose requests fill a sub-channel's read queue stop
admission for every rank, and the rank that changes first would then be idle.
The seeds are in ``dv/tests/cases/mend_refresh_seeds.txt``, the first six of
each test in ``make test`` and the rest in ``make regress``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Settings
   * - ``leave_2x_all_bank``
     - ``REF_TREFI`` 2,608 to 2,636, ``POSTPONE`` 1 to 4, ``PULLIN`` 0 to 4
   * - ``leave_2x_loaded``
     - ``REF_TREFI`` 2,630, ``POSTPONE`` 4, one rank loaded until its debt
       reaches 4 before the commit
   * - ``leave_2x_same_bank``, ``leave_2x_same_bank_loaded``
     - The two above with ``SAME_BANK`` 1, the 2x counts of the rank mixed at
       the commit
   * - ``leave_2x_slow``
     - ``REF_TREFI`` 2,540 to 2,590
   * - ``leave_2x_short``
     - ``REF_TREFI`` 1,340 to 1,400, ``PULLIN`` 1 to 4, the ranks idle at the
       commit with a debt of at most -1 and no due point in the next 60
       memory cycles
   * - ``enter_2x``
     - The change from 1x to 2x mode at ``REF_TREFI`` 2,608 to 2,636 under
       traffic, every debt at most 0 at the MRW
   * - ``leave_2x_trefi_1096``
     - ``REF_TREFI`` 1,096, ``POSTPONE`` 3, ``PULLIN`` 4, full load from
       bring-up to the end, 2x committed, then 1x committed 1,000 to 3,000
       memory cycles later once a rank is at a debt of 3
   * - ``leave_2x_full_load``, ``leave_2x_full_load_same_bank``
     - The same with ``REF_TREFI`` 1,000 to 1,340, ``POSTPONE`` 2 to 4,
       ``PULLIN`` 0 to 4 and ``SAME_BANK`` 0 or 1, the 2x counts of some rank
       mixed at the commit with same-bank refresh
   * - ``leave_2x_same_bank_no_postpone``
     - ``REF_TREFI`` 1,000 to 1,100, ``POSTPONE`` 0, ``PULLIN`` 0 to 4,
       ``SAME_BANK`` 1, full load, the 2x counts of some rank mixed at the
       commit of 1x mode, so that every index must stay at a debt of at most 1
   * - ``enter_2x_full_load``, ``enter_2x_full_load_same_bank``
     - ``REF_TREFI`` 1,000 to 1,340, ``POSTPONE`` 3 or 4, ``PULLIN`` 0 to 4,
       ``SAME_BANK`` 0 or 1. One rank is idle and pulled in until the commit
       of 2x mode, which is written when the other rank of its sub-channel is
       at a debt of ``POSTPONE``, and is loaded from then on. The idle rank
       must get its MRW into 2x mode while the other still pays, and then
       keeps its debt under load at the 2x rate
   * - ``steady_2x_full_load``
     - ``REF_TREFI`` 1,000, ``POSTPONE`` 2 to 4, ``PULLIN`` 0 to 4, full load
       on all four ranks from bring-up, 2x committed, 1,000 memory cycles of
       the load in 2x mode, then every request must be answered. It is an
       expected failure (README, Known issues)


Bank hold, refresh limit and scrub rate corner cases
----------------------------------------------------

The tests in ``test_mend_sched`` drive three corners of the scheduler and the
maintenance unit that the random tests reach only by chance. They run on the
device model with the maintenance checks, and the reference model checks
every response. The seeds are in ``dv/tests/cases/mend_sched_seeds.txt``.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Test
     - Stimulus and check
     - Review finding
   * - ``meeting_marks_closed``, ``meeting_marks_open``,
       ``meeting_marks_idle``
     - Set B equal to set A except ``T_RCD`` 80, ``T_RAS`` 71 and ``T_RC``
       107, ``TIMING_SELECT`` 1, water marks 8 and 8, ``SCRUB_RATE`` 0 and
       the closed, open or idle-timeout page policy, committed together
       (groups 0, 2 and 3). Then 20 rounds, 0 to 50 memory cycles apart, on
       one bank of rank 0: a 64-byte write of a block of a random row, a
       64-byte read of that block in the same write-class packet or, after
       the write's completion, in the read class, and in 10 of the rounds a
       64-byte read of a block of another row of the bank. Every request must
       be answered within 10,000 memory cycles of the last round, and a
       failure names the requests left and the bank's ACT, PRE, RD and WR
       counts.
     -
   * - ``postpone_lowered``
     - ``REF_CTRL`` with ``POSTPONE`` 6 and ``PULLIN`` 4 at the 1x rate, a
       tREFI of 2,000 tCK and ``SCRUB_RATE`` 0. One rank gets reads with up
       to 112 in flight until its debt, counted from the command bus, is 5,
       and ``POSTPONE`` 1 is then committed (group 1). At every due point
       the debt must be at most 7, the larger limit plus one, until it is down
       to 1, and at most 2 from then on, with at least four due points after
       that. The REFab that pay it must come back to back, the first within
       800 tCK plus ``T_RFC1`` of the ``COMMIT`` write and each within
       ``T_RFC1`` + 200 tCK of the one before.
     -
   * - ``scrub_rate_raised``
     - Scrub at a rate of 48 under random host traffic of 32-byte reads and
       writes of every size. In each of 48 trials a ``COMMIT`` of set B
       (group 0) and a rate of 755 (group 3) is written 1 to 48 memory cycles
       after a scrub RD is seen, so that the rate step falls at every offset
       around a scrub pick, and a commit of set A and a rate of 48 follows.
       In every fourth trial the first scrub RD after the step is awaited
       first. No scrub RD may come less than the rate that can be in force
       after the scrub RD before it, and at least 12 scrub RDs must fall
       where only the rate of 755 can hold.
     -

``test_reduced_marks`` runs the rounds and checks of ``meeting_marks`` on the
lmb_top of ``make synth-gate`` (8 write slots and 16 read tags), with the same
three page policies. The ``marks_above_slots`` cases set water marks 11 and
16, and the ``marks_at_reset`` cases leave ``WATERMARK`` at its reset value
(8 and 24). In both a mark lies above the slot count, so the high mark acts
as 8. The rounds need no change of the testbench for this build, because the
host obeys the link credits and the block holds back admission while it has
no free write slot or read tag. The seeds are in
``dv/tests/cases/reduced_marks_seeds.txt``, and the test runs in ``make
regress`` only (Build and check flow, CI and regression seeds).

These tests depend on the following decisions.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Question
     - Decision in the testbench
   * - Where does the refresh count of ``postpone_lowered`` start?
     - At the first tCK of the memory cycle of the last MR4 write of the
       setup step, or up to ``T_MRD`` + 256 tCK later, the slack of the
       other refresh tests. The rule passes if it holds for some start in
       that range, taken in steps of one memory cycle.
   * - When is the debt down to the new ``POSTPONE``?
     - At the ``COMMIT`` write, or at the first REFab after it, at which
       the debt counted from the command bus is at most the new limit.
       Until then the larger of both limits applies, and before the commit
       the old one, which is the same here.
   * - How is a scrub RD told from a host read?
     - Host reads are 32 bytes long and go out as BC8, so every BL16 RD is a
       scrub read, as in the open-page scrub tests.
   * - Which rate holds a scrub RD around a commit of groups 0 and 3?
     - The new rate is in force from 9 + W to 33 + W memory cycles after
       the cycle in which the testbench sees the ``COMMIT`` write: the image
       within two register cycles and three memory cycles, seven cycles to
       open the timing window, the window of W cycles, a cycle for each of
       the two skipped groups and one to apply group 3, half a register cycle
       of sampling and four cycles from the scheduler to the bus. A scrub RD
       before that range is held to the old rate, one after it to the new
       rate, and one inside it to the lower of the two. Within that range the
       ports cannot show whether a RD was picked before the step, so a RD
       picked just before it and issued just after it under the old rate is
       caught by the block's own assertion there, not by this check.

Stress
------

``test_stress`` runs everything the block offers at once, with every check of
the other tests on. Each seed picks its own settings at bring-up and then
keeps random traffic going while it makes 10 random commits, one every 500
to 1,800 link cycles, and flips bits of stored beats about every 150 link
cycles. The seeds are in ``dv/tests/cases/stress_seeds.txt``, and each one
prints a ``STRESS`` line with its counts of requests, commits, injections,
ECC and scrub events, DRAM commands and power events.

The memory is 512 KB under an address map whose bits 8 to 14 are shuffled
per seed over sub-channel, rank, bank group and bank. C6 and C7 sit just
above them and the row starts at bit 17, so every bank of every rank holds
four rows of four 256-byte blocks, and row hits and row misses are both
common. The reference model, the device model with the maintenance checks
and the ECC ledger described under `Maintenance, scrub and ECC`_ check the
run. The refresh count starts at the setup's MR4 write, so a periodic ZQCal
Start that comes before a rank's first refresh does not move it as an MPC of
the initialization table would. At the MRW that follows an SRX, a positive
debt is carried into the new mode as the specification's Self-refresh section
states, doubled into 2x mode and halved, rounded up, out of it.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Stress item
     - Stimulus and check
   * - Traffic
     - Packets of 1 to 12 requests in both classes, read and write packets,
       reads in write packets, sizes of 32, 64, 128 and 256 bytes placed as
       the specification requires, random priority, thread and timeout
       fields, and up to 48, 96 or 128 requests in flight. Every response is
       checked for status, size and data, and every request must be answered
       exactly once.
   * - Errors at the decoder and at admission
     - About 1% of the requests lie above the capacity and 1% are misaligned
       or cross their block (status 4). About 1% of the packets have the
       wrong destination (status 3) or carry a write message in a read
       packet (status 2). ``ERR_PKT_ERRRSP`` must equal the model's count of
       such packets, and ``ERR_PKT_FAULT`` and ``ERR_DROPPED_ID`` must stay 0.
   * - Link
     - Response credits of 8, 24 or 64 released after up to 60 link cycles,
       10% to 50% back-pressure on ``tx_ready_i`` and gaps on ``rx_valid_i``.
       Half of the seeds also corrupt 0.3% or 1% of the class flits each way
       and lose half as many. ``ERR_LINK_CRC`` must equal the number of
       corrupted downstream flits.
   * - Timing set
     - Commits of group 0 swap between set A and set B of
       `Live reconfiguration`_ on one or both sub-channels. The device model
       checks every pair of commands against the set in force, or the larger
       of both within the swap window.
   * - Refresh
     - A tREFI of 3,900 tCK, limits of 2 or 4, and commits of group 1 that
       pick the 1x or 2x rate and all-bank or same-bank refresh per
       sub-channel. The debt of every bank index is checked at every tCK, and
       every awake rank of a changed sub-channel must run at the new rate when
       the commit ends.
   * - Scheduling
     - Commits of group 2 pick the closed, open or idle-timeout page policy,
       one of five pairs of water marks from (1, 2) to (30, 60) and a random
       QoS map.
   * - Power and ZQ
     - Each commit of group 1 also turns power-down, self-refresh and
       periodic ZQ calibration on or off and picks their idle times and an
       interval of 1 to 4 x 1,024 memory cycles. Up to two ranks get no
       traffic in each phase, so that they can sleep. The device model checks
       power-down, self-refresh and ZQ timing and rejects any command to a
       sleeping rank.
   * - Scrub
     - Commits of group 3 set a scrub rate of 0, 8, 16, 64, 300 or 4,096.
       At the end scrub is stopped, and ``ERR_SCRUB_CE``, ``ERR_SCRUB_UE`` and
       ``LOG_SCRUB_ADDR`` must match the model.
   * - Retirement
     - Commits of group 4 retire a rank or return one to service, with at
       most two ranks retired. Traffic keeps reaching every rank, also while
       its retirement or return is committed, and the reference model takes
       the outcomes of the specification's Rank retirement section, as decided
       under `Live reconfiguration`_. A retired rank must be in self-refresh when its
       commit ends. Every rank is returned to service before the end, and the
       ``STRESS`` line counts the answers of each kind in these windows.
   * - ECC errors
     - One to three beats of a burst with nothing in flight get one or two
       flipped bits, and every block hit is read whole at the end. While
       scrub runs, half of the bursts are picked 4 to 48 blocks of 64 bytes
       ahead of the scrub walker, so that scrub finds some of the errors
       before the host does. A new BL16 RD of a block that no host request in
       flight can own is taken as the walker's place.
       ``ERR_ECC_CE``, ``ERR_ECC_UE`` and ``LOG_ECC_ADDR`` must match the
       model, and ``INT_STATUS`` must show the link, decoder, ECC and scrub
       events that were counted and no commit time-out.
