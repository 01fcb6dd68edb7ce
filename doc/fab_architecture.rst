==================================================
Ickworth Cell-Fabric Interface Microarchitecture
==================================================

1. Structure
============

The cell-fabric interface ``ick_fab`` is built from six units. The top level
holds only the registered reset copies, the node quiet timer and the wiring.
Widths, message types and field positions are defined once, in
``rtl/fab/ick_fab_defs.vh`` and ``rtl/fab/ick_fab_params.vh``.

.. table:: Units

   ====================  ==========================================================
   Module                Contents
   ====================  ==========================================================
   ick_fab_tx_flow       Transmit lanes, credit policing and numbering per
                         destination, credit limits, credit pulses, sender flow
                         states, backlog and STATUS generation
   ick_fab_link_tx       Data cell queue, per-link output registers, placement of
                         control messages and data cells on the links
   ick_fab_link_rx       Per-link input FIFOs, check-error and header checks, merge
                         of two data cells and two control messages per cycle
   ick_fab_reorder       Per-source windows, slot RAM, classification, loss timing
                         and the two receive lanes
   ick_fab_credit_sched  Receiver flow states, granted and freed counts, reported
                         sent counts and backlog, deficit round robin, rate bucket,
                         CREDIT messages
   ick_fab_registers     APB4 slave and crossing, configuration, counters, status
   ====================  ==========================================================

The node quiet timer is loaded with the configured quiet time while the node
is disabled and counts down once it is enabled. ``node_active`` is high once
the count has reached zero. A core reset disables the node, so every reset and
every enable is followed by a full quiet time.

2. Unit interfaces
==================

The buses between the units are listed below. Lane-indexed buses are packed
with lane 0 in the low bits. Every bus in this table is driven from a register
or from logic that depends only on registers of the driving unit, except where
the table says otherwise.

.. table:: Internal buses

   =====================  =====================  ==============  ===================================================
   Bus                    From, to               Protocol        Rule
   =====================  =====================  ==============  ===================================================
   ``cell_*``             tx_flow, link_tx       valid, room     Up to two cells per cycle, each written into the
                                                                 data cell queue at the end of the cycle. The
                                                                 cells presented in a cycle never exceed
                                                                 ``cell_room``, the free entries of the queue at
                                                                 the start of that cycle.
   ``status_msg_*``       tx_flow, link_tx       valid/ready     One STATUS. Valid and fields held until ready,
                                                                 or withdrawn after a cycle with ``node_active``
                                                                 low.
   ``credit_msg_*``       credit_sched, link_tx  valid/ready     One CREDIT. Valid and fields held until ready,
                                                                 or withdrawn after a cycle with ``node_active``
                                                                 low.
   ``arrival_*``          link_rx, reorder       valid, ready    Up to two DATA cells. ``arrival_ready`` is one
                                                                 register for both lanes, and lane ``l`` transfers
                                                                 in a cycle with ``arrival_valid[l]`` and
                                                                 ``arrival_ready`` high.
   ``credit_in_*``        link_rx, tx_flow       valid           Up to two CREDITs per cycle, always taken.
   ``status_in_*``        link_rx, credit_sched  valid           One STATUS per cycle, always taken. At most two
                                                                 control messages leave link receive per cycle.
   ``rx_flow_up``         credit_sched, reorder  level           Receiver flow state of every source.
   ``flush_*``            credit_sched, reorder  valid           Empty one source's window, one per cycle.
   ``sent_*``             credit_sched, reorder  valid           Reported sent count of one source, one per cycle.
   ``free_*``             reorder, credit_sched  valid           One per cell that leaves its window for a receive
                                                                 lane, in the cycle after it is chosen.
   ``release_*``          reorder, registers     valid           One per receive lane handshake.
   ``skip_*``             reorder, credit_sched  valid           One missing head skipped as LOST.
   ``drop_*``             reorder, credit_sched  valid           One per dropped arrival, with its cause.
   ``flushed_*``          reorder, credit_sched  valid           Cells dropped by one flush, and ``EXPECTED`` of
                                                                 the source once the flush has taken effect. The
                                                                 registers take the count too.
   ``status_down_*``      credit_sched, regs     valid           A STATUS dropped because its flow was down.
   ``tx_event_*``         tx_flow, registers     valid           Outcome of each transmit lane handshake.
   =====================  =====================  ==============  ===================================================

3. Transmit path
================

The transmit path is ``ick_fab_tx_flow`` followed by ``ick_fab_link_tx``. A
cell taken on a transmit lane in cycle ``c`` is policed and numbered in cycle
``c+1`` and presented on the ``cell_*`` bus in that same cycle. Link transmit
writes it into its data cell queue at the end of ``c+1``, places it on a free
link register at the end of ``c+2``, and the cell is on ``m_link_valid`` in
cycle ``c+3``. The figure is 3 cycles against the 4 that the specification's
section 13 allows.

The transmit flows are split into the three modules below.

