# Ickworth-TM

Ickworth-TM is a shared-buffer traffic manager for 16 egress ports with 8
classes each (128 queues). It owns the pointers of 32,768 cells of 256 bytes
in an external cell data memory and, every core cycle, decides two packets,
grants two cell pointers, dequeues two cells and releases two cells. It is
written in Verilog-2005 for 400 MHz on ASAP7, with a SystemVerilog testbench.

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

## Features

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

## Documents

| Document | Content |
| --- | --- |
| `doc/interface.rst` | Specification: ports, timing, admission rules, ordering, registers, resets |
| `doc/architecture.rst` | Microarchitecture of the seven units |
| `doc/design_review.rst` | Review findings, their fixes and covering tests |
| `doc/test_plan.rst` | Tests, what each covers, and the cover points |
| `formal/README.rst` | Formal proofs |
| `tools/README.rst` | Tool versions and which tool runs each step |

## Building and testing

The test command is `make lint test elab formal coverage mutants`, which CI
runs through `.ci/run`. The targets are listed below. Tool commands and
options are kept in `tools/`, whose README gives the tool of each step.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the product and layout builds, with and without macros |
| `make test` | Every unit and top-level test on fixed seeds in the simulator |
| `make elab` | Elaboration check for latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs |
| `make coverage` | The same tests under Verilator with line and branch coverage |
| `make mutants` | Planted faults applied to copies and run against their tests |
| `make synth` | Synthesis at product size (32,768 cells) and layout size (4,096 cells) |
| `make pnr` | Layout of the 4,096-cell build with all 128 queues, its routing and slack at both corners checked, then equivalence and a gate-level test |

## Measured results

