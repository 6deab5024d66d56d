# Baringo-CP

Baringo-CP is the coincidence processor of one ring sector of a time-of-flight
PET scanner, written in SystemVerilog for ASAP7 at one 360 MHz clock. It takes
32 Anger-logic ADC lanes from eight detector blocks and a TDC hit stream, forms
singles with a crystal address, a calibrated energy and a 56-bit timestamp,
exchanges them with up to eight opposing sectors over 128-bit AXI4-Stream
links, forms prompt and delayed coincidences with an earliest-winner policy and
writes 64-bit list-mode words. Software sees APB4 registers (`sw/brg_regs.h`).

```
 adc_data[32x12] ──► brg_adc_ingest ──► brg_pulse_eng ──► brg_anger ──► brg_energy ─┐
 adc_strobe          baselines,         banked store,      ratios,       gain,       │
                     triggers           pre-added FIR      crystal map   window,     │
                                                                         histograms  ▼
 tdc_word ─────────► brg_tdc ───────────────────────────────────────────────► brg_match
                     coarse extension, fine tables                          join, skew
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

## Features

- 32 lanes of 12 bits at 90 MS/s, per-lane baselines frozen during pulses,
  block triggers with re-arm, tail pile-up triggers.
- Pulse engine with a 512-sample store per block in even and odd single-port
  banks, the eight blocks' words sharing each bank word, a 16-entry trigger
  queue, sixteen kernel slots of up to 32 taps
  (general, symmetric, antisymmetric), a two-ended address generator with a
  pre-adder, four MAC lanes, peak pick over up to four outputs, baseline
  correction, keep-first and reject-both pile-up policies.
- Anger ratios through a seeded Newton-Raphson reciprocal, a 64 x 64 position
  map per block, per-crystal gain, energy window, flood histogram and 32 crystal
  spectra.
- Depth of interaction for two-layer staggered blocks: the position map names
  the layer as well as the crystal, gain, skew and spectra are kept per crystal
  and layer, and the layer travels with every single, link beat and pair. A
  second list-mode word format (CTRL.LM_DOI, latched when RUN rises) carries
  both layers, and time tags say which format follows.
- TDC coarse extension to 44 bits, per-block fine tables, code-density
  histogram and table build.
- Event-to-hit matching with orphan counts on both sides, skew per crystal and
  layer.
- Time-walk correction: with WALK_CTRL.WALK_EN set, each single is corrected
  by a piecewise-linear curve of its Anger sum, with 16 segments and a base
  and shift per block (table WALK, kept in flops).
- 32-entry timestamp-ordered sorter with watermark release, AXI4-Stream singles
  export and eight imports, ownership table, nine-input tournament merge with
  stale detection.
- Inter-crystal scatter recovery: with CTRL.ICS_EN set, an event with
  ICS_E_LOW <= E < E_LOW is kept as a partial, and the sorter joins two
  partials of adjacent blocks (ICS_ADJ) within ICS_WINDOW periods whose
  energies add up inside the window into one single at its release. The
  single takes the earlier time, the summed energy and the crystal of the
  larger deposit. An unpaired partial leaves a watermark in its place, so the
  stream never falls silent, and ICS_RECOVERED and ICS_UNPAIRED count both
  outcomes.
- Per-crystal live time: with CTRL.LT_EN set, brg_live counts the local
  singles of each crystal (one 2048 x 39 RAM word per crystal, even and odd
  frames) and the dead strobes of each block, which the ingest reports under
  the pile-up policy in use, over frames of 2^LT_LOG2 periods aligned to the
  time base. At each frame end it writes a header, eight dead words, a pair
  word for every pair of crystals with a count and a trailer with the
  measured span to list mode, where live words take at most half of the
  output FIFO. Dirty bits per group of 32 words keep an idle frame off the
  RAM, and a clearing pass zeroes the RAM after reset.
- Singles-rate randoms: with CTRL.RS_EN set as a live-time measurement
  opens, brg_live also counts the singles of each local block and of each
  import and remote block that this instance could pair (owned, accepted by
  FAN), 2 x 72 saturating 27-bit counts in flops. At each frame's sweep a
  pipelined estimator, brg_live_randoms, writes for every pair of non-zero
  counts the expected number of random pairs ``R = 2 W N_b M_jk / 2^LT_LOG2``
  as a 32-bit mantissa and an exponent, followed by a randoms trailer with
  the words written and lost. WINDOW is taken at the opening and carried in
  every frame header.
- Prompt and delayed window comparators with fan acceptance and
  earliest-winner pairing, TOF from timestamp subtraction.
- List-mode words with time tags, gating tags, counter snapshots and counted
  drops under backpressure, and a format word at every RUN rise that holds
  the settings of the run.
- List-mode compression: with CTRL.LM_COMPRESS set, brg_lm codes each prompt
  and delayed pair as a record of at most 63 bits (local crystal, remote
  address, TOF and energies in short or long codes, the sector implied by
  SECTOR_ID) and a pipelined packer, brg_lm_pack, packs the records into
  64-bit words with a start flag. It is lossless unless a TOF shift or the
  dropping of energies is set. Tags pass the packer as markers, so the prompt
  order holds, and a partial word is flushed at a tag, at a timeout
  (LM_FLUSH), at each RUN rise and when the streams have drained. Packed
  words, tag words and format words are never dropped, so every loss is a
  whole record. The packer adds no macro and loads only on records.
- A clock gate per unit and further gates on the sample-rate register groups,
  queues, FIFOs, imports, merge groups and counter groups, so that only the
  time base counts on the free clock. Operand isolation, single-port memories
  behind one wrapper that tiles from the fewest macros and clocks each macro
  only when it is accessed, and table entries packed into macro words behind
  one shared table memory module.

The specification is `doc/interface.rst`. The design review findings and their
tests are in `doc/design_review.rst`.

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make lint test elab mutants coverage formal
```

