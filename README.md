# Ickworth-TM

This repository holds two blocks of a modular switch, each with its own top
level, registers, tests and proofs. They share only the RAM, synchronizer and
APB slave wrappers. Both are written in Verilog-2005 for 400 MHz on ASAP7,
with SystemVerilog testbenches.

| Block | Top level | State |
| --- | --- | --- |
| Traffic manager | `ick_tm` | Release 1.0 |
| Cell-fabric interface | `ick_fab` | In design: every unit built and joined at the top level, targets measured, laid out at a reduced size |

## Traffic manager

Ickworth-TM is a shared-buffer traffic manager for 16 egress ports with 8
classes each (128 queues). It owns the pointers of 32,768 cells of 256 bytes
in an external cell data memory and, every core cycle, decides two packets,
grants two cell pointers, dequeues two cells and releases two cells.

```
             +--------------+ records +--------------+ completions +-----------+
 enqueue x2->|  admission   |-------->|  free cells  |------------>| multicast |
 decision<---|  5 cycles    |         | grant engines|---> grants  | refcounts |
             +------+-------+         +------+-------+             +-----+-----+
                    | ingress checks         | cell links              | appends
             +------+-------+         +------v-------------------------v-----+
 pause <-----|   lossless   |         |            queue manager             |
             +------^-------+         | 2 descriptor pools, 4 sub-queues per |
                    |                 | queue, head caches, link memory      |
                    | releases        +------------------+-------------------+
                    |                                    | heads, links
             +------+-------+        dequeues     +------v-------+
             |  multicast   |<--------------------|    egress    |<-- credits
             +--------------+                     | SP over DWRR |--> dequeue x2
                                                  +--------------+
 APB4 <----> registers (shadow and active configuration, counters) ---> all units
```

### Features

- Two enqueue lanes with a decision exactly five cycles after each handshake.
  Lane 1 sees the effect of lane 0 of the same cycle on every counter.
- Admission policies chosen per queue at run time: complete sharing, complete
  partitioning, maximum queue length, minimum allocation and dynamic threshold
  (alpha = 2^-2 to 2^5 as a shift, exact compares), following *Dynamic Buffer
  Management Policy for Shared Memory Packet Switches by Employing Per-Queue
  Thresholds*, sections 4.3, 4.4.1 and 4.4.2.1.
- Physical buffer, shared pool, ingress group and descriptor checks, with a
  drop cause per destination and 32-bit drop counters per queue and cause.
- Egress multicast from the port bitmap, one stored copy with a reference
  count, released on its last departure.
- Eight priorities that can each be lossless, with XOFF/XON hysteresis on the
  group count, the shared-pool margin and the descriptor margin, and a
  headroom pool sized from the pause-response delay.
- Strict priority over deficit round robin per port, paced by MAC credits,
  with two dequeue lanes.
- APB4 register port on its own clock, with shadowed configuration applied by
  a checked commit at a packet boundary, watermarks and sticky errors. The C
  register header is `sw/ick_tm_regs.h`.

### Release

Release 1.0 of the traffic manager is the tree of commit `0ad6ed9`
(`git log 0ad6ed9` in any clone). It holds the whole block of the requirements: unicast and
multicast traffic, dynamic-threshold and static admission per queue,
lossless priorities with pause and headroom, strict priority over DWRR on
MAC credits, live reconfiguration through the APB4 port, drop counters and
watermarks. Every make target was run on it. The layout of the 4,096-cell
build routes every net with no router violation and meets setup and hold at
the WC and BC corners, its routed netlist is equivalent to the RTL, and the
synthesized netlist passes the first top-level test from X.

Two faults of the release are repaired in later commits, which change the
traffic manager's RTL in these two places only. A queue with a quantum of 0
stopped its port, and is now refilled as if its quantum were 1. An APB reset
just after a transfer started could hand the core a torn request, and the
APB slave's request payload now changes only when a transfer starts. The
constraints now time the APB clock at 400 MHz. No data corruption, loss or
hang is known at any size the specification allows.

## Cell-fabric interface

The cell-fabric interface `ick_fab` connects one node of a modular switch to
a cell fabric of 4 parallel planes. It numbers the cells of each of its flows
to 32 nodes and sprays them over the links, restores each source's order in
a reorder window of 256 cells, and grants credits to the sources from its own
egress rate and window space. The upstream scheduler sends a cell only with a
credit, so the windows never overflow.

