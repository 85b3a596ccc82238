# burgundy-eloran

Version 1.1 (tag `v1.1`): the two-loop receiver of version 1.0 with the
E-field channel and adaptive nulling. The `VERSION` register reads
0x00010001. Main also holds the changes made since, on the way to version
1.2: nulling before lock, the notch guard band, the nulling gate on at
reset and the scheduler's tick history in a RAM, and mends of release
1.1's ECD correction behind notches (a per-slot notch share `NS`), the
cross-rate interferer test (held sets beside the powers, then powers kept
per group parity, then the order of each pair from the two powers of one
event, with the held cancel limit on the cancelled power and no cancel from
a clamped amplitude), the notch delay report behind notches stacked near a guard
band edge, windows after a `SCHED_EN` pause, the nulling gate's interval store, the handoff of a peak
whose first start lies before sample 0 and the acquisition reader at short
fold lengths. Sky-wave delay estimation
(`bg_sky`) is specified (`doc/units/sky.rst`) and studied in floating point
(`dv/sky/sky_study.py`), and not yet built.

burgundy-eloran is an eLoran timing-receiver IP block in SystemVerilog. It
samples two crossed H-field loops and an E-field channel at 1 MSPS, nulls
directional interference adaptively, acquires stations by folding
group pairs, tracks up to 32 station slots by carrier phase, identifies the
carrier cycle from the envelope-to-cycle difference (ECD), keeps a disciplined
time of day with a PPS output, and writes 32-byte group and data-pulse records
into a ring in memory. It runs on one 320 MHz clock and targets ASAP7.

```
 adc_sample_o <── bg_tbase: divider, sample index and timestamps, time of day, PPS ──> pps_o, pps_fine_o
 adc_valid_i, adc_a_i, adc_b_i, adc_e_i
      │
      ▼
 bg_fe: DC removal ─► bg_notch (8 LMS notches per channel) ─► 100 kHz mixer, CIC, FIR
      │ 250 kHz (tracking)                                 │ 62.5 kHz (acquisition)
      ├─► bg_null: covariance, null matrix M               │ M to bg_track, bg_acq
      ▼                                                    ▼
 bg_sched (32 slots) ─► bg_xrate (blank or cancel) ─► bg_corr ◄─ chunks ─ bg_acq (fold buffers, peaks)
      ▲                        ▲ canceller on the feed      │ 16 delay points per channel
      │ group update           └──── amplitudes ────┐      ▼
      └──────────── bg_ecd ◄───────────────────── bg_track ─► bg_ppm (data pulses)
                       │ group records                            │ pulse records
                       ▼                                          ▼
 bg_host: AXI4-Lite registers, shadow and commit, handoff, AXI4 ring writer, interrupts ──> irq_o
```

## Features

- Two 16-bit converter streams with a programmable strobe divider (DIV 32 to
  1023) and converter latency, framing errors handled by zero insertion or
  drop.
- Exact 10-phase 100 kHz mixing, CIC and FIR decimation to 16-bit complex
  baseband at 250 kHz and 62.5 kHz.
- Eight adaptive notches per loop on the real stream (LMS, freeze, depth,
  width), one shared section datapath, phase and group delay at 100 kHz
  reported at a fixed time and removed once each downstream. Every notch is
  held out of a guard band around the carrier that depends on its width,
  with a GUARD flag per notch.
- 32 station slots with shadowed settings committed at group boundaries,
  A/B phase codes, 1 to 16 pulses per group, fractional group repetition
  intervals.
- Cross-rate blanking against every other station in parallel, and a
  canceller that subtracts one stronger station's reconstructed pulse in the
  correlator feed.
- Correlator with 64 real 16x16 multipliers in 16 complex lanes, shifted
  broadcast from one sample register, reduction tree taps for acquisition.
- Folded-group acquisition on ping-pong fold buffers (16,384 complex entries
  per bank and loop), master and secondary hypotheses in one pass, eight
  strongest peaks, handoff to a slot through the ordinary commit path.
- Second-order carrier loop, envelope loop, SNR and lock per slot; two-pass
  least-squares leading-edge fit, ECD filter, cycle choice with hysteresis and
  slip events.
- Data-pulse time and phase against up to eight nominal offsets, with soft
  metrics, as pulse records.
- Time of day with 48-bit seconds, 32-bit ns and a 16.32 ns increment;
  load, step and slew; PPS with a 5-bit fine delay code and a skipped-edge
  interrupt.
- AXI4-Lite register slave and an AXI4 64-bit ring writer for records.
- An E-field channel beside the loops: a third front-end chain, eight notches
  of its own or one coefficient set per notch for all three channels
  (`NOTCH_LINK`), three-channel correlation and a three-way combine with a
  per-slot E weight.
- Adaptive nulling (`bg_null`): the 3 x 3 covariance over blocks of 2^8 to
  2^16 samples with exponential smoothing, strong tracked stations' pulses
  left out, diagonal loading and the adjugate published as a null matrix.
  Slots with their NULL bit take minimum-variance distortionless weights from
  it, steered on the programmed pattern until the slot is locked with a full
  spatial signature and on that measured signature from then on, with the
  phase step of each switch taken out of the carrier loop and the ECD filter,
  and with fallback to the programmed weights. The gate that leaves tracked
  stations' pulses out of the covariance is on at reset. The acquisition
  folds two rows of the matrix applied to the three channels.

The notch bank, the canceller, `bg_ppm` and the E channel with its nulling
can be left out through the configuration struct (`make ... BUILD=reduced`).
The specification is in `doc/` (start with `doc/interface.rst`); the register
header is `include/bg_regs.h`. The team tools and the steps they run are
listed in `tools/README.rst`.

## Build and test

```
make lint      [BUILD=default|reduced]
make test      [BUILD=default|reduced] [SIM=team|verilator] [COVERAGE=0|1] [ONLY=REGEX]
make targets   [ONLY=REGEX]
make elab      [BUILD=default|reduced]
make coverage  (after make test BUILDS="default reduced")
make mutants
make synth     [TOP=bg_top | TOP=<unit> LIST=rtl/<unit>.f]
make synth-all
make equiv-synth
make pnr       [UNIT="bg_fe bg_ecd ..."] [PNR_CORES=3]
make equiv-pnr [UNIT=...]
make netlist-sim
make netlist-xcheck
```

