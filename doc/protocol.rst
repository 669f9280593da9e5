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

The ingress keeps the following counts per VOQ.

============  ===============================================================
Count         Meaning
============  ===============================================================
``recv``      Newest ``granted`` received in a grant entry.
``sent``      Cells sent.
``returned``  Credit handed back unused.
``demand``    ``sent`` plus the queued pages, a partly filled tail page
              counting one. It never decreases.
============  ===============================================================

The egress keeps the following counts per flow.

============  ===============================================================
Count         Meaning
============  ===============================================================
``granted``   Credit granted.
``demand``    Newest ``demand`` reported by the source.
``sent``      Newest ``sent`` reported by the source.
``returned``  Newest ``returned`` reported by the source.
``received``  Cells of the flow retired by the resequencer, received or
              declared lost.
============  ===============================================================

The following quantities are derived from them.

================  =========================================  ================
Name              Definition                                 Kept by
================  =========================================  ================
balance           ``recv - sent - returned``                 ingress, VOQ
outstanding       ``granted - sent - returned``              egress, flow
coverage          ``granted - returned - received``          egress, flow
need              ``demand - sent > outstanding``            egress, flow
reservation R_s   sum over the flows of s of coverage        egress, source
================  =========================================  ================

Coverage is the credit that can still bring cells of the flow to the egress.
The sum of ``received`` over the flows of a source equals the cells the
resequencer has retired for it, so R_s is also the sum of ``granted -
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

fl_adm closes the tail page at a packet boundary, padding the rest of the page,
when the VOQ has written 32 pages since its last page that ended at a packet
boundary. This bounds how long a backlogged flow can hold an open packet
(section 8.4).

8.3 Egress
----------

A grant entry carries the flow's cumulative ``granted``. The refresh sweep
resends it every ``REFRESH_INTERVAL`` for each flow with outstanding credit,
and the answer to every grant entry is a status entry, so one sweep repairs a
lost grant or a lost status.

A status entry is merged count by count, each count kept only if newer. A
merged status that reports more cells sent and returned than were granted, or
a demand more than a full VOQ ahead of ``sent``, is a protocol error and is
dropped.

A flow is active while it has an open packet or positive coverage. Coverage,
not outstanding credit, decides, because a cell already reported sent can
still be in the fabric and open a packet when it lands. A flow is eligible
for a grant of ``g`` cells when it needs credit, ``outstanding + g`` is at
most the flow cap of 8 cells, and every gate below passes. ``received`` is
counted from the retire events of the resequencer, which name the flow of
each retired cell (for a hole, through the ``prev_*`` fields of the cell
after it).

===========  ================================================================
Gate         Condition for a grant of ``g`` cells to a flow of source s
===========  ================================================================
Window       ``R_s + g <= 1,024``.
Port         Pages in use at the port plus the port's coverage plus ``g`` is
             below ``EGQ_PORT_LIMIT``.
Global       Pages in use plus all reservations plus ``g`` is below
             ``EGQ_GLOBAL_LIMIT``, or below ``EGQ_GLOBAL_LIMIT +
             EGQ_COMPLETE_RESERVE`` for a grant that completes an open
             packet.
Active       The flow is active, or the port has fewer active flows than
             ``ACTIVE_FLOW_LIMIT``.
===========  ================================================================

A grant is at most 8 cells. Section 8.4 gives the two cases in which it is
cut further.

8.4 Open packets
----------------

A packet is open while some of its cells are in the egress buffer and others
are not yet covered by credit. The egress sends only whole packets, so open
packets hold pages that only more credit can free. The pointer of the flow's
(port, class) stays on a flow with an open packet until a grant covers the
packet's remaining cells, and that grant is cut to exactly the uncovered
cells.

A flow is shut out when it needs credit, is not active, and its port is at
``ACTIVE_FLOW_LIMIT``. While any flow of a port is shut out, an active flow of
that port is granted only the uncovered cells of its open packet and nothing
once the packet is covered. Its coverage then drains, its open packet ends at
the next padded page boundary at the latest, and it leaves the active set.

8.5 Restart
-----------

The restart code in a control cell header is 0 (none), 1 (request) or 2
(acknowledge). A card keeps one state per peer card, shown below. ``L`` is
``CELL_LIFETIME``, the longest time a cell may spend in the fabric, and
``T`` is one ``REFRESH_INTERVAL``.

=============  ==============================================================
State          Behaviour toward peer s
=============  ==============================================================
Silent         After reset, for ``3L + T``. Sends nothing to s and ignores
               every acknowledgement from s. A request from s is handled.
Requesting     Sends a request to s every ``T`` until an acknowledgement
               from s arrives.
Quarantine     Entered on a request from s outside the window. Lasts
               ``L + T``.
Up             Data, grants and status flow to and from s.
=============  ==============================================================

While s is not up, a card sends s no data, grants or status and drops every
data cell, grant entry and status entry from s. Restart codes are always
handled. The table below gives the transitions.

=============================  ==============================================
Event                          Action
=============================  ==============================================
Reset                          Clear everything, enter Silent for every
                               peer.
