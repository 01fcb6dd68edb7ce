=================================================
Ickworth Cell-Fabric Interface Specification
=================================================

1. Design
=========

The cell-fabric interface ``ick_fab`` connects one node of a modular switch
to a cell fabric of parallel planes. A node is a line card, for example one
Ickworth-TM with its MACs. Every node has one link to each plane, and a plane
delivers a cell sent on link ``k`` of one node to link ``k`` of its
destination node. The fabric can deliver the cells of one flow in any order,
can lose a cell or deliver it with a check error, and delivers or discards
every word within a maximum delay ``D_MAX`` that it guarantees.

A flow is one source and destination pair. The sending node numbers the
cells of each flow and sprays them over the links. The receiving node
restores each flow's order in a reorder window of ``WINDOW`` cells per
source. Its credit scheduler grants credits to the sources that report
backlog, within the window space it has and at the egress rate it is
configured for. The sender turns received credits into one pulse per cell
for its upstream scheduler, which sends a cell only with a credit. Credits
bound the cells in flight to the window, so the window never overflows.

The block sees no cell body. Each cell carries a payload word of ``DATA_W``
bits that stands for the body, for example the address at which the link
layer stored it.

2. Parameters
=============

The block is built from the parameters below. Every width in this document
follows from them.

.. table:: Size parameters

   ===========  =======  ===================================================
   Parameter    Product  Meaning
   ===========  =======  ===================================================
   NUM_NODES    32       Nodes of the fabric, this one included
   NUM_LINKS    4        Fabric links (planes)
   WINDOW       256      Reorder window per source, in cells
   DATA_W       32       Payload word width
   ===========  =======  ===================================================

The derived widths are ``NODE_W = log2(NUM_NODES)``, ``COUNT_W = 16`` for
every sequence number and count carried in a message, ``BACKLOG_W = 16`` and
``LINK_W = 2 + 2 x NODE_W + max(17 + DATA_W, 49)`` (61 at product size).

The sizes must follow the rules below, which elaboration checks.

* ``NUM_NODES`` is a power of two from 2 to 32.
* ``NUM_LINKS`` is from 2 to 8.
* ``WINDOW`` is a power of two from 4 to 4,096.
* ``DATA_W`` is from 1 to 64.

3. Clocks, resets and the quiet time
====================================

3.1 Clock domains
-----------------

The core domain (``clk``, ``rst_n``) holds every datapath, flow state,
counter and configuration register, and the links and lanes are in it. The
APB domain (``pclk``, ``presetn``) holds only the APB4 slave and its half of
the request and acknowledge handshake. The two clocks are asynchronous, and
the APB clock must be no faster than the core clock. ``pclk`` may stop while
no transfer is in progress. Both resets are active low and synchronous to
their own clock, and each must be held for at least 4 cycles of its clock.
Each reset is registered on entry, and the logic behind it is reset from
registered copies one cycle after the port.

3.2 Core reset
--------------

From the first rising edge of ``clk`` at which ``rst_n`` is low and while it
stays low, the block accepts no transfer: ``s_tx_ready``, ``s_link_ready``,
``m_link_valid``, ``m_rx_valid``, ``m_credit`` and ``m_dest_up`` are low.
From the second rising edge of ``clk`` at which ``rst_n`` is low, every APB
access completes with PSLVERR, a read returning zero and a write changing
nothing. An access that the core answers at the first such edge completes
normally, because the register unit is reset from the registered copy.

A core reset returns every flow to DOWN, empties every window, sets every
count, limit and counter to zero and returns the configuration to its reset
values, which disable the node. Words held in the link registers and FIFOs
are discarded without being counted. The slot memory is not cleared, because
the occupancy maps are reset. The block needs no initialization sweep and is
ready from the first cycle after the registered copies leave reset.

Because the counts restart at zero, the peers of a reset node see its flows
restart as section 6.4 describes. The quiet time of section 3.4 keeps every
message that the node sent before the reset from being mistaken for a new
one.

3.3 APB reset
-------------

A reset of the APB domain alone leaves the core domain untouched. From the
first rising edge of ``pclk`` at which ``presetn`` is low, and for one cycle
after it rises, ``s_apb_pready`` and ``s_apb_pslverr`` are low. A transfer
in flight when ``presetn`` falls is abandoned at the APB side. A write that
had already been passed to the core domain is performed there entirely,
otherwise it is not performed at all. The first access after ``presetn``
rises is served normally. A core reset alone during an APB transfer
completes that transfer with PSLVERR.

3.4 Node quiet time
-------------------

The node is active once it has been enabled (``NODE_CONTROL.ENABLE``) for
``QUIET_TIME`` core cycles. While the node is not active, every word received
on a link is taken and dropped, no message is originated and every receiver
flow is DOWN. Every sender flow goes DOWN at the end of the first cycle in
which the node is not active (section 6.1). ``m_dest_up`` is still high in
that cycle and falls in the next, so a cell taken in that cycle is dropped
for FLOW_DOWN (section 4.3). A core reset disables the node, so
every reset and every enable is followed by a full quiet time. ``QUIET_TIME``
must exceed twice ``D_MAX``, so that every message sent before the reset or
the disable, and every reply to such a message, has been delivered or
discarded when the node becomes active. With one ``D_MAX`` only, an ACK to an
INIT sent just before a reset can reach the restarted sender, which would then
take up the old flow's counts while the receiver still holds the old flow's
status number (section 14).

When the node stops being active, link transmit drops every word it holds,
queued or in a link register, without counting it, as at a core reset. A
word in a link register can still be taken in the first cycle in which the
node is not active, and is then counted in ``LINK_SENT``. ``m_link_valid``
falls in the next cycle, and no word is placed until the node is active
again. A word dropped in this way is not counted in ``LINK_DISCARDED``, even
when its link stops being usable in the same cycle. The CREDIT and the
STATUS that have been chosen but not yet taken by link transmit are dropped
with it, and so are the data cells taken on the transmit lanes in the last
cycle in which the node was active. Such a cell is sent by the rules of
section 7.1 and counted in ``TX_SENT``, and its sequence number never
reaches the destination, as for a cell lost on a link. Because the source of
a word is the ``NODE_ID`` of the cycle in which the word is placed, no word
held before a renumbering (section 11.3) leaves with the new number.

4. Ports
========

4.1 Port list
-------------

The ports of ``ick_fab`` are listed below. Lane-indexed ports are packed
with lane 0 in the low bits, and link-indexed ports with link 0 in the low
bits. Every output is driven from a register, except the APB outputs, which
are registered in the APB domain.

.. table:: Ports of ick_fab

   ===============  ===  ==================  ===============================================
   Port             Dir  Width               Function
   ===============  ===  ==================  ===============================================
   clk              in   1                   Core clock, 400 MHz
   rst_n            in   1                   Core reset, active low, synchronous
   pclk             in   1                   APB clock
   presetn          in   1                   APB reset, active low, synchronous
   s_tx_valid       in   2                   Transmit cell valid, per lane
   s_tx_ready       out  2                   Transmit cell ready, per lane
   s_tx_dest        in   2 x NODE_W          Destination node
   s_tx_eop         in   2                   Last cell of a packet
   s_tx_data        in   2 x DATA_W          Payload word
   m_credit         out  NUM_NODES           One cell credit per destination per cycle
   m_dest_up        out  NUM_NODES           Flow to the destination is up
   s_backlog_valid  in   1                   Backlog report valid
   s_backlog_dest   in   NODE_W              Destination of the report
   s_backlog_cells  in   BACKLOG_W           Upstream queue depth in cells, saturating
   m_link_valid     out  NUM_LINKS           Link word valid, per link
   m_link_ready     in   NUM_LINKS           Link word taken, per link
   m_link_word      out  NUM_LINKS x LINK_W  Link word
   link_up          in   NUM_LINKS           Link usable, a level
   s_link_valid     in   NUM_LINKS           Received word valid, per link
   s_link_ready     out  NUM_LINKS           Received word taken, per link
   s_link_word      in   NUM_LINKS x LINK_W  Received word
   s_link_error     in   NUM_LINKS           Check error of the received word
   m_rx_valid       out  2                   Receive cell valid, per lane
   m_rx_ready       in   2                   Receive cell taken, per lane
   m_rx_src         out  2 x NODE_W          Source node
   m_rx_eop         out  2                   Last cell of a packet
   m_rx_data        out  2 x DATA_W          Payload word
   s_apb_psel       in   1                   APB4 select
   s_apb_penable    in   1                   APB4 enable
   s_apb_pwrite     in   1                   APB4 write
   s_apb_paddr      in   16                  APB4 byte address
   s_apb_pwdata     in   32                  APB4 write data
   s_apb_pstrb      in   4                   APB4 byte strobes
   s_apb_pprot      in   3                   APB4 protection, ignored
   s_apb_prdata     out  32                  APB4 read data
   s_apb_pready     out  1                   APB4 ready
   s_apb_pslverr    out  1                   APB4 error
   ===============  ===  ==================  ===============================================

4.2 Transmit lanes
------------------

A cell is taken on a lane in a cycle where ``s_tx_valid`` and ``s_tx_ready``
of the lane are both high. ``s_tx_ready`` never depends on ``s_tx_valid`` in
the same cycle, and a cell presented while ready is low must be held. When
both lanes take a cell in one cycle, the lane 0 cell is older. Every taken
cell is either sent or dropped, as section 7.1 gives.