.. table:: Transmit flow modules

   =========================  ==========================================================
   Module                     Contents
   =========================  ==========================================================
   ick_fab_tx_flow            Lane registers and ready, the cell bus, lane outcomes,
                              the time base shared by every flow timer
   ick_fab_tx_flow_state      Per destination the flow state, limit, sent count, pulses
                              issued and the flow timer, policing, received CREDITs,
                              credit pulses and destination up
   ick_fab_tx_flow_status     Per destination the backlog, status number, the counts of
                              the last STATUS and the refresh timer, STATUS requests,
                              the round-robin pick and the STATUS output register
   =========================  ==========================================================

The unit takes ``cfg_node_id`` in addition to the ports of the unit
interface, because the flow to the node's own number must stay DOWN (the
specification's section 6.1).

3.1 Pipeline
------------

The transmit lanes go through the stages below.

.. table:: Transmit lane stages

   =====  ==========  ==============================================================
   Cycle  Stage       Work
   =====  ==========  ==============================================================
   c      Accept      Lane handshake, cell registered
   c+1    Police      Flow state, limit and sent count read, both lanes policed and
                      numbered, sent counts written, cells presented on ``cell_*``
   c+2    Report      Outcome on ``tx_event_*``, new sent counts to the STATUS logic
   =====  ==========  ==============================================================

The sent counts are read and written in the policing cycle, so the next
cycle's cells see them without a bypass.

3.2 Lane ready
--------------

``s_tx_ready`` is a register. Cells taken in cycle ``k`` reach the queue of
link transmit in ``k+1``, and cells being policed in ``k`` are presented in
``k``, so neither is counted in ``cell_room`` yet. The lanes open for cycle
``k+1`` by the room left after both, as the table below gives.

.. table:: Lane ready for the next cycle

   ==========================================================  ==============
   ``cell_room - policed cells - cells taken``, in cycle k     ``s_tx_ready``
   ==========================================================  ==============
   2 or more                                                   both lanes
   1                                                           lane 0
   0 or less                                                   none
   ==========================================================  ==============

With every link taking a word per cycle, link transmit holds at most the two
cells written in the previous cycle, ``cell_room`` is 6 at the start of each
cycle, and both lanes stay ready. Cells dropped by the policing still count
against the room for the one cycle they spend in the pipeline.

3.3 Policing and numbering
--------------------------

Both lanes are policed against the flow registers as they are at the start of
the policing cycle. A lane is sent when its flow is UP and ``LIMIT`` is newer
than ``SENT``. When both lanes go to one destination and lane 0 is sent, lane
1 takes ``SENT + 1`` and needs ``LIMIT - SENT`` of at least 2, so with one
credit left lane 1 is dropped for NO_CREDIT. A lane that is not sent reports
NO_CREDIT when its flow is UP and FLOW_DOWN otherwise.

The destination of each lane is registered twice when the cell is accepted,
in binary and one-hot. The flow state, ``LIMIT`` and ``SENT`` of a lane are
read through the one-hot copy with an AND-OR, because the decode of the
binary copy, with a fanout of 32, left too little of the cycle for the
subtraction, the compares and the queue write in link transmit behind them.

A CREDIT on ``credit_in_*`` in cycle ``t`` is registered on entry, updates
the flow at the end of ``t+1`` and counts for cells policed from ``t+2`` on.
The register is there because the limit compare behind the 32-way
destination mux does not fit in the cycle with the unit's input budget. Link
receive presents a CREDIT two cycles after its link handshake, so a CREDIT
applies to every cell whose lane handshake is at least 3 cycles after the
CREDIT's link handshake. This is inside the 4 cycles of the specification's
section 7.1.

3.4 Received CREDITs
--------------------

Each registered credit lane compares its LIMIT with the limit of its flow,
and the two lanes compare their limits with each other. A lane with RESYNC set
carries no limit. The updates of one flow in a cycle are listed below, with
``s`` the flow state at the start of the cycle.

.. table:: CREDIT updates of one flow

   ===========  ====================================  ====================================================
   ``s``        CREDITs in the cycle                  Update
   ===========  ====================================  ====================================================
   INIT, WAIT   at least one with ACK                 ``SENT`` = BASE of the ACK with the newer limit (lane
                                                      0 when neither is newer), ``LIMIT`` = the newer of
                                                      that ACK's limit and the other lane's limit
   WAIT, UP     otherwise, the newer limit of the     ``LIMIT`` = that limit when it is newer than ``LIMIT``
                lanes                                 (ACK is ignored in UP)
   UP           one with RESYNC                       DOWN at the end of the cycle
   DOWN, INIT   without ACK, or RESYNC                ignored
   ===========  ====================================  ====================================================

Pulses owed are kept as a count of pulses issued. On entry to UP the count
is set to ``SENT``, and while the flow is UP and stays UP a pulse is given and
the count raised in every cycle where it differs from ``LIMIT``. This is the
``PENDING`` of the specification's section 6.1, since ``LIMIT - issued``
starts at ``LIMIT - SENT`` and grows with every raise. A raise in cycle ``t``
on ``credit_in_*`` gives its first pulse on ``m_credit`` in ``t+3``, which is
5 cycles after the CREDIT's link handshake against the 6 of the
specification's section 7.2. ``m_credit`` and ``m_dest_up`` are registers, and
a pulse is only given in a cycle where the flow remains UP, so a pulse is never
seen without ``m_dest_up``.

