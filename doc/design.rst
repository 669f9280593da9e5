.. ============================================================================
.. design.rst : Flensburg-FIC microarchitecture
.. ============================================================================

========================================
Flensburg-FIC Microarchitecture
========================================

1 Units
=======

The block is built from ten units around one configuration struct. The figure
shows the paths between them.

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

==================  ==================  ===============  ======================
Stream              From, to            Payload          Notes
==================  ==================  ===============  ======================
rx                  fl_rx, fl_adm       fl_rx_beat_t     Runts removed.
wr_req[i]           fl_adm, fl_mem      fl_wr_req_t      Port i = page[0].
wr_rsp[i]           fl_mem, fl_adm      fl_wr_rsp_t      One per burst, in
                                                         order per port.
free                fl_mem, fl_adm      page_t           After the read data
                                                         returned.
commit              fl_adm, fl_deq      fl_commit_t      No ready.
meta_rd             fl_deq, fl_adm      page_t           No ready. Data two
                                                         cycles later.
seal_req            fl_deq, fl_adm      fl_seal_req_t
seal_rsp            fl_adm, fl_deq      fl_seal_rsp_t    No ready.
rd_req              fl_deq, fl_mem      fl_rd_req_t
dcell               fl_mem, fl_spray    fl_dcell_t       Per-VOQ page order.
status_cell         fl_deq, fl_spray    fl_ctrl_cell_t
credit_cell         fl_credit, fl_spray fl_ctrl_cell_t
grant               fl_frx, fl_deq      fl_grant_t
status              fl_frx, fl_credit   fl_status_t
restart             fl_frx, fl_credit   fl_restart_t
reach               fl_frx, fl_spray    fl_reach_t       No ready.
seqinfo             fl_frx, fl_reseq    fl_seqinfo_t
rcell               fl_frx, fl_reseq    fl_rcell_t       One cell a cycle.
retire              fl_reseq, fl_credit fl_retire_t      No ready.
open                fl_reseq, fl_credit fl_open_t        No ready.
==================  ==================  ===============  ======================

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
credit state of every VOQ toward that card, fl_spray to restart its sequence
number toward it at 0 with no previous cell, and fl_reseq to empty its window
and open packets and set its head to 0.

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
Macros are tiled by depth and by width, and among the fitting macros the one
with the fewest total bits is chosen, then the one with the fewest instances.
Simulation models of the macros are in ``rtl/common/macros/``
(``rtl/common/macros.f``).

==============  ===============================  =============================
Wrapper         Array                            Build
==============  ===============================  =============================
fl_ram_1p       up to 4,096 bits                 Flops
fl_ram_1p       over 4,096 bits                  fakeram7 256x256, 64x256,
                                                 2048x39, 128x64 or 256x32
fl_ram_1r1w     up to 4,096 bits                 Flops
fl_ram_1r1w     over 4,096 bits, with            Two ``fl_ram_1p`` banks by
                ``EvenOddBanks``                 address bit 0
fl_ram_1r1w     over 4,096 bits, up to 16        fakeregfile 128x64, 64x64 or
                register-file macros             32x46
fl_ram_1r1w     larger                           Behavioral array
==============  ===============================  =============================

A one-read-one-write array larger than sixteen register-file macros (128 Kbit
at most) cannot be built from one-port macros unless a read and a write are
kept apart. The two-bank build is stall-free only for a caller that never
reads and writes addresses of the same parity in one cycle, and it must set
``EvenOddBanks`` only then. The wrapper asserts that rule in simulation. Every
other array of that size stays behavioral, and the layout flow refuses it
because it is over 4,096 bits. This holds for the per-VOQ and per-page tables
of fl_adm, the per-flow tables of fl_credit and the page and flow tables of
fl_egq in the full build. Each of them needs its own stall rule, a banked
structure in its unit or a smaller array before it can be laid out.