`.ci/run` installs from Debian whichever of the open tools it uses is missing
(make, gawk, coreutils, python3 with NumPy, g++, Verilator with
verilator_coverage, Yosys with yosys-abc and yosys-smtbmc). slang, SymbiYosys,
eqy, Bitwuzla and Yosys with its read_slang command have no Debian package, so
they must already be installed. The run stops before any check and lists what
is missing when a tool cannot be found or installed.

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the synthesis file list, slang on the simulation list; waivers with reasons in `rtl/lint.vlt` |
| `test` | 348 self-checking unit and top-level tests on fixed seeds with assertions on, then the double-precision accuracy check |
| `elab` | elaboration check of the whole design for latches, combinational loops, undriven and multiply driven nets |
| `mutants` | the 42 one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the tree |
| `coverage` | every test again in Verilator with line, branch and cover-point coverage |
| `formal` | SymbiYosys proofs of `formal/` |
| `model` | the two Murphi protocol models (outside CI, about five minutes) |
| `synth` | full-size synthesis and slow-corner timing (outside CI) |
| `gls` | synthesis, then top_smoke on the netlist from unknown state, with every control output checked known from reset on (outside CI) |
| `pnr` | synthesis with the unit borders kept, layout of each unit, sign-off timing at WC and BC, equivalence of each routed unit, idle and rated-load power over 50 us windows, then `gls` once those pass (outside CI, 27 minutes with three layouts at once on an otherwise free machine, 51 to 63 minutes on a shared one) |
| `test-long` | longer runs of `dv/top/long.list` (outside CI, 8 minutes with four at once) |

Tests that fail against the RTL and stay in the suite are named in
`dv/known_failures.list`, each with its reason. It holds the two rated-load
compression tests, which miss the plan's packed-words figures (see the known
issues). The tools
that run each step, and their versions, are listed in `tools/README.rst`. The
RTL files are listed in `rtl/brg_top.f` (synthesis) and `rtl/brg_sim.f`
(simulation models and bound checkers added).

## Measured results