3.5 Flow states and timers
--------------------------

Every flow has one timer for the quiet time in DOWN and the wait in WAIT. The
timer stores the value of a free-running 16-bit time base when it is loaded,
compares the elapsed time with ``cfg_quiet_time`` every cycle and keeps a done
flag, which is set before the time base can wrap. A timer loaded in cycle
``L`` is done from cycle ``L + max(Q, 1) + 1`` on, with ``Q`` the quiet time,
and the flow changes state at the end of that cycle. A reset counts as a load
in the first cycle after it. The transitions are taken
in the order of the table below.

.. table:: Sender flow transitions in priority order

   ====  ===================================================  ======================  ==========
   Rank  Condition                                            Next state              Timer
   ====  ===================================================  ======================  ==========
   1     peer disabled, node not active, or the node's own    DOWN                    loaded
         number
   2     UP and a CREDIT with RESYNC                          DOWN                    loaded
   3     INIT and a CREDIT with ACK                           WAIT                    loaded
   4     DOWN and the timer done                              INIT
   5     WAIT and the timer done                              UP
   ====  ===================================================  ======================  ==========

A flow that is disabled is held in DOWN with its timer loaded in every cycle,
so the quiet time runs from the cycle after it is enabled again. A CREDIT with
ACK in WAIT does not load the timer. When the timer runs out in the same cycle
as an ACK arrives in WAIT, the flow enters UP with the counts of that ACK.

3.6 STATUS messages
-------------------

Each flow keeps the backlog, its status number and the sent count and
backlog of its last STATUS. A backlog report is registered on entry and taken
in the next cycle, so a STATUS loaded two cycles after the report carries it.
The events below raise a STATUS request for a flow that is not DOWN. Each is
found in the cycle after its cause and registered, because the mux, subtract
and compare fill that cycle, and it raises the request in the cycle after.
The backlog report's destination is registered in binary and one-hot, and
the flow's backlog and last backlog are read through the one-hot copy.

* A backlog report moves the backlog between zero and non-zero.
* A backlog report is at least ``cfg_status_step`` away from the backlog of
  the last STATUS, and not equal to it.
* A sent cell moves ``SENT`` at least ``cfg_status_step`` past the sent count
  of the last STATUS.

An event is compared with the counts recorded before the pick of its cycle.
A pick of the flow in that cycle or the next already carries the sent count
that the event saw, so the event raises no request. A report found in the
cycle of its flow's pick is judged again against the backlog that the pick
carried. Its difference to that backlog is registered, and the step compare
is made in the next cycle, because a second compare does not fit beside the
first. A STATUS is therefore sent only for a change after the last STATUS
was loaded.

A refresh timer per flow, on the same time base, sets a refresh flag once
``cfg_refresh_period`` cycles have passed since the flow's last STATUS. A
flow in INIT is eligible on its first INIT cycle and on its refresh flag. A
flow in WAIT or UP is eligible on a request or its refresh flag. Requests
raised in INIT are kept and served once the flow reaches WAIT.

One eligible flow is picked per cycle, round robin from a pointer that moves
past the flow picked, whenever the STATUS output register is empty or being
taken. The pick loads the register with the flow's number plus one, ``SENT``
and the backlog at the start of the cycle, and INIT set when the flow is in
INIT. In the same cycle it raises the status number, records the sent count
and backlog, restarts the refresh timer and clears the request. A request is
cleared when the flow is DOWN. The register holds the message until
``status_msg_ready``, so a STATUS reaches link transmit one cycle after its
pick at the earliest.

No flow is picked in a cycle in which ``node_active`` is low, and the output
register is emptied at the end of that cycle. The flows still hold their
states in the first such cycle and go DOWN only at its end, so the pick must
be stopped by ``node_active`` itself.

3.7 Link transmit
-----------------

Link transmit holds the data cell queue, one holding register pair per
control message type, and one output register per link.

The queue holds 8 cells in flops, written at up to two entries and read at up
to two entries per cycle, with the valid lane cells packed so that the first
valid lane is written first. ``cell_room`` is 8 minus the cells held at the
start of the cycle. The CREDIT and STATUS holding registers hold two messages
each, and their ready is a register that is high while at most one message
will be held after the cycle, so one message per cycle of each kind can pass
without a gap.

A link is usable while its registered ``link_up`` is high and its bit of
``cfg_link_enable`` is set. Its output register is free when it is empty or
taken this cycle. Each cycle the items offered are the head CREDIT, the head
STATUS and the two oldest cells, in that order, and the free usable links are
ranked in order from a rotating link pointer. The link of rank ``r`` takes the
item ``r`` of that list, so control messages always go first, and the pointer
moves past the last link that took an item. A cell of the queue is thus on a
link one cycle after it is written when enough links are free.

A word that is not taken while its link is not usable is discarded at the end
of the cycle. ``link_sent`` and ``link_discarded`` are registered pulses one
cycle after the handshake or the discard. Every word carries ``cfg_node_id``
as its source, taken when the word is placed.

