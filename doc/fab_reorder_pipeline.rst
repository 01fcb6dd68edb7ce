=================
Reorder pipeline
=================

1. Design
=========

The reorder unit ``ick_fab_reorder`` keeps one window of ``WINDOW`` cells per
source. Each cycle it classifies up to two arrivals, stores the cells that
fit, releases up to two cells in sequence order on the receive lanes, skips
at most one missing head that has timed out, and empties at most one window
on a flush. Every change to a window is made in one cycle, the update cycle,
against the window state held in flops at the start of that cycle. Arrivals,
releases, skips and flushes of one source can all meet in that cycle, and
section 6 gives the outcome of each meeting.

The window state of every source is kept in flops. The stored cells are kept
in the slot RAM, which is written through a stash and read two stages after
the release choice. The state of one source is listed below.

.. table:: Window state per source

   ===============  ==========  ===================================================
   Register         Width       Content
   ===============  ==========  ===================================================
   expected         16          Sequence number of the head
   occupancy        WINDOW      One bit per slot, set while the slot holds a cell
   stored           OCC_W       Cells held in the window
   known            16          Known-sent boundary: every number older than it is
                                known to have been sent
   armed            1           The loss timer runs
   arm_time         TIME_W      Free-running cycle count when the timer was armed
   mark             16          The known-sent boundary when the timer was armed
   expired          1           The timer has run for ``cfg_loss_timeout`` cycles
   ===============  ==========  ===================================================

A cell of sequence number ``s`` occupies slot ``s mod WINDOW``. The slot RAM
holds ``NUM_NODES x WINDOW`` entries of payload and end-of-packet mark in four
banks. Bank ``s[1:0]`` holds the slot at address ``{source, s[WINDOW_W-1:2]}``,
so consecutive numbers of one source are in different banks. Each bank is one
``ick_ram_1r1w`` instance of ``NUM_NODES x WINDOW / 4`` entries.

2. Stages
=========

An arrival, a release and a skip each pass the stages below. The cycle of each
stage is given relative to the cycle ``a`` in which an arrival is taken, the
cycle ``p`` in which a release is chosen and the cycle ``k`` in which a skip
is made.

.. table:: Stages

   =====  ==========  ============================  ==============================
   Stage  Cycle       Reads                         Writes
   =====  ==========  ============================  ==============================
   A      a           arrival bus, expected,        occupancy bit, stored, known,
                      occupancy bit of the slot,    stash entry, drop event
                      ``rx_flow_up``, flush register
   W      a + 1 on    stash head of each bank       RAM bank, stash
   H      every       expected, occupancy           head bits (4 per source)
   P      p           head bits, previous P and K,  expected, occupancy bits,
                      flush register, output room   stored, pick register
   R      p + 1       pick register, stash          RAM read, forward register
   D      p + 2       RAM read data, forward reg.   output queue
   O      p + 3 on    output queue                  receive lanes, release event
   T      every       armed, arm_time, expired,     expired, skip want,
                      expected, mark, head bits     skip candidate
   K      k           skip candidate, expected,     expected, armed, skip event
                      occupancy, arrival bus
   F      f           flush register                occupancy, stored, known,
                                                    loss state, flushed event
   =====  ==========  ============================  ==============================

Stages A, P, K and F are the update cycle. They all read the window state as
it is at the start of the cycle and their writes take effect together at its
end.

Stage A classifies each arrival of source ``S`` with
``d = seq - expected[S] (mod 2^16)`` in the order below. The first rule that
matches applies.

.. table:: Arrival classification

   ====  ==========================================  ====================
   Rule  Condition                                   Outcome
   ====  ==========================================  ====================
   1     ``rx_flow_up[S]`` low                       drop FLOW_DOWN
   2     ``d < WINDOW`` and the slot is free         stored
   3     ``d < WINDOW`` and the slot is held         drop DUPLICATE
   4     ``d >= 2^15``                               drop STALE
   5     otherwise                                   drop OUT_OF_WINDOW
   ====  ==========================================  ====================

A stored arrival sets its occupancy bit, adds one to ``stored`` and moves
``known`` to ``seq + 1`` when that is newer. Every drop gives one ``drop_*``
event with its cause in the cycle after A. Every stored cell enters the
stash of its bank at the end of A.

