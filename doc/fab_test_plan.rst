================================================
Ickworth Cell-Fabric Interface Verification Plan
================================================

1. Verification environment
===========================

The cell-fabric interface ``ick_fab`` is verified at its ports by one
class-based SystemVerilog testbench in ``dv/fab/tb/``, with the bound checker
``dv/fab/checkers/ick_fab_checker.sv``. One block is the node under test (node
0 unless ``+NODE`` gives another number), and the testbench plays every other
node through a fabric model. The system test connects four blocks through the
same fabric model instead. Every expected value comes from the reference
model, the peer nodes or the Ickworth Cell-Fabric Interface Specification,
never from the RTL.

The testbench is built from the parts below.

.. table:: Testbench parts

   ===================  ========================  ======================================================
   Part                 File                      Function
   ===================  ========================  ======================================================
   Top level            tb_top.sv                 Clocks, one to four blocks, bound checker, watchdog,
                                                  node fields and link words of a smaller block
   Interface            ick_fab_if.sv             Pins of one block at the product widths
   Scoreboard           ick_fab_scoreboard.svh    End-to-end order, delivery and loss of every flow
   Fabric model         ick_fab_fabric.svh        Planes with delay, loss, check errors, repeated
                                                  control messages, link down and directed faults
   Peer nodes           ick_fab_node.svh          Behavioural nodes: sender and receiver of every flow,
                                                  credit scheduler, loss timing, upstream queues
   Port agents          ick_fab_agents.svh,       Upstream scheduler with credit counters and backlog
                        ick_fab_env.svh           reports, consumer, link layer, APB4 master
   Reference model      ick_fab_model.svh         Predicts and checks every output of one block
   Environment          ick_fab_env.svh           Cycle loop, set-up, resets, drain, counter checks
   Tests                ick_fab_tests.svh         Tests selected by ``+TEST``
   Bound checker        ick_fab_checker.sv        Reset, handshakes, link words, credit invariant, APB
   Bound checker        ick_apb_slave_checker.sv  APB request payload changes only as a new request is
                                                  raised, through APB resets as well
   ===================  ========================  ======================================================

The peer nodes are a second implementation of the specification, written
from it alone. A peer receives the block's cells, restores their order in its
own windows and grants the block its credits, and it sends cells, STATUS and
CREDIT messages to the block under the same rules. The block is therefore
checked twice: by the reference model at its ports, and by working with nodes
that follow the protocol.

A test passes when the simulator exits with 0 and prints ``TEST PASSED``,
which it does only with no model, scoreboard, checker or test error. Every
test also builds under Verilator, which takes line and branch coverage
through ``make coverage``. The environment self-test ``fab_env_selftest``
runs the fabric model and four peer nodes alone, so it checks the
environment without the block.

2. Stimulus
===========

Each cycle the environment samples every port of each block at the rising
edge, hands every handshake to the fabric model, the scoreboard and the
reference model, steps the peers, and then drives the block's inputs for the
next cycle. Random choices are drawn with ``$urandom`` on the seeded thread.

The fabric model delivers a word sent on link ``k`` to link ``k`` of its
destination after a delay drawn per word (20 to 80 cycles unless a test sets
other bounds), so the words of one flow overtake each other. A receiving link
takes one word per cycle, and a word that has waited 40 cycles past its due
time behind others is discarded, so that the fabric still delivers or
discards every word within its maximum delay (120 cycles unless stated). The model can lose a word, deliver a DATA cell with
its check error set, repeat a control message with a delay of its own, take a
link down (losing what is in flight on it) and apply directed faults that
drop or delay chosen messages by type, flow, sequence number and flag.

A block becomes active a quiet time after the write that enables it is
served, and the served cycle lies somewhere inside the APB transfer. The port
agent therefore offers no new link word from the start of the transfer plus
the quiet time less 8 cycles to its end plus the quiet time plus 4 cycles,
and the model takes the block as active from the end of that span. A write of
``PEER_ENABLE`` or ``NODE_CONTROL`` that stops flows holds the link words back
in the same way, from 8 cycles before the transfer to 3 cycles after it. A
held word waits as behind a link that is not ready.

A write that clears ``NODE_CONTROL.ENABLE`` stops the node at a core cycle
that the port agent cannot see either. The agent takes the node as stopping
from the start of the transfer to 2 cycles after its end, and as surely not
active from the first fall of ``m_dest_up`` in that span, or from 3 cycles
after the end of the transfer when no flow was up. Every flow that is up goes
down when the node stops being active, so the fall of ``m_dest_up`` comes no
earlier than the cycle in which the link registers must be empty. The node
stays surely not active until the quiet time after the start of the write
that enables it again.

The upstream of a block holds a queue and a credit counter per destination.
It counts one credit per ``m_credit`` pulse, discards its credits when
``m_dest_up`` falls, and presents a cell only with a credit, holding it until
it is taken. Its sources are Bernoulli, saturating, bursty on/off and hot-spot
per destination, and it reports every change of a queue's depth on
``s_backlog_*``, one destination per cycle. The consumer applies random or
full backpressure on ``m_rx_ready``. A test can script cells on both lanes in
one cycle, with or without credits.

3. Checks
=========

3.1 Scoreboard
--------------

Every DATA word is entered in its flow when it leaves a sender on a link. A
cell that leaves a receiver must be its flow's oldest outstanding cell, or
every older one must have been lost by the fabric, held by the block when it
stopped being active, or dropped by a restart or reset that the test made.
This checks order, delivery once, and that a cell is missing only when the
fabric lost it or the sender dropped it at a stop. At the end of a test every cell that was
not lost must have been delivered, and the model's ``RX_LOST`` of each flow
must lie between the cells of the flow that the fabric lost and that number
plus the lost cells that a restart may have dropped before their skip. The
payload of each cell names its source, destination and index in the flow.

