Timing unit
===========

``lmb_timing`` tells the scheduler which DRAM commands may issue. For every
sub-channel it keeps the age of each command that a constraint of the timing
table runs from, per bank, bank group and rank. One cycle after a counter is
updated it is compared with the active limits, and the results are kept as
flags. The permissions are the AND of these flags, corrected for the commands of
the current cycle, and make up ``ok_o``, one permission vector per command slot.
``ok_o`` is registered, and its value during memory cycle *t* says what may
issue in that slot of cycle *t* + 1, counting every command on ``cmd_i`` up to
cycle *t* - 1. The scheduler covers the commands of cycle *t* itself.

A second set, ``ok_ahead_o``, is formed in the same way one cycle further
ahead. Its value during cycle *t* says what may issue in cycle *t* + 2 and
counts the same commands as ``ok_o``. The scheduler's pick stage reads it,
because its picks issue two cycles after it reads them (see `Look-ahead
permissions`_).

Because we store ages rather than time left, a limit is compared every cycle
with the age of every command it runs from. A new limit therefore applies at
once to commands that issued before it was set, as the reconfiguration
sequencer expects.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 8 72

   * - Port
     - Dir
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - Memory clock and reset
   * - ``cfg_i``
     - in
     - Active settings. Per sub-channel ``timing``, ``timing_prev`` and
       ``timing_window``, channel wide ``t_pd``, ``t_zqcal`` and ``t_zqlat`` of
       ``power``
   * - ``rank_2x_i[sc][rank]``
     - in
     - Refresh mode each rank is set to (``rank_2x_o`` of the maintenance
       unit)
   * - ``cmd_i[sc]``
     - in
     - Commands issued in this cycle, slot 0 at tCK phase 0 and slot 1 at phase 2
   * - ``ok_o[sc][slot]``
     - out
     - Permissions for the slot of the cycle after next (``timing_ok_t``)
   * - ``ok_ahead_o[sc][slot]``
     - out
     - Permissions one cycle further ahead than ``ok_o``, counting the same
       commands (``timing_ok_t``)

Each field of ``timing_ok_t`` is indexed by bank (``rank * 32 + bg * 4 + ba``),
by rank, or for ``ref_sb`` by ``rank * 4 + ba``.

Counters
--------

Commands start on even tCK only, so every counter holds an age in units of
2 tCK. It holds the elapsed time plus 6, which lets the flag stage compare it
with a limit without an adder (see `Flags`_). A counter is 12 bits wide and
saturates at 4095. A saturated counter stands for at least 8178 tCK, so its
event lies at least 8190 tCK before any issue it is checked for. That is the
largest sum of two limits that we compare, so a saturated counter passes every
check. Counters leave reset saturated.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Scope
     - Counters
   * - bank
     - last ACT, last PRE (PRE, PREsb or PREab that covers it), last RD and last
       WR since the ACT, bank open, closed by auto-precharge
   * - bank group
     - last ACT, last RD, last WR
   * - rank
     - last RD, last WR, last PRE of any kind, last REFab, last REFsb per bank
       index, last MRW, PDE, PDX and SRX, the four newest ACT, power state
       (active, power-down, self-refresh)

A counter that sees a command in slot *s* of cycle *n* - 1 holds 8 - *s* in
cycle *n*. Otherwise it adds 2 and saturates.

Flags
-----

Every limit *L* (in tCK) is turned into a bound *b* = ceil(*L* / 2) - 1, or 0
for *L* = 0. In cycle *n* the flag stage compares each counter *g* with the
bound of every limit that runs from its command. The event lies
``2g + 2i`` tCK before slot *i* of cycle *n* + 3, so the limit is met at slot 1
when *b* <= *g* and at slot 0 when *b* < *g*. One comparator gives both flags.
A counter whose command is in cycle *n* itself, in slot *e*, is not compared,
because its event lies ``12 + 2i - 2e`` tCK before the issue. Its flag is
*b* < 6 + *i* - *e*, which is formed once per limit and sub-channel.

