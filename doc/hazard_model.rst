Hazard model of admission
=========================

``model/hazard.m`` is a Murphi model of the lmb_admit pipeline at one 256-byte
block, stepped one memory cycle per rule. It was written before the hazard
logic and follows the RTL structure, so a change to the hazard rules should be
tried here first. Run it with::

   rumur model/hazard.m -o /tmp/h.c && cc -O2 -mcx16 -o /tmp/h /tmp/h.c -lpthread && /tmp/h

What is modelled
----------------

Each rule is one cycle. In it the environment may offer one request (a read or
a write of sector 0, sector 1 or both), the scheduler may issue one column
command picked in the previous cycle, and the write buffer or response path may
report one event (fill done, forward done, last burst read by the staging, or a
tag freed by the packer).

.. list-table::
   :header-rows: 1

   * - Part
     - In the model
   * - Take stage
     - One request per cycle, taken only when a tag or slot and a fill entry
       are left after the requests already in the pipeline. A write that
       finds no slot stays at the head of its class and marks the block
       starved.
   * - Compare stage
     - Snapshot of slot valid bits and pending DRAM reads, registered into
       the decision stage. A write here lowers ``slot_ready`` of the slots of
       its block in the next cycle.
   * - Decision stage
     - The snapshot with the previous decision's new slot or tag patched in,
       live slot state, and a bypass of the command issued in this cycle.
       Outcomes are forward, DRAM read with or without a wait, merge, and new
       slot with its chain predecessor and read-wait count.
   * - Directory
     - Per slot: newest, open, started, last WR issued, staging done,
       urgent, mask, buffer contents, pending fills, pending forwards, read
       waits and predecessor.
   * - Tags
     - Per tag: forward or DRAM, wait slot, blocker slot, bursts issued,
       expected and returned data.
   * - Scheduler
     - Picks from the registered ``slot_ready`` and read-queue state, one
       burst per sector, in any order. A slot issues when it is urgent, when
       its sub-channel is starved, or when no read can issue. During a
       starved drain a read issues only when no slot is ready.

Data are version numbers. Write *k* carries version *k*, and each sector of a
read records the newest version admitted before it.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Form
   * - Every returned sector is the newest older write
     - Invariant on tags and assertion when the packer frees a tag
   * - DRAM holds the newest write once no slot is left
     - Invariant, catches write-after-write order and lost merges
   * - No WR or forward of a sector before its fill
     - Assertion on the buffer contents
   * - Only the newest slot is open, and it has not started
     - Invariant
   * - A slot is freed only when nothing points at it (waiting reads,
       blocked reads, a newer slot's predecessor, fills, forwards)
     - Assertion after every cycle
   * - A slot a read waits for is urgent, and so is its predecessor
     - Invariant
   * - Forward and read-wait counters match their pointers
     - Invariants
   * - No deadlock, and the block always drains
     - Stuttering deadlock check, and a liveness property that every state
       can reach an empty pipeline

Results
-------

The default size is one block of two sectors, two slots, two tags and three
requests, which is the smallest at which a write, a read and a second write
meet in one chain. A second size, set with ``NSLOT: 1`` and ``NREQ: 4``,
reaches a starved drain behind a pending read. With the liveness check it runs
past the time limit of ``make model`` (``MODEL_TIMEOUT``), so it is not the
default. Each design choice has a constant at the top of the model. Turning
one off gives the counterexample listed, and each counterexample has a
directed test in ``dv/unit/admit/test_admit.py``.

The default run is the one that ``make model`` runs, and in ``make model`` it
reaches 52,098 states with no error. The other runs were made by hand with
rumur, and only their results are given.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - Default (2 slots, 3 requests, liveness on)
     - no error
   * - 1 slot, 4 requests (liveness on)
     - no error
   * - ``DRAIN_LETS_READS`` off (1 slot, 4 requests)
     - deadlock
   * - ``STRICT_CHAIN`` off
     - DRAM invariant fails
   * - ``HOLD_ON_WRITE`` off
     - DRAM invariant fails
   * - ``URGENT_ALL`` off
     - urgency invariant fails

The counterexamples, in words:

``STRICT_CHAIN``
   W1 (sectors 0 and 1) opens S0, and S0 issues its WR of sector 1. W2
   (sector 0) finds S0 started and opens S1. If S1 may go once S0 has started,
   S1 writes sector 0 and then the rest of S0 writes the older sector 0 over
   it. We therefore hold a newer slot until the older one has issued its last
   WR. Test ``test_chain_order``.

``HOLD_ON_WRITE``
   S0 is filled and ready. The scheduler picks S0 in the cycle in which a
   write to the block is decided, so the merge sees S0 as not started, but the
   WR leaves with the mask and data from before the merge and the merged
   bytes never reach DRAM. A write in the compare stage lowers ``slot_ready``
   of its block one cycle ahead of its decision to close this window. Test
   ``test_merge_race``.

``URGENT_ALL``
   S0 has started, W2 opens S1 behind it, and a read that S1 does not cover
   waits for S1. With only S1 urgent, S0 has no reason to drain below the
   water marks, and S1 and the read wait behind it. Test
   ``test_r2_forward_then_partial``.

``DRAIN_LETS_READS``
   A read R0 goes to DRAM, W1 opens a slot that waits for R0, and the next
   write finds the pool full, so the sub-channel drains. If reads are held off
   for the whole drain, R0 never issues and the drain cannot finish. The
   scheduler must let reads go when no slot is ready. Admission supports
   this by keeping ``slot_ready`` low for exactly the slots that cannot issue.
   Test ``test_drain_waits_on_reads``.

What it leaves out
------------------

A run with four requests at two slots did not finish, so the default run stops
at three requests. The model has a single block, so the block compare is
trivial and the patch of the previous decision is the only bypass it
exercises. Error outcomes, request IDs, the second sub-channel, multi-block
bursts beyond one sector per burst, output buffer backpressure and the
free-list pipelines are not modelled. These are covered by the unit tests.