The cells that the block held when it stopped being active are entered in
their flows by the reference model, with the numbers they took, and are
treated as lost. A receiver skips such a cell and counts it LOST once it has
been known to be sent for the loss timeout, or the INIT of the restarted flow
empties the window first. The ACK then carries the head at the missing
number, and the new flow takes that number again, so the cell is counted
nowhere. The scoreboard accepts either, fails a held cell that is delivered,
and bounds a receiving block's ``RX_LOST`` as for a cell that a restart may
have dropped before its skip.

3.2 Reference model
-------------------

The reference model follows both sides of every flow of one block from its
ports. The checks it makes are listed below.

.. table:: Reference model checks

   ==============================  ==============================================================  ========
   Output                          Check                                                           Section
   ==============================  ==============================================================  ========
   DATA on a link                  Taken on a lane, flow up, numbers consecutive from the ACK's    7.1, 7.4
                                   BASE in lane order, within the limit, on a link at most 4
                                   cycles after the handshake
   Dropped transmit cell           Only without a credit or with the flow down; a cell with a      7.1
                                   credit to a flow up for the whole time is always sent
   ``m_credit``                    Only while up; pulses never pass the limit received; all owed   4.3, 7.2
                                   pulses given once traffic stops; first pulse of a raise at
                                   most 6 cycles after the CREDIT
   ``m_dest_up``                   Rises only in WAIT, from the quiet time to 16 cycles after      6.1
                                   the ACK
   STATUS                          Numbers consecutive per destination, INIT only while not up,    7.3
                                   without INIT only after an ACK, sent count and backlog equal
                                   to recent values
   CREDIT                          Limit never older, at most ``WINDOW`` past the highest count    6.2, 9
                                   the receiver can have freed, within the reported backlog and
                                   the rate; ACK base at the head; RESYNC at most once per
                                   refresh period
   Receive lanes                   Through the scoreboard; an in-order cell leaves at most 8       8.4
                                   cycles after its link handshake
   Node stopping                   Every word held for the links is dropped: a word in a link      3.4, 4.5
                                   register is withdrawn while its link is usable, all in one
                                   cycle, and no word is shown while the node is surely not
                                   active; a held cell never reaches a link; a word withdrawn
                                   at any other time or replaced without a handshake fails
   Counters                        Every counter of every flow and link (section 3.3 below)        11.4
   ==============================  ==============================================================  ========

Link receive passes one STATUS a cycle and takes the links in turn, so an
older STATUS taken on another link within 8 cycles of a newer one may have
reached the credit scheduler first. Its demand is then also taken as in
force.

Link backpressure lets a word held on one link leave after a later word on
another, so STATUS numbers may arrive out of turn for a short time and CREDIT
limits are compared in the order the words were first presented.

The model also counts cover points and prints them at the end of each test on
lines that begin with ``COVER``: two cells to one destination in one cycle,
two CREDITs from one source in one cycle, STATUS and CREDIT messages out of
turn, ACKs, RESYNCs sent and taken, restarts of a flow that is up,
destinations going down, skipped gaps, the wrap of both counts, and STATUS
messages that no trigger of section 7.3 explains.

3.3 Counters
------------

The model counts every counter of the block from the events at the ports, by
the rules of section 11.4 of the specification. A read while traffic runs
must lie between the model's counts at the start and the end of the APB
transfer, because the served cycle lies between them. A count that the model
cannot settle when the event happens is kept as a range: its upper count
takes the event at once and its lower count only once the outcome is known.
At the end of every test that reads counters, after the drain, every counter
of the block is read for every other node and every link and compared with
the model. The counters and their predictions are listed below.

.. table:: Counter predictions

   ===================  ===========================================================  =============
   Counter              Predicted from                                               At the end
   ===================  ===========================================================  =============
   RX_DELIVERED         Receive lane handshakes                                      Exact
   RX_LOST              Numbers passed over between cells that leave in turn,        Exact
                        plus the tail that the last STATUS taken has made known
   RX_STALE             Arrivals older than the last cell delivered; an arrival      Exact, except
                        whose number has been known for the loss timeout less 8      copies
                        cycles is stale if a later cell leaves first
   RX_DUPLICATE         An arrival of a stored number within one cycle of it         Exact, except
                                                                                     copies
   RX_OUT_OF_WINDOW     None                                                         Zero
   RX_FLOW_DOWN         DATA and STATUS without INIT taken while the receiver flow   Exact
                        is DOWN or the peer disabled
   RX_RESTART           Stored cells that never leave after their window was         Exact
                        emptied by an INIT or a peer disable
   TX_SENT              DATA words on the links, and held cells that had their       Exact, except
                        number when the node stopped being active                    at a stop
   TX_NO_CREDIT         A cell taken without a credit to a flow that stayed up and   Exact
                        not sent
   TX_FLOW_DOWN         A cell taken with ``m_dest_up`` low in its cycle and the     Exact, except
                        one before, or taken with a credit and not sent              at a stop
   LINK_*               Link handshakes, check errors, header errors, discards;      Exact
                        none for a word dropped at a stop
   ===================  ===========================================================  =============

Three counts are not exact. ``RX_LOST`` is not read while traffic runs,
because the block may skip a missing head at any time within the loss timing
of section 8.3, and the skip shows at the ports only when a later cell of the
flow leaves. A copy of a stored cell that arrives more than a cycle after it
is a duplicate while the first copy is in the window, and stale once that copy
has been chosen for a lane, which the ports do not show, so ``RX_STALE`` and
``RX_DUPLICATE`` each have a range of one per such copy. Only
``fab_same_bank_arrivals`` sends copies. An arrival that may be stale and is
followed by a restart of its window before a later cell leaves widens
``RX_STALE`` and ``RX_RESTART`` by one each. The transmit drop counts are
exact because the upstream sends only with a credit, and the scripted cells
of ``fab_two_cells_one_credit`` go to a flow that stays up. A cell taken
without a credit while its flow changes state would add to the upper count
of the drop cause that the model guesses.