Each figure below names the make target that measured it.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Reference kernel service (symmetric, 32 taps, N = 2) | at most 48 clocks per trigger | 42.7 clocks back to back | `test` (pe_back_to_back) |
| Pulse engine core enable duty at 10% load | under 20% | 6.0% at top level, 5.7% in the unit testbench | `test` (top_power_10pct, pe_duty) |
| Pulse engine core enable duty, idle run | (none) | 0 of 44,130 clocks | `test` (top_idle) |
| Rated load, 500 k singles/s per block, 32 M/s over eight imports, 200 us | no late singles, no losses beyond counted pile-up | late 0, queue overflow 0, stale 0, local merge overflow 0 | `test` (top_rated_load) |
| Rated load over 2 ms | as above | 8,082 triggers, 6,735 coincidence outcomes; late 0, queue overflow 0, stale 0, local merge overflow 0 | `test-long` (top_rated_load_long) |
| Scatter recovery at rated load over 2 ms | as above, recovered fraction reported | late 0; ICS_RECOVERED 338, equal to the model; 338 of 2,391 scatter photons recovered (14%), against 344 joins that the scanner's estimate leaves after pile-up (tolerance 90); latency 4.64 us | `test-long` (top_ics_rated_load_long) |
| Rated load with two-layer blocks and the layer format, 200 us and 2 ms | as above | late 0, queue overflow 0, stale 0, local merge overflow 0 in both; 7,981 triggers in 2 ms, 64% of photons in the front layer | `test` (top_doi_rated_load), `test-long` (top_doi_rated_load_long) |
| Scatter recovery at rated load, 30% of photons scattering into an adjacent block, 200 us | no late singles, latency within 8 us, recovered fraction reported against the scanner model | late 0; ICS_RECOVERED 40 and ICS_UNPAIRED 294, both equal to the model; 40 of 231 scatter photons recovered (17%), against 56 joins that the scanner's estimate leaves after pile-up (tolerance 28); latency 4.40 us, and 4.57 us with recovery off | `test` (top_ics_rated_load, top_ics_rated_off) |
| Train of unpaired partials, one every 200 clocks | export beats within WM_INTERVAL, latency within 8 us | ICS_UNPAIRED 270 of 270; widest export gap 258 clocks at WM_INTERVAL 256, the watermark leaving two clocks after its count; latency 3.98 us | `test` (top_ics_unpaired_train) |
| Sorter gate in the idle run with ICS_EN set | the count with ICS_EN clear | 333 clocks in both runs, of 21,504 | `test` (top_ics_idle_gate) |
| Live time at rated load, LT_LOG2 = 18, block rates redrawn at each frame (200 to 800 k/s), keep-first and reject-both | every live word equal to the model, dead fraction against the Poisson figure | every header, dead, pair and trailer word equal to the model; pair-word singles plus LT_DROP equal to the local prompt outcomes; each block's dead fraction within three standard deviations plus 10% of `1 - e^(-r tau)` (keep-first) or `1 - e^(-2 r tau)` (reject-both), for example 0.2634 against 0.2581 and 0.4058 against 0.3883 at about 850 k/s and 700 k/s | `test` (top_lt_rated_keep_first, top_lt_rated_reject_both) |
| Slow list-mode consumer (4% ready) across frame ends, the same stimulus without and with LT_EN | no prompt word dropped for a live word | 0 prompt and 0 delayed words dropped in both runs, the same 440 prompt words; output FIFO at most 34 words during the sweep. With a 15 us stall during the sweep, 17 more prompt and delayed words dropped with LT_EN, within the 32 entries that live words may hold | `test` (top_lt_slow_consumer, top_lt_stalled_consumer) |
| Sweep held by backpressure past its deadline | the rest dropped and counted, the next frame of the parity clean | LM_DROP_LIVE 0 before the deadline and 24 in all; the frame wrote 154 pair words and lost 23, as its trailer says; the next frame of that parity equal to the model | `test` (top_lt_deadline) |
| Idle run with LT_EN set, LT_LOG2 = 18, four frames | no count RAM access outside the clearing pass, brg_live's gate open only at frame ends | frames of 10 words; the count RAM enabled in 0 clocks after the clearing pass; brg_live's gate open in 2,139 clocks of the test, 2,048 of them in the clearing pass | `test` (top_lt_idle) |
| A block retriggering throughout a frame | dead for the whole frame | 65,536 dead strobes in a span of 262,144 periods | `test` (top_lt_retrigger) |
| Dead-count limit and saturation | 2^28 dead strobes at LT_LOG2 = 30 reported, counts stop at 2^19 - 1 | both exact in the unit testbench | `test` (live_dead_limit, live_saturate) |
| Stop with LT_EN set | last frame swept at once | its trailer left the block 3,275 clocks after RUN fell | `test` (top_lt_stop_sweep) |
| Coincidence latency from the later trigger | within 8 us | at most 4.91 us (200 us run), 4.30 us (2 ms run), 4.32 us with one import silent for 3 ms; with two layers 5.03 us (200 us) and 4.29 us (2 ms) | `test` (top_rated_load, top_doi_rated_load), `test-long` (top_rated_load_long, top_import_silent_long, top_doi_rated_load_long) |
| Photopeak energy against the double-precision model | within 0.25% | at most 0.027% | `test` (accuracy check) |
| Crystal and layer identity | equal except within one map bin of a boundary | 0 crystal and 0 layer misses (1,420 singles, 258 of them in layer 1) | `test` (accuracy check) |
| Timestamps and TOF differences | within 1 LSB | at most 0.50 LSB and 0.75 LSB | `test` (accuracy check) |
| Merge rate | one merged single per two clocks | 2,000 singles in 4,000 clocks | `test` (xchg_merge_rate) |
| Four instances, sector pairs formed once | every pair exactly once | no pair emitted twice; 38.2% of triples over two sector pairs share a single (a property of the partitioning), 33.3% with two-layer maps, 8.8% with scatter recovery on (13 to 18 recovered singles per sector, latency at most 4.29 us) | `test` (top_four_instances, top_four_instances_doi, top_four_instances_ics) |
| List-mode compression at rated load, 435 to 650 keV, lossless (LM_TOF_SHORT 12, LM_E_SHORT 5 from LM_E_BASE 33) | at most 0.93 packed words per coincidence | 0.943, missed (419 records in 395 packed words; mean record 55.7 bits, 0.913 with every word full; 27 words padded by the timeout); every record decodes to the model's word | `test` (top_pack_rated_lossless, a listed known failure) |
| List-mode compression at rated load, reduced (LM_TOF_SHIFT 5, LM_TOF_SHORT 8, LM_E_DROP) | at most 0.65 | 0.743, missed (303 records in 225 packed words; mean record 40.3 bits, 0.660 with every word full) | `test` (top_pack_rated_reduced, a listed known failure) |
| List-mode compression, layer format at rated load and a low rate | reported | 0.952 at rated load (mean record 55.7 bits); 1.044 at a low rate with LM_FLUSH 100 | `test` (top_pack_rated_layer, top_pack_flush_timeout) |
| Coincidence latency with compression on | within 8 us | at most 5.87 us (lossless), 5.86 us (reduced), 6.06 us (layer format), LM_FLUSH 512 | `test` (top_pack_rated_*) |
| Packed stream against the plain one | equal decoded words | the same stimulus plain and packed gives equal words; packed words bit for bit equal to the model's where records end at a word end and a 63-bit record starts at the last payload bit | `test` (top_pack_plain_packed, top_pack_word_end) |
| Singles-rate randoms at rated load, LT_LOG2 = 18 | every estimate word equal to the model | every estimate word and randoms trailer equal to the model, 512 estimate words in each frame, no live word dropped | `test` (top_rs_rated, top_four_instances_rs) |
| Randoms-only run over three frames, WINDOW 8 | each frame's sum of R within three standard deviations of the stimulus pairs it estimates, delayed ratio reported | 484.1 against 440 pairs in the whole frame (allowance 62.9); cut frames scaled by 2^18 / span 26.9 and 19.4 against 29 (allowance 16.2); delayed count over R 0.758, against 0.741 from 1 - 1.2 lambda W | `test` (top_rs_statistical) |
| Frames cut by RUN at LT_LOG2 = 30 | small estimates keep their precision | six estimates from 7.5e-9 to 8.9e-8 exact, R x 2^30 / span equal to 2 W N M / span | `test` (top_rs_cut_log30, top_rs_cut_log18) |
| Randoms sweep held past its deadline | the rest dropped and counted, both trailers written | 341 estimate words written and 43 lost, as the randoms trailer says; LM_DROP_LIVE 43 in one drop tag after the deadline; no pair word lost | `test` (top_rs_deadline) |
| RUN toggled 24 times against a stalled consumer with packing settings changed | the stream decodes with the last rise's settings | one format word for the rises that waited together and one after, every record decoded against the model | `test` (top_pack_rise_storm, lm_random_toggles) |
| Line and branch coverage of the RTL, test-plan cover points | 90% each, every cover point hit | 99.6% of line points, 99.2% of branch points (brg_lm 99.6% and 99.5%, brg_live with the randoms 98.4% and 96.7%), 153 of 153 cover points of the plan | `coverage` |
| Mutants | every mutant killed, at most two waived | 40 killed, 2 waived, of 42 (21 control and 21 data rows) | `mutants` |
| Formal proofs | proved, bounded depth stated | 21 of 21 pass: FIFO, the sorter's scatter recovery join, the live-time count store, the randoms counts (at 4-bit and 27-bit counts) and the packer's bit stream (at a 5-bit payload and at full size) unbounded (induction), sorter order and single outcome depth 10 to 11, merge 12 to 24, window 20 to 40 | `formal` |
| Protocol models | no error, no deadlock | both pass on release 1.6 (97 s and 121 s); they model no partials, no live time, no packing and no randoms | `model` |
| Full-size synthesis at the slow corner, 360 MHz | no negative slack | 300,384 cells, 69,618 flops, 78 clock gates, 15 macros (ten 2048 x 39, four 256 x 256, one 256 x 32), 38 ps to spare by the synthesis tool's layout estimate (347.3 ps by its timing report without wires) | `synth` (the same script, run by `gls`) |
| Gate-level run from unknown state | top_smoke passes, control outputs known after reset | top_smoke passes on that netlist; every control output known in the 8 clocks checked in reset and the 241,119 after release | `gls` |
| Unit layouts at 360 MHz, WC and BC | every net routed, no router DRC violation, no negative setup or hold slack | all 12 units pass at full size: every net routed, 0 DRC, worst setup slack 84.3 ps (WC, brg_sort), brg_live with the randoms 98.0 ps (51,248 cells), brg_lm 120.0 ps, worst hold slack 10.1 ps (BC, brg_csr) | `pnr` (brg_live from `tools/pnr.sh brg_live`, brg_lm from `tools/pnr.sh brg_lm` on the final RTL) |
| Routed unit netlists against the RTL | proved equal | 12 of 12 proved | `pnr` |
| Idle power against rated-load power | under 25% | 30.7% (4.42 mW idle, 14.42 mW rated load, WC, 50 us windows of top_idle and top_rated_load, both with LT_EN set at LT_LOG2 = 18 and RS_EN clear), missed after two attempts; 30.4% in releases 1.5, 1.3 and 1.2, 30.6% in release 1.4, 30.1% in release 1.1, 53.9% in release 1.0 | `pnr` (brg_live's row from `tools/pnr.sh brg_live` with the same activity, brg_lm's from `tools/pnr.sh brg_lm` on the final RTL) |

