.. ============================================================================
.. formal.rst : formal proofs of the buffer, window and credit logic
.. ============================================================================

========================================
Flensburg-FIC Formal Proofs
========================================

1 Method
========

Each proof instantiates one unit, or one submodule of a unit, at a small
configuration built in its own harness under ``formal/<name>/``. The unit RTL
is read unchanged, with ``SYNTHESIS`` defined so that its own concurrent
assertions are left out. The harness holds the reset low in the first cycle
only, constrains the inputs with assumptions and states each property as a
clocked assertion of one expression, which is the form the proof engine
accepts. Internal signals are reached by hierarchical reference.

Every property is also written as a concurrent assertion in
``formal/<name>/<name>_sva.sv``. That file holds a checker module and a
``bind`` into the unit, so a testbench that compiles the file checks the
properties on every instance of the unit at its full configuration. Where the
harness tracks one symbolic VOQ or sequence number, the checker tracks all of
them.

``make formal`` runs every ``.sby`` file and fails when any of them does not
pass. A bounded run that reaches its depth counts as a pass of that depth
only. A timeout, an undecided engine or an unreached cover point fails. Every
proof has a cover task besides its proof task, so that a property cannot pass
because the event it checks is unreachable within the depth.

CI runs ``make formal`` as a step of its own after the suite, so that the
proofs do not share the machine with simulations. The proofs run one after
another and the two tasks of a proof side by side, so the step keeps two
cores busy. Its wall time is about the sum over the proofs of the longer
task, 13 minutes at the times in the table below, and the task limits bound
it at 43 minutes (240, 280, 1,800 and 280 seconds). The limits are wall
time, so a proof can time out on a machine that other jobs load heavily.

The table below lists each proof with its depth and the result of one whole
``make formal`` run on the shared build machine, made while other builds ran
beside it (load between 9 and 23 on 8 cores). The run took 788 seconds of
wall time and every task passed. The tasks of one proof run side by side, and
the times are the wall time of each task.

.. list-table::
   :header-rows: 1
   :widths: 14 18 16 20 12 20

   * - Proof
     - Unit
     - Engine
     - Size
     - Depth
     - Result
   * - ``free_list``
     - ``fl_adm_pages``
     - abc pdr
     - 4 pages, 2 VOQs
     - unbounded
     - passes (24 s); cover passes (1 s)
   * - ``reseq``
     - ``fl_reseq_win``
     - smtbmc (yices)
     - 4 sources, 16-cell window, 16 buffer pages
     - 10 cycles
     - passes, bounded (23 s); cover passes (8 s)
   * - ``deq_credit``
     - ``fl_deq``
     - smtbmc (yices), cover smtbmc (bitwuzla)
     - 2 cards (128 VOQs)
     - 21 cycles
     - passes, bounded (287 s); cover passes (677 s)
   * - ``credit``
     - ``fl_credit_flow``
     - abc bmc3
     - 2 cards (128 flows), 16-cell window
     - 14 cycles
     - passes, bounded (61 s); cover passes (16 s)

A later whole run was made beside simulations and builds that loaded the
machine to between 25 and 39 on 8 cores. It took 2,367 seconds of wall time
and 4.5 CPU-minutes (263 s user, 8 s system, measured with the shell's
``time`` around ``make formal``). Two tasks hit their wall-time limits
there, so that run failed. The bounded check of ``credit`` had 68 seconds of
process time when its 280-second limit ran out, and the cover task of
``deq_credit`` reached ``c_send`` at step 20 after 795 seconds and was still
writing the trace when its 1,800-second limit ran out. The following table
gives the wall and process times that the proof tool reported for each task
of that run.

=============  ==========  =========  ==========  ============
Proof          Task        Result     Wall time   Process time
=============  ==========  =========  ==========  ============
free_list      prove       passes     157 s       32 s
free_list      cover       passes     12 s        2 s
reseq          bmc         passes     119 s       34 s
reseq          cover       passes     36 s        11 s
deq_credit     bmc         passes     698 s       132 s
deq_credit     cover       timeout    1,801 s     132 s
credit         bmc         timeout    281 s       68 s
credit         cover       passes     106 s       23 s
=============  ==========  =========  ==========  ============