In cycle *n* + 1 the permission stage reads the flags and corrects them for the
commands of that cycle. A counter with a command in slot *e* of cycle *n* + 1
uses *b* < 4 + *i* - *e* (``L <= 8 + 2i - 2e``) in place of its flag. The AND of
the checks a command needs is registered and shown on ``ok_o`` in cycle
*n* + 2 for an issue in cycle *n* + 3. Each stage thus holds one comparator or
one AND tree.

For example, with T_RCD = 36 (*b* = 17) an ACT in slot 1 of cycle 10 permits a
RD in slot 1 of cycle 19, 36 tCK later. The bank's ACT counter holds 7 in
cycle 11 and reaches 17 in cycle 16. That flag is read in cycle 17 and shown on
``ok_o`` in cycle 18 for cycle 19. Slot 0 of cycle 19 would be 34 tCK after the
ACT and is not permitted.

Rules that pick one of several counters are resolved when the flags are formed.
After an ACT in cycle *n*, the flags of the bank's last RD and WR are set, since
an ACT starts a new row. The T_FAW flags are those of the third and fourth
newest ACT of cycle *n* + 1, and the permission stage takes the third when an
ACT of cycle *n* + 1 pushes the fourth out of the window.

Look-ahead permissions
----------------------

``ok_ahead_o`` has its own flag and permission stages, built like those of
``ok_o`` but with every age taken one memory cycle later. In cycle *n* the flag
stage compares each counter as it will stand in cycle *n* + 1 if no command
comes, which is the counter plus 2, saturated. The counter update forms that
sum already. The event then lies ``2g + 4 + 2i`` tCK before slot *i* of cycle
*n* + 4, so the flag is *b* <= *g* + 2 for slot 1 and *b* < *g* + 2 for slot 0.
A counter whose command is in cycle *n* uses *b* < 8 + *i* - *e*. In cycle
*n* + 1 the permission stage corrects for the commands of that cycle with
*b* < 6 + *i* - *e*, applies the same rules and AND trees as for ``ok_o``, and
registers the result, which is on ``ok_ahead_o`` in cycle *n* + 2 for an
issue in cycle *n* + 4. Every limit thus has a second comparator per counter,
and every flag register and AND tree is doubled. The bank state, power state
and open calibration that both sets read are the same registers.

In the example of `Flags`_, the ACT in slot 1 of cycle 10 makes the bank's
ACT counter 15 in cycle 15. Its look-ahead flag (17 <= 15 + 2) is read in
cycle 16, and ``ok_ahead_o`` permits the RD in slot 1 of cycle 19 during
cycle 17, one cycle before ``ok_o`` does.

When ``cmd_i`` carries no command in cycle *t*, ``ok_ahead_o`` during *t*
equals ``ok_o`` during *t* + 1. A command usually takes permissions away, so
the scheduler still checks every issue against ``ok_o``. On its own rank a
command can also give new ones:

* An ACT permits RD, WR and PRE to its bank, and PREab and PREsb, because RD
  and WR of the old row no longer count.
* A PRE of any kind or an auto-precharge permits ACT to the banks it closes
  and the commands that need idle banks.
* PDE permits PDX and SRE permits SRX. PDX and SRX permit every command of
  the rank.
* A ZQCal Latch permits MPC without T_ZQCAL.

Both sets read the same bound registers in the same cycle, so the swap
window and the T_RFC of each rank apply to ``ok_ahead_o`` exactly as to ``ok_o``.
Its limits are, however, one cycle older than those of the ``ok_o`` value that
it stands for. When a limit gets longer, it would permit for one cycle what
that ``ok_o`` denies. We avoid this with a second copy of the rank bounds
and the refresh modes: in the permission stage after the bounds change,
``ok_ahead_o`` permits nothing. This is conservative, and it also denies
every pick for one cycle when a limit gets shorter, for example when the
swap window closes, or when the refresh mode of a rank changes. The limits change only
at a reconfiguration, so the loss is one cycle of picks for each.

Limits
------

