Maintenance unit
================

``lmb_refresh`` decides every rank-level command of the block. It counts the
refresh debt of each rank, runs a small sequencer per rank, and offers one
command per sub-channel to the scheduler on ``maint_o``. The scheduler puts
the offered command into a free command slot and tells us on ``stat_i.grant``.
Everything the scheduler does for maintenance is in that handshake and in the
hold bits, so the scheduler itself only serves traffic.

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
     - Active settings. Per sub-channel the refresh fields of ``sc``, channel
       wide ``retired``
   * - ``traffic_en_i``
     - in
     - Traffic enabled, refresh counting runs while it is high
   * - ``setup_i``
     - in
     - Rank setup after the initialization table
   * - ``stat_i[sc]``
     - in
     - ``grant`` for the offer of this cycle, ``rank_busy`` and ``bank_open``
   * - ``timing_ok_i[sc]``
     - in
     - Timing permissions, the same vector the scheduler gets
   * - ``cmd_i[sc]``
     - in
     - Issued commands. RD and WR keep their rank out of power-down while
       their data is on its way, and the assertions check the rest
   * - ``maint_o[sc]``
     - out
     - Offer (``valid``, ``ok`` per slot, ``cmd``) and holds (``rank_hold``,
       ``bank_hold``)
   * - ``rank_stat_o``
     - out
     - ``out`` and ``asleep`` per rank (index ``2 * sc + rank``), ``ref_2x`` per
       sub-channel, ``setup_done``
   * - ``rank_2x_o[sc][rank]``
     - out
     - Refresh mode each rank is set to, from its last MRW of MR4, for the
       T_RFC and REFsb permissions of the timing unit
   * - ``scrub_valid_o``, ``scrub_ready_i``, ``scrub_o``
     - out, in, out
     - Patrol scrub requests to admission (``lmb_refresh_scrub``)

The offer
---------

Each rank has a sequencer (``lmb_refresh_rank``) that names the command the
rank needs next and whether the rank is held. The sequencer registers its
offer, so ``maint_o`` depends on ``stat_i`` only through flops, and the
scheduler's grant logic does not wait for ours within the cycle. The offer
of cycle *t* + 1 is formed in cycle *t* from the state, the debt levels and
``stat_i`` of cycle *t*. It stands only while the sequencer stays in its
state, and it is withdrawn for the cycle after a grant, when the next offer
is formed from the new state. A sequence therefore costs one cycle more per
command than the timing needs, which is well inside every refresh margin.

``maint_o.ok`` is formed in the cycle it is shown from ``timing_ok_i`` for
the registered command, so it means exactly what the scheduler's own
permissions mean: the command may go in that slot of the next cycle.

Each sub-channel shows one offer at a time. The offer shown keeps its place
until it is withdrawn, or until its command is not permitted and the other
rank's command is. A free place goes to the first rank whose command is
permitted, else to the first rank with an offer. A rank waiting out T_RFC
therefore does not block the other, and an offer that is shown with its
command permitted stays shown while the command stays permitted, so the
yield that the scheduler registered for it is not lost. A granted offer is
withdrawn for a cycle, which frees the place. An offer whose command becomes
permitted while the other rank's offer holds the place waits for that
offer's grant, and the scheduler document bounds that wait (scheduler
document, Maintenance commands).

``rank_hold`` and ``bank_hold`` come from the sequencer states and are
raised one cycle before the first offer of a sequence, so the scheduler has
stopped serving the rank by then.

