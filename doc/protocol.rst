.. ============================================================================
.. protocol.rst : credit, status and restart protocol
.. ============================================================================

8 Credit, status and restart protocol
=====================================

The credit loop carries state, never events. Every entry holds cumulative
counts, so a lost, late, duplicated or reordered control entry delays the loop
and never corrupts it. A source card sends data for a VOQ only against credit
granted by the destination's credit scheduler, and the destination grants only
what its resequencing window and egress buffer can take.

8.1 Counters
------------

Every count of this section is a cumulative count of cells, modulo 2^18, and
is compared in serial-number arithmetic: ``a`` is newer than ``b`` when
``(a - b) mod 2^18`` lies between 1 and 2^17 - 1. An entry whose count is not
newer than the one held leaves that count unchanged. The comparison is exact
while every pair of counts that is compared differs by less than 2^17 cells.
The largest such difference is a full VOQ (65,536 pages) plus what a source
sends within one ``CELL_LIFETIME`` (under 2,000 cells at the reset value),
well inside the range.

The ingress keeps the following state per VOQ.

============  ===============================================================
State         Meaning
============  ===============================================================
``recv``      Newest ``granted`` received in a grant entry.
``close``     Close flag of the grant entry that set ``recv``.
``sent``      Cells sent.
``returned``  Credit handed back unused.
``demand``    ``sent`` plus the queued pages, a partly filled tail page
              counting one. It never decreases.
============  ===============================================================

The egress keeps the following state per flow.

============  ===============================================================
State         Meaning
============  ===============================================================
``granted``   Credit granted.
``close``     Close flag of the newest grant.
``used``      Cells granted since the flow last became active.
``demand``    Newest ``demand`` reported by the source.
``sent``      Newest ``sent`` reported by the source.
``returned``  Newest ``returned`` reported by the source.
``received``  Cells of the flow retired by reassembly, received or lost
              (section 8.3).
``open``      Open packet and its remaining cells, from reassembly.
``mark``      A ``sent`` held for expiry, with the time it was taken.
============  ===============================================================

The following quantities are derived from them.

================  =========================================  ================
Name              Definition                                 Kept by
================  =========================================  ================
balance           ``recv - sent - returned``                 ingress, VOQ
outstanding       ``granted - sent - returned``              egress, flow
coverage          ``granted - returned - received``          egress, flow
need              ``demand - sent - outstanding``            egress, flow
reservation R_s   sum over the flows of s of coverage        egress, source
================  =========================================  ================

A flow needs credit when its need is positive. Coverage is the credit that can
still bring cells of the flow to the egress: cells in flight plus credit not
yet used. The sum of ``received`` over the flows of a source equals the cells
reassembly has retired for it, so R_s is also the sum of ``granted -
returned`` less the retired count.

8.2 Ingress
-----------

A VOQ sends only while its balance is positive, one cell a decision, so its
``sent`` never passes ``recv - returned``. A VOQ that is empty while its balance
is positive returns the balance by adding it to ``returned``.

A status entry carries ``demand``, ``sent`` and ``returned`` as they are when
the control cell is built. A VOQ owes a status entry when any of the
following happens:

* it changes between empty and backlogged,
* its balance reaches zero while it is backlogged,
* it returns credit,
* a grant entry for it arrives, whether or not the entry is newer,
* the refresh sweep passes it while it is backlogged.

Page ends
   fl_adm sets ``ends_packet`` in a page's metadata (``fl_page_meta_t``)
   when the page's last record ends in that page, either exactly at the page
   end or with the rest of the page padded. When the VOQ has written 32
   pages since its last page that ended a packet, fl_adm pads the tail page
   at the end of the packet being written, and the next packet starts at
   word 0 of a fresh page. A sealed tail page always ends a packet. Of any
   72 pages a VOQ writes in a row, at least one therefore ends a packet (32
   pages, then the rest of a 39-cell packet).

Closing grants
   A grant entry carries a close flag (``fl_grant_t.close``), bit 0 of field
   ``b``, which is 0 in every other grant entry. A VOQ takes the flag of
   every grant entry that is newer than ``recv`` and keeps it until the next
   such entry. An entry that is not newer leaves the flag as it is. While
   the flag is set, fl_deq sends only up to and including the next page that
   ends a packet (``ends_packet`` set, or a sealed tail page). Once that page
   is sent, the rest of the balance is added to ``returned`` and a status
   entry is owed. The balance is then zero, so the VOQ sends nothing more
   until a newer grant entry arrives. A closing grant is sized like any
   other grant.

The following cases follow from these rules and need no further state.

=============================  ===============================================
Case                           Behaviour
=============================  ===============================================
Balance spent before the       The VOQ stops mid-packet with the flag set.
page that ends a packet        The next closing grant continues to that page.
Closing grant lost             The VOQ goes on under the flag it holds. The
                               egress refresh resends ``granted`` with the
                               flag of its newest grant. That entry is newer
                               than ``recv``, so the flag is taken then.
Closing grant refreshed        The resent entry is not newer, so flag and
after the first arrived        balance stay. A status entry is owed as for
                               any grant entry.
Grant entries reordered        The newest entry decides. An older closing or
                               normal entry that lands later changes nothing.
VOQ empties while a closing    The VOQ returns its balance as any empty VOQ
grant is in flight             does. Its last page sent ended a packet,
                               because a VOQ empties only after a sealed tail
                               page or a page filled up to a packet end. The
                               closing grant then sets the flag and gives a
                               balance, which is returned at once if the VOQ
                               is still empty and otherwise used up to the
                               next page that ends a packet.
Grant arrives after the VOQ    A newer entry gives a new balance under its
stopped                        own flag. A closing one lets the VOQ send one
                               more run of pages, up to the next page that
                               ends a packet, and hand back the rest.
Grant entry queued at a        An entry takes effect some time after its
packet end                     transfer, and no bound is stated. A page that
                               ends a packet may be sent under the flag held
                               before it, and the entry then counts as one
                               that arrived after the stop.
=============================  ===============================================

8.3 Egress
----------

