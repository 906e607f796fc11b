Command scheduler (lmb_sched)
=============================

``lmb_sched`` turns the queued requests of each sub-channel into DDR5
commands. Every memory cycle it may issue two commands per sub-channel, one in
tCK phase 0 and one in phase 2, and at most one of them is a column command.
We pick one column command among the row hits and one ACT or PRE among the
other banks, or the maintenance command offered by ``lmb_refresh`` in place
of the latter, and register both into ``cmd_o``. The pick takes three cycles
after the read or write mode is chosen, described under `Pipeline`_. A request
of several bursts goes through the pick once, and its later bursts follow from
the issue stage at the DRAM's own spacing (see `Burst chain`_). The two
sub-channels are independent copies of ``lmb_sched_sc``. It holds one module per
stage (``lmb_sched_cand`` for the mode and candidate stages, ``lmb_sched_pick``
and ``lmb_sched_issue``), keeps its open-row table in ``lmb_sched_bank`` and its
command checks in ``lmb_sched_check``.

Pick
----

Stage one runs in the queues (see the queues document) and leaves one winner
per bank and class. Stage two runs here. A winner whose bank is open on its
row is a column candidate, a winner whose bank is closed is an ACT candidate
and a winner whose bank is open on another row is a PRE candidate. A
candidate must also pass the timing permissions, the bypass rules below and
the refresh blocking of its rank. Among the column candidates, and separately
among the ACT and PRE candidates, the pick takes:

#. An overdue entry (timeout expired for reads, urgent for write slots).
#. Then the highest QoS class, where ``QOS_MAP`` maps the priority to a class.
#. Then the oldest entry, from the queue's age matrix.

Row hits come first by construction, because they have a command slot of
their own. The column command goes into slot 0 when its permission for phase
0 is set and into slot 1 otherwise. The second command takes the other slot,
or slot 0 when there is no column command.

Pipeline
--------

Stage two is split over three memory cycles, after the read or write mode has
been registered, so that each cycle holds one wide mux or compare tree. The
candidate stage chooses the class and orders the candidates, the pick stage
looks up their permissions and takes the best one, and the issue stage checks
that pick against the permissions of its own slot and builds the command.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Work
   * - *t* - 1
     - Mode stage. We decide whether reads or writes are served (see
       `Read and write mode`_) and register the mode once per entry, so that
       no single register drives every candidate.
   * - *t*
     - Candidate stage. For every entry of the class being served that is its
       bank's winner, we register whether it is a column candidate or an ACT
       or PRE candidate, from the bank state in the queue, its bank, and which
       other entries outrank it. An entry outranks another when its rank level
       is higher (a scrub read lowest, then the QoS classes, then the same
       classes overdue), or when the levels are equal and it is older.
   * - *t* + 1
     - Pick stage. Each candidate is checked against ``timing_ahead_i``, the
       holds of maintenance, the yield (see `Maintenance commands`_), the
       picks and the burst chain in the issue stage and, for a write, the
       ready level of its slot, and a PRE candidate against the kept rows
       (see `Kept rows`_). We take the candidate that no other candidate
       outranks, once among the column candidates and once among the ACT and
       PRE candidates, and register both picks as one-hot vectors.
   * - *t* + 2
     - Issue stage. We read the picked entries from the queues, form the
       burst, check both picks and the burst chain against ``timing_ok_i`` for
       both slots of cycle *t* + 3 and against the bypass rules, add the
       maintenance offer or an idle precharge, place the commands in their
       slots and register them.
   * - *t* + 3
     - The commands are on ``cmd_o``, and ``s2q_o`` reports them to the queues
       from the same register. The queues and the bank table take them at
       the end of the cycle.

The registers between the stages are listed below. Every one of them is reset.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Register
     - Stage
     - Contents
   * - ``drain_q``, ``stretch_q``
     - mode
     - A write drain is running, and the cycles since it last started or ended
   * - ``read_hit_bank_q``, ``write_hit_bank_q``
     - mode
     - Banks whose winner of the class is a row hit, for the mode stage and,
       as ``hit_waiting``, for the pick stage and the idle precharge
   * - ``mode_q``, ``bank_mode_q``
     - mode
     - Writes are served, one copy per entry and one per bank
   * - ``finish_q``
     - mode
     - The class is served for the hits of its kept rows alone, one copy per
       entry
   * - ``col_cand_q``, ``row_cand_q``
     - candidate
     - Column candidates and ACT or PRE candidates, one bit per entry
   * - ``cand_open_q``, ``cand_scrub_q``
     - candidate
     - Bank open and scrub read, one bit per entry
   * - ``cand_write_q``, ``bank_write_q``
     - candidate
     - Writes are served, one copy per entry for the class of each pick and
       one per bank for the permission lookups of the pick stage
   * - ``read_bank_q``, ``write_bank_q``
     - candidate
     - Bank of every read entry and every write slot, for the lookups of the
       pick and issue stages
   * - ``beaten_q``
     - candidate
     - ``beaten_q[i][j]`` is set when entry *j* outranks entry *i*
   * - ``col_rd_q``, ``col_wr_q``, ``row_rd_q``, ``row_wr_q``
     - pick
     - The column pick and the ACT or PRE pick, one-hot, per class
   * - ``chain_q``, ``chain_write_q``, ``chain_index_q``, ``chain_entry_q``
     - issue
     - The burst chain: its class and entry, and a copy of the entry with the
       halves issued so far
   * - ``cmd_q``, ``dec_q``, ``yield_q``
     - issue
     - Commands on ``cmd_o``, the decisions reported on ``s2q_o`` and the
       maintenance yield per rank
   * - ``ccd_s_met``, ``ccd_l_met``, ``rank_turn_met``, ``rrd_s_met``,
       ``rrd_l_met``, ``wtr_rank_met``, ``wtr_s_met``, ``wtr_l_met``,
       ``rtw_met``
     - settings
     - Which spacing limits the gap from a command on ``cmd_o`` to the later
       slot of the cycle after next meets, per slot of that command

