.. ============================================================================
.. interface_registers.rst : register map and interrupts
.. ============================================================================

12 Registers
============

12.1 Map
--------

Registers are 32 bits wide at 4-byte aligned addresses. Bits not listed read
as zero and ignore writes. ``pstrb`` is honoured per byte. The reset values
run the block with eight ports of 50 Gb/s. The following table lists the
configuration and status registers.

=======  ======================  ====  ============  ==========================
Offset   Name                    Acc   Reset         Description
=======  ======================  ====  ============  ==========================
0x0000   ID                      RO    0x464C0100    Block identifier.
0x0004   CARD                    RO    card_id       Card number strap [6:0].
0x0010   IRQ_STATUS              W1C   0             Interrupt status, 12.3.
0x0014   IRQ_ENABLE              RW    0             Interrupt enable, 12.3.
0x0100   ADM_VOQ_LIMIT[c]        RW    4,096         [16:0] pages per VOQ of
         (c = 0 to 7, step 4)                        class c.
0x0120   ADM_POOL_LIMIT[c]       RW    ext. pages    [16:0] pages of class c.
0x0140   ADM_RESERVE             RW    80            [16:0] free-page reserve.
0x0144   SEAL_WAIT               RW    32            [15:0] cycles.
0x0148   CTRL_WAIT               RW    64            [15:0] cycles a control
                                                     entry may wait for more.
0x014C   REFRESH_INTERVAL        RW    32,768        [19:0] cycles per sweep.
0x0150   LINK_MASK               RW    0xFF          [7:0] links enabled.
0x0154   REACH_AGING             RW    8,192         [19:0] cycles.
0x0158   CELL_LIFETIME           RW    4,096         [19:0] cycles, the
                                                     fabric's cell lifetime.
0x015C   HOLE_TIMEOUT            RW    1,024         [15:0] cycles.
0x0160   PORT_RATE[p]            RW    682,667       [23:0] line bytes per
         (p = 0 to 7, step 4)                        cycle, 16 fraction bits.
0x0180   CREDIT_MARGIN           RW    4             [5:0] in 1/64.
0x0184   EGQ_PORT_LIMIT          RW    P / 4         [12:0] pages.
0x0188   EGQ_GLOBAL_LIMIT        RW    P - P / 8     [12:0] pages.
0x018C   EGQ_COMPLETE_RESERVE    RW    P / 16        [12:0] pages.
0x0190   ACTIVE_FLOW_LIMIT       RW    see below     [10:0] flows per port.
0x01A0   CLASS_QUANTUM[c]        RW    8             [15:0] cells, classes
         (c = 0 to 5, step 4)                        0 to 5.
0x01B8   FLOW_QUANTUM            RW    9,216         [15:0] bytes.
0x01BC   ACTIVE_QUANTUM          RW    64            [15:0] cells.
=======  ======================  ====  ============  ==========================

A register written with a value outside its field is truncated to the field.
Some reset values follow the build. ``ADM_POOL_LIMIT`` resets to the number of
external pages. P is the number of egress buffer pages, and
``ACTIVE_FLOW_LIMIT`` resets to (P - P / 8) / (8 x 40), with every division
rounded down. The following table gives the values of both builds.

======================  ==========  =============
Register                Full build  Reduced build
======================  ==========  =============
ADM_POOL_LIMIT[c]       65,536      4,096
EGQ_PORT_LIMIT          1,024       256
EGQ_GLOBAL_LIMIT        3,584       896
EGQ_COMPLETE_RESERVE    256         64
ACTIVE_FLOW_LIMIT       11          2
======================  ==========  =============

12.2 Counters
-------------

Counters are 32 bits, read only, wrap at 2^32, and are cleared only by reset.
A counter read includes every event that the units signal before the setup
phase of the read, and none signalled from the setup phase on.
Peak registers hold the largest value seen since reset or since they were last
written (any write clears them). The following table lists them.

=======  ======================  ==============================================
Offset   Name                    Counts
=======  ======================  ==============================================
0x1000   RX_PACKETS              Packets started on the line receive stream.
0x1004   RX_MALFORMED            Runts and segments outside a packet.
0x1008   RX_TRUNCATED            Packets cut at 9,216 bytes.
0x1010   ADM_DROP[c]             Packets of class c refused by admission.
0x1030   MEM_WR_ERR              Memory write error responses.
0x1034   MEM_RD_ERR              Memory read error responses.
0x1040   CRC_DROP[l]             Cells dropped by CRC-32 or header check on
                                 link l.