When the node stops being active, every cell taken on a lane and not yet
shown on a link is dropped. A cell taken with a credit in the last cycle in
which the node was active, or earlier, took a number and counts in
``TX_SENT``, and a cell taken later counts in ``TX_FLOW_DOWN`` (section 3.4 of
the specification). When words are withdrawn from the link registers, their
cycle is the one after the stop, and both counts are exact. With the links
free, no word may be withdrawn, and the stop is known only to lie before the
fall of ``m_dest_up``, after a delay that the specification does not give. A
cell taken with a credit more than 2 cycles before that fall is then taken as
numbered, and for a cell taken closer to it ``TX_SENT`` and ``TX_FLOW_DOWN``
each have a range of one. The tests print these cells as the cover point
``held_cell_outcome_open``, about six per stop in ``fab_disable_in_traffic``.

A word dropped at a stop is not counted in ``LINK_DISCARDED`` even when its
link stops being usable in the same cycle. No test takes a link down around a
stop, because the port agent cannot date the stop to the cycle, and it would
count such a word as discarded.

3.4 Bound checker
-----------------

The checker is bound to every ``ick_fab`` instance in every test. Its
assertions are listed below.

.. table:: Checker assertions

   ==========================  ===================================================================
   Assertion                   Rule
   ==========================  ===================================================================
   a_quiet_in_reset            No ready, valid, credit or destination-up output after an edge with
                               ``rst_n`` low
   a_known_after_reset         Control outputs are never unknown out of reset
   a_rx_hold                   A presented receive cell is held unchanged until taken
   a_tx_hold, a_in_hold        The testbench holds its own transmit cells and link words
   a_link_hold                 A link word is held until taken while its link stays usable
                               (``link_up`` high and enabled)
   a_link_down_idle            A link not usable for two cycles gets no word
   a_link_word                 Every word has a type, the node's own source and another
                               destination
   a_link_inactive             No word starts while the node is not active
   a_credit_up                 No credit pulse while the destination is not up
   a_own_never_up              The flow to the node's own number is never up
   a_credits_within_window     Pulses since the flow came up, less the cells taken for it, never
                               exceed ``WINDOW``
   a_apb_*                     PREADY and PSLVERR known, low in APB reset, PREADY only in the access
                               phase, PSLVERR only with PREADY, master fields held
   ==========================  ===================================================================

3.5 Transmit flow unit testbench
--------------------------------

The unit testbench of the transmit flows (``dv/fab/unit/tx_flow``) checks
``ick_fab_tx_flow`` at its ports against its own model, as the Ickworth
Cell-Fabric Interface Microarchitecture gives in section 3.8. Besides checking
that every STATUS without INIT is due, the model checks that a due STATUS
leaves within a bound.

A trigger is a cell that moves ``SENT`` at least ``STATUS_STEP`` past the
count that the flow's last STATUS carried, or a backlog report that moves the
backlog across zero or at least ``STATUS_STEP`` away from the backlog that
STATUS carried, while the flow is in WAIT or UP. It holds from the cycle after
the cell's lane handshake or the report, where sections 7.1 and 4.4 of the
specification place the new count. A trigger is served only by a STATUS that
carries its count. A STATUS loaded without that count leaves the trigger
waiting, and the trigger is then judged again against the counts that this
STATUS carried. A flow that goes DOWN drops its triggers. From the cycle in
which a trigger holds to the handshake on ``status_msg_*`` of the STATUS that
serves it, at most ``NUM_NODES + 4`` cycles may pass, plus every cycle in
which ``status_msg_valid`` is high and ``status_msg_ready`` is low.

The bound follows from section 7.3 of the specification. A STATUS takes its
counts in the cycle it is chosen, so a flow can be chosen in the first cycle
in which its trigger holds. The flows with a STATUS queued are served round
robin at one STATUS per cycle, so at most ``NUM_NODES - 1`` other flows are
served first, and the STATUS output register is never empty while a request
waits. The STATUS therefore leaves at most ``NUM_NODES`` cycles after its
trigger, plus every cycle in which the output holds a message that is not
taken. In the block, ``status_msg_ready`` is low while link transmit holds two
STATUS messages, which covers a STATUS placed behind a CREDIT (section 7.4 of
the specification) and links that take no word. The specification gives no
latency from a count to its STATUS request, so the bound adds a margin of 4
cycles. This is one more than the 3 cycles from the first cycle of a new sent
count to its request in the microarchitecture's pipeline (sections 3.1 and
3.6). The flow to the node's own number never leaves DOWN, so with that
pipeline no wait can exceed ``NUM_NODES + 2`` cycles.

Every test of the folder prints the triggers served and the longest wait less
the stalled cycles, and fails if no trigger was served. The bound and the
longest wait over the runs of each size are listed below.

.. table:: Wait from a STATUS trigger to its STATUS, stalled cycles excluded

   =========  =====  ============  ===================================================
   NUM_NODES  Bound  Longest wait  Runs
   =========  =====  ============  ===================================================
   2          6      4             ``random`` seed 11
   4          8      5             ``random`` seed 12
   8          12     6             ``random`` seed 13, ``restart`` seed 13
   32         36     32            the other 26 runs, the longest in ``random`` seed 4
                                   and ``status`` seed 8
   =========  =====  ============  ===================================================

3.6 Register unit testbench
---------------------------

The unit testbench of the registers (``dv/fab/unit/registers``) drives
``ick_fab_registers`` through its APB port and its event inputs and checks
every response against its own model. The APB slave's checker from
``dv/checkers/`` is bound in it as in the top-level testbench.

