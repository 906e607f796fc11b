Design review
=============

Each case below was worked through on the architecture before the RTL was
written, and a fault was reported only where a concrete case showed it. A
second pass over the architecture, made the same way, added six cases. This
page keeps each case, its severity, what was done about it and the test or
run that covers it. Test
names are ``file::test`` under ``dv/top`` unless a unit folder is named.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 12 30 28

   * - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - R1. One write packet holds W1, R2 and W3 to one block. If W3 merges
       into W1's slot, R2 returns W3's data. If the read is ordered behind
       the merged slot instead, the read and the slot wait for each other.
     - data corruption or deadlock
     - A read admitted to a block closes the newest slot of the block to
       merges. A later write opens a new slot, which waits for the older
       DRAM-bound reads.
     - ``test_order::same_address`` (three R1 cases, full and partial
       overlap), ``dv/unit/admit`` R1 test, ``model/hazard.m``
   * - R2. W1 opens S0, R1 forwards from S0, W2 opens S1. A read of W1's
       sectors sees no overlap with S1 and reads stale DRAM, or waits behind a
       non-urgent S0 for ever.
     - data corruption or hang
     - A read that is not forwarded waits for the newest slot of its block,
       and every slot of the block becomes urgent. A newer slot also waits
       for the older slot's last WR, which the hazard model showed was needed
       too.
     - ``test_order::same_address``, ``test_order::random_few_blocks``,
       ``dv/unit/admit`` R2 and chain-order tests, ``model/hazard.m``
   * - R3. A scrub write-back of a corrected block lands after a host write
       to that block and overwrites it.
     - data corruption
     - Scrub skips a block that has a write slot, and a write-back is
       dropped when a host write to the block is admitted after the scrub
       read.
     - ``test_scrub::scrub_pending_write`` (a single-bit error under a
       pending host write and under a write that races the write-back, then
       a read of every block), ``dv/unit/admit`` scrub tests
   * - R4. High water marks of 48 with a steady read stream fill the 64
       shared slots without starting a drain, and the write class stalls for
       good.
     - hang
     - A write waiting for a free slot starts a drain on the sub-channel
       that holds the most slots.
     - ``test_review::review_r4_write_pool``, ``test_order::drain_pressure``,
       ``dv/unit/admit`` R4 test
   * - R5. A read packet whose count says 2 and whose length says 1,000
       bytes swallows the packets behind it.
     - hang
     - The length frames a packet and the count is checked against it. A
       head that cannot be framed makes the decoder skip to the next flit
       whose head offset marks a head.
     - ``test_format::count_and_length``, ``test_format::unframeable``,
       ``dv/unit/pktdec`` fault tests
   * - R6. After a retirement and a timing-set commit, a datapath reset
       returns the active registers to their reset values.
     - spec contradiction, timing violation
     - The register domain keeps a committed copy, which the memory domain
       loads after every datapath reset before the initialization table.
     - ``test_reconfig::mem_reset_after_commits``,
       ``test_reconfig::link_reset_after_commits``,
       ``test_reconfig::commit_datapath_reset`` (a reset inside a commit),
       ``test_reconfig::commit_link_reset`` (a ``COMMIT`` write during a
       link reset and one before traffic),
       ``test_reconfig::commit_every_group`` (the capacity applies only
       after the reset), ``test_reconfig::commit_timeout_rate`` (a reset
       after a timed-out commit applies all of it),
       ``test_review::review_link_reset_keeps_settings``,
       ``test_review::review_mem_reset_keeps_settings``, ``dv/unit/cfg``
   * - R7. Under open page a stream of row hits keeps a bank open, and a
       refresh at its limit that only blocks activates never issues.
     - timing violation
     - A refresh at its limit blocks activates and column commands to its
       rank, precharges and issues.
     - ``test_maint::row_hits_limit_all_bank`` and
       ``test_maint::row_hits_limit_same_bank`` (the busy rank's debt must
       reach the limit and no refresh may come late),
       ``test_top_sched::refresh_row_hits``, ``dv/unit/sched``
       refresh-at-limit test
   * - R8. Same-bank refresh in 1x mode is illegal, and one REFsb per
       tREFI/2 leaves banks unrefreshed.
     - timing violation
     - Same-bank refresh only in 2x mode, four REFsb per rank per tREFI/2,
       debt kept per bank index.
     - ``test_maint::same_bank_load`` and ``test_maint::same_bank_idle``
       (debt and longest gap of every bank index, under load and idle),
       ``test_maint::no_same_bank_1x`` (no REFsb at the 1x rate),
       ``dv/unit/refresh`` same-bank test, ``dv/unit/timing`` 2x stream
   * - R9. The upstream budget left out packet heads and padding, so a
       read costs 1.46 flits against 1.49.
     - target miss
     - Packets are padded to 8 bytes and may start in the middle of a flit.
     - ``test_perf::bandwidth_read`` reports the upstream link occupancy
   * - R10. A malformed packet reuses a request ID that is in flight, and
       the decoder's error response is a second response to that ID.
     - duplicate response
     - Decoder error responses pass the request-ID check at admission.
     - ``test_format::reused_id``, ``dv/unit/admit`` R10 test
   * - R11. A register reset during a commit lets the memory domain apply
       a mix of old and reset values.
     - wrong settings
     - The memory domain captures the image into its own registers and lets
       it settle. A register reset seen meanwhile aborts it, and the result
       is reported once the register domain is back.
     - ``test_reconfig::commit_register_reset`` (under load, with two groups
       in one commit), ``test_reconfig::commit_register_reset_late`` (a reset
       after the image has settled must leave the commit applied),
       ``test_reconfig::commit_timeout_register_reset`` (a reset in the wait
       of a commit that then times out),
       ``test_review::review_commit_register_reset``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 12 30 28

   * - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - S1. Scrub reads a burst with one correctable and one uncorrectable
       beat. The write-back re-encodes the bad beat, which then reads back
       clean with wrong data.
     - silent data corruption
     - A scrub read with an uncorrectable beat is never written back, so the
       block keeps its old check bits and still reads as poisoned.
     - ``test_scrub::scrub_uncorrectable`` (no WR to any of six such blocks,
       three of them also with a corrected beat, and host reads of them are
       poisoned), ``test_ecc_random::ecc_random_scrub``, ``dv/unit/rdret``
       scrub tests
   * - S2. Writes that wait for older reads of their block fill the slots
       during a refresh, a drain starts, and no read may issue during the
       drain, so neither side moves.
     - hang
     - During a drain the scheduler lets reads issue when no write can.
     - ``test_review::review_drain_read_write_pairs``, ``dv/unit/sched``
       drain test, ``dv/unit/admit`` drain test, ``model/hazard.m``
   * - S3. After a datapath reset the committed settings go to DRAM that is
       not initialized, and the table then undoes them.
     - refresh shortfall
     - The controller's registers are loaded first and nothing is sent to
       the DRAM until the table runs. After the table a setup step writes
       the committed refresh mode to every rank and puts the retired ranks
       into self-refresh, and traffic starts only then.
     - ``test_reconfig::mem_reset_after_commits``,
       ``test_reconfig::link_reset_after_commits`` (refresh mode and
       self-refresh of a retired rank before the link comes up),
       ``test_review::review_link_reset_keeps_settings``,
       ``test_review::review_mem_reset_keeps_settings``
   * - S4. After a block reset the host resumes go-back-N from number 200
       while the block expects 0, and 56 flits are dropped as duplicates.
     - lost requests
     - Bring-up handshake with INIT and INIT_ACK idle flits, and an epoch
       bit found by the link model. Both ends clear sequence numbers, replay
       buffers, credits and partial packets, and the host treats every
       outstanding request as lost.
     - ``test_review::review_restart_unacked``, ``test_reset::*``,
       ``dv/unit/link`` reset tests, ``model/link.m``
   * - S5. A partly filled flit cannot be parsed, and a packer that leaves no
       gap holds the last response back.
     - hang
     - A head word of all zeros marks the rest of a flit as fill, in both
       directions.
     - ``test_review::review_partial_flit``, ``dv/unit/pktdec``,
       ``dv/unit/rdret``
   * - S6. An expired request to another row cannot get past a stream of
       row hits in its own bank.
     - starvation
     - Stage one takes an expired request or an urgent slot ahead of row
       hits and holds further hits to its bank until it has issued.
     - ``test_review::review_timeout_behind_row_hits``, ``dv/unit/sched``
       expired-request test

Scheduler pipeline review
-------------------------

