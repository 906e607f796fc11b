Request crossings and queues (lmb_queues)
=========================================

``lmb_queues`` carries decoded requests and write data from the link domain
into the memory domain, and holds the requests that admission has accepted
until the scheduler has issued them. Each sub-channel has a read queue of 64
entries and a write queue with one entry per write slot it holds. The queues
do the first stage of the scheduler's pick: every cycle they choose one entry
per bank and class, and register that choice for ``lmb_sched``.

Crossings
---------

Every crossing is built from ``lmb_async_fifo`` (Gray-coded pointers through
``lmb_sync``), so the pointer rule holds everywhere.

.. list-table::
   :header-rows: 1

   * - Crossing
     - Entries
     - Build
   * - Read class (``rreq_*``)
     - 16
     - four FIFOs of 4, interleaved
   * - Write class (``wreq_*``)
     - 16
     - one FIFO
   * - Write data (``wdat_*``)
     - 8
     - two FIFOs of 4, interleaved

The read class takes up to four requests per link cycle. Lane *k* of a
transfer is written into the FIFO after the one that took lane *k* - 1, and the
memory side reads the FIFOs in the same rotation, so order is kept without a
four-port memory. ``rreq_ready_o`` is high only when all four FIFOs have room,
which makes the all-or-nothing rule of the lanes trivial and keeps ready
independent of valid. The write data is split in two FIFOs of four 513-bit
entries because a single FIFO of eight would pass the 4,096-bit limit for
flop storage.

Read queue
----------

A read queue entry holds the tag, bank, row, column block, the sector mask of
the request, the halves already issued, the priority, a timeout counter and
the write slot it may wait for. A push takes the lowest free index. Beside the
entries sit two 64 x 64 bit matrices: ``older[i][j]`` says that entry *j* was
queued before entry *i*, and ``same_bank[i][j]`` says that both use one bank.
Both are written only when an entry is pushed, so no compare runs over the
queue afterwards. Only pairs of valid entries are ever read, and for those
``older[j][i]`` is the inverse of ``older[i][j]`` and ``same_bank`` is
symmetric. We therefore store the 2,016 bits above the diagonal of each and
mirror them with wires. Across the read and write queues of both
sub-channels that is 16,128 flops instead of 32,768.

Every entry also keeps two bits of bank state, open and row hit. They follow
the scheduler's decisions on ``s2q_i`` in the same cycle the decision is made
(ACT opens and sets the hit bits of the row, PRE, PREab and auto-precharge
clear them). A pushed entry reads its bank from the registered bank table in
``s2q_i`` and applies the decisions of the push cycle. An assertion compares
the bits of every valid entry with the bank table each cycle.

A read that waits for a write slot becomes ready when the scheduler decides the
last WR of that slot. The queue also remembers which slots have had their last
WR since they were opened, because a push can sit at the port while the slot
is written and must not then wait for a WR that has already gone.

The timeout counts in units of 64 memory cycles from a shared prescaler, so a
read with timeout *T* becomes overdue between 64 *T* and 64 (*T* + 1) cycles
after it was queued.

Write queue
-----------

The write queue of a sub-channel is indexed by slot number, so an entry is
pushed straight into the index of its slot and no free-list search is needed.
The sector mask, readiness and urgency of each slot are the admission levels
(``slot_mask_o``, ``slot_ready_o``, ``slot_urgent_o``), which the scheduler
passes on in ``s2q_i``. The tag of an entry is its slot number, which is
wired rather than stored. Bank state, progress and the two matrices work as
in the read queue.

Stage one
---------

For each class the queue picks, per bank, one entry among those that are
ready:

#. The oldest urgent entry, where urgent means overdue (reads), urgent (write
   slots) or already started on its column commands.
#. Otherwise the oldest row hit.
#. Otherwise the oldest entry.

Because an urgent entry stays the winner of its bank until its last column
command has issued, the row hits behind it are held. For the auto-precharge
decision the queue also registers, per entry, whether another queued entry of
its class hits the same row.

The three rules amount to levels (urgent, then row hit, then the rest). In a
pair of entries of one bank, entry *j* beats entry *i* when its level is
higher, or equal and *j* is older, and an entry wins when it is eligible and
no eligible entry of its bank beats it. The selection evaluates each of the
2,016 pairs above the diagonal once, because the other entry of a pair loses
exactly when the first does not, and each winner bit is then one 64-input OR
tree over the losses of its entry. The more-hits bit is a second tree beside
it. Both are registered, so the scheduler sees the result of the state one
cycle old. The scheduler never issues two commands in a row to one bank, so a
winner that is stale because of the previous decision is always blocked that
cycle.

Timing
------

Every state register of a queue sits behind at most one wide compare or one
tree in its cycle. The bank bits are behind the decision fields of ``s2q_i``
and one row compare per entry, so those fields must come from a register of
the scheduler and not from its pick. A pushed entry reads the bank table with
its bank index and compares the row once. The winners and more-hits bits are
behind one OR tree each, from registered queue state and the registered slot
levels of admission.

Interface to the scheduler
--------------------------

``q2s_t`` carries, per sub-channel and class, the valid, ready, overdue, open
and hit vectors, the registered winners and more-hits vectors, the age matrix,
the entries and the entry count. ``s2q_t`` carries the scheduler's decisions of
the cycle (column command with entry index, last flag and auto-precharge, and
one ACT, PRE, PREab or REFab), the registered bank table and the three slot
levels. Nothing in ``q2s_t`` depends combinationally on ``s2q_t``.

Verification
------------

``dv/unit/queues`` runs the crossings with four pairs of clock periods
(575/550 MHz, a link three times faster than memory, one three times slower,
and nearly equal clocks) and random valid patterns and backpressure on both
sides. Each case sends 3,000 read-class requests in groups of one to four
lanes, 1,500 write-class requests and 1,500 data entries, and checks that each
stream arrives complete and in order.

``test_queues_order.py`` pushes and pops entries of one queue's matrices at
random for 3,000 cycles, with few distinct banks and garbage banks on invalid
entries, and checks both matrices for every pair of valid entries against the
push order and the banks.

``test_queues_select.py`` drives stage one with new random contents every
cycle for 1,500 cycles (2 to 16 distinct banks, random readiness, urgency and
hits, garbage matrix bits for invalid entries) and checks the winner and
more-hits bits of every valid entry against a model that applies the three
rules bank by bank.

The queues themselves are tested together with the scheduler in
``dv/unit/sched`` (see the scheduler document) and in the top-level tests,
where the bank-state assertion of every entry runs each cycle.