A grant entry carries the flow's cumulative ``granted`` and the close flag of
the grant. The refresh sweep resends it every ``REFRESH_INTERVAL`` for each
flow with outstanding credit, with the close flag of the flow's newest grant.
The answer to every grant entry is a status entry, so one sweep repairs a
lost grant or a lost status.

A status entry is merged count by count, each count kept only if newer. A
merged status that reports more cells sent and returned than were granted, or
a demand more than 65,536 cells ahead of ``sent`` (in either build), is a
protocol error and is dropped.

A grant is ``min(8, need, 8 - outstanding)`` cells, so outstanding credit never
exceeds the flow cap of 8 cells. A grant is never cut to the remaining cells of
a packet. A flow is eligible for a grant of ``g`` cells when it needs credit,
``g`` is positive and every gate below passes.

===========  ================================================================
Gate         Condition for a grant of ``g`` cells to a flow of source s
===========  ================================================================
Window       ``R_s + g <= 1,024``.
Port         Pages in use at the port plus the port's coverage plus ``g`` is
             below ``EGQ_PORT_LIMIT``.
Global       Pages in use plus all reservations plus ``g`` is below
             ``EGQ_GLOBAL_LIMIT``, or below ``EGQ_GLOBAL_LIMIT +
             EGQ_COMPLETE_RESERVE`` for a grant that completes an open
             packet (its remaining cells are at most coverage plus ``g``).
Active       The flow is active, or the port has fewer active flows than
             ``ACTIVE_FLOW_LIMIT``.
Giving way   The flow is not giving way, or its open packet has more
             remaining cells than its coverage (section 8.4).
===========  ================================================================

A flow is active while it has an open packet or positive coverage. Coverage,
not outstanding credit, decides, because a cell already reported sent can
still be in the fabric and open a packet when it lands. The port gate counts
coverage for the same reason.

Received cells
   fl_reseq reports the flow's ``received`` with every reassembly step of the
   flow (``fl_open_t.received``), and fl_credit keeps the newest. A cell
   counts when reassembly retires it. A lost cell counts once reassembly
   learns of it: by a gap in the flow cell count, or by a hole named in the
   ``prev_*`` fields of a later data cell or of a control cell. A hole named
   only in ``prev2_*`` fields, or named by no reference, counts at the
   flow's next cell or at expiry (section 9.2).

Expiry
   A cell is retired within ``E = 3 x CELL_LIFETIME`` of the arrival of a
   status that reports it sent. A status is built at the dequeue decision and
   control cells go ahead of data, so a cell can still wait at its source for
   its memory read and a link after its status has left. That wait is bounded
   by one lifetime. The cell then reaches the resequencer within another, and
   ``HOLE_TIMEOUT`` plus the release of a full window (1,024 cycles) must stay
   below the third. A lost cell that neither a name nor a later cell of its
   flow reports is never counted by reassembly alone, so fl_credit raises
   ``received`` to a ``sent`` it has held for at least E. The refresh sweep
   does this with the flow's mark: a pass that finds ``received`` behind
   ``sent`` and no mark takes ``sent`` as the mark, and the first pass at
   least E after it raises ``received`` to the mark, if newer, and takes the
   current ``sent`` as the next mark at once when ``received`` is still behind
   it. The sweep passes every flow whose ``received`` is behind ``sent``,
   whether or not it has outstanding credit. A loss then leaves coverage for
   at most ``2E + 2T`` after the flow's last status (``T`` is
   ``REFRESH_INTERVAL``). Reports of reassembly that are not newer than the
   raised count are ignored, so no cell is counted twice.

Dead packets
   A packet whose next cell was lost, and whose flow sends no further cell,
   can never complete. Reassembly removes it when a reference names the lost
   cell, and on a hole that no reference names it removes the open packet of
   every flow of the source (section 9.2), so such a packet holds its pages
   no longer than the hole timeout. When expiry raises ``received`` past an
   open packet, fl_credit no longer counts that packet toward activity.

Rate and framing
   The token bucket of a port gains ``PORT_RATE x (1 + CREDIT_MARGIN / 64)``
   bytes a cycle while the port's egress pages plus its coverage are below
   its backlog target, and ``PORT_RATE x (1 - CREDIT_MARGIN / 64) x 27 / 32``
   while they are at or above it. It pays 240 bytes a granted cell. When
   reassembly takes a data cell as received, the bucket of the cell's port
   gets back ``(30 - fill) x 8`` bytes for the payload words the cell does
   not use (``fill`` from its header), up to the bucket's cap. A received
   cell therefore costs the bytes of its records, whether its page was
   full, padded or sealed (section 5.3), and a lost cell costs 240 bytes.
   ``PORT_RATE`` counts the line's bytes, including the 20 bytes of
   preamble and gap of each packet. A record costs at most its packet plus
   15 bytes (the 8-byte delimiter and up to 7 bytes to the next word
   boundary), so framing costs less than the line's own overhead (a 64-byte
   packet is a 72-byte record and 84 line bytes), and a port reaches its
   rate at any cell fill. The line takes at most 7/6 of a record's bytes,
   at 64 bytes, so the gain at or above the target keeps the port below its
   line's rate for every packet size and margin. That gain is formed in
   units of ``PORT_RATE`` (16 fraction bits) as ``L - floor(L / 8) -
   floor(L / 32)``, where ``L`` is ``PORT_RATE - floor(PORT_RATE x
   CREDIT_MARGIN / 64)``. ``CREDIT_MARGIN`` resets to 4 (6.25 %). With a
   margin of 0 the bucket gains ``PORT_RATE`` below the target and 27/32 of
   it at or above.

Backlog target
   The backlog target of a port is ``24 x (A + 3)`` pages, where ``A`` is
   the number of its active flows: three full grants for each and three
   more. Credit granted at a fixed rate above the line's would let the
   complete packets waiting for the line grow until the port gate stops
   them, and credit that happens to match the line leaves their number
   free to wander. The egress flow order, not credit, decides which
   sources those packets belong to, so a source's bytes over a window
   differ from its credit by its change of backlog. The target holds the
   backlog near its level, which leaves room for an open packet of average
   size and some credit in each flow beside the complete packets. It is not
   a gate. A port at or above its target is still granted, below the line's
   rate, and the port gate alone bounds the buffer.