In a cycle in which ``node_active`` is low no link is free, so nothing is
placed, and at the end of the cycle every output register, both holding
register pairs and the queue pointers and count are cleared without a
``link_sent`` or ``link_discarded`` pulse. A handshake in that cycle still
completes. The holding registers' ready is high while the node is not
active, so a message or cell handed over then is taken and dropped. The
queue entries are written as usual, because the cleared count hides them,
which keeps ``node_active`` off the path from the lane policing into the
queue.

3.8 Unit tests
--------------

Each unit has a testbench with its own reference model, and its checker is
bound in every run. The first test of each list, ``random``, runs the widest
mix at several sizes and settings. The tests of the transmit path are listed
below.

.. table:: Transmit path unit tests

   ===========================  ================  ===================================================
   Folder                       Test              Content
   ===========================  ================  ===================================================
   ``dv/fab/unit/link_tx``      smoke, random     Random cells and messages, link ready, link up and
                                                  enable changes, every word checked against the
                                                  model's placement
                                backpressure      Links taking a quarter of the words
                                full_rate         Every link taking a word per cycle, both lanes written
                                                  every cycle, ``cell_room`` never below 6
                                link_down,        Links going down or being disabled with words held
                                link_disable
                                node_drop         The node stopping being active with the links stalled
                                                  and every register full, a link going down or being
                                                  disabled in the same cycle, then a new node number
                                reset_mid         Reset in mid-traffic
   ``dv/fab/unit/tx_flow``      smoke, random     Flows started by a peer model, CREDITs, RESYNCs, peer
                                                  disables, an upstream that spends its pulses
                                full_rate         Both lanes ready on every cycle once the flows are up
                                overdraw          Cells without credit, lane 1 dropped with one credit
                                                  left
                                credits           Two CREDITs and two ACKs for one flow in one cycle,
                                                  old CREDITs, ACKs after a repeated INIT
                                status            Backlog reports with STATUS steps of 0, 1 and 8
                                restart           RESYNC, peer disable and node inactive, short quiet
                                                  times
                                node_drop         The node stopping being active often while STATUS
                                                  messages wait for ready
                                stale_ack         Reset while an ACK is in flight, which then meets a
                                                  DOWN flow and is ignored
                                reset_mid         Reset in mid-traffic, with the node inactive or left
                                                  active
   ===========================  ================  ===================================================

Every test of ``dv/fab/unit/tx_flow`` also checks that each STATUS without
INIT is due. The model keeps the sent counts and backlog reports of each flow
since its last STATUS, and the next STATUS must follow a zero crossing of the
backlog, a move by ``cfg_status_step`` from the counts that the last STATUS
carried, or a refresh period. It also checks that a due STATUS leaves within
the bound that the Ickworth Cell-Fabric Interface Verification Plan gives in
section 3.5.

4. Receive path
===============

The receive path is ``ick_fab_link_rx`` followed by ``ick_fab_reorder``.

4.1 Link receive
----------------

Each link has a FIFO of 4 words in flops. ``s_link_ready`` is a register,
high while the FIFO has a free entry at the start of the cycle, and a word
taken in cycle ``t`` is at the FIFO head in ``t+1``. A word is checked as it
is taken, so a dropped word never holds an entry. The outcomes of a taken
word are listed below in the order they are tested.

.. table:: Checks on a taken word

   =============================================  ====================  =============================
   Condition                                      Outcome               Count
   =============================================  ====================  =============================
   ``node_active`` low                            dropped               ``link_received``
   ``s_link_error`` set                           dropped               ``link_check_error``
   TYPE 0, DST not ``cfg_node_id``, or SRC equal  dropped               ``link_header_error``
   to ``cfg_node_id``
   otherwise                                      stored                none
   =============================================  ====================  =============================

Every taken word is counted on ``link_received``. The three count outputs
are registered pulses one cycle after the handshake. While ``node_active`` is
low the FIFOs are emptied at the end of every cycle and nothing is passed on.

Each cycle the FIFO heads are merged into the output registers below.

* Data takes the first two DATA heads in order from the data pointer, and
  only when the arrival registers are empty or taken in this cycle. The
  pointer moves past the second head taken.
* Control takes the first two heads in order from the control pointer that
  are a CREDIT, or a STATUS with no STATUS ahead of it in that order. The
  pointer moves past the first head taken, so a STATUS passed over leads the
  order within a few cycles and no link waits more than ``2 x NUM_LINKS``
  cycles.
* CREDITs fill ``credit_in`` lane 0 before lane 1, and a STATUS goes to
  ``status_in``.

A head that is not taken blocks its FIFO, so a DATA head held by
``arrival_ready`` also holds the control words behind it on that link. Every
output is a register. The arrival lanes hold their cells until
``arrival_ready``, and the control outputs are valid for one cycle. A word
taken in cycle ``t`` reaches the outputs in ``t+2`` when it is at the head of
its FIFO and is picked.

The unit tests in ``dv/fab/unit/link_rx`` check every output, ready and count
against a model of the FIFOs and the two pointers. They cover random traffic,
control-heavy and STATUS-heavy mixes, arrival backpressure, check and header
errors, the node going inactive, reset in mid-traffic, and 2, 3 and 8 links.

4.2 Reorder
-----------

