==============================
Ickworth-TM Microarchitecture
==============================

1. Structure
============

The block is built from seven units around one core clock. The enqueue path
runs from the admission pipeline through the free-cell manager and the
multicast unit into the queue manager. The egress path runs from the egress
scheduler through the queue manager and back through the multicast unit to the
free-cell manager and the counters. Lossless accounting sits beside the
admission pipeline, and the registers unit configures and observes every
unit. The only other clock is the APB clock, which drives the APB4 slave
alone.

.. code-block:: text

                      +----------------+  rec   +----------------+  cmp
   s_enq[1:0] ------->|   admission    |------->|   free cells   |-------+
   m_dec[1:0] <-------| (5-cycle pipe) |        | grant engines  |       |
                      +-------+--------+        +---+-------+----+       v
                              | ll         m_grant  |       | lnk_wr  +----------+
                      +-------+--------+  <---------+       |         | multicast|
   m_pause <----------|   lossless     |                    |         | refcount |
                      +----------------+                    v         +----+-----+
                              ^ rel                   +-----------+  app   |
                              +-----------------------| queue     |<-------+
                                                      | manager   |        ^ rel
                      +----------------+  q_ready,rm  +-----+-----+        |
   s_credit --------->|    egress      |<------------------+  lnk_rd       |
   m_deq[1:0] <-------| SP over DWRR   |-------------------------------------+
                      +----------------+       deq
   APB4 (pclk) <----->  registers  -----> cfg_* to every unit

The units and what each owns are listed below.

.. table:: Units

   ==================  ===================  ==========================================================
   Unit                Module               Owns
   ==================  ===================  ==========================================================
   Admission           ick_admission        Decision pipelines, queue, buffer, shared-pool and
                                            descriptor counters, arrival sequence numbers, enqueue ready
   Lossless            ick_lossless         Ingress group counters, headroom pool, XOFF state, pause
   Free cells          ick_free_cells       Free-pointer banks, exact free count, record FIFOs, the
                                            two grant engines and their cell-link writes
   Multicast           ick_multicast        Copy expansion into appends, reference counts, the
                                            release stream
   Queue manager       ick_queue_manager    Descriptor pools, sub-queues, head caches, departure
                                            sequence numbers, cell link memory
   Egress              ick_egress           Port credits, port engines, strict priority over DWRR,
                                            the two-lane dequeue arbiter
   Registers           ick_registers        APB4 slave and crossing, shadow and active configuration,
                                            commit check, drop counters, watermarks, status
   ==================  ===================  ==========================================================

Shared encodings and widths are in ``ick_defs.vh`` and ``ick_params.vh``.
Every RAM is an ``ick_ram_1r1w`` and every crossing an ``ick_sync``.

2. Enqueue path
===============

2.1 Admission pipeline
----------------------

Both lanes run one pipeline in lockstep. The stages are listed below.

.. table:: Admission stages

   =====  ========  ================================================================
   Cycle  Stage     Work
   =====  ========  ================================================================
   t      Accept    Handshake and descriptor registered
   t+1    Snapshot  Validity, bitmap to queues, every setting taken from one active set
   t+2    Prepare   Limits and shift amounts, destination count, group limits
   t+3    Decide    Counters read, both lanes decided, counters and sequence numbers updated
   t+4    Record    Admitted records to the grant engines, drop events to the registers
   t+5    Output    Decision presented
   =====  ========  ================================================================

The decide stage is a one-cycle loop, because its counters feed the next
cycle's decisions. To close it at 2.5 ns the counters that feed compares are
kept as free space, the compares are carry-save, the next value of every
counter is computed beside the compares, and the decisions only select. Lane 1
is evaluated for every combination of lane 0's effect on the counters it
reads, and lane 0's final admit bits and pool charge pick the result. Releases
enter the same next-value logic, so no counter has a second update path.

The ingress group checks are made by the lossless unit in the decide cycle
from the group counters and the limits of the packet's snapshot, and the final
charges come back to it in the same cycle.

2.2 Record credits
------------------

