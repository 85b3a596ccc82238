Verification plan
=================

The block is verified at its ports. A C++ testbench drives ``bg_top`` cycle by
cycle, a bit-accurate C++ reference model (``dv/model``) gives every expected
register value, pin value and record, and a C++ pulse synthesizer
(``dv/synth``) makes the loop signals and knows their true time of arrival.
Accuracy targets are measured against the synthesizer, never against the
model. The same C++ testbench is built by Verilator 5.052 (which also gives
line and branch coverage) and by the simulator in its Verilator-compatible
mode. The build and run commands are in ``dv/top/README.rst``.

Testbench
---------

Every cycle the testbench samples the block's outputs before the rising edge,
lets each component see the handshakes of that edge, runs one cycle of the
model with the same converter inputs, and then drives the inputs of the next
cycle. The components are:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - component
     - job and checks
   * - AXI4-Lite master
     - reads and writes with AW before W, W before AW or both together, gaps
       between them and slow ``bready``/``rready``. It checks that a response
       belongs to an access in progress and that it holds still while it
       waits. Each access is handed to the model in the cycle its response
       first shows, and the model decides whether the response and data are
       legal.
   * - AXI4 memory slave
     - stands in for the ring's memory. AW, W and B can stall at random or in
       forced windows, and chosen bursts get SLVERR or DECERR. It checks AWID
       0, four beats of eight bytes INCR, ``awcache`` 3, ``awprot`` 0, 32-byte
       aligned addresses, ``wstrb`` all ones, ``wlast`` on the fourth beat
       only, stable payload while a valid waits, no valid or ``bready`` in
       reset, and at most four bursts outstanding (AW or W started, no B).
   * - converter model
     - answers each ``adc_sample_o`` after ``ADC_LAT`` cycles with the
       synthesizer's sample, and can leave a strobe unanswered or add a valid
       that no strobe asked for.
   * - PPS monitor
     - records each rising edge with its fine code and width, and checks the
       time-base section's rule for the fine code: it is stable from two
       cycles before ``pps_o`` rises, through the pulse, and does not change
       before the third low cycle after it.
   * - interrupt monitor
     - records every change of ``irq_o``. Register reads of ``IRQ_STATUS``
       are compared with the model.
   * - ring scoreboard
     - classifies every burst (written, refused with an error, or stale
       behind an error), checks the address of each written record against
       ``RING_BASE + 32 * (RING_WR mod 2^RING_SIZE)``, compares each record
       with the model, finds records the block dropped, and checks the record
       invariants below.
   * - cycle watchdog
     - each test has a cycle limit, and running past it is a failure.

Per cycle, ``adc_sample_o``, ``pps_o`` and ``pps_fine_o`` must equal the
model's. While the block is in reset, and until the first cycle after the
internal release, the slave's readies, both AXI responses, ``adc_sample_o``,
``pps_o`` and ``irq_o`` must be low, and the ring master must drive no valid
and no ``bready``. Every run starts from random register contents
(``+verilator+rand+reset+2``, built with ``--x-initial unique``) with a
fixed seed, with assertions on, and an assertion that fires fails the test.

Invariants
~~~~~~~~~~

The scoreboard checks these on every group record, without the model:

* Each scheduled window is processed exactly once, in time order per slot.
  Within a slot the group sequence steps by one from record to record and
  the A/B parity alternates, unless the record says that one was dropped
  before it. The pulses accumulated, blanked and lost add up to the slot's
  pulses per group (data pulses left out unless DATA_ACCUM is set).
* Reported times agree with the time base within the fixed latency. The
  group time equals the time of day in the strobe cycle of sample
  ``floor(G)``, found from the record's start index. This holds at every
  converter latency, so it checks the sample-to-timestamp latency too.
* The chosen cycle changes only together with a slip event, and every slip
  changes it.

Signals and ground truth
------------------------

The synthesizer works in samples of 1 us at 1 MSPS. A pulse whose tracking
point lies at ``T`` is

