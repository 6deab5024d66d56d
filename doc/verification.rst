===========================
Baringo-CP Verification
===========================

1 Protocol Models
=================

1.1 Models
----------

The ordering rules of the singles link are checked in two Murphi models in
``model/``. ``make model`` runs ``model/run.sh``, which translates each model
with rumur, compiles it with ``cc -O2 -mcx16``, runs it with a limit of five
minutes and fails on any error, on a run past the limit, or when rumur is
missing. The models are listed below.

==================  ================================================================
Model               Content
==================  ================================================================
link_messages.m     Messages from the local sorter and two remote sectors through
                    the local merge FIFO (with its pending watermark), two import
                    FIFOs, the leaf checks and an atomic merge step to the
                    comparator input. A beat that a receiver does not expect (a
                    local beat out of order, an output beat going back in time, a
                    repeated watermark) is an error.
merge_pipeline.m    The merge clock by clock: two-entry leaves with head checks, the
                    frontier, last-beat, stale and output tables, the select and
                    emit clocks with the values registered between them, stale
                    marking, rejoin and order-error drops.
==================  ================================================================

Both models check the same properties:

* the merge output never goes back in time and never repeats a watermark,
* every member's frontier is at or above the merge output time,
* no single is delivered twice, and at the end every single is delivered or
  counted as a drop,
* from every reachable state the traffic can complete (a liveness property),
  including an import that never sends a beat.

Remote senders are normal, silent from reset, or faulty (one out-of-order
single or one invalid beat). The pipeline model also starts from a restart,
in which the local input alone has already moved the merge output.

1.2 Sizes and run time
----------------------

The sizes and the measured run times (8 threads) are listed below.

==================  ======  =====  ======  =======  =========  ===========  =========
Model               Inputs  FIFO   Times   Singles  Stale lim  States       Run time
==================  ======  =====  ======  =======  =========  ===========  =========
link_messages.m     3       2      0 to 2  1 each   1          3,025,835    117 s
merge_pipeline.m    3       2      0 to 2  1 each   1          875,121      159 s
==================  ======  =====  ======  =======  =========  ===========  =========

Singles carry times 0 and 1. Time 2 is used only by the closing watermark of
each sender, which stands for the stream moving on.

1.3 What the models leave out
-----------------------------

The models do not cover the points below, which are left to simulation:

* the export FIFO, whose full rule is the one checked for the local merge FIFO,
* time wrap, since all model times are small and absolute,
* more than one single per sender and more than two time values for singles,
  because a second single per sender ran past five minutes,
* the window comparators beyond the order of their input,
* a time load or an EN change in mid-run, apart from the restart start state,
* in the pipeline model, a full local merge FIFO (the FIFO is folded into the
  leaf) and beats arriving on two inputs in the same clock,
* more than three inputs, so the tournament tree has one level.

1.4 Findings
------------

The first message model ran into a liveness failure when the local input's
watermark and an import single had equal times and the local input sent
nothing more. The tie rule was kept (lower input first), and the
specification now states that the single waits for the lower input's next
beat. Variants of the models with one rule weakened each failed, which shows
that the rule is needed:

==========================================  ==============================================
Rule weakened                               Failure
==========================================  ==============================================
rejoin against the output time before emit  member below the merge output
emit acts on the live head                   selected single left its leaf
only stale imports checked against M         member below the merge output (restart)
frontier falls back to the last watermark    member below the merge output
no stale mark for a never-seen import        liveness (traffic never completes)
==========================================  ==============================================

The cases C1 to C6 of the interface specification, section 15.2, are the
directed tests that these findings call for.

2 Test Plan
===========

2.1 Features and risks
----------------------

The top-level tests run in ``dv/top`` and are listed in ``dv/top/tests.list``.
Each feature or risk in the following table is exercised by the tests named,
and the cover points show that the case took place. A cover point named
``c_*`` is a cover property in ``brg_top_port_checker``, and one named
``group.coverpoint.bin`` is a covergroup bin of the top-level environment,
sampled from the model's prediction at the end of a run.

=================================  ============================  ==========================================
Feature or risk                    Tests                         Cover points
=================================  ============================  ==========================================
energy on the window edges         top_window_edges              cg_energy_edge.cp_edge.low, .high
pile-up under each policy          top_pileup_store_wrap,        cg_pileup.cp_policy.keep_first,
                                   top_pileup_first              .reject_both
