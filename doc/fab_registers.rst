11. Registers
=============

11.1 Register map
-----------------

Software reaches the registers through the APB4 port. Every register is 32
bits wide at a word-aligned byte offset, and bits that are not listed read as
zero. The configuration is written live: a field acts on the block from the
second core cycle after its write is served, with no shadow set and no
commit. The access types are defined below.

.. table:: Access types

   ======  ==================================================================
   Access  Behaviour
   ======  ==================================================================
   RO      Read only. A write is ignored and completes without error
   RW      Read and write. A counter is cleared by any write, as its row gives
   RW1C    Read, and each bit written with a one is cleared
   ======  ==================================================================

A write changes only the bytes selected by ``PSTRB``, and a write with
``PSTRB`` all zero changes nothing. A write that selects at least one byte
clears a counter, whatever its data. ``PPROT`` is ignored. An access
completes with PSLVERR, read data zero and no effect when its offset is not
in the map or not word aligned, and while the core is in reset. The reset
column gives the value after a core reset.

The registers are listed below. In the offsets, ``s`` is a source node and
``d`` a destination node (0 to ``NUM_NODES - 1``), ``k`` a link (0 to
``NUM_LINKS - 1``) and ``w`` a word of the sender flow states (0 to
``ceil(NUM_NODES / 16) - 1``). The
offsets do not depend on the size parameters, so an offset that lies beyond
the built size is not in the map.

.. table:: Register map

   =================  ====================  ======  ============  ====================================================
   Offset             Register              Access  Reset         Fields
   =================  ====================  ======  ============  ====================================================
   0x0000             ID                    RO      0x49434602    [31:0] block identifier
   0x0004             STATUS                RO      0             [0] NODE_ACTIVE, [1] NODE_ENABLED
   0x0008             ERROR                 RW1C    0             [0] OUT_OF_WINDOW, [1] NO_CREDIT,
                                                                  [2] LINK_DISCARDED
   0x0010             LINK_UP               RO      ``link_up``   [NUM_LINKS-1:0] ``link_up`` of each link
   0x0014             RX_FLOW_UP            RO      0             [NUM_NODES-1:0] receiver flow of each source is UP
   0x0018 + 0x4 w     TX_FLOW_STATE[w]      RO      0             [2i+1:2i] ``TX_STATE`` of destination 16 w + i,
                                                                  i from 0 to 15
   0x0100             NODE_CONTROL          RW      0             [0] ENABLE
   0x0104             NODE_ID               RW      0             [NODE_W-1:0] number of this node
   0x0108             PEER_ENABLE           RW      all ones      [NUM_NODES-1:0] peer enable per node
   0x010C             LINK_ENABLE           RW      all ones      [NUM_LINKS-1:0] link enable per link
   0x0110             QUANTUM               RW      8             [7:0] grant quantum in cells, at least 4
   0x0114             RATE                  RW      0x200         [9:0] egress rate in 1/256 cell per cycle,
                                                                  at most 512
   0x0118             BUCKET_DEPTH          RW      64            [15:0] rate bucket depth in cells
   0x011C             LOSS_TIMEOUT          RW      4096          [15:0] loss timeout in core cycles
   0x0120             QUIET_TIME            RW      4096          [15:0] quiet time in core cycles
   0x0124             REFRESH_PERIOD        RW      1024          [15:0] refresh period in core cycles, at least 64
   0x0128             STATUS_STEP           RW      32            [15:0] STATUS step in cells, at least 1
   0x0200 + 0x4 s     WEIGHT[s]             RW      1             [7:0] deficit round robin weight of source ``s``
   0x1000 + 0x20 s    RX_DELIVERED[s]       RW      0             [31:0] cells of ``s`` released on a receive lane
   0x1004 + 0x20 s    RX_LOST[s]            RW      0             [31:0] missing heads of ``s`` skipped as LOST
   0x1008 + 0x20 s    RX_STALE[s]           RW      0             [31:0] arrivals of ``s`` dropped as STALE
   0x100C + 0x20 s    RX_DUPLICATE[s]       RW      0             [31:0] arrivals of ``s`` dropped as DUPLICATE
   0x1010 + 0x20 s    RX_OUT_OF_WINDOW[s]   RW      0             [31:0] arrivals of ``s`` dropped as OUT_OF_WINDOW
   0x1014 + 0x20 s    RX_FLOW_DOWN[s]       RW      0             [31:0] DATA and STATUS of ``s`` dropped while its
                                                                  receiver flow was DOWN
   0x1018 + 0x20 s    RX_RESTART[s]         RW      0             [31:0] stored cells of ``s`` dropped when its
                                                                  window was emptied
   0x2000 + 0x10 d    TX_SENT[d]            RW      0             [31:0] transmit cells to ``d`` sent
   0x2004 + 0x10 d    TX_NO_CREDIT[d]       RW      0             [31:0] transmit cells to ``d`` dropped for NO_CREDIT
   0x2008 + 0x10 d    TX_FLOW_DOWN[d]       RW      0             [31:0] transmit cells to ``d`` dropped for FLOW_DOWN
   0x3000 + 0x20 k    LINK_SENT[k]          RW      0             [31:0] words sent on link ``k``
   0x3004 + 0x20 k    LINK_RECEIVED[k]      RW      0             [31:0] words taken from link ``k``
   0x3008 + 0x20 k    LINK_CHECK_ERROR[k]   RW      0             [31:0] words of link ``k`` dropped for a check
                                                                  error
   0x300C + 0x20 k    LINK_HEADER_ERROR[k]  RW      0             [31:0] words of link ``k`` dropped for their header
   0x3010 + 0x20 k    LINK_DISCARDED[k]     RW      0             [31:0] words discarded when link ``k`` went down
   =================  ====================  ======  ============  ====================================================