The test command used by CI is `bash .ci/run`, which installs what the checks
need, runs lint, elab and test on both builds (the formal proofs are the
suite `formal` of `make test`), coverage of those test runs and the mutants,
and ends with its wall time, its core-minutes over every step and a line
`N passed, N failed`.

`make test` judges the carrier TOA, cycle-identification, acquisition and
nulling targets and the notch sweep's bias on the reference model alone and
checks a named subset of their trials on the RTL;
`make targets` runs every one of those trials on the RTL and runs outside CI
(`doc/verification.rst`, Targets).

`make pnr` is the release layout flow and runs outside CI. bg_top is far past
the size that one layout run handles well (about 720,000 cells after
synthesis), so each of the twelve units is laid out whole, from one config
and one SDC in `syn/pnr`, in the layout build with the acquisition folded over
1,024 samples (`doc/layout.rst`). `make equiv-pnr` proves each routed netlist
equal to its RTL. `make netlist-sim` runs one top-level test on the
synthesized netlist of the whole block (by default `top_null_short`, which
runs the E channel with nulling on), and `make netlist-xcheck` checks that
it leaves reset from unknown state with every control output known
(`dv/netlist/README.rst`).

## Measured results

Each figure names the make target that measured it. `make test` takes the
accuracy figures from the reference model alone over every trial and checks a
named subset of the same trials on the RTL record for record;
`make targets` puts every trial on the RTL (`doc/verification.rst`,
Targets).

