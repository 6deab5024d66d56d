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
blocks sharing a store macro       top_store_shared_words        none
stale record at the store wrap     top_stale_store_wrap          none
stale at the service-time limit    top_stale_service_limit,      none
and after reset                    top_stale_after_reset
slow rise under reject-both        top_slow_rise_reject_both     none
pedestal above re-arm from reset   top_pedestal_from_reset       none
strobes 4 to 16 clocks apart,      top_strobe_spacing            none
thresholds, rises and freezes
strobe errors and their interrupt  top_strobe_errors             none
RUN edges in each strobe clock     top_strobe_run_edges          none
reset in the clock of a strobe     top_reset_mid_strobe          none
COEF and FINE at every border      top_table_edges               none
CD_BUILD of the end blocks with    top_cd_build_edges            none
CD_LOG2 clamped
idle after reset and a time load   top_idle_time_load            none
one sector of four silent          top_four_silent_sector        none
every gate open, units forced      top_gating_modes              none
two-layer blocks at rated load     top_doi_rated_load            cg_layer_path.cp_path.local_prompt,
                                                                 .import_prompt, .layer_delayed
layer format from the RUN rise     top_doi_format_switch         cg_layer_path.cp_path.layer_time_tag,
                                                                 c_lm_layer_time_tag
layered tables sharing a word      top_doi_tables                none
spectra of one crystal by layer    top_doi_spectra               none
layers of import singles           top_doi_import_layer,         cg_layer_path.cp_path.import_prompt
                                   top_four_instances_doi
single-layer maps, standard words  top_doi_single_layer          none
TDC words out of time order        top_tdc_out_of_order          cg_tdc_order.cp_case.later_in_window,
                                                                 .later_outside, .older_behind,
                                                                 .old_then_reverse
stale limits written while         top_stale_limit_write         none
running
scatter pairs at every             top_ics_windows               cg_ics_join.cp_window.w1, .w2, .w3, .w4,
ICS_WINDOW, window end, equal                                    cg_ics_join.cp_place.interior,
times, both due in one clock                                     .window_end, .equal_times
each reason a partial is not       top_ics_rules                 cg_ics_reject.cp_reason.non_adjacent,
joined, three in a row, equal                                    .same_block, .sum_low, .sum_high,
energies, other layer                                            .single_next, .beyond, .no_candidate
ICS_EN cleared, partials held      top_ics_enable_clear          cg_ics_case.cp_case.enable_cleared
partial released from a full       top_ics_full_buffer           cg_ics_reject.cp_reason.early,
sorter                                                           cg_ics_case.cp_case.early_joined
recovery window across a wrap      top_ics_coarse_wrap           cg_ics_case.cp_case.across_wrap
reset with partials in the sorter  top_ics_reset                 cg_ics_case.cp_case.reset_in_sorter
train of unpaired partials         top_ics_unpaired_train        cg_ics.cp_outcome.unpaired,
                                                                 .opener_watermark
rated load, recovery on and off    top_ics_rated_load,           cg_ics.cp_outcome.recovered,
                                   top_ics_rated_off             .recovered_pair
idle gate with ICS_EN set          top_ics_idle_gate             none
four instances with recovery       top_four_instances_ics        none
live-time frames at rated load,    top_lt_rated_keep_first,      cg_lt_load.cp_case.keep_first,
both policies, rates changing      top_lt_rated_reject_both      .reject_both, .rate_change
between frames
stop and restart in a frame of     top_lt_restart_same_parity    cg_lt.cp_case.same_parity,
the same parity, time load (F1)                                  .ended_by_drain
largest SORT_LATENCY and           top_lt_latency_limits         cg_lt.cp_case.long_trail
STALE_LIMIT at the shortest frame
LT_EN and LT_LOG2 written while    top_lt_log2_write             cg_lt.cp_case.deferred_write
running
reset in a sweep, clearing pass    top_lt_reset_mid_sweep,       cg_lt.cp_case.reset_in_sweep,
(F2)                               top_lt_run_in_clearing        .run_in_clearing
slow and stalled list-mode         top_lt_slow_consumer,         cg_lt_load.cp_case.half_full, .deadline,
consumer, sweep deadline (F3)      top_lt_stalled_consumer,      .parity_clean
                                   top_lt_deadline
idle run with LT_EN set (F4)       top_lt_idle                   none
RUN edges in a frame (F5), a fall  top_lt_run_edges,             cg_lt.cp_case.opened_by_run,
after a boundary, a rise in a      top_lt_rise_in_sweep,         .fall_after_edge, .waited_for_sweep,
sweep, a fall while waiting        top_lt_fall_while_waiting,    .run_continued
                                   top_lt_stop_sweep
a block dead throughout a frame    top_lt_retrigger,             cg_lt.cp_case.dead_counted
(F6)                               top_lt_retrigger_reject_both
frame boundary on the 2^44 wrap    top_lt_coarse_wrap            cg_lt.cp_case.coarse_wrap
scatter recovery with live time    top_lt_ics                    cg_lt.cp_case.recovered_single
(F7)
four instances with live time      top_four_instances_lt         cg_lt.cp_case.ended_by_beat, .pair_words
one stimulus plain and packed,     top_pack_plain_packed         cg_pack.cp_case.format_plain,
decoded words equal                                              .format_packed
packed words per coincidence at    top_pack_rated_lossless,      cg_pack.cp_case.tof_short, .tof_long,
rated load, 435 to 650 keV (C1)    top_pack_rated_reduced,       .energy_short, .energy_long,
                                   top_pack_rated_layer          .energy_drop, .layer_record, .delayed_record
record ending at a word end,       top_pack_word_end             cg_pack.cp_case.word_end, .split,
63-bit record at the last                                        .two_words
payload bit (C1)
flush timeout at a low rate        top_pack_flush_timeout        cg_pack.cp_case.flush_timeout
records on consecutive clocks      top_pack_back_to_back         none
every field on each side of its    top_pack_field_limits         none
limits, clamped settings
RUN falling and rising before the  top_pack_restart_settings,    cg_pack.cp_case.flush_rise
drain, stalled consumer across a   top_pack_stall_rise
rise (C2)
tag due with records in the        top_pack_tag_order,           cg_pack.cp_case.flush_tag
packer, random tag order (C3),     top_pack_tag_empty_flush
tag at an empty partial word
reset in a straddling record (C4)  top_pack_reset_mid_record     none
SECTOR_ID written while running    top_pack_sector_write         none
(C5)
stalled consumer with stage drops  top_pack_stall_drops          none
flush at the drain after RUN       top_pack_drain_flush          cg_pack.cp_case.flush_drain
falls
live and snapshot words between    top_pack_live_time            none
packed words
RUN toggled 24 times against a     top_pack_rise_storm           none
stalled consumer, one format word
for the rises that waited
randoms words at rated load        top_rs_rated                  none
sum of R against the stimulus      top_rs_statistical            none
pairs, delayed ratio (N1)
RS_EN without LT_EN, imports not   top_rs_no_lt,                 none
owned or outside FAN, an import    top_rs_import_rules,
silent for a frame                 top_rs_silent_import
randoms with compression, and in   top_rs_compressed,            none
four instances                     top_four_instances_rs
frames cut by RUN at LT_LOG2 18    top_rs_cut_log18,             none
and 30 (N2)                        top_rs_cut_log30
WINDOW written between runs, 1     top_rs_window_writes,         none
and 16 (N3), RS_EN written while   top_rs_enable_write
RUN is set
rise in the last sweep, reset in   top_rs_rise_in_sweep,         none
mid-frame, random initial state    top_rs_reset_mid_frame,
(N4)                               top_rs_random_state
randoms sweep past its deadline    top_rs_deadline               none
(N5)
randoms words at the walk's        top_rsp_walk_corners,         none
corners, one-sided counts, FAN     top_rsp_one_sided,
offsets that wrap                  top_rsp_fan_sectors
RS_EN, WINDOW and LT_LOG2 written  top_rsp_enable_order,         none
at and around the RUN rise, while  top_rsp_wait_latch,
an opening waits and before a run  top_rsp_rise_writes,
continues, LT_LOG2 clamped         top_rsp_continue_latch,
                                   top_rsp_log2_clamp