The reorder unit is built from three modules. Its pipeline, forwarding paths
and same-cycle outcomes are given in the Interface Specification, section
Reorder pipeline.

.. table:: Reorder modules

   ======================  ==================================  ====================================
   Module                  File                                Contents
   ======================  ==================================  ====================================
   ick_fab_reorder         ``rtl/fab/ick_fab_reorder.v``       Classification, window state, head
                                                               bits, release choice, loss timer,
                                                               events
   ick_fab_reorder_bank    ``rtl/fab/ick_fab_reorder_bank.v``  One slot RAM bank behind
                                                               ``ick_ram_1r1w`` with its eight-entry
                                                               write stash and forward lookup
   ick_fab_reorder_out     ``rtl/fab/ick_fab_reorder_out.v``   Output queue of four cell pairs and
                                                               the two receive lanes
   ======================  ==================================  ====================================

The state of the unit at product size is listed below.

.. table:: Reorder storage at product size

   ==========================  ==================  ==============================================
   Storage                     Size                Kind
   ==========================  ==================  ==============================================
   Occupancy maps              32 x 256 bits       Flops
   Expected, known, mark       3 x 32 x 16 bits    Flops
   Stored counts               32 x 9 bits         Flops
   Loss timers                 32 x 18 bits        Flops (armed, expired, arm time)
   Head bits                   32 x 4 bits         Flops
   Slot RAM                    4 x 2,048 x 33      ``ick_ram_1r1w``, four parts of 512 rows per
                                                   bank
   Stashes                     4 x 8 x 44 bits     Flops
   Output queue                4 x 76 bits         Flops
   ==========================  ==================  ==============================================

The head bits are read from each map turned to its ``expected``, four bits
per source, so no search over a map is made. The release choice is two
round-robin picks over 32 registered bits.

Each bank's RAM is split by the top two row bits into four ``ick_ram_1r1w``
parts of 512 rows, eight macros each. The reads of the two picks are decoded
from the release choice's next state and registered in the bank, beside the
pick registers, in five copies: one for the stash lookup and one per part.
Each part's copy drives only its own eight macros, and the copies are kept
apart in synthesis. The read stays in the cycle after the pick, so the
stages and latencies of the specification's reorder pipeline are unchanged.
A registered one-hot select, loaded with the read, picks the part's data.

The release choice is the deepest path. It runs from the pick registers
through the head bits, the first pick and its ``expected``, the second pick
from another bank, and the update of ``expected``, the map and the stored
count of both sources. It misses 400 MHz with an ideal clock, as section 7
gives.

5. Credit scheduler
===================

``ick_fab_credit_sched`` keeps every per-source count in flops and makes at
most one grant per cycle in two stages. Demand, room and the next grant size
are not computed from the counts when a source is picked. They are kept per
source and moved by increments, so the pick reads only registered bits.

5.1 Per-source state
--------------------

The registers below are held for each of the ``NUM_NODES`` sources. ``FREED``
and ``REP_SENT`` are not stored, because ``FREED`` equals
``GRANTED + room - WINDOW`` and ``REP_SENT`` appears only in the demand.

.. table:: Per-source registers

   ====================  ==========  ==================================================
   Register              Bits        Content
   ====================  ==========  ==================================================
   ``up_reg``            1           Receiver flow UP
   ``granted_reg``       16          ``GRANTED``
   ``room_reg``          OCC_W       ``WINDOW - (GRANTED - FREED)``
   ``demand_reg``        17, signed  ``REP_BACKLOG - (GRANTED - REP_SENT)``
   ``last_number_reg``   16          ``LAST_NUM``
   ``deficit_reg``       17, signed  Deficit
   ``refill_reg``        16          ``WEIGHT x QUANTUM``
   ``size_reg``          8           ``min(QUANTUM, demand, room)`` when UP, else 0
   ``eligible_reg``      1           Eligible for a pick
   ``mark_reg``          1           Count CREDIT wanted
   ``ack_reg``           1           ACK wanted
   ``resync_reg``        1           RESYNC wanted
   ``resync_age_reg``    2           Refresh ticks until a RESYNC may leave
   ``flush_reg``         1           Flush wanted
   ``restart_reg``       1           INIT taken, its flush not yet reported
   ====================  ==========  ==================================================

5.2 Grant pipeline
------------------

The peer enables, ``node_active``, the frees and the skips are registered on
entry, like the STATUS. Each cycle the next value of demand, room, size and
eligibility is computed for every source from its registers and the events
held in those entry registers: the grant of the grant stage, the STATUS of
the STATUS stage and up to three frees. The pick of the next cycle therefore
sees every event that has reached the unit. The two stages are listed below.

.. table:: Grant stages

   =========  ================================================================
   Stage      Work
   =========  ================================================================
   Pick       Candidates are ``eligible_reg``, a positive deficit and not the
              source in the grant stage, with at least one cell in the bucket.
              A round-robin pick registers the source.
   Grant      ``g = min(size_reg[s], tokens / 256)`` from a one-hot select and
              one compare. ``g`` is subtracted from the deficit, demand, room
              and bucket and added to ``GRANTED`` of the source, and its count
              CREDIT is marked.
   =========  ================================================================

