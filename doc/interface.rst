=====================================
Ickworth-TM Interface Specification
=====================================

1. Design
=========

Ickworth-TM is a shared-buffer traffic manager for 16 egress ports with 8
classes each, giving 128 egress queues. It owns the pointers of 32,768 cells
of 256 bytes in an external cell data memory. Every core cycle it can accept
two packet descriptors, decide both, grant two cell pointers, dequeue two
cells and release two cells.

A packet descriptor enters on one of two enqueue lanes. The block decides the
packet at every destination port of its bitmap against the queue, pool,
ingress-group and descriptor counters, and presents the decision exactly five
cycles after the handshake. An admitted packet is granted one free cell
pointer per cell on the grant stream of its lane, and once its last cell has
been granted it is appended to the queue of every admitted destination. Each
egress port sends whole packets, one cell per cycle at most, when it holds a
credit from its MAC. A cell returns to the free list when its last copy has
been dequeued.

The admission policy of each queue is chosen at run time. The policies follow
the static and dynamic schemes of *Dynamic Buffer Management Policy for Shared
Memory Packet Switches by Employing Per-Queue Thresholds*, sections 4.3, 4.4.1
and 4.4.2.1. Each ingress priority can be made lossless, in which case the
block raises pause towards the ingress MAC and holds headroom for the cells
that arrive during the pause response.

2. Parameters
=============

The block is built from the size parameters below. Every width in this
document follows from them.

.. table:: Size parameters

   ===============  ==========  ==========  ====================================
   Parameter        Product     Layout      Meaning
   ===============  ==========  ==========  ====================================
   NUM_PORTS        16          16          Egress and ingress ports
   NUM_CLASSES      8           8           Classes per port, also priorities
   NUM_CELLS        32768       4096        Cell pointers
   MAX_PKT_CELLS    36          36          Longest packet in cells
   DESC_PER_POOL    16384       2048        Descriptors in each of two pools
   ===============  ==========  ==========  ====================================

The derived sizes used in this document are listed below.

.. table:: Derived sizes

   ================  ==================================  ==========
   Name              Value                               Product
   ================  ==================================  ==========
   NUM_PRIOS         NUM_CLASSES                         8
   NUM_QUEUES        NUM_PORTS x NUM_CLASSES             128
   NUM_GROUPS        NUM_PORTS x NUM_PRIOS               128
   PORT_W            log2(NUM_PORTS)                     4
   CLASS_W           max(1, log2(NUM_CLASSES))           3
   CELL_W            log2(NUM_CELLS)                     15
   COUNT_W           CELL_W + 1                          16
   LEN_W             ceil(log2(MAX_PKT_CELLS + 1))       6
   DCOUNT_W          log2(2 x DESC_PER_POOL) + 1         16
   USABLE_DESCS      2 x DESC_PER_POOL - 4 x NUM_QUEUES  32256
   TAG_W             16                                  16
   CAUSE_W           4                                   4
   ================  ==================================  ==========

Queue ``q`` of port ``p`` and class ``c`` is ``q = p x NUM_CLASSES + c``.
Ingress group ``g`` of ingress port ``s`` and priority ``r`` is
``g = s x NUM_PRIOS + r``. With one class the class and priority fields are
one bit wide and must be zero. Lane ``i`` of a lane-packed port occupies bits
``[i x W +: W]``.

``NUM_PORTS``, ``NUM_CLASSES``, ``NUM_CELLS`` and ``DESC_PER_POOL`` must be
powers of two, ``NUM_PORTS`` must be at least 2, because the two dequeue
lanes serve different ports, and ``DESC_PER_POOL`` must exceed
``2 x NUM_QUEUES`` so that ``USABLE_DESCS`` is positive. The block checks these rules at elaboration. A
build that breaks one stops with an error that names a missing module, and
the name of that module gives the rule (for example
``ick_size_rule_num_classes_must_be_a_power_of_two``).

3. Clocks, resets and initialization
====================================

3.1 Clock domains
-----------------

The core domain (``clk``, ``rst_n``) holds every datapath, counter and
configuration register. The APB domain (``pclk``, ``presetn``) holds only the
APB4 slave and its half of the request and acknowledge handshake. The two
clocks are asynchronous, and the APB clock must be no faster than the core
clock. ``pclk`` may stop while no transfer is in progress. Both resets are
active low and synchronous to their own clock, and each must be held for at
least 4 cycles of its clock.

Each reset is registered on entry, and the logic behind it is reset from
registered copies one cycle after the port. Sections 3.2 and 3.3 give the
behaviour at the ports, which counts from the port itself.

3.2 Core reset
--------------

From the first rising edge of ``clk`` at which ``rst_n`` is low, and until
the initialization that follows it has ended:

* ``s_enq_ready`` is low on both lanes, so no descriptor is accepted;
* ``m_dec_valid``, ``m_grant_valid`` and ``m_deq_valid`` are low;
* ``s_credit`` is ignored while ``rst_n`` is low, and counted from the first
  cycle in which ``rst_n`` is high, because the egress keeps no state in RAM.
  A pulse in that first cycle reaches the credit counter in the next cycle in
  which the port has no pulse;