a full walk of 512 estimates into  top_rsp_stall_walk,           none
a stalled consumer and past its    top_rsp_deadline_walk
deadline
output FIFO stalled for 64, 65     top_lmp_fifo_depth,           none
and 68 words, drop tag ahead of a  top_lmp_drop_tag_first
waiting packed word
six rises against a full FIFO      top_lmp_rise_formats,         none
with new settings, four runs in    top_lmp_mode_switch
every format
LM_FLUSH at 0, 1 and 65535, and    top_lmp_flush_min,            none
written while running              top_lmp_flush_max
ready high every second clock at   top_lmp_ready_toggle,         none
rated load                         top_lmp_ready_toggle_plain
reset in a stall with drops and a  top_lmp_reset_stall,          none
format word waiting, RUN falling   top_lmp_fall_straddle
with a record's tail held
SNAP_INTERVAL written to zero and  top_lmp_snap_interval         none
back at idle, with clock gating
on
walk curves fitted per block,      top_walk_accuracy             c_walk_below, c_walk_past, c_walk_f_max,
singles on both sides of segment                                 c_walk_f_zero, c_walk_negative_d,
edges, sums below the first and                                  c_walk_partial, cg_walk.cp_case.below,
past the last segment, partials,                                 .past, .f_max, .negative_d, .partial
a lowest segment rising at least
7 LSB per unit of S, exact lanes
at WALK_SHIFT 0 with D = -8,
timestamps and TOF against the
double-precision model
walk rendered on photopeak and     top_walk_residual,            c_walk_negative_d, c_walk_f_max,
partial energies, mean residual    top_walk_residual_off         c_walk_off, cg_walk.cp_case.negative_d,
per segment within the timestamp                                  .off
bound with WALK_EN set, the
uncorrected walk with it clear
walk residuals with scatter into   top_walk_residual_ics         c_walk_partial
adjacent blocks and ICS_EN set,
recovered singles against the
earlier of their two times
one block on a kernel with output  top_walk_kernel_shift         c_walk_negative_d, c_walk_f_zero,
shift 10 and its own descriptor                                  cg_walk.cp_case.kernel_shift
walk corners from loaded curves:   top_walk_corners              c_walk_below, c_walk_past, c_walk_shift0,
sums below WALK_BASE and past the                                c_walk_shift15, c_walk_f_zero,
last segment, WALK_SHIFT 0 and                                   c_walk_f_max, c_walk_negative_d,
15, f at 0 and at its largest,                                   c_walk_saturated, c_walk_off
negative D, a saturated sum
WALK_CTRL written and table 10     top_walk_registers            c_walk_ctrl_refused,
accessed while not idle, every                                   c_walk_table_refused
table word read back, TBL_ADDR
136
runs with WALK_EN set, clear and   top_walk_back_to_back         c_walk_off
set again, format word bit 54
reset in mid-run with WALK_EN      top_walk_reset,               c_walk_off
set, random initial state with     top_walk_random_state
WALK_EN clear
rated load with walk rendered      top_walk_rated_load           none
and WALK_EN set
recovery with partials on both     top_walk_ics_edges            c_walk_partial
sides of a segment edge
four instances with WALK_EN set    top_four_instances_walk       none
random initial state of            top_walk_off_random_state,    c_walk_off
brg_match_walk or brg_match, runs  top_walk_off_random_match
with WALK_EN clear, set and clear
FINE written and read back at 16   top_fine_table,               c_build_clamped, c_build_half_up
bits, CD_BUILD at CD_LOG2 12, 16   top_cd_build_clamp
and 24 with odd bins, ties and
clamps, then hits on every code
SNAPSHOT with CNT_CLEAR in one     top_snap_clear                c_lm_snapshot
CMD write and CNT_CLEAR two
clocks after SNAPSHOT, with
STROBE_ERR, TDC_DISCARD and
IMPORT_DISCARD non-zero
periodic snapshots due in the      top_snap_clock                c_lm_snapshot, c_lm_time_tag
clock of a time tag, the last
in the clock of a CNT_CLEAR,
command snapshots latched in the
clock before and at a deadline,
one with CNT_CLEAR
STATUS.IDLE after RUN falls with   top_idle_drain_merge          c_lm_time_tag
the merge held by a lagging
import and time tags held, six
random settings
STATUS.IDLE between the sorter's   top_idle_drain_sorter         none
drain watermarks, six random
WM_INTERVAL settings
one stimulus from reset with       top_cg_transparency_1,        none
test_cg_en high, CG_ENABLE clear   top_cg_transparency_2,
and CG_FORCE bits, changed in      top_cg_transparency_live_1,
mid-run, every port event and      top_cg_transparency_live_2
register read in the clock of the
reference run but PE_BUSY
rst_n low for one clock with 16    top_reset_one_clock           none
triggers queued, APB transfer in
the first clock after
rst_n low for one and two clocks   top_reset_short_random        none
at random points of traffic, then
a read of ID or STATUS or a write
in the first clock after
reset in a write to a shared word  top_reset_table_write         none
of COEF, POSMAP, GAIN, SKEW,
FLOOD and SPECTRA
one watermark on an import, then   top_cg_stale_quiet,           none
silence, under five gate           top_cg_stale_random_1,
settings, STATUS read back to      top_cg_stale_random_2
back across the stale mark, with
limits, a silent second import
and RUN edges drawn per seed
STATUS read back to back after a   top_idle_snapshot_cmd,        none
SNAPSHOT write and after every     top_idle_cmd_random_1,
command, time_sync pulse and       top_idle_cmd_random_2
table write with RUN clear
quiet stretches in which only      top_cg_quiet_1, _2, _3,       none
time acts (stale deadlines, tags,  top_cg_quiet_behind
snapshots, live time, the delayed
window, lone events), every port
event against the gates held open
one single far ahead of the merge  top_stop_held_single_1,       none
on one import, RUN cleared 4 to    top_stop_held_single_2
60 clocks later, each import in
turn with the gates active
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

The depth-of-interaction tests rest on the following points:

* The model formats every pair with the format latched at the last RUN rise
  before its run ends, not at the clock in which the word enters the output
  FIFO. ``top_doi_format_switch`` therefore waits for STATUS.IDLE before each
  restart, so that no word of one run is written after the next RUN rise, and
  formats each run's pairs with the format of that run. A word held across a
  RUN rise is not predicted by the model.
* The scanner places a photon's layer by its depth in two 7 mm LYSO layers
  (0.87 per cm at 511 keV), which puts about 65% of photons in the front
  layer. The back layer's crystals sit half a pitch off in x and y and give
  about 15% less light. The two layers have different gains and skews, so a
  layer taken wrongly shows in the energy or the timestamp as well as in the
  layer bit.
* ``top_tdc_out_of_order`` sends each block's words in a directed order, each
  word at or after its own hit time, since a coarse count ahead of ``now`` is
  taken as a hit 2^22 periods in the past (section 8.5 of the specification).

The 2 ms rated-load runs reject about 16% of their triggers as pile-up at
seed 101 (``top_rated_load_long``) and about 30% at seed 103
(``top_doi_rated_load_long``). The difference is the pile-up policy, which is
a random knob (``reject_both`` in ``brg_knobs``) drawn as keep-first at seed
101 and as reject-both at seed 103. The rated-load traffic is otherwise fixed
at 500 k/s per block with 2% extra pile-up photons, which gives about 510 k
triggers/s per block. A trigger is close within PILEUP_LEN - 1 = 31 strobes
(124 clocks) of the one before, so ``r * tau`` is about 0.18 per block, and
the Poisson loss is ``1 - e^(-r tau)``, about 16%, for keep-first and
``1 - e^(-2 r tau)``, about 30%, for reject-both. The knob is drawn before
the test is chosen, so the 200 us run at each seed draws the same one, and
these rejected 125 of 816 triggers (15.3%) at seed 101 and 257 of 857
(30.0%) at seed 103.

The live-time tests rest on the following points:

* The block model makes every live-time word of every frame, and the
  environment compares each word that leaves the block with it. Where the
  words depend on clock timing that the specification leaves free (a
  measurement that waits to open or continues across a RUN pause, words
  dropped past a sweep's deadline), the model says so and the environment
  checks the identities instead: written and lost pair words against the
  frame's pair count, each written word against the model's word of that
  index, and the identity of section 11 of the specification.
* The dead amounts come from the model's ingest, with the strobe decision in
  the fourth clock after its accept clock. The rated-load tests report the
  dead fraction of each block against the Poisson figure of its policy,
  ``1 - e^(-r tau)`` for keep-first and ``1 - e^(-2 r tau)`` for reject-both
  with ``tau`` = PILEUP_LEN - 1 strobes, within three standard deviations
  plus 10%.
* ``top_lt_slow_consumer`` and ``top_lt_stalled_consumer`` run the same
  stimulus twice in one simulation, first without and then with LT_EN, from
  one saved random state on the same clock phase, and compare the prompt and
  delayed drops of the two runs.
* ``top_lt_idle`` and ``top_lt_reset_mid_sweep`` count brg_live's gate-enable
  clocks and the count RAM's enabled clocks through probes of the testbench
  interface.

The compression tests rest on the following points:

* The model codes and packs records and decodes packed words on its own
  (``brg_pack_codec`` in ``dv/model/brg_model_pkg.sv``). The environment takes
  the settings of each format word, decodes the stream into the words that
  the plain stream would carry and runs every existing comparison on them,
  with the fields that a setting loses masked on both sides. The decoder also
  codes every decoded word again and fails on a record whose bits differ, so
  a long code where a short one fits, or the wrong local member, is found.
  ``brg_tb_pack_cases.svh`` holds a second decoder, written apart from the
  first, which the review-case tests use for their own checks.
* The rated-load compression tests raise the import rate so that the singles
  left after the 435 to 650 keV window reach the plain rated-load test's
  import rate. The local photons keep the scanner's spectrum (60% in the
  photopeak), so about 1.8 M local singles/s pass the window and the test
  forms about 2.1 M coincidences/s, half the figure that the plan assumed.
  The coincidences are randoms of independent streams, so their TOF is spread
  evenly over the window.
* ``top_pack_plain_packed`` runs the same stimulus twice in one simulation,
  plain and then packed, from one saved random state on the same clock phase.

The snapshot and drained-stream tests rest on the following points:

* Every run of ``brg_tb_top`` checks the drained stream in
  ``brg_drain_checker``, which the port checker holds. From a STATUS read that
  returns IDLE until a CTRL write sets RUN, an export beat or a list-mode word
  fails the run. A snapshot word is allowed only when a SNAPSHOT command was
  written after that read, or when a periodic snapshot began after it with
  SNAP_PERIODIC set, a non-zero SNAP_INTERVAL written and no command still
  waiting for its words (126 clocks from the access phase). Drop tags are
  allowed once a snapshot word has been written.
* ``top_idle_snapshot_cmd`` reads STATUS back to back after a SNAPSHOT write,
  0 to 4 clocks after it and with a second SNAPSHOT written during the first.
  IDLE must read clear up to the clock of the last snapshot word and set within
  512 clocks after it. ``top_idle_cmd_random`` checks only the rules of
  section 6.2 of the specification, with the pass lengths of 2048 clocks for
  FLOOD_CLEAR and SPEC_CLEAR and 128 for CD_BUILD, and checks that an
  IDLE-only action written while IDLE reads clear is ignored.
* The stale-mark gating tests compare the clock of the first STATUS read with
  the mark and of the ``irq`` rise, and every port event, between the gate
  settings. The mark must also fall one to six clocks after the clock in
  which the frontier is first behind its bound (section 8.8), as in the block
  model.
* ``top_snap_clear`` counts what it sends with RUN clear (close strobe pairs,
  TDC words and import watermarks, 2 to 9 of each) and compares each snapshot
  with the counters read just before the command. The test takes no clock for
  the count of a latch in SNAPSHOTS, so after a clear two clocks behind the
  SNAPSHOT write, SNAPSHOTS may read 0 or 1.