Status load
   Every card is a source toward every card. With every VOQ of a 128-card
   chassis backlogged, the refresh sweeps send each credit scheduler one
   status entry for each of its 8,192 flows every ``REFRESH_INTERVAL``, and
   each card sends 8,192 refresh entries into its links in the same time.
   A source sends at most one entry a cycle, in control cells of up to 30
   entries for one card, so the 64 entries toward one card leave as three
   cells (384 cells a sweep). The links carry 0.69 cells a cycle. The table
   below gives the refresh load at the reset value of 32,768 cycles and at
   the earlier 4,096.

   ==========================================  ===========  ==============
   Refresh load                                T = 4,096    T = 32,768
   ==========================================  ===========  ==============
   Entries offered to one credit scheduler     2.0 a cycle  0.25 a cycle
   Control cells sent by one card              0.094        0.012 a cycle
   Share of the links' cells                   13.6 %       1.7 %
   ==========================================  ===========  ==============

   Event entries come on top: the answer to each grant entry and the other
   triggers of section 8.2. A credit scheduler grants at most the ports'
   token rate, 0.37 cells a cycle at the reset ``PORT_RATE``, so answers to
   full grants add about 0.05 entries a cycle. The credit scheduler takes
   one status entry a cycle, as the receive side splits them from control
   cells, and keeps for each flow the newest counts it has taken. An entry
   with no count newer than those is a repeat, changes nothing and is
   dropped on intake. Any other entry is merged count by count into the
   counts kept for its flow, which then wait for the flow's turn in the
   flow pipeline that reassembly steps and grants share. A flow waits there
   at most once however many of its entries arrive, and a grant is decided
   only after every entry of its flow taken before it has reached the flow
   record. Entries wait in the receive side's queues of 128 status entries
   and 32 control cells while control cells bring more than one entry a
   cycle, and an entry that finds them full is dropped and counted in
   ``ENTRY_DROP``. At 4,096 the refresh alone offers twice the entries the
   receive side splits, and the queues would stay full. At the reset value
   of 32,768 the offered load is about 0.30 entries a cycle. A smaller
   chassis may program ``REFRESH_INTERVAL`` down in proportion to its
   flows.

   With every VOQ of a 128-card chassis backlogged at the reset settings
   and the sources' sweeps at independent phases, at most 120 status
   entries wait for the credit scheduler, every entry reaches its flow
   record within 512 cycles of its arrival, and the status that answers a
   grant entry does so within 512 cycles plus the transit of the grant
   entry and of the status.

8.4 Open packets and active flows
---------------------------------

A packet is open while some of its cells are in the egress buffer and others
are not. The egress sends only whole packets, so open packets hold pages that
only more credit can free. Only an active flow can have an open packet. A flow
leaves the active set only with no open packet and zero coverage, and after
that no cell of it can arrive until it is granted again, which makes it active.
A port therefore holds at most ``ACTIVE_FLOW_LIMIT`` open packets, each at most
40 pages (a 39-cell packet plus one page of the next).

The reset value of ``ACTIVE_FLOW_LIMIT`` is derived per build from the
configuration struct as ``(egq_pages - egq_pages / 8) / (ports x 40)``, so the
open packets of all ports fit below ``EGQ_GLOBAL_LIMIT``.

Egress buffer budget
   The pages of the egress buffer divide as the following table gives, at
   the reset values of the limits. The open bounds follow from
   ``ACTIVE_FLOW_LIMIT`` (40 pages for each open packet), and the port and
   global gates keep the two sums below their limits at every grant. The
   pages of a port that belong to no open packet hold complete packets
   waiting for the line, and the free pages are at least ``egq_pages -
   EGQ_GLOBAL_LIMIT - EGQ_COMPLETE_RESERVE + 1``.

   ==========================================  ========  ========
   Budget                                      Full      Reduced
   ==========================================  ========  ========
   Egress pages                                4,096     1,024
   ``ACTIVE_FLOW_LIMIT`` at reset              11        2
   Open packets of one port, pages at most     440       80
   Open packets of all ports, pages at most    3,520     640
   Pages and coverage of one port, below       1,024     256
   Pages and reservations of all ports, below  3,840     960
   Free pages, at least                        257       65
   ==========================================  ========  ========

Giving way
   Each active flow counts in ``used`` the cells granted to it since it last
   became active. A grant to an inactive flow sets ``used`` to the grant. A
   flow is shut out when it needs credit, is not active, and its port is at
   ``ACTIVE_FLOW_LIMIT``. While its port has a shut-out flow, an active flow
   whose ``used`` is at least ``ACTIVE_QUANTUM`` (64 cells at reset) gives
   way unless the shut-out flow is of a lower class. Classes 0 to 5 count as
   one class for this rule, below class 6, which is below class 7. A
   shut-out flow of a lower class makes no flow of a higher class give way,
   so flows of classes 7 and 6 keep the places they use. A shut-out flow of
   class 7 or 6 makes a flow of a lower class give way only while it can
   take the freed place, because otherwise the place would go back to the
   flow that gave way. It can take the place when no handed-down place
   holds it back (Places of classes 7 and 6) and, if the flow that would
   give way is of classes 0 to 5, when classes 7 and 6 hold fewer than
   ``ACTIVE_FLOW_LIMIT - 1`` places, or none at a limit of 1. A flow giving
   way gets only closing grants, and only while its open packet has more
   remaining cells than its coverage. Its VOQ stops at the next page that
   ends a packet, its coverage drains, and it leaves the active set once its
   coverage is zero and no packet of it is open. A flow that leaves after
   giving way cannot take its own place back ahead of a waiting flow (see
   Order below).