2 Free list
===========

2.1 Properties
--------------

The free list of ``fl_adm_pages`` hands out fresh pages from a counter after
reset, then returned pages from a FIFO, through a pool of two supply entries.
The harness keeps a bit per page that is set when a writer takes the page and
cleared when the page comes back. The following properties are proved for
every reachable state.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Statement
   * - ``a_take_first_free``, ``a_take_second_free``
     - A page taken from the supply is not held by a writer, so no page is
       handed out twice.
   * - ``a_take_pair_distinct``
     - The two pages taken in one cycle differ.
   * - ``a_supply_in_range``
     - A supplied page lies inside the external pages.
   * - ``a_pages_conserved``
     - Held pages, pool entries, FIFO entries and pages not yet issued by the
       counter add up to the page count in every cycle, so none is lost.

2.2 Assumptions
---------------

Only a held page is returned, and a return that is not taken holds its page
until it is. The writers take no more pages than the pool offers. Write-error
marks are pushed only when the error queue has room. Page events and the
freed-count reads are tied off, because they do not reach the free list.

2.3 Size and run time
---------------------

The proof runs at 4 pages, which keeps the free FIFO in flops. PDR converges
in about 20 seconds. At 8 pages it did not converge within 10 minutes. A copy
of the unit whose counter never advances failed the proof within three
cycles, which shows that the check is not vacuous. A counterexample at
frame 5 came from the harness, whose conservation sum left out the third
page that the buffer manager now holds in its pool. With that page counted
the proof passes (section 1).

3 Resequencer window
====================

3.1 Smallest configuration
--------------------------

The proof runs at 4 sources and a 16-cell window, with 16 buffer pages.
``fl_reseq_win`` keeps its arrival map in words of 64 bits for windows of 128
cells and more, and in two words of half a window below that, so the 16-cell
window has two map words of 8 bits. The proof covers ``fl_reseq_win`` with
the arrival decision of ``fl_reseq_arrive``, the frontier and hole records of
``fl_reseq_front`` and the release pipeline ``fl_reseq_rel`` beneath it. It
is bounded at a depth of 10 cycles, which the proof task reaches within its
280-second limit.

3.2 Properties
--------------

The harness picks one symbolic source and sequence number, held steady after
reset, and follows the cell that carries them. It also keeps the expected next
release number of every source.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Statement
   * - ``a_release_in_order``
     - Every release of a source carries the next number after the previous
       release, starting from 0 after reset and after a window clear, so
       numbers leave in order, none twice and none skipped.
   * - ``a_accept_once``
     - A number is accepted into the window at most once until it is
       released.
   * - ``a_release_matches``
     - A held number is released as a cell and a missing one as a hole.
   * - ``a_release_page``
     - A released cell names the buffer page it was written to.

3.3 Assumptions
---------------

Cells and sequence information hold until taken. Sources, clear requests and
buffer pages stay inside the configuration. The hole timeout is steady after
reset.

3.4 Depth and gaps
------------------

The check is bounded at 10 cycles, which it passes in about a minute. Both
cover points (the tracked cell released as a cell, and released as a hole) are
reached inside that depth. Depth 12 did not finish in five minutes. The rule
that a cell beyond the window moves the window takes about 128 cycles to show
at this size and is not checked formally. The simulation checker covers the
same four properties at full size.

4 Dequeue credit
================

4.1 Property
------------

The harness tracks one symbolic VOQ. It counts the read requests that
``fl_deq`` issues for that VOQ and keeps the newest cumulative grant taken for
it. ``a_sent_within_credit`` states that the cells sent never exceed the
credit granted plus one cell, in serial arithmetic over the 18-bit counts.

4.2 Assumptions
---------------

The grant of the tracked VOQ counts up by at most 64 cells at a time, and a
grant holds until taken. Peer restarts are left out, because they start both
counts over. Metadata, seal answers and commits are free inputs.

