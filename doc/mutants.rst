.. ============================================================================
.. mutants.rst : mutant table, runs and outcomes
.. ============================================================================

=====================
Mutant Table
=====================

1 Mutants
=========

The mutant table ``dv/mutants/mutants.tsv`` holds 30 one-line faults in the
RTL of the ten units. They are deliberate test bugs. ``dv/mutants/run.sh``
plants each row in its own copy of the tree under ``build/mutants/<id>``,
builds the copy and runs the row's catching test there. The tree itself is
never changed, and no mutant can be selected in the product.

A row is killed when its catching test fails, whether by a check of the
testbench, an assertion of the design or the testbench's cycle watchdog. A
build error, a wall-clock time-out or a line that is gone is reported but is
not a kill. A line moved by edits above it is found again by its text
when that text occurs exactly once in the file. A row leaves the table only
when it does not build or its line is gone, and later draws only add rows.

2 Drawing
=========

``dv/mutants/draw.sh`` draws the lines of one unit from its file list with a
seeded ``shuf`` and gives each line one fault from a fixed list of operators.
Candidates are the lines of ``always_ff`` and ``always_comb`` blocks,
continuous assignments and port connections that at least one operator
changes. Assertions and all other code under ```ifndef SYNTHESIS``,
functions, declarations, loop headers and generate branches are left out.

Each candidate is placed in one of two classes, as the following table shows.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Class
     - Lines
   * - control
     - Branch conditions of ``if`` and ``case``, the reset branch, writes and
       port connections of handshake, enable, state, grant and select signals,
       flags set to a constant, and one-bit decisions built from logical
       operators and compares, continuation lines included.
   * - data
     - Every other value the logic computes or moves, for example counts,
       sums, fields of a record and bitwise masks.

Each draw takes as many control lines as bring the control rows of the table
to half of all rows, rounded up, so the table is half control whatever the
shares of the units. The operators are listed in the following table. The
first match on the line (before any trailing comment) is changed, and the
operator is drawn among those that change the line. Compares, sums and the
bitwise operators match only with a space on each side.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - No.
     - Text
     - Becomes
   * - 1, 2
     - ``==``, ``!=``
     - ``!=``, ``==``
   * - 3, 4
     - ``&&``, ``||``
     - ``||``, ``&&``
   * - 5, 6, 7
     - ``<``, ``>=``, ``>``
     - ``<=``, ``>``, ``>=``
   * - 8, 9
     - ``+``, ``-``
     - ``-``, ``+``
   * - 10
     - ``1'b0``, ``1'b1``
     - ``1'b1``, ``1'b0``
   * - 11, 12
     - ``~x``, ``!x``
     - ``x``
   * - 13
     - ``if (c) begin``
     - ``if (!(c)) begin``
   * - 14, 15
     - ``&``, ``|``
     - ``|``, ``&``

The 30 rows were drawn once, with seed 1 for every unit, from the committed
RTL, in the order and with the shares below. The catching test of a unit is
one line of ``dv/tests.list`` for its own testbench, the fastest where the
lines differ by more than a few seconds. The fastest lines of ``fl_adm``
(``+voqs=1``) and ``fl_credit`` (``+test=removed``) exercise one corner
only, so the plain seed 2 and the random test were taken, because the build
of a copy and not the run dominates the time of a row.

.. code-block:: text

    dv/mutants/draw.sh fl_rx     2 1 "unit fl_rx 3"
    dv/mutants/draw.sh fl_adm    4 1 "unit fl_adm 2"
    dv/mutants/draw.sh fl_mem    3 1 "unit fl_mem 2"
    dv/mutants/draw.sh fl_deq    4 1 "unit fl_deq 1"
    dv/mutants/draw.sh fl_spray  3 1 "unit fl_spray 3"
    dv/mutants/draw.sh fl_frx    3 1 "unit fl_frx 2"
    dv/mutants/draw.sh fl_reseq  4 1 "unit fl_reseq 3"
    dv/mutants/draw.sh fl_egq    3 1 "unit fl_egq 3"
    dv/mutants/draw.sh fl_credit 3 1 "unit fl_credit 7 +test=random"
    dv/mutants/draw.sh fl_csr    1 1 "unit fl_csr 3"

3 Outcomes
==========

Every row was run once, four copies at a time, and m012 and m029 again after
their new checks. The outcome of each run and the first failure seen are kept
in ``dv/mutants/results.tsv``. The following table gives every row with its
final outcome. Line numbers are those of the draw.

.. list-table::
   :header-rows: 1
   :widths: 6 20 8 26 26 14 10

   * - ID
     - File and line
     - Class
     - Old text
     - New text
     - Catching test
     - Outcome
   * - m001
     - ``fl_rx/fl_rx.sv:150``
     - control
     - ``if (beat.seg[i].eop) begin``
     - ``if (!(beat.seg[i].eop)) begin``
     - ``fl_rx 3``
     - killed
   * - m002
     - ``fl_rx/fl_rx.sv:135``
     - data
     - ``seg_count_d = seg_count_d + SegCountW'(1);``
     - ``seg_count_d = seg_count_d - SegCountW'(1);``
     - ``fl_rx 3``
     - killed
   * - m003
     - ``fl_adm/fl_adm_pages.sv:303``
     - control
     - ``if (event_occupied[i] && event_entries[i].has_tag) begin``
     - ``if (event_occupied[i] || event_entries[i].has_tag) begin``
     - ``fl_adm 2``
     - killed
   * - m004
     - ``fl_adm/fl_adm_lanes.sv:551``
     - control
     - ``forward_we = 1'b1;``
     - ``forward_we = 1'b0;``
     - ``fl_adm 2``
     - left the table
   * - m005
     - ``fl_adm/fl_adm_lane.sv:321``
     - data
     - ``lane_event.close = 1'b1;``
     - ``lane_event.close = 1'b0;``
     - ``fl_adm 2``
     - killed
   * - m006
     - ``fl_adm/fl_adm_lane.sv:258``
     - data
     - ``w_tag = commit_tag_t'(int'(tag_next) + tags_used);``
     - ``w_tag = commit_tag_t'(int'(tag_next) - tags_used);``
     - ``fl_adm 2``
     - killed
   * - m007
     - ``fl_mem/fl_mem_rel.sv:121``
     - control
     - ``assign slow_succ = rel_valid_q && !rel_took_q && has_succ_q[rel_id_q];``
     - ``assign slow_succ = rel_valid_q && rel_took_q && has_succ_q[rel_id_q];``
     - ``fl_mem 2``
     - killed
   * - m008
     - ``fl_mem/fl_mem_rd.sv:466``
     - control
     - ``is_tail_q[i] <= 1'b0;``
     - ``is_tail_q[i] <= 1'b1;``
     - ``fl_mem 2``
     - killed
   * - m009
     - ``fl_mem/fl_mem.sv:156``
     - data
     - ``stat.wr_err <= 1'b0;``
     - ``stat.wr_err <= 1'b1;``
     - ``fl_mem 2``
     - killed
   * - m010
     - ``fl_deq/fl_deq_slot.sv:550``
     - control
     - ``if (cmatch) begin``
     - ``if (!(cmatch)) begin``
     - ``fl_deq 1``
     - killed
   * - m011
     - ``fl_deq/fl_deq_flags.sv:232``
     - control
     - ``if (wb_valid && wb_set_owed) begin``
     - ``if (wb_valid || wb_set_owed) begin``
     - ``fl_deq_spec 36 +test=owed``
     - killed
   * - m012
     - ``fl_deq/fl_deq_flags.sv:218``
     - data
     - ``owed_q <= owed_q | data_q;``
     - ``owed_q <= owed_q & data_q;``
     - ``fl_deq 1``
     - survived, then killed
   * - m013
     - ``fl_deq/fl_deq_scan.sv:39``
     - data
     - ``assign owed_free = owed & ~busy;``
     - ``assign owed_free = owed & busy;``
     - ``fl_deq 1``
     - killed
   * - m015
     - ``fl_spray/fl_spray.sv:438``
     - data
     - ``update_next.next_seq = update_q.next_seq + seq_t'(1);``
     - ``update_next.next_seq = update_q.next_seq - seq_t'(1);``
     - ``fl_spray 3``
     - killed
   * - m016
     - ``fl_spray/fl_spray_link.sv:138``
     - data
     - ``body = {((s == 1) ? head_cell.payload : '0), hdr};``
     - ``body = {((s != 1) ? head_cell.payload : '0), hdr};``
     - ``fl_spray 3``
     - killed
   * - m017
     - ``fl_frx/fl_frx_ctrl.sv:160``
     - control
     - ``.in_valid (in_valid && (incoming_entries != '0) && cell_queue_ready),``
     - ``.in_valid (in_valid && (incoming_entries == '0) && cell_queue_ready),``
     - ``fl_frx 2``
     - killed
   * - m018
     - ``fl_frx/fl_frx_parse.sv:63``
     - control
     - ``if (!rst_n) begin``
     - ``if (!(!rst_n)) begin``
     - ``fl_frx 2``
     - killed
   * - m019
     - ``fl_frx/fl_frx_ctrl.sv:285``
     - data
     - ``drop_sum = {1'b0, drop_owed_q} + {1'b0, dropped_q} - (DropBits + 1)'(drop_owed_q != '0);``
     - ``drop_sum = {1'b0, drop_owed_q} + {1'b0, dropped_q} - (DropBits + 1)'(drop_owed_q == '0);``
     - ``fl_frx 2``
     - killed
   * - m020
     - ``fl_reseq/fl_reseq_arrive.sv:177``
     - control
     - ``if (last_valid_q && last_src_q == a1_src && last_word_q == MapWordW'(a1_seq >> MapBitW)) begin``
     - ``if (!(last_valid_q && last_src_q == a1_src && last_word_q == MapWordW'(a1_seq >> MapBitW))) begin``
     - ``fl_reseq 3``
     - killed
   * - m021
     - ``fl_reseq/fl_reseq_flow.sv:243``
     - control
     - ``op_pop = clear_index_q == 6'(FlowsPerSource - 1);``
     - ``op_pop = clear_index_q == 6'(FlowsPerSource + 1);``
     - ``fl_reseq 3``
     - killed
   * - m022
     - ``fl_reseq/fl_reseq_win.sv:530``
     - data
     - ``target_q[src_t'(peer.clear_card)] <= head_q[src_t'(peer.clear_card)] + seq_t'(Window);``
     - ``target_q[src_t'(peer.clear_card)] <= head_q[src_t'(peer.clear_card)] - seq_t'(Window);``
     - ``fl_reseq 3``
     - survived, then waived
   * - m023
     - ``fl_reseq/fl_reseq_flow.sv:470``
     - data
     - ``new_state.rem = old_state.rem - 11'(f1_q.meta.fill);``
     - ``new_state.rem = old_state.rem + 11'(f1_q.meta.fill);``
     - ``fl_reseq 3``
     - killed
   * - m024
     - ``fl_egq/fl_egq_free.sv:369``
     - control
     - ``stage_valid_q <= 1'b0;``
     - ``stage_valid_q <= 1'b1;``
     - ``fl_egq 3``
     - killed
   * - m025
     - ``fl_egq/fl_egq_tx.sv:430``
     - data
     - ``words_left_q <= run_words - 11'(take);``
     - ``words_left_q <= run_words + 11'(take);``
     - ``fl_egq 3``
     - killed
   * - m027
     - ``fl_credit/fl_credit_flow.sv:608``
     - control
     - ``if (d2_op_q == OP_CLEAR || d2_op_q == OP_INIT) begin``
     - ``if (d2_op_q != OP_CLEAR || d2_op_q == OP_INIT) begin``
     - ``fl_credit 7 +test=random``
     - left the table
   * - m028
     - ``fl_credit/fl_credit_pick.sv:673``
     - control
     - ``if (k_sum >= 4'(DrrClasses)) begin``
     - ``if (!(k_sum >= 4'(DrrClasses))) begin``
     - ``fl_credit 7 +test=random``
     - killed
   * - m029
     - ``fl_credit/fl_credit_peer.sv:127``
     - data
     - ``assign sweep_elapsed = tick_now - stamp_q[sweep_q];``
     - ``assign sweep_elapsed = tick_now + stamp_q[sweep_q];``
     - ``fl_credit 7 +test=random``
     - left the table
   * - m030
     - ``fl_csr/fl_csr_count.sv:105``
     - data
     - ``increment[CntRxPackets] = IncW'(rx_stat.packet[0]) + IncW'(rx_stat.packet[1]);``
     - ``increment[CntRxPackets] = IncW'(rx_stat.packet[0]) - IncW'(rx_stat.packet[1]);``
     - ``fl_csr 3``
     - killed

   * - m031
     - ``fl_adm/fl_adm_lane.sv:210``
     - control
     - ``tail_exists = 1'b1;``
     - ``tail_exists = 1'b0;``
     - ``fl_adm 2``
     - killed
   * - m032
     - ``fl_credit/fl_credit_sweep.sv:146``
     - control
     - ``if (sweep_pending_q) begin``
     - ``if (!(sweep_pending_q)) begin``
     - ``fl_credit 7 +test=random``
     - killed
   * - m033
     - ``fl_credit/fl_credit_pick.sv:785``
     - data
     - ``+ DeficitW'(regs.class_quantum[k]) - DeficitW'(commit_cells);``
     - ``+ DeficitW'(regs.class_quantum[k]) + DeficitW'(commit_cells);``
     - ``fl_credit 2 +test=priority``
     - killed
   * - m034
     - ``fl_spray/fl_spray.sv:534``
     - control
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - ``fl_spray 3``
     - killed
   * - m035
     - ``fl_egq/fl_egq_sched.sv:190``
     - data
     - ``class_pointer_q[p] <= (class_pointer_q[p] == 3'(DrrClasses - 1)) ? '0 :``
     - ``class_pointer_q[p] <= (class_pointer_q[p] != 3'(DrrClasses - 1)) ? '0 :``
     - ``fl_egq 13 +test=class_order``
     - killed

3.1 Later changes to the table
------------------------------

Splitting modules moved the lines of rows m005 to m008, m010 to m012, m019
to m023, m028 and m030 into other files or places. Each row now names the
line's new place and keeps its text, m005 and m006 with the two spaces of
indentation their lines lost in the lane module, and each was run again
there and killed. The lines of m004 (fl_adm), m027 and m029 (fl_credit)
were rewritten or removed by later changes, so these rows left the table,
and three rows were drawn in their place from the same units with the
following commands.

.. code-block:: text

    dv/mutants/draw.sh fl_adm    1 2026-12-20-adm    "unit fl_adm 2"
    dv/mutants/draw.sh fl_credit 2 2026-12-20-credit "unit fl_credit 7 +test=random"

m033 survived the random test and is caught by the priority test, which
checks the class shares that the deficit counter sets, so the row names that
test.

The fabric transmit's per-card sequence state is now written a cycle after
the place decision, which rewrote the line of m015. The same fault, the next
sequence number counted down instead of up, now sits in the value that the
delayed write takes, so m015 names that line with its new text and was run
again there and killed. m011 is no longer caught by ``fl_deq 1`` since the
dequeue write-back fields are registered, and names the specification bench
seed that kills it. Since the status cell output is registered, seed 1 of
that bench no longer kills it either, and of seeds 1 to 3 of
``fl_deq_spec`` and six runs of ``fl_deq`` only ``fl_deq_spec 2`` does, so
the row names that seed. Its kill still rests on a status entry for a stale
slot VOQ that depends on random initial values.

m011 now names the directed test ``+test=owed`` of the dequeue
specification bench, which kills it from any initial state. A backlogged VOQ
owes one status entry when its balance reaches zero and none while it then
waits for credit (section 8.2 of the protocol specification). The test
grants a few cells in each of three rounds, lets them leave far apart, and
counts the VOQ's entries through a quiet window after the spent balance is
reported. The design sends one entry a round and the mutant two, and the
mutant's three extra entries exceed the one refresh pass that the run
allows. The row was run with ``dv/mutants/run.sh m011`` and killed, and the
same row with seeds 1 and 7 of the test was killed as well.

The page after next moved the lines of m003 (fl_adm page tables) and m010
(fl_deq slots), and the split of the resequencer window moved those of m020
and m022. Each row names its line's new place with the same text. m003,
m010 and m020 were run again there and killed, and m022 stays waived.
The release subschedulers and the arrival's look-ahead of the resequencer
moved the lines of m020 and m022 again. m020 was run again there and killed,
and m022 stays waived.

The seal's commit tag check moved out of the lane module, which took one
port declaration off it and moved the lines of m005, m006 and m031 up by
one. The segment data then moved out of the lanes, and the lint waiver on
the lane's segment copy moved the same lines down by three. Each row names
its line's new place with the same text, and m005, m006 and m031 were run
again there and killed, as was m003 after a change to the page tables.
The seal slot of the tail pipeline took the seal path and its ports out of
the lane module, which moved the lines of m005 and m006 up by 44 and that
of m031 up by five. Each row names its line's new place with the same
text, and m003, m005, m006 and m031 were run again there and killed.

The single round robin of the credit scheduler's pick moved the lines of
m028 and m033 in ``fl_credit_pick.sv``, and moving the pick's port
conditions, token sums and rate terms out of its sequential blocks moved
them again. Both rows name the new lines with the same text and were run
again there and killed.

A waiting cell of the fabric transmit is now dropped when its card is down
whether or not it is new to the place stage, which rewrote the line of m014,
so that row left the table and one row was drawn in its place with the
following command.

.. code-block:: text

    dv/mutants/draw.sh fl_spray  1 2026-12-23-spray  "unit fl_spray 3"

The egress page queue now takes two pages a cycle, which rewrote the line
of m026, so that row left the table and one row was drawn in its place with
the following command. The lines of m015 to m017, m019, m021 to m023, m025,
m028, m033 and m034 moved with the same text, and each row names its new
line.

.. code-block:: text

    dv/mutants/draw.sh fl_egq    1 2026-12-24-egq    "unit fl_egq 3"

The fabric transmit now builds each new cell source apart and lets each
link check its own take-back request, which moved the lines of m015 and m034
down by 13. Both rows name the new lines with the same text.

4 Survivors
===========

Four rows survived their first run. Three were killed by a new check, and one
is waived with its reason in ``dv/mutants/waived.list``. The new checks stand
at the end of their testbench under the title *Mutant checks*, apart from the
testbench's own phases, and are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - ID
     - Fault
     - Action
   * - m012
     - The refresh sweep of ``fl_deq`` no longer marks backlogged VOQs owed.
     - New check in ``tb_fl_deq``: eight VOQs are backlogged with commits and
       grants stopped, and at least two status entries for each backlogged
       VOQ must leave over three refresh intervals. The check is skipped when
       the refresh is off (``+refresh=0``). The design sends 24 entries
       (160 with ``+refresh=100``), the mutant none. Seeds 1 to 6 pass.
   * - m029
     - The restart timers of ``fl_credit`` add the stamp to the time instead
       of subtracting it, which cuts the quarantine short.
     - New check in ``tb_fl_credit`` after the random test: source 2 asks to
       restart and must be cleared exactly once, no sooner than one cell
       lifetime after its request, and acknowledged. The design clears after
       2,141 cycles (lifetime 300), the mutant after 221. Seeds 7 and 8 pass.
   * - m035
     - The class search of ``fl_egq`` restarts at class 0 after every
       deficit round instead of at the class after the one served last.
     - New check in ``tb_fl_egq`` (``+test=class_order``): in 40 cases a
       port holds three or more classes of 0 to 5 backlogged under random
       quanta, and at every change of class the next class must be the
       first class after the last one, in cyclic order, that still has
       packets, as section 9.3 of the specification states. The design
       passes seeds 13 to 28, the mutant fails its first case.
   * - m022
     - The restart flush of ``fl_reseq`` aims its forced head walk at the head
       minus the window instead of plus the window.
     - Waived. The flush ends once the source holds no cell, and every held
       cell lies within one window of the head, so both targets free the same
       cells and leave the same state. The mutant is not cycle-equivalent,
       because the head can walk a few empty positions further while the last
       releases drain, and no equivalence proof was run.

5 Runs in CI
============

All ten units are listed in ``dv/mutants/landed.list``, so ``make
mutants-ci`` runs every row. It runs four copies at a time (``JOBS``) and
fails unless every row is killed or waived. The time of a row is set by the
simulator's C++ build of its copy, not by the test. On the shared development
machine, at a load average of 30 to 40 on 8 cores, one build took 1.5 to 11
minutes and one run 0.2 to 65 seconds. The first run of all 30 rows took 27
minutes. After the new checks, ``make mutants-ci`` passed with 30 rows killed
or waived in 18 minutes (1,093 s), at a load average that fell from about 38
to 18. That is well above the few minutes the CI budget allows for this step.
The C++ of the copies is now compiled through ccache, so a copy recompiles
only the modules its fault changes. On the same machine one rebuild of the
``fl_rx`` bench with a planted fault took 3.8 s of CPU time against 59.5 s
for the first build.
