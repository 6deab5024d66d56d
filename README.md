# Baringo-CP

Baringo-CP is the coincidence processor of one ring sector of a time-of-flight
PET scanner, written in SystemVerilog for ASAP7 at one 360 MHz clock. It takes
32 Anger-logic ADC lanes from eight detector blocks and a TDC hit stream, forms
singles with a crystal address, a calibrated energy and a 56-bit timestamp,
exchanges them with up to eight opposing sectors over 128-bit AXI4-Stream
links, forms prompt and delayed coincidences with an earliest-winner policy and
writes 64-bit list-mode words. Software sees APB4 registers (`sw/brg_regs.h`).
This is release 1.8 of the block, and the VERSION register reads 0x00000108.

The specification is `doc/interface.rst`, the verification plan and its
results are in `doc/verification.rst`, and the design review findings and
their tests are in `doc/design_review.rst`.

## 1 Block Diagram

The units and the main data paths between them are shown below.

```
 adc_data[32x12] ──► brg_adc_ingest ──► brg_pulse_eng ──► brg_anger ──► brg_energy ─┐
 adc_strobe          baselines,         banked store,      ratios,       gain,       │
                     triggers           pre-added FIR      crystal map   window,     │
                                                                         histograms  ▼
 tdc_word ─────────► brg_tdc ───────────────────────────────────────────────► brg_match
                     coarse extension, fine tables                    join, skew, walk
                                                                                 │
            m_exp_* ◄──┐                                                         ▼
 s_imp_*[8] ──────► brg_xchg ◄──────────────────────────────────────────── brg_sort
                     export, imports, tournament merge                   ordered buffer
                        │
                        ├─────────────► brg_live ◄──── dead strobes from brg_adc_ingest
                        │               live time per block and crystal
                        ▼                  │
                     brg_coinc ──────► brg_lm ──────► m_lm_*
                     prompt and        list-mode words, tags,
                     delayed windows   snapshots, drop tags, live-time words,
                                       record packer

 APB4 ◄──► brg_csr: registers, counters, table window, time base, clock gates, irq
```

## 2 Features

- 32 lanes of 12 bits at 90 MS/s, per-lane baselines frozen during pulses,
  block triggers with re-arm and tail pile-up triggers.
- Pulse engine with a 512-sample store per block in even and odd single-port
  banks shared by the eight blocks, a 16-entry trigger queue, sixteen kernel
  slots of up to 32 taps (general, symmetric, antisymmetric), a two-ended
  address generator with a pre-adder, four MAC lanes, peak pick, baseline
  correction, and keep-first or reject-both pile-up policies.
- Anger ratios through a seeded Newton-Raphson reciprocal, a 64 x 64 position
  map per block, per-crystal gain, energy window, flood histogram and 32
  crystal spectra.
- TDC coarse extension to 44 bits, per-block fine tables of 16-bit fractions
  and a code-density table builder that writes each code's bin centre. Event-to-hit matching with orphan counts on both sides, and
  skew per crystal and layer.
- Time-walk correction. With WALK_CTRL.WALK_EN set, brg_match corrects the
  walk of each block's leading-edge TDC hit from the event's Anger sum, along
  a piecewise-linear curve of 16 segments per block held in table 10 (WALK).
  Since release 1.8 the sum keeps eight fraction bits per lane, the
  correction is summed with the fine fraction and SKEW in sixteenths of an
  LSB, and the timestamp is rounded once. The format word of each run carries
  WALK_EN.
- 32-entry timestamp-ordered sorter with watermark release, AXI4-Stream
  singles export and eight imports, ownership table, and a nine-input
  tournament merge with stale detection.
- Prompt and delayed window comparators with fan acceptance, earliest-winner
  pairing and TOF from timestamp subtraction. List-mode words with time tags,
  gating tags, counter snapshots, counted drops under backpressure, and a
  format word at every RUN rise that holds the settings of the run.
- Depth of interaction for two-layer staggered blocks. The position map also
  names the layer. Gain, skew and spectra are kept per crystal and layer, and
  a second coincidence word format (CTRL.LM_DOI) carries both layers.
- Inter-crystal scatter recovery (CTRL.ICS_EN). The sorter joins two partials
  of adjacent blocks within ICS_WINDOW periods, whose energies add up inside
  the window, into one single, and counts ICS_RECOVERED and ICS_UNPAIRED.
