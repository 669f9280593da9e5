.. ============================================================================
.. interface.rst : Flensburg-FIC interface specification
.. ============================================================================

==========================================
Flensburg-FIC Interface Specification
==========================================

.. contents::
   :depth: 2

1 Function
==========

Flensburg-FIC connects the packet processor of one line card to a switch
fabric of eight planes. It accepts packets from a 400 Gb/s line-side stream,
queues them per destination in 8,192 virtual output queues (VOQs) held in
external memory, and sends them as 256-byte cells over eight fabric links once
the destination card has granted credit. Cells are sprayed over the links, so
they can arrive out of order. At the egress the block puts each source's cells
back in sequence, reassembles the packets of every flow and sends them on eight
egress ports through a 1 MB on-chip buffer. A credit scheduler per destination
port decides which sources may send, so the egress buffer never overflows.

A flow is identified by (source card, egress port, class). Every packet of a
flow leaves the destination port in the order it entered the source, exactly
once, or is counted as dropped for one of the reasons of section 12.4.

The block runs on one clock (``clk``, 600 MHz in the reference flow) and one
active-low asynchronous reset (``rst_n``).

2 Configuration
===============

Sizes are fixed at build time by the configuration struct ``fl_cfg_t`` in
``fl_pkg``. The product build is ``FL_CFG_FULL``. The reduced build (define
``FL_BUILD_REDUCED``) exists only for layout. The following table gives both.

=====================  ==============  ==============
Field                  Full            Reduced
=====================  ==============  ==============
Cards                  128             16
Ports, classes         8, 8            8, 8
VOQs, egress flows     8,192           1,024
Fabric links           8               8
External pages         65,536          4,096
Egress pages           4,096           1,024
Resequencing window    1,024 cells     1,024 cells
Reads outstanding      128 per port    128 per port
Credit grant           8 cells         8 cells
Packet length          64 to 9,216 B   64 to 9,216 B
=====================  ==============  ==============

A VOQ index is ``{destination card, port, class}`` and an egress flow index
is ``{source card, port, class}``. Every field width in the formats of
section 4 is the same in both builds.

3 Ports
=======

3.1 Clock, reset and straps
---------------------------

The following table lists the global signals.

=============  =====  =====  ===================================================
Signal         Dir    Width  Description
=============  =====  =====  ===================================================
clk            in     1      Core clock. Every port is synchronous to it.
rst_n          in     1      Asynchronous reset, active low. Release is
                             synchronized inside the block.
card_id        in     7      This card's number. Must be stable while out of
                             reset.
irq            out    1      Interrupt, high while any enabled status bit is set.
=============  =====  =====  ===================================================

3.2 Line receive
----------------

The line-side receive stream is 1,024 bits wide, split into two 512-bit
segments. Segment 0 comes first in time. A transfer happens when
``line_rx_valid`` and ``line_rx_ready`` are both high. The payload is the
struct ``fl_line_beat_t``, whose fields per segment are listed below.

===========  =====  ==========================================================
Field        Width  Description
===========  =====  ==========================================================
valid        1      The segment carries packet bytes.
sop          1      First segment of a packet.
eop          1      Last segment of a packet.
empty        6      Unused bytes at the end of an ``eop`` segment (0 to 63).
user.card    7      Destination card. Valid with ``sop``.
user.port    3      Destination port. Valid with ``sop``.
user.cls     3      Class (7 is the highest). Valid with ``sop``.
data         512    Packet bytes, first byte in bits [7:0].
===========  =====  ==========================================================

Each beat can carry up to two packet starts and two packet ends. A segment
that is not ``valid`` carries nothing. The segments of a packet are
contiguous in time; a segment with ``sop`` may follow an ``eop`` segment in
the same beat. Every segment except the last of a packet carries 64 bytes.

``line_rx_ready`` is low during reset (section 11). Outside reset,
``line_rx_ready`` can be low for single cycles at the line rate, and for a few
cycles in a row while the line offers more than one packet start a cycle,
never so often that the line rate of any packet size is lost. At 64-byte packets the block accepts
595 Mpps.

3.3 Line transmit
-----------------

The transmit stream uses the same ``fl_line_beat_t`` format on
``line_tx_valid``, ``line_tx_ready`` and ``line_tx``. At ``sop``,
``user.card`` holds the source card, ``user.port`` the egress port and
``user.cls`` the class. ``line_tx_valid`` and ``line_tx`` are driven from
registers. ``tx_port_ready[7:0]`` is sampled once per packet, as the beat
holding its first segment is loaded for the line. That is the cycle before
the beat is first offered, or a cycle in which the beat ahead of it is offered
and waits for ``line_tx_ready``. A packet for port p starts only if
``tx_port_ready[p]`` was high in that cycle and the beat then offered held no
segment of port p, so every earlier beat of the port had been taken when its
readiness was sampled. A port can therefore still receive the packet starts
of one beat after it lowers ``tx_port_ready[p]``. A packet runs to its end
without a gap, subject only to ``line_tx_ready``. Up to two packet starts can
occur per beat.