The test ``apb_reset_after_req`` drives ``presetn`` low at the first rising
edge of ``pclk`` after a transfer starts, among other accesses, so that the
core's sample of the request can meet the edge at which the APB side leaves
reset. A write that the core served must then be performed whole, and a set
of configuration and weight registers is read back to show that no other
register changed. An access set up in the first cycle after the reset must
be served normally. The core clock has a half period of 1.25 ns in every run,
and the APB clock of each run is given below.

.. table:: Runs of apb_reset_after_req

   ====  ======================  ==========
   Seed  APB half period (ns)    Phase (ns)
   ====  ======================  ==========
   27    1.25                    0
   28    1.25                    0.4
   29    1.25                    1.25
   30    1.25                    2.1
   31    1.4                     0.7
   32    1.8                     0.3
   ====  ======================  ==========

A simulation without delays cannot show a torn sample of the request, so the
test relies on the checker, which fails whenever the request payload changes
without a new request.

The answer travels the other way under the same rule. The registers checker
requires that the core withdraws its acknowledge only after ``req`` has
fallen, a core reset included, and that the answer is stable while the
acknowledge is high. The test ``core_reset_answered`` resets the core from
the edge after it answers a read to three edges later, with seeds 33 and 34
at equal clocks (phases 0 and 1.3 ns), seed 35 at an APB half period of
1.8 ns and seed 36 at the default of 3.65 ns. Each read must end with PSLVERR
and zero data, or return the value written before.

4. Tests
========

The tests are listed below. The section column refers to the Interface
Specification. Figures are printed by each test on lines that begin with
``FIGURE``.

.. table:: Tests

   ==============================  ======  ==========================================================  ========
   Test                            Seeds   Checks                                                      Section
   ==============================  ======  ==========================================================  ========
   fab_env_selftest                1       Four peer nodes through a lossy fabric with a peer reset,   none
                                           without the block: order, loss and LOST counts
   fab_smoke                       1, 2,   Four peers, light traffic both ways; node 5 in seed 2;      4 to 9
                                   4       seed 4 at 8 nodes, 2 links and ``WINDOW`` 1,024
   fab_random                      1 to 4  Eight peers, loss, check errors, lost and repeated control  6, 8
                                           messages, link and consumer backpressure, on/off sources;
                                           seed 3 at ``WINDOW`` 16, seed 4 with both readies together
   fab_random                      6       Seven peers as above at 8 nodes, 2 links and ``WINDOW``     2, 6, 8
                                           1,024
   fab_system                      1 to 4  Four blocks, every flow end to end with loss and repeats;   13
                                           every counter of every block at the end; seeds 2 and 4
                                           send most cells to one block, seeds 3 and 4 take both
                                           readies together
   fab_system_reset                1, 2    Four blocks, two of them reset and configured again under   3.2, 6.4
                                           traffic; every flow end to end and every counter at the
                                           end; seed 2 takes both readies together
   fab_tx_full_rate                1       Both lanes accept on every cycle, random destinations       4.2, 13
   fab_rx_rate                     1       Eight saturating sources, receive lanes busy at least 99%   13
   fab_latency                     1       Lane to link at most 4, link to lane at most 8, CREDIT to   13
                                           first pulse at most 6 cycles
   fab_credit_shares               1       Weights 1:2:4:8 at 1.5 cells per cycle, shares within 2%    9.1, 13
                                           of the weight shares over 20,000 cycles
   fab_rate_accuracy               1       RATE 256 and 384, delivered rate within 1%                  9.1, 13
   fab_single_flow                 1       One flow alone delivers at least 0.95 cells per cycle       13
   fab_no_window_drop              1 to 3  Saturating bursts, repeated control messages and consumer   8.2, 13
                                           stalls, no OUT_OF_WINDOW anywhere; seed 2 at ``WINDOW`` 16
                                           and seed 3 with both readies together
   fab_loss_recovery               1       Six lost cells, each skipped no earlier than the timeout    8.3, 13
                                           and within twice the timeout plus 8 cycles of its gap
                                           being known
   fab_control_loss                1       A lost STATUS and CREDIT in each direction healed within    9.2, 13
                                           one refresh period
   fab_link_down                   1, 5    Links 1 and 3 down in turn under traffic with link          4.5
                                           backpressure, then link 2 disabled by ``LINK_ENABLE``:
                                           discards counted and flagged, nothing sent on a disabled
                                           link
   fab_peer_reset                  1       Two peers reset under traffic, flows up again within two    6.4, 13
                                           quiet times plus two refresh periods
   fab_peer_disable                1       A peer disabled and enabled again under traffic: flows      6.1, 6.2
                                           down at once, no credits meanwhile, flows up again
   fab_restart_stale_credit        1       F1: CREDITs of the old flow held past the ACK of three      6.3
                                           peer restarts, no OUT_OF_WINDOW
   fab_late_sprayed_cells          1       F2: one cell lost and the following ones alternately fast   8.3
                                           and late; only the lost cells counted LOST, none STALE
   fab_status_reorder              1       F3: two STATUS messages swapped; credits resume at once,    6.2
                                           not after a refresh period
   fab_stale_ack_after_reset       1       Protocol model case 1: core reset just after the block's    3.4, 6.1
                                           INIT leaves, the ACK held for the maximum delay, dropped 
                                           while quiet; the flow comes up through a new INIT
   fab_two_cells_one_credit        1       Two cells to one destination in one cycle with one credit   7.1, 12
                                           left: lane 0 sent, lane 1 NO_CREDIT and the sticky flag
   fab_two_credits_one_cycle       1       Two CREDITs for one destination on two links in one cycle   7.2, 12
                                           beside transmits to it, in both orders
   fab_head_at_skip                1       A head arriving around the cycle its skip comes due:        8.3, 12
                                           released, or counted LOST and STALE, never both
   fab_same_bank_arrivals          1       Two arrivals of one source in one bank in one cycle, and    10, 12
                                           two copies of one number: one DUPLICATE each
   fab_flush_at_release            1       Restart INITs arriving as the consumer lets the window go:  12
                                           every stored cell delivered or dropped once
   fab_count_wrap                  1       Over 65,536 cells each way through one flow                 5.2
   fab_restart_with_window         1       Restart while the window holds cells, RX_RESTART exact      6.2, 12
   fab_restart_stalled_consumer    1       P1: restarts while cells wait behind a stalled consumer,    6.2, 12
                                           the consumer let go around the INIT; no STALE, no LOST
   fab_stalled_consumer            1, 2    Stalled consumer fills every window, credits stop, no loss  8.4
   fab_reset_full_windows          1       Core reset with every window holding cells, flows restart   3.2
   fab_apb_reset                   1       APB reset in mid-transfer under traffic                     3.3
   fab_first_access                1       Accesses in the first cycle after each reset and in reset   3.2, 11.5
   fab_register_map                1       Reset values, access types, strobes, refused writes,        11
                                           unmapped offsets, counter clear
   fab_header_errors               1       Words with type 0, another destination or the own source    8.1
                                           dropped and counted per link
   fab_status_step                 1       On/off traffic from the block to four peers: every STATUS   7.3
                                           without INIT due to a zero crossing of the backlog, a move
                                           of half ``STATUS_STEP`` or more in the sent count or the
                                           backlog, or the refresh (one a period)
   fab_disable_held                1 to 4  Fifteen peers with traffic both ways and every other        3.4, 4.5,
                                           number enabled without a node, so INITs are due; all links  6.4
                                           not ready for 150 cycles, then a disable, the links free
                                           100 cycles later: every held word dropped uncounted, no
                                           word while not active; then enabled again, flows back up
                                           through RESYNC and INIT and cells delivered both ways;
                                           seed 3 with the consumer stopped as well, so the windows
                                           hold cells (``RX_RESTART``), seed 4 at 8 nodes, 2 links
                                           and ``WINDOW`` 1,024
   fab_disable_renumber            1, 2    As ``fab_disable_held``, with ``NODE_ID`` written to a      3.4, 4.5,
                                           number without a node before the links are freed: no word   11.3
                                           with the old number after the stop, flows to the new
                                           number up after the enable
   fab_disable_in_traffic          1 to 4  Eight disables at random points of the traffic of           3.4, 4.5,
                                           ``fab_disable_held`` with the links free, each followed by  6.4
                                           an enable and the restart checks; seed 4 with the links
                                           ready on 70% of cycles, so words are withdrawn at random
   fab_system_disable              1, 2    Four blocks, two of them disabled in turn with all links    3.4, 8.3,
                                           not ready for 150 cycles: the other blocks count the held   11.4
                                           cells LOST only when skipped before the restart; every
                                           counter of every block at the end; seed 2 takes both
                                           readies together
   ==============================  ======  ==========================================================  ========

