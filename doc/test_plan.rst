===============================
Ickworth-TM Verification Plan
===============================

1. Verification environment
===========================

Ickworth-TM is verified at two levels. Each unit has its own testbench in
``dv/unit/`` with a bound checker from ``dv/checkers/``. The top level
``ick_tm`` is verified by one class-based SystemVerilog testbench in
``dv/tb/``, which sees the block only through its ports and the observation
nets of the Interface Specification, section 13. Every expected value comes
from the reference model or the specification and never from the RTL.

The top-level testbench is built from the parts below.

.. table:: Top-level testbench parts

   ===================  ===============================  ====================================================
   Part                 File                             Function
   ===================  ===============================  ====================================================
   Top level            tb_top.sv                        Clocks, pin packing, DUT, bound checker, watchdog
   Interface            ick_tm_if.sv                     Pins and observation nets, sized for the product
   Traffic sources      ick_env.sv                       Saturating, Bernoulli and on/off ingress ports
   MAC model            ick_env.sv                       Cell slots per port, one credit per freed slot
   APB master           ick_env.sv                       APB4 transfers on ``pclk``, checked on completion
   Reference model      ick_model.sv                     Admission, counters, grants, dequeues, pause
   Cover points         ick_model.sv                     Hit counters of section 4, printed per test
   Tests                ick_tests.sv                     Directed and random tests selected by ``+TEST``
   Bound checker        ick_tm_checker.sv                Handshakes, decision latency, reset, pointer count
   Bound checker        ick_core_checker.sv              Cell ownership and queue order against its own model,
                                                         shared with the whole-block proof
   Bound checker        ick_egress_walk_checker.sv       Each dequeued cell follows the walk of its port's
                                                         removed descriptor, shared with the egress proof
   Bound checker        ick_free_cells_chain_checker.sv  Link writes and completion first cells of each grant
                                                         lane, shared with the grant-lane proof
   Bound checker        ick_multicast_fanout_checker.sv  Each completion appended once at every port of its
                                                         bitmap, shared with the fan-out check
   Bound checker        ick_apb_slave_checker.sv         The APB request payload changes only as a new
                                                         request is raised, through APB resets as well
   ===================  ===============================  ====================================================

The reference model is a transaction-level copy of the specification. It
decides every accepted descriptor at its acceptance cycle, lane 0 first, and
compares the decision five cycles later. It follows every grant and dequeue,
keeps the reference counts of the cells, and compares every observation net
on every cycle with the counter changes delayed as the specification gives
them. It evaluates the pause state of every group each cycle and compares
``m_pause`` with it, and it predicts the value of every register read. The
APB crossing does not fix the core cycle in which a read samples the block,
so a ``PAUSE_STATE`` read taken during traffic must equal the model's pause
vector in one of the core cycles from the start of the transfer to its
completion.

The scheduler's picks cannot be seen, so strict priority is checked against
the pick rule of section 10.2. A packet that starts on a port was picked no
earlier than the end of the copy two before it, and a lower-level head that
was ready by then must have gone first.

A test passes when the simulator exits with 0 and prints ``TEST PASSED``,
which it does only with no model, checker or test error. A test that is
marked ``xfail`` in its list is a known failure, and its reason is given in
section 3. Line and branch coverage of ``rtl/`` is taken with Verilator by
running the same lists through ``make coverage``.

2. Stimulus
===========

Traffic is made by one or more source objects, each standing for the 16
ingress ports. A source picks the destination queue, length, multicast fan-out
and priority of every packet and delays its ports at the wire rate of a 25GbE
port unless the test scales time. Paused priorities start no new packet after
the pause response delay ``D`` of the test (1000 cycles unless stated). The
lossless tests use line-rate senders, which send the shortest frame that fills
each packet back to back at the 25GbE wire rate until they react to pause.
One kind sends minimum frames and makes its last frame before the reaction a
longest packet, and the other sends longest packets only. The
MAC of each egress port holds 32 cells, frees one every ``mac_period`` cycles
and returns a credit per freed slot. Tests hold credits to build backlogs, and
random ready on the grant streams and gaps on the enqueue lanes stress the
handshakes.

3. Tests
========

3.1 Top-level tests
-------------------

The top-level tests are listed below. The section column refers to the
Interface Specification, or to this plan where it says so. Tests run at the layout size (4096 cells, 2048
descriptors per pool) unless the seeds column gives ``P`` for the product size.