3.4 Fabric links
----------------

Eight links connect the block to the eight fabric planes, link ``l`` to plane
``l``. Each link carries 256 bits per beat, so a 256-byte cell takes eight
beats. Beat ``k`` of a cell holds cell bytes ``32k`` to ``32k+31``, byte
``32k`` in bits [7:0].

================  =====  =======  =============================================
Signal            Dir    Width    Description
================  =====  =======  =============================================
link_up           in     8        Link ``l`` is usable in both directions.
link_rx_valid     in     8        A receive beat is present.
link_rx_ready     out    8        High except during reset (section 11).
                                  The receiver never pushes back.
link_rx_data      in     8 x 256  Receive beat.
link_tx_valid     out    8        A transmit beat is present.
link_tx_ready     in     8        The PCS accepts the beat.
link_tx_data      out    8 x 256  Transmit beat.
================  =====  =======  =============================================

A link transmits a continuous sequence of cells, with idle cells where it has
nothing to send. Cell boundaries on receive are found from the header check
(section 7.2), so the receiver needs no framing signal.

3.5 External memory
-------------------

Two AXI4 manager ports, index 0 and 1, carry the VOQ pages. External page
``n`` is at byte address ``256 n`` on port ``n mod 2``. Every signal below is
a packed array indexed by port (``mem_<signal>[port]``).

=============  =====  ======  ================================================
Signal         Dir    Width   Description
=============  =====  ======  ================================================
mem_awvalid    out    1       Write address valid.
mem_awready    in     1       Write address ready.
mem_awid       out    7       Always 0. Write responses return in order.
mem_awaddr     out    32      Byte address, 128-byte aligned.
mem_awlen      out    8       0 or 1 (one or two beats within one page).
mem_awsize     out    3       7 (128 bytes).
mem_awburst    out    2       1 (INCR).
mem_wvalid     out    1       Write data valid.
mem_wready     in     1       Write data ready.
mem_wdata      out    1024    Write data.
mem_wstrb      out    128     Byte strobes.
mem_wlast      out    1       Last beat of the burst.
mem_bvalid     in     1       Write response valid.
mem_bready     out    1       Write response ready.
mem_bid        in     7       Write response ID.
mem_bresp      in     2       OKAY, EXOKAY, SLVERR or DECERR.
mem_arvalid    out    1       Read address valid.
mem_arready    in     1       Read address ready.
mem_arid       out    7       Read tag. Each outstanding read has its own ID.
mem_araddr     out    32      Byte address of the page (256-byte aligned).
mem_arlen      out    8       Always 1 (two beats).
mem_arsize     out    3       7 (128 bytes).
mem_arburst    out    2       1 (INCR).
mem_rvalid     in     1       Read data valid.
mem_rready     out    1       Read data ready. High except during reset.
mem_rid        in     7       Read data ID.
mem_rdata      in     1024    Read data.
mem_rresp      in     2       Read response.
mem_rlast      in     1       Last beat.
=============  =====  ======  ================================================

The block keeps up to 128 reads outstanding per port. Read data may return in
any order across IDs, as AXI4 allows. A write or read response other than OKAY
or EXOKAY is an error (section 6.3).

3.6 Register port
-----------------

The register port is an APB4 completer with a 16-bit byte address and 32-bit
data (``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``,
``pprot``, ``pready``, ``prdata``, ``pslverr``). Every access completes in
one wait state. An access to an unmapped address completes with ``pslverr``.
``pready`` is low during reset (section 11).

4 Formats
=========

4.1 Cell
--------

Every cell is 256 bytes. It consists of a 12-byte header in bytes 0 to 11,
240 bytes of payload in bytes 12 to 251 (thirty 8-byte words, word ``w`` in
bytes ``12+8w`` to ``19+8w``) and a CRC-32 in bytes 252 to 255. The CRC-32
is zlib's (reflected polynomial 0xEDB88320, initial value and final XOR
0xFFFFFFFF) over bytes 0 to 251, stored least significant byte first. As a
2,048-bit vector (``fl_cell_t``), byte ``i`` of a cell is bits
``[8i+7:8i]``.

4.2 Header
----------

The header is the 96-bit struct ``fl_hdr_t``. The following table gives its
fields, bit 0 being bit 0 of byte 0.

===========  =======  ==========================================================
Field        Bits     Description
===========  =======  ==========================================================
ctype        1:0      0 idle, 1 data, 2 control, 3 reachability.
src          8:2      Source card.
dst          15:9     Destination card.
seq          29:16    Data: sequence number toward ``dst``. Control: the next
                      data sequence number toward ``dst``.
port         32:30    Data: egress port.
cls          35:33    Data: class.
fcc          43:36    Data: flow cell count, the flow's cell number modulo 256.
first_off    48:44    Data: payload word of the first record delimiter, 31 if
                      no record starts in the cell.