Every accepted packet holds a credit for a slot in its lane's 16-entry record
FIFO until it is dropped or its record leaves the FIFO. Enqueue ready is the
presence of a credit, so the pipeline never stalls after the accept stage.

While any priority is lossless, the snapshot stage marks a lossy packet whose
lane has 8 or more credits taken. The mark is carried through the prepare
stage in a flop, and the decide stage drops the packet with cause LANE after
the buffer check and before the descriptor check. The flop only masks the
pass term of its lane and selects the cause, so the decision keeps its five
cycles. Lossy packets can then take at most 11 credits of a lane, which keeps
ready high for the lossless packets behind them.

2.3 Grant engines
-----------------

The free-cell manager keeps free pointers in four banks selected by the low
two pointer bits, each a FIFO in a 1R1W RAM, and takes two releases a cycle,
into one bank if need be. Each lane's grant engine pops one pointer per cycle,
drives its grant stream and writes the link of the packet's previous cell
into the cell link memory. The link memory has one write port per bank, so a
new pointer is always taken from a bank other than that of the other lane's
pending link write. When free pointers remain in one bank only, one lane waits
and the lanes take turns. A completed packet is handed to the multicast unit.

3. Queues
=========

3.1 Descriptors and sub-queues
------------------------------

A queue is a linked list of descriptors, one per stored packet copy. There are
two descriptor pools, each with one write port, and the two appends of a cycle
always go to different pools. Each queue is split into four sub-queues, one
per origin lane and pool, so that every sub-queue receives its packets in
sequence order: a lane completes its packets in decision order, while a long
packet on one lane can complete after newer packets of the same queue on the
other lane. The departure sequence number of the queue picks which of the four
cached heads leaves next.

Each sub-queue ends in an empty descriptor, so an append is a single write of
the tail slot with a freshly popped descriptor as its successor. Each pool RAM
is kept as two copies written together, one read by each removal port, so the
two removals of a cycle can fall in one pool. The free list of each pool takes
two returns per cycle.

3.2 Memories
------------

The memories at product size are listed below. Depths scale with the cell
count.

.. table:: Memories at product size

   ==================  ===============  ===================================  ===========================
   Memory              Unit             Depth x width                        Accesses per cycle
   ==================  ===============  ===================================  ===========================
   Free pointers       Free cells       4 banks, 32,768 pointers in all      2 pushes, 2 pops
   Cell links          Queue manager    4 banks x 8,192 x 15                 2 writes in two banks, 4 reads
   Descriptors         Queue manager    2 pools x 2 copies x 16,384 x 64     1 write, 2 reads per pool
   Descriptor lists    Queue manager    2 pools                              1 pop, 2 pushes per pool
   Reference counts    Multicast        4 banks x 8,192 x 5                  2 read-modify-writes
   Drop counters       Registers        128 queues x 8 causes x 32           accumulators flushed by RMW
   ==================  ===============  ===================================  ===========================

3.3 RAM wrapper
---------------

Every memory is an ``ick_ram_1r1w`` with one write and one read port. The
result of a read depends on when the entry was last written, as listed below.

.. table:: Read results of ick_ram_1r1w

   ==========================================  =============================================
   Last write to the entry                     Read data, in the cycle after rd_en
   ==========================================  =============================================
   In an earlier cycle than the read           The written data
   In the same cycle as the read               Undefined (X in simulation)
   ==========================================  =============================================

Read data holds until the next read. Callers forward same-cycle collisions
themselves. The simulations use a flop array. With ``ICK_USE_MACROS``
defined (synthesis, lint, elaboration and the gate-level test) every array
of more than 4,096 bits is tiled from ``fakeregfile_64x64`` macros of
64 words of 64 bits, each with a per-bit write mask. The platform's 128-word
register file is not used. Its own M4 supply straps end 0.024 um from some of
its pins, where ASAP7 asks for 0.072 um, and the router cannot clear these
spacing faults. The 64-word macro keeps 0.072 um.

An entry of at most 32 bits shares a macro word with others. The number of
entries in a word is the largest power of two not above 64 divided by the
width, so the entry's slot is the low address bits and no divide is needed.
A write sets only its own slot through the write mask, with no
read-modify-write. The power of two gives the reference counts 8 slots a
word instead of 12. The macros of each memory are listed below, for both
sizes.

