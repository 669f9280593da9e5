.. ============================================================================
.. interface_egress.rst : egress behaviour, collisions and reset
.. ============================================================================

9 Egress
========

9.1 Resequencing
----------------

Each source card has a window of 1,024 sequence numbers starting at its head,
compared in serial-number arithmetic modulo 16,384. A data cell behind the
head, or a duplicate of a cell held, is dropped and counted in
``RESEQ_WINDOW_DROP``. A cell beyond the window moves the head forward so the
cell is the last of the window; the cells and holes passed over are released
in order and the holes are declared lost. Cells at the head are released in
order.

A hole is timed from the arrival of the first cell beyond it, or of a control
cell whose ``seq`` lies beyond it. It is declared lost no later than
``HOLE_TIMEOUT`` + 16 cycles after that arrival, and the lost cells are
counted in ``RESEQ_TIMEOUT_CELLS``. Data cells from a card that is not up
(section 8) are dropped and not counted.

``HOLE_TIMEOUT`` must exceed the largest difference in delay between planes,
the time a cell waits on a flow-controlled link included. A cell that arrives
after its hole was declared is dropped as stale and its packets are removed.

9.2 Reassembly
--------------

Released cells are reassembled per flow. A packet is delivered only if every
cell it touches arrived intact and its record is not errored. A lost cell
removes the packets whose bytes it carried: the open packet of its flow and
any packet that starts in it. A void cell removes the packets it touches in
the same way, and errored records are removed as well. After every removal
the flow's next cell is entered at its first record. No other packet is
removed, except where a hole names no flow (below).

Each released sequence number of a source, cell or hole, is one reassembly
step, and the steps of a source take effect in sequence order. Reassembly
keeps per flow the count of cells it has retired, received or lost, and
expects the next cell of the flow to carry that count modulo 256 as its flow
cell count. Both start at 0 with the flow's session, as the source's ``sent``
does (section 4.4). A received or void cell whose flow cell count is ``g``
ahead of the expected one (``g`` from 1 to 255) shows ``g`` lost cells of its
flow. The count then advances by ``g + 1``.

The flow of a hole ``h`` is named by the next two sequence numbers of its
source. If ``h + 1`` is a cell, its ``prev_*`` fields name ``h``. If ``h + 1``
is a hole and ``h + 2`` a cell, the ``prev2_*`` fields of ``h + 2`` name
``h``. A void cell names holes like any cell. When ``h`` is released, the
last control cell received from its source also names it, through its
``prev_*`` fields if its ``seq`` is ``h + 1`` and through its ``prev2_*``
fields if its ``seq`` is ``h + 2``. A control cell serves as this reference
only if ``seq - 1`` lay in the window when it arrived, and it is dropped
long before the numbers wrap back to it. The data cells and the control
cells of one session carry the same fields for a hole, so a hole named in
both ways gets the same name. The ``seq``, ``prev_*`` and ``prev2_*`` fields
of a control cell are kept together as one reference. A hole is named at
most once. The following
table gives the effect of each way in which a lost cell is found.

=======================  ====================================================
Found by                 Effect on the flow
=======================  ====================================================
``prev_*`` name          If ``prev_fcc`` is 0 to 127 ahead of the expected
                         flow cell count, the open packet is removed and the
                         count advances to the cell after it. Otherwise the
                         name is stale and nothing changes.
``prev2_*`` name         The open packet is removed. No count changes, so
                         the lost cell is counted by the gap at the flow's
                         next cell.
Gap at the flow's next   The open packet is removed and the ``g`` lost cells
cell                     are counted.
No name                  The open packet of every flow of the source is
                         removed. No count changes.
=======================  ====================================================

A hole that no reference names lies in a run of three or more consecutive
lost cells of one source, before the last two, and no control cell named it
at its release. Its flow cannot be known, so every open packet of the source
is removed. This can remove packets that no lost cell touched, which departs
from the rule above. It is accepted because two references name every run
of one or two losses, and a third would need 14 header bits that the header
does not have. At one dropped cell in 10,000, three consecutive lost cells of
one source occur about once in 10^12 cells. Such runs do occur when a link
goes down with cells in its plane, and the removal is then bounded as in the
table below. Whether a control cell names a hole of such a run depends on
when control cells arrive, so a model accepts either outcome for every hole
of a run of three or more before its last two: named as by the control cell
whose ``seq`` lay one or two past it, or not named.