Both lanes are ready on every cycle while the links take a word per cycle.
Ready falls only when the data cells waiting for a link fill the queue of
link transmit, which holds 8 cells.

4.3 Credits and destination up
------------------------------

``m_credit[d]`` is high for one cycle for each cell credit that the block
gives the upstream scheduler for destination ``d``. ``m_dest_up[d]`` is high
while the sender flow to ``d`` is UP (section 6.1). Credits are valid only
while ``m_dest_up[d]`` is high. When it falls, the upstream must discard every
credit it holds for ``d``, and the block clears the pulses it still owed.

The upstream must send a cell only with a credit for its destination. A cell
taken in the last cycle in which ``m_dest_up[d]`` is high meets the flow
already down (section 7.1) and is dropped for FLOW_DOWN. This holds for every
cause that takes the flow out of UP: the node no longer being active, the peer
disabled, or a RESYNC. Any other cell dropped for NO_CREDIT or FLOW_DOWN is
an upstream error. Both are counted, and NO_CREDIT is flagged.

4.4 Backlog reports
-------------------

A report with ``s_backlog_valid`` high sets the backlog of destination
``s_backlog_dest`` to ``s_backlog_cells``. The backlog is a level, the number
of cells the upstream holds for that destination, and the upstream reports it
whenever it changes, at most one report per cycle. The block carries it to the
destination in STATUS messages (section 7.3).

4.5 Link transmit
-----------------

Each link has one output register. ``m_link_valid`` rises with a word and
stays high, with the word unchanged, until the cycle in which
``m_link_ready`` is high, until the link goes down, or until the node stops
being active (section 3.4). A link is usable while
``link_up`` is high and its bit of ``LINK_ENABLE`` is set. ``link_up`` is
registered on entry, so a change takes effect one cycle after it reaches the
port. When a link stops being usable while its register holds a word, the
word is discarded, counted in ``LINK_DISCARDED`` and flagged, and
``m_link_valid`` falls in the next cycle without a handshake. A link that is
not usable gets no new word.

4.6 Link receive
----------------

A word is taken on a link in a cycle where ``s_link_valid`` and
``s_link_ready`` of the link are both high. ``s_link_ready`` never depends on
``s_link_valid`` in the same cycle. A presented word must be held, with its
check error, until it is taken. Each link has a FIFO of 4 words, and its ready
is high while the FIFO has room. Every taken word is counted in
``LINK_RECEIVED``, whatever becomes of it.

4.7 Receive lanes
-----------------

A cell leaves on a lane in a cycle where ``m_rx_valid`` and ``m_rx_ready`` of
the lane are both high. ``m_rx_valid`` never depends on ``m_rx_ready`` in the
same cycle, and a presented cell is held until it is taken. The block presents
the cells in pairs, the older cell on lane 0, and presents the next pair only
when every cell of the current pair has been taken. The consumer must not
raise ``m_rx_ready[1]`` in a cycle in which ``m_rx_valid[0]`` is high and
``m_rx_ready[0]`` is low, and a consumer that drives one ready for both lanes
meets this rule. The cells of one source then leave in sequence order: a cell
is taken no earlier than every older cell of its source, and when two cells of
one source are taken in one cycle, the lane 0 cell is the older. The order
between sources is free. Section 10.7 gives the presentation rule.

5. Link words and messages
==========================

5.1 Word format
---------------

Every link word is one message. The fields of a word are listed below from
bit 0. ``HEADER_W`` is ``2 + 2 x NODE_W``, and body offsets count from bit
``HEADER_W``. Body bits that a message does not use are zero when sent and
ignored when received.

.. table:: Link word fields

   =======  =======  ===============================  ======================================
   Message  Field    Bits                             Content
   =======  =======  ===============================  ======================================
   all      TYPE     [1:0]                            0 none, 1 DATA, 2 CREDIT, 3 STATUS
   all      SRC      [2 +: NODE_W]                    Sending node
   all      DST      [2 + NODE_W +: NODE_W]           Receiving node
   DATA     SEQ      body [15:0]                      Sequence number
   DATA     EOP      body [16]                        Last cell of a packet
   DATA     PAYLOAD  body [17 +: DATA_W]              Payload word
   CREDIT   LIMIT    body [15:0]                      Credit limit, absolute
   CREDIT   BASE     body [31:16]                     Base sequence number, with ACK
   CREDIT   ACK      body [32]                        Reply to an INIT
   CREDIT   RESYNC   body [33]                        The flow is down at the receiver
   STATUS   NUMBER   body [15:0]                      Status number, absolute
   STATUS   SENT     body [31:16]                     Sent count, absolute
   STATUS   BACKLOG  body [47:32]                     Backlog in cells
   STATUS   INIT     body [48]                        Start of a flow
   =======  =======  ===============================  ======================================

5.2 Counts
----------

Every sequence number and count in a message is a 16-bit absolute count.
Count ``a`` is newer than count ``b`` when ``(a - b) mod 2^16`` is from 1 to
``2^15``. A lost or repeated message is healed by the next one, because each
carries the whole count rather than a change. The sequence number of a data
cell is the flow's sent count when it was sent.

5.3 Message summary
-------------------

The three messages and their use are listed below.

.. table:: Messages

   =======  ======================  ===================================================
   Message  From, to                Use
   =======  ======================  ===================================================
   DATA     source to destination   One cell of the flow
   CREDIT   destination to source   The granted count as the new limit, the reply to an
                                    INIT, or a request to restart the flow
   STATUS   source to destination   Sent count and backlog, or the start of a flow
   =======  ======================  ===================================================

6. Flows
========

6.1 Sender
----------

The sender side of each flow keeps the state of the table below per
destination ``d``. Everything is zero after a core reset.

.. table:: Sender state per destination

   ================  ==========================================================
   State             Meaning
   ================  ==========================================================
   ``TX_STATE``      DOWN, INIT, WAIT or UP
   ``LIMIT``         Credit limit received
   ``SENT``          Cells sent
   ``PENDING``       Credit pulses still owed to the upstream
   ``BACKLOG``       Last backlog reported by the upstream
   ``STATUS_NUM``    Number of the last STATUS sent
   timer             Quiet time in DOWN, wait time in WAIT
   ================  ==========================================================

The transitions are listed below. A flow to the node's own number never
leaves DOWN.

.. table:: Sender transitions

   ==========  ====================================  ======================================================
   State       Event                                 Action
   ==========  ====================================  ======================================================
   any         peer disabled or node not active      DOWN at once, timer loaded with ``QUIET_TIME`` in
                                                     every such cycle, so the first INIT leaves no earlier
                                                     than ``QUIET_TIME`` cycles after the node becomes
                                                     active and the peer is enabled
   DOWN        timer run out, peer enabled, node     INIT, and STATUS with INIT sent at once
               active
   INIT        a refresh period since the last INIT  STATUS with INIT sent again
               was picked (section 7.3)
   INIT, WAIT  CREDIT with ACK                       WAIT, ``SENT`` = BASE, ``LIMIT`` = LIMIT, the timer
                                                     loaded with ``QUIET_TIME`` on entry to WAIT only
   WAIT        CREDIT without ACK, LIMIT newer       ``LIMIT`` = LIMIT
   WAIT        timer run out                         UP, ``PENDING`` = ``LIMIT - SENT``, ``m_dest_up``
                                                     rises
   UP          CREDIT, LIMIT newer than ``LIMIT``    ``PENDING`` += LIMIT - ``LIMIT``, ``LIMIT`` = LIMIT
                                                     (with or without ACK)
   UP          CREDIT with RESYNC                    DOWN, timer loaded with ``QUIET_TIME``
   DOWN, INIT  CREDIT without ACK                    ignored
   DOWN        CREDIT with ACK                       ignored
   not UP      CREDIT with RESYNC                    ignored
   ==========  ====================================  ======================================================

Leaving UP clears ``PENDING`` and lowers ``m_dest_up``. A flow that goes down
for any reason waits the quiet time before its next INIT, so that its data of
the old flow has left the fabric before the receiver restarts the window. The
wait in WAIT keeps a repeated INIT, sent before the ACK arrived, from reaching
the receiver after the first data cell of the new flow.

6.2 Receiver
------------

The receiver side keeps the state of the table below per source ``s``, in the
reorder unit and the credit scheduler. Everything is zero after a core reset.

.. table:: Receiver state per source

   ================  ==========================================================
   State             Meaning
   ================  ==========================================================
   ``RX_STATE``      DOWN or UP
   ``EXPECTED``      Sequence number of the window head
   ``GRANTED``       Credits granted, the limit sent in CREDIT messages
   ``FREED``         Cells that have left the window for a receive lane or
                     were skipped
   ``REP_SENT``      Sent count last taken from a STATUS
   ``REP_BACKLOG``   Backlog last taken from a STATUS
   ``LAST_NUM``      Number of the last STATUS taken
   window            Occupancy and stored cells of ``[EXPECTED, EXPECTED +
                     WINDOW)``, and the loss timing of section 8.3
   ================  ==========================================================

The transitions are listed below.