Stage H reads, for every source, the occupancy bits at ``expected`` to
``expected + 3``. It selects two aligned groups of four bits by
``expected[WINDOW_W-1:2]`` and shifts them by ``expected[1:0]``, so no search
over the map is made. The four bits are registered as the head bits.

Stages T and K form the loss timer (section 5). Stage F takes a flush that
the credit scheduler gave in the cycle before (the flush register), and the
``sent_*`` bus is registered in the same way before it moves ``known``.

3. Release choice
=================

The head bits that stage P uses were read in the cycle before, so P first
corrects them. For source ``S`` the corrected bits are the head bits shifted
down by the cells that P released and the skip that K made for ``S`` in the
cycle before (at most two places), and they are zero when F flushed ``S`` in
the cycle before. Bits that the cycle before set are not seen until the next
cycle. The corrected bits can therefore miss a stored cell for one cycle but
never show a cell that is not stored. A release or skip in cycle ``p - 1`` thus
lets the next cells of its source, when they were stored by cycle ``p - 2``,
be chosen in cycle ``p``.

Stage P then chooses up to two cells, in round-robin order from a pointer
that moves past the last source chosen:

1. The first source ``S1`` whose head is present (corrected bit 0 set) and
   that is not being flushed in this cycle. When its next cell is present too
   (bit 1 set), both are chosen, ``expected`` and ``expected + 1``, which lie
   in different banks.
2. Otherwise the next source ``S2`` in round-robin order whose head is present,
   that is not being flushed, and whose head bank differs from that of
   ``S1``. Its head is chosen as the second cell.

The choice is made only when the output queue has room for one more pair
after the pairs already in stages R and D. Each chosen source has its
``expected`` raised by the cells chosen, their occupancy bits cleared and
``stored`` lowered. Both chosen cells are read in R, one per bank, so no bank
is read twice.

Stage R issues the read of each chosen cell to its bank and looks up the same
bank's stash for the address. Stage D takes the RAM data, or the newest
matching stash entry when R found one, and appends the pair to the output
queue, with the earlier cell on lane 0.

4. Slot RAM writes and the stash
================================

Each bank has a stash of eight entries, a first-in first-out queue of address,
payload and end-of-packet mark. Every stored arrival is appended to the stash
of its bank at the end of A, so two arrivals in one bank in one cycle append
two entries. In every cycle, each bank with a non-empty stash writes its
oldest entry to the RAM and removes it. A cell therefore reaches its bank no
earlier than ``a + 1``.

``arrival_ready`` is registered. It is high in a cycle only when every stash
will hold at most six entries at the start of that cycle, so the two arrivals
of that cycle can never overflow a stash. The stash never drops a cell.
Each bank writes one entry per cycle, twice the average load of two arrivals
spread over four banks. Random arrivals still put both cells of a cycle in
one bank a quarter of the time. With four entries this held
``arrival_ready`` low on about 2% of cycles at full load, which kept the
receive lanes below the rate target of the specification's section 13, so
the stash is eight entries deep. Arrivals that keep to one bank for many
cycles, such as two flows sent in step with equal numbers, still fill a
stash and hold ``arrival_ready`` low for part of the time.

Forwarding covers the two cases in which the RAM cannot return a stored cell.
A cell whose write is still in the stash is read from the stash, and so is a
cell whose write is made in the same cycle as the read, because the entry is
still in the stash during its write cycle. Several entries of one address can
be in a stash at once (a flushed cell and a later cell of the same slot, for
example), and the newest of them is forwarded. Entries of a flushed window are
still written to the RAM. Every later write of the same address is queued
behind them, so the RAM always ends with the newest cell.

A chosen cell was stored in cycle ``p - 2`` or earlier, because stage H reads
the occupancy map a cycle after it was written. Its entry has therefore been
appended to the stash before R looks it up.

5. Loss timing
==============

Each source has one loss timer. ``known`` follows the known-sent boundary: a
stored arrival moves it to ``seq + 1`` and the ``sent_*`` bus moves it to the
reported sent count, each only when the new value is newer. Every number
older than ``known`` is known to have been sent, because a later cell is or
was stored or the sender has reported it sent. A 16-bit free-running counter
``now`` gives the time.

