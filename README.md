# burgundy-eloran

burgundy-eloran is an eLoran timing-receiver IP block in SystemVerilog. It
samples two crossed H-field loops at 1 MSPS, tracks up to 32 station slots by
carrier phase, identifies the carrier cycle from the envelope-to-cycle
difference (ECD), keeps a disciplined time of day with a PPS output, and writes
one 32-byte record per tracked group into a ring in memory. It runs on one
320 MHz clock and targets ASAP7.

```
 adc_sample_o <── bg_tbase: divider, sample index and timestamps, time of day, PPS ──> pps_o, pps_fine_o
 adc_valid_i, adc_a_i, adc_b_i
      │
      ▼
 bg_fe: DC removal ─► notch hook ─► 100 kHz mixer, CIC, FIR ─► 250 kHz (tracking), 62.5 kHz (acquisition)
                                                 │
 bg_sched (32 slots, job queue) ──► bg_corr (sample ring, templates, 16 complex MAC lanes, tree)
      ▲                                          │ 16 delay points per loop
      │ group update                             ▼
      └──────────── bg_ecd ◄── bg_track (loop combining, carrier and envelope loops, SNR, lock)
                       │ group records
                       ▼
 bg_host: AXI4-Lite registers, shadow and commit, AXI4 ring writer, interrupts ──> irq_o
```

## Features

- Two 16-bit converter streams with a programmable strobe divider (DIV 32 to
  1023) and converter latency, framing errors handled by zero insertion or
  drop.
- Exact 10-phase 100 kHz mixing, CIC and FIR decimation to 16-bit complex
  baseband at 250 kHz and 62.5 kHz.
- 32 station slots with shadowed settings committed at group boundaries,
  A/B phase codes, 1 to 16 pulses per group, fractional group repetition
  intervals.
- Correlator with 64 real 16x16 multipliers in 16 complex lanes, shifted
  broadcast from one sample register, reduction tree taps for acquisition.
- Second-order carrier loop, envelope loop, SNR and lock per slot; ECD fit
  with software weights, ECD filter, cycle choice with hysteresis and slip
  events.
- Time of day with 48-bit seconds, 32-bit ns and a 16.32 ns increment;
  load, step and slew; PPS with a 5-bit fine delay code.
- AXI4-Lite register slave and an AXI4 64-bit ring writer for records.

The specification is in `doc/` (start with `doc/interface.rst`). The team
tools and the steps they run are listed in `tools/README.rst`.

## Build and test

```
make lint  [BUILD=default|reduced]
make test  [BUILD=default|reduced] [SIM=team|verilator]
make elab  [BUILD=default|reduced]
make synth [TOP=bg_top | TOP=<unit> LIST=rtl/<unit>.f]
make mutants
```

The test command used by CI is `bash .ci/run`, which installs what the checks
need, runs lint, elab and test on both builds and the enabled mutants, and
ends with a line `N passed, N failed`.

## Measured results

Each figure names the make target that measured it.

| figure | value | target |
| --- | --- | --- |
| unit and top-level tests, default and reduced builds | see the closing line of `bash .ci/run` | `make test` |
| carrier TOA bias, no noise, 40 phase and fraction combinations | worst 2.91 ns (requirement: at most 5 ns) | `make test` (`target_toa_bias`) |
| carrier TOA RMS after 64 groups at 10 dB | 15.3 ns at group 64 over 16 trials, 17.2 ns over groups 64 to 95 (requirement: at most 40 ns) | `make test` (`target_toa_rms`) |
| cycle identification at 0 dB with a sky wave | 28 of 50 trials, ECD RMS 3.04 us (requirement: 49 of 50, 0.6 us) | `make test` (`target_cycle_id`) |
| formal proofs (job queue at 4 and 5 entries, ring pointer) | 5 of 5 proved, unbounded | `make test` (suite `formal`) |
| mutants | 30 drawn, 27 killed, 1 proved equivalent by eqy, 2 waived as equivalent by reasoning | `make mutants` |
| synthesis at the ASAP7 slow corner, default build | 296,134 cells (68,692 registers), area 56,063 um^2, 3,125 ps met with 16 ps to spare by the layout estimate | `make synth` |

Line and branch coverage was measured once on the top-level functional tests
(94.9 % of lines, 87.6 % of branches of `rtl/`, by `dv/top/coverage.py` on the
Verilator build). It is not yet a make target and was taken while the RTL was
still changing, so it is indicative only. Place and route, the equivalence
check and the netlist simulation have not been run.

## Known issues

- The notch bank, the cross-rate unit (blanking and canceller), the
  acquisition unit and the data-pulse demodulator are not built. Their hooks
  in `bg_top` are wires in both builds, so the default build behaves like the
  reduced one. The acquisition registers are storage only (status and peaks
  read zero, HANDOFF has no effect). The top-level tests `xrate_collide` and
  `xrate_collide_reduced` fail for this reason and are listed in
  `dv/known_failures.txt`. The acquisition target cannot run.
- The cycle-identification target is missed: 28 of 50 trials end on the right
  cycle and the ECD RMS error is 3.04 us. Slots started one cycle late are
  pulled back in only 2 of 15 trials. The Cramer-Rao bound of the
  specification (about 2.7 us from 128 pulses at 0 dB) lies above the 0.6 us
  target. `target_cycle_id` is listed in `dv/known_failures.txt`.
- Branch coverage (87.6 %) is below the 90 % aim, and coverage is not a make
  target yet. Most missed branches are the RAM wrappers' macro paths, the
  correlator's acquisition modes, data pulses, cancelling and register
  decode.
- Timing rests on synthesis estimates only. Unit-level margins at the slow
  corner are thin: the front end and the ECD meet with 2 ps, the scheduler
  with 6 ps and the host with 14 ps to spare (`make synth TOP=<unit>`). Place
  and route, hold timing and the equivalence check were not run.
- The C++ top-level harness runs about 17 times slower when the team
  simulator verilates it (`e2e_short` took 323 s), so `make test` verilates it
  with Verilator unless `HARNESS=team` is given. The unit tests run on the
  team simulator.
- Mutants M14 and M24 survive and are waived as equivalent by reasoning
  (`dv/mutants/waived.txt`); no equivalence tool was run on them.
- The formal proofs cover the job queue's FIFO at 4 and 5 entries (not 128)
  and the ring writer's pointer module only, not the burst engine or the
  record FIFO.
- The reference model does not model late group updates, and accepts either
  outcome in a few one-cycle windows that the specification leaves open
  (TB_STATUS and SAMPLE_LO around a read, commit order among pending slots).
- At the first reset of a top-level run, assertion reports from the first
  clock edge are not counted: from a random start the reset synchronizer's
  output can already be low, so the flops behind it are cleared only at that
  edge.
- The ECD fit is linearised, so delays far from the tracking point read
  short (+10 samples reads as +6.4 on the standard pulse); the ECD hysteresis
  must stay below about 1 us.
- A PPS edge dropped by the fine-code rule (pulse still high, edge crossed
  again, or PPS disabled) raises no flag. The front end's pending-sample FIFO
  and the time base's strobe FIFO cannot overflow at legal settings and are
  guarded by assertions only.
- `bg_host`'s struct type parameters work only at their defaults.
- The CI run is sized for this machine's 8 cores; on 2 cores the target runs
  alone take about an hour.