* ``m_pause`` is all zero;
* from the second rising edge of ``clk`` at which ``rst_n`` is low, every APB
  access completes with PSLVERR, a read returning zero, and a write changing
  nothing. A transfer in flight at the first rising edge at which ``rst_n``
  is low completes either normally or with PSLVERR.

A core reset empties every queue, returns every cell and descriptor to the
free lists, clears every counter, credit, watermark, drop counter and error
flag, and returns the whole configuration, shadow and active, to its reset
values. Cells held by the external cell memory or the MACs are forgotten. The
credit counters restart at zero, so the MAC returns one credit per free slot
after the reset.

After ``rst_n`` rises, the initialization sweep writes the free-pointer
banks, the descriptor free lists, the reference counts and the drop-counter
memory. It starts one cycle after ``rst_n`` rises, when the registered
copies release the units, and ends at most ``max(NUM_CELLS, DESC_PER_POOL) / 2
+ 64`` core cycles after ``rst_n`` rises (16,448 at product size, 2,112 at
layout size).
``STATUS.INIT_DONE`` and ``s_enq_ready`` rise when it ends.

3.3 APB reset
-------------

A reset of the APB domain alone leaves the core domain untouched: the
configuration, the counters and the traffic go on. From the first rising edge
of ``pclk`` at which ``presetn`` is low, and for one cycle after it rises,
``s_apb_pready`` is low and ``s_apb_pslverr`` is low. A transfer in flight
when ``presetn`` falls is abandoned at the APB side, and no transfer starts
at that edge. A write that had already been passed to the core domain is
performed there entirely, otherwise it is not performed at all. The
handshake between the domains returns to idle without a further request
reaching the core. The first access after ``presetn`` rises is served
normally.

A core reset alone during an APB transfer completes that transfer with
PSLVERR. The APB side sees no phantom transfer after either reset.

4. Ports
========

4.1 Port list
-------------

The ports of the top level ``ick_tm`` are listed below. Every output is
driven from a register except ``s_apb_prdata``, ``s_apb_pready`` and
``s_apb_pslverr``, which are registered in the APB domain.

.. table:: Ports of ick_tm

   ===================  ===  =========================  ==========================================
   Port                 Dir  Width                      Function
   ===================  ===  =========================  ==========================================
   clk                  in   1                          Core clock, 400 MHz
   rst_n                in   1                          Core reset, active low, synchronous
   pclk                 in   1                          APB clock
   presetn              in   1                          APB reset, active low, synchronous
   s_enq_valid          in   2                          Descriptor valid, per lane
   s_enq_ready          out  2                          Descriptor ready, per lane
   s_enq_tag            in   2 x TAG_W                  Packet tag, returned with the decision
   s_enq_length         in   2 x LEN_W                  Length in cells, 1 to MAX_PKT_CELLS
   s_enq_dest           in   2 x NUM_PORTS              Destination port bitmap
   s_enq_class          in   2 x CLASS_W                Egress class
   s_enq_src_port       in   2 x PORT_W                 Ingress port
   s_enq_src_prio       in   2 x CLASS_W                Ingress priority
   m_dec_valid          out  2                          Decision valid, one cycle
   m_dec_tag            out  2 x TAG_W                  Tag of the decided packet
   m_dec_admit          out  2 x NUM_PORTS              Admitted destination bitmap
   m_dec_cause          out  2 x NUM_PORTS x CAUSE_W    Cause per destination port
   m_grant_valid        out  2                          Cell pointer valid, per lane
   m_grant_ready        in   2                          Cell pointer taken, per lane
   m_grant_tag          out  2 x TAG_W                  Tag of the packet the cell belongs to
   m_grant_cell         out  2 x CELL_W                 Cell pointer
   m_grant_first        out  2                          First cell of the packet
   m_grant_last         out  2                          Last cell of the packet
   m_deq_valid          out  2                          Dequeued cell valid, one cycle
   m_deq_port           out  2 x PORT_W                 Egress port
   m_deq_class          out  2 x CLASS_W                Egress class
   m_deq_cell           out  2 x CELL_W                 Cell pointer
   m_deq_sop            out  2                          First cell of the packet copy
   m_deq_eop            out  2                          Last cell of the packet copy
   s_credit             in   NUM_PORTS                  One returned credit per port per cycle
   m_pause              out  NUM_GROUPS                 Pause per ingress port and priority
   s_apb_psel           in   1                          APB4 select
   s_apb_penable        in   1                          APB4 enable
   s_apb_pwrite         in   1                          APB4 write
   s_apb_paddr          in   16                         APB4 byte address
   s_apb_pwdata         in   32                         APB4 write data
   s_apb_pstrb          in   4                          APB4 byte strobes
   s_apb_pprot          in   3                          APB4 protection, ignored
   s_apb_prdata         out  32                         APB4 read data
   s_apb_pready         out  1                          APB4 ready
   s_apb_pslverr        out  1                          APB4 error
   ===================  ===  =========================  ==========================================

