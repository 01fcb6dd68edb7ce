======================================
Ickworth Fabric Protocol Model Notes
======================================

1. Protocol model
=================

The flow protocol of the specification's section 6 is checked by a Murphi
message model, ``formal/fab/ick_fab_messages.m``, with the Rumur model checker
(Debian package ``rumur``). ``make model`` translates the model, compiles the
verifier with ``cc -O2 -mcx16`` and runs it, then runs each fault copy of
section 1.5. It prints the states explored and the run time of every run and
fails unless the model passes and every copy fails with its expected property.
The copies are made under ``build/model/`` by a ``sed`` program in
``formal/fab/run_models``.

1.1 What is modelled
--------------------

The model holds two nodes. Each node has a sender flow towards its peer
(DOWN, INIT, WAIT, UP with limit, sent count, status number and backlog) and a
receiver flow from its peer (DOWN, UP with expected, granted, freed, reported
sent count, last status number, reported backlog and the window slots). The
node quiet state, the peer enable and the upstream queue are modelled as well.

Every message in flight sits in an unordered pool of one fabric direction, so
any message can overtake any other. The fabric can lose any message. Either
node can be reset at any time, and either node can disable its peer at any
time and enable it again later. Each transition of the specification's
sections 6.1 and 6.2 is a rule or a message arrival. Messages that a state
ignores by the specification are ignored, and arrivals that the protocol rules
out are errors.

The credit scheduler grants any number of cells from 1 up to the smaller of
the room (``WINDOW - (GRANTED - FREED)``) and the demand
(``BACKLOG - (GRANTED - REP_SENT)``), which stands for the quantum, the weights
and the rate bucket. A CREDIT with the granted count can be sent at any time
while the flow is up, and a STATUS at any time in WAIT and UP, which covers
both the messages after a change and the refresh. The reorder window stores an
arrival in its slot, releases a stored head and skips a missing head once a
later cell is stored or the reported sent count is newer than the head.

1.2 Timing abstractions
-----------------------

The model has no clock. Each timer is a guard on the time-out event instead.

* A quiet time (node quiet after a reset or enable, the sender's wait in DOWN
  and its wait in WAIT) runs out only when no message that is old against it
  is in flight in either direction. A message is old when it was in flight
  when the timer started, or when it was in flight or sent as a reply at the
  moment such a message arrived. This is the quiet time of more than two
  fabric delays that case 1 of section 1.4 requires.
* The loss timeout is not timed. A missing head can be skipped while its cell
  is still in flight, and the cell is then dropped as STALE on arrival.
* RESYNC is owed once DATA or STATUS without INIT reaches a down receiver
  flow, and it is sent at any later time, which stands for the limit of one
  per refresh period.
* The fabric's maximum delay is a bound on counts: a count moves on only while
  every message in flight that carries a count of the same kind lags it by
  less than half the count range.

1.3 Sizes and checks
--------------------

The sizes are given in the table below.

.. table:: Model sizes

   ==========================  =====================================================
   Item                        Size
   ==========================  =====================================================
   Window                      2 cells
   Counts                      modulo 8, newer than for a difference of 1 to 4
   Fabric                      2 links per direction, one message each
   Upstream queue              0 to 2 cells
   Data flows                  node 0 to node 1, with both nodes' resets and
                               disables and the CREDIT traffic back
   ==========================  =====================================================

The count range of 8 is safe because every count that is compared lags the
count it is compared with by less than 4. Cell counts in flight lie in
``[FREED, FREED + WINDOW)`` or lag it by less than 4 after a skip, limits lag
the granted count by less than 4 and status numbers lag the sender's number by
less than 4, all by the delay bound of section 1.2. A stale cell therefore
gives ``SEQ - EXPECTED`` of 5 to 7, which is STALE, and an old CREDIT or
STATUS is never newer than the count it meets. Counts of one flow are kept
relative to the receiver's expected number and status numbers relative to the
last number the receiver took, because the protocol compares counts only with
each other. A reset places the receiver's zero at any of the 8 values against
the messages in flight.

The properties checked in every reachable state are listed below.

.. table:: Properties

   ==========================================  ===============================================
   Property                                    Meaning
   ==========================================  ===============================================
   window at the receiver                      ``GRANTED - FREED <= WINDOW`` in UP
   window at the sender                        ``LIMIT - SENT`` from 0 to ``WINDOW`` in WAIT
                                               and UP, so ``SENT <= LIMIT`` and no credit
                                               beyond the window
   cells in flight within the window           every DATA of the receiver's flow in flight
                                               lies in ``[FREED, FREED + WINDOW)`` or is older
   OUT_OF_WINDOW arrival                       never occurs
   DUPLICATE arrival                           never occurs (the fabric does not repeat cells)
   cell or STATUS of an earlier flow           an up receiver only sees messages of the sender
                                               flow whose INIT it took last
   receiver skipped a number not sent          a skipped head was sent in the same flow
   STATUS older than the one taken before      the receiver never goes back to an older view
   both flows deliver again once faults stop   from every state with faults stopped, a cell is
                                               delivered again (liveness)
   ==========================================  ===============================================