``s(t) = c * A * g_l * env(t - T + 30 - ECD) * cos(2 pi (t - T) / 10 + phi)``

with ``env(x) = (x/65)^2 exp(2 - 2x/65)`` for ``0 <= x < 500`` (peak 1 at
65 us), the code sign ``c``, the amplitude ``A`` and the loop gain ``g_l``
(``cos`` of the bearing for loop A, ``sin`` for loop B). The carrier peaks at
``T``, which is the slot time convention of the interface specification, and
the tracking point sits 30 us into the envelope for an ECD of 0. A sky-wave
copy adds the same pulse delayed, scaled and turned by its own phase. A
station repeats its group every GRI (samples with a fraction) and takes the
standard eLoran codes: master A ``++--+-+-``, master B ``+--+++++``, secondary
A ``+++++--+``, secondary B ``+-+-++--``. A TOA step from a chosen group on, a
CW tone with its own bearing and single-sample impulses can be added. The
result is rounded and saturated to 16 bits.

The noise is white Gaussian with standard deviation ``sigma_l`` in each
loop. White noise of variance ``sigma^2`` at 1 MSPS puts
``sigma^2 * 20 / 500`` into the 90 to 110 kHz band, and a carrier of peak
amplitude ``a`` has an RMS of ``a / sqrt(2)``. For a per-pulse SNR ``S`` (dB)
in loop ``l`` we therefore set

``sigma_l = (A * |g_l| / sqrt(2)) / (sqrt(0.04) * 10^(S/20))``

At 10 dB with ``A`` 6,325 and a 45 degree bearing this is about 5,000 LSB, so
the signal plus noise stays inside 16 bits. The synthesizer's self-test checks
the SNR by measuring the noise in the band with a DFT and the carrier peak
directly, and checks the carrier phase at the tracking point, the envelope
position, codes, sky waves and tones against separate floating-point
computations.

The template that software writes is made by the same code
(``bgsynth::make_template``): tap ``j`` is the envelope at ``4j - TRACK_PT``
samples from the tracking point, scaled so that the largest tap is 32,000,
with a zero imaginary part, because the baseband of the pulse has the
carrier's phase at the tracking point and a real envelope. A front-end
response can be folded in as a smoothing filter.

Tests
-----