Places of classes 7 and 6
   Classes 7 and 6 take precedence in grants, not in places. While a flow of
   classes 0 to 5 needs credit and is not active, the flows of classes 7
   and 6 together take at most ``ACTIVE_FLOW_LIMIT - 1`` places, except at a
   limit of 1. A flow of class 7 or 6 that leaves the active set while a
   flow of a lower class is shut out hands its place down. No inactive flow
   of its class or a higher one is then granted until a flow of a lower
   class has entered or no inactive flow of a lower class needs credit. If
   a place was already handed down, the lower of the two classes counts. A
   light flow of class 7 or 6 leaves the active set after each small
   packet, and these rules keep a stream of such flows from holding every
   place of the port while lower classes wait.

Loop budget
   A port is served by at most ``ACTIVE_FLOW_LIMIT`` flows with 8 cells of
   credit each, so it keeps its rate only while the credit loop (grant out,
   cells back and status back) is shorter than ``8 x ACTIVE_FLOW_LIMIT``
   cells at the port's rate. A 50 Gb/s port of 9,216-byte packets needs
   0.0434 cells a cycle, so 11 flows cover a loop of up to about 2,000
   cycles, less the places idle during handovers (about 1,700 cycles). With
   fewer backlogged flows than the limit the bound shrinks in proportion
   (four flows of one class: about 740 cycles). Places held by flows of
   classes 7 and 6 shrink the budget of the other classes in the same way.
   The fabric's delay and the control wait must fit this budget for a port
   to reach its rate.

Order
   A port serves classes 7 and 6 in strict priority and classes 0 to 5 by
   deficit round robin. Within a class, flows are served by round robin
   among sources, with a pointer that advances past a source only on a
   grant to it. A flow that enters the active set takes its turn on that
   pointer as any other flow does, with no precedence over the flows
   already waiting. While a flow needs credit and every gate passes for it,
   no other flow of its class on the port is granted twice. One grant may
   already be decided when the flow starts to wait, so at most two grants
   to any other flow of the class are seen while one waits. Round robin
   among sources gives each source equal cells, and the backlog target
   keeps each source's part of the egress backlog small against its share,
   so incast shares land within 5 % of equal in bytes when the sources send
   the same mix of packet sizes.

   The active limit changes only the order of entry. While a class has a
   shut-out flow, the places freed go to inactive flows of the class first,
   one place to each in a round robin of their own, whose pointer advances
   only on a grant to an inactive flow. A flow that left after giving way
   had that pointer pass it when it entered, so every flow that waited
   enters before it. This order holds until no inactive flow of the class
   needs credit. Every backlogged flow of a port is served in turn, up to the
   1,024 flows a port can have in the full chassis, while classes 7 and 6
   leave the port time.

The credit loop cannot deadlock, for the following reasons.

Outstanding credit stays bounded
   A flow's outstanding credit and a VOQ's balance are at most 8 cells. A
   port's coverage is bounded by the port gate and a source's reservation by
   the window gate.

The buffer cannot fill with open packets
   The open packets of a port hold at most 440 pages in the full build (80
   in the reduced one), which leaves room for a full grant below
   ``EGQ_PORT_LIMIT``. Those of all ports hold at most 3,520 pages (640),
   which leaves room for a full grant below ``EGQ_GLOBAL_LIMIT``. Complete
   packets leave at the port's rate, and cells in flight land or are counted
   lost, so with no new grant the pages of a port fall to its open packets
   and its coverage to zero. Some flow with an open packet then passes every
   gate.

Every backlogged VOQ is eventually credited
   Its status reaches the egress, a lost one being resent by the refresh
   sweep, and its flow then needs credit. An active flow that needs credit
   is granted in the scheduler's order once the gates pass. A shut-out flow
   waits for a place, and flows of higher classes leave it one or hand it
   theirs (Places of classes 7 and 6). Flows of its own class and of lower
   classes give way to it (Giving way), except that a flow of class 6 waits
   while flows of class 7 hold every place classes 7 and 6 can take, as
   strict priority requires. Every active flow is, after at most
   ``ACTIVE_QUANTUM + 8`` granted cells, either idle or giving way. A flow
   giving way reaches a page that ends a packet within 72 pages and a
   bounded number of closing grants, and its last cells land or are counted
   lost within E, so it leaves. The freed place goes to the next flow in the
   scheduler's order, so a shut-out flow is reached after at most one round
   of the other flows of its class.

8.5 Restart
-----------

The restart code in a control cell header is 0 (none), 1 (request) or 2
(acknowledge). A card keeps one state per peer card, shown below. ``L`` is
``CELL_LIFETIME``, the longest time a cell may spend in the fabric, and
``T`` is one ``REFRESH_INTERVAL``.

=============  ==============================================================
State          Behaviour toward peer s
=============  ==============================================================
Silent         After reset, for ``3L + 2T``. Sends no data, grants, status
               or requests to s and ignores every acknowledgement from s.
               A request from s is handled, and the acknowledgement that
               ends its quarantine is sent.
Requesting     Sends a request to s every ``T`` until an acknowledgement
               from s arrives.
Quarantine     Entered on a request from s outside the window, or when s
               has been unreachable for ``L``. Lasts at least ``L + T``.
               Quarantines that end together are cleared one card at a
               time, about 80 cycles a card, and each ends up to 90 cycles
               later for every card cleared before it.
Up             Data, grants and status flow to and from s.
=============  ==============================================================

While s is not up, a card sends s no data, grants or status and drops every
data cell, grant entry and status entry from s. An entry is dropped when s is
not up as the entry is taken from its receive queue. Restart codes are always
handled. The table below gives the transitions.

=============================  ==============================================
Event                          Action
=============================  ==============================================
Reset                          Clear everything, enter Silent and
                               Requesting for every peer.
Silent ends                    Send the first request.
Request from s, in Quarantine  Ignore, but acknowledge when the quarantine
                               ends.
Request from s, within the     Send an acknowledgement and restart the
window                         window. Nothing is cleared.
Request from s, otherwise      Mark s down, enter Quarantine.
s unreachable for ``L``        Mark s down, enter Quarantine and
                               Requesting.
Quarantine ends                Clear the resequencing window, open packets,
                               flow credit state and R_s for s, and the own
                               VOQ credit state and sequence number toward
                               s. Send an acknowledgement and start a
                               window of ``2L + T``, unless the quarantine
                               was entered because s was unreachable and no
                               request from s has arrived since. Mark s up
                               unless Requesting.