* ``top_snap_clock`` loads the time base first, so that the clock of every
  ``now`` value follows from the access phase of the load, and takes the
  deadlines from the time tags written. A tag is counted no earlier than the
  clock in which ``now`` equals its time, so a snapshot latched in that clock
  or the one before must not hold it. The last periodic snapshot falls due in
  the clock in which a CNT_CLEAR takes effect, so a latch one clock late would
  hold the cleared counts.
* The drain tests poll STATUS back to back from the RUN fall. IDLE must set
  within L + 1056 + 4 x WM_INTERVAL + 2000 clocks of the fall, and the test
  then watches for as long again.

2.2 Closure
-----------

The cover points are listed in ``dv/coverage/cover_points.txt``. The coverage
run reports the hit count of each from the merged data of the passing tests,
and fails when a point is never hit or has no record in the data.

2.3 Unit testbenches
--------------------

The pulse engine, the exchange (with the sorter), the coincidence and list-mode
units, and the register block have testbenches of their own in ``dv/pulse``,
``dv/xchg``, ``dv/coinc`` and ``dv/csr``. The sorter has two more. The directed
one in ``dv/sort`` checks the pair rule of scatter recovery at its edges, the
release timing of partials, a full buffer and idle through the drain after a
stop. The random one in ``dv/sort_random`` checks every beat and count against
a reference of the sorter written from the specification alone, with singles
only, with scatter pairs at every ICS_WINDOW and random adjacency, with a full
buffer, at the window edges and across the time wrap, and each of its tests
fails when it does not reach the cases it is written for. Its idle check also
fails when idle is set while RUN is clear and a drain watermark is still to
come. All four take every expected value from the stages of the block model in
``dv/model/brg_model_pkg.sv``, which the top-level tests also use and which was
written from the specification without reference to the RTL.

The ingest has a testbench of its own in ``dv/ingest``. It runs two copies of
brg_adc_ingest side by side on random lanes, strobe gaps, strobe errors, RUN
edges, table reads and resets, one with working clock gates and one with
CG_FORCE, ``test_cg_en`` or both drawn at random, and compares every output in
every clock. Each of its three tests fails unless it saw quiet strobes,
freezes, lifts, tail triggers, strobe errors and resets in mid-pipeline.

The live-time unit brg_live has two testbenches. The directed one in
``dv/live`` drives its ports with chosen frames and checks the dead-count limit
(2^28 strobes at LT_LOG2 = 30, with ``now`` stepped 255 periods per clock),
a count saturating at 2^19 - 1, forwarding bursts on one word, a sweep while
the next frame counts the same words, the clearing pass over random RAM
contents, the exact first drop at a sweep's deadline and all 1,024 pair words
of a frame. The random one in ``dv/live_random`` checks every live word,
counter strobe and the idle output against a reference written from the
specification alone, with random frames, hot crystals, RUN edges with
restarts before and after the drain, backpressure up to and past the
deadline, resets in a sweep, the time wrap and dead amounts across frame
boundaries. The coincidence testbench drives random live words into brg_lm's
live port and checks their order, the half-full admission and the drops.

Both live-time testbenches also cover the singles-rate randoms. The directed
one checks estimates over several frames with owned and unowned imports and
FAN bits set and clear, RS_EN without LT_EN, a frame cut by RUN, a stalled
consumer past the deadline with the randoms trailer's lost count, a rise
that waits for a sweep, and saturation at a count width of 4
(``RANDOMS_COUNT_W``). The random one draws RS_EN and WINDOW at every RUN
rise, rewrites them and FAN while RUN is set, sends import singles of every
origin, owned and not, and checks every estimate word and randoms trailer
bit for bit, with frames of all 512 estimate words, sparse frames, resets,
deadlines and a second top with 4-bit counts. The randoms estimator's own
checker keeps a shadow of all 144 counts and recomputes every estimate, and
checks that the walk's credits equal the estimates in its pipeline and output
FIFO. It samples the free-running clock rather than the counts' gated clock,
so an increment that comes while the gate is shut still reaches the shadow and
is found missing from the counts. It also checks that no count changes in a
clock with the gate shut, that the gate stays shut without an increment, a scan
or a forced gate, and that scan_saturated is set only in the scan_done clock of
a scan that started with a count at its limit.

Further random tests close cases that planted faults in copies of the unit
showed unreached. The drain-edge tests let RUN fall a few clocks before a
frame boundary with the drain's last beat a single just past it, an owned
import half of the time with RS_EN. The clamp tests raise RUN while the
stopped frame is swept, so that an opening with LT_LOG2 out of range waits.
The straddle test reports a dead amount for every block in the strobe clock
of a RUN rise, and a narrow-count test saturates an M_jk while every N_b
stays below the limit. Each test fails when it does not reach its case.

The list-mode unit brg_lm, with its packer, has a random testbench in
``dv/lm``, written from the specification alone. It drives prompt and delayed
pairs at up to one per clock, a moving prompt watermark that can jump by
hundreds of periods, RUN edges before and after the drain with random packing
settings (clamped values included), time tags, consumer stalls and resets. Its
own coder and decoder check every record against a pair that was sent, the
order of prompt records and tags, the drop counts, the record and packed-word
counters, one format word per RUN rise with the settings latched there, the
start flag, padding only after a flush, the timeout bound and the drain
flush. The coincidence testbench runs two compressed tests that decode the
packed words and apply its own order, drop and tag checks to them. A further
test toggles RUN 20 to 40 times against a stalled consumer with a setting
changed before each rise, and checks that one format word with the last
rise's settings serves the rises that waited together.

Four more dv/lm tests hold a time tag while the watermark stops exactly at its
time, drive live-time sweeps with expiry into the unit and check the output
FIFO fill at every live write and the drop tag's wait past a deadline, run
the unit with its clock gate closed at low rates, and drive gating edges,
whose tags must keep the prompt order and whose GATE_TAGS must equal the tags
written plus LM_DROP_TAG. Every dv/lm test fails on a word written with a
fill outside 0 to 63 and on a timeout flush earlier than LM_FLUSH + 1 clocks
after the record was counted.

Three dv/lm tests check the rules of TAG_INTERVAL writes and of grouped RUN
rises against a model of section 8.10 in the testbench. lm_random_interval
rewrites TAG_INTERVAL at random, to zero and back with a tag held and without,
clears TAG_EN with a tag held and loads the time base, and checks every time
tag's time and TIME_TAGS. lm_random_interval_gated runs the same with the
unit's clock gate closed between events. lm_random_rise_push drives a second
RUN rise one clock before, in and one clock after the clock in which the
first rise's format word enters the packer's queue, timed from that push
inside the unit, and checks the format words and the settings of every
record after them.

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

The xchg_stale_quiet tests send one watermark on import 7 in the fifth clock of
RUN and nothing else, with the gates active and held open, and check that the
mark comes exactly two clocks after the first clock in which the frontier is
behind its bound. The stale rewrite tests check the clock of every mark
exactly with the gates active as well. For a watermark that arrives already
behind its bound, the model counts the import as starved only from the fifth
clock after the beat, so xchg_stale_quiet_arrival widens the model's lower
bound for itself alone. The import checker compares the stale bound that each
import reads, and its valid flag, with a copy registered on the free clock in
every clock (a_stale_bound), checks that an active import behind that bound is
stale in the next clock (a_stale_when_behind), and checks that a disabled
import that has held nothing for three clocks is not clocked, from the first
clock after reset (a_unused_gate_shut). On the exchange RTL of release 1.8
before its repairs, a_stale_bound failed in all 20 gated dv/xchg tests and
a_stale_when_behind in 6 of them.

The random testbenches of brg_coinc, brg_live and brg_sort run a second copy
of the unit with ``test_cg_en`` high on the same inputs. In every gated test
(``dv/coinc`` without ``+CG_OPEN``, ``dv/live_random`` and ``dv/sort_random``
with ``+GATE``), every output must match that copy in every clock after reset.
Copies of these units with one wake term removed (the sorter's watermark
deadline, the sweep's start deadline, the coincidence unit's delayed-merge
wake) failed this comparison.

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
fraction sum G of every record, 0 for records that are not ok    filter arithmetic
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

pe_fraction checks the bits below each lane's floor. It runs flat kernels at
SHIFT 0, 3, 4, 9 and 15, and every record holds a lane clamped at 0 and a
saturated lane, both with nonzero bits below the floor, beside two lanes in
range. Two more rounds at each shift move the lanes in range to the edges, one
lane in (0, 1) and one at exactly 65535, both with nonzero bits below the
floor, which windows of unequal samples reach at every shift but 0. The test
fails when fewer than nine in ten records reach both clamps, or fewer than 64
lanes reach each edge.
The anger and energy testbenches (``dv/anger``, ``dv/energy``) check that G
passes brg_anger unchanged (anger_fraction) and that brg_energy forms
``S256 = 256 S + G + 2`` at the edges of G, across the carry into S and at the
largest sum (energy_sum).

2.3.2 Register block
~~~~~~~~~~~~~~~~~~~~

The testbench drives APB transfers, the unit idle, import stale and
code-density inputs, ``time_sync``, counter increments, a stand-in for the
list-mode unit that reads the snapshot shadow for a set number of clocks after
each start, and six stand-in table owners that answer after one to eight
clocks. The model stage ``brg_csr_model`` holds its own copy of the register
map of the interface specification, section 6.1 (address, access type, field
mask and reset value), and the table list of section 9.1. It is stepped in
every clock with the sampled pins, and the outputs below are compared with its
prediction.

==============================  ================================================
Output                          Compared
==============================  ================================================
``pready``, ``pslverr``         every clock, low during reset
``prdata``                      in the access clock of every read
``cmd``, ``now``, ``irq``       every clock outside reset
``snap_start``, ``snap_held``   every clock outside reset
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