The grant-stage source is registered in binary and one-hot. The grant path
starts at the one-hot copy, runs through the size select, the minimum with
the bucket, the demand subtraction of every source and its minimum with
quantum and room, and ends at ``size_reg`` and ``eligible_reg``. The STATUS
path of section 5.3 ends at the same registers.
Its size is formed once from the new demand and then limited by the room of
each source, so the STATUS decision only selects between two sizes at the
end.

The refill of the deficits happens in a cycle with no grant stage, so a
deficit never takes a grant and a refill together. The products
``WEIGHT x QUANTUM`` come from one 8 x 8 multiplier that visits one source
per cycle.

5.3 STATUS stage
----------------

``status_in_*`` is registered on entry and handled in the next cycle. The
source's ``granted_reg``, ``room_reg`` and ``last_number_reg`` are read
through 32-way muxes, the number is compared, and the new demand
``BACKLOG + SENT - GRANTED`` (``BACKLOG - (WINDOW - room)`` for an INIT) is
formed, less the grant of the same cycle to that source. ``flush_*``,
``sent_*`` and ``status_down_*`` are registered outputs loaded in this
cycle, which gives the two-cycle latency of the specification.

A restart ends on ``flushed_*``, which is registered on entry. In the next
cycle the difference between the reported head and ``FREED`` (with the frees
of that cycle) is formed once, from a 32-way mux, and in the cycle after it
is added to the room and the demand of the source. It is zero when the
reorder unit has reported every free before the flush. The source is not
eligible while its restart runs, so these additions feed only the registers
and stay off the path to ``eligible_reg``.

5.4 CREDIT output
-----------------

The CREDIT output register is loaded when it is empty or taken. The request
vector is ``ack_reg`` when any ACK is wanted, otherwise the RESYNCs whose age
has run out, otherwise ``mark_reg``, and one round-robin pointer serves
whichever vector is used. ``FREED`` of every source is formed from its
``granted_reg`` and ``room_reg`` in parallel with the pick, because an adder
after the 32-way mux left too little of the cycle. Flushes wanted by a peer
disable are served lowest source first in the cycles that the STATUS stage
leaves free.

The register is emptied at the end of every cycle in which ``node_active``
is low. The choice waits for the registered copy, so a CREDIT can still be
chosen in the first such cycle. It is then dropped at once, and its source's
request is cleared as if it had been sent, which the flow going DOWN in the
next cycle would do anyway. A RESYNC dropped in this way still starts its
hold.

5.5 Synthesis
-------------

The unit alone at product size meets 400 MHz on the ASAP7 slow corner. Its
figures, measured by ``make synth-unit``, are listed below.

.. table:: Credit scheduler synthesis

   ==============================  ==============================
   Figure                          Value
   ==============================  ==============================
   Cells                           26,397
   Flip-flops                      3,800
   Area                            3,498 um2
   Worst slack, layout estimate    4 ps
   Worst slack, ideal clock        0 ps
   Worst path, ideal clock         ``status_src_reg`` to
                                   ``eligible_reg``
   Latest path, layout estimate    ``stage_hot_reg`` to
                                   ``eligible_reg``
   ==============================  ==============================

Synthesis trades the spare time of a loose clock for area, so the small slack
is not a limit. By its own estimate a build for speed would leave about
1.2 ns.

6. Registers
============

6.1 Structure
-------------

``ick_fab_registers`` holds the configuration, counters and status in the
core domain and reaches the APB port through the shared slave
``ick_apb_slave`` and two ``ick_sync`` crossings, as the traffic manager's
registers do. It is built from the modules below.

.. table:: Register modules

   ==========================  ===================================================
   Module                      Contents
   ==========================  ===================================================
   ick_fab_registers           APB slave, request synchronizers, core responder
   ick_fab_registers_config    Configuration, weights, status words, sticky errors
   ick_fab_registers_counters  Event decode, counter array, counter read select
   ick_fab_registers_counter   One 32-bit counter with its increment register
   ==========================  ===================================================

6.2 Crossing and responder
--------------------------

The APB slave raises ``req`` with the request held, and the request crosses
through two-stage synchronizers that have no reset, so that a request met
during a core reset is still answered. The slave's request payload has no
reset either and changes only when a transfer starts, so a request that the
responder is still taking is sampled whole across an APB reset. The responder in the core domain
takes the synchronized request one cycle after ``req_sync`` rises, once every
bit has settled, and raises the access strobe ``access_valid`` for one cycle.
That cycle is the served cycle. Every target answers two cycles later, and
the responder then raises ``ack`` with the read data and the error, holds
them until ``req_sync`` falls, and returns to idle.

While the unit's ``rst_n`` is low the responder answers every request with
an error and read data zero, except that a response already up is held,
because the APB side may be sampling it. A request served before the reset
but not yet answered is therefore answered with an error. The unit's
``rst_n`` is the registered copy from the top level, so an access answered at
the first edge of a core reset completes normally.

6.3 Access pipeline
-------------------

An access moves through the stages below, counted from the served cycle
``a``.