The disable tests give the time from the enable to the restart of every
flow as a figure. Section 6.4 of the specification bounds it by two quiet
times plus two refresh periods (1,400 cycles) for links that deliver, but it
is not asserted. Each restarted flow may send its whole window at once, and
the fabric model then discards words to keep its maximum delay, which can
cost an INIT or an ACK a refresh period. The runs of the table took 1,021 to
1,292 cycles.

Findings F4 and F5 of the design review are covered by ``fab_credit_shares``,
``fab_single_flow`` and the window checks of every test. ``QUIET_TIME`` is 260
cycles in the tests, more than twice the fabric's maximum delay of 120 cycles,
as case 1 of the protocol model requires. The peer nodes take the block's
quiet time plus 40 cycles, so that their first INIT finds the block active.

5. Figures
==========

The figures of section 13 of the specification are measured by the tests
below, in steady state after the flows are up. The throughput tests run with
``+NO_DISCARD``, a fabric that delays but loses nothing, as the targets
assume. The measured column gives the value of seed 1.

.. table:: Measured figures

   ==========================================  ==========================  ======================  ===================
   Figure                                      Test                        Target                  Measured
   ==========================================  ==========================  ======================  ===================
   Transmit lane accepts                       fab_tx_full_rate            100% of lane-cycles     100%
   Receive lane deliveries                     fab_rx_rate                 99% of lane-cycles      99.78%
   Lane to link                                fab_latency                 4 cycles                3 cycles
   Link to lane, in order                      fab_latency                 8 cycles                7 cycles
   CREDIT to first pulse                       fab_latency                 6 cycles                5 cycles
   Shares of weights 1:2:4:8                   fab_credit_shares           within 2% of 1/15,      6.664%, 13.337%,
                                                                           2/15, 4/15, 8/15        26.688%, 53.312%
   Delivered rate at RATE 256 and 384          fab_rate_accuracy           within 1%               0.999, 1.499
   One flow                                    fab_single_flow             0.95 cells per cycle    0.9995
   Skip time after a gap is known              fab_loss_recovery           200 to 408 cycles plus  217 to 241 cycles
                                                                           the release
   Back up after a peer reset                  fab_peer_reset              1,400 cycles            1,008, 1,054 cycles
   ==========================================  ==========================  ======================  ===================

6. Known failures
=================

No run is marked ``xfail``. Two groups of runs failed when the units were
first joined, and each was settled by the specification.

* The consumer of the testbench drew the two receive lane readies apart,
  and a lane 1 cell taken alone left before the older cell of its source on
  lane 0. Section 4.7 of the specification now states the consumer's rule
  (lane 1 ready only with lane 0 ready while lane 0 is valid), and the
  consumer draws lane 1 ready only beside lane 0 ready. The runs with
  ``+RX_LANES_TOGETHER`` keep a consumer that drives one ready for both.
* At ``WINDOW`` 16 the credit scheduler did not elaborate, and the receive
  lanes were busy on 95.4% of cycles in ``fab_rx_rate``. The credit
  scheduler now sizes its counts for every legal window, and the reorder
  unit's write stash holds 8 entries per bank.