The layout table of each unit (cells, macros, slack at each corner, DRC,
unrouted nets, area) and the power of each unit are in `doc/verification.rst`,
section 5.

## Release 1.6

This revision is release 1.6 of the block, and the VERSION register reads
0x00000106. It adds singles-rate randoms, the last of the later features of
the requirements, to release 1.5, which brought list-mode compression, release
1.4, per-crystal live time, release 1.3, inter-crystal scatter recovery, and
release 1.2, depth of interaction. brg_live has two new submodules,
brg_live_randoms (the randoms counts and the estimator) and brg_live_sweep
(the sweep, moved out of brg_live), and brg_lm one, brg_lm_tags (the time and
gating tags with their prompt order). CTRL.RS_EN (bit 13), tag subtype 7 (the
estimate word and the randoms trailer) and the window field of the frame
header ([47:44], WINDOW - 1) are new. The block holds 15 macros, as before.
With RS_EN clear the block behaves as release 1.5, except for the header's
window field, two changes of brg_lm and the format word rule: RUN rises that
wait together for a stalled packer now share one format word with the settings
of the last, so that no sequence of writes can lose a format word, and past a
sweep's deadline a drop tag waits while live words are staged, so that the
rest of the sweep leaves once the consumer returns.

Release 1.6 also fixes a fault of the list-mode clock gate that release 1.5
and earlier had. A write of TAG_INTERVAL or SNAP_INTERVAL to zero while the
unit's gate was closed did not reach the armed deadline, so one more time tag
or periodic snapshot came at the old deadline, and a new non-zero value then
continued the old deadlines instead of counting from its write. The write now
opens the gate. lm_random_interval_gated and top_lmp_snap_interval fail
without the fix. The specification now states how a write of TAG_INTERVAL acts
on running tags, the order of a deadline against a write or time load in its
clock, a RUN rise in the clock in which its predecessor's format word enters
the packer, and what a reset loses in list mode.