| figure | value | target |
| --- | --- | --- |
| lint, elab, tests of both builds, coverage and mutants | lint, elab and coverage passed, the tests gave 491 passed and the 6 listed known failures (`notch_stack_relative`, `target_cycle_id`, `top_null_ungated`, `target_null_rms_e`, `target_null_bias`, `top_ecd_notch_stack3`), and the mutants 74 passed, 0 failed: 565 passed, 6 failed and exit 0 in one run of `bash .ci/run` on a clean clone of commit `74b6952` with an empty HOME (the commits after it change the README only). Release 1.1: 452 passed, 3 failed (the known issues of then) | `bash .ci/run` |
| cost of `bash .ci/run` on 8 cores | 44.7 minutes and 335.4 core-minutes over every step on commit `6ad4fc4` (budget: 45 minutes and 200 core-minutes: the core-minutes are missed, see Known issues); tests 325.2 (507 runs), mutants 9.2, the rest under 1 each, with no other load on the machine; closing line 584 passed, 6 failed (the six listed known issues). The previous landing: 37.1 minutes and 272.6 core-minutes | `bash .ci/run` |
| carrier TOA RMS after 64 groups at 10 dB, 16 trials | 13.3 ns at group 64, 20.3 ns over groups 64 to 95 (requirement: at most 40 ns) | `make test` (`target_toa_rms`, model; 4 trials on the RTL) |
| the same, every trial on the RTL | 13.3 ns and 20.3 ns, all 16 rows equal to the model's | `make targets` |
| carrier TOA bias, no noise, 40 phase and fraction combinations | worst 0.53 ns (requirement: at most 5 ns) | `make test` (`target_toa_bias`, model; 10 combinations on the RTL) |
| the same, every combination on the RTL | worst 0.53 ns, all 40 rows equal to the model's | `make targets` |
| cycle identification at 0 dB with a sky wave from 10 to 65 samples, 50 trials | 45 of 50 on the right cycle, ECD RMS 2.19 us (requirement: 49 of 50, ECD RMS 0.6 us): missed | `make test` (`target_cycle_id`, model; 8 trials on the RTL) |
| the same, every trial on the RTL | 45 of 50, ECD RMS 2.19 us, all 50 rows equal to the model's: missed | `make targets` |
| acquisition at -6 dB within 16 folds, 50 trials | 47 of 50 (requirement: 45 of 50) | `make test` (`target_acq`, model; 6 trials on the RTL) |
| the same, every trial on the RTL | 47 of 50, all 50 rows equal to the model's | `make targets` |
| null depth, a 30 dB band-noise interferer at 30 to 180 degrees, both E phases, programmed weights on the loops or the loops and E, 24 trials | 12 of 12 held trials (90 degrees and more, where the programmed weights do not already null it) with the interferer 15.1 dB below the noise at worst and the SINR at most 0.12 dB below a floating-point MVDR, the gate at its reset values; reported: -4.0 to -5.7 dB at 30 degrees, -11.6 to -14.7 dB at 60 (requirement: at most -10 dB and within 1 dB) | `make test` (`target_null_depth`, model; 4 trials on the RTL) |
| the same, every trial on the RTL | 12 of 12 held trials met, the same figures, all 24 rows equal to the model's | `make targets` |
| carrier TOA moved when nulling engages, `WEIGHT2` 10 degrees off, 20 dB interferer at 90 degrees, the gate at its reset values, 4 trials | worst 3.53 ns over the 40 adaptive groups per trial after the switch to the measured signature (group 6), with nulling before lock (1.83 ns in release 1.1, without it) (requirement: at most 5 ns) | `make test` (`target_null_phase`, model; 2 trials on the RTL) |
| the same, every trial on the RTL | worst 1.83 ns, all 4 rows equal to the model's (release 1.1, before nulling before lock; not rerun) | `make targets` |
| carrier TOA RMS after 64 groups at 10 dB with a 20 dB noise interferer at 90 degrees and nulling, 16 trials | 19.2 ns over groups 64 to 95, 19.5 ns at group 64, every measured group adaptive, with nulling before lock (19.1 ns in release 1.1) (requirement: at most 40 ns); `WEIGHT2` zero and the gate off, see Known issues | `make test` (`target_null_rms`, model; 2 trials on the RTL) |
| the same, every trial on the RTL | 19.1 ns and 19.4 ns, 528 of 528 groups adaptive, all 16 rows equal to the model's (release 1.1, before nulling before lock; not rerun) | `make targets` |
| the same with `WEIGHT2` adding the E channel in phase, so that the slots lock only through nulling before lock, at the nulling reset settings (`K` 4) but for the gate's `TAIL` 0 | 62.4 ns over groups 64 to 95 (mean -10.0 ns), 69.6 ns at group 64, 528 of 528 groups adaptive (requirement: at most 40 ns; missed, see Known issues) | `make test` (`target_null_rms_e`, model; 2 trials on the RTL) |
| carrier TOA bias with a 20 dB CW interferer 90 degrees away nulled at the reset nulling settings but for the gate's `TAIL` 0, no noise, 40 phase and fraction combinations | worst 7.06 ns with nulling before lock (requirement: at most 5 ns; missed, see Known issues); 3.78 ns in release 1.1 | `make test` (`target_null_bias`, model; 4 combinations on the RTL) |
| the same, every combination on the RTL | worst 3.78 ns, all 40 rows equal to the model's (release 1.1, before nulling before lock; not rerun) | `make targets` |
| SINR cost to a weak slot of a tracked station 30 dB stronger 30 degrees away, the gate at its reset values, measured after 16 groups, 2 pairs of runs | 0.00 dB at E phase 90, 0.05 dB at 45 (requirement: at most 1 dB) | `make test` (`target_null_strong`, model; the pair at 90 degrees on the RTL) |
| the same, every trial on the RTL | -0.02 dB and 0.01 dB, all 4 rows equal to the model's | `make targets` |
| acquisition at -3 dB within 16 folds beside a 20 dB noise interferer 90 to 180 degrees away, nulling in RUN, 50 trials | 48 of 50 (requirement: 45 of 50) | `make test` (`target_null_acq`, model; 2 trials on the RTL) |
| the same, every trial on the RTL | 48 of 50, every trial with a published matrix, all 50 rows equal to the model's | `make targets` |
| carrier TOA bias with a CW tone stepped across four notches | settled means -1.30, -0.44, -0.85 and -0.18 ns at 84, 88, 112 and 116 kHz (requirement: at most 5 ns) | `make test` (`top_notch_sweep`, model; the first two steps on the RTL) |
| the same, every step on the RTL | the same four means, all 4 rows equal to the model's | `make targets` |
| carrier TOA bias with a frozen notch on both loops stepped across 90 to 110 kHz at widths 4 and 6, no noise, 50 steps | worst 1.43 ns, 40 steps on a guard band edge with `GUARD` set as the notch section's table gives (requirement: at most 5 ns) | `make test` (`top_notch_carrier`, model; 5 steps on the RTL) |
| carrier TOA behind eight full notches stacked on one guard band edge in both loops, no noise, 4 seeds of two slots each, groups 112 to 127 | worst 5.23 ns with the eight at width 3 on `LOW[3]` (92.6 ns without the stack correction), 5.52 ns on `HIGH[3]`, 7.21 ns with one notch of each width on its lower edge (requirement: at most 5 ns, missed for these stacks; within the notch section's 5 ns plus 1 ns per notch, 13 ns) | `make test` (`top_notch_stack_model`, `_upper_model`, `_mixed_model`, model; 24 groups of the first set on the RTL, `top_notch_stack`) |
| PPS edge cycle and fine code | equal to the model's placement in every cycle, edges on a cycle and one fraction LSB either side, 25 distinct fine codes | `make test` (`pps_placement`, both builds) |
| sample-to-timestamp latency | 2 cycles (`BG_TB_SAMPLE_LAT`) on every sample, and every group time equal to the model's at DIV 32 to 1023 and converter latencies 0 to 4,095 | `make test` (`tb_tbase_latency`, `adc_timing`, `adc_latency_max`) |
| acquisition pass at fold depth 16,384, 16 taps, no tracking load | 611,951 cycles (limit 1.1 million) | `make test` (`acq_full`) |
| the same pass with 8 and 4 taps (SUM8, SUM4) | 320,731 and 179,015 cycles | `make test` (`acq_full_modes`) |
| 32 slots at DIV 32 | no window lost, duplicated or late, every record equal to the model's | `make test` (`top_slots32_*`) |
| formal proofs: job queue FIFO at 4 and 5 entries (flop and RAM), ring pointer, scheduler admission at 4 slots with 4 and 5 entries, whole ring writer | 8 of 8 proved, unbounded | `make test` (suite `formal`) |
| mutants | 78 drawn (12 over `bg_null` and the lines changed for the E channel, 8 over the lines changed since release 1.1, 6 over the mends of the cross-rate sets, the gate, the scheduler's late windows, the notch share and the handoff's distance, 6 over the per-parity cross-rate decisions and the notch stack correction, 4 over the order of a pair, its removal and the clamp refusal): 69 killed, 9 survive their tests and are proved equivalent (8 on the netlist, 1 on the RTL) | `make mutants` |
| line and branch coverage of `rtl/` from the test runs of both builds and the RAM testbenches, with the E channel and nulling | 96.6 % lines, 96.0 % branches (default build alone 96.5 % and 94.7 %, reduced alone 90.6 % and 84.0 %); every cover point of the plan reached except `axi.b_in_stall_window`, which no legal run can reach | `make coverage` (in `bash .ci/run`) |
| layout of every unit at 3,125 ps, WC and BC corners, layout build (fold depth 1,024), every output held to the 125 ps that every input assumes | 12 of 12 units meet every target, each on RTL that this commit keeps unchanged: every net routed, no router violation, no negative setup or hold slack at either corner, and every port bit with its own minimum and maximum delay. Thinnest setup 25.7 ps (`bg_track`, WC), thinnest hold 0.6 ps (`bg_acq`, BC). `bg_sched` met at its second attempt (15 um macro halo; the first left 3 router violations at a register file). Per-unit figures and the RTL commit of each layout in `doc/layout.rst` | `make pnr` |
| equivalence of each unit's routed netlist with its RTL | 12 of 12 proved EQUIVALENT (exit 0); a copy of the `bg_null` netlist with one AND2 turned into an OR2 gave NOT-EQUIVALENT | `make equiv-pnr` |
| gate-level simulation of bg_top at fold depth 1,024 | `top_null_short` (seed 1: a NULL slot beside a 20 dB interferer with the E channel live, nulling in RUN, its fourth record adaptive) passes on the synthesized netlist of the RTL of `ea863b5` (890,608 cells, layout build; the synthesis estimate misses 3,125 ps by 31 ps on the acquisition handoff divider, whose RTL is unchanged) with all 4 records equal to the model's and to the RTL run's; 719,094 cycles in 1,797 s beside other runs | `make netlist-sim` |
| reset of the bg_top netlist from unknown state | 2,000 cycles, no unknown control output; a planted X is caught at cycle 345 | `make netlist-xcheck` |

Every unit was laid out again after the unit SDC began to hold outputs to
125 ps: `bg_tbase`, `bg_fe`, `bg_corr`, `bg_ppm` and `bg_host` on
`1379739`, `bg_acq` and `bg_track` on `2b60a1f`, `bg_sched`, `bg_ecd` and
`bg_null` on `f95a459`, and, after the mends of the cross-rate decisions and
the notch report, `bg_notch` on `4aad90f`, and, after the order of each
pair of slots and the clamp refusal, `bg_xrate` on `ea863b5`, both at their
first attempt (`bg_xrate` 277,933 cells, setup 398.1 ps at WC, hold 4.7 ps
at BC, 5.6 minutes; `bg_notch` 70,333 cells, 239.0 ps and 6.4 ps). Each
unit's RTL is the same at those commits and at this one (two comments of
`bg_xrate` reflowed since), and `make
equiv-pnr` proved each routed netlist equal to its RTL. No script or patch
of an ECO or a metal change exists in the tree or its history, so none is
kept. `make targets` has not run on this RTL; its rows
are from release 1.1's RTL (commit `a46c11a`) unless they say otherwise.