.. table:: Top-level tests

   =========================  ========  ===========================================================  ============  ==============
   Test                       Seeds     Checks                                                       Section       Status
   =========================  ========  ===========================================================  ============  ==============
   smoke                      1, 2 P    Single packets of 1 to 36 cells, 16-port multicast,          4.2 to 4.5,   Passes
                                        invalid descriptors counted once in INVALID_COUNT and in     5.2, 9.1
                                        the INVALID drop counter of each queue of the bitmap
   full_rate                  1, 3 P    Both enqueue and both dequeue lanes busy on every cycle      4.2, 10.3     Passes
   dt_occupancy               1         Dynamic-threshold occupancy within 2 cells of                5.4           Passes
                                        ``alpha M / (1 + alpha S)`` for three alphas and 1, 3, 5
                                        active queues
   study_sweep                1         Alpha codes 0 to 7 under on/off hot-spot traffic, drop       5.4, 9.1      Passes
                                        counters read back
   policies                   1, 7      Each policy at its boundaries, the packet checks in order,   5.3 to 5.5    Passes
                                        the lossless charge, then random policies and levels
   lossless_zero_drop         1         No lossless drop with headroom of 130 cells for ``D`` =      5.5, 8.1,     Passes
                                        1000, for both line-rate senders, first with every credit    8.2
                                        held so that all cells sent after pause stay, then beside
                                        lossy unicast and 16-copy floods
   lossless_headroom_short    1         The minimum-frame sender with credits held against a limit   8.2           Passes
                                        of 111 cells, sized for a 500 MHz clock: HEADROOM drops in
                                        the model and in the drop counters
   lossless_lane_wait         1         The minimum-frame sender with the credits of its ports       4.2, 5.3,     Passes
                                        held, beside lossy 12-copy packets at both enqueue lanes:    8.2
                                        lossy packets dropped with cause LANE at the busy lanes and
                                        read back from the LANE drop counters, no lossless drop and
                                        a headroom peak within 130 cells
   yield_full_rate            1, 3 P    One-cell lossy unicast on both lanes every cycle to random   4.2, 4.4      Passes
                                        queues, all ports backlogged, beside a lossless priority
                                        that carries nothing: five slots of a lane held, no LANE
                                        drop and all four lanes busy on every cycle
   yield_below_rate           1         Lossy packets paced within the grant and append rates (3 or  4.2, 4.4      Passes
                                        4 cells, 2 or 4 copies every 4 cycles, 36 cells every 36
                                        cycles): no LANE or DESC drop and ready always high
   yield_over_long            1         Lossy 36-cell packets on both lanes every cycle, alone and   4.2, 5.3,     Passes
                                        beside one-cell lossless senders: a grant on every cycle     8.2
                                        while alone, at most 11 slots held by lossy packets alone,
                                        LANE drops as the model decides and no lossy DESC drop,
                                        ready always high, no lossless drop and no lossless
                                        descriptor held at its lane
   yield_over_mcast           1         The same with lossy 16-copy packets, admitted at two queue   4.2, 5.3,     Passes
                                        appends a cycle                                              8.2
   yield_commit               1         Commits that make a priority lossless while lossy packets    4.2, 9.3      Passes
                                        hold all 16 slots of lane 0, and lossy again while its
                                        grants are held: LANE drops only under the lossless set,
                                        none at a full lane while every priority is lossy, and
                                        ready low exactly while 16 slots are held
   multicast_sweep            1, 2      Fan-out 2, 5 and 16 at three multicast shares, with random   4.5, 7        Passes
                                        grant ready and lane gaps
   grant_continuity           1         No gap between the grants of a lane while pointers are       4.4           Known failure
                                        plentiful
   grant_continuity_unicast   1         The same traffic without multicast: no gap at all            4.4           Passes
   scheduler_shares           1         Level 2 not served while level 1 is backlogged               10.2          Passes
   scheduler_idle_pick        1         A port without credit picks nothing, so a level 1 backlog    10.2          Passes
                                        built meanwhile goes ahead of an older level 2 packet
   scheduler_dwrr             1, 5      Cells of two level 1 queues with quanta 48 and 16 within     10.2          Passes
                                        one longest packet plus one quantum of the model's deficit
                                        round robin
   sched_zero_quantum         1 P       Queues at a quantum of 0, each backlog built with credits    10.2          Passes
                                        held and then released: alone on their port (one with a
                                        36-cell packet), at level 0 over a level 1 queue at quantum
                                        64 on three ports, and sharing a level with quanta of 3 and
                                        4 cells. Every cell leaves within 3,000 cycles in the pick
                                        order of the model, which uses a quantum of 0 as 1
   dt_dwrr                    1, 6      Three overloaded level 1 queues of one port with quanta 48,  5.4, 10.2     Passes
                                        24 and 12 and alphas 1, 1 and 2 in M = 640: mean occupancy
                                        within 2 cells of the settled value, never above the
                                        threshold by more than alpha times one packet, cells sent
                                        equal to the model's deficit round robin, drop counters
                                        read back
   multicast_accept_rate      1, 2 P    16-copy packets accepted at one per 8 cycles, with no drop   4.2           Passes
   corner_free_realloc        1         A multicast cell granted again in cycle ``d + 4`` after its  7, 11         Passes
                                        last copy left in ``d``, the earliest section 11 allows
   corner_last_pointer        1         A cycle with a cell due on both lanes and one free pointer   4.4, 11       Known failure
   corner_lower_threshold     1         A commit that leaves a queue above its lowered maximum or    5.4           Passes
                                        pool, drops at that queue afterwards, and its stored cells
                                        kept
   corner_xon_dequeue         1         XON crossings in the cycle a release of the group lands,     8.1, 11       Passes
                                        and some with a decision of the group landing too
   corner_reset_nonempty      1         Core reset taken while every queue holds cells in the model  3.2           Passes
                                        and on the observation nets
   corner_one_cell_two_lanes  1, 2      Both lanes accept in one cycle while exactly one cell is     5.3, 5.7,     Passes
                                        unreserved (BUF = NUM_CELLS - 1), four times with unicast,   11
                                        multicast, longer and same-queue packets: lane 0 admitted
                                        and granted the freed pointer, lane 1 dropped with cause
                                        BUFFER at every port, FREE_CELLS and BUFFER_USED exact
                                        before and after. Seed 2 runs at 256 cells with 512
                                        descriptors per pool
   reset_core_traffic         1         Core reset in the middle of multicast traffic                3.2           Passes
   reset_apb_transfer         1         APB reset during a write, with traffic running               3.3           Passes
   reset_first_cycle          1         Credits ignored while ``rst_n`` is low and counted from      3.2, 3.3,     Passes
                                        the next cycle up to the limit, acceptance in the first      10.1
                                        ready cycle, PSLVERR during initialization, first access
                                        after an APB reset
   registers_map              1         Every mapped and unmapped offset, the drop-counter words of  9.1           Passes
                                        causes 0 and 9 to 15 included, access types, strobes,
                                        sticky flags
   registers_commit           1         Commit accepted, refused and accepted at exactly NUM_CELLS   9.2           Passes
   registers_live             1, 3      Commits during saturating traffic                            9.2, 9.3      Passes
   registers_counters         1         Drop counters and watermarks after random traffic, then      4.2, 9.1      Passes
                                        their clearing writes, no LANE drop while every priority is
                                        lossy, then every drop counter after a lossy 16-copy flood
                                        beside a lossless priority, with LANE drops, and a LANE
                                        counter cleared by a write and kept by a write without
                                        strobes
   registers_pause            1         ``PAUSE_STATE`` read 484 times during lossless traffic on    8.1, 9.1,     Passes
                                        groups of all four words, each read equal to the model's     9.3, 11
                                        pause vector in a cycle of its transfer. The groups cross
                                        XOFF and XON, at least one XON crossing falls in a cycle
                                        with a dequeue, and commits mask and unmask a priority
                                        whose groups are past XOFF
   random_start               1, 5      Two-state random start value in every flip-flop              3.2           Passes
   review_reset_multicast     1         Core reset while multicast cells have some copies sent,      3.2, 7        Passes
                                        those pointers granted again to multicast packets and
                                        released on their last copy
   review_bank_backpressure   1         Free pointers of one then two banks with grant               4.4, 10.3     Passes
                                        backpressure, including cycles where a lane is held
                                        inside a packet, the other lane has a cell due, and every
                                        other free pointer lies in the held pointer's bank
   review_credit_burst        1         Both dequeue lanes busy when every port is backlogged, with  10.3          Passes
                                        two one-cell copies dequeued in one cycle
   review_collisions          1, 4      Both lanes on one queue and one group, lane 1 partly         11            Passes
                                        admitted, and lane 1 at a queue where lane 0 of its cycle
                                        was dropped while admitted at another
   review_lane_skew           1         All traffic on lane 0, holding more descriptors than one     5.3, 6        Passes
                                        pool has, with no descriptor drop, then lossless copies
                                        admitted on the descriptor reserve beside DESC drops of
                                        lossy multicast
   review_order_36            1         A 36-cell packet completed after two newer packets of the    6             Passes
                                        same queue on the other lane, all leaving in decision order
   review_buffer_full_mcast   1         A 16-copy packet that fills the buffer exactly, its first    5.3, 7        Passes
                                        cell freed and granted again while every copy still has
                                        its second cell to send
   review_commit_headroom     1         Minimums and partitions refused when they reach into the     9.2           Passes
                                        headroom, then minimum-allocation queues admitting without
                                        shared room beside headroom-charged lossless packets, with
                                        no lossless drop
   review_desc_pause          1 P       Pause on the descriptor margin of section 8.2 for 16         8.1, 8.2      Passes
                                        groups, with 16-copy traffic of minimum frames at line rate
                                        and no lossless drop, raising pause on the descriptor
                                        margin alone
   small_stress               1, 2, 3   Eight rounds of random unicast and multicast traffic of 1    4 to 11       Passes
                                        to 36 cells to every port, with random policies, alphas,
                                        minimums, maximums, pools, lossless priorities, pause
                                        responses, levels, credits and grant ready, and refused
                                        commits, drained to NUM_CELLS free cells every second
                                        round, at the small sizes listed below
   small_stress_reset         1, 2      The same with a core reset in one round of saturating        3.2, 4 to 11  Passes
                                        traffic, taken while queues hold cells
   small_unicast_flood        1         One-cell unicast to every port on both lanes every cycle,    4.2, 6        Passes
                                        half the ports held until the descriptors or the cells run
                                        out, then every port released and the block drained
   small_full_queue           1         Every cell as a one-cell packet of one queue, so that it     6             Passes
                                        holds NUM_CELLS packets when its port is released
   small_numbering            1 to 4    The word after each per-queue, per-group, per-port and       2, 6, 9.1     Passes
                                        per-priority register block unmapped, one packet per queue
                                        from the group numbered from the other end, ports
                                        released one at a time, then a multicast packet per class
   small_deficit              1 to 4    Two packets per queue at a quantum of 2 cells, so that the   10.2          Known failure
                                        deficit falls below zero, then a multicast packet per
                                        class, each copy leaving on its own port and class
   progress_clipped_credit    1         A credit clipped at a ``CREDIT_LIMIT`` of 0 sets the         10.1, 10.3    Passes
                                        overflow flag, five one-cell packets then wait at that
                                        port with no credit, none is sent and the wait is not
                                        counted, while the other port sends its own
   progress_low_quantum       1, 2, 4   36-cell packets on both lanes at 0.2 cells per lane and      10.2, 10.3    Passes
                                        cycle at quanta of 1 or 2 cells, with credits returned
                                        per freed slot, so that most packets wait for more than
                                        one refill and the dequeue bound does not apply
   progress_full_quantum      1, 2      The same load at quanta of 36 to 255 cells, every wait       10.3          Passes
                                        within 30 cycles with a credit
   cover_closure              1         Every cover point of section 4 hit by the list               Plan 5        Passes
   =========================  ========  ===========================================================  ============  ==============