The bounds are formed in one register stage from ``cfg_i``. The set in force is
``timing`` alone, or while ``timing_window`` is high the larger of ``timing``
and ``timing_prev`` field by field, so that a swap never shortens a limit for
commands issued before it. A new value on ``cfg_i`` during cycle *t* reaches
the flag stage in cycle *t* + 1 and ``ok_o`` and ``ok_ahead_o`` during cycle
*t* + 3, two cycles later than a command on ``cmd_i`` would be. The bits of the
permission stage are registered from the bounds once more, so that both stages
of one ``ok_o`` value use the same limits. The reconfiguration sequencer keeps
the window open for far longer than that.

The bound registers are placed in each sub-channel block (``lmb_timing_sc``),
and the nine limits that a bank tracker reads (T_RCD, T_RP, T_RAS, T_RC, T_RTP,
T_WR and the three auto-precharge sums) are registered once per rank and bank
group, next to the four banks of that group. Each copy holds the bound and the
registered small-limit bits of both permission sets, so a register bit drives
four banks rather than 64. The ranks read one more copy of every limit.
Synthesis keeps the hierarchy and maps each module on its own, so a net that
leaves a module is not buffered, and a single bound register drove its 64 banks
through one small inverter (see `Synthesis`_). The copies have the same inputs,
and Yosys would merge them (``opt_merge``), so they carry a ``keep`` attribute.
The copies hold 3,456 flip-flops per sub-channel.

This stage holds a compare, a multiplexer and an add (for the three sums of the
auto-precharge rule in `Permissions`_) in series, more than the one wide operation per stage that the rest of the unit
keeps. It is built once per sub-channel, and another stage would delay every
limit change by one more cycle.

The same stage raises T_CCD_S, T_CCD_L, T_CCD_L_WR, T_RTR_RANK and
T_WTW_RANK to at least 8 tCK, because the write buffer and the read return
path take column commands of a sub-channel at most one BL16 burst apart.

T_RFC is T_RFC1 for a rank in 1x mode and T_RFC2 for a rank in 2x mode,
taken from its bit of ``rank_2x_i``, and REFsb is permitted to a rank only
while its bit is high. During a refresh-mode change the ranks of a
sub-channel change mode one at a time, so each rank has its own T_RFC bound,
registered with the other rank bounds. The bound follows the rank's present
mode, not the mode of its last REFab. After an MRW that leaves 2x mode the rank
is therefore held to T_RFC1 from its last REFab, up to T_RFC1 - T_RFC2 longer
than DDR5 needs. An MRW waits T_RFC after the last REFab, so the shorter bound
after an MRW into 2x mode never permits a command too early. The maintenance
unit changes a rank's bit in the cycle its MRW is on ``cmd_i``, and like a
limit change it reaches ``ok_o`` for an issue in the fourth cycle after the
MRW. A ``T_MRD`` of 15 tCK or more, which DDR5 requires, keeps the rank idle
until then.

Permissions
-----------

Every command also needs the rank to be active and T_RFC, T_MRD, T_CPDED,
T_XP, T_XS and T_ZQLAT to have elapsed since the last REFab, MRW, PDE, PDX,
SRX and MPC ZQCal Latch of its rank. PDX and SRX need the rank in power-down
or self-refresh instead of active.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Field
     - Condition
   * - ``act``
     - Bank closed and idle, T_RC since its ACT, T_RRD_L to the last ACT of the
       bank group and T_RRD_S to the others, fewer than four ACT of the rank in
       the last T_FAW, T_RFCSB since a REFsb of its bank index and T_RRD_SB
       since a REFsb of another index
   * - ``rd``
     - Bank open, T_RCD since its ACT, T_CCD_L and T_WTR_L to the last RD and
       WR of the bank group, T_CCD_S and T_WTR_S to the other groups of the
       rank, T_RTR_RANK and T_WTR_RANK to RD and WR of the other rank
   * - ``wr``
     - Bank open, T_RCD, T_CCD_L_WR to WR of the bank group, T_CCD_S to the
       other groups, T_WTW_RANK to WR of the other rank, T_RTW to every RD
   * - ``pre``
     - Bank open, T_RAS since its ACT, T_RTP and T_WR since its RD and WR,
       T_PPD since the last PRE of the rank
   * - ``pre_ab``
     - T_RAS, T_RTP and T_WR met in every bank of the rank, T_PPD
   * - ``ref_ab``, ``sre``
     - Every bank of the rank idle, T_RFCSB since every REFsb of the rank
   * - ``ref_sb``
     - 2x mode, the eight banks of the index idle, T_RFCSB since the last
       REFsb of the index
   * - ``pre_sb``
     - T_RAS, T_RTP and T_WR met in every bank of the index, T_PPD
   * - ``mrw``
     - Every bank of the rank idle, T_RFCSB since every REFsb of the rank
   * - ``mpc``
     - As ``mrw``, and T_ZQCAL since a ZQCal Start that has no Latch yet
   * - ``pde``, ``srx``
     - The rank conditions above
   * - ``pdx``
     - The rank conditions above and ``t_pd`` since the PDE