For the 550 MHz memory clock the scheduler's stage two was split into
candidate, pick and issue stages, with the read or write mode registered a
cycle ahead. We worked the cases below through that RTL cycle by cycle. A
pick made in cycle *n* is in the issue stage in *n* + 1 and on ``cmd_o`` in
*n* + 2, and the timing set is the reset one (DDR5-4400) unless a case says
otherwise. P1 to P6 found a fault, and P1 to P6 are fixed. P7 to P14 held, and they are
kept because a later change to the pipeline could break them.

The burst chain, the turnaround filter, the look-ahead permissions of
``lmb_timing`` and the mode copy per bank that fix P2 to P6 were reviewed
the same way before they were built, from the architecture and the RTL, and
then against the RTL as it was written. P15 to P20 found a fault in the
architecture, and P21 to P30 held.

.. list-table::
   :header-rows: 1
   :widths: 30 12 30 28

   * - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - P1. An unloaded scrub read under the closed page policy now takes 18
       memory cycles from its take to its RD instead of 16. Its ACT passes
       one more stage, and its RD is picked on the T_RCD permission of the
       cycle before, so it issues a cycle after T_RCD allows. Admission still
       takes the next address ``SCRUB_RATE`` - 16 cycles after the previous
       scrub RD, so unloaded scrub RDs are ``SCRUB_RATE`` + 2 cycles apart
       (202 at a rate of 200). The interface specification (Scrub walk and
       rate) says exactly ``SCRUB_RATE``. A scrub read whose row is open
       waits for ``scrub_hold_i`` and issues at ``SCRUB_RATE`` + 1, because
       the pick stage already applies the hold that is meant for the cycle
       before ``cmd_o``.
     - spec deviation, failing test
     - Fixed. Admission takes the next address ``SCRUB_RATE`` - 18 cycles
       after the previous scrub RD, in ``lmb_admit_scrub``, the interface
       specification, the admission document and its unit test. Admission
       forms ``scrub_hold_o`` for a pick two cycles ahead of ``cmd_i``
       (counter plus three), and the issue stage checks its own copy of it,
       registered a cycle later.
     - ``test_scrub::scrub_walk`` (median and shortest gap equal to the rate
       at 200), ``test_scrub::scrub_open_walk`` (a row hit exactly at the
       rate under the open page policy), ``dv/unit/admit`` scrub pace test
   * - P2. A 256-byte read to one bank issues its four RD 16 tCK apart. The
       DRAM allows 11 tCK (T_CCD_L), which the command slots round to 12, and
       the two-cycle stage two reached 12. Separate row-hit requests to one
       bank are now 20 tCK apart (16 before), because stage one registers its
       winner from the state before the previous request was removed. A
       single-bank stream therefore fills 47% of the data bus with 256-byte
       reads and 40% with 64-byte reads, against 62% and 50% before and 67%
       that the DRAM allows. The default address map puts consecutive
       256-byte blocks on different sub-channels, ranks and banks (address
       bits 8 to 14), so random and sequential traffic and the bandwidth
       targets do not see this. The loss falls on traffic that comes back to
       one bank at a 32 KB stride and on the latency of multi-burst reads
       (P3).
     - performance
     - Fixed. A column pick that is not its entry's last burst stays in the
       issue stage as a burst chain, which keeps a copy of the entry's issued
       halves and issues the next burst in the first slot that
       ``timing_ok_i`` permits, 12 tCK after the one before for reads and
       44 tCK (T_CCD_L_WR) for writes at the reset timing. The chain goes
       first when permitted, picks of other banks use the column slot while
       it waits, and it ends at a hold, the yield, the scrub hold, a slot that
       loses its ready level or a change of the class served (scheduler
       document, Burst chain). Separate row hits to one bank stay 20 tCK
       apart, because stage one of the queue registers the next winner only
       after the entry is removed.
     - sched unit ``test_burst_chain`` (every burst of a request in the first
       slot the timing model permits, with both timing sources) and
       ``test_chain_class_change`` (a read to the bank of a waiting write
       chain issues within 60 cycles), assertions of ``lmb_sched_check`` and
       of the queues
   * - P3. ``test_perf`` latency uses 64-byte reads only. The specification
       subtracts T_RCD + CL + 8 tCK as DRAM time, and the read return path
       sends a response only once all its sectors are in, so the three burst
       gaps of a 256-byte read count as time in the buffer. Adding them to
       the 64-byte figure of the reviewed sources puts an unloaded 256-byte
       read over the target of 48 link cycles. This is an estimate, not a
       measurement.
     - target at risk, not measured
     - Fixed. The interface specification (Latency) counts the
       slot-rounded T_CCD_L gaps between the bursts of a read as DRAM time, and
       the burst chain of P2 issues them at that spacing. In the ``make
       test`` of the ``.ci/run`` of commit 88b7d2f ``test_perf`` latency
       measured 40.7 link cycles
       for 256-byte reads.
     - ``test_perf`` latency (12 trials each of 32, 64, 128 and 256 bytes)
   * - P4. A WR of rank 0 is in slot 0 of cycle *n*, and a RD of rank 1 is
       the only column candidate. T_WTR_RANK (10 tCK) allows the RD in slot 1
       of *n* + 2 and the issue stage would grant it, but the pick stage keeps
       every column of the other direction out behind a column on ``cmd_o``.
       The RD is picked in *n* + 1 and issues in slot 0 of *n* + 3, 12 tCK
       after the WR. The scheduler document says the pick stage keeps out
       only columns and ACTs to the bank group of the one on ``cmd_o``, while
       the RTL also compares T_CCD_S, T_RTR_RANK, T_WTW_RANK and T_RRD_S.
     - performance (2 tCK at such a turnaround), document mismatch
     - Fixed. Behind a column on ``cmd_o`` the pick stage compares
       T_WTR_RANK, T_WTR_S and T_WTR_L (behind a WR) and T_RTW (behind a RD)
       with the gap to the later slot of the cycle after next, as it does
       T_CCD_S, T_CCD_L, T_RTR_RANK and T_WTW_RANK, and the scheduler
       document lists every limit it compares.
     - sched unit ``test_turnaround_other_rank`` (the first RD after a drain
       10 tCK after the last WR, in the first slot the timing model permits)
   * - P5. The last WR of a drain to rank 0 is in slot 0 of cycle *n*, and
       only reads of rank 0 wait. T_WTR_S (48 tCK) allows the first RD in
       slot 0 of *n* + 12. The pick stage sees that permission in *n* + 11,
       so the RD issues in *n* + 13, 52 tCK after the WR. Every command that
       waits for a limit loses a memory cycle in the same way, for example
       each RD after its own ACT (40 tCK for a T_RCD of 36), every read and
       write turnaround, and the first command after PDX or a refresh. The
       scheduler document says this costs no throughput, and the interface
       specification (Power-down) gives about four memory cycles beyond T_XP
       for a read to a rank in power-down, which is now about five.
     - document and specification text
     - Fixed. ``lmb_timing`` forms a second set of flags one cycle further
       ahead (``ok_ahead_o``), which the pick stage reads, and the issue
       stage keeps the exact check on ``ok_o``. A RD now issues in the first
       slot that T_RCD or T_WTR allows.
     - sched unit ``test_limit_bound_first_slot`` with both timing
       sources, ``dv/unit/timing`` look-ahead tests
   * - P6. The pick stage reads the per-entry mode copy ``cand_write_q`` with
       a bank number. The value is right only because every copy is equal
       and both the queue depth and the number of banks of a sub-channel are
       64. The register table of the scheduler document lists
       ``cand_bank_q``, while the RTL keeps ``read_bank_q`` and
       ``write_bank_q`` for every entry of both classes.
     - latent, document
     - Fixed. The pick stage reads a mode copy registered per bank
       (``bank_write_q``), the write slot vectors are indexed by entry under an
       elaboration check that the queue depth equals the number of write
       slots, and ``a_mode_copies_equal`` checks that every copy agrees. The
       register table of the scheduler document lists the registers as built.
     - elaboration of ``lmb_sched_sc``, ``a_mode_copies_equal`` in every sched
       unit and top-level test
   * - P7. A pick to rank 0 is made in cycle *n* while ``lmb_refresh`` offers
       a REFab for rank 0 from *n* on. The yield is set in *n* + 1, the issue
       stage refuses the pick on ``yield_q``, and the grant comes in *n* + 1,
       or in *n* + 2 when the rank has a command on ``cmd_o`` in *n* + 1. A
       rank or bank-index hold that rises between the candidate and the issue
       stage is refused the same way, and the entry is a candidate again two
       cycles later.
     - none, holds
     - None needed.
     - ``a_grant_rank_clear``, ``a_no_column_to_held_bank``,
       ``c_column_dropped``, sched unit refresh tests
   * - P8. WR data deadline. The new stage sits in front of the command
       register, and ``cmd_o`` is still that register, so ``lmb_wdata``
       reads the SRAM from the same register as before and the first sector
       leaves 3 cycles after the WR against a deadline of 5. The issue stage
       checks ``slot_ready_i`` in the cycle before ``cmd_o``, as the old pick
       stage did, so the compare-stage hold of admission still closes the
       merge race.
     - none, holds
     - None needed.
     - deadline assertions of ``lmb_wdata`` in every top-level test
   * - P9. The last burst of an entry is picked in cycle *n*. Its bank is
       left out of the candidate stage in *n* + 1 (pick in the issue stage)
       and *n* + 2 (command on ``cmd_o``), and the queue has removed the entry
       before the candidate stage of *n* + 3, so it is never picked again. No
       command of its bank can land between the candidate and the issue
       stage, so the issue stage reads the same entry and bank state as the
       candidate stage.
     - none, holds
     - None needed.
     - queue assertions on every decision and on the bank state of every
       entry
   * - P10. A timing-set swap opens between pick and issue. The issue stage
       reads ``timing_ok_i`` in the same cycle before ``cmd_o`` as the old
       pick stage, so the larger of the old and new limits reaches every
       command. The spacing filter of the pick stage uses the new set only,
       a cycle late, so inside the window it can pass a pick that the issue
       stage then refuses. That costs a column slot and breaks no limit.
     - none, holds
     - None needed.
     - ``test_reconfig::swap_read_load``, timing assertion of
       ``lmb_sched_check``
   * - P11. A drain starts or ends between stages. A pick keeps its class
       through the issue stage, a column of the other class is kept out
       behind a column on ``cmd_o``, and the bank exclusions compare banks
       across both classes.
     - none, holds
     - None needed.
     - sched unit drain and random mix tests
   * - P12. Two command slots. No column is picked while one waits in the
       issue stage, the column and row picks come from different banks
       because stage one leaves one winner per bank and class, and an idle
       precharge skips the bank of the column issued beside it.
     - none, holds
     - None needed.
     - one-column and one-command-per-bank assertions of
       ``lmb_sched_check``
   * - P13. Read after write to one address. The read becomes ready when the
       slot's last WR is reported on ``s2q_o``, which is the cycle the WR is
       on ``cmd_o``, so its RD comes at least five cycles after that WR.
     - none, holds
     - None needed.
     - ``test_order::same_address``, sched unit scoreboard
   * - P14. Budgets. An unloaded 64-byte read to a closed bank gets its ACT
       one cycle later through the issue stage and its RD one cycle past
       T_RCD, 8 tCK or 2.1 link cycles in all. In the ``make test`` of the
       ``.ci/run`` of commit 88b7d2f ``test_perf`` latency measured 40.1 link
       cycles for 64-byte reads against a target of 48. The WR data lead is
       unchanged, and
       the timing-set commit figure (224 cycles, counted to the first command
       that only the new set allows) grows by one or two cycles against
       1,000.
     - none, holds
     - None needed.
     - ``test_perf`` latency, ``test_reconfig::commit_latency``
   * - P15. The architecture keeps a chained pick in the issue stage, and the
       pick stage takes no column while a pick waits there. Held that way, a chain
       owns the column slot for its whole length. At the reset set a 256-byte
       write slot chains at T_CCD_L_WR (44 tCK, 11 cycles), so its four WR
       hold the slot for 34 cycles, and a drain of 256-byte slots in eight
       bank groups moves four WR per 35 cycles instead of one per two cycles,
       less than a quarter of the bus. Reads lose as well. Two 256-byte
       row-hit reads A and B in bank groups 0 and 1, picked in cycle *p*,
       issue today at *p* + 2, 4, ..., 16 (every other cycle, full bus). Held
       chains give A at *p* + 2, 5, 8, 11 and B at 13, 16, 19, 22, so 16 data
       cycles take 22.
     - performance
     - Fixed as proposed. The chain is kept in a register of its own
       beside the pick, goes first when permitted, and the pick stage keeps
       picking columns of other banks while it waits.
     - sched unit ``test_burst_chain``. A suite test of 256-byte writes
       over eight bank groups with a floor on the figure is not written yet
       (known issue).
   * - P16. A chain keeps its bank out of the candidate stage for both
       classes, and nothing ends it when the class being served changes.
       Open page, no refresh due. A 256-byte write W to bank X (rank 0, bank
       group 0) issues its first WR in cycle *c*, because no read is queued.
       Row hits to rank 1 then arrive and issue a RD every other cycle from a
       few cycles later (T_WTR_RANK allows them), and with them R0, a row hit
       to bank X with timeout 1. W's second WR needs T_RTW (14 tCK) after the
       latest RD, which never passes while RDs are 8 tCK apart, so the chain
       waits, and every entry of bank X stays out of the candidate stage, R0
       included, overdue or not. In a sched unit run of this case with 400
       such reads, R0 issued 835 cycles after it was queued, behind the whole
       stream, against 12 cycles before the change. Only a hold or yield of
       rank 0, or a new write to W's block, ends such a wait, and at
       ``POSTPONE`` 4 the first hold comes about four refresh intervals (8,600
       cycles) after traffic starts. With the reads in rank 0 instead, the
       chain does not wait but delays them: T_CCD_L_WR (44 tCK) is shorter
       than T_WTR_S (48 tCK), so each chained WR goes first and holds the
       rank's reads for another 48 tCK. In that run the stream started 32
       cycles later than before the change. A read chain at the start of a
       drain holds the write slots of its bank in the same way. A chain that
       waits this long also stops every idle precharge while its bank is the
       lowest-numbered idle candidate, because the issue stage refuses that
       bank and the bank table offers no other.
     - starvation, performance
     - Fixed as proposed. The chain ends when the class served is not its
       own, and ``idle_allowed`` leaves its bank out.
     - sched unit ``test_chain_class_change`` (a read to the bank of a
       waiting write chain issues within 60 cycles)
   * - P17. Separate row hits to one bank cannot follow at 12 tCK. The last
       burst of entry A is decided in cycle *t* and is on ``cmd_o`` in
       *t* + 1, where the queue removes A. Stage one registers the next
       winner B from the state of *t* + 2, the candidate stage takes it in
       *t* + 3, the pick stage in *t* + 4, and B's first burst is on ``cmd_o``
       in *t* + 6, 20 tCK after A's last. A single-bank stream of 256-byte
       reads therefore takes 3 x 12 + 20 = 56 tCK per request, 57% of the
       data bus, against 67% that the slot-rounded T_CCD_L allows. 128-byte
       reads reach 50% and 64-byte reads stay at 40%. A unit test that
       asserts 12 tCK between every pair of RD fails between requests. For
       writes the spacing is T_CCD_L_WR (44 tCK), not 12.
     - performance
     - Accepted. Separate requests to one bank stay 20 tCK apart. Closing
       the gap needs a second winner per bank in stage one of the queue.
     - ``test_perf`` single_bank_stream reports the figure and fails its
       floor of 95% of the DRAM limit, a listed known issue (strict expected
       failure). The sched unit ``test_burst_chain`` reports 58.7%, its
       occupancy over eight requests from the first RD to the end of the
       last burst, which leaves out the last gap of 20 tCK
   * - P18. Latency budget with chaining. A 256-byte read to a closed bank
       takes 3 x 12 = 36 tCK (9.4 link cycles) more than a 64-byte read.
       Added to the 64-byte figure of the reviewed sources, less the cycle
       that the look-ahead permissions save after the ACT, that is over 48
       under the present definition of DRAM time (T_RCD + CL + 8 tCK). It
       meets the target only with DRAM time that includes the gaps between
       bursts, as P3 plans, which gives about the 64-byte figure for every
       size. The
       same definition subtracts 8 tCK for the burst of a 32-byte read, whose
       BC8 burst is 8 beats (4 tCK), so the 32-byte figure would come out
       about one link cycle better than the buffer is. If the gaps were taken
       as measured on ``cmd_o`` instead of from the limits, any cycle that the
       scheduler loses between bursts would drop out of the figure. These are
       estimates.
     - target at risk, specification
     - Fixed as proposed. The interface specification (Latency) defines
       DRAM time from the programmed limits, slot-rounded, with the last
       burst at 8 or 4 tCK.
     - ``test_perf`` latency with 32, 64, 128 and 256-byte trials, each
       judged against 48
   * - P19. Texts that rest on the cycle that P5 removes. With ``ok_ahead_o``
       an unloaded scrub read under the closed policy takes 17 memory cycles
       from its take to its RD, not 18. Admission still takes the next address
       ``SCRUB_RATE`` - 18 cycles after the previous scrub RD, so the RD is
       ready one cycle early and ``scrub_hold_o`` holds it one cycle. The
       spacing stays exactly ``SCRUB_RATE``, but the sentence of the interface
       specification (Scrub walk and rate) that the 18 cycles are the take-to-
       RD time, and the admission document, are then wrong. The scheduler
       document's example (RD on ``cmd_o`` in cycle 20 after an ACT in cycle
       10, now 19), its limitation that a limit-bound command issues one cycle
       late, and the wake-up delay of the interface specification (Power-down)
       change too, as do the figures of P1 and P14.
     - document
     - Fixed in the documents. Admission keeps ``SCRUB_RATE`` - 18, and
       the interface specification (Scrub walk and rate) and the admission
       document say that the hold takes up the one cycle left.
     - ``test_scrub::scrub_walk`` (median and shortest gap equal to the
       rate)
   * - P20. No check compares ``ok_ahead_o`` with a reference. The issue stage
       and every assertion read ``ok_o``, so a wrong look-ahead bit never
       breaks a limit and no test fails. A look-ahead one cycle early is worse
       than none: a RD whose T_RCD is met in cycle *n* + 3 is picked in
       *n* on a permission for *n* + 2, refused by the issue stage, left out
       of the candidate stage while it waited there, picked again in *n* + 3
       and issued in *n* + 5, two cycles late. A look-ahead one cycle late
       keeps the cycle of P5. Only the latency and bandwidth figures would
       move.
     - verification gap
     - Fixed as proposed. ``dv/unit/timing`` compares every bit of
       ``ok_ahead_o`` with the next ``ok_o`` and with its reference model,
       and ``lmb_timing`` asserts the relation.
     - ``dv/unit/timing`` look-ahead tests, sched unit
       ``test_limit_bound_first_slot`` with ``lmb_timing``
   * - P21. Maintenance in the middle of a chain. A REFab at its limit is
       offered for the chain's rank in cycle *n*. The yield is set in *n* + 1,
       the chain's burst is refused and the chain ends in that cycle, and the
       entry keeps the halves the queue has seen. The PREab and REFab need the
       yield, so they are granted from *n* + 1 (or *n* + 2 behind a command on
       ``cmd_o``), when no chain of the rank is left. A rank hold or a hold of
       the chain's bank index ends the chain the same way, and PREsb and REFsb
       need the yield as well. Nothing else can close the chain's bank: the
       candidate and pick stages leave it out, and the idle precharge skips
       it. A chain that kept waiting instead would be closed by the PREab and
       never be permitted again, with its bank left out of the candidate
       stage for good.
     - none, holds
     - None needed.
     - ``a_chain_queued``, ``a_bank_state``, ``a_holds_respected``. The sched
       refresh tests use 64-byte reads, so the suite does not exercise a chain
       under a refresh. Both row-hit refresh tests run once with 256-byte
       reads passed, with REFab and REFsb at the same cycles (within two) as
       before the change and more reads done (121 against 98 in 4,000
       cycles), and should join the suite.
   * - P22. One column per cycle. A pick for another bank is made in cycle
       *n* while a chain waits. If the chain's burst is permitted in *n* + 2,
       the issue stage issues the chain and drops the pick, whose entry is a
       candidate again from *n* + 2, and a pick can never be for the chain's
       bank. In the two-read example of P15, A's chain takes cycles
       *p* + 6, 10 and 14 and B's bursts take the cycles between, so the bus
       stays full and each chain is bounded by three bursts. The runs under
       P15 measured this.
     - none, holds
     - None needed.
     - ``a_one_column``, ``a_bypass_rules``, ``a_chain_apart``
   * - P23. Queue reports. Every chained burst is a decision on ``s2q_o``
       with its entry, ``last`` and auto-precharge, so the queue advances its
       done bits one burst at a time and removes the entry at the last burst
       (P9). The chain keeps its own copy of the done bits, because the
       queue takes a burst a cycle after ``cmd_o``, and the copy and the queue
       take the same lowest half. At the end of a chain in cycle *t* the
       bank is on ``cmd_o`` in *t* + 1, the entry is gone in *t* + 2 and the
       stale winner of *t* + 2 is the removed entry, so no burst is repeated.
       A chain that stops early leaves its entry queued and started, with
       every burst it issued already taken or on ``s2q_o``, and the entry is
       a candidate again from the next cycle.
     - none, holds
     - None needed.
     - queue assertions (``a_issue_valid``, ``a_pop_complete``),
       ``a_chain_not_done``, sched unit scoreboard
   * - P24. WR data and sector masks. ``cmd_o`` is still the command
       register, so ``lmb_wdata`` reads the first sector 3 cycles after the WR
       against a deadline of 5. Chained WR of one slot are T_CCD_L_WR apart
       (11 cycles at reset, never under 2 because of the 8-tCK floor). A slot
       with sectors 0 to 2 and 4 to 7 issues BL16, BC8 with sector 2, BL16,
       BL16, and the chain's copy of the mask cannot go stale, because
       admission closes a slot to merges at its first WR.
     - none, holds
     - None needed.
     - deadline and spacing assertions of ``lmb_wdata`` in every top-level
       test, sched unit scoreboard
   * - P25. Read after write and scrub. The last chained WR of a slot carries
       ``last``, so a read that waits for the slot becomes ready in the cycle
       it is on ``cmd_o``, as in P13. A scrub read is one BL16 burst and never
       chains, so the scrub hold of the pick and issue stages is unchanged.
     - none, holds
     - None needed.
     - ``test_order::same_address``, ``test_scrub::scrub_walk``
   * - P26. Page policy. Only the last burst of a chain can carry
       auto-precharge, from the chain's own done bits and the entry's
       more-hits bit. The bursts before it leave the row open, the idle
       precharge skips the chain's bank and the row pick never reaches it, so
       the bank closes after the last burst only.
     - none, holds
     - None needed.
     - ``a_bank_state``, sched unit random mix tests under every policy
   * - P27. A timing-set swap opens or closes in the middle of a chain. The
       chain's bursts are checked on ``ok_o`` in the issue stage, so the larger
       limits reach every burst from the fourth cycle after the window opens.
       ``ok_ahead_o`` reads the same bound registers as ``ok_o`` but stands
       for an issue one cycle later, so at an edge its limits are a cycle
       older than those of the ``ok_o`` that will rule on the pick. When a
       limit grows it could permit a pick that the issue stage then refuses,
       which costs a dropped pick and breaks no limit. The timing unit also
       lets ``ok_ahead_o`` permit nothing in the cycle after a bound change,
       which costs one cycle of picks at each change.
     - none, holds
     - None needed.
     - ``test_reconfig::swap_read_load``, ``a_timing_respected``, the
       ``ok_ahead_o`` comparison of P20 in ``swap_window``
   * - P28. ``ok_ahead_o`` beside the commands it does not count. During cycle
       *n* it counts ``cmd_o`` up to *n* - 1. A column or ACT on ``cmd_o`` in
       *n* is covered by the limit filter, and the picks waiting in the issue
       stage (on ``cmd_o`` in *n* + 1) by the bypass rules. A REFab, PDE or
       other granted rank command is decided only while its rank yields,
       which the pick stage obeys, and in *n* + 1 it is on ``cmd_o``, which
       the pick stage also obeys. PDX and SRX need no yield, but their rank
       has no permission until they are counted. After a PDX in slot 0 of
       *n* + 1 the first command may go in slot 1 of *n* + 5 (18 tCK, T_XP 17),
       and ``ok_ahead_o`` of *n* + 3 permits it. After a REFab there the first
       ACT may go in slot 1 of *n* + 163 (650 tCK, T_RFC1), permitted by
       ``ok_ahead_o`` of *n* + 161.
     - none, holds
     - None needed.
     - ``a_timing_respected``, ``a_bypass_rules``, the timing unit's own
       issue assertions
   * - P29. Turnaround filter. Behind a WR in slot 0 of cycle *n* the later
       slot of *n* + 2 is 10 tCK away: a RD of the other rank passes
       (T_WTR_RANK 10) and issues in slot 1 of *n* + 2, a RD of the same rank
       is kept out (T_WTR_S 48, T_WTR_L 64), and behind a RD a WR is kept out
       (T_RTW 14 applies to both ranks). Behind a WR in slot 1 the gap is 8
       and the RD goes in slot 0 of *n* + 3, again 10 tCK. The read mode
       reaches the pick stage four cycles after the WR that brings the queue
       to its low mark is on ``cmd_o``, so the RD at T_WTR_RANK follows a WR
       that was picked before the drain ended. Behind the last WR of the
       queue itself the first RD comes 20 tCK later.
     - none, holds
     - None needed.
     - the drain-end unit test of P4 (a run gave the first RD 10 tCK after
       the last WR)
   * - P30. Mode copy per bank. The pick stage reads a copy per bank,
       registered from the mode stage in the same cycles as the per-entry
       copy, so both agree in every cycle, and the write slot vectors are
       indexed by entry under an elaboration check that the queue depth is
       the number of slots.
     - none, holds
     - None needed.
     - elaboration check, ``a_mode_copies_equal`` in every sched unit test