- Per-crystal live time (CTRL.LT_EN). brg_live counts the local singles of
  each crystal and the dead strobes of each block over frames of 2^LT_LOG2
  periods aligned to the time base, and writes them to list mode at each
  frame end.
- Singles-rate randoms (CTRL.RS_EN). brg_live also counts the singles of each
  local block and of each import and remote block that the instance can pair,
  and writes the expected random pairs of every pair of non-zero counts at
  each frame end.
- List-mode compression (CTRL.LM_COMPRESS). Each pair is coded as a record of
  at most 63 bits and packed into 64-bit words, lossless unless a TOF shift
  or the dropping of energies is set. Every loss is a whole record.
- A clock gate per unit and further gates on register groups, queues, FIFO
  words, imports, merge groups and counter groups, so that only the low digit
  of the time base and a few one-bit flags run on the free clock. Operand
  isolation, and single-port memories behind one wrapper that clocks each
  macro only when it is accessed and keeps tables of up to 16,384 bits in
  flops behind write gates. Standard cells of two threshold voltages.

## 3 Building and Testing

The test command, which CI runs through `.ci/run`, is

```
make lint test elab mutants coverage formal
```

`.ci/run` installs from Debian whichever of the open tools it uses is missing
(make, gawk, coreutils, python3 with NumPy, g++, Verilator with
verilator_coverage, Yosys with yosys-abc and yosys-smtbmc). slang, SymbiYosys,
eqy, Bitwuzla and Yosys with its read_slang command have no Debian package, so
they must already be installed. The run stops before any check and lists what
is missing when a tool cannot be found or installed. The tools that run each
step, and their versions, are listed in `tools/README.rst`.

The make targets are listed below.

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the synthesis file list, slang on the simulation list, waivers with reasons in `rtl/lint.vlt` |
| `test` | 423 self-checking unit and top-level tests on fixed seeds with assertions on, then the double-precision accuracy check |
| `elab` | elaboration check of the whole design for latches, combinational loops, undriven and multiply driven nets |
| `mutants` | the 50 one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the tree |
| `coverage` | every test again in Verilator with line, branch and cover-point coverage |
| `formal` | SymbiYosys proofs of `formal/` |
| `model` | the two Murphi protocol models (outside CI, about five minutes) |
| `synth` | full-size synthesis and slow-corner timing (outside CI) |
| `gls` | synthesis, then top_smoke on the netlist from unknown state, with every control output checked known from reset on (outside CI) |
| `pnr` | synthesis with the unit borders kept, layout of each unit, sign-off timing at WC and BC, timing of the assembled block from the routed units, equivalence of each routed unit, idle and rated-load power over 50 us windows, then `gls` once those pass (outside CI, 53 minutes with three layouts at once on eight cores shared with test runs) |
| `test-long` | longer runs of `dv/top/long.list` (outside CI, 8 minutes with four at once) |

The whole design is far past the 40,000-cell guide for one layout, so
`make pnr` lays out the twelve units one at a time, at full size, from one
configuration and one SDC. brg_xchg, with about 73,000 cells after layout, is
laid out whole, because its layout takes under ten minutes. The paths between
units are then timed on the assembled block, from the routed netlists and
their parasitics, with ideal wires between the units.

Tests that fail against the RTL and stay in the suite are named in
`dv/known_failures.list`, each with its reason. The RTL files are listed in
`rtl/brg_top.f` (synthesis) and `rtl/brg_sim.f` (simulation models and bound
checkers added).

## 4 Measured Results

