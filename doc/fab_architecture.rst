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
                         of two data cells and three control messages per cycle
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
   ``status_msg_*``       tx_flow, link_tx       valid/ready     One STATUS. Valid and fields held until ready.
   ``credit_msg_*``       credit_sched, link_tx  valid/ready     One CREDIT. Valid and fields held until ready.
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
   ``release_*``          reorder, credit_sched  valid           One per receive lane handshake.
   ``skip_*``             reorder, credit_sched  valid           One missing head skipped as LOST.
   ``drop_*``             reorder, credit_sched  valid           One per dropped arrival, with its cause.
   ``flushed_*``          reorder, registers     valid           Cells dropped by one flush.
   ``status_down_*``      credit_sched, regs     valid           A STATUS dropped because its flow was down.
   ``tx_event_*``         tx_flow, registers     valid           Outcome of each transmit lane handshake.
   =====================  =====================  ==============  ===================================================

3. Transmit path
================

The transmit path is ``ick_fab_tx_flow`` followed by ``ick_fab_link_tx``.

4. Receive path
===============

The receive path is ``ick_fab_link_rx`` followed by ``ick_fab_reorder``.

4.2 Reorder
-----------

The reorder unit is built from three modules. Its pipeline, forwarding paths
and same-cycle outcomes are given in the Interface Specification, section
Reorder pipeline.

.. table:: Reorder modules

   ======================  ===============================  ====================================
   Module                  File                             Contents
   ======================  ===============================  ====================================
   ick_fab_reorder         ``rtl/fab/ick_fab_reorder.v``    Classification, window state, head
                                                            bits, release choice, loss timer,
                                                            events
   ick_fab_reorder_bank    ``rtl/fab/ick_fab_reorder_bank.v``  One slot RAM bank behind
                                                            ``ick_ram_1r1w`` with its four-entry
                                                            write stash and forward lookup
   ick_fab_reorder_out     ``rtl/fab/ick_fab_reorder_out.v``   Output queue of four cell pairs and
                                                            the two receive lanes
   ======================  ===============================  ====================================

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
   Slot RAM                    4 x 2,048 x 33      ``ick_ram_1r1w``, one per bank
   Stashes                     4 x 4 x 44 bits     Flops
   Output queue                4 x 76 bits         Flops
   ==========================  ==================  ==============================================

The head bits are read from each map turned to its ``expected``, four bits
per source, so no search over a map is made. The release choice is two
round-robin picks over 32 registered bits. The known-sent boundary is the
deepest path: the source of a flush or an arrival selects ``expected`` or
``known`` and three 16-bit comparisons follow.

5. Credit scheduler
===================

``ick_fab_credit_sched`` makes at most one grant per cycle.

6. Registers
============

``ick_fab_registers`` holds the configuration, counters and status in the
core domain and reaches the APB port through the shared slave and crossing.
