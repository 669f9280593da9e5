.. ============================================================================
.. design_review.rst : design review findings and their coverage
.. ============================================================================

=====================
Design Review Record
=====================

1 Scope
=======

The plan was reviewed before design work against the requirements, by working
concrete cases through it: operations meeting on one state, full queues,
errors and resets in mid-operation, and the budgets recomputed. A second review
of the plan added the cases of section 3. Each row gives the failing case, its
severity, the fix adopted and the test or run that covers it. The last column
says whether that test has been run on the design and passed.

2 First review
==============

The following table lists the findings of the first review.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 26 18 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - 1
     - A card resets while a peer's cells to it sit in a slow plane. The
       peer's acknowledgement overtakes them, the new window jumps, holes
       retire, the reservation goes negative, and a stale grant looks newer
       than the zeroed counter. A repeated request later clears the state
       again.
     - Serious
     - Restart with quarantine: the peer stops sending, drops cells from the
       card for one cell lifetime, clears and acknowledges, and answers
       repeats for two lifetimes without clearing.
     - Protocol model (restart configurations); fl_credit unit test
       (restart, random); top-level reset test
     - Model, unit test and the top-level reset tests of each FIC of four
       alone and of FIC 0 of two (``reset`` seeds 10, 17 and 24 to 26)
       passed, with the reset FIC's losses predicted by the model
   * - 2
     - A tail page is sealed in the cycle a packet is admitted into it. The
       page leaves without the packet and is reused, and the held delimiter
       beat lands in another VOQ's page.
     - Serious
     - Seals are handled in the tail pipeline in order with packet starts and
       refused while a packet of the VOQ is admitted but not committed.
     - fl_adm unit test (seeds 1 to 3) with seals racing packet starts;
       fl_adm_spec unit test
     - Passed
   * - 3
     - With the payload at page bytes 12 to 251, word 14 straddles the two
       memory beats and the held-back first beat misses part of a delimiter.
     - Serious
     - Payload at page bytes 0 to 239; the header is added with a fixed shift
       on transmit.
     - fl_adm unit test walking every word offset; fl_adm_spec;
       all-257-byte top-level run
     - Unit tests passed; the top-level rate runs miss their targets
       (known issue)
   * - 4
     - An idle VOQ's lost status leaves phantom outstanding credit; an old
       status can undo a newer one; a VOQ out of credit sends no status until
       the sweep.
     - Serious
     - Status carries cumulative demand, sent and returned, answers every
       grant entry and is also sent when a backlogged VOQ's balance reaches
       zero.
     - Protocol model (credit configuration with lost and reordered
       entries); fl_credit unit test (loss)
     - Passed
   * - 5
     - A read error debits credit but the cell never gets a sequence number,
       so the reservation never recovers.
     - Serious
     - The cell is sent void with its sequence number and metadata, and the
       egress retires it and removes the packets it touched.
     - fl_mem unit test (errors phase); fl_mem_spec; top-level mem_err
       test
     - Unit tests and the top-level test passed. A packet that starts in a
       void cell is removed uncounted, because the cell's delimiters cannot
       be trusted after a memory error (specification changed)
   * - 6
     - The lost cell is the last of a grant and the VOQ goes idle, so no
       later cell names the hole's flow, and a trailing hole is never timed.
     - Serious
     - Data cells carry the previous data cell's port, class and flow cell
       count; control cells carry the next sequence number and the same
       field.
     - fl_reseq unit test dropping the last cell of a burst, exposed by a
       control cell; top-level skew run with cell drops
     - Unit test and the top-level skew run passed
   * - 7
     - Two holes 100 sequence numbers apart: the second is timed only when
       the head reaches it and is declared far past its limit.
     - Serious
     - Each hole is timed from the arrival of the first cell beyond it.
     - fl_reseq unit test with two and five losses in one timeout
       (removed 400 to 420 cycles after the loss, limit 432)
     - Passed
   * - 8
     - Errored 1-byte packets make 16-byte records, so 15 records start in
       one cell against the parser's four.
     - Serious
     - Packets under 64 bytes are dropped at their start segment as
       malformed.
     - fl_rx unit test (runts, oversize, starts inside packets); top-
       level runts test
     - Unit test passed; the top-level runts test passed
   * - 9
     - Cells discarded from a link FIFO at link down are missing from the
       fabric's loss record.
     - Minor
     - Cells queued for a link that goes down are sprayed again on the other
       links with their sequence numbers.
     - fl_spray unit test (link down with cells queued); top-level
       link_down run
     - Unit test and the top-level link_down run passed. The run had found
       a cell whose last beat arrived just before its link went down being
       dropped uncounted in fl_frx, fixed and tested by the fl_frx unit
       bench's link cut phase
   * - 10
     - At 64-byte packets commits, slot write-backs, grants and the sweep all
       write one VOQ array, more than one write a cycle.
     - Serious
     - Tables split by writer: committed tail in fl_adm, eligibility in
       flops, the head and credit array left to slots, grants and the sweep.
     - fl_deq tables split by writer; fl_adm unit test at the 64-byte
       line rate (0.99 starts a cycle); all-64-byte top-level run
     - Unit tests passed; the top-level rate runs miss their targets
       (known issue)
   * - 11
     - One page read per 64-byte packet needs 1.19 reads a cycle at the
       egress, capping output at 84 %.
     - Serious
     - Each port keeps its current page in a register.
     - fl_egq unit test at 64 bytes on eight ports (0.998 packets a
       cycle)
     - Passed
   * - 12
     - Jumbo packets over many flows leave open packets that fill the egress
       buffer, and the block hangs.
     - Serious
     - Open-packet control: exhaustive service of an open packet, a last
       grant cut to its remaining cells, a per-port active-flow limit and a
       completion reserve.
     - Protocol model (scheduler configuration); fl_credit unit tests
       (jumbo, 112 flows with open 39-cell packets; mixed, 56 flows of 1- to
       39-cell packets on one port, with the open-page budget asserted);
       top-level uniform run
     - Model and unit test passed; the top-level uniform runs deliver
       every packet but miss the rate (known issue)
   * - 13
     - The VOQ tail table, the read reorder buffer and the resequencing slots
       need more than one read and one write a cycle.
     - Serious
     - Arrays split, duplicated or banked so none needs more than one read
       and one write a cycle.
     - Synthesis lint (make elab) of the full and reduced builds
     - Passed. The full build's largest one-read-one-write arrays have no
       macro mapping yet (known issue)
   * - 14
     - A subscheduler refused because its VOQ is in a slot picks it again
       every round and stays in step with the others.
     - Minor
     - VOQs in a slot or with a pick in flight are masked from picks.
     - fl_deq unit test (busy-slot phase)
     - Passed
   * - 15
     - Building a 65,536-page free list after reset takes 65,536 cycles.
     - Minor
     - The free list is built lazily from a counter.
     - fl_adm unit test with the free list wrapped (+wrap); CI run time
     - Passed
   * - 16
     - One entry per control cell would take a large share of the fabric.
     - Minor
     - Entries are batched per destination; a control cell leaves full or
       after a set wait.
     - Uniform run reporting the control-cell share (CTRL_CELLS_TX
       against DATA_CELLS_TX)
     - Not measured