4.2 Enqueue lanes
-----------------

A descriptor is accepted in a cycle where ``s_enq_valid`` and ``s_enq_ready``
of its lane are both high. ``s_enq_ready`` never depends on ``s_enq_valid``
in the same cycle. While valid is high and ready is low the descriptor must
be held stable.

Each lane has 16 record slots in the grant engine's record buffer. A packet
holds a slot of its lane from its handshake until it is dropped or its first
cell is offered for a grant. A packet accepted in cycle ``t`` and admitted
nowhere frees its slot from cycle ``t + 5``. An admitted packet frees it from
the cycle after the first cycle in which ``m_grant_valid`` presents its first
cell. Outside reset and initialization, ``s_enq_ready`` is high in a cycle
exactly when fewer than 16 slots of the lane are held in that cycle, a
handshake of the cycle before included.

The slots fill when grants are held back by the grant streams, or when
completed packets need more than the two queue appends per cycle that the
block makes (a packet admitted at ``j`` ports needs ``j`` appends), so a
stream of 16-copy packets is accepted at one packet per 8 cycles. With
one-cell packets and both grant streams always ready, both lanes stay ready
on every cycle.

While ``LOSSLESS`` is not zero in the configuration set of a packet (section
9.3), a lossy packet accepted in cycle ``t`` finds its lane busy when 8 or
more slots of the lane are held in cycle ``t + 1``. The count includes the
packet itself and every packet accepted up to cycle ``t``, but not a
handshake of cycle ``t + 1``. A busy-lane packet is dropped with cause LANE
(section 5.3). Lossy packets alone then hold at most 11 slots of a lane, 7
admitted and 4 still being decided, so they never lower ``s_enq_ready``, and
a lossless descriptor waits at a lane only while lossless packets hold it. A
lossy stream that needs more appends or grants than the block makes is
admitted at the rates above, and the rest of it is dropped.

The rule follows the configuration set of each packet. Lossy packets admitted
before a commit that makes a priority lossless keep their slots, so ready can
stay low after the commit until one of them frees its slot, and a lossless
descriptor that waits meanwhile adds that wait to the pause response of
section 8.2.

When both lanes accept in one cycle, the lane 0 packet is older: it is
decided first and takes the lower arrival sequence number in every queue the
two packets share.

4.3 Decision outputs
--------------------

A descriptor accepted in cycle ``t`` is decided in cycle ``t + 3`` and its
decision is presented with ``m_dec_valid`` high for exactly the one cycle
``t + 5``, on the same lane. There are no exceptions: invalid descriptors,
drops and admissions all take five cycles, and the decision output has no
ready. ``m_dec_admit[p]`` is set for each port ``p`` at which the packet was
admitted. ``m_dec_cause[p x CAUSE_W +: CAUSE_W]`` gives the cause for port
``p``. It is ADMIT (zero) where the packet was admitted or where ``p`` is not
in the bitmap.

The cause codes are listed below. Codes 9 to 15 are never presented.

.. table:: Decision causes

   ====  ========  ============================================  =======
   Code  Name      Meaning                                       Section
   ====  ========  ============================================  =======
   0     ADMIT     Admitted, or the port is not in the bitmap    4.3
   1     INVALID   Invalid descriptor                            5.2
   2     BUFFER    No room in the buffer                         5.3
   3     DESC      No free descriptor                            5.3
   4     INGRESS   Ingress group over its limit                  5.3
   5     HEADROOM  No charge for a lossless packet               5.5
   6     QUEUE     Queue over its limit or threshold             5.4
   7     SHARED    No room in the shared pool                    5.4
   8     LANE      Lane busy                                     4.2
   ====  ========  ============================================  =======

4.4 Grant streams
-----------------

Each lane has a valid/ready grant stream. A handshake hands one cell pointer
to the cell data memory, which writes the next cell of the packet there. The
packets of a lane are granted in the order of their decisions, and the cells
of one packet in order, with ``m_grant_first`` on the first and
``m_grant_last`` on the last (both on a one-cell packet). Dropped packets get
no grants. While ``m_grant_valid`` is high and ``m_grant_ready`` is low, the
outputs hold. A lane offers a pointer on every cycle that it has an admitted
cell to grant and a pointer for it, with no gap between packets, as long as
the queue appends of section 4.2 keep up with the packets the lane completes.
When the appends fall behind, the last cell of a packet waits until an
earlier packet of the lane has been taken for appending. The first grant of a
packet comes no earlier than cycle ``t + 5``, and exactly then when the lane
is idle and a pointer is free.

A pointer is never granted again until it has been released. When one free
pointer can serve one of two waiting lanes, the lanes take turns.

4.5 Dequeue lanes
-----------------

A dequeued cell is presented with ``m_deq_valid`` high for one cycle. The
two lanes never carry the same port in one cycle, and a port's cells form
whole packet copies: a copy starts with ``m_deq_sop``, ends with
``m_deq_eop``, and no other packet of that port is sent in between. The cell
pointers of a copy are those granted for the packet, in grant order.

4.6 Credits and pause
---------------------