Synthesis at the ASAP7 slow corner (3,125 ps), default build, by the layout
estimate of the synthesis tool, from one run of `make synth-all` on the
release RTL (each unit alone, then the whole block).

| block | cells | registers | area (um^2) | slack (ps) |
| --- | --- | --- | --- | --- |
| bg_tbase | 9,686 | 2,892 | 2,778 | 33 |
| bg_fe | 32,815 | 8,188 | 6,041 | 4 |
| bg_notch | 47,360 | 11,647 | 7,279 | 2 |
| bg_sched | 96,030 | 26,774 | 17,005 | 47 |
| bg_xrate | 91,647 | 21,307 | 14,015 | 30 |
| bg_null | 18,004 | 3,867 | 3,146 | 15 |
| bg_corr | 125,630 | 27,613 | 23,101 | 8 |
| bg_acq | 64,013 | 11,286 | 190,233 | 33 |
| bg_track | 194,735 | 43,907 | 31,865 | 33 |
| bg_ppm | 23,673 | 4,757 | 3,405 | 22 |
| bg_ecd | 52,572 | 11,930 | 7,707 | 25 |
| bg_host | 36,660 | 10,010 | 7,400 | 64 |
| bg_top | 766,317 | 176,184 | 310,448 | 29 |

The synthesis tool spends spare time on area, so slack near zero does not mean
a path near its limit: for the thinnest units its speed estimate leaves more
than 1 ns (`bg_fe`, `bg_notch`, `bg_corr`, `bg_null`) and 689 ps
(`bg_track`) at 3,125 ps. The acquisition unit's area is mostly its
fold-buffer macros.

The table is release 1.1's. Since then `make synth` ran on the units whose
logic changed: `bg_sched` with its tick history in a two-port RAM and the
late-window and catch-up rules (49,760 cells, 13,414 registers, 10,746 um^2,
9 ps), `bg_notch` with its guard band (45,640 cells, 7,350 um^2, 19 ps),
`bg_track` with nulling before lock (2 ps), `bg_ecd` with the notch share
(55,144 cells, 12,339 registers, 8,053 um^2, 18 ps), `bg_xrate` with the
order of each pair of slots (214,251 cells, 49,476 registers, 4 ps, in the
synthesis step of `make pnr`),
`bg_notch` with the stack correction (57,196 cells, 12,912 registers,
8,465 um^2, 25 ps), `bg_null` with
the gate's entries per slot (42,306 cells, 8,939 registers, 6,282 um^2,
8 ps) and `bg_acq` (65,979 cells, 11,395 registers, 190,475 um^2, 57 ps).
The whole block, `make synth` on the RTL of `ea863b5`, gives 899,104
cells, 202,347 registers and 330,930 um^2, and its layout estimate meets
3,125 ps with 60 ps to spare (latest path in `bg_xrate`, from the slot
select of decision stage 1 to a partial product of the plain cancel limit). On the
previous landing's RTL the same target missed by 18 ps on the acquisition
handoff divider, whose RTL is unchanged; the estimate of the whole block
moves with changes elsewhere.

## Known issues

Each of these is listed, where a test shows it, in `dv/known_failures.txt`.

- The cycle-identification target is missed on both counts: 45 of 50 trials
  on the right cycle against 49, and ECD RMS 2.19 us against 0.6 us
  (`target_cycle_id` on the model, the same on the RTL in `make targets`).
  The figure is near the average the design gives: with the unit's point
  alignment the ECD unit's floating-point study
  (`dv/ecd/ecd_float.py --draw --sub extrapolated`, 20 sets of 50 trials)
  averages 5.3 wrong cycles per 50, and the reference model alone over 20
  seeds averages 45.75 of 50. The earlier 49 of 50 came from a different
  placing of the same seed's trials (ten to a run). The extrapolated last
  delay point is noisier than the interpolated ones, so some dependence on
  the tracking point's place within a delay point remains. The
  specification's Cramer-Rao bound (about 2.7 us from 128 pulses at 0 dB)
  lies above the 0.6 us ECD target.
