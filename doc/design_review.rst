=========================
Ickworth-TM Design Review
=========================

1. Findings
===========

The plan was read against the requirements before the RTL was written, by
readers who had no part in it and who reported only faults they could show
with a concrete case. A second reading added cases C1 to C4. Every finding
from R1 to C4 was fixed in the plan or the specification before the RTL of
its unit was written.

Cases C5 to C16 and V1 to V7 come from a reading of the finished RTL,
testbench and documents, and from the layout, the whole-block proof and
top-level runs at other sizes. C5 changed the specification's headroom
figures and the testbench, C6 the reset distribution in the RTL and the
constraints, C7 and C12 the admission of lossy packets at a busy enqueue
lane, C8 the RAM wrapper and the layout settings, C9 the queue number of the
egress removals, C10 and C13 the size rules, C11 the class pointer of the
egress scheduler, C14 its refill, C15 the APB slave that both blocks share,
and C16 the constraints of both blocks. Rows V1 to V7 are gaps in
verification and changed no RTL. The table gives the failing case, its
severity, the fix and the test or run that covers it.

.. table:: Review findings

   ====  ========  ==============================================  ==============================================  ============================
   Id    Severity  Failing case                                    Fix                                             Covered by
   ====  ========  ==============================================  ==============================================  ============================
   R1    critical  A core reset leaves a multicast reference       An initialization sweep zeroes the reference    review_reset_multicast
                   count in RAM. The cell is granted again and a   counts and drop counters and fills the free
                   later copy of a new packet releases it early,   lists. Enqueue ready stays low until every
                   while copies remain.                            sweep ends.
   R2    critical  One lane's grant stalls while the other takes   Each new pointer comes from a bank other than   review_bank_backpressure
                   a pointer from the stalled lane's link bank,    the other lane's pending link write. When only
                   so two link writes later meet on one write      one bank has pointers, the lanes take turns.
                   port.
   R3    critical  The first decide loop (subtract, shift,         Free-space registers, carry-save compares,      make synth
                   compare, popcount, lane-1 select, update)       next values beside the compares, and the
                   needs about 4.85 ns against 2.5 ns.             destination count from the prepare stage.
   R4    critical  With one-cell packets both removals of a cycle  Each pool RAM has two copies, one per removal   review_credit_burst
                   fall in one pool half of the time, and one      port, and each free list takes two returns per
                   read port and one free-list return per pool     cycle.
                   cannot keep up.
   R5    major     Lane 0 is admitted at one of two queues and     Lane 1 is evaluated for every combination of    review_collisions
                   lane 1 goes to the other. Neither lane 0        lane 0's effects and selected by its final
                   admitted nor lane 0 dropped gives lane 1 the    admit bits and charge.
                   right counters.
   R6    major     Descriptor pools tied to lanes run dry at half  Both pools serve both lanes. A descriptor       review_lane_skew
                   the buffer, and lossy multicast can take every  reserve is kept for lossless packets.
                   descriptor from lossless traffic.
   R7    major     A lossy flood fills the shared pool, and        Lossless packets use the shared pool only when  lossless_zero_drop
                   lossless groups go to headroom with no pause    their group limit and the pool have room.
                   and exhaust it.                                 Pause is also raised on a shared-pool margin.
                                                                   A commit that over-books the buffer is
                                                                   refused.
   R8    major     A core reset reloads a credit counter while     Credit counters restart at zero and rise only   reset_core_traffic
                   the MAC still holds cells, so cells overrun     by returns. The limit bounds the counter and
                   the MAC.                                        flags an overflow.
   R9    minor     A queue counter that falls before the shared    Queue, pool, buffer and group counters fall in  dt_occupancy
                   pool leaves the pool holding cells no queue     the same cycle, a fixed time after the
                   counts, and dynamic thresholds settle low.      dequeue.
   R10   minor     An APB reset in mid-transfer misaligns a        A level request and acknowledge that returns    reset_apb_transfer
                   toggle handshake and gives a phantom request.   to idle on either reset.
   C1    critical  A long packet of a queue is appended after two  Four sub-queues per queue, by origin lane and   review_order_36
                   newer one-cell packets that went to both        pool, each in sequence order. The queue's next
                   pools. No cached head carries the queue's next  number is always at the head of one of them.
                   number, so the queue never becomes ready
                   again.
   C2    critical  Sixteen copies of a two-cell packet leave       A cell that is not the last of its copy is      review_buffer_full_mcast
                   before every port has read the first cell's     offered only after its port engine holds its
                   link. The cell is freed, granted and linked     successor.
                   again, and late readers follow the wrong
                   chain.
   C3    major     Queue minimums and partitions admit without     The commit check adds the minimums of minimum-  review_commit_headroom
                   shared room, fill the cells meant for           allocation and dynamic-threshold queues and
                   headroom, and lossless packets then fail the    the maximums of partitioned queues to the pool
                   buffer check.                                   sizes.
   C4    major     Multicast copies use every descriptor while     Pause is also raised when free descriptors      review_desc_pause
                   the cell counts stay low, so no pause is sent   fall below a margin, with hysteresis. The
                   and lossless packets are dropped for lack of    margin covers the copies delivered during the
                   descriptors.                                    pause response.
   C5    major     The headroom budget takes one minimum frame     The limit is ceil((D + 8) / 10.752) +           lossless_zero_drop,
                   per 13.44 cycles, the frame time at 500 MHz.    MAX_PKT_CELLS, 130 cells for D = 1000, and the  lossless_headroom_short,
                   At 400 MHz a 25GbE port starts one per 10.752   descriptor margin 1,520 copies per group. The   review_desc_pause
                   cycles, so a port that sends minimum frames     testbench's lossless senders run at the full
                   and then a longest packet can deliver up to     wire rate until they react to pause.
                   130 cells after pause against a limit of 111.
   C6    major     ``rst_n`` is a false path, so layout never      Each reset is registered on entry and each      reset_first_cycle, make synth
                   times its tree of about 100,000 registers. A    unit is reset from its own copy, so every
                   release that reaches the egress a cycle after   reset path is timed. The control outputs are
                   the other units ignores a credit returned in    masked by the copies, and a credit returned
                   the first cycle after the reset, and the port   while the egress leaves reset is held until
                   loses it for good.                              it can be counted.
   C7    major     Lossy 12-copy packets ahead of lossless         While a priority is lossless, a lossy packet    lossless_lane_wait,
                   descriptors at both enqueue lanes hold them     that finds 8 of its lane's 16 record slots      lane_yield (admission unit)
                   back while ready is low. The lossless port      held is dropped (cause LANE, C12), so lossy
                   starts frames for longer than D after the       packets never lower enqueue ready. The
                   block saw its cells, and its longest packet     headroom of 130 cells for D = 1000 holds,
                   exceeds a headroom of 130 cells.                with a peak of 128 cells per group.
   C8    major     Each register-file macro has 210 M4 pins on     Narrow entries share macro words, the write     make pnr
                   one long edge, and its own M4 supply straps     side is registered once per 16 macros, and the
                   end 0.024 um from some of them. With 180        platform's 10 um halo and 30% utilization are
                   macros and 2 um halos the router stopped with   used. The 64-word macro, whose straps keep
                   14,551 violations at those pins, and setup      0.072 um from its pins, replaces the 128-word
                   after clock-tree synthesis was only +38.9 ps.   one (192 macros at the layout size). Hold is
                   Once these were fixed, hold at the BC corner    repaired with a 30 ps margin before detailed
                   missed by 4.6 ps on the macro write enables,    routing, then timed again on the extracted
                   whose routed wires are faster than the          wires after it, and the ends below 5 ps get
                   global-route estimate.                          hold cells and are routed again.
   C9    critical  The whole-block proof at 8 cells, 2 queues and  The egress removal arbiter named the queue by   make formal (ick_core deq)
                   8 descriptors per pool, run to the first        placing the port and class bits side by side,
                   dequeue, sends the last cell of a queue's       which is not p x NUM_CLASSES + c with one
                   third packet first, from a descriptor that was  class, where CLASS_W is 1. Port 1 removed from
                   never appended.                                 queue 2, which does not exist. The arbiter and
                                                                   the ingress group of the admission unit now
                                                                   compute their numbers as the specification
                                                                   gives them. The product and layout sizes
                                                                   (8 classes) were not affected.
   C10   critical  With 288 descriptors per pool, admitted         None in the RTL. The pointers wrap exactly at   small_stress and
                   copies are never sent. The free-descriptor      every power-of-two pool size, which the         small_stress_reset at 64
                   list wraps its pointers at 2^DESC_W = 512,      specification requires, and a build of any      and 32768 cells; the two
                   while its two banks hold 288 positions, so      other size now stops at elaboration.            runs at 288 descriptors
                   pushes beyond them are lost and fetches                                                         stop at elaboration
                   return undefined descriptors.
   C11   critical  At one class, a port whose deficit falls to     The scheduler wraps its class pointer at        small_deficit and
                   zero or below stops sending, or sends the       NUM_CLASSES and reads the class of a wrapped    small_stress at 2 ports
                   other port's queue as class 1. The class        hit from its loop index. At least two ports     and 1 class, make formal
                   pointer steps to class 1, and the wrapped half  are required, because the port arbiters have    (ick_core deficit)
                   of the pick search returns the low bits of      the same wrapped search.
                   NUM_CLASSES + c.
   C12   minor     A lossy packet dropped at a busy lane counts    Cause LANE (code 8) with its own drop path in   yield_*,
                   as a lack of descriptors (cause DESC), so       the decide stage. CAUSE_W is 4, and the drop    registers_counters,
                   software cannot tell the two apart.             counters of each queue are 0x40 apart.          registers_map
   C13   minor     A build outside the size rules elaborates and   Every size rule is checked in ick_tm at         make lint, make test (the
                   runs (C10), because the block does not check    elaboration, and a broken rule stops the build  runs at 288 descriptors)
                   its parameters.                                 with the rule in a module name.
   V1    minor     Three overloaded queues of one port share a     Section 10.2 of the specification states how    dt_dwrr
                   level with quanta 48, 24 and 12 under dynamic   thresholds and quanta interact. A test of the
                   thresholds. No test checked that each settles   whole block checks both against the model.
                   at its own threshold while the cells sent
                   follow the quanta.
   V2    minor     The mutant table holds no queue manager row     Sixteen rows drawn from these two units alone,  make mutants
                   and one waived egress row, so no planted fault  half in control logic. Each is caught by its    (m31 to m46)
                   tests the sub-queue merge, head refill, free    unit tests or proved equivalent. The draw put
                   descriptor list, deficit round robin, cell      none in the scheduler or the dequeue arbiter.
                   walk or dequeue arbiter.
   V3    major     ``corner_free_realloc`` passed when any         Each corner and review test counts its exact    corner_* and review_* tests
                   pointer was reused within 8 cycles of its       event in the reference model, prints the count
                   release, and ``corner_last_pointer`` only       and fails at zero. The stimulus was changed
                   printed the grants of both lanes, so a corner   where the event was missed. Two corners are
                   or review test could pass in a run where its    not reached at the top level and are known
                   corner never occurred.                          failures.
   V4    minor     Under Verilator a drain found the lanes and     The model counts as busy while a handshake      small_stress at 512
                   the model idle on the clock edge of the last    waits in its held sample or a counter change    cells, seed 2, in both
                   handshake, which the model takes in one cycle   is queued, and the drain checks the block as    simulators
                   later, and its check failed. A 16-cycle wait    soon as it is idle. An assertion fails any
                   had hidden it. The block was not at fault.      enqueue handshake after a drain.
   V5    minor     Two allocations while one cell is free were     A top-level test leaves exactly one cell        corner_one_cell_two_lanes
                   tested in the free-cell manager alone.          unreserved and sends both lanes in one cycle.
                                                                   Lane 0 gets the cell and lane 1 is dropped
                                                                   with cause BUFFER, and the model counts the
                                                                   event.
   V6    major     The top-level tests ran 16 ports and 8          The testbench takes the port and class counts   small_stress,
                   classes only, so the numbering of queues and    at run time. Runs at 2x1, 4x2, 2x8, 8x4 and     small_numbering,
                   groups at one class, and C11, were seen by      16x4 check random traffic, reconfiguration and  small_deficit
                   the whole-block proof alone.                    drains against the model.
   C14   major     A queue's ``SCHED`` quantum is 0. It is never    A quantum of 0 is used as 1 in the refill.      sched_zero_quantum
                   eligible, because its deficit never rises
                   above zero, and strict priority keeps choosing
                   its level, so the port's other levels starve
                   and no cell of the port leaves.
   C15   major     A transfer starts and ``presetn`` falls at the  The request payload has no reset and changes    apb_reset_after_req in both
                   next ``pclk`` edge. The slave clears ``req``    only when a transfer starts. A bound checker    register unit testbenches
                   and the request payload together, while the     fails any other change.
                   core may still be sampling the payload, so
                   with a ``pclk`` near the core clock the core
                   can perform a write of other data or to
                   another register.
   C16   minor     The APB domain was timed at 100 MHz, although   ``pclk`` is timed at 2,500 ps with the port     make synth, make pnr
                   section 3.1 allows the core clock, and the      budgets scaled to it, and every crossing path
                   crossing paths were not timed at all.           has a maximum delay of one period of its
                                                                   destination clock.
   V7    minor     ``a_deq_progress`` fired where the block was    The property counts the cycles in which the     progress_clipped_credit,
                   right: a credit clipped at a ``CREDIT_LIMIT``   port's credit counter is not zero, and applies  progress_low_quantum,
                   of 0 started its count, and at quanta below     only while every quantum of the port is at      progress_full_quantum,
                   ``MAX_PKT_CELLS`` a deficit takes several       least ``MAX_PKT_CELLS``. Section 10.3 states    make formal (ick_core)
                   refills to recover.                             the bound so.
   P1    critical  A restarts while cells of its flow wait in      A cell leaves the window, and ``FREED`` rises,  fab_restart_stalled_consumer
                   B's receive-lane queue behind a stalled         when it is chosen for a lane. The ACK waits
                   consumer, or are chosen between the INIT and    until the restart has emptied the window and
                   the flush. ``FREED``, counted at the lane       carries the head of that moment as its BASE.
                   handshake, is older than the head, so the
                   ACK's BASE is too. A's new cells numbered
                   below the head are dropped as STALE and never
                   counted LOST.
   ====  ========  ==============================================  ==============================================  ============================