.. table:: Receiver transitions

   ========  ======================================  =====================================================
   State     Event                                   Action
   ========  ======================================  =====================================================
   any       peer disabled or node not active        DOWN, the window emptied
   any       STATUS with INIT                        Window emptied (stored cells dropped and counted as
                                                     restart drops), ``EXPECTED`` and ``GRANTED`` kept,
                                                     ``LAST_NUM`` = NUMBER, ``REP_BACKLOG`` = BACKLOG,
                                                     UP. Once the window is empty, ``FREED`` and
                                                     ``REP_SENT`` = ``EXPECTED``, and CREDIT with ACK,
                                                     BASE = ``EXPECTED`` and LIMIT = ``GRANTED``
   UP        STATUS without INIT, NUMBER newer than  ``LAST_NUM`` = NUMBER, ``REP_SENT`` = SENT,
             ``LAST_NUM``                            ``REP_BACKLOG`` = BACKLOG
   UP        STATUS without INIT, NUMBER not newer   ignored
   UP        DATA                                    classified by section 8.2
   DOWN      DATA or STATUS without INIT             dropped, counted as a flow-down drop, and CREDIT with
                                                     RESYNC sent, at most once per refresh period
   ========  ======================================  =====================================================

A cell leaves the window when it is chosen for a receive lane, a few cycles
before its lane handshake, so ``FREED`` follows ``EXPECTED`` within a few
cycles and stops with it when the consumer stalls. The ACK waits until the
restart has emptied the window, so that its BASE is the head after every cell
chosen before the restart. A BASE older than the head would make the sender
reuse numbers that the receiver has passed, and those cells would be dropped
as STALE without being counted LOST.

The window invariant is ``GRANTED - FREED <= WINDOW`` at the receiver and
``SENT <= LIMIT`` at the sender, in the newer-than order. Every cell in flight
or stored then has a sequence number in ``[FREED, FREED + WINDOW)``, and its
slot ``SEQ mod WINDOW`` is free when it arrives.

6.3 Starting a flow
-------------------

A flow starts when the sender, in INIT, sends STATUS with INIT. The receiver
treats every INIT as a restart, empties the window and replies with ACK. The
numbering continues across a restart instead of starting at zero: the ACK
carries the receiver's head as BASE and its granted count as LIMIT, and the
sender continues from there. A CREDIT that the receiver sent before it saw
the INIT carries at most the granted count of the ACK, so it is not newer
and is ignored. Counts restart at zero only after a reset of the receiver,
whose quiet time has emptied the fabric of its old CREDIT messages.

6.4 Restart after a reset or a fault
------------------------------------

When the receiver restarts (a core reset, a disable or a peer disable), the
next DATA or STATUS of the old flow finds the receiver flow DOWN and is
answered with RESYNC. The sender then goes DOWN, waits its quiet time and
starts the flow again. When the sender restarts, its flow waits the quiet
time in DOWN and then sends INIT, which the receiver takes in any state. A
flow is back up within two quiet times plus two refresh periods after a peer
reset, provided the links deliver.

7. Transmit path
================

7.1 Policing and numbering
--------------------------

A cell taken on a transmit lane for destination ``d`` is sent when the flow
to ``d`` is UP and ``LIMIT - SENT`` is greater than zero. It then takes
``SENT`` as its sequence number and raises ``SENT`` by one. Two cells to one
destination in one cycle take consecutive numbers, lane 0 first. With
exactly one credit left, the lane 0 cell is sent and the lane 1 cell is
dropped for NO_CREDIT. A cell to a flow that is not UP is dropped for
FLOW_DOWN. Each taken cell is counted once per destination as sent, NO_CREDIT
or FLOW_DOWN, and NO_CREDIT sets the sticky error ``NO_CREDIT``.

A cell is policed against the limit and state of its flow as they are at the
end of the cycle in which it is taken, with every CREDIT whose link handshake
is at least 4 cycles before the cell's handshake applied. A CREDIT closer
than that may or may not apply. Because the upstream sends only with a
credit, and a pulse leaves only after its limit was raised, a cell with a
credit is never dropped for NO_CREDIT, and is dropped for FLOW_DOWN only as
section 4.3 gives.

7.2 Credit limits and pulses
----------------------------

A received CREDIT for ``d`` is applied by the rules of section 6.1. When two
CREDITs for ``d`` arrive in one cycle, the newer LIMIT counts. While the
flow is UP and ``PENDING`` is not zero, ``m_credit[d]`` is high and
``PENDING`` falls by one in every cycle. The first pulse of a raise
leaves at most 6 cycles after the CREDIT's link handshake. Each destination
pulses on its own, so several destinations can pulse in one cycle.

7.3 STATUS messages
-------------------

A STATUS without INIT is queued for a flow in WAIT or UP when its backlog
changes between zero and non-zero, when ``SENT`` or ``BACKLOG`` differs by at
least ``STATUS_STEP`` from the value that the last STATUS of the flow carried,
and at least once per refresh period (``REFRESH_PERIOD``). At most one STATUS
leaves per cycle, and the flows with a STATUS queued are served round robin. A
STATUS takes ``SENT`` and ``BACKLOG`` in the cycle in which the round robin
picks its flow, so a change that it already carries queues no further STATUS,
and the refresh period counts from that pick. The message then waits for a
free link register (section 7.4) for as long as the links are stalled. A jump
of ``SENT`` to the BASE of an ACK is not a move. A STATUS with INIT is sent in
INIT as section 6.1 gives. Each STATUS carries the flow's next status number,
its ``SENT`` and ``BACKLOG``.

7.4 Placement on the links
--------------------------

Each cycle link transmit places at most one CREDIT, one STATUS and two data
cells, each on a different output register that is free (empty, or taken in
this cycle) and whose link is usable. Control messages are placed first.
Data cells are spread over the links by a rotating link pointer, so that every
usable link carries its share. Which link carries a message is free, and the
receiver must take any message on any link. A data cell is placed at most 4
cycles after its transmit handshake when a link register is free.

8. Receive path
===============

8.1 Checks
----------

Link receive drops a word whose check error is set, counted per link in
``LINK_CHECK_ERROR``, because its header cannot be trusted. It drops a word
whose TYPE is 0, whose DST is not the node's number or whose SRC is the
node's own number, counted per link in ``LINK_HEADER_ERROR``. While the node
is not active, every word is dropped without another count. Each cycle up to
two DATA cells go to the reorder unit, and up to two control messages, at
most one of them a STATUS, go to the sender side (CREDIT) and the credit
scheduler (STATUS). The links are served round robin, so that no link
starves.

8.2 Classification
------------------

A DATA cell from source ``s`` with sequence number ``q`` is classified as
below, with ``d = (q - EXPECTED) mod 2^16``. A dropped cell is counted per
source by its cause.

.. table:: Classification of a DATA cell

   ===============================  =============  ================================
   Condition                        Outcome        Note
   ===============================  =============  ================================
   ``RX_STATE`` is DOWN             FLOW_DOWN      RESYNC, section 6.2
   ``d < WINDOW``, slot empty       stored
   ``d < WINDOW``, slot held        DUPLICATE
   ``d >= 2^15``                    STALE          Older than the head
   otherwise                        OUT_OF_WINDOW  Sticky error ``OUT_OF_WINDOW``
   ===============================  =============  ================================

A sender that keeps within its credits cannot cause OUT_OF_WINDOW. A cell
that arrives after its number was skipped as lost is STALE.

8.3 Loss timing
---------------

A lost cell leaves a gap at the head of its window. A sequence number is
known to be sent once a later cell of the window is stored, or once
``REP_SENT`` is newer than it. A missing head is skipped, counted LOST and
freed only after it has been known to be sent for at least ``LOSS_TIMEOUT``
cycles, measured from the moment it became known and not from the moment an
earlier gap did. It is skipped no later than ``2 x LOSS_TIMEOUT + 8`` cycles
after it became known, while the consumer takes cells. Cells sprayed after a
loss can still be in flight when the first gap expires, so the timeout of
each number runs on its own. At most one head is skipped per cycle in the
whole block. ``LOSS_TIMEOUT`` must exceed ``D_MAX``. Section 10 gives the
mechanism.

8.4 Receive lanes
-----------------

The head of a window is released on a receive lane once it is stored. Every
release and every skip raises ``FREED`` by one. A cell that arrives in order
leaves at most 8 cycles after its link handshake, when the consumer is ready
and no older cell waits. A stalled consumer stops the releases, so ``FREED``
stops, the credit scheduler's room falls to zero and the sources stop
receiving credits. No cell is lost.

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
reduced by the grant. A free or skip in the cycle of a grant raises the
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
   ``flushed_*`` of a restart to               at least 4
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

10. Reorder pipeline
====================

10.1 Design
-----------

The reorder unit ``ick_fab_reorder`` keeps one window of ``WINDOW`` cells per
source. Each cycle it classifies up to two arrivals, stores the cells that
fit, releases up to two cells in sequence order on the receive lanes, skips
at most one missing head that has timed out, and empties at most one window
on a flush. Every change to a window is made in one cycle, the update cycle,
against the window state held in flops at the start of that cycle. Arrivals,
releases, skips and flushes of one source can all meet in that cycle, and
section 10.6 gives the outcome of each meeting.

The window state of every source is kept in flops. The stored cells are kept
in the slot RAM, which is written through a stash and read two stages after
the release choice. The state of one source is listed below.

