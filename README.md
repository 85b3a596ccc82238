# burgundy-eloran

burgundy-eloran is an eLoran timing-receiver IP block in SystemVerilog. It
samples two crossed H-field loops at 1 MSPS, acquires stations by folding
group pairs, tracks up to 32 station slots by carrier phase, identifies the
carrier cycle from the envelope-to-cycle difference (ECD), keeps a disciplined
time of day with a PPS output, and writes 32-byte group and data-pulse records
into a ring in memory. It runs on one 320 MHz clock and targets ASAP7.

```
 adc_sample_o <── bg_tbase: divider, sample index and timestamps, time of day, PPS ──> pps_o, pps_fine_o
 adc_valid_i, adc_a_i, adc_b_i
      │
      ▼
 bg_fe: DC removal ─► bg_notch (8 LMS notches per loop) ─► 100 kHz mixer, CIC, FIR
      │ 250 kHz (tracking)                                 │ 62.5 kHz (acquisition)
      ▼                                                    ▼
 bg_sched (32 slots) ─► bg_xrate (blank or cancel) ─► bg_corr ◄─ chunks ─ bg_acq (fold buffers, peaks)
      ▲                        ▲ canceller on the feed      │ 16 delay points per loop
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
  reported at a fixed time and removed once each downstream.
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

The notch bank, the canceller and `bg_ppm` can be left out through the
configuration struct (`make ... BUILD=reduced`). The specification is in
`doc/` (start with `doc/interface.rst`); the register header is
`include/bg_regs.h`. The team tools and the steps they run are listed in
`tools/README.rst`.

## Build and test

```
make lint      [BUILD=default|reduced]
make test      [BUILD=default|reduced] [SIM=team|verilator]
make elab      [BUILD=default|reduced]
make mutants
make synth     [TOP=bg_top | TOP=<unit> LIST=rtl/<unit>.f]
make synth-all
make coverage
```

The test command used by CI is `bash .ci/run`, which installs what the checks
need, runs lint, elab and test on both builds and the mutants, and ends with a
line `N passed, N failed`.

## Measured results

Each figure names the make target that measured it.

| figure | value | target |
| --- | --- | --- |
| unit and top-level tests, default and reduced builds | 306 passed, 2 failed (both listed known issues) in one run of `bash .ci/run`, 352 passed and 2 failed with the mutants | `make test` |
| carrier TOA bias, no noise, 40 phase and fraction combinations | worst 2.92 ns (requirement: at most 5 ns) | `make test` (`target_toa_bias`) |
| carrier TOA RMS after 64 groups at 10 dB | 15.3 ns at group 64 over 16 trials, 17.2 ns over groups 64 to 95 (requirement: at most 40 ns) | `make test` (`target_toa_rms`) |
| cycle identification at 0 dB with a sky wave from 10 to 65 samples | 41 of 50 trials, ECD RMS 1.93 us (requirement: 49 of 50, ECD RMS 0.6 us) | `make test` (`target_cycle_id`) |
| acquisition at -6 dB within 16 folds | 47 of 50 trials (requirement: 45 of 50) | `make test` (`target_acq`) |
| acquisition pass at fold depth 16,384, 16 taps, no tracking load | 611,951 cycles (limit 1.1 million) | `make test` (`acq_full`) |
| the same pass with 8 and 4 taps (SUM8, SUM4) | 320,739 and 179,015 cycles | `make test` (`acq_full_modes`) |
| top-level carrier TOA bias with a CW tone stepped across four notches | settled means -3.47, -2.95, -3.25 and -2.50 ns at 84, 88, 112 and 116 kHz (requirement: at most 5 ns) | `make test` (`top_notch_sweep`) |
| formal proofs (job queue at 4 and 5 entries, flop and RAM, ring pointer) | 5 of 5 proved, unbounded | `make test` (suite `formal`) |
| mutants | 42 drawn: 36 killed, 6 survive their tests and are proved equivalent (5 on the netlist, 1 on the RTL) | `make mutants` |
| equivalence of each unit's synthesized netlist with its RTL | 11 of 11 units proved | `make equiv-synth` |
| line and branch coverage of `rtl/`, 23 top-level tests and the RAM testbenches | 98.1 % lines, 95.2 % branches on a copy of the tree taken during this work; every cover point of the plan reached except `axi.b_in_stall_window`, which no legal run can reach | `make coverage` |

Synthesis at the ASAP7 slow corner (3,125 ps), default build, by the layout
estimate of the synthesis tool (`make synth-all`):

| block | cells | registers | area (um^2) | slack (ps) |
| --- | --- | --- | --- | --- |
| bg_tbase | 9,574 | 2,860 | 2,760 | 11 |
| bg_fe | 23,007 | 5,863 | 4,406 | 180 |
| bg_notch | 30,916 | 7,518 | 4,664 | 16 |
| bg_sched | 54,201 | 15,014 | 10,671 | 27 |
| bg_xrate | 84,510 | 19,651 | 12,881 | 10 |
| bg_corr | 116,132 | 24,678 | 21,047 | 7 |
| bg_acq | 51,352 | 9,820 | 188,324 | 91 |
| bg_track | 126,959 | 31,023 | 20,809 | 27 |
| bg_ppm | 23,665 | 4,757 | 3,403 | 38 |
| bg_ecd | 52,563 | 11,850 | 7,694 | 5 |
| bg_host | 28,518 | 7,750 | 5,705 | 147 |
| bg_top | 576,801 | 133,131 | 278,791 | 69 |

The synthesis tool spends spare time on area, so slack near zero does not mean
a path near its limit: for the thinnest units its speed estimate leaves
900 ps (`bg_tbase`) and 600 ps (`bg_corr`) at 3,125 ps, and both meet a
2,500 ps clock. The acquisition unit's area is mostly its fold-buffer macros.

## Known issues

Each of these is listed, where a test shows it, in `dv/known_failures.txt`.

- The cycle-identification target is missed after a second attempt: 41 of 50
  trials end on the right cycle and the ECD RMS error is 1.93 us
  (`target_cycle_id`; the first design gave 28 of 50 and 3.04 us). The two-pass ECD fit reads a slot one
  cycle off correctly over plus or minus 1.5 cycles, but a sky wave 10 to 25
  samples into the leading edge can still hold a slot one cycle off
  (ECD review, E1). The specification's Cramer-Rao bound (about 2.7 us from
  128 pulses at 0 dB) lies above the 0.6 us ECD target. In the ECD unit's
  floating-point study (`dv/ecd/ecd_float.py --draw`, 20 sets of 50 trials)
  the sky-wave bias alone and the noise alone each give about one wrong cycle
  per 50 and 2.0 to 2.2 us, so each cause alone is at the limit. The unit
  study gives about 47 of 50 where the block gives 41; the difference has not
  been traced.
- The carrier TOA of every record carries about -2.8 ns from the front end's
  DC removal (its phase lead at 100 kHz with `DC_SHIFT` 10), notch or not,
  which takes more than half of the 5 ns bias budget. The notch bank's
  reported phase delay includes a curvature term whose weight (133/8) was
  fitted for the standard pulse, the front end and the 64-tap template with
  the tracking point at 30 us; another template would want another weight.
- In a test bench that feeds `bg_fe` strobes on consecutive cycles, its
  `a_input_order` assertion fires under Verilator but not under the team
  simulator. Legal settings never give such strobes; the cause has not been
  looked into.
- The canceller reconstructs the stronger station on the 250 kHz grid with
  its previous group's amplitude, which leaves 2 % (repeating carrier phase)
  to 12 % (a GRI whose phase moves 6.75 degrees per group) of its
  correlation peak. A per-slot cancel limit blanks instead where that would
  exceed the slot's own pulse.
- Six mutants survive their tests and pass as proved equivalent. M08, M14,
  M32, M36 and M42 are proved on the synthesized netlist of the mutated
  module. For M24 the netlist proof gives no answer, so it is proved on the
  RTL by the open equivalence tool instead (see tools/). Under Verilator, M08
  and M32 are reported killed, because Verilator treats an index past the end
  of a vector differently from the netlist. The figures of `make mutants` are
  those of the team simulator.
- `make coverage` is not part of CI. It builds its own harness and runs 23
  top-level tests and the two RAM testbenches (21 minutes with two jobs on a
  shared 8-core machine, plus the harness build). The plan's cover point
  `axi.b_in_stall_window` cannot be reached: the ring writer's `bready` is
  always high, so BVALID is taken in the cycle it rises and is never high
  inside a stall window. It is listed as unreachable in
  `dv/top/coverage_exclude.txt` with that reason and reported as not reached.
- `bash .ci/run` took 49 minutes on 8 cores (one run on a clean clone), over
  the half hour aimed at, after a second attempt (the first run of the
  previous layout took 75 minutes). Its top-level tests simulate about 1,200
  million cycles at 40 to 80 thousand cycles per second on each core, about
  400 core-minutes, so no ordering on 8 cores gets far below 50 minutes. The
  acquisition target's ten parts are 312 million of those cycles and run at
  the same speed per cycle as the rest. Both builds now share one schedule on
  every core, the two harness builds run first (about a minute each), and the
  harness is compiled with link-time optimisation (10 to 17 % less CPU per
  run). Half an hour needs fewer simulated cycles or a faster model.
- Which notch set a group is corrected with depends on when its first
  window's result reaches `bg_track`, so on the correlator queue, within
  about 100 cycles of a report change. The specification bounds that time
  but does not fix it. After each reset with every unit busy
  (`top_reset_all_busy`), slot 15, whose GRI is a multiple of 256 samples,
  has every group's first window about 135 cycles before a report change;
  the design latches the new set where the model assumes the old one, and
  seven records differ. A rule that latches by the report's sample index
  would make the correction independent of the load, but it is not built.
- Timing rests on synthesis estimates. Every unit's synthesized netlist is
  proved equal to its RTL (`make equiv-synth`, run once on every unit, not in
  CI), but place and route (`make pnr`), hold timing, the equivalence check
  of a routed netlist and the netlist simulation have not been run.
- The formal proofs cover the job queue's FIFO at 4 and 5 entries (not 128)
  and the ring writer's pointer module, not the burst engine or the record
  FIFO.
- The reference model still leaves open the outcomes where the
  specification does not fix the block's internal timing, each listed with
  its reason in `dv/model/README.rst` (among them commits of enabled slots at
  their advance, cross-rate decisions near a table event, the notch set a
  group latches, the end of an acquisition pass and a START or STOP in the
  four edges before a pass launches); it accepts either value or warns there.
- The acquisition unit's block accumulators hold 69,632 bits, well above the
  architecture plan's few kbit.
- At the first reset of a top-level run, assertion reports from the first
  clock edge are not counted: from a random start the reset synchronizer's
  output can already be low, so the flops behind it are cleared only at that
  edge.
- The front end's pending-sample FIFO and the time base's strobe FIFO cannot
  overflow at legal settings and are guarded by assertions only.
- The C++ top-level harness runs about 17 times slower when the team
  simulator verilates it, so `make test` verilates it with Verilator unless
  `HARNESS=team` is given. The unit tests run on the team simulator.
