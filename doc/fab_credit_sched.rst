9. Credit scheduler
===================

The credit scheduler keeps the receiver flow state of every source and the
counts of section 6.2 that belong to it. It grants credits to the sources
that report backlog, at most one grant per cycle, and sends them to the
sources as CREDIT messages. It also tells the reorder unit when a window
must be emptied (``flush_*``) and which sent count a source has reported
(``sent_*``).

9.1 Grants
----------

A source ``s`` is eligible for a grant when every condition below holds.

* Its flow is UP.
* ``WEIGHT[s]`` is not zero.
* Its demand ``REP_BACKLOG - (GRANTED - REP_SENT)`` is above zero. The
  difference ``GRANTED - REP_SENT`` is taken modulo ``2^16`` and the demand
  is signed, so a backlog that has fallen below the outstanding credits
  gives a demand below zero.
* Its room ``WINDOW - (GRANTED - FREED)`` is above zero.
* It is not in a restart (section 9.4).

Grants are made in two stages. In the pick stage one source is chosen among
those that are eligible, have a positive deficit and are not in the grant
stage, provided the rate bucket holds at least one cell (256 tokens). In the
grant stage, in the next cycle, the chosen source is granted

``g = min(QUANTUM, demand, room, floor(tokens / 256))``

cells, with demand and room as they stand at the start of the grant stage.
``GRANTED`` and the deficit move by ``g`` and the bucket by ``256 x g``. A
grant stage that finds ``g`` zero changes nothing. Because the source in the
grant stage is left out of the pick, no source is granted twice on the same
demand or room, and one source alone is granted every other cycle. A
``QUANTUM`` below 4 is used as 4.

A STATUS and a grant of one source in one cycle both apply. The grant is sized
from the demand before the STATUS, and the demand that the STATUS sets is
reduced by the grant. A release or skip in the cycle of a grant raises the
room after the grant.

9.2 Deficit round robin
-----------------------

Each source holds a signed deficit, zero after reset. The rules below decide
which eligible source is picked and how the deficits move.

.. table:: Deficit rules

   ======================================  ==================================================
   Event                                   Action
   ======================================  ==================================================
   Pick                                    The first candidate at or after the round-robin
                                           pointer, in source order, and the pointer moves to
                                           the source after it. A candidate is eligible, has
                                           a deficit above zero and is not in the grant stage
   Grant of ``g`` cells                    Deficit of the source falls by ``g``
   Refill: no grant stage in this cycle,   Every source that is UP with demand above zero
   at least one source eligible, and no    gets the deficit ``WEIGHT[s] x QUANTUM`` if its
   eligible source with a deficit above    deficit is above zero, and its deficit plus
   zero                                    ``WEIGHT[s] x QUANTUM`` otherwise
   Flow goes DOWN                          Deficit set to zero
   ======================================  ==================================================

A deficit never exceeds ``WEIGHT[s] x QUANTUM``, so a source that was idle
does not bank credit, and it never falls below ``1 - QUANTUM``. What a
source overdraws in one round is taken from its next, so over many rounds
the cells granted to backlogged sources follow their weights. The products
``WEIGHT[s] x QUANTUM`` are refreshed from the configuration one source per
cycle, so a change of ``WEIGHT`` or ``QUANTUM`` takes effect within
``NUM_NODES`` cycles.

9.3 Rate bucket
---------------

The bucket holds tokens in 1/256 of a cell and is empty after reset. In
every cycle the grant of that cycle is taken from it first, ``RATE`` is then
added, and the sum is limited to ``BUCKET_DEPTH x 256``. A ``RATE`` above 512
is used as 512. The configured rate is reached when ``BUCKET_DEPTH`` is at
least ``2 x QUANTUM`` cells, because the bucket must carry the tokens of the
cycles in which no grant can be made.

9.4 STATUS messages
-------------------

A STATUS from link receive is handled two cycles after it arrives on
``status_in_*``, as listed below. The flow of a source stays DOWN while its
peer is disabled (``PEER_ENABLE``) or the node is not active.

.. table:: STATUS handling

   ==============================  ==========================================================
   STATUS and flow                 Action
   ==============================  ==========================================================
   INIT, peer enabled and node     ``flush_*`` for the source, ``sent_*`` with ``FREED``,
   active, flow in any state       ``REP_SENT`` = ``FREED``, ``REP_BACKLOG`` = BACKLOG,
                                   ``LAST_NUM`` = NUMBER, flow UP, restart started, a
                                   queued ACK or RESYNC withdrawn
   Without INIT, flow UP, NUMBER   ``sent_*`` with SENT, ``REP_SENT`` = SENT,
   newer than ``LAST_NUM``         ``REP_BACKLOG`` = BACKLOG, ``LAST_NUM`` = NUMBER
   Without INIT, flow UP, NUMBER   Ignored
   not newer
   Without INIT, flow DOWN         ``status_down_*`` for the source, and a RESYNC requested
   INIT, peer disabled or node     Ignored
   not active
   ==============================  ==========================================================

``GRANTED`` is kept across an INIT. The restart ends when the reorder unit
reports on ``flushed_*`` that the flush of the source has taken effect, with
its head ``EXPECTED``. ``FREED`` and ``REP_SENT`` are then set to that head,
which moves the room and the demand by the same amount, and the ACK is
queued. Until then every free of the source raises ``REP_SENT`` with
``FREED``. An INIT that arrives during a restart starts it again, with
another flush, and the first flush reported after that INIT ends the
restart.

9.5 Flows going down
--------------------