Acknowledgement from s,        Stop requesting. Mark s up, or at the end of
while Requesting               Quarantine if in it.
Acknowledgement from s,        Ignore.
otherwise
=============================  ==============================================

Clearing the VOQ credit state sets ``recv``, ``sent`` and ``returned`` to zero,
``close`` to 0 and ``demand`` to the queued pages, and owes a status entry.
The queued pages stay. Data toward s needs credit granted by s after the
handshake, so no data can pass the acknowledgement. Clearing the flow credit
state sets ``granted``, ``demand``, ``sent``, ``returned`` and ``received`` to
zero and clears ``used``, ``close``, the open packet and the mark.

Because a card is Requesting toward every peer from reset, it marks a peer up
only once its own request has been acknowledged, even when it quarantined the
peer's request while silent. The silent period is one refresh interval longer
than the window of ``2L + T`` it must outlast, as every other restart timer
is one interval longer than its bound, so a late repeated request of the
previous life cannot be taken as a repeat.

Removed card
   fl_credit takes a peer down when it has been unreachable
   (``dst_reachable`` low) for one ``CELL_LIFETIME``, as if the peer had
   requested a restart outside the window. The peer's state is cleared when
   the quarantine ends, at least ``L + T`` later, as for a restart. The card
   also enters Requesting toward the peer, so a card put back is brought up
   by the normal handshake. At the reset values the state is cleared no
   earlier than ``2L + T`` (40,960 cycles) after the peer became
   unreachable, which happens ``REACH_AGING`` (8,192 cycles) after the last
   reachability update that named it, so no earlier than 49,152 cycles after
   that update.

Bring-up
   After reset the only waits are the silent period and the handshake. The
   silent period starts at reset. The credit scheduler takes control entries
   from the first cycle after reset, and entries of the bring-up burst that
   find the receive queues full are dropped and counted in ``ENTRY_DROP``
   (section 7.2). A card with a peer that is up sends its request when the
   silent period ends, the peer quarantines it for ``L + T`` and
   acknowledges. When both cards reset together, each quarantines the
   other's request in the same time, so the bound is the same. With ``d``
   the transit time of a control cell (at most ``L``), a card is up with
   each peer ``3L + 2T + d + (L + T) + d`` after reset. At the reset values
   (``L`` = 4,096 and ``T`` = 32,768 cycles) this is 114,688 cycles plus two
   transits, at most 122,880 cycles (205 us at 600 MHz), plus the restart
   controller's rounding of each wait, which is at most 16 cycles a wait,
   26 cycles for the card clear, and up to 90 cycles for every card whose
   quarantine the peer clears before this card's.
   Each lost request or acknowledgement adds ``T``. ``CELL_LIFETIME`` must
   cover the fabric's real lifetime, or every restart bound fails.
   ``REFRESH_INTERVAL`` is set by the status load of a full chassis
   (section 8.3), and a shorter one would only save 2T of a bring-up already
   far shorter than a card's start. A testbench whose fabric has a shorter
   lifetime, or a smaller chassis, may program smaller values before
   traffic, and the bounds scale with them.

Late grants
   A grant entry can reach a card after the VOQ it names has lost the state
   the grant was sized for, or shortly before it does. The entry is dropped
   when the card that sent it is not up, and is otherwise applied as any
   grant entry. A dropped entry leaves ``recv``, ``close`` and the balance as
   they are, owes no status entry and is counted in no register
   (``ENTRY_DROP`` counts only entries that find the queue full). With A the
   card of the VOQ and B its destination card, the table below gives the
   outcome of a grant entry that B sent before the event.

   ========================  ==================================================
   Event                     Grant entry of B's earlier session arriving at A
   ========================  ==================================================
   B unreachable from A      Applied while B is still up at A. The VOQ keeps
                             the balance but sends nothing toward an
                             unreachable card, and the clear at the end of
                             the quarantine sets it to zero. From the time A
                             marks B down, every grant entry from B is
                             dropped, before and after the clear, until B
                             acknowledges a request of A. A card that A cannot
                             reach may still reach A and resend its grants
                             with each refresh sweep, so such entries keep
                             arriving after the clear. B acknowledges only at
                             the end of its own quarantine of A's request,
                             ``L + T`` after the request, when no entry B sent
                             before the request is left in the fabric.
   B restarts                Arrives within ``L`` of B's reset, while B is
                             still up at A, and is applied. Cells that the VOQ
                             sends on it reach B while A is not up there, so B
                             drops them and their packets are lost. A clears
                             the VOQ at the end of its quarantine of B's
                             request, at least ``3L + 2T + L + T`` after B's
                             reset, when no entry of B's earlier session is
                             left in the fabric.
   A resets                  Dropped, because B is not up at A from A's reset
                             until B acknowledges A's request. As in the
                             first case, that acknowledgement comes after
                             every entry B sent before the request had left
                             the fabric (section 8.7, control entries from a
                             peer that is down).
   ========================  ==================================================

   In each case the VOQ sends nothing toward B after its clear until a grant
   entry of B's new session arrives, its first status after the clear
   reports ``sent`` and ``returned`` of zero, and its first cell toward B
   carries flow cell count 0. An entry that outlives ``L`` is outside this
   specification, as for every restart bound.

8.6 Model check
---------------

``formal/protocol/credit.m`` is a Murphi model of two cards and the messages
between them, checked with rumur. ``formal/protocol/run.sh`` (``make model``)
builds each configuration below, compiles the verifier with ``-O2 -mcx16``,
runs it for at most five minutes and fails on any error. The verifier uses
``VJOBS`` threads when it is set. A configuration named after a rule runs
with that rule in its earlier wording and must fail, so the model is shown to
see the fault the rule fixes.