Each counter wraps, is not changed by a read and is cleared by a write. The
words at ``0x101C + 0x20 s``, ``0x200C + 0x10 d`` and ``0x3014`` to
``0x301C + 0x20 k`` are not in the map.

11.2 Status
-----------

``STATUS.NODE_ENABLED`` is the value of ``NODE_CONTROL.ENABLE``, and
``STATUS.NODE_ACTIVE`` is high once the node has been enabled for
``QUIET_TIME`` cycles (section 3.4). ``RX_FLOW_UP``, ``TX_FLOW_STATE`` and
``LINK_UP`` show the state of the served cycle, as the Ickworth Cell-Fabric
Interface Microarchitecture, section 6, defines it. The sender flow states are
encoded as below.

.. table:: Sender flow state encoding

   =====  ========
   Value  State
   =====  ========
   0      DOWN
   1      INIT
   2      WAIT
   3      UP
   =====  ========

11.3 Configuration rules
------------------------

A write that would leave a field outside its rule completes with PSLVERR and
changes nothing, not even the other bytes it selects. The rule is checked on
the value that the register would hold after the byte strobes are applied.
The rules are listed below.

.. table:: Refused writes

   ==============  ==================================================
   Register        A write is refused when
   ==============  ==================================================
   NODE_ID         ``NODE_CONTROL.ENABLE`` is set, whatever the strobes
   QUANTUM         the new value is below 4
   RATE            the new value is above 512
   REFRESH_PERIOD  the new value is below 64
   STATUS_STEP     the new value is 0
   ==============  ==================================================

The node number can therefore change only while the node is disabled. A
write that clears ``NODE_CONTROL.ENABLE`` and a later write of ``NODE_ID``
renumber a node. A peer whose ``PEER_ENABLE`` bit is clear has both of its
flows held DOWN, and a source whose ``WEIGHT`` is 0 is never granted. The
bit of ``PEER_ENABLE`` for the node's own number has no effect, because the
flow to the own number is never up. The reset values of ``QUIET_TIME`` and
``LOSS_TIMEOUT`` suit a fabric whose maximum delay ``D_MAX`` is below 4,096
cycles.

11.4 Counters and errors
------------------------

Every counter is exact when read while traffic runs. A read returns the count
at the end of one core cycle, the cycle before the one in which the core
domain serves the access, and a clearing write drops exactly the events that
such a read would have returned, so no event is lost or counted twice. The
counts are kept as follows.

* ``RX_DELIVERED[s]`` counts each receive lane handshake of a cell of ``s``,
  and ``RX_LOST[s]`` each skipped head.
* ``RX_STALE[s]``, ``RX_DUPLICATE[s]`` and ``RX_OUT_OF_WINDOW[s]`` count DATA
  cells by the outcome of section 8.2.
* ``RX_FLOW_DOWN[s]`` counts each DATA cell and each STATUS without INIT from
  ``s`` that is dropped because the receiver flow of ``s`` is DOWN.
* ``RX_RESTART[s]`` adds the number of stored cells dropped each time the
  window of ``s`` is emptied, by a STATUS with INIT, a peer disable or the
  node leaving the active state.
* ``TX_SENT[d]``, ``TX_NO_CREDIT[d]`` and ``TX_FLOW_DOWN[d]`` count each
  transmit lane handshake to ``d`` by its outcome (section 7.1).
* ``LINK_SENT[k]`` counts each handshake on the link transmit port,
  ``LINK_RECEIVED[k]`` each word taken on the link receive port, and
  ``LINK_CHECK_ERROR[k]``, ``LINK_HEADER_ERROR[k]`` and ``LINK_DISCARDED[k]``
  the words dropped for the reasons of sections 8.1 and 4.5.

The sticky flags of ``ERROR`` are set by the events below and stay set until
software writes a one to them. A flag whose event occurs in the cycle that
its clearing write takes effect stays set, so no event is missed.

.. table:: Sticky errors

   ==============  ====================================================
   Flag            Set by
   ==============  ====================================================
   OUT_OF_WINDOW   a DATA cell dropped as OUT_OF_WINDOW
   NO_CREDIT       a transmit cell dropped for NO_CREDIT
   LINK_DISCARDED  a word discarded when its link went down
   ==============  ====================================================

11.5 Resets and access timing
-----------------------------

A core reset returns the configuration, the counters and the error flags to
their reset values, and so disables the node. An access that the core domain
answers at or before the first rising edge of ``clk`` at which ``rst_n`` is
low completes normally, because the registers are reset from the registered
copy of ``rst_n``. Every other access in flight, and every access made while
``rst_n`` is low, completes with PSLVERR. The first access after ``rst_n``
rises is served normally. An APB reset alone leaves every register unchanged
(section 3.3).
