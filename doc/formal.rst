Formal verification
===================

Three places in the block are checked formally because random simulation
reaches their corner cases least often: the replay buffer of the link
transmitter (``lmb_link_tx``), the commit boundary of the memory-domain
sequencer (``lmb_cfg_seq``) and the held-data crossing (``lmb_cdc_hold``)
across a reset of either of its sides. Each unit has a harness under
``formal/`` that instantiates it unchanged, plays its neighbours from free
inputs limited to what a legal neighbour may do, and checks the unit at its
ports against a model written from the interface rules. A few link checks look inside the
unit and are marked as such below.

Every rule in the link and commit harnesses is written twice. SymbiYosys
reads the design through ``read_slang``, which takes immediate assertions and
one-expression properties only, so under ``FORMAL`` each rule is an immediate
``assume`` or ``assert``. Otherwise the same rule is a concurrent assertion
with the ``LMB_ASSERT`` and ``LMB_ASSUME`` macros, and the testbenches in
``dv/unit/formal_twins`` run these twins in Verilator under random stimulus. In simulation an assumption
is checked like an assertion, so the twins also check that the random
neighbour stays legal. The crossing harness is written for SymbiYosys only
(see `What is left out`_).

Running the proofs
------------------

``make formal`` runs every task of every ``formal/*.sby`` file and prints one
line per task with its result, the depth of a bounded proof, and its wall and
CPU seconds, for example (from the ``make ci`` in the ``.ci/run`` of commit
730cb82, 23 December 2026, 04:46 UTC)::

   link_tx order: PASS, bounded proof at depth 18, 67 s, 36 CPU s

A single task runs alone as ``make formal-run-<file>.<task>``, for example
``make formal-run-cdc_hold.prove``, and several such targets can be given
together with ``-j2``.

Every process of a task is held to ``FORMAL_CPU`` CPU seconds (3,600 unless
set), and the task to ``FORMAL_TIMEOUT`` seconds of wall time (14,400). The
limit is in CPU time because on a machine shared with other work the wall time
of a proof can be several times its CPU time, and a proof that would finish
must not become undecided. A counterexample, an undecided proof, or a process
or task that reaches its limit fails the target. Work folders, logs and traces
are placed in ``build/formal/<task>/<file>_<task>``. Every task gets a folder
of its own, because sby keeps one status database for the tasks of a file
under their common prefix, and two tasks writing it at once made one of them
stop with a database error.

The bounded link tasks run on the bit-level engine of ABC (``bmc3``), which is
much faster on them than the SMT engine. The bounded commit-boundary task runs
on ``smtbmc`` with bitwuzla. The cover tasks use ``smtbmc`` with yices.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Task
     - Mode and depth
     - Checks
   * - ``link_tx order``
     - bounded, 18
     - Sequence order, replay and acknowledge rules, occupancy
   * - ``link_tx payload``
     - bounded, 16
     - Payload and head offset of the tracked flit, no unsent flit
   * - ``link_tx header``
     - bounded, 80
     - Ack, nak and credit fields of every flit, nak handed back to the
       receiver
   * - ``link_tx crc``
     - bounded, 12
     - CRC field of the tracked flit, on the reduced flit of `CRC check`_
   * - ``link_tx crc_cover``
     - cover, 12
     - Under the reductions of the CRC task, a new flit, a replay, a replay
       of the tracked flit and a response flit carrying a nak
   * - ``link_tx progress``
     - bounded, 30
     - Freeing bound under a fair host
   * - ``link_tx cover``
     - cover, 14
     - A new flit, a replay that goes back, a replay of the tracked flit,
       a response flit carrying a nak, traffic under a fair host
   * - ``cfg_seq bmc``
     - bounded, 22
     - Every commit-boundary rule, at the reduced size below
   * - ``cfg_seq cover``
     - cover, 22
     - A window of four cycles, a window on sub-channel 1 only, an image
       aborted while traffic runs, a refresh wait and a retirement wait that
       time out, a time-out with a limit of 0, an applied retirement, an
       answer sent again with traffic running, a held answer released
   * - ``cdc_hold prove``
     - unbounded
     - The word a crossing delivers, with both clocks and both resets free
   * - ``cdc_hold cover``
     - cover, 40
     - A second delivery, deliveries after a reset of each side, a delivery
       while the source is in reset, a word lost at a destination reset

Replay buffer
-------------

The harness ``formal/lmb_link_tx_formal.sv`` acts as the host and as the
response packer. The host view is cleared with the link state, just as the
unit clears its own.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Host rule
     - What the free inputs may do
   * - Link state
     - Changes only with ``clear``, except from synchronizing to up. A clear
       changes the state or repeats synchronizing.
   * - Acknowledge
     - Only while up and not clearing. The cumulative ack names a flit from
       the last acknowledged one up to the newest flit the host has taken
       from ``tx_*``, so it never runs ahead of what was sent.
   * - Nak, credit
     - Only with an acknowledge. The credit count never goes back and never
       runs more than 128 ahead of the responses taken on ``rsp_*``.
   * - Owed nak
     - Only while up and not clearing, since an error episode starts only
       while up and a clear ends it. The ack to send, the owed nak and the
       read and write grant counts are otherwise free in every cycle.
   * - Responses
     - ``rsp_valid_i`` and the flit hold until taken.
   * - Setup
     - ``replay_timeout_i`` and the tracked sequence number are constant and
       the timeout is not 0.
   * - Fair host
     - Only in the progress task: ``tx_ready_i`` high, the link up, no nak,
       and every flit taken is acknowledged within 4 cycles.

The flits at the output lag the select stage by three pipeline advances, and
acknowledges and replays act on the select stage. The harness therefore keeps
a shadow of the three stages, advanced as the unit advances (when the output
is empty or taken). Every slot records whether a replay had started before it
was selected (``replay_o`` is high in the first cycle that selects with the
rewound pointer) and which flit was the oldest unacknowledged one at that
time. It also records the receiver status of that cycle (the last sequence
number accepted, the owed nak and both grant counts), because the select
stage fills in the ack, nak and credit fields (Link layer, Transmit path).
When a response flit is taken, the harness knows the sequence number
that must follow the previous one: the oldest unacknowledged flit after a
replay start, otherwise the next number, or the oldest unacknowledged flit if
an acknowledge has already passed the next number.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - Property
     - Check
     - Result
   * - ``a_order_new``
     - A response flit is either one already sent and not acknowledged or
       exactly the next new one, so new flits leave in sequence order with
       no gap
     - Holds to depth 18
   * - ``a_order_once``
     - Without a replay start, every response flit follows the previous one
       (or the acknowledge), so no flit is sent twice before a replay
     - Holds to depth 18
   * - ``a_order_replay``
     - The first flit after a replay start is the oldest unacknowledged one
     - Holds to depth 18
   * - ``a_order_no_new``
     - A new flit leaves only when nothing is left to replay
     - Holds to depth 18
   * - ``a_window``
     - At most 64 responses are taken and not acknowledged
     - Holds to depth 18
   * - ``a_ack_frees``
     - The unit's oldest stored flit equals the host's view after every
       acknowledge, so an acknowledge frees exactly the flits up to it
       (inside the unit)
     - Holds to depth 18
   * - ``a_stored``
     - The unit stores at most 64 flits (inside the unit)
     - Holds to depth 18
   * - ``a_select_no_new``
     - The select stage takes no new flit while its send pointer is behind
       (inside the unit)
     - Holds to depth 18
   * - ``a_shadow``
     - The shadow pipeline and ``tx_valid_o`` agree
     - Holds to depth 18
   * - ``a_payload``
     - The tracked flit (any sequence number, chosen by the solver) carries
       the payload and head offset it was accepted with, first time and in
       every replay
     - Holds to depth 16
   * - ``a_new_accepted``
     - A new flit is sent only for a response that was taken
     - Holds to depth 16
   * - ``a_ack_field``
     - Every flit carries in its ack field the last sequence number accepted
       in the cycle it was selected, stale flits after a clear included
     - Holds to depth 80
   * - ``a_nak_field``
     - Every flit carries the nak that was owed in the cycle it was selected,
       of whatever kind the flit is
     - Holds to depth 80
   * - ``a_credit_class``
     - The credit class is read or write and alternates from each flit taken
       to the next, replays and control flits included
     - Holds to depth 80
   * - ``a_credit_count``
     - The credit count is the grant count of the flit's class in the cycle
       it was selected
     - Holds to depth 80
   * - ``a_nak_taken``
     - ``nak_taken_o`` is high exactly in the cycles in which the select
       stage advances while a nak is owed, so a nak is sent once and never
       dropped
     - Holds to depth 80
   * - ``a_crc``
     - The CRC field of the tracked flit is the CRC-32 of its bytes 0 to 59,
       first time and in every replay, on the reduced flit of `CRC check`_
     - Holds to depth 12
   * - ``a_progress``
     - While a fair host is connected and responses are outstanding, an
       acknowledge frees a flit at least every 12 cycles. A flit is freed
       only after it was sent, so nothing accepted is lost.
     - Holds to depth 30

The unit is not parameterizable (64 entries, 8-bit sequence numbers), so the
proofs run at full size with a bounded depth. Two reductions keep the solver
fast. Response payload bits above bit 7 are tied to zero, because every
payload bit takes the same path through the queue, the buffer and the
pipeline. The replay buffer macro is replaced by
``formal/fakeram7_64x256_abstract.sv``, which stores only the entry of the
tracked flit and returns free data for every other read. This only adds
behaviours, so the checks hold for the real macro too. The CRC is in the cone
of the CRC task only, and the other tasks remove it before the proof.

The header task needs neither the payload nor the CRC, so it runs to depth 80,
past the 64 responses that fill the buffer (see `What is left out`_).

CRC check
~~~~~~~~~

The harness computes the reference CRC from the polynomial and bit order of
the interface specification (Flits), the CRC-32 of zlib over bytes 0 to 59
with each byte taken from its least significant bit. It shares nothing with
``lmb_link_crc``. The CRC is linear, so the harness first computes, at
elaboration, the 32-bit column that each of the 480 bits adds and the CRC of
60 zero bytes, and the check is the XOR of the columns of the set bits. With
a bit-by-bit reference the solver did not get past step 7, because it had to
match long XOR chains against the unit's partial sums.

Even with columns, matching two XOR trees over the whole flit is too costly
for the solver, so the CRC task checks a reduced flit:

* The response payload keeps bits 0 to 7 and bits 440 to 447 (flit bytes 4
  and 59), and every other payload bit is tied to zero.
* The tracked sequence number, the ack to send and both grant counts hold at
  most one set bit between them, and each response (head offset and payload)
  at most one set bit. The solver picks which bit. The credit class, the
  nak and the kind take whatever values the unit gives them.
* The ack to send and the two grant counts are constant during the run.
* Registers without a reset start at zero, and a read of an untracked
  buffer entry returns zero in every bit that no write has set. This makes
  the tied payload bits constant in the proof.

Within depth 12 the tracked flit is sent new and replayed (the
``crc_cover`` task reaches a replay of the tracked flit at step 9 under the
same reductions), so both the first sending and a replay are checked. Each
column of the header and of the kept payload bits is thus checked on its own
and beside the class, nak and kind bits.

The CRC task leaves these unproven:

* The columns of payload bits 8 to 439 (flit bytes 5 to 58). A copy of the
  unit whose CRC was wrong in the column of payload bit 268 passed the task.
* Flits with more than one set bit among the sequence number, ack and
  credit count, or among the head offset and the kept payload bits. A
  linear CRC unit that is right on every single bit is right on all flits,
  but the proof does not show that the unit is linear.
* Every flit other than the tracked one, and flits whose status fields
  change while they pass, beyond what the header task checks.
* Registers without a reset that start at another value.

The simulation twin checks the CRC of the tracked flit with full random
payloads and changing status, and it fails on the copy with the fault in the
column of bit 268. The unit test of the link checks every flit it receives
with ``zlib.crc32``.

Commit boundary
---------------

The harness ``formal/lmb_cfg_seq_formal.sv`` holds a model of the
memory-domain sequencer written from the commit rules of the specification
(Registers, Live reconfiguration), and compares it with ``lmb_cfg_seq`` at
every output port in every cycle. The model shares no code with the
sequencer. It keeps its own copy of the active settings, the link settings
and the initialization table, and plays each image as the rules state it:

* An image settles for five memory cycles, its arrival included. A
  register-domain reset in any of them aborts it, and it is answered 2 in
  the next cycle with nothing applied. A settled image waits while an
  answer has not been taken, and goes on in the cycle after it is taken.
* After a datapath reset the sequencer asks for the committed copy, and asks
  again when the register domain leaves reset while it waits. Each request
  that the neighbour takes gets the next number, and the count is cleared
  only by its own reset. The first image that settles with the number of
  the latest request, once that request has been taken, is loaded whole in
  the cycle after it has settled, with the window closed and both sets
  equal, and answered 1 at once, or once traffic runs if it carries a
  commit not yet answered. An image that settles with another number before
  that is dropped unanswered. The link settings are handed over, the table
  starts, then setup, then traffic.
* A later image waits for traffic and then takes one memory cycle for the
  step and applies its groups in the order timing, refresh, scheduling,
  scrub, retirement, link. A group is applied in one cycle to the named
  sub-channels and is in force at the ports in the next, a skipped group
  costs one cycle, and the next group is applied in the cycle after the
  previous one is complete.
* The timing group moves the set in force to the previous set, puts the new
  set in its place and opens the window for exactly ``ceil(L / 4) + 2``
  cycles, L the largest of the 54 limits of both sets of the named
  sub-channels. The timing unit enforces the larger of the two sets while
  the window is open, so this is the max(old, new) rule at the ports.
* The refresh group is complete in the first cycle in which every named
  sub-channel reports the committed rate, and retirement in the first cycle
  in which every named rank is out or back as committed. Either wait checks
  the ranks in the ``COMMIT_WAIT`` cycles after the cycle that applied the
  group (one cycle for a limit of 0) and otherwise answers 3 in the cycle
  after the last check, with the later groups left out.
* After the link group the commit is answered 1 in the next cycle.
* The settings a group carries are those of its registers in the register
  map (Registers). The timing group carries the 27 limits of the selected
  set, the refresh group the fields of ``REF_CTRL`` and ``REF_TREFI`` and
  those of ``PWR_CTRL``, ``PWR_IDLE``, ``ZQ_CTRL`` and ``ZQ_TIME``, the
  scheduling group those of ``PAGE_POLICY``, ``WATERMARK`` and
  ``QOS_MAP``, the scrub group ``SCRUB_RATE``, the retirement group the
  ``RETIRE`` bits and the link group ``DEST_ID`` and
  ``LINK_REPLAY_TIMEOUT``. The model lists these fields per group, to the
  named sub-channels or the whole channel as the group's scope says, and
  applies a group by copying the listed fields of the image over its own
  settings. Groups 5 and 6 change nothing until the next datapath reset.
* When the register domain leaves reset and no image is open, the last
  answer is sent again, and an answer holds until it is taken. An aborted
  image leaves an answer of an applied image that has not gone out yet as
  it is.

The neighbours follow these rules. An image arrives only when none is open,
and it may arrive while an answer waits, as it does from the register block
after a register reset. An image carries any request number, a whole image
arrives only while the copy is awaited, and its wait limit is at most
``WAIT_MAX``. The request count is cleared only while the datapath is in
reset. ``init_done_i`` is low
until the table has started and high from setup on. Datapath and register-domain
resets, ``done_ready_i``, ``link_ready_i`` and the rank states are free, so
the maintenance unit may report any rate and any out ranks at any time.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Check against the model
   * - ``a_window``
     - Set in force, previous set and window flag of each sub-channel, so
       the max(old, new) window opens, holds and closes on time and only on
       named sub-channels
   * - ``a_refresh``, ``a_sched``, ``a_scrub``, ``a_retire``
     - The settings of each group, so every group changes only in its turn,
       all at once, to the image's values and only on named sub-channels
   * - ``a_fixed``
     - Address map, capacity, latency and table change only with a whole
       image
   * - ``a_link``
     - Link settings and their handshake
   * - ``a_answer``, ``a_answer_hold``
     - ``done_valid_o`` and the answer (ticket and ``COMMIT_RESULT``),
       including aborts by a register reset, time-outs, held answers and
       answers sent again, and an answer holds until taken
   * - ``a_boot``
     - ``setup_o`` and ``traffic_en_o`` in the bring-up order
   * - ``a_copy_req``
     - The copy request and its number, so the wait ends only on the answer
       to the latest request
   * - ``a_table_start``, ``a_table_due``
     - The table starts only after the first image is loaded and its link
       settings are taken, and no later than one cycle after that

Group order, the window, the answers and a register reset in the middle of
a commit are thus each checked cycle by cycle, because a group applied out
of turn, a window one cycle too long or a wrong answer differs from the
model in that cycle.

The proof runs at a reduced size, set by two harness parameters. Timing
limits have three free bits (``LIMIT_MAX`` = 7 tCK), so a window lasts two
to four cycles, and wait limits have two (``WAIT_MAX`` = 3), which covers 0,
1 and longer waits. Every field of an image moves whole, so the harness
keeps one free bit of every other register field, all four retirement bits,
the masks, the flags and the ticket, ties the rest to zero and reads the
ports through the same mask. A field that a group failed to carry, or
carried to a sub-channel it does not name, thus differs from the model in
the proof. The sequencer's image register has no reset, and the proof starts
it at zero (``setundef -zero -init``), which removes no behaviour because it
is read only after an image has been taken.

The bounded task stops at depth 22, because every further step costs a large
share of the whole run. Traffic starts at cycle 12 at the earliest, and a
second image taken during bring-up applies its timing set from cycle 14.
Within depth 22 the cover task reaches a window of four cycles, a retirement
that times out after its wait and an applied retirement (steps 18 to 20),
and a settled image that waits for an answer (step 13). A commit that names
every group and waits for nothing is answered at cycle 23 at the earliest,
and one with the longest window and both waits at their longest at cycle 29,
so neither is reached, nor is a second live commit or a live commit after a
later datapath reset.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Task
     - Mode
     - Result
   * - ``cfg_seq bmc``
     - bounded, depth 22
     - Pass, in 705 s and 214 CPU s (``make formal`` in the ``make ci`` of
       the ``.ci/run`` of commit 730cb82, beside ``make test``, which holds
       the harness and the sequencer of this version)
   * - ``cfg_seq cover``
     - cover, depth 22
     - Every cover reached within depth 22, in 173 s and 59 CPU s (the same
       run)

Held-data crossing
------------------

The harness ``formal/lmb_cdc_hold_formal.sv`` runs ``lmb_cdc_hold`` at a
word of 4 bits between two free clocks, so the proof holds at any ratio of
the clocks and at any phase between them. Each side's reset comes through an
``lmb_rst_sync`` of its own clock from a free input, as in the top level, and
both inputs are low in the first step. The source is offered a free word and
a free valid in every step. The task runs with the ``multiclock`` option of
SymbiYosys, where a step is a short stretch of time and either clock may rise
in any step. The harness keeps its own records on the global clock of the
steps, so it sees a word that changes in the same step as a destination
clock edge, even though the model of that edge takes the old value.

The harness counts the words the source takes between two deliveries and
notes any reset of either side in that time. A word counts as delivered at a
destination clock edge that follows a cycle with ``dst_valid_o`` high, unless
the destination is in reset at that edge or leaves reset at it, because the
receiving registers share the destination's reset.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Check
   * - ``a_stable``
     - ``dst_data_o`` does not change from the step in which
       ``dst_valid_o`` rises through the step of the edge that takes it
   * - ``a_taken``
     - The source has taken a word since the previous delivery, so no word
       is delivered twice and none before the first take
   * - ``a_value``
     - The delivered word is the latest word the source took
   * - ``a_no_gap``
     - Exactly one word was taken since the previous delivery, unless a
       reset of either side came between

The prove task finds an inductive invariant with the PDR engine of ABC, so
the properties hold at every depth. The cover task reaches each of its
points within 40 steps. On the crossing of commit 136d7d0, before the reset
rules of the architecture document (Clock domains), the same harness fails
``a_stable`` at step 9 in a bounded run of 24 steps on ``smtbmc``. There the source leaves a short
reset and takes a new word while the request of the old one is still in the
destination's synchronizer, and the destination raises ``dst_valid_o`` in
the step in which the word changes.
With ``a_stable`` left out it fails ``a_taken`` at step 18, where a word is
delivered twice across two source resets.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Task
     - Mode
     - Result
   * - ``cdc_hold prove``
     - unbounded
     - Pass, in 1 s and 0 CPU s (``make formal-run-cdc_hold.prove``, beside
       the ``cfg_seq`` tasks on a loaded machine)
   * - ``cdc_hold cover``
     - cover, depth 40
     - Every cover reached within depth 40, in 2 s and 1 CPU s
       (``make formal-run-cdc_hold.cover``, the same run)

What is left out
----------------

* The link proofs are bounded. At depth 18 the buffer holds at most about a
  dozen flits, so the order, payload and CRC checks never see a full buffer
  of 64 flits, sequence numbers that wrap past 255 or the window check at
  its limit. These are reached in simulation (the twin testbench fills the
  buffer and wraps the numbers).
* A new flit leaves at step 10 at the earliest with sequence number 2
  (``c_resp``), at most one new flit can follow per cycle, and a flit is
  selected three advances before it leaves. The 64th new flit is therefore
  selected at step 68 at the earliest, and a response waits at a full buffer
  from step 69, so a cover of a full buffer needs depth 70. A cover of a
  sequence number that wraps (the 257th new flit) needs depth 265 or more.
  Neither is in ``make formal``. A run of the full-buffer cover outside it,
  with a host that takes every flit and never acknowledges and with the
  bounds below 66 skipped, reached it at step 69 but took several times
  the time of all link tasks together. The header task runs to depth 80,
  so its checks include the flits around a full buffer when one is reached.
* The payload check covers 8 data bits and the head offset, and the CRC
  check a reduced flit (`CRC check`_).
* Flits that were in the transmit pipeline when the link state was cleared
  still leave after the clear with their old sequence numbers. The harness
  marks them and does not check them.
* The progress bound assumes a host that acknowledges within 4 cycles and
  keeps ``tx_ready_i`` high. A host that stalls or naks forever gets no
  bound.
* The commit proof sees the sequencer alone. The clock-domain crossings, the
  register side with its ticket and ``COMMIT_WAIT`` register and the
  link-domain copy of the settings are not in it. The unit testbench sweeps
  a register reset across a commit and checks ``COMMIT_WAIT``, and the
  top-level review test covers the rest. The unit test
  ``held_answer_behind_copy`` produces a commit whose image reaches the
  memory side beside a second datapath reset, with and without a register
  reset behind it, and the tests of ``test_cfg_resets`` sweep a second
  datapath reset over the copy's round trip at both ends of the register
  clock range. Three more cover the register side and the answer crossing
  beside two resets: the committed copy sent after a register reset, which
  must not answer for the commit lost with it, an image sent while the
  answer sent again waits, and a second datapath reset under the handshake
  of an answer.
* Timing limits of 8 tCK and more, wait limits above 3, a commit that runs
  past cycle 22 (one that names every group, for example), a second live
  commit and a live commit after a later datapath reset are reached only in
  the twin. The model answers every commit at a fixed cycle once traffic
  runs, which bounds the answer time, but the proof checks that bound only
  for commits that end within depth 22.

* The crossing harness has no simulation twin. Its checks need a clock
  that ticks in every step of time, which a simulation of two free clocks
  does not have. Metastability is not modelled either, and a synchronizer
  stage that samples a changing input takes its old value. Since the clock
  edges fall in free steps, the solver can put the change on either side of
  the edge, which covers both ways the stage could settle.
* ``lmb_cfg`` is not in the crossing proof. Its crossings are checked in
  simulation only, by the unit testbenches of ``lmb_cfg`` and the top-level
  reset tests, which cannot show a word sampled while it changes.

Simulation twins
----------------

The testbenches in ``dv/unit/formal_twins`` build each harness with the
unit's file list and drive it with a random neighbour written from the
interface rules. Seeds are in ``dv/tests/cases/formal_twins_seeds.txt``. Each
test also counts the events that make its properties non-trivial and fails
when they are too rare.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and counted events
   * - ``random_host``
     - 20,000 cycles with lost flits, naks, held acknowledges, timer
       replays, random ``tx_ready_i``, link clears, owed naks while up and
       grant counts that step up at random. Counts response flits, replayed
       flits, tracked flits, cycles with 64 flits stored, clears and flits
       sent with a nak.
   * - ``fair_host``
     - 6,000 cycles of a fair host, so the progress bound applies
   * - ``random_commits``
     - 40,000 cycles of images with random groups, sub-channel masks,
       timing limits up to 4,095 tCK and wait limits from 0 to 40,
       register-domain resets in the settle time, datapath resets, random
       ready inputs and rank states that follow the settings after random
       delays, one in five longer than 120 cycles. Images also arrive while
       an answer waits. Counts applied, aborted and timed-out images,
       time-outs with a limit of 0, windows, held answers released, cycles
       with traffic, datapath resets and images sent while an answer
       waits.