The model holds two cards. Card A sends data of one to three flows to card B,
and both cards send control entries. For each flow it holds the VOQ at A, with
its close flag, page ends and padding, the flow state at B, and the credit
scheduler of B with full grants, closing grants, ``used``, the round-robin
pointer, the gates and the active limit. In the giving-way, places and
strict configurations the last flow may sit in a lower class, which the
rules for the places of classes 7 and 6 protect and which gives way to a
shut-out flow of the higher class. A flow that leaves after giving way moves
the pointer past itself. Reassembly is reduced to the open packet
and the ``received`` count of each flow. Control entries are
delivered in any order, lost or duplicated. Data cells arrive in order, as the
resequencer releases them, or are lost. A loss reaches reassembly at once, or
in the expiry configurations later or never. There a decided cell may wait at
A for up to a lifetime after its status has left, and the refresh sweep
passes each flow once a tick with the mark and its age, raising ``received``
after E. Time is counted in ticks, and no entry or cell lives longer than the
lifetime. The restart configurations run with the silent period, the
quarantine and the window of section 8.5, and a window may close up to one
tick late for the restart controller's rounding. Idle fields (the close flags
without credit, ``used`` of an inactive flow, the mark without a loss,
entries and cells not in flight) are undefined or set to one value, so states
that differ only there are one state. The following properties are checked.

=============================================  ================================
Property                                       Checks
=============================================  ================================
counters of both cards belong to one session   Ownership and data: when both
                                               cards are up, every count at one
                                               card is the other's past or
                                               present, cells sent never
                                               exceed the credit granted, and
                                               ``received`` is exact or ahead
                                               only by unnamed losses.
data cell beyond the credit granted            Each arriving cell has coverage.
outstanding credit within the flow cap         Outstanding and balance at most
                                               the cap.
reservation covers every cell in flight        Window never overflows.
egress buffer never overflows                  Pages plus reservations.
port stays under its threshold                 Pages plus cells in flight.
open packets bounded by the active limit       Pages of open packets at most
                                               the limit times a packet.
needy flow waits a bounded number of grants    A flow that needs credit, is
                                               inactive and passes every gate
                                               but the active one sees at most
                                               ``STARVE_BOUND`` grants to
                                               other flows of its class or a
                                               lower one before its own.
a flow that gave way takes its place back      The next flow made active after
                                               one left giving way is another.
lower class enters within the active limit of  A flow of the lower class that
higher entries                                 needs credit, is inactive and
                                               passes every gate sees at most
                                               ``ACTIVE_LIMIT`` flows of the
                                               higher class enter before it.
loss counted within 2E ticks of the last       A lost cell that nothing names
status                                         leaves coverage within 2E ticks
                                               of the tick in which the flow's
                                               last status landed, which is
                                               less than 2E + T after it
                                               (section 8.3).
traffic drains and credit settles              Liveness: from every state, all
                                               queues can drain and all credit
                                               and coverage return to zero.
=============================================  ================================

Together these show the three properties the credit loop must have. Every
backlogged VOQ is eventually credited: its flow waits a bounded number of
grants, and from every state the traffic can drain, so grants never stop.
Outstanding credit stays within the flow cap. The buffer cannot fill with
open packets, which stay within the active limit and under the buffer's
bound. Stale entries are checked as they are applied: a grant that leaves a
balance over the cap, a status beyond the credit granted and a cell out of
step with its packet are errors.

The configurations are listed below with the figures of one ``make model``
run with ``VJOBS=2`` on the shared build machine, which ran other jobs at
the same time (load between 2 and 17 on 8 cores). The states of a search
with two threads vary a little from run to run. A configuration that did
not finish within five minutes at a load of 30 to 45 was cut to the sizes
or depth given.

==================  ======================================  =========  ============
Configuration       Sizes and faults                        States     Result
==================  ======================================  =========  ============
credit              1 flow, grant 2, cap 2, packets of up   203,832    50 s, pass
                    to 2 cells, 2 cells queued, one data
                    cell in flight, counters modulo 16,
                    control loss and reordering, data
                    loss, liveness
scheduler           2 flows on one port, active limit 1,    54,319     6 s, pass
                    quantum 2, grant 2, cap 2, packets of
                    up to 2 cells, page end every 2 cells,
                    depth 40 rules
give_way            3 flows on one port, the third in a     185,074    50 s, pass
                    lower class, active limit 1,
                    otherwise as scheduler, control loss,
                    depth 16 rules
give_way_pair       3 flows of one class on one port,       82,508     9 s, pass
                    active limit 2, otherwise as
                    scheduler, depth 16 rules
places              As give_way_pair, the third flow in a   75,002     9 s, pass
                    lower class
strict_give_way     As scheduler, the second flow in a      44,737     5 s, pass
                    lower class
expiry              1 flow, packets of up to 2 cells,       180,166    13 s, pass
                    cap 2, one cell and one control entry
                    in flight each way, lifetime 1 tick,
                    cells wait at the source, data loss
                    named late or never, E of 3 ticks,
                    depth 30 rules
expiry_preload      As expiry, from a cell lost unnamed     150,553    10 s, pass
                    whose status has landed, depth 22
                    rules
restart_source      1 flow, grant 1, cap 1, counters        278,956    16 s, pass
                    modulo 8, lifetime 1 tick, window
                    rounded up, one reset of A at any
                    point, control reordering, depth 30
                    rules
restart_egress      As restart_source, one reset of B       220,323    11 s, pass
restart_lossy       One reset of A or B, control loss and   430,189    26 s, pass
                    duplication, depth 26 rules
restart_twice       Two resets of A or B, depth 26 rules    1,017,332  48 s, pass
==================  ======================================  =========  ============

The configurations that restore an earlier wording gave the results below.
Each must fail on the property named. needless_strict keeps giving way to a
higher class but drops the condition that the shut-out flow can take the
place, and it checks no bound on waits (``CHECK_STARVE`` 0) so that it
reaches the depth of 23 rules that the fault needs.