The per-bank mode copies exist because the pick stage looks up the
permissions of every bank with the mode of that bank. Every copy holds the same
value, and ``a_mode_copies_equal`` checks that. The write slot of a sub-channel
is the entry of the same index in its write queue, so the code indexes the slot
vectors by entry. ``lmb_sched_sc`` stops the elaboration with an error when the
queue depth and the number of write slots differ.

``timing_ok_i`` during cycle *n* permits an issue in cycle *n* + 1 and counts the
commands on ``cmd_o`` up to cycle *n* - 1. The issue stage is the cycle before
its commands are on ``cmd_o``, so it reads exactly the permissions that apply to
them and checks the bypass rules against ``cmd_o``. Every limit is therefore
met exactly. The pick stage reads ``timing_ahead_i`` (``ok_ahead_o`` of
``lmb_timing``), which during cycle *n* permits an issue in cycle *n* + 2 and
counts the same commands as ``timing_ok_i``. Its picks issue in *n* + 2, so the
permissions are for the right cycle, but they count neither the commands on
``cmd_o`` nor the picks in the issue stage. Against the picks in the issue
stage the pick stage applies the bypass rules (they will be on ``cmd_o`` in the
cycle before its own picks). Against ``cmd_o`` it keeps out the column commands
and ACTs that the command there holds off for both slots of the cycle after
next. The later slot of that cycle is 10 tCK after slot 0 and 8 tCK after slot
1, and we compare the limits of the set in force with that gap:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command on ``cmd_o``
     - Limits compared for a candidate
   * - RD or WR
     - a column of the same direction: T_CCD_L or T_CCD_L_WR in its bank
       group, T_CCD_S in the other groups of the rank, T_RTR_RANK or
       T_WTW_RANK in the other rank
   * - WR
     - a RD: T_WTR_L in its bank group, T_WTR_S in the other groups of the
       rank, T_WTR_RANK in the other rank
   * - RD
     - a WR: T_RTW
   * - ACT
     - an ACT to the same rank: T_RRD_L in its bank group, T_RRD_S in the
       others

For example, a WR of rank 0 in slot 0 of cycle *n* lets the pick stage of
cycle *n* take a RD of rank 1 while T_WTR_RANK is 10, and the RD issues in slot
1 of *n* + 2, 10 tCK after the WR. Behind a WR in slot 1 the same RD is picked a
cycle later and issues in slot 0 of *n* + 3, again 10 tCK after the WR. The
comparisons are registered from ``cfg_i`` and leave out the previous set of a
swap, since a wrong guess only costs a dropped pick. A pick that the issue
stage refuses is dropped, and the entry becomes a candidate again two cycles
later.

Queue state, the bank table and ``timing_ok_i`` count the commands on ``cmd_o``
up to the cycle before, so the stages cover the rest:

* The candidate stage leaves out every entry of a bank that has a command on
  ``cmd_o`` now, a pick in the issue stage or a burst chain, because its queue
  state does not show their commands yet. A rank-level command leaves out the
  whole rank.
* The pick stage leaves out the banks that have a command on ``cmd_o`` in its
  own cycle (an idle precharge or a maintenance command decided in the cycle
  before), the banks of the picks in the issue stage, which are its own picks
  of the cycle before, and the bank of the burst chain.
* The issue stage reads the picked entries as the queues hold them in its own
  cycle. No command of their banks can be on its way, so the entries are the
  same ones that the candidate stage saw.

Two commands to one bank that pass the pick are thus at least four memory
cycles (16 tCK) apart. Only the bursts of a chain come closer.

A command is on ``cmd_o`` one cycle later than with a two-cycle stage two. A
command that waits for a limit issues in the first slot that the limit allows,
because the pick stage sees the permission for the cycle in which its pick
issues. For example, an ACT in slot 0 is on ``cmd_o`` in cycle 10. The queue
sets the hit bits of the bank's entries at the end of cycle 10, stage one
registers a row hit as the bank's winner at the end of cycle 11, and the
candidate stage registers it at the end of cycle 12. With T_RCD = 36 the first
RD may issue in slot 0 of cycle 19, and ``timing_ahead_i`` first permits it in
cycle 17. The pick stage picks it then, the issue stage finds it permitted for
slot 0 of cycle 19, and the RD is on ``cmd_o`` in slot 0 of cycle 19.

``lmb_timing`` drives ``ok_ahead_o`` from ``ok_o`` so far, which permits a
cycle too early for the pick stage. With it, a command that waits for a limit
issues one memory cycle after the limit allows, as before this port existed.
No limit is broken, because the issue stage checks ``timing_ok_i``.

Burst chain
-----------

A column pick that is not its entry's last burst stays in the issue stage as a
burst chain. The chain keeps a copy of the entry with the halves issued so far,
because the queue takes the halves from ``s2q_o`` a cycle after the burst is on
``cmd_o``. In every later cycle the issue stage checks the entry's next burst
against ``timing_ok_i`` like a pick and issues it in the first slot that is
permitted, without a new pass through the candidate and pick stages. At the
reset timing the bursts of a 256-byte read are 12 tCK apart (T_CCD_L of 11,
rounded to the slots) and those of a 256-byte write 44 tCK apart (T_CCD_L_WR).

