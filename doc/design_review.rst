========================
Baringo-CP Design Review
========================

1 Findings
==========

The plan was reviewed against the requirements before design work started.
Each finding below was shown with a concrete failing case and is fixed in the
specification. Findings R1 to R15 come from the first review of the plan, and
S1 to S6 from a second review of the refined plan. The last column names the
tests and model runs that cover each fix, and says what is still missing.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 32 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The time base is preset near 2^44 after reset while the sorter's last
       beat and the merge output still hold zero, so the modular compare
       calls every new single late until the counter wraps.
     - high
     - Every held time has a valid flag that reset and every time load clear.
       A time load is accepted only while STATUS.IDLE is set, and is
       otherwise ignored and flagged.
     - top_time_wrap_44, top_tdc_coarse_wrap, coinc_wrap, top_time_sync_run,
       xchg_time_load_mid, csr_timebase
   * - R2
     - With clock gating on and a quiet sector, the sorter's watermark timer
       stops in gated flops, so peers mark the export stale and the last
       group never closes. Tag and snapshot timers stop the same way.
     - high
     - Timers compare a stored deadline with the ungated time base, and a due
       deadline opens the unit's gate.
     - xchg_merge_wm_only and xchg_sort_full_late with gating on,
       top_import_silent, top_time_tags and top_snapshots (gating on from
       reset)
   * - R3
     - RUN is cleared while hits still arrive. The TDC keeps reading the fine
       tables, IDLE never sets, and a table access either hangs APB or meets
       a lookup on the single-port RAM.
     - high
     - TDC words are discarded while RUN is clear. A table access while not
       idle ends at once with PSLVERR.
     - top_stop_drain, csr_tables, csr_random
   * - R4
     - At rated load with eight imports, the sorter releases only into a
       two-entry merge leaf and stalls while the merge waits for the slowest
       import. The lag compounds around the ring until idle watermarks pass
       singles that are still held.
     - high
     - Release never waits for the merge. Released singles go into a
       32-entry local merge FIFO and the export FIFO, and the sorter
       watermark is bounded by the oldest held single.
     - top_rated_load, top_main_eight_imports, top_four_instances,
       xchg_local_ovf, top_rated_load_long
   * - R5
     - The merge takes an import's only single at 5010 after emitting 5000.
       With the FIFO empty the frontier falls back to the last watermark
       (1000), a watermark 1000 follows 5010, and the stale check drops a
       healthy import.
     - high
     - The frontier is the head single's time or else the time of the last
       beat taken, single or watermark.
     - both link models (frontier invariant), xchg_merge_random and
       xchg_merge_wm_only (order assertions on the merge output)
   * - R6
     - A second photon lands on a pulse tail while the sum is still above
       re-arm. No trigger and no pile-up record result, the first event
       integrates both pulses and the second hit becomes a TDC orphan.
     - high
     - While disarmed, a rise of the sum above PILEUP_STEP raises a tail
       trigger that enters the pile-up policy without MAC work.
     - top_tail_ramp (a photon on a directed tail), top_rated_load and
       top_rated_load_long (scanner pile-up, loss identity),
       pe_pileup_keep, pe_pileup_both
   * - R7
     - Under reject-both, a partner trigger at PILEUP_LEN - 1 samples while
       other blocks trigger on the same strobe reaches the queue after the
       first trigger has started, so only the partner is rejected.
     - high
     - A trigger starts only when its block's decisions have reached the
       queue through ``n + PILEUP_LEN - 1``. Triggers dropped for a full
       queue still count for pile-up.
     - pe_pileup_both, pe_pileup_keep, top_pileup_store_wrap
   * - R8
     - A symmetric kernel of odd length doubles its centre sample (600
       instead of 400 for [1 2 1] on a constant 100), and m = 1 with N > 1
       carries over a sample that does not exist.
     - high
     - The centre sample is read alone with zero on the other pre-adder
       input. Carry-over is off for m = 1.
     - pe_kernels
   * - R9
     - In the idle test the merge repeats the same minimum frontier as a
       watermark every two clocks, keeping three units' gates open.
     - high
     - A watermark is sent only when it is later than its stream's last
       beat.
     - both link models (no repeated watermark), xchg_merge_wm_only. The
       idle-test power run after place and route is not yet covered.
   * - R10
     - At 10% load with a long shaping length, queued triggers hold the core
       gate open while they wait for their windows, about 21% duty against
       the 20% limit.
     - medium
     - The queue and the start check run on the sample branch, and the core
       gate opens only from start to result.
     - pe_duty (PILEUP_LEN 40), top_power_10pct
   * - R11
     - Rounding stored samples against a fractional baseline gives a
       correlated error of up to 0.44% of a corner photopeak, and signed
       storage clips pulses above +2047.
     - medium
     - Samples are stored in offset binary, and ``(baseline - 2048) x SUMH``
       is subtracted per lane after the MACs.
     - accuracy check of make test against the double-precision model, on the
       vectors of top_main_one_import and top_rated_load
   * - R12
     - With WINDOW = 16, a group open at T0 and a tag due at T0 + 5, a merge
       watermark at T0 + 12 releases the tag before the pair stamped T0.
     - high
     - Each comparator writes its pair before the closing watermark and
       passes a watermark held down to the open time of an open group.
     - coinc_tag_window, coinc_window16, top_time_tags
   * - R13
     - Events of two blocks on consecutive clocks, both on selected
       crystals, make the second spectrum read meet the first write on the
       single-port RAM.
     - medium
     - Each update takes two clocks through an 8-entry FIFO with forwarding.
       An update that finds the FIFO full is dropped and counted.
     - top_histograms (bins against the model, shortfall equal to HIST_DROP),
       and in the histogram testbench hist_burst (a burst on one bin),
       hist_halves (both bins of one word) and hist_random (bursts past the
       update FIFO, each drop flagged in its own clock).
   * - R14
     - For singles in sectors 0, 8 and 9 with pair 0-8 owned elsewhere, one
       instance discards the sector 8 single and pairs the other two, so one
       single sits in two pairs.
     - high
     - Every enabled import joins the group and only owned pairs are emitted.
       The remaining overlap between instances is a documented property of
       partitioning by sector pair.
     - top_four_instances (shared singles reported), top_import_ownership,
       coinc_triple, top_triple_no_partner
   * - R15
     - The queue budget counted service time only, while every trigger also
       waits 128 clocks for its window.
     - medium
     - The budget is restated as about 5e-8 full-queue probability per
       trigger at rated load, rising at offset 63.
     - pe_queue_full (drop on a full queue). The queue high-water mark of a
       rated-load run is not yet reported.
   * - S1
     - One photon with sums 0, 250, 700, 1000 (trigger 200, step 150) fires
       at 250, and the rises of 450 and 300 then raise two tail triggers. No
       step setting separates this from a real second photon.
     - high
     - After any trigger the step detector stays off until one strobe rises
       by no more than PILEUP_STEP.
     - top_tail_ramp (the directed ramp gives one trigger, and a second
       photon on its tail one tail trigger). Top runs also compare
       TAIL_TRIGGERS with the model on scanner pulses.
   * - S2
     - A pedestal step of 15 counts per lane puts the block sum at 60, above
       a re-arm of 40. The baselines freeze, the sum stays at 60, and the
       block never re-arms, also with RUN clear.
     - high
     - A freeze lasts at most FREEZE_MAX strobes, then the baselines track
       until the sum falls below re-arm. The freeze is ignored while RUN is
       clear, and baselines reset to 2048.0.
     - top_pedestal_step (re-arm after FREEZE_MAX with RUN set, and no
       freeze with RUN clear, both read back from the BASELINE table)
   * - S3
     - An enabled import whose far end is off never sends a beat. Its
       frontier is invalid and can never fall behind the stale bound, so it
       blocks the merge forever.
     - high
     - An invalid frontier blocks the merge for at most STALE_LIMIT periods
       after RUN rises, the import is enabled or the time is loaded, and the
       import is then stale.
     - top_import_never, xchg_merge_stale, both link models (liveness)
   * - S4
     - With PILEUP_LEN = 32, triggers at samples 100 and 40,100 compare as
       close through the 16-bit index wrap, losing about 40% of singles at
       1,000 singles/s per block.
     - high
     - Pile-up is decided when the trigger fires, from a saturating count of
       strobes since the previous trigger.
     - top_pileup_index_wrap (triggers 40,000 samples apart across the
       index wrap, about 1,000 singles/s per block), top_rated_load_long and
       top_import_silent_long (PILEUP against the model), pe_wrap
   * - S5
     - A code above the last populated bin builds to 65,536 >> 4 = 4096,
       stored as 0, so a later hit with that code is a full period early with
       no flag.
     - high
     - The built value is clamped at 4095.
     - top_cd_build_clamp (FINE read back after CD_BUILD, then a hit on
       code 100 checked in the exported single)
   * - S6
     - A general kernel with m = 32 and N = 4 passes the stale check with its
       oldest sample 500 strobes old, and its last output reads samples
       overwritten during service.
     - high
     - At start the oldest needed sample must survive the worst-case service
       time of the kernel, otherwise the record is stale.
     - pe_stale