0x1060   UNREACH_DROP            Data cells discarded with no link to their
                                 destination.
0x1064   ENTRY_DROP              Control entries dropped with a full queue.
0x1068   RESEQ_WINDOW_DROP       Stale and duplicate cells.
0x106C   RESEQ_TIMEOUT_CELLS     Sequence numbers declared lost.
0x1070   RESEQ_DISCARD_PACKETS   Packets removed at the egress whose
                                 delimiter arrived (section 9.2).
0x1080   TX_PACKETS[p]           Packets sent on egress port p.
0x10A0   TX_BYTES[p]             Bytes sent on egress port p.
0x10C0   TX_CLASS_PACKETS[c]     Packets sent in class c.
0x10E0   PEAK_RESEQ              Peak cells held in the resequencer.
0x10E4   PEAK_EGQ                Peak egress buffer pages in use.
0x10E8   PEAK_ADM                Peak external pages in use.
0x10EC   DATA_CELLS_TX           Data cells queued for a link, once each, a
                                 cell later discarded because its link fell
                                 included.
0x10F0   CTRL_CELLS_TX           Control cells queued for a link, once each, a
                                 cell later discarded because its link fell
                                 included.
0x10F4   ADM_ADMIT               Packets accepted by admission.
0x1100   SYNC_LOST[l]            Losses of cell alignment on link l.
0x1120   CREDIT_GRANTS[p]        Credit grants for egress port p.
0x1140   CREDIT_GRANT_CELLS[c]   Cells granted in class c.
0x1160   CREDIT_CLOSE_GRANTS     Grants that close a flow.
0x1164   CREDIT_REFUSED          Picks of the credit scheduler refused.
0x1168   CREDIT_RESTARTS         Restart requests received from source cards,
                                 those ignored in quarantine included.
0x116C   CREDIT_PEER_DOWN        Source cards marked down while up, by a
                                 restart request or by unreachability.
0x1170   CREDIT_CELLS_TX         Credit control cells sent to the fabric.
=======  ======================  ==============================================

Arrays of counters (``[c]``, ``[l]``, ``[p]``) have eight entries at a step
of 4 bytes.

12.3 Interrupts
---------------

Each event below sets its bit in ``IRQ_STATUS``; writing one clears it.
``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero.

===  ====================  ==================================================
Bit  Name                  Set by
===  ====================  ==================================================
0    ADM_DROP              A packet refused by admission.
1    MALFORMED             A runt or a segment outside a packet.
2    TRUNCATED             A packet cut at 9,216 bytes.
3    CRC                   A cell dropped for CRC-32 or header check.
4    RESEQ_TIMEOUT         A hole declared lost.
5    RESEQ_WINDOW          A stale or duplicate cell.
6    MEM_WR_ERR            A memory write error response.
7    MEM_RD_ERR            A memory read error response.
8    UNREACH               A data cell with no link to its destination.
9    ENTRY_DROP            A control entry dropped.
10   SYNC_LOST             A link lost cell alignment.
11   PEER_DOWN             A source card marked down while up, by a restart
                           request or by unreachability.
===  ====================  ==================================================

Events are registered once before they reach ``IRQ_STATUS``. A clear and an
event of the same bit that reach ``IRQ_STATUS`` in the same cycle leave the
bit set, and so does an event that arrives in the cycle of the clear.

12.4 Drop reasons
-----------------

A packet given to the block is either sent on its egress port or counted under
exactly one of these reasons: admission (``ADM_DROP``), malformed
(``RX_MALFORMED``), truncated and discarded (``RX_TRUNCATED`` at the ingress,
then ``RESEQ_DISCARD_PACKETS`` at the egress), or removed at the egress after a
lost, corrupted, unreachable or void cell (``RESEQ_DISCARD_PACKETS``). A packet
that starts in a lost or void cell is the exception: it is removed without
being counted (section 9.2). The egress buffer never overflows, so there is no
egress drop reason.