The chain goes first when its burst is permitted, and a pick in the issue stage
beside it is dropped. While the chain waits for its spacing, the pick stage
keeps picking other banks, and those picks may use the column slot. Behind a
RD of the chain, a RD to another bank group is permitted 8 tCK later and the
chain's next RD 8 tCK after that, so the two can alternate on the data bus. A
chain that held the column slot for its whole length would leave the bus idle
for 4 tCK between reads and, behind T_CCD_L_WR, for 36 tCK between writes. The
chain's bank gets no ACT, PRE or idle precharge while the chain runs, and the
idle precharge offers another bank instead.

Only one chain runs at a time. A pick that issues beside a running chain issues
one burst and is dropped, and its entry passes the pick again for the next
burst. The chain ends with the entry's last burst. It stops earlier, and its
entry is served through the pick again, when the traffic enable falls, a rank
or bank hold of maintenance or the yield reaches its bank, the scrub hold
reaches a scrub read, a write slot loses its ready level, or the mode stage
turns to the other class. The last rule keeps a chain from waiting for good,
for example a WR behind a stream of RD that T_RTW holds off, while its bank is
kept from both classes. Every burst of a
chain is still checked against ``timing_ok_i``, the bypass rules and the
assertions of ``lmb_sched_check``, and the queue takes it from ``s2q_o`` like
any other burst.

The next request to the same bank cannot follow at the same spacing. Stage one
of the queue registers the bank's next winner from the state after the
previous entry is removed, and the new winner then passes the candidate, pick
and issue stages, so separate row hits to one bank are 20 tCK apart.

A request of up to 256 bytes is one entry. It issues one burst per 64-byte
half that it touches, lowest half first: BL16 when both sectors of the half
are part of it, BC8 with C3 set to the sector otherwise. A write slot issues
one burst per half with any mask bit set. ``last`` is set on the final burst,
and that burst removes the entry.

Read and write mode
-------------------

Each cycle serves either reads or writes, decided in the mode stage from the
queue state of the cycle before the candidate stage. Writes are served when
any of these holds and at least one write slot of the sub-channel is ready:

* A drain is running. It starts when the sub-channel holds ``WATERMARK`` high
  slots or more and ends when it holds the low mark or fewer.
* ``slot_starved_i`` is set for the sub-channel.
* A slot of the sub-channel is urgent.
* No read is ready.

A drain whose writes all wait, for example on older reads of their own blocks,
serves reads in the meantime, so the reads that the writes wait for can issue
and the drain cannot deadlock. Only the class being served gets ACT and PRE
commands.

A mark above the number of write slots acts as that number, so on a build
with 8 slots the reset marks 8 and 24 both act as 8. When the marks meet or
cross, the drain ends one slot below the high mark instead of at the low mark.
A drain also runs for at least 16 cycles once started, and a new one starts no
sooner than 16 cycles after the last one ended. Without that, marks that meet
would start and end the drain in alternate cycles, and the class served would
change every cycle. With marks 8 and 8, for example, a drain starts at 8 slots,
serves writes for at least 16 cycles and ends at 7 slots or fewer, and reads
are then served for at least 16 cycles unless a rule above serves writes. A
high mark of 0 gives a drain that never ends.

The misses of a bank whose row is kept for a row hit of the other class (see
`Kept rows`_) do not count as ready for the mode choice. They cannot go
before that hit, and otherwise an urgent slot, say, could serve writes for good
while their PRE waits for a RD that only the read class can issue. While any
such miss of the class chosen by the rules above is ready, we serve the other
class instead, with column commands only, so that its kept hits take their
column commands and no new row is opened for it. A drain that ends with rows
opened for writes that have not yet had their WR, for example, turns to reads
only once those WR have issued. Otherwise the reads of those banks would wait
for the next drain.

Page policy
-----------

.. list-table::
   :header-rows: 1

   * - Policy
     - Precharge
   * - closed (default)
     - Auto-precharge on the last burst of a request, unless another queued
       entry of the same class hits the row
   * - open
     - PRE when the bank's winner misses the open row
   * - idle timeout
     - PRE when the bank's winner misses, or after ``PAGE_POLICY`` idle
       memory cycles without a command to the bank

Under the closed policy a bank left open because a queued row hit was
expected is closed by the idle timeout as well.

Stage one prefers an overdue request or an urgent write slot over the row hits
of its bank and keeps it as the winner until its last burst has issued, so the
row hits behind it are held and the request cannot be starved by them.

Kept rows
---------

A row that has had no column command since its ACT is kept open while a row
hit of either class waits for it. The hit is the registered winner of its bank
in its class, and a scrub read does not count. A kept bank gets no PRE from
the ACT and PRE pick and no idle precharge, whatever the page policy. The bank
table holds a fresh bit per bank for this, set by the ACT and cleared by the
first RD or WR to the bank or by its closing. Maintenance is not bound by the
rule, so PREab and PREsb for refresh, self-refresh or a mode write close the
bank as before, and the hit gets its row again after the maintenance command.

The reason is T_RCD. Any T_RCD at or above the device's own is legal, so a PRE
can be permitted (after T_RAS) before the RD or WR of the row that the ACT
opened. Without the rule, a miss of the other class could close the bank in
that gap, the hit's class opens it again, and the bank can go on like that
with no column command at all. With it, every ACT is followed by a column
command before the pick closes the bank, unless no hit waits for the row. For
example, with T_RCD 80, T_RAS 71 and both classes waiting on one bank, a read
miss of row B and a write to row A alternate ACT, RD or WR, and PRE, instead
of ACT and PRE of one row for good.