The figures below were measured on release 1.8, and each names the make
target that measured it.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Reference kernel service (symmetric, 32 taps, N = 2) | at most 48 clocks per trigger | 42.7 clocks back to back | `test` (pe_back_to_back) |
| Pulse engine enable duty at 10% load | under 20% | core gate 7.2% at top level and 5.7% in the unit testbench, checked; queue gate 0.75% and 0.59%, retire gate 0.62% and 0.49%, each store bank's macros 16.4% and 15.6%, COEF reads 3.9% and 3.1%, write tracking gate 25.0% in both (missed), any enable of the unit 31.0% and 29.7% (missed) | `test` (top_power_10pct, pe_duty) |
| Pulse engine core enable duty, idle run | (none) | 0 of 44,130 clocks | `test` (top_idle) |
| Rated load, 500 k singles/s per block, 32 M/s over eight imports, 200 us | no late singles, no losses beyond counted pile-up | late 0, queue overflow 0, stale 0, local merge overflow 0 | `test` (top_rated_load) |
| Rated load over 2 ms | as above | 8,082 triggers and 6,735 coincidence outcomes, late 0, queue overflow 0, stale 0, local merge overflow 0 | `test-long` (top_rated_load_long) |
| Rated load with two-layer blocks and the layer format, 200 us and 2 ms | as above | late 0, queue overflow 0, stale 0, local merge overflow 0 in both, 7,981 triggers in 2 ms, 64% of photons in the front layer | `test` (top_doi_rated_load), `test-long` (top_doi_rated_load_long) |
| Scatter recovery at rated load, 30% of photons scattering into an adjacent block, 200 us | no late singles, latency within 8 us, recovered fraction reported | late 0, ICS_RECOVERED 39 and ICS_UNPAIRED 308 (both equal to the model), 39 of 228 scatter photons recovered (17%) against 53 joins in the scanner's estimate (tolerance 27), latency 4.40 us, and 4.57 us with recovery off | `test` (top_ics_rated_load, top_ics_rated_off) |
| Scatter recovery at rated load over 2 ms | as above | late 0, ICS_RECOVERED 338 (equal to the model), 338 of 2,391 scatter photons recovered (14%) against 344 joins in the scanner's estimate (tolerance 90), latency 4.64 us | `test-long` (top_ics_rated_load_long) |
| Train of unpaired partials, one every 200 clocks | export beats within WM_INTERVAL, latency within 8 us | ICS_UNPAIRED 270 of 270, widest export gap 258 clocks at WM_INTERVAL 256 (the watermark leaves two clocks after its count), latency 3.98 us | `test` (top_ics_unpaired_train) |
| Sorter gate in the idle run with ICS_EN set | the count with ICS_EN clear | 333 clocks in both runs, of 21,504 | `test` (top_ics_idle_gate) |
| Live time at rated load, LT_LOG2 = 18, block rates redrawn at each frame (200 to 800 k/s), keep-first and reject-both | every live word equal to the model, dead fraction against the Poisson figure | every header, dead, pair and trailer word equal to the model, pair-word singles plus LT_DROP equal to the local prompt outcomes, each block's dead fraction within three standard deviations plus 10% of `1 - e^(-r tau)` (keep-first) or `1 - e^(-2 r tau)` (reject-both), for example 0.2634 against 0.2581 and 0.4058 against 0.3883 at about 850 k/s and 700 k/s | `test` (top_lt_rated_keep_first, top_lt_rated_reject_both) |
| Slow list-mode consumer (4% ready) across frame ends, without and with LT_EN | no prompt word dropped for a live word | 0 prompt and 0 delayed words dropped in both runs, the same 440 prompt words, output FIFO at most 34 words during the sweep, 17 more words dropped with LT_EN under a 15 us stall, within the 32 entries that live words may hold | `test` (top_lt_slow_consumer, top_lt_stalled_consumer) |
| Sweep held by backpressure past its deadline | the rest dropped and counted, the next frame of the parity clean | LM_DROP_LIVE 0 before the deadline and 23 in all, 155 pair words written and 22 lost as the trailer says, the next frame of that parity equal to the model | `test` (top_lt_deadline) |
| Clock gating transparency, the same stimulus from reset under test_cg_en high, CG_ENABLE clear and CG_FORCE bits, changed mid-run | every port and register the same in every clock but PE_BUSY | 0 port events differ from the reference run in 3 settings of each of four runs, with the delayed comparator, live time, randoms, scatter recovery, tags, snapshots and compression drawn per seed | `test` (top_cg_transparency_1, _2, _live_1, _live_2) |
| STATUS.IDLE after RUN falls, a merge held by a lagging import and the sorter's drain watermarks, six random settings each | no export beat or list-mode word after a STATUS read with IDLE set | 0 beats and 0 words after IDLE, which set 26 to 1,264 clocks after RUN fell | `test` (top_idle_drain_merge, top_idle_drain_sorter) |
| Stale mark of an import that sent one watermark, with the merge quiet, under five gate settings, and 24 rounds of drawn limits, silent imports and RUN edges under seven | the same clock in every setting, one to six clocks after the frontier falls behind its bound | frontier behind from R+514, IMPORT_STALE[7] first read set at R+517 and irq at R+518 in all five settings, 0 of 24 rounds differ | `test` (top_cg_stale_quiet, top_cg_stale_random_1, _2) |
| Quiet stretches in which only time acts (stale deadlines, tags, snapshots, live time, the delayed window, lone events), six gate settings each | every port and register the same in every clock but PE_BUSY | 0 port events differ in 6 settings of each of four runs | `test` (top_cg_quiet_1, _2, _3, top_cg_quiet_behind) |
| STATUS.IDLE read back to back after a SNAPSHOT write, and after every command, time_sync pulse and table write with RUN clear | IDLE clear from the first read after the write until the last snapshot word, and under every rule of specification section 6.2 | first read A+2 clear, last word A+130, IDLE set again A+132; 0 reads with IDLE set inside a rule in 21,351 reads around 96 actions | `test` (top_idle_snapshot_cmd, top_idle_cmd_random_1, _2) |
| Idle run with LT_EN set, LT_LOG2 = 18, four frames | no count RAM access outside the clearing pass, brg_live's gate open only at frame ends | frames of 10 words, count RAM enabled in 0 clocks after the clearing pass, brg_live's gate open in 2,139 clocks, 2,048 of them in the clearing pass | `test` (top_lt_idle) |
| Live-time limits | a block dead for a whole frame, 2^28 dead strobes at LT_LOG2 = 30, counts stopping at 2^19 - 1, last frame swept at a stop | 65,536 dead strobes in a span of 262,144 periods, both limits exact, trailer out 3,275 clocks after RUN fell | `test` (top_lt_retrigger, live_dead_limit, live_saturate, top_lt_stop_sweep) |
| Coincidence latency from the later trigger | within 8 us | at most 4.91 us (200 us run), 4.30 us (2 ms run), 4.32 us with one import silent for 3 ms, 5.03 us and 4.29 us with two layers | `test` (top_rated_load, top_doi_rated_load), `test-long` (top_rated_load_long, top_import_silent_long, top_doi_rated_load_long) |
| Photopeak energy against the double-precision model | within 0.25% | at most 0.044% | `test` (accuracy check) |
| Crystal and layer identity | equal except within one map bin of a boundary | 0 crystal and 0 layer misses (1,939 singles in four vector files, 264 of them in layer 1) | `test` (accuracy check) |
| Timestamps and TOF differences | within 1 LSB | at most 0.50 LSB and 0.75 LSB | `test` (accuracy check) |
| Timestamps and TOF with the time-walk correction on, against the double-precision model | within 1 LSB, mean signed timestamp error within 0.1 LSB | timestamps at most 0.560 LSB over 786 walk singles (0.438 LSB in segments rising at least 7 LSB per unit of S), mean signed error +0.0125 LSB, TOF at most 0.740 LSB over 17 pairs, walk sum within 1/128 of the exact lane sum | `test` (accuracy check of top_walk_accuracy) |
| Fine tables and code-density build | 16-bit read-back, bin centres rounded half up | every FINE entry read back as written, builds at CD_LOG2 12, 16 and 24 equal to the model with 211 odd bins, 97 exact halves rounded up and 9 centres clamped at 65535 | `test` (top_fine_table, tdc_build) |
| Time-walk correction against the model | every single's timestamp equal to the model | equal for every single, with sums below the first segment and past the last, WALK_SHIFT 0 and 15, f at 0 and at its largest, negative D and a saturated sum, and WALK_EN set and clear in back-to-back runs | `test` (top_walk_corners, top_walk_back_to_back, top_walk_registers, match_walk_random_1 to 3) |
| Walk residuals against the true interaction time, photopeak and partial energies | with WALK_EN set, each populated segment's mean within the timestamp bound plus three standard errors; with it clear, the walk shows | met in every populated segment of the eight blocks, also with one block on a kernel of larger output shift and with scatter recovery on (397 recovered singles each within its allowance of the earlier of its two rendered times, and left out of the means); with WALK_EN clear each block's second segment misses its bound by 575 to 750 fraction units (0.39 to 0.51 ns) | `test` (top_walk_residual, top_walk_residual_off, top_walk_kernel_shift, top_walk_residual_ics) |
| Rated load with WALK_EN set and walk rendered | no late singles, no losses beyond counted pile-up | late 0, queue overflow 0, stale 0, local merge overflow 0, latency 4.81 us | `test` (top_walk_rated_load) |
| Merge rate | one merged single per two clocks | 2,000 singles in 4,000 clocks | `test` (xchg_merge_rate) |
| Four instances, sector pairs formed once | every pair exactly once | no pair emitted twice, 40.4% of triples over two sector pairs share a single (a property of the partitioning), 42.0% with two-layer maps, 11.4% with scatter recovery on (13 to 17 recovered singles per sector, latency at most 4.59 us), latency at most 4.32 us with WALK_EN set in every instance | `test` (top_four_instances, top_four_instances_doi, top_four_instances_ics, top_four_instances_walk) |
| Compression at rated load, lossless (LM_TOF_SHORT 12, LM_E_SHORT 5 from LM_E_BASE 33) | at most 0.93 packed words per coincidence | 0.943, missed (419 records in 395 packed words, mean record 55.7 bits, 0.913 with every word full, 27 words padded by the timeout), every record decodes to the model's word | `test` (top_pack_rated_lossless) |
| Compression at rated load, reduced (LM_TOF_SHIFT 5, LM_TOF_SHORT 8, LM_E_DROP) | at most 0.65 | 0.743, missed (303 records in 225 packed words, mean record 40.3 bits, 0.660 with every word full) | `test` (top_pack_rated_reduced) |
| Compression, layer format at rated load and a low rate | reported | 0.952 at rated load (mean record 55.7 bits), 1.044 at a low rate with LM_FLUSH 100 | `test` (top_pack_rated_layer, top_pack_flush_timeout) |
| Coincidence latency with compression on, LM_FLUSH 512 | within 8 us | at most 5.87 us (lossless), 5.86 us (reduced), 6.06 us (layer format) | `test` (top_pack_rated_*) |
| Packed stream against the plain one | equal decoded words | equal words from the same stimulus plain and packed, packed words bit for bit equal to the model's where records end at a word end and where a 63-bit record starts at the last payload bit | `test` (top_pack_plain_packed, top_pack_word_end) |
| Singles-rate randoms at rated load, LT_LOG2 = 18 | every estimate word equal to the model | every estimate word and randoms trailer equal to the model, 512 estimate words in each frame, no live word dropped | `test` (top_rs_rated, top_four_instances_rs) |
| Randoms-only run over three frames, WINDOW 8 | each frame's sum of R within three standard deviations of the stimulus pairs | 484.1 against 440 pairs in the whole frame (allowance 62.9), cut frames scaled by 2^18 / span 26.9 and 19.4 against 29 (allowance 16.2), delayed count over R 0.758 against 0.741 from 1 - 1.2 lambda W | `test` (top_rs_statistical) |
| Frames cut by RUN at LT_LOG2 = 30 | small estimates keep their precision | six estimates from 7.5e-9 to 8.9e-8 exact, R x 2^30 / span equal to 2 W N M / span | `test` (top_rs_cut_log30, top_rs_cut_log18) |
| Randoms sweep held past its deadline | the rest dropped and counted, both trailers written | 341 estimate words written and 43 lost as the randoms trailer says, LM_DROP_LIVE 43 in one drop tag after the deadline, no pair word lost | `test` (top_rs_deadline) |
| RUN toggled 24 times against a stalled consumer, packing settings changed | the stream decodes with the last rise's settings | one format word for the rises that waited together and one after, every record decoded against the model | `test` (top_pack_rise_storm, lm_random_toggles) |
| Line and branch coverage, test-plan cover points | 90% each, every cover point hit | 99.6% of line points, 99.4% of branch points, 180 of 180 cover points of the plan | `coverage` |
| Mutants | every mutant killed, at most two waived | 48 killed, 2 waived, of 50 (25 control and 25 data rows) | `mutants` |
| Formal proofs | proved, bounded depth stated | 23 of 23 pass, unbounded (induction) for the FIFO, the sorter's scatter recovery join, the live-time count store, the randoms counts (at 4-bit and 27-bit counts) and the packer's bit stream (at a 5-bit payload and at full size), bounded for sorter order and single outcome (depth 10 to 11), merge (12 to 24), window (20 to 40) and the time-walk correction (22, with the multiplier's reference product built from the unit's own operand registers) | `formal` |
| Protocol models | no error, no deadlock | both pass on release 1.6 (97 s and 121 s) | `model` |
| Full-size synthesis at the slow corner, 360 MHz | no negative slack | 323,770 cells, 97,745 flops, 640 clock gates, 13 macros (nine 2048 x 39, four 256 x 256), 42 ps to spare by the synthesis layout estimate, 291.2 ps by OpenSTA without wires, 4 register bits constant | `synth` (the same script, run by `gls`) |
| Gate-level run from unknown state | top_smoke passes, control outputs known after reset | pass, every control output known in the 8 clocks checked in reset and the 241,137 after release | `gls` |
| Unit layouts at 360 MHz, WC and BC | every net routed, no router DRC violation, no negative setup or hold slack | all 12 units pass at full size, every net routed, 0 DRC, 13 macros, worst setup slack 3.0 ps (WC, brg_csr), worst hold slack 10.7 ps (BC, brg_csr), each routed unit proved equal to its RTL | `pnr` |
| Paths between units, assembled from the routed units | no negative setup or hold slack | setup -218.7 ps (WC, brg_xchg merge valid flag into brg_csr's table window), missed; hold 125.9 ps (BC), with ideal wires between units and no top-level clock tree | `pnr` |
| Paths from and to the pins of brg_top, assembled block | no negative setup or hold slack | setup 9.5 ps (WC), hold 39.1 ps (BC) | `pnr` |
| Routed unit netlists against the RTL | proved equal | 12 of 12 proved | `pnr` |
| Idle power against rated-load power | under 25% | 26.6% (3.07 mW idle, 11.55 mW rated load, WC), missed | `pnr` |
| CI run time | half an hour | 53 minutes (coverage 1,347 s) on eight cores shared with a gate-level run and proofs of another tree, missed | `.ci/run` (the test command above) |

The layout, power and gate-level tables are in `doc/verification.rst`,
sections 4 and 5, and what was not run or reached is in its section 6.

## 5 Known Issues

The known issues are listed below, each with its reason. Behaviours that the
specification states as its rules are not listed here.

| Issue | Reason |
|---|---|
| top_pack_rated_lossless fails with 0.943 packed words per coincidence against 0.93 | the stimulus forms about 2.1 M coincidences/s, half the plan's figure, so the flush timeout pads more words (listed in `dv/known_failures.list`) |
| top_pack_rated_reduced fails with 0.743 against 0.65 | the stimulus pairs are randoms whose TOF is spread over the whole window, so the 8-bit TOF code is long for about half of them (listed in `dv/known_failures.list`) |
| The pulse engine's write tracking gate is enabled in 25.0% of clocks at 10% load, and some enable of the unit in 31.0%, against 20% (`test`, top_power_10pct) | every accepted strobe writes the store, which opens the write tracking gate and the macros of one store bank, one clock in four at any load; meeting the figure would need another store write path |
| Idle power is 26.6% of rated-load power against 25%, so `make pnr` fails (`pnr`) | the 13 macros leak 1.68 mW and the store writes take about 0.53 mW, 19% of the rated-load figure, and the gating that cut idle power cut rated-load power too (verification section 5.5) |
| In the assembled block, paths from brg_xchg's merge valid flag into brg_csr's table window registers miss setup by 218.7 ps at WC, so `make pnr` fails (`pnr`) | both units meet their own budgets (9.2 and 3.0 ps), and the path between them is longer than the two budgets allow; it was found in the last layout run and not repaired |
| The whole block has 42 ps of slack in the synthesis estimate with wires (`synth`) | a thin margin for a whole-block layout, which was not built; the estimate moved between 6 and 97 ps over earlier syntheses (verification section 6.2) |
| The randoms estimator's find-first walks and leading-zero counts are ripple chains in the source | synthesis restructures them, and brg_live meets timing with 84.8 ps to spare at WC |
| Limits of the tests, models, proofs and layouts | listed in `doc/verification.rst`, section 6 |
