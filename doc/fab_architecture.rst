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
during a core reset is still answered. The responder in the core domain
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