.. table:: Window state per source

   ===============  ==========  ===================================================
   Register         Width       Content
   ===============  ==========  ===================================================
   expected         16          Sequence number of the head
   occupancy        WINDOW      One bit per slot, set while the slot holds a cell
   stored           OCC_W       Cells held in the window
   known            16          Known-sent boundary: every number older than it is
                                known to have been sent
   armed            1           The loss timer runs
   arm_time         TIME_W      Free-running cycle count when the timer was armed
   mark             16          The known-sent boundary when the timer was armed
   expired          1           The timer has run for ``cfg_loss_timeout`` cycles
   ===============  ==========  ===================================================

A cell of sequence number ``s`` occupies slot ``s mod WINDOW``. The slot RAM
holds ``NUM_NODES x WINDOW`` entries of payload and end-of-packet mark in four
banks. Bank ``s[1:0]`` holds the slot at address ``{source, s[WINDOW_W-1:2]}``,
so consecutive numbers of one source are in different banks. Each bank is one
``ick_ram_1r1w`` instance of ``NUM_NODES x WINDOW / 4`` entries.

10.2 Stages
-----------

An arrival, a release and a skip each pass the stages below. The cycle of each
stage is given relative to the cycle ``a`` in which an arrival is taken, the
cycle ``p`` in which a release is chosen and the cycle ``k`` in which a skip
is made.

.. table:: Stages

   =====  ==========  ================================  ==============================
   Stage  Cycle       Reads                             Writes
   =====  ==========  ================================  ==============================
   A      a           arrival bus, expected,            occupancy bit, stored, known,
                      occupancy bit of the slot,        stash entry, drop event
                      ``rx_flow_up``, flush register
   W      a + 1 on    stash head of each bank           RAM bank, stash
   H      every       expected, occupancy               head bits (4 per source)
   P      p           head bits, previous P and K,      expected, occupancy bits,
                      flush register, output room       stored, pick register
   R      p + 1       pick register, stash              RAM read, forward register
   D      p + 2       RAM read data, forward reg.       output queue
   O      p + 3 on    output queue                      receive lanes, release event
   T      every       armed, arm_time, expired,         expired, skip want,
                      expected, mark, head bits         skip candidate
   K      k           skip candidate, expected,         expected, armed, skip event
                      occupancy, arrival bus
   F      f           flush register                    occupancy, stored, known,
                                                        loss state, flushed event
   =====  ==========  ================================  ==============================

Stages A, P, K and F are the update cycle. They all read the window state as
it is at the start of the cycle and their writes take effect together at its
end.

Stage A classifies each arrival of source ``S`` with
``d = seq - expected[S] (mod 2^16)`` in the order below. The first rule that
matches applies.

.. table:: Arrival classification

   ====  ==========================================  ====================
   Rule  Condition                                   Outcome
   ====  ==========================================  ====================
   1     ``rx_flow_up[S]`` low                       drop FLOW_DOWN
   2     ``d < WINDOW`` and the slot is free         stored
   3     ``d < WINDOW`` and the slot is held         drop DUPLICATE
   4     ``d >= 2^15``                               drop STALE
   5     otherwise                                   drop OUT_OF_WINDOW
   ====  ==========================================  ====================

A stored arrival sets its occupancy bit, adds one to ``stored`` and moves
``known`` to ``seq + 1`` when that is newer. Every drop gives one ``drop_*``
event with its cause in the cycle after A. Every stored cell enters the
stash of its bank at the end of A.

Stage H reads, for every source, the occupancy bits at ``expected`` to
``expected + 3``. It selects two aligned groups of four bits by
``expected[WINDOW_W-1:2]`` and shifts them by ``expected[1:0]``, so no search
over the map is made. The four bits are registered as the head bits.

Stages T and K form the loss timer (section 10.5). Stage F takes a flush that
the credit scheduler gave in the cycle before (the flush register), and the
``sent_*`` bus is registered in the same way before it moves ``known``.

10.3 Release choice
-------------------

The head bits that stage P uses were read in the cycle before, so P first
corrects them. For source ``S`` the corrected bits are the head bits shifted
down by the cells that P released and the skip that K made for ``S`` in the
cycle before (at most two places), and they are zero when F flushed ``S`` in
the cycle before. Bits that the cycle before set are not seen until the next
cycle. The corrected bits can therefore miss a stored cell for one cycle but
never show a cell that is not stored. A release or skip in cycle ``p - 1`` thus
lets the next cells of its source, when they were stored by cycle ``p - 2``,
be chosen in cycle ``p``.

Stage P then chooses up to two cells, in round-robin order from a pointer
that moves past the last source chosen:

1. The first source ``S1`` whose head is present (corrected bit 0 set) and
   that is not being flushed in this cycle. When its next cell is present too
   (bit 1 set), both are chosen, ``expected`` and ``expected + 1``, which lie
   in different banks.
2. Otherwise the next source ``S2`` in round-robin order whose head is present,
   that is not being flushed, and whose head bank differs from that of
   ``S1``. Its head is chosen as the second cell.

The choice is made only when the output queue has room for one more pair
after the pairs already in stages R and D. Each chosen source has its
``expected`` raised by the cells chosen, their occupancy bits cleared and
``stored`` lowered. Both chosen cells are read in R, one per bank, so no bank
is read twice.

Stage R issues the read of each chosen cell to its bank and looks up the same
bank's stash for the address. Stage D takes the RAM data, or the newest
matching stash entry when R found one, and appends the pair to the output
queue, with the earlier cell on lane 0.

10.4 Slot RAM writes and the stash
----------------------------------

Each bank has a stash of eight entries, a first-in first-out queue of address,
payload and end-of-packet mark. Every stored arrival is appended to the stash
of its bank at the end of A, so two arrivals in one bank in one cycle append
two entries. In every cycle, each bank with a non-empty stash writes its
oldest entry to the RAM and removes it. A cell therefore reaches its bank no
earlier than ``a + 1``.

``arrival_ready`` is registered. It is high in a cycle only when every stash
will hold at most six entries at the start of that cycle, so the two arrivals
of that cycle can never overflow a stash. The stash never drops a cell.
Each bank writes one entry per cycle, twice the average load of two arrivals
spread over four banks. Random arrivals still put both cells of a cycle in
one bank a quarter of the time. With four entries this held
``arrival_ready`` low on about 2% of cycles at full load, which kept the
receive lanes below the rate target of section 13, so
the stash is eight entries deep. Arrivals that keep to one bank for many
cycles, such as two flows sent in step with equal numbers, still fill a
stash and hold ``arrival_ready`` low for part of the time.

Forwarding covers the two cases in which the RAM cannot return a stored cell.
A cell whose write is still in the stash is read from the stash, and so is a
cell whose write is made in the same cycle as the read, because the entry is
still in the stash during its write cycle. Several entries of one address can
be in a stash at once (a flushed cell and a later cell of the same slot, for
example), and the newest of them is forwarded. Entries of a flushed window are
still written to the RAM. Every later write of the same address is queued
behind them, so the RAM always ends with the newest cell.

A chosen cell was stored in cycle ``p - 2`` or earlier, because stage H reads
the occupancy map a cycle after it was written. Its entry has therefore been
appended to the stash before R looks it up.

10.5 Loss timing
----------------

Each source has one loss timer. ``known`` follows the known-sent boundary: a
stored arrival moves it to ``seq + 1`` and the ``sent_*`` bus moves it to the
reported sent count, each only when the new value is newer. Every number
older than ``known`` is known to have been sent, because a later cell is or
was stored or the sender has reported it sent. A 16-bit free-running counter
``now`` gives the time.

A sent count given in the cycle of a flush is taken after the flush. The
credit scheduler must therefore give no sent count of the old flow in the
flush cycle or later, because such a count would arm the timer with a mark
that the new flow never reaches.

Stage T updates the timer of every source in every cycle, in this order:

1. A flush clears ``armed`` and ``expired`` and sets ``known`` to ``expected``.
2. When the timer is not armed, or it is armed and ``expected`` is no longer
   older than ``mark``, the timer is armed again if ``known`` is newer than
   ``expected``, with ``arm_time = now``, ``mark = known`` and ``expired``
   cleared. Otherwise it is disarmed.
3. An armed timer with ``now - arm_time >= cfg_loss_timeout`` sets
   ``expired``. The flag holds, so a timer left armed for more than 2^16
   cycles does not appear to restart.

A source wants a skip when its timer is expired, ``expected`` is older than
``mark``, and its head bit is clear. Stage T chooses one such source in
round-robin order as the skip candidate for the next cycle. Stage K skips the
candidate's head when, in that cycle, the timer is still expired,
``expected`` is still older than ``mark``, the head's occupancy bit is clear,
no arrival of that source carries the head's number, and the source is not
being flushed. The skip raises ``expected`` by one and gives a ``skip_*``
event in the next cycle. At most one skip is made per cycle in the unit.

A number ``n`` that became known in cycle ``t`` is covered by a timer armed
in cycle ``t + 1`` or later, because ``mark`` holds the boundary at arming.
It is therefore never skipped before ``t + 1 + cfg_loss_timeout``. When the
timer was already running with an older mark, it is armed again within
``cfg_loss_timeout + 3`` cycles of ``t``. With one missing head and no other
source waiting to skip, ``n`` is skipped by ``t + 2 x cfg_loss_timeout + 5``.
Every other missing head of the window older than ``n``, and every skip of
another source chosen first, adds at most one cycle.