The sequencer moves on when it sees ``grant``, in the cycle in which the
scheduler decides. Debt is paid at the same point. The command itself is on
``cmd_i`` one cycle later.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - State
     - Offer
   * - ``RANK_RUN``
     - Nothing. The first reason that applies, in this order, starts a
       sequence: retired and not busy (``RANK_ENTER``), refresh mode differs
       from the committed one (``RANK_MODE``), ZQ start due while the debt
       has room (see below), ``must`` (``RANK_REFRESH``, or
       ``RANK_SB_REFRESH`` for the next index in turn in same-bank mode),
       ZQ latch due, ZQ start due, ``may`` while not busy and not retired,
       self-refresh idle time reached, power-down idle time reached with no
       data of the rank on its way. With
       ``setup_i`` and no traffic it goes to ``RANK_SETUP`` once
   * - ``RANK_REFRESH``
     - Rank held. PREab while a bank is open, then REFab while ``may`` holds.
       An early refresh is given up when the rank gets busy before ``must``
   * - ``RANK_SB_REFRESH``
     - Bank index held. PREsb while a bank of the index is open, then REFsb
   * - ``RANK_MODE``
     - Rank held. PREab, REFab while debt is owed (REFsb for a single index
       when ``may`` is low), extra refreshes when leaving 2x mode with an
       odd 2x count in some index, then the MRW of MR4. Leaving 2x mode the
       debt is paid only once (see below)
   * - ``RANK_ZQ_START``, ``RANK_ZQ_LATCH``
     - Rank held. PREab, then MPC with opcode 0x05 or 0x04
   * - ``RANK_PD_ENTER``, ``RANK_POWER_DOWN``
     - Rank held. PDE, then PDX as soon as a reason to leave comes up
   * - ``RANK_ENTER``, ``RANK_ASLEEP``
     - Rank held. PREab, REFab while debt is owed, then SRE, and then
       nothing
   * - ``RANK_EXIT``, ``RANK_EXIT_MODE``, ``RANK_EXIT_REFRESH``
     - Rank held. SRX, then, if the committed mode changed during
       self-refresh, the extra refreshes that pair the 2x counts (as in
       ``RANK_MODE``) and the MRW of MR4, then the exit REFab
   * - ``RANK_SETUP``, ``RANK_READY``
     - The MRW of MR4 with traffic off, then SRE for a retired rank, and
       then waiting for traffic

In same-bank mode the indexes at ``must`` are served in turn, starting
after the index of the last REFsb, and an index already past ``must`` goes
before the others. Serving the lowest index first starves the upper ones
under a slow scheduler: the lower indexes fall due again before the upper
ones get their turn.

An MRW, and an extra refresh before it, is never offered while a due point
of the rank is less than three cycles away, so that no due point falls
between the last look at the debt and the issue. A rank is put into
power-down only once the data of its last RD and WR has passed. A counter per
rank is loaded from ``cmd_i`` with ``CL`` + 11 tCK after a RD and ``T_WR`` + 3
tCK after a WR, in whole memory cycles, and no PDE is decided while it runs.
The two extra tCK cover a command in the second slot, and the three cycles from
the decision to the PDE on the command port are margin. The power-down state is
left for any of the reasons listed in the interface specification, and
``RANK_ASLEEP`` is left when the retired bit clears, or, for self-refresh on
idle, when the rank is busy or ``sr_en`` clears. A retired rank leaves it too
when it has been busy for ``WAKE_WAIT`` (16) cycles in a row, which is
explained below. Refreshes still owed when a
rank goes to self-refresh are paid before the SRE, because after the SRX the
rank cannot be refreshed for ``T_XS`` and the ``T_RFC`` of the exit refresh.
During the rank setup ``rank_busy`` is not looked at, since nothing can be
queued with traffic off.

``rank_busy`` comes from the scheduler. It is high while requests of the rank
are queued, and for eight cycles with room in the read queue after a
retirement, which covers requests that admission let through just before the
retirement and that still wait in its push buffers.

``out`` is raised only in a cycle in which the rank enters or stays in
``RANK_ASLEEP`` with its retired bit set and ``rank_busy`` low, so a commit
that retires a rank cannot complete while requests of the rank are queued. A
rank that is already asleep when its bit arrives sees ``rank_busy`` high from
that cycle on, for nine cycles at least. We do not want to
wake an idle rank for that, so ``RANK_ASLEEP`` waits while the rank is busy,
and leaves for ``RANK_EXIT`` only once it has been busy for ``WAKE_WAIT``
cycles in a row, by which time the busy bit can only come from queued
requests. If the busy bit drops first, ``out`` rises and the rank stays
asleep. A read queue that is full for long stretches holds the scheduler's
count, and the rank may then wake with nothing queued. It serves nothing,
enters self-refresh again, and is out then. A woken rank goes through the
usual exit, serves its requests in ``RANK_RUN`` and enters self-refresh
through ``RANK_ENTER`` once it is no longer busy. A rank in power-down, or in
``RANK_PD_ENTER`` or ``RANK_ENTER``, returns to ``RANK_RUN`` when it is busy,
and a rank in the exit sequence finishes it, so these need nothing extra.

Debt and levels
---------------