Progress follows from the rules above. A kept hit that is the winner of its
class takes its column command as soon as its class is served and T_RCD has
passed, because within its bank only an urgent entry of its own class can
replace it as winner, and then the row is no longer kept for that class. The
misses it holds back do not count for the mode choice, so the mode cannot stay
on their class for want of them, and while they wait the mode turns to the
hit's class. A hit held back by a rank or bank hold does
not count for the mode choice either, and maintenance closes its bank. Timeouts
and urgent slots order the entries as before. An overdue miss of the same
class becomes the winner, the row is then kept only for a hit of the other
class, and once that hit has taken its column command the PRE for the overdue
entry goes ahead.

Bank table and bypass rules
---------------------------

The scheduler keeps the open row of every bank and updates it with the
commands it decides: ACT opens, PRE, PREab and an auto-precharging burst
close. The table is passed to the queues, which keep the row-hit bits of
their entries in step with it.

The timing permissions ``timing_ok_i`` count the commands up to the previous
cycle, so the issue stage also checks every pick against the commands on
``cmd_o`` now. In the next cycle there is no column command after a column command, no ACT
to a rank that has an ACT now, no command to a bank that has a command now,
and nothing to a rank that has a rank-level command now. Within one cycle
there is at most one column command, one command per bank and one ACT per
rank, and a rank-level command is the only command to its rank.

The table is updated from the commands on ``cmd_o``, in step with the queues.
``s2q_o.bank_open`` and ``s2q_o.bank_row`` count the commands up to the
previous cycle, while ``stat_o.bank_open`` and the checks of
``lmb_sched_check`` also count the commands on ``cmd_o`` now.

Maintenance commands
--------------------

Refresh, self-refresh and the other rank-level commands are decided by the
maintenance unit (see the maintenance document), which offers at most one of
them per cycle on ``maint_i`` and holds ranks and bank indexes with
``rank_hold`` and ``bank_hold``. When the offer is valid and its ``ok`` bit is
set for either slot, we register a yield for its rank, and from the next
cycle on the pick and issue stages give that rank no column command, ACT, PRE
or idle precharge. The issue stage drops a pick of the rank that it holds.
The offer is granted only while the yield of its rank is set, so its
permission bits never reach the pick. The yield is decided from the
offer and permission of the previous cycle, and the grant costs one cycle for
it.

The rank is kept free because a rank-level command needs its rank to itself in
its own cycle and the one before. Under same-bank refresh the other bank
indexes of the rank keep serving, and without this rule a stream of row hits
to them, one column command every other cycle, would hold a REFsb off for
good. An offer that is permitted from cycle *t* on is granted in cycle
*t* + 1, or in *t* + 2 when the rank has a command on ``cmd_o`` in *t* + 1.
PDX and SRX need no yield, because a rank in power-down or self-refresh has
no other permission, so they are granted in cycle *t* when the rank has no
command on ``cmd_o``.

These bounds run from the cycle in which the offer is shown with its command
permitted. The maintenance unit keeps an offer shown while its command stays
permitted, so for an offer that is shown when its command becomes permitted
they run from its first permitted cycle. An offer whose command becomes
permitted in cycle *t* while the other rank's offer holds the place waits for
that offer's grant. The offer holding the place has its yield from the cycle
after it began to be shown with its command permitted, and its rank gets no
command on ``cmd_o`` from the cycle after that, so it is granted at most two
cycles after it began. It is withdrawn in the cycle after its grant. The
waiting offer is therefore shown with its command permitted by cycle *t* + 3,
and is granted from there as above. Once its command is permitted, a rank's
offer thus waits for at most one grant of the other rank and at most three
cycles, as long as its command stays permitted.

For example, let both ranks hold a REFab offer with every bank closed, rank 0
shown, and both commands permitted from cycle *t*. Rank 0 gets its yield in
*t* + 1 and is granted there, because its rank is held and has nothing on
``cmd_o``. Its offer is withdrawn in *t* + 2, so rank 1 is shown with its
command permitted, gets its yield in *t* + 3 and is granted there. Its REFab
is on ``cmd_o`` in *t* + 4, two cycles later than an offer shown alone. The
third cycle of the bound is spent only when the offer holding the place waits
behind a command of its own rank on ``cmd_o``, as a PREsb or REFsb can.

A granted command goes into slot 0 when its ``ok`` bit for slot 0 is set, else
slot 1, and ``stat_o.grant`` is raised in the same cycle. The column command
of that cycle takes the other slot when its permission allows, else it is
dropped and picked again later.
The grant does not depend on the pick, so it reaches ``lmb_refresh`` from
registers through a few gates. A granted command is a rank-level command, so
the rank gets nothing else in that cycle and, through the bypass rules, in the
next.

A held rank gets no ACT, RD or WR, and no PRE for a row miss or an idle
timeout either, so its banks change only through the offered PREab. A held
bank index (every bank group, one bank address) gets no ACT and no column
command. Entries of held banks do not count as ready for the read or write
mode choice, so that a drain does not hold the other rank's reads for a whole
refresh.

``stat_o.rank_busy`` is set for a rank while any read entry or write slot of
it is queued, and for eight cycles with room in the read queue after its
retired bit rises. Requests admitted just before a retirement can still wait
in the push buffers of admission (four reads and four write slots per
sub-channel), and reads leave them only while the read queue has room. A
retired bit that rises before traffic starts comes from the commit after a
datapath reset, when nothing can have been admitted, so it does not start the
eight cycles. A rank retired at reset therefore gets exactly one MRW and then
SRE in the rank setup.
``stat_o.bank_open`` is the bank table with the commands on ``cmd_o`` now,
that is with the decisions of the previous cycle.