Each pulse of ``s_credit[p]`` returns one cell credit to port ``p``. A port
sends a cell only while its credit counter is at least one, and each cell
sent takes one credit. ``m_pause[g]`` is a level that asks ingress port
``g / NUM_CLASSES`` to stop sending priority ``g % NUM_CLASSES``.

5. Admission
============

5.1 Counters
------------

Admission reads and updates the counters below. All counts are in cells
except the descriptor count. Every counter is zero after reset.

.. table:: Admission counters

   ===============  =======================  =====================================================
   Counter          Scope                    Counts
   ===============  =======================  =====================================================
   Q[q]             per queue                Cells of every stored copy queued at ``q``
   BUF              buffer                   Cells stored, once per cell
   SH               shared pool              Cells of packets charged to the shared pool
   HR               headroom pool            Cells of packets charged to the headroom pool
   GS[g]            per ingress group        Cells of group ``g`` charged to the shared pool
   GH[g]            per ingress group        Cells of group ``g`` charged to the headroom pool
   DESC             descriptors              Stored packet copies
   ===============  =======================  =====================================================

5.2 Validity
------------

A descriptor is invalid when its length is 0 or above MAX_PKT_CELLS, or its
bitmap is empty. An invalid packet is dropped at every port of its bitmap with
cause INVALID, changes no counter and takes no sequence number. It counts once
in the invalid-packet counter and once in the INVALID drop counter of each
queue of its bitmap.

5.3 Order of checks
-------------------

A valid packet of ``n`` cells, class ``c``, ingress port ``s`` and priority
``r``, with ``k`` ports in its bitmap, is lossless when ``LOSSLESS[r]`` is
set. Its group is ``g = s x NUM_CLASSES + r``. Let ``M`` be the shared-pool
size and ``R`` the shared-pool room test ``SH + n <= M``. The checks run in
the order below, and the first that fails drops the packet at every port of
its bitmap with its cause.

.. table:: Packet checks in order

   =====  ==========  ====================================================================
   Step   Cause       Fails when
   =====  ==========  ====================================================================
   1      BUFFER      ``BUF + n > NUM_CELLS``
   2      LANE        lossy only: its lane is busy (section 4.2)
   3      DESC        lossy: ``USABLE_DESCS - DESC - DESC_RESERVE < k``;
                      lossless: ``USABLE_DESCS - DESC < k``
   4      INGRESS     lossy only: ``GS[g] + n > GROUP_LIMIT[r]``
   4      HEADROOM    lossless only: no charge is possible (section 5.5)
   =====  ==========  ====================================================================

A lossy packet that passes these steps is then checked at each port ``p`` of
its bitmap against the policy of queue ``q = p x NUM_CLASSES + c`` (section
5.4). A lossless packet that passes them is admitted at every port of its
bitmap, because egress thresholds never drop a lossless packet.

5.4 Policies
------------

Each queue has a policy, a minimum ``MIN``, a maximum ``MAX`` and an alpha
code ``a`` (0 to 7, alpha = 2^(a-2)). With ``Q = Q[q]``, a lossy packet is
admitted at queue ``q`` as shown below. Comparisons are exact integer
comparisons with no rounding. The dynamic threshold ``T = alpha x (M - SH)``
is compared as ``4 x (Q + n) <= (M - SH) x 2^a``, a signed comparison in
which a negative ``M - SH`` fails.

.. table:: Policy rules for a lossy packet at one queue

   ====  =====================  ============================================  ===============================
   Code  Policy                 Admitted when                                 Cause when dropped
   ====  =====================  ============================================  ===============================
   0     Complete sharing       ``R``                                         SHARED
   1     Complete partitioning  ``Q + n <= MAX``                              QUEUE
   2     Maximum queue length   ``Q + n <= MAX`` and ``R``                    QUEUE if ``Q + n > MAX``, else SHARED
   3     Minimum allocation     ``Q + n <= MIN``, or ``Q + n <= MAX`` and R   QUEUE if ``Q + n > MAX``, else SHARED
   4     Dynamic threshold      ``Q + n <= MIN``, or ``Q + n <= T`` and R     QUEUE if ``Q + n > T``, else SHARED
   5-7   Reserved               as complete sharing                           as complete sharing
   ====  =====================  ============================================  ===============================

Policies are non-preemptive. Lowering a threshold, a maximum or the shared
pool below the current occupancy drops later arrivals and never removes a
stored cell.

5.5 Lossless charge
-------------------

A lossless packet is charged to the shared pool when ``GS[g] + n <=
GROUP_LIMIT[r]`` and ``R``. Otherwise it is charged to the headroom pool when
``GH[g] + n <= HEADROOM_LIMIT[r]`` and ``HR + n <= HEADROOM_SIZE``. Otherwise
it is dropped at every port with cause HEADROOM.

5.6 Counter updates
-------------------

A packet admitted at ``j >= 1`` ports is stored once. At its decision the
counters change as listed below. A packet admitted nowhere changes nothing.

