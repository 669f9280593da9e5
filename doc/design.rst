.. ============================================================================
.. design.rst : Flensburg-FIC microarchitecture
.. ============================================================================

========================================
Flensburg-FIC Microarchitecture
========================================

1 Units
=======

The block is built from ten units around one configuration struct. The figure
shows the paths between them. Beside them, the top level holds the reset
synchronizer and a small unit, fl_gate, that masks both halves of every
port handshake until one cycle after the units leave reset.

.. code-block:: text

    line rx -> fl_rx -> fl_adm --writes--> fl_mem <==AXI4 x2==> external memory
                         ^  |  pages, seal    | reads (tagged, per-VOQ order)
                         |  +--commits--> fl_deq --reads--> fl_mem --cells--> fl_spray --> 8 links tx
                         +-----seal-------+   | status cells ------------------^     ^
                                                                                     | credit cells
    8 links rx -> fl_frx --data cells--> fl_reseq --> fl_egq --> line tx (8 ports)   |
                    | grants --> fl_deq      | retire, open --> fl_credit -----------+
                    | status, restart --> fl_credit <-- occupancy -- fl_egq
                    +- link flow control, reachability --> fl_spray
    APB4 <--> fl_csr --> configuration to every unit, counters from every unit

2 Unit interfaces
=================

2.1 Conventions
---------------

Units exchange valid/ready streams whose payloads are the structs of
``fl_pkg``. A transfer happens when valid and ready are high at a clock edge.
Valid never depends on ready, and the payload is held while valid is high and
ready is low. Streams marked *no ready* below must be accepted in the cycle
they are presented; the receiver is sized for one transfer per cycle.

The following table lists the streams between units.

============  ==========  ==========  ===============  ==================================
Stream        From        To          Payload          Notes
============  ==========  ==========  ===============  ==================================
rx            fl_rx       fl_adm      fl_rx_beat_t     Runts removed.
wr_req[i]     fl_adm      fl_mem      fl_wr_req_t      Port i = page[0].
wr_rsp[i]     fl_mem      fl_adm      fl_wr_rsp_t      One per burst, in order per port.
free          fl_mem      fl_adm      page_t           After the read data returned.
commit        fl_adm      fl_deq      fl_commit_t      No ready.
meta_rd       fl_deq      fl_adm      page_t           No ready. Data two cycles later.
seal_req      fl_deq      fl_adm      fl_seal_req_t
seal_rsp      fl_adm      fl_deq      fl_seal_rsp_t    No ready.
rd_req        fl_deq      fl_mem      fl_rd_req_t
dcell         fl_mem      fl_spray    fl_dcell_t       Per-VOQ page order.
status_cell   fl_deq      fl_spray    fl_ctrl_cell_t
credit_cell   fl_credit   fl_spray    fl_ctrl_cell_t
grant         fl_frx      fl_deq      fl_grant_t
status        fl_frx      fl_credit   fl_status_t
restart       fl_frx      fl_credit   fl_restart_t
reach         fl_frx      fl_spray    fl_reach_t       No ready.
seqinfo       fl_frx      fl_reseq    fl_seqinfo_t
rcell         fl_frx      fl_reseq    fl_rcell_t       One cell a cycle.
retire        fl_reseq    fl_credit   fl_retire_t      No ready.
open          fl_reseq    fl_credit   fl_open_t        No ready.
cw            fl_reseq    fl_egq      fl_egq_wr_t      Page returned in the same cycle.
ev            fl_reseq    fl_egq      fl_egq_ev_t      Reassembly steps in flow order.
============  ==========  ==========  ===============  ==================================

Levels between units: ``link_fc[7:0]`` (fl_frx to fl_spray, the last
flow-control bit per link), ``dst_reachable`` (fl_spray to fl_deq, a card
reached by at least one up and enabled link), ``occ`` (``fl_egq_occ_t``,
fl_egq to fl_credit), ``peer`` (``fl_peer_t``, fl_credit to fl_deq, fl_spray
and fl_reseq), ``regs`` (``fl_regs_t``, fl_csr to every unit) and one
``fl_<unit>_stat_t`` of event pulses from each unit to fl_csr.

2.2 Ingress page protocol
-------------------------

fl_adm owns the free list, the page links and metadata and the VOQ tails.
fl_deq owns the VOQ heads. They agree as follows.

* A commit ``{voq, first_page, tail_page, tail_words, new_pages}`` says the
  VOQ's committed data now ends at word ``tail_words`` (1 to 30) of
  ``tail_page``. ``first_page`` is the page where the committed packet's record
  begins. ``new_pages`` is the number of pages that the commit adds to the
  VOQ's queued page count, a partial tail counting as one page the first time
  it appears. A VOQ whose queued count is zero takes ``first_page`` as its
  head.
* The metadata of a page ``{next, first_off, fill, err}`` is complete before
  the commit that makes a later page visible, and for a sealed page before the
  seal response. ``next`` is meaningful only for a page that is not its VOQ's
  committed tail. fl_deq reads metadata through ``meta_rd`` with a fixed
  latency of two cycles.
* The metadata also names the page after ``next`` (``next2``). It is complete
  before the commit that makes a page after ``next`` visible or reports
  ``next`` with 30 words, but a seal response does not wait for it. From then
  on ``next2_ok`` is clear only when the entry was left by an earlier use of
  the page, and ``next2`` is meaningful only while ``next2_ok`` is set.
* A page is sendable when it is full (30 words and not the tail, or the tail
  with ``tail_words`` 30) or when its seal was granted. fl_deq asks to seal the
  committed tail page of a VOQ with ``seal_req``. fl_adm answers in order with
  packet starts: ``ok`` with the frozen word count, after which the VOQ's next
  record starts a new page, or refused while a packet of the VOQ is admitted
  and not committed or when the page is no longer the VOQ's tail.
* fl_mem returns a page on ``free`` once its read data has returned. fl_adm
  pushes it back on the free list.

2.3 Peer state
--------------

fl_credit runs the restart handshake of every peer card and publishes
``peer.up``. Data cells, status entries and grants toward card ``s`` flow only
while ``peer.up[s]`` is set, and fl_reseq drops data cells from ``s`` while it
is clear. ``peer.clear_valid`` with ``clear_card`` tells fl_deq to zero the
credit state and flow cell count of every VOQ toward that card, fl_spray to
restart its sequence number toward it at 0 with no previous cell, and
fl_reseq to empty its window and open packets and set its head to 0.

3 Memories
==========

3.1 RAM wrappers
----------------

Every array of the design is held in ``fl_ram_1p`` or ``fl_ram_1r1w``. Both
take ``Depth`` and ``Width`` and give read data in the cycle after the read.
Contents are never reset. In simulation each wrapper records the words
written and flags a read of a word that was never written. The ports are
listed below.

============  =========  =====================================================
Wrapper       Port       Meaning
============  =========  =====================================================
fl_ram_1p     en         Access in this cycle.
fl_ram_1p     we         With ``en``, write ``wdata`` at ``addr``. A write
                         gives no read data.
fl_ram_1p     rdata      Word at ``addr`` of the last ``en`` without ``we``.
fl_ram_1r1w   we         Write ``wdata`` at ``waddr``.
fl_ram_1r1w   re         Read ``raddr``. A read beside a write of the same
                         address returns the old word.
fl_ram_1r1w   rdata      Word of the last read.
============  =========  =====================================================

3.2 Mapping to macros
---------------------

Without the define ``FL_MACROS`` both wrappers hold a behavioral array. With
it, each wrapper picks its build from its size as the following table shows.
Macros are tiled by depth and by width. A one-port array takes the fakeram
macro that needs the fewest instances, then the least total macro area, among
the macros no deeper than the parameter ``MacroMaxDepth`` (64 unless set). A
one-read-one-write array takes the register file by the same rule among the
register files no deeper than the parameter ``RegfileMaxDepth`` (64 unless
set). Both wrappers take the choice and the macro sizes from one function
and table of ``fl_pkg`` (``ram_macro_pick``). Simulation models of the macros
are in ``rtl/common/macros/`` (``rtl/common/macros.f``).

Both limits default to 64 words because of the macros' pin geometry. The M4
power rails of fakeregfile 128x64 and of fakeram7 256x256, 2048x39, 128x64
and 256x32 start 24 nm from their pin column, against a spacing of 72 nm from
wide metal, so the router cannot reach the pins beside a rail without a
spacing violation. This was seen in the layout of the fl_mem read buffers on
fakeregfile 128x64. A second layout of them with the wider halo of fl_mem's
layout settings still held about 5,300 M4 spacing violations to fixed shapes
after five passes of detailed routing, and was stopped there. The fakeram7
macros have the same rail and pin offsets in their LEF views. fakeregfile
64x64 and 32x46 and fakeram7 64x256 keep 72 nm there. With these limits
every array over 4,096 bits takes fakeregfile 64x64 or fakeram7 64x256.
fakeregfile 32x46 never needs fewer macros than 64x64 at that size, so it is
only taken under a limit of 32.

==============  ===============================  =============================
Wrapper         Array                            Build
==============  ===============================  =============================
fl_ram_1p       up to 4,096 bits                 Flops
fl_ram_1p       larger                           fakeram7 64x256 (256x256,
                                                 2048x39, 128x64 or 256x32
                                                 with a larger limit)
fl_ram_1r1w     up to 4,096 bits                 Flops
fl_ram_1r1w     larger, with ``EvenOddBanks``    Two ``fl_ram_1p`` banks by
                                                 address bit 0
fl_ram_1r1w     larger                           fakeregfile 64x64 (128x64
                                                 with a larger limit, 32x46
                                                 with a limit of 32)
==============  ===============================  =============================

The size that decides is that of the flop array, whose depth is rounded up to
a power of two.

The register files have a read port and a write port of their own, so the
register-file build needs no stall or bank rule and holds an array of any
size. The two-bank build is stall-free only for a caller that never reads and
writes addresses of the same parity in one cycle, and it must set
``EvenOddBanks`` only then. The wrapper asserts that rule in simulation. The
row select of a macro array is also rounded up to a power of two, with the
spare rows reading zero, so no read passes the end of an array.

The following table lists every array over 4,096 bits (after rounding), in
depth x width, with its macro and the macros per instance. The count gives the instances of the
wrapper. A dash marks an array of 4,096 bits or less in that build.

=============================  =====  ============  ============  ===========  =============================
Array                          Count  Full build    Tiles (full)  Reduced      Macro, tiles (reduced)
=============================  =====  ============  ============  ===========  =============================
fl_adm freed pages             3      8192x17       128           1024x17      regfile 64x64, 16
fl_adm error bits              1      65536x1       1024          \-           \-
fl_adm free page FIFO          1      65536x16      1024          4096x16      regfile 64x64, 64
fl_adm page links              1      65536x27      1024          4096x27      regfile 64x64, 64
fl_adm page owners             1      65536x13      1024          4096x13      regfile 64x64, 64
fl_adm page skips              2      32768x32      512           2048x32      regfile 64x64, 32
fl_adm last closed pages       1      8192x16       128           1024x12      regfile 64x64, 16
fl_adm sealed tails            2      8192x55       128           1024x55      regfile 64x64, 16
fl_adm VOQ tails               6      4096x55       64            512x55       regfile 64x64, 8
fl_credit reassembly steps     1      8192x25       128           1024x25      regfile 64x64, 16
fl_credit flow state           1      8192x157      2 x 64        1024x157     2 banks of fakeram 64x256, 2 x 8
fl_deq commit counts           1      8192x18       128           1024x18      regfile 64x64, 16
fl_deq restart marks           1      8192x16       128           1024x16      regfile 64x64, 16
fl_deq commit tails            1      8192x39       128           1024x39      regfile 64x64, 16
fl_deq parked entries          1      8192x16       128           1024x16      regfile 64x64, 16
fl_deq VOQ heads               1      8192x115      256           1024x115     regfile 64x64, 32
fl_egq cell buffer banks       4      1024x1920     128           256x1920     fakeram 64x256, 32
fl_egq bank free lists         4      1024x10       16            \-           \-
fl_egq page links              1      4096x12       64            1024x12      regfile 64x64, 16
fl_egq page ports              1      4096x3        64            \-           \-
fl_egq batches                 1      4096x199      256           1024x199     regfile 64x64, 64
fl_egq batch links             1      4096x12       64            1024x12      regfile 64x64, 16
fl_egq flow heads              1      8192x14       128           1024x14      regfile 64x64, 16
fl_egq flow links              1      8192x13       128           1024x10      regfile 64x64, 16
fl_egq flow tails (two)        2      8192x12       128           1024x12      regfile 64x64, 16
fl_egq held pages              1      8x1920        30            8x1920       regfile 64x64, 30
fl_egq transmit links          1      4096x12       64            1024x12      regfile 64x64, 16
fl_frx cell queue              1      32x1867       30            32x1867      regfile 64x64, 30
fl_frx status queue            1      128x67        4             128x67       regfile 64x64, 4
fl_mem read buffer, lower      2      128x1024      32            128x1024     regfile 64x64, 32
fl_mem read buffer, upper      2      128x896       28            128x896      regfile 64x64, 28
fl_reseq flow state            1      8192x100      256           1024x100     regfile 64x64, 32
fl_reseq expiry records        1      2048x31       32            256x31       regfile 64x64, 4
fl_reseq slot maps (two)       2      2048x64       32            256x64       regfile 64x64, 4
fl_reseq slot metadata         1      4096x131      192           1024x131     regfile 64x64, 48
fl_reseq source names          1      128x36        2             \-           \-
fl_reseq window slots          1      131072x12     2048          16384x12     regfile 64x64, 256
fl_spray taken-back cells      1      32x2016       32            32x2016      regfile 64x64, 32
=============================  =====  ============  ============  ===========  =============================

The arrays of the table hold 11,706 macros in the full build and 1,396 in
the reduced build. Every array on register files takes fakeregfile 64x64,
and every one-port array and bank takes fakeram7 64x256. Deep and narrow
arrays (the fl_adm error bits, page tables and free page FIFO, and the
fl_reseq window slots) use a small part of each macro, and they account for
most of the macro count.

4 Line receive (fl_rx)
======================

4.1 Operation
-------------

fl_rx checks the framing of the line receive stream segment by segment and
hands fl_adm a stream in which every packet runs from a ``sop`` segment to an
``eop`` segment. A beat enters through a skid buffer, so ``line_rx_ready``
is a flop and is low only in reset or while fl_adm holds the output. Both
segments of a beat are classified in one cycle, seg 0 first, and the
segments that survive are packed into the output beat from segment 0 upward.

The newest segment of an open packet is held back in a register until the
next segment of the stream arrives, because a ``sop`` inside the packet turns
that segment into the errored end of the packet. A segment that ends a packet
is never held for this reason. With the held segment and two new ones, three
segments can be due in one cycle. The first two leave and the third is held,
and it leaves in the next cycle with or without new input. One beat a cycle is
accepted at every packet size.

4.2 Framing rules
-----------------

The following table gives the action for each kind of segment. A packet that
reaches 144 segments (9,216 bytes) without ``eop`` is cut there.