Cells are delivered in order by construction of the window, and once, because
no DUPLICATE arrival and no cell of an earlier flow reaches an up receiver. A
cell is missing only when the fabric lost it, when it was stored and dropped by
a window flush (a restart drop), or when it arrived at a down or quiet receiver
(a flow-down drop). The skip check covers the remaining way, a skip of a number
that was never sent. The deadlock check of the checker is also on. Faults
(loss, reset, disable) stop for good at a nondeterministic point, and the
liveness property holds in every state after it.

1.4 Counterexamples
-------------------

Case 1, a stale ACK after a sender reset, was found with the quiet time of the
specification's section 3.4 (more than one fabric delay).

1. Node A leaves its quiet time, its flow to B enters INIT and sends STATUS
   with INIT.
2. A is reset while the INIT is in flight.
3. B takes the INIT, brings its flow from A up and replies CREDIT with ACK.
4. A's quiet time runs out, because its INIT has left the fabric, while the
   ACK is still in flight. A's flow enters INIT.
5. The old ACK arrives. A's flow enters WAIT with the base and limit of the
   old flow, although B has seen no INIT of the new one. The new INIT, if A
   has sent it, can be lost.
6. A sends STATUS. B's flow is up from the old INIT and its last status number
   belongs to the old flow, while A's numbers restarted at zero. B ignores A's
   STATUS until A's numbers pass the old one, up to 2^15 messages, so the
   flow gets no credit for that long. The model flags the STATUS of an earlier
   flow at the first arrival.

The fix applied in the model is a quiet time of more than twice the fabric's
maximum delay. Every reply to a message sent before the quiet time began has
then left the fabric too. With it the fault copy ``quiet_one_delay`` is the
only run that shows the case.

Testbench case ``fab_stale_ack_after_reset``: the block under test is node A
with ``QUIET_TIME`` set above twice the fabric delay of the test. The peer
model takes A's INIT and replies ACK, and the fabric model holds the ACK for
the test's maximum delay. A core reset is applied just after the INIT leaves.
Expected: the ACK arrives while A is quiet and is dropped, A's flow stays in
DOWN or INIT until a new INIT is answered, ``m_dest_up`` stays low until then,
and the first STATUS after the new ACK is taken by the peer model.

1.5 Fault copies
----------------

Each fault copy is run by ``make model`` and must fail with the property in the
table below.

.. table:: Fault copies

   ===================  =====================================================  ====================================
   Run                  Fault                                                  Expected failure
   ===================  =====================================================  ====================================
   restart_at_zero      the receiver restarts its counts at zero on INIT,      window at the sender
                        placed 3 below its expected number, on the first
                        INIT of each sender flow
   status_by_sent       STATUS taken when its sent count is newer, number      liveness
                        ignored
   status_always        every STATUS taken                                     STATUS older than the one taken
                                                                               before
   quiet_one_delay      quiet time of more than one fabric delay               STATUS or cell of an earlier flow
   ===================  =====================================================  ====================================

``restart_at_zero`` finds the failing case of the design review's F1. A takes
the ACK with base and limit 0, and then a CREDIT that B sent before it saw the
INIT arrives with the old granted count, which is newer than 0 by more than
the window. ``status_always`` finds F3: two STATUS messages overtake each other
and B takes the older one last.

1.6 Decisions
-------------

* The quiet time must exceed twice the fabric's maximum delay (case 1).
* A reply (ACK) that finds its fabric direction full is lost, as the fabric may
  lose it, so that an arrival never waits for room.
* A node reset leaves the peer enabled, because configuration is written
  before the node is enabled.
* The status number after a reset is not varied, because no STATUS of the old
  flow outlives the quiet time and the receiver takes the number of the next
  INIT.
* A sender leaving DOWN forgets its limit and sent count, which only an ACK
  sets again.

1.7 What is left out
--------------------

The model leaves out cycle timing and the latencies, the two transmit and
receive lanes and the same-cycle cases of the specification's section 12, the
pending credit pulses and the destination-up output, the loss timeout and its
precision, the quantum, weights and rate bucket, the status step, link up and
link enables, check errors and header errors. The reverse data flow from node
1 to node 0 is left out to keep the run within five minutes. Both flows run
the same rules and meet only through node resets, disables and shared link
room, which the single flow sees as well. Repeated messages from the fabric
are left out.