A lost cell whose flow is named by neither kind of reference, nor found by a
gap, is counted in the flow's ``received`` only by expiry in fl_credit
(section 8.3). Reassembly does not take part in that raise.

A flow cell count is 8 bits, so a gap is exact only while a flow loses fewer
than 256 cells between two of its released cells, and a ``prev_*`` name only
while it is fewer than 128 ahead. A failed plane loses at most the cells it
holds, which entered it within one ``CELL_LIFETIME``. At the reset
``PORT_RATE``, ``CREDIT_MARGIN`` and ``CELL_LIFETIME`` a port is granted 189
cells in that time, and with a burst of two grants and the flow's own 8 cells
of earlier credit one flow sends at most 213. When the destination's link
out of a plane fails instead, sources keep sending into that plane until
their reachability map ages, ``REACH_AGING`` later, and one flow can send up
to 591 cells in ``REACH_AGING`` + ``CELL_LIFETIME`` at the reset values. The
count stays exact only while the flow's cells also reach the destination
through other planes. A flow that loses 256 or more cells in a row, and
settings under which one flow can place 256 cells in one plane within one
``CELL_LIFETIME``, are outside this specification.

The following table gives the bound within which a removed packet leaves the
egress buffer and is counted.

===================================  ========================================
Loss                                 Packet removed no later than
===================================  ========================================
One or two consecutive lost cells,   ``HOLE_TIMEOUT`` + 32 cycles after the
or a void cell                       loss became visible (section 9.1).
Lost cell in a run of ``n``          ``HOLE_TIMEOUT`` + 32 + ``n`` cycles
                                     after the run became visible, plus one
                                     cycle for each flow of the source with
                                     an open packet where a hole of the run
                                     names no flow.
Lost cell found by the gap at its    ``HOLE_TIMEOUT`` + 32 + ``n`` cycles
flow's next cell                     after that cell arrived, ``n`` being
                                     the holes of its source released
                                     between the cell's arrival and its
                                     release.
===================================  ========================================

The cases below follow from these rules.

==================================  ==========================================
Case                                Outcome
==================================  ==========================================
Three or more consecutive lost      The last two are named by the cell after
cells of one source                 the run. Each earlier one is named by a
                                    control cell or names no flow, as above.
                                    Its own count is taken by the gap at its
                                    flow's next cell or by expiry.
Link down with many cells of one    As a run, one run for each stretch of
source in its plane                 consecutive sequence numbers lost.
Run across sequence number wrap     No effect. Names refer to the one or two
                                    numbers before, modulo 16,384.
Run across flow cell count wrap     No effect. Gaps and stale names are taken
                                    modulo 256.
Lost cell that ended its VOQ        Named if it is one of the two data
                                    cells before the source's next data or
                                    control cell. No later cell of the flow
                                    is needed.
Lost cells at the end of a          Not visible to the resequencer until the
source's traffic                    source sends a data or control cell
                                    again. Then as above.
Source restart while a hole is      The clear frees the cells held in the
unresolved                          window without entering them, and its
                                    holes are neither declared nor counted.
                                    Every open packet of the source is
                                    removed and counted as below. The new
                                    session starts every count at 0, and
                                    each flow's first cell is entered at its
                                    first record.
Void cell inside a run              Splits it into two runs. The void cell
                                    names the two holes before it and removes
                                    its own flow's open packet.
Lost control cell inside a run      Takes no sequence number and names
                                    nothing, so the run is resolved as if it
                                    had not been sent. Its entries are
                                    repaired by the refresh (section 8).
==================================  ==========================================

``RESEQ_DISCARD_PACKETS`` counts, once, every removed packet whose delimiter
reached the egress in a data cell that is not void, whichever way its loss was
found, the errored records and the open packets removed by a clear included.
A packet that starts in a lost cell or a void cell is removed but not
counted. The egress cannot tell how many records a lost cell held, and the
payload of a void cell is not parsed, because after a memory error it can
hold stale or corrupted delimiters.

9.3 Egress scheduling
---------------------