==================  =========  ======  ================================================
Configuration       States     Time    Result
==================  =========  ======  ================================================
starvation          37,497     3 s     fails: needy flow waits a bounded number of grants
active_in_flight    6,324      1 s     fails: open packets bounded by the active limit
closing_regrant     20,888     2 s     fails: needy flow waits a bounded number of grants
strict_places       47,772     6 s     fails: lower class enters within the active limit of higher entries
strict_shut_out     29,977     3 s     fails: needy flow waits a bounded number of grants
needless_strict     264,682    35 s    fails: a flow that gave way takes its place back
early_expiry        207        0 s     fails: counters of both cards belong to one session
late_cell           1,597      0 s     fails: counters of both cards belong to one session
mark_renewal        105,170    6 s     fails: loss counted within 2E ticks of the last status
stale_grant         355        0 s     fails: grant leaves a balance over the flow cap
quarantine_edge     52,947     2 s     fails: status reports more than was granted
window_reopen       309,570    20 s    fails: counters of both cards belong to one session
double_reset        6,700      0 s     fails: counters of both cards belong to one session
both_reset          197,711    7 s     fails: counters of both cards belong to one session
staggered_reset     61,495     2 s     fails: counters of both cards belong to one session
partial_clear       95         0 s     fails: counters of both cards belong to one session
silent_rounding     194,319    8 s     fails: counters of both cards belong to one session
==================  =========  ======  ================================================

The model leaves the following out, each covered elsewhere or argued here:

* Names by ``prev2_*`` fields are not modelled apart. Such a name removes
  the packet at once and leaves the loss to be counted later, which is a
  loss named late whose packet freed its pages early. The model lets a loss
  be named at any time or never, which covers the count, and pages freed
  earlier only relax the buffer gates.
* The removal of a source's open packets on a hole that no reference names
  is not modelled. The model keeps such a packet until expiry, which is the
  slower case for activity and the buffer.
* The configurations that must fail are cut to fail within the limit.
  window_reopen lets only card B reset and duplicates no entry, so it leaves
  out a reset of A and duplicated requests. staggered_reset fixes the order
  of the two resets (B first). mark_renewal starts from a directed state in
  which one cell of the flow has been granted, sent and lost unnamed and its
  status has landed, which skips the prefix every run shares.
* credit, the only configuration that checks liveness, was cut to finish
  at the load above: packets of up to 2 cells, a flow cap of 2, one data
  cell in flight and no duplicated control entry. Duplication is checked
  for safety in restart_lossy only.
* The expiry configurations hold one data cell and one control entry in
  flight each way, with a flow cap of 2. Ages, the mark and the sweep are
  counted in whole ticks of one refresh interval, and ``L = T``.
* Strict priority is modelled between two classes only, with one flow in the
  lower class. The lower class stands for class 6 below class 7 and for the
  deficit round robin classes below classes 7 and 6 in the rules for places.
  The deficit round robin classes, which count as one group for giving way,
  are not modelled apart. A flow of class 6 gives way to one of class 7
  whatever places classes 7 and 6 hold, and this third level is not
  modelled. The credit scheduler bench checks it (``strict_shut_out``
  test).

* Counters are modulo 16 or 8 instead of 2^18. Every rule and property uses
  only differences. The invariants, and a bound on how far a count may run
  ahead of an entry still in flight (the lifetime counted in cells), keep
  every compared pair less than half the modulus apart, so the small modulus
  behaves as the large one. The counts wrap many times in each run.
* The counts of a flow are rotated so that the source's ``sent`` and
  ``returned`` are zero, and where zero lies is chosen freely at the first
  reset. ``returned`` is then placed at 0 or half the range only.
* Sequence numbers, holes and the resequencing window are not modelled. The
  resequencer is proved separately. A loss named late can be named at any
  time after it, which covers every real order. At most ``FLOW_CAP`` losses
  of a flow wait unnamed at once.
* The wait of a cell in the resequencer (the third lifetime of E) is not
  modelled. A cell reaches reassembly as it arrives, and a loss can be named
  at any time or never.
* Data runs from A to B only. The flows of B toward A stay empty, so the
  model exercises B's VOQs only through their control entries.
* The model keeps one pointer per class and moves it past a flow that
  leaves after giving way. The order of entry of section 8.4, with its own
  pointer for inactive flows, is checked by the credit scheduler bench
  (pointer return case and incast test), not by the model.
* Up to three flows share one port and one class, and there is one port.
  The order of classes (strict priority and deficit round robin) is not
  modelled, only round robin among sources.
* ``ACTIVE_QUANTUM`` is 2 cells and a page end comes at least every 2 cells,
  against 64 cells and 32 pages.
* A lifetime is one or two ticks, and entries in flight at a reset are as
  young as possible, which is the worst case for how long they linger.
* The scheduler, the three-flow and the restart configurations are searched
  to the depth given in rules only. Liveness is checked in credit only.
* The credit scheduler waits for room in the control queue before it
  grants. Entries dropped for a full queue in the RTL are covered by the
  loss of control entries.
* The pipeline of fl_credit, its forwarding and its stalls are not
  modelled. Its single-cycle ordering of a grant and a status of one flow is
  taken as given.

8.7 Findings
------------

The model found the faults below in the first wording of the rules. Each is
fixed in sections 8.2 to 8.5. Each has a case to replay in
``dv/tests/cases/protocol_<name>.txt`` and a configuration ``<name>`` of
``run.sh`` that restores the first wording and must fail.

Control entries from a peer that is down
   A card that has just reset applied a grant sent before its reset. The
   grant was newer than its cleared ``recv``, so after the handshake the VOQ
   sent cells the new session never granted. Grant and status entries from a
   peer that is not up are now dropped, not only data cells
   (``protocol_stale_grant``).

Quarantine of exactly one lifetime
   A status sent just before the request arrived can land at the very end of
   the quarantine, after the state was cleared. Every restart timer is
   therefore one refresh interval longer than its bound
   (``protocol_quarantine_edge``).

Window after a lost acknowledgement
   The requester stops only when an acknowledgement arrives. If the first
   one is lost, it keeps requesting, and a request answered late in the
   window can be followed by one that arrives after the window closed, so the
   peer cleared a running session. Each repeated request now restarts the
   window (``protocol_window_reopen``).