csr_snapshot writes SNAPSHOT and CNT_CLEAR in one CMD write, with single
increments in the access clock and in the two clocks after it. The words must
hold the counters before the clear with only the access clock's increment.
The test then takes the clock of the first periodic latch from a counter that
counts in every clock, and checks that three requests while the shadow is read
make one held snapshot. The snapshot assertions each failed on a copy of the
tree with a planted fault. A latch one clock after the command failed
a_snapshot_command_latch, a copy without the periodic request failed
a_snapshot_due_latch, mutant M12 (the held request dropped) failed
a_snapshot_held, a shadow loaded in the start clock failed a_snapshot_values,
and brg_lm taking one more clock to its first word failed a_start_word in
coinc_snapshots. a_snapshot_held_latch, a_snapshot_latch_free, a_start_pulse,
a_start_free and a_idle_index were not shown failing.

csr_idle_snapshot reads STATUS back to back across a SNAPSHOT command, a held
request and periodic deadlines, and fails when a read returns IDLE set before
the stand-in has read the last shadow word. a_idle_snapshot asserts that IDLE
is clear in every clock with a snapshot requested, held, starting or being
read, and a_status_snapshot that a STATUS read set up in such a clock returns
IDLE clear. On the register block of release 1.8 before its repair,
csr_idle_snapshot failed and a_idle_snapshot failed in csr_snapshot.
a_status_snapshot was not shown failing.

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

2.3.4 Matcher and time-walk correction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench in ``dv/match`` drives brg_match directly with records, hits and
table accesses. Its reference computes every timestamp from the hit, its own
copy of the SKEW and WALK tables and the formula of the time-walk correction,
written from the specification without reference to the RTL. The tests are
listed below.

============================  ==========================================================
Test                          Stimulus
============================  ==========================================================
match_partials                partials and full events with and without a hit, non-ok
                              records, SKEW zero, with the ADC_ORPHAN and SINGLES counts
match_walk_random_1           six phases of random tables, continuous and discontinuous
to 3                          curves, with WALK_EN set in four and clear in two
match_walk_off                WALK_EN clear over two random tables
match_walk_table              every WALK entry written and read back, again after a
                              reset, with SKEW reads between them, then one phase with
                              WALK_EN set
match_walk_reset              a reset on a burst in flight with WALK_EN set, which
                              clears WALK_EN, then bursts with WALK_EN set again, four
                              times
match_walk_random_state       WALK_EN clear with brg_match from a random start state
                              and the WALK table unwritten
match_walk_random_state_walk  the same with brg_match_walk from a random start state
============================  ==========================================================

Records come in bursts of one to eight, back to back, each behind its own
hit, and every ok record gives a single. Each table phase draws a WALK_BASE
near 0, near 2^18 - 1 or anywhere for each block, a shift from 0 to 15 with
one block at 0 and one at 15, and random bits outside the descriptor fields,
which must not read back. S is drawn near 0, near 2^18 - 1, on both sides of
every segment edge, near the base, inside the curve or anywhere, with random
bits below the unit of S256, and every hit carries a 16-bit fraction. WALK_EN
and the tables change only while the unit is idle. The random tests fail when any
of the time-walk cover cases below is missing from their own records.

The bound checker ``brg_match_walk_checker`` keeps a shadow of the WALK table
from the table writes and recomputes WALK16 and the timestamp of every single
from the record's S256 and the hit's 16-bit fraction, so every test that runs
brg_match checks its timestamps. It also checks read-back, that WALK_EN and
the table hold while records are in flight, that WALK16 is 0 at the join for
any record that is not a walk record, and that the multiplier's position
loads only for walk records. A copy of the tree in which the walk inputs were
taken one clock early failed a_walk_timestamp in match_walk_random_1. The
cover points are the following.

=====================  ===========================================================
Cover point            Case
=====================  ===========================================================
c_walk_below           u < 0 on an ok record with WALK_EN set
c_walk_past            u >> (s + 8) > 15
c_walk_shift0          s = 0
c_walk_shift15         s = 15
c_walk_f_zero          f = 0 inside the curve
c_walk_f_max           f = 2^(s + 8) - 1 inside the curve
c_walk_negative_d      D < 0
c_walk_saturated       16 W plus the slope term outside 20 bits
c_walk_saturated_low   16 W plus the slope term below -2^19
c_walk_slope_tie       the slope term's rounding at an exact half
c_walk_time_tie        the timestamp's rounding at an exact half
c_walk_off             an ok record matched with WALK_EN clear
c_walk_partial         a partial corrected with WALK_EN set
=====================  ===========================================================

The top-level tests top_smoke, top_main_one_import, top_rated_load and
top_ics_rated_load run with WALK_EN clear. Their fine tables are loaded as
``16 round(x)`` plus the residual limited to -8 to 7 (specification section
8.6.1), so their timestamps are those of release 1.7, and the accuracy figures
of their vector files did not move.

2.3.5 TDC
~~~~~~~~~

The testbench in ``dv/tdc`` drives brg_tdc directly with TDC words, the time
base and table accesses. Its reference computes each hit's coarse time and
fraction and each built FINE entry from section 8.5 of the specification. The
tests are listed below.

==========  ==================================================================
Test        Stimulus
==========  ==================================================================
tdc_fine    every FINE entry written with 16-bit patterns and read back, then
            3,000 hits against the table
tdc_build   bins loaded through CDHIST, then CD_BUILD at CD_LOG2 12, 13, 15,
            16, 20 and 24, and at 3 and 31 (used as 12 and 24), with a
            clamped 65535, an exact half at 12, halves rounded up at 16 and 24
            and saturated bins
tdc_count   4,096 hits counted into the bins, then a build from them
==========  ==================================================================

The checker ``brg_tdc_checker`` adds that a FINE read returns zero above bit
15, that CD_LOG2 is used clamped to 12 to 24, and that every built value
equals the centre worked out from the bins. The last holds because CD_BUILD
runs only while the unit is idle, so the bins do not change during a pass.

2.4 Activity dumps
------------------

The top testbench writes a VCD file of the unit ports when it is given
``+VCD=<file>``. The dump starts at time 0, so that reset, configuration and
table loading are in it, and holds the twelve unit instances and the interface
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
harnesses in ``formal/``: occupancy and data order of brg_fifo, output order,
the single outcome and the scatter recovery join of brg_sort, the counts of
brg_live's count store through its read-modify-write, the randoms counts of
brg_live_randoms, the bit stream of the packer's accumulator, order, exactly-once emission and progress
of the brg_xchg merge, group size, pair make-up and pair-before-watermark
order of brg_coinc_window, and the time-walk correction and table read-back
of brg_match_walk. ``formal/run.sh`` runs them all and fails on any
proof that fails, times out or ends undecided. Every harness has a cover task
that must reach the cases its properties are about. Every proved property is
also stated as a concurrent assertion in the bound checker of its unit, which
runs in each simulation test, and the property table names that twin.

The FIFO proof, the sorter's join proof, the live-time count proof, the
randoms count proof and the packer's stream proof (by induction) are
unbounded. The randoms count proof tracks one of the 144 counts, chosen
freely, against a shadow counter that adds the count's increments, saturates
and is zeroed at the end of a scan of its parity, at 4-bit and at 27-bit
counts. The estimator's walk and arithmetic are checked in simulation. The count proof tracks one
word of the 2,048, chosen freely, with increments free in every clock of the
read-modify-write. The stream proof follows one freely chosen record bit and
one padding bit to the packed word that writes them out, at a 5-bit payload
with 7-bit records and at the full 61-bit payload with 63-bit records. The
record coding stages ahead of the accumulator are checked in simulation. The
other proofs run at full width and bounded in depth, so for them a full sorter
and a stale import are left to simulation.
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
drained stream            ``brg_drain_checker.sv``, in the port         run
                          checker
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

The results of ``make gls`` on the final RTL of this revision, whose
synthesis gives 323,770 cells (97,745 of them registers, 640 clock gates and
13 macros), are listed below.

===============================  ==============================================
Figure                           Result
===============================  ==============================================
top_smoke on the netlist         pass, model comparison with no error
clocks checked in reset          8, every control output known
clocks checked after reset       241,137, every control output known
synthesis and simulation         377 s and 353 s, beside a CI run
===============================  ==============================================

``make pnr`` ended at its power step, whose ratio check fails (section 5.5),
so ``make gls`` was run on its own, on the final RTL. The netlist holds cells
of both threshold voltages, and the models of the SRAM-Vt cells are written
from their Liberty files for each run.

An earlier revision of the exchange failed this run. Once an import's first
beat arrived, ``s_imp_tready`` went unknown, because a new deadline register
still held its power-up value and the unknown reached the unit's clock gate.
The register is now used only a clock after the frontier it follows is valid.

The checker was also tried on faults planted in copies of the netlist. The
``irq`` register made to hold its own value failed a_known_in_reset and
a_known_after_reset, and a run with every cell register started at 0 failed
a_unknown_at_start.

Synthesis reports 4 register bits turned into constants, the four bits of
the merge snapshots that section 5.6 keeps, where release 1.7 gave 163. Where
no reset sets such a bit, synthesis chooses the power-up value that makes it
constant. A register removed in this way cannot show X on the netlist. The
same checker, added by hand to the RTL run of top_smoke, also found every
control output known.

The run times were measured on eight cores shared with other runs, and they
vary with that load.

5 Layout
========

5.1 Flow
--------

``make pnr`` lays out each unit that brg_top instantiates on its own, because
the whole design (about 325,000 cells and 75,000 flops) is too large for one
run. The unit netlists come from one synthesis of brg_top at the slow corner in
which the twelve units keep their borders and the ports of their text. Each
unit is then placed, given a clock tree and routed at 360 MHz with the stock
OpenROAD-flow-scripts stages for ASAP7, with its clock gates and memory macros
inside. Synthesis and layout take standard cells of two threshold voltages,
RVT and SRAM-Vt, and choose each cell by its slack and leakage, so most cells
are the SRAM-Vt ones, which leak about a quarter as much and are about a fifth
slower. The routed netlist is timed again at each corner from its extracted
parasitics, compared with the unit's RTL by the equivalence checker, and priced
for power under two top-level tests. ``make pnr`` ends with ``make gls``. It is
not part of the per-landing CI. The tools of each step are listed in
``tools/README.rst``.