10.6 Meetings in one cycle
--------------------------

The table below gives the outcome when events of one source meet in one
update cycle. Two events of different sources never interact, except that
they share the banks, the output queue and the single skip per cycle.

.. table:: Events of one source in one cycle

   ======================================  ============================================================
   Events                                  Outcome
   ======================================  ============================================================
   Two arrivals of one slot                Lane 0 is classified first. When it is stored, lane 1 is a
                                           DUPLICATE.
   Two arrivals of one bank                Both are stored when they qualify. Both enter the stash, lane
                                           0 first.
   An arrival and a release                The arrival is classified before the release. A number that
                                           is released in this cycle is a DUPLICATE.
   An arrival of the head and a skip       The skip is not made and the arrival is stored. The timer
                                           stays expired, and the next head is checked from the next
                                           cycle.
   Another arrival and a skip              The arrival is classified against ``expected`` before the
                                           skip. With credits obeyed this equals the classification
                                           after it.
   An arrival and a flush                  The arrival is classified as though the window were empty,
                                           with ``expected`` unchanged. A stored cell stays in the
                                           window and is not counted in the flush.
   A release and a flush                   The source is not chosen. Cells chosen in earlier cycles are
                                           delivered.
   A skip and a flush                      The skip is not made.
   A release and a skip                    Cannot meet. A release needs the head present and a skip
                                           needs it missing.
   A sent count and any other event        ``known`` takes the newest of its value, the stored arrivals
                                           and the sent count.
   A sent count and a flush                ``known`` is set to ``expected`` first, then moved by the
                                           sent count and the stored arrivals.
   ======================================  ============================================================

With credits obeyed, an arrival of source ``S`` has ``seq`` older than
``freed[S] + WINDOW``, and ``freed[S]`` is never newer than ``expected[S]``,
because the credit scheduler counts a cell as freed in the cycle after it is
chosen for a lane, once ``expected[S]`` has passed it (section 6.2). An
arrival therefore fits the window before the releases and the skip of its
cycle whenever it fits after them.

10.7 Receive lanes
------------------

The output queue holds four pairs. Its oldest pair drives the receive lanes:
lane 0 carries the earlier cell and lane 1 the later one, or nothing. Each
lane is a valid/ready stream whose valid, source, end-of-packet mark and
payload hold until its own handshake. The next pair is presented only after
every cell of the oldest pair has been taken. Lane 1 can therefore be valid
while lane 0 is not, once lane 0 has been taken alone. The consumer must not
take lane 1 in a cycle in which lane 0 is valid and not taken
(``m_rx_ready[1]`` high only with ``m_rx_ready[0]`` high), so that two cells
of one source in one pair leave in order. A consumer that drives one ready for
both lanes meets this rule.

Every handshake gives one ``release_*`` event in the next cycle. With the
lanes always ready, a cell that arrives in sequence order, with no other cell
waiting, is on its lane in cycle ``a + 5`` (A, H, P, R, D, then the output
queue).

10.8 Pipeline model
-------------------

The stages of this section are modelled cycle by cycle in Murphi
(``formal/fab/ick_fab_reorder_pipeline.m``) and checked with Rumur. One rule is
one clock cycle of the unit: it takes up to two arrivals and the lane readies
as parameters and applies stages A, K, P, R, D, O, H, T, W and F in the order
given here. Further rules, between cycles, stand for the credit scheduler (a
flush with a restart, a flow going down, a sent count) and for a loss timer
that expires at any time after arming, which covers every timeout value. The
model sizes and run bounds are listed below.

.. table:: Model sizes

   ==========================  ========  =======================================
   Size                        Model     Unit at product size
   ==========================  ========  =======================================
   Sources                     2         32
   Window                      4         256
   Sequence numbers            mod 16    mod 2^16
   Banks                       4         4
   Stash entries per bank      2         8
   Output queue pairs          2         4
   Arrivals per run            4         any
   Cycles with a lane stalled  1         any
   Flushes per run             1         any
   ==========================  ========  =======================================

A cell carries its own number as payload, so a wrong slot, a RAM word read
while it is written, or a missing forward is seen as a wrong payload. The
model checks that every cell leaves in order and once (the cells of a source
stand oldest first from the lanes back to the pick register, all older than
``expected``), that the payload read is the cell's own, that no skip takes a
stored cell and no release a free one, that the stored count matches the
map, that every held slot is within the credits, that no arrival within the
credits is OUT_OF_WINDOW, that no stash overflows, and that no bank is read
twice in a cycle. Cover points show that a flush, a skip, a skip stopped by
an arrival of the head, a pick of two cells of one source, a pick of two
sources, a pick held for output room, lane 0 taken alone and a stash with two
entries are all reached. Rumur counts a cover point that is never reached as
an error. ``formal/fab/run_pipeline_model`` generates the verifier, compiles
it and fails unless Rumur reports no error within five minutes.

A liveness property states that from every state the unit can drain. Rumur
proves liveness in one thread after the search, and at these sizes that pass
alone runs far past five minutes, so the property is switched off by default
(``DRAIN``).

Reductions without loss
~~~~~~~~~~~~~~~~~~~~~~~

The reductions below merge or drop only states that lead to the same
outcomes as states that are kept.

* Numbers of each source are moved back by a multiple of the window whenever
  ``freed`` passes one. The unit compares numbers of one source only by
  difference, slot and bank, and all three are kept.
* The sources are a Murphi scalarset, and Rumur keeps one state of every pair
  that differs only by an exchange of the two sources. The round-robin
  pointers of stages P and T are exchanged with them. With two sources the
  round-robin order is the pointer's source followed by the other one, so
  every choice stays exact.
* Repeated and stale arrivals are left out, because stage A drops them
  without a change of state. A second arrival of one slot on lane 1 is a
  DUPLICATE and is left out for the same reason. An arrival on lane 1 alone
  is classified as one on lane 0 alone.
* Two arrivals in different banks are taken in one lane order only. They
  meet in no slot and no stash, so both orders give the same state.
* The lane readies are varied only where they change the outcome. Both lanes
  are ready while the output queue is empty, and lane 0 alone is ready only
  while both lanes are valid.
* A lane that is taken alone is emptied at once, so the cell that has left is
  not kept in the state.
* Head bits that stage P will not read in the next cycle are left undefined.
  P reads the bits at the count of cells released and skipped in the cycle
  before, and none after a flush. Rumur stops with an error on a read of an
  undefined value, so the model also checks that P reads no other bit.
* The loss timer expires only before a cycle that starts with the head slot
  free. Stages T and K act on ``expired`` only when the occupancy at the
  start of the cycle shows the head free, so an earlier expiry leads to the
  same states.

Sequence numbers stay modulo 16 rather than 8. Numbers in flight span up to
twice the window (finding M2), so ``newer`` must be exact over eight
numbers, which needs 16 values. Because the numbers are moved back with
``freed``, the larger modulus adds no states.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

The bounds and sizes below leave out behaviour of the unit. Every stage and
bypass of this section is kept in the model, but at these sizes some paths
are never taken.

* A run takes at most four arrivals. Four arrivals fill the window of one
  source, or give both sources cells in one bank in one cycle, or store a
  number of the next window after the head has left, which wraps the slot
  index and moves the numbers back. States that need more than four stored
  cells, such as both windows full at once, are left out. Five arrivals did
  not finish within five minutes (runs below).
* The consumer stalls in at most one cycle, with no lane ready or with lane
  0 alone. The room rule of stage P is still reached without stalls, because
  with two pairs a pick waits while a pick and a read are in flight. Two
  stalled cycles in one run are left out.
* A run has one flush, which can meet the window in any state reached. A
  second flush of the new flow is left out.
* The sent count and flow-down rules are switched off (``SENT_COUNTS`` and
  ``FLOW_DOWN``), so ``known`` moves by stored arrivals only and every flush
  comes with a restart.
* The stash is two entries deep with the same ``arrival_ready`` rule, so an
  arrival is taken only while every stash is empty. Finding M3 gives the
  paths that are not taken as a result.
* A bank receives at most one cell of each source and one cell after the
  flush, so no stash ever needs a third entry. The overflow check still
  holds with ``arrival_ready`` always high (a run of three arrivals shows
  this), so the model does not test the ``arrival_ready`` rule itself.

The findings and decisions of the model are listed below.

.. table:: Model findings

   ====  ==========================================================  ==========================================
   Id    Finding                                                     Decision
   ====  ==========================================================  ==========================================
   M1    A sent count of the old flow that reaches the unit in the   The flush cycle takes the sent count after
         flush cycle moves ``known`` past ``expected`` of the new    the flush, and the credit scheduler gives
         flow, and the timer later skips a number that the new       no sent count of the old flow in the flush
         flow never sent.                                            cycle or later (section 10.5).
   M2    Skips free credits at once while the cells chosen before    The model keeps numbers modulo 16 rather
         them are still in the output queue, so numbers in flight    than 8, so that ``newer`` stays exact over
         span up to twice the window.                                twice the window. The unit is unchanged.
   M3    With two stash entries an arrival is taken only while       The model keeps both paths, and they are
         every stash is empty, and a source has one slot in each     left to the unit testbench. Cover points
         bank, so no entry stays in a stash for more than two        for them were not reached in a run of
         cycles. Stage R reads a cell at ``a + 3`` at the earliest,  three arrivals, so they are not among the
         so the forward from the stash and the read of a word in     model's cover points.
         its write cycle are never taken.
   ====  ==========================================================  ==========================================

