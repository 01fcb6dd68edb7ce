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
| `make pnr` | Layout of the 4,096-cell build with all 128 queues, then equivalence and a gate-level test |

## Measured results

The figures below were measured on this tree. Each names the make target
that measured it. Tests run at the layout size (4,096 cells, all 128 queues)
unless a test sets the product size.

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Lane occupancy, random queues with back-to-back same-queue traffic, all 16 ports backlogged | 100% on both enqueue and both dequeue lanes | 100.00% on all four lanes over 3,000 cycles | `make test` (`full_rate`) |
| Decision latency | exactly 5 cycles | 5 cycles for every request of every top-level test | `make test` (bound checker) |
| Dynamic-threshold occupancy, M = 640, alpha 1/2, 1, 2 and S = 1, 3, 5 | within 2 cells of alpha*M/(1+alpha*S) | 27 queues within 0.45 cells | `make test` (`dt_occupancy`) |
| Lossless drops with headroom for a 1,000-cycle pause response | zero | zero beside a lossy flood of the shared pool and beside a lossy multicast flood (headroom limit 111 cells) | `make test` (`lossless_zero_drop`) |
| 32 queues in 640 cells at load 0.8, alpha 2^-2 to 2^5 | per-queue admits and drops equal to the model | equal, packet by packet and in the drop counters | `make test` (`study_sweep`) |
| DWRR share, quanta 48:16 | the model's share | 1,493 and 507 cells, as the model | `make test` (`scheduler_dwrr`) |
| 16-copy multicast acceptance | one packet per 8 cycles | 750 packets in 6,000 cycles, no drop | `make test` (`multicast_accept_rate`) |
| Test suite | every test passes | 165 passed, 0 failed, 1 known failure | `make test` |
| Line and branch coverage of `rtl/` | 90% each | 99.7% of lines (1,570 of 1,574) and 99.7% of branches (1,388 of 1,392) over 165 tests; every cover point of the test plan hit | `make coverage` |
| Planted faults | every one caught, at most two waived | 30 faults: 26 caught by their tests, 2 proved equivalent, 2 waived with a reason | `make mutants` |
| Proofs | no cell lost or duplicated | free-cell conservation proved at 8 and 16 cells (k-induction), link banks proved (PDR), progress bounded at 32 cycles, multicast release proved at 8 cells (PDR) | `make formal` |
| Synthesis, product size, 400 MHz, ASAP7 RVT slow corner | timing met | 617,309 cells, 115,967 flops, 476,547 um2 with 1,412 register-file macros (388,565 um2), +23 ps by the layout estimate | `make synth` |
| Synthesis, layout size | timing met | 528,362 cells, 104,507 flops, 125,670 um2 with 180 macros (49,534 um2), +39 ps by the layout estimate | `make synth` |
| Layout, 4,096 cells | routed, no DRC, no negative slack | not closed (see the known issues) | `make pnr` |


## Known issues

Each line below is a known failure, a missed target or a limit, with its
reason.

- `grant_continuity` fails and stays in the suite as a known failure. It checks
  that a lane never leaves a gap between grants, and with 30% multicast
  traffic the lanes leave gaps while the queue appends (two per cycle) are
  behind. The specification's section 4.4 allows these gaps. The unicast
  version of the test, which the specification forbids any gap in, passes.
- The layout (`make pnr`) is not closed. In the one run made, setup was met
  after placement (+274 ps) and after clock-tree synthesis (+8.8 ps), but
  detailed routing still had about 13,000 violations after 6 iterations and
  was stopped after 29 minutes. The equivalence check of the routed netlist
  and the gate-level test were not reached.
- Timing margins are thin. The layout estimate of synthesis meets 2.5 ns with
  +23 ps (product) and +39 ps (layout size), but a timing with ideal clocks and
  unbuffered wires misses by up to 873 ps, where one register drives the write
  port of every macro of a RAM bank (up to 64 at product size), and by about
  300 ps on the admission-to-lossless decide path. Both rely on buffering in
  layout.
- When free pointers lie in one bank only, a lane can wait for the other
  lane's packet before it gets a pointer (13 cycles seen in a proof trace).
  The progress property is proved only to a depth of 32 cycles.
- One port alone sends a multi-cell packet at about one cell per 3 cycles and
  picks at most every 6 cycles, because of the link read and the settling
  time of the pick rule. Full rate needs several backlogged ports, as the
  full-rate target has.
- Two allocations while one cell is free cannot arise at the top level,
  because admission reserves every admitted cell. The case is covered in the
  free-cell manager's own testbench only.
- The APB clock must be no faster than the core clock, because the crossing
  relies on that to return to idle after an APB reset.
- Two planted faults are waived because no test can see them: a reset value
  overwritten before its first read, and a zero padding that the assignment
  cuts back to the same width. Two more are proved equivalent.