Reset within the window
   A card reset again soon after its handshake sends a request that the peer
   takes as a repeat and acknowledges without clearing. Acknowledgements of
   the previous life can also arrive. The card is now silent after reset
   and ignores acknowledgements meanwhile (``protocol_double_reset``). The
   silent period was first ``3L + T``, which a window stretched by the
   restart controller's rounding could outlast, and is now ``3L + 2T``.

Both cards reset
   A card that acknowledged its peer's request marked the peer up while its
   own request was still unanswered, and the peer's later quarantine cleared
   one side only. A card now marks the peer up only when neither handshake is
   pending (``protocol_both_reset``).

Activity counted from outstanding credit
   A flow whose status reported all its cells sent looked inactive while its
   last cell, which opened a packet, was still in the fabric. The port
   activated a second flow, and two flows held open packets against a limit
   of one. Activity and the port gate now use coverage, which needs the
   retired cells per flow (``protocol_active_in_flight``).

Starvation at the active limit
   With the rules as first written, a flow that stays backlogged never leaves
   the active set. Its outstanding credit is topped up before it reaches zero,
   and when every cell ends inside a record it always has an open packet. At
   ``ACTIVE_FLOW_LIMIT`` such flows, for example 13 flows of 232-byte packets
   against a limit of 12, the next flow is never granted. The fix is the
   padded page end of section 8.2 with the giving way of section 8.4
   (``protocol_starvation``).

Closing grants to a flow giving way
   As first decided, a flow giving way got a closing grant whenever it
   needed credit. Each closing grant let its VOQ send one more run of pages
   up to a packet end while the cells of the run before were still in
   flight, so its coverage never reached zero, it never left the active
   set, and the shut-out flow was never granted. A flow giving way is now
   granted only while its open packet has more remaining cells than its
   coverage (``protocol_closing_regrant``).

The design review of the open-packet redesign found the faults below in the
wording that followed. Each is fixed in sections 8.3 to 8.5 and has a case
of the name given. The first five are also configurations of the same name
that restore the earlier wording and fail. The last two need three flows
and a deeper search than the giving-way configurations reach (16 rules), so
their cases are the review's, replayed by the credit scheduler bench.

Peer marked up while the own request is unanswered
   A card entered Requesting only when its silent period ended. A request
   of a peer that reset earlier, quarantined while the card was silent,
   ended with the peer marked up, and the card's own request later made the
   peer clear a running session. A card is now Requesting from reset
   (``protocol_staggered_reset``).

Flow counts kept across a restart
   The clear at the end of a quarantine listed only ``used``, ``close``, the
   open packet and the mark, so ``granted`` and the reported counts of the
   old session survived and the next grant gave the VOQ a balance over the
   flow cap. The clear now zeroes the counts as well
   (``protocol_partial_clear``).

Silent period against a rounded window
   With a silent period of ``3L + T``, a request sent after a reset can land
   inside a window that the restart controller rounded up, and is answered
   without a clear. The silent period is ``3L + 2T``
   (``protocol_silent_rounding``).

Cell behind its status
   A cell can wait at its source for a lifetime after its status has left.
   With E of two lifetimes, expiry passed a cell still on its way, which
   then opened a packet over the active limit. E is three lifetimes
   (``protocol_late_cell``).

Mark cleared by the raising pass
   A pass that raised ``received`` to the mark and cleared it left a loss
   reported after the mark for one more pass, past the bound first stated.
   The raising pass now takes a new mark at once (``protocol_mark_renewal``).

Giving way to a lower class
   A flow gave way to a shut-out flow of a lower strict-priority class, which
   could not take the place, so the flow that gave way took it back. A flow
   now gives way only to its own class or, between deficit round robin
   classes, to that group (``protocol_needless_handover``). With the
   earlier wording give_way did not fail within its depth (169,149
   states).

Pointer left at a flow that gave way
   A flow that gave way and left just after a grant to the flow before it
   found the pointer on itself and was granted again ahead of the shut-out
   flow. Freed places now go to inactive flows in an order of entry that
   passed the flow when it entered (section 8.4, ``protocol_pointer_return``).
   With the earlier wording give_way_pair did not fail within its depth
   (82,508 states).

The faults below were found in the rules for giving way after that. Each
has a configuration of the same name that restores the wording before the
fix and fails.

Strict flows shut out behind lower classes
   A flow gave way only to its own class or, between deficit round robin
   classes, to that group. While flows of classes 0 to 5 with continuous
   backlog held every place of a port, a flow of class 7 or 6 that needed
   credit was never granted, and a flow of class 7 waited in the same way
   behind flows of class 6. A flow now gives way to a shut-out flow of a
   higher class as well (``strict_shut_out``). The credit scheduler bench
   checks the three cases (``strict_shut_out`` test).

Giving way to a strict flow that cannot enter
   With the rule above alone, a flow of classes 0 to 5 gave way to a flow of
   class 7 or 6 that the limit on places of classes 7 and 6 then kept out,
   and the freed place went back to the flow that gave way. A flow now gives
   way to a higher class only while the shut-out flow can take the place
   (``needless_strict``).

Decisions taken while writing the model are listed below.

Merging a status
   A status is merged count by count. The counts of one VOQ only grow, so
   the newest of each count is the newest status.

Port gate
   The port gate counts coverage rather than outstanding credit, for the
   same reason as activity. Otherwise cells in flight are counted nowhere at
   the port.

Padding interval
   32 pages costs at most one page in 32 of fabric and memory bandwidth,
   about 3 %, and is paid only by flows that never end a packet on a page
   boundary.

Expiry time
   E is three lifetimes: one for a decided cell still waiting at its source,
   one in the fabric, and one that holds the hole timeout and the release of
   a full window. The refresh sweep applies it with one mark per
   flow, so no time stamp per cell is needed.

Dead packets
   A packet whose next cell was lost and never named would otherwise hold its
   pages until the flow's next cell, which may never come, and enough such
   packets close a port's gate for good. Reassembly therefore removes every
   open packet of the source on a hole that no reference names, at the cost
   of removing packets the loss did not touch. The second reference in the
   cell header names every loss of one or two cells in a row, so this
   happens only in runs of three or more.