The settings are in ``syn/config.mk``. Every unit is laid out at full size,
brg_xchg included, because its layout takes under ten minutes. Units with the
2048 x 39 macro, which is 167 um tall, get a lower core utilization so that the
macro fits in a square core. The glue logic
of brg_top itself (16 cells) is not laid out.

5.2 Unit constraints
--------------------

Every unit is constrained by ``syn/brg_unit.sdc``, derived from the port
budgets of ``syn/brg_top.sdc`` by the rule in the following table. The delays
of a port between two units are given on a virtual copy of ``clk``
(``clk_ports``) whose latency follows the unit's clock tree, because the
register on the far side of such a port is clocked by a tree of the same depth.
A port of brg_top is timed on ``clk`` at the pin, as in the assembled block,
except for its latest input arrival, which is taken on ``clk_ports`` and so
comes later by the unit's tree. A path from a pin of brg_top that passes
through one unit into another would otherwise use up, in the first unit, the
tree latency that the second unit's budget already counts on.

========================================  =========================  ====================
Port                                      Max delay                  Min delay
========================================  =========================  ====================
input of brg_top                          as brg_top, ``clk_ports``  20 ps, ``clk``
output of brg_top                         as brg_top, ``clk``        20 ps, ``clk``
``rst_n``                                 25% of period,             20 ps, ``clk``
                                          ``clk_ports``
port between two units                    35% of period,             20 ps, ``clk_ports``
                                          ``clk_ports``
``gate_in`` (synchronizer input)          false path                 false path
========================================  =========================  ====================

A unit port that is a port of brg_top carries the same name in the unit, which
``syn/unit_netlists.py`` checks. The delays are those outside the unit. Each
unit may therefore use 65% of the period on its side of a link between two
units, and 30% on a path from a unit-to-unit input straight to a unit-to-unit
output. The two sides of one link may take 130% of the period together, so the
unit budgets are layout targets only and put no bound on a path between units.
Such paths are timed in the assembled block, as described at the end of this
section.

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

No layout of brg_top is built. Instead, ``syn/block_timing.tcl`` times the
assembled block at WC and at BC after the unit sign-off runs. It reads the top
module of the same synthesis, with its glue cells, and the routed netlist of
every unit, reads each unit's extracted parasitics onto that unit's instance,
and takes the constraints of ``syn/brg_top.sdc``. The clock is propagated from
the ``clk`` port of brg_top through the tree of each unit. The nets of brg_top
itself have no parasitics, so the following are left out:

* the wires of brg_top between units and to and from the glue cells, which
  have neither resistance nor capacitance
* a top-level clock tree and the wire from the ``clk`` port to each unit, so
  every unit's tree starts at the same time
* the resistance of the port wires inside the units on a net that crosses a
  unit border, whose capacitance is counted at the driver

The paths that cross a unit border are those through a unit port. They are
reported in two groups, the paths between units and the paths to or from a
port of brg_top. The run gives the worst setup and hold slack of the whole
block and of each group, and the ten worst paths of each group, one for each
endpoint. The block passes when no path of either group has negative setup or
hold slack at either corner. In the block run the port delays of
``syn/brg_top.sdc`` are taken from the ``clk`` port with no clock latency, so
every input of brg_top must meet hold at a register one unit tree away.

5.3 Pass criteria
-----------------

A unit passes when all of the following hold:

* every net with two or more pins is routed
* the router reports no DRC violation
* setup and hold slack are not negative at WC and at BC, at 360 MHz
* the equivalence checker proves the routed netlist equal to the unit's RTL
  (exit 0, and an undecided proof fails)

The assembled block passes when no path between units and no path to or from a
port of brg_top has negative setup or hold slack at WC or at BC (section 5.2).

``syn/pnr_report.py`` prints the unit table and the block figures, and fails
on a missing report, a missing line or a line it cannot parse. Where the
reference of a unit holds an x (an index past an array, for example), the
equivalence check lets the netlist take any value there.

The idle power requirement is checked on the sum of the units. Activity comes
from top_idle and top_rated_load, each dumped from time 0, so that reset,
configuration and table loading are in it. Each unit's input ports are cut
from the dump and replayed through the routed netlist at WC. The power of a
50 us window (18,000 clocks) is the difference of two replays from time 0, one
that ends at the window start and one that ends at its end, divided by the
window length. The rated-load window starts at the first list-mode word after
the clock that sets RUN, and the idle window starts the same number of clocks
after the clock that sets RUN in top_idle. The ratio of idle to rated-load
power must be under 25%. ``tools/README.rst``, section 4, gives the commands.

The difference is the window's energy only if a replay of the same prefix
repeats its activity. On the layout of release 1.1, each of the four port
files of brg_match was replayed a second time after the first four, by ``PNR_REPEAT="idle_start idle_end
rated_start rated_end" tools/pnr.sh --power-only brg_match``, and every file
gave the same power to ten digits, both in that run and in a second run
(0.2869637254 mW for the idle start, 0.4392146735 mW for the rated end), so the
window figures stayed at 0.197967 mW idle and 2.182296 mW rated and the ten
largest idle groups did not change. Every ``make pnr`` replays the idle start
file of brg_match twice and fails when the two totals differ by more than one
part in a million. In the run of this revision both totals were
0.3507087272 mW.

5.4 Results
-----------

The units were laid out from the final RTL of this revision by one run of
``make pnr`` (53 minutes on eight cores, shared with test runs). No ECO or
metal change was made, so the tree holds no ECO script. The steps took 143 s
(synthesis), 1,877 s (layouts) and 680 s (sign-off timing), and the rest about
eight minutes. The following table gives the figures of the routed units as
``syn/pnr_report.py`` printed them. Cells are the standard cells after layout,
buffers included and fill and tap cells left out. Slack is in ps at 360 MHz,
and area is that of the die.

===============  =======  ======  ======  ======  =======  =======  ===  ========  =========
Unit             Cells    Macros  WNS WC  WNS BC  Hold WC  Hold BC  DRC  Unrouted  Area um2
===============  =======  ======  ======  ======  =======  =======  ===  ========  =========
brg_adc_ingest    25,992       0   112.9   968.4     92.4     12.9    0         0      4,556
brg_pulse_eng     61,117       4    58.7   501.6    106.1     23.5    0         0     46,697
brg_anger         12,376       4   269.7   556.5    114.4     27.7    0         0     38,102
brg_energy        10,615       3   143.1   460.6     97.9     16.6    0         0     45,528
brg_tdc           54,473       0   107.0   981.0    132.7     30.6    0         0     17,438
brg_match         64,329       1    94.0   972.1    123.2     20.5    0         0     52,146
brg_sort          26,510       0    41.9   552.6    104.2     28.6    0         0      6,507
brg_xchg          73,134       0     9.2   335.3    102.8     10.9    0         0     17,849
brg_coinc         47,808       0    87.3   511.5     82.5     12.8    0         0      9,389
brg_lm            43,571       0   108.0   503.4     90.9     12.5    0         0      8,759
brg_csr           40,120       0     3.0   595.4     94.7     10.7    0         0      6,502
brg_live          45,259       1   114.3   984.8    123.6     23.6    0         0     83,220
===============  =======  ======  ======  ======  =======  =======  ===  ========  =========

Every unit passes, and the equivalence checker proved every routed unit equal
to its RTL. The block holds 13 macros. The smallest setup slack is brg_csr's
3.0 ps at WC and the smallest hold slack brg_csr's 10.7 ps at BC.

The assembled block was timed from the routed units in the same run (section
5.2). Its slack in ps on the paths that cross a unit border, with the worst
path of each group, is listed below.

==============  =====  ======  ======  ======================================================================
Paths           Check  Corner   Slack  Worst path
==============  =====  ======  ======  ======================================================================
between units   setup  WC      -218.7  u_xchg/u_merge.merged_valid to u_csr/u_tables.wdata_q[11]
between units   setup  BC      1480.4
between units   hold   WC       441.9
between units   hold   BC       125.9
top-level port  setup  WC         9.5
top-level port  setup  BC       696.8
top-level port  hold   WC       141.7
top-level port  hold   BC        39.1
==============  =====  ======  ======  ======================================================================

The paths between units miss setup at WC, from the merge's valid flag of
brg_xchg into the table window registers of brg_csr, so the assembled block
and ``make pnr`` fail. The paths from and to the pins of brg_top pass at both
corners.

5.5 Idle power
--------------

The power of each unit at WC over the two windows of this revision is listed
below, in mW, with the figures of release 1.8 before this revision. The tests
and windows are those of the earlier releases: top_idle (RUN set with clock
gating on, lane noise alone, every import carrying one watermark a
microsecond, time tags on) and top_rated_load (4 M/s of local singles with
physical pile-up, and 32 M/s of import singles over the eight imports), both
with live time on at LT_LOG2 = 18 and plain list mode, over 18,000 clocks
starting 1,830 clocks after the clock that sets RUN. The figures come from the
run of ``make pnr`` of section 5.4.

===============  ======  ===========  ==========  ================
Unit             Idle    Rated load   Idle, 1.8   Rated load, 1.8
===============  ======  ===========  ==========  ================
brg_adc_ingest    0.386        0.457       0.665             0.696
brg_pulse_eng     1.173        2.889       1.354             3.202
brg_anger         0.530        0.631       0.545             0.651
brg_energy        0.398        0.450       0.418             0.470
brg_tdc           0.033        0.127       0.184             0.273
brg_match         0.161        2.341       0.242             2.404
brg_sort          0.020        1.575       0.077             1.638
brg_xchg          0.116        1.701       0.342             2.203
brg_coinc         0.026        0.647       0.125             1.985
brg_lm            0.032        0.128       0.097             0.245
brg_csr           0.041        0.113       0.185             0.251
brg_live          0.151        0.490       0.237             0.596
total             3.067       11.548       4.473            14.615
===============  ======  ===========  ==========  ================