Complete packets wait in the egress buffer in a queue per (port, class) of
flows. Within a port, class 7 is served first, then class 6, then classes 0 to
5 by deficit round robin with ``CLASS_QUANTUM[c]`` cells of 240 bytes per
round. Each backlogged class of 0 to 5 takes one turn a round, in cyclic class
order, and a turn ends once its deficit is spent or its queue is empty.
Within a (port, class), flows are served round robin, each visit
sending whole packets up to ``FLOW_QUANTUM`` bytes (at least one packet).
Ports share the transmit stream by deficit round robin weighted by
``PORT_RATE``. A port whose queue empties keeps its deficit, but never more
than one quantum (the bytes of 1,024 cycles at its ``PORT_RATE``), so a short
gap in its backlog does not cost it its share of the round. A packet starts
only on a port whose ``tx_port_ready`` was high when sampled (section 3.3). A
page of the egress buffer is freed when the last record touching it has been
sent or removed.

The egress latency runs from the cycle in which reassembly hands over the
step that completes a packet to the cycle in which the beat holding the
packet's first segment is first offered on ``line_tx``. The following table
gives its bound when the block holds no other packet, ``line_tx_ready`` and
the port's ``tx_port_ready`` are high, and the registers hold their reset
values. A lower ``CLASS_QUANTUM`` or ``PORT_RATE`` adds one cycle for each
further deficit round that the packet's class or port needs.

======================  ======
Quantity                Cycles
======================  ======
Egress latency bound    23
======================  ======

10 Collisions and ordering
==========================

The following table gives the outcome wherever two requests meet on one
address or resource, or states that the order is free.

==========================================  ==================================
Case                                        Outcome
==========================================  ==================================
Seal of a VOQ's tail page against a packet  Handled in order in one pipeline.
start to that VOQ in one cycle              A seal is refused while a packet
                                            of the VOQ is admitted and not
                                            committed. The packet then goes
                                            to the next page or the same page.
                                            Either order is allowed; no
                                            packet byte is lost.
Two packet starts in one beat to one VOQ    Segment 0's packet is decided and
                                            queued first.
Packets of one VOQ committing               In arrival order, whatever the
                                            order of write responses.
Page reuse against its outstanding read     A page is freed only after its
                                            read data returned, so it is never
                                            rewritten while read.
Reads returning in any order                Cells of one VOQ leave in page
                                            order. Cells of different VOQs may
                                            pass each other.
Egress buffer write and read on one bank    Both proceed in the same cycle.
Grant and status for one flow in one cycle  Both are applied. Order free:
                                            both carry cumulative counts.
Cells of one source on several links in     Order free: the resequencer
one cycle                                   restores sequence order.
APB read of a counter in the cycle it       The read returns the value before
increments                                  the increment. The increment is
                                            kept.
APB write to a configuration register       Takes effect from the next cycle.
                                            A unit applies it at its next
                                            decision.
==========================================  ==================================

11 Reset
========

``rst_n`` resets all control state of the block. Memory contents are not
cleared and are never read before they are written. The block is in reset
while ``rst_n`` is low and for the first three rising edges of ``clk`` after
it rises (two edges for the reset synchronizer and one for the units'
registered ready signals to settle). In reset no port accepts or starts a transfer, so
``line_rx_ready``, ``line_tx_valid``, ``link_rx_ready``, ``link_tx_valid``,
every memory ``valid`` and ``ready``, ``pready`` and ``irq`` are low.

From the fourth rising edge of ``clk`` after ``rst_n`` rises,
``line_rx_ready``, ``link_rx_ready`` and ``mem_rready`` are high, and a line
beat, link beat or APB setup phase offered at that edge is taken. The APB
access then completes in one wait state. ``mem_bready`` stays low until the
block first raises ``mem_awvalid``. Links send idle cells from then on.

A transfer in progress when ``rst_n`` falls is abandoned. A packet being sent
on the line transmit stream ends without its ``eop``, and the rest of a packet
being received is discarded as segments outside a packet (section 5.1). The
memory subordinates must be reset with the block, as AXI4 requires, because a
response to a request issued before the reset matches no outstanding request.

After reset the block knows no peer. Packets received from the line are queued
and sent once the restart handshake with the destination card has completed
(section 8). Peers that did not reset learn of the reset from the handshake.
The whole block is one clock and reset domain.