Every rank has its own due-point counter, loaded while traffic is off with
one interval for rank 0 and one and a half for rank 1. It counts down four
tCK per cycle. A due point falls in a cycle when fewer than four tCK are
left, and the counter then reloads with the interval less the tCK already
spent. A new interval therefore takes effect from the next due point on.

The debt is kept per bank index, four per rank, so that same-bank refresh can
pay one index at a time. Every due point adds one to each index of the rank,
except while the rank is frozen in self-refresh, and a granted REFab pays
one from each, except the two kinds below that pay nothing. The levels are registered from the debt
after the due point and the payment of the cycle:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Level
     - Raised when
   * - ``may``
     - Every index has a debt above ``-PULLIN``, so one more REFab keeps the
       pull-in limit
   * - ``want``
     - Some index has a debt of at least 1
   * - ``must``
     - Some index has a debt of at least ``POSTPONE``, or 1 when ``POSTPONE``
       is 0

A rank is frozen from the cycle after the one in which its SRE is on the
command port to the cycle before its SRX is. The exit REFab and the extra
refreshes of a mode change pay nothing. A REFsb pays its own index.

The grant that pays the debt comes from the scheduler's arbitration of our
own offer in the same cycle, so it arrives late. We therefore form the next
debt of every index, and its levels, for each outcome from registered state:
no payment, a payment, and a mode write. The grant then only picks one of
them, and the debt adder and the level compares stay off the path from the
offer through the scheduler and back. No cycle is added, and the levels
still show a payment in the cycle after its grant.

A granted MRW of the refresh mode switches the rank's interval and reloads its
due-point counter with one interval of the new mode. Debts of at most 0
restart at 0. A positive debt counts twice in 2x mode and half, rounded up, in
1x mode. One parity bit per index counts the refreshes in 2x mode since the
last mode write, extra ones included. Leaving 2x mode, a REFab is added while
all four bits are set and a REFsb for the next odd index in turn while only
some are, until every bit is clear. A rank that slept through the change gets
the same extra refreshes in ``RANK_EXIT_MODE``, after its SRX and before its
MRW. Its debt is carried into the new mode rather than paid, so there the
extra refreshes do not wait out a due point and no paying refresh comes
between them.

An awake rank leaving 2x mode pays its debt once, until ``want`` is low, and
``mode_paid_q`` then keeps it from paying again in that change. Every REFab
flips all four parity bits, so a paying REFab after each due point would make
the count odd again, and with an interval near twice ``T_RFC`` each round of a
paying and an extra REFab would end just after the next due point, for ever. A
due point that passes after the debt was paid is instead paid by an extra
refresh still to come (a REFab while ``want`` and ``may`` hold, a REFsb while
its index owes), and what is left at the MRW is carried. The extra refreshes
and the MRW therefore wait ``T_RFC`` at most once each. While the rank pays,
a REFab is used only while every index owes (``index_pays`` low), and the
owing indexes are otherwise paid by REFsb, those with an odd count first, each
closed with PREsb on its own before the PREab of the rest of the rank. With
same-bank refresh the debts of a rank differ by index, and a REFab waits
``T_RFCSB`` after the rank's last REFsb and flips every count. With
``POSTPONE`` 0 and a 2x interval near 500 tCK that wait, or the pairing REFsb
of the indexes that did not owe and the ``T_RFCSB`` before the MRW, would let
a second due point pass, which takes an index to a debt of 2, above the limit
of 1. A PREab of the whole rank first, which waits for the slowest bank, can
likewise hold the last index of a round past its due point. A rank entering 2x
mode has no extra refreshes and still pays every due point before its MRW,
because a debt carried into 2x mode doubles.

ZQ calibration counts ticks of 1,024 memory cycles per rank from its last
ZQCal Start. After a Start the rank waits ``t_zqcal`` rounded up to memory
cycles, plus one, before it asks for the Latch. A due Start comes ahead of
``must`` in ``RANK_RUN`` while the debt has room, that is, while no index is
above ``must`` and ``POSTPONE`` is not 0, and an early refresh that has not
issued is given up for it. We do not look ahead of the due point. A refresh
sequence that began just before it runs to its REFab and delays the Start by
up to its ``T_RFC``, which the interface specification allows, and the
refresh at ``must`` that waited for the Start goes a few cycles after it.
Idle time is counted per
rank in memory cycles while ``rank_busy`` is low. While ``traffic_en_i`` is low every
debt is zero, and when it falls the sequencers return to ``RANK_RUN``,
because the DRAM is initialized again before traffic restarts.