Idle power is 26.6% of rated-load power, so the requirement of 25% is still
missed. The idle figure fell by 1.41 mW, from four changes: standard cells of
two threshold voltages, the COEF and FINE tables in gated flops instead of two
macros, the ingest's sums formed from the held samples without the difference
and pair registers, and register groups, FIFO words and time-base digits
behind gates of their own in brg_xchg, brg_csr, brg_coinc, brg_sort, brg_lm
and brg_live. The same changes cut the rated-load figure by 3.07 mW, most of
it in brg_coinc and brg_xchg, whose registers no longer load on every
watermark, so the ratio moved less than the idle figure. The 13 macros leak
1.68 mW, and the four store macros take about 0.53 mW more for the write of
one bank a strobe. Those 2.2 mW alone are 19% of the rated-load figure.
Earlier attempts are listed below.

=============================================  ======  ======  =====
Revision                                       Idle    Rated   Ratio
=============================================  ======  ======  =====
release 1.0 (10 us port replay from reset)     15.916  29.527  53.9%
attempt 1: shared store words, ingest stage     4.268  14.022  30.4%
gates, counter, queue, retire and FIFO gates
attempt 2: a gate per import and per merge      4.071  13.535  30.1%
group, ingest stage enables held high
release 1.8 before this revision                4.473  14.615  30.6%
two threshold voltages and the ingest rework    3.561  13.502  26.4%
(four units with the earlier RTL)
this revision                                   3.067  11.548  26.6%
=============================================  ======  ======  =====

5.6 Constant registers
----------------------

Synthesis reports the register bits that it turns into constants, and the
register record of a flat synthesis names each one. Release 1.0 gave 572 in
the synthesis note, and at the start of this revision's changes the note gave
595 while the register record listed 1,142 bits removed as constant (the table
below counts the record). Each was traced to the RTL. Those that could never change were removed from the text, so that the
source holds only registers that can change. The bits by unit, before and
after, are listed below.

===============  ======  =====  ===============================================
Unit             Before  After  What the constant bits were
===============  ======  =====  ===============================================
brg_csr             832      0  counters 51 to 63 and their snapshot shadow,
                                which no unit increments, now not built and
                                read as 0
brg_xchg             65      4  reserved bits of the export beat (now tied
                                to 0), the fraction of the stale threshold
                                (always 0), wide counter strobes
brg_lm               47      0  kind bits of the staged words (fixed by the
                                stage), wide counter strobes
brg_adc_ingest       44      0  the block field of each pending record (its
                                own position), the upper bits of the baseline
                                read register, wide counter strobes
brg_coinc            36      0  wide counter strobes
brg_pulse_eng        34      0  fixed fields of the step's second operation,
                                bounded bits of the queue's age limit and step
                                count, wide counter strobes
brg_anger            29      0  table read-back above the 8-bit entry, the
                                reciprocal seed's top bit (always set), two
                                bits of the zero-sum flag pipe
brg_tdc              21      0  table read-back above the 12-bit entry, a
                                write-back flag of an unpacked table
brg_energy           17      0  table read-back above the 16-bit entry, a
                                write-back flag of an unpacked table
brg_sort             12      0  the fraction of the release threshold
                                (always 0)
brg_match             5      0  wide counter strobe, a write-back flag of an
                                unpacked table
total             1,142      4
===============  ======  =====  ===============================================

A counter strobe carries the shared increment type, wide enough for eight
blocks at once, and most units count at most one or two events a clock, so
those strobes are now registered at the width of their largest increment and
widened at the port. The four bits left are those of the merge snapshots that
the next paragraphs describe.

In release 1.8 the count had grown to 163 bits in the synthesis note of
release 1.7. The bits were traced again from the register record of a flat
synthesis of the release 1.8 RTL while its units still carried stand-in lines
for the new fields, which gave 211 bits in the note and 260 in the record. The
register record of the final RTL lists 4, and the note gives 4. The bits by
unit, before and after, are listed below.

===============  ======  =====  ===============================================
Unit             Before  After  What the constant bits were
===============  ======  =====  ===============================================
brg_live            156      0  frame bounds and span end below bit 18, offset
                                mask bits fixed by the LT_LOG2 clamp, the top
                                bit of LT_LOG2 and of the randoms scan's log2,
                                sweep deadlines and job starts below bit 18,
                                the tag kind of sweep words, the count RAM
                                word's zero top bit, the top bit of each dead
                                amount (DEAD_AMOUNT_W is now 7)
brg_match            34      0  spare bits of the descriptor read-back,
                                position and walk-sum bits of the stand-in
brg_lm               30      0  kind, subtype and spare bits of the format
                                word, tag kind of the staged live words
brg_pulse_eng        10      0  fraction sum of the stand-in
brg_anger            10      0  fraction sum of the stand-in
brg_adc_ingest        8      0  top bit of each block's dead amount
brg_energy            8      0  walk-sum fraction bits of the stand-in
brg_xchg              4      4  snapshot bits of merge groups 0 and 1
total               260      4
===============  ======  =====  ===============================================

The four bits left are ``g_snapshot[0].snapshot`` bits 90, 91 and 95 and
``g_snapshot[1].snapshot`` bit 91. Group 0 only ever wins from inputs 0 to 2
and is never absent, and group 1 only from inputs 3 to 5, so these bits never
change. The three groups share one record type, so the bits stay in the text
and synthesis removes them. Besides the bits that synthesis found, 21 flops of
brg_live that could never change (bits 16, 17 and 30 of the measurement mask
and bits 16 and 17 of several frame registers) were removed as well.

6 What Was Not Run or Reached
=============================

6.1 Runs
--------

The runs behind the figures of this document and of the README, and the RTL
that each one saw, are listed below.

=================================  =========================  ========================================
Run                                RTL                        Outcome
=================================  =========================  ========================================
``.ci/run``                        final RTL, clean clone,    pass in 53 minutes: 421 tests and the two
                                   empty HOME                 listed known failures, 48 of 50 mutants
                                                              killed, coverage 99.6% and 99.4%, 180 of
                                                              180 plan points, 23 of 23 proofs
``make synth`` and ``make pnr``    final RTL but the          every unit passes and the pins of brg_top
                                   coincidence testbench's    pass; the paths between units fail setup
                                   snapshot ports             (section 5.4) and the power step fails on
                                                              the idle ratio (section 5.5), which ends
                                                              the run before ``make gls``
``make gls``                       final RTL                  run on its own (section 4.4)
top tests with port traces         final RTL but the          185 pass, 2 listed known failures; traces
                                   coincidence testbench's    differ from those of release 1.8 before
                                   snapshot ports             this revision only where the registered
                                                              increments of STROBE_ERR, TDC_HITS and
                                                              TDC_DISCARD move a count or ``irq`` by a
                                                              clock (specification, section 8.10)
``make test-long``                 release 1.8                not run on this revision
``make model``                     release 1.6 before its     both models pass
                                   last RTL change
=================================  =========================  ========================================

Only documents changed after the CI run. The ``make synth`` of the ``make
pnr`` run above used the synthesis script before its change to build buffers
for nets to 32 or more register pins, and it reported -135.2 ps from the
unbuffered write data of the FINE flops. The protocol models were not run on
releases 1.7 and 1.8 or on this revision, which changes no protocol they
model. brg_pulse_eng's RTL took no idle-power change in this revision.

6.2 Layout, timing and power
----------------------------

The following points were not run or not checked:

* No layout of brg_top as a whole was built. The paths between units are
  timed in the assembled block from the routed units (section 5.2), with ideal
  wires between units, no top-level clock tree and the brg_top glue logic not
  placed, so the delay of the wires between units and the skew of a top-level
  clock tree are not checked. The routed units keep at least 3.0 ps of setup
  slack at WC.
* The synthesis estimate of the whole block with wires (``make synth``) leaves
  42 ps of the clock on the final RTL, and OpenSTA on the same netlist gives
  291.2 ps without wires. Earlier syntheses left between 6 and 97 ps. This is
  a thin margin for a whole-block layout. Its latest path runs from the
  exchange's limit step register to an import's wait deadline.
* The block run takes the port delays of brg_top from the ``clk`` port with no
  clock latency, and no chip-level clock tree is modelled, so the figures of
  the paths to and from the pins hold for a chip whose registers beside the
  block are clocked at the ``clk`` pin of brg_top.
* DRC is the router's own check. No sign-off DRC deck for ASAP7 beyond the
  flow's was run, and LVS was not run.
* The power replays play each unit's input ports through its routed netlist.
  Activity inside the macros comes only from their Liberty models, and glitch
  power is not counted. That a replay of one prefix repeats its power is
  checked on brg_match only (section 5.3).
* Where the RTL reference of a unit holds an unknown value (brg_adc_ingest,
  brg_pulse_eng, brg_xchg, brg_coinc, brg_csr and brg_live), the equivalence
  check lets the netlist take any value, which is a weaker claim at those
  points.

6.3 Gate level, clock gates and idle status
-------------------------------------------

The gate-level run checks the block at its ports only, because the bound
checkers name RTL signals that the netlist does not keep (section 4.2).

The unit clock gates are checked by the tests and by a few assertions (the
exchange merge takes and emits only with its gate enabled, and the queue and
retire checkers sample the free clock). The coincidence and live-time
checkers also sample the free clock and assert that no state of brg_coinc or
of the live-time core changes in a clock whose activity would leave the unit
gate shut. These checks bite only while the gate is held open, as in the
``dv/coinc`` tests with ``+CG_OPEN`` and the ``dv/live_random`` tests without
``+GATE``. No proof shows that each gate is open in every clock in which its
registers must load. The list-mode gate relies on
its order compares settling within two clocks of a change. The randoms checker
samples the free clock and checks that no count moves while the randoms gate is
shut, but in the ``dv/live_random`` tests without ``+GATE`` the gate is forced
open, so that check is reached only by the gated runs and the top-level tests.