A sent count given in the cycle of a flush is taken after the flush. The
credit scheduler must therefore give no sent count of the old flow in the
flush cycle or later, because such a count would arm the timer with a mark
that the new flow never reaches.

Stage T updates the timer of every source in every cycle, in this order:

1. A flush clears ``armed`` and ``expired`` and sets ``known`` to ``expected``.
2. When the timer is not armed, or it is armed and ``expected`` is no longer
   older than ``mark``, the timer is armed again if ``known`` is newer than
   ``expected``, with ``arm_time = now``, ``mark = known`` and ``expired``
   cleared. Otherwise it is disarmed.
3. An armed timer with ``now - arm_time >= cfg_loss_timeout`` sets
   ``expired``. The flag holds, so a timer left armed for more than 2^16
   cycles does not appear to restart.

A source wants a skip when its timer is expired, ``expected`` is older than
``mark``, and its head bit is clear. Stage T chooses one such source in
round-robin order as the skip candidate for the next cycle. Stage K skips the
candidate's head when, in that cycle, the timer is still expired,
``expected`` is still older than ``mark``, the head's occupancy bit is clear,
no arrival of that source carries the head's number, and the source is not
being flushed. The skip raises ``expected`` by one and gives a ``skip_*``
event in the next cycle. At most one skip is made per cycle in the unit.

A number ``n`` that became known in cycle ``t`` is covered by a timer armed
in cycle ``t + 1`` or later, because ``mark`` holds the boundary at arming.
It is therefore never skipped before ``t + 1 + cfg_loss_timeout``. When the
timer was already running with an older mark, it is armed again within
``cfg_loss_timeout + 3`` cycles of ``t``. With one missing head and no other
source waiting to skip, ``n`` is skipped by ``t + 2 x cfg_loss_timeout + 5``.
Every other missing head of the window older than ``n``, and every skip of
another source chosen first, adds at most one cycle.

6. Meetings in one cycle
========================

The table below gives the outcome when events of one source meet in one
update cycle. Two events of different sources never interact, except that
they share the banks, the output queue and the single skip per cycle.

.. table:: Events of one source in one cycle

   ======================================  ============================================================
   Events                                  Outcome
   ======================================  ============================================================
   Two arrivals of one slot                Lane 0 is classified first. When it is stored, lane 1 is a
                                           DUPLICATE.
   Two arrivals of one bank                Both are stored when they qualify. Both enter the stash, lane
                                           0 first.
   An arrival and a release                The arrival is classified before the release. A number that
                                           is released in this cycle is a DUPLICATE.
   An arrival of the head and a skip       The skip is not made and the arrival is stored. The timer
                                           stays expired, and the next head is checked from the next
                                           cycle.
   Another arrival and a skip              The arrival is classified against ``expected`` before the
                                           skip. With credits obeyed this equals the classification
                                           after it.
   An arrival and a flush                  The arrival is classified as though the window were empty,
                                           with ``expected`` unchanged. A stored cell stays in the
                                           window and is not counted in the flush.
   A release and a flush                   The source is not chosen. Cells chosen in earlier cycles are
                                           delivered.
   A skip and a flush                      The skip is not made.
   A release and a skip                    Cannot meet. A release needs the head present and a skip
                                           needs it missing.
   A sent count and any other event        ``known`` takes the newest of its value, the stored arrivals
                                           and the sent count.
   A sent count and a flush                ``known`` is set to ``expected`` first, then moved by the
                                           sent count and the stored arrivals.
   ======================================  ============================================================

With credits obeyed, an arrival of source ``S`` has ``seq`` older than
``freed[S] + WINDOW``, and ``freed[S]`` is never newer than ``expected[S]``,
because the credit scheduler counts a release at the lane handshake. An
arrival therefore fits the window before the releases and the skip of its
cycle whenever it fits after them.

7. Receive lanes
================

The output queue holds four pairs. Its oldest pair drives the receive lanes:
lane 0 carries the earlier cell and lane 1 the later one, or nothing. Each
lane is a valid/ready stream whose valid, source, end-of-packet mark and
payload hold until its own handshake. The next pair is presented only after
every cell of the oldest pair has been taken. Lane 1 can therefore be valid
while lane 0 is not, once lane 0 has been taken alone. The consumer must not
take lane 1 in a cycle in which lane 0 is valid and not taken
(``m_rx_ready[1]`` high only with ``m_rx_ready[0]`` high), so that two cells
of one source in one pair leave in order. A consumer that drives one ready for
both lanes meets this rule.