Each ``corner_`` and ``review_`` test counts, in the reference model, the
event that it exists for, prints the count and fails when the count is zero,
beside its checks on what followed. Cycles of a release are counted from the
cycle ``d`` in which the last copy of the cell was dequeued, as in section 7
of the Interface Specification.

Four known failures remain: ``grant_continuity``, ``corner_last_pointer``
and the two small-size runs at 288 descriptors per pool.
In ``grant_continuity`` a lane leaves gaps
between the grants of admitted packets while many pointers are free. Every
gap was traced to a completed packet waiting for its queue appends, which
section 4.4 allows, but the test still checks for no gap at all and stays in
the list as a known failure. ``grant_continuity_unicast`` runs the same
traffic without multicast, where the appends always keep up, and passes with
no gap.

A released pointer passes one register of its free-pointer bank before a
grant engine can take it, so a multicast cell is never freed and granted in
one cycle. ``corner_free_realloc`` counts the nearest event, a multicast cell
granted again in the earliest cycle that section 11 allows.

``corner_last_pointer`` fails because its event cannot occur at the top
level. The buffer check of section 5.3 counts every admitted cell in ``BUF``
before its grant, so the free pointers never fall below the admitted cells
that wait for one, and two lanes with a cell due always see two. The meeting
is reached only in the free-cell unit test ``last_cell``.