For example, in ``test_retire_during_drain`` the rank is retired while a
drain runs, with reads and write slots of it queued. We serve them under the
normal pick rules, the maintenance unit then offers PREab and SRE, and
after two refresh intervals of silence the bit is cleared and the rank gets
SRX, the exit REFab and then requests again.

Scheduling settings
-------------------

The page policy, page idle time, water marks and QoS map of a sub-channel are
read from ``cfg_i.sc[sc]`` only in the cycle of the decision that uses them,
and the sequencer changes them all in one cycle. Every decision is therefore
taken on one set of settings. A drain that is running when the water marks
change ends by the rules of `Read and write mode`_ under the new marks.

Patrol scrub reads
------------------

A read entry with ``scrub`` set ranks below every other candidate of its
class: it is picked only when no other read can take the column or the
ACT and PRE pick, its QoS class is ignored and it is never counted as
overdue. Its RD carries ``dram_cmd_t.scrub``. While ``scrub_hold_i`` is high
in a cycle, no scrub read takes the column pick of that cycle, whose RD would
be on ``cmd_o`` two cycles later. The issue stage checks the hold again in its
own cycle and drops a scrub pick while it is high, so a scrub RD picked just
before the hold rose (as it does when ``SCRUB_RATE`` is raised) is kept back
and picked again later. Its ACT or PRE is not held.

Other behavior
--------------

Nothing issues while ``traffic_en_i`` is low. ``idle_o`` is high, one cycle
late, when both sub-channels have nothing queued, no push waiting and no
command on ``cmd_o`` or decided for the next cycle.

Assertions in ``lmb_sched_check`` check the commands of each cycle: one column
command at most, one command per bank, one ACT per rank, rank-level commands
alone, the bypass rules, the timing permission of every command in its slot,
bank state (ACT to a closed bank, RD and WR to the open row, PRE to an open
bank, REFab, REFsb, SRE, MRW and MPC with the banks they cover closed), no ACT
or column command to a held rank or bank index, nothing but SRX to a rank in
self-refresh and nothing but PDX to a rank in power-down, and that every
rank-level command is the granted offer.

Limitations
-----------

* The eight-cycle wait for the push buffers of admission depends on their
  depth of four. A deeper buffer needs a longer wait.
* The queued requests of a retired rank get no preference, so under load
  its self-refresh entry can take a thousand cycles or more.
* At most one ACT or PRE is issued per cycle, even when both slots are free.
* The auto-precharge decision looks only at queued entries of the same class.
* The permissions of the pick stage count neither the commands on ``cmd_o``
  nor those of the issue stage. A pick that the issue stage refuses, for
  example an ACT that T_FAW holds back, leaves its command slot empty, and the
  pick stage of that cycle has already kept a second column or a second ACT of
  the rank out behind it.
* Separate requests to one bank are at least five memory cycles (20 tCK)
  apart, because stage one of the queue picks the bank's next winner only
  after the previous entry has been removed. Only one burst chain runs at a
  time, and a pick that issues beside it waits for the pick again for each
  burst.
* An idle precharge is decided from idle counters that count the commands on
  ``cmd_o``, and issues two cycles after the bank has reached ``PAGE_POLICY``
  idle cycles at the earliest.
* A kept row waits for its hit's column command, however long the column
  pick passes that hit over for others of higher rank level, so the other
  class's misses of the bank wait as long. A read hit becomes overdue when its
  timeout expires, so only a read without a timeout can keep them waiting
  without bound, behind a steady stream of column commands of higher level.

Verification
------------

``dv/unit/sched`` runs ``lmb_queues``, ``lmb_sched`` and ``lmb_refresh``
together, starting every test with the rank setup (``setup_i`` high until
``setup_done``), with either ``lmb_timing`` or a Python timing model that drives
``timing_ok_i`` and ``timing_ahead_i`` from the command history by the same
contracts (the model knows self-refresh and T_XS, and leaves power-down out).
Python stand-ins push reads and write slots and drive the slot levels. A refresh model counts the
due points of every rank as the interface specification states them, with
the stagger and the self-refresh rules, and fails the test when a debt passes
``POSTPONE + 1`` or a REFab takes it below ``-PULLIN``. A DDR5 checker
written from the timing table of the interface specification compares every
command with the recent ones pair by pair, tracks bank state and fails the
test on any violation. A scoreboard checks every burst against its request
(bank, row, column, BL16 or BC8, tag, last flag), that a read never issues
before the last WR of the slot it waits for, that a WR issues only while its
slot is ready, and that every request completes. The checker also fails SRE
with a bank open or within T_RP of its closing, any command other than SRX to
a rank in self-refresh, and any command within T_XS of an SRX. Seeds are in
``dv/tests/cases/sched_seeds.json``. The admission stand-in reuses a write
slot from the cycle after its last WR is on ``cmd_o``, because the queue drops
the slot at the end of that cycle.