The test list grew by 31 tests that planted faults in copies of brg_live and
brg_lm and a reading of the release 1.6 RTL called for: ten top-level
randoms tests (top_rsp_*), eleven list-mode tests at the block's ports
(top_lmp_*), three live-time random unit tests (two of them with randoms)
and seven list-mode unit tests. Of 63 one-line faults planted by hand in
copies of brg_live and brg_lm (apart from the mutant table), the earlier
tests caught most. Eight were judged equivalent or allowed by the
specification, and every other one fails a new or strengthened test. The live-time unit testbench keeps its record
checks out of line, so its coverage build takes about 6 minutes instead of
51 on the same loaded machine.

`.ci/run` passed on a clean clone of the final RTL and tests (the documents
were brought up to date after it) with an empty HOME in
44 minutes on an eight-core machine that ran a layout, `make gls` and
`make test-long` at the same time (lint 17 s, test 1,041 s, elab and mutants
114 s, coverage 1,240 s, formal 186 s), with the two rated-load compression
tests listed as known failures. `make gls` and `make test-long` (7 of 7) were
run on the final RTL and pass. `make model` (both models pass) was run on
release 1.6 before its last RTL change, which the models do not cover.

## Known issues

- Idle power is 30.7% of rated-load power in `make pnr` (4.42 mW against
  14.42 mW at WC, with LT_EN set), against the 25% required. It was missed
  after two attempts in release 1.1 (30.1% at best). The gates that cut idle
  power also cut rated-load power, which came to 14.42 mW where about 19 mW
  was expected. Of the idle figure, 1.9 mW is the leakage of the 15 macros in
  their Liberty models, 0.5 mW the store writes and 0.7 mW the ingest's
  sample-rate registers.
- The randoms counts and estimator take 68.5 uW at idle, all of it leakage,
  and brg_live 0.236 mW, of which 0.130 mW is its macro. In the release's
  full `make pnr` they were clocked by brg_live's core gate at every local
  single and took brg_live to 1.564 mW at rated load with RS_EN clear (ratio
  28.7%). They now have a gate of their own, and only brg_live was laid out
  again and its power taken with the same activity (0.608 mW rated).
  `doc/verification.rst`, section 5.5, lists the figure of each unit.
- The synthesis tool's estimate of the whole block with wires leaves 38 ps
  of the clock (5 ps in release 1.5, 191 ps in release 1.4), a thin margin
  for a whole-block layout, which was not built. The routed units keep at
  least 84.3 ps at WC.
