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

The transmit path is ``ick_fab_tx_flow`` followed by ``ick_fab_link_tx``.

4. Receive path
===============

The receive path is ``ick_fab_link_rx`` followed by ``ick_fab_reorder``.

5. Credit scheduler
===================

``ick_fab_credit_sched`` makes at most one grant per cycle.

6. Registers
============

``ick_fab_registers`` holds the configuration, counters and status in the
core domain and reaches the APB port through the shared slave and crossing.