Margin for must
---------------

A rank held on ``must`` needs at most its longest close time before the
REFab: T_WR after its last WR, T_RP after the PREab, and T_RFC of an earlier
REFab, plus four cycles of pipeline (state, offer register, grant, command
register) per command. With the reset values that is about
108 + 36 + 650 tCK against an interval of 8580 tCK (4290 tCK at the 2x rate),
so the debt never reaches ``POSTPONE + 2``.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Name
     - Checks
   * - ``RefreshDebtBelowLimit``
     - No due point takes a debt above ``POSTPONE + 1``, with the POSTPONE in
       force for the index (below)
   * - ``RefreshDebtAboveFloor``
     - No REFab or REFsb takes a debt below ``-PULLIN``
   * - ``RefreshIntervalLong``
     - The interval is at least four tCK while traffic runs
   * - ``MaintOfferPermitted``
     - ``maint_o.ok`` is the permission of the offered command
   * - ``MaintOfferKept``
     - An offer shown with an ``ok`` bit set and not granted is shown again
       in the next cycle if its command is still permitted
   * - ``RefreshNoneInSelfRefresh``
     - No REFab or REFsb on ``cmd_i`` to a rank in self-refresh
   * - ``RefreshOnePerRank``
     - At most one refresh command per rank and cycle
   * - ``a_granted_offer``, ``a_refresh_allowed``, ``a_out_drained``
     - Per rank: only an offered command is granted, a paying REFab only
       with ``may``, a retired rank asleep and out of service is not busy
   * - ``a_offer_of_state``
     - Per rank: an offer only while the rank or one of its indexes is held

The two debt assertions look at the cycles in which the debt moves, not at
its level, because a commit may narrow ``POSTPONE`` or ``PULLIN`` below a
debt that was legal when it was reached. A debt above a lowered ``POSTPONE`` is
refreshed at once, but each REFab takes T_RFC and a due point can pass before
it is paid down. ``RefreshDebtBelowLimit`` therefore keeps, per bank index,
the larger of the old and new ``POSTPONE`` until the debt is down to the new
one, and the new value from then on. For example, with ``POSTPONE`` lowered
from 6 to 1 at a debt of 5, a due point may take the debt to 6, and once the
REFabs have brought it to 1, a due point may take it to 2 and no higher. In the top-level testbench the
reset limits (4 and 4) are in force while the test's settings are written,
and idle ranks are pulled in to -4 before a commit sets, for example,
``PULLIN`` to 0.

Verification
------------