- The power figures replay each unit's input ports through its routed netlist.
  Activity inside the macros comes only from their Liberty models, and glitch
  power is not counted. The window is the difference of two replays from time
  0. Every `make pnr` replays one prefix of brg_match twice and requires equal
  totals, so the method is checked on that unit only.
- The layouts are of single units. No layout of brg_top as a whole was built,
  so the paths between units are timed only against the unit budgets (35% of
  the period on each side) and the few glue cells of brg_top are not placed.
  DRC is the router's own check; no sign-off DRC deck beyond the flow's and no
  LVS were run.
- brg_xchg has about 123,000 cells after layout, past the 40,000-cell guide
  for layout, and was laid out whole at full size, because its layout takes
  under ten minutes. No unit is laid out at a reduced size.
- Where the RTL reference holds an unknown value (adc_ingest, pulse engine,
  coinc, lm, csr, xchg), the equivalence of the routed netlist takes it as
  don't care, which is a weaker claim at those points.
- The gate-level run checks at the ports only, because the bound checkers name
  RTL signals that the netlist does not keep.
- The unit gates are checked by the tests and by a few assertions (the
  exchange merge takes and emits only with its gate enabled, the queue and
  retire checkers sample the free clock), not by a proof that each gate is
  open in every clock in which its registers must load. The list-mode gate
  relies on its order compares settling within two clocks of a change.
- An import whose frontier is still invalid takes a new STALE_LIMIT one clock
  later than the other stale marks (the third clock after the access phase
  instead of the second), as the specification states.
- A reset that falls between the read and the write-back of a packed table
  write (position map, coefficients, gains, skews, histogram bins) loses that
  write. The same reset ends the APB access, so software repeats it.
- Loading COEF, POSMAP, GAIN and SKEW takes two more clocks per access than an
  unpacked table, about 182 us more for a full position map.
- Forwarding of one histogram word to the next update is reached only by the
  energy unit's own testbench. From the ports, two updates of one word are at
  least one pulse-engine service apart.
- Activity dumps (`+VCD`) come from the simulator. Verilator ignores the dump
  scope and `$dumpoff`.
- The matcher takes only the first hit after removing too-old ones, so the TDC
  must send each block's words in time order, as the specification states.
  Otherwise good hits end as orphans, which are counted (top_tdc_out_of_order).
- A single drained from an import FIFO at a stop counts in IMPORT_SINGLES and
  again in IMPORT_DISCARD, as the specification states; loss accounting must
  take IMPORT_DISCARD as the loss of those singles.
- PE_BUSY counts clocks in which the core gate is forced open by CG_FORCE or a
  clear CG_ENABLE, as the specification states.
- The block model's merge stage does not follow the merge clock by clock, so
  the exchange testbench leaves a few beats near a stale mark open and checks
  IMPORT_ORDER within a range there. The list-mode tag placement is checked by
  testbench rules rather than by the model. The pulse-engine stage does not
  model the four-in-flight start limit and checks the stale rule at both ends of
  the interval in which a start can fall, and top_stale_service_limit places
  its record from service times measured at the ports (PE_BUSY). The model
  formats a run's pairs with the format latched at that run's RUN rise, not
  at the clock of each FIFO write, so a word held across a RUN rise is not
  predicted, and top_doi_format_switch restarts only after STATUS.IDLE.
- The two Murphi models run at small sizes (three inputs, one single per
  sender, FIFOs of two), and they model no partials. The formal proofs of the
  sorter's order and single outcome, the merge and the window comparator are
  bounded, and the merge proof covers four of nine inputs. With partials in
  its harness the sorter's order proof took 435 s at depth 12 on a loaded
  machine, near the 480 s limit, so it now stops at depth 11.
- Under a full sorter a partial can leave unpaired although a partner is held,
  in the two cases that the specification names (section 8.7.1). The second,
  a partial head whose two oldest entries changed in the clock before, needs
  singles on consecutive clocks at a full buffer and is reached only by the
  sorter's unit testbenches, not from the block's ports.
- The block model leaves the recovery outcome open, and the environment then
  checks only the counter identities, where it depends on clock timing: with
  partials in a sorter that released early, an ICS_EN write while partials may
  still be classified, a write of E_LOW, E_HIGH, ICS_WINDOW or ICS_ADJ between
  a partial's classification and its release, and traffic across a second
  time load. top_ics_full_buffer and top_ics_coarse_wrap check their own
  expected outcomes instead of the model's.
- The recovered count at rated load is compared with the scanner's estimate
  within three standard deviations plus 10%, because the estimate leaves out
  noise and trigger losses (40 measured against 56 in the 200 us run). The
  exact check is the block model's count, which equals the RTL's.