==============================  ==========================================  ===================
Segment                         Action                                      Counter
==============================  ==========================================  ===================
``sop`` and ``eop`` with fewer  Dropped.                                    ``packet``,
than 64 bytes                                                               ``malformed``
``sop``, packet open            The open packet's newest segment becomes    ``packet``
                                its ``eop`` with ``err``. The new packet
                                starts.
``sop``                         Starts a packet.                            ``packet``
No ``sop``, packet open         Continues the packet, or ends it on
                                ``eop``.
No ``sop``, 144th segment       Ends the packet with ``err`` and 64 bytes.  ``truncated``
without ``eop``                 The rest up to ``eop`` is discarded.
No ``sop``, after a cut         Discarded up to and including ``eop``.
No ``sop``, no packet open      Discarded.                                  ``malformed``
==============================  ==========================================  ===================

The counters are the pulses of ``fl_rx_stat_t``, bit ``i`` for input
segment ``i``, one cycle after the beat is taken.

4.3 Output stream
-----------------

Every output segment has ``bytes`` from 1 to 64, and every segment other
than the last of its packet has 64. ``err`` is set only on an ``eop``
segment. ``user`` is valid on ``sop`` segments. The data bytes past
``bytes`` are not defined, and fl_adm zeroes them. An output beat never has
segment 1 valid without segment 0.

5 Buffer manager (fl_adm)
=========================

5.1 Pipeline
------------

fl_adm takes the rx stream and the seal requests through skid buffers and
runs them through four stages. An operation carries one rx beat, one seal
request or one of each. Stage 2 only decides what each segment lane and the
seal slot do, and stage 3 carries the decisions out. The following table
lists the stages.

=========  =================================================================
Stage      Work
=========  =================================================================
1          Take an rx beat and a seal request together. Read the VOQ tail
           tables for each packet start and for the seal, and the freed
           page count of each packet start.
Read       Hold up to two operations with the tail entries and freed page
           counts read in stage 1.
2          Seal slot first: grant or refusal, page and page event. Then per
           segment lane, in segment order: admission, commit tag, start
           position, page allocation and linking, tail write-back at the
           packet end, and the write plan of the lane. The lane results are
           registered whether or not the lane goes, beside one flag per lane.
3          Write the tails, push the page events, take the tags, pages and
           page counts of the seal and the lanes that went, bring the
           waiting tail entries up to date, and place the lane's words into
           the current memory beat, complete beats and push them to the
           queue of their port.
Port       One queue of eight beats per AXI port, one beat a cycle out.
=========  =================================================================

Stage 1 takes the seal at the head of its skid buffer together with the
beat beside it, unless a segment of that beat starts a packet of the seal's
VOQ. The beat then goes alone, and in the next cycle that stage 1 takes an
operation the seal goes with the next beat or, if that beat also starts a
packet of its VOQ, alone ahead of it. A seal therefore lets at most one beat
pass, and it takes the place of a beat only when two beats in a row start
packets of its VOQ.

Stage 2 processes lane 0 and then lane 1 in one cycle. Lane 1 is worked out
from lane 0's results whether or not lane 0 goes, and goes only after it. A
lane places a packet start from the tail entry whether or not the packet is
admitted, and the admission decision only gates what the lane takes and
writes, so the limit compares run beside the placement. Lane 1 is worked out
twice, once behind each admission outcome of lane 0, and lane 0's outcome
selects one, so lane 0's limit compares do not lead into lane 1.
Lane 1 waits for the next cycle when its resources run out after lane 0: free
pages in the supply pool (two, one beside a granted seal), room in the page
event queue (four, two a cycle, one beside a seal), commit tags, memory beats
(three a cycle) and room in the port queues.
It also waits when both lanes end packets of different VOQs whose tails sit in
the same bank of the tail table, and when it starts a packet after lane 0 took
two pages, because admission counts at most one page taken before it. When
lane 0 itself cannot go, the stage holds.

The room in a port queue is counted from the queue's fill and the beats the
lanes reserved in the previous cycle, both in flops, so the placement of
stage 3 does not lead into the lanes. A memory beat carried into the next
record is reserved by both records, which holds one entry back for a cycle.

The lane decisions are ready late in the cycle. Unit synthesis of a stage 2
that also carried the decisions out put about 350 ps of fan-out and
selection behind them, into every register that took a result. Stage 2
therefore hands on the results of every lane, whether or not it goes, and
only the flags of the lanes that go wait for the decisions. Each consumer registers the results and uses them
under those flags in stage 3. Where stage 2 needs the outcome again in the
next cycle, it is registered in two parts, the state before the cycle's
decisions and the few bits that the decisions choose, and stage 2 combines
them from flops. The page counts, the free page pool, the tag offer and the
tail entries of the read stage are kept this way.

The seal slot is decided from flops alone: the seal's tail entry and its
commit tag check, the open packet, the room in the page event queue and the
first page offered. It goes ahead of the lanes of its operation, which start
only once it has gone and find the page and the event slot it takes removed
from their supply, so their decisions do not wait on it. The lanes of its
operation start no packet of its VOQ, and a seal and a lane never write one
VOQ's tail in the same cycle, so the order of the seal and the lanes of its
operation changes no tail. The operation leaves stage 2 when the seal and
both lanes are done.

The tail tables are written in stage 3. The packet tail table is written
from the registered write of each lane and has two banks by VOQ parity, with
one copy per reader in each: lane 0, lane 1 and the seal slot. The sealed
tail table is written by granted seals and has one copy per lane. A bit per
VOQ in flops is set by a seal's write and cleared by a packet tail write,
and stage 1 reads it with the tables to pick the newer entry. Each array
sees a read and a write each cycle. Seals have a table of their own because
with a seal for nearly every packet a tail is written twice a packet, which
the two banks' write ports cannot take at the line rate. The seal slot reads
the packet tail table only. A sealed tail holds no word, so the slot clears
the word of an entry whose bit is set, and such a seal is refused. When both
lanes write the same VOQ, lane 1's entry is written.

Each copy of a tail entry in the read stage keeps one hit flag per writer
(each lane and the seal slot), registered in stage 2 when that writer writes
the copy's VOQ, and the copy is read as the registered write of the hit
writer, lane 1 first, or else as its own word. The word then absorbs that
write at the end of the cycle. Stage 1 takes the entry from the write in
stage 3 in place of the table's word, because the tables return the old
word in the cycle of a write, and a write decided in the same cycle reaches
the new slot through its hit flags. The copies of stage 2 take a write at
once instead, as the operation enters stage 2 and while it waits, because a
choice between the copy and a registered write would sit in front of the
admission compares. A seal's write enters these copies ahead of the lanes'
writes, as its decision is early. While an operation waits in stage 2, only
lane 1's copy follows, and only a write of lane 0, because a lane that goes
is done and lane 1 going finishes the operation. The seal slot's copy is
read before any lane of its operation goes. The read stage registers the
words, so stage 2 starts from flops and not from the table outputs. The
tail tables and the freed page counts are read for the operation that stage
1 offers, taken or not, so the stall of stage 2 does not reach the read
enables. The read stage uses the words only in the cycle after its
operation was taken.