Each test runs on the default and on the reduced build unless the table says
otherwise. Times are DIV 32 with an increment of 31.25 ns, so one sample is
still 1,000 ns, except where a test sets DIV itself.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - stimulus and checks
   * - ``selftest_components``
     - the drivers and monitors against scripted peers, each protocol check
       shown to fire on a planted violation (plain C++, no design)
   * - ``synth_selftest``
     - SNR, carrier phase, envelope, codes, sky wave, tone, quantisation and
       template against floating-point computations (plain C++)
   * - ``reg_access``
     - ID, VERSION, BUILD, round trips, every SLVERR rule reachable without
       traffic, either AW/W order with gaps, slow response acceptance, a read
       and a write of one address accepted in one cycle
   * - ``reg_random``
     - 3,000 random accesses over every block's registers, slot shadow words
       and templates (given known contents first, because reset leaves these
       memories alone), unmapped and unaligned addresses, partial strobes,
       random AW/W order and reads racing writes
   * - ``reset_first_access``
     - reset alone, release on the second edge, a write and a read presented
       in the first cycle after the release are accepted at once
   * - ``reset_mid_traffic``
     - reset during a split write and a running strobe, then registers back
       at their reset values
   * - ``reset_ring_burst``
     - reset with ring bursts in flight, four times: in the middle of a
       burst's beats, while its response is due, with four bursts waiting for
       B and records queued, and with an overflow drop's mark pending. After
       each release the ring registers and drop counters read zero, no beat of
       an abandoned burst goes out, and the next records start at
       ``RING_BASE`` without the dropped-before flag, one per group, each
       against the model
   * - ``adc_timing``
     - DIV 32, 45, 320 and 1023 with converter latencies 0, 17, 100, 5, 700
       and 4,095, a missing and an extra valid, ``SAMPLE_LO``/``HI`` and
       ``ADC_ERR_COUNT``
   * - ``adc_latency_max``
     - ``ADC_LAT`` 4,095 from the first strobe after reset. At DIV 1023 a
       missing answer gives one framing error and the pairing holds, and
       strobes still pending when ``ADC_EN`` clears are answered. At DIV 32,
       where 128 strobes are pending, one slot runs 8 groups end to end, each
       record against the model and, from the fifth on, its carrier TOA within
       100 ns of the truth
   * - ``pps_placement``
     - edges exactly on a cycle and one fraction LSB either side, offsets
       across a cycle, a fine increment over 40 seconds spreading the fine
       codes, pin by pin against the model
   * - ``e2e_short``
     - one slot enabled by commit, 8 pulses at spacing 320, GRI 4,240, 16
       groups from converter to ring, every record against the model
   * - ``e2e_station``
     - station settings: GRI 9,960, spacing 1,000, 8 pulses, 10 groups
   * - ``e2e_latency``
     - converter latency 100 (default build) and 0 (reduced build): the group
       times must still be the strobe timestamps
   * - ``reprogram_midgroup``
     - new weights, loop gains and lock thresholds committed in the middle of
       a group, then the slot disabled in the middle of a group
   * - ``tb_step_tracking``
     - a time-base step of -123,457.25 ns while tracking: the step flag, group
       times on the stepped time base, carrier TOA within 100 ns of the truth
   * - ``toa_step_slip``
     - a one-cycle (10 us) TOA step after 20 groups: exactly one slip and a
       cycle of +1 afterwards, carrier TOA on the new cycle
   * - ``ring_stalls``
     - random stalls on all channels (no drop), AWREADY held low over 14
       records (the burst engine and the 8-record FIFO hold 9, so exactly 5
       drops), BVALID held off over 16 records (4 in flight and 8 queued, so
       exactly 4 drops); no lost window and at most four bursts outstanding
   * - ``ring_b_window``
     - BVALID held off over 8 records: four bursts wait, ``RING_STATUS`` shows
       them and ``RING_WR`` holds. When the window ends the four responses are
       taken in its first four cycles, every B in the cycle it first shows,
       and the records follow in group order at consecutive ring indices
       without a drop
   * - ``ring_errors``
     - SLVERR and DECERR on chosen bursts, records arriving while stopped,
       re-arm: ``RING_ERR_DROP`` equals the refused and stale bursts plus the
       records missing from the ring, ``RING_WR`` counts the OKAY records
   * - ``ring_full``
     - a four-record ring that software does not read, then reads
   * - ``xrate_collide``
     - two slots on GRIs of 5,000 and 5,700 samples, so that their windows
       collide every few groups, the second station 20 dB stronger: the weak
       slot's colliding pulses must be blanked
   * - ``top_slots32_mixed``
     - all 32 slots enabled by one commit at DIV 32: two chains at their real
       GRIs (99,600 and 67,310 samples, spacing 1,000, the ninth master pulse
       as a one-pulse slot of the master's station) and 22 slots at the
       minimum spacing of 320 on GRIs from the minimum legal 4,240 up, some
       with a GRI fraction, other tracking points and 48 taps. The run ends
       once every slot of both chains has written an A and a B group
   * - ``top_slots32_burst``
     - 32 slots with one start, GRI 4,240, spacing 320 and template on one
       station, so all 32 tokens, windows and intervals fall due on one
       sample (the worst burst); every slot must report the same values
   * - ``top_slots32_commit``
     - 32 slots of two pulses, each station in its own 760-sample place of a
       24,320-sample group: one slot reprogrammed mid-group, one disabled
       mid-group and restarted, eight committed at once with unchanged
       settings
   * - ``top_slots32_reset``
     - reset twice in 32-slot traffic placed as in ``top_slots32_commit``,
       with a split register write and a ring burst outstanding, a read and
       a write accepted in the first cycle after the release, then all 32
       slots again
   * - ``top_slots32_steps``
     - a one-cycle TOA step on one station and a time-base step of
       -98,765.5 ns while 32 slots placed as in ``top_slots32_commit``
       track, 9 groups before the TOA step and 13 from it on (default
       build): one slip on that slot only, the time-step flag on every slot,
       every slot's last carrier TOA within 100 ns of the truth. The slots
       use a four-group ECD filter (``K`` 2, ``HYST`` 3.5 us), so that the
       slip comes a few groups after the step, and the run prints the group
       in which it fell
   * - ``top_xrate_cancel``
     - the pair of ``xrate_collide`` with the canceller enabled (blanking in
       the reduced build) and the stronger station 10 dB up: cancelled
       records, and the weak slot's carrier TOA against the truth (mean
       within 30 ns, RMS within 60 ns after 12 groups)
   * - ``top_xrate_gri_real``
     - GRI 67,310 against a 99,600 station 15 dB stronger, spacing 1,000,
       blanking only; the strong slot starts so that one of its groups lies
       on a group of the tracking weak slot, which is then blanked in full;
       the weak slot's carrier TOA stays within 30 ns RMS of the truth and
       it does not slip
   * - ``top_xrate_two_sources``
     - two strong stations interleaved over one weak slot: windows with two
       interferers are blanked even where cancelling is allowed
   * - ``top_xrate_source_disable``
     - the source of a cancel disabled mid-group, then restarted: no cancel
       from it after its last group
   * - ``top_ppm_offsets``
     - pulses 3 and 7 carry data at each of eight nominal offsets (0, +-1,
       +-2, +-3 and 4.5 samples) with noise: every pulse record against the
       model, its best offset, carrier phase (within 0.05 turn) and time
       offset (within 0.5 sample) against the synthesizer; none in the
       reduced build
   * - ``top_notch_sweep``
     - a CW tone steps over 84, 88, 112 and 116 kHz while a slot tracks,
       four narrow notches (width 6, step shift 9) started 300 Hz off the
       tones (default build): a notch within 300 Hz of each tone, no slip, and
       the mean carrier TOA error of the last third of each step within 5 ns
   * - ``top_notch_eight``
     - tones at 84, 86, 88, 90, 110, 112, 114 and 116 kHz held by eight
       notches per loop (width 6, step shift 8, started 300 Hz below the
       tones) while a slot tracks with cycle identification on
       (default build): no slip, cycle 0, carrier TOA within 100 ns
   * - ``top_reset_all_busy``
     - the block has one reset, so every unit's reset is tested here: reset
       twice with 32 slots tracking, data pulses, the notch bank, the
       canceller and an acquisition all busy; a read of each unit's block
       and a write accepted from the first cycle after the release; then
       everything again, and the new acquisition pass completes
   * - ``top_acq_handoff``
     - a station at a known offset (15 dB) is acquired in 16 folds, the
       strongest peak must have its code set and offset, the handoff must
       write a start on the peak's fold position within one 62.5 kHz sample
       of the truth and the code words; the slot then tracks for 24 groups,
       enough for the ECD's 16-group filter to settle and correct a start
       that is a cycle off (the run prints the record that slips)
   * - ``top_acq_while_tracking``
     - two passes back to back while four slots of four pulses track on GRI
       8,480: no lost window, every record against the model, and the fifth,
       untracked station among each pass's eight peaks (the tracked ones
       have the same amplitude)
   * - ``top_acq_handoff_refused``
     - handoffs refused for an enabled slot, an unconfigured slot, a pass not
       in the table, an invalid peak, a second command while one is busy, no
       table after a rearm and a stale pass; each raises HANDOFF_REFUSED
   * - ``top_acq_handoff_commit``
     - a software commit performed before the handoff makes it refused, and a
       shadow write during the handoff's claim gets SLVERR
   * - ``target_*``
     - accuracy targets (default build), below