The names in the last column are tests of the top-level suite unless a make
target is named. The unit testbenches repeat the cases of their own unit (for
example the sequence merge of C1 in the queue manager's suite and the bank
steering of R2 in the free-cell manager's suite).

2. Cell-fabric interface
========================

The plan of the cell-fabric interface was read against the requirements
before any design work, and rows F1 to F5 come from that reading. Row M1 comes
from the message model of the flow protocol, row P1 from reading the
unit interfaces against the restart rule, and row P2 from a top-level run
that disabled the node with its links stalled. Every fix is in the Interface
Specification. The table gives the failing case, its severity, the fix and the
test or run that covers it.

.. table:: Fabric interface findings

   ====  ========  ==============================================  ==============================================  ============================
   Id    Severity  Failing case                                    Fix                                             Covered by
   ====  ========  ==============================================  ==============================================  ============================
   F1    critical  Flow A to B is up with B's granted count at     The numbering continues across a restart. B     make model (restart_at_zero),
                   5,000. A resets and sends INIT, and B restarts  keeps expected and granted, and the ACK         fab_restart_stale_credit
                   at zero and replies ACK with limit 0. A         carries the base and the limit. Every CREDIT
                   CREDIT(5,000) that B sent before it saw the     sent before the INIT is then not newer. Counts
                   INIT arrives after the ACK, is newer than 0     are zero only after B's own reset.
                   and gives A credits far past the window.
   F2    critical  Seq 100 is lost and 101 stored, so the gap's    A missing head is skipped only when it has      fab_late_sprayed_cells
                   timer runs. Seq 102, sprayed later with a long  been known to be sent for the timeout,
                   delay, is skipped one cycle after 100 without   measured from the moment it became known.
                   a wait of its own, counted LOST, and dropped    The recovery target is twice the timeout plus
                   as STALE when it arrives.                       8 cycles.
   F3    major     Two STATUS messages of one flow overtake each   STATUS carries its own absolute number, and     make model (status_always
                   other, and B takes the older backlog of 0       the receiver takes sent count and backlog only  and status_by_sent),
                   last, so the flow idles for a refresh period.   from a STATUS newer than the last one taken.    fab_status_reorder
                   With a newer-sent rule instead, B ignores the
                   newer STATUS and the flow hangs.
   F4    major     The grant loop (demand, room, 32-way pick,      Demand, room and grant size are registers       credit scheduler unit
                   minimum, update) needs about 4.5 ns. Pipelined  updated by increments, eligibility is a         synthesis, credit_sched
                   as written, a source with room 2 is granted 2   registered bit, pick and update are two         unit test
                   twice from the old room and cells arrive out    stages, and the source being updated is masked  one_source_room_two
                   of window.                                      out of the next pick. The quantum is at least
                                                                   4.
   F5    major     At weights 1:2:4:8 and 2.0 cells per cycle the  One flow carries at most one cell per cycle.    fab_credit_shares,
                   largest flow needs 1.07 cells per cycle, and a  The window is 256 cells, the share target is    fab_single_flow
                   128-cell window caps one flow at 0.85 cells     set at 1.5 cells per cycle and a single-flow
                   per cycle over a 150-cycle round trip.          target of 0.95 cells per cycle is added.
   M1    major     A resets while its INIT is in flight. B takes   The quiet time must exceed twice the fabric's   make model (quiet_one_delay),
                   the INIT and replies ACK. A's quiet time of     maximum delay, so that every reply to a         fab_stale_ack_after_reset
                   one fabric delay runs out with the ACK still    message sent before the quiet time began has
                   in flight, and A's new flow takes the old ACK   left the fabric as well.
                   and goes UP unseen by B. B ignores A's STATUS
                   until A's restarted numbers pass the old one.
   P1    critical  A restarts while cells of its flow wait in      A cell leaves the window, and ``FREED`` rises,  fab_restart_stalled_consumer
                   B's receive-lane queue behind a stalled         when it is chosen for a lane. The ACK waits
                   consumer, or are chosen between the INIT and    until the restart has emptied the window and
                   the flush. ``FREED``, counted at the lane       carries the head of that moment as its BASE.
                   handshake, is older than the head, so the
                   ACK's BASE is too. A's new cells numbered
                   below the head are dropped as STALE and never
                   counted LOST.
   P2    critical  Links are stalled with words held in link       When the node stops being active, link          fab_disable_held,
                   transmit, and the node is disabled. The held    transmit drops every word it holds, as at a     fab_disable_renumber,
                   CREDIT, STATUS and data words are placed once   core reset, and the CREDIT and STATUS output    node_drop in the link
                   the links free up, after the quiet time has     registers of the credit scheduler and the       transmit, transmit flow and
                   begun, and after a renumbering they leave with  transmit flows are emptied. No STATUS is        credit scheduler unit
                   the new ``NODE_ID``.                            chosen while the node is not active.            testbenches
   ====  ========  ==============================================  ==============================================  ============================

The names in the last column are tests of the fabric testbench unless a make
target or a unit is named.