The runs are listed below. They were made on a shared machine with 8 cores
that ran other jobs at a load of 20 to 50, and some of the stopped runs ran
beside one another. Only the last configuration is a complete search.

.. table:: Model runs

   ===============================  ============  ========  ==============================
   Configuration                    States        Time      Result
   ===============================  ============  ========  ==============================
   Before the reductions, no run    2.85 million  283 s     No error. Stopped at the time
   bounds                                                   limit: undecided
   Reductions, 8 arrivals,          3.10 million  271 s     No error. Stopped with states
   2 stalled cycles                                         queued: undecided
   Reductions, 6 arrivals,          2.65 million  322 s     No error. Stopped with states
   2 stalled cycles                                         queued: undecided
   Reductions, 5 arrivals,          3.36 million  329 s     No error. Stopped with states
   1 stalled cycle                                          queued: undecided
   As in this file, drain on        875,035       115 s     No error in the search. The
                                                            liveness pass was stopped
                                                            with 0.86 million states
                                                            unproved
   As in this file                  875,035       99 s      No error. All cover points
                                                            reached
   ===============================  ============  ========  ==============================

11. Registers
=============

11.1 Register map
-----------------

Software reaches the registers through the APB4 port. Every register is 32
bits wide at a word-aligned byte offset, and bits that are not listed read as
zero. The configuration is written live: a field acts on the block from the
second core cycle after its write is served, with no shadow set and no
commit. The access types are defined below.

.. table:: Access types

   ======  ==================================================================
   Access  Behaviour
   ======  ==================================================================
   RO      Read only. A write is ignored and completes without error
   RW      Read and write. A counter is cleared by any write, as its row gives
   RW1C    Read, and each bit written with a one is cleared
   ======  ==================================================================

A write changes only the bytes selected by ``PSTRB``, and a write with
``PSTRB`` all zero changes nothing. A write that selects at least one byte
clears a counter, whatever its data. ``PPROT`` is ignored. An access
completes with PSLVERR, read data zero and no effect when its offset is not
in the map or not word aligned, and while the core is in reset. The reset
column gives the value after a core reset.

The registers are listed below. In the offsets, ``s`` is a source node and
``d`` a destination node (0 to ``NUM_NODES - 1``), ``k`` a link (0 to
``NUM_LINKS - 1``) and ``w`` a word of the sender flow states (0 to
``ceil(NUM_NODES / 16) - 1``). The
offsets do not depend on the size parameters, so an offset that lies beyond
the built size is not in the map.

.. table:: Register map

   =================  ====================  ======  ============  ====================================================
   Offset             Register              Access  Reset         Fields
   =================  ====================  ======  ============  ====================================================
   0x0000             ID                    RO      0x49434602    [31:0] block identifier
   0x0004             STATUS                RO      0             [0] NODE_ACTIVE, [1] NODE_ENABLED
   0x0008             ERROR                 RW1C    0             [0] OUT_OF_WINDOW, [1] NO_CREDIT,
                                                                  [2] LINK_DISCARDED
   0x0010             LINK_UP               RO      ``link_up``   [NUM_LINKS-1:0] ``link_up`` of each link
   0x0014             RX_FLOW_UP            RO      0             [NUM_NODES-1:0] receiver flow of each source is UP
   0x0018 + 0x4 w     TX_FLOW_STATE[w]      RO      0             [2i+1:2i] ``TX_STATE`` of destination 16 w + i,
                                                                  i from 0 to 15
   0x0100             NODE_CONTROL          RW      0             [0] ENABLE
   0x0104             NODE_ID               RW      0             [NODE_W-1:0] number of this node
   0x0108             PEER_ENABLE           RW      all ones      [NUM_NODES-1:0] peer enable per node
   0x010C             LINK_ENABLE           RW      all ones      [NUM_LINKS-1:0] link enable per link
   0x0110             QUANTUM               RW      8             [7:0] grant quantum in cells, at least 4
   0x0114             RATE                  RW      0x200         [9:0] egress rate in 1/256 cell per cycle,
                                                                  at most 512
   0x0118             BUCKET_DEPTH          RW      64            [15:0] rate bucket depth in cells
   0x011C             LOSS_TIMEOUT          RW      4096          [15:0] loss timeout in core cycles
   0x0120             QUIET_TIME            RW      4096          [15:0] quiet time in core cycles
   0x0124             REFRESH_PERIOD        RW      1024          [15:0] refresh period in core cycles, at least 64
   0x0128             STATUS_STEP           RW      32            [15:0] STATUS step in cells, at least 1
   0x0200 + 0x4 s     WEIGHT[s]             RW      1             [7:0] deficit round robin weight of source ``s``
   0x1000 + 0x20 s    RX_DELIVERED[s]       RW      0             [31:0] cells of ``s`` released on a receive lane
   0x1004 + 0x20 s    RX_LOST[s]            RW      0             [31:0] missing heads of ``s`` skipped as LOST
   0x1008 + 0x20 s    RX_STALE[s]           RW      0             [31:0] arrivals of ``s`` dropped as STALE
   0x100C + 0x20 s    RX_DUPLICATE[s]       RW      0             [31:0] arrivals of ``s`` dropped as DUPLICATE
   0x1010 + 0x20 s    RX_OUT_OF_WINDOW[s]   RW      0             [31:0] arrivals of ``s`` dropped as OUT_OF_WINDOW
   0x1014 + 0x20 s    RX_FLOW_DOWN[s]       RW      0             [31:0] DATA and STATUS of ``s`` dropped while its
                                                                  receiver flow was DOWN
   0x1018 + 0x20 s    RX_RESTART[s]         RW      0             [31:0] stored cells of ``s`` dropped when its
                                                                  window was emptied
   0x2000 + 0x10 d    TX_SENT[d]            RW      0             [31:0] transmit cells to ``d`` sent
   0x2004 + 0x10 d    TX_NO_CREDIT[d]       RW      0             [31:0] transmit cells to ``d`` dropped for NO_CREDIT
   0x2008 + 0x10 d    TX_FLOW_DOWN[d]       RW      0             [31:0] transmit cells to ``d`` dropped for FLOW_DOWN
   0x3000 + 0x20 k    LINK_SENT[k]          RW      0             [31:0] words sent on link ``k``
   0x3004 + 0x20 k    LINK_RECEIVED[k]      RW      0             [31:0] words taken from link ``k``
   0x3008 + 0x20 k    LINK_CHECK_ERROR[k]   RW      0             [31:0] words of link ``k`` dropped for a check
                                                                  error
   0x300C + 0x20 k    LINK_HEADER_ERROR[k]  RW      0             [31:0] words of link ``k`` dropped for their header
   0x3010 + 0x20 k    LINK_DISCARDED[k]     RW      0             [31:0] words discarded when link ``k`` went down
   =================  ====================  ======  ============  ====================================================

Each counter wraps, is not changed by a read and is cleared by a write. The
words at ``0x101C + 0x20 s``, ``0x200C + 0x10 d`` and ``0x3014`` to
``0x301C + 0x20 k`` are not in the map.

11.2 Status
-----------

``STATUS.NODE_ENABLED`` is the value of ``NODE_CONTROL.ENABLE``, and
``STATUS.NODE_ACTIVE`` is high once the node has been enabled for
``QUIET_TIME`` cycles (section 3.4). ``RX_FLOW_UP``, ``TX_FLOW_STATE`` and
``LINK_UP`` show the state of the served cycle, as the Ickworth Cell-Fabric
Interface Microarchitecture, section 6, defines it. The sender flow states are
encoded as below.

.. table:: Sender flow state encoding

   =====  ========
   Value  State
   =====  ========
   0      DOWN
   1      INIT
   2      WAIT
   3      UP
   =====  ========

11.3 Configuration rules
------------------------

A write that would leave a field outside its rule completes with PSLVERR and
changes nothing, not even the other bytes it selects. The rule is checked on
the value that the register would hold after the byte strobes are applied.
The rules are listed below.

.. table:: Refused writes

   ==============  ==================================================
   Register        A write is refused when
   ==============  ==================================================
   NODE_ID         ``NODE_CONTROL.ENABLE`` is set, whatever the strobes
   QUANTUM         the new value is below 4
   RATE            the new value is above 512
   REFRESH_PERIOD  the new value is below 64
   STATUS_STEP     the new value is 0
   ==============  ==================================================

The node number can therefore change only while the node is disabled. A
write that clears ``NODE_CONTROL.ENABLE`` and a later write of ``NODE_ID``
renumber a node. A peer whose ``PEER_ENABLE`` bit is clear has both of its
flows held DOWN, and a source whose ``WEIGHT`` is 0 is never granted. The
bit of ``PEER_ENABLE`` for the node's own number has no effect, because the
flow to the own number is never up. The reset values of ``QUIET_TIME`` and
``LOSS_TIMEOUT`` suit a fabric whose maximum delay ``D_MAX`` is below 2,048
cycles, because the quiet time must exceed twice ``D_MAX`` (section 3.4).

11.4 Counters and errors
------------------------

Every counter is exact when read while traffic runs. A read returns the count
at the end of one core cycle, the cycle before the one in which the core
domain serves the access, and a clearing write drops exactly the events that
such a read would have returned, so no event is lost or counted twice. The
counts are kept as follows.

