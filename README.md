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
                        ▼
                     brg_coinc ──────► brg_lm ──────► m_lm_*
                     prompt and        list-mode words, tags,
                     delayed windows   snapshots, drop tags

 APB4 ◄──► brg_csr: registers, counters, table window, time base, clock gates, irq
```

## Features

- 32 lanes of 12 bits at 90 MS/s, per-lane baselines frozen during pulses,
  block triggers with re-arm, tail pile-up triggers.
- Pulse engine with a 512-sample store per block in even and odd single-port
  banks, a 16-entry trigger queue, sixteen kernel slots of up to 32 taps
  (general, symmetric, antisymmetric), a two-ended address generator with a
  pre-adder, four MAC lanes, peak pick over up to four outputs, baseline
  correction, keep-first and reject-both pile-up policies.
- Anger ratios through a seeded Newton-Raphson reciprocal, a 64 x 64 position
  map per block, per-crystal gain, energy window, flood histogram and 32 crystal
  spectra.
- TDC coarse extension to 44 bits, per-block fine tables, code-density
  histogram and table build.
- Event-to-hit matching with orphan counts on both sides, per-crystal skew.
- 32-entry timestamp-ordered sorter with watermark release, AXI4-Stream singles
  export and eight imports, ownership table, nine-input tournament merge with
  stale detection.
- Prompt and delayed window comparators with fan acceptance and
  earliest-winner pairing, TOF from timestamp subtraction.
- List-mode words with time tags, gating tags, counter snapshots and counted
  drops under backpressure.
- A clock gate per unit, operand isolation, single-port memories behind one
  wrapper.

The specification is `doc/interface.rst`. The design review findings and their
tests are in `doc/design_review.rst`.

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make lint test elab mutants coverage formal
```

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the synthesis file list, slang on the simulation list; waivers with reasons in `rtl/lint.vlt` |
| `test` | 106 self-checking unit and top-level tests on fixed seeds with assertions on, then the double-precision accuracy check |
| `elab` | elaboration check of the whole design for latches, combinational loops, undriven and multiply driven nets |
| `mutants` | the 30 one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the tree |
| `coverage` | every test again in Verilator with line, branch and cover-point coverage |
| `formal` | SymbiYosys proofs of `formal/` |
| `model` | the two Murphi protocol models (outside CI, about five minutes) |
| `synth` | full-size synthesis and slow-corner timing (outside CI) |
| `test-long` | longer runs of `dv/top/long.list` (outside CI) |

The tools that run each step, and their versions, are listed in
`tools/README.rst`. The RTL files are listed in `rtl/brg_top.f` (synthesis)
and `rtl/brg_sim.f` (simulation models and bound checkers added).

## Measured results

Each figure below names the make target that measured it.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Reference kernel service (symmetric, 32 taps, N = 2) | at most 48 clocks per trigger | 42.7 clocks back to back | `test` (pe_back_to_back) |
| Pulse engine core enable duty at 10% load | under 20% | 6.0% at top level, 6.8% in the unit testbench | `test` (top_power_10pct, pe_duty) |
| Rated load, 500 k singles/s per block, eight imports, 200 us | no late singles, no losses beyond counted pile-up | late 0, queue overflow 0, stale 0, local merge overflow 0 | `test` (top_rated_load) |
| Coincidence latency from the later trigger | within 8 us | at most 4.90 us | `test` (top_rated_load) |
| Photopeak energy against the double-precision model | within 0.25% | at most 0.025% | `test` (accuracy check) |
| Crystal identity | equal except within one map bin of a boundary | 0 misses | `test` (accuracy check) |
| Timestamps and TOF differences | within 1 LSB | at most 0.50 LSB and 0.75 LSB | `test` (accuracy check) |
| Merge rate | one merged single per two clocks | 2,000 singles in 4,000 clocks | `test` (xchg_merge_rate) |
| Four instances, sector pairs formed once | every pair exactly once | no pair emitted twice; 35.5% of triples over two sector pairs share a single (a property of the partitioning) | `test` (top_four_instances) |
| Line and branch coverage of the RTL, test-plan cover points | 90% each, every cover point hit | 99.7% of line points, 99.4% of branch points, 26 of 26 cover points | `coverage` |
| Mutants | every mutant killed, at most two waived | 27 killed, 1 proved equivalent, 2 waived | `mutants` |
| Formal proofs | proved, bounded depth stated | 12 of 12 pass: FIFO unbounded, sorter depth 10 to 12, merge 12 to 24, window 20 to 40 | `formal` |
| Protocol models | no error, no deadlock | both pass (117 s and 159 s) | `model` |
| Full-size synthesis at the slow corner, 360 MHz | no negative slack | 247,231 cells, 60,345 flops, met by the layout estimate with 16 ps to spare | `synth` |
| Idle power under 25% of rated-load power | report_power after layout | not measured | `pnr` (not built) |

## Known issues

- Place and route (`make pnr`), equivalence of the routed netlist, the gate-level
  run from unknown state and the idle power figure are not built yet, so the
  power target stated for layout is not measured.
- The synthesis figure is a pre-layout estimate. The latest path runs from
  `rst_n` through the reset mask of `s_imp_tready`, which has 16 ps to spare.
- The matcher takes only the first hit after removing too-old ones. A TDC that
  sent one block's words out of time order would turn good hits into orphans.
- PE_BUSY counts every clock in which the core gate enable is high, including
  clocks forced open by CG_FORCE or a clear CG_ENABLE.
- Clearing DELAYED_EN while a delayed group is open drops that group's members
  without counting them.
- A beat accepted on an import in the clock before RUN changes is handled by the
  new RUN value, so it can count as an import single instead of a discard, or
  the reverse.
- The two Murphi models run at small sizes (three inputs, one single per
  sender, FIFOs of two). The formal proofs of the sorter, merge and window
  comparator are bounded, and the merge proof covers four of nine inputs.
- The unit testbenches of the pulse engine, exchange, coincidence and register
  units check against models written by the units' designers. Only the
  top-level model is independent of the RTL.
- Mutants M22 and M30 are waived with reasons in `dv/mutants/waivers.tsv`.