The testbench in ``dv/unit/refresh`` puts a scheduler stand-in around the
unit. The stand-in opens banks with ACT and closes them with PRE on ranks
that are busy and not held, grants an offer in a free slot when its ``ok`` bit
is set (with a settable probability, to act like a loaded scheduler), and
reports bank state and busy ranks back. It drives ``timing_ok_i`` from the
DDR5 checker of ``dv/common``, which also checks every command issued. A
refresh model written from the interface specification counts every rank's
debt at tCK precision, with the stagger and the self-refresh rules, and fails
the test if a debt passes ``POSTPONE + 1`` or a REFab takes it below
``-PULLIN``. In every cycle it also checks that a retired rank is out of
service only while it is asleep and was not busy in the cycle before. Seeds
are in ``dv/tests/cases/refresh_seeds.json``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus and checks
   * - ``lazy_1x``
     - Every rank busy for 4,000 cycles at an interval of 300 tCK: a hold
       starts only at ``must``, PREab closes the banks the stand-in opened
   * - ``policies_1x``
     - Busy and idle ranks in turn, grant probability 1, 0.5 and 0.1
   * - ``no_postpone_no_pullin``
     - ``POSTPONE`` and ``PULLIN`` at 0
   * - ``traffic_restart``
     - ``traffic_en_i`` dropped and raised four times, 2x rate
   * - ``retire_and_return_1x``, ``retire_and_return_2x``
     - Three ranks in turn are retired while busy (no SRE), then drained
       (SRE), kept asleep for up to 900 cycles, and returned to service: SRX,
       then the exit REFab as the first command, ``out`` and ``asleep`` low
       again
   * - ``same_bank_2x``
     - 2x mode with ``SAME_BANK``: REFsb per index with only that index held
       (the stand-in sends ACT to the other banks), PREsb for open banks,
       REFab pull-in on idle ranks
   * - ``mode_change_all_bank``, ``mode_change_same_bank``
     - ``MODE_2X`` toggled six times under traffic: every rank gets the MRW
       of MR4 with the new OP[4], with every debt at most 0 unless the rank
       leaves 2x mode after its debt was paid down once, an even 2x count per
       index at the MRW that leaves 2x mode, the new interval from the MRW,
       ``rank_stat.ref_2x`` following
   * - ``setup_after_reset``
     - ``setup_i`` with traffic off: MRW to every rank, SRE to the retired
       one, ``setup_done``, then, with the other ranks busy and the retired
       one not, no command to the retired rank
   * - ``power_down_and_idle_self_refresh``
     - PDE after ``pd_idle`` idle cycles, PDX on demand or refresh with
       ``t_pd``, T_CPDED and T_XP checked, then self-refresh on idle with SRX
       and the exit REFab
   * - ``power_down_after_read_data``
     - ``pd_idle`` 1 and ``CL`` 60 while the stand-in sends RDs to open banks
       and busy ranks go idle: every PDE at least ``CL`` + 9 tCK after the
       rank's last RD, and several within ten cycles of that bound
   * - ``power_down_after_write_data``
     - ``pd_idle`` 1 and ``T_WR`` 108 while the stand-in sends WRs to open
       banks: every PDE at least ``T_WR`` + 1 tCK after the rank's last WR,
       and several within ten cycles of that bound
   * - ``return_after_mode_change``
     - A rank retired into self-refresh misses two refresh-mode changes in
       turn. On each return it gets SRX, the extra refreshes that pair its 2x
       counts when it leaves 2x mode, the MRW of MR4 with the new mode and
       then the exit REFab. Every MRW that leaves 2x mode is checked for even
       2x counts, after an SRX too
   * - ``sleep_through_rate_change_all_bank``,
       ``sleep_through_rate_change_same_bank``
     - In 2x mode a rank sleeps (on idle, or retired in the same-bank case)
       with all, some or none of its 2x counts odd, misses a change to 1x and
       is woken: SRX, exactly one REFab (all odd), one REFsb per odd index
       (some odd) or nothing (none odd), then the MRW and the exit REFab
   * - ``retire_sleeping_rank``
     - The retired bit arrives with the rank's requests queued while it is
       asleep (with the busy bit rising in the same cycle or one before),
       powered down, up to eight cycles after its SRE is offered, and up to
       30 cycles after a request woke it. Each time the rank serves in
       ``RANK_RUN``, then gets SRE, is out only after it, and gets no command
       for 300 cycles. A sleeping rank busy only for the nine cycles after
       its bit stays asleep and is out at once
   * - ``zq_calibration``
     - ``zq_interval`` 1 while busy ranks refresh at ``must``: alternating
       ZQCal Start and Latch per rank, starts at least 1,024 cycles apart and
       late by at most the close, ``T_RFC`` and pipeline of one refresh under
       way, no refresh begun after a Start is due, at least one Start behind a
       refresh and one ahead of a refresh at ``must``, T_ZQCAL and T_ZQLAT
       checked
   * - ``scrub_walker``
     - Capacity 64 KB, rate 3, ready half the time: 1,100 addresses in order,
       64 bytes apart and around, at least three cycles apart, none with
       ``scrub_rate`` 0
   * - ``postpone_lowered``
     - ``POSTPONE`` 6, ``REF_TREFI`` 1,800 to 3,000, a busy rank at debt 5,
       then ``POSTPONE`` 1 a few cycles before its next due point: REFab
       back to back at T_RFC1 until the debt is 1, a due point passed with the
       debt above 2, and the new limit from then on. The refresh model holds
       the debt to the same limits as ``RefreshDebtBelowLimit``
   * - ``leave_2x_all_bank``, ``leave_2x_same_bank``
     - Busy ranks in 2x mode with the reset timing set, ``REF_TREFI``
       2,608 to 2,636, ``POSTPONE`` 1 to 4 and ``PULLIN`` 0 to 4, drawn anew
       for each of four rounds with traffic stopped between them, then
       ``MODE_2X`` cleared and set again. Every rank gets its MRW within a
       bound from the commit to the debt paid down, which counts the REFab
       of step 2 against the due points, and a bound from then on to the
       MRW, which allows the extra refreshes and the MRW one limit each. A
       debt at the MRW that leaves 2x mode is carried over halved. With
       same-bank refresh the 2x counts are mixed at the commit
   * - ``leave_2x_shorter``, ``leave_2x_near_rfc``
     - The same with all-bank refresh for ``REF_TREFI`` 2,540 to 2,590, and
       for 1,370 to 1,400 (a 2x interval 35 to 50 tCK longer than
       ``T_RFC1``) with ``POSTPONE`` 1 or 2
   * - ``leave_2x_revoked``
     - Busy ranks in 2x mode with the reset timing set, ``REF_TREFI`` 2,600
       to 2,640, ``POSTPONE`` 0 or 1, ``PULLIN`` 0 to 4 and all-bank or
       same-bank refresh drawn for each of eight rounds, then ``MODE_2X``
       cleared. Once a rank has paid its debt down and a due point has
       passed, but before its MRW, ``MODE_2X`` is set again. Such a rank
       keeps 2x mode and must write its MRW with every debt at most 0, and
       no debt may pass ``POSTPONE`` + 1. The commit waits while a rank in 2x
       mode has an MRW on offer. At least one round must catch a rank
   * - ``short_interval_changes``
     - Busy ranks with the reset timing set and ``REF_TREFI`` 1,000 to 1,340
       (a 2x interval between ``T_RFC2`` and ``T_RFC1``), ``POSTPONE`` 1 to
       4 and all-bank or same-bank refresh drawn for each of four rounds. 1x
       mode is committed while some rank owes ``POSTPONE`` in 2x mode, then
       2x mode while some rank owes ``POSTPONE`` in 1x mode. No debt may pass
       ``POSTPONE`` + 1, and ``rank_stat_o`` must show the new mode within
       5,000 memory cycles. The checker that grants the commands times each
       rank by its own mode, and the bench checks ``rank_2x_o`` against the
       last MR4 write of each rank
   * - ``refresh_in_self_refresh_flagged``
     - A REFab on ``cmd_i`` to a rank in self-refresh, expected to stop the
       simulation on ``RefreshNoneInSelfRefresh``

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Run
     - Result
   * - ``dv/unit/refresh`` (ten test groups and the flagged case), in the
       ``make test`` of the ``.ci/run`` of commit e6cc15c
     - All pass
   * - Line and branch coverage in the ``make ci`` of the same run
       (``make coverage`` on the runs of ``make test``)
     - 114 of 115 lines (99.1%) and 143 of 144 branches (99.3%). Not reached:
       a ZQCal Start that falls due while no refresh has room, and the
       saturation of the debt
   * - ``make pnr PNR_TOPS=lmb_refresh``, full size, source copy of
       2026-12-23 23:10:52 UTC (Physical design, Layout results)
     - 13,048 cells from synthesis and 15,420 after layout, every net routed,
       no DRC violation. Worst setup slack +52.7 ps at the slow corner, from
       ``timing_ok_i`` to ``maint_o``, and +195.9 ps between two registers in
       the data-due counter of a sub-channel. Worst hold slack +12.6 ps at the
       fast corner, from ``cfg_i`` into that counter
   * - ``make synth`` of ``lmb_top``, slow corner, before layout, source copy
       of 2026-12-23 08:38:52 UTC (commit 5362aba, before the changes of
       refresh-mode handling)
       (Physical design, Whole design)
     - 12,585 cells in the block and no failing endpoint. The worst setup
       path ending in the block has +394.3 ps, from the offer of rank 0
       (``offer_o``) into the level register (``levels_q``) of sub-channel 1
   * - ``make synth SYNTH_TOPS=lmb_refresh``, slow corner, before layout, on
       the ``lmb_refresh`` RTL of commit 201de48, before the retirement wake
       and the pairing after SRX
     - 12,854 cells and no failing endpoint. The worst setup path has
       +145.2 ps, from ``cmd_i`` into the data-due counters (``quiet_q``) of
       sub-channel 0, and the worst through the offer choice +224.0 ps, from
       ``timing_ok_i`` to ``maint_o``

Commit e6cc15c holds the ``lmb_refresh`` RTL and unit tests of this version,
and the source copy of the layout holds its RTL. The two synthesis rows are
of earlier RTL.
