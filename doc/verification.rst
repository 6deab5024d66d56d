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
import beats next to RUN edges     top_run_edge_import           cg_run_edge.cp_beat.previous_edge,
                                                                 .write_edge, .next_edge, .drained
DELAYED_EN cleared with work held  top_delayed_clear,            cg_delayed_flush.cp_place.delay_fifo,
                                   top_delayed_clear_burst       .open_group, .ahead_of_comparator
table entries sharing a word       top_table_neighbours          none
histogram bins sharing a word      top_hist_halves               cg_hist_word.cp_saturated.low, .high
idle run of the power target       top_idle                      none
=================================  ============================  ==========================================

A covergroup bin is sampled once per run in which its case occurred, so its
count is a number of runs and not of events. The stale and rejoin points are
seen through STATUS reads, so they count only what a test has read back. A row
without a cover point is a directed test that fails when the model does not
predict the case it was written for (the trigger counts, the trigger indices
or the code-density total).

The RUN-edge and delayed-clear tests rest on the following points:

* ``top_run_edge_import`` logs the edge of every beat taken and of every
  CTRL write completed. A beat taken at the edge that completes the write is
  classified by the old RUN value (``RUN_EDGE_OFFSET`` in
  ``brg_tb_tests_pkg.sv``). The beats taken with RUN set at most 32 clocks
  before RUN clears are still on their import and are drained, so they count
  in IMPORT_DISCARD as well and never reach the merge. The test keeps other
  singles at least 1000 clocks away from a stop, so that none of them waits
  for the merge when RUN clears.
* ``top_delayed_clear`` holds the merge at a directed single on one import
  before it clears DELAYED_EN. Every single at or below that time has then
  entered the delayed path, so the model predicts DELAY_FLUSH exactly. The
  delayed import queue is empty at that point.
* ``top_delayed_clear_burst`` clears DELAYED_EN while the delayed path is
  still busy after a short merge burst, 2 x burst + 24 clocks after the
  single that ends the burst is taken. The test assumes that the merge has
  emitted the whole burst by then, at one beat per two clocks. The delayed
  counters must then match a prefix of the model's delayed stream, and the
  singles counted there plus DELAY_DROP and DELAY_FLUSH must equal the singles
  that entered the delayed path. The log reports how many clears found
  singles that the comparator had not yet taken.

2.2 Closure
-----------

The cover points are listed in ``dv/coverage/cover_points.txt``. The coverage
run reports the hit count of each from the merged data of the passing tests,
and fails when a point is never hit or has no record in the data.

2.3 Unit testbenches
--------------------

The pulse engine, the exchange (with the sorter), the coincidence and list-mode
units, and the register block have testbenches of their own in ``dv/pulse``,
``dv/xchg``, ``dv/coinc`` and ``dv/csr``. All four take every expected value
from the stages of the block model in ``dv/model/brg_model_pkg.sv``, which the
top-level tests also use and which was written from the specification without
reference to the RTL.

The checks of the exchange and coincidence testbenches are listed in the
following table. The scoreboard column holds the checks that compare observed
streams with each other or with a rule of the specification.

=========  ===================================================  ============================================
Testbench  Checked against the block model                      Checked by the scoreboard
=========  ===================================================  ============================================
dv/xchg    sorter singles in order, SORT_LATE, SORT_EARLY,      export singles as the sorter singles less
           export beats and drops behind a pending watermark    EXPORT_DROP, local merge input less
           (export_coalesce), merged singles with origin and    LOCAL_OVF, time order of export and merge
           ownership, IMPORT_SINGLES, IMPORT_DISCARD,           beats, the cases C1 to C6, local single
           IMPORT_ORDER, IMPORT_STALE, the clock of every       latency and merge rate
           stale mark and rejoin, the final stale flags
dv/coinc   prompt and delayed list-mode words, the sixteen      tags placed between prompt words by time,
           prompt and delayed counters                          time tag spacing, gating tags against the
                                                                edges, snapshot words against the latched
                                                                counters, drop tags against the drop counts
=========  ===================================================  ============================================

The merge stage of the model does not follow the merge clock by clock. Where
the fate of an import beat depends on when the merge output time passes it,
the model leaves the beat open. This is the case for a beat of a stale import
close to the merge output time and for a beat that arrives while a stale mark
is due. An open single is settled by the merge output, and an open watermark
widens the accepted range of IMPORT_ORDER. A stale mark must follow the first
clock in which its condition holds by one to six clocks, and a beat that can
rejoin a stale import must do so within 64 clocks.