every kernel type                  top_kernel_types, every run   cg_kernel.cp_kernel.general, .symmetric,
                                                                 .antisymmetric
hit coarse wrap in an open window  top_tdc_coarse_wrap           cg_window_wrap.cp_wrap.hit_coarse
time base wrap in an open window   top_time_wrap_44              cg_window_wrap.cp_wrap.time_base
import stale and rejoin            top_import_silent,            c_import_stale, c_import_rejoin
                                   top_import_errors,
                                   top_import_never,
                                   top_import_rejoin
list-mode drops and drop tags      top_lm_drops,                 c_lm_drop_tag, cg_lm_drop.cp_drop.prompt,
                                   top_lm_drop_delayed           .delayed, .tag, .snapshot
every list-mode word kind          top_main_one_import,          c_lm_prompt, c_lm_delayed, c_lm_time_tag,
                                   top_time_tags,                c_lm_gate_tag, c_lm_snapshot
                                   top_gate_tags, top_snapshots
output backpressure                top_backpressure              c_lm_stall, c_export_stall
export of local singles            every run with traffic        c_export_single
table access while running         top_smoke                     c_table_refused_running
time load ignored                  top_time_sync_run             c_time_load_ignored
tail trigger after a steep ramp    top_tail_ramp                 none
pedestal step above re-arm         top_pedestal_step             none
distant triggers over index wrap   top_pileup_index_wrap         none
CD_BUILD past the last bin         top_cd_build_clamp            none
=================================  ============================  ==========================================

A covergroup bin is sampled once per run in which its case occurred, so its
count is a number of runs and not of events. The stale and rejoin points are
seen through STATUS reads, so they count only what a test has read back. A row
without a cover point is a directed test that fails when the model does not
predict the case it was written for (the trigger counts, the trigger indices
or the code-density total).

2.2 Closure
-----------

The cover points are listed in ``dv/coverage/cover_points.txt``. The coverage
run reports the hit count of each from the merged data of the passing tests,
and fails when a point is never hit or has no record in the data.

2.3 Unit testbenches
--------------------

The pulse engine, the exchange (with the sorter), the coincidence and list-mode
units, and the register block have testbenches of their own in ``dv/pulse``,
``dv/xchg``, ``dv/coinc`` and ``dv/csr``. Each checks its unit against a
reference model written from the specification. These models were written by
the units' designers, so they are not independent of the RTL in the way the
top-level model is, and the top-level tests are the independent check.

The pulse engine testbench follows the test method of the filter accelerator
reference (section 3.6): generated corner cases (every kernel type at lengths
1, 2, 3, 31 and 32 with N of 1, 2 and 4, offsets 0 and 63, stalls in every
phase, the store and index wraps) and long random streams, checked against
integer arithmetic on the host.

The testbench in ``dv/anger`` covers the position map of the Anger unit, whose
entries are packed four to a memory word. In anger_table, entries that share
words are written in shuffled order and some are rewritten, and every entry is
read back both before and after a reset. In anger_lookup, the maps of two
blocks are filled and events are sent at full rate, with a table write and read
between bursts. Every crystal is compared with the map entry at the record's
block, ``iy`` and ``ix``. The ratio arithmetic of the unit is checked only by
the top-level tests and the accuracy check.

3 Formal Proofs
===============

SymbiYosys proves the properties that simulation reaches least easily, on
harnesses in ``formal/``: occupancy and data order of brg_fifo, output order
and the single outcome of brg_sort, order, exactly-once emission and progress
of the brg_xchg merge, and group size, pair make-up and pair-before-watermark
order of brg_coinc_window. ``formal/run.sh`` runs them all and fails on any
proof that fails, times out or ends undecided. Every harness has a cover task
that must reach the cases its properties are about. Every proved property is
also stated as a concurrent assertion in the bound checker of its unit, which
runs in each simulation test, and the property table names that twin.

The FIFO proof is unbounded. The other units are proved at full width and
bounded in depth, so a full sorter and a stale import are left to simulation.
The property table, the constraints, the depths and the measured run times
are in ``formal/README.rst``.