Each test below is a pytest node of its own, once with the Python timing model
and once with ``lmb_timing``, for example
``test_sched.py::test_sched_model_timing[test_random_mix_open]``, so that the
nodes can run on different workers.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``test_read_bandwidth``
     - Random 64-byte reads over all banks of both ranks, queues kept full,
       data-bus occupancy over cycles 2,000 to 20,000 at least 70% per
       sub-channel
   * - ``test_read_bandwidth_admission_rate``
     - The same with at most one new read per cycle for both sub-channels
   * - ``test_mix_bandwidth``
     - Random 64-byte reads and writes, two reads to one write, occupancy over
       the same window at least 60% per sub-channel
   * - ``test_refresh_at_limit_row_hits``
     - Open page, 3,000 row hits to one bank of rank 0, ``REF_TREFI`` 1200,
       ``POSTPONE`` 1: at least five REFab to the rank, each within 80 cycles
       of the rank being held, no hold longer than 80 cycles and no ACT or RD
       to the rank while it is held. A hold may end without a REFab, because
       an early refresh of the idle rank gives way to the reads that arrive
   * - ``test_same_bank_row_hits``
     - 2x mode with ``SAME_BANK``, ``REF_TREFI`` 2400, ``POSTPONE`` 1, row hits to
       two banks of rank 0 in bank indexes 1 and 3: at least four REFsb per
       index, each within 80 cycles of its index being held, no ACT or RD to
       the held index in between, and RD to the other index meanwhile
   * - ``test_scrub_read_last``
     - A scrub read of priority 3 queued before 16 host reads of priority 0
       to four other bank groups issues after all of them, with
       ``dram_cmd_t.scrub`` set
   * - ``test_scrub_hold_after_pick``
     - A scrub read to a closed bank with ``scrub_hold_i`` high for one
       cycle, at each of the four cycles up to its unheld RD in turn. A hold
       in the pick or the issue cycle moves the RD later, one in the cycle
       before the pick or in the RD's own cycle does not
   * - ``test_expired_behind_row_hits``
     - A read with timeout 1 to another row of a bank serving row hits issues
       within 60 cycles of becoming overdue, and no row hit of that bank
       issues ahead of it
   * - ``test_drain_waits_for_reads``
     - Writes above the high mark that wait for reads of their blocks: the
       reads issue, then the writes, with no deadlock
   * - ``test_full_queues``
     - 64 reads per sub-channel and all 64 slots queued with traffic disabled,
       no command, then everything completes and ``idle_o`` rises
   * - ``test_retire_during_drain``
     - Open page, water marks 4 and 12, random reads and writes to both ranks
       of both sub-channels. Rank 1 of sub-channel 0 is retired while a drain
       runs with reads and write slots of it queued. Every request of the
       rank queued at that point finishes before its SRE, WR of the rank
       follow the retirement, PREab comes between its last burst and SRE, and
       nothing else but PRE, PREab or REFab. After the SRE the rank gets no
       command over two refresh intervals while the other rank gets RD, WR
       and REFab. Then its bit is cleared: SRX within 100 cycles, the exit
       REFab next, and new reads and writes to the rank complete
   * - ``test_retired_at_reset``
     - Rank 0 of sub-channel 1 is retired before traffic starts. The rank
       setup gives it the refresh-mode MRW and SRE before ``traffic_en_i``,
       it gets no other command, and every read to the other ranks completes
   * - ``test_retire_with_push_waiting``
     - The read queue of sub-channel 0 is full of rank 0 reads, and a read
       of rank 1 waits at the push port when rank 1 is retired. The read is
       queued and issues before the rank's SRE
   * - ``test_burst_chain``
     - Eight 256-byte reads and then six 256-byte writes to one bank and row,
       closed page: every burst after the first of a request issues in the
       first slot that the timing model permits after the burst before it,
       12 tCK later for reads and 44 tCK for writes (T_CCD_L and T_CCD_L_WR
       rounded to the slots)
   * - ``test_chain_class_change``
     - Open page. A 256-byte write of rank 0 starts its bursts while no read
       waits, then 400 row hits of rank 1 arrive with an overdue row hit to
       the write's bank among them, which issues within 60 cycles of being
       queued
   * - ``test_refresh_chain_hold``
     - Open page, ``REF_TREFI`` 1200, ``POSTPONE`` 1, 256-byte row hits to one
       bank of each rank of sub-channel 0, so that refreshes fall due while
       burst chains run: at least eight REFab per rank, each within 49 cycles
       of its rank being held, no hold longer than that, no ACT or RD to a
       held rank, and at least one read with bursts on both sides of a hold.
       The bound is T_RAS and T_RP (27 cycles) and three cycles of offer,
       yield and grant for each of PREab and REFab, with half of that added
       as margin
   * - ``test_same_bank_chain_hold``
     - 2x mode with ``SAME_BANK``, ``REF_TREFI`` 2400, ``POSTPONE`` 1,
       256-byte row hits to bank indexes 1 and 3 of rank 0: at least eight
       REFsb per index, each within 75 cycles of its index being held, no ACT
       or RD to the held index, RD to the other index meanwhile, and at least
       one read with bursts on both sides of a hold. The bound is that of
       ``test_refresh_chain_hold`` with T_RRD_SB added
   * - ``test_chain_streams``
     - Open page. 32 row-hit reads of 256 bytes over the eight bank groups of
       rank 0, then 32 writes of 256 bytes, one to each closed bank of rank 1,
       queued with traffic disabled and served by a drain (water
       marks 2 and 8). Data-bus share of each stream, from its first burst to
       the end of its last, at least 93.8% for the reads and 85.5% for the
       writes. Eight bank groups let T_CCD_S fill the bus, so the floors
       allow only for the end of a stream, where the last request's three
       later bursts can be left alone at T_CCD_L or T_CCD_L_WR (12 and 44
       tCK), and then take five points off as margin
   * - ``test_turnaround_other_rank``
     - Open page, water marks 2 and 10, the banks of both ranks opened first.
       Twelve writes of rank 0 and eight row hits of rank 1 are queued with
       traffic disabled, the drain runs first, and the first RD issues
       T_WTR_RANK (10 tCK) after the last WR, in the first slot the timing
       model permits
   * - ``test_limit_bound_first_slot``
     - Open page. Four single reads to closed banks each issue their RD in the
       first slot T_RCD allows after their own ACT, and after a drain of rank
       0 writes the first RD of rank 0 issues in the first slot T_WTR_S
       allows, both by the timing model
   * - ``test_column_waits_for_offer``
     - Open page, 2x mode with ``SAME_BANK``, ``REF_TREFI`` 1200 and T_PPD
       raised to 10. 256-byte row hits to the eight bank groups of rank 0 run
       as burst chains while 64-byte row misses to every bank index of rank 1
       keep PREs coming, so that a PRE of rank 1 moves a PREsb into slot 1.
       Every granted offer meets the grant bound of the timing model, at least
       one grant takes the only slot in which the next burst of a partly
       issued read is permitted (cover ``c_column_waits_for_offer``), and
       every such read issues its four bursts in order
   * - ``test_marks_meet_closed``, ``test_marks_meet_open``,
       ``test_marks_meet_idle``
     - T_RCD 80, T_RAS 71 and T_RC 107, water marks 8 and 8, under each page
       policy. Six phases, each on one bank of its own, of 20 rounds 0 to 50
       cycles apart: a 64-byte write of a random row, a 64-byte read of the
       same block that waits for it and, in half of the rounds, a 64-byte read
       of another row. Every request completes within 15,000 cycles of its
       phase's last round. The idle-timeout case uses an idle time of 8
       cycles, below T_RCD
   * - ``test_marks_cross_open``
     - The same with water marks 11 and 6 under the open policy
   * - ``test_random_mix_*``
     - Random reads and writes of every size to 40 blocks, waits in both
       directions, urgent slots, starvation pulses, timeouts and priorities,
       under the closed, open and idle-timeout policies, and once with every
       limit of the timing set moved by up to 40%