The figures below were measured on this tree. Each names the make target
that measured it. Tests run at the layout size (4,096 cells, all 128 queues)
unless a test sets the product size.

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Lane occupancy, random queues with back-to-back same-queue traffic, all 16 ports backlogged | 100% on both enqueue and both dequeue lanes | 100.00% on all four lanes over 3,000 cycles | `make test` (`full_rate`) |
| Decision latency | exactly 5 cycles | 5 cycles for every request of every top-level test | `make test` (bound checker) |
| Dynamic-threshold occupancy, M = 640, alpha 1/2, 1, 2 and S = 1, 3, 5 | within 2 cells of alpha*M/(1+alpha*S) | 27 queues within 0.45 cells | `make test` (`dt_occupancy`) |
| Lossless drops with headroom for a 1,000-cycle pause response | zero | zero with a headroom limit of 130 cells, for senders of minimum frames and of longest packets at the 25GbE wire rate, with credits held (at most 128 headroom cells per group) and beside a lossy flood of the shared pool and a lossy multicast flood. Zero with the same limit beside lossy 12-copy packets at both enqueue lanes, which are dropped at the busy lanes (at most 128 headroom cells per group). With a limit of 111 cells the minimum-frame sender loses 2 packets | `make test` (`lossless_zero_drop`, `lossless_headroom_short`, `lossless_lane_wait`) |
| 32 queues in 640 cells at load 0.8, alpha 2^-2 to 2^5 | per-queue admits and drops equal to the model | equal, packet by packet and in the drop counters | `make test` (`study_sweep`) |
| DWRR share, quanta 48:16 | the model's share | 1,493 and 507 cells, as the model | `make test` (`scheduler_dwrr`) |
| Dynamic thresholds beside DWRR, three overloaded queues of one port, quanta 48:24:12, alpha 1, 1 and 2, M = 640 | mean occupancy within 2 cells of alpha*M/(1+sum of alphas), the model's share, admits and drops equal to the model | 127.47, 128.18 and 257.26 cells against 128, 128 and 256, and 865, 431 and 204 cells sent, as the model (seed 1), admits and drops equal packet by packet and in the drop counters | `make test` (`dt_dwrr`) |
| 16-copy multicast acceptance | one packet per 8 cycles | 750 packets in 6,000 cycles, no drop | `make test` (`multicast_accept_rate`) |
| Test suite | every test passes | 200 passed, 0 failed, 3 known failures | `make test` |
| Line and branch coverage of `rtl/` | 90% each | 99.7% of lines (1,583 of 1,587) and 99.7% of branches (1,392 of 1,396) over 200 tests; every cover point of the test plan hit | `make coverage` |
| Planted faults | every one caught, at most two waived | 46 faults: 40 caught by their tests, 4 proved equivalent, 2 waived with a reason (the 16 faults of the queue manager and egress run on their own: 14 caught, 2 proved equivalent) | `make mutants` |
| Proofs | no cell lost or duplicated | free-cell conservation proved at 8 and 16 cells (k-induction), link banks proved (PDR), progress bounded at 32 cycles, multicast release proved at 8 cells (PDR); whole block at 8 cells and 2 queues, registers held at their reset configuration: dequeue lanes on different ports proved (PDR), the rest bounded, with cell counts and owed grants checked to 26 cycles, exclusive grants to 36, ownership and queue order to 34 (through the first dequeue in cycle 33) and the dequeue bound of 30 cycles to 54; every pointer is released three times only in cycle 93 of a cover trace, so no bounded task reaches repeated pointer reuse | `make formal` |
| Synthesis, product size, 400 MHz, ASAP7 RVT slow corner | timing met | 648,513 cells, 123,021 flops, 295,582 um2 with 740 register-file macros (203,639 um2), +6 ps by the layout estimate | `make synth` |
| Synthesis, layout size | timing met | 544,177 cells, 108,068 flops, 104,138 um2 with 96 macros (26,418 um2), +37 ps by the layout estimate | `make synth` |
| Layout, 4,096 cells, all 128 queues | every net routed, no router DRC violation, no negative setup or hold slack at the WC and BC corners | not closed: routing stopped with 14,551 (first run) and 31,551 (second run) violations at the macro pins, and the figures per corner were not reached (see the known issues) | `make pnr` |
| Gate-level test of the synthesized layout-size netlist, from X | the first top-level test passes, every control output known after reset | `smoke` passes over 1,880 cycles, with every control output known after reset | `make pnr` (gate-level step) |

## Known issues

Each line below is a known failure, a missed target or a limit, with its
reason.

- `grant_continuity` fails and stays in the suite as a known failure. It checks
  that a lane never leaves a gap between grants, and with 30% multicast
  traffic the lanes leave gaps while the queue appends (two per cycle) are
  behind. The specification's section 4.4 allows these gaps. The unicast
  version of the test, which the specification forbids any gap in, passes.
- While any priority is lossless, a lossy packet that finds 8 of its lane's
  16 record slots held is dropped with cause DESC. Lossy traffic beyond the
  appends and grants that the lanes make is then dropped rather than held
  back, so lossless descriptors never wait behind it. Lossless packets that
  need more than those rates can still hold a lane, and such a wait adds to
  the pause response of the headroom sizing (the specification's section
  8.2).
- Two `small_` runs with 288 descriptors per pool fail and stay as known
  failures (`small_stress` seed 4, `small_unicast_flood` seed 2, `make
  test`). Admitted copies are never sent there. The specification's section 2
  now requires the size parameters to be powers of two, but the block does not
  reject other sizes at elaboration.