Cover points
~~~~~~~~~~~~

Each run prints ``COVER <point> <count>`` for the points it reached. The plan
needs each of these in at least one run:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - point
     - reached by
   * - ``axil.write.aw_first``, ``axil.write.w_first``, ``axil.write.together``
     - ``reg_access``
   * - ``axil.read_write_same_cycle_same_address``
     - ``reg_access``
   * - ``axil.write.resp2``, ``axil.read.resp2``
     - ``reg_access``
   * - ``reset.during_register_access``
     - ``reset_mid_traffic``
   * - ``reset.during_ring_burst``
     - ``reset_ring_burst``
   * - ``adc.latency0``, ``adc.missing_valid``, ``adc.extra_valid``
     - ``adc_timing``
   * - ``adc.latency_max``
     - ``adc_latency_max``
   * - ``pps.fine0`` to ``pps.fine31``
     - ``pps_placement`` (at least 16 distinct codes asserted)
   * - ``axi.four_outstanding``, ``axi.aw_long_stall``, ``axi.w_before_aw``
     - ``ring_stalls``
   * - ``axi.b_in_stall_window``
     - none, it cannot be reached (below)
   * - ``axi.resp.slverr``, ``axi.resp.decerr``, ``ring.records_dropped``
     - ``ring_errors``, ``ring_full``
   * - ``record.flag.start``, ``record.flag.lock``, ``record.flag.slip``,
       ``record.flag.time_step``, ``record.flag.dropped_before``
     - ``e2e_short``, ``toa_step_slip``, ``tb_step_tracking``, ``ring_stalls``