A bank is idle when it is closed and T_RP has elapsed since its precharge. An
explicit PRE, PREsb or PREab precharges at its own tCK. An auto-precharge takes
effect at the earliest tCK at which a PRE would have met T_RAS, T_RTP and T_WR,
so a bank closed by auto-precharge is idle once the ACT is T_RAS + T_RP old,
its last RD is T_RTP + T_RP old and its last WR is T_WR + T_RP old. These sums
are formed in the bound stage. RD and WR with auto-precharge mark the bank
closed at once, so no further column command or PRE is permitted to it.

Some rules go beyond the timing table, and the DDR5 checker of the testbench
applies the same ones:

* PREab and PREsb restart T_RP for every bank they cover, open or not, and
  need T_RAS, T_RTP and T_WR in every such bank, including banks whose
  auto-precharge is still pending.
* REFab and SRE wait T_RFCSB after any REFsb of the rank, since they refresh
  those banks too.
* SRE needs every bank idle. PDE may enter power-down with banks open.
* T_CPDED runs from PDE only.
* MRW and MPC need every bank of the rank idle. An MPC with opcode 0x05
  (ZQCal Start) opens a calibration and one with opcode 0x04 (ZQCal Latch)
  closes it. Any MPC waits T_ZQCAL after the Start of an open calibration.

Same-cycle rules
----------------

``ok_o`` never reflects the commands of the current cycle, so the scheduler
checks its picks against them. The assertions of the unit accept a command
only if the previous ``ok_o`` permitted it and it keeps clear of the commands of
its own cycle and of the cycle before. Two column commands never sit in one or
adjacent cycles, two ACT of one rank never do, and two commands to one bank
never do. A rank-level command (PREab, PREsb, REFab, REFsb, MRW, MPC, SRE, PDE,
SRX, PDX) has its rank to itself in its own cycle and in the adjacent cycles,
in both directions. Note that this is one rule more than the scheduler's
bypass list names: an ACT in cycle *t* followed by PREab or REFab to the same
rank in cycle *t* + 1 would break T_RAS or the idle-bank rule, and ``ok_o`` of
cycle *t* cannot see it. Two PRE to different banks of one rank may be 2 tCK
apart, which is safe only while T_PPD is at most 2.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Name
     - Checks
   * - ``IssueSlot0Permitted``, ``IssueSlot1Permitted``
     - A command on ``cmd_i`` was permitted by ``ok_o`` of the cycle before
   * - ``IssueSameCycle``, ``IssueAfterPrevious``
     - The same-cycle and adjacent-cycle rules above
   * - ``BankConsistent``
     - Bank open and auto-precharged never both set, counters never wrap, at
       most one command per bank and cycle
   * - ``RankFawOrdered``, ``RankRefabSaturates``, ``RankOneActivate``,
       ``RankPowerKnown``
     - Rank counters ordered and saturating, one ACT per rank and cycle
   * - ``SelfRefreshBanksClosed``
     - No bank open in a rank in self-refresh
   * - ``AheadMatchesNext``
     - Without a command in cycle *t* and a bound change before it,
       ``ok_ahead_o`` during *t* equals ``ok_o`` during *t* + 1
   * - ``AheadNoLooser``
     - Without a command in cycle *t*, ``ok_ahead_o`` during *t* permits
       nothing that ``ok_o`` during *t* + 1 denies
   * - ``AheadCoversNext``
     - Without a bound change, ``ok_o`` during *t* + 1 permits nothing that
       ``ok_ahead_o`` during *t* denied, on every rank without a command in
       cycle *t*