3 Second review
===============

A second review of the plan worked the cases below. The following table lists
its findings.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 26 18 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - S1
     - Thirteen backlogged flows to one port send 232-byte packets, each
       record exactly one cell, so every cell ends inside a record, the flows
       never become inactive, and a fourteenth flow starves at the
       active-flow limit.
     - Serious
     - Page padding at packet boundaries with completion-only grants
       while a flow is shut out (specified in the protocol section).
     - Protocol model (starvation configuration); fl_adm_spec unit test
       (+padding)
     - Padding built, fl_adm_spec +padding passes. The completion-only
       grants gave way to closing grants (section 4), which fl_credit now
       makes; the replayed case (fl_credit_spec seed 11) passes
   * - S2
     - A cell for a card that no link reaches blocks the single stream from
       memory, and traffic to every other card stops.
     - Serious
     - Unreachable destinations are masked in fl_deq, and fl_spray discards
       and counts a data cell that no live link reaches after taking its
       sequence number.
     - fl_spray unit test (unreachable discard, sequence number taken);
       fl_deq unit test (reachability change)
     - Passed
   * - S3
     - A removed source card keeps its credit, reservation and active-flow
       places for good.
     - Serious
     - A card unreachable for one cell lifetime is taken down and its state
       cleared as for a restart; a new handshake is needed.
     - fl_credit unit test (removed card)
     - Passed
   * - S4
     - A packet whose memory write failed is sent with stale bytes.
     - Serious
     - A write error marks the page errored before the packet commits, and
       the page's cell is sent void.
     - fl_adm unit test with write errors marking the page; fl_adm_spec
     - Passed at unit level
   * - S5
     - Two consecutive lost cells of different flows leave the first flow's
       packet open when that flow then goes idle.
     - Serious
     - A hole that no cell names removes the open packet of every flow of
       its source.
     - fl_reseq unit test; fl_reseq_spec double loss test; top-level
       hole pair test
     - All pass. The rule can remove packets the loss did not touch
       (known issue)
   * - S6
     - 16-bit cumulative counters strand a VOQ holding more than 32,767
       pages.
     - Serious
     - Counters widened to 18 bits.
     - Protocol model with small counters; 18-bit counters in the formats;
       top-level deep VOQ test
     - Model and the top-level deep VOQ test (``voq_deep`` seed 23, one
       VOQ past 32,767 pages) passed

4 Review of the open-packet redesign
====================================