``axi.b_in_stall_window`` (BVALID high inside a B stall window) cannot be
reached at legal settings. The ring writer holds ``bready`` high whenever it
is out of reset, and the memory slave raises BVALID only outside its stall
windows, so each response is taken in the cycle it first shows. A response
that falls due inside a window waits until the window ends
(``axi.b_due_in_stall_window``, reached by ``ring_b_window``, which checks
this timing for every response). ``dv/top/coverage_exclude.txt`` lists the
point with this reason, so ``make coverage`` reports it as not reached
without failing, and it fails if a run ever reaches it.

Line and branch coverage
~~~~~~~~~~~~~~~~~~~~~~~~

Line and branch coverage of ``rtl/`` comes from Verilator's line coverage,
which places a counter on every procedural statement and on each arm of an
``if`` or ``case``. CI runs ``make coverage`` after the tests of both builds,
and it fails below 90 % of lines or 90 % of branches, on a cover point of the
plan that was neither reached nor listed as unreachable, on an exclusion without
a reason or one that matches nothing, and whenever a data file is missing or
older than its harness, a run failed outside the known failures, a line of the
merged lcov file cannot be parsed or a tool crashes.

The data come from the test runs themselves. ``make test`` builds a second
harness per build with coverage (``harness_default_cov`` and
``harness_reduced_cov``), and the runs marked ``coverage=1`` in
``dv/top/tests.txt`` use it and write one data file each to
``build/coverage/data``. The instrumented harness needs about twice the CPU
time per cycle (``e2e_short``: 46.6 s plain, 92.8 s with coverage, both on the
same loaded machine), so only runs picked for breadth per second carry it: 23
runs of the default build and six of the reduced build (registers, one slot
end to end, the cross-rate and PPM runs, where the reduced build selects other
code). The targets and the other long runs stay on the plain harness, and
nothing is simulated twice. ``make coverage`` itself runs only the two RAM
testbenches, with coverage, because they reach macro tilings that the top
level does not use. It merges each build's data alone and then both builds with
the RAM testbenches, prints the figures of each, and applies the 90 % limits to
the merged figures, so that code that only the reduced build selects is
counted. Exclusions are listed with their reasons in
``dv/top/coverage_exclude.txt``.

Targets
-------