Beat queue review
-----------------

The beat queue of ``lmb_phyif`` was rebuilt so that WRs at every CWL of
``LAT`` fit (PHY interface document, Beat queue). Arriving sectors are
registered, the three oldest wait in head registers, of which the first two
are the window, and the rest in a 32-row backlog in ``lmb_ram_1r1w``. We
worked the cases below through ``lmb_phyif_beats``, ``lmb_ram_1r1w`` and
``lmb_wdata_stage`` cycle by cycle, and ran the worked cases on
``lmb_phyif_beats`` alone in a bench outside the repository that checks every
placed beat against the CWL placement of the interface specification. Cycles
are memory cycles counted from the WR on ``cmd_i`` (cycle 0). Its first
sector is on ``wr_valid_i`` in cycle 3, in the input register in cycle 4 and
in a head register in cycle 5 at the earliest. A beat is placed in the cycle
in which it reaches the front of the timeline and is on the PHY ports one
cycle later.

No case failed within the range of ``LAT``. B1 to B8 are risks,
verification gaps and document errors, each with the fix we proposed and
the test that shows it. B1, B2, B4, B6 and B7 are fixed as proposed and B5 in
part, while B3 and B8 are open and listed. B9 to B13 held, and they are kept
because a later change to the queue could break them. On this version the
phyif unit test passed with seeds 1 to 3, and Verilator lint of ``lmb_phyif``
and ``lmb_top`` was clean. The top-level tests, ``make synth`` and
``make pnr`` were not run for this review. With the fixes, the phyif and
wdata unit tests, ``make lint``, ``make elab``, the planted faults of the
wdata and phyif rows, ``test_phy_delay``, ``test_data`` and
``test_reconfig::commit_every_group`` passed.