.. table:: Register-file macros

   ======================  ===========  ==============  ==================  ==================
   Memory                  Entry bits   Entries a word  Macros, 32,768      Macros, 4,096
                                                        cells               cells
   ======================  ===========  ==============  ==================  ==================
   Cell links              15 / 12      4               4 x 32              4 x 4
   Reference counts        5 / 5        8               4 x 16              4 x 2
   Free-pointer pairs      26 / 20      2               4 x 32              4 x 4
   Descriptor free lists   14 / 11      4               4 x 32              4 x 4
   Descriptors             64 / 58      1               4 x 256             4 x 32
   Drop counters           256          1               8                   8
   ======================  ===========  ==============  ==================  ==================

``make synth`` counts 1,480 macros (339,400 um2) at 32,768 cells and 192
macros (44,030 um2) at 4,096 cells.

The write enable, address, data and mask are registered inside the wrapper,
so a write reaches the macros one cycle after wr_en. The address, data and
mask registers are copied once for every group of up to 16 macros, and each
macro row has its own enable register, so no register drives more than 16
macro pins. The copies carry the ``keep`` attribute to stop synthesis from
joining them. These registers have no reset. They load wr_en on every cycle,
and the units hold wr_en low in reset, so no write reaches a macro after the
first cycle of reset.

Hold at the BC corner is set by the macro write pins, whose library hold
time is 50 ps and whose clock pins carry no latency of their own, so clock-tree
synthesis places each on its own leaf buffer like a flop. Synthesis joins the
enable registers of the two descriptor copies, so an enable net reaches a
macro in each copy, and the global-route estimate gives these long nets more
delay than their routed wires have. Hold repaired to a 30 ps margin on the
estimate left -3.28 ps on one such path once routed. The layout therefore
times hold again on the extracted wires after detailed routing, adds hold
cells where an end is below 5 ps and routes the changed nets again
(``make pnr``). Those cells can take the last setup slack of the input paths
from ``s_credit``, which carry long hold chains because their ports' hold
budget is short against the clock tree. When setup is negative after them,
setup is repaired once more on the extracted wires, keeping every hold cell,
and the changed nets are routed again.

The macros are taken to return X under the write mask, and the stored bits
elsewhere, when a read meets a write to the same word, because a 1R1W
register file has separate read and write bitlines. The model in
``syn/models`` behaves this way, and the wrapper relies on nothing more. A
read of the entry whose write is landing is answered from the wrapper's
copy of that write. A read of another entry of the same word takes its bits
from the macro. In simulation, a read of the entry written in the same cycle
returns X, as the flop array does, although the macros would return the old
data. A unit that fails to forward a collision therefore still shows X.

The read address pins are driven by rd_addr directly, and each row's read
enable by rd_en and a one-hot decode of the row bits. A register on the
read address would add a cycle of read latency that the units do not allow,
so this net is left to the buffers placed by synthesis and layout. The
one-hot row and slot selects are registered with the read, so the read data
is an AND-OR of the macro outputs under these selects, followed by the
forward select, in the cycle after the macro's clock-to-output delay.

4. Egress path
==============

Each port has a credit counter and a port engine, which holds the packet
being sent and one packet picked ahead. The port's scheduler picks a ready
queue by strict priority over deficit round robin levels when the engine has
room, the port holds a credit, and the queue manager has had time to show the
next head of the queue removed last. The engine then removes the head through
one of the two removal ports. The engine then walks the copy's cells, reading each next pointer from
the link memory before the cell is offered, so a cell is never sent before its
successor is known. The dequeue arbiter picks up to two ports per cycle with a
ready cell and a credit, round robin, and never two different multicast cells
of one reference-count bank.

A dequeued cell reaches the multicast unit, which counts the departure of a
multicast cell in its bank and, on the last copy, releases the cell. Unicast
cells take the same two cycles. The release stream updates the admission and
lossless counters and returns the pointer to the free-cell manager in one
cycle.