.. table:: Counter changes at an admission

   ======================================  ===========================================
   Counter                                 Change
   ======================================  ===========================================
   ``Q[q]`` of each admitted queue         ``+ n``
   ``BUF``                                 ``+ n``
   ``SH`` and ``GS[g]``                    ``+ n`` for a lossy or shared-charged packet
   ``HR`` and ``GH[g]``                    ``+ n`` for a headroom-charged packet
   ``DESC``                                ``+ j``
   ======================================  ===========================================

For each dequeued cell of queue ``q``, ``Q[q]`` falls by one. When that cell
was the last copy of the cell still queued, ``BUF`` falls by one and so does
the pool and group counter of the packet's charge. When the cell carried
``m_deq_eop``, ``DESC`` falls by one.

5.7 What a decision sees
------------------------

The decisions are sequential in the order of acceptance, lane 0 before lane
1 within a cycle. A packet accepted in cycle ``t`` is decided on counters that
contain every decision of a packet accepted before it, including lane 0 of
cycle ``t`` when the packet is on lane 1, and every dequeue presented on
``m_deq_valid`` in cycle ``t`` or earlier, and nothing later. Configuration
follows section 9.3.

6. Ordering and queues
======================

Each queue has an arrival sequence number. At its decision an admitted packet
takes the next number of each queue at which it is admitted, lane 0 before
lane 1. Each queue sends its packets in sequence order, one whole packet copy
at a time, so the packets of one queue leave in decision order. A packet
enters its queues only when its last cell has been granted, so a queue can
wait for an older packet that is still being granted on the other lane while
newer packets of the same queue are ready.

Descriptors are held in two pools. Each queue is kept as four sub-queues,
one per lane and pool, and its head is the cached sub-queue head that carries
the queue's next departure number. The block keeps ``4 x NUM_QUEUES``
descriptors as sub-queue tails, so ``USABLE_DESCS`` descriptors are left for
packets.

7. Multicast
============

A packet with more than one admitted destination is stored once. Each
destination queue holds its own copy descriptor, with the copy count ``j``.
Every copy is dequeued on its own and carries the same cell pointers. The
reference count of a cell counts its departures. When the departure count of
a cell reaches ``j`` the cell is released. Two copies of one cell may be
dequeued in the same cycle, on the two lanes. Unicast cells are released on
their single departure.

A cell dequeued in cycle ``d`` whose departure is the last of its copies is
released in cycle ``d + 2`` and counted out of the counters of section 5.6 at
the end of that cycle. Its pointer can then be granted again. Each queue
counter falls for every dequeued cell with the same timing.

8. Lossless accounting and pause
================================

8.1 Pause state
-----------------

Each ingress group has an XOFF state bit. With ``TOTAL = GS[g] + GH[g]``,
``SHFREE = M - SH`` (signed) and ``DFREE = USABLE_DESCS - DESC``, the bit is
evaluated at the end of every cycle on the counters as they stand in that
cycle, that is after every update of the cycle before:

* it is set when ``TOTAL >= XOFF[r]``, or ``SHFREE < SHARED_XOFF_MARGIN``, or
  ``DFREE < DESC_XOFF_MARGIN``;
* it is cleared when ``TOTAL < XON[r]``, ``SHFREE >= SHARED_XON_MARGIN`` and
  ``DFREE >= DESC_XON_MARGIN``;
* it holds otherwise.

When the set and the clear conditions both hold, the bit is set.

``m_pause[g]`` is ``LOSSLESS[r]`` and the XOFF bit, so in cycle ``c + 1`` it
reflects the counters of cycle ``c``. A dequeue and a decision applied at the
end of the same cycle give the state of the counters after both. The descriptor margin
raises pause before lossless packets can be dropped for lack of descriptors
while the cell counts are still low.

8.2 Headroom sizing
-------------------

The headroom limit of a lossless priority covers the cells that one ingress
port can still deliver after its pause state is set. These are the frames it
starts during the pause response delay of ``D`` cycles and 8 cycles more,
plus one packet of the longest length. The 8 cycles cover the 5 cycles from
the handshake of a descriptor to ``m_pause`` and up to 3 cycles from the
start of its frame to that handshake. A minimum frame of 64 bytes occupies
84 bytes on the wire with its preamble and inter-frame gap, which at 25 Gb/s
takes 26.88 ns, or 10.752 cycles of the 400 MHz core clock. Each frame takes
at least one cell, so

``HEADROOM_LIMIT = ceil((D + 8) / 10.752) + MAX_PKT_CELLS``

which is 94 + 36 = 130 cells for ``D = 1000``. ``HEADROOM_SIZE`` must be at
least the sum of ``HEADROOM_LIMIT`` over every lossless group that can be
paused at once. ``DESC_XOFF_MARGIN`` must be at least the copies that all
those groups can still deliver, which is ``(ceil((D + 8) / 10.752) + 1) x
NUM_PORTS`` per group (1,520 for ``D = 1000``). ``XOFF[r]`` must not exceed
``GROUP_LIMIT[r]``, ``SHARED_XOFF_MARGIN`` must be at least
``MAX_PKT_CELLS``, and where lossy traffic shares the descriptors
``DESC_RESERVE`` must be at least ``DESC_XOFF_MARGIN``.