.. list-table::
   :header-rows: 1
   :widths: 30 12 30 28

   * - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - B1. The sector lead is fixed in three places that nothing ties
       together. The queue size takes ``WR_DATA_EARLIEST`` (3) from
       ``lmb_pkg``, ``lmb_wdata_stage`` sends at its own ``FIRST_SEND`` (3),
       and ``a_wr_data_fixed`` of ``lmb_wdata`` checks the same three cycles
       as ``WR_DATA_LEAD`` - 2. With ``FIRST_SEND`` at 2 a sector at CWL 120
       in tCK phase 2 waits 29 cycles. The beats would still be right,
       because the input register, the head and the 32 rows hold 36 (the
       bench placed every beat right with 31 waiting at CWL 134), but
       ``a_queue_no_overflow`` would stop the runs that fill the queue at CWL
       120, and the phyif
       unit test, which sends at its own three cycles, would not see the
       change. The latest lead is coupled to the smallest CWL in the same
       way. A sector joins the head two cycles after it is on
       ``wr_valid_i``, and the earliest first beat is in cycle 7 (CWL 28, tCK
       phase 0). A BC8 whose sector comes at the deadline of
       ``WR_DATA_LEAD`` (cycle 5) is in the head in cycle 7, the cycle of its
       first beat, which held in the bench with no cycle to spare. A lead of
       6 would fail ``a_data_in_time`` there. No unit test sends a first
       sector in cycle 5, since the random test delays a whole WR by one
       cycle (4 and 5) and draws one CWL per seed (87, 111 and 83 for seeds 1
       to 3).
     - risk
     - Fixed as proposed. ``lmb_wdata_stage`` takes ``FIRST_SEND`` from
       ``WR_DATA_EARLIEST``, and ``a_wr_data_fixed`` is written with it, both
       at the same value as before. ``lmb_pkg`` gains ``CWL_MIN`` (28), and
       ``lmb_phyif_beats`` checks at elaboration that ``WR_DATA_LEAD`` + 2 is
       at most 2 ``CWL_MIN`` / 8 rounded down (7). A lead of 6 stops the
       build. The phyif unit test still sends at the three cycles of the
       WR data document.
     - phyif unit ``sectors_at_deadline``, CWL 28 with BC8 and BL16 WRs in
       both tCK phases whose sectors come as late as ``WR_DATA_LEAD``
       allows, checked to include a sector in cycle 5 for each burst length
       and phase, every beat checked. With one cycle added to the input
       register it fails on ``a_data_in_time`` while the other phyif tests
       pass. The elaboration check in every build.
   * - B2. The backlog path has no cycle to spare at any CWL. At the fastest
       WR rate a backlog read starts only when a sector is used up, and its
       data joins the head in the cycle in which its first beat is placed.
       Take BL16 WRs in tCK phase 2 every 8 tCK at CWL 28, with cycle 0 at
       the second WR. Its second sector is on ``wr_valid_i`` in cycle 4, goes
       to the backlog in cycle 5 because the head holds the three sectors
       ahead of it, is read in cycle 6 when the oldest of them is used up, is
       on the read port in 7 and in ``head_q[1]`` in 8, the cycle of its
       first beat. From then on every sector takes this path with the
       backlog holding one. At CWL 120 the
       first backlog sector (the second of the WR in cycle 2) is written in
       cycle 7, read in 31, joins the head in 33 and is placed in 33. This
       holds by the three-sector argument of the PHY interface document,
       not by the lead. A second read cycle, for example a register on the
       RAM output or on ``sector_done`` for timing, would fail
       ``a_data_in_time`` at every CWL at this rate. The document gives only
       the direct path, on which the first beat at CWL 28 comes two cycles
       after the sector can be in the window.
     - risk, document
     - Fixed as proposed. The PHY interface document (Beat queue) says that
       a sector from the backlog joins the head in the cycle it is needed,
       that this rests on one cycle of RAM read latency, and that a longer
       read needs a fourth head register. A comment at ``u_backlog`` says
       the same.
     - phyif unit ``fastest_writes_every_cwl`` and ``a_data_in_time``. With
       a register added on the RAM output, ``a_head_full_first`` stops the
       first phyif test with WRs, ``traffic_encoding_and_beats``.
   * - B3. The timing of the macro pins is not measured. ``arrival_q``
       drives ``wdata_in`` of the six macros with no logic between, and
       ``row_wr_q`` and ``row_rd_q`` drive the addresses the same way. The
       macro asks for 50 ps of hold at every pin, more than the clock to
       output of a flop at the fast corner (35 to 45 ps at light load), so
       each of the 328 data and 10 address bits per sub-channel needs hold
       delay. The 62 endpoints that fail hold at BC in the ``lmb_link``
       layout, worst by 39.0 ps, are of this kind (a register into the
       write data pin of a register file macro). For setup, ``we_i`` and ``re_i`` come from
       ``sector_done`` through the beat count of ``wr_now``, the head count
       and the write select, against 50 ps of setup, and the read data leaves
       the macro 218 ps after the clock into the head select.
     - risk, not measured
     - Open. The layout of ``lmb_phyif`` at its layout size with its six
       macros (Physical design, Layout results) meets setup at both
       corners, at least +182.2 ps at WC on any path. One hold path at BC,
       ``arrival_q`` into ``wdata_in`` of a macro, fails by 3.8 ps after
       detailed routing. ``syn/config.mk`` now repairs the hold of
       ``lmb_phyif`` to 50 ps, which no layout has tried yet. Listed as a
       known issue (Layout finished for six units, two of them failing
       hold).
     - ``make pnr PNR_TOPS=lmb_phyif`` with no negative setup or hold slack at
       WC and BC, and ``make synth`` of the whole design with the 12 macros
   * - B4. A CWL change with sectors queued is not checked. ``LAT`` is in
       group 6, which a commit only writes into the committed copy, and
       ``lmb_cfg_seq`` loads a whole image only after a datapath reset,
       which clears the queue. CWL therefore never changes under traffic,
       and the case holds. Nothing in ``lmb_phyif`` checks it, though.
       Should CWL drop from 60 to 28 while a WR of cycle 0 waits, a WR in
       cycle 2 marks beats 72 to 87, ahead of the first WR's beats 120 to
       135, takes the first WR's sectors from the head, and no assertion
       fires, because the beats do not overlap and the window holds them.
       The phyif unit test itself changes ``cwl_i`` between CWLs, after the
       queue has drained.
     - risk
     - Fixed as proposed. ``lmb_phyif_beats`` asserts that ``cl_i`` and
       ``cwl_i`` are stable while a beat is marked in either timeline or a
       sector is queued (``a_latency_stable``). The unit test's changes
       between drained runs pass it, and it fires when the test changes CWL
       without waiting for the queue to drain.
     - ``a_latency_stable`` in every phyif unit and top-level test, and
       ``test_reconfig::commit_every_group``, which commits CWL 38 with every
       other group. The device models place WR data at the old CWL until the
       datapath reset and at 38 after it.
   * - B5. ``LAT`` takes any CWL from 0 to 255, while the register
       description allows 28 to 120 and says nothing of other values. The
       new queue makes ``CWL_MAX`` a hardware bound. With BL16 WRs in tCK
       phase 2 every 8 tCK, ``a_queue_no_overflow`` fires from CWL 123 (29
       waiting), the bench placed every beat right up to CWL 134 (31
       waiting), and from CWL 135 the last beats of such a WR fall past the
       36-cycle timeline. At CWL 136, 468 of 480 placed beats were wrong and
       the backlog count reached 40, past its 32 rows.
     - risk, specification
     - Fixed in part. The register description (Latency and
       initialization) states the supported range, CL up to 120 and CWL from
       28 to 120 tCK, and that other values are not supported.
       ``lmb_phyif`` asserts the range of the active CL and CWL once
       initialization is done (``a_latency_range``). The register still
       takes any value without ``pslverr_o``, so an out-of-range ``LAT`` is
       caught only in simulation. This is listed as a known issue.
     - ``a_latency_range`` in every phyif unit and top-level test. No test
       writes an out-of-range ``LAT``.
   * - B6. A reset with sectors in the backlog is not tested. In the bench,
       12 BL16 WRs at CWL 120 in tCK phase 2 were cut by a reset with 16
       sectors in the backlog, three in the head, the read row at 0 and the
       write row at 16. Reset clears the counts, both row pointers, the input
       valid and the pending read, and leaves the stale rows, which only a
       write makes readable again. ``lmb_wdata`` leaves reset on the same
       ``rst_mem_n``, so no sector of an old WR arrives afterwards. Nine WRs
       at CWL 28 from the first cycle after the reset placed all 144 beats
       right. So the case holds. No phyif unit test resets the unit under
       traffic, and the top-level reset tests run at CWL 34, where the
       fastest rate puts at most two sectors in the backlog, so the suite
       does not show a reset taken with the backlog in use.
     - verification gap
     - Fixed as proposed. A unit test of this case. The RAM rows are not
       cleared and need not be.
     - phyif unit ``reset_with_backlog``, a reset while the backlog holds at
       least 16 sectors at CWL 120, then WRs at the fastest rate at CWL 28
       and CWL 120 from the first cycle that initialization allows with an
       empty table, every beat checked and no beat of the WRs before the
       reset allowed
   * - B7. What the tests show of the queue. The phyif unit test checks
       every beat against its own CWL placement, which is independent of the
       RTL. Its peak checks in ``fastest_writes_every_cwl`` and
       ``queue_fills_to_bound`` count the bench's own deliveries against the
       formula of the PHY interface document, the derivation the RTL uses,
       so they show that the stimulus reached the bound, and the beat check
       shows that the unit held it. ``c_queue_full`` is in no list of cover
       points, so nothing requires it. ``test_phy_delay`` at CL 120 and CWL
       118 checks every response against the reference model and every WR
       beat with the device model, but it gives no figure for the queue, and
       its longest wait of 27 cycles cannot reach ``c_queue_full``. CWL 120
       and 39 to 117 run in the unit test only (a listed known issue).
     - verification gap
     - Fixed as proposed. The test plan lists ``c_queue_full`` and
       ``c_backlog_just_in_time``, a backlog sector placed in the cycle it
       joins the head, and ``make coverage`` checks both through ``cover``
       evidence. ``test_phy_delay`` reports the most WR sectors between their
       WR on CA and their last beat on ``phy_wr_en_o``, and fails if the
       write beats on the port do not match the sectors of the WRs.
     - ``make coverage`` with both covers hit,
       ``test_phy_delay::longest_delay_data_largest_cl_and_cwl`` printing the
       figure
   * - B8. The physical design document still says that a wrapper below 64
       rows exists only in the reduced builds, and its macro table gives
       ``fakeregfile_64x64`` for wrappers of depth 64 only. The backlog is a
       wrapper of depth 32 in every build, on the low 32 rows of six macros
       per sub-channel, which brings the full design from 56 macros to 68.
     - document
     - Open, listed with the layout of B3. The macro table is to name
       ``lmb_ram_1r1w`` of depth 32 in ``lmb_phyif_beats``, and the sentence
       on smaller depths is to go.
     - none, a document change
   * - B9. BL16 WRs in tCK phase 2 every 8 tCK at CWL 120. The first three
       sectors join the head in cycles 5, 6 and 7, and from cycle 7 each
       arrival is written to the next row. The first beats of the first WR
       are placed in cycle 30, its first sector is used up in cycle 31 and
       starts the read of row 0, and in cycle 31 the backlog holds 24 and the
       queue 28, its size, which it keeps while the WRs go on. Each cycle
       then reads one row and writes another 24 rows on, the pointers wrap
       after row 31, and ``a_head_full_first`` holds with two sectors in the
       head and one read in flight. The backlog peaked at 24, within the 25
       of the document, which allows for an empty input register. In the
       bench all 640 beats of 40 WRs were right.
     - none, holds
     - None needed.
     - phyif unit ``queue_fills_to_bound``, ``c_queue_full``,
       ``a_queue_no_overflow``
   * - B10. A single BL16 WR at CWL 28, the smallest. Its first sector is in
       a head register from cycle 5 and its second from cycle 6. In tCK phase
       0 the first beats (56 to 63) are placed in cycle 7 and the second
       sector's in cycle 8. In phase 2 beats 60 to 63 come in cycle 7 and the
       second sector starts in cycle 8. The input register costs one cycle
       and leaves two. At the fastest rate the sectors take the backlog and
       arrive just in time (B2).
     - none, holds
     - None needed.
     - phyif unit ``fastest_writes_every_cwl`` (CWL 28 first),
       ``a_data_in_time``
   * - B11. A BC8 WR, then BL16 WRs, in mixed tCK phases. A cycle has eight
       beats and a sector eight, so ``beat_ofs_q`` plus the beats taken is at
       most 15 and at most one sector is used up per cycle. The
       ``pop_two`` of the earlier RTL could never be set, and the new RTL
       drops it. With BL16 WRs in tCK phase 2 in cycles 0 and 2 at CWL 36,
       cycle 9 takes beats 0 to 3 of the first sector, cycle 10 its beats 4
       to 7 and beats 0 to 3 of the second, so the first is used up in the
       middle of the cycle, and cycle 11 finishes the second and starts the
       next WR's first sector from ``head_q[1]``. The beats of a cycle always
       lie in ``head_q[0]`` and ``head_q[1]``. A bench run of BC8 and BL16 in
       both phases at CWL 34 and 120 placed all 240 beats right, with up to
       16 sectors in the backlog at CWL 120.
     - none, holds
     - None needed.
     - phyif unit ``traffic_encoding_and_beats``, ``a_data_in_time``
   * - B12. The backlog turns non-empty and empty, and a row could be read
       and written in one cycle. An arrival goes to the backlog when the
       backlog holds sectors or the head, with a read in flight counted,
       holds three. When the last backlog read is in flight, an arrival
       joins the head behind the read data, in order. At CWL 28 the first
       backlog write comes in cycle 5 of the second WR, and from then on
       each cycle writes row *k* + 1 and reads row *k*. A read and a write
       of one row would need the backlog empty, when no read is made, or
       holding 32, which it never does, so the RAM's behavior on a read of
       the row being written does not matter. The simulation model returns
       the old word.
     - none, holds
     - None needed.
     - ``a_head_full_first``, ``a_head_room``, phyif unit
       ``fastest_writes_every_cwl``
   * - B13. Storage rules and area. The flops hold the input register and
       three head registers, 1,312 bits per sub-channel, under the 4,096-bit
       line for flop storage. The backlog is behind ``lmb_ram_1r1w``, whose
       write data comes from a register. The 12 macros use 32 of 64 rows and
       328 of 384 bits, 43% of their bits. Their area is 12 x 229.3 um2 =
       2,752 um2, or 4,746 um2 with the 2 um placement halo, against about
       4,800 um2 of flops alone for 25 sectors of two sub-channels
       (0.29 um2 each).
     - none, holds
     - None needed.
     - lint and ``make elab``, ``make pnr`` of B3 for the area