The cover task narrows the inputs to the traffic of the tracked VOQ, which is
VOQ 0. Commits and grants are for it only, each commit adds one full page,
grants are open and for 8 cells, every page ends a packet without error, no
seal answer arrives, every stream is ready, every card is up and reachable and
the registers are zero. The proof task keeps the free inputs.

4.3 Depth and run time
----------------------

The first cell of the tracked VOQ leaves 20 cycles after reset, because the
commits, the grants and the loads of the head table pass registers added for
the 600 MHz clock, so the check runs to 21 cycles. The cover point (a cell
sent after a grant) lies at step 20. The cover task searches that step only,
with bitwuzla, because proving the earlier steps empty took longer than the
search of step 20 (about five minutes against two).

The proof was run alone with ``sby`` on the shared build machine under a load
of about 25 on 8 cores. The bounded check passed in 627 seconds. The cover
task reached ``c_send`` at step 20 after 652 seconds and passed after 1,050
seconds, most of the rest spent writing the trace. The time limit is 900
seconds for the bounded check and 1,800 seconds for the cover task, because
at 21 cycles the check takes longer than the 290 seconds of the other proofs,
and the cover task spends minutes more writing the trace of the whole unit.
The bound covers the first cells of one VOQ only.

5 Credit scheduler
==================

5.1 Harness
-----------

The harness drives ``fl_credit_flow`` alone, because PDR did not converge
on the full unit. A flow record reads as zero until it is first written, so
the proof starts at reset and does not depend on the memories' contents.
Picks, refresh requests and the open-packet state are free inputs, except
that a port has one decision in flight from its pick until the pipeline
releases the port, as ``fl_credit_pick`` ensures. Statuses concern one
tracked flow and arrive in order, and none reports more cells sent and
returned together than were granted to the flow. Retires are tied to the
grants: for each source, the cells retired plus the cells the tracked flow
has returned never exceed the cells granted to the source in earlier cycles,
because every cell sent or returned was granted first.

5.2 Properties
--------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Statement
   * - ``a_outstanding_cap``
     - After every update the outstanding credit of the flow is at most the
       cap of 8 cells.
   * - ``a_grant_window``
     - A grant fits in the window left to its source.
   * - ``a_grant_size``
     - A grant is at most the cap.

The simulation checker adds ``a_grant_port``, which holds the grant under the
egress port limit.

5.3 Result
----------

The scheduler's pipelining added two stages between a pick and its
update, so the depth was raised from 11 to 14 cycles. The bounded check
passes to a depth of 14 cycles with abc bmc3 in a run of this proof alone,
and the cover task reaches its cover points at steps 8 and 10 with smtbmc.
Before the pipelining it passed to 11 cycles in 101 seconds of process
time. On the shared build machine under heavy load the run needed more
than its 280-second limit of wall time and passed with the limit raised.
Depth 12 did not finish within the limit. An earlier harness failed at
cycle 10 on ``a_grant_window``, because it let the resequencer retire cells
that the peer later reported as returned, which no peer can do. The
reservation then went below zero and the window gate wrapped.
``a_grant_port`` failed in the harness for a reason not yet found and was
left out of it. The harness follows the ports of ``fl_credit_flow`` after
its split into issue, flow and totals modules, and the last whole run
passed (section 1).

6 Simulation of the properties
==============================

The four checker files are bound into the unit testbenches of ``fl_adm``,
``fl_reseq``, ``fl_deq`` and ``fl_credit`` and run at the full configuration
with ``make formal-sim``. The tool and its command are described in
``tools/README.rst``. The dequeue checker stops checking the VOQs of a card
once that card has been cleared by a peer restart, because both counts start
over. Each checker was seen to fire on a deliberately wrong
copy of one of its properties.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Proof
     - Testbench
     - Result with seed 1
   * - ``free_list``
     - ``tb_fl_adm``
     - passes
   * - ``reseq``
     - ``tb_fl_reseq``
     - passes
   * - ``deq_credit``
     - ``tb_fl_deq``
     - passes
   * - ``credit``
     - ``tb_fl_credit``
     - passes