Lossy packets never hold a lane while a priority is lossless (section 4.2),
so behind lossy traffic a lossless descriptor waits only one cycle for each
descriptor queued ahead of it at the lane. A wait longer than the 3 cycles,
such as behind lossless packets that hold the lane, adds to ``D``.

9. Registers
============

9.1 Register map
----------------

Software reaches the registers through the APB4 port. Every register is 32
bits wide at a word-aligned byte offset, and bits that are not listed read as
zero. Fields of ``COUNT_W`` bits occupy ``[COUNT_W-1:0]`` and fields of
``DCOUNT_W`` bits occupy ``[DCOUNT_W-1:0]``. The access types are defined
below.

.. table:: Access types

   ======  ==================================================================
   Access  Behaviour
   ======  ==================================================================
   RO      Read only. A write is ignored and completes without error
   WO      Write only. A read returns zero
   RW      Read and write. A counter or watermark takes the value its row gives
   RW1C    Read, and each bit written with a one is cleared
   ======  ==================================================================

A write changes only the bytes selected by ``PSTRB``, and a write with
``PSTRB`` all zero changes nothing. A write that selects at least one byte
clears a drop counter or ``INVALID_COUNT`` and restarts a watermark at the
current value, whatever its data. ``PPROT`` is ignored. An access completes
with PSLVERR, read data zero and no effect when its offset is not in the map
or not word aligned, and while the core is in reset or initialization. A
read of a shadowed register returns the shadow value. The reset column gives
the value seen by the first read after initialization.

The registers are listed below. In the offsets, ``r`` is a priority
(0 to ``NUM_PRIOS - 1``), ``p`` a port, ``q`` a queue, ``g`` an ingress group,
``w`` a word of the pause vector (0 to ``ceil(NUM_GROUPS / 32) - 1``) and ``c`` a
drop cause (1 to 8).

.. table:: Register map

   =====================  ==================  ======  ==========  ================================================
   Offset                 Register            Access  Reset       Fields
   =====================  ==================  ======  ==========  ================================================
   0x0000                 ID                  RO      0x49434B01  [31:0] block identifier
   0x0004                 STATUS              RO      0x1         [0] INIT_DONE, [1] COMMIT_BUSY
   0x0008                 CONTROL             WO      0           [0] COMMIT, a one starts a commit
   0x000C                 ERROR               RW1C    0           [0] COMMIT_REFUSED, [1] INVALID_SEEN
   0x0010                 CREDIT_OVERFLOW     RW1C    0           [NUM_PORTS-1:0] credit overflow flag per port
   0x0020                 FREE_CELLS          RO      NUM_CELLS   ``obs_free_cells``
   0x0024                 BUFFER_USED         RO      0           ``BUF``
   0x0028                 SHARED_USED         RO      0           ``SH``
   0x002C                 HEADROOM_USED       RO      0           ``HR``
   0x0030                 DESC_USED           RO      0           ``DESC`` (DCOUNT_W)
   0x0034                 INVALID_COUNT       RW      0           [31:0] invalid packets decided, wraps,
                                                                  a write clears
   0x0040                 BUFFER_WATERMARK    RW      0           highest ``BUF``, a write restarts
   0x0044                 SHARED_WATERMARK    RW      0           highest ``SH``, a write restarts
   0x0048                 HEADROOM_WATERMARK  RW      0           highest ``HR``, a write restarts
   0x004C                 DESC_WATERMARK      RW      0           highest ``DESC`` (DCOUNT_W), a write restarts
   0x0100                 SHARED_SIZE         RW      NUM_CELLS   shadow, shared-pool size ``M`` (COUNT_W)
   0x0104                 HEADROOM_SIZE       RW      0           shadow, headroom-pool size (COUNT_W)
   0x0108                 DESC_RESERVE        RW      0           shadow, ``DESC_RESERVE`` (DCOUNT_W)
   0x010C                 LOSSLESS            RW      0           shadow, [NUM_PRIOS-1:0] lossless priorities
   0x0110                 SHARED_XOFF_MARGIN  RW      0           shadow (COUNT_W)
   0x0114                 SHARED_XON_MARGIN   RW      0           shadow (COUNT_W)
   0x0118                 DESC_XOFF_MARGIN    RW      0           shadow (DCOUNT_W)
   0x011C                 DESC_XON_MARGIN     RW      0           shadow (DCOUNT_W)
   0x0200 + 0x10 r        GROUP_LIMIT[r]      RW      NUM_CELLS   shadow (COUNT_W)
   0x0204 + 0x10 r        HEADROOM_LIMIT[r]   RW      0           shadow (COUNT_W)
   0x0208 + 0x10 r        XOFF[r]             RW      NUM_CELLS   shadow (COUNT_W)
   0x020C + 0x10 r        XON[r]              RW      NUM_CELLS   shadow (COUNT_W)
   0x0300 + 0x4 p         CREDIT_LIMIT[p]     RW      32          direct, [7:0] credit limit
   0x1000 + 0x10 q        POLICY[q]           RW      0x20        shadow, [2:0] policy, [6:4] alpha code
   0x1004 + 0x10 q        MIN[q]              RW      0           shadow (COUNT_W)
   0x1008 + 0x10 q        MAX[q]              RW      NUM_CELLS   shadow (COUNT_W)
   0x100C + 0x10 q        SCHED[q]            RW      0x4000      direct, [2:0] level, [15:8] quantum (0 is used as 1)
   0x2000 + 0x4 q         QUEUE_COUNT[q]      RO      0           ``Q[q]``
   0x2400 + 0x4 q         QUEUE_WATERMARK[q]  RW      0           highest ``Q[q]``, a write restarts
   0x2800 + 0x4 g         GROUP_WATERMARK[g]  RW      0           highest ``GS[g] + GH[g]``, a write restarts
   0x2C00 + 0x4 w         PAUSE_STATE[w]      RO      0           [31:0] ``m_pause[32 w + 31 : 32 w]``,
                                                                  zero above ``NUM_GROUPS``
   0x4000 + 0x40 q + 4 c  DROP_COUNT[q][c]    RW      0           [31:0] drops at queue ``q`` with cause ``c``,
                                                                  wraps, a write clears
   =====================  ==================  ======  ==========  ================================================

