=========================
Ickworth-TM Design Review
=========================

1. Findings
===========

The plan was read against the requirements before the RTL was written, by
readers who had no part in it and who reported only faults they could show
with a concrete case. A second reading added cases C1 to C4. Every finding
below was fixed in the plan or the specification before the RTL of its unit
was written. The table gives the failing case, its severity, the fix and the
test or run that covers it.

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
   ====  ========  ==============================================  ==============================================  ============================

The names in the last column are tests of the top-level suite, except R3,
which is covered by the synthesis of the whole block. The unit testbenches
repeat the cases of their own unit (for example the sequence merge of C1 in
the queue manager's suite and the bank steering of R2 in the free-cell
manager's suite).