2 Review of the Table and Gating Changes
========================================

The packing of table memories, the shared table memory module, the clock gate
per macro row and the corrections to the delayed path and the imports change
the architecture, so they were worked through in the same way before they
were merged. Findings T1 to T7 are listed below. T3 and T4 were first seen in
runs (the layout flow's power report and a unit test with the gate in use),
the others by working cases through the changed design.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 32 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - Two histogram updates land on bins 2k and 2k+1 in consecutive clocks.
       The second reads the word before the first one's write, and the first
       increment is lost.
     - high
     - The update pipeline forwards by word, not by bin, and keeps the whole
       word it wrote last.
     - hist_halves, hist_random, hist_burst, top_hist_halves
   * - T2
     - A table write of one position-map entry writes a whole word, because
       the macros have no write mask, and clears the three entries beside it.
     - high
     - A packed table write reads its word, replaces the entry and writes the
       word back, three clocks from request to answer.
     - top_table_neighbours, anger_table, hist_table_neighbour
   * - T3
     - In the idle run the sample-store macros take clock power on every edge
       although each bank is written once in eight clocks, so the pulse engine
       alone draws about as much idle power as at rated load.
     - medium
     - The RAM wrapper clocks each macro row only in the clocks that access
       it.
     - make pnr (power table)
   * - T4
     - With the exchange's gate shut, a starved import falls behind the stale
       threshold, but the threshold register stands still, so the stale mark
       waits for the next sorter watermark.
     - medium
     - A deadline of each import is compared with the ungated time and opens
       the gate.
     - xchg_merge_late_single, xchg_merge_tie_gated
   * - T5
     - Clearing DELAYED_EN with a delayed group open and singles in the delay
       FIFO and import queue discards them with no count.
     - high
     - Every discarded single is counted in DELAY_FLUSH, and the path stays
       off until the count is complete.
     - top_delayed_clear, top_delayed_clear_burst
   * - T6
     - A beat accepted in the clock before a RUN write is classified by the
       new RUN value, so it counts as an import single instead of a discard.
     - medium
     - Each import keeps the RUN value of the edge that accepts a beat.
     - top_run_edge_import, xchg_run_edge
   * - T7
     - A reset between the read and the write-back of a packed table write
       loses that write.
     - low
     - None. The same reset cuts the APB access short, so software repeats
       the write. Section 9.2 of the specification states the rule.
     - not covered

3 Review of the Power Redesign
==============================

The changes for idle power (shared store words, clock gates on the sample-rate
registers of the ingest and on the counters, and the arming of deadlines) were
worked through in the same way. Findings P1 to P5 are listed below. P3 to P5
describe failures that the design already guards against, and the table names
the tests that show the guard at the top level.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 32 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - The first idle estimate counted only the store, the ingest, the counters
       and leakage. The store change, the ingest gating and the counter gating
       save about as much at rated load as at idle, which gives about 5.9 mW
       against 19 mW, or 31%. About 3 mW of idle power had been left out,
       1.8 mW of it in pulse-engine logic and 0.7 mW in exchange logic.
     - high
     - An idle budget of 4.7 mW by part: leakage of 14 macros 1.8 mW, store
       writes with two macros clocked per strobe 0.5 mW, ingest sample-rate
       registers and sums 0.6 mW, everything else 1.5 mW. The per-instance
       power report of the idle run is used to find and cut the idle logic of
       the pulse engine and the exchange.
     - make pnr (idle and rated-load power with the per-unit table), and the
       per-instance idle report with its largest consumers listed in the
       verification document. Idle power came to 4.07 mW, within the budget,
       but rated-load power fell to 13.5 mW with it, so the ratio of 30.1%
       misses the requirement.
   * - P2
     - A deadline is loaded only when its frontier moves. After reset or a
       time-base load, with no pulses, the sorter's watermark deadline, the tag
       deadline and the snapshot deadline are never armed. No watermark or tag
       is sent, and the peers never mark the silent import stale.
     - high
     - A deadline is armed at reset release, at each time-base load, when RUN
       rises and at each event that moves it, and in no other clock.
     - top_idle_time_load (export watermark spacing, time tags and periodic
       snapshots with gating on, from reset and after a TIME_LOAD),
       top_four_silent_sector (one sector of four without a
       photon for 150 us), top_idle (100 us after RUN)
   * - P3
     - A pulse whose sum rises over several strobes raises tail triggers on its
       own rising edge if the step test asks only for a disarmed block. Under
       reject-both every such single is then lost.
     - high if unguarded
     - None needed. A tail trigger needs ``step_ready``, which is set only
       after a strobe whose rise is at most PILEUP_STEP.
     - top_slow_rise_reject_both (a rise over five strobes keeps its single, a
       photon on a tail still rejects both), top_tail_ramp
   * - P4
     - If the stale check looked only at the start, a general kernel of 32
       taps with N = 4 at rated load would start with its oldest sample still
       stored and read a replaced sample for a later output. After reset, a
       window that reaches before the first store write would read old words.
     - high if unguarded
     - None needed. The age limit is reduced by the strobes that the service
       takes, and a window that starts before the first store write since
       reset is stale.
     - top_stale_service_limit (window whole at start, stale by the service
       term, start placed from the PE_BUSY figures of the same chain),
       top_stale_after_reset (triggers four and 30 strobes after reset are
       stale, one at 31 is not), top_stale_store_wrap, pe_stale
   * - P5
     - A baseline that starts below the pedestal holds the sum above re-arm
       from reset on. The baselines freeze for good and the block never
       triggers again.
     - high if unguarded
     - None needed. Baselines reset to mid-scale, and a freeze is lifted
       after FREEZE_MAX strobes.
     - top_pedestal_from_reset (pedestal 20 codes above mid-scale from reset,
       second trigger after the freeze lifts at the reset value of
       FREEZE_MAX), top_pedestal_step

4 Review of the Later Features
==============================

The amendment for depth of interaction and inter-crystal scatter recovery was
worked through in the same way before its design started. A first draft placed
the recovery in a new unit between the sorter and the exchange, and findings
L1, L2 and L5 moved it into the sorter's release. Findings L1, L2, L3 and L5
concern scatter recovery and L4 concerns depth of interaction. The review of
the later work numbered them S1 to S5, and they are renamed here because S1 to
S6 are taken in section 1. They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 32 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - A train of unpaired partials from one block, one every 200 clocks
       and nothing else: with a recovery stage behind the sorter, every
       partial restarts the sorter's watermark interval and is then
       dropped, so neither the export nor the local merge sees a beat while
       the train lasts. Coincidences stop and the peers may mark the sector
       stale.
     - high
     - Every release puts one beat out. A dropped partial is replaced by a
       watermark at its time when that is later than the last beat, and the
       watermark interval restarts only when a beat leaves.
     - top_ics_unpaired_train (export beat spacing against WM_INTERVAL,
       coincidence latency within 8 us), the sorter checker's output order
       assertion
   * - L2
     - ICS_WINDOW = 1 with the opener at 1000.5 periods and the partner at
       1000.6: a close timer armed at the window end plus SORT_LATENCY fires
       before the partner leaves the sorter, so no pair is ever recovered at
       that setting.
     - high
     - The join is made at the sorter's release between the two oldest
       entries, with no timer. SORT_LATENCY must exceed the latency to the
       sorter by ICS_WINDOW periods, so the partner is in the buffer when
       the opener is released.
     - top_ics_windows (every ICS_WINDOW from 1 to 4, equal times, the
       window end, both members due in one clock), top_ics_rated_load, the
       join proof in formal/brg_sort.sby
   * - L3
     - ICS_EN cleared while running with partials in the sorter: a stage
       that passes beats through while the enable is clear lets them leave
       as singles below E_LOW, which are exported and paired, and a held
       opener gets no outcome.
     - medium
     - The sorter treats each entry by its partial flag whatever ICS_EN
       says. ICS_EN acts only on the marking in brg_energy.
     - top_ics_enable_clear (no single below E_LOW on the export or in list
       mode, every partial recovered or unpaired, the counts balance)
   * - L5
     - A recovery stage in the stream loads its stage register on every idle
       watermark, even with recovery off, against the rule that a later
       feature adds no register that loads at idle.
     - low
     - No stage is added. The pair check in the sorter is reloaded only in
       the clock after the two oldest entries change.
     - top_ics_idle_gate (the sorter's gate-enable count in the idle run is
       the same with ICS_EN set and clear)
   * - L4
     - The layer format was first given as "bit 8 of each energy field",
       which does not exist in an 8-bit field, so the model and the RTL
       would pick different bits. A write of LM_DOI while running would
       also change the word format at an unmarked word.
     - medium
     - The layer is the top bit of each energy field (word bits 15 and 7),
       and bits 6:0 hold ``min(E >> (LM_ESHIFT + 1), 127)``. LM_DOI takes
       effect only when RUN rises, and each time tag carries the format in
       use in payload bit 56.
     - top_doi_format_switch (LM_DOI written while running, words and time
       tags around a stop and restart in both formats),
       top_doi_single_layer, top_doi_rated_load

5 Review of Live Time
=====================

The amendment for per-crystal live time (aligned frames, dead strobes per
block, per-crystal singles in a new brg_live unit) was worked through against
the requirements and the whole plan before its design started. The review
numbered its findings T1 to T7, and they are renamed F1 to F7 here because T1
to T7 are taken in section 2. They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 32 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - RUN falls in even frame k and rises again in even frame k + 2. No
       merged beat ever ends frame k, so its counts stay in the even half
       and the ingest adds frame k + 2's dead strobes to them. A time-base
       load in the pause loses frame k. A write of LT_LOG2 while running, or
       a merged stream lagging by more than a frame, mixes frames the same
       way.
     - high
     - A frame also ends when RUN has fallen and the stream has drained, and
       UNIT_IDLE[11] stays clear until its sweep ends. LT_EN and LT_LOG2 are
       taken when a measurement opens. LT_LOG2 starts at 18, so the shortest
       frame exceeds SORT_LATENCY plus STALE_LIMIT.
     - top_lt_restart_same_parity, top_lt_latency_limits, top_lt_log2_write,
       the sweep-parity assertions of brg_live_checker
   * - F2
     - Power-up, or a reset in mid-sweep: the count RAM holds random or old
       counts, which the next frames of each parity report as singles.
     - high
     - After reset brg_live writes every word to zero with UNIT_IDLE[11]
       clear and the measurement held off, and reset clears the dead counts.
     - top_lt_reset_mid_sweep, top_lt_run_in_clearing, live_clear_pass,
       live_random_reset, live_random_reset_state
   * - F3
     - A sweep pushes about 1,033 words in about 4,100 clocks in every
       instance at once. With a slow list-mode consumer the output FIFO stays
       full for about 10 us and most prompt words are dropped. Pair words
       without an index put every count after a dropped word on the wrong
       crystal.
     - high
     - Live words enter the output FIFO only below half full and after every
       other kind. Each pair word carries its pair index and zero pairs are
       skipped. A sweep still held at its deadline drops the rest and counts
       it in LM_DROP_LIVE and in the trailer.
     - top_lt_slow_consumer, top_lt_stalled_consumer, top_lt_deadline,
       live_random_deadline, the list-mode checker's admission assertions
   * - F4
     - Every frame sweeps all 2,048 words and writes 1,033 words even at
       idle, which clocks the macro and loads brg_live and brg_lm at idle.
     - medium
     - A dirty bit per group of 32 words and parity. Clean groups are
       neither read nor written, so an idle frame writes its header, dead
       words and trailer only.
     - top_lt_idle, and the idle power figure of make pnr
   * - F5
     - RUN rises three quarters into a frame, and the formula
       ``2^(LT_LOG2 - 2) - dead`` gives a rate four times too low for every
       run's first and last frame.
     - medium
     - The trailer gives the measured span, the clocks of the frame in which
       RUN was set, and live strobes are the span over four less the dead
       strobes.
     - top_lt_run_edges, top_lt_stop_sweep, top_lt_rise_in_sweep,
       top_lt_fall_while_waiting, live_random_edges
   * - F6
     - At LT_LOG2 = 30 a block dead for the whole frame has 2^28 dead
       strobes, and a 28-bit count wraps to zero.
     - low
     - Dead counts are 29 bits.
     - top_lt_retrigger, top_lt_retrigger_reject_both, live_dead_limit
   * - F7
     - A recovered scatter single needed both blocks to be live but is
       corrected by one block's live time, about a 3% bias for edge crystals
       at rated load with reject-both.
     - low
     - Stated as a limit in section 8.12.2 of the specification.
       ICS_RECOVERED gives the number of recovered singles.
     - none beyond top_lt_ics, which checks that a recovered single is
       counted once at its own crystal

6 Review of List-Mode Compression
=================================

The amendment for list-mode compression (variable-length records packed into
64-bit words by a packer in brg_lm) was worked through against the
requirements and the whole plan before its design started. Its findings C1 to
C5 are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 32 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - The plan's figures did not hold as first stated. A lossless record is
       55 bits (0.90 words at perfect packing), 57 in the layer format, and
       41 bits in the reduced setting with a 12-bit TOF code, over the 0.65
       figure. At a low rate the flush timeout pads almost every word. The
       longest record is 63 bits, not 64.
     - high
     - The figures are for the standard format at rated load with a 435 to
       650 keV window, and the reduced one uses LM_TOF_SHORT = 8. The layer
       format and low rates are reported without a target. The longest
       record is 63 bits in both formats.
     - top_pack_rated_lossless, top_pack_rated_reduced and
       top_pack_rated_layer report the words per coincidence (both targets
       missed, see the README known issues); top_pack_word_end places a
       record ending exactly at a word end and a 63-bit record at the last
       payload bit; top_pack_flush_timeout reports a low rate
   * - C2
     - RUN falls, LM_TOF_SHORT is rewritten and RUN rises before the streams
       drain. New records are appended to a partial word of the old code, so
       a decoder misreads everything up to the next start flag. A stalled
       consumer drops the format word, and the run cannot be decoded.
     - high
     - Every RUN rise flushes the partial word before the format word.
       Packed words and the format word are never dropped and wait for room,
       and records and tag markers are dropped at their stages instead. Time
       tags carry the packed flag.
     - top_pack_restart_settings, top_pack_stall_rise, lm_random_run_edges,
       lm_random_stalls, the list-mode checker's no-drop assertions
   * - C3
     - A prompt pair is in the packer's stages when the watermark that closed
       its group releases a time tag, and the partial word is empty, so the
       tag is written first and the pair after it, against the prompt order.
     - high
     - Time and gating tags enter the packer in the prompt order as markers.
       When a marker reaches the partial word the packer flushes, and the tag
       follows.
     - top_pack_tag_order (random order of records against time and gating
       tags), top_pack_tag_empty_flush, lm_random_backlog, the packer
       checker's marker-order assertion
   * - C4
     - Reset while a record straddles two words. After the next RUN rise a
       decoder that concatenates payloads completes the old record with the
       first bits of the new run.
     - medium
     - A start flag that arrives while a record is incomplete marks a break,
       and the record is discarded. A reset loses the partial word and the
       packer's records, as the specification states.
     - top_pack_reset_mid_record (with an access in the first clock after
       reset), lm_random_reset
   * - C5
     - SECTOR_ID is written during a run. Plain words show the new sector,
       while the decoder restores records with the sector of the format word,
       and where the order of A and B flips, energies, layers and the TOF sign
       attach to the wrong crystals.
     - medium
     - SECTOR_ID can be written only while STATUS.IDLE is set, and otherwise
       the write ends with PSLVERR. The packer latches it at the RUN rise.
     - top_pack_sector_write, csr_sector_id

7 Review of Singles-Rate Randoms
================================

The amendment for singles-rate randoms (per block pair estimates from singles
counted in brg_live frames) was worked through against the requirements and
the whole plan, with a small simulation of the window rules, before its design
started. Its findings N1 to N5 are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 32 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - A randoms-only run at the planned rate limit. Windows that do not
       extend, one pair per group and pairs formed with imports that are not
       owned make the delayed count about ``1 - 1.2 lambda W`` of ``R`` (0.68
       at ``lambda W = 0.355``), so a test of the sum of ``R`` against the
       delayed count fails on a correct design.
     - high
     - ``R`` is defined as the pairs less than WINDOW apart before the
       comparators' losses, and the specification states the shortfall of
       the delayed count.
     - top_rs_statistical (each frame's sum of ``R`` against the model's
       count of stimulus pairs, the delayed ratio printed)
   * - N2
     - LT_LOG2 = 30 and RUN rising 1 ms before the frame end. With 8 fraction
       bits ``R = 0.48`` is floored to 0, and the software correction for the
       short span keeps it 0, so at 10% load every frame reads about 23% low.
     - high
     - ``R`` is written as a floating value with a 32-bit mantissa, so the
       division by the frame length is exact and small estimates keep their
       precision.
     - top_rs_cut_log18, top_rs_cut_log30, live_rs_truncate,
       live_random_rs_window16_l21
   * - N3
     - WINDOW is rewritten after RUN falls but before the last frame's sweep,
       and that frame's estimates use the new window.
     - high
     - WINDOW is taken at the RUN rise that opens the measurement, kept until
       its last sweep has ended, and carried in every frame header.
     - top_rs_window_writes (WINDOW 1 and 16, a write between runs),
       live_random_rs_writes, live_random_rs_window1
   * - N4
     - RUN rises during the last sweep of a run, and new singles increment
       the parity under sweep, so they are reported in the old record or
       zeroed. Reset leaves old or unknown values in the counts.
     - high
     - The counts follow the crystal counts' measurement rules, so an
       opening waits for the earlier sweep and no single of one run is
       counted in another's frame. Reset clears the counts.
     - top_rs_rise_in_sweep, top_rs_reset_mid_frame (with an access in
       the first clock after reset), top_rs_random_state,
       live_rs_wait, live_random_rs_reset, live_random_rs_reset_state
   * - N5
     - A stalled consumer holds the sweep to its deadline, which cuts 300 of
       512 estimate words. Only LM_DROP_LIVE counts them, and software reads
       the missing words as zero counts.
     - medium
     - A randoms trailer before the frame trailer counts the estimate words
       written and lost. The test of this case also showed that, past a
       deadline, the drop tag of each dropped word held the output FIFO at
       half full, so every later word of the sweep and both trailers were
       lost after the consumer returned. Past a deadline, a drop tag now
       waits while live words are staged (specification section 8.10).
     - top_rs_deadline, live_rs_deadline, live_random_rs_deadline

8 Review of Time-Walk Correction
================================

The amendment for time-walk correction (a per-block curve of the Anger sum,
applied in brg_match) was worked through against the requirements and the
whole plan before its design started. Its findings W1 to W5 are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 32 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - A 32-bin step table with WALK_BASE 4,096 and WALK_SHIFT 10. The
       double-precision model computes S = 20,480.3 (bin 16) where the
       block's truncated lanes give 20,479 (bin 15). Neighbouring entries
       differ by about 13 ps near 511 keV and 80 ps for a 150 keV partial,
       so every single near a bin edge misses the 1 LSB timestamp target.
     - high
     - A continuous piecewise-linear curve of 16 segments per block, each
       word a start value W and a rise D, with
       ``WALK = W[k] + ((D[k] * f) >> WALK_SHIFT)`` and one 16 x 15 multiply
       in a stage of its own. The steps are gone, but the test of this fix
       showed that the slope still turns the sum's truncation and the floor
       into more than 1 LSB where a curve is steep, so the target was still
       missed there until the arithmetic of finding W6.
     - top_walk_accuracy (singles on both sides of every inner segment
       edge, strict in the double-precision check),
       match_walk_random_1 to 3
   * - W2
     - RUN falls and rises six clocks later with WALK_EN newly set. Queued
       triggers reach brg_match after the rise and are corrected, while
       singles of the same times already past the matcher are not, so mixed
       pairs carry a wrong TOF under a format word that says corrected.
     - medium
     - WALK_EN and the table change only while STATUS.IDLE is set: a
       WALK_CTRL write at any other time ends with PSLVERR and changes
       nothing, and tables load only while idle. The format word carries
       WALK_EN in bit 54.
     - top_walk_registers, top_walk_back_to_back, csr_walk_ctrl,
       csr_walk_table, lm_random_walk
   * - W3
     - The macro threshold was written as "over 4,096 bits" in one place
       and "at 4,096 bits" in another, so a table of exactly 4,096 bits
       could become a 16th macro.
     - low
     - brg_ram_sp keeps arrays of up to 4,096 bits in flops with load
       enables, so the 4,096-bit segment array stays in flops. Arrays of
       4,097 to 16,384 bits (COEF and FINE) sit in flops behind write gates
       of their own, and only larger arrays are tiled from macros.
     - ``make pnr``: 13 macros, both power figures restated (verification
       section 5.5)
   * - W4
     - One WALK_BASE and WALK_SHIFT for eight blocks. A block whose kernel
       output shift is two larger has a sum four times smaller, and
       everything it sees below about 420 keV falls in the first bin.
     - low
     - A descriptor (WALK_BASE, WALK_SHIFT) per block, at table addresses
       128 + block.
     - top_walk_kernel_shift
   * - W5
     - A pair of a local single from an instance with WALK_EN set and a
       remote single from one with it clear has a half-corrected TOF.
     - low
     - Stated as a system rule (specification section 8.6.1): every
       instance of a scanner uses the same setting. No link bit is added.
     - top_four_instances_walk (every instance with WALK_EN set)

9 Review of the Time-Walk Arithmetic
====================================

Release 1.7 missed the 1 LSB timestamp target with WALK_EN set (1.98 LSB in
the accuracy check), because the correction floored its slope term, used a
sum of four floored lanes and rounded twice at 1/4096 of a period. The revised
arithmetic (a walk sum with eight fraction bits per lane, 16-bit fine tables,
the correction in sixteenths of an LSB and one rounding of the timestamp) was
reviewed by one reader against the requirements and the whole plan before its
design started. Its findings W6 to W10 are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 32 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W6
     - With four fraction bits per lane the sum is within 1/8 of a unit, and
       the bound was first called exact by construction. WALK_SHIFT 0,
       D = -8, four lanes of exactly 1000: the centring constant alone moves
       S by 1/8 unit, 1 LSB at that rise, and the timestamp misses by
       1.5 LSB. A walk of 1 ns at S = 100 on a / sqrt(S) rises about 7.4 LSB
       per unit. A table with a step between segments misses by the step
       near an edge.
     - high
     - Eight fraction bits per lane, so the walk sum lies within 1/128 of a
       unit. The bound (1/2 + 1/16 + 1/32 + rise / 128 LSB) is stated for
       continuous curves rising at most 48 LSB per unit of S, and the
       specification gives both conditions (section 8.6.1).
     - top_walk_accuracy (a block whose lowest segment rises at least
       7 LSB per unit of S, and exact lanes at WALK_SHIFT 0 with D = -8,
       strict at 1 LSB in the double-precision check), pe_fraction,
       match_walk_random_1 to 3
   * - W7
     - TOF = (t_A - t_B) >>> 1 spends up to 1/2 LSB on its floor. Two
       corrected singles at 0.69 LSB in opposite directions give a TOF
       1.09 LSB off although both timestamps meet their bound.
     - medium
     - TOF is no longer claimed within 1 LSB by construction with WALK_EN
       set. The accuracy check keeps TOF strict and lists an over with its
       count and the two timestamps' errors. With WALK_EN clear the tests
       load the fine table so that every timestamp equals its release 1.7
       value, which keeps the TOF bound of 1 LSB.
     - top_walk_accuracy (TOF with WALK_EN set), the vector files of
       top_main_one_import, top_rated_load and top_doi_rated_load (WALK_EN
       clear, figures of release 1.7)
   * - W8
     - "With WALK_EN clear the walk stages do not load": if the sum with
       SKEW were a walk-stage register without reset, a random initial
       state would offset every single by the stale value.
     - medium
     - SKEW loads for every matched event, and WALK16 enters the sum as 0
       for any record that is not a walk record.
     - top_walk_off_random_state, top_walk_off_random_match,
       match_walk_random_state, match_walk_random_state_walk, and the walk
       proof (WALK16 zero with WALK_EN clear from any start state)
   * - W9
     - The 16-bit fine table changes table 5: a release 1.7 value of 2048
       now reads as 1/32 of a period, silently. The memory table still said
       12 bits, and only brg_match and brg_energy were named for layout
       although brg_tdc, brg_pulse_eng and brg_anger also change. At
       CD_LOG2 12, floor(bin / 2) moves an odd bin's centre by 1/2 LSB.
     - medium
     - Table 5 keeps its id with a 16-bit entry, and the specification, the
       header, the read-back and every test that loads it change with it
       (departure 30). The fine tables are 8 x 128 x 16 bits in one
       2048 x 39 macro. CD_BUILD writes the exact bin centre,
       round((2 x sum below + bin) x 2^15 / 2^CD_LOG2). Layout and power
       are restated for all five units.
     - top_fine_table, top_cd_build_clamp, tdc_fine, tdc_build,
       csr_header, ``make pnr`` (15 macros, all five units laid out again)
   * - W10
     - A recovered scatter single takes the earlier of two jittered,
       corrected times, so its residual has a mean near -sigma / sqrt(pi)
       (about 83 LSB at sigma = 100 ps), far outside three standard errors
       of a segment mean.
     - low
     - The residual test compares a recovered single with the model's
       earlier of the two true times, or leaves recovered singles out of
       the segment means.
     - top_walk_residual (recovered singles and their two hits left
       out of the segment means)