``COMMIT_BUSY`` is high while a commit runs. ``INVALID_SEEN`` is set when an
invalid descriptor is decided and ``COMMIT_REFUSED`` when a commit fails its
check. ``CREDIT_OVERFLOW[p]`` is set when the credit counter of port ``p``
saturates (section 10.1). A drop counter counts each decided packet once at
every queue ``p x NUM_CLASSES + c`` where its cause at port ``p`` is not ADMIT,
and ``INVALID_COUNT`` counts each invalid packet once. The words of cause 0
and of causes 9 to 15 in each queue's drop-counter block are not mapped.

Counters and watermarks are exact when read. A read returns the value at the
end of any one core cycle from the setup phase to the completion of its
transfer. A clearing write or a watermark restart acts at the end of one such
cycle, and an event of that cycle is counted exactly once, either before or
after it.

9.2 Shadow set and commit
-------------------------

The admission and lossless settings (per-queue policy, alpha, minimum and
maximum, the shared-pool size, the descriptor reserve, the lossless mask, the
group and headroom limits, the XOFF and XON thresholds, the headroom pool
size and the margins) are written to a shadow set. They reach the active set
only through a commit. The scheduler settings and the credit limits are not
shadowed and act from the cycle after their write.

A write of one to ``CONTROL.COMMIT`` starts a commit and holds PREADY low
until it has ended. The commit first checks that the shadow set fits the
buffer:

``SHARED_SIZE + HEADROOM_SIZE + sum of MIN[q] over queues with policy 3 or 4
+ sum of MAX[q] over queues with policy 1 <= NUM_CELLS``

The check takes at most ``NUM_QUEUES + 16`` core cycles. When it holds, the
whole shadow set is copied to the active set at one clock edge. When it fails,
the active set is unchanged and the sticky flag ``ERROR.COMMIT_REFUSED`` is
set. The check keeps queue minimums and partitions from using the cells that
the headroom pool needs.

9.3 Packet boundary
-------------------

A commit takes effect at the end of one core cycle ``w``. A packet accepted
in cycle ``w`` or later uses the new set for every field, and a packet
accepted earlier uses the old set for every field, so no packet mixes two
sets. The pause state of section 8.1 uses the active thresholds of the cycle
in which it is evaluated.

10. Egress
==========

10.1 Credits
------------

Each port has a credit counter that is zero after reset. Each cycle it rises
by its ``s_credit`` bit and falls by one for a cell sent on the port. When the
result would exceed ``CREDIT_LIMIT[p]`` the counter is set to the limit and
the port's sticky credit-overflow flag is set.

10.2 Scheduling
---------------

Each queue has a priority level (0 is served first) and a quantum in cells. A
quantum of 0 is used as 1. A queue is ready when the descriptor with its next
departure number is cached at its head. A port picks its next packet when its
engine has room for one (it holds the packet being sent and one picked ahead),
it holds at least one credit, and at least 4 cycles have passed since its
previous pick, so the readiness of the queue it removed from last has settled.
A packet that becomes ready after a pick waits for the picked packet. At each
pick the port scheduler takes the lowest level that has a ready queue, and
within that level applies deficit round robin with a signed deficit ``DEF[q]``
per queue, zero after reset:

* a ready queue with ``DEF[q] > 0`` is eligible;
* when the level has an eligible queue, the first eligible queue in class
  order at or after the level's pointer is picked, its packet of ``n`` cells
  is sent whole, ``DEF[q]`` falls by ``n`` and the pointer moves to it. When
  the new ``DEF[q]`` is zero or less the pointer moves on to the next class;
* when the level has ready queues but none is eligible, every ready queue of
  the level gains its quantum, which takes one scheduling step without a
  pick.

