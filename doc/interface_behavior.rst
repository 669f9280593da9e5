.. ============================================================================
.. interface_behavior.rst : ingress, memory and fabric behaviour
.. ============================================================================

5 Ingress
=========

5.1 Framing and admission
-------------------------

Each packet on the line receive stream is checked at its segments. A packet
that ends in its start segment with fewer than 64 bytes (a runt) is dropped
there and counted in ``RX_MALFORMED``. A segment without ``sop`` outside a
packet is discarded and counted the same way. A ``sop`` inside an open packet
ends the open packet as errored and starts the new one. A packet longer than
9,216 bytes is cut at 9,216 bytes, its record is marked errored, the rest of
its segments are discarded, and it is counted in ``RX_TRUNCATED``. An errored
record is carried through the fabric and discarded at the egress.

Admission is decided once per packet, at its start, from page counts at that
moment. A packet of class ``c`` to VOQ ``v`` is admitted when all of the
following hold, and otherwise dropped whole (early packet discard) and counted
in ``ADM_DROP[c]``:

* the pages held by ``v`` are fewer than ``ADM_VOQ_LIMIT[c]``,
* the pages held by all VOQs of class ``c`` are fewer than
  ``ADM_POOL_LIMIT[c]``,
* the free pages are more than ``ADM_RESERVE``.

The pages held by a VOQ include its partial tail page and the pages of packets
admitted but not yet committed. Because the counts change between packets, the
exact set of packets dropped under overload depends on timing. A packet that
has been admitted is never dropped at the ingress afterwards, because the
reserve covers the packets in progress. Two packets that start in one beat are
decided in segment order, the first one's pages counting for the second.

The counts run ahead of the fabric links, because a page leaves them when its
read data returns, before its cell has been sent. Seen from the ports, the
pages of a VOQ at a packet start are those that the records of the VOQ's
earlier admitted packets take under the rules of sections 5.2 and 8.2, less
one page for each data cell of the VOQ that has been sent on a link. The first
page is taken with the VOQ's first admitted packet, the next page as soon as
one fills, so a VOQ whose cells have all been sent still holds its empty tail
page. The credit in hand of a VOQ is the newest ``granted`` of the grant
entries for it received on the links, less the newest ``returned`` of its
status entries sent, less its data cells sent, or zero when that is negative
(section 8.1). The following table gives the tolerance of each count against
its value from the ports.

==============  =====================================================
Count           Block's count against the count from the ports
==============  =====================================================
VOQ             No more than it, and no less than it minus the
                VOQ's credit in hand. A seal of a tail page that the
                dequeue has reached adds one page each, which the
                ports show once the sealed cell is sent.
Class           Within the sum of the bounds of its VOQs.
Free pages      The external pages less the counts of all VOQs,
                within the sum of their bounds, and up to 4 pages
                fewer.
==============  =====================================================

A packet that meets all three conditions at every value within these bounds
is admitted, a packet that fails one of them at every value within them is
dropped, and any other packet may go either way. A packet is decided with
the limits in force in a cycle after the block takes its start segment from
the line and before it takes the 17th later segment that is not dropped or
discarded by the rules above. A limit written before the start therefore
applies to the packet, and one written in that time may or may not. The start
can wait for any number of cycles while the memory holds the ingress back. A
VOQ with no credit in hand and no partial tail page waiting for a seal is thus
decided exactly. The bounds hold only within one session of a card and its
peer (section 8.5).

5.2 Queueing
------------

An admitted packet is appended to its VOQ as a record (section 4.3). Records
are packed into pages of 30 words; a new page is linked when one is full. A
packet becomes visible to the dequeue side only when every memory write of it
has been acknowledged, and packets commit in the order they arrived.

5.3 Dequeue
-----------

A VOQ sends cells only while it holds credit from its destination (section 8)
and its destination card is up and reachable. A cell carries the next 30
words of the VOQ's stream, or fewer when the VOQ's last page is partial and
has been sealed. A partial last page is sealed once it has waited
``SEAL_WAIT`` cycles with credit available and no packet of that VOQ in
progress. The VOQs with credit are served round robin over destination cards,
then over (port, class) within a card, and each VOQ chosen is served until
its credit is spent or it has nothing to send.

6 External memory
=================

6.1 Writes
----------

Records are written at the VOQ's tail offset with byte strobes. A write burst
has one or two beats and stays within one page. Bytes 240 to 255 of a page are
never written. The first beat of each record, which holds its delimiter, is
written after the rest of the packet, once the length is known.

6.2 Reads
---------

Each cell is read as one two-beat burst. Up to 128 reads are outstanding per
port, each with its own ID, and data may return in any order. Cells of one VOQ
leave in page order whatever the return order. A page is reused only after
its read data has returned.

6.3 Errors
----------

A write response with SLVERR or DECERR is counted in ``MEM_WR_ERR``, raises
its interrupt, and marks the page as errored. A read response with an error,
or a read of an errored page, makes the cell void: it is still sent with its
sequence number and flow cell count, its header has ``void_cell`` set, and the
egress discards every packet that the cell touched. Read errors are counted in
``MEM_RD_ERR``.

7 Fabric links
==============

7.1 Transmit
------------

Control cells go ahead of data cells. Each data cell gets the next sequence
number toward its destination card, the ``prev_*`` fields of the data cell
sent to that card before it and the ``prev2_*`` fields of the one before
that. A cell discarded after taking its sequence number still counts as
sent for these fields. A data cell is placed on the link with the fewest
queued cells among the links that are up, enabled in ``LINK_MASK``, not flow
controlled, and reach the destination card. A data cell that no up and
enabled link reaches is counted in ``UNREACH_DROP`` and discarded after its
sequence number is taken, so the receiver retires the number as a hole. When a
link goes down, the cells queued for it are placed on the other links with the
same sequence numbers, and so are the cells at the head of a link that no
longer reaches their card. A waiting cell follows the reach maps as they
change, and is discarded as above once no link reaches its card. A data cell
queued or placed again for a card that is not up (section 8.5) is discarded
and never sent. Each link sends idle cells whenever it has nothing else. Control cells to a card go on any up and enabled link that reaches it,
flow control permitting. A control cell that no up and enabled link reaches is
discarded.

7.2 Receive
-----------

Cells start on beat boundaries. Each link finds cell boundaries from the header
check, as in ATM cell delineation: in HUNT every beat is tried as a header; one
beat whose header check is correct moves the link to PRESYNC, where the header
is expected every eight beats; six consecutive correct headers move it to
SYNC, one incorrect header back to HUNT. In SYNC, seven consecutive incorrect
headers return it to HUNT. Cells are accepted only in SYNC, and a link that
goes down returns to HUNT. A beat is taken only while ``link_up`` is high. A
cell whose eight beats were all taken is received even if ``link_up`` falls
before the cell has been checked, and a cell cut off by ``link_up`` falling is
lost.

A cell whose CRC-32 or header check fails is dropped and counted in
``CRC_DROP[l]``. Every good cell updates the link's flow-control bit. A
reachability cell replaces the link's reachability map. A link's map is
cleared when no reachability cell has arrived for ``REACH_AGING`` cycles and
when the link goes down. Grant entries are taken at most one a cycle, fewer
while the dequeue table is busy, and wait in a queue of 60. Control entries
that find their queue full are dropped and counted in ``ENTRY_DROP``; the
protocol repairs the loss (section 8).