In ``dt_dwrr`` the longest packet ``L`` is 4 cells. A packet is admitted only
while ``Q + n`` is within the threshold, and its own charge lowers the
threshold by alpha times ``n``, so a queue may stand up to alpha times ``L``
above its threshold just after an admission. While arrivals outrun the port it
stays less than one packet below it, so the mean excess must lie between
``-L`` and alpha times ``L``. The occupancy checks start 1,500 cycles after
the port is released, because cells admitted while the port was held stay
above the lower threshold that later arrivals see until they drain. The
cells sent are compared exactly with the deficit round robin of the queued
packets, because every queue stays ready at every pick.

The ``small_`` tests run the whole block at the smallest sizes that the
16-port testbench allows, where the free lists wrap quickly and the buffer and
descriptor pool fill often. ``USABLE_DESCS`` must be above zero, so
``DESC_PER_POOL`` must exceed ``2 x NUM_QUEUES`` (256). The block also needs
both size parameters to be powers of two (section 2 of the Interface
Specification). At 288 descriptors per pool the free-descriptor list wraps
its pointers at 512, beyond its 288 positions, so admitted copies were never
sent, and such a build now stops at elaboration. The initialization sweep
takes 260 cycles at 512 descriptors per pool, within the bound ``max(NUM_CELLS, DESC_PER_POOL) / 2 + 64`` of section 3.2.
At 512 cells with 512 descriptors per pool ``USABLE_DESCS`` equals
``NUM_CELLS`` and the descriptors run out together with the cells. The runs
are listed below with their results, as measured by ``make test``.

.. table:: Small-size runs

   ====================  ====  =====  ===========  ===========================================
   Test                  Seed  Cells  Descriptors  Result
                                      per pool
   ====================  ====  =====  ===========  ===========================================
   small_stress          1     512    512          Passes, 130,991 cycles
   small_stress          2     512    512          Passes, 128,236 cycles
   small_stress          3     1024   512          Passes, 127,351 cycles
   small_stress_reset    1     512    512          Passes, 149,848 cycles, 163 copies queued
                                                   at the reset
   small_stress_reset    2     1024   512          Passes, 148,152 cycles, 146 copies queued
                                                   at the reset
   small_unicast_flood   1     512    512          Passes, 2,820 cycles
   small_full_queue      1     512    512          Passes
   small_unicast_flood   2     256    288          Known failure, stops at elaboration
   small_stress          4     256    288          Known failure, stops at elaboration
   small_stress          5     64     512          Passes
   small_stress_reset    3     256    512          Passes
   small_stress_reset    5     64     512          Passes, 143,771 cycles, 29 copies queued
                                                   at the reset
   small_stress          6     32768  16384        Passes, 161,449 cycles
   small_stress_reset    4     32768  16384        Passes, 284,487 cycles, 742 copies
                                                   queued at the reset
   ====================  ====  =====  ===========  ===========================================

``small_full_queue`` fills one queue with ``NUM_CELLS`` packets. The bound
core checker numbers the packets of a queue with ``CELL_W + 1`` bits, so a
queue that holds exactly ``NUM_CELLS`` packets is not read as empty. The case
needs at least as many usable descriptors as cells, which the product and
layout sizes do not have but the whole-block proof at 8 cells does.

The runs at 288 descriptors per pool are kept as known failures. They show
that a size outside the rules of section 2 is refused. The smallest run has
64 cells, the smallest power of two that holds the headroom of at least
37 cells that section 8.2 asks of a lossless priority, and the largest runs
the product size.