- The unpaired-partial train checks export beats against WM_INTERVAL plus 8
  clocks. The 8 clocks are a testbench allowance for the pipeline behind the
  sorter, not a figure of the specification.
- Scatter adds triggers, so the rated-load test with 30% of photons scattering
  rejects more of them as pile-up (203 of 994 triggers in 200 us, against 135
  of 825 without scatter).
- The sorter reads ICS_WINDOW, ICS_ADJ, E_LOW and E_HIGH whenever it reloads
  its pair check, and nothing in the hardware holds them while partials are
  held. Software must write them only while STATUS.IDLE is set, as the
  specification states.
- Mutants M22 and M30 are waived with reasons in `dv/mutants/waivers.tsv`. M28
  left the table because its line is gone, and M23 and M29 left because the
  store and the ingest baseline stage were rewritten. M31 was drawn as a
  control row and M32 and M33 as data rows. M34 (control) and M35 to M37
  (data) were drawn over the lines that scatter recovery added, M38 and M39
  (control) and M40 and M41 (data) over the lines of brg_live and the ingest's
  dead amounts, M42 (control) and M43 (data) over the packer, M44 (control)
  and M45 (data) over the randoms estimator, and M46 (control) and M47 (data)
  over the time-walk correction, so the table holds 22 control and 22 data
  rows. Fifteen older rows follow their lines,
  which moved with new ports and fields and with the splits of brg_lm
  (brg_lm_tags) and brg_live (brg_live_sweep).
- A recovered scatter single is counted at its own crystal and corrected by
  its own block's live time, although it needed the partner block to be live
  as well, about a 3% bias for edge crystals at rated load with reject-both.
  This is a limit stated in the specification (section 8.12.2), and
  ICS_RECOVERED gives the number of recovered singles.
- The reject-both look-back of the dead amounts is exact for PILEUP_LEN up to
  128, since the gap counter saturates at 255. A strobe accepted in the four
  clocks before a measurement opens is decided with RUN set, so it can fall
  in a look-back although it lies before the measured span. Both are stated
  in the specification.
- STATUS.IDLE is clear for the 2,048 clocks of the clearing pass after every
  reset, so software waits for it before loading tables or the time base.
  A stop with LT_EN set keeps STATUS.IDLE clear until the last frame has
  been swept, which takes up to about 4,100 clocks while list mode keeps up
  and up to the next frame of the same parity while it does not. The first
  frame of a close past a frame boundary waits until 16 clocks after that
  boundary, as a frame ended by a beat does.
- Live words may fill half of the output FIFO. While the list-mode consumer
  stalls, the other words then find as few as 32 free entries and can be
  dropped earlier than without a sweep (top_lt_stalled_consumer). Past a
  sweep's deadline a drop tag waits while live words are staged, so the tag
  of words dropped then can follow by up to a few thousand clocks.
- brg_live keeps two frame ends, the sweep that runs and one that waits. A
  third would be lost without a count. It cannot occur while the merged stream
  trails `now` by less than a frame, which SORT_LATENCY and STALE_LIMIT
  guarantee at LT_LOG2 18 and above.
- The block model predicts the live-time words exactly except where the
  specification leaves clock timing free: a measurement that waits to open,
  one that RUN enters again before the stream has drained, and pair words
  dropped past a sweep's deadline. There the environment checks the word
  format and the identities only. The model's ingest takes RUN of a strobe's
  accept clock for its trigger and freeze rules, where the block decides four
  clocks later, so a trigger on the strobe just before a RUN edge would differ
  in TRIGGERS. This was not seen in any test.
- The count proof of brg_live (`formal/brg_live.sby`) covers its count store,
  the crystal FIFO and the read-modify-write with forwarding. Frames, spans,
  dead counts, the sweep's words, the deadline and the dirty bits are checked
  in simulation only. A full crystal FIFO (LT_DROP for a full FIFO) and the
  reopening of a frame at a RUN rise before the drain are reached by the
  unit testbenches only, not from the block's ports.
- The rated-load compression tests miss the plan's figures of 0.93 (lossless)
  and 0.65 (reduced) packed words per coincidence, with 0.943 and 0.743
  (`make test`, top_pack_rated_lossless and top_pack_rated_reduced, listed in
  `dv/known_failures.list`). Two attempts were made. The second raised the
  local photon rate to 6.7 M/s in a copy of the test, so that about 2.5 M
  local singles/s pass the window, and gave 0.933 and 0.692; that change was
  not kept, because it runs the pulse engine beyond rated load. The causes
  are the stimulus against the plan's assumptions. The test forms about
  2.1 M coincidences/s, half the plan's figure, because 40% of the scanner's
  photons fall below the window, so the flush timeout pads more words (0.913
  with every word full), and its pairs are randoms of independent streams
  whose TOF is spread over the whole window, so the 8-bit TOF code of the
  reduced setting is long for about half of them (0.660 with every word
  full). Every record decodes to the expected word.
