Link protocol model
===================

``model/link.m`` is a Murphi model of the link protocol between the block
and the host, checked with rumur. Both ends run the same rules from the
specification (Link bring-up, Reliability, Credits): go-back-N with a
replay window, cumulative acknowledges and naks, duplicate detection,
cumulative credits, and the three-state bring-up with INIT and INIT_ACK.
The block end additionally stays down, ignoring every flit, until the
memory side is ready, and a reset of the block drops that readiness again.

Each end offers ``ITEMS`` class flits, numbered in offering order. A flit
carries its number as a checking field beside the real header fields. The
channel in each direction is a FIFO of ``CHAN`` flits, as on a serial link.

Running it
----------

.. code-block:: sh

   rumur model/link.m -o /tmp/link_model.c
   cc -O2 -mcx16 -o /tmp/link_model /tmp/link_model.c -lpthread
   /tmp/link_model

Scaling
-------

The constants at the head of the file scale the block's numbers down while
keeping the rules that relate them. The file holds the configuration that
also checks liveness, and the wider runs below change the constants.

.. list-table::
   :header-rows: 1

   * - Constant
     - Default
     - Block
     - Rule kept
   * - ``SEQ_MOD``
     - 4
     - 256
     - Sequence numbers wrap
   * - ``WINDOW``
     - 2
     - 64
     - Half the sequence space is the largest window for which duplicates
       and gaps can still be told apart
   * - ``DUP_MAX``
     - 2
     - 128
     - Half the sequence space
   * - ``RXBUF``
     - 1
     - 64
     - Credits granted after bring-up equal the buffer size
   * - ``CREDIT_MOD``
     - 2
     - 256
     - The modulus exceeds the buffer size
   * - ``ITEMS``
     - 2
     - unbounded
     - Class flits offered by each end
   * - ``CHAN``
     - 1
     - many
     - Flits in flight per direction

Note that every model window sits at the limit of half the sequence space,
while the block uses a quarter, so the model checks the harder case.

Three switches select the bring-up rules. ``CHECK_LIVENESS`` turns the
liveness property on. ``EPOCH_ECHO`` makes INIT carry an epoch bit that
the host toggles at every reset and INIT_ACK echo it, and a down end then
takes only an INIT_ACK with its own bit. ``LONG_MEM_INIT`` lets the memory
side of the block become ready only after the host has seen the block's new
INIT and every flit sent before it has arrived, which stands for a memory
initialization much longer than a link round trip.

Rules
-----

.. list-table::
   :header-rows: 1

   * - Rule
     - Meaning
   * - ``send`` (fault 0, 1, 2)
     - An end sends INIT while down, INIT_ACK while synchronizing, and when
       up the next replay, a new class flit if it has window and credit, or
       an idle flit. Fault 1 loses the flit, fault 2 delivers it with a bad
       CRC. An idle flit is sent only when its ack, credit or nak is new or
       nothing is in flight, which keeps runs of identical idle flits out.
   * - ``receive``
     - Processes the oldest flit of the other direction as the specification
       says, including the nak episode and the duplicate range
   * - ``replay timeout``
     - Nondeterministic, enabled while flits are stored
   * - ``consume``
     - The receiver frees one buffer entry and grants one credit
   * - ``reset``
     - One end goes down at any time while up, and its stored flits are
       abandoned
   * - ``memory ready``
     - The block may leave the down state

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Kind
   * - A flit is accepted only into a buffer with a free entry
     - assertion in ``receive``
   * - Accepted numbers increase, and every number skipped was abandoned by
       a reset or a link clear at the sender
     - assertion in ``receive``
   * - Window: oldest stored, send pointer and next flit in order, at most
       ``WINDOW`` stored
     - invariant
   * - Credits left at the sender never exceed the receive buffer, and
       together with the receiver's occupancy never exceed it either
     - invariants
   * - From every state both ends can reach up with every flit sent and
       acknowledged
     - liveness (rumur checks that a state satisfying it is reachable from
       every reachable state)

Findings
--------

With the bring-up rules exactly as the specification states them, the
model fails the credit invariant in two ways. Both are described with
their resolution in the unit document (Link layer, Model findings).

#. ``EPOCH_ECHO`` false. The host resets right after it came up, receives
   an INIT_ACK that the block sent before, and comes up alone. The block
   then delivers a flit of its old numbering that the host accepts as new.
#. ``LONG_MEM_INIT`` false. The block resets while the host is still
   synchronizing, and the host's INIT_ACKs that answered the block's old
   INIT bring the block up alone.

Runs
----

The default run is the one that ``make model`` runs. In ``make model`` it
reaches 215,037 states with no error, and liveness holds. The other runs
were made by hand with rumur, with the constants below changed, and only
their results are given. The wide run is the scaled configuration with a
window of four in a sequence space of eight and runs far longer.

.. list-table::
   :header-rows: 1

   * - Run
     - Constants changed from the default
     - Result
   * - default
     - none
     - no error, liveness holds
   * - wrap
     - ``ITEMS`` 5, ``MAX_RESET`` 0
     - no error, liveness holds
   * - wide
     - ``SEQ_MOD`` 8, ``WINDOW`` 4, ``DUP_MAX`` 4, ``ITEMS`` 3, ``RXBUF`` 2,
       ``CREDIT_MOD`` 4
     - no error, liveness holds
   * - wide, two in flight
     - as wide, ``CHAN`` 2, ``CHECK_LIVENESS`` false
     - stopped without an error before it finished
   * - finding 1
     - ``EPOCH_ECHO`` false
     - credit invariant fails
   * - finding 2
     - ``LONG_MEM_INIT`` false
     - credit invariant fails

What the model leaves out
-------------------------

* At most one lost or corrupted flit in the whole run, and one reset of
  one end. Longer fault sequences are covered only in simulation.
* The wrap run has no reset, and the default and wide runs do not wrap
  their sequence numbers. No complete run has two flits in flight per
  direction.
* Only one class per direction, so the rotation of the credit field between
  the read and write classes is not modeled. Every flit carries the credit
  of the one class.
* The replay timer is a nondeterministic event. Its count and the value of
  ``LINK_REPLAY_TIMEOUT`` are left to simulation.
* No pipeline latency inside an end. A received acknowledge takes effect
  before the next flit is sent, whereas the block stamps flits a few cycles
  before they leave.
* The length of the memory initialization is an assumption
  (``LONG_MEM_INIT``), not a checked property of the block.