Target runs use DIV 32, spacing 320 and 8 pulses per group. Several slots
share one GRI, each with its own station 2,800 samples after the previous
one, so that their pulses and windows never meet; one station costs 2,800
samples of 32 cycles, 89,600 cycles, per group. The trial counts below are
never cut.

Each target is split into fixed-seed parts, one run each, that CI runs in
parallel, and a combining step that applies the criterion over all trials
(``dv/top/README.rst``). A run's trials depend only on the seed and the run's
number, so the parts give the same trials as one unsplit run.

.. list-table::
   :header-rows: 1
   :widths: 22 30 24 24

   * - target
     - scenario
     - trials
     - cycles
   * - carrier TOA RMS at most 40 ns after 64 groups
     - 10 dB per pulse, 45 degree bearing, start error up to 1.5 us,
       carrier phases and fractional delays spread over the trials; RMS of
       the error over groups 64 to 95
     - 16 (4 parts of 4 slots)
     - 96 groups x 11,200 samples x 32 = 34.4 M per part, 138 M in all
   * - carrier TOA bias at most 5 ns
     - no noise (16-bit quantisation only), every carrier phase (10 sample
       positions in a cycle) times 4 fractional delays; mean error over
       groups 12 to 23 of each
     - 40 (5 parts of 8 slots)
     - 24 x 22,400 x 32 = 17.2 M per part, 86 M in all
   * - cycle identification, 49 of 50 correct, ECD RMS at most 0.6 us
     - 0 dB per pulse, a sky wave at half the ground wave's amplitude with a
       random phase and a delay drawn from 10 to 65 us (across the leading
       edge), the ECD section's settings for the standard pulse (ECD word
       0x0BB80114, SNR gate at -3 dB, weights of points 3 to 12), 16-group ECD
       averaging, each slot started on the true cycle or one cycle either
       side; the cycle counts as right when the carrier TOA of group 48 is
       within 5 us of the truth, and the ECD error is the record's filtered
       ECD of group 48 against the ground wave's ECD of 0
     - 50 (5 parts of 10 slots)
     - 48 x 28,000 x 32 = 43.0 M per part, 215 M in all
   * - acquisition, 45 of 50 at -6 dB within 16 folds
     - -6 dB per pulse at a 45 degree bearing, 8 pulses at spacing 320,
       master or secondary codes and an offset drawn per trial, 16 folds;
       the trials run back to back on the ping-pong banks, trial ``i`` on
       the air only during accumulation ``i``, the converter reading the
       synthesizer one accumulation ahead so that each trial sees what it
       would after an accumulation of noise alone, and a trial is right
       when peak 0 has the code set and lies
       within one 62.5 kHz sample of the true offset; each pair of parts has
       its own GRI (4,240, 4,990, 5,530, 6,000, 4,620)
     - 50 (10 parts of 5 trials)
     - 5 accumulations x 32 GRIs x 32, 22 M to 31 M per part, 260 M in all

At the noise level of the RMS target the mean error of 16 trials is known to
about 8 ns only, so the bias target is measured without noise, where the
discriminator's systematic error stands alone, and the RMS run reports its
mean as a second figure. The specification gives the Cramer-Rao bound that
puts the cycle-identification target near its limit, and a miss is reported
with its best figure.

The amplitude is chosen so that the noise has a standard deviation near
6,000 LSB at every SNR (about 7,600 LSB of carrier at 10 dB and 2,400 LSB at
0 dB with a 45 degree bearing), and each run prints how many samples clipped.
The template and the ECD fit weights are what software would write: the pulse
envelope through the front end's decimation filters (their coefficients are
in the front-end section), and the least-squares weights of the ECD section
over points 0 to 8 (``bgsynth::make_ecd_weights``).