Silent ends                    Enter Requesting.
Request from s, in Quarantine  Ignore.
Request from s, within the     Send an acknowledgement and restart the
window                         window. Nothing is cleared.
Request from s, otherwise      Mark s down, enter Quarantine.
Quarantine ends                Clear the resequencing window, open packets,
                               flow credit state and R_s for s, and the own
                               VOQ credit state and sequence number toward
                               s. Send an acknowledgement, start a window of
                               ``2L + T``. Mark s up unless Requesting.
Acknowledgement from s,        Stop requesting. Mark s up, or at the end of
while Requesting               Quarantine if in it.
Acknowledgement from s,        Ignore.
otherwise
=============================  ==============================================

Clearing the VOQ credit state sets ``recv``, ``sent`` and ``returned`` to zero
and ``demand`` to the queued pages, and owes a status entry. The queued pages
stay. Data toward s needs credit granted by s after the handshake, so no data
can pass the acknowledgement.

8.6 Model check
---------------

``formal/protocol/credit.m`` is a Murphi model of two cards and the messages
between them, checked with rumur. ``formal/protocol/run.sh`` (``make model``)
builds each configuration below, compiles the verifier with ``-O2 -mcx16``,
runs it for at most five minutes and fails on any error. A configuration
named after a rule runs with that rule in its earlier wording and must fail,
so the model is shown to see the fault the rule fixes.

The model holds two cards. Card A sends data of one or two flows to card B,
and both cards send control entries. For each flow it holds the VOQ at A, the
flow state at B, and the credit scheduler of B with its pointer, gates and
active limit. Reassembly is reduced to the open packet of each flow. Control
entries are delivered in any order, lost or duplicated. Data cells arrive in
order, as the resequencer releases them, or are lost (a hole). Time is counted
in ticks, and no entry or cell lives longer than the lifetime. The
following properties are checked.

=============================================  ================================
Property                                       Checks
=============================================  ================================
counters of both cards belong to one session   Ownership: when both cards are
                                               up, every count at one card is
                                               the other's past or present.
cells sent never exceed the credit granted     Data: ``sent <= granted``.
data cell beyond the credit granted            Each arriving cell has coverage.
outstanding credit within the flow cap         Outstanding and balance at most
                                               the cap.
reservation covers every cell in flight        Window never overflows.
egress buffer never overflows                  Pages plus reservations.
port stays under its threshold                 Pages plus cells in flight.
open packets bounded by the active limit       Pages of open packets.
needy flow waits a bounded number of grants    No starvation.
traffic drains and credit settles              Liveness: from every state, all
                                               queues can drain and all credit
                                               return to zero.
=============================================  ================================

Stale entries are checked as they are applied: a grant that leaves a balance
over the cap, a status beyond the credit granted and a cell out of step with
its packet are errors.

The configurations are listed below with one run on the shared build
machine while other jobs ran (load between 30 and 56 on 8 cores).
restart_source takes about 165 seconds alone. Liveness is checked in the
first two only.

==================  ======================================  =========  =====
Configuration       Sizes and faults                        States     Time
==================  ======================================  =========  =====
credit              1 flow, grant 2, cap 3, packets of up   598,476    166 s
                    to 3 cells, 2 cells queued, counters
                    modulo 16, control loss, duplication
                    and reordering, data loss
scheduler           2 flows on one port, active limit 1,    256,608    68 s
                    grant 2, cap 2, packets of up to 2
                    cells, padding every 2 cells, control
                    reordering
restart_source      1 flow, grant 1, cap 1, counters        2,131,452  232 s
                    modulo 8, lifetime 1 tick, one reset
                    of A at any point, control reordering
restart_egress      As restart_source, one reset of B       926,384    78 s
restart_lossy       One reset of A or B, control loss and   504,724    22 s
                    duplication, depth 26 rules
restart_twice       Two resets of A or B, depth 26 rules    1,076,332  22 s
==================  ======================================  =========  =====

Every configuration above passes. The seven configurations of section 8.7
fail as they must, each within 50 seconds.

The model leaves the following out, each covered elsewhere or argued here:

* Counters are modulo 16 or 8 instead of 2^18. Every rule and property uses
  only differences. The invariants, and a bound on how far a count may run
  ahead of an entry still in flight (the lifetime counted in cells), keep
  every compared pair less than half the modulus apart, so the small modulus
  behaves as the large one. The counts wrap many times in each run.
* The counts of a flow are rotated so that the source's ``sent`` and
  ``returned`` are zero, and where zero lies is chosen freely at the first
  reset. ``returned`` is then placed at 0 or half the range only.
* Sequence numbers, holes and the resequencing window are not modelled. The
  resequencer is proved separately.
* Data runs from A to B only. The flows of B toward A stay empty, so the
  model exercises B's VOQs only through their control entries.
* Two flows share one port and one class, and there is one port.
* A lifetime is one or two ticks, and entries in flight at a reset are as
  young as possible, which is the worst case for how long they linger.
* Two resets in one run, and resets under control loss and duplication,
  are searched to a depth of 26 rules only.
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
   the previous life can also arrive. The card is now silent for ``3L + T``
   after reset and ignores acknowledgements meanwhile
   (``protocol_double_reset``).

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
   padded boundary of section 8.2 with the completion-only grants of
   section 8.4 (``protocol_starvation``).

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