.. table:: Access stages

   =========  =========================================================================
   Cycle      Action
   =========  =========================================================================
   ``a``      ``access_valid`` is high. Each target registers its decode of the
              offset, and the counters register their one-hot clear selects
   ``a + 1``  Configuration write and rule check on the strobed word, counter clear,
              sticky-flag clear, read select registered with hit and refusal
   ``a + 2``  Responder takes the response and raises ``ack``
   =========  =========================================================================

A configuration field drives the other units from cycle ``a + 2``. A status
read returns the inputs of cycle ``a`` (``node_active``, ``link_up``,
``tx_flow_state`` and ``rx_flow_up`` are registered on entry).

6.4 Counters
------------

The 340 counters at product size (7 per source, 3 per destination and 5 per
link) are kept in flops, one ``ick_fab_registers_counter`` each. Every
counter can change in every cycle, and up to 29 of them change in one cycle
at product size. A RAM behind ``ick_ram_1r1w`` serves one read-modify-write
per cycle, so it would need an accumulator per counter in flops and a sweep
that folds them into the RAM, as the traffic manager's drop counters do, plus
forwarding for a counter that is in flight when it is read or cleared. The
10,880 bits then go to three register-file macros while the accumulators and
the sweep stay in flops. Kept in flops, each count is exact in every cycle,
a read needs no sweep and a clear needs no forwarding.

Each counter registers its increment and adds it in the next cycle, so an
event presented in cycle ``e`` is in the count from cycle ``e + 2``. The
increment of a per-source counter is decoded from both lanes in one cycle,
so two drops and a flow-down STATUS of one source add 3 at once, and a flush
adds ``flushed_cells`` (up to ``WINDOW``). The read select in cycle ``a + 1``
therefore returns every event of the cycles before the served cycle ``a``.
A clear in cycle ``a + 1`` loads the increment register instead of the sum,
which drops exactly those events and keeps the event of cycle ``a``. The
clear is selected after the adder, so it stays off the carry path.

The sticky-error events are registered in the same way, so that a flag and a
counter read in one access agree. A flag is set by an event of cycle ``e``
from cycle ``e + 2``, and an event in the cycle that a clear takes effect
keeps its flag set. An event presented while the unit's ``rst_n`` is low, or
in the cycle before it falls, is lost with the counts.

6.5 Figures
-----------

The unit synthesized alone at 400 MHz on the ASAP7 slow corner gives the
figures below.

.. table:: Synthesis of ick_fab_registers

   ===================================  =======================================
   Figure                               Value
   ===================================  =======================================
   Flip-flops                           12,767
   Cells                                64,324
   Area                                 8,259 um2
   Worst slack, layout estimate         +434 ps
   Worst path                           ``rst_n`` port to the counter read data
   ===================================  =======================================

The worst path starts at ``rst_n``, which the unit's constraints time as an
input that arrives a fifth of the period late and which reaches every flop's
synchronous reset. In the block it comes from the registered copy beside the
unit. The slowest path inside the unit is the 32-bit add of a counter.

7. Timing
=========

7.1 Measurement
---------------

The block is synthesized for 400 MHz on the ASAP7 RVT slow-corner libraries.
``make synth`` builds it at product size with ``syn/fab_constraints.sdc``
(the fabric build), and ``make synth-unit UNIT=<module>
RTL_LIST=rtl/fab/ick_fab.f`` builds one unit alone with ``syn/unit.sdc``. Each
build gives two worst slacks. The layout estimate times the netlist with the
wires, buffers and clock tree that layout adds. The ideal-clock slack times
the netlist as synthesized, with no buffer on any net, so a net with a large
fanout is slow there. Synthesis sizes the whole build against the layout
estimate, so the ideal-clock slack of a unit in the fabric build can move by
about 100 ps when only another unit changes.

7.2 Fabric build
----------------

The figures of the fabric build, measured by ``make synth``, are listed
below.

.. table:: Fabric build

   ==============================  ================================================
   Figure                          Value
   ==============================  ================================================
   Cells                           235,861, 128 macros among them
   Flip-flops                      38,662
   Area                            61,200 um2, 29,354 um2 of it macros
   Worst slack, layout estimate    +49 ps
   Worst slack, ideal clock        -326 ps
   Worst path, ideal clock         ``u_reorder.skip_src_reg`` to
                                   ``u_reorder.stored_reg``, the release choice
   ==============================  ================================================

The worst ideal-clock slack of the paths that end in each unit is listed
below, from the same build.

.. table:: Ideal-clock slack per unit, fabric build

   ======================  ===========  ==============================================
   Unit                    Slack        Path
   ======================  ===========  ==============================================
   ``u_tx_flow``           -11 ps       Flow state to the STATUS output register
   ``u_link_tx``           -21 ps       ``u_tx_flow.lane_hot_reg`` through the
                                        policing to the cell queue
   ``u_link_rx``           +968 ps      FIFO head to the CREDIT entry register
   ``u_reorder``           -326 ps      Skip and release choice to ``stored_reg``
   ``u_credit_sched``      -177 ps      STATUS source to ``eligible_reg``
   ``u_registers``         +737 ps      Quantum register to ``peer_enable_reg``
   ======================  ===========  ==============================================

7.3 Unit builds
---------------