```
 transmit x2 --->+-----------------+ cells  +--------------+ words x4
 credits    <----| transmit flows  |------->| link transmit|---------> fabric
 dest up    <----| policing, seq,  | STATUS |  queue, link |
 backlog    ---->| flow states     |------->|  registers   |<--+ CREDIT
                 +--------^--------+        +--------------+   |
                          | CREDIT                             |
                 +--------+--------+  STATUS +--------------+  |
 fabric -------->|  link receive   |-------->|    credit    |--+
 words x4        | FIFOs, checks,  |         |  scheduler   |
                 | merge           |         | DRR, bucket  |
                 +--------+--------+         +---^------+---+
                          | DATA x2       frees,   |      | flows up,
                 +--------v--------+      drops    |      | flushes
 receive x2 <----|     reorder     |---------------+      |
                 | windows, slot   |<---------------------+
                 | RAM, loss timer |
                 +-----------------+
 APB4 <----> registers (configuration, counters, flow and link status) ---> all units
```

### Features

- Two transmit lanes, policed against per-destination credit limits and
  numbered per flow, with one credit pulse per destination per cycle and a
  destination-up level for the upstream scheduler.
- Four links with an output register each, control messages placed first
  and data spread by a rotating pointer, words discarded and counted when a
  link goes down.
- Link receive with a FIFO per link, check-error and header checks, and two
  data cells and two control messages per cycle.
- A reorder window of 256 cells per source, a slot RAM of 8,192 x 33 in four
  banks with a write stash and forwarding, duplicate, stale and out-of-window
  drops, and a loss timer per source that skips a missing head no earlier
  than the timeout and within twice the timeout plus 8 cycles.
- A credit scheduler with deficit round robin over weights per source, a
  rate bucket of up to 2.0 cells per cycle, and a window invariant held in
  every cycle.
- A flow start and restart protocol (INIT, ACK, RESYNC, quiet times) that
  continues the numbering across a restart. Its message model and the reorder
  unit's pipeline model are written in Murphi (`make model`).
- APB4 register port on its own clock, with live configuration, 340 counters
  of 32 bits and sticky errors. The C register header is `sw/ick_fab_regs.h`.

## Documents

| Document | Content |
| --- | --- |
| `doc/interface.rst` | Traffic manager specification: ports, timing, admission rules, ordering, registers, resets |
| `doc/architecture.rst` | Traffic manager microarchitecture of the seven units |
| `doc/test_plan.rst` | Traffic manager tests, what each covers, and the cover points |
| `doc/fab_interface.rst` | Fabric interface specification: ports, link words, flows, paths, credit scheduler, reorder pipeline, registers, targets, protocol model |
| `doc/fab_architecture.rst` | Fabric interface microarchitecture of the six units and their buses |
| `doc/fab_test_plan.rst` | Fabric interface tests, figures, coverage and planted faults |
| `doc/design_review.rst` | Review findings of both blocks, their fixes and covering tests |
| `formal/README.rst` | Formal proofs of the traffic manager |
| `tools/README.rst` | Tool versions, which tool runs each step, and the run time of the checks |

## Building and testing