7. Coverage and what is not run
===============================

Line and branch coverage of ``rtl/fab/`` is taken by ``make coverage`` over
the top-level tests under Verilator, with the design alone instrumented. The
unit testbenches are not rebuilt for coverage, because their size variants
would cost one build each and the top-level tests already reach every unit.
The four-block system runs are included and add one build. Over the 64
top-level tests, 99.9% of the lines (1,335 of 1,337) and 99.6% of the
branches (1,069 of 1,073) are reached (``make coverage``).

The runs ``fab_smoke`` seed 3 and ``fab_random`` seed 5 start from a random
state of the block (the runner's ``twostate`` option). The block runs at
the product size, at ``WINDOW`` 16, and at 8 nodes with 2 links and a
window of 1,024 cells (``fab_smoke`` seed 4 and ``fab_random`` seed 6, one
more build). The testbench keeps the product widths. The top level converts
the node fields and link words of a smaller block, and the environment uses
only the first ``NUM_NODES`` node numbers and ``NUM_LINKS`` links. With two
links the lanes and the control messages can fill every link register, so
the placement latency of section 7.4 of the specification is not checked at
that size. The register map, the figures and the system runs are run at the
product size only, and other sizes run in the unit testbenches.

Every fabric checker of ``dv/fab/checkers/`` is bound in every top-level
test, so the unit assertions run at the top level too, and so is the APB
slave's checker from ``dv/checkers/``. A checker holds its
checks until the first reset of its domain, because a run from a random
start has random state until then.

8. Planted faults
=================

The fabric interface has its own table of planted faults,
``dv/mutants/fab_mutants.tsv``, with row ids from f01. The rows are drawn and
run with ``--block fab`` by the scripts that the Ickworth-TM Verification Plan
describes in its section 6, and each mutant tree is placed under
``build/mutants/fab/``. Lines are drawn from ``rtl/fab/ick_fab_*.v`` with the
same filter, random source and fault operators as the traffic manager. A file
belongs to the unit named by its stem after ``ick_fab_``, so the split file
``ick_fab_registers_counters.v`` belongs to ``registers``.

8.1 Shares
----------

The 30 rows are shared among the units as listed below, with half of each
share in control logic. A share is drawn with ``dv/mutants/draw --block fab
--unit NAME COUNT`` once the unit and its passing unit tests are in the tree,
and the unit is then added to ``dv/mutants/fab_units_in_ci.txt``.

.. table:: Fabric rows by unit

   ============  ====  =======  ========  =========
   Unit          Rows  Control  Datapath  Ids
   ============  ====  =======  ========  =========
   registers     4     2        2         f01-f04
   link_tx       4     2        2         f05-f08
   link_rx       4     2        2         f09-f12
   tx_flow       6     3        3         f13-f18
   reorder       6     3        3         f19-f24
   credit_sched  6     3        3         f25-f32
   ============  ====  =======  ========  =========

8.2 Running
-----------

A new row names every test of its unit. It is run once with that list and
then narrowed to one test that fails on it, so that each fabric mutant runs
in a few seconds. A fabric test still running after 120 s is stopped and
counted as a time-out, which fails the run and is never a catch. A stop by
the cycle watchdog or a wait limit of the unit testbench is a failure of the
test and counts as a catch. ``make mutants`` runs the rows of the listed
units of both blocks and fails if either block fails. At most two fabric rows
may be waived.

A row that no test can catch is proved equivalent by ``dv/mutants/prove
--block fab`` with EQY. The module is built at 4 nodes, a window of 16 and
8-bit data, with the fabric include folder and the RAM and synchronizer
wrappers as black boxes. Its cones are proved as one partition, first by
Yosys's temporal induction, then by SBY to depth 2 and last by PDR. The
partitioner crashes when it merges a module that holds submodules (the reorder
unit and the credit scheduler), so such a proof is run again on EQY's own
partitions and takes close to a minute. A fault in a reset value cannot be
matched register for register, and a fault in a named internal net cannot be
matched at that net. The test column then names the signals that the proof
leaves unmatched (``equivalent:MODULE:SIGNAL,SIGNAL``), so that the proof runs
through them to the next matched point.

8.3 Results
-----------

The outcome of each fabric row is listed below, as measured by ``make
mutants``. A test named in the table runs every seed of that name in the
unit's list. On three jobs the 30 rows take 46 s on a lightly loaded machine
and up to two and a half minutes under heavy load. A row caught by a test
takes a few seconds, and a proof from 8 s to 34 s (up to 100 s under load),
the longest being those that fall back to EQY's own partitions.

.. table:: Fabric planted faults

   ===  ============  ===========  ================================  ==========
   Row  Unit          Fault        Caught by                         Outcome
   ===  ============  ===========  ================================  ==========
   f01  registers     zero_to_one  proof, ick_fab_registers_config   Equivalent
   f02  registers     or_to_and    ``reset_values``                  Caught
   f03  registers     and_to_or    ``unmapped``                      Caught
   f04  registers     lane_0_to_1  ``access_types``                  Caught
   f05  link_tx       and_to_or    ``smoke``                         Caught
   f06  link_tx       invert_if    ``link_down``                     Caught
   f07  link_tx       zero_to_one  ``smoke``                         Caught
   f08  link_tx       sub_to_add   ``smoke``                         Caught
   f09  link_rx       and_to_or    ``smoke``                         Caught
   f10  link_rx       zero_to_one  ``smoke``                         Caught
   f11  link_rx       or_to_and    ``smoke``                         Caught
   f12  link_rx       band_to_bor  ``smoke``                         Caught
   f13  tx_flow       band_to_bor  ``smoke``                         Caught
   f14  tx_flow       or_to_and    ``smoke``                         Caught
   f15  tx_flow       and_to_or    ``smoke``                         Caught
   f16  tx_flow       zero_to_one  proof, ick_fab_tx_flow_state      Equivalent
   f17  tx_flow       zero_to_one  ``smoke``                         Caught
   f18  tx_flow       one_to_zero  ``smoke``                         Caught
   f19  reorder       eq_to_ne     ``skip_beside_flush``             Caught
   f20  reorder       sub_to_add   proof, ick_fab_reorder            Equivalent
   f21  reorder       zero_to_one  ``reset_mid``                     Caught
   f22  reorder       zero_to_one  none                              Waived
   f23  reorder       one_to_zero  ``smoke``                         Caught
   f24  reorder       zero_to_one  proof, ick_fab_reorder_out        Equivalent
   f25  credit_sched  zero_to_one  ``refresh_count``                 Caught
   f27  credit_sched  eq_to_ne     ``smoke``                         Caught
   f28  credit_sched  add_to_sub   proof, ick_fab_credit_sched       Equivalent
   f30  credit_sched  drop_not     ``smoke``                         Caught
   f31  credit_sched  or_to_and    ``status_reorder``                Caught
   f32  credit_sched  zero_to_one  ``smoke``                         Caught
   ===  ============  ===========  ================================  ==========

Rows f26 and f29 of the credit scheduler left the table when a rewrite of
the unit removed their lines, and rows f31 and f32 were drawn in their
place.

Row f01 sets ``decode_hit_reg`` in reset. Every use of the register is
qualified by ``decode_valid_reg``, which is cleared in reset and set only at
the edge that loads ``decode_hit_reg`` from an access, so the reset value is
never read. The proof leaves both registers unmatched.

Row f16 compares the credit advance ``ahead`` with all ones instead of zero.
All ones is above half the sequence range, so the fault only lets a CREDIT
whose limit equals the flow's limit count as a raise, and the raise then
loads the limit the flow already has. The proof leaves ``raises`` and each
flow's ``raise`` unmatched.

Row f19 lets a flush of one source hold back the skip of every other source.
The reorder test ``skip_beside_flush`` was added for it. It loses one cell of
each source but the last and flushes the last source in every cycle for
three loss timeouts, and every skip must still come within twice the loss
timeout and 8 cycles of the loss becoming known.

Row f20 widens a zero padding in the room check of the output queue. The sum
is compared with the 32-bit depth, so it is formed at 32 bits either way.

Row f24 sets the pair flags of the output queue in reset. A flag is read only
for an entry that has been pushed, and every push writes it. The proof leaves
``second_reg`` and ``head_second`` unmatched and needs PDR.

Row f28 narrows the zero padding of the rate in the token sum by two bits.
The sum is formed at the width of its target, so the rate is extended with
zeros again.

Row f22 is waived. The fault sets a fifth head bit, which is read only after
a cycle in which one source both released two cells and was skipped. A skip
needs the head cell to be absent and a release needs it present, so that
cycle does not occur. The reorder proof of section 9 shows this at two
sources and a window of 4 (``a_inv_count``), and the bound checker asserts it
in every test, but no proof covers the product size.

9. Formal proofs
================

9.1 Reorder harness
-------------------

The reorder unit is proved in ``formal/fab/ick_fab_reorder_formal.sv`` with
``NUM_NODES`` 2, ``WINDOW`` 4 and ``DATA_W`` 4 (5 where flushes are given).
Each slot then has its own bank and RAM row, and every stage of the
pipeline, the stash and the output queue is kept at its product depth. Reset is asserted in the first cycle and
can be asserted again in any later cycle.

The harness holds a sender model per source. Every arrival carries the low
four bits of its own number as payload, and its number lies in the credits,
from ``freed`` to ``freed + WINDOW - 1``, where ``freed`` counts the lane
handshakes and skip events of the source (section 9.5). Numbers can repeat, so duplicates and stale arrivals are included. The
consumer obeys the lane rule of section 4.7 of the specification and is
otherwise free. The loss timeout is a constant of any value, and no sent
count reaches the unit.

Flushes are given in the ``bmc`` and ``covers`` tasks only, at any time and
for either source, one restart of a source at a time. A flush restarts the
flow of its source. The sender of that source is quiet from the flush until
the flushed event, then numbers its cells from the flushed head on, with its
credits less the cells of the old flow still on their way to the lanes. A
payload bit above the number carries the flow's epoch, so a flushed cell and
a new cell of the same number differ.

The model keeps, per source, the oldest number that is neither delivered nor
skipped (``next``), a mask of the skipped numbers after it and a map of the
stored numbers not yet delivered, with the epoch of each. A skip event takes
the number that follows every free and skip event of its source, so the
model reads the skipped numbers from the unit's ports alone. A flushed event
drops the stored numbers from the flushed head on from the map, so a
flushed cell that reached a lane would fail ``a_order_0`` or ``a_order_1``.

9.2 Properties
--------------

The properties are listed below. They are checked in every cycle in which
reset is deasserted and was deasserted in the cycle before.

.. table:: Reorder properties

   ===========================  ==================================================================
   Property                     Statement
   ===========================  ==================================================================
   a_order_0, a_order_1         A cell on a lane is the first number from ``next`` on that was not
                                skipped, with its own payload and epoch, and is held. Lane 0
                                counts first. No stored cell is passed over or delivered twice,
                                the cells of a source leave in number order, and no cell stored
                                before a flush and not chosen by then is delivered
   a_skip_free                  A skip takes a number that is neither held, delivered nor skipped
                                before, so a skipped number is never delivered later
   a_window_drop_0, _1          No arrival within the credits is dropped OUT_OF_WINDOW
   a_window_held                No source holds more than ``WINDOW`` cells
   a_window_count_0, _1         Each occupancy map agrees with its stored count
   ===========================  ==================================================================

The cover points reach deliveries on both lanes (step 8), a DUPLICATE drop
(step 5), a skip while an older cell of its source waits to be delivered
(step 8), a delivery followed by a skipped number (step 9), a flush that
drops stored cells (step 6), a cell of the old flow delivered after its
flushed event (step 8), and a cell of the new flow delivered (step 10).

9.3 Invariants
--------------

The invariants below close the induction and are proved with the
properties. They name internal registers and the model, and stay in the
harness. The checker column names those that the bound reorder checker also
asserts in every unit and top-level test, in a form that holds at every size,
with flushes and sent counts.

.. table:: Reorder invariants

   ===============  ==============================================================  =======
   Invariant        Statement                                                       Checker
   ===============  ==============================================================  =======
   a_inv_stash      The valid stash entries of a bank are its oldest ones, as       partly
                    many as its count, and at most 6 while ``arrival_ready`` is
                    high
   a_inv_out        The output queue write pointer is the read pointer plus the     yes
                    count. Lane 1 is never taken alone, lane 0 stays taken only
                    beside a waiting second cell, and the queued, read and picked
                    pairs fit in 4
   a_inv_lanes      Lane 1 of the pick and read registers is valid only beside      yes
                    lane 0 and in another bank
   a_inv_place      Every cell in the output queue, read and pick registers         partly
                    carries the number of its place in the order of its source. A
                    read names the bank of that number and the bank output holds
                    its payload. A picked cell has a free slot whose newest stash
                    or RAM entry holds its payload
   a_inv_read_addr  Each bank's copies of the read address hold the row of the      no
                    pick in that bank, and a read in flight has its RAM part
                    selected
   a_inv_count      ``expected`` is ``next`` plus the cells in flight, the          no
                    skipped numbers and a pending skip event, and ``freed`` is
                    ``next`` plus the skipped numbers. ``expected`` lies within
                    the credits, and a skip never meets a release of its source
   a_inv_timer      ``known`` lies from ``expected`` to the credits. An armed       partly
                    timer has its mark within 2 below and 4 above ``expected``
                    and at most 6 below ``known``
   a_inv_runs       After the k-th cell in flight at most 3 - k numbers are         no
                    skipped. The run after the last cell ends before the first
                    stored cell, which exists while the run is open. The number
                    below ``known`` is stored
   a_inv_slot       Every stored cell lies within the credits and below             no
                    ``known``, and the newest stash or RAM entry of its slot
                    holds its payload
   a_inv_head       The head bits, shifted past the picks and skip of the cycle     yes
                    before, show only stored cells
   a_inv_map        The map of the model holds exactly the cells in flight and      no
                    the stored cells, less the arrivals of the cycle before
   a_inv_arrived    An arrival stored in the cycle before is in its window          no
   a_inv_held       Every drop event follows a taken arrival, each stored count     no
                    agrees with its map, and each held count is the stored cells
                    plus the cells in flight
   a_inv_quiet      No flush or sent count is registered                            no
   a_inv_no_gap     No number is skipped (``order`` task only)                      no
   ===============  ==============================================================  =======

The skipped runs bound the numbers between ``next`` and ``expected`` to 7 (4
cells in flight and 3 skipped), as finding M2 of the specification's section
10.8 describes, so the model keeps 12 numbers per source.

9.4 Tasks and run times
-----------------------

``formal/fab/ick_fab_reorder.sby`` runs in ``make formal`` and
``formal/fab/long/ick_fab_reorder_skips.sby`` in ``make formal-long``. A
depth of 2 is an induction step of one cycle. The tasks are listed below with
their run times, measured with the tasks of a file side by side on a shared
machine.

.. table:: Reorder tasks

   ======================  ===============================  ===============  =====  ========  ====================
   Task                    Properties                       Mode, engine     Depth  Run time  Target
   ======================  ===============================  ===============  =====  ========  ====================
   ``window``              a_window_count_0, _1             prove, PDR       none   32 s      ``make formal``
   ``order``               Section 9.2 with the invariants  prove,           2      111 s     ``make formal``
                           of section 9.3, runs without a   induction,
                           skip                             bitwuzla
   ``bmc``                 Section 9.2, skips and flushes   bmc, abc bmc3    12     71 s      ``make formal``
   ``covers``              Cover points of section 9.2      cover, yices     12     25 s      ``make formal``
   long ``prove``          Section 9.2 with the invariants  prove,           2      300 s     ``make formal-long``
                           of section 9.3, skips included   induction,
                                                            bitwuzla
   ======================  ===============================  ===============  =====  ========  ====================

The four tasks of ``make formal`` took 111 s on three jobs and about 240 s
of CPU in all, and the ``order`` task took 106 to 125 s in three runs. The
long ``prove`` task took 300 s (308 s of CPU) beside them, and 332 s and
346 s in two earlier runs.

The ``order`` task assumes that no skip event occurs, so it covers every run
up to its first skip. The loss timer is left free in it, and with the product
timeout of up to 65,535 cycles a skip can still come in an unbounded run, so
the long ``prove`` task is the proof with skips. It is kept to ``make
formal-long`` because it runs longer than the four minutes allowed for a task
of ``make formal``. An unbounded proof of the properties without the
invariants was undecided after about 40 minutes.

9.5 What is not proved
----------------------

* Flushes are checked to a depth of 12 cycles only. An arrival in the cycle
  of a flush is left out, because the sender is quiet around a restart, and
  the unit test ``flush_meetings`` covers that meeting. Sent counts are not
  given, so a known-sent boundary moved by the sender is left to the unit
  and top-level tests.
* The sender takes a credit back at the lane handshake, as section 10.6 of
  the specification states, while the unit reports a free when the cell is
  chosen, a few cycles earlier (section 6.2). Arrivals that use a credit
  between a cell's choice and its handshake are therefore not covered.
* The end-of-packet mark is not checked, because the payload carries the
  number only.
* The proof holds at two sources and a window of 4. The invariants in the
  bound checker hold at every size and run in every test.