ECC count review
----------------

The ECC counts were changed so that a flood of errors is counted exactly
(Read return path, ECC events). Before the change was built, the cases below
were worked through the proposal and the RTL of ``lmb_rdret_mem``,
``lmb_rdret_capture``, ``lmb_cfg_evt``, ``lmb_cfg``, ``lmb_cfg_regs`` and
``lmb_cdc_hold``, cycle by cycle, from the RTL and the documents alone and
without simulation. *P* is the register
clock period in memory cycles. E4, E8, E9, E10, E11 and E13 found a fault.
E4, E10 and E13 are fixed, E8 and E9 are now stated in the interface
specification, and E11 is listed as a known issue. The other cases
held, and they are kept because a later change to the counts could break
them.

.. list-table::
   :header-rows: 1
   :widths: 30 12 30 28

   * - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - E1. Every sector of 512 reads of 256 bytes has seven corrected beats
       and one uncorrectable beat, up to 112 reads in flight. The
       specification counts 28,672 and 4,096. One event carries every count
       of a cycle, and at the testbench's 100 MHz one handshake carries at
       most about 850 corrected beats, so nothing waits or saturates.
     - none, holds
     - None needed.
     - ``test_ecc_counts::ecc_counts_flood``, ``dv/unit/rdret``
       ``test_rdret_ecc_limit``
   * - E2. A BL16 burst has an uncorrectable first sector and a second
       sector with corrected beats only. Its log must be uncorrectable.
       Every event that names the burst has bit 31 set, and the event that
       first names it also carries its uncorrectable count.
     - none, holds
     - None needed. The RTL before the change logged such a burst as
       corrected, by sector.
     - ``test_rdret_ecc_limit`` mixed_flood
   * - E3. Bursts of both sub-channels with errors end in the same memory
       cycle. The one of sub-channel 1 is logged as the later, and their RDs
       were less than 4 tCK apart, which the reference model accepts.
     - none, holds
     - None needed.
     - ``test_ecc_random::ecc_random_host``, README (ECC log order within a
       memory cycle)
   * - E4. A BL16 burst B on sub-channel 1 with an error in its second
       sector, and a BL16 burst A on sub-channel 0 issued 4 tCK later with a
       corrected beat in its first sector and a clean second one. B's second
       sector and A's first are decoded in the same cycle. With counts sent
       per sector, the log named B last, while the reference model and the
       specification take A.
     - wrong ``LOG_ECC_ADDR``, medium
     - A burst's counts and log leave together with its last sector, so the
       log follows the order in which bursts end. The fields grew to 6 and
       3 bits. The specification states the rule at the PHY port.
     - ``test_rdret_ecc_limit`` mixed_flood (449 such cycles, every event
       compared with the model of the rule)
   * - E5. A scrub burst with errors ends beside a host burst with errors.
       The scrub burst gives no host event and goes to the scrub counters.
     - none, holds
     - None needed.
     - ``dv/unit/rdret`` scrub_reads, ``test_ecc_random::ecc_random_scrub``
   * - E6. A host read is forwarded from a scrub write-back. The forwarded
       sector is not decoded and counts nothing, and the scrub RD counts as a
       scrub event.
     - none, holds
     - None needed. The ambiguity of the model stays as listed in the
       README (ECC counts of a read perhaps forwarded are a range).
     - ``test_stress``
   * - E7. The slowest register clock. A handshake takes at most 8 *P* + 8
       memory cycles, so a 32-bit sum saturates only below about 16 Hz, and
       the counter it feeds would then saturate as well.
     - none, holds
     - None needed.
     - ``dv/unit/cfg`` ecc_counts_register_clock_500khz (more than 65,535
       in one handshake)
   * - E8. A counter is written while a handshake carries counts. The counts
       on their way are added after the write, which the specification did
       not say.
     - specification gap, low
     - The interface specification (SEC-DED) now states it.
     - ``dv/unit/cfg`` ecc_counter_written_during_flood,
       ``test_ecc_count_resets::ecc_counts_written``
   * - E9. A register reset comes in the middle of a handshake. The word
       still arrives once, into the cleared counters.
     - specification gap, low
     - The interface specification (SEC-DED) now states it. The register
       side of ``lmb_cdc_hold`` holds still while it is in reset, so the
       word arrives after the reset unless it arrived before it.
     - ``formal/cdc_hold.sby`` (``a_taken``, ``a_no_gap``), and
       ``test_ecc_count_resets::ecc_counts_register_reset`` to the range
       the specification allows
   * - E10. A datapath reset comes in the middle of a handshake. Counts in
       the capture, the event register and the gathered sums are lost. After
       the source reset ``lmb_cdc_hold`` could take a new word while the
       destination's synchronizer still held the old request, so the
       destination could sample a changing word or lose one.
     - lost or wrong counts, low
     - The loss of counts is stated in the interface specification. After a
       reset of either side the source of ``lmb_cdc_hold`` now takes no new
       word until it has seen the acknowledge low, and a source reset holds
       the acknowledge high until two destination cycles after it ends
       (Lucena-MBC architecture, Clock domains). This applies to every
       crossing of ``lmb_cfg``.
     - ``formal/cdc_hold.sby``, unbounded, which fails on the crossing
       before the fix, ``test_cfg_evt`` resets_of_either_side, and the
       loss by ``test_ecc_count_resets::ecc_counts_mem_reset`` and
       ``ecc_counts_link_reset``
   * - E11. Saturation at 0xFFFFFFFF. The gathered sum and the counter both
       saturate, so a counter reads the smaller of the true total and
       0xFFFFFFFF.
     - verification gap, low
     - None. The flood rate needs about 0.49 s of memory clock to get
       there, and a write clears a counter instead of loading it. Listed in
       the README.
     - the gathered sum at 8 bits only, ``dv/unit/cfg`` ``test_cfg_evt``
   * - E12. The layout build at one sub-channel. The fields are 5 and 2 bits
       wide there and hold the counts of one burst.
     - none, holds
     - None needed.
     - ``test_rdret_layout``, lint at the layout sizes
   * - E13. The latency bound of 64 register cycles. The PHY interface and
       the read return path take five memory cycles, a count can wait one
       handshake and then crosses, in all at most 12 *P* + 13 memory cycles
       or 25 register cycles. The unit test allowed the register side 60
       register cycles where 59 are left.
     - test bound, low
     - The unit test allows 59.
     - ``dv/unit/cfg`` ecc_counts_register_clock_* (at most 12 register
       cycles seen)
   * - E14. The log word and both counts cross in one word and are written
       on one register clock edge, so a logged burst's errors are counted by
       the time its address shows.
     - none, holds
     - None needed.
     - ``test_ecc::test_injected_errors``, ``test_ecc_random``

