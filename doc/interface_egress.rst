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

9.2 Reassembly
--------------

Released cells are reassembled per flow. A packet is delivered only if every
cell it touches arrived intact and its record is not errored. A lost cell
removes exactly the packets whose bytes it carried: the open packet of its
flow and any packet that starts in it; the flow's next cell is entered at its
first record. The flow of a lost cell is found from the ``prev_*`` fields of
the cell after it; a gap in a flow's cell count removes the flow's open packet
too. A void cell removes the packets it touches in the same way. Errored
records are removed as well. No other packet is removed, except in the case
below.

When the cell after a lost cell is lost too, and no control cell names the
first one, the flow of the first one cannot be known. The open packet of every
flow of that source is then removed, because any of them may have lost its
next cell. This can remove a packet that the lost cell did not touch.

Each packet is removed no later than ``HOLE_TIMEOUT`` + 32 cycles after its
loss became visible (section 9.1). Where the open packets of a whole source
are removed, one more cycle is allowed for each of them.

``RESEQ_DISCARD_PACKETS`` counts every removed packet whose delimiter reached
the egress in a data cell that is not void. A packet that starts in a lost
cell or a void cell is removed but not counted. The egress cannot tell how
many records a lost cell held, and the payload of a void cell is not parsed,
because after a memory error it can hold stale or corrupted delimiters.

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
``PORT_RATE``. A packet starts only on a port whose ``tx_port_ready`` is high.
A page of the egress buffer is freed when the last record touching it has been
sent or removed.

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
access then completes in one wait state. ``mem_bready`` stays low until a
write burst has been issued. Links send idle cells from then on.

A transfer in progress when ``rst_n`` falls is abandoned. A packet being sent
on the line transmit stream ends without its ``eop``, and the rest of a packet
being received is discarded as segments outside a packet (section 5.1). The
memory subordinates must be reset with the block, as AXI4 requires, because a
response to a request issued before the reset matches no outstanding request.

After reset the block knows no peer. Packets received from the line are queued
and sent once the restart handshake with the destination card has completed
(section 8). Peers that did not reset learn of the reset from the handshake.
The whole block is one clock and reset domain.