5. Registers
============

The APB4 slave runs on the APB clock and passes each transfer to the core
through a level request and acknowledge pair of synchronizers, holding PREADY
low until the core answers. Settings that affect admission are written to a
shadow set and copied to the active set by a commit after the commit check.
Drop events are counted in small accumulators that are flushed into a RAM, so
every counter is exact when read.

6. Flow control inside the block
================================

Every hand-off between units is of one of two kinds, listed below.

.. table:: Internal hand-offs

   ============================  ====================================================
   Path                          Kind
   ============================  ====================================================
   Admission to grant engines    Credit: enqueue ready reserves a record FIFO slot
   Grant engines to multicast    Valid and ready: a lane holds its completion
   Multicast to queue manager    Valid and ready: the queue manager takes two when
                                 both pools can
   Queue manager to egress       The egress removes only a ready queue
   Egress to multicast           Fixed latency, always taken
   Release stream                Fixed latency, always taken
   ============================  ====================================================

7. Resets
=========

Both resets are registered on entry. The core reset is registered once for
each unit, and each unit is reset from its own copy, which is placed beside
it. Every reset path inside the block is therefore an ordinary timed path,
and layout buffers each unit's tree on its own. The copies carry a keep
attribute so that synthesis does not join them. They are listed below.

.. table:: Core reset copies

   ==========================  ==================  ===========================================
   Copy                        Unit reset          Ports masked by the copy
   ==========================  ==================  ===========================================
   admission_rst_n_reg         ick_admission       ``s_enq_ready``, ``m_dec_valid``
   lossless_rst_n_reg          ick_lossless        ``m_pause``
   free_cells_rst_n_reg        ick_free_cells      ``m_grant_valid``
   multicast_rst_n_reg         ick_multicast
   queue_manager_rst_n_reg     ick_queue_manager
   egress_rst_n_reg            ick_egress          ``m_deq_valid``
   registers_rst_n_reg         ick_registers
   ==========================  ==================  ===========================================

The units enter and leave reset one cycle after the port. The control
outputs are masked by the copy of the unit that drives them, so they fall at
the first edge at which ``rst_n`` is low. A credit returned in the first
cycle after ``rst_n`` rises finds the egress still in reset. It is held at the
top level and passed on in the next cycle in which its port has no credit
pulse, so no credit is lost, and at all other times ``s_credit`` reaches the
egress as it arrives.

The APB reset is registered on entry in the APB clock domain, and the APB
slave and its synchronizers are reset from that copy. At the first edge at
which ``presetn`` is low the slave neither starts nor completes a transfer.
PREADY and PSLVERR therefore fall at that edge, and no request raised then
reaches the core. The request payload (address, write data, strobes and
direction) is not reset and is loaded only when a transfer starts. A request
that the core has begun to take before an APB reset clears ``req`` is
therefore sampled whole, and the next transfer cannot start until the slave's
settle count has run out after the reset. The request synchronizers in the core domain carry no
reset, so the core can answer every request while it is in reset.

8. Unit size
============

The flops and cells of each unit are listed below. The product-size columns
come from ``make synth-unit``, which synthesizes one unit alone at product
size on the ASAP7 RVT slow-corner libraries at 2.5 ns. Cells include the
register-file macros, which are also counted on their own. The layout-size
column counts the flops of each unit instance in the netlist that the layout
build of ``make synth`` writes, because the unit build has no layout size.

.. table:: Flops and cells per unit

   ==================  ==============  ==============  ==============  ==============
   Unit                Cells,          Flops,          Macros,         Flops,
                       product         product         product         layout
   ==================  ==============  ==============  ==============  ==============
   ick_admission               66,420          10,731               0           9,579
   ick_lossless                48,653           4,858               0           4,045
   ick_free_cells              55,042          15,134             128          14,151
   ick_multicast               10,452           2,372              64           2,225
   ick_queue_manager          336,386          60,498           1,280          47,216
   ick_egress                  34,406           5,776               0           5,466
   ick_registers              138,520          30,213               8          27,124
   ==================  ==============  ==============  ==============  ==============