The open-packet control of the protocol section (full grants, packet-end
pages, closing grants, activity by coverage with expiry and giving way) was
reviewed before its credit scheduler RTL, by working concrete cases through
the requirements and the rewritten section alone. The following table lists
the findings.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 26 18 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - R1
     - Card B resets, card A resets 9,000 cycles later. B's request reaches A
       while A is silent, A quarantines it and marks B up because it is not
       requesting. A's own first request is lost, A sends 8 cells on B's
       grant, and A's next request makes B clear its flow state. A's VOQ now
       holds counts of the old session, every status is dropped as an error
       and the VOQ is never credited again.
     - Serious
     - At reset a card enters Silent and Requesting toward every peer, so a
       peer is marked up only when both handshakes are done. The
       acknowledgement at the end of a quarantine is sent even while Silent.
     - Protocol model (staggered reset configuration); fl_credit_spec
       restart cases
     - Built. The model's staggered reset configuration fails with the old
       wording and passes with the new; fl_credit_spec seed 21 passes
   * - R2
     - The last cell of a 39-cell packet and the next cell to that card,
       of another flow, are lost and nothing names the first. The flow's VOQ
       stays empty, so its 38 pages are never freed. 27 such flows fail the
       port gate of a full-build port for good (7 in the reduced build).
     - Serious
     - A hole that no cell names removes every open packet of its source at
       declaration, so no dead packet outlives the hole timeout. Expiry of
       ``received`` remains for the credit counts.
     - fl_reseq and fl_reseq_spec double loss tests; top-level hole pair
       test, with the rule in the reference model
     - All pass. The rule can remove packets the loss did not touch
       (known issue)
   * - R3
     - A status owed at balance zero is built at the dequeue decision and
       control cells go ahead of data, so a status can report a cell that
       still waits 300 cycles for its memory read. Expiry can then raise
       ``received`` 200 cycles before that cell lands, the flow leaves the
       active set and the late cell opens a packet over the limit.
     - Serious
     - Expiry counts from the arrival of the status plus one more
       ``CELL_LIFETIME``, which covers the time a decided cell can wait at
       its source (bounded by the memory read timeout and link flow
       control).
     - fl_credit_spec expiry case with a late cell; protocol model with a
       data cell lagging its status
     - Built. The model's late cell configuration fails with the old
       wording; fl_credit_spec seed 16 and the fl_credit expiry test
       (seed 9) pass
   * - R4
     - The clear of the egress flow state lists only ``used``, ``close``,
       the open packet and the mark. Read literally, ``granted`` survives a
       restart, so the first grant after the handshake is either not newer
       than the peer's zeroed ``recv`` (the VOQ is stranded) or gives it a
       balance of 1,000 cells.
     - Serious
     - The clear sets ``granted``, ``demand``, ``sent``, ``returned`` and
       ``received`` to zero as well.
     - fl_credit_spec restart case with the counts preset before the reset
     - Built. The model's partial clear configuration fails with the old
       wording; fl_credit_spec seed 18 passes
   * - R5
     - A's last repeated request takes the full lifetime, A resets, and
       its new request reaches B's window d cycles after the window would
       close. When B's timer rounding exceeds d, B acknowledges without
       clearing (the double reset fault again).
     - Serious
     - The silent period is ``3L + 2T``, one refresh interval longer than
       the window it must outlast, as every other restart timer.
     - Protocol model (double reset with the window rounded up)
     - Built. The model's silent rounding configuration fails with the old
       wording; fl_credit_spec seed 22 passes
   * - R6
     - 1,024 backlogged flows on one port, at most 11 active with 8 cells
       each, give 88 cells a loop. A 9,216-byte stream needs a loop under
       about 1,700 cycles, and four sources of one class under 737, while
       the section bounds no loop delay. Giving way also fires for a shut-out
       flow of a lower strict-priority class that cannot take the place.
     - Serious
     - The loop budget is stated with the active limit and the flow cap. A
       flow gives way only to a shut-out flow of its own class or of a
       deficit round robin class.
     - Uniform target runs; fl_credit unit test counting needless
       handovers
     - Built. fl_credit_spec seed 19 checks giving way by class and
       passes. The model does not fail with the old wording at its depth
       of 16. The loop budget was not measured at full length
   * - R7
     - A flow that gave way leaves the active set just after a grant to the
       flow before it in the scan, and the scan grants it again while the
       shut-out flow waits.
     - Minor
     - A flow that leaves after giving way moves its class pointer past
       itself.
     - fl_credit unit test of the case
     - Built. fl_credit_spec seed 20 passes, but it also passed on the
       scheduler before the fix, so it has not been shown to catch the
       fault, and the model does not reproduce it
   * - R8
     - A marking pass takes mark m, the last status then reports cell n,
       and the pass that raises ``received`` to m leaves n for a later mark,
       so the expiry bound E + 2T is missed.
     - Minor
     - The pass that clears a mark takes a new one at once, and the bound is
       2E + 2T.
     - Sweep case of fl_credit_spec
     - Built. The model's mark renewal configuration fails with the old
       wording; fl_credit_spec seed 17 passes
   * - R9
     - If a packet joined its port queue at its first cell, complete packets
       could sit behind an open one and the port gate could close on them.
     - Minor
     - A packet joins its port and class queue when its last cell is
       written, as fl_egq does.
     - fl_egq unit tests
     - Specified
   * - R10
     - The removed-card time (20,480 cycles at the reset values the plan
       had) is counted from the last reachability update, not from the peer
       becoming unreachable.
     - Minor
     - Both times are given.
     - fl_credit_spec removed-card case
     - fl_credit_spec seed 24 checks the time from the peer becoming
       unreachable and passes. The time from the last reachability update
       depends on the aging in fl_spray and is not checked

5 Faults found in verification
==============================

The following table lists faults that the tests of this revision found in
the design or in the benches, beyond the review findings above.