Every register on a gated clock whose next value follows time (``now``, a
count of clocks, a deadline or a flag set a fixed number of clocks after an
event) was read in every unit. Each loads only in a clock whose own activity
opens its gate, or is read only in a clock that follows an open clock of its
gate. The exchange's stale bound, which every import gate reads, is formed
from the ungated ``now`` and is not registered, and an import's gate stays
open in the clock between the load of its first deadline and its first use.
The matcher's hit expiry time is stale while its gate is shut,
but it is read only while a FIFO holds a hit, which always follows an open
edge, and a_expire_time_fresh of ``brg_match_expiry_checker`` checks it in
every gated run. That assertion failed on a copy whose expiry time loads only
on hits and records. brg_lm_tags' ``order_settle`` count can stand still
while the gate is shut, but it only feeds its own gate enable and is reloaded
by every event that holds a tag, so a frozen value is never used.

The following weaknesses of the clock gates and of the idle status are known
and left as they are:

* UNIT_IDLE[7] (brg_xchg) also reads clear during RUN whenever the local
  frontier is ahead of the merge output, because a merge output behind the
  frontier of a merge input counts as work (specification, section 6.3).
* With a very small SORT_LATENCY a single's timestamp can be ahead of
  ``now``, and brg_lm can then stay busy for a few periods until the armed tag
  falls due.
* A brg_live copy without ``span_due`` in its gate activity passes every
  gated ``dv/live_random`` test, because a late span add still lands in the
  clock in which the sweep starts, 16 clocks after the frame end. No test
  aims at that term.

6.4 Models and proofs
---------------------

The two Murphi models run at the small sizes of section 1.2 and model no
partials, no live time, no packing and no randoms.

The proofs of the sorter's order and single outcome, the merge and the window
comparator are bounded, and the merge proof covers four of nine inputs. The
sorter's order proof stops at depth 11, because with partials in its harness
it took 435 s at depth 12 on a loaded machine, near the 480 s limit.

Three proofs cover part of their unit, and simulation checks the rest:

* ``formal/brg_live.sby`` covers the count store, the crystal FIFO and the
  read-modify-write with forwarding. Frames, spans, dead counts, the sweep's
  words, the deadline and the dirty bits are checked in simulation only.
* ``formal/brg_live_randoms.sby`` covers the counts only. The estimator's
  walk, pipeline and arithmetic are checked by its bound checker and by the
  unit and top tests, which compare every word.
* ``formal/brg_lm_pack.sby`` covers the accumulator only. The coding stages
  are checked by the packer's checker with its own coder, the unit testbench
  and the top-level decoders.
* ``formal/brg_match_walk.sby`` is bounded at depth 22, which covers the
  walk pipeline and a table access. Its product property builds the reference
  from the unit's own operand registers with the same 39-bit multiply, so it
  proves the operand extension and the load clock but not the multiplier's
  gates. A check against the harness's own product was still undecided after
  20 minutes, and after 5 more with the operands assumed. The product is
  checked in simulation only, by the bound checker's recomputation of every
  single.

6.5 Cases reached only by unit testbenches
------------------------------------------

The cases below are reached by unit testbenches and not from the block's
ports:

* forwarding of one histogram word to the next update (``dv/energy``), since
  from the ports two updates of one word are at least one pulse-engine service
  apart,
* the second case of an unpaired partial under a full sorter (specification,
  section 8.7.1), a partial head whose two oldest entries changed in the clock
  before, which needs singles on consecutive clocks at a full buffer
  (``dv/sort``, ``dv/sort_random``),
* a full crystal FIFO in brg_live (LT_DROP for a full FIFO) and the reopening
  of a frame at a RUN rise before the drain (``dv/live``, ``dv/live_random``),
* a randoms count at 2^27 - 1, products of 2^31 and more, and saturated
  counts, which the unit testbenches reach by building brg_live with 4-bit
  counts (``RANDOMS_COUNT_W``),
* RS_EN and WINDOW written in every clock around a RUN rise. The top-level
  randoms probes write them no closer than one APB access (two clocks) to a
  rise, so a design that latched them one clock late would not be caught
  there.

6.6 Outcomes the block model leaves open
----------------------------------------

Where the specification leaves clock timing free, or the model is coarser than
the block, the model leaves the outcome open and the environment checks the
cases below by other means:

* The merge stage does not follow the merge clock by clock, so the exchange
  testbench leaves a few beats near a stale mark open and checks IMPORT_ORDER
  within a range there (section 2.3).
* The list-mode tag placement is checked by testbench rules rather than by the
  model.
* The pulse-engine stage does not model the four-in-flight start limit and
  checks the stale rule at both ends of the interval in which a start can fall
  (section 2.3.1). top_stale_service_limit places its record from service
  times measured at the ports (PE_BUSY).
* The model formats a run's pairs with the format latched at that run's RUN
  rise, not at the clock of each FIFO write, so a word held across a RUN rise
  is not predicted, and top_doi_format_switch restarts only after STATUS.IDLE.
* The recovery outcome is left open where it depends on clock timing: with
  partials in a sorter that released early, an ICS_EN write while partials may
  still be classified, a write of E_LOW, E_HIGH, ICS_WINDOW or ICS_ADJ between
  a partial's classification and its release, and traffic across a second time
  load. The environment then checks only the counter identities.
  top_ics_full_buffer and top_ics_coarse_wrap check their own expected
  outcomes instead of the model's.
* The live-time words are left open in a measurement that waits to open, in
  one that RUN enters again before the stream has drained, and for pair words
  dropped past a sweep's deadline. The environment checks the word format and
  the identities there. The model's ingest takes RUN of a strobe's accept
  clock for its trigger and freeze rules, where the block decides four clocks
  later, so a trigger on the strobe just before a RUN edge would differ in
  TRIGGERS. This was not seen in any test.
* The model takes FAN as constant during a measurement that counts randoms,
  and stops predicting that measurement's estimates when FAN is written in it.
  The environment then checks their format only. The specification takes FAN
  as it is when each single is counted, which ``dv/live_random`` checks with
  FAN rewritten at random clocks.
* The model does not predict import beats dropped at a stop and restart, so
  the restart tests let the imports drain before the stop.
* Delayed words of a compressed run are compared in the settings of the last
  run only.
* In top_four_instances_ics some instances leave their sorter output open,
  where a single reaches the sorter about the release of a partial. The run
  then compares counters only for those instances and prints which were not
  compared. top_walk_ics_edges fails instead when this happens. It places a
  511 keV photon every 256 clocks in a block free of nearby deposits, so that
  the entry behind any partial reaches the sorter well before the partial is
  due, outside the window the model cannot decide, and its runs are
  predicted in both simulators.

6.7 Allowances and checker limits
---------------------------------

The tests and checkers below accept a range or see less than the whole case:

* The recovered count at rated load is compared with the scanner's estimate
  within three standard deviations plus 10%, because the estimate leaves out
  noise and trigger losses (40 measured against 56 in the 200 us run). The
  exact check is the block model's count, which equals the RTL's. Scatter
  adds triggers, so the rated-load test with 30% of photons scattering
  rejects more of them as pile-up (203 of 994 triggers in 200 us, against
  135 of 825 without scatter).
* The unpaired-partial train checks export beats against WM_INTERVAL plus 8
  clocks. The 8 clocks are an allowance of the testbench for the pipeline
  behind the sorter, not a figure of the specification.
* The statistical randoms test compares each frame's sum of R with the
  model's count of stimulus pairs within three standard deviations, on one
  seed and at WINDOW 8 only (484 against 440 pairs in a whole frame,
  allowance 63).
* The port-level estimator of the review-case tests leaves words whose counts
  depend on a single within a few periods of a frame boundary or an opening
  unchecked for value. The model comparison checks them.
* The list-mode probes time flushes against the same pair's plain word with
  four clocks of allowance, so a flush a few clocks off is not found there.
  The list-mode unit testbench drives no snapshots, and its gating-tag drops
  are checked with a consumer that never stalls.
* The top-level review-case tests see only the output port, so a tag that
  falls due while records are in the packer's stages is shown by timing and
  order, not by the packer's state. A pair carried across a RUN rise without
  a stall happened only in the stall test.
* The shared delay-line checker of the anger, energy and matcher checkers
  compares only the last stage, so a record taken one clock early is caught
  by the anger test but not by the energy and match unit tests, which send no
  back-to-back records. The three checkers had the same limit before they
  shared the delay line.
* Two assertions of the randoms checker hold by construction
  (a_saturated_at_done) or follow from another (a_count_quiet).
* The checker cover point c_lm_direct_wait (a plain word waiting for the
  packer to empty after a RUN rise) was not reached by any test. It is not a
  point of the test plan.
* top_walk_accuracy checks TOF on 17 pairs only, because its singles are
  placed for the walk curves rather than for pairs. Its steep block has 8
  singles in the segment rising 8 LSB per unit of S, and its block with exact
  lanes 10 singles inside its curve, against required minimums of 4 and 6.
* The walk residual tests pass with segment margins of 2 to 4 fraction units,
  so another seed could fail by chance. top_walk_residual_ics populates only
  4 or 5 segments per block, because its ordinary singles start at E_LOW.
* pe_fraction reaches a lane in (0, 1) at every shift but 0, where the single
  tap of a flat kernel is at least 17, so one step of the lane is more than
  one unit.
* The register-block testbench stands in for the table owners with 32-bit
  entries, so the 16-bit width of table 5 is checked in the TDC testbench,
  its checker and top_fine_table, not there.
* The gating-transparency tests (top_cg_transparency_1 and _2,
  top_cg_transparency_live_1 and _2) and the quiet-period tests
  (top_cg_quiet_1 to _3, top_cg_quiet_behind) compare runs with each other,
  not with the model. The stale-mark gating tests check the mark against the
  window of section 8.8 as well. top_reset_table_write runs no traffic after
  the cut write.
* In the coverage run the simulator draws another random stream from each
  seed. There, top_cg_quiet_1 read STATUS once, 20,000 clocks after the RUN
  fall, in the middle of a periodic snapshot, which holds IDLE clear until its
  last word. The quiet-period tests now read STATUS back to back for up to 512
  clocks after each drain, and stop the periodic snapshots before their
  ``time_sync`` load.