The sorter stage releases every due single before the next arrival, which is
exact while local singles arrive more than the release delay ahead of their
due time, and it takes the sorter's watermarks as observed for the late rule.
The delayed path of the coincidence stage has no depth, and the coincidence
tests check that DELAY_DROP stays zero.

2.3.1 Pulse engine
~~~~~~~~~~~~~~~~~~

The testbench stands in for the ingest. It drives the store writes, the
trigger records and the decided indices, and every kernel table write is also
made in the model configuration. The model stage ``brg_pulse_unit_model``
holds the written samples, the trigger queue with the pile-up marking of both
policies, the start conditions, the stale rule and the filter arithmetic
(outputs, peak pick and baseline correction). The checks are listed below.

===============================================================  ========================
Check                                                            Expected value from
===============================================================  ========================
records leave in queue order (block and coarse time)             model queue
pile-up records carry the pile-up status and zero lanes          marking at queue entry
ok and stale records leave only after their start conditions     start conditions
a stale record is stale by the time it leaves                    stale rule
an ok record is not stale at the write that made it ready        stale rule
lane values of every ok record                                   filter arithmetic
a trigger is dropped only while 16 records are held              model queue
QUEUE_OVF, STALE, PILEUP and PE_EVENTS totals                    model counts
descriptor and coefficient read-back, also after reset           model table contents
===============================================================  ========================

The start of a record is not visible at the unit's ports, so the stale rule is
checked at both ends of the interval in which the start can fall. The directed
limits of the tests (48 clocks per reference trigger, a core gate duty under
20%, a stall seen in every state of the address generator) are stated in the
tests themselves.

The generated corner cases follow the test method of the filter accelerator
reference (section 3.6): every kernel type at lengths 1, 2, 3, 31 and 32 with N
of 1, 2 and 4, offsets 0 and 63, stalls in every phase, the store and index
wraps, and long random streams. The model configuration and ingest stage are
built without drawing from the stimulus thread's generator, so each listed seed
gives the stimulus it was chosen for.

2.3.2 Register block
~~~~~~~~~~~~~~~~~~~~

The testbench drives APB transfers, the unit idle, import stale and
code-density inputs, ``time_sync``, counter increments and snapshot latches,
and six stand-in table owners that answer after one to eight clocks. The model
stage ``brg_csr_model`` holds its own copy of the register map of the interface
specification, section 6.1 (address, access type, field mask and reset
value), and the table list of section 9.1. It is stepped in every clock with
the sampled pins, and the outputs below are compared with its prediction.

==============================  ================================================
Output                          Compared
==============================  ================================================
``pready``, ``pslverr``         every clock, low during reset
``prdata``                      in the access clock of every read
``cmd``, ``now``, ``irq``       every clock outside reset
``cg_open``                     every clock, all ones during reset
``cfg``                         every clock outside reset, every field
``snap_value``                  every clock after the first snapshot latch
table requests                  owner, direction, TBL_SEL, TBL_ADDR and data
==============================  ================================================

The directed tests take the reset values, the read-write addresses, the table
sizes and the table owners from the model. The header test compares every
symbol of ``sw/brg_regs.h`` with the RTL packages, and the register addresses,
field masks and ID with the model's map.

The model counts whatever a unit adds at every counter index. Indices 51 to 63
read as zero in the block because no unit drives them, which the unit
testbench does not show. The model takes the following timing, which the
specification leaves to the unit: a read returns the value held in the setup
clock, ``snap_value`` follows ``snap_index`` by one clock, and a ``time_sync``
load shows in ``now`` two clocks after the first high clock, as a TIME_LOAD
command does after its access phase.

2.3.3 Packed tables
~~~~~~~~~~~~~~~~~~~

The testbench in ``dv/anger`` covers the position map of the Anger unit, whose
entries are packed four to a memory word. In anger_table, entries that share
words are written in shuffled order and some are rewritten, and every entry is
read back both before and after a reset. In anger_lookup, the maps of two
blocks are filled and events are sent at full rate, with a table write and read
between bursts. Every crystal is compared with the map entry at the record's
block, ``iy`` and ``ix``. The ratio arithmetic of the unit is checked only by
the top-level tests and the accuracy check.

The packed histogram of the energy unit has a testbench in ``dv/energy`` that
drives ``brg_energy_hist`` directly. Its tests cover bursts on one bin, both
bins of one word in turn, saturation beside an unsaturated neighbour, table
writes next to counted bins, random bursts past the update FIFO, and updates
that meet a clear pass, whose length is checked at 2048 clocks, and counts
kept through a reset taken while idle. The reference
counts take every update that the unit does not flag as dropped in its own
clock, and every bin is read back through the table port. The bound checker
shadows each written word, so that an update or table write that changes the
other bin of its word fails at once.