The top-level testbench also runs blocks with fewer ports or classes, set by
``NUM_PORTS`` and ``NUM_CLASSES`` of ``tb_top``. Its arrays keep the bounds of
16 ports and 8 classes, the interface fields are cut down to the instance's
widths, and the reference model numbers queues and groups from the instance's
port and class counts by the formulas of section 2 of the Interface
Specification. Only ``small_stress``, ``small_stress_reset``,
``small_unicast_flood``, ``small_full_queue``, ``small_numbering``,
``small_deficit`` and the ``progress_`` tests run at these geometries, and
any other test stops with an error. At two ports with one class the bound
core checker also checks the dequeue bound of section 10.3 of the Interface
Specification (``a_deq_progress``). It counts the cycles in which the port's credit
counter is at least one, from the later of the oldest unsent packet's last
grant and the port's last dequeue, and only while every quantum of the port
is at least MAX_PKT_CELLS. The runs are listed below with their results in
``make test``.

.. table:: Runs at other geometries

   ====================  ====  =====  =======  =====  ===========  =============================
   Test                  Seed  Ports  Classes  Cells  Descriptors  Result
                                                      per pool
   ====================  ====  =====  =======  =====  ===========  =============================
   small_stress          11    2      1        256    512          Passes
   small_stress          12    2      1        1024   512          Passes
   small_stress_reset    11    2      1        512    512          Passes
   small_stress          13    16     4        512    512          Passes
   small_stress          14    8      4        1024   512          Passes
   small_stress_reset    12    8      4        512    512          Passes
   small_stress          15    4      2        256    512          Passes
   small_stress          16    2      8        512    512          Passes
   small_stress_reset    13    16     4        1024   512          Passes
   small_unicast_flood   3     8      4        512    512          Passes
   small_full_queue      2     8      4        512    512          Passes
   small_numbering       1     16     8        4096   2048         Passes
   small_numbering       2     2      1        256    512          Passes
   small_numbering       3     16     4        512    512          Passes
   small_numbering       4     8      4        1024   512          Passes
   small_deficit         1     16     8        4096   2048         Passes
   small_deficit         2     2      1        256    512          Passes
   small_deficit         3     16     4        512    512          Passes
   small_deficit         4     8      4        1024   512          Passes
   ====================  ====  =====  =======  =====  ===========  =============================

The ``progress_`` tests run at two ports with one class, 1024 cells and 512
descriptors per pool. They measure each wait on the reference model as well,
in the cycles that start with a credit in the model's counter, and compute
the refills ahead of each packet from the quantum and the packets that the
port has started. ``progress_low_quantum`` fails when no packet waits for
more than one refill, and ``progress_full_quantum`` when a wait exceeds 30
cycles. The runs are listed below with the quanta and the longest waits by
that measure, each given for port 0 and then port 1.

.. table:: Dequeue bound runs

   =======================  ====  ==========  =============  ======
   Test                     Seed  Quanta      Longest waits  Result
   =======================  ====  ==========  =============  ======
   progress_clipped_credit  1     64, 64      0, 13          Passes
   progress_low_quantum     1     1, 1        85, 85         Passes
   progress_low_quantum     2     2, 2        49, 49         Passes
   progress_low_quantum     4     1, 2        85, 49         Passes
   progress_full_quantum    1     91, 36      15, 15         Passes
   progress_full_quantum    2     172, 146    15, 15         Passes
   =======================  ====  ==========  =============  ======

In both ``progress_full_quantum`` runs the bound checker fails at a
``DEQ_BOUND`` of 14 and passes at 15, so its count agrees with the model's.

3.2 Unit tests
--------------

The unit tests are listed below by name, with the number of seeds and sizes
each runs. Each runs its unit at a small size unless its options set the
product or layout size.