* ``RX_DELIVERED[s]`` counts each receive lane handshake of a cell of ``s``,
  and ``RX_LOST[s]`` each skipped head.
* ``RX_STALE[s]``, ``RX_DUPLICATE[s]`` and ``RX_OUT_OF_WINDOW[s]`` count DATA
  cells by the outcome of section 8.2.
* ``RX_FLOW_DOWN[s]`` counts each DATA cell and each STATUS without INIT from
  ``s`` that is dropped because the receiver flow of ``s`` is DOWN.
* ``RX_RESTART[s]`` adds the number of stored cells dropped each time the
  window of ``s`` is emptied, by a STATUS with INIT, a peer disable or the
  node leaving the active state.
* ``TX_SENT[d]``, ``TX_NO_CREDIT[d]`` and ``TX_FLOW_DOWN[d]`` count each
  transmit lane handshake to ``d`` by its outcome (section 7.1).
* ``LINK_SENT[k]`` counts each handshake on the link transmit port,
  ``LINK_RECEIVED[k]`` each word taken on the link receive port, and
  ``LINK_CHECK_ERROR[k]``, ``LINK_HEADER_ERROR[k]`` and ``LINK_DISCARDED[k]``
  the words dropped for the reasons of sections 8.1 and 4.5.

The sticky flags of ``ERROR`` are set by the events below and stay set until
software writes a one to them. A flag whose event occurs in the cycle that
its clearing write takes effect stays set, so no event is missed.

.. table:: Sticky errors

   ==============  ====================================================
   Flag            Set by
   ==============  ====================================================
   OUT_OF_WINDOW   a DATA cell dropped as OUT_OF_WINDOW
   NO_CREDIT       a transmit cell dropped for NO_CREDIT
   LINK_DISCARDED  a word discarded when its link went down
   ==============  ====================================================

11.5 Resets and access timing
-----------------------------

A core reset returns the configuration, the counters and the error flags to
their reset values, and so disables the node. An access that the core domain
answers at or before the first rising edge of ``clk`` at which ``rst_n`` is
low completes normally, because the registers are reset from the registered
copy of ``rst_n``. Every other access in flight, and every access made while
``rst_n`` is low, completes with PSLVERR. The first access after ``rst_n``
rises is served normally. An APB reset alone leaves every register unchanged
(section 3.3).

12. Requests that meet
======================

The outcome wherever two requests meet on one flow, slot or link is listed
below.

.. table:: Requests that meet

   ======================================================  ======================================================
   Case                                                    Outcome
   ======================================================  ======================================================
   Two transmit cells to one destination in one cycle      Consecutive numbers, lane 0 first; with one credit left
                                                           lane 1 is NO_CREDIT
   Two CREDITs for one destination in one cycle            The newer LIMIT counts, the other is not newer
   A CREDIT and a transmit to one destination in a cycle   The cell is policed as section 7.1 gives
   A STATUS and a grant for one source in one cycle        Both apply. The grant is sized from the demand before
                                                           the STATUS, and the next grant sees the STATUS
   Two arrivals of one source in one cycle                 Both classified against the same head, lane 0 first;
                                                           two arrivals of one number store the lane 0 cell and
                                                           drop the lane 1 cell as DUPLICATE
   An arrival of the head in the cycle it is skipped       Section 10
   An arrival, a release, a skip and a flush of one        Section 10
   source in one cycle
   A link going down with a word in its register           The word is discarded and counted, section 4.5
   STATUS with INIT while the window holds cells           The cells are dropped as restart drops
   ======================================================  ======================================================

13. Latencies and targets
=========================

The latencies below hold with the links free and the consumer ready.

.. table:: Latencies

   ==================================================  ============
   Path                                                Cycles
   ==================================================  ============
   Transmit handshake to ``m_link_valid`` with the     at most 4
   cell
   Link handshake of an in-order cell to its receive   at most 8
   lane
   Link handshake of a CREDIT to its first pulse       at most 6
   ==================================================  ============

The targets of the block are listed below. The test that measures each is
given in the Ickworth Cell-Fabric Interface Verification Plan.

.. table:: Targets

   ======================================================  ======================================================
   Figure                                                  Target
   ======================================================  ======================================================
   Transmit lanes, random destinations, upstream holding   both lanes accept on 100% of cycles
   credits, four links taking a word per cycle
   Receive lanes, 8 sources at full credit rate that       both lanes deliver on at least 99% of cycles in steady
   spread their data cells over the links by a rotating    state
   pointer, as section 7.4 gives, fabric delay 20 to 80
   cycles per cell over 4 links, consumer ready
   Latency                                                 as the latency table
   Credit shares, four sources backlogged, weights         each source's delivered share within 2% of its weight
   1:2:4:8, egress rate 1.5 cells per cycle                share over 20,000 cycles
   One flow alone, fabric delay 20 to 80 cycles            at least 0.95 cells per cycle delivered
   Egress rate 1.0 and 1.5 cells per cycle                 delivered rate within 1% of the configured rate
   Order and loss                                          every delivered cell in sequence order per flow,
                                                           delivered once; a cell is missing only when the fabric
                                                           lost it, and is then counted LOST exactly once
   Window                                                  no OUT_OF_WINDOW drop in any run without injected
                                                           protocol faults
   Recovery                                                a lost cell skipped no earlier than the timeout and
                                                           within twice the timeout plus 8 cycles of its gap
                                                           becoming known; a lost CREDIT or STATUS healed within
                                                           one refresh period; a flow back up within two quiet
                                                           times plus two refresh periods after a peer reset
   ======================================================  ======================================================

14. Protocol model
==================

The flow protocol of section 6 is checked by a Murphi
message model, ``formal/fab/ick_fab_messages.m``, with the Rumur model checker
(Debian package ``rumur``). ``make model`` translates the model, compiles the
verifier with ``cc -O2 -mcx16`` and runs it, then runs each fault copy of
section 14.5. It prints the states explored, the run time and the load of
every run and fails unless the model passes and every copy fails with its
expected property.
The copies are made under ``build/model/`` by a ``sed`` program in
``formal/fab/run_models``.

14.1 What is modelled
---------------------

The model holds two nodes. Each node has a sender flow towards its peer
(DOWN, INIT, WAIT, UP with limit, sent count, status number and backlog) and a
receiver flow from its peer (DOWN, UP with expected, granted, freed, reported
sent count, last status number, reported backlog and the window slots). The
node quiet state, the peer enable and the upstream queue are modelled as well.

Every message in flight sits in an unordered pool of one fabric direction, so
any message can overtake any other. The fabric can lose any message. One fault
is placed in a run at any time: a reset of either node, or a disable of its
peer by either node, which can enable the peer again later. Each transition of the
sections 6.1 and 6.2 is a rule or a message arrival. Messages that a state
ignores by this specification are ignored, and arrivals that the protocol rules
out are errors.

The credit scheduler grants any number of cells from 1 up to the smaller of
the room (``WINDOW - (GRANTED - FREED)``) and the demand
(``BACKLOG - (GRANTED - REP_SENT)``), which stands for the quantum, the weights
and the rate bucket. A CREDIT with the granted count can be sent at any time
while the flow is up, and a STATUS at any time in WAIT and UP, which covers
both the messages after a change and the refresh. The reorder window stores an
arrival in its slot, releases a stored head and skips a missing head once a
later cell is stored or the reported sent count is newer than the head.

14.2 Timing abstractions
------------------------

The model has no clock. Each timer is a guard on the time-out event instead.

* A quiet time (node quiet after a reset or enable, the sender's wait in DOWN
  and its wait in WAIT) runs out only when no message that is old against it
  is in flight in either direction. A message is old when it was in flight
  when the timer started, or when it was in flight or sent as a reply at the
  moment such a message arrived. This is the quiet time of more than two
  fabric delays that case 1 of section 14.4 requires.
* The loss timeout is not timed. A missing head can be skipped while its cell
  is still in flight, and the cell is then dropped as STALE on arrival.
* RESYNC is owed once DATA or STATUS without INIT reaches a down receiver
  flow, and it is sent at any later time, which stands for the limit of one
  per refresh period. A RESYNC sent at any time while the source is down
  would add nothing but states, because a RESYNC outside UP is ignored.
* The fabric's maximum delay is a bound on counts: a count moves on only while
  every message in flight that carries a count of the same kind lags it by
  less than half the count range. At product size this requires the maximum
  delay to be shorter than the time for a flow to send 2^15 cells or STATUS
  messages, which is true by a wide margin.

14.3 Sizes and checks
---------------------

The sizes are given in the table below.

.. table:: Model sizes

   ==========================  =====================================================
   Item                        Size
   ==========================  =====================================================
   Window                      2 cells
   Cell counts and limits      modulo 8, newer than for a difference of 1 to 4
   Status numbers              modulo 4, newer than for a difference of 1 to 2
   Fabric                      2 links per direction, one message each
   Upstream queue              0 or 1 cell
   Faults                      one reset or one peer disable per run, at either
                               node, and any number of losses
   Data flows                  node 0 to node 1, with both nodes' resets and
                               disables and the CREDIT traffic back
   ==========================  =====================================================