- The randoms estimator's walk, pipeline and arithmetic are checked by
  simulation: its bound checker keeps a shadow of all 144 counts and
  recomputes every estimate, and the unit and top tests compare every word.
  The proof of `formal/brg_live_randoms.sby` covers the counts only.
- A randoms count reaches 2^27 - 1 only in the unit testbenches, which build
  brg_live with 4-bit counts (`RANDOMS_COUNT_W`). The top-level tests cannot
  reach it.
- The block model takes FAN as constant during a measurement that counts
  randoms, and stops predicting that measurement's estimates when FAN is
  written in it; the environment then checks their format only. The
  specification takes FAN as it is when each single is counted, which the
  unit testbench `dv/live_random` checks with FAN rewritten at random clocks.
- The statistical randoms test compares each frame's sum of R with the
  model's count of stimulus pairs within three standard deviations on one
  seed (484 against 440 pairs in a whole frame, allowance 63). The port-level
  estimator of the review-case tests leaves words whose counts depend on a
  single within a few periods of a frame boundary or an opening unchecked for
  value; the model comparison checks them.
- A local single that finds the crystal FIFO full is not counted in the
  randoms counts, as the specification states. The FIFO never fills under
  any traffic the merge can send.
- brg_lm holds 595 lines of logic after its port list, 629 with it, after the
  split.
- The coding stages of the packer are checked by simulation (the packer's
  checker with its own coder, the unit testbench and the top-level decoders).
  The proof of `formal/brg_lm_pack.sby` covers the accumulator only.
- The CI run of this release took 44 minutes on a loaded machine, against
  the half-hour aim (`.ci/run`). The test step (1,041 s) and the coverage
  step (1,240 s) take most of it. The coverage builds of the live-time unit
  testbench, which took about 40 minutes each before, take about 6 minutes
  since its record checks stand in functions that are not inlined.
- The list-mode drop tag goes first whenever a count is waiting, except
  past a sweep's deadline while live words are staged. Under an input of one pair per clock with drops in every
  clock, as the unit testbench's burst test drives, drop tags can take every
  free clock of the output and packed words wait 18 to 26 clocks past the
  flush timeout bound. The pair rate at the block's ports stays below that.
- The checker cover point c_lm_direct_wait (a plain word waiting for the
  packer to empty after a RUN rise) was not reached by any test. It is not a
  point of the test plan.
- Findings of the reading of the release 1.6 RTL that were left as they are:
  brg_live loads its copies of a beat's remote and import fields at every
  captured beat, also in measurements without RS_EN, which costs some power
  at load; two assertions of the randoms checker hold by construction
  (a_saturated_at_done) or follow from another (a_count_quiet), and the
  checker runs on the gated randoms clock, so it cannot see an increment in
  a clock where that gate stayed shut; the find-first walks and the leading
  zeros of the estimator are ripple chains in the source, which synthesis
  restructures (brg_live meets timing with 98.0 ps to spare); and a few
  literal widths (the tag subtype's 4 bits, TAG_INTERVAL's 32) are not named.
- Of the hand-planted faults, one in brg_live_randoms (the live WINDOW in
  place of the scan's copy) was argued equivalent, not proved, and one in
  brg_live (the clock-gate wake at a beat exactly at a frame end) is caught
  only by a test's cycle watchdog.
- The top-level randoms probes write RS_EN and WINDOW no closer than one APB
  access (two clocks) to a RUN rise, so a design that latched them one clock
  late would not be caught there; the unit testbench drives them at every
  clock. The statistical check of R runs at WINDOW 8 only, and products of
  2^31 and more, and saturated counts, are reached by the unit testbenches
  only.
- The list-mode probes time flushes against the same pair's plain word with
  four clocks of allowance, so a flush a few clocks off is not found there.
  The list-mode unit testbench drives no snapshots, and its gating-tag drops
  are checked with a consumer that never stalls.
- The top-level review-case tests see only the output port, so a tag that
  falls due while records are in the packer's stages is shown by timing and
  order, not by the packer's state, and a pair carried across a RUN rise
  without a stall happened only in the stall test. The model does not predict
  import beats dropped at a stop and restart, so the restart tests let the
  imports drain before the stop. Delayed words of a compressed run are
  compared in the settings of the last run only.
- The shared delay-line checker of the anger, energy and matcher checkers
  compares only the last stage, so a record taken one clock early is caught
  by the anger test but not by the energy unit tests, which send no
  back-to-back records. This was so before the three were merged. The match
  unit's time-walk tests send records back to back, but no fault of that
  kind was planted to show that they catch it.
- The RTL is about 15,100 lines of synthesized code plus 5,700 lines of
  bound checkers, 20,800 together. The synthesized part alone is below the
  customer's guide of 16,000 to 19,000 lines.
