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
task. The limits are wall time, at least three times the process time that
each task took in the loaded run below, so a task on two idle cores passes
well inside its limit. Together they bound the step at 1,400 seconds (280,
600, 240 and 280 seconds for the longer task of each proof).

The following table gives the size, engine, depth and limit of each task.

==========  ======  ====================  ================  =========  =====
Proof       Task    Engine                Size              Depth      Limit
==========  ======  ====================  ================  =========  =====
credit      bmc     abc bmc3              2 cards, 16-cell  14 cycles  280 s
                                          window
credit      cover   smtbmc (yices)        same              14 cycles  280 s
deq_credit  bmc     smtbmc (yices)        2 cards, 128      21 cycles  600 s
                                          VOQs
deq_credit  cover   btor (btormc)         same, traffic of  21 cycles  400 s
                                          VOQ 0 only
free_list   prove   abc pdr               4 pages, 2 VOQs   unbounded  240 s
free_list   cover   smtbmc (yices)        same              12 cycles  240 s
reseq       bmc     smtbmc (yices)        4 sources,        10 cycles  280 s
                                          16-cell window
reseq       cover   smtbmc (yices)        same              10 cycles  280 s
==========  ======  ====================  ================  =========  =====

A whole run of ``/usr/bin/time -v make formal`` on this revision was made on
the shared build machine, while other builds and simulations loaded it to
between 18 and 21 on 8 cores. Every task passed.
The step took 323 seconds of wall time and 318 seconds of CPU time (307 s
user, 11 s system). The table below gives the wall and process times that
the proof tool reported for each task of that run, and the step at which each
cover point was reached.

==========  ======  ======  =========  ============  ======================
Proof       Task    Result  Wall time  Process time  Cover points reached
==========  ======  ======  =========  ============  ======================
credit      bmc     passes  86 s       82 s
credit      cover   passes  28 s       22 s          step 8, step 10
deq_credit  bmc     passes  183 s      184 s
deq_credit  cover   passes  139 s      77 s          step 20
free_list   prove   passes  19 s       18 s
free_list   cover   passes  3 s        2 s           step 5, step 7
reseq       bmc     passes  31 s       29 s
reseq       cover   passes  15 s       9 s           step 6, step 8
==========  ======  ======  =========  ============  ======================

An earlier run of this revision under a load of 7 to 17, with the dequeue
cover task still on smtbmc and without ``a_grant_port`` in the credit harness,
passed in 643 seconds of wall time and 765 seconds of CPU time. Its dequeue
cover task took 527 seconds, of which 385 went to writing the trace (section
4.3).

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
sent after a grant) is reached at step 20 and at no earlier step. The bound
covers the first cells of one VOQ only.

The cover task runs on btormc. With smtbmc and bitwuzla it reached
``c_send`` after 142 seconds and then spent 385 seconds writing its trace,
because smtbmc writes the trace three times (a testbench, a constraints file
and a witness, in 64, 61 and 245 seconds), each with the values of the whole
unit read back from the solver. btormc prints its witness as it solves, and
the proof tool replays it in a simulation of the model, which confirms the
cover point. The cover task now takes 68 to 90 seconds of process time, with
every step before 20 shown unreachable, where the smtbmc task had to skip
those steps to stay within its limit. The trace is kept as a witness without
a VCD.

5 Credit scheduler
==================

5.1 Harness
-----------

The harness drives ``fl_credit_flow`` alone, because PDR did not converge
on the full unit. A flow record reads as zero until it is first written, so
the proof starts at reset and does not depend on the memories' contents.
Picks, refresh requests and the open-packet state are free inputs, except
that a port has one decision in flight from its pick until the pipeline
releases the port, as ``fl_credit_pick`` ensures. Statuses enter the flow
pipeline directly, without the status intake, so the grant hold is tied
off. They concern one tracked flow and arrive in order, and none reports
more cells sent and returned together than were granted to the flow.
Retires are tied to the grants: for each source, the cells retired plus the cells the tracked flow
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
   * - ``a_grant_port``
     - A grant keeps the pages of its port, the port's credit cover and the
       cover change still in the write stage under the egress port limit.

5.3 Result
----------

