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
   * - ``adc_timing``
     - DIV 32, 45, 320 and 1023 with converter latencies 0, 17, 100, 5, 700
       and 4,095, a missing and an extra valid, ``SAMPLE_LO``/``HI`` and
       ``ADC_ERR_COUNT``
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
   * - ``target_toa_rms``, ``target_toa_bias``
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
   * - ``reset.during_register_access``, ``reset.during_ring_burst``
     - ``reset_mid_traffic``
   * - ``adc.latency0``, ``adc.latency_max``, ``adc.missing_valid``,
       ``adc.extra_valid``
     - ``adc_timing``
   * - ``pps.fine0`` to ``pps.fine31``
     - ``pps_placement`` (at least 16 distinct codes asserted)
   * - ``axi.four_outstanding``, ``axi.aw_long_stall``,
       ``axi.b_in_stall_window``, ``axi.w_before_aw``
     - ``ring_stalls``
   * - ``axi.resp.slverr``, ``axi.resp.decerr``, ``ring.records_dropped``
     - ``ring_errors``, ``ring_full``
   * - ``record.flag.start``, ``record.flag.lock``, ``record.flag.slip``,
       ``record.flag.time_step``, ``record.flag.dropped_before``
     - ``e2e_short``, ``toa_step_slip``, ``tb_step_tracking``, ``ring_stalls``

Line and branch coverage of the RTL comes from the Verilator build
(``BG_COVERAGE=1``); the requirement is 90 % of lines and branches over the
whole suite.

Targets
-------

Target runs use DIV 32, spacing 320 and 8 pulses per group. Several slots
share one GRI, each with its own station 2,800 samples after the previous
one, so that their pulses and windows never meet; one station costs 2,800
samples of 32 cycles, 89,600 cycles, per group. The trial counts below are
never cut.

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
     - 16 (4 runs of 4 slots)
     - 96 groups x 11,200 samples x 32 = 34.4 M per run, 138 M in all
   * - carrier TOA bias at most 5 ns
     - no noise (16-bit quantisation only), every carrier phase (10 sample
       positions in a cycle) times 4 fractional delays; mean error over
       groups 12 to 23 of each
     - 40 (5 runs of 8 slots)
     - 24 x 22,400 x 32 = 17.2 M per run, 86 M in all
   * - cycle identification, 49 of 50 correct, ECD RMS at most 0.6 us
     - 0 dB per pulse, a sky wave 37.5 us after the ground wave at half its
       amplitude (inside the leading edge) with a random phase, 16-group ECD
       averaging, each slot started on the true cycle or one cycle either
       side; the cycle counts as right when the carrier TOA of group 48 is
       within 5 us of the truth, and the ECD error is the record's filtered
       ECD of group 48 against the ground wave's ECD of 0
     - 50 (5 runs of 10 slots)
     - 48 x 28,000 x 32 = 43.0 M per run, 215 M in all
   * - acquisition, 45 of 50 at -6 dB within 16 folds
     - not runnable: the acquisition unit is not built yet
     - 50 planned
     - --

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

The Verilator build runs about 125,000 cycles a second on this design, so the
three runnable targets take about 440 M cycles or an hour of one core. The
simulator's build runs the same binary's tests about 17 times slower, so it
runs the functional tests, and ``run.sh`` always runs the targets (``target_*``) on the Verilator build.

Results
-------

Runs of the Verilator build on the default and reduced builds, with the
seeds in ``dv/top/tests.txt``:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - result
   * - functional tests, default build
     - all pass except ``xrate_collide`` (the cross-rate unit is not in the
       top yet, so no pulse is blanked); ``reg_access`` and ``reg_random``
       failed on ``NOTCH_CFG`` and the spacing refusal until the host was
       fixed
   * - functional tests, reduced build
     - all pass except ``xrate_collide``
   * - ``ring_stalls``
     - AWREADY low over 14 records: 5 overflow drops; BVALID held over 16
       records: 4 drops; both as predicted, no window lost
   * - ``target_toa_bias``
     - pass: worst bias 2.91 ns over the 40 combinations (all between
       -2.66 and -2.91 ns), 86.9 M cycles
   * - ``target_toa_rms``
     - pass: 15.3 ns RMS at group 64 over 16 trials (mean 0.2 ns), 17.2 ns
       over groups 64 to 95 (512 records), against 40 ns; 138.4 M cycles.
       The record's carrier TOA is ``G`` plus the carrier loop's phase step.
       An earlier definition, ``G`` plus the group's own residual, gave
       62.7 ns and was changed in the ECD section
   * - ``target_cycle_id``
     - fail: 28 of 50 trials on the right cycle after 48 groups, ECD RMS
       error 3.04 us (mean -0.63 us), 216.0 M cycles. Of the slots started
       on the right cycle 14 of 19 stayed there, of those started one cycle
       early 11 of 15 were moved back, and of those started one cycle late
       only 2 of 15. The specification's bound (about 2.7 us from 128 pulses
       at 0 dB for the whole pulse) puts this target near its limit
   * - acquisition target
     - not runnable (unit not built)

The simulator's build passed ``reset_first_access``, ``reset_mid_traffic``,
``pps_placement`` and ``e2e_short`` (2.3 M cycles in 323 s); ``reg_access``
fails there on the same ``NOTCH_CFG`` case.

Line and branch coverage of ``rtl/`` over the fourteen functional tests of the
default build (all but ``xrate_collide``, which adds no covered logic while
the cross-rate unit is absent) is 94.9 % of lines and 87.6 % of branches. The
coverage files came from harness builds a few minutes apart while units were
still changing, so the figure is indicative. Most missing branches are the RAM
wrappers' macro paths (``bg_ram_sp``, ``bg_ram_tp``), which the simulation
build never takes, the correlator's acquisition modes (the acquisition unit is
not built), data pulses and cancelling in ``bg_track_pulse``, and register
decode branches in ``bg_host_regs``. The branch figure is under the 90 %
requirement; exclusions for the macro paths are not written yet.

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