2.4 Activity dumps
------------------

The top testbench writes a VCD file of the unit ports when it is given
``+VCD=<file>``. The dump starts at time 0, so that reset, configuration and
table loading are in it, and holds the eleven unit instances and the interface
instances between them at one level, with ``clk``, RUN and the list-mode
handshake of the testbench. It stops ``+VCD_US=<n>`` microseconds (100 unless
given) after the clock that sets CTRL.RUN, or earlier when RUN clears. The
layout flow takes idle and rated-load activity from ``top_idle`` and
``top_rated_load`` in this way (``tools/README.rst``, section 4).

The test lists do not set the plusarg, so the normal runs write no file.
Verilator writes the file only from a ``--trace`` build, which the coverage
run does not use. It then dumps the whole testbench and goes on to the end of
the run, because it ignores the arguments of ``$dumpvars`` and does not stop
at ``$dumpoff``. The activity figures are therefore taken from the simulator
that runs ``make test``.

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

4 Gate-Level Simulation
=======================

4.1 Run
-------

``make gls`` synthesizes the whole block as ``make synth`` does and runs the
top-level test top_smoke on the netlist. The netlist is simulated with the
ASAP7 cell models of the flow's platform, read where the platform keeps them,
and with the clock-gate and memory models of ``rtl/sim``. The files are listed
in ``dv/top/gls.f``, which holds the testbench files of ``dv/top/tb.f`` but no
RTL module, and the run script adds the netlist. Every register and memory
word starts unknown, and no cell delay is simulated. ``make gls
GLS_NETLIST=FILE`` runs the same test on another netlist, such as a routed
one, without synthesizing.

The run fails when synthesis fails or writes no new netlist, when a cell model
is missing, when the netlist does not compile, when the simulator reports an
error or a failed assertion, when the log holds no ``TEST PASSED`` or no
summary of the known-output checks, and when the test runs past its time limit
(``GLS_TIMEOUT``, 1,800 s by default).

4.2 Checks on the netlist
-------------------------

The testbench makes no reference into the design, so it runs on the netlist
as it does on the RTL. The checks of the RTL run, with the files of ``dv/top``
and ``rtl`` that hold them, and whether each runs on the netlist are listed
below.

========================  ============================================  ===============
Check                     Files                                         On the netlist
========================  ============================================  ===============
port protocols            ``brg_top_port_checker.sv`` and the APB,      run
                          AXI4-Stream and export order checkers in it
scoreboard and model      ``brg_tb_env_pkg.sv``, ``dv/model``           run
known control outputs     ``brg_known_outputs_checker.sv``              run, netlist
                                                                        only