.. table:: Unit tests

   =============  ===================  =====  ==================================================  ============  ======
   Unit           Test                 Runs   Checks                                              Section       Status
   =============  ===================  =====  ==================================================  ============  ======
   admission      smoke                1      Single decisions on both lanes                      4.3, 5.3      Passes
   admission      policy_boundaries    1      Each policy one cell either side of its limit       5.4           Passes
   admission      alpha_codes          1      Dynamic threshold for alpha codes 0 to 7            5.4           Passes
   admission      lane_collision       1      Both lanes on one queue and one group               5.7, 11       Passes
   admission      lowered_threshold    1      Lowered limits with queues above them               5.4           Passes
   admission      invalid_descriptors  1      Length 0, length above 36, empty bitmap             5.2           Passes
   admission      buffer_full          1      BUFFER drops at the product size                    5.3           Passes
   admission      buffer_full_layout   1      BUFFER drops at the layout size                     5.3           Passes
   admission      desc_reserve         1      DESC drops against the reserve                      5.3           Passes
   admission      headroom             1      Shared, headroom and HEADROOM drop order            5.5           Passes
   admission      xon_release          1      XOFF and XON on every cause                         8.1           Passes
   admission      lane_yield           1      Lossy DESC drops at a lane with 8 slots held        4.2, 5.3      Passes
   admission      always_ready         1      Ready held high with free record room               4.2           Passes
   admission      commit_boundary      1      No packet mixes two configuration sets              9.3           Passes
   admission      reset_mid_traffic    1      Reset in the middle of decisions                    3.2           Passes
   admission      random_small_1       1      Random traffic of short packets                     5             Passes
   admission      random_small_2       1      The same with another seed                          5             Passes
   admission      random_large_1       1      Random traffic of long packets                      5             Passes
   admission      random_large_2       1      The same with another seed                          5             Passes
   admission      random_hot_1         1      Random traffic onto a few hot queues                5             Passes
   admission      random_hot_2         1      The same with another seed                          5             Passes
   admission      random_layout_1      1      Random traffic at the layout size                   5             Passes
   admission      random_layout_2      1      The same with another seed                          5             Passes
   egress         smoke                2      Single packets per port                             10            Passes
   egress         random_mixed         2      Random levels, quanta and credits                   10.2          Passes
   egress         full_rate            2      Both dequeue lanes busy                             10.3          Passes
   egress         full_rate_short      1      The same with one-cell packets                      10.3          Passes
   egress         dwrr_share           2      Deficit round robin shares                          10.2          Passes
   egress         dwrr_48_16           2      Two queues with quanta 48 and 16                    10.2          Passes
   egress         dwrr_36_12_12        2      Three queues with quanta 36, 12 and 12              10.2          Passes
   egress         strict_priority      2      Lower level served first                            10.2          Passes
   egress         credit_priority      2      Pick held until the port holds a credit             10.2          Passes
   egress         credit_overflow      1      Credit saturation and sticky flag                   10.1          Passes
   egress         multicast_bank       2      Bank rule for multicast cells                       10.3          Passes
   egress         reset_mid            2      Reset with packets in flight                        3.2           Passes
   egress         full_rate_multicast  2      Full rate with multicast copies                     10.3          Passes
   egress         few_ports            1      Only a few ports backlogged                         10.3          Passes
   free_cells     random               4      Random grants and releases, 64 to 32768 cells       4.4           Passes
   free_cells     full_speed           2      Two grants and two releases per cycle               4.4           Passes
   free_cells     long_packets         1      36-cell packets                                     4.4           Passes
   free_cells     same_bank_release    2      Releases into one bank                              4.4           Passes
   free_cells     sparse_records       2      Records arriving sparsely, grants without gaps      4.4           Passes
   free_cells     one_bank             2      Free pointers in one bank only                      4.4           Passes
   free_cells     two_banks            2      Free pointers in two banks                          4.4           Passes
   free_cells     last_cell            2      Both lanes waiting on the last pointer              4.4, 11       Passes
   free_cells     completion_stall     2      Completions held back                               4.2           Passes
   free_cells     reset_mid            2      Reset with pointers out                             3.2           Passes
   multicast      append_random        2      Random appends from both lanes                      6, 7          Passes
   multicast      append_multicast     3      Appends of multicast copies                         7             Passes
   multicast      append_unicast_rate  1      Two unicast appends per cycle                       4.2           Passes
   multicast      append_one_lane      1      Appends from one lane                               4.2           Passes
   multicast      append_fair          1      Both lanes served in turn                           4.2           Passes
   multicast      refcount_random      1      Reference counts under random departures            7             Passes
   multicast      refcount_pairs       2      Two copies of one cell in one cycle                 7, 11         Passes
   multicast      refcount_dense       1      Dense departures                                    7             Passes
   multicast      init_time            1      Initialization ends in time                         3.2           Passes
   multicast      reset_mid_traffic    3      Reset with copies in flight                         3.2           Passes
   queue_manager  short_subqueue       2      Sub-queues of one or two descriptors                6             Passes
   queue_manager  both_appends         2      Two appends per cycle                               6             Passes
   queue_manager  removals_one_pool    2      Removals from one descriptor pool                   6             Passes
   queue_manager  sequence_merge       2      Departure order merged over four sub-queues         6             Passes
   queue_manager  exhaust              3      Every usable descriptor in use                      6             Passes
   queue_manager  random               4      Random appends and removals                         6             Passes
   queue_manager  random_long          1      Long random run                                     6             Passes
   queue_manager  reset_full           3      Reset with every descriptor in use                  3.2           Passes
   queue_manager  link                 2      Descriptor links                                    6             Passes
   registers      reset_values         1      Reset value of every register                       9.1           Passes
   registers      access_types         1      RO, WO, RW and RW1C behaviour                       9.1           Passes
   registers      byte_strobes         1      Partial writes                                      9.1           Passes
   registers      commit               1      Fit check and copy to the active set                9.2           Passes
   registers      drop_single          1      One drop counted                                    9.1           Passes
   registers      drop_counters        1      Every drop counter                                  9.1           Passes
   registers      drop_clear           1      Clearing writes                                     9.1           Passes
   registers      drop_reset           1      Drop counters after reset                           3.2           Passes
   registers      watermarks           1      Watermarks and their restart                        9.1           Passes
   registers      sticky_errors        1      COMMIT_REFUSED, INVALID_SEEN, credit overflow       9.1           Passes
   registers      unmapped             1      PSLVERR on unmapped and unaligned offsets           9.1           Passes
   registers      core_reset           1      Accesses during core reset and initialization       3.2           Passes
   registers      core_reset_mid       1      Core reset during an APB transfer                   3.3           Passes
   registers      apb_reset_mid        1      APB reset during a transfer                         3.3           Passes
   registers      apb_reset_after_req  6      APB reset at the first edge after a transfer        3.1, 3.3      Passes
                                              starts, at equal clocks in four phases and at two
                                              slower APB clocks. A write that the core took is
                                              performed whole, no other register changes, and
                                              the first access after the reset is served
   registers      core_reset_answered  4      Core reset from the edge after the core answers a   3.2, 3.3      Passes
                                              read to three edges later, at equal and slower APB
                                              clocks. The read ends with PSLVERR and zero data,
                                              or returns the value written before
   ram            random               14     Random reads and writes against a reference array,  Architecture  Passes
                                              flop and macro branches, packed and unpacked        3.3
                                              widths
   ram            back_to_back         9      Writes to one word on consecutive cycles, reads of  Architecture  Passes
                                              the entry and its neighbour the cycle after         3.3
   ram            fill                 6      Every entry written, then read back                 Architecture  Passes
                                                                                                  3.3
   =============  ===================  =====  ==================================================  ============  ======