.. list-table::
   :header-rows: 1
   :widths: 4 40 26 20 10

   * - No.
     - Fault
     - Fix
     - Covering test
     - Status
   * - V1
     - A cell whose last beat was taken while its link was up was dropped
       when ``link_up`` fell one or two cycles later, before the CRC check
       and queue stages.
     - fl_frx registers the link state with the input beat.
     - fl_frx unit bench (link cut 0 to 3 cycles after a cell); top-level
       link_down seed 9
     - Passed
   * - V2
     - A grant entry that was not newer replaced the close flag and count of
       a newer one when it arrived in the cycle after the VOQ was loaded
       into a dequeue slot.
     - The late grant is kept unless the other one is strictly newer.
     - fl_deq_spec race and stress tests; fl_deq race test
     - Passed
   * - V3
     - A page freed while its successor was still a VOQ's open tail could be
       reused, and the later close wrote a stale page-after-next entry over
       the new owner's.
     - Each skip entry stores the middle page and is used only where it
       matches the page's link.
     - fl_adm unit test seed 6 (stale entry case)
     - Passed
   * - V4
     - At the end of an incast run the top-level bench flushed the model's
       missing cells when the sources stopped, while the FICs still sent
       cells, so a normal reordering looked like a cell count out of order
       at the fabric.
     - Cells that arrive after that flush are no longer checked against
       the flushed counts.
     - Top-level incast seeds 11 and 12
     - Passed on order; both still miss their share target (known issue)
   * - V5
     - The dequeue specification bench took a grant entry to govern its VOQ
       eight cycles after the transfer. Under stress the grant queue held a
       closing entry for ten cycles, and the page that ended a packet under
       the older closing entry was sent in the cycle the newer one reached
       the slot. The VOQ then sent one more run of pages, as the protocol
       allows for a grant that arrives after the stop, and the bench failed
       it.
     - The bench takes an entry as applied only once a cell or a status
       entry needs its count, and allows one more run after a stop that a
       pending entry may have followed.
     - fl_deq_spec stress seed 192
     - Passed
   * - V6
     - In four-state simulation of the reduced build from unknown state, the
       link arbiter of fl_spray was asked for links while its place stage was
       empty. The request then came from reach bits loaded from the idle
       input, which were unknown, and the arbiter's grant check failed from
       the first cycles on. Two-state simulation could not show it.
     - The request is masked with the place stage's valid.
     - Top-level smoke seed 1 with one FIC in four-state simulation; fl_spray
       unit bench seeds 1 to 3
     - Passed
   * - V7
     - A flow entering the active set was picked ahead of the active flows
       of its class, so a flow whose coverage drained between grants
       re-entered ahead of flows that waited, and one flow had up to 36
       grants while another of its class waited.
     - One round-robin pointer per (port, class) takes entering and active
       flows alike. Entering flows go first only while the class has a
       shut-out flow, in their own order of entry.
     - fl_credit_spec rounds test (seeds 30 to 33), which counts grants to
       every other flow of the class; fl_credit_spec seeds 20 and 25
     - Passed
   * - V8
     - With every VOQ of a 128-card chassis backlogged, a refresh interval
       of 4,096 cycles offered each credit scheduler two status entries a
       cycle against at most one taken, so the receive side's status queue
       stayed full and dropped event statuses with the refresh entries.
     - ``REFRESH_INTERVAL`` resets to 32,768, and the status load, the
       queue bound and the wait bounds are stated in the protocol section.
     - fl_credit_spec chassis test (seed 40)
     - Fails: with the sources' sweeps at random phases and the entries of
       each control cell arriving together, up to 367 statuses wait against
       120 (known issue)
   * - V9
     - The fl_egq and fl_egress benches seeded only the generator that the
       simulator's always blocks share. The main sequence draws from its
       own process's generator, so ``+seed`` did not reach the packets, and
       the rate test gave the same traffic for every seed.
     - Each bench also seeds its own process with ``+seed``.
     - fl_egq rate test seeds 4 and 5 with one simulator seed, which now
       give different traffic
     - Passed
   * - V10
     - A class 7 flow that ended its visit on ``FLOW_QUANTUM`` while no
       other class 7 flow was queued was appended after the registered
       class choice was made, so its idle port started a class 6 visit
       first. The fixed seed above showed it.
     - The flow being appended counts for its list in the class choice.
     - fl_egq unit test seed 1 (strict priority case)
     - Passed
   * - V11
     - With ``SEAL_WAIT`` at 65,535 a partial tail page was sealed about
       600 cycles after its VOQ's last packet. The seal timers stamped the
       due time in 16 bits and compared in serial-number order, so every
       wait over 32,767 cycles counted as already due. The VOQ then held
       one page more than the page rules give, and a packet was dropped at
       its limit.
     - The timer stamps carry 17 bits, one more than the register field.
     - Top-level admission test seed 28
     - Passed
   * - V12
     - After a class round refilled the deficits, the class search of a port
       started at the class visited last, which had just spent its turn and
       took a second one at once. A choice made beside the pick that spent a
       class could also give that class one more visit. Class 2 of the
       class quanta case came out 116 bytes past its limit.
     - A round moves the search one class on, and a choice of the class
       that the pick beside it spends is dropped.
     - fl_egq unit test seed 5
     - Passed
   * - V13
     - Eight ports of 64-byte packets left 0.990 packets a cycle. The class
       rounds of all ports fell together, so every port was between visits
       in one cycle of each round.
     - A port takes its class round while its flow is appended, a cycle
       before it turns idle.
     - fl_egq unit test seeds 4 and 9
     - Passed
   * - V14
     - fl_egq refilled a port's deficit at a round only if the port was
       ready in that cycle. With the write path carrying the full 64-byte
       line, ports 0 to 3 and 4 to 7 of a top-level card were ready in turn,
       each group missed every other round, and one port of the 257-byte
       uniform run fell to 98.92 % of its rate. In the unit bench a port
       ready 24 cycles in 32 took 0.086 of the bytes against 0.1.
     - A round refills every backlogged port, ready or not, and tops a
       port that still has deficit up to one quantum. Adding a quantum to
       such a port let ports bank rounds, and a ready port with its deficit
       spent waited until its bucket overflowed (98.83 % in the rate test
       of two flows a port).
     - fl_egq unit test (port DRR case with port 0 ready 24 cycles in 32),
       seeds 1 to 10; fl_egq rate test seed 7
     - Passed
   * - V15
     - With each source sending every port the same share of its bytes, a
       port of the 257-byte uniform run (card 1, port 5) sent 21 % of its
       rate for about 800 cycles with 68 complete pages queued. Its queue
       had emptied for a few cycles, which cleared its deficit, and the next
       port round came only once every other ready port had spent its
       quantum, up to 1,024 cycles at its rate. The port ended the window at
       96.26 %.
     - A port whose queue empties keeps its deficit, cut to one quantum
       where it is more, and keeps an overdraft, instead of clearing it.
     - Top-level uniform test seeds 13 and 14 with equal port shares, in the
       suite and over 200,000 cycles (make targets, lowest ports 99.56 % and
       99.99 %); fl_egq unit test seeds 1 to 10 and rate tests
     - Passed
   * - V16
     - A hole whose next number was a cell, while the last control cell of
       its source lay two numbers past it, took its name from that control
       cell's ``prev2_*`` fields. Its open packet was removed but the lost
       cell was not counted, although the cell after the hole names it
       through its ``prev_*`` fields. A flow that sent nothing more then
       reported one cell fewer received than the protocol gives, and kept
       that cell in its coverage until the credit scheduler's expiry raise.
       The severity is moderate, because expiry repairs the count.
     - Such a hole is marked per source. When the next release of the
       source is a cell, the cell's ``prev_*`` loss runs before its own step
       and counts the hole.
     - fl_reseq_spec seeds 8, 12, 13, 15, 18 and 20, which failed before;
       fl_reseq seeds 1 to 4 and 7
     - Passed
   * - V17
     - fl_spray abandoned a data cell when its link fell while the cell's
       first beat waited in the output register and the PCS had taken no
       beat of it. The cell kept a sequence number that no plane saw and
       was not placed again, so the egress declared a hole for it. The
       top-level link_down run (seed 9) was listed as showing such a number
       from FIC 0 toward FIC 3. On this revision the only data cell that run
       cuts off at the link had five of its beats taken, so the fault was
       shown with the fl_spray bench case below. The severity is moderate,
       because one cell a link failure is lost where the specification
       places it again.
     - A cell with no beat taken stays at the head of its queue at link
       down and is placed again with its number. The held beat leaves alone
       and no receiver accepts it as a cell.
     - fl_spray unit bench seeds 1 to 3 (first beat held case, which failed
       on each seed before); top-level link_down seed 9
     - Passed
   * - V18
     - The restart controller watched reachability only outside the window
       of ``2L + T`` that follows an acknowledgement. A card removed inside
       that window stayed up until the window ended and was taken down one
       lifetime after that, 6,419 cycles after the maps lost it where the
       protocol section gives one ``CELL_LIFETIME`` (4,000 cycles) plus the
       sweep's rounding. The severity is moderate, because the card is still
       cleared and restarted, only late.
     - Each peer has an unreachable timer beside its phase, read by the
       deadline sweep with the phase deadline, so the rule holds in the
       window too and taking the peer down ends the window.
     - Top-level late_grant_down seed 36, which failed before, and seed 33;
       fl_credit removed test (seed 6); fl_credit_spec removed test (seed 24)
     - Passed
   * - V19
     - A hole could be declared one cycle after ``HOLE_TIMEOUT`` + 16 from
       the arrival of the first cell beyond it. In fl_reseq_spec seed 27
       the hole was exposed 29 cycles after an earlier hole of its source,
       so its record was merged and expired early, but seven cells lay
       between the two holes. They were released in turn with five other
       sources, and the hole after the last of them waited for the expiry
       recheck of the next cycle and a new decision, three cycles more than
       a hole that follows a hole. In seed 46 the hole was the first number
       of a map word, and the recheck after the cell before it fell in the
       word load, so the hole waited for the scan. The bench's stamp is the
       cycle the cell was taken, which the specification names, so the
       design was late. The severity is minor (one cycle).
     - A cell whose next number is a due hole of the same record keeps its
       source for the next decision, as a hole does. A source is checked for
       expiry again in the cycle after its head word is loaded.
     - fl_reseq_spec seeds 27 and 46, which failed before, and seeds 1 to
       80; fl_reseq seeds 1 to 4 and 7; top-level hole_pair seed 20,
       hole_run seed 22, skew seed 5 and seq_wrap seed 6
     - Passed
   * - V20
     - Under 7:1 incast the shares over 200,000 cycles moved from 0.908 to
       1.055 of equal with changes far from the incast port. A trace of
       seed 12 found every source granted and sent the same cells within
       0.6 % at the same words a cell, with no closing grant, return or
       expiry raise. The credit rate matched the line's drain, so the
       port's backlog of complete packets wandered up to 565 pages, and its
       split among the sources at the window's ends, set by the egress flow
       order, moved the shares.
     - A port's token bucket gains the rate less the margin while its pages
       and coverage are at or above ``24 x (active flows + 3)``, and the
       rate plus the margin below it.
     - Top-level incast seeds 12 to 14 over 200,000 cycles; fl_credit
       backlog test (seed 11)
     - Passed
   * - V21
     - A VOQ toward card P sent cells with flow cell counts 0 to 3, P
       restarted and was cleared, and the first cell of the new session
       carried count 4. A receiver takes the gap as four lost cells and
       counts them received for the rest of the session, so its coverage
       of the flow is understated and the active-flow and buffer gates can
       be passed. The severity is serious.
     - The clear of the dequeue table zeroes the count with ``sent``, and a
       slot loading or holding a VOQ under a clear zeroes it too. The
       count assertion expects 0 after each clear.
     - fl_deq unit test seed 41 (``fcc_restart``); top-level
       ``peer_restart`` seeds 1 and 5, ``reset`` seeds 10, 17 and 24 to 26,
       ``late_grant_*`` runs, all with the bench's per-session count check
     - Passed
   * - V22
     - After a peer's clear, the first status of one to three VOQs toward
       it reported the old session's ``sent``. The clear walks a card's 64
       VOQs one a cycle while the card is already up, and the status
       builder took entries from VOQs not yet walked. The severity is serious.
     - Status entries toward a card are dropped from its clear to the end
       of its walk, which waits for entries already formed, and the card's
       backlogged VOQs owe a status again when the walk ends.
     - fl_deq unit test seed 42 (``clear_status``); top-level
       ``peer_restart`` seeds 1 and 5 with the first-status check
     - Passed
   * - V23
     - With ``ACTIVE_FLOW_LIMIT`` 2, light class 7 and 6 flows took every
       freed active place of a port, and four backlogged class 0 flows got
       no credit in 20,000 cycles (port at 12.5 % of its rate). At the
       reset limit of 11 with twelve light flows the port carried 87 %. The severity is serious.
     - While a flow of classes 0 to 5 waits, classes 7 and 6 hold at most
       one place less than the limit, and a class 7 or 6 flow that leaves
       while a lower class is shut out hands its place down (protocol
       section). The protocol model checks that a waiting lower-class flow
       sees a bounded number of higher-class entries.
     - fl_credit unit tests seeds 14 and 15; fl_credit_spec seeds 34 and 35;
       ``make model`` (``places`` and ``strict_places``)
     - Passed
   * - V24
     - A seal request took stage 1 of the buffer manager in place of a line
       beat. With 192 VOQs holding credit nearly every packet's tail page
       was sealed, and 64-byte packets at 400 Gb/s were taken at 0.93 a
       cycle against 0.992 offered. The severity is serious.
     - A seal shares stage 1 with the beat beside it and has its own slot
       in stage 2, with a third tail-table copy for its read and a sealed
       tail table of its own for its write.
     - fl_adm unit test seed 8 (``seal_rate``); fl_adm_spec seeds 5 and 6
     - Passed
   * - V25
     - Without seals, 64-byte packets over 192 VOQs that sit at one word
       offset each write two beats to the one memory port of their page in
       the same rounds, and the eight-beat write queues fill unevenly
       (0.9506 packets a cycle against 0.9921). Just after reset with
       seals, stage 2 asks for two pages and two page events a cycle
       against one of each. The severity is moderate.
     - None in this revision (known issue). Deeper queues only raise the
       VOQ count at which it shows.
     - fl_adm_spec seeds 7 and 8, fl_adm seed 9
     - Fails (listed)
   * - V26
     - Restart acknowledgements received while not requesting each raised
       ``CREDIT_RESTARTS``, and six cards taken down in one cycle raised
       ``CREDIT_PEER_DOWN`` by 1 to 5. The severity is minor.
     - Only requests, those ignored in quarantine included, are counted,
       and the restart controller reports the number of cards it takes
       down in a cycle.
     - fl_credit unit tests seeds 12 and 13; fl_credit_spec seeds 27 and 28
     - Passed
   * - V27
     - The egress queue's ``append_after_q`` was assigned in an
       asynchronous-reset block but left out of its reset branch, so
       synthesis made ``rst_n`` its load enable, which was the egress
       layout's setup miss. The severity is minor.
     - The flags are reset with the rest of the port state.
     - ``make pnr-unit UNIT=fl_egq``
     - Passed on that path
   * - V28
     - The constraints gave no clock uncertainty, input transition or
       output load, so every slack was taken at an ideal clock with bare
       outputs. The severity is moderate.
     - 30 ps of jitter, a skew estimate before the clock tree, a two-fold
       buffer driving every input and 6 fF on every output.
     - ``make synth-units`` figures and ``make pnr``
     - Run, misses in the known issues
   * - V29
     - With 64-byte packets over classes 0 to 5 at the reset register
       values, runs outside this tree reached 97.9 % of a port's rate, with
       thousands of status entries dropped while the flow pipeline was busy,
       so flows waited for the refresh sweep. The severity is serious.
     - A status intake keeps the newest demand, sent and returned of every
       flow, drops repeats, passes the rest one a cycle, and holds a grant
       while a status of its flow waits. Neither bench of this tree
       reproduced the fault, with this intake or the earlier one.
     - ``make targets`` (``uniform/1``); fl_credit_spec seed 37
       (``uniform64``) and seed 40 (chassis, listed)
     - Passed, not reproduced
   * - V30
     - A class 7 or 6 flow shut out behind flows of classes 0 to 5 that
       hold every active place with open packets waited without bound,
       because a flow gave way only to its own class or within the deficit
       classes. Found by reading. The severity is serious.
     - A flow past its quantum gives way to a shut-out flow unless that
       flow is of a lower class (classes 0 to 5 one level), and to class 7
       or 6 only while that flow can take the place (protocol section).
     - fl_credit unit test seed 16; fl_credit_spec seed 36; top-level
       ``strict_wait`` seeds 41 and 42; ``make model``
       (``strict_give_way``, ``strict_shut_out``, ``needless_strict``)
     - Passed
   * - V31
     - A data cell waiting in the transmit place stage kept the reach bits it
       entered with. When every plane dropped a card while the cell's only
       link was full and that link's head had to be placed again, neither
       could move, so no data cell left for any card until the card was
       reachable again, and the held cells then left with numbers of the
       cleared session. The severity is serious.
     - A waiting cell reads its card's reach bits and up state every cycle
       and is discarded once no link reaches the card. While the skid of
       returned heads holds a cell, only the full link that the waiting
       cell can use gives back its head. A link starts no data cell for a
       card that is not up, and such a cell is discarded when placed
       again.
     - fl_spray unit seed 4 (``removed_card``); top-level ``removed_card``
       seeds 4 and 12 (three FICs), which failed before
     - Passed, one case left in the known issues
   * - V32
     - The status intake merged every status into the counts it keeps per
       flow, so a status that was a protocol error stayed in them, every
       later status of the flow merged with it was dropped as an error, and
       the flow was never granted again in its session. The severity is
       serious.
     - A status that the flow record drops as a protocol error hands the
       record's own counts back to the intake, which writes them over its
       kept counts in order with the flow's other statuses.
     - fl_credit seeds 17 to 19 (``bad_status``); fl_credit_spec seeds 41
       to 49 (``bad_status``), which failed before
     - Passed, one case left in the known issues
   * - V33
     - The token bucket paid 240 bytes a granted cell whatever the cell
       carried, so with 257-byte packets over eight classes, where most
       grants seal a part-full tail page, ports were granted their whole
       token rate and delivered 98.4 % to 99.2 % of their rate. The severity
       is moderate.
     - Reassembly reports the unused words of each received cell, and the
       cell's port gets back 8 bytes a word, so a received cell costs the
       bytes of its records.
     - fl_credit seed 20 (``part_fill``); fl_credit_spec seeds 61 and 62,
       which failed before; ``make targets`` (``uniform/14``)
     - Passed
   * - V34
     - With 64-byte packets over eight classes at the reset register values,
       ports delivered down to 98.70 % of their rate, granted about a tenth
       below the token rate while most of their flows waited. The severity
       is moderate.
     - Two causes. The egress fetch read one page a cycle, so a 64-byte
       packet that starts in a page its port does not hold and runs into a
       second page took two reads and the pick lost the cycle; fetch now
       reads two pages a cycle in different banks. The credit scheduler's
       flow record RAM stalled a read that met the bank of a write, the
       status intake read its count RAM twice for one status, and a grant
       waited behind statuses for the one pick slot; a write that meets a
       read now waits in a one-record buffer, a status of a flow not held
       goes straight to the output slots, and a grant goes ahead of a
       status.
     - fl_egq seeds 11 and 12; fl_credit seeds 25 and 26
       (``busy_pipeline``); fl_credit_spec seeds 65 and 70, which failed
       before; ``make targets`` (``uniform/2`` and ``uniform/13``)
     - Passed, one case left in the known issues
   * - V35
     - The transmit place stage waited for full links whose heads had to be
       taken back, while the two-entry skid of taken-back heads waited
       behind the place stage. With link 1 falling in the cycle after its
       head was taken back, no data cell left on any link until a map or a
       link changed. The severity is serious.
     - Taken-back cells wait in a queue of 17 cells, every cell the links
       and the place stage can hold, and a new cell enters the place stage
       only while that queue is empty, so a take-back never waits for room.
     - fl_spray seeds 40 and 41 (``place_stall``); top-level
       ``place_stall`` seeds 62 to 64, 66 and 67, of which 63, 64, 66 and
       67 failed before
     - Passed, one case left in the known issues
   * - V36
     - At or above its backlog target a port's bucket still gained
       ``PORT_RATE x (1 - CREDIT_MARGIN / 64)`` record bytes a cycle, and a
       cell of 64-byte packets carries 280 line bytes in 240 record bytes,
       so a 64-byte incast was granted 1.09 times the line's rate above the
       target and its backlog grew to the port gate. The severity is
       moderate.
     - At or above the target the gain is 27/32 of that, below the 6/7 of
       the densest framing, so such a port is granted below its line's rate
       at every packet size.
     - fl_credit seeds 21 to 24 (``above_target``); top-level ``incast``
       seed 15 (``+sizes=64``), which failed before; ``make targets``
       (``incast/17``)
     - Passed, one case left in the known issues
   * - V37
     - The 256 memory reads that the dequeue keeps in flight can all hold
       cells for one card that a single link reaches, so other cards get a
       cell only as a read leaves, and the memory releases the next read of
       the same VOQ ahead of the finished reads of other VOQs. Cells then
       waited up to 2.9 cell lifetimes at their source after their status
       left, against the one lifetime that expiry assumes (protocol
       section 8.3). Found by probes of the ``place_stall`` runs. The
       severity is serious.
     - None in this revision (known issue). A cap per destination card on
       the cells decided and not yet taken by the transmit, in proportion
       to its usable links, and a release order that cannot starve finished
       reads would bound the wait.
     - Top-level ``place_stall`` seeds 61 and 65 (listed)
     - Open, in the known issues