The Verilator build runs about 120,000 to 140,000 cycles a second on this
design while only slots run, and about 40,000 while an acquisition folds and
correlates. The four targets take about 750 M cycles, roughly three hours of
one core, spread over 24 parts of at most about 15 minutes each. The
acquisition target has ten parts of five trials because a part of ten took
20 minutes (47.8 M cycles in 1,204 s). The harness is built with Verilator's ``-O3``
and ``-O3`` for the generated code. Randomised X assignments cost nothing
measurable and stay on, and ``--threads 2`` ran a test at most 1.35 times faster
for twice the CPU time, so it is left out while CI fills every core with
parts. Measured on a shared 8-core machine with ``target_toa_bias`` (86.9 M
cycles): the former build ran it unsplit in 976 s (719 s of CPU), and the
five parts of the new build took 120 to 146 s each (650 s of CPU in all), so
the target now costs its longest part plus the combining step, which takes
under a second. The combined result was identical to the unsplit run in all
40 biases. The simulator's build runs the same binary's tests about 17 times
slower, so it runs the functional tests, and ``run.sh`` always runs the
targets (``target_*``) on the Verilator build.

Results
-------

One run of ``bash .ci/run`` on a clean clone (8 cores, the C++ testbench built
by Verilator, unit tests on the simulator), 68 minutes in all. It closed with
371 passed, 1 failed, and the failure is a listed known issue.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - result
   * - both builds under one schedule (``make test BUILDS="default reduced"``)
     - 324 passed, 1 failed (325 runs); the failure is ``target_cycle_id``,
       listed in ``dv/known_failures.txt`` with its reason
   * - coverage (``make coverage``)
     - pass: 98.1 % of lines and 95.8 % of branches over both builds and the
       RAM testbenches
   * - mutants
     - 42 rows: 36 killed, 6 survive their tests and are proved equivalent
       (M08, M14, M32, M36 and M42 on the netlist of the mutated module, M24
       on its RTL)
   * - ``target_toa_bias``
     - pass: worst bias 0.53 ns over the 40 combinations
   * - ``target_toa_rms``
     - pass: 15.5 ns RMS at group 64 over 16 trials (mean 2.6 ns), 17.2 ns
       over groups 64 to 95 (512 records), against 40 ns
   * - ``target_cycle_id``
     - fail: 49 of 50 trials on the right cycle after 48 groups, ECD RMS
       error 1.90 us (mean -0.50 us), with the sky wave drawn from 10 to 65
       samples. Earlier designs gave 28 and 41 of 50. The specification's
       bound (about 2.7 us from 128 pulses at 0 dB for the whole pulse) puts
       the ECD target out of reach, and the run of 49 is above the average
       of about 46 that the model and the floating-point study give
   * - ``target_acq``
     - pass: 47 of 50 trials with the right code set and offset, at -6 dB
       within 16 folds
   * - ``top_notch_sweep``
     - pass: settled carrier TOA means -1.07, -0.49, -0.75 and -0.07 ns with
       the tone at 84, 88, 112 and 116 kHz, against 5 ns

Before coverage moved into CI, the coverage script built its own harness and
ran the 23 tests that are now marked ``coverage=1`` in the default build, plus
the two RAM testbenches. That run passed with 98.1 % of lines (5,438 of 5,543)
and 95.2 % of branches (2,271 of 2,386) of ``rtl/`` after the exclusions, and
every cover point of the plan was reached except ``axi.b_in_stall_window``,
which is listed as unreachable (see "Cover points"). The runs took 21 minutes
with two jobs on a shared 8-core machine once the harness was built. The
new step was run on this tree outside CI: the 23 default runs through the
test runner with two jobs (41.0 core-minutes, 21.0 minutes), the six reduced
runs one after the other straight from the reduced coverage harness (7.4
core-minutes), then the coverage script (``dv/top/coverage.py``), which passed.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - data
     - lines
     - branches
   * - default build alone
     - 98.1 % (5,410 of 5,515)
     - 95.1 % (2,209 of 2,324)
   * - reduced build alone
     - 91.7 % (4,447 of 4,849)
     - 86.8 % (1,794 of 2,068)
   * - both builds and the RAM testbenches
     - 98.1 % (5,451 of 5,555)
     - 95.8 % (2,287 of 2,387)