The APB clock of ``apb_reset_after_req`` has a half period of 1.25 ns (with
phase offsets of 0, 0.4, 1.25 and 2.1 ns), 1.4 ns and 1.8 ns against the core
clock's 1.25 ns, so the core's sample of the request can fall on the edge at
which the APB side leaves reset. A simulation without delays cannot show a
torn sample, so the bound APB slave checker fails the test whenever the
request payload changes without a new request.

The RAM wrapper's tests run each memory shape of both sizes (the cell links,
reference counts, free-pointer pairs, descriptor free lists, descriptors and
drop counters) with and without ``ICK_USE_MACROS``. Four top-level lines run
``smoke``, ``full_rate`` and ``multicast_sweep`` with the macros as well.
The testbench also fails any test in which a valid, ready, pause or APB
control output is unknown after reset, which the gate-level run of
``make pnr`` relies on.

4. Cover points
===============

The cover points are the events that the requirements name. Each is a hit
counter in the reference model, sampled from the ports and observation nets
through the model's own state. The two APB reset points are sampled on
``pclk``, and the two ``PAUSE_STATE`` points when a read completes. Every top-level test prints the table of hits at its end. The
cover points are listed below, with the section of the Interface
Specification that names each event.

.. table:: Cover points

   ===========================  ==================================================================  ========
   Cover point                  Event                                                               Section
   ===========================  ==================================================================  ========
   lanes_same_queue             Both lanes accept in one cycle and both packets are admitted at     4.2, 11
                                one queue
   lane0_partial_shared_queue   Lane 0 packet admitted at some ports only, while lane 1 in the      5.7, 11
                                same cycle uses one of its queues
   drop_invalid                 A packet dropped with cause INVALID                                 5.2
   drop_buffer                  A packet dropped with cause BUFFER                                  5.3
   drop_desc                    A packet dropped with cause DESC                                    5.3
   drop_ingress                 A packet dropped with cause INGRESS                                 5.3
   drop_headroom                A packet dropped with cause HEADROOM                                5.5
   drop_queue                   A packet dropped with cause QUEUE at a port                         5.4
   drop_shared                  A packet dropped with cause SHARED at a port                        5.4
   drop_lane                    A packet dropped with cause LANE                                    4.2, 5.3
   policy_sharing               A lossy packet decided at a queue with policy 0                     5.4
   policy_partition             The same with policy 1                                              5.4
   policy_max_length            The same with policy 2                                              5.4
   policy_min_alloc             The same with policy 3                                              5.4
   policy_dynamic               The same with policy 4                                              5.4
   policy_reserved              The same with a reserved policy, 5 to 7                             5.4
   alpha_0 to alpha_7           A dynamic-threshold decision with each alpha code                   5.4
   mcast_release_regrant        A multicast cell granted again in the first or second cycle after   7, 11
                                its release
   last_pointer_both_lanes      Both lanes have a cell due for a grant while one pointer is free    4.4, 11
   lowered_threshold_above      A commit lowers a maximum or the pool below the occupancy           5.4
   xon_with_dequeue             A lossless group crosses XON in a cycle with a dequeue              8.1, 11
   reset_all_queues_busy        Core reset while every queue holds cells                            3.2
   same_cell_both_lanes         Two copies of one cell dequeued in one cycle                        7, 11
   pause_on_group               Pause raised on ``TOTAL >= XOFF``                                   8.1
   pause_on_shared              Pause raised on the shared-pool margin                              8.1
   pause_on_desc                Pause raised on the descriptor margin                               8.1
   pause_off_group              Pause released after a raise on the group count                     8.1
   pause_off_shared             Pause released after a raise on the shared-pool margin              8.1
   pause_off_desc               Pause released after a raise on the descriptor margin               8.1
   lossy_lane_yield             A lossy packet dropped because its lane is busy                     4.2, 5.3
   commit_refused               A commit refused by its fit check                                   9.2
   core_reset_mid_traffic       Core reset alone with packets in flight                             3.2
   enq_first_ready_cycle        A descriptor accepted in the first ready cycle after a core reset   3.2
   apb_reset_mid_traffic        APB reset alone while the core carries traffic                      3.3
   apb_first_cycle_access       An APB transfer starting in the first cycle after an APB reset      3.3
   pause_state_set              A ``PAUSE_STATE`` read returns a set bit                            8.1, 9.1
   pause_state_moving           A ``PAUSE_STATE`` read whose word changes during the transfer       8.1, 9.1
   ===========================  ==================================================================  ========

The point ``last_pointer_both_lanes`` cannot be reached at the top level. The
buffer check of section 5.3 counts every admitted cell in ``BUF`` before its
grant, so a free pointer exists for every cell that waits. The meeting is
reached in the free-cell unit test ``last_cell``, and the top-level count is
printed but not required.

5. Cover closure
================