The deficit therefore never falls below ``1 - MAX_PKT_CELLS``. A queue that is
not ready keeps its deficit.

Admission and scheduling are coupled only through the queue counters, as in
the integration framework of *Dynamic Buffer Management Policy for Shared
Memory Packet Switches by Employing Per-Queue Thresholds*, section 5.5. A
dynamic threshold bounds the occupancy of its queue from the free shared pool
alone, whatever the queue's level or quantum. When ``S`` dynamic-threshold
queues with alphas ``alpha_i`` hold every cell of the shared pool and each
receives more than it sends, queue ``i`` settles at ``alpha_i x M / (1 + sum
of alpha_j)``. The quanta set how fast each queue of a level drains, and a
queue held at its threshold admits as many cells as it sends, so of two such
queues with one alpha the one with the larger quantum admits more at the same
occupancy. A queue that filled above its later threshold while its port was
stalled keeps those cells and admits nothing until it has drained below it.

10.3 Dequeue arbiter
--------------------

Each cycle the arbiter picks up to two ports that have a cell ready and a
credit, round robin among ports. A cell that is not the last of its copy is
ready only after its port has read the pointer of the next cell. Two
multicast cells (copy count above one) whose pointers share the two low bits
are never picked in one cycle unless they are the same cell. When every port
is backlogged with cells ready and credits, both dequeue lanes carry a cell on
every cycle.

A dequeue bound holds in a block of at most two ports with one class each, in
which the arbiter can serve every port in the same cycle. There, a port whose
quanta are all at least ``MAX_PKT_CELLS`` and whose oldest unsent packet is
whole sends a cell within 30 cycles (``DEQ_BOUND``), counted from the later of
that packet's last grant and the port's previous dequeue, leaving out cycles
in which the port's credit counter is zero. The bound allows 12 cycles for the
appends and for the queue head to settle, 4 cycles between picks and one step
to restore the deficit, 12 cycles for the removal and the link reads of the
first cell, and one cycle lost to the multicast rule above. Strict priority
and a busy arbiter can hold a port back for longer, so no bound is given for
larger blocks.

11. Same-cycle meetings
=======================

Wherever two requests can meet on one resource in one cycle, the outcome is
listed below.

.. table:: Outcome of same-cycle meetings

   ======================================================  ==========================================================
   Meeting                                                 Outcome
   ======================================================  ==========================================================
   Both lanes decide packets for one queue                 Lane 0 is decided first and lane 1 sees its effect
   Both lanes charge one ingress group or pool             As above, on every counter
   A decision and a dequeue of one queue                   The decision sees dequeues up to its accept cycle only
   Two copies of one cell dequeued together                Both count, the cell is released once
   A release and a grant of the same pointer               The pointer is counted free from the cycle after its
                                                           release and granted from the cycle after that at the
                                                           earliest (``d + 4`` for a last copy dequeued in ``d``)
   Both lanes wait for the last free pointer               The lanes take turns
   A dequeue and an XON crossing on one group              Pause follows the counters after both
   A commit and an enqueue handshake                       Section 9.3
   Two APB writes and a commit                             APB transfers are serial, so they never meet
   ======================================================  ==========================================================

12. Errors
==========

The error cases are listed below. None of them stops traffic.

.. table:: Error cases

   ===================================  =================================================
   Case                                 Outcome
   ===================================  =================================================
   Invalid descriptor                   Dropped with cause INVALID and counted
   Credit return above the limit        Counter saturates, sticky flag per port
   Commit that does not fit             Refused, sticky flag, active set unchanged
   APB access to an unmapped address    PSLVERR, no effect
   APB access during core reset or      PSLVERR, no effect
   initialization
   ===================================  =================================================

13. Observation points
======================

The nets below of ``ick_tm`` are named for verification. Each is a register
output, so its value in a cycle holds the updates made at the end of every
earlier cycle.

.. table:: Observation nets

   =====================  ==========================  ===============================================
   Net                    Width                       Value
   =====================  ==========================  ===============================================
   obs_queue_count        NUM_QUEUES x COUNT_W        ``Q[q]``
   obs_buffer_used        COUNT_W                     ``BUF``
   obs_shared_used        COUNT_W                     ``SH``
   obs_headroom_used      COUNT_W                     ``HR``
   obs_group_shared       NUM_GROUPS x COUNT_W        ``GS[g]``
   obs_group_headroom     NUM_GROUPS x COUNT_W        ``GH[g]``
   obs_desc_used          DCOUNT_W                    ``DESC``
   obs_free_cells         COUNT_W                     Free pointers, those held ready to grant included
   init_done              1                           Initialization has ended
   =====================  ==========================  ===============================================

A decision in cycle ``t + 3`` changes the admission counters from cycle
``t + 4``. A release in cycle ``d + 2`` changes them from cycle ``d + 3``.
``obs_free_cells`` falls in the cycle after a grant handshake and rises from
cycle ``d + 3`` for a cell released in cycle ``d + 2``. In every cycle,
``obs_free_cells`` plus the pointers granted and not yet counted back equals
``NUM_CELLS``.