The units with the least margin were also built alone. Their figures,
measured by ``make synth-unit``, are listed below. The credit scheduler's
figures are those of section 5.5.

.. table:: Unit builds

   =====================  ========  ======  =========  ========  ========  ===================================
   Unit                   Cells     Flops   Area       Estimate  Ideal     Worst path, ideal clock
                                            (um2)      (ps)      clock
                                                                 (ps)
   =====================  ========  ======  =========  ========  ========  ===================================
   ick_fab_tx_flow        27,369    5,368   3,909      +34       +105      ``report_hot_reg`` to
                                                                           ``event_report_reg``
   ick_fab_link_tx        3,765     896     556        +63       -71       ``node_active`` port to
                                                                           ``word_reg``
   ick_fab_reorder        108,580   14,635  44,148     +13       -394      ``pick_reg_valid`` to
                                                                           ``stored_reg``
   ick_fab_credit_sched   26,397    3,800   3,498      +4        +0        ``status_src_reg`` to
                                                                           ``eligible_reg``
   =====================  ========  ======  =========  ========  ========  ===================================

The link transmit unit's worst path starts at its ``node_active`` port, which
the unit build gives the 500 ps budget of every unit port. In the block that
level comes from a register of the top level.

7.4 Release choice
------------------

The release choice of the reorder unit (section 4.2) meets 400 MHz by the
layout estimate but misses it with an ideal clock, by 326 ps in the fabric
build and 394 ps alone. Most of the miss is in the nets that carry the two
picks to the state of all 32 sources, which layout buffers. Picks kept
one-hot throughout gained about 40 ps with an ideal clock alone but lost
58 ps of the fabric build's layout estimate, so they were not kept. Closing
the path with an ideal clock needs the release split over two cycles, which
changes the reorder pipeline of the Interface Specification and its model.

8. Layout
=========

8.1 Layout size
---------------

At product size the block synthesizes to 235,861 cells with 128 register-file
macros (``make synth``), which is past the 40,000 cells up to which a block
is laid out whole. It is therefore laid out at a reduced size that the
specification's section 2 allows and that keeps every unit and the slot RAM
macros. The sizes are listed below.

.. table:: Layout size

   ===========  =======  =======  ==========================================
   Parameter    Product  Layout   Effect
   ===========  =======  =======  ==========================================
   NUM_NODES    32       8        Per-node state for 8 nodes, 100 counters
                                  instead of 340
   NUM_LINKS    4        4        Every link path as at product size
   WINDOW       256      128      Slot RAM of 1,024 x 33 in four banks of
                                  4 macros each, 16 macros in all
   DATA_W       32       32
   ===========  =======  =======  ==========================================

Fewer nodes take off most of the cells, because the window state, the
credit scheduler's per-source state and the counters grow with the node
count. With 32 nodes even a window of 16 synthesizes to 161,728 cells. At 8
nodes the synthesis settings of the fabric build give the cell counts below,
measured on the RTL before the last changes to the transmit flows and the
slot RAM banks, which moved the count at a window of 128 by 350 cells.

.. table:: Window sizes at 8 nodes

   ======  ======  ======
   WINDOW  Cells   Macros
   ======  ======  ======
   64      62,230  8
   128     66,511  16
   256     78,358  32
   ======  ======  ======

A window of 128 stays near 60,000 cells and keeps 4 macros behind each
bank's read address. Below a slot RAM of 512 entries the banks are built
from flops. The layout size synthesizes to 66,755 cells, 12,872 flip-flops
and 12,913 um2, of which the 16 macros take 3,669 um2, and meets 400 MHz by
the layout estimate with +2 ps (``make synth``, build ``fab-layout``).

The same layout-size netlist is laid out, proved equal to the RTL after
routing, and run from X in ``fab_smoke`` with the top-level testbench set to
the layout size.

8.2 Figures
-----------

The layout figures below were measured by ``make pnr`` (``BLOCK=fab``) at the
layout size, at 400 MHz on ASAP7, with the constraints of
``syn/fab_constraints.sdc``.

.. table:: Layout figures

   ==========================================  ====================  ====================
   Figure                                      Target                Result
   ==========================================  ====================  ====================
   Unrouted signal nets                        0                     0
   Router DRC violations                       0                     0
   Setup worst slack, WC                       0 ps or more          +398.84 ps
   Setup worst slack, BC                       0 ps or more          +1,260.29 ps
   Hold worst slack, WC                        0 ps or more          +78.42 ps
   Hold worst slack, BC                        0 ps or more          +14.63 ps
   Total negative slack, setup and hold,       0 ps                  0 ps
   WC and BC
   Standard cells, fillers excluded                                  108,750
   Macros                                                            16
   Core area                                                         43,245 um2
   Equivalence of the routed netlist with      equivalent            equivalent, the 16
   the RTL                                                           macros compared at
                                                                     their pins
   Gate-level ``fab_smoke`` from X             passes, control       passes, every
                                               outputs known after   control output
                                               reset                 known after reset
   ==========================================  ====================  ====================

The synthesis, layout, figures, equivalence check and gate-level test took
241 s on 8 cores shared with other work, of which the layout took 179 s and
the equivalence check 39 s.