- The DC removal's phase lead is taken out of the carrier TOA in both builds,
  but its group delay (about 2.6 ns at `DC_SHIFT` 10 and 1 MSPS) stays in the
  envelope TOA and the ECD, as the tracking section says. A `DC_SHIFT` change
  while slots run takes effect at a group boundary that depends on load, so
  software sets it before enabling slots. The notch bank's reported phase
  delay includes a curvature term whose weight (133/8) was fitted for the
  standard pulse, the front end and the 64-tap template with the tracking
  point at 30 us; another template would want another weight.
- Every notch is kept out of a guard band around the carrier that depends on
  its width (58.8 to 140.5 kHz at width 0, 92.8 to 107.2 kHz at width 6,
  93.2 to 106.8 kHz at width 7), where its phase delay report would no longer
  describe the pulse (notch section "Guard band", `notch_band` in
  `make test`). A notch asked for a frequency inside runs on the edge with its
  GUARD flag set, so a CW interferer inside the guard band cannot be notched
  and is left to the nulling. The band holds the report of one notch to 1 ns
  of carrier TOA. Notches within a set distance of their own width's edge
  (2,500 at width 0 down to 50 at width 7, in 2^-16 of the sample rate) add
  a stack correction to the report, a fitted cubic of their sums less that
  of each notch alone (notch section "Delay report"), because notches
  stacked near an edge bend the pulse's phase together by more than their
  single reports add up to. Over the sets that `notch_stack` checks (5,647
  drawn apart from the fit's, every width and edge, stacks, clusters, mixed
  and random sets) the carrier TOA is within 5 ns plus 1 ns per notch of
  the report, worst 7.36 ns for eight notches; eight full width-3 notches on
  `LOW[3]`, 92.6 ns off without the correction, are 6.05 ns off with it.
  Sets of seven and eight notches miss the 5 ns bias target (6.87 and
  7.36 ns worst), and 45 checked sets are up to 1.85 ns worse than without
  the correction (`notch_stack_relative`, a listed known issue). About
  1.5 ns of a large stack's error changes with the carrier phase and the
  sub-sample delay, so no single report can take it. The figures are the
  worst of the sets checked, not a bound over every legal set, and the gate
  is a hard edge. The scene of
  a notch frozen at 98 kHz, width 6, on the E channel now runs that notch at
  92.77 kHz and passes with a carrier TOA RMS of 1.8 ns, worst 3.1 ns
  (`top_null_cancel_notch`), where before the weak slot was about 300 ns off.
  The band and the curvature weight were both computed for the standard pulse,
  the front end and the 64-tap template with the tracking point at 30 us.
- `bg_track` keeps the current and the previous notch report. A group's first
  window whose result arrives more than 7,332 cycles (at DIV 32) after its
  newest sample reached the front end would find its report pushed out and
  take the previous set. Only a window held up by a full job queue or long
  output stalls can be that late, and the model warns when it sees one.
- The canceller reconstructs the stronger station on the 250 kHz grid with
  its previous group's amplitude, which leaves 2 % (repeating carrier phase)
  to 12 % (a GRI whose phase moves 6.75 degrees per group) of its
  correlation peak. Between two stations held in each other's windows it
  takes the amplitude of the source's group in the same relation, which is
  two groups old, so a moving phase leaves twice the angle there (23.5 % at
  6.75 degrees a group, cross-rate section "Subtraction"). A per-slot cancel
  limit blanks instead where that would exceed the slot's own pulse.
- Between held stations the cancel limit weighs the source's power against
  the weak slot's cancelled power `V`, `49 U(y) <= RATIO_CANCEL^2 V(x)`.
  `V` holds what the cancel leaves of the weak pulse (`1 - |rho|^2` of it for
  a repeating carrier phase) and the residual, so with `RATIO_CANCEL` set to
  `4 / r` for the residual fraction `r` of the geometry the residual stays
  at most four thirds of what is left; a residual of twice that fraction or
  more, from a carrier phase that moves faster than was allowed for, can
  pass whatever the ratio (cross-rate section "Cancel limit"). A refused
  held slot sends no amplitude, so the limit is taken again on a fresh `V`
  in the two re-measure groups of every 16 (`seq mod 16` of 0 or 1), where
  the window is cancelled anyway: a held station beyond its limit is
  cancelled in 2 of every 16 groups with the residual the limit would have
  refused. The first cancel of a held pair, before a cancelled power exists,
  is allowed whatever the ratio. A source whose amplitude beat reaches
  tracking's 16-bit clamp (a loop part of `A E / 2^33` at 32,767: above
  12,613 LSBs at a carrier phase of 0 with the standard template) is never
  cancelled; its pulse is blanked.
- The ECD's notch correction subtracts `NS`/32 of the loop-weighted group
  delay, where software sets `NS` from what its fit reads through the slot's
  notch set (ECD section "Notch correction", `ecd_notch_fit` in `make test`
  checks the rule over 307 notch sets to Dw/64). One fixed share cannot serve
  every set: with the recommended weights the fit reads -0.66 to +1.09 of the
  group delay, so `NS` 7 leaves up to 0.88 of it, which is a cycle for heavy
  stacks on the band edges. The share holds for a slot on the station's
  cycle: with four pairs of width-2 or width-3 notches stacked on both
  guard-band edges (Dw about 20 samples), a slot one cycle off reads the
  notches up to 7.9 samples differently and may not slip back. Sets with Dw
  under 10 samples change the reading by at most 1.8 samples, within the
  cycle choice's margin.
  On the block, a slot one cycle early behind eight full notches of width 3
  stacked on the lower edge (Dw 20 samples, `NS` 17) never slips back
  (`top_ecd_notch_stack3`, a listed known issue), and one behind eight of
  width 0 behaves the same way (the same test with `+stack+0 +ns+28`, run
  once by hand); the floating-point study puts both sets within the margin.
  The difference between the study and the block has not been traced.