The peer enables, ``node_active`` and the ``free_*`` and ``skip_*`` events
are registered on entry, and every rule of this section uses the registered
copies. A flow that is UP goes DOWN in
the cycle after its registered bit of ``PEER_ENABLE`` or the registered
``node_active`` is low. Its deficit is cleared, its
queued ACK and CREDIT are withdrawn, and a flush of its window is queued.
``flush_*`` carries one flush per cycle. A flush for an INIT is sent two
cycles after the STATUS, and the queued flushes take the cycles that INITs
leave free, lowest source first. A reset leaves every flow DOWN with no flush
queued.

A RESYNC is requested for a source when a STATUS without INIT finds its flow
DOWN (section 9.4), or when the reorder unit drops a DATA cell of it with cause
FLOW_DOWN, in a cycle in which the node is active and the flow stays DOWN. A
request is withdrawn when the flow comes UP or the node stops being active.

9.6 CREDIT messages
-------------------

Three kinds of CREDIT are sent. Their fields are listed below, with
``GRANTED`` and ``FREED`` as they stand in the cycle the message is chosen.
A message, once chosen, is held on ``credit_msg_*`` until link transmit
takes it.

.. table:: CREDIT fields

   ========  =============  ============  =====  ======
   Kind      LIMIT          BASE          ACK    RESYNC
   ========  =============  ============  =====  ======
   ACK       ``GRANTED``    ``FREED``     1      0
   RESYNC    ``GRANTED``    0             0      1
   Count     ``GRANTED``    0             0      0
   ========  =============  ============  =====  ======

A source is marked for a count CREDIT when it is granted, and every UP flow
is marked at each refresh tick, which comes every ``REFRESH_PERIOD`` cycles
(every cycle for 0 and 1). An ACK or a count CREDIT to a source clears its
mark, and a grant in the same cycle marks it again. A RESYNC may be sent to
a source only when no RESYNC has been sent to it in the current or the
previous refresh interval, so two RESYNCs to one source are more than
``REFRESH_PERIOD`` cycles apart. A request that waits for this is kept.

At most one CREDIT is chosen per cycle, when the output is empty or taken in
that cycle. ACKs go first, RESYNCs next and count CREDITs last, and the
sources within a kind are served round robin by one pointer. No CREDIT is
chosen while the node is not active. With link transmit taking a CREDIT
every cycle, a marked source is served within ``NUM_NODES`` CREDIT slots
after the ACKs and RESYNCs, so every UP flow gets a CREDIT at least once per
refresh period when ``REFRESH_PERIOD`` is at least ``2 x NUM_NODES``.

9.7 Timing at the unit's ports
------------------------------

The latencies below count from the cycle in which the cause is on the
unit's inputs. A CREDIT can be delayed further by an earlier one that link
transmit has not taken.

.. table:: Credit scheduler latencies

   ==========================================  ===============================
   Path                                        Cycles
   ==========================================  ===============================
   STATUS to ``rx_flow_up``, ``flush_*``,      2
   ``sent_*`` and ``status_down_*``
   ``flushed_*`` of a restart to               at least 2
   ``credit_msg_valid`` with ACK
   Peer disable or node inactive to            2
   ``rx_flow_up`` low
   Peer disable to the first queued flush      3
   Free or skip to the pick that sees it       2
   Pick to the CREDIT with the new count       at least 3
   ==========================================  ===============================

9.8 Verification
----------------

The grant order is not visible at the ports and is free within sections 9.1
to 9.3. Which source gets which grant, the sizes of single grants and the
order of count CREDITs between sources are therefore not checked. The unit
testbench checks the properties below against a model of its own, which
follows the counts and flow states from the STATUS, free, skip, flush and
configuration events that it drives and from the CREDITs it sees.

* Window. ``GRANTED - FREED <= WINDOW`` in every cycle, as the bound checker
  asserts, and for the LIMIT of every CREDIT.
* Demand. No grant takes ``GRANTED - REP_SENT`` above the ``REP_BACKLOG``
  in force, so every LIMIT is at most the highest ``REP_SENT + REP_BACKLOG``
  taken so far.
* Rate. The cells granted over any interval of ``n`` cycles are at most
  ``RATE x n / 256 + BUCKET_DEPTH``, and from reset at most
  ``RATE x n / 256``.
* Shares. With four sources backlogged at weights 1:2:4:8 and ``RATE`` 384,
  each source's share of the cells granted over 20,000 cycles is within 2%
  of its weight share. At ``RATE`` 256 and 384 the cells granted are within 1%
  of the configured rate.
* Flow state and restart. ``rx_flow_up``, ``flush_*``, ``sent_*`` and
  ``status_down_*`` follow the STATUS and configuration events exactly, with
  the latencies of section 9.7. Every INIT is answered by an ACK, only after
  its flush was reported, whose BASE is the reported head and whose LIMIT is
  at least the last LIMIT sent, and LIMIT never falls.
* Messages. Every RESYNC goes to a flow that is DOWN, two RESYNCs to one
  source are more than ``REFRESH_PERIOD`` cycles apart, and every drop of a
  DOWN flow is followed by a RESYNC within two refresh periods while the
  flow stays DOWN. Every UP flow gets a CREDIT at least once per refresh
  period while link transmit takes one every cycle, and exactly one per
  period when it is never granted. A count CREDIT that repeats the last
  LIMIT of its source comes from a refresh, so two of them are at least half
  a refresh period apart.
* Drain. With the backlog reported exactly and STATUS meeting grants, every
  cell the sources hold is granted, and no more.