The test command is `make lint test elab formal coverage mutants`, which CI
runs through `.ci/run`. The targets are listed below. Tool commands and
options are kept in `tools/`, whose README gives the tool of each step.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped build of both blocks, at product and layout sizes, with and without macros |
| `make test` | Every unit and top-level test of both blocks on fixed seeds in the simulator (`DV_DIRS` picks the folders of one block) |
| `make elab` | Elaboration check for latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs of both blocks, every task as its own job |
| `make formal-long` | SymbiYosys proofs too long for every landing (about 40 minutes for the traffic manager, 5 for the fabric interface), for a release |
| `make model` | Murphi models of the fabric interface's protocol and reorder pipeline, outside CI (needs the Debian package `rumur`) |
| `make coverage` | The same tests under Verilator with line and branch coverage, each block on its own files |
| `make mutants` | Planted faults of both blocks' tables applied to copies and run against their tests |
| `make synth` | Synthesis of both blocks at product size and at layout size (the traffic manager at 4,096 cells, the fabric interface at 8 nodes, 4 links and a window of 128 cells) |
| `make pnr` | Layout of each block at its layout size (the traffic manager's 4,096-cell build with all 128 queues, the fabric interface at 8 nodes, 4 links and a window of 128 cells, past 40,000 cells at product size), its routing and slack at both corners checked, then equivalence and a gate-level test. `BLOCK=tm` or `BLOCK=fab` runs one block |

## Measured results

### Traffic manager

The figures below were measured on this tree. Each names the make target
that measured it. `make synth` and `make pnr` ran on the RTL, constraints
and layout settings of this tree. Tests run at the layout size (4,096 cells,
all 128 queues) unless a test sets the product size.

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Lane occupancy, random queues with back-to-back same-queue traffic, all 16 ports backlogged | 100% on both enqueue and both dequeue lanes | 100.00% on all four lanes over 3,000 cycles | `make test` (`full_rate`) |
| Decision latency | exactly 5 cycles | 5 cycles for every request of every top-level test | `make test` (bound checker) |
| Dynamic-threshold occupancy, M = 640, alpha 1/2, 1, 2 and S = 1, 3, 5 | within 2 cells of alpha*M/(1+alpha*S) | 27 queues within 0.56 cells | `make test` (`dt_occupancy`) |
| Lossless drops with headroom for a 1,000-cycle pause response | zero | zero with a headroom limit of 130 cells, for senders of minimum frames and of longest packets at the 25GbE wire rate, with credits held (at most 128 headroom cells per group) and beside a lossy flood of the shared pool and a lossy multicast flood. Zero with the same limit beside lossy 12-copy packets at both enqueue lanes, which are dropped at the busy lanes (at most 128 headroom cells per group). With a limit of 111 cells the minimum-frame sender loses 2 packets | `make test` (`lossless_zero_drop`, `lossless_headroom_short`, `lossless_lane_wait`) |
| 32 queues in 640 cells at load 0.8, alpha 2^-2 to 2^5 | per-queue admits and drops equal to the model | equal, packet by packet and in the drop counters | `make test` (`study_sweep`) |
| DWRR share, quanta 48:16 | the model's share | 1,511 and 513 cells, as the model (seed 1) | `make test` (`scheduler_dwrr`) |
| Queues at a quantum of 0, alone, under a level 1 queue and sharing a level | every cell leaves, in the model's order | every cell of 7 ports in the model's order (seed 1, product size) | `make test` (`sched_zero_quantum`) |
| Dequeue bound at 2 ports and 1 class, quanta of at least `MAX_PKT_CELLS` (the specification's section 10.3) | a cell within 30 cycles, counting the cycles with a credit | longest wait 15 cycles, with 36-cell packets at 0.2 per lane-cycle; none counted after a credit clipped at a `CREDIT_LIMIT` of 0 | `make test` (`progress_full_quantum`, `progress_clipped_credit`) |
| Dynamic thresholds beside DWRR, three overloaded queues of one port, quanta 48:24:12, alpha 1, 1 and 2, M = 640 | mean occupancy within 2 cells of alpha*M/(1+sum of alphas), the model's share, admits and drops equal to the model | 127.45, 128.16 and 257.34 cells against 128, 128 and 256, and 864, 432 and 204 cells sent, as the model (seed 1), admits and drops equal packet by packet and in the drop counters | `make test` (`dt_dwrr`) |
| 16-copy multicast acceptance | one packet per 8 cycles | 750 packets in 6,000 cycles, no drop | `make test` (`multicast_accept_rate`) |
| Lossy traffic with a priority lossless | no busy-lane drop (cause LANE) while the lanes carry the load (the specification's section 4.2) | no drop of any cause and 100.00% on all four lanes over 3,000 cycles of one-cell packets, at both sizes; beside lossy overload, every lossless descriptor accepted without waiting and no lossless drop | `make test` (`yield_full_rate`, `yield_over_long`, `yield_over_mcast`) |
| Small buffers with random traffic, reconfiguration, pause and a core reset | every decision and dequeue as the model | equal to the model, every drain back to NUM_CELLS free cells, at 64, 256, 512 and 1,024 cells with 512 descriptors per pool, and at the product size | `make test` (`small_stress`, `small_stress_reset`, `small_unicast_flood`, `small_full_queue`) |
| Other port and class counts: 2x1, 4x2, 2x8, 8x4 and 16x4 | every decision and dequeue as the model | equal to the model, with random traffic, reconfiguration, a core reset and drains, queue and group numbers checked through the registers, and deficits run below zero | `make test` (`small_stress`, `small_stress_reset`, `small_numbering`, `small_deficit`) |
| Two requests in one cycle with exactly one unreserved cell | lane 0 admitted and granted the cell, lane 1 dropped with cause BUFFER at every port | as expected in 4 rounds at 4,096 and at 256 cells, free count and occupancy exact | `make test` (`corner_one_cell_two_lanes`) |
| Lint of the product and layout builds, with and without macros | no warning | none from Verilator `-Wall` or slang on any of the four builds | `make lint` |
| Elaboration check | no latch, combinational loop, undriven or multiply driven net | none at product size, with and without macros | `make elab` |
| Test suite of the traffic manager | every test passes | 259 passed, 0 failed, 4 known failures | `make test` |
| Line and branch coverage of the traffic manager's `rtl/` files | 90% each | 99.7% of lines (1,593 of 1,597) and 99.7% of branches (1,394 of 1,398) over 259 tests; every cover point of the test plan hit | `make coverage` |
| Planted faults of the traffic manager | every one caught, at most two waived | 46 faults: 40 caught by their tests, 4 proved equivalent, 2 waived with a reason (the 16 faults of the queue manager and egress run on their own: 14 caught, 2 proved equivalent) | `make mutants` |
| Proofs | no cell lost or duplicated | free-cell conservation proved at 8 and 16 cells (k-induction), link banks proved (PDR), progress bounded at 32 cycles, multicast release proved at 8 cells (PDR). Queue manager at 8 descriptors per pool and 2 queues: link reads proved (PDR), order and fields bounded at 18 cycles in `make formal` and proved by k-induction in `make formal-long` (2,258 s), readiness within 4 cycles proved (197 s). Whole block at 8 cells and 2 queues, registers held at their reset configuration: exclusive and owed grants, cell conservation, the release stream and the buffer bound proved by composition (k-induction and PDR, one reset), dequeue lanes on different ports proved (PDR); dequeue ownership, copy counts and queue order bounded at 34 cycles, the dequeue bound of 30 cycles, counted over the cycles with a credit at quanta of at least `MAX_PKT_CELLS`, at 54, and fixed traffic at 80 at a quantum of `MAX_PKT_CELLS` (queue order and the bound) and at a quantum of one cell (queue order). Egress at 2 ports and 8 cells: every dequeued cell follows the walk of its port's removed descriptor, proved by k-induction (80 to 240 s). Grant lanes at 16 cells: link writes and completion first cells proved (PDR, 133 s). Multicast fan-out of completions into appends bounded at 11 cycles | `make formal`, `make formal-long` |
| Synthesis, product size, 400 MHz, ASAP7 RVT slow corner | timing met | 687,768 cells, 129,199 flops, 436,719 um2 with 1,480 register-file macros (339,400 um2), +5 ps by the layout estimate | `make synth` |
| Synthesis, layout size | timing met | 554,909 cells, 109,829 flops, 123,274 um2 with 192 macros (44,030 um2), +9 ps by the layout estimate | `make synth` |
| Layout, 4,096 cells, all 128 queues | every net routed, no router DRC violation, no negative setup or hold slack at the WC and BC corners | met: every net routed, no router violation, setup +1.77 ps (WC) and +1,127.37 ps (BC), hold +91.32 ps (WC) and +14.99 ps (BC), no negative total slack; 903,556 cells, 192 macros, core 413,733 um2 | `make pnr` |
| Equivalence of the routed layout-size netlist with the RTL | equivalent | equivalent, no difference found with the 192 macros compared at their pins (400 s), against the RTL from which the netlist was synthesized | `make pnr` (equivalence step) |
| Gate-level test of the synthesized layout-size netlist, from X | the first top-level test passes, every control output known after reset | `smoke` passes over 1,942 cycles, with every control output known after reset | `make pnr` (gate-level step) |

### Cell-fabric interface

The figures below were measured on this tree at the product size (32 nodes,
4 links, a window of 256 cells), seed 1, with a fabric delay of 20 to 80
cycles per word. Each names the make target and test that measured it.

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Transmit lanes, random destinations, upstream holding credits, four links taking a word per cycle | both lanes accept on 100% of cycles | 100.00% of lane-cycles | `make test` (`fab_tx_full_rate`) |
| Receive lanes, 8 sources at full credit rate that spread their data cells over the links by a rotating pointer (the specification's section 7.4), consumer ready | both lanes deliver on at least 99% of cycles | 99.78% of lane-cycles and 2.00 cells granted per cycle, measured with sources whose link pointers move by one link every cycle, in step at all eight sources, rather than past each placed cell | `make test` (`fab_rx_rate`) |
| Latency | transmit handshake to link at most 4 cycles, in-order cell link to lane at most 8, CREDIT to first pulse at most 6 | 3, 8 and 5 cycles | `make test` (`fab_latency`) |
| Credit shares, weights 1:2:4:8, egress rate 1.5 cells per cycle, 20,000 cycles | each within 2% of its weight share | 6.664%, 13.337%, 26.688% and 53.312% at 1.5007 cells per cycle | `make test` (`fab_credit_shares`) |
| Egress rate 1.0 and 1.5 cells per cycle | within 1% | 0.9988 and 1.4993 cells per cycle | `make test` (`fab_rate_accuracy`) |
| One flow alone | at least 0.95 cells per cycle | 0.9995 cells per cycle | `make test` (`fab_single_flow`) |
| Order and loss | in order per flow, delivered once, a missing cell only when the fabric lost it, counted LOST once | as expected in every run, by the scoreboard and the reference model, with one block and with four | `make test` (every top-level test) |
| Window | no OUT_OF_WINDOW drop without injected protocol faults | none in any run | `make test` (every top-level test) |
| Skip of a lost cell, timeout 200 cycles | no earlier than the timeout, within twice the timeout plus 8 | 217 to 241 cycles after the gap became known, to the next release | `make test` (`fab_loss_recovery`) |
| Lost CREDIT or STATUS, refresh period 600 cycles | healed within one refresh period | delivery resumed after 213, 228, 308 and 792 cycles (see the known issues) | `make test` (`fab_control_loss`) |
| Peer reset | flow back up within two quiet times plus two refresh periods (1,400 cycles in the test) | 1,004 and 1,037 cycles | `make test` (`fab_peer_reset`) |
| Node stop with words held in link transmit, links stalled, then a renumbering and a new enable | nothing the block held is placed once the node stops being active, no word carries the new number before it is placed, flows restart | as expected in every run, `LINK_DISCARDED` 0, every held cell dropped and every counter as the model or within the range the verification plan gives, with one block and with four | `make test` (`fab_disable_held`, `fab_disable_renumber`, `fab_disable_in_traffic`, `fab_system_disable`) |
| STATUS messages without INIT | only on a backlog crossing zero, a move of `STATUS_STEP` or the refresh | none other in any top-level run (35,734 STATUS messages over 52 runs) | `make test` (`fab_status_step` and every top-level test) |
| Counters | every counter equal to the model, or within the range the test plan gives where the specification leaves an order free | as expected at the end of every top-level test that reads counters | `make test` (every top-level test) |
| Other sizes | every check as at the product size | `fab_smoke` and `fab_random` pass at 8 nodes, 2 links and a window of 1,024 cells | `make test` (`fab_smoke` seed 4, `fab_random` seed 6) |
| Lint of the product and layout builds, with and without macros | no warning | none from Verilator `-Wall` or slang on any of the four builds | `make lint` |
| Elaboration check | no latch, combinational loop, undriven or multiply driven net | none at product size, with and without macros | `make elab` |
| Test suite of the fabric interface | every test passes | 238 passed (64 top-level, 174 unit), 0 failed, no known failure | `make test` |
| Line and branch coverage of `rtl/fab/` and the shared wrappers | 90% each | 99.9% of lines (1,335 of 1,337) and 99.6% of branches (1,069 of 1,073) over 64 top-level tests | `make coverage` |
| Planted faults of the fabric interface, deliberate test bugs in copies | every one caught, at most two waived | 30 faults over the six units: 24 caught by their unit tests, 5 proved equivalent, 1 waived with a reason | `make mutants` |
| Proofs, reorder unit at 2 sources and a window of 4 | each stored cell delivered once and in order, window invariant held | window count proved (PDR); order, delivery once, held cells within the window and no OUT_OF_WINDOW within credits proved by k-induction for runs without a skip (102 s) and, with skips at any loss timeout, in `make formal-long` (300 s); the same with flushes checked to 12 cycles; deliveries on both lanes, a DUPLICATE drop, a skip and a flush covered | `make formal`, `make formal-long` |
| Protocol model, 2 nodes, 2 places per fabric direction, window 2 | order, delivery once, window invariant, credit bound, no deadlock, delivery again once faults stop | no violation: 1,186,260 states with liveness (84 s), 617,727 and 2,618,441 states for safety with one and two faults; the fault copies of F1, F3 and M1 fail with their expected properties | `make model` |
| Reorder pipeline model, 2 sources, window 4, at most 4 arrivals and 1 stalled cycle | order, delivery once, payload, window bound, no stash overflow | no error in 875,035 states (99 s) | `make model` |
| Synthesis, product size, 400 MHz, ASAP7 RVT slow corner | timing met | 235,861 cells, 38,662 flops, 61,200 um2 with 128 register-file macros (29,354 um2), +49 ps by the layout estimate, -326 ps with an ideal clock (see the known issues) | `make synth` |
| Synthesis, layout size (8 nodes, 4 links, window 128) | timing met | 66,755 cells, 12,872 flops, 12,913 um2 with 16 macros (3,669 um2), +2 ps by the layout estimate | `make synth` |
| Layout, layout size | every net routed, no router DRC violation, no negative setup or hold slack at the WC and BC corners | met: every net routed, no router violation, setup +398.84 ps (WC) and +1,260.29 ps (BC), hold +78.42 ps (WC) and +14.63 ps (BC), no negative total slack; 108,750 cells, 16 macros, core 43,245 um2 | `make pnr` |
| Equivalence of the routed layout-size netlist with the RTL | equivalent | equivalent, no difference found with the 16 macros compared at their pins | `make pnr` (equivalence step) |
| Gate-level test of the synthesized layout-size netlist, from X | one top-level test passes, every control output known after reset | `fab_smoke` passes at the layout size, with every control output known after reset | `make pnr` (gate-level step) |

## Known issues

Each line below is a known failure, a missed target or a limit, with its
reason.

### Traffic manager

- `grant_continuity` fails and stays in the suite as a known failure. It checks
  that a lane never leaves a gap between grants, and with 30% multicast
  traffic the lanes leave gaps while the queue appends (two per cycle) are
  behind. The specification's section 4.4 allows these gaps. The unicast
  version of the test, which the specification forbids any gap in, passes.
- `corner_last_pointer` fails and stays in the suite as a known failure. Two
  allocations while one cell is free cannot arise in that form at the top
  level, because admission reserves every admitted cell, so the test never
  counts both lanes with a cell due and one free pointer. The form the block
  can show, two requests in one cycle with exactly one unreserved cell,
  passes as `corner_one_cell_two_lanes`, and the free-cell manager's own
  testbench covers the allocation case.
- Two runs at 288 descriptors per pool (`small_stress` seed 4,
  `small_unicast_flood` seed 2) stay as known failures. The size breaks the
  specification's section 2, and the build now stops at elaboration. Built
  without that check, the free-descriptor list wraps its pointers at 512
  past its 288 positions and admitted copies are lost, which no
  power-of-two pool size can reach.
- While any priority is lossless, a lossy packet that finds 8 of its lane's
  16 record slots held is dropped with cause LANE, and the threshold of 8
  slots is fixed. Lossless packets that need more than the rates of the
  lanes can still hold a lane, as can lossy packets admitted before a commit
  that makes a priority lossless, and such a wait adds to the pause response
  of the headroom sizing (the specification's sections 4.2 and 8.2). No test
  holds a lane with lossless traffic alone.
- Timing margins are thin. The layout estimate of synthesis meets 2.5 ns
  with +5 ps (product) and +9 ps (layout size), but a timing with ideal
  clocks and unbuffered wires misses by up to 265 ps (product) and 246 ps
  (layout size) on the paths from the lossless unit's group select to the
  headroom and descriptor counters, which rely on buffering in layout. The
  read address of a RAM still reaches every macro of the RAM (up to 256 at
  product size), because a register there would add a cycle of read latency,
  and is left to the buffers of layout too (`make synth`). The routed layout
  meets setup with +1.77 ps at the WC corner (`make pnr`).
- Setup and hold are met only with a repair on the extracted wires after
  detailed routing. The first hold repair reached its limit of added cells
  (140,271) with hold still short of its margin, and the routed wires left
  -4.37 ps of hold at the BC corner. The hold cells then added on the
  extracted wires took the last setup slack of input paths that already
  carry long hold chains (`s_credit` to the credit-overflow flags), to
  -85.15 ps at the WC corner, and a setup repair on the extracted wires
  brought it to +1.77 ps (`make pnr`). A layout without that setup repair
  missed setup by 85.15 ps.
- When free pointers lie in one bank only, a lane can wait for the other
  lane's packet before it gets a pointer (13 cycles seen in a proof trace).
  The progress property is proved only to a depth of 32 cycles.
- One port alone sends a multi-cell packet at about one cell per 3 cycles and
  picks at most every 6 cycles, because of the link read and the settling
  time of the pick rule. Full rate needs several backlogged ports, as the
  full-rate target has.
- A multicast cell is never freed and granted again in one cycle, because a
  released pointer passes one register of its free-pointer bank first. The
  earliest reuse is `d + 4` for a last copy dequeued in `d`, as the
  specification's section 11 states, and `corner_free_realloc` checks that it
  occurs.
- The whole-block proof (`ick_core`, 8 cells and 2 queues) rests on two
  dequeue-side properties that are bounded only: every dequeued cell is
  owned by its port, and it carries its admitted copy count. They are
  checked to 34 cycles, whole-block queue order to 34 and the dequeue bound
  of 30 cycles to 54, and PDR ran out of 10 minutes on each. The grant,
  conservation and release proofs take them as assumptions, so "no cell lost
  or duplicated" holds without a bound only for runs in which they hold
  (Ickworth-TM Formal Proofs, sections 3.7 to 3.11). Split by units, the
  egress walk (k-induction at depth 3), the grant lanes' links and
  completions (PDR), and the queue manager's order and link reads hold
  without a bound. The multicast fan-out of a completion into its appends
  is checked to 11 cycles only, because PDR reached frame 11 in 25 minutes
  without a result. The queue manager's input rules are checked in
  simulation only, and no task composes the unit results into the two
  whole-block properties, so they stay bounded. In simulation the same
  checks run in every top-level test.
- The APB clock must be no faster than the core clock, because the crossing
  relies on that to return to idle after an APB reset.
- The dequeue bound of 30 cycles applies only while every quantum of the
  port is at least `MAX_PKT_CELLS`. Below that, a deficit takes several
  refills to recover and no bound is given. With 36-cell packets a wait
  reached 85 cycles at a quantum of 1 and 49 at a quantum of 2
  (`progress_low_quantum`).
- The checker of the dequeue bound counts the cycles in which the egress's
  own credit counter is not zero, so a fault that held that counter at zero
  would also switch the bound off. Such a port sends nothing, which the drain
  of every test and the model's credit count then find.
- In one probe run of `small_stress_reset` at the product size, with its
  random stream changed, the model's strict-priority check failed: a level 0
  queue with three whole packets waited 84 cycles while its port sent queues
  of lower levels, against an allowance of 64 cycles. The committed runs
  pass, and whether the queue's head was late under heavy multicast or the
  allowance is too tight was not determined.
- The registers checker, whose assertions hold the core's answer until the
  APB side has taken it, is bound in the register unit testbench only, not
  in the top-level tests.
- Two planted faults are waived because no test can see them: a reset value
  overwritten before its first read, and a zero padding that the assignment
  cuts back to the same width. Four more are proved equivalent.

### Cell-fabric interface

- The block is laid out only at its layout size (8 nodes, 4 links, a window
  of 128 cells), where every net routes and setup and hold are met at both
  corners (`make pnr`). The product size, 234,254 cells, is synthesized and
  timed only (`make synth`).
- `make synth` meets 400 MHz at product size by the layout estimate with
  +49 ps, but a timing with ideal clocks and unbuffered wires misses by
  326 ps in the reorder unit's release choice, where the two picks reach the
  state of all 32 sources, by 177 ps in the credit scheduler's eligibility,
  and by 21 ps and 11 ps in the link transmit queue and the transmit flows. These rely on the buffers of
  layout, as in the traffic manager. Two changes to the release choice did
  not close it, and closing it with an ideal clock needs the release split
  over two cycles, which changes the reorder pipeline of the specification
  and its model. Alone, the transmit flows, credit scheduler and reorder unit
  meet by the layout estimate with +34, +4 and +13 ps only (`make
  synth-unit` with the fabric file list).
- The message model places at most one fault (a reset or a peer disable) in
  a run that checks the liveness property, so that each run completes within
  five minutes. Two faults in one run are checked for safety only (the
  specification's section 14.7).
- The reorder pipeline model completes only with its run bounds of four
  arrivals and one stalled cycle (875,035 states, no error, in 99 s). Its
  drain property is switched off, because Rumur's liveness pass alone runs
  far past five minutes, and at its sizes the stash forward is never taken
  (the specification's section 10.8).
- The reorder proof runs at 2 sources and a window of 4. Order and delivery
  once are proved without a bound in `make formal` for runs without a skip,
  and with skips only in `make formal-long`. Flushes are checked to a depth
  of 12 cycles only, no sent count is given, and the end-of-packet mark is
  not checked. The harness's senders get a credit back at the lane
  handshake, later than the unit frees a cell, so an arrival that uses a
  credit in between is not covered by the proof.
- The specification does not fix the core cycle in which an APB write is
  served. The top-level tests therefore offer no link word in the span in
  which a write that enables the block, disables it or disables a peer can
  take effect, and a word arriving at that edge is not tested at the top
  level.
- When the node stops being active with its links free, no word is
  withdrawn, so the top-level tests cannot date the stop to a cycle. About
  six cells per stop are then checked only to be counted in `TX_SENT` or in
  `TX_FLOW_DOWN`, one each. With words withdrawn both counts are exact.
- After a disable and a new enable the time until the flows are up again is
  printed (1,021 to 1,292 cycles) but not checked against the bound of
  section 6.4, because the restarted flows then send a whole window at once
  and the fabric model drops late words. A link that goes down in the cycle
  in which the node stops being active is tested in the link transmit unit
  testbench only.
- That a due STATUS leaves within `NUM_NODES` + 4 cycles, beyond the cycles
  its output is held, is checked in the transmit flows' unit testbench only.
  The specification gives no latency from a count to its STATUS, so the
  bound has a margin of 4 cycles over the round robin, and a trigger lost in
  the cycle of a pick and raised again within the margin would pass. The
  top-level tests check only that every STATUS without INIT is due.
- The consumer must raise the receive lane 1 ready only with lane 0 ready
  while lane 0 is valid (the specification's section 4.7), because two cells
  of one source are presented as a pair.
- The top-level tests run at the product size, at `WINDOW` 16, and at 8
  nodes, 2 links and a window of 1,024 cells (two runs). Other values of
  `NUM_NODES` and `NUM_LINKS` run in the unit testbenches only. At 2 links
  the placement latency of 4 cycles is not checked, because every link can
  be busy.
- `RX_LOST` is compared once traffic stops. A copy of a stored cell that
  arrives more than a cycle after it leaves a range of one on `RX_STALE` and
  `RX_DUPLICATE`, and an arrival that may be stale followed by a restart
  widens `RX_STALE` and `RX_RESTART` by one (Ickworth Cell-Fabric Interface
  Verification Plan, section 3.3). Every other counter is compared exactly.
- The recovery target for a lost CREDIT or STATUS (healed within one refresh
  period) is checked as the refresh period plus the round trips of the credit
  loop. With a refresh period of 600 cycles, a lost STATUS of the block was
  healed and the waiting cells delivered after 792 cycles (`fab_control_loss`).
- One planted fault of the fabric interface (f22) is waived because no test
  can see it: it sets a head bit of the reorder unit that is read only after
  a cycle in which one source both released two cells and was skipped, and a
  skip needs the head cell absent while a release needs it present. The
  reorder proof shows that the two never meet at 2 sources and a window of
  4 only. Five more are proved equivalent.