The read stage has two slots, filled and emptied in order. Stage 1 takes an
operation whenever the next slot is free, so the ready of the rx and seal
skid buffers comes from flops and not from the decision of stage 2. While
stage 2 takes an operation every cycle, one slot is in use and the latency
is that of a single register. The second slot fills only while stage 2
holds, and it keeps stage 2 busy in the cycle that stage 1 needs to see a
free slot again. The segment data does not pass through the slots. It is
written by stage 1 into a ring of three entries, one for each operation in
the read stage or in stage 2, and stage 2 reads its entry through a pointer
that moves with the operation. The late advance of stage 2 then reaches the
control fields of the operation and not its 1,024 data bits. Stage 1 also
counts the words that each segment adds to its record (the delimiter at a
start, and the segment's bytes in whole words), so stage 2 starts its
placement from that count in flops.

5.2 Admission and page counts
-----------------------------

The pages held by a VOQ are its pages allocated minus its pages freed. The
allocated count is kept in the VOQ's tail entry and counts every page taken
for the VOQ, the empty tail page included. The freed count is kept per VOQ
in its own table, updated when ``free`` returns a page, by way of a page
owner table that maps each page to its VOQ. Pages per class and pages in use
are counters in flops. A page returned on ``free`` leaves the pages in use at
once and the VOQ and class counts four cycles later, and in that time it
still counts as held. The owner table's word is registered before the freed
count is read, so the valid bit lookup and the read enables start from
flops.

The counts per class and the pages in use are registered before the pages
taken in the last cycle, which are registered on their own. The compares
against the pool limit and the reserve are formed a cycle early for each
number of pages that cycle can take (zero to three, with the one page a
later lane may count before it), from the limit registers as they will
stand, and the pages taken choose one. The counts therefore hold the same
values in every cycle as counts updated at once.

The page of a granted seal is counted from the next cycle on, so the lanes
beside it decide without it. The specification allows this, because a seal
adds a page that the ports show only once the sealed cell is sent.

The second packet start of a beat is decided after the first one's pages are
counted. The pages of a packet are counted as they are taken, so a packet
admitted under a limit may take the VOQ or the class past it, and the next
packet is dropped.

5.3 Record placement
--------------------

The record of an admitted packet is written from the VOQ's tail position, the
delimiter first. Each lane carries the words of one segment, nine with the
delimiter, into the current memory beat (page words 0 to 15 or 16 to 29). A
beat is written when the record leaves it or the packet ends, once, with
strobes on the words the record wrote. The first beat of a record, which holds
the delimiter, is kept in a register until the packet ends and is then written
with the delimiter filled in. Bytes past the packet end in its last word are
written as zero. Every write is a one-beat burst with ``last`` set and a
commit tag.

Stage 2 stages the words of each segment beside the lanes, with the bytes
past the packet end zeroed and word 0 left for the delimiter at a packet
start, and stage 3 registers them in every cycle. The lane decisions gate
only the control fields of the write plan.

When a packet ends in segment 0 and the next packet, of the same VOQ, starts
in segment 1 of the same beat, the memory beat that holds the end of the first
record becomes the first beat of the second and is written once, with the first
packet's tag, when the second packet ends. The first packet then commits only
after that write. Otherwise a memory beat shared by two records is written
twice, with disjoint strobes.

When the record fills word 29 of a page, the next page is taken and linked
at once, even if the packet ends there. A VOQ therefore always holds a tail
page with room, which is empty after a page fill, a seal or a pad. The first
page of a VOQ is taken at its first admitted packet.

A page ends a packet when its last record ends in it: the record fills word
29, the page is sealed, or the rest of the page is padding. The page's
metadata then has ``ends_packet`` set. Each tail entry counts the pages the
VOQ has filled since its last page that ended a packet, saturating at 32. A
packet that ends with the count at 32 pads its end page: the page is linked
with the words written as its ``fill``, the next page is taken, and the commit
reports the end page as full (``tail_words`` 30), so the next record of the
VOQ starts at word 0 of the new page. Padding is never written to memory.
A lane that crosses a page and pads takes two pages and two page events.

5.4 Page tables and free list
-----------------------------

After reset the pages are handed out from a counter, and pages returned on
``free`` go into a FIFO of all pages that is used once the counter is
through, so reset needs no sweep. A pool of three pages in flops feeds stage
2, which sees the oldest two. The pool registers hold the pages before the
last cycle's take, which is registered and applied as the pool is read, so
the lane decisions reach two flops and not the page registers. The pool takes
one page a cycle while it holds fewer than three after that take. The
decision is not made from the pages stage 2 takes in the same cycle, to keep
the lane logic off the free FIFO and the error table.

Stage 2 pushes up to two page events a cycle, through a register, into a
queue that writes one event a cycle. An event carries the link and metadata of
the page that was filled, padded or sealed, the owner of the page that was
taken and the seal response. The following table lists the arrays of the full
build.

====================  ================  ===================  ==========================
Array                 Size              Access a cycle       Written by
====================  ================  ===================  ==========================
Tail table            6 x 4,096 x 55    1 read, 1 write      Packet ends, two banks by
                                        each                 VOQ parity, one copy per
                                                             lane and for the seal slot
Sealed tails          2 x 8,192 x 55    1 read, 1 write      Granted seals, one copy per
                                        each                 lane
Freed page counts     3 x 8,192 x 17    1 read, 1 write      Page returns, one copy per
                                        each                 reader
Page links            65,536 x 27       1 read, 1 write      Page events
Page error bits       65,536 x 1        1 read, 1 write      Write errors, pages handed
                                                             out
Page owners           65,536 x 13       1 read, 1 write      Page events
Page skips            2 x 32,768 x 32   1 read, 1 write      Page events, sweep after
                                        each                 reset, two banks by page
                                                             parity
Last closed pages     8,192 x 16        1 read, 1 write      Page events
Free page FIFO        65,536 x 16       1 push, 1 pop        Page returns
====================  ================  ===================  ==========================

Every array above is held in a RAM wrapper. Five arrays of more than 4,096
bits stay in flops, for the reasons given in the following table.

========================  ==============  ==============================================
Array                     Size            Reason
========================  ==============  ==============================================
Tail entry valid bits     8,192 x 1       Cleared by reset in one cycle, so the tail
                                          table needs no sweep after reset. A RAM would
                                          hold off the rx stream for 4,096 cycles.
Freed count valid bits    8,192 x 1       The same, for the freed page counts (8,192
                                          cycles).
Tail sealed bits          8,192 x 1       Cleared by reset in one cycle like the tail
                                          entry valid bits, and written by a seal and
                                          by the packet tail writes of both banks in
                                          one cycle.
Port queues               2 x 8 x 1,176   Each queue takes up to three beats a cycle
                                          at consecutive entries and gives one, so every
                                          entry has its own write enable.
Commit records            128 x 56        Both lanes can end a packet in one cycle, so
                                          the array takes two writes a cycle.
========================  ==============  ==============================================

``meta_rd`` reads the link and error bit of a page and registers them, so
``meta_rd_data`` follows two cycles later. A page's error bit is cleared when
the page leaves the free list and set by a write response with ``err``. The
error marks wait in a queue of four and take the error table's write port
ahead of the free list. The write responses are held off while that queue
cannot take two more.

``meta_rd`` also returns the page after next (``next2``) from the skip
table. The page events keep the last page closed by each VOQ in a table,
whose entry the VOQ's first page event sets to that page. An event that
closes a page reads the entry, which is the page closed before it, and
replaces it with the closed page. Two cycles later the skip entry of the
page read is written with the new link as ``next2`` and the closed page it
was written behind. The close's commit tag is held until then, so the entry
is in place by the same commit as the link of the page between, but not by a
seal response. A read sets ``next2_ok`` only when the closed page named in
the entry is the page's link. The check is needed because a page can be read
and freed while the page after it is still the open tail of its VOQ. The
entry written when that tail closes then reaches the page's next use,
possibly after the correct entry.

After reset a sweep writes every skip entry once, naming its own page so
that ``next2_ok`` reads clear, because a page's metadata can be read before
its successor closes and no RAM word may be read before it is written. The
skip table has two banks by page parity, each with a sweep of its own that
takes the bank's write port in each cycle without a close to that bank, and
the counter hands out a page only after the sweep of its bank has passed
it. One close a cycle leaves the other bank to its sweep, and the pages
closed were handed out in order, so the closes fall on both parities alike
and the two sweeps together pass at least one page a cycle, as many as the
counter can hand out. This matters when nearly every packet is sealed,
because nearly every cycle then closes a page at the line rate of 64-byte
packets, and one sweep of the whole table would hold the supply to one page
in two cycles until it was through.

5.5 Commits
-----------

Each admitted packet takes one of 128 commit tags at its start. A tag counts
the memory beats issued and not yet answered. The oldest tag commits when its
packet has ended, every one of its beats is answered, no page event of its
packet is still queued or on its way to the skip table, and no error mark is
queued, so the links and skip entries of the pages it fills and the error
bits of the pages it wrote are in place first. One
packet commits a cycle. The tags, beat counts and packet ends of stage 2 are
registered before they reach the tags, and the tags offered to stage 2 count
the registered ones as taken. With 64 tags, write responses 10 to 40 cycles
late held up admission of 64-byte packets at full load, which 128 tags
cover.

5.6 Seals
---------

A seal request reads the VOQ's tail entry in stage 1 through the seal
slot's copy of the tail table, beside the packet starts of its beat. It is
granted when the VOQ has a tail entry, the requested page is the tail page,
the page holds at least one word, and no packet of the VOQ is admitted and
not committed: the tag named in the tail entry is free or belongs to
another VOQ, and the open packet is of another VOQ. On a grant the page's
word count is frozen as its ``fill``, the next page is taken and linked, and
the VOQ's next record starts on it. The tag check is formed a cycle ahead
and registered, as the operation enters stage 2 and again in every cycle it
waits there, from the tail entry as it will stand and the tags that stay busy
after this cycle's commit. A tail written in that cycle counts as a packet
not committed, because its packet ends then and commits two cycles later at
the earliest. Granted and refused responses go through
the page event queue in order, and each leaves one cycle after its event is
written, so a metadata read issued on a grant sees the link.

A seal is handled in order with the packet starts of its VOQ. Starts in
earlier operations reach its tail copy through the hit flags, and starts in
later operations read its write the same way. The wait of a seal is bounded
as follows. Stage 1 takes the seal at the head of its skid buffer with the
first or the second operation that the read stage takes after it arrives
(section 5.1). In stage 2 the seal goes in the first cycle with a free
entry in the page event queue and, for a grant, an offered page, and it
takes both ahead of the lanes. The queue writes one event a cycle, and the
pool takes one page a cycle while the free list holds one.

5.7 Throughput
--------------

The following table gives the rates measured by the unit testbench with the
memory always ready (write responses after one to five cycles). The line is
either offered two packet starts a beat without pause or paced at the
400 Gb/s line rate, as a packet processor sends it.

==========  ==========================  ================  ==================
Packets     Offered                     Starts per cycle  Write beats a port
                                                          per cycle
==========  ==========================  ================  ==================
64 B        Without pause, 256 VOQs     1.00              0.75, 0.75
64 B        Line rate, one VOQ          0.99              0.74, 0.74
64 B        Line rate, 192 VOQs sealed  0.992             0.58, 0.59
65 B        Line rate, 192 VOQs sealed  0.980             0.57, 0.57
257 B       Without pause, 256 VOQs     0.40              0.62, 0.63
257 B       Line rate, 256 VOQs         0.30              0.47, 0.47
==========  ==========================  ================  ==================

At 64 bytes the rate is held at one packet a cycle by the commit stream, which
carries one commit a cycle, and the commit tags fill up behind it. That is
1 % above the line rate, and at the paced line rate no more than one packet
waits at the line port. A 64-byte record takes nine words, and at the offsets
the records fall on it touches 1.5 memory beats on average, which gives 0.75
beats a cycle a port against one available. The merge of two records' shared
beat needs both packets in one line beat, so it does not change these figures.
At 257 bytes without pause the line port is the limit, at two segments a beat.

In the sealed rows every partial tail page is sealed 32 cycles after its
last commit, as with three destination cards granting all 192 of their
VOQs, and about 0.8 seals are granted a packet. The 64-byte packets come one
start a beat and the 65-byte packets fill both segments of a beat. The line
takes every packet offered, and ready falls for single cycles at the line
rate, on none to 5 of 20,000 cycles at 64 bytes and 22 to 48 at 65 bytes,
when a packet's page event finds the event queue full behind the seals. It
can fall for a few cycles in a row while the line offers more than one
packet start a cycle.

6 External memory ports (fl_mem)
================================

6.1 Writes
----------

Each AXI port has its own write channel. A request beat is taken when the
address queue, the data queue and the response queue of its port all have
room, so ``wr_req_ready`` is made of flops and the response queue count. The
first beat of a burst pushes the address (``256 page + 128 half``, ``awlen`` 0
when the beat is ``last``, else 1), and one cycle later, through a register,
the burst's ``{tag, page}`` into the response queue. The room counted for the
response queue includes the burst in that register. Every beat
pushes its data, strobes and ``wlast``. Address and data leave through their
own eight-entry queues, so a port issues one write beat a cycle and rides
out short drops of ``awready`` and ``wready`` at full load. The data queue
(8 x 1,153 bits) stays in flops, because a register file of the PDK's macros
would be 19 macros wide for eight words.

Write responses return in order under ID 0 and are paired with the head of the
response queue. The queue holds 128 bursts (``reads_per_port``), which bounds
the writes outstanding per port. The queue is built on a RAM and shows a new
burst three cycles after it is pushed, so ``bready`` is high only while the
queue shows a burst and the skid buffer in front of ``wr_rsp`` has room. ``err`` is set for SLVERR and DECERR. Both
ports can report an error in one cycle, so the ``wr_err`` pulses pass through
a counter that gives one pulse a cycle and saturates at 255.

6.2 Reads
---------

A read request is taken when the port of its page (``page[0]``) has a free
tag, room in its address queue, and a load under 128, the load being the
reads in flight plus the pages of that port waiting to be freed. The load is
counted from issues and frees registered a cycle earlier, and the check adds
the issue still in that register, so it never admits more than the true load
allows. ``rd_req_ready`` therefore depends on ``rd_req.page``, and one port
without tags never holds up the other. Tags come from a counter after reset
and then from a queue of returned tags, through two registers per port. The
registers take one tag a cycle while they hold fewer than two, decided from
what they held and not from the request of the same cycle. ``arid`` is the tag,
``araddr`` is ``256 page`` and ``arlen`` is 1.

``rready`` is high from the first cycle after reset. A beat without ``rlast``
is written to the lower bank of its port's reorder buffer and the beat with
``rlast`` to the upper bank, which keeps page bytes 128 to 239. Each bank takes
at most one write and one read a cycle. The last beat marks the read complete
and looks up its page, which is queued for ``free`` in the next cycle. The two
ports' free queues are merged in turn.

The following table lists the storage per port.

=================  =========  =========  =======================================
Array              Depth      Width      Access a cycle
=================  =========  =========  =======================================
Lower bank         128        1,024      R beat write, release read
Upper bank         128        896        R beat write, release read
Cell metadata      128        19         issue write, release read
Page of each read  128        16         issue write, last-beat read
Free pages         128        16         FIFO, one push and one pop
=================  =========  =========  =======================================

These are held in RAM wrappers. The cell output queue (four cells of 1,952
bits) stays in flops. It is the last stage of the release pipeline and writes
and reads a whole cell a cycle, and at four words deep a register file built
from the PDK's macros would be 43 macros wide. The per-read state of
section 6.3 stays in flops because every issue compares the VOQ of all 256
reads, and no single field of it holds more than 4,096 bits.

6.3 Release order
-----------------

Each of the 256 reads in flight has state in flops: busy, complete, error,
waiting for its predecessor, tail of its VOQ, successor and VOQ. At issue the
VOQ is matched against the busy tails, so the read finds the previous
unreleased read of its VOQ on either port. The new read becomes the tail, and
the predecessor records it as its successor. A read with no predecessor, or
whose predecessor was released in the same cycle, waits for nothing.

A head is a complete read that waits for no predecessor. One read is released
a cycle. A follower register holds the successor of the last released read
and goes first when it is complete, so a chain of one VOQ releases one read a
cycle. Otherwise a two-level round robin picks a head among 16 groups of 16.
A successor that the follower path did not take (its predecessor was released
by the round robin, or it was linked in the release cycle) is moved into the
follower one cycle later when the follower is free, and otherwise stops
waiting and becomes a head.

A released read passes through a register, reads the reorder buffer and the
cell metadata, and enters a four-cell output queue. Reads are released only
while the queue has room for every cell in flight, so ``dcell_ready`` never
reaches the release logic. A tag returns to its pool one cycle after release,
so the first write of a reused tag never meets the release read of its old
contents. ``void_cell`` is the request's flag or an error response on either
beat, and each cell with an error response gives one ``rd_err`` pulse when it
is released.

6.4 Results
-----------

The unit testbench (``dv/unit/fl_mem``) measured the following with an
in-order memory of fixed latency and no backpressure.

===========================================  ==============================
Case                                         Result
===========================================  ==============================
One VOQ, pages alternating ports             0.99 cells a cycle
16 VOQs, pages alternating ports             0.98 cells a cycle
Reads outstanding, latency 300 to 700        128 on each port
===========================================  ==============================

7 Dequeue scheduler (fl_deq)
============================

7.1 State
---------

fl_deq keeps per-VOQ state in flops where many events meet and in tables
where each table has one writer. The following table lists it. A VOQ index is
``{card, port, class}`` sized from the configuration.

==================  ========  ===================================  ======================
State               Where     Contents                             Written by
==================  ========  ===================================  ======================
data                flops     pages queued                         commits, write-backs
ready               flops     not parked for a seal                commits, seals,
                                                                   write-backs
credit              flops     positive balance                     grants, write-backs,
                                                                   peer clear
busy                flops     held by a slot or a pick in flight   picks, write-backs
owed                flops     a status entry is due                every trigger, sweep
written             flops     head table entry exists              head table
Page count          table     pages committed (``cpages``)         commit pipeline
Committed tail      table     ``cpages``, tail page, tail words    commit pipeline
Restart page        table     head after the VOQ was empty         commit pipeline
Parked page         table     page of the VOQ's last park          write-backs
Head and credit     table     ``recv``, close flag, ``sent``,      head table pipeline
                              ``spent``, ``dpages``, head page,
                              ``fcc``, sealed page
==================  ========  ===================================  ======================

Counts are 18-bit and cumulative. ``spent`` is ``sent`` plus ``returned``,
so the balance is ``recv - spent`` and a return is ``spent = recv`` with no
adder. ``dpages`` counts the pages sent, so the queued pages are
``cpages - dpages`` and ``demand`` is ``sent + cpages - dpages``. Reset clears
the flops only. A table entry is read only after its ``written`` bit (or, for
the commit tables, the first commit of the VOQ) is set, and reads as zero
before.

7.2 Picks
---------

Four subschedulers share one four-stage pick pipeline and enter it in turn,
each with its own destination pointer and one (port, class) pointer per
destination. Stage 0 picks a destination round robin from a registered vector
of destinations that are up, reachable, not being cleared and hold an
eligible VOQ (ready, credit, not busy). Stage 1 reads that destination's
64-bit eligibility row. Stage 2 picks a (port, class) round robin from the
row, masks out the previous cycle's pick, and sets the VOQ busy, so no other
pick can choose it. Stage 3 checks that the VOQ was still ready and credited
in stage 2, its destination usable in stage 2 and a slot free. It allocates
the lowest free slot and moves the subscheduler's pointers past the pick.
Otherwise the busy bit is cleared and the pointers stay. A pick starts only
while the free slots outnumber the picks in flight, and none is taken while a
peer clear waits to start its walk (section 7.8).

``peer.up`` and ``dst_reachable`` are registered on entry. Picks see them one
cycle late and slots, which keep their own destination flag, two cycles late.
A cell can therefore be decided up to two cycles after its card went down or
became unreachable. fl_spray drops such a cell like the cells already in the
read pipeline.

7.3 Service slots
-----------------

Four slots hold a VOQ each in flops. A slot loads the VOQ's head and credit
entry, its committed tail and its restart page in one table operation, and
events for the VOQ that arrive meanwhile (commits, grants, seal answers, a
peer clear) are merged into the loaded state. From the allocation on, commits and
grants for the VOQ go to the slot and not to the tables.

A slot walks the page chain with ``meta_rd``. It reads a page's metadata
only when the page is complete: not the committed tail, or the tail with 30
words, or the sealed tail. Returned links are used in the cycle they arrive.
The ``next`` of the newest page read names the page to read now. When the
page after it has already been read, the older page's ``next2`` names it
instead, provided the page between was committed and not the tail when the
older page was read and ``next2_ok`` is set. Under the same rule the newest
page also hands its ``next2`` on to the following cycle, so a chain is read
at one page a cycle. Otherwise the slot waits for the ``next`` of the page
between, at two cycles a page. After the tail the next page is the ``first_page`` of the VOQ's next commit.
Up to four pages with their metadata are queued in the slot. One slot a cycle
is granted a metadata read and one slot a cycle sends a cell, both round
robin. A cell is sent when the oldest queued page has its metadata, the
balance is positive and the destination is up and reachable. It carries the
page's ``first_off``, ``fill`` and ``err`` (as ``void_cell``), and the VOQ's
flow cell count, which then advances.

A queued page ends a packet when its metadata has ``ends_packet`` set or when
it was the sealed tail as its metadata was read. The slot keeps the close
flag of the newest grant it has taken. When a page that ends a packet is sent
while the flag is set, the slot sets ``spent`` to ``recv``, which returns the
rest of the balance, and owes a status entry. With the balance at zero the
slot leaves, and the VOQ is picked again only after a newer grant. Pages read
beyond the closing page are dropped and read again on the next visit.

A slot leaves when its balance is zero, its destination is not usable, or it
has nothing to send or to read. A visit is also bounded by the balance the
slot loaded. Once that many cells are sent while an eligible VOQ finds every
slot held, the slot reads no more pages, sends the pages it holds and leaves.
Grants that arrive during a visit therefore cannot keep a VOQ in its slot.

The write-back of a leaving slot stores the head (the oldest queued page,
else the next page to read, else none) and the credit counters, and sets the
flops. An empty VOQ with a positive balance returns it
in the write-back. A VOQ whose head is a partial tail is parked: ``ready`` is
cleared and a seal timer starts.

7.4 Head and credit table
-------------------------

The head and credit table takes one operation a cycle, in the priority order
of the following table. Reads are issued in stage 0, the new entry is formed
in stage 1 and written in stage 2. Stage 1 forwards the entries of the two
operations ahead of it, whose writes the read could not see, so operations on
one VOQ may follow each other in consecutive cycles. The index matches for
that forwarding are compared in stage 0. The flag updates of a grant or a
seal answer are applied in stage 2, and a load in the same cycle takes the
owed flag from the update.

============  ===============================================================
Operation     Effect
============  ===============================================================
Write-back    Stores a leaving slot's state. Flops updated a cycle later.
Clear         One VOQ of a cleared card: ``recv``, close flag, ``sent``,
              ``spent`` and ``fcc`` zero.
Seal          A seal answer for a VOQ not in a slot. If the page is still the
              tail, stores the sealed page and sets ``ready``.
Load          Delivers the entry, the committed tail and the restart page to
              a slot from stage 2 registers.
Grant         ``recv`` and the close flag take the grant when it is newer.
              A positive balance sets ``credit``, or is returned at once when
              the VOQ is empty. Marks a status entry owed.
Slot status   Status entry from a slot's own counters.
Scan          Status entry of an owed VOQ not in a slot.
============  ===============================================================

A grant or seal answer for a VOQ held by a slot is handed to the slot and uses
no table operation. Grants wait in a four-entry queue, and a grant whose card
is not up is dropped there. While a peer clear is queued or running, every
grant waits in the queue (section 7.8).

7.5 Commits
-----------

The commit pipeline registers the commit, reads the page count, registers it
and adds ``new_pages`` in the fourth cycle, forwarding the counts of the two
commits ahead when they are to the same VOQ. It writes the page count, the
committed tail, and for a VOQ that was empty and is not in a slot the restart
page, and sets ``data``, ``ready`` and ``owed`` as needed. A commit to a VOQ
in a slot is forwarded to the slot. A commit that adds a page or fills the
tail clears a park.

fl_deq reads the metadata of a tail page with 30 words as soon as a commit
reports it, so fl_adm must have written that page's metadata by that commit.

7.6 Seals
---------

A park pushes ``{VOQ, tail page, now + SEAL_WAIT}`` into a 64-entry timer
queue. When the head timer is due and its VOQ is still parked, a seal request
is sent, provided the VOQ is still parked on that page. A table of the page
each VOQ was last parked on makes that check, because a VOQ that was unparked
by a commit and parked again leaves its older timer behind. Up to eight seals
are outstanding, and their answers wait in a queue for a table operation (or
go to a slot). A request can still meet a commit that moves the tail, and
fl_adm then refuses it and the answer changes nothing. When the timer queue
is full, a VOQ is written back ready instead of parked and is picked again
later.

7.7 Status
----------

A status entry is owed when a VOQ turns backlogged (a commit to an empty VOQ),
when it turns empty, when a send brings its balance to zero while pages
remain, when it returns credit (also after the page that ends a closing
grant), and for every grant entry received, including one that changes
nothing. Every ``REFRESH_INTERVAL`` cycles the owed bits of
all backlogged VOQs are set (a value of 0 turns the sweep off). A slot keeps its own owed flag and sends its
entry through a table operation. The owed bits of VOQs not in a slot are
scanned one destination row at a time. The next destination is chosen round
robin a cycle before its row is read, by a search that takes a cycle of its
own, at most every two cycles. Several triggers before an entry
leaves give one entry with the latest counts. An entry whose card is not up,
or whose card's clear has not finished (section 7.8), is dropped. When the
card is up again with its clear finished, every backlogged VOQ toward it owes
an entry.

Entries are batched per card in four buffers of 30 entries. A buffer is
closed when full, when its oldest entry has waited ``CTRL_WAIT`` cycles, or
to make room when an entry finds no buffer. A card has one buffer at a time,
so its status cells leave in the order of their entries. A buffer whose card
goes down is dropped.

A closed buffer is chosen for output in a cycle when its card is up, and is
presented from the next cycle on, with ``status_cell_valid`` and the buffer
select in flops. The cell is held until taken, even if its card goes down
meanwhile. A status cell therefore leaves at least one cycle after its
buffer closes. The next buffer is chosen in the cycle a cell is taken, so the
output still passes one cell a cycle.

7.8 Peer clear
--------------

``peer.clear_valid`` zeroes the credit and the flow cell count of a slot
holding a VOQ of the card at once, also while the slot loads, and clears the
card's 64 ``credit`` bits. The table is cleared one VOQ a cycle, and the last
step is repeated until no status entry is queued or being formed. Meanwhile
picks for that card are held off, and so are all grants. A card can come up
in the cycle of its clear, and a grant of the new session applied before the
walk reaches its VOQ would be zeroed.

Status entries toward the card are dropped from the cycle of the clear until
the walk ends, because an entry read from a VOQ that the walk has not reached
holds the counts of the old session. No table operation forms an entry while
the walk runs, so every entry read before the walk has left by its end. The
backlogged VOQs of the card then owe an entry, so the first status of each
VOQ after the clear reports ``sent`` and ``returned`` of zero, and its first
cell carries flow cell count 0.

7.9 Limits
----------

The following table lists the stated limits.

===================================  ============================================
Case                                 Limit
===================================  ============================================
One VOQ alone                        One cell a cycle while its pages are
                                     committed two ahead of the read. A read
                                     whose ``next2_ok`` is clear, or whose
                                     next page is the committed tail, costs
                                     a cycle.
Two or more VOQs                     One cell a cycle.
Table operations                     One a cycle. A slot visit costs a load and
                                     a write-back, so VOQs that send one cell a
                                     visit take two operations a cell.
Sweep of a VOQ in a slot             Waits for its write-back.
Seal timers                          64 in flight. A full queue leaves the VOQ
                                     ready.
===================================  ============================================

The unit testbench (``dv/unit/fl_deq``) measured 0.50 cells a cycle for one
backlogged VOQ and 1.00 for eight. The longest wait for the status entry
that answers a grant was under 300 cycles with backpressure on every stream.

7.10 Arrays
-----------

The per-VOQ tables are held in ``fl_ram_1r1w``. The following table lists
them for the full build.

==================  ========  ======  ==========================================
Table               Entries   Bits    Ports
==================  ========  ======  ==========================================
Head and credit     8,192     115     operation read, write two cycles later
Page count          8,192     18      commit read, write a cycle later
Committed tail      8,192     39      commit write, operation read
Restart page        8,192     16      commit write, operation read
Parked page         8,192     16      write-back write, seal timer read
==================  ========  ======  ==========================================

Each of them is built from register-file macros (section 3.2), whose
separate read and write ports need no stall rule.

The arrays below stay in flops although each is over 4,096 bits.

==================  ======  ====================================================
Array               Bits    Reason
==================  ======  ====================================================
data, ready,        8,192   Read as whole 64-bit rows for the eligibility of
credit, busy        each    each destination, reduced for all 128 destinations
                            every cycle, and written at several VOQs a cycle.
owed                8,192   Set for every backlogged VOQ at once by the sweep
                            and when a card comes up, and scanned by rows.
written, commit     8,192   Mark the table entries written since reset. They
valid               each    must be cleared by reset, which RAM contents are
                            not.
Status buffers      7,680   Four buffers of 30 entries. A closed buffer leaves
                            as one control cell with all 30 entries at once.
==================  ======  ====================================================

7.11 Modules
------------

The unit is built from the modules below, one to a file in ``rtl/fl_deq``.

==================  ==========================================================
Module              Contents
==================  ==========================================================
fl_deq              Register settings and the connections of the modules.
fl_deq_alloc        Pick pipeline, slot allocation and the first-write bits
                    of the slots' VOQs (section 7.2).
fl_deq_pick         The four subschedulers and their pointers.
fl_deq_slots        The four slots with their cell and metadata arbiters
                    (fl_deq_arb).
fl_deq_slot         One slot, with the merge of events while it loads
                    (fl_deq_slot_merge).
fl_deq_table        Head and credit table (section 7.4).
fl_deq_flags        Per-VOQ flags in flops and the eligibility rows.
fl_deq_commit       Commit pipeline and the commit tables (section 7.5).
fl_deq_grants       Grant queue and the peer clear walk (section 7.8).
fl_deq_seal         Seal timers and requests (section 7.6).
fl_deq_scan         Owed status scan and refresh sweep (section 7.7).
fl_deq_status       Status entry buffers and control cells.
fl_deq_first        First set bit at or above a pointer.
==================  ==========================================================

8 Fabric transmit (fl_spray)
============================

8.1 Pipeline
------------

fl_spray takes one cell a cycle and places it on one of eight link queues. The
following table lists its stages.

=========  ===================================================================
Stage      Work
=========  ===================================================================
Input      A status or credit cell is taken ahead of a data cell, the two
           control sources in round robin. Payload words past ``fill`` (data)
           or past the entry count (control) are cleared. The cell enters a
           two-entry skid buffer.
Lookup     Cells taken back from the links wait in a queue of 17 cells and
           go ahead of new cells. A new cell is taken only while that queue
           is empty. The destination's bit of each link's reachability map
           and ``peer.up`` are read into a register, and read again every
           cycle while the cell waits in the place stage.
Place      A new cell is stamped from its destination's sequence state. The
           cell is pushed to the least backlogged eligible link, ties broken
           round robin, or discarded (8.3).
Link       Each link has a queue of two cells and a serializer that sends one
           256-bit beat per accepted beat of the PCS, computing the header
           check and the CRC-32 as the beats leave.
=========  ===================================================================

With two cells a link, one on the wire and one waiting, the eight links stay
busy when one cell a cycle is offered. With one cell a cycle offered and the
PCS ready on 69 % of beats, the unit testbench measures at least 99.9 % of the
accepted beats of every link carrying cells rather than idle cells.

8.2 Sequence state
------------------

Each card has, in flops, the next sequence number, the port, class and flow
cell count of the last data cell sent to it, and the port and class of the
one before, each reference with its valid bit (36 bits a card). A data cell
reads its card's entry in the place stage, and the updated entry, with the
last cell's fields moved to the second reference, is written one cycle later
to keep the link choice off the entries' write enables. A cell to the same
card in that cycle reads the pending entry. A control cell reads the entry
without changing it. ``peer.clear_valid`` zeroes the entry of
``clear_card``. A clear and a cell to the same card in one cycle are applied
clear first, so the cell sees sequence 0 and no previous cell. A clear in the
cycle of a pending write wins over that write.

8.3 Placement rules
-------------------

A link is usable for a cell when it is up, enabled in ``LINK_MASK`` and its
map holds the destination. It is eligible when it is also free of flow
control and its queue has room. The following table gives the outcome of a
cell in the place stage.

==========================================  =================================
Case                                        Outcome
==========================================  =================================
Data cell to a card whose ``peer.up``       Discarded, not counted. A new
bit is clear                                cell takes no sequence number.
Data cell with no usable link               Takes its sequence number (new
                                            cell) and is discarded, counted in
                                            ``UNREACH_DROP``.
Control cell with no usable link            Discarded, not counted. The
                                            protocol repeats its content.
A usable link but none eligible             The cell waits, and the cells
                                            behind it wait too. The outcome
                                            is decided again every cycle
                                            from bits at most one cycle old.
Otherwise                                   Placed on the eligible link with
                                            the fewest queued cells.
==========================================  =================================

8.4 Link serializer
-------------------

At a cell boundary the serializer starts the head of its queue when the link
is up, enabled, reaches the cell's destination and has no flow control, and
for a data cell when ``peer.up`` of the destination is set. Otherwise it sends
an idle cell. A head that the link can no longer carry (the link is down or
disabled, its map lost the destination, or the destination of a data cell is
not up) is taken back to the lookup stage with its header unchanged and
placed again, so it keeps its sequence number. A data cell whose card is not
up is dropped there, so no cell numbered before a peer clear can leave after
it. Such a head is chosen among the links in one cycle and taken in the next,
and only if its link still cannot carry it then. A head held only by flow
control stays in its queue. ``peer.up`` is registered for the serializers.

The queue of taken-back cells has room for every cell that the link queues
and the place stage can hold together (8 x 2 + 1). Cells enter that set only
as new cells, and a new cell is taken only while the queue is empty, so the
queue never fills and a head is taken back in the cycle after it is chosen,
one a cycle. The cell waiting in the place stage therefore never depends on
a take-back that needs the place stage, whatever the order of link falls,
map changes and flow control, and a full link frees its room as soon as its
heads can no longer be sent. The queue is held in ``fl_fifo`` on
register-file macros (3.2), and the design asserts the bound and that a
chosen head always finds room.

When a link goes down while a cell is partly sent, that cell is abandoned and
the link continues with idle cells from beat 0. The beat already in the
output register keeps its handshake and leaves whenever the PCS takes it. The
cells behind it are taken back and placed on other links. A cell counts as
partly sent once the PCS has taken its first beat. When the first beat is
still held in the output register, the cell stays at the head of its queue
and is taken back and placed again with its sequence number like the cells
behind it. The held beat then leaves alone, and no receiver accepts it as a
cell because the beats that follow belong to an idle cell.

8.5 Reachability
----------------

A reachability update replaces the map of its link and restarts the link's
age counter. A map is cleared when its counter reaches ``REACH_AGING`` cycles
and whenever the link is down. A link going down in the cycle of an update
wins. ``dst_reachable[c]`` is registered, one cycle behind the maps, and is
zero for cards outside the build. ``link_up``, ``link_fc``, ``LINK_MASK`` and
``REACH_AGING`` are registered where they enter fl_spray, so a change of any
of them acts one cycle later.

9 Fabric receive (fl_frx)
=========================

9.1 Link receive
----------------

Each link registers its input beat and delineates cells from the header check.
In HUNT every beat is tried. A correct header moves the link to PRESYNC with
that beat as beat 0. In PRESYNC the header is checked every eight beats, one
failure returns the link to HUNT (the next beat is the first tried again), and
the sixth correct header after the one found in HUNT moves it to SYNC. That
sixth cell is the first one accepted, so after a clean start the seventh cell
of a link is the first delivered. In SYNC a cell whose header fails is dropped
and counted in ``CRC_DROP``, and the seventh such cell in a row returns the
link to HUNT (it is counted too). A link that is down is held in HUNT and its
flow-control bit is cleared. The link state is registered with the input beat,
so a cell whose last beat was taken before ``link_up`` fell is still checked
and queued.

An accepted cell is assembled over its eight beats while the CRC-32 is
computed, and is dropped and counted if the CRC-32 fails. A good cell sets the
link's flow-control bit. Idle cells end there. Data and control cells whose
``dst`` is not ``card_id``, or whose ``src`` is outside the build, are
dropped without a count. The rest enter a link queue of two cells.

9.2 Merge and routing
---------------------

The link queues are merged in round robin, one cell a cycle, into a pipeline
of four registers that all advance together. Reachability cells leave as
``reach`` with the link index and control cells go to the splitter (9.4), both
without waiting. Data cells are parsed (9.3) and leave as ``rcell``.
``rcell_ready`` is the only thing that holds the pipeline. The links can bring
one cell a cycle, so fl_reseq must take a cell every cycle on average. A
link queue that overflows loses the cell, which an assertion reports.

9.3 Record parser
-----------------

The parser locates at most four record starts in three stages. The first
reads every payload word as a delimiter and computes where the record after it
would start. The second follows the chain to the third start, and the third
finds the fourth start and reads the length and error of each. The rules are
as follows.

* The first start is ``first_off`` when it is below ``fill``.
* A record at word ``w`` with length ``len`` is followed by a start at
  ``w + 1 + ceil(len / 8)`` when that is below ``fill``.
* A delimiter whose check field or reserved bits are wrong is reported with
  ``err`` set and its stored length, and the walk ends at it, because its
  length cannot be trusted.
* A void cell carries no record starts, because after a memory error its
  payload can hold stale or corrupted delimiters.

9.4 Control cells
-----------------

A control cell puts its sequence information into a queue toward fl_reseq, its
restart code (when not ``RESTART_NONE``) into a queue toward fl_credit, and its
status and grant entries, as a cell, into the splitter queue. Entries past
``fill`` or of another type are ignored. The splitter takes one status entry
and one grant entry a cycle from the head cell. The following table lists the
queues.

=================  =======  ======================  ========================
Queue              Depth    Storage                 Full
=================  =======  ======================  ========================
Sequence info      8        Flops                   The item is dropped.
Restart            4        Flops                   The item is dropped.
Cells to split     32       RAM wrapper, register-  The cell's entries are
                            file macros             dropped.
Status entries     128      RAM wrapper, register-  The entry is dropped.
                            file macros
Grant entries      60       RAM wrapper, in flops   The entry is dropped.
=================  =======  ======================  ========================

The consumers set the rate. fl_credit takes one status entry a cycle
(section 12.2) and fl_deq at most one grant entry a cycle. The splitter
sustains one status and one grant entry a cycle, which is what they take,
and splitting more entries a cycle would only move the wait into the entry
queues. The split does not wait for room in an entry queue. fl_credit holds
its intake for a few cycles at a time only, so the status queue stays nearly
empty, and entries wait as cells in the cell queue while control cells
arrive faster than one entry a cycle.

The depths are set by bring-up. A peer that comes up owes a status entry for
every backlogged VOQ toward this card, up to 64, and fills a cell at one entry
a cycle. When four cards come up together, each card receives three cells of
30 entries at once, three more about 30 cycles later, then the last entries
and the grants. The cell queue holds these cells while the splitter works
through them. The status queue covers the intake's short holds. Part of a
burst of more than 32 cells can be dropped, and the refresh sweep repairs it
(specification, section 8.3).

Every dropped item and entry counts once in ``ENTRY_DROP``. Since a whole cell
of entries can be dropped in one cycle and the counter takes one event a
cycle, the count owed is kept (up to 65,535) and paid out one event a cycle,
so ``ENTRY_DROP`` can trail the drops by as many cycles as entries were
dropped.

10 Resequencer (fl_reseq)
=========================

10.1 Windows
------------

Each source card has a window of 1,024 sequence numbers. Its head, its
frontier (the number after the highest one known to have been sent), its
held-cell count and the 64 arrival bits of the map word that holds the head
are kept in flops. The other 15 words of the window's arrival map sit in a
table of 64-bit words, two copies written together, so an arrival and a head
load each have a read port. A word valid bit per (source, word) in flops marks
the words written since the head last entered them, so the map needs no sweep
after reset or a window clear. When the head crosses into the next word, that
word is read into the head flops and its valid bit is cleared, since the same
table word then serves the next lap of the window. A window of fewer than 128
cells, as in the proof, keeps two words of half a window each. An arrival is
added to the held-cell count one cycle after its commit, and a window clear
waits for that cycle.

The following table lists the large arrays of the unit (full build).

==================  ========  ======  ======================================
Array               Depth     Width   Access a cycle
==================  ========  ======  ======================================
Slot table          131,072   12      arrival write, release read
Arrival map (x2)    2,048     64      arrival read and write, head load read
Page header fields  4,096     131     arrival write, release read
Exposure records    2,048     31      frontier write, record load read
Last control cell   128       36      control cell write, hole read
Flow state          8,192     100     one read-modify-write
==================  ========  ======  ======================================

The arrays below stay in flops although each is over 4,096 bits (full build).

==================  ======  ====================================================
Array               Bits    Reason
==================  ======  ====================================================
Head map words      8,192   The release choice needs the head bit of all 128
                            sources every cycle, and an arrival sets a bit of
                            its source's word in the same cycle.
Flow valid          8,192   Marks the flow state entries written since reset,
                            so it must be cleared by reset, which RAM contents
                            are not.
Flow open           8,192   Read 64 flows at a time when a hole stays unnamed
                            (10.5), and cleared by reset.
==================  ======  ====================================================

The slot of sequence number ``s`` from card ``c`` is ``{c, s mod 1024}`` and
holds the egress page of the cell. It is read only for a sequence number whose
arrival bit is set, so its contents need no valid bit. The header fields that
reassembly needs (flow, flow cell count, ``first_off``, ``fill``, ``prev_*``,
``prev2_*``, ``void_cell`` and the record starts parsed by fl_frx) are kept
per page.

The last control cell of each source is kept with a flag that it may still
name a hole. The flag is set only if the cell's ``seq - 1`` lies in the
window when it arrives, and it is cleared when the head's top four bits
reach two more than those of the cell's ``seq``, a window or more past it.
A control cell therefore never names a hole of a later lap.

10.2 Arrival
------------

A cell is taken from ``rcell`` and its map word read in the same cycle. One
cycle later it is compared with its source's head in serial-number arithmetic
and one of the following happens. The comparison uses copies of the source's
head and the number after it, head map word, load flag, flush flag and up bit
that are kept beside the cell and updated with the per-source state. Whether
the release issued in the cycle before took the cell's source is looked up in
the same way a cycle ahead, so no lookup by source lies in the decision.

==========================  =================================================
Cell                        Outcome
==========================  =================================================
Source not up or clearing   Dropped, not counted.
Behind the head             Dropped, ``window_drop``.
In the window, bit set      Dropped as a duplicate, ``window_drop``.
In the window, bit clear    Written to fl_egq, slot and map written, held.
Beyond the window           The window is forced forward (10.4). The cell
                            waits until it lies inside.
==========================  =================================================

The peer state (``peer.up``, ``peer.clear_valid``) enters fl_reseq through a
register, so it takes effect one cycle later than at the other units. A write
to the map word read by the next cell is forwarded to it. ``rcell_ready``
is low only in these cases: fl_egq has no free page outside the bank it reads
in that cycle, the cell belongs to the head word while that word is being
loaded (two cycles), and a cell beyond the window, until the head has moved.

10.3 Hole exposure times
------------------------

Every move of the frontier past numbers not yet seen, by a cell or by a
control cell's ``seq``, records the new frontier and the time. Records closer
in time than ``HOLE_TIMEOUT`` / 8 are merged into one, so 16 records per
source cover two timeouts of moves. The oldest record of each source is kept
in flops, and a record is dropped when the head passes its end. The frontier
is compared and moved one cycle after the arrival or control cell, to keep the
arrival decision off the 128 frontiers, and the record is written one cycle
after the move, stamped with the cycle of the arrival. A forced source is held
from release in both cycles, because only forcing can pass the holes of a new
record at once. A window clear of the source in either cycle cancels the
move. A control cell's sequence information passes a
register stage before it moves the frontier. A hole at the
head expires when the oldest record is ``HOLE_TIMEOUT`` old. Because of the
merge, a hole can expire up to ``HOLE_TIMEOUT`` / 8 cycles early, and never
late. ``HOLE_TIMEOUT`` must stay below 32,768 cycles (the time stamps are 17
bits). Its value is copied into a flop, so a write takes effect one cycle
later.

Expiry is checked for 32 sources a cycle (a pass takes 4 cycles) and for the
source whose release was applied in the previous cycle, so holes left behind a
run of cells are declared one after another without waiting for the pass. A
source whose release entered a new map word is checked again in the cycle
after the word is loaded, because the first check falls in the load. A
source is not checked in the cycle its release drops its oldest record. The
expiry flag is set within 4 cycles of the deadline. The hole is then chosen
within two cycles, when its subscheduler next decides, and issued one cycle
later, unless other sources hold the release.

10.4 Release
------------

One sequence number leaves a window a cycle. The choice is made by two
subschedulers, one for the even and one for the odd sources, each with its own
round-robin pointers for holes and for cells. A decision is taken in one cycle
and issued in the next, so the state of a released source is updated before it
takes part in a decision again. The subscheduler whose turn it is decides, and
the turn alternates every cycle. When it has nothing to release the other
decides in its place. The source issued in the deciding cycle is left out of
that decision. When no other source has anything to release, that source is
taken again for the number after its head, so one source alone still releases
a cell a cycle.

The first choice, whatever the turn, is the source whose hole is issued in the
deciding cycle, when the number after that hole is a cell, a forced hole or a
due hole of the same exposure record. The source is then released again in the
next cycle, so the cell that names the lost flow follows at once and a run of
expired holes leaves one a cycle. A source whose cell is issued in the
deciding cycle is chosen first in the same way when the number after that
cell is a due hole of the same exposure record. Such a hole may have been
merged into an older record, and its deadline then leaves no room for the
expiry check after the cell. Otherwise the source of a hole declared by
the release issued in the cycle before goes first. Within a subscheduler the
choice then goes round robin over sources with an expired or forced hole at
the head, then round robin over sources with a cell at the head. A pointer
moves only when its decision is issued. A cell beyond the window sets a target
head, and the source's holes up to it are declared at once.

A source pauses for two cycles when its head enters a new map word, and for one
or two when a release drops its oldest exposure record. It is not released
while the cell in arrival carries its head number, nor while that cell lies in
the next map word and the head is about to enter it. These conditions are
tested when the decision is taken and again when it is issued. An issued
decision is dropped if one of them has arisen in between, if the source no
longer has a cell or a due hole at its head, if a window is cleared in that
cycle or if the release queue has no room.

The issued release moves the head, the head bit and the other per-source flags
at once through its one-hot vector. Everything addressed by the chosen source's
index (the slot, header and name tables, the map word load and the exposure
records) follows one cycle later from registers. The head bit of every source
is kept in a flop, whose next value is taken at the head and one past it.

A window cleared by a restart (section 2.3) is emptied once its source holds no
cell. The lowest such source, leaving out the one issued in that cycle and
any whose arrival count or hole record is still pending, is found in one cycle
and cleared in the next, unless an arrival count or a hole record of its own
is applied then.

Each released or declared number gives one ``retire`` event ``{src, 1}``. A
released cell reads its slot, then its page's header fields, and enters an
8-entry queue toward reassembly. Releases stop while that queue could not take
every release in flight.

10.5 Reassembly
---------------

Flow state is read when the operation enters, the read data is registered,
and the state is written in the cycle after that, with the two writes before
it forwarded. A valid bit per flow in flops marks the
entries written since reset. The state holds the received count, the expected
flow cell count, whether a record is open or being skipped, the open record's
remaining words, start page and word, length, pages touched, second page and
last page. An open bit per flow in flops mirrors whether a record is open.

A hole does not name its flow. When the last control cell of its source has
``seq`` one or two past the hole, the release reads the flow from that
cell's ``prev_*`` or ``prev2_*`` fields and the hole's operation runs at
once. Otherwise the hole waits for the next two releases of its source, in
two flags per source: ``unnamed1`` marks the number before the current one
as a waiting hole, ``unnamed2`` the one before that. A released cell names
both through its ``prev2_*`` and ``prev_*`` fields, and their operations
run first, the older one first, one a cycle, before the cell's own. An
operation of a hole opens no packet, so a hole named by a control cell may
run ahead of an older hole that still waits. Every cell of the source runs
after all of them.

A hole named by the control cell's ``prev2_*`` fields runs its ``prev2_*``
loss at once, but the next number may still be a cell whose ``prev_*``
fields name the same hole, and such a name counts the lost cell. A third
flag per source, ``uncounted``, marks the number before the current one as
such a hole. When the next release is a cell, its ``prev_*`` loss runs
before the cell's own operation and counts the hole. When it is a hole, the
flag is dropped and the count is left to the gap at the flow's next cell.

A ``prev_*`` loss whose flow cell count is 128 or more ahead of the expected
one is stale and changes nothing. Otherwise it discards the flow's open
packet, counts the lost cells and makes the next cell enter at
``first_off``. A ``prev2_*`` loss discards the open packet and makes the next
cell enter at ``first_off``, and its count is left to the gap at that cell.

A waiting hole is unnamed when the release after the next is a hole too (or
a cell without the field that would name it). Before that release is
handled, the open bits of the source's 64 flows are copied and every flow
found open is sent through the pipeline once, one a cycle, to discard its
open packet. The flow cell count is left as it was, so a later gap still
counts the lost cells. A source with no open flow skips the copy, so a long
run of holes still leaves at one a cycle.

For a cell of a flow, the following rules apply in this order.

=================================  ==========================================
Case                               Outcome
=================================  ==========================================
Flow cell count not the expected   The open packet is discarded, the cell is
one, or void cell                  entered at ``first_off``.
Open record continues              The page is linked to the previous one.
                                   The record completes when its remaining
                                   words fit in ``fill``.
Record starts and ends in the      Delivered, or discarded if ``err``.
cell
Record starts and continues        Opened, or skipped to the next cell's
                                   ``first_off`` if ``err``.
Void cell                          Its records are not parsed (9.3). Those
                                   that start in it are removed unseen.
=================================  ==========================================

Every removed packet is counted in ``packet_discard`` (up to 5 in a cycle, so
the field is 3 bits). Packets that start in a lost or void cell are
invisible to the egress and are not counted, so a void cell counts only the
open packet of its flow.

The received count of a flow goes up by one for each cell and each named
loss, plus the cells skipped in the flow cell count since the flow's last
cell. A flow without state (after reset or a window clear) starts from zero
and counts no skipped cells before its first one.

An ``open`` event is given for every cell and loss of a flow, and whenever a
flow's open state or remaining cell count changes. It carries the received
count. The remaining cells are the remaining record words divided by
30 and rounded up, computed by a multiplication with 2,185 / 65,536, which is
exact for every record length. A record being skipped is not reported as open.

10.6 Steps toward fl_egq
------------------------

fl_reseq writes each accepted cell on ``cw`` and receives the page in the same
cycle on ``cw_page``. Each reassembly operation that touches the buffer gives
one step on ``ev`` (``fl_egq_ev_t``), in flow order. The following table
lists its fields.

=================  ==========================================================
Field              Meaning
=================  ==========================================================
src, port, cls     The flow.
page, refs         The page of the cell and the number of records that will
                   release it. A page with ``refs`` 0 is freed at once.
link_valid,        The open record continues from ``link_prev`` into
link_prev          ``page``.
count, pkts        Up to 4 packets completed by this cell, each with its start
                   page and word, length, pages touched and second page. The
                   batch is known by ``page``.
discard_*          Release ``discard_pages`` linked pages from
                   ``discard_page``: the discarded open packet.
=================  ==========================================================

A record is counted in ``refs`` of every page it touches when it is delivered
or still open. Discarded records that start and end in one page, and records
being skipped, are not counted.

10.7 Peer restart
-----------------

``peer.clear_valid`` for card ``c`` forces c's window forward by 1,024
numbers. Held cells are freed in fl_egq through steps with ``refs`` 0, holes
are passed silently, and no ``retire`` is given. When c holds no cell, the
head and frontier return to 0, the arrival map and exposure records are
cleared, and the 64 flows of c are reset one a cycle, each open packet being
discarded. Cells from c are dropped meanwhile, which takes at most 1,024 + 64
cycles. The acknowledge that fl_credit sends after the clear must not bring
c's first new cell back before then.

11 Egress queue (fl_egq)
========================

11.1 Buffer and free lists
--------------------------

The 4,096 pages are spread over four banks of one-port arrays, page ``p`` in
bank ``p mod 4``. Each bank hands out never-used pages from a counter, then
freed ones from its own FIFO, and keeps the next free page in a register. A
write takes the next free page of a bank, chosen round robin among the banks
not read in that cycle. The two read addresses are registered a cycle ahead,
so the choice needs no arbitration, and one write and two reads proceed every
cycle. ``cw_ready`` is low only when every free page lies in the banks being
read. The bank chosen for the write is never read, so its address pins take
the write's page whether or not a write comes, and only the write enable
waits for ``cw_valid``. This keeps the cell write input off the address
pins of every macro, where the layout first missed timing.

Each page has a 3-bit reference count, set by the step that names the page.
Two release ports lower the counts. Port A takes the held page of a transmit
port that moves on, else a page with no reference, else the next page of a
discard walk. Port B takes a page that a packet leaves behind. The two ports
and the count set by a step make two read-modify-writes and one write of the
array in every cycle. No macro has that many ports, so the counts stay in
flops (12,288 bits). When both ports name one page, its two counts are taken
together. A count is read in one cycle and written back in the next, because
the read of 4,096 counts and the write do not fit one cycle. A page written
in the cycle between takes the value written, from two last-write registers.

A page whose count reaches 0 enters a sixteen-entry free queue, which takes two
pages a cycle and gives back one. The page at its head has its port looked up
for the occupancy count and returns to its bank one cycle later. Packet starts
wait while more than four pages are queued, and discarded pages and walks
while more than five are. A packet in progress never waits, as it gives back
at most one page a cycle. The releases of a start reach the queue two cycles
after it, and the entries above these levels hold what is on its way. A discard walk follows the page links from its first
page, one page every two cycles, as each link read is registered before the
count update uses it.

Occupancy counts a page for the port of its cell from the write until the page
is freed, so pages of incomplete packets count. ``occ.total_pages`` is the sum.
The write and the free both reach the counts one cycle late, because neither
the intake handshake nor the owner lookup leaves room for the counters in its
own cycle.

11.2 Flow queues
----------------

Completed packets are queued per flow as batches, one batch per reassembly
step and keyed by its page, linked in a batch-link table. Flows with queued
packets are linked in 64 lists, one per (port, class), with heads and tails in
flops and a membership bit per flow in flops. Each list also has a flag that is
set while its head is its tail, so a pop knows whether it empties the list
without comparing the two. The membership bits (8,192) are
read twice and written twice in a cycle, which no macro offers. A step whose flow is not a member
appends the flow with its batch as head. A step whose flow is a member links
its batch after the flow's tail, and a port serving that flow learns the new
tail in the same cycle, so a visit that ends as a batch arrives re-appends the
flow instead of dropping it. A flow that leaves at the end of a visit clears
its membership bit a cycle later, and a step of that flow in between sees the
leave from a register.

A step is registered as it arrives, and its membership bit is looked up in
the next cycle, because the 8,192-way select does not fit behind the input
delay of ``ev``. The flow's old tail is read once the membership is
registered, and the batch link is written a cycle later. When the step one
ahead belongs to the same flow, its batch is the old tail and comes from a
register, so the tail word, which a newly appended flow does not have yet, is
not read. A flow back from a visit is chosen among the ports a cycle before
its append and waits in a register, because the choice and the lookup of its
list's tail do not fit one cycle. A newly backlogged flow is appended first,
and the port stays in its append state until its flow is appended, so it
never looks idle while its flow is in no list.

The following table lists the queue arrays.

=================  ======  =======  =======================================
Array              Depth   Width    Access a cycle
=================  ======  =======  =======================================
Batch              4,096   ~200     step write, port read
Batch link         4,096   12       step write, port read
Flow tail (x2)     8,192   12       step read and write, pop read
Flow head          8,192   14       append write, pop read
Flow link          8,192   13       append write, pop read
=================  ======  =======  =======================================

11.3 Scheduling
---------------

A port's visit pops the head flow of one of its lists. Class 7 is served
first, then class 6, then classes 0 to 5 by deficit round robin with
``CLASS_QUANTUM[c]`` x 240 bytes a round. A visit sends whole packets until
``FLOW_QUANTUM`` bytes or its class's deficit are spent, at least one packet,
and the flow then goes to the tail of its list. Strict priority applies when a
visit starts: a visit in progress is not cut short. A round refills the
deficit of every backlogged class once none has deficit left, and the search
then starts at the class after the one visited last, so each class takes one
turn a round. The round is taken as soon as the port's visit is over, while
its flow is still being appended, so that the next choice is ready when the
port turns idle. The class choice is registered before the pop, so a flow
appended in the cycle before is not yet seen. A choice made beside the pick
that spends its class's deficit is dropped, because the port can be idle in
the next cycle and would give that class another visit. A flow back from a
visit counts for its list while its append is made, because its port becomes
idle in the next cycle and would otherwise choose a lower class.

One packet a cycle is picked among the ports that have a packet ready, whose
``tx_port_ready`` was high in the cycle before, that have deficit left and
that have fewer than 256 bytes picked and not yet sent. Bytes count the
packet length plus 20 when picked and leave the count as their segments go
out. A port's readiness is seen only at a packet start, and a packet that
finds its port not ready stops every port behind it on the stream. The limit
keeps that stop to a few cycles, and it still lets each port keep enough
64-byte packets in flight to cover the pipeline when the line takes a beat
only every other cycle. A port's deficit grows by
``PORT_RATE`` / 64 bytes each round (the bytes of 1,024 cycles at its rate)
and is charged the packet length plus 20 bytes. A port whose queue empties
keeps its deficit, cut to one quantum where it is more, so a gap of a few
cycles in its backlog does not cost it the rest of the round. Clearing it
instead left such a port waiting for the next round, which starts only once
every other ready port has spent its quantum. An overdraft is kept as well,
so emptying never forgives bytes already sent. A round starts only when no
backlogged and ready port has deficit left, and it refills every backlogged
port, ready or not. A port refilled only when ready would lose the rounds
that start while its line holds it, and two groups of ports that are ready in
turn would each miss every other round. A port that still has deficit at a round, because
it was not ready, is topped up to one quantum only. Ports therefore bank no
rounds, which would hold the next round back from a ready port whose deficit
is spent. Each port reads the next batch of
its flow while it sends the current one, so a port can send a packet every
cycle. The quanta are taken from the registers a cycle late. Each port
computes the charges of its own next packet, so the pick only selects among
results that are ready.

11.4 Transmit
-------------

Fetch reads up to two pages a cycle in packet order, one on each read port
of the buffer. Each port holds the last page of its last packet, and a packet
starting in that page reads nothing for it. A packet's second page comes with
the packet, so a packet that starts outside the held page reads its first two
pages in the cycle it starts. Later pages follow the page links at one a
cycle, because each link read takes a cycle. The next packet starts beside
the last read of the packet before it, so one packet starts every cycle
whatever page it starts in. The two reads of a cycle must use different
banks, and a second read of the first read's bank waits for the next cycle.
A port's held page is given back when the port has no more packets.

Fetched pages enter an eight-entry page queue in flops, which takes two pages
a cycle. The two entries at the head are loaded into two lane registers a
cycle ahead, selected by the pop of that cycle from the four entries that it
can bring to the head. A page arriving in the same cycle is taken from the
read data, as its entry is not written yet. Two reads a cycle over the two
cycles of a read, and the two pages that a packet start needs queued, take six
of the eight entries. The held pages of the eight ports are kept in one
``fl_ram_1r1w`` of 8 x 1,920 bits. A packet waits one cycle in a start stage
while its port's held page is read. When the packet before it ran on the same
port, the page is taken from the assembly window instead, because its write
may not have landed.

Assembly takes one packet a cycle and produces two 512-bit segments a cycle
from a window of two pages. It starts a packet only when the pages it needs
next are already fetched, so a packet never stalls once started. A start
that misses its port's held page and leaves its own first page gives both
pages back in the same cycle, one on each release port. The releases are
registered, so the counts change one cycle after the packet.

Segments wait in an eight-entry queue. Their control fields are kept in
flops and their data in two ``fl_ram_1r1w`` banks by slot parity (four
entries of 512 bits each, built in flops), so two segments are written and
two read in every cycle. A segment is read in the cycle after its write and
packed in the next. Packing puts two segments in each beat, which may hold
the end of one packet and the start of the next, or two whole 64-byte
packets. A packet of one segment waits a cycle for a partner while assembly
is still pushing.

A packed beat enters an output stage of two entries, the output register,
which drives ``line_tx_valid`` and ``line_tx``, and one skid entry behind it.
The stage takes a beat whenever its skid entry is empty, so packing never
sees ``line_tx_ready`` and the line can still take a beat every cycle. A beat
waits in the skid entry only while the beat in the output register is not
taken, and an offered beat is held unchanged until ``line_tx_ready``.

``tx_port_ready`` is sampled as a beat is packed. A packet start is packed
only if its port is ready and the beat in the output register holds no
segment of that port, because the line counts that beat against the port
only when it takes it. One port alone therefore gets a beat every other
cycle, which still carries its 64-byte packets at one a cycle. Sent bytes and
the transmit counters are taken from the output register when the line takes
the beat.

A packet released into an otherwise idle block is picked 8 cycles after its
step: 2 for the step registers and the membership lookup, 1 for the list
append, 1 for the registered class choice, and 4 for the pop and the head and
batch reads of the visit. A class of 0 to 5 whose deficit is not positive
first needs a class round for each 1,920 bytes of overdraft at the reset
``CLASS_QUANTUM``, up to five after a 9,216-byte packet, and a port whose
deficit is not positive one port round, each a cycle. From the pick, the job
queue takes 1 cycle, the first page read 3, a packet of three or more pages
up to 2 more for the pages it waits for, the segment queue 2 and the output
register 1, so the first beat is offered within 9 cycles. A packet of one segment
across two pages takes as long, as it also waits a cycle for a partner. This
gives the egress latency bound of 23 cycles. The output register adds one
cycle to every packet.

11.5 Results
------------

The unit testbench (``dv/unit/fl_egq``) measured the following, with every
port ready and the buffer filled before the output opens. In the transmit
side case the first packet of each visit starts in a page its port does not
hold and runs into a second page, and jobs enter the transmit side directly.
Seeds 1 to 10 gave 0.993 to 0.997 packets a cycle in the first case.

================================================  ============================  ============
Case                                              Result                        Run
================================================  ============================  ============
64-byte packets, 8 ports, line always ready       0.997 packets a cycle, two    ``fl_egq/1``
                                                  starts in 4,496 beats
64-byte packets, line ready every other cycle     0.985 packets a cycle         ``fl_egq/1``
Cell writes during reads                          no write stall in 4,419       ``fl_egq/1``
                                                  cycles
Port rates 1:2:3:4, shares of the bytes           0.101, 0.209, 0.299, 0.391    ``fl_egq/1``
Same, port 0 ready 24 cycles in 32                0.099, 0.196, 0.303, 0.402    ``fl_egq/1``
Classes 7 and 6 ahead of 0 to 5                   no class 0 to 5 byte in the   ``fl_egq/1``
                                                  first 1,000 cycles, no
                                                  class 6 packet before the
                                                  last class 7 packet
Class quanta 1:2:3:4:5:6, shares of the bytes     0.051, 0.093, 0.164, 0.184,   ``fl_egq/1``
                                                  0.236, 0.274
Transmit side alone, 64-byte packets of eight     960 packets in 959 cycles     ``fl_egq/1``
flows taking turns on one port, two a visit
================================================  ============================  ============

The rate test of the same testbench (``+test=rate``) drains every port
through a token bucket at ``PORT_RATE`` with a 9,236-byte cap, as the
top-level sink does, and keeps 256 pages queued per port. A port's share is
its bytes sent plus 20 per packet over 60,000 cycles after a 20,000-cycle
warm-up, corrected by the change of its bucket over the window, and it must
be at least 99 %. With ``+line_free`` every port is always ready and its
bytes sent alone must reach its rate. The following table gives the lowest
port share of each case.

================================================  ============================  ============
Case                                              Lowest port share             Run
================================================  ============================  ============
4 sources x 8 classes a port, 64 to 9,216 bytes   100.00 %                      ``fl_egq/4``
4 sources x 8 classes a port, 64 bytes            100.00 %                      ``fl_egq/5``
One flow a port, 64 bytes                         100.00 %                      ``fl_egq/6``
Two flows a port taking turns, 64 bytes           100.00 %                      ``fl_egq/7``
4 sources x 8 classes a port, 257 bytes           100.00 %                      ``fl_egq/8``
Every line free, 32 flows a port, turns that      100.61 %, 0.9983 packets a    ``fl_egq/11``
end inside a record, 64 bytes                     cycle
Same, 64 and 65 bytes                             101.14 %, 0.9980 packets a    ``fl_egq/12``
                                                  cycle
================================================  ============================  ============

The last two cases use 400 pages a port and a 30,000-cycle window after
6,000 cycles of warm-up, and a cell ends early at each record start with a
chance of 25 % (``+seal=25``), as a sealed page does.

The latency test of the same testbench (``+test=latency``) releases packets
of 64 to 9,216 bytes one at a time, each once the block has sent everything
before it, with every port and the line ready. Seed 2 with 2,000 packets
measured 15 to 22 cycles from the step to the first beat, 8 to 14 of them to
the pick and at most 8 from the pick to the line (``fl_egq/2``).

The resequencer testbench (``dv/unit/fl_reseq``) measured packet removal
between 400 and 420 cycles after each loss became visible with
``HOLE_TIMEOUT`` 400, for five losses in one source within one timeout, two
losses, and a lost last cell exposed by a control cell.

11.6 Limits
-----------

Fetch starts at most one packet a cycle. A packet that starts outside its
port's held page needs one read for its first page and one for each further
page, and a packet that starts in the held page needs none for its first
page. Two reads a cycle cover any mix of these for packets of up to two
pages. The second read of a cycle waits for the next one when it falls in the
bank of the first, which costs a start only when the packet before it also
needed two reads. Pages from the third on follow the links at one a cycle,
which is faster than assembly consumes them (30 words a page against 16 words
a cycle).

12 Credit scheduler (fl_credit)
===============================

12.1 Structure
--------------

fl_credit keeps the whole state of every egress flow in one RAM of 157 bits
a flow: the counts ``granted``, ``demand``, ``sent``, ``returned`` and
``received``, the open packet and its remaining cells, the expiry mark with
its time, ``used`` and the close flag of the newest grant. A second RAM of
25 bits a flow holds the newest reassembly step (``received``, open flag and
remaining cells) as fl_reseq reported it. Six bitmaps of
one bit a flow sit in flops, arranged per (port, class) as one vector of
sources: eligible, covered (coverage above zero), open, yield (active and
``used`` at least ``ACTIVE_QUANTUM``), close need (an open packet with
more remaining cells than coverage) and sweep (outstanding credit or
coverage). A seventh bitmap marks the flows whose record has been written
since reset, and a record not yet written reads as zero, so reset needs no
sweep of the RAM. An eighth does the same for the step RAM and is cleared
with the card. The status intake keeps a third RAM of 54 bits a flow with
the newest ``demand``, ``sent`` and ``returned`` it has taken, and two more
bitmaps, known and held (section 12.2). The scheduler never searches a RAM.
It picks from the bitmaps with two round-robin arbiters per (port, class)
and reads the RAMs only for the flow it picked. The unit is split into
eleven modules, listed below.

===================  ========================================================
Module               Contents
===================  ========================================================
fl_credit_pick       Bitmaps, active-flow counts, shut-out and giving-way
                     flags, the places of classes 7 and 6, source arbiters,
                     class choice, token buckets, the pick register.
fl_credit_arb        Source round robin whose pointer a grant moves.
fl_credit_intake     Count RAM, known and held flags, repeat filter,
                     service of held flows, grant hold.
fl_credit_issue      Step RAM, visit queue, choice of the operation.
fl_credit_flow       Flow state RAM, read-modify-write pipeline, grant
                     entry FIFO.
fl_credit_merge      Status, step and expiry merge with the forwarding from
                     D2 (stage D1).
fl_credit_decide     Grant size, gates and new flow state (stage D2).
fl_credit_totals     Source reservations, port coverage, the masks toward
                     the picks, the ports' backlog flags.
fl_credit_sweep      Card clear sweep, refresh timer and sweep.
fl_credit_peer       Restart handshake, peer timers, ``peer`` output.
fl_credit_cells      Credit cell batching per source card.
===================  ========================================================

12.2 Pipeline
-------------

Every operation on a flow passes the same six stages, one a cycle, so the
RAM sees at most one read and one write a cycle. The stages are listed below.

=====  =====================================================================
Stage  Work
=====  =====================================================================
R      Choose one operation: card clear, visit, grant or status (a visit
       takes every other slot while a status or grant waits, and a grant
       goes ahead of a status), refresh.
A      Read both RAMs and the written bits of the chosen flow.
D0     Register the read data.
D1     Forward the record from D2, W, W1, W2 and the write buffer. Merge
       a status (each count kept if newer in serial arithmetic), take the
       newest reassembly step, and run expiry for a refresh. Compute
       outstanding credit, need and coverage.
D2     Forward ``granted``, ``used`` and the close flag from W. Size the
       grant, apply the gates, commit. The bitmaps, the token bucket and
       the pointers take the result a cycle later.
W      Write the flow record back, or into the write buffer. Add the deltas
       to the reservations and the port totals.
=====  =====================================================================

The RAM is built from two one-port banks, so a read and a write in one
cycle must go to different banks. The bank bit is the exclusive or of bit 0
of the source, the port and the class, so a stream of one class spreads
over both banks. A write that meets a read of its bank is held in a write
buffer of one record and written in a later cycle, when the read goes to
the other bank or there is none. A later write of the buffered flow
replaces the held record. An operation waits in R for a cycle only when it
would read the bank of both the operation in D2 and a held record of
another flow. When W and the buffer could both be written, the buffer
keeps the record whose bank differs from that of the operation in D2,
which keeps such waits rare.

Reassembly steps (``open``) have no ready and come up to one a cycle while
fl_reseq releases a window. Each step is written straight into the step RAM,
which is a register file with its own write port, and its flow is queued
for a visit, an operation that only merges the step into the record and
updates the bitmaps. Every operation merges the newest step of its flow,
so a visit is only needed to bring the bitmaps and the port coverage up to
date. The visit queue holds 32 flows, a step for the flow at its tail adds
nothing, and a visit that finds the queue full is dropped. The record then
keeps an older ``received``, which overstates coverage, until the next step
of the flow or the next refresh pass.

Every field of the record except ``granted``, ``used`` and the close flag
is final when an operation leaves D1. Those three are final only after D2,
and the one case D1 cannot see (an operation in D2 on the same flow while
this one is in D1) is repaired in D2 from the W register. A status that
reports more cells sent and returned than were granted, or a demand more
than a full VOQ (65,536 cells) ahead of its sent count, is dropped whole.
Statuses and reassembly steps of a card that is not up are dropped.

A grant goes ahead of a status, because the single pick register holds
back the picks of every port while it waits in R. A status that waits
costs no slot, since the statuses of a held flow merge in the intake.

A port has one decision in flight from its pick to two cycles after W. Its
token bucket, deficit counters and arbiter pointers therefore need no
forwarding, and the pick after it sees the updated bitmaps. A port can take
one grant every eight cycles, 240 bytes a cycle with full grants.

Restart events enter through a register slice, retire events and
reassembly steps through a register, and statuses through the intake's
input slots. The RAMs are read from registers in A, so no input of the unit
reaches a RAM address or the 128 reservations in its own cycle. The
configuration registers and the card number are registered once for the
whole unit.

Statuses reach R through fl_credit_intake, which takes one a cycle. Its
count RAM holds, for every known flow, the newest ``demand``, ``sent`` and
``returned`` taken since the flow's card came up, either those already
passed to the record or newer ones held until the flow's turn. A flow is
known once counts of it have been written, and held while they wait for
the pipeline. The
flags of a card that is not up are cleared, because its records are cleared
only then, and its held counts are dropped with them. The stages of the
intake are listed below.

=====  =====================================================================
Stage  Work
=====  =====================================================================
In     Two input slots, whose ready comes from a register. A status of a
       card that is not up when it is taken is dropped.
A1     Check the known flag and read the counts of a known flow. A status
       waits while another status of its flow is in A2 to A4.
A2     Register the counts read, or take the record's counts of a status
       that R dropped.
A3     Merge the status into them, each count kept if newer. A status with
       no newer count is dropped.
A4     Write the counts and set the known flag. Pass the flow and its
       merged counts to S1 directly, or set its held flag.
S0     Choose a held flow, read its counts and clear its held flag.
S1     Put the flow and its counts behind those waiting in three output
       slots, the first of which drives the status toward R.
=====  =====================================================================

A status with no count newer than those taken before it is a repeat, which
would change nothing in the record, so it takes no slot of the flow
pipeline. Most refresh statuses of a backlogged flow are repeats. Statuses
merged while their flow is held reach the record as one, so a flow waits
for the pipeline at most once however many of its statuses arrive
meanwhile.

A status that D1 drops as a protocol error was merged into the kept counts
first. D2 therefore hands the record's ``demand``, ``sent`` and
``returned`` back to the intake, where they take the A2 slot in the next
cycle while A1 waits, pass A3 unmerged and are written in A4 over the kept
counts. The kept counts then equal the record's again, so the repeat test
stays exact and later statuses of the flow are merged with counts the
record has accepted. Statuses of the flow merged between the S0 read of the
dropped status and that write are lost with it. Note that the source's
next status of the flow carries the same counts, so such a loss delays the
flow until its next event or refresh pass and never corrupts it.

A status in A4 goes to S1 directly when its flow is not held, no status
of the flow is in S1 or the output slots, and the slots have room.
Otherwise its flow is held and S0 reads the counts again later. The
service of the picked flow goes ahead of a direct status, and a row
service and a direct status take turns when both wait. The count RAM has
one read port, which A1 and S0 share, taking turns when both wait, and S0
never reads the flow that A4 writes in the same cycle. A status that goes
to S1 directly needs only the A1 read, so the intake takes one status a
cycle while the output slots have room. S0 serves the held flows a card at
a time. A round robin over the cards with a held flow chooses the next card
while the held flags of the current card, loaded into a row register, are
served in flow order, so a card change costs one cycle. The output slots are counted from registers alone, and
three of them keep one status a cycle going out.

A pick waits in R while a status of its flow is held or in A1 to A4, S1 or
the output slots, and S0 serves the picked flow ahead of the card rows. A
grant therefore sees every status of its flow that reached A1 before it,
and a pick waits only until that status has entered the pipeline.

12.3 Grant decision
-------------------

A flow with outstanding credit ``out`` (``granted - sent - returned``) and
need ``want`` (``demand - granted + returned``) is granted
``min(8 - out, want)`` cells, never fewer to fit an open packet. Each
(port, class) has two source arbiters. The round arbiter takes every
eligible flow, active or not, and every grant of the class moves its
pointer past the granted source, so an entering flow has no precedence
over the flows already waiting. The entry arbiter takes the inactive flows only,
and only grants to inactive flows move its pointer. A registered
entry-first flag per (port, class) is set while the class has a shut-out
flow and held while an inactive flow of the class still requests, because
the limit and shut-out flags drop in the very cycle a place frees. While it
is set, the entry arbiter's choice goes ahead of the round arbiter's. An
assertion checks after each grant that the flow is at the 8-cell cap or has
no need left.
Coverage is ``granted - returned - received`` and a flow is active while it
has an open packet or coverage above zero.

A grant commits when the card is up and all of the following hold:

* the source reservation plus the grant is at most 1,024,
* ``occ.port_pages[p]`` plus the port's coverage plus the grant is below
  ``EGQ_PORT_LIMIT``,
* ``occ.total_pages`` plus all reservations plus the grant is below
  ``EGQ_GLOBAL_LIMIT``, or below that plus ``EGQ_COMPLETE_RESERVE`` for a
  grant that completes an open packet (remaining cells at most coverage
  plus the grant),
* the flow is already active or the port has fewer active flows than
  ``ACTIVE_FLOW_LIMIT``,
* the flow is not giving way, or its open packet has more remaining cells
  than its coverage.

A flow is shut out when it is eligible, inactive, within its source window
and its port is at ``ACTIVE_FLOW_LIMIT``. The pick module keeps a shut-out
flag per (port, class) and from it a giving-way flag. The flag is set for
a class with a shut-out flow, for every class 0 to 5 when any of classes 0
to 5 has one, and for every class below 7 or 6 when that class has a
shut-out flow that can take a place. A flow of class 7 or 6 can take a place
while the hand-down flag does not hold it back and, toward classes 0 to 5,
while the count of active flows of classes 7 and 6 is below
``ACTIVE_FLOW_LIMIT - 1`` (1 at a limit of 1). Otherwise the lower flow
would give way and then take its own place back, because the strict flow is
still masked. An active flow whose ``used`` has reached ``ACTIVE_QUANTUM``
in a class with the giving-way flag gives way. Its grants carry the close
flag, and it is granted only while its open packet needs credit. ``used``
counts the cells granted since the flow became active, and a grant to an
inactive flow sets it to the grant. A flow that gave way and leaves the
active set is already behind the entry pointer, which passed it at its own
entry, so the next flow in the order of entry takes the freed place.

The places of classes 7 and 6 are kept per port from registered flags. A
second count beside the active-flow count holds the active flows of classes
7 and 6, and a waiting flag per (port, class) is set while an eligible,
inactive flow of the class is within its source window. While a class 0 to 5
is waiting and the count is at ``ACTIVE_FLOW_LIMIT - 1`` (1 at a limit of
1), inactive flows of classes 7 and 6 are masked from the picks. A flow of
class 7 or 6 whose update takes it out of the active set, in a cycle in
which a lower class has its shut-out or entry-first flag set, sets a
hand-down flag of the port with its class. While the flag is set, inactive
flows of that class and above are masked. A grant to an inactive flow of a
lower class clears it, and so does a cycle with no lower class waiting. The
masks act on the picks only, so the active gate in D2 still bounds the
active flows.

A refused pick changes nothing and the port picks again. The picks are
masked so that a refusal is rare: a source needs a reservation of at most
1,016 cells, a port at its active limit picks only active flows, a flow
that gives way is picked only with its close-need bit set, and a port
picks only flows with an open packet while the global gate is closed.

Open packets can only finish if the buffer holds every active flow's open
packet at once. The limits must therefore keep ``ACTIVE_FLOW_LIMIT`` times
38 cells (the most a 9,216-byte packet leaves open) below
``EGQ_PORT_LIMIT``, and eight times that within ``EGQ_GLOBAL_LIMIT`` plus
``EGQ_COMPLETE_RESERVE``. The reset values meet this in the full build
(456 of 1,024 and 3,648 of 3,840). In the reduced build, whose limits are a
quarter, ``ACTIVE_FLOW_LIMIT`` must be lowered to 2 before traffic of
jumbo packets.

The token bucket of a port gains ``PORT_RATE + PORT_RATE * CREDIT_MARGIN /
64`` each cycle while the port is below its backlog target, and 27/32 of
``PORT_RATE - PORT_RATE * CREDIT_MARGIN / 64`` otherwise (section 12.9). The
lower gain takes two more register stages, the second subtracting its input
shifted right by 3 and by 5. The bucket is capped at two full grants (3,840
bytes) and charged 240 bytes a granted cell. Every
reassembly step of a received data cell carries the cell's spare words
(``fl_open_t.spare``, 30 less its ``fill``), and the bucket of the step's
port gets back 8 bytes a word. The refund is registered and added to the
port's gain a cycle ahead of the bucket, so the bucket's adder keeps its
three operands. A port may pick when it holds one full grant of tokens. Classes 7 and 6 are served strictly first. Classes 0 to 5 share by
deficit round robin in cells: a class newly visited adds ``CLASS_QUANTUM``
to its deficit, each grant subtracts its cells, the class is left when its
deficit is not positive, and a class passed over with no request loses a
positive deficit.

12.4 Reservations and sweeps
----------------------------

The reservation of each source (``R_s``), the sum of all reservations and
the coverage of each port are registers. ``R_s`` is kept as granted less
returned less the cells retired for the source, because retire events count
every slot of the window, lost ones included. The grant and status
deltas of an operation are added in W, a cycle after its decision, to keep
the decision off the adders of 128 sources. The gates in D2 therefore add
the deltas of the operations in W and W1 that the registers do not hold
yet. Retire events are applied a cycle after they arrive. A retire larger
than the reservation clamps it at zero and fires an assertion.

Statuses, reassembly steps and restart events are taken from the first
cycle after reset, because no sweep runs then. A card clear writes zero to
the whole record of each of the card's 64 flows through the pipeline, then
zeroes its reservation and pulses ``peer.clear_valid``. The refresh sweep
starts every ``REFRESH_INTERVAL`` cycles, loads the sweep bits of one
source at a time and passes each flow with outstanding credit or coverage,
so a sweep takes about one cycle per card and one per flow it passes. A
lost status can leave outstanding credit on a flow whose cells were all
received, so coverage alone does not select the flows. The pass resends the grant
entry, with the close flag of the newest grant, of a flow with outstanding
credit, and runs expiry on every flow it passes.

Expiry compares a free-running 24-bit cycle count with the time of the
mark. A pass that finds ``received`` behind ``sent`` and no mark takes
``sent`` and the time as the mark. The first pass at least
``3 x CELL_LIFETIME`` later raises ``received`` to the mark if the mark is
newer, drops the open packet in that case, and takes the current ``sent`` as
the next mark at once when ``received`` is still behind it. A reassembly
step whose ``received`` is older than the held count is ignored whole. The
raise stays in fl_credit and is not handed to reassembly, which removes a
packet left open by a loss that no reference names on its own (10.5).

12.5 Restart controller
-----------------------

Each peer card has a phase, a deadline in cycles, three flags (up,
requesting, answer) and an unreachable timer. The phases follow the restart
states of the protocol section of the specification: silent for three
lifetimes and two refresh intervals after reset, quarantine for one lifetime
and one refresh interval, and a window of two lifetimes and one refresh
interval after an acknowledgement, which a repeated request restarts. The
quarantine timer ends 64 cycles early, one cycle for each flow the card
clear writes. The clear also waits for the RAM bank of the operation ahead
of it (section 12.2) and takes about 80 cycles, at most 90, so a lone
card's quarantine ends up to 26 cycles after ``L + T`` and the rounding.
Cards are cleared one at a time, so quarantines that end together end about
80 cycles apart. A phase sets its deadline when it is entered. A restart
event is decoded to one bit per peer, and each peer's update reads its own
phase, so no phase or deadline is selected by the event's card number on the way from the restart slice to the
deadline registers. A sweep checks the deadlines of eight peers a
cycle, so a wait ends between its register value and one round of 16
cycles (2 in the reduced build) later. The decisions taken here are these.

* The own card needs no handshake. It is never sent a request, is marked up
  when the silence after reset ends and is not watched for reachability.
  Restart codes from the own card are dropped.

* Requests go only to reachable peers, at the refresh ticks.
* A peer that has been unreachable for one lifetime while up is marked down,
  goes through quarantine, is cleared without an acknowledgement unless it
  sent a request meanwhile, and is then asked to restart once it is
  reachable. This holds in the window after
  an acknowledgement as well, and taking the peer down there ends the
  window.
* The unreachable timer is a flag and a deadline per peer beside the phase,
  so the window keeps its own deadline while the timer runs. The sweep reads
  both deadlines of the same eight peers. It starts the timer at the first
  visit that finds the peer up and unreachable, stops it at a visit that
  finds the peer reachable or down, and takes the peer down at the first
  visit at or after the deadline. A peer is therefore taken down at least
  one lifetime and at most one lifetime plus one round after it became
  unreachable, and one round more when ``CELL_LIFETIME`` is not a multiple
  of the round. The deadline is held in 22 bits, two more than
  ``CELL_LIFETIME``, because it is never more than one lifetime ahead.

12.6 Credit cells
-----------------

Grant entries wait in four batch buffers, each holding up to 30 entries for
one source card. A buffer leaves as a credit cell when it is full, when its
first entry has waited ``CTRL_WAIT`` cycles, or when an entry for a fifth
card needs a buffer. Handshake cells carry no entries and alternate with
batches while both wait, because after reset the requests to every
reachable card would otherwise hold grant entries back. Entries and buffers for a card that is not up are dropped, because
they would be stale once it comes back.

12.7 Area notes
---------------

The eight bitmaps of section 12.1 and the two of the intake take 81,920
flops in the full build, and the 128 source arbiters 128 inputs each. The
intake's count RAM holds 8,192 words of 54 bits. Two bit selects of 8,192
to 1 read the open and covered bits of the flow that changes in a cycle, to
keep the active-flow counts exact.

12.8 Event outputs
------------------

The ``stat`` output (``fl_credit_stat_t``) is registered and carries one
cycle of pulses, listed below.

===============  ============================================================
Field            Pulse
===============  ============================================================
``grant``        A grant committed, with ``grant_port``, ``grant_cls`` and
                 ``grant_cells`` (zero in other cycles).
``grant_close``  The committed grant is a closing grant.
``refused``      A picked flow reached the decision and was not granted.
``restart``      A restart request from a peer was taken, one ignored in
                 quarantine included.
``peer_down``    The number of peers that went from up to down in the cycle,
                 up to eight from one round of the unreachable watch and one
                 by request.
``ctrl_cell``    A credit or handshake cell left toward fl_spray.
===============  ============================================================

12.9 Incast shares
------------------

Under 7:1 incast the sources' shares of the port are set by the credit loop
only if the egress backlog of the port stays small against a share. The
incast run of seed 12 was traced per source at port 2 of FIC 0 over cycles
31,000 to 231,000, with temporary probes in a copy of the testbench and of
the scheduler that are not part of this revision. The probes counted the
grant entries leaving FIC 0, the status entries and data cells arriving from
each source, and the expiry passes of the flows. The following table gives
the trace on the design before the backlog target.

====  ======  =======  ========  ========  ==========  =========  ==========
Card  Grants  Cells    Returned  Cells     Words       Part-full  Share of
              granted            sent      a cell      cells      equal
====  ======  =======  ========  ========  ==========  =========  ==========
1     165     1,320    0         1,320     29.67       27         0.982
2     165     1,320    0         1,320     29.72       25         1.038
3     164     1,312    0         1,312     29.62       30         1.002
4     164     1,312    0         1,312     29.65       26         0.986
5     165     1,320    0         1,320     29.72       27         0.975
6     165     1,320    0         1,320     29.71       26         1.031
7     165     1,320    0         1,320     29.65       27         0.985
====  ======  =======  ========  ========  ==========  =========  ==========

Every grant was a full grant of 8 cells with the flow at zero outstanding
credit, none was closing and no credit was returned. Expiry passes found 41
marks due, and none raised ``received``, because every mark was already
received. The cells of the sources therefore agree within 0.6 % and so do
their words a cell, while the delivered bytes differ by 6 %. The sources
part in the egress buffer. The credit rate of 240 bytes a cell plus the
margin came out at the line's drain of about 226 line bytes a cell, so the
backlog of complete packets had no level to return to and reached 565
pages. A source's bytes in the window are its cells less its change of
backlog, and the split of that backlog among the sources at the two ends of
the window is decided by the egress flow order (whole packets up to
``FLOW_QUANTUM`` a visit), not by credit. Seed 13 gave the same picture,
0.965 to 1.039 of equal.

The fix is in the token bucket (section 12.3). fl_credit_totals registers a
flag per port that is set while ``occ.port_pages[p]`` plus the port's
coverage is at or above ``24 x (active flows + 3)``, and the bucket then
gains 27/32 of the rate less the margin instead of the rate plus the margin.
The bucket counts record bytes, and 64-byte packets take 7/6 of their record
bytes on the line, so the lower gain stays below the line's rate at every
packet size. The backlog is held near the target whatever the packet mix.
The target is computed from the registered active-flow count with a constant
multiplier, and the flag reaches the bucket two cycles after the occupancy
it saw.

The following table gives the incast runs over 200,000 cycles with the
target, against the design before it. The runs are ``make test TEST=incast
SEED=n ARGS="+fics=8 +sources=7 +port=2 +cycles=231000 +warmup=31000"``.

====  ====================  ====================  ==========  ===========
Seed  Shares before         Shares with target    Port rate   Peak egress
====  ====================  ====================  ==========  ===========
12    0.975 to 1.038        0.982 to 1.024        99.98 %     236 pages
13    0.965 to 1.039        0.993 to 1.011        100.02 %    236 pages
14    0.879 to 1.040        0.982 to 1.030        99.94 %     237 pages
====  ====================  ====================  ==========  ===========

Before the target the peak egress occupancy was 565, 576 and 579 pages with
seeds 12, 13 and 14. In the seed 14 run before the target, card 6 was
granted and sent 1,320 cells like four other cards, and delivered 0.879 of
an equal share. The spread left comes from the packets each source has open
or waiting at the two ends of the window, against a share of about 1,300
cells a source.

13 Registers (fl_csr)
=====================

The register block decodes the map of the specification's register section
from two constant tables, one for configuration registers (address, mask,
reset value) and one for counters. An access completes with one wait state.
Read data and ``pslverr`` are registered in the first access cycle. Events
are registered on entry and their increments once more before they are
added, so the counter to read is picked in the setup phase and the access
phase adds the increment still in flight. A counter read then holds every
event signalled before its setup phase. A write takes effect at the edge that
completes the access.

Decisions taken here:

* An address that is not listed, or not a multiple of four, completes with
  ``pslverr``. Writes to read-only registers and counters complete without
  an error and change nothing. ``pprot`` is ignored.
* An interrupt event in the cycle of its W1C clear leaves its bit set.
* Every stat field that carries two events a cycle is counted twice,
  ``RESEQ_TIMEOUT_CELLS`` adds the cell count of each timeout event and
  ``CREDIT_PEER_DOWN`` the count of cards taken down. Every cycle with a
  count above zero sets ``PEER_DOWN``.
* The level fields of the stat structs (``held_cells``, ``pages_used``) feed
  only the peak registers.

14 Verification
===============

14.1 Testbench cover points
---------------------------

The top-level testbench counts the cover points of the test plan on the
FIC's ports and in its fabric, memory and line models, never on RTL
internals. Each is a cover property, counted by the simulator's cover-point
coverage in a coverage build, and a tally that every run prints at its end
(``cover NAME COUNT``). ``dv/cover_table.sh`` lists, from the logs of a
suite run, the tests that hit each point, and names the points no test
hits. The following table lists them.

======================  ==========================================================
Cover point             Hit when
======================  ==========================================================
link_down_busy          A plane goes down while it holds cells.
seq_wrap_hole           A data cell whose sequence number wrapped past 16,383 is
                        delivered while a hole before the wrap waits for its
                        timeout.
voq_empty_credit        A status entry reports its VOQ empty while a newer grant
                        for it is in the fabric.
voq_late_grant_down     A grant entry held in a plane reaches a FIC after the
                        FIC cleared its VOQs toward a card it took down.
voq_late_grant_restart  A grant entry held in a plane reaches a FIC after the
                        card that sent it was reset.
voq_late_grant_reset    A grant entry held in a plane reaches a FIC after that
                        FIC was reset.
jumbo_middle_drop       A cell is lost in which no record starts, inside a packet
                        of more than 9,120 bytes (39 cells).
reach_change            A plane's reachability map changes with data cells in
                        flight.
axi_reverse             Four reads in a row return in reverse order of issue.
bp_line_rx, bp_line_tx  The line stream is valid and not ready.
bp_tx_port              A packet is sent while some ``tx_port_ready`` bit is low.
bp_link_tx[l]           Link ``l`` has a beat and ``link_tx_ready`` is low.
bp_link_rx_fc           A plane sets the flow-control bit toward a FIC.
bp_mem_aw[p], _w, _ar   A memory request channel is valid and not ready.
bp_mem_b[p]             A write response waits for ``mem_bready``.
bp_apb                  An APB access phase waits for ``pready``.
err_crc                 A plane corrupts a cell toward a FIC.
err_mem_write           The memory answers a write with SLVERR.
err_mem_read            The memory answers a read with SLVERR.
err_runt, err_oversize  The line sends a runt or a packet over 9,216 bytes.
adm_drop_voq, _pool,    A packet starts that the model finds certain to be
_reserve                dropped by the VOQ limit, the class pool or the reserve.
err_reseq_timeout       A hole becomes visible at its card, so its timeout runs.
reset_mid_traffic       A FIC is reset with data cells in flight or a packet open
                        on its line.
======================  ==========================================================

14.2 Coverage
-------------

``make coverage`` runs the suite once on coverage builds and merges the data
of every run, failing runs included. It fails when the suite fails, when
fewer than 90 % of the lines or of the branches of ``rtl/`` are covered, or
when a cover point is not hit by any run. Lines and branches count once per
source line, as covered when any instance covers them, and a branch is an
arm of an ``if``, a ``case`` or a conditional operator.
``dv/coverage_exclusions.list`` lists the lines and cover points left out,
each with its reason. The line stall test (``line_stall``) holds ``line_tx_ready`` low
on 30 % of cycles for ``bp_line_tx``, and the fast memory test
(``mem_fast``) answers writes within three cycles of their last beat, before
``fl_mem`` has its record of the burst, for ``bp_mem_b``.

By sending alone a VOQ cannot empty while a newer grant is in the fabric
(``voq_empty_credit``). A flow is granted only while its merged ``demand``
plus ``returned`` exceeds ``granted``, and a VOQ never sends past ``recv -
returned``. Every status built up to the first one that reports the VOQ
empty therefore shows ``demand`` plus ``returned`` at most ``granted``, and
control cells enter the fabric in the order they are built, so no grant
newer than ``recv`` can be in the fabric when that status enters it. The
removed-card test hits the point with a card removed under traffic. A VOQ
meets a grant that its state no longer expects only when
the state is cleared or the grant's sender is not up. The late grant tests
hold such a grant in a plane across the event (``late_grant_down``,
``late_grant_restart`` and ``late_grant_reset``, one for each case of the
protocol section on late grants) and check that the FIC sends no cell in
the following session beyond that session's grants.

Coverage builds count lines, branches and the testbench's cover points, and
no toggles. The top-level coverage build keeps the FIC as one hierarchy
block, as the plain build does, so the FIC's code is compiled once for the
eight instances. The hierarchy blocks delete their models in their final
processes, so this build takes its own main (``dv/sim/top_main.cpp``), which
writes the coverage file before the final processes run, and also at exit,
because the testbench ends a failing run by ``exit()`` from its C side. A run
that stops on an error writes its file from the simulator's stop handler
(``dv/sim/coverage_stop.cpp``), so every failing run still counts.

14.3 Continuous integration
---------------------------

``.ci/run`` installs what it uses on a fresh machine and then runs the
following steps in order. It stops at the first step that fails.

==========  ===================  =============================================
Step        Command              Fails on
==========  ===================  =============================================
lint        ``make lint``        A lint or style message on either build, or
                                 an RTL file not in the formatter's output.
elab        ``make elab``        A latch, combinational loop, undriven or
                                 multiply driven net in synthesis.
test        ``make test``        A failed test, unless
                                 ``dv/known_failing.list`` names it and the
                                 run ended by itself with every failure line
                                 matching the listed pattern. A unit run
                                 that passes without printing its stimulus
                                 digest, or a unit testbench whose seeds all
                                 print one digest (``dv/check_digests.sh``).
mutants     ``make mutants-ci``  A mutant of a landed unit that its test does
                                 not kill and that is not waived.
formal      ``make formal``      A proof or cover task that fails, times out
                                 or is left undecided.
==========  ===================  =============================================

The suite runs on the plain builds. ``make coverage`` runs outside CI,
because the suite on coverage builds has not yet been measured whole against
the time that CI allows.