The count range of 8 is safe because every cell count or limit that is
compared lags the count it is compared with by less than 4, by the delay bound
of section 14.2. Cell counts in flight lie in ``[FREED, FREED + WINDOW)`` or,
after a skip, lag the sent count by less than 4, and limits in flight lag the
granted count by less than 4. A stale cell therefore gives ``SEQ - EXPECTED``
of 5 to 7, which is STALE, and an old CREDIT is never newer than the limit it
meets. It is also the smallest range in which an old limit can be newer than
a restarted one by more than the window, which F1 needs. At most two STATUS
messages of a flow are in flight and they differ by one, so an old one is one
behind the last number taken and a range of 4 keeps it from being newer. Counts of one flow are kept
relative to the receiver's expected number and status numbers relative to the
last number the receiver took, because the protocol compares counts only with
each other. A reset restarts the counts at zero. Its placement against the
messages in flight is not varied, because none of them outlives the node's
quiet time and the receiver flow stays down until the next INIT, which sets the
sender's counts from the receiver's.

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
   flow delivers again once faults stop        from every state with faults stopped, a state
                                               with the window head stored is reachable
                                               (liveness)
   ==========================================  ===============================================

Cells are delivered in order by construction of the window, and once, because
no DUPLICATE arrival and no cell of an earlier flow reaches an up receiver. A
cell is missing only when the fabric lost it, when it was stored and dropped by
a window flush (a restart drop), or when it arrived at a down or quiet receiver
(a flow-down drop). The skip check covers the remaining way, a skip of a number
that was never sent. The deadlock check of the checker is also on. Faults
(loss, reset, disable) stop for good at a nondeterministic point, after which
the liveness property must hold. Enabling a peer again is not a fault and
stays possible.

14.4 Counterexamples
--------------------

Case 1, a stale ACK after a sender reset, was found with a quiet time of more
than one fabric delay, the rule that section 3.4 first gave.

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

Case 2, the F1 restart at zero, is found on the copy ``restart_at_zero``.

1. A's flow to B starts (INIT, ACK), and A is reset while B's flow is up.
2. B sends a refresh CREDIT with its granted count while A is quiet. The
   fabric holds it.
3. A's quiet time runs out, its flow enters INIT and sends STATUS with INIT.
4. B takes the INIT and, in the copy, restarts its counts at zero, 3 below
   its expected number. It replies ACK with base and limit 0.
5. A takes the ACK and enters WAIT with sent 0 and limit 0.
6. The held CREDIT arrives. Its limit is 3 in the new numbering, newer than
   0, so A's limit rises to 3, one more than the window. The window at the
   sender fails, and the third cell would arrive OUT_OF_WINDOW.

Testbench case ``fab_restart_stale_credit``: the block under test is the
receiver B, with a flow from the peer model up and a granted count far from
zero (5,000 cells carried). The peer model restarts its flow and sends INIT
after its quiet time. The fabric model holds the refresh CREDIT that B sends
just before the INIT arrives and delivers it after the ACK. Expected: the ACK
carries BASE = ``EXPECTED`` and LIMIT = ``GRANTED``, the held CREDIT's LIMIT is
not newer than the ACK's, the peer model's limit never passes ``FREED +
WINDOW``, and no OUT_OF_WINDOW drop is counted.

Case 3, the F3 STATUS reorder, is found on the copy ``status_always``.

1. A's flow to B starts (INIT, ACK) and A enters WAIT.
2. A sends STATUS number 1 and then STATUS number 2 with a new sent count or
   backlog.
3. Number 2 arrives first and is taken. Number 1 arrives later and, in the
   copy, is taken as well, so B goes back to the older view.

With the STATUS number of section 5, number 1 is not newer than 2 and
is ignored. Testbench case ``fab_status_reorder``: the block under test is the
receiver with a flow from the peer model up. The peer model sends STATUS
(number n, sent S, backlog 0) and STATUS (n + 1, S, 6), and the fabric model
delivers n + 1 first. Expected: ``REP_BACKLOG`` stays 6 and CREDIT for the six
cells is sent at once, without waiting a refresh period.

14.5 Fault copies
-----------------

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

The copy ``status_by_sent`` fails only on the liveness property, which is
checked after the whole state space has been explored. A receiver that ignores
a STATUS with an unchanged sent count misses a rise of the backlog, so a flow
whose INIT reported no backlog never gets credit. The copy ignores the status
number, so the check that the receiver never takes an older STATUS is removed
from it as well.

``make model`` also runs the model with faults that never stop
(``FAULTS_STOP`` false, run ``safety``), which checks every safety property
and deadlock without the liveness property in a smaller state space, and the
same with two faults in a run (run ``safety_two_faults``). A run
that has no result within 300 s fails (``TIME_LIMIT``, in seconds, changes the
limit). The results of every run on an 8-core machine shared with other jobs
are given in the table below, with ``THREADS`` at 8 and the load average over
one minute at the start of the run. The threads of the verifier share one
state set, so a failing copy stops after a number of states that varies from
run to run.

.. table:: Runs

   ===================  ==========  ========  =====  ==========================================
   Run                  States      Time (s)  Load   Result
   ===================  ==========  ========  =====  ==========================================
   safety               617,727     19        23.2   pass
   safety_two_faults    2,618,441   73        22.0   pass
   messages             1,186,260   84        35.5   pass
   restart_at_zero      248,178     6         51.1   fails, window at the sender
   status_by_sent       1,192,884   72        48.1   fails, liveness of the flow into node 1
   status_always        1,077       0         26.6   fails, STATUS older than the one taken
                                                     before
   quiet_one_delay      749         0         24.6   fails, STATUS of an earlier flow
   ===================  ==========  ========  =====  ==========================================

14.6 Decisions
--------------

* The quiet time must exceed twice the fabric's maximum delay (case 1).
* A reply (ACK) that finds its fabric direction full is lost, as the fabric may
  lose it, so that an arrival never waits for room.
* A node reset leaves the peer enabled, because configuration is written
  before the node is enabled.
* The status number after a reset is not varied, because no STATUS of the old
  flow outlives the quiet time and the receiver takes the number of the next
  INIT.
* A sender entering DOWN forgets its limit and sent count, which only an ACK
  sets again.
* An INIT from a peer that is disabled is ignored, as the peer disable keeps
  the receiver flow down.
* ``FREED`` equals ``EXPECTED`` at every step. The few cycles by which
  ``FREED`` follows in the RTL only delay credits.

14.7 What is left out
---------------------

The model leaves out cycle timing and the latencies, the two transmit and
receive lanes and the same-cycle cases of section 12, the
pending credit pulses and the destination-up output, the loss timeout and its
precision, the quantum, weights and rate bucket, the status step, link up and
link enables, check errors and header errors. The reverse data flow from node
1 to node 0 is left out to keep the run short (``BOTH_FLOWS`` in the model
turns it on). Both flows run
the same rules and meet only through node resets, disables and shared link
room, which the single flow sees as well. Repeated messages from the fabric
are left out.

Four further cuts keep each run within five minutes. They are listed in the
table below.

.. table:: Cuts of the state space

   ========================  ===================================================
   Cut                       Effect on the checks
   ========================  ===================================================
   one fault per run         two faults in a run are checked for safety only
   reset at zero only        none, the placement of zero is dead state
   idle fields undefined     none, the fields are never read in those states
   symmetry of the places    none, the two places of a pool are interchangeable
   ========================  ===================================================

One fault per run is the only cut that leaves behaviour out. A fault is a
reset of either node or a peer disable by either node. Each fault case
of section 14.4, and each fault copy, needs a single reset or none. After a
fault the flow recovers under unbounded loss and reordering, with the quiet
time, RESYNC, the new INIT and its ACK all checked against the messages of
the flow before. A second fault while the first is still being recovered from
is left out. A run with two faults (``FAULTS_MAX`` set to 2) gives the same
safety checks over any two faults, a reset and a disable in either order
included, and its result is in the table of section 14.5. With one reset and one disable and the liveness
check, the search ended after 4.2 million states in about 120 s, but the
liveness check still had 971,198 states to decide when it was stopped at
300 s.

A reset places the receiver's zero at count 0 only, not at each of the 8
count values against the messages in flight. Every message in flight at the reset is old against the node's quiet time, so it is
dropped or has left the fabric before the node takes any message, and the
receiver flow stays down until an INIT, whose ACK gives the sender its counts.
No count of the new flow is therefore ever compared with one from before the
reset, and the placement only multiplied the states.

The receiver's freed count, reported sent count and reported backlog are
undefined while its flow is down, because the INIT sets them before they are
read. The ages of the messages in flight against a node are set to fresh when
none of its quiet times is running (the node is active, and its sender is in
INIT or UP or has no modelled flow), because each quiet time starts by marking every message in flight
as old.

The places of a pool form a scalarset, and the verifier is built with
Rumur's heuristic symmetry reduction (``SYMMETRY`` in ``run_models`` turns it
off). A state and the state with its two places swapped are one state.

Three other cuts were not taken. The fabric already holds one unordered pool
of 2 messages per direction. One place would leave out the overtaking of
finding F3 and the held CREDIT beside the ACK of finding F1, and the pool
bounds the messages of one kind in flight already. The count range of 8 is
the smallest that finding F1 needs (section 14.3). The upstream queue of 0 or
1 cell is the smallest that lets the reported backlog change, which the
liveness failure of ``status_by_sent`` needs.