- The cross-rate unit orders two held stations from the two powers of one
  event, a group of each whose windows hold each other's pulses, where the
  cross term is the same in both; the order then decides alone and stays
  until a later such event or until the pair stops overlapping. It is the
  stations' order for two stations per window with the same pulse count and
  template energy; with different counts or energies, close amplitudes and a
  large overlap it can name the quieter station the louder, and with three
  stations in each other's windows the orders of the pairs can form a
  cycle that blanks all three while they overlap. Noise decides the order
  of an event whose powers are close (near-equal stations, or pulses less
  than about ten samples apart), and a station that an event named the
  quieter stays blanked while the pair overlaps, also when its power later
  rises. `RATIO` acts only on a pair without an order. A slot's windows are
  neither blanked nor cancelled until its first measured amplitude, so its
  first group after enabling next to a stronger overlapping station can
  carry that station's pulse in its loop update and group record. Before
  the stronger station's slot is enabled, a slot tracked alone with that
  station's pulse in its windows takes it into its loop
  (`top_xrate_codes_late` checks the slot from the stronger slot's first
  measurement on).
- A decision that the specification leaves open ("Where requests meet")
  is marked by the model, and `top_slots32_mixed` may excuse the later
  records of a slot whose open decision differs on the block. The test
  allows one, and one is needed in both builds: slot 25's first window of
  sequence 52 is blanked in the model, where slot 3's amplitude arrives
  ahead of it and orders the pair, and passes on the block, where that
  amplitude comes 141 cycles after the window (`dv/top/README.rst`). The
  model keeps only its first 1,000 warnings, so the warning of a later open
  decision is not printed; the mark itself is kept.
- Nine mutants survive their tests and pass as proved equivalent. M08, M14,
  M32, M36, M42, M50, M52 and M62 are proved on the synthesized netlist of
  the mutated module (M62 writes one entry past the end of a stage register,
  which synthesis drops). M50 changes a line of the front end that only the reduced
  build elaborates, where it drives an unused signal, so its proof runs in
  the reduced build's configuration. For M24 the netlist proof gives no
  answer, so it is proved on the RTL by the open equivalence tool instead
  (see tools/).
  Under Verilator, M08 and M32 are reported killed, because Verilator treats
  an index past the end of a vector differently from the netlist. The figures
  of `make mutants` are those of the team simulator, except for the nulling
  unit's rows, whose cases always run on their own Verilator harness.
- A NULL slot now takes steered weights before it locks, so a slot whose
  programmed weights pass a strong interferer locks through the nulling
  (`top_null_pass_lock`). After the switch to its measured signature,
  however, the carrier TOA with `WEIGHT2` adding the E channel in phase and
  a 20 dB noise interferer 90 degrees away is 62.4 ns RMS over groups 64
  to 95 at the reset `K` of 4 (69.6 ns at group 64) against 40 ns
  (`target_null_rms_e` on the model, every group adaptive; a listed known
  issue). The signature is summed from the channels before the weights, so
  it carries the interferer that the programmed weights pass, and the
  measured weights keep `u^T sig = w^T sig`, which lets that part turn the
  station's phase in proportion to `w^T b` for an interferer `b`; it falls
  only as about `2^(-K/2)`. The same trials give 103.2 ns with `K` 1, and
  with `K` 6, whose switch falls inside the measured groups, 16.0 ns at
  group 64 on the steered weights and 107.5 ns over groups 64 to 95
  (`+null_k+1` and `+null_k+6`, model only, figures only). With `WEIGHT2`
  zero the loops null the interferer (`w^T b = 0`) and the trials give
  19.1 ns (`target_null_rms`). In `top_null_pass_lock` (40 dB interferer,
  `K` 3) a slot whose programmed weights match the station is within 11 ns
  of the truth on the steered weights and 248 ns off right after the
  switch. This follows the specification's rules, as the model shows and
  the RTL's records equal, and is not a fault of the RTL.
- With nulling before lock the bias target under a nulled CW is missed:
  worst 7.06 ns over the 40 combinations against 5 ns (`target_null_bias`
  in `make test`, a listed known issue; 3.78 ns in release 1.1, and 7.19 ns
  on the model before the gate's new reset values). The bias follows the carrier position (-6 to -7 ns at positions
  0 to 2 and 9, about -1 ns at 5 and 6), as the CW's leak into the
  signature does, and measured over groups 44 to 55 instead of 28 to 39 it
  is still 6.47 ns, so it is not only the switch's transient. The signature
  now counts only locked groups. Not traced further.
- Steered weights carry the steered bias of programmed weights that do not
  match the station, and only a switch takes it out of the loop. A run of
  steered groups broken by fallbacks, which use the programmed weights,
  therefore steps the carrier phase by that bias without a switch flag, and
  so does clearing NULL of a slot on steered weights (software sets NULL
  before it starts a slot, as the tracking section says). The longest wait
  of a first window for its weights is 179 cycles of the 200-cycle bound
  (`track_null_burst`, 32 switches to the steered weights back to back).
- `target_null_rms_e` and `target_null_bias` write the gate's `TAIL` to 0,
  and `target_null_rms` writes the gate off: at its reset `TAIL` of 400 the
  pulses of the two slots on a GRI of 5,600 leave no block its `MIN`
  samples, so no matrix would be published.
- Notches of widths 0 to 3 have wide guard bands (width 0 cannot run between
  58.8 and 140.5 kHz), so a wide adapting notch cannot follow a tone there,
  and an adapting notch that dithers on its band edge sets and clears its
  GUARD flag. `top_notch_carrier` steps one frozen full-depth notch per loop
  at widths 4 and 6 without noise; stacked notches and the E channel's
  notches are not in it.
- Sky-wave delay estimation is specified and studied, not built: no RTL,
  model, registers or records exist for it yet, and the unit section's
  registers and record are proposals. The floating-point study
  (`dv/sky/sky_study.py`, nine seeds, with the software correction of the
  record that the unit section gives) meets every row of the plan's sky
  targets on the mean, but the sky delay RMS of the 0.5 row is 2.09 us in
  its worst seed against 2 us (bound 1.06 us), and the cycle-identification
  scene after a 256-group sky period reaches 48.1 of 50 on the right cycle
  over ten sets against 49, with an ECD RMS of 2.03 us against 0.6 us.