6 Review of exact removal
=========================

The removal rules of the reassembly section and the header's second
reference were reviewed before their RTL, by working the cases through the
rewritten sections alone at the reset values. On this revision reassembly
does not take the expiry raise, and a hole that no reference names removes
the open packets of its source (reassembly section), so the findings on
the raise path have no case here. The following table lists the findings.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 26 18 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - X1
     - Seq 500 of flow F ends packet P1 and is lost, seq 501 is F's next
       cell and starts P2. If 501 is entered before the name of 500 is
       applied, the stale name removes P2, which no loss touched, and the
       counter reads 2.
     - Serious
     - Every released number is one step, and the steps of a source take
       effect in sequence order. A hole takes its name from the next two
       numbers of its source and runs before any later cell. A ``prev_*``
       name not 0 to 127 ahead of the count is stale and changes nothing.
     - fl_reseq stale name case (seeds 1 to 3); fl_reseq_spec stale_name
       (seed 6) and double_loss (seed 5)
     - Passed
   * - X2
     - A raise queued across a card clear is applied to the new session and
       moves ``received`` ahead of ``sent``.
     - Serious
     - No case here, since no raise is handed to reassembly. A raise path
       must drop every raise made before the clear ended.
     - A restart test with a raise in flight is still to be written with
       the raise path
     - Not built
   * - X3
     - After a plane failure the release backlog of all sources can outlast
       the third lifetime of ``E``, so a raise could remove a packet that a
       counted cell still reaches.
     - Serious
     - No case here: a cell released after the raise only reports a count
       that fl_credit ignores as not newer. A raise path needs the bound on
       the backlog and an assertion that no cell arrives behind its flow's
       count.
     - Still to be written with the raise path
     - Not built
   * - X4
     - The raise wait of 64 cycles has no arbitration behind it, and the
       raise queue has no depth or full rule, while one sweep can raise
       8,192 flows.
     - Moderate
     - No case here. A raise path needs a reserved reassembly slot, a
       stated queue depth and backpressure on the sweep.
     - Still to be written with the raise path
     - Not built
   * - X5
     - After a name or a raise the flow's next cell shows no gap, so a
       packet that continues from a lost cell is parsed from word 0.
     - Moderate
     - After every removal the flow's next cell is entered at its first
       record. Every loss step sets this state.
     - fl_reseq named pair and orphan cases; fl_reseq_spec seeds 1 to 5
     - Passed
   * - X6
     - Which holes of a run a control cell names depended on when later
       control cells arrived, the precedence against data names was not
       given, and a stored control cell could name a hole a wrap later.
     - Moderate
     - A control cell names a hole only at the hole's release, only while
       its number lay in the window on arrival, and it is dropped a window
       past its number. Data and control cells carry the same fields for a
       hole. A model accepts either outcome for the holes of a run of three
       or more before its last two.
     - fl_reseq trailing loss case; a test in which a control cell names the
       first holes of a run of three is still to be written
     - Partly covered
   * - X7
     - With two references, runs of three or more losses cannot be removed
       exactly and within ``HOLE_TIMEOUT`` + 32 cycles.
     - Moderate
     - Stated as a deviation with its reason and bound in the reassembly
       section: such a hole removes the open packets of its source within
       ``HOLE_TIMEOUT`` + 32 + ``n`` cycles plus one a flow.
     - fl_reseq stale name case (a run of over 128); fl_reseq_spec five
       losses case; top-level hole_run (seed 22), which drops three
       consecutive cells of one source beside flows with open packets and
       checks their removal and the discard count against the bound. The
       top-level link_down run checks the removed packets and the count
       after its drain, not against these bounds
     - Partly covered
   * - X8
     - What a restart removes and counts, what happens to held cells, and
       where a flow's first cell after the clear is entered were not given.
     - Moderate
     - Held cells are freed unentered, holes are neither declared nor
       counted, open packets are removed and counted, and each flow's first
       cell is entered at its first record.
     - fl_reseq restart case; fl_reseq_spec clear case (seeds 1 to 4)
     - Passed
   * - X9
     - When the destination's link out of a plane fails, sources send into
       the plane until their map ages, so a flow can lose more than 256
       cells and its gap aliases.
     - Moderate
     - The limit is stated with ``REACH_AGING`` included. The design is not
       changed, and a flow that loses 256 or more in a row is outside the
       specification.
     - A top-level test of a destination link failure under one flow is
       still to be written
     - Not covered
   * - X10
     - The counter's definition read as counting errored records too, with
       no statement either way.
     - Minor
     - Errored records and the packets removed by a clear count in
       ``RESEQ_DISCARD_PACKETS``.
     - fl_reseq inner case; fl_reseq_spec counter check
     - Passed
   * - X11
     - A ``prev2_*`` name leaves the packet removed and the loss uncounted,
       a state that the protocol model's rule of naming at any time or never
       does not produce.
     - Minor
     - Argued in the model section: it is a loss named late whose packet
       freed its pages early, and earlier freeing only relaxes the gates.
     - Argument only, no model run
     - Specified
   * - X12
     - Wording: a source makes a hole visible by a data or control cell,
       the gap bound counted holes released before the cell arrived, and the
       control cell's fields were not said to be taken together.
     - Minor
     - Reworded in the header, control cell and reassembly sections.
     - None needed
     - Specified