* The drained-stream checker cannot see the snapshot deadline, so it infers a
  periodic snapshot from the SNAP_PERIODIC and SNAP_INTERVAL writes. The
  specification gives no clock count for IDLE to set again after a
  snapshot's last word, and top_idle_snapshot_cmd allows 512 clocks (2 were
  seen).
* Every bound property is off at the clock edge that ends a reset, and a
  property that looks back is also off in the first clock after it, so a
  reset of one clock is legal input. The COEF, POSMAP, GAIN and WALK
  references of the checkers take a write at its ack and drop the entry when
  a reset cuts the access, which leaves it unchecked until it is written
  again (pe_reset_one_clock, pe_reset_table_write, energy_reset_table_write,
  anger_reset_table_write).

6.8 Mutants and planted faults
------------------------------

Mutants M22 and M30 are waived, each with its reason in
``dv/mutants/waivers.tsv``. M28 left the table because its line is gone, and
M23 and M29 left because the store and the ingest baseline stage were
rewritten. M31 was drawn as a control row and M32 and M33 as data rows. M34
(control) and M35 to M37 (data) were drawn over the lines that scatter
recovery added, M38 and M39 (control) and M40 and M41 (data) over the lines of
brg_live and the ingest's dead amounts, M42 (control) and M43 (data) over the
packer, M44 (control) and M45 (data) over the randoms estimator, M46
(control) and M47 (data) over the time-walk correction, and M48 (control) and
M49 (data) over the release 1.8 arithmetic. M12 left the table when the
SNAP_LATCH state of brg_lm was removed, M50 (control) was drawn in its place
and M51 (control) and M52 (data) over the lines of the snapshot, idle and
gating repairs. M53 (control) and M54 (data) were drawn over the lines of the
stale-bound and idle repairs (``DRAW_SINCE`` at the commit before them, seed
2201), so the table holds 25 control and 25 data rows. M48 and M49
fell in the pulse engine's output stage. M52 (the prompt-watermark idle flag
of brg_coinc set by reset) names top_reset_short_random, whose STATUS read in
the first clock after a reset is the only test that sees it.
M54 (an import's deadline flag set by reset) opens the import's gate in the
first clock after reset, which no output shows. It survived
xchg_merge_random, whose gates are held open, and a_unused_gate_shut was
added for it, which kills it in xchg_merge_random_cg.
M48 (a lane of value 0 treated as clamped) first survived pe_fraction, whose
lanes in range never lay in (0, 1), and the test was extended until it
failed. Older rows follow their lines, which moved with new ports and fields,
the named widths of release 1.7, the constant bits removed in release 1.8 and
the splits of brg_lm (brg_lm_tags, brg_lm_format) and brg_live
(brg_live_sweep).

The checker assertions added or changed in release 1.8 each failed on a copy
of the tree with the fault they target (a deliberate test fault, not kept):
in the pulse engine's checkers a_result_fraction, a_result_lanes,
a_result_latency, a_ok_fraction, a_ok_lanes, a_not_ok_zero and a_ok_has_result,
in the anger checker a_fraction_kept, a_not_ok_zero and a_sum, in the energy
checker a_walk_sum and a_walk_sum_zero, in the TDC checker a_fine_width,
a_log2_clamp and a_build_value, and in the walk checkers a_walk16_zero,
a_walk_position_held and a_walk_readback. A copy in which brg_match_walk takes
its inputs one clock early failed a_walk_timestamp ("single at
0x1234567039e152, expected 0x1234567039ea9e from hit, SKEW and WALK16") in
match_walk_random_1. The walk proof failed on five faults planted in copies.
A copy of the NumPy check that left G out of S256 failed with 39 singles over
1 LSB. The ingest's a_dead_top_clear now asserts on the look-back before the
narrower dead amount. It was not shown failing on a planted fault, because no
test runs PILEUP_LEN above 128 with REJECT_BOTH, where a faulty look-back
could set its top bit. The new tests that take the W8 case
(top_walk_off_random_state, top_walk_off_random_match) were not run against a
copy in which a walk register leaks into the timestamp, but the walk proof and
a_walk16_zero were.

Of 63 one-line faults planted by hand in copies of brg_live and brg_lm, apart
from the mutant table, the earlier tests caught most. Eight were judged
equivalent or allowed by the specification, and every other one fails a new
or strengthened test. One of them, in brg_live_randoms (the live WINDOW in
place of the scan's copy), was argued equivalent and not proved. One in
brg_live (the clock-gate wake at a beat exactly at a frame end) is caught only
by a test's cycle watchdog.

6.9 Targets not reached
-----------------------

Idle power is 30.6% of rated-load power against the 25% required (section
5.5). It was missed after two attempts in release 1.1 (30.1% at best). The
gates that cut idle power also cut rated-load power, which came to 14.62 mW
where about 19 mW was expected.

The requirement that the pulse engine's enables be active in under 20% of
clocks at 10% load is met by every enable but the write tracking gate, and not
by the unit as a whole. In top_power_10pct (``make test``) the core gate
enable is high in 7.22% of clocks, the queue gate's in 0.75%, the retire
gate's in 0.62%, the macro enable of each store bank in 16.39% and that of the
COEF macro in 3.95%. The write tracking gate opens in 25.00%, and some enable
of the unit in 31.04%. pe_duty gives 5.67%, 0.59%, 0.49%, 15.57%, 3.12%,
25.00% and 29.66% in the same order. Every accepted strobe writes the store,
which opens the write tracking gate and the macros of one bank, one clock in
four at any load. No attempt was made, because meeting the figure needs
another store write path. Only the core gate is checked by the tests.

The rated-load compression tests, top_pack_rated_lossless and
top_pack_rated_reduced, miss the plan's figures of 0.93 (lossless) and 0.65
(reduced) packed words per coincidence with 0.943 and 0.743, and are listed
in ``dv/known_failures.list``. Two attempts were made. The second raised the
local photon rate to 6.7 M/s in a copy of the test, so that about 2.5 M local
singles/s pass the window, and gave 0.933 and 0.692. That change was not
kept, because it runs the pulse engine beyond rated load. The causes lie in
the stimulus against the plan's assumptions. The test forms about 2.1 M
coincidences/s, half the plan's figure, because 40% of the scanner's photons
fall below the window, so the flush timeout pads more words (0.913 with every
word full). Its pairs are randoms of independent streams whose TOF is spread
over the whole window, so the 8-bit TOF code of the reduced setting is long
for about half of them (0.660 with every word full). Every record decodes to
the expected word.

Release 1.7 missed the 1 LSB timestamp target with the time-walk correction on
(1.980 LSB, 54 of 542 walk singles over), because of the floored slope term,
the sum of four floored lanes and two roundings at 1/4096 of a period. Release
1.8 meets it with the arithmetic of section 8.6.1 of the specification: in
top_walk_accuracy the 786 walk singles lie within 0.560 LSB of the
double-precision model with a mean signed error of +0.0125 LSB, the 18 in
segments rising at least 7 LSB per unit of S within 0.438 LSB, and TOF within
0.740 LSB over 17 pairs.

The CI run of release 1.6 took 44 minutes against the half-hour aim. The runs
of release 1.7 and of the final release 1.8 RTL took 20 and 25 minutes, so the
aim is met. The coverage step of the last run took 720 s.

7 Revision History
==================

The releases of the block are listed below with the value that the VERSION
register reads and what each one added.

=======  ==========  ===============================================================
Release  VERSION     Added
=======  ==========  ===============================================================
1.0      0x00000100  every unit and feature of the specification, from ADC lanes to
                     list-mode words, with the banked store, sorter, merge,
                     earliest-winner pairing, histograms, table loading and clock
                     gating
1.1      0x00000101  idle power rework, with sample-store words shared by the
                     eight blocks (14 macros instead of 42), clock gates on the
                     ingest's sample-rate registers, the counters, the trigger
                     queue, the FIFOs, each import and each merge group, deadlines
                     armed only when they move, and 1,138 constant register bits
                     removed
1.2      0x00000102  depth of interaction for two-layer blocks, with the layer in
                     maps, gains, skews, singles, link beats and pairs, and the
                     layer format of coincidence words (CTRL.LM_DOI)
1.3      0x00000103  inter-crystal scatter recovery in the sorter (CTRL.ICS_EN,
                     ICS_E_LOW, ICS_WINDOW, ICS_ADJ, counters 51 and 52)
1.4      0x00000104  per-crystal live time in the new unit brg_live, with one
                     2048 x 39 macro (15 in all), dead amounts from the ingest,
                     CTRL.LT_EN, LT_LOG2 and counters 53 to 56
1.5      0x00000105  list-mode compression in brg_lm_pack (CTRL.LM_COMPRESS,
                     registers 0x0110 to 0x0124, counters 57 and 58), the format
                     word at every RUN rise, and SECTOR_ID written only while idle
1.6      0x00000106  singles-rate randoms in brg_live_randoms (CTRL.RS_EN, tag
                     subtype 7, the window field of the frame header), the sweep
                     in brg_live_sweep and the tags in brg_lm_tags, one format
                     word for RUN rises that wait together, a drop tag that waits
                     past a sweep's deadline while live words are staged, the
                     list-mode gate opened by a write of TAG_INTERVAL or
                     SNAP_INTERVAL to zero, and 31 tests
1.7      0x00000107  time-walk correction per block from the Anger sum in brg_match
                     (WALK_CTRL, table 10 WALK, format word bit 54), the Anger sum
                     in the energy record, the randoms fields of brg_live loaded
                     only with RS_EN, the randoms clock gate inside
                     brg_live_randoms with its checker on the free clock, and
                     named field widths across the RTL
1.8      0x00000108  time-walk arithmetic in sixteenths of an LSB with one rounding
                     of the timestamp: eight fraction bits per lane and their sum
                     G from the pulse engine, the walk sum S256 from brg_energy,
                     16-bit FINE entries with the code-density build rounded to the
                     bin centre, WALK16 in its own multiply stage, and constant
                     register bits removed in brg_live, brg_lm, brg_adc_ingest
                     and brg_match_walk, with the format word split out of brg_lm
                     into brg_lm_format
=======  ==========  ===============================================================