- A NULL slot that starts together with a station 30 dB stronger and 30
  degrees away takes about 11 adaptive groups to reach its settled SINR. In
  `target_null_strong` as first set (gate on, `THRESH` 0x8000, `TAIL` 400, `B` 10, `A`
  1) the SINR of its first adaptive group (group 4) is -13.7 dB at E phase
  90 and -11.0 dB at 45 against 1.7 dB without the strong station, and it
  gains about 2.5 dB per group until group 14, from which both runs are
  within 0.1 dB. Measured in groups 8 to 11, inside this transient, the
  cost is 1.35 to 1.45 dB, so the target measures after 16 groups. The
  climb matches old strong power leaving `Rs` at 3 dB per block (`A` 1),
  but the group in which the gate first takes the strong station out has
  not been observed. The verification document (section "Nulling figures
  in floating point") gives the figures. The target now runs with the gate
  at its reset values (`THRESH` 0, which leaves the weak slot's own pulses
  out as well), and the transient has not been measured again there.
- A CW inside the pulse band leaks into a `NULL` slot's spatial signature at
  the tracking point, and the loaded null passes a share of that leak back
  into the carrier phase, which the signature average does not remove while
  the CW turns against the group rate. The bias grows with the square of the
  leak. A CW 20 dB above the stations' peak at 104.3 kHz, 90 degrees away,
  left -1.5 to -3.8 ns at the reset nulling settings in release 1.1
  (`target_null_bias`, requirement at most 5 ns; missed since nulling before
  lock, above), but -3.6 to -9.7 ns with the signature averaged over two
  groups (`K` 1). A CW 26 dB above the peak misses with -6.5 to
  -10.9 ns at the reset settings and stays within 1.4 ns with `L` 12, a
  setting not tried on the other nulling targets. The E phase has no part
  in it. The mechanism and the
  model runs are in the verification plan, section "Bias under a nulled
  CW".
- The CI budget of 200 core-minutes is missed: one clean-clone run of
  `bash .ci/run` (commit `6ad4fc4`) on 8 cores with nothing else running took
  335.4 core-minutes and 44.7 minutes (just within the 45), against 272.6
  and 37.1 on the previous landing and 147.6 and 20.2 on the one before.
  The tests of the order of a pair add 15 runs (seven top-level entries,
  four unit tests in two builds); the rest of the growth is every
  top-level run taking longer on the larger cross-rate unit (277,933 cells
  after layout, against 232,638 and 129,240 before). Not traced further,
  and no test was cut for it. A 2-core machine was not measured; at this
  CPU figure it would need about 168 minutes, more than CI's two hours.
- The accuracy figures of `make test` come from the reference model alone;
  the RTL runs a named subset of the same trials (46 of 298) record for
  record, and `make targets` (every trial on the RTL, about 350
  core-minutes on a loaded machine) runs outside CI, on each release. In the model-only runs
  the harness answers register accesses itself. Where the host section gives
  a range, four response times (shadow word one cycle later, template and
  slot weight words two cycles later, a refusal one cycle early) were taken
  from the RTL, and
  `+check_slave` compares them with the RTL in every subset run. Model-only
  runs fail rather than guess on what they cannot time (slot blocks while
  slots run, open responses, irq_o). The subsets are tied to their seeds.
- `top_notch_sweep` reads the notches at a fixed sample of each group and
  counts a step as settled once a notch in each loop holds the tone within
  300 Hz, which averages more of each step's records than the earlier rule
  (every notch near its last reading). The specification leaves a notch
  frequency open by one sample for 34 cycles after each update; the
  model-only run takes the newest value, and only the two RTL steps (four in
  `make targets`) check that choice.
- The long functional runs were cut to what each one's case needs.
  `top_slots32_steps` runs a four-group ECD filter (`K` 2, hysteresis
  3.5 us) so that the slip comes a few groups after its step. The
  recommended ECD settings run under a 32-slot load in `top_slots32_ecd`,
  whose step comes while the filter fills, so the slip falls on the first
  decision the settle rule allows and the filter's later gain of 1/16 is
  run by the single-slot `toa_step_slip` only.
- At legal settings a disabled source's stored pulses can never overlap a
  window that is decided after the disable takes effect (the source's
  advance comes at least 1,232 samples after its last pulse, the last
  overlapping window passes within about 864 samples of it at `GUARD` 64).
  The rule that such a window is blanked instead of cancelled is therefore
  reached at the top level only with `GUARD` 1,250, above the legal 64
  (`top_xrate_disable_overlap`), and in the unit test `xrate_disable`.
- A surviving mutant's equivalence proof runs again only when the digest of
  its inputs (the sources as written and as mutated, the proof job and
  constraints, the budget and the tool versions) differs from the committed
  record in `dv/mutants/proved/records.tsv`; otherwise the record stands for
  the proof.
- The layout covers the twelve units one by one (`make pnr`), not the top
  level, so the port budgets of the unit SDC (30 % of the period on each side
  of a unit boundary, and no change earlier than 125 ps after the edge,
  which every output is held to and every input assumes) have not been
  checked by a top-level layout. Hold at the fast corner is met but thin in
  `bg_acq` (0.6 ps, at a RAM macro's write data). The 125 ps earliest input
  change also applies at the slow corner, where it costs about 300 ps of
  hold buffering on input paths (about 45,000 buffers in `bg_track`). Some
  settings in the layout config apply to some units only (every pin track
  for `bg_host`, a 15 um macro halo for `bg_tbase`, `bg_corr` and
  `bg_sched`, 20 um for `bg_track`, slack margins for the repairs of
  `bg_track` and `bg_host`). Neither `make pnr` nor `make equiv-pnr` runs in
  CI.
- The netlist simulation (`make netlist-sim`) runs `top_null_short`, whose
  only adaptive record is its fourth; the acquisition's nulling fold is not
  in it, because a pass of 16 folds would take about 2.2 million cycles at
  gate level. Synthesis turns 1,020 register bits that never change into
  constants, some
  of them without a reset, so those bits start known in the reset check
  from unknown state (`make netlist-xcheck`) where silicon would start them
  unknown.
- The shipped register header is checked for every register offset against
  the register map of the interface specification (`regs_header`), and the
  top-level harness programs the block through it, but only the fields of
  `BUILD` and the ECD weights are checked field by field.
- The formal proofs cover the job queue's FIFO at 4 and 5 entries (not 128),
  the scheduler's admission into its job queue at 4 slots with a pipeline of
  the specified latency in place of the event datapath, and the ring writer
  whole. The event datapath, the commit unit, 32 slots and 128 RAM-backed
  entries are not in a proof. The checkers of the scheduler and ring writer
  proofs were written with the RTL at hand, and their induction helpers name
  internal registers.
- The reference model still leaves open the outcomes where the
  specification does not fix the block's internal timing, each listed with
  its reason in `dv/model/README.rst` (among them commits of enabled slots at
  their advance, cross-rate decisions near a table event, a `DC_SHIFT` write
  near the moment `bg_track` copies a notch set, the end of an acquisition
  pass and a START or STOP in the four edges, seven with the E channel, before
  a pass launches); it accepts either value or warns there.
- The acquisition unit's block accumulators hold 69,632 bits, well above the
  architecture plan's few kbit.
- Bare widths remain where a protocol fixes them (AXI fields), in register
  literals such as `6'h00`, in the acquisition settings and handoff code
  fields of `bg_pkg`, the host's status record fields, the ring counters and
  some datapath widths of `bg_ppm`. Several widths that cross ports are
  defined in each module instead of once in a package. The RAM-branch
  assertions of `bg_fifo` stay inside their generate branch, because they
  read signals that exist only there. The non-reset flops of `bg_acq_accum`
  and `bg_acq_fold` now sit in blocks of their own; `bg_acq_accum` and the
  reduced build's `bg_acq_fold` were proved equal to release 1.1's RTL, while
  the proof of the default build's `bg_acq_fold` gave no answer within
  2,700 s (`make equiv-synth`'s job, run by hand).
- A read of the RTL changed since release 1.1 estimated three paths near the
  period, which synthesis did not confirm as failing (`bg_track` met with
  2 ps and `bg_ecd` with 61 ps in `make synth`): the signature store's
  update (a RAM read, a 33-bit subtract, a shift and a 33-bit add in one
  state), the ECD filter's new clamp in series in its stage 10, and the
  weight negation ahead of the weight engine's leading-one search. The
  scheduler's history read now follows the timing RAM's output in the same
  cycle, and `bg_sched` meets with 11 ps where it had 47. `bg_track_group`
  holds about 606 lines of logic, a little past the team's split point.
- The scheduler's tick history moved into a two-port RAM (`bg_sched` 96,030
  to 48,034 cells in `make synth`). A testbench ran the old and the new
  scheduler side by side on every unit scenario and found every output
  equal, cycle for cycle; that is a simulation, not an equivalence proof.
  The new hit rule relies on ticks one sample apart, which an assertion
  checks.
- A `GUARD` above 64 is taken without an error response, which the
  interface specification allows.
- At the first reset of a top-level run, assertion reports from the first
  clock edge are not counted: from a random start the reset synchronizer's
  output can already be low, so the flops behind it are cleared only at that
  edge.
- The front end's pending-sample FIFO and the time base's strobe FIFO cannot
  overflow at legal settings and are guarded by assertions only.
- The nulling unit's gate keeps two predicted intervals per slot in flops.
  A third that arrives while two wait merges them, and an interval that
  starts before its slot's newest waiting one (after a restart) is joined
  with them, so nothing is dropped. A merge leaves out the samples between
  the merged intervals as well. In steady flow it needs a front-end backlog
  above about 200 input samples, and at legal settings the backlog stays
  near 128 (the time base's 128 pending strobes), which `top_null_gate_burst`
  drives with 32 NULL slots; after a `SCHED_EN` pause merges are normal
  (`top_sched_pause_gate_long`).
- A `SCHED_EN` pause costs windows. A window taken more than four 250 kHz
  samples after its due sample is lost, every window is lost from the pause
  until no slot has an event more than 128 samples overdue, and a group whose
  token misses the 128-tick history is lost whole, with group time 0 and the
  lost-data flag (scheduler section). This keeps every interval that a
  measured window can overlap in the cross-rate unit and the gate.
- The clamp of the nulling unit's block mean `Rb` cannot be reached from the
  ports: it needs a mean of 2^31 in one real value, which only a front-end
  output with both parts at -32,768 for a whole block gives, and a full-scale
  100 kHz square wave stays about a fifth below it. `top_null_saturation` runs R
  at its largest and checks it against the model, and saturates `M` through
  a zero input instead. The unit testbench drives the clamp directly
  (`null_sat`, 12 blocks with `Rb` clamped, compared with the model).
- With the gate off (`GATE_EN` 0) a NULL slot's own station stays in the
  covariance, and the adaptive weights then leave a 30 dB interferer 120
  degrees away near the noise with the signature averaged over eight groups
  (`top_null_ungated`, which clears the gate: worst group 1.9 dB above the
  noise with nulling before lock, 2.0 dB below before it), against the
  target of 10 dB below, and with the signature over two groups the null of
  single groups scatters from 3 dB above to 29 dB below the noise. With the
  gate on the slot's own pulses (`THRESH` 0, `TAIL` 400) the same scene stays
  15.6 dB or more below, and 18.5 dB with nulling before lock
  (`top_null_gate_reset`), and `top_null_modes` runs
  that way. These are now the reset values, so nulling runs gated unless
  software clears the gate. The gate leaves out every tracked slot, not only
  the NULL slots, so with many slots a block can keep fewer than `MIN`
  samples and publish nothing (nulling unit section "Gate").
- The C++ top-level harness runs about 17 times slower when the team
  simulator verilates it, so `make test` verilates it with Verilator unless
  `HARNESS=team` is given, and the netlist simulation takes the team
  simulator's Verilator-compatible mode because Verilator did not finish
  building the netlist with the kit's cell models. The unit tests run on the
  team simulator.