- The layout (`make pnr`) is not closed after two full runs, and this is
  recorded as a miss. Both runs stopped in detailed routing, when the
  violation count no longer fell, with nearly every violation at the pins of
  the `fakeregfile_128x64` macros. Each macro has 210 M4 pins on one short
  edge, and its own M4 supply straps end 0.024 um from some of them, where
  ASAP7 asks for 0.072 um beside wide metal.
  - First run (180 macros, 2 um halos, 35% utilization): 14,551 violations
    after seven router iterations, setup +38.9 ps and hold +0.2 ps after
    clock-tree synthesis.
  - Second run (96 packed macros, 10 um halos, 30% utilization, macro pins
    moved onto the routing tracks): 31,551 violations after 13 router
    iterations, the count having stayed near 13,300 from the sixth on.
    Setup was +362 ps and hold +0.5 ps after clock-tree synthesis, and
    +351 ps and +0.2 ps after global routing (worst of both corners).
  - Moving the pins onto the tracks doubled the faults beside the straps, so
    that step was removed again afterwards. A run of the same flow by hand,
    on the same netlist without that step, had 7,259 violations after four
    iterations when it was stopped by a lack of memory.
  - The finish stage, the slack per corner and the equivalence check of the
    routed netlist were not reached. The equivalence step itself proved an
    earlier synthesized netlist of this block equal to its RTL (2,414 s).
  - The two runs above are `make pnr`. Small trials outside the make
    targets, with four macros on a test block, routed the 64-word
    `fakeregfile_64x64`, whose straps keep 0.072 um from its pins, cleanly
    where the 128-word macro did not. Using it would double the macro count
    (192 at the layout size), and no layout of the block has been run with it.
- Timing margins are thin. The layout estimate of synthesis meets 2.5 ns with
  +6 ps (product) and +37 ps (layout size), but a timing with ideal clocks
  and unbuffered wires misses by up to 291 ps (product) and 175 ps (layout
  size) on the path from the admission snapshot to the descriptor and group
  counters of the decide stage, which relies on buffering in layout. The
  read address of a RAM still reaches every macro of the RAM (up to 256 pins
  at product size), because a register there would add a cycle of read
  latency, and is left to the buffers of layout too (`make synth`).
- When free pointers lie in one bank only, a lane can wait for the other
  lane's packet before it gets a pointer (13 cycles seen in a proof trace).
  The progress property is proved only to a depth of 32 cycles.
- One port alone sends a multi-cell packet at about one cell per 3 cycles and
  picks at most every 6 cycles, because of the link read and the settling
  time of the pick rule. Full rate needs several backlogged ports, as the
  full-rate target has.
- `corner_last_pointer` fails and stays in the suite as a known failure. Two
  allocations while one cell is free cannot arise at the top level, because
  admission reserves every admitted cell, so the test never counts both lanes
  with a cell due and one free pointer. The case is covered in the free-cell
  manager's own testbench only.
- A multicast cell is never freed and granted again in one cycle, because a
  released pointer passes one register of its free-pointer bank first. The
  earliest reuse is `d + 4` for a last copy dequeued in `d`, as the
  specification's section 11 states, and `corner_free_realloc` checks that it
  occurs.
- The whole-block proof (`ick_core`, 8 cells and 2 queues) closes without a
  bound only for the rule that the two dequeue lanes carry different ports.
  The other properties are bounded: cell counts and owed grants to 26
  cycles, exclusive grants to 36, ownership and queue order to 34 (through
  the first dequeue in cycle 33) and the dequeue bound of 30 cycles to 54,
  which checks only the waits that start in cycles 19 to 22. A cover trace
  releases every pointer three times only in cycle 93, so no bounded task
  checks repeated pointer reuse, and beyond each depth these properties rest
  on the same checker in simulation. The solver time doubles with about each
  further cycle, and closing them without a bound would need invariants over
  the free banks, reference counts and link memory (Ickworth-TM Formal
  Proofs, sections 3.6 and 3.7, `make formal`).
- The top-level tests run 8 classes only, so one class, where the queue and
  group numbers are not a plain concatenation of port and class, is
  exercised by the whole-block proof alone.
- The APB clock must be no faster than the core clock, because the crossing
  relies on that to return to idle after an APB reset.
- Two planted faults are waived because no test can see them: a reset value
  overwritten before its first read, and a zero padding that the assignment
  cuts back to the same width. Four more are proved equivalent.