Verification
------------

The testbench in ``dv/unit/timing`` drives random command streams on both
sub-channels, with random limits down to 4 tCK, so the 8 tCK floor of the
column spacings is exercised as well. Every cycle it compares each bit of ``ok_o``, for both slots and
both sub-channels, with the verdict of the DDR5 checker in
``dv/common/ddr5_timing.py`` for that command at that tCK, with the limits that
the bounds hold in that cycle. The checker is written from the timing
table and the rules above, and has tests of its own for every constraint at
its limit and one tCK short.

Each bit of ``ok_ahead_o`` is compared in the same way with the checker's
verdict one cycle later, with the limits of ``ok_o``. In a cycle whose bounds
(computed in the testbench from the rules in `Limits`_) differ from those of
the next ``ok_o``, every bit must be 0. The testbench also compares the two
outputs with each other every cycle. Without a command in between,
``ok_ahead_o`` must equal the next ``ok_o``, or after a bound change be no
looser. With commands, the next ``ok_o`` may permit more only where the list
in `Look-ahead permissions`_ allows it, which is finer than the rank that
``AheadCoversNext`` leaves out.

The directed tests (``ahead_`` below) issue one command on a quiet stream and
follow one permission bit. The first issue that ``ok_ahead_o`` permits must be
the first that the checker permits, and it must be the command's tCK plus the
limit, rounded up to even. ``ok_o`` must permit the same issue one cycle
later. The last step of ``ahead_set_swap`` is the exception. There the
window closes on ``cfg_i`` in cycle *w* while the RD waits on a limit that
the new set meets by then, so the first issue is slot 0 of cycle *w* + 5,
and ``ok_o`` permits an issue in cycle *w* + 4 during the same cycle, because
of the one cycle without permissions after the change.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus
   * - ``reset_limits_random``
     - Legal stream with the set A reset values, 1,500 cycles
   * - ``small_limits_random``
     - Legal stream with short related limits, so that each can bind alone
   * - ``limit_changes``
     - New random limits every 150 to 300 cycles while commands run
   * - ``swap_window``
     - Five swaps with the window open for 60 to 160 cycles: every bit
       follows the checker with the larger limit of the two sets, then the
       new set alone
   * - ``rank_commands_random``
     - Mostly rank-level commands (MRW, ZQCal Start and Latch, PDE and PDX
       with ``t_pd``, PREsb, REFsb) with the mode of each rank drawn on its
       own, and ``cfg_i``'s own refresh mode drawn apart to show that the unit
       ignores it
   * - ``refresh_2x_random``
     - 2x mode with REFsb, T_RFC2, T_RFCSB and T_RRD_SB
   * - ``constraint_coverage``
     - Each constraint and bank-state rule was the only reason for a denied
       permission at least once in the tests above
   * - ``illegal_random``
     - Commands picked without regard to ``ok_o``, built without assertions,
       so the counters and bank state see violations
   * - ``ahead_rd_after_act``
     - RD after its ACT (T_RCD = 36)
   * - ``ahead_rd_after_wr``
     - RD after a WR to the same bank, to another bank group and to the other
       rank (T_WTR_L = 64, T_WTR_S = 46, T_WTR_RANK = 30)
   * - ``ahead_wr_after_rd``
     - WR after a RD of another bank group (T_RTW = 30)
   * - ``ahead_after_pdx``
     - First ACT after PDX (T_XP = 17)
   * - ``ahead_after_refab``
     - First ACT after REFab (T_RFC1 = 650)
   * - ``rank_modes``
     - The two ranks of a sub-channel in different modes: after a REFab the
       first ACT comes ``T_RFC1`` later on the 1x rank and ``T_RFC2`` later on
       the 2x rank, REFsb is permitted to the 2x rank alone, and after a swap
       of the modes during a running ``T_RFC`` the bound of the new mode
       applies
   * - ``ahead_set_swap``
     - A RD waiting on T_RCD while the set changes: a longer set arrives, a
       shorter one arrives with the window open, the window closes, and the
       window closes while the RD waits
   * - ``denied_command_flagged``
     - An ACT to an open bank, expected to stop the simulation on
       ``IssueSlot0Permitted``
   * - ``column_pair_flagged``
     - Two RD to different banks in one cycle, each permitted by ``ok_o``,
       expected to stop the simulation on ``IssueSameCycle``