Every handshake gives one ``release_*`` event in the next cycle. With the
lanes always ready, a cell that arrives in sequence order, with no other cell
waiting, is on its lane in cycle ``a + 5`` (A, H, P, R, D, then the output
queue).

8. Pipeline model
=================

The stages of this section are modelled cycle by cycle in Murphi
(``formal/fab/ick_fab_reorder_pipeline.m``) and checked with Rumur. One rule is
one clock cycle of the unit: it takes up to two arrivals and the lane readies
as parameters and applies stages A, K, P, R, D, O, H, T, W and F in the order
given here. Further rules, between cycles, stand for the credit scheduler (a
flush with a restart, a flow going down, a sent count) and for a loss timer
that expires at any time after arming, which covers every timeout value. The
model sizes are listed below.

.. table:: Model sizes

   ==========================  ========  =======================================
   Size                        Model     Unit at product size
   ==========================  ========  =======================================
   Sources                     2         32
   Window                      4         256
   Sequence numbers            mod 16    mod 2^16
   Banks                       4         4
   Stash entries per bank      2         8
   Output queue pairs          2         4
   Flushes per run             1         any
   ==========================  ========  =======================================

A cell carries its own number as payload, so a wrong slot, a RAM word read
while it is written, or a missing forward is seen as a wrong payload. The
model checks that every cell leaves in order and once (the cells of a source
stand oldest first from the lanes back to the pick register, all older than
``expected``), that the payload read is the cell's own, that no skip takes a
stored cell and no release a free one, that the stored count matches the
map, that every held slot is within the credits, that no arrival within the
credits is OUT_OF_WINDOW, that no stash overflows, and that no bank is read
twice in a cycle. A liveness property states that from every state the unit
can drain. ``formal/fab/run_pipeline_model`` generates the
verifier, compiles it and fails unless Rumur reports no error.

Numbers of each source are moved back by a multiple of the window whenever
``freed`` passes one, which changes no outcome and keeps the state space
small. Repeated and stale arrivals are left out of the model, because stage A
drops them without a change of state. The sent count and flow-down rules are
switched off in the runs below (``SENT_COUNTS`` and ``FLOW_DOWN``), so
``known`` moves by stored arrivals only and every flush comes with a restart.

The findings and decisions of the model are listed below.

.. table:: Model findings

   ====  ==========================================================  ==========================================
   Id    Finding                                                     Decision
   ====  ==========================================================  ==========================================
   M1    A sent count of the old flow that reaches the unit in the   The flush cycle takes the sent count after
         flush cycle moves ``known`` past ``expected`` of the new    the flush, and the credit scheduler gives
         flow, and the timer later skips a number that the new       no sent count of the old flow in the flush
         flow never sent.                                            cycle or later (section 5).
   M2    Skips free credits at once while the cells chosen before    The model keeps numbers modulo 16 rather
         them are still in the output queue, so numbers in flight    than 8, so that ``newer`` stays exact over
         span up to twice the window.                                twice the window. The unit is unchanged.
   ====  ==========================================================  ==========================================

The runs are listed below. They were made on a shared machine with a load of
about 50 on 8 cores, where none of them finished within five minutes. No run
has yet covered the whole state space, so the model is not a pass, and the
unit testbench and the proof of the unit carry the checks meanwhile. With
one pair in the output queue a pick waits until the pair before it has
left, so that run leaves out the correction of the head bits by the picks
of the cycle before.

.. table:: Model runs

   ===========================  ============  ============  ==============================
   Configuration                States        Time          Result
   ===========================  ============  ============  ==============================
   As in this file              4.05 million  1,500 s       No error. Stopped at the time
                                                            limit with 0.4 million states
                                                            queued: undecided
   As in this file, output      3.42 million  900 s         No error. Stopped at the time
   queue of one pair                                        limit with 0.15 million states
                                                            queued: undecided
   An earlier form with a       4.9 million   700 s         No error. Stopped with 0.37
   sender rule, repeats, stale                              million states queued:
   arrivals, sent counts and                                undecided
   flow down
   ===========================  ============  ============  ==============================