``test_sched_marks.py`` runs ``lmb_sched_sc`` alone with a read and a write
slot queued, no permission and the write count driven by the test, once on the
full build and once on the 8-slot build of gate-level simulation. For the mark
pairs 8 and 24, 11 and 16, 8 and 8, 16 and 16, 5 and 3, 0 and 0, 63 and 63, 2
and 6, and 0 and 63 it walks the count over 1,500 cycles and compares the drain
state in every cycle with a model of `Read and write mode`_, and checks that the
drain never changes sooner than 16 cycles after its last change.

``test_sched_check.py`` drives ``lmb_sched_check`` alone at its ports, as the
scheduler does: ``cmd_q_i`` is the ``cmd_d_i`` of the cycle before, the bank
table counts every earlier command, and ``timing_ok_i`` comes from the Python
timing model for each slot's own tCK. For power-down the test extends the model
with PDE, PDX after T_CPDED and T_XP after the PDX. The legal stream
(``test_sched_check_legal[legal]``) issues every command kind, some of them in
slot 1, each as soon as the model permits it and the rank commands as granted
offers. The DDR5 checker of the bench passes every command, and no assertion
may fire. A second legal stream (``test_sched_check_legal[bank_scope]``) issues
the commands that the bank-state rule lets through with banks open: a REFsb
with a bank of another index of its rank and a bank of its index in the other
rank open, a PDE with a bank of its rank open, and REFab, SRE, MRW and MPC with
a bank of the other rank open.
Each ``test_sched_check_violation`` case breaks one rule, after legal commands
where it needs them. Every permission is set in the breaking cycle unless the
rule under test is the timing permission, and the case passes only when the
simulation stops on that one assertion. The cases trip every assertion of the
checker and take every statement that marks a violation, for example each of
the five bypass rules, an ungranted rank command, a granted command that
differs from the offer and a command code outside ``cmd_e``.

The bank-state rule has cases of its own (``test_sched_check_bank_state``).
Each plays a legal stream and then one command that breaks the rule, held back
with NOPs until the DDR5 checker refuses it for its bank state alone, which it
checks after every timing rule. The cases are an ACT to an open bank with the
same and with another row, a RD and a WR to another row than the open one, a
WR to a bank closed by PRE and by PREsb, a RD after an auto-precharging RD, a
PRE to a bank that was never opened and to one closed by PREab, REFab, SRE,
MRW and MPC with a bank of their rank open, and a REFsb with a bank of its
index open. The simulation goes on past an assertion error here, and a case
passes only when ``a_bank_state`` alone fires, in the cycle of the breaking
command, and no assertion fires before it or in the four cycles after it.