Every cover point of the plan was reached except ``axi.b_in_stall_window``,
which is listed as unreachable. The limits apply to the last row. The reduced
harness used here held a diagnostic print in a test that is not a coverage run,
and its runs were started by hand with the runner's arguments.

CI cost
~~~~~~~

The test runner prints each run's wall time and CPU time (the process and
every child it waited for) and, at the end, the run's wall time and its
core-minutes, the sum of the runs' CPU times. ``.ci/run`` copies that line
into its output. The figures below are CPU times of single runs.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - run
     - cycles
     - CPU before
     - CPU after
   * - ``e2e_short``, plain harness
     - 2.31 M
     - 46.6 s
     - 46.6 s
   * - ``e2e_short``, coverage harness
     - 2.31 M
     - (not run)
     - 92.8 s
   * - ``target_acq_part1``
     - 26.09 M, then 21.75 M
     - 485 s
     - 388 s
   * - default harness build, plain
     -
     - 153 s
     - 153 s
   * - default harness build, coverage
     -
     - (not built)
     - 646 s

Both ``e2e_short`` figures were taken side by side on the same loaded machine,
so the factor of two is the cost of the instrumentation. Most of the coverage
build's time is one serial step of the link-time optimisation.

``target_acq`` used to fold one accumulation of noise alone before its first
trial, six accumulations for five trials. The converter now reads the
synthesizer one accumulation ahead, so the block sees the same samples and
noise for every trial without simulating that accumulation (a sixth less
time). The true offsets are unchanged, because the shift is 16 fold circles.
The five trials of ``target_acq_part1`` gave the same code sets, true offsets
and found offsets as before, only the pass numbers are one lower. The whole
target goes from about 312 M to 260 M cycles. The other parts were not run
again.

One run of ``bash .ci/run`` on a clean clone of the final tree took 68
minutes on 8 cores. Its 325 test runs spent 432 core-minutes of CPU, which
the runner's closing line gives, and the mutants ran beside them. The machine
also ran layout and netlist jobs on 2 to 3 cores for about 40 of those
minutes. The CPU time of the runs, summed from the runner's lines:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - runs
     - core-minutes
   * - top-level runs other than the targets and ``top_slots32_steps``
     - 135.3
   * - ``target_acq`` (ten parts)
     - 79.9
   * - ``target_cycle_id`` (five parts)
     - 65.6
   * - ``target_toa_rms`` (four parts)
     - 41.1
   * - unit suites, model self-tests and proofs
     - 29.5
   * - ``target_toa_bias`` (five parts)
     - 27.1
   * - ``top_slots32_steps``
     - 24.4
   * - harness builds with coverage
     - 21.9
   * - plain harness builds
     - 6.8

The aim of about 200 core-minutes, which would let CI finish within two hours
on a 2-core machine, is not met. ``target_cycle_id`` needs its 48 groups,
because fewer groups lower the score, and more of its trials side by side
would need a longer GRI. Meeting the aim needs several times fewer simulated
cycles in the targets and the long top-level runs, or a faster model.

Known limits of the testbench
-----------------------------

* A burst still behind an error response whose AW is accepted only after
  software re-arms the writer is taken as live; it then fails the address
  check rather than being counted as stale.
* With several slots in one ring the "dropped before" flag is compared only
  when the block sets it, because a drop is seen in the ring only when the
  same slot's next record arrives.
* The sample-to-timestamp latency is checked through the group times; the
  front end's input to the sample ring is not visible at the ports.
* At the very first reset of a run the first cycle is not checked, and
  assertion reports from the first clock edge are not counted. A flop behind
  the reset synchronizer can start from the random state with its reset net
  already low, and event-driven simulation then resets it only at the first
  clock edge (seen in the simulator's build; Verilator resets it at once).
  Every later reset is checked from the cycle ``rst_n`` falls.
* Shadow words and templates that were never written read whatever the
  random start state left, so tests read only slots they have written.