The scheduler's pipelining added two stages between a pick and its update,
so the check runs to 14 cycles. The bounded check passes to 14 cycles with
abc bmc3, and the cover task reaches its cover points at steps 8 and 10 with
smtbmc. In the run of section 1 the bounded check spent 52 of its 86
seconds building the AIG model, in which every memory is mapped to flops
(26,184 registers), and 18 seconds in bmc3, most of them on the last two
frames. btormc, tried on the same task under a load of about 18, took 201
seconds of wall time for 71 seconds of process time, so bmc3 was kept. The
timeout of an earlier run came from load alone. Under a load of 25 to 39 on
8 cores the task had been given 68 seconds of process time when its
280-second limit ran out.

An earlier harness failed at cycle 10 on ``a_grant_window``, because it let
the resequencer retire cells that the peer later reported as returned, which
no peer can do. The reservation then went below zero and the window gate
wrapped. ``a_grant_port`` had been left out of the harness after a failure
whose cause was not found. On this revision it passes to 14 cycles, and a
copy that demands 8 cells more room fails at step 8, so grants near the
limit are reached. The harness follows the ports of ``fl_credit_flow`` and
``fl_credit_totals`` after the split of the flow pipeline into issue, flow,
totals and grant decision modules, and reaches the decision through
``u_flow.u_decide``.

6 Simulation of the properties
==============================

Each checker file is listed in the build list (``files.f``) of one unit
testbench, so every run of that testbench in ``dv/tests.list`` checks the
properties on every instance of the unit at the full configuration. The
checkers track every VOQ or sequence number where a harness tracks one
symbolic value. The dequeue checker stops checking the VOQs of a card once
that card has been cleared by a peer restart, because both counts start over.

The following table gives the testbench of each checker and the result of
its runs in ``dv/tests.list`` on this revision, each made with
``make unit UNIT=<bench> SEED=<n> ARGS=...`` as listed there.

==========  ==========================  ============  ====  ======
Proof       Checker                     Testbench     Runs  Result
==========  ==========================  ============  ====  ======
free_list   ``free_list_sva.sv``        tb_fl_adm     9     pass
reseq       ``reseq_sva.sv``            tb_fl_reseq   3     pass
deq_credit  ``deq_credit_sva.sv``       tb_fl_deq     10    pass
credit      ``credit_sva.sv``           tb_fl_credit  10    pass
==========  ==========================  ============  ====  ======

Run 9 of tb_fl_adm (``+test=reset_rate``) fails its rate check, and no
property of the checker fires in it.

Every assertion of a harness has an assertion of the same name in its
checker. The free-list checker also asserts the harness's assumptions on
returns and takes (``a_return_held``, ``a_return_hold`` and
``a_take_supplied``). The cover points stay in the harnesses. A copy of the
dequeue checker that allows one cell less than the credit granted fired in
``tb_fl_deq`` with seed 1 (VOQ 37, 300 cells sent against 300 granted) and
stopped the run. On an earlier revision each checker was seen to fire on a
deliberately wrong copy of one of its properties in the second simulator.

``make formal-sim`` runs the same four testbenches in a second simulator,
described in ``tools/README.rst``, and passes ``SEED`` to the benches as
``+seed``. ``tb_fl_reseq`` failed there with seeds 1 to 3 on an earlier
revision. With seed 1 its own scoreboard reported at cycle 31,720 that flow
2/6/1 delivered its packet 2260 where 2259 was expected, and
``a_release_matches`` fired shortly before that (number 0 of source 2
released as the wrong kind).

That failure was not a difference between the simulators. The inputs of
fl_reseq were recorded in the second simulator and replayed into the unit
alone in both, and the outputs agreed in every cycle up to the same failed
assertion. The two simulators draw different traffic from one seed, and the
first simulator failed the same way with seeds 4, 7, 9 and 11. The fault was
in the arrival stage (``fl_reseq_arrive.sv``). A cell of the next map word
holds its source from release while the head is about to enter that word,
but the word numbers were compared at the width of a sequence number, so at
the wrap from 16,383 to 0 the next word was taken as 256 and never matched.
Number 0 could then commit in the cycle in which the head entered its word,
its map bit was lost, and the number was declared lost while its cell was
held. The stage now compares the eight bits of the word number, and seeds 4
and 7 of ``tb_fl_reseq``, which failed before the fix, run in the suite.