fill         53:49    Data: payload words in use (1 to 30). Control: entries.
prev_port    56:54    Port of the previous data cell to ``dst``.
prev_cls     59:57    Class of the previous data cell to ``dst``.
prev_fcc     67:60    Flow cell count of the previous data cell to ``dst``.
prev_valid   68       The ``prev_*`` fields are valid.
void_cell    69       Data: the payload is lost (memory error). The cell still
                      retires its sequence number.
restart      71:70    Control: 0 none, 1 restart request, 2 acknowledge.
fc           72       Flow control: set by a plane on cells toward the block
                      while it can take no data cell on that link.
prev2_port   75:73    Port of the data cell to ``dst`` before the previous one.
prev2_cls    78:76    Class of the data cell to ``dst`` before the previous
                      one.
prev2_valid  79       The ``prev2_*`` fields are valid.
hcs          95:80    Header check over bytes 0 to 9.
===========  =======  ==========================================================

The ``prev_*`` and ``prev2_*`` fields name the two data cells sent to
``dst`` before this cell (data) or before ``seq`` (control), so that
reassembly can find the flow of one or two consecutive lost cells (section
9.2). The second reference carries no flow cell count, for lack of header
bits, so a loss it names is counted by the gap at the flow's next cell or by
expiry (section 8.3).

The header check is a CRC-16 with polynomial 0x1021, initial value 0xFFFF, no
reflection and no final XOR (check value 0x29B1 over the ASCII string
"123456789"). Bytes 0 to 9 are processed in order, each most significant bit
first.

Idle cells have every field zero except ``ctype``, ``fc`` and ``hcs``, and a
zero payload. Reachability cells come only from a plane. Their payload bits
[127:0] are a map of the cards that the plane reaches on that link (bit ``c``
for card ``c``). Both kinds carry a valid CRC-32.

4.3 Records
-----------

Packets travel inside a VOQ's byte stream as records. A record is an 8-byte
delimiter, the packet bytes, and zero padding to the next 8-byte word. Records
of one VOQ are packed back to back across cells. A delimiter always sits in one
payload word, so it never straddles two cells. The delimiter is the 64-bit
struct ``fl_delim_t``.

========  =======  ===========================================================
Field     Bits     Description
========  =======  ===========================================================
len       13:0     Packet length in bytes (64 to 9,216).
err       14       The packet is errored and must be discarded at the egress.
reserved  47:15    Zero.
check     63:48    ``0xD1E5 ^ {1'b0, err, len}``.
========  =======  ===========================================================

Packet byte ``i`` is in byte lane ``i mod 8`` (bits ``[8(i mod 8)+7:8(i mod
8)]``) of the ``(i div 8)``-th word after the delimiter. A record of ``len``
bytes takes ``1 + ceil(len / 8)`` words, so at most four records start in one
cell.

4.4 Data cells
--------------

A data cell carries 1 to 30 words of one VOQ's byte stream. ``first_off`` and
``fill`` locate the records. Words from ``fill`` to 29 are zero. Data cells
toward one destination card carry consecutive sequence numbers, modulo
16,384, in the order they leave the block. The cells of one flow carry
consecutive flow cell counts, modulo 256. The count starts at 0 whenever the
VOQ's ``sent`` is cleared (reset and peer restart, section 8.5), so the flow
cell count of a cell is always the VOQ's ``sent`` before that cell, modulo
256.

4.5 Control cells
-----------------

A control cell carries up to 30 entries of 8 bytes for one destination card,
in payload words 0 to ``fill - 1``. Its header carries ``seq`` (the next data
sequence number toward ``dst``), the ``prev_*`` and ``prev2_*`` fields of the
last two data cells sent to ``dst``, and the restart code. ``seq`` and the
``prev_*`` and ``prev2_*`` fields are stamped in one cycle, so they describe
the same point of the sequence. An entry is the 64-bit struct
``fl_entry_t``.

=======  =======  ============================================================
Field    Bits     Description
=======  =======  ============================================================
etype    3:0      1 status, 2 grant. Other values are ignored.
port     6:4      Port of the flow.
cls      9:7      Class of the flow.
a        27:10    Status: ``demand``. Grant: ``granted``.
b        45:28    Status: ``sent``. Grant: close flag in bit 0, zero above.
c        63:46    Status: ``returned``. Grant: zero.
=======  =======  ============================================================

Counts are cumulative cell counts modulo 2^18 (section 8).

4.6 External pages
------------------

An external page is 256 bytes and holds one cell's payload at page bytes 0 to
239 (payload word ``w`` at bytes ``8w`` to ``8w+7``). Bytes 240 to 255 are not
written and not used. Page bytes 0 to 127 are memory beat 0 and bytes 128 to
255 beat 1, so no word straddles two beats.

.. include:: interface_behavior.rst

.. include:: protocol.rst

.. include:: interface_egress.rst

.. include:: interface_registers.rst