``test_maint_delay.py`` runs the same bench with ``lmb_timing`` alone, because
the Python timing model gives no power-down permission. Its test
``delay_under_traffic`` (open page, ``REF_TREFI`` 1200, ``POSTPONE`` 1,
power-down after 16 idle cycles, ZQ calibration every 1,024 cycles, host
reads and writes to changing ranks, two ranks retired and returned, and the
refresh mode changed to 2x with same-bank refresh at ``REF_TREFI`` 2400 and
back) reads the offers of both rank sequencers inside ``lmb_refresh_sc``, so
that an offer waiting behind the other rank's is seen as well, and finds for
every maintenance command the first memory cycle in which the DDR5 checker of
``dv/common`` allows it after its offer was made. The checker also checks
every command. The offer has its place in the cycle before that one, unless
the other rank's offer was shown then. In that case the offer was passed
over, and it has its place from the first later cycle in which it is shown
with an ``ok`` bit set. The delay of the command is timed from its place.
The node ``test_maint_delay[alone]`` holds the offers that never had the
other rank's offer shown in their place to the bound of `Maintenance
commands`_. The node ``test_maint_delay[all]`` holds every offer to it,
checks that a passed-over offer has its place within the wait given there,
and needs at least one passed-over offer.

Results
-------

Data-bus occupancy is the number of data beats of the RD and WR commands
issued in the window (16 for BL16, 8 for BC8) over eight beats per memory
cycle. The window runs from cycle 2,000 to cycle 20,000, about eight refresh
intervals, with ``lmb_refresh`` at its reset settings. The figures come from
the ``dv/unit/sched`` tests in the ``make test`` of the ``.ci/run`` of commit
730cb82 (23 December 2026, 04:46 UTC), and were read from the node logs in
``build/logs``, where each test prints them. That commit holds the scheduler
RTL and unit tests of this version, but for the condition of the cover
``c_drain_meets``. The file
``build/unit_sched/figures.txt`` is not used for this, because every run and
every worker appends to it. Every figure below was the same with
``lmb_timing`` and with the Python timing model.

.. list-table::
   :header-rows: 1

   * - Traffic
     - Sub-channel 0
     - Sub-channel 1
     - REFab in window
   * - Random 64-byte reads, queues kept full
     - 96.1%
     - 93.9%
     - 22
   * - Random 64-byte reads, one new read per cycle
     - 95.5%
     - 96.3%
     - 22
   * - Random 64-byte reads and writes, 2:1
     - 91.0%
     - 90.3%
     - not counted

A rank held for refresh at its limit behind row hits got its REFab at most
15 cycles later. Under same-bank refresh behind row hits, rank 0 got 44 REFsb
and the other bank index 22 reads while one index was held. A retired rank
that was returned to service got its exit REFab 169 cycles after the SRX, and
a scrub read queued ahead of 16 host reads issued 2 cycles after the last of
them.

The single-bank and limit-bound tests gave the spacings below, in tCK from the
earlier command.

.. list-table::
   :header-rows: 1
   :widths: 75 25

   * - Spacing
     - tCK
   * - RD bursts of one 256-byte read (slot-rounded T_CCD_L is 12)
     - 12
   * - WR bursts of one 256-byte write (T_CCD_L_WR is 44)
     - 44
   * - Last RD of a 256-byte read to the first RD of the next, same bank
     - 20
   * - Last WR of a 256-byte write to the first WR of the next, same bank
     - 44
   * - RD of the other rank after the last WR of a drain (T_WTR_RANK is 10)
     - 10
   * - RD after its own ACT (T_RCD is 36)
     - 36
   * - First RD after the last WR of a drain to its rank (T_WTR_S is 48)
     - 48

A long stream of 256-byte reads to one bank therefore fills 4 x 8 / 56 =
57.1% of the data bus, against 66.7% that T_CCD_L allows with the slots.
``test_burst_chain`` reports 58.7% over its eight requests, because it counts
from the first RD to the end of the last burst, so the last request's gap of
20 tCK is left out.

Behind 256-byte row hits, a rank held for REFab got it at most 15 cycles
later, and a bank index held for REFsb at most 13 cycles later. In the
eight-bank-group streams of ``test_chain_streams``, the 256-byte row-hit reads
filled 99.8% of the data bus and the 256-byte writes of the drain 91.4%.

``test_maint_delay`` runs in ``make test``, and its two nodes printed the
figures below in the same run. Of the 645 maintenance commands, 461 had their
offer shown from the cycle it was made until its grant. Of those, 417 were on
``cmd_o`` one memory cycle after the first cycle the DDR5 checker allowed
them, 29 PREsb and REFsb two cycles after it, behind a command of their rank
to another bank index, and the 15 PDX and SRX in that cycle. The other 184
had the other rank's offer shown in their place for a while. Six of them
were passed over, and they got their place one cycle (five offers) or two
cycles (one REFab) later. Counted from its place, each of the 184 met the
same bound, so both nodes pass.

.. list-table::
   :header-rows: 1
   :widths: 16 12 32 40

   * - Command
     - Issued
     - Offer alone, cycles (count)
     - Behind the other rank's offer, cycles from the place (count)
   * - PREab
     - 107
     - 1 (63)
     - 1 (44), one passed over
   * - REFab
     - 110
     - 1 (69)
     - 1 (41), four passed over
   * - PREsb
     - 146
     - 1 (123), 2 (12)
     - 1 (10), 2 (1)
   * - REFsb
     - 164
     - 1 (129), 2 (17)
     - 1 (14), 2 (4)
   * - MRW
     - 8
     - 1 (1)
     - 1 (7)
   * - ZQCal Start
     - 40
     - 1 (12)
     - 1 (28), one passed over
   * - ZQCal Latch
     - 39
     - 1 (15)
     - 1 (24)
   * - PDE
     - 14
     - 1 (4)
     - 1 (10)
   * - PDX
     - 13
     - 0 (13)
     - none
   * - SRE
     - 2
     - 1 (1)
     - 1 (1)
   * - SRX
     - 2
     - 0 (2)
     - none

These runs use the reset timing set, write slots that are ready as soon as
they are queued, and no same-block hazards, so they measure the scheduler
alone. Postponed refreshes are paid inside the window only up to the
postponement limit, so the window carries a little less refresh than an
infinitely long run would.