Results
-------

The results below are those of the ``make ci`` in the ``.ci/run`` of commit
e6cc15c (23 December 2026, 23:41 UTC), which holds the RTL of ``lmb_timing``
and its unit tests of this version. The tests ran in its ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Run
     - Result
   * - ``make lint`` (``lint-timing``: Verilator ``-Wall`` and slang on
       ``rtl/timing.f``)
     - Clean
   * - ``make elab`` (Yosys on ``lmb_top``, which holds ``lmb_timing``)
     - No latch, no combinational loop, no undriven or multiply driven net
   * - ``dv/unit/timing`` ``test_timing``: legal streams, swap window, rank
       commands and coverage
     - Every ``ok_o`` and ``ok_ahead_o`` bit matched the checker in every
       cycle, every constraint bound alone at least once, T_PD, T_ZQCAL and
       T_ZQLAT included. The two outputs agreed in 2,730 quiet cycles of
       ``limit_changes`` and 2,130 of ``swap_window`` (per sub-channel and
       slot), and the look-ahead permitted nothing after 20 and 28 bound
       changes
   * - ``test_timing_rank_modes``: ``rank_modes``
     - Every first ACT after a REFab at the ``T_RFC`` of its rank's mode and
       every ``ref_sb`` bit as expected, before and after the modes swap
   * - ``test_timing_ahead``: the six ``ahead_`` tests
     - Every first permission as expected, and every bit matched as above
   * - ``illegal_random`` (1,200 cycles)
     - Every ``ok_o`` and ``ok_ahead_o`` bit matched, and the two outputs
       agreed
   * - ``denied_command_flagged``
     - Stopped on ``IssueSlot0Permitted`` as expected
   * - ``column_pair_flagged``
     - Stopped on ``IssueSameCycle`` as expected
   * - ``dv/common/test_ddr5_timing.py``
     - 45 tests pass
   * - Line and branch coverage in ``make ci`` (``make coverage`` on the
       runs of ``make test``)
     - 95 of 95 lines and 54 of 54 branches (100.0%), ``CoverAheadGuard``
       hit 3,317 times

No formal proof covers the unit. To check that the look-ahead assertions can
fail, we ran ``small_limits_random`` once on a copy whose look-ahead permission
stage used the small-limit bits of ``ok_o`` for the rank limits, with the
testbench's own look-ahead checks removed. It stopped on ``AheadCoversNext``
in its ninth cycle.

Synthesis
---------

In ``make synth`` of ``lmb_top`` on the copy of 2026-12-23 08:38:52 UTC
(Physical design, Whole design), which holds the ``lmb_timing`` RTL from before the T_RFC bound of each rank, the
block is 318,450 cells, and no endpoint in it fails at the slow corner. The
worst setup path ending in it has +628.4 ps, from the settings of the
reconfiguration sequencer (``mem_cfg_o`` of ``lmb_cfg_seq``) into
``flag_close`` of bank group 0 in sub-channel 1.

The bank limits are copied per rank and bank group because of the way the
area script treats a net with many loads. From one set of bound registers per
sub-channel, the area script drives each bound bit to the 64 banks of the
sub-channel through a single small inverter, which then takes most of the
worst path. With a copy per rank and bank group each bit reaches only the
four banks next to it.