Refresh-mode change review
--------------------------

A rank that leaves 2x mode now pays its debt once and then goes on to its
extra refreshes and MRW, carrying a debt owed at the MRW into 1x mode
(interface specification, Refresh mode). The cases below were worked through
that rule and the RTL of ``lmb_refresh_rank`` and ``lmb_refresh_sc``, partly
by reading and partly in runs of the refresh unit with a scratch stand-in
that uses the reset timing set and grants a cycle late as the scheduler does.
That stand-in is not one of the project's tests. M5 found faults in the
first form of the change, which are fixed. M2 and M3 hold before and after
the change, and a later change of the timing unit removed their cause (M9 and
M11 below). M4 and M6 are now stated in the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 30 12 30 28

   * - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - M1. A rank leaves 2x mode under load with a 2x interval of 1,304 to
       1,318 tCK, reset timing set, ``POSTPONE`` 1 to 4. A due point passes
       after the debt was paid and before the MRW. The rank does not go back
       to a paying REFab, which would flip every 2x count again, and a debt
       of 1 is carried into 1x mode as 1 (for example REFab at tCK 5,320 and
       5,972, MRW at 6,624).
     - none, holds
     - None needed.
     - ``test_mend_refresh`` leave_2x cases, ``dv/unit/refresh``
       ``test_refresh`` leave_2x cases
   * - M2. A rank leaves 2x mode with a 2x interval near ``T_RFC``. Every
       REFab waits the larger of ``T_RFC1`` and ``T_RFC2`` during the change,
       so step 2 gains little per interval. At ``REF_TREFI`` 1,304 the debt
       stays at 1 and no MRW comes, at 1,320 to 1,400 the change takes over
       5,000 memory cycles, and at 1,000 the debt passes ``POSTPONE`` + 1.
     - hang and refresh limit, medium
     - Fixed later: each rank is timed by its own mode (see `Per-rank
       refresh timing review`_, M9).
     - ``test_mend_refresh`` full-load cases
   * - M3. Both ranks of a sub-channel enter 2x mode with ``REF_TREFI`` 680
       to 708 under load. The first rank to get its MRW has a 354 tCK
       interval but is held to a 650 tCK ``T_RFC`` while the other rank is
       still in step 2, and its debt reached 4 with ``POSTPONE`` 2.
     - refresh limit, medium
     - The hold is gone with M2. A 2x interval of 354 tCK is below the
       spacing of back-to-back REFab, so 2x mode itself cannot keep its debt
       there (M20).
     - ``test_mend_refresh`` enter_2x_full_load
   * - M4. The due point after the last paying REFab of step 2 falls in the
       memory cycle of that REFab at an earlier tCK. Counted to the tCK the
       debt never reaches 0, while the block counts it after the REFab and
       carries it over the MRW.
     - specification gap, low
     - The interface specification states that the debt is counted per
       memory cycle and when step 2 ends. The device model accepts either
       count within 16 tCK of a due point.
     - ``dv/env`` selftests of the due window
   * - M5. A second commit restores 2x mode after the rank's debt was paid
       and a due point raised it again, before its MRW. In the first form of
       the change the rank kept from paying and wrote an MRW of 2x mode with
       a debt of 1, which the carry doubled to 2, above ``POSTPONE`` + 1
       with ``POSTPONE`` 0.
     - refresh limit, medium
     - The rank pays only once while it is leaving 2x mode, so an MRW that
       keeps the mode comes with every debt at most 0. Its test then found
       that such a rank still got the unpaid extra refreshes, which pulled
       its debt past the pull-in limit, so they now come only while the rank
       leaves 2x mode. A commit in the cycle of the MRW's grant made the rank
       record the committed mode instead of the one written, which it now
       takes from the MRW. The interface specification states the case.
     - ``dv/unit/refresh`` ``test_refresh`` leave_2x_revoked, except the
       commit in the cycle of the grant (listed in the README)
   * - M6. ZQ calibration falls due while a rank changes mode. The Start or
       Latch waits for the whole change.
     - specification gap, low
     - Stated in the interface specification, ZQ calibration.
     - not covered
   * - M7. Same-bank refresh with mixed 2x counts and debts, ``PULLIN`` 1 to
       4, ``REF_TREFI`` 2,540 to 2,620, both directions. The REFsb pairing
       pays only the index that owes, debts such as [0, 0, 0, 1] are carried
       per index, and an extra REFab never meets an index at the pull-in
       limit after a due point, because a due point raises all four.
     - none, holds
     - None needed.
     - ``test_mend_refresh`` leave_2x_same_bank cases, ``test_refresh``
       leave_2x_same_bank
   * - M8. The device model and the refresh unit's model restarted an awake
       rank's debt at 0 at the MRW and flagged a positive one, so they
       rejected the carry.
     - testbench, medium
     - Both models apply the carry and the payment rule of Refresh mode.
     - ``dv/env`` selftests, ``test_refresh`` modes