The test ``cover_closure`` is the last line of the top-level list, so the
runner starts it after every other top-level test. It waits until each of
those tests has a result newer than its log in the run's log folder, then
adds up the cover tables of their logs. It fails when a cover point of
section 4 has no hit across the list, or when the log of a test that is not
marked ``xfail`` holds no cover table. A known failure may stop before its
table, as Verilator does at the first error. Run on
its own, it reads the logs of the latest run. The log folder is the one the
test runner writes (``build/test/dv/tb`` unless ``OUT`` is set), so a
coverage run, which keeps its logs apart, is closed on the simulator's latest
logs.

6. Planted faults
=================

Each row of ``dv/mutants/mutants.tsv`` plants one fault, a single changed
line, in a copy of the RTL under the build folder and never in ``rtl/``
itself, then runs the tests named in the row. The lines are drawn with
``shuf`` from the committed random source, from every unit except the top
level, the RAM wrapper and the synchronizer, and half of them in control
logic (conditions, handshakes, state and selects). The fault of each line is
picked from a fixed list of operators, which swap a comparison, logic,
arithmetic or bitwise operator, drop a negation, flip a constant bit or a lane
index, or invert a condition. ``dv/mutants/draw --unit NAME`` restricts a draw
to the files of one unit. Later draws only add rows, and a row leaves the
table only when it no longer builds or its line is gone.

A row is caught when one of its tests fails, and a stop by the testbench's
cycle watchdog counts as a failure. A build error or a wall-clock time-out is
not a catch, and the tests of the selected rows must first pass on the
unchanged RTL. A row that no test can catch is proved equivalent to its
original module by ``dv/mutants/prove`` (EQY at 64 cells, 2 ports and 2
classes) or waived with a written reason, and at most two rows of the whole
table may be waived. ``make mutants`` runs the rows of every unit listed in
``dv/mutants/units_in_ci.txt``.

A row finds its line by the line number in the row and checks that the line
still reads as the old text, with tabs and the indentation ignored. A row
whose line has moved is reported as gone and fails the run, so the line
numbers must follow every edit of the RTL above a drawn line.

The outcomes by unit are listed below, as measured by ``make mutants``. Rows
m01 to m30 were drawn across every unit, and rows m31 to m46 from the queue
manager and the egress scheduler alone. Rows m31 to m46 were last run on their
own, through the same script with their ids.

.. table:: Planted faults by unit

   =============  ====  ======  ==========  ======
   Unit           Rows  Caught  Equivalent  Waived
   =============  ====  ======  ==========  ======
   admission      12    11      0           1
   egress         9     8       0           1
   free_cells     5     5       0           0
   lossless       2     2       0           0
   multicast      5     4       1           0
   queue_manager  8     6       2           0
   registers      5     4       1           0
   Total          46    40      4           2
   =============  ====  ======  ==========  ======

Rows m33 and m41 narrow a zero constant that the assignment or the compare
widens again, so the module is unchanged, and both are proved equivalent.

7. Formal proofs
================

The free-cell manager and the multicast release are proved at 8 and 16 cells,
and the whole block is checked at 8 cells and 2 queues, as the Ickworth-TM
Formal Proofs document describes in its sections 2 and 3. The whole-block
properties (cells conserved, pointers granted only while free, every admitted
cell leaving once per admitted port, and queue order) are written once in the
bound checker ``ick_core_checker.sv``. The proof uses it as its model, and
every top-level test runs it in the simulator at the layout or product size.

The whole-block proof holds the register unit at its reset configuration.
Exclusive and owed grants, cell conservation, the release stream and the
buffer bound are proved without a bound by composition, and the rule that
the two dequeue lanes carry different ports by PDR. Dequeue ownership, copy
counts and queue order are checked to 34 cycles, which takes in the first
dequeue in cycle 33, and the dequeue bound to 54, so these rest beyond their
depth on the simulation runs of the bound checker. The queue manager's own
order is proved without a bound at 8 descriptors per pool, and so are the
egress walk and the grant lanes' link writes and completions. The
multicast fan-out into queue appends is checked to 11 cycles. The bound
checkers of these three run in every top-level test and in the unit tests
of their units. The dequeue
bound of the interface specification (30 cycles, section 10.3) holds only
at two ports with one class each, and only while every quantum of the port
is at least MAX_PKT_CELLS. It counts the cycles in which the port's credit
counter is at least one. The proof and the top-level runs at that size set
it, and the other runs leave it off. The proof's ``deficit`` task runs at a
quantum of MAX_PKT_CELLS (3 cells) so that the bound applies there, and its
``refill`` task keeps queue order at a quantum of 1 cell.

8. Line and branch coverage
===========================

``make coverage`` builds every testbench of the test lists in Verilator and
runs the same tests on the same seeds and plusargs, one build per testbench
and parameter set. Known failures are left out. Only the files of ``rtl/``
are instrumented for line and branch coverage, and only they are reported.
The testbenches, bound checkers, reference model and macro model are built
with coverage off (``syn/coverage_exclusions.vlt``), because their lines are
not reported, and their assertions and checks run as in ``make test``. No
line or branch of ``rtl/`` is excluded. The goal is 90% of the lines and 90%
of the branches of ``rtl/``, merged over every run.

The builds are told apart by their ``-G`` parameters only. A line that sets
``+define+ICK_USE_MACROS`` therefore runs on the build without macros, and
the macro branch of the RAM wrapper is covered by no run of this target.