unit checkers             ``rtl/*/*_checker.sv``                        not run
========================  ============================================  ===============

The unit checkers are bound to RTL modules and read their internal signals,
which the flattened netlist does not have. This drops the FIFO, sorter,
merge, window comparator, register block and clock-gate assertions, including
the twins of the formal properties. The netlist run therefore checks the block
at its ports only. Timing is left to static timing analysis, and the clock
gate is simulated by its behavioral model.

4.3 Known control outputs
-------------------------

The known-output checker is bound to the testbench top by ``dv/top/gls.f``.
It watches ``m_exp_tvalid``, ``s_imp_tready[7:0]``, ``m_lm_tvalid``,
``pready``, ``pslverr`` and ``irq``, and fails the run on the assertions in
the following table. An X or a Z counts as unknown.

=====================  ==============================================================
Assertion              Rule at each rising clock edge
=====================  ==============================================================
a_unknown_at_start     at the first edge, at least one output is unknown, which
                       shows that the registers started from X
a_known_in_reset       while ``rst_n`` is low, from the second edge of the reset on,
                       every output is known
a_known_after_reset    from the first edge at which ``rst_n`` is high to the end of
                       the run, every output is known
=====================  ==============================================================

At the end of the run the checker prints the number of clocks checked in reset
and after it, and the run fails when either is zero.

4.4 Results
-----------

The results of ``make gls`` on this revision, whose synthesis gives 252,895
cells, are listed below.

===============================  ==============================================
Figure                           Result
===============================  ==============================================
top_smoke on the netlist         pass, model comparison with no error
clocks checked in reset          8, every control output known
clocks checked after reset       239,069, every control output known
synthesis with timing            105 s
simulation                       83 s
===============================  ==============================================

An earlier revision of the exchange failed this run. Once an import's first
beat arrived, ``s_imp_tready`` went unknown, because a new deadline register
still held its power-up value and the unknown reached the unit's clock gate.
The register is now used only a clock after the frontier it follows is valid.

The checker was also tried on faults planted in copies of the netlist. The
``irq`` register made to hold its own value failed a_known_in_reset and
a_known_after_reset, and a run with every cell register started at 0 failed
a_unknown_at_start.

Synthesis turned 572 register bits into constants, and where no reset sets
such a bit it chose the power-up value that makes it constant. A register
removed in this way cannot show X on the netlist. The same checker, added by
hand to the RTL run of top_smoke, also found every control output known.

The run times were measured on eight cores shared with other runs, and they
vary with that load.

5 Layout
========

5.1 Flow
--------

``make pnr`` lays out each unit that brg_top instantiates on its own, because
the whole design (about 260,000 cells and 61,000 flops) is too large for one
run. The unit netlists come from one synthesis of brg_top at the slow corner in
which the eleven units keep their borders and the ports of their text. Each
unit is then placed, given a clock tree and routed at 360 MHz with the stock
OpenROAD-flow-scripts stages for ASAP7, with its clock gates and memory macros
inside. The routed netlist is timed again at each corner from its extracted
parasitics, compared with the unit's RTL by the equivalence checker, and priced
for power under two top-level tests. ``make pnr`` ends with ``make gls``. It is
not part of the per-landing CI. The tools of each step are listed in
``tools/README.rst``.

The settings are in ``syn/config.mk``. Every unit is laid out at full size,
brg_xchg included (70,700 cells after synthesis), because its layout took
about 25 minutes. Units with the 2048 x 39 macro, which is 167 um tall, get a
lower core utilization so that the macro fits in a square core. The glue logic
of brg_top itself (14 cells) is not laid out.

5.2 Unit constraints
--------------------

Every unit is constrained by ``syn/brg_unit.sdc``, derived from the port
budgets of ``syn/brg_top.sdc`` by the rule in the following table. Port delays
are given on a virtual copy of ``clk`` whose latency follows the unit's clock
tree, because the register on the far side of a port is clocked by a tree of
the same depth.

========================================  ==============  ==============
Port                                      Max delay       Min delay
========================================  ==============  ==============
unit port that is a port of brg_top       as brg_top      20 ps
``rst_n``                                 25% of period   20 ps
port between two units                    35% of period   20 ps
``gate_in`` (synchronizer input)          false path      false path
========================================  ==============  ==============

A unit port that is a port of brg_top carries the same name in the unit, which
``syn/unit_netlists.py`` checks. A path from a unit-to-unit input to a
unit-to-unit output is left 30% of the period. The rule gives each unit its
own budget. Paths between units are not timed as a whole, since no top-level
layout is built.

Before placement the reset net has no buffer tree, so the floorplan's repair
is run with paths from ``rst_n`` excluded (``syn/brg_unit_floorplan.sdc``).
``syn/floorplan_done.tcl`` removes that exception before the floorplan's
constraints are written, and every later step times ``rst_n``, including the
path through the combinational reset mask of the stream valids and readys.

The sign-off run (``syn/unit_signoff.tcl``) loads one corner at a time. The
written SDC holds one latency for the virtual port clock, so the sign-off run
sets it again from the clock arrivals of that corner: the early latency is the
soonest arrival at a register, and the late latency is the latest of the early
arrivals.

5.3 Pass criteria
-----------------

A unit passes when all of the following hold:

* every net with two or more pins is routed
* the router reports no DRC violation
* setup and hold slack are not negative at WC and at BC, at 360 MHz
* the equivalence checker proves the routed netlist equal to the unit's RTL
  (exit 0, and an undecided proof fails)

``syn/pnr_report.py`` prints the table and fails on a missing report, a
missing line or a line it cannot parse. Where the reference of a unit holds an
x (an index past an array, for example), the equivalence check lets the
netlist take any value there.

The idle power requirement is checked on the sum of the units. Activity comes
from top_idle and top_rated_load, which dump the design instance from the clock
that sets RUN. Each unit's input ports are cut from that dump, 16 clocks of
reset are put in front so that the replay starts from the reset state, and
the routed netlist is simulated from them to obtain its power at WC. The ratio
of idle to rated-load power must be under 25%.

5.4 Results
-----------

The units were laid out from the RTL of this revision. The following table
gives the figures of the routed units as ``syn/pnr_report.py`` printed them.
Cells are the standard cells after layout, buffers included and fill and tap
cells left out. Slack is in ps at 360 MHz, and area is that of the die. The
rows come from one run of ``make pnr`` over the eleven units, which took 16
minutes on eight cores with four layouts at once (``PNR_JOBS=4``), except the
brg_xchg row. That run found brg_xchg 65 ps short of setup at WC on its clock
gate's enable, after a change to its stale deadlines. The deadlines now open
the gate from a flop one clock later, and ``tools/pnr.sh brg_xchg`` laid the
unit out again (12 minutes), giving its row below.

===============  =======  ======  ======  ======  =======  =======  ===  ========  =========
Unit             Cells    Macros  WNS WC  WNS BC  Hold WC  Hold BC  DRC  Unrouted  Area um2
===============  =======  ======  ======  ======  =======  =======  ===  ========  =========
brg_adc_ingest    30,698       0   228.8   444.5     79.5     10.5    0         0      5,594
brg_pulse_eng     47,797      33   126.3   477.3     75.0     12.3    0         0     39,922
brg_anger         12,704       4   231.7   503.0    104.0     20.9    0         0     37,954
brg_energy        10,909       3   111.5   452.8    100.7     16.7    0         0     45,211
brg_tdc           24,187       1   143.6   398.8     93.2     16.1    0         0     38,413
brg_match         38,578       1    72.2   944.3     88.0     24.1    0         0     37,918
brg_sort          23,632       0   106.9   928.9    105.5     25.2    0         0      5,684
brg_xchg         120,596       0    50.1   422.3     84.4     14.0    0         0     22,609
brg_coinc         47,740       0   143.1   541.1     80.3     13.5    0         0      9,267
brg_lm            35,745       0   117.8   600.5     84.0     15.5    0         0      7,277
brg_csr           44,704       0   280.6   672.3     69.1     10.5    0         0      7,465
===============  =======  ======  ======  ======  =======  =======  ===  ========  =========

Every unit passes, and the equivalence checker proved every routed unit equal
to its RTL. The first full run, before the table memories were packed, missed
hold at BC by 8.6 ps in brg_pulse_eng on the output ``inc_busy[0]``, which the
core gate enable drove through gates alone. The layout's repair times the port
clock with one latency for both corners, so it could not pad that path without
breaking setup. The strobe is now taken from a flop, and PE_BUSY counts one
clock later. The packing also took brg_anger from 16 macros to 4 and brg_energy
from 5 to 3, and the coefficient memory of brg_pulse_eng from a 2048 x 39 macro
to a 256 x 32 one.

5.5 Idle power
--------------

The power of each unit at WC under the two tests is listed below, in mW, from
the same runs.

===============  ======  ===========
Unit             Idle    Rated load
===============  ======  ===========
brg_adc_ingest    2.452        2.466
brg_pulse_eng     9.945       12.131
brg_anger         0.541        0.658
brg_energy        0.414        0.471
brg_tdc           0.184        0.292
brg_match         0.199        2.414
brg_sort          0.071        1.459
brg_xchg          0.705        6.445
brg_coinc         0.177        1.922
brg_lm            0.079        0.119
brg_csr           1.148        1.151
total            15.916       29.527
===============  ======  ===========

Idle power is 53.9% of rated-load power, so the requirement of 25% is missed.
The first run gave 76.4% (44.956 mW idle, 58.839 mW rated), most of it from
the 32 sample-store macros of brg_pulse_eng, which were clocked on every edge
although each bank is written once in eight clocks, and which the macro model
charges 1.345 pJ per edge whatever ``ce_in`` holds. The RAM wrapper now clocks
each macro row only when it is accessed. What remains in the idle run is work
at the sample rate, which the specification keeps running:

* the sample-store writes of brg_pulse_eng, one 48-bit word per block on every
  strobe, and the leakage of its 33 macros from the macro models,
* brg_adc_ingest (2.5 mW), which takes every strobe for baselines and
  triggers,
* brg_csr (1.1 mW), whose time base and counters run on the free clock.

These do not change with the event rate, and they are about 13 mW of the
15.9 mW idle figure. Below 25% needs less power per store write or macro
leakage, as real memories may have, or a rated-load figure that counts more
than the block's own logic.

5.6 What was not run
--------------------

The points below were not run or not checked:

* No layout of brg_top as a whole was built, so paths between units, the
  brg_top glue logic and the clock tree across units were not timed.
* DRC is the router's own check. No sign-off DRC deck for ASAP7 beyond the
  flow's was run, and LVS was not run.
* The power figures come from a replay of each unit's ports from 10 us of each
  test after 16 clocks of reset, not from the register state that the test had
  reached. Activity inside the fake macros is not modelled.