Per-rank refresh timing review
------------------------------

The timing unit now times each rank by the refresh mode it is set to, the
mode of its last MRW of MR4, which the maintenance unit gives on
``rank_2x_o``. Before, every REFab of a sub-channel waited the larger of
``T_RFC1`` and ``T_RFC2`` from a mode commit until every awake rank had its
MRW, and REFsb followed the mode of the sub-channel. The cases below were
worked through the interface specification and the RTL of ``lmb_timing`` and
``lmb_refresh_rank`` with the reset timing set (``T_RFC1`` 650, ``T_RFC2`` 353,
``T_RFCSB`` 254, ``T_MRD`` 31 tCK). The figures come partly from scratch runs
of the refresh unit testbench with a checker that times each rank by its own
mode, and from a directed scratch run of ``lmb_timing``. Neither is one of
the project's tests. M19 found a fault older than the change, which is fixed.

.. list-table::
   :header-rows: 1
   :widths: 30 12 30 28

   * - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - M9. A loaded rank leaves 2x mode at ``REF_TREFI`` 1,096, 1,000 and
       1,304 with ``POSTPONE`` 3. It pays step 2 with a REFab every 356 tCK
       against due points every 548, 500 and 652 tCK, and the commit was
       answered in 469 to 643 memory cycles with a peak debt of 3.
     - none, holds
     - None needed. M2 is removed.
     - ``test_mend_refresh`` leave_2x_trefi_1096, leave_2x_full_load
   * - M10. The first command after the MRW that leaves 2x mode waits
       ``T_RFC1`` from the last REFab of 2x mode, 263 tCK longer than DDR5
       needs (``T_MRD`` after the MRW), once per rank and change.
     - performance, low
     - None. The bound follows the rank's present mode. Listed in the README.
     - ``dv/unit/timing``
   * - M11. Entering 2x mode at ``REF_TREFI`` 1,000, one rank has its MRW
       while the other still pays in 1x mode. The first is timed by
       ``T_RFC2`` and, with same-bank refresh, gets REFsb, which the mode of
       the sub-channel used to deny until the other rank had its MRW.
       Leaving 2x mode, that permission also let REFsb through to a rank
       already in 1x mode, and only the sequencer kept them off the bus.
     - none, holds
     - None needed. M3 loses its cause.
     - ``test_mend_refresh`` enter_2x_full_load, enter_2x_full_load_same_bank
   * - M12. The mode bit changes in the cycle the MRW is on ``cmd_i`` and
       reaches ``ok_o`` for issues from the fourth cycle after it. A command
       of the rank in the two cycles before is still timed by the old mode,
       which ``T_MRD`` of 15 tCK or more rules out (DDR5 needs at least 16).
     - specification gap, low
     - The timing unit document states the delay. A ``T_MRD`` below 15 tCK
       is listed in the README.
     - ``dv/unit/timing``
   * - M13. ``ok_ahead_o`` in the cycle after the mode reaches the bounds
       would use the old ``T_RFC``.
     - none, holds
     - None needed. A change of a rank's bound or mode makes the look-ahead
       permit nothing for that cycle, as other bound changes do.
     - ``AheadNoLooser``, ``AheadCoversNext`` in ``dv/unit/timing``
   * - M14. A timing swap window open during a mode change.
     - none, holds
     - None needed. Each rank's ``T_RFC`` is taken from the larger of the two
       sets during the window.
     - not covered
   * - M15. A rank asleep through a change out of 2x mode gets its extra
       refreshes and MRW at ``T_RFC2`` after its SRX and its exit REFab at
       ``T_RFC1``, independent of the other rank. The read delay from
       self-refresh in the interface specification (Power-down) leaves out
       the extra refreshes, the MRW and the ``T_RFC1`` hold.
     - specification gap, low
     - None in this change. Listed in the README.
     - ``test_mend`` sleep_through_1x
   * - M16. The rank setup MRW after a datapath reset, and a traffic restart.
     - none, holds
     - None needed. No refresh issues before the setup MRW.
     - ``test_refresh`` setup_after_reset
   * - M17. A commit that restores the mode before the MRW.
     - none, holds
     - None needed. The rank stays timed by its own mode throughout.
     - ``test_refresh`` leave_2x_revoked
   * - M18. The scheduler and timing unit testbenches and the DDR5 checker of
       the unit tests still modelled one mode per sub-channel.
     - testbench, medium
     - The testbench wiring, the timing unit model and the checker follow the
       mode of each rank.
     - ``make test``
   * - M19. Same-bank refresh, ``POSTPONE`` 0, ``REF_TREFI`` 1,000 to 1,100,
       a rank leaving 2x mode with debts [0, 0, 1, 1] and 2x counts [even,
       even, odd, odd]. The paying REFab leaves indexes 0 and 1 odd, their
       extra REFsb pay nothing, and the MRW waits ``T_RFCSB`` after them, so
       a second due point takes indexes 2 and 3 to 2, above ``POSTPONE`` + 1
       (``RefreshDebtBelowLimit``). Older than the change.
     - refresh limit, medium
     - Leaving 2x mode, a REFab pays only while every index owes, and owing
       indexes are otherwise closed with PREsb and paid by REFsb, odd counts
       first, before the PREab of the rest of the rank. The first forms of the
       fix failed one seed, where a commit came during a round of REFsb with
       debts [0, 1, 1, 1] and the REFab waited ``T_RFCSB`` or the PREab held
       the last index.
     - ``test_mend_refresh`` leave_2x_same_bank_no_postpone (seeds 4 and 12
       fail without the fix; seed 3 fails with and without it, see the
       README's known issues)
   * - M20. Below a 2x interval of about 356 tCK (``REF_TREFI`` about 712
       with the reset set) back-to-back REFab cannot keep up, so 2x mode
       breaks the debt limit under load without any change.
     - specification gap, low
     - Stated in the interface specification (Refresh).
     - not covered
   * - M21. The rule text of the change.
     - none
     - Corrected for M12 and M19.
     - not applicable
