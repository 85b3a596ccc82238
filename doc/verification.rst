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

Some cross-rate decisions are open. A window reads the unit's tables around
its handshake on the job port, and an amplitude beat, interval or config
broadcast accepted close to that handshake may or may not be seen (interface
section, where requests meet). When another slot's new amplitude would change a
window's outcome and may arrive on either side of it, the model warns and
marks the window's slot and group sequence. A later window of another slot
that a marked slot's interval overlaps is marked too, because the marked
slot's interval and power may already differ in the block. Such a mark names
the overlapping slot and counts only once that slot's own records have
differed from the model. The scoreboard compares a marked slot's records
exactly up to the marked group, and from there on until the first record
that differs. That
record and the slot's later ones are excused. They are taken off the model's
queue but not compared, while the invariants below still hold for them. A
test states the most slots it allows to be excused (none unless it says
otherwise). ``top_slots32_mixed`` makes open marks and allows none, because
none of its open decisions differs on the block. A mismatch in an unmarked
slot, before the mark, or beyond that bound fails the run. The log gives the
excused records and slots, and the cover point
``record.excused_open_xrate`` counts the slots.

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
  converter latency, so it checks the sample-to-timestamp latency too. A
  record that a token without a timestamp left untimed (group time 0, the
  lost-data and no-envelope flags, nothing accumulated or blanked and at
  least one pulse lost) is exempt, and the scoreboard counts it as
  ``record.untimed`` instead.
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
copy adds the same pulse delayed, scaled and turned by its own phase, and
may arrive from a bearing of its own. A
station repeats its group every GRI (samples with a fraction) and takes the
standard eLoran codes: master A ``++--+-+-``, master B ``+--+++++``, secondary
A ``+++++--+``, secondary B ``+-+-++--``. A TOA step from a chosen group on, a
CW tone with its own bearing and single-sample impulses can be added. The
result is rounded and saturated to 16 bits.

Every source is a plane wave from its bearing ``theta``. The loops take
``cos(theta)`` and ``sin(theta)``, and the E channel takes ``g exp(j psi)``,
where the gain ``g`` and phase ``psi`` of the E antenna are the same for every
source. We make the E channel by advancing the carrier of each narrowband
source (pulses, sky waves, tones, band noise) by ``psi`` and scaling it by
``g``, so that its baseband after the front end's mixer ``exp(-j 2 pi n / 10)``
is exactly ``g exp(j psi)`` times that of a loop of unit gain. This is
``g (cos(psi) s - sin(psi) H{s})`` with ``H`` the Hilbert transform.
Directional impulses are broadband, so their E channel goes through a 63-tap
Hamming-windowed Hilbert transformer, which gives the same factor within
0.1 % in the eLoran band. Three more interferers arrive this way: band noise
(complex white Gaussian noise through a 129-tap lowpass of half the chosen
bandwidth, 100 kHz unless a test sets it, moved up to a centre frequency),
directional single-sample impulses and the CW tone. Each channel has its own
independent receiver noise. The E channel is zero unless a test sets the
antenna gain or the E noise, and without the new options the loop samples
are the release generator's bit for bit (a digest in the self-test). For
ground truth the synthesizer also returns each sample split into stations,
interferers and noise per channel.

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
otherwise. The tests of the E channel and nulling program ``WEIGHT2`` in every
slot, zero included, because reset leaves that shadow word as it was, and
they use E phases of 90 and 45 degrees, at which a conjugation error in the
weights shows. Times are DIV 32 with an increment of 31.25 ns, so one sample is
still 1,000 ns, except where a test sets DIV itself.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - stimulus and checks
   * - ``selftest_components``
     - the drivers and monitors against scripted peers, each protocol check
       shown to fire on a planted violation (plain C++, no design)
   * - ``mvdr_scipy``
     - floating-point MVDR figures of the nulling targets (Targets, "Nulling
       figures in floating point"; default build)
   * - ``synth_selftest``
     - SNR, carrier phase, envelope, codes, sky wave, tone, quantisation and
       template against floating-point computations; the loop samples of a
       fixed scenario against the release generator's digest; the E channel
       of a station, a sky wave, a tone, band noise and impulses against
       ``g exp(j psi)`` at 90 and 45 degrees, the band noise's RMS and band,
       the E noise's independence, and the split by source (plain C++)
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
       where 128 strobes are pending, one slot runs 6 groups end to end, each
       record against the model and, from the fifth on, its carrier TOA within
       100 ns of the truth
   * - ``adc_en_toggle``
     - ``ADC_EN`` cleared and set 4,000 times by one ``CTRL`` write after the
       other at DIV 1023, both builds: no two strobes closer than 1,023
       cycles, none more than 64 cycles later than that, no framing error and
       no assertion
   * - ``pps_placement``
     - edges exactly on a cycle and one fraction LSB either side, offsets
       across a cycle, a fine increment over 40 seconds spreading the fine
       codes, pin by pin against the model
   * - ``e2e_short``
     - one slot enabled by commit, 8 pulses at spacing 320, GRI 4,240, 8
       groups from converter to ring, every record against the model
   * - ``e2e_station``
     - station settings: GRI 9,960, spacing 1,000, 8 pulses, 6 groups
   * - ``e2e_latency``
     - converter latency 100 (default build) and 0 (reduced build) over 5
       groups, the last two locked: the group times must still be the strobe
       timestamps
   * - ``reprogram_midgroup``
     - new weights, loop gains and lock thresholds committed in the middle of
       a group, then the slot disabled in the middle of a group
   * - ``tb_step_tracking``
     - a time-base step of -123,456.75 ns while tracking: the step flag, group
       times on the stepped time base, carrier TOA within 100 ns of the truth
   * - ``toa_step_slip``
     - a one-cycle (10 us) TOA step after 18 groups, two after the ECD filter
       has settled, and 36 groups in all, three after the group of the slip:
       exactly one slip and a cycle of +1 afterwards, carrier TOA on the new
       cycle
   * - ``ring_stalls``
     - random stalls on all channels (no drop), AWREADY held low over 11
       records (the burst engine and the 8-record FIFO hold 9, so exactly 2
       drops), BVALID held off over 14 records (4 in flight and 8 queued, so
       exactly 2 drops); no lost window and at most four bursts outstanding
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
       -98,764.5 ns while 32 slots placed as in ``top_slots32_commit``
       track, 7 groups before the TOA step and 12 from it on (default
       build): one slip on that slot only, the time-step flag on every slot,
       every slot's last carrier TOA within 100 ns of the truth. The slots
       use a four-group ECD filter (``K`` 2, ``HYST`` 3.5 us), so that the
       slip comes a few groups after the step, and the run prints the group
       in which it fell
   * - ``top_slots32_ecd``
     - the ECD section's recommended settings (``K`` 4, ``HYST`` 0.75 us, the
       SNR gate at -3 dB, the recommended fit weights) in all 32 slots at DIV
       32: two stations of four pulses on GRI 4,240, half a group apart, the
       even slots on one and the odd slots on the other, each set on one
       start, so that 16 windows, fits and filter updates fall due together.
       The odd slots' station steps by one cycle (10 us) from its fourth
       group, so their filter passes the threshold while it still fills
       (default build): each odd slot slips exactly once, all in the same
       group, in its 16th to 18th record (no decision before 16 counted
       groups, then the first one allowed), and ends on cycle 1, no even slot
       slips and each reads a filtered ECD within 1 us of 0, no late group
       update, carrier TOA of one slot per station within 100 ns of the truth,
       20 groups
   * - ``top_sched_pause_token``
     - one slot of one pulse on GRI 2,000 with zero input. ``SCHED_EN`` is
       cleared 50 samples before the first token falls due and set again
       300 samples later, so the token is handled about 250 samples after
       its tick, beyond the scheduler's 128-tick history. The start group's
       record must have group time 0, the lost-data, no-envelope and start
       flags and its pulse lost, ``LOST_COUNT`` must read 1 and
       ``LOST_WINDOW`` must be raised, and the later groups carry their
       times and measurements again
   * - ``top_sched_pause_gate``
     - 32 slots of 16 pulses at spacing 320 on GRI 6,800 from one start,
       zero input, ``NULL_MODE`` OFF and the nulling gate at its reset values
       (default build). ``SCHED_EN`` is cleared for 500 samples from 100
       samples after pulse 3's first sample, so every slot holds back one
       window and two intervals. The gate must take every held interval
       without a drop (no assertion), and two more groups of every slot
       follow, every record against the model and none dropped.
       ``top_sched_pause_gate_long`` pauses for 1,000 samples, so most held
       intervals are for samples already passed and the gate merges them,
       and the windows pushed before every slot has caught up are lost as
       the model gives them (the run prints ``LOST_COUNT``)
   * - ``top_xrate_cancel``
     - the pair of ``xrate_collide`` with the canceller enabled (blanking in
       the reduced build) and the stronger station 10 dB up: cancelled
       records, and the weak slot's carrier TOA against the truth (mean
       within 30 ns, RMS within 60 ns over groups 13 to 20)
   * - ``top_xrate_gri_real``
     - GRI 67,310 against a 99,600 station 15 dB stronger, spacing 1,000,
       blanking only; the strong slot starts so that one of its groups lies
       on a group of the tracking weak slot, which is then blanked in full;
       the weak slot's carrier TOA stays within 30 ns RMS of the truth over
       the two groups after the blanked one, and it does not slip
   * - ``top_xrate_two_sources``
     - two strong stations interleaved over one weak slot for 19 groups:
       windows with two interferers are blanked even where cancelling is
       allowed. The strong slots disturb each other and slip at their first
       cycle decision
   * - ``top_xrate_source_disable``
     - the source of a cancel disabled mid-group, then restarted: no cancel
       from it after its last group
   * - ``top_xrate_disable_overlap``
     - a window overlapped by a pulse that its source predicted before the
       source was disabled (default build). The source has one pulse per GRI
       of 2,000, 10 dB above the weak slot (GRI 5,000, cancel allowed), and
       ``GUARD`` is 1,250, above the legal 64, because at legal settings a
       disable takes effect only after every window that the source's last
       pulse overlaps has been decided (Known limits of the testbench). The
       disable is committed so that it takes effect at the source's advance
       after pulse ``k``, and the weak group ``j`` starts 1,150 samples after
       that pulse: its pulses 0 and 1 have that pulse as their one stored
       interferer and are blanked, not cancelled, and its later groups have
       nothing blanked or cancelled. Windows are cancelled before the disable
   * - ``top_xrate_strong_late``
     - two noiseless stations of one pulse on GRI 2,000 whose windows
       overlap, X at 2,500 and 750 LSB on the loops and Y 60 samples later at
       12,000 and 3,600 (23 times X's power), one slot each at ``RATIO`` 48,
       both enabled by one commit. From the third group on every window of Y
       must pass and every window of X must be blanked, since X's power may
       hold Y's pulse (interface section "Held stations"), with no lost
       window, no late update and every record against the model.
       ``top_xrate_strong_late_255`` runs the scene at ``RATIO`` 255 (default
       build), where the stations' own ratio of 4.8 in amplitude would not
       blank X
   * - ``top_xrate_cancel_first``
     - the pair of ``top_xrate_strong_late`` with ``CANCEL_EN`` set (default
       build, which has the canceller). Y's slot is tracked for two records
       first, then X's slot is enabled with ``CANCEL_ALLOWED`` and
       ``RATIO_CANCEL`` 100. From X's third group on every window of X must
       be cancelled and none blanked, and every window of Y must pass.
       ``top_xrate_cancel_first_5877`` places both stations 5.877 samples
       into a carrier cycle instead of at a drawn place, where a cancelled
       window's power lies more than 156 times below Y's while the stations
       are 23 times apart, so X stays cancelled only through the held
       cancel limit, which weighs Y's power against X's cancelled power
   * - ``top_xrate_weak_first``
     - the pair with Y 55 samples after X, X's slot tracked first while Y
       is on the air, and Y's slot enabled after two records of X. From Y's
       third group on every window of Y must pass and every window of X
       must be blanked
   * - ``top_xrate_codes``
     - the pair with phase codes that make Y's sign against X alternate
       from group to group (X + in A groups and - in B groups, Y - in both),
       Y 55 samples after X, no converter latency, a guard drawn from 0 to
       64, both slots enabled by one commit at ``RATIO`` 48 without the
       canceller. From the group after both slots have a power every window
       of X must be blanked and no window of Y. Four seeds in each build
       (``top_xrate_codes_2`` to ``_4``)
   * - ``top_xrate_codes_late``
     - the same codes, X's slot tracked first while Y is on the air and Y's
       slot enabled after two records of X. Every window of X that a pulse
       of Y from Y's second group on overlaps must be blanked or cancelled
       and no window of Y blanked, and X's carrier TOA must move by one
       constant coast step from group to group from then on. X alone walks
       by half a carrier cycle per group before Y's slot starts (its windows
       hold Y's pulse with alternating sign), so X's TOA has no accuracy
       bound in this scene. Four seeds in each build
   * - ``top_xrate_cancel_own``
     - default build, ``CANCEL_EN`` set, all code bits 0, Y tracked first
       with its cancel gain, then X with ``CANCEL_ALLOWED`` and
       ``RATIO_CANCEL`` 100, X 6.75 samples after a multiple of 20 and Y
       exactly 60 samples after X: every group of X after its first must be
       cancelled and none blanked, within the held cancel limit on X's
       cancelled power. Four seeds
   * - ``top_xrate_cancel_beyond``
     - the scene of ``top_xrate_cancel_own`` with Y 40 times X in amplitude,
       beyond the limit of 12.5: X's groups 1 and 2 must be cancelled (a
       held relation without a cancelled power of that parity is within the
       limit) and every later group blanked and not cancelled
   * - ``top_xrate_cancel_remeasure``
     - the scene of ``top_xrate_cancel_own`` with X at 6,000 and 1,800 LSB
       on the loops, Y twice that and 55 samples after X (``rho`` about
       -0.7), X at ``RATIO_CANCEL`` 17, over 36 groups: every group of X from
       its second on whose sequence mod 16 is 0 or 1 must be cancelled and
       not blanked, and every record must match the model. Here the held
       cancel limit on X's cancelled power refuses X's other groups from its
       group 3 on
   * - ``top_xrate_gri_drift``
     - the pair of ``top_xrate_codes`` on different GRIs: X on GRI 2,000 with
       codes 0xBAF9 and 0xC616, Y on GRI 2,000 plus a fraction with codes
       0x90DC and 0x06A2, so that Y moves later against X by that fraction
       every group and the carrier phase between the pulses turns. Both
       slots start on their stations' tracking points in one commit, at a
       guard drawn from 0 to 64. Both first groups must pass, and from
       group 1 to group 19 every window of X must be blanked and no window
       of Y, with every record against the model. The first entry of each
       build runs 0.563 samples a group (``GRI_FRAC`` 0x9020C49C) with Y 25.3
       samples after X, and ``_3`` draws 0.3 to 0.7 samples a group and 25 to
       47 samples from the seed. Two runs in each build
   * - ``top_xrate_cancel_clamp``
     - default build, ``CANCEL_EN`` set, both slots with the standard
       envelope sampled every 4 us from the pulse start, 32,767 at its peak,
       and ``CANCEL_GAIN`` 788. Y at 30,000 and 9,000 LSB starts first and
       has one record before X's first window. X at 1,000 and 300 LSB, with
       ``CANCEL_ALLOWED`` and ``RATIO_CANCEL`` 100, lies 50.1 samples before
       Y (54.4 in ``_544``). Y's beat on loop 0 lies beyond tracking's clamp,
       so every group of X after its first must be blanked and none
       cancelled, re-measure groups included, and every window of Y must
       pass. ``_inside`` puts Y at 12,000 and 3,600 and X at 400 and 120,
       inside the clamp and beyond the held cancel limit on X's cancelled
       power: X's groups 1 and 2
       and its re-measure groups must be cancelled and every other group
       blanked. The first two scenes also run on the model alone
       (``+model_only``, outside the list). ``_inside`` does not, because the
       model marks the outcome of X's group 2 as open and a model-only run
       refuses open outcomes
   * - ``top_ppm_offsets``
     - pulses 3 and 7 carry data at each of eight nominal offsets (0, +-1,
       +-2, +-3 and 4.5 samples) with noise: every pulse record against the
       model, its best offset, carrier phase (within 0.05 turn) and time
       offset (within 0.5 sample) against the synthesizer over 14 groups, the
       last six of them settled; none in the reduced build
   * - ``top_notch_sweep``
     - a CW tone steps over 84, 88, 112 and 116 kHz while a slot tracks,
       four narrow notches (width 6, step shift 9) started 300 Hz off the
       tones (default build): a notch of each loop within 300 Hz of each tone,
       no slip, and the mean carrier TOA error of each step within 5 ns from
       the group after which those notches hold the tone. The figures come
       from the model alone and the first two steps run on the block
       (Targets)
   * - ``top_notch_eight``
     - tones at 84, 86, 88, 90, 110, 112, 114 and 116 kHz held by eight
       notches per loop (width 7, step shift 14, each started on its tone,
       the strongest tone of the loop first) while a slot tracks with cycle
       identification on for 24 groups (default build): every tone within
       300 Hz of a notch over the second half, no slip, cycle 0 after eight
       groups in which the ECD may decide, carrier TOA within 100 ns
   * - ``top_ecd_notch_edges``
     - frozen full notches on the guard band's edges of widths 4 and 3, on
       both sides of the carrier and in all three channels, in front of three
       noiseless stations of two pulses on GRI 2,400, each at its own bearing
       with a smaller share on the E channel (default build). The slots take
       the ECD section's weights, ``K`` 1 and the notch share ``NS`` 2 that
       ``dv/ecd/ecd_notch_fit.py`` gives for this set and train (``ECD_EXP``
       0x05FA_0000). One slot starts on its station's cycle, one 10 samples
       early and one 10 samples late. Each must end on the station's cycle
       (the cycle field the start's error, one slip for each slot started
       off and none for the other, carrier TOA within 100 ns of the truth)
       with a filtered ECD within 1 us of 0, and both loops must report a
       group delay. ``+no_notch+1`` runs the scene without notches, and
       ``+stack+W`` with ``+count+N``, ``+upper+1`` and ``+ns+N`` puts a
       stack of equal notches on one edge with its own share
   * - ``top_reset_all_busy``
     - the block has one reset, so every unit's reset is tested here: reset
       twice with 32 slots tracking, data pulses, the notch bank, the
       canceller and an acquisition all busy, and a ring burst in flight (its
       response held 400 cycles, and in the first reset its beats stalled
       too); a read of each unit's block and a write accepted from the first
       cycle after the release; ``RING_WR`` and ``RING_STATUS`` zero, no beat
       of the abandoned burst, the first burst afterwards burst 0 at
       ``RING_BASE`` and no dropped-before flag; then everything again, and
       the new acquisition pass completes. The
       acquisition folds on a GRI of 1,400 samples, so that its 16 folds span
       one group of the slots
   * - ``top_acq_handoff``
     - a station at a known offset (15 dB) is acquired in 16 folds, the
       strongest peak must have its code set and offset, the handoff must
       write a start on the peak's fold position within one 62.5 kHz sample
       of the truth and the code words; the slot then tracks for 24 groups,
       enough for the ECD's 16-group filter to settle and correct a start
       that is a cycle off (the run prints the record that slips)
   * - ``top_acq_while_tracking``
     - two passes back to back while four slots of four pulses track on GRI
       7,000, which five stations of four pulses in 1,400 samples each fill:
       no lost window, every record against the model, and the fifth,
       untracked station among each pass's eight peaks (the tracked ones
       have the same amplitude)
   * - ``top_acq_handoff_refused``
     - handoffs refused for an enabled slot, an unconfigured slot, a pass not
       in the table, an invalid peak, a second command while one is busy, no
       table after a rearm and a stale pass; each raises HANDOFF_REFUSED
   * - ``top_acq_handoff_commit``
     - a software commit performed before the handoff makes it refused, and a
       shadow write during the handoff's claim gets SLVERR
   * - ``top_acq_handoff_wrap``
     - ``START`` written before ``ADC_EN``, so the accumulation begins with
       beat 0 and the fold origin is 2^64 - 43, and a clean station of one
       pulse on GRI 208 from sample 2,020, whose strongest peak lies at
       offset 0 to 2, so that its first start ``PEAK_ORIGIN + 16 o`` lies
       before sample 0. The origin and the peak are checked, then a handoff
       to a configured, disabled slot must write the first start on the
       station's grid, counted modulo 2^64, that is not earlier than now plus
       ``HANDOFF_LEAD`` (2,600), with a zero fraction. The handoff must
       commit, the slot must be enabled with no commit refused, and two of
       its records are compared with the model
   * - ``top_acq_sum4_short``
     - SUM4 passes of 16 folds and one pulse at fold lengths of 17, 18, 19
       and 50 entries (GRI 136, 144, 152 and 400), with white noise and a
       station on the first GRI, each pass after the first started with a
       ``rearm``. Every pass must deliver its chunks without a gap (no assertion), and
       every table must hold a valid peak and is read against the model
   * - ``top_e_regression``
     - two slots (one with NULL set) twice from the same fixed starts, first
       with the stations and noise of 6,000 LSB on the E channel, then with
       the E channel at zero, ``WEIGHT2`` 0, ``NOTCH_LINK`` 0, the E notches
       off and ``NULL_MODE`` OFF: every record against the model, no nulling
       flag, and the two runs' records equal apart from the group time
   * - ``top_e_weight``
     - two slots on one station, the E antenna at 90 degrees, one slot with
       ``WEIGHT2`` adding the E channel in phase (default build): its SNR
       3 dB above the other's within 1 dB, its carrier TOA within 50 ns of
       the other's on average
   * - ``top_notch_link``
     - a CW at 112 kHz on loop B alone, notch 0 of each channel enabled and
       the E notch frozen at 120 kHz (default build): with the link off loop
       B's notch holds the tone and the E notch its own frequency; with it on
       all three read one frequency within 300 Hz of the tone and equal
       delays; cleared again, the E notch is back on its own settings
   * - ``top_null_modes``
     - a 30 dB band-noise interferer 120 degrees from a NULL slot, the gate
       at its reset values (on, ``THRESH`` 0, ``TAIL`` 400, not written),
       which leaves the slot's own pulses out of ``R``, the mode
       written in the middle of a group OFF, RUN, HOLD, RUN, OFF (default
       build): the adaptive flag per mode, the publication count and
       status, and the interferer in the slot's combined output after each
       group, taken through the block's own weights from the synthesizer's
       components, above +10 dB with the programmed weights and at least
       10 dB below the noise in every adaptive group of RUN and HOLD
   * - ``top_null_ungated``
     - the scene of ``top_null_modes`` with the gate written off
       (``GATE_EN`` 0), so that the slot's own station stays in ``R``, and
       the signature averaged over eight groups (``K`` 3), eight groups in
       RUN (default build): the interferer at least 10 dB below the noise in
       every adaptive group; a listed known failure (worst group 2.0 dB
       below the noise, and 1.9 dB above it with nulling before lock)
   * - ``top_null_gate_reset``
     - the scene of ``top_null_ungated`` with ``NULL_GATE`` not written, so
       the gate runs at its reset values and the slot's own pulses leave
       ``R`` (``+reset_gate+1``): the same limit, judged on the eight groups
       in RUN that follow nine groups of locking, so the slot is locked with
       its signature over eight groups and the groups before lock, adaptive
       on steered weights with nulling before lock, are not judged (15.6 dB
       below the noise in the worst of the eight in one run on the block,
       18.5 dB below with nulling before lock)
   * - ``top_null_settings``
     - a weak NULL slot beside a tracked station 20 dB stronger and 30
       degrees away; B, L, K, the gate (THRESH 0, TAIL 400) and THRESH
       written just before, on and just after block ends (default build):
       the publications' ``m_last`` on the new B, the snapshot's trace of
       ``Rs`` six block ends after the gate write below a tenth of the
       ungated one (the smoothing's remainder of at most 0.064 after five
       gated blocks at ``A`` 1, the gated estimate itself below 10^-3), the
       weak slot adaptive
   * - ``top_null_reset``
     - reset in the middle of a block with a slot adaptive, then the slot
       again from the same start (default build): counters cleared, the
       first group after the reset without a nulling flag, adaptive again
   * - ``top_null_reset_first``
     - reset in the middle of a block (default build): the first
       publication after it ends at ``m`` 4,095 on reset's B of 12, the next
       one block of the written B later
   * - ``top_null_saturation``
     - 100 kHz square waves at full scale on every channel (R at its
       largest, the diagonal above 2^29), then a zero input that leaves the
       adjugate without a positive diagonal, then the station again
       (default build): M published with sat, the sat counter, the NULL
       slot's groups falling back and counted; with the station back for
       12 groups, fallbacks while the slot locks again (the zero input's
       coasting groups unlock it) and at most one after a locked group,
       adaptive again afterwards.
       R's own clamp needs both parts of a channel at -32,768 for a whole
       block, which no converter input reaches, so it is compared with the
       model only
   * - ``top_null_fallback``
     - a NULL slot started after the first matrices (default build): groups
       after an unlocked group take the steered weights without a fallback,
       the locked slot adapts;
       ``DEN_E`` 63 makes every later group fall back, counted in
       ``NULL_FALLBACK_COUNT``, with ``SLOT_NULL`` and the weight words
       holding the programmed weights exactly; ``DEN_E`` 16 adapts again
   * - ``top_null_short``
     - a NULL slot with ``WEIGHT2`` adding the E channel, a 20 dB
       interferer, the gate on (``THRESH`` 0), ``B`` 8, ``MIN`` 32, ``K`` 0
       and ``ON_CNT`` 1, started three groups before the first matrix of
       RUN, which ends the block after the reset block's identity (default
       build, and the test of ``make netlist-sim``): the three groups before
       it without a nulling flag, the first group after it adaptive, and
       every nulling register read against the model, in 719,051 cycles
   * - ``top_null_dead_e``
     - the E antenna off with receiver noise on the E channel and
       ``WEIGHT2`` programmed, nulling switched on after five groups
       (default build): adaptive weights with at most 10 % on the dead
       channel, the station's gain ``u^T a`` within 10 % of ``w^T a``, the
       weights' station over noise, taken through the front end's response
       from the synthesizer's noise, at least 2.5 dB above the programmed
       weights' (3.0 dB expected), and the records' SNR higher (an 8-pulse
       estimate that the SNR filter still lags, so only its direction is
       held)
   * - ``top_null_few_samples``
     - MIN above the block length, then 128, then 900 with the gate and a
       3,000-sample tail on the slot's own pulses (default build): every
       block skipped and counted with nothing published, publications and
       adaptive groups with MIN 128, skipped blocks again with the gate
   * - ``top_null_commit``
     - the NULL bit committed in the middle of a group and cleared again,
       with a 20 dB interferer (default build): the groups after each commit
       point adaptive, then without a flag
   * - ``top_null_handoff``
     - an acquisition of 16 folds with nulling on and a 10 dB interferer,
       handed off to a slot whose shadow has NULL set (default build): the
       NULL bit kept, the first group on the steered weights without a
       switch, no fallback while unlocked, every group adaptive, no lost
       window
   * - ``top_null_pass_lock``
     - a NULL slot (700 LSB, noise 60 LSB per channel) whose ``WEIGHT2``
       adds the E channel in phase, band noise 40 dB above the noise 90
       degrees away that those weights pass, the gate on (``TAIL`` 400),
       ``K`` 3 (default build): six groups with ``NULL_MODE`` OFF without a
       lock or a nulling flag, then RUN: steered groups before the lock,
       the switch exactly ``2^K + 1`` groups after the lock record, one
       switch, adaptive and locked from then on, the switch record's carrier
       TOA step within 30 ns of ``-10 d / 2^16`` samples and its ECD step,
       less the filter's own movement, within half the shift plus 60 ns,
       with ``d`` from the model's header; every record against the model
   * - ``top_null_switch_bias``
     - the slot of ``top_null_pass_lock`` with ``WEIGHT2`` 60 degrees off
       the E antenna and a 10 dB interferer, in RUN from the start (default
       build): the switch ``2^K + 1`` groups after the lock record with
       ``|d|`` above 1,000 (5.5 degrees), no slip, the carrier TOA step as
       above and the ECD step within half the shift plus 60 ns; the measured
       groups' carrier TOA error within 40 ns of the programmed weights'
       (groups before the first matrix, about 830 ns off the truth, since
       both receive the station with the phase of ``w^T a``) and the three
       steered groups before the switch off them by the bias within 40 ns;
       every record, the switch group's included, against the model
   * - ``top_null_relock``
     - the scene of ``top_null_pass_lock`` with ``WEIGHT2`` 30 degrees off,
       in RUN (default build): after the switch to the signature a commit
       of ``LOCK`` 0x00117F7F (``OFF`` and ``ON`` at 63.5 dB, counts of 1)
       loses the lock within five groups; the group that loses it keeps the
       measured weights, and the group after it switches to the steered
       weights; the original ``LOCK`` committed again, the slot relocks and
       switches to the signature exactly ``2^K + 1`` groups after the relock
       record, which shows that the signature restarted; no fallback
   * - ``top_null_zero_weights``
     - a NULL slot with all three programmed weights zero, in RUN (default
       build): every group from the first matrix on falls back with no
       adaptive or switch flag, no lock, every group's weights zero, the
       fallback counter, ``SLOT_NULL`` and the weight words
   * - ``top_null_slots32``
     - 32 NULL slots on one station and one start at DIV 32 with a 20 dB
       interferer, so that 32 first windows ask for their weights back to
       back (default build): no lost window, no late update, every slot
       adaptive in its last group
   * - ``top_null_gate_burst``
     - the gate at the largest front-end backlog that legal settings give
       (default build). At ``ADC_LAT`` 4,095 and DIV 32 the converter
       holds its valids until the oldest strobe's deadline and then answers
       the 128 pending strobes on consecutive cycles, and the notch bank
       takes them one per 28 cycles. 32 NULL slots at the least spacing have
       their intervals on the same samples, with the gate at its reset
       values in RUN, and the bursts are placed so that a full one ends
       where each pulse ``p + 2``'s intervals are sent, when every slot has
       two intervals waiting. Every record against the model, no assertion
       and no framing error. The run prints the backlog and the lag between
       the time base's count and the beats, taken from the flow rules of the
       time-base, front-end and notch-bank sections (at most 123 samples
       waiting, a lag of 127 to 128 when the third intervals fall due,
       against about 200 for a third interval of a slot to find two waiting
       and merge with them, and 64 intervals waiting at the peaks). The
       tokens of slot ``s`` come ``s`` samples after slot 0's
   * - ``top_null_gate_burst_one_start``
     - the same with every slot on one start, so that 32 tokens fall due on
       one sample inside a burst and every one keeps its timestamp
   * - ``top_null_link_depth``
     - a CW at 92 kHz from 90 degrees under notches of width 6 frozen on
       it, just below the guard band of that width, a 30 dB
       band-noise interferer 120 degrees from a NULL slot, nulling in RUN
       (default build). With the link off the notch runs on loop B and the
       E channel only, with it on every channel runs loop 0's notch. The
       interferer in the combined output is taken from the synthesizer's
       components through a floating-point copy of each channel's notch, the
       front end's response, the slot's own weights and the rotation of each
       channel's reported phase delay. With the link on it must lie at least
       10 dB below the noise, with the link off the null must be shallower,
       and the run prints both, with every channel's phase delay equal under
       the link
   * - ``top_null_cancel_notch``
     - a weak slot (GRI 5,000) and a station 10 dB stronger (GRI 5,700)
       whose windows collide in most groups, cancel allowed, a notch frozen
       at 98 kHz (width 6) on the E channel alone and ``WEIGHT2`` adding the
       E channel in phase in the weak slot (default build): the notch runs
       on the edge of its guard band, 6,080 (92.77 kHz), with ``GUARD`` set,
       as the notch section's table gives it, and reports more than 2
       degrees of carrier; windows cancelled, and the weak slot's carrier
       TOA after 12 groups within 200 ns of the truth and 100 ns RMS, well
       below the 740 ns that an E amplitude taken after the notch rotation
       would leave on a single pulse. ``+strong+0`` leaves out the strong
       station and ``+notch+0`` the notch, to tell the two effects apart.
       ``top_null_cancel_notch_90k`` runs the same scene with the notch at
       90 kHz, width 4, outside the guard band
   * - ``top_notch_carrier``
     - one slot on a noiseless station at 45 degrees (GRI 4,240, 6,000 LSB)
       while notch 0 of both loops, frozen at full depth, is written to 25
       frequencies from 90 to 110 kHz, the edges of the guard bands of widths
       4 and 6 among them, first at width 6 and then, after a reset, at width
       4; six groups per step, in the gap after a group's last pulse. In the
       last group of each step both loops' ``NOTCH_FREQ`` must read the
       frequency and ``GUARD`` flag that the guard band table gives (the
       edge with the flag set for a frequency inside the band or on its
       edge), and the mean carrier TOA error of the step's last three
       records must lie within the 5 ns bias target. Every step runs on the
       model alone, the first three of width 6 and the first two of width 4
       on the block
   * - ``top_notch_stack``
     - eight full notches of width 3 frozen on ``LOW[3]`` in both loops
       before ``ADC_EN`` (E channel's notches 0, E input silent,
       ``NOTCH_CTRL`` 0x91) in front of one noiseless station (GRI 4,240, 8
       pulses at spacing 320, random carrier phase, fraction and bearing),
       two slots with matched weights, NW 8 and ``NS`` 17 in one and 0 in
       the other, each started within 4 samples of the tracking point
       (default build). Both loops' phase and group delays must equal the
       model's rule, whose group delay must lie within 0.005 samples of the
       floating-point one, both slots must stay on the station's cycle
       without a slip, the ``NS`` slot's filtered ECD within ``Dw / 64`` plus
       2^-15 samples of -200 ns, and the carrier TOA of both slots within 5 ns plus 1 ns per
       notch (13 ns) in groups 112 to 127. ``top_notch_stack_upper`` puts
       the eight on ``HIGH[3]`` and ``top_notch_stack_mixed`` one notch of
       each width 0 to 7 on its lower edge (``NS`` 15). The ``_model`` rows
       run four seeds of each set on the model alone over 128 groups.
       ``top_notch_stack`` runs the first set on the block for 24 groups,
       with the delay registers, every record against the model's and the
       carrier TOA of groups 20 to 23 judged, and the ``_all`` rows run one
       seed of each set on the block over all 128 groups in ``make
       targets`` (about 40 minutes each, too long for CI)
   * - ``target_*``
     - accuracy targets (default build), below

The unit tests below came with the per-parity tables of the cross-rate
unit and the stack correction of the notch report. Each is described in full
in its unit section, and the cross-rate ones run in both builds.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - checks
   * - ``xrate_flip``
     - the pair of ``xrate_hold`` with codes that flip the sign between the
       pulses every group: the weak slot blanked or cancelled and the strong
       one passing from the group after both have started, started in the
       orders of ``xrate_hold`` and with the strong slot three groups late
   * - ``xrate_limit``
     - the held cancel limit on the cancelled power at equality and one
       power step above it,
       near 2^32 and with a tiny cancelled power, a source other than the
       one that set the cancelled power, the plain limit of a clean
       relation, and held pairs cancelled (blanked in the reduced build) in
       every group after their first
   * - ``xrate_parity``
     - the parity kept with each interval, the choice of r1, r2 and r3, and
       the cancel amplitude's parity in held and clean relations
   * - ``xrate_pending``
     - amplitude beats, tokens and windows on the cycles where the pending
       state is taken or emptied, each judged by a later window's outcome
   * - ``xrate_lock``
     - a weak slot whose first measured power is about 0.1 % of its own,
       cancelled (blanked in the reduced build) in every group after its
       first
   * - ``xrate_stale``
     - a weak slot tracked alone before the strong station comes on the air:
       blanked, and the strong one passing, from the group after the strong
       slot starts
   * - ``xrate_early``
     - a strong station on the air before its slot is enabled: after the
       first cancel of each parity the weak slot blanked and the strong one
       passing
   * - ``xrate_mixed``
     - mixed relations tested at ``RATIO`` and at the plain cancel limit, in
       both directions
   * - ``notch_stack``
     - the committed constants of the stack correction against its fit, and
       the bit-accurate report of 5,647 notch sets outside the fit within
       5 ns plus 1 ns per notch (a single notch 1.1 ns) of the floating-point
       carrier phase at the tracking point (default build)
   * - ``notch_stack_relative``
     - the same sets, none more than 1 ns worse than with the second-order
       rule alone; a listed known failure (45 sets, by up to 1.85 ns; notch
       section "Accuracy"; default build)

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
     - ``ring_errors``, and ``ring_stalls`` for the dropped records
   * - ``record.flag.start``, ``record.flag.lock``, ``record.flag.slip``,
       ``record.flag.time_step``, ``record.flag.dropped_before``
     - ``e2e_latency``, ``toa_step_slip``, ``tb_step_tracking``, ``ring_stalls``
   * - ``record.flag.adaptive``, ``record.flag.fallback``
     - ``top_null_commit`` and ``top_null_fallback`` for the adaptive flag,
       ``top_null_fallback`` for the fallback flag
   * - ``record.flag.sig_switch``
     - ``top_null_switch_bias``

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
time per cycle (``e2e_short`` at 16 groups: 46.6 s plain, 92.8 s with
coverage, both on the same loaded machine), so only runs picked for breadth
per second carry it: 23 runs of the default build and three of the reduced
build (registers and the cross-rate run with two interferers, where the
reduced build selects other code). Four short nulling runs
(``top_null_reset_first``, ``top_null_few_samples``, ``top_null_commit`` and
``top_null_fallback``) are among them, so that ``bg_null``, the adaptive
weights and their fallback are in the data,
which only the default build can give because in the reduced build
``bg_null`` holds only its constant outputs. The set was picked from each run's own
coverage data. A run that reached no line or branch that the rest of the set
missed, and no cover point of the plan that only it reached, moved to the
plain harness unless it takes only a few seconds (``e2e_short`` of both
builds, ``reprogram_midgroup``, ``ring_full``, the default
``top_xrate_two_sources`` and the reduced ``top_xrate_source_disable`` and
``top_ppm_offsets``). The default ``top_xrate_two_sources`` and
``top_xrate_source_disable`` reach the same canceller paths, so one of them
is kept. The targets and the other long runs stay on the plain harness, and
nothing is simulated twice. ``make coverage`` itself runs only the two RAM
testbenches, with coverage, because they reach macro tilings that the top
level does not use. It merges each build's data alone and then both builds
with the RAM testbenches, prints the figures of each, and applies the 90 %
limits to the merged figures, so that code that only the reduced build
selects is counted. Exclusions are listed with their reasons in
``dv/top/coverage_exclude.txt``.

Targets
-------

Target runs use DIV 32, spacing 320 and 8 pulses per group. Several slots
share one GRI, each with its own station 2,800 samples after the previous
one, so that their pulses and windows never meet; one station costs 2,800
samples of 32 cycles, 89,600 cycles, per group. The trial counts below are
never cut. A run's trials depend only on the seed and the run's number, so a
run gives the same trials whichever process runs it.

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
     - 16 (8 runs of 2 slots)
     - 96 groups x 5,600 samples x 32 = 17.2 M per run, 138 M in all
   * - carrier TOA bias at most 5 ns
     - no noise (16-bit quantisation only), every carrier phase (10 sample
       positions in a cycle) times 4 fractional delays, trial ``i`` at
       position ``i mod 10`` and fraction ``(i + floor(i/10)) mod 4``; mean
       error over groups 12 to 23 of each
     - 40 (20 runs of 2 slots)
     - 24 x 5,600 x 32 = 4.3 M per run, 86 M in all
   * - cycle identification, 49 of 50 correct, ECD RMS at most 0.6 us
     - 0 dB per pulse, a sky wave at half the ground wave's amplitude with a
       random phase and a delay drawn from 10 to 65 us (across the leading
       edge), the ECD section's settings for the standard pulse (ECD word
       0x0BB80114, SNR gate at -3 dB, weights of points 3 to 12), 16-group ECD
       averaging, each slot started on the true cycle or one cycle either
       side; the cycle counts as right when the carrier TOA of group 48 is
       within 5 us of the truth, and the ECD error is the record's filtered
       ECD of group 48 against the ground wave's ECD of 0
     - 50 (25 runs of 2 slots)
     - 48 x 5,600 x 32 = 8.6 M per run, 215 M in all
   * - acquisition, 45 of 50 at -6 dB within 16 folds
     - -6 dB per pulse at a 45 degree bearing, 8 pulses at spacing 320,
       master or secondary codes and an offset drawn per trial, 16 folds;
       the trials run back to back on the ping-pong banks, trial ``i`` on
       the air only during accumulation ``i``, the converter reading the
       synthesizer one accumulation ahead so that each trial sees what it
       would after an accumulation of noise alone, and a trial is right
       when peak 0 has the code set and lies
       within one 62.5 kHz sample of the true offset; each pair of runs has
       its own GRI (4,240, 4,990, 5,530, 6,000, 4,620)
     - 50 (10 runs of 5 trials)
     - 5 accumulations x 32 GRIs x 32, 22 M to 31 M per run, 260 M in all
   * - null depth: a 30 dB directional noise interferer at least 10 dB below
       the noise in the slot's combined output, SINR within 1 dB of a
       floating-point MVDR, at separations of 90 degrees and more
     - one ``NULL`` slot on a 3,000 LSB station (bearing 0.3 rad, GRI 4,240),
       noise of 200 LSB per channel, band noise 30 dB above it at 30 to 180
       degrees in steps of 30, E gain 1 and phase 90 or 45 degrees, the slot
       programmed on the loops alone or on the loops and E; 8 groups to
       settle, then the components over 4 groups (below)
     - 24 (24 runs of 1 slot)
     - 12 groups x 4,240 x 32 and the start and drain, 1.9 M per run, 45 M
       in all
   * - carrier TOA moved at most 5 ns when nulling engages with ``WEIGHT2``
       10 degrees off the E antenna
     - two slots on one 6,000 LSB station (bearing 0.3 rad, GRI 4,240, noise
       200 LSB per channel), both with ``WEIGHT2`` 10 degrees ahead of or
       behind the E phase (90 or 45 degrees), slot 1 with ``NULL`` set, band
       noise 20 dB above the noise 90 degrees away, nulling in RUN from the
       start at the test settings of the null-depth target with the gate at
       its reset values; the mean of slot 1's carrier TOA minus slot 0's over
       groups 8 to 47, counting only groups after slot 1's switch to its
       measured signature that it ran adaptive (the steered groups before it
       carry the steered bias)
     - 4 (4 runs of 2 slots)
     - 48 x 4,240 x 32 and the start and drain, 6.7 M per run, 27 M in all
   * - carrier TOA RMS at most 40 ns after 64 groups with nulling
     - the trials of the RMS target above (10 dB per pulse, 45 degree
       bearing), stations and noise scaled by 0.1, the E antenna at phase 90
       degrees in even runs and 45 in odd ones with noise like the loops',
       ``WEIGHT2`` zero, ``NULL`` set on both slots, band noise 20 dB above
       the noise 90 degrees from the stations, nulling at the test settings
       of the null-depth target with the gate written off, because at its
       reset ``TAIL`` of 400 the two slots' pulse intervals cover every
       sample of the GRI of 5,600 and every block would be skipped; RMS over
       groups 64 to 95, and
       every measured group adaptive
     - 16 (8 runs of 2 slots)
     - 96 groups x 5,600 x 32 = 17.2 M per run, 139 M in all
   * - the same with ``WEIGHT2`` adding the E channel in phase
       (``target_null_rms_e``)
     - the trials and scene of the row above with ``WEIGHT2`` at
       ``0.999 conj(exp(j psi))``, whose programmed weights pass the
       interferer, so that every slot locks only through the steered
       weights of nulling before lock; the nulling at its reset settings
       (``B`` 12, ``A`` 2, ``L`` 8, ``K`` 4, ``MIN`` 128, the gate on with
       ``THRESH`` 0), written by the test, except ``TAIL`` 0: with the
       reset's ``TAIL`` of 400 the two slots' gated pulses and tails leave
       no block its ``MIN`` samples, and no group of the model-only run was
       adaptive
     - 16 (8 runs of 2 slots)
     - 139 M in all
   * - carrier TOA bias at most 5 ns with a 20 dB CW interferer nulled
     - the bias target's 40 combinations, stations scaled by 0.1, no noise,
       the E antenna at phase 90 degrees in even runs and 45 in odd ones,
       ``WEIGHT2`` zero, ``NULL`` set on both slots, a CW at 104.3 kHz 20 dB
       above the stations' peak and 90 degrees from them, notch bank off,
       nulling at the reset settings (``B`` 12, ``A`` 2, ``L`` 8, ``K`` 4,
       ``MIN`` 128, the gate on at ``THRESH`` 0) but for ``TAIL``, written 0,
       because at the reset ``TAIL`` of 400 the two slots' pulse intervals
       cover every sample of the GRI of 5,600 and every block would be
       skipped (no group adaptive in a model-only run); mean
       error over groups 28 to 39, every one of them adaptive
     - 40 (20 runs of 2 slots)
     - 40 x 5,600 x 32 and the start, 7.4 M per run, 147 M in all
   * - a station 30 dB stronger and 30 degrees away costs a weak slot at most
       1 dB of SINR
     - a weak ``NULL`` slot (600 LSB, 4 pulses, bearing 0.3 rad, GRI 4,240)
       and a tracked station 30 dB stronger 30 degrees away whose pulses fall
       2,120 samples later, the gate at its reset values (``THRESH`` 0,
       ``TAIL`` 400), which leaves both slots out of ``R``,
       noise of 200 LSB per channel and band noise 20 dB above it 90 degrees
       from the weak station; the weak slot's SINR over its groups 16 to 19
       through the weights of its group 19, as in the null-depth target,
       against a run of the same seed without the strong station, at E
       phases 90 and 45 degrees
     - 4 (4 runs of 1 or 2 slots)
     - 20 x 4,240 x 32 and the start and drain, 3.0 M per run, 11.9 M in
       all
   * - acquisition with nulling, 45 of 50 at -3 dB within 16 folds beside a
       20 dB directional noise interferer
     - the trials, placing and judge of the acquisition target above at
       -3 dB per pulse, stations and noise scaled by 0.2, the E antenna at
       gain 1 and phase 90 degrees in even runs and 45 in odd ones with noise
       like the loops', band noise 20 dB above the noise 90, 120, 150, 180
       and again 90 degrees from the stations for the five pairs of runs,
       nulling in RUN at the test settings of the null-depth target (no
       slot runs during the passes, so the gate has nothing to leave out); the
       reset block and four blocks of 2^10 samples run before the START, so
       that the first accumulation already folds through a published matrix
     - 50 (10 runs of 5 trials)
     - 1.0 M before the START, then as the acquisition target, 23 M to 32 M
       per run, 271 M in all

Nulling figures in floating point
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The null-depth target is judged against the figures that a floating-point
MVDR gives with the same steering. ``dv/top/mvdr_scipy.py`` computes them for
steering vectors ``[cos(theta), sin(theta), g exp(j psi)]`` with ``g`` 1 and
``psi`` 90 and 45 degrees, unit noise per channel, an interferer 30 dB above
that noise and the reset loading ``trace x 2^-8``. It forms the weights in the
combine's convention, ``u = ((w^T a) / (a^H M a)) conj(M a)`` with
``M = (R + trace(R) 2^-8 I)^-1``, and checks them against the textbook form
``h = R^-1 a (a^H conj(w)) / (a^H R^-1 a)`` with ``u = conj(h)``, against the
distortionless constraint ``u^T a = w^T a`` and against scaling of ``M`` and
``a``, all within 1e-9. The figures depend on the separation alone, and on
neither ``psi`` nor the programmed weights, which the study also checks.
Each case is repeated with the covariance estimated from 1,024 independent
snapshots (fewer than a block of 2^12 band-limited samples holds), worst of
200 trials. It runs in ``make test`` (``mvdr_scipy``, about 1 s of CPU) and
fails when a held separation misses the target in either form, when the
estimated covariance loses more than 0.5 dB against the exact one, or when
the conjugation error below still nulls at 90 degrees.

.. list-table::
   :header-rows: 1
   :widths: 14 14 14 14 14 14 16

   * - separation
     - interferer, programmed weights (loops / loops and E)
     - interferer, MVDR
     - interferer, MVDR from 1,024 snapshots (worst)
     - SINR, MVDR
     - SINR, optimum
     - interferer, M for conj(M), psi 90 / 45
   * - 30 (reported)
     - 28.75 / 32.41
     - -5.86
     - -4.64
     - -6.62
     - -5.85
     - 32.43 / 28.95
   * - 60 (reported)
     - 23.98 / 30.51
     - -13.04
     - -11.14
     - -0.74
     - -0.58
     - 30.79 / 26.61
   * - 90
     - null / 26.99
     - -18.91
     - -15.14
     - 1.72
     - 1.76
     - 28.24 / 25.23
   * - 120
     - 23.98 / 20.97
     - -25.90
     - -19.25
     - 2.72
     - 2.73
     - 24.56 / 26.55
   * - 150
     - 28.75 / 9.53
     - -37.60
     - -20.56
     - 2.99
     - 2.99
     - 18.41 / 28.87
   * - 180
     - 30.00 / null
     - null
     - -22.11
     - 3.01
     - 3.01
     - null / 29.96

Interferer figures are dB over the noise in the combined output, SINR figures
dB for a station of unit power per channel, from ``make test``
(``mvdr_scipy``); the worst estimated figure is the larger of the two E
phases. The target holds the interferer at least 10 dB below the noise at
separations of 90 degrees and more, and the block's SINR within 1 dB of the
MVDR column. "loops" programs the loops' bearing with ``WEIGHT2`` zero, which
already nulls at 90 degrees, and "loops and E" adds the E channel in phase,
which already nulls at 180 degrees. Those bearings are reported, not held.
At 30 degrees even the exact MVDR leaves the interferer 5.9 dB below the
noise, and the loading costs 0.8 dB of SINR against the optimum. With ``M``
in place of ``conj(M)`` the interferer stays 25 to 28 dB above the noise at 90
degrees, while at an E phase of 0 the two weights are identical, which is why
every nulling run uses an E phase of 90 or 45 degrees.

Null depth on the block's weights
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``target_null_depth`` runs the nulling unit at its test settings (``B`` 10,
``A`` 1, ``L`` 8, ``K`` 1, ``MIN`` 128, ``DEN_E`` 16, mode RUN) with the gate
at its reset values (on, ``THRESH`` 0, ``TAIL`` 400), so the slot's own pulses
are out of ``R``. ``B`` 10 and ``A`` 1 let matrices follow one another about
once per GRI, and ``K`` 1 makes the signature valid after two groups, so the
eight groups before the measurement suffice; at the reset ``K`` of 4 the
signature would not be valid before group 16.
Trial ``t`` takes the separation ``30 (t mod 6 + 1)`` degrees, the E phase 90
degrees for ``floor(t / 6)`` even and 45 otherwise, and ``WEIGHT2`` zero for
trials 0 to 11 and the E channel in phase for 12 to 23. From the station's
group 8 to its group 12, counted by sample index, the harness passes the
synthesizer's interferer and noise parts of every sample through the front
end's baseband response and sums their 3 x 3 covariances. The weights ``u``
are those that group 11 used, taken from the model's stream of group weights
(the ``nullu`` output), because a model-only run may not read the slot block
while slots run. The block's run also reads ``SLOT_U_RE`` and ``SLOT_U_IM``
after the last measured record, and the scoreboard compares them with the
model. The interferer over the noise in ``u^T x`` comes from those sums. The reference is the MVDR weight formed in double
precision from the same sums (interferer plus noise, loaded by
``trace x 2^-8``) and the synthesizer's steering
``[cos(theta), sin(theta), exp(j psi)]``. SINR is for a station of unit power
per channel against the mean noise power per channel. A trial is held when
the separation is 90 degrees or more and the programmed weights leave the
interferer above -10 dB (90 degrees on the loops alone and 180 degrees on the
loops and E already null it). A held trial passes when the interferer lies at
least 10 dB below the noise, the SINR is at most 1 dB below the reference's,
and every measured group carried the adaptive flag. The 30 and 60 degree
trials are printed only.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - separation
     - interferer, block's weights (dB over the noise)
     - SINR, block's weights (dB)
     - SINR, floating-point MVDR (dB)
   * - 30 (reported)
     - -4.0 to -5.7
     - -6.68 to -7.04
     - -6.70 to -6.76
   * - 60 (reported)
     - -11.6 to -14.7
     - -0.52 to -0.79
     - -0.58 to -0.85
   * - 90
     - -13.2 to -22.1
     - 1.56 to 1.69
     - 1.56 to 1.75
   * - 120
     - -15.1 to -22.1
     - 2.41 to 2.77
     - 2.53 to 2.79
   * - 150
     - -25.6 to -31.1
     - 3.08 to 3.15
     - 3.09 to 3.16
   * - 180
     - -16.2 to -22.1
     - 2.84 to 3.12
     - 2.91 to 3.15

The ranges are over the four combinations of E phase and programmed weights
of each separation, from the model-only run of ``make test``, and include the
two trials at 90 and the two at 180 degrees whose programmed weights already
null the interferer and which are therefore not held. Every held trial
met the target: the worst interferer is -15.1 dB (120 degrees, E phase 45,
loops and E), and the block's SINR is at most 0.12 dB below the reference's.
These figures are from the gate at its reset values, which leaves the slot's
own pulses out of ``R``. Before, with the gate off, the worst held trial was
-16.9 dB (the same trial) and the SINR at most 0.07 dB below the reference's.
The interferer lies 2 to 17 dB above the exact MVDR's at 120 degrees and more,
about where the study's MVDR from 1,024 snapshots puts it, because the block
estimates ``R`` from blocks of 1,024 samples.
The block's weights come from the slot's signature and the published matrix,
so they differ from the reference by the estimation noise of both, which is
why the interferer figures scatter more than the SINR.

Model-only statistics and subsets on the block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures of ``target_toa_rms``, ``target_toa_bias`` and ``target_cycle_id``
are measured on the reference model alone, and a fixed subset of the same
trials runs on the block. With ``+model_only`` the harness runs the same test
code without the verilated top (``dv/top/README.rst``). Because the model is
bit-accurate, a trial gives the same row of results either way, and the
subset shows that it does. The model alone runs about 8.6 M cycles per second
of CPU, the lockstep harness about 0.08 to 0.13 M.

In ``make test`` each of the three targets has four runs:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - run
     - job
   * - ``TEST_model1``
     - every trial on the model alone, one ``TRIAL`` row each
   * - ``TEST_rtl1``, ``TEST_rtl2``
     - the subset's runs on the block in lockstep. The scoreboard compares
       every record and register read with the model, and ``+check_slave``
       compares the register slave's readies and response cycles with those
       the model-only runs use
   * - ``TEST``
     - judges the model-only figure against the requirement, and compares
       each subset row with the model-only row of the same trial character
       for character (17 significant digits)

The combining step fails on a part that did not pass, a model-only part that
ran on the block or the reverse, a missing, repeated or malformed row, and any
difference between a subset row and its model-only row. The subsets are:

.. list-table::
   :header-rows: 1
   :widths: 20 16 16 48

   * - target
     - runs
     - trials
     - what they hold
   * - ``target_toa_rms``
     - 0 and 7
     - 0, 1, 14, 15
     - the first and the last run, carrier positions 0, 1.125, 4.25 and
       5.375 samples into a cycle, four drawn start errors
   * - ``target_toa_bias``
     - 0 to 3 and 19
     - 0 to 7, 38, 39
     - every carrier position (0 to 9) and every fraction, the first and the
       last run
   * - ``target_cycle_id``
     - 0, 7, 11, 24
     - 0, 1, 14, 15, 22, 23, 48, 49
     - starts one cycle late (0, 1, 15), on time (14, 22, 49) and one cycle
       early (23, 48), the shortest sky wave of the 50 (trial 23, 10.7
       samples, on a wrong cycle in the model's run) and the longest (trial
       15, 62.5 samples), the first and the last run
   * - ``target_null_depth``
     - 0, 9, 14, 23
     - 0, 9, 14, 23
     - the first and the last run (30 degrees, loops alone, E phase 90; 180
       degrees, loops and E, E phase 45), 120 degrees on the loops alone at E
       phase 45 and 90 degrees on the loops and E at E phase 90, both held
   * - ``target_null_phase``
     - 0 and 3
     - 0, 3
     - the first and the last run, E phase 90 with ``WEIGHT2`` 10 degrees
       ahead and E phase 45 with it 10 degrees behind
   * - ``target_null_rms``
     - 0
     - 0, 1
     - the first run only (E phase 90, carrier positions 0 and 1.125
       samples), because one run takes about 4 minutes of CPU on the block
   * - ``target_null_rms_e``
     - 0
     - 0, 1
     - as ``target_null_rms``
   * - ``target_null_bias``
     - 0 and 19
     - 0, 1, 38, 39
     - the first and the last run, both E phases, carrier positions 0, 1, 8
       and 9
   * - ``target_null_strong``
     - 0 and 1
     - 0, 1
     - the pair at E phase 90 degrees, without and with the strong station

Each subset holds the first and the last run of its target's model-only part,
so a state carried from one run to the next in that process would show. The
subsets of the cycle-identification target are tied to its seed (14), on
which the trials above are drawn.

One run of ``make test ONLY='^target_(toa_rms|toa_bias|cycle_id)' JOBS=2``
on the shared 8-core machine (load about 14) gave these figures and CPU times.
Every subset row equalled its model-only row. The first subset run of the RMS
target also built the harness (about 100 s of its CPU time).

.. list-table::
   :header-rows: 1
   :widths: 20 40 14 26

   * - target
     - model-only figure, every trial
     - model-only CPU
     - subset on the block, CPU
   * - ``target_toa_rms``
     - 13.3 ns RMS at group 64 over 16 trials (mean -3.3 ns), 20.3 ns over
       groups 64 to 95 (512 records)
     - 16 s
     - 358 s and 224 s
   * - ``target_toa_bias``
     - worst bias 0.53 ns over the 40 combinations
     - 11 s
     - 190 s and 171 s
   * - ``target_cycle_id``
     - 45 of 50 on the right cycle, ECD RMS 2.19 us (mean -0.45 us): missed,
       a listed known issue
     - 30 s
     - 225 s and 229 s

The three targets took 24.2 core-minutes in that run, against about 134 in
the last CI run, where every trial ran on the block. The same subset run of
``target_toa_bias_rtl1`` took 108 s of CPU in a run of its own, so
these CPU times carry the machine's load.

One run of ``make test ONLY='^target_null_(depth|phase|rms)' JOBS=2`` gave
the RMS figures below, 8.6 core-minutes in all, with every subset row equal to
its model-only row. The RMS target's subset run also linked the harness. The
depth, phase, bias and strong-station rows were measured again after the
gate's reset values changed to on, ``THRESH`` 0 and ``TAIL`` 400. Each part
then ran on its own with the command and seed of its line in ``tests.txt``,
on a harness of the design with the notch guard band, and the combining step
judged the parts' logs. The CPU times of those rows are from a machine with
a load of about 20.

.. list-table::
   :header-rows: 1
   :widths: 20 40 14 26

   * - target
     - model-only figure, every trial
     - model-only CPU
     - subset on the block, CPU
   * - ``target_null_depth``
     - 12 of 12 held trials met: interferer -15.1 dB at worst, SINR at most
       0.12 dB below the floating-point MVDR (table above)
     - 23 s
     - 86 s and 88 s
   * - ``target_null_phase``
     - worst move 2.19 ns (means 0.86, 2.19, -0.77 and 0.83 ns, 40
       adaptive groups each), while the programmed weights put the carrier
       TOA 139 to 142 ns off
     - 9 s
     - 182 s and 192 s
   * - ``target_null_rms``
     - 19.1 ns RMS over groups 64 to 95 (mean 0.3 ns, 512 records), 19.4 ns
       at group 64; 528 of 528 measured groups adaptive
     - 21 s
     - 257 s
   * - ``target_null_bias``
     - worst bias 3.72 ns (-1.46 to -3.72 ns over the 40 combinations, every
       measured group adaptive)
     - 35 s
     - 301 s
   * - ``target_null_strong``
     - weak slot's SINR 1.63 and 1.67 dB alone, 1.64 and 1.62 dB beside the
       strong station (E phase 90 and 45), cost 0.05 dB at worst, measured
       after 16 groups, the gate at its reset values (``THRESH`` 0x8000
       before: 1.62 and 1.67 dB alone, 1.64 and 1.66 dB beside, 0.01 dB)
     - 4 s
     - 97 s and 84 s

The strong-station figures at ``THRESH`` 0x8000 came from their own run of
``make test ONLY='^target_null_strong' JOBS=2`` (4.2 core-minutes, the
model-only run with a rebuild of the harness), in which the combining step
passed. The target now leaves ``NULL_GATE`` at its reset values, whose
``THRESH`` of 0 leaves the weak slot's own pulses out of ``R`` too, as the
interface section asks of a NULL slot; ``+thresh+32768`` runs it as before.

The strong-station target was first measured in groups 8 to 11, which gave a
cost of 1.45 dB at E phase 90 and 1.35 dB at 45. A diagnostic run of the same
trials that printed the SINR of every group's weights and the last ``Rs``, ``M``
and weights of the weak slot (printing only, not kept in the test) shows a
start-up transient. The table gives the weak slot's SINR through each group's
weights at E phase 90 (groups 0 to 3 use the programmed weights).

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 8 8 8 8 8 8 8

   * - group
     - 4
     - 6
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
   * - alone, dB
     - 1.6
     - 1.6
     - 1.6
     - 1.6
     - 1.6
     - 1.6
     - 1.6
     - 1.6
     - 1.6
   * - beside the strong station, dB
     - -13.6
     - -9.4
     - -6.6
     - -4.2
     - -1.7
     - 0.1
     - 0.9
     - 1.3
     - 1.6

At E phase 45 the climb is the same, from -10.9 dB in group 4. From group 14
to group 31, the last one printed, the two runs stay within 0.11 dB of each
other at E phase 90. At 45 they do too except in group 28, where the run
beside the strong station is 0.70 dB lower for that one group. In group 11 the last ``Rs`` with the true steering gives 1.51 dB
beside the strong station against 1.75 dB alone, and the signature that the
weights imply is 17 % off its true value against 6 % alone, so both the
estimate and the signature were still settling there. The climb of about 3 dB
per group matches old strong power leaving ``Rs`` at 3 dB per block with ``A``
1, but the group in which the gate first takes the strong station out was not
observed. With ``THRESH`` 0x1000, which also gates the weak slot's own pulses,
the same groups gave -2.68 and -2.28 dB beside the strong station against 1.80
and 1.75 dB alone, and that setting was not studied further.

A floating-point study of the scene (``dv/synth/null_strong_study.cpp``, built
with ``g++ -O2 -std=c++17 -Idv/synth dv/synth/null_strong_study.cpp
dv/synth/bg_synth.cpp``) forms ``R`` from the samples the gate keeps once it
is working, with the block's loading, and judges MVDR weights with the true
signature by the test's SINR. Over 60 groups at E phase 90 it gives these
figures.

.. list-table::
   :header-rows: 1
   :widths: 16 18 40 26

   * - ``TAIL``
     - samples in ``R``
     - strong station left in ``R``, against the noise there
     - cost
   * - 0
     - 75.5 %
     - +2.3 dB, 76 % of it from the leading edge
     - 0.25 dB
   * - 400
     - 61.8 %
     - -14.3 dB, all from the leading edge
     - 0.00 dB
   * - 1,000
     - 47.7 %
     - -13.2 dB
     - 0.00 dB

So once the gate works, the samples it misses at ``TAIL`` 400 cost nothing,
and a gate that opened 8 samples late would still leave the strong station
7.4 dB below the noise. The scene puts the strong groups 2,120 samples after
the weak ones, so no weak window meets a strong pulse, and the test's SINR
counts only the band interferer and the noise.

In ``target_null_rms`` ``WEIGHT2`` is zero, so the programmed weights already
null the interferer at 90 degrees and the slots lock before the nulling takes
over. With ``WEIGHT2`` adding the E channel in phase the programmed weights
pass the interferer about 17 dB above the noise, and before nulling before
lock no group of any trial used adaptive weights. ``target_null_rms_e`` runs
those trials. Its slots now lock on the steered weights, but the target is
missed (a listed known issue):

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - ``K``
     - carrier TOA RMS, groups 64 to 95 (512 records)
     - at group 64
   * - 1 (test settings)
     - 103.2 ns, mean -28.4 ns
     - 93.1 ns
   * - 4 (reset, the target's setting)
     - 62.4 ns, mean -10.0 ns
     - 69.6 ns
   * - 6
     - 107.5 ns, mean 0.3 ns (the switch falls inside these groups)
     - 16.0 ns (still on the steered weights)

Every figure is from the model alone over all 16 trials
(``dv/top/run.sh default target_null_rms_e 82 +model_only +null_k+K``, the
``K`` 4 row also by ``target_null_rms_e_model1`` of ``make test``), every
measured group adaptive, about 36 s of CPU each. The signature ``S`` is summed
from the channels before the weights, so it carries the residual of the
interferer that the programmed weights pass. The measured weights keep
``u^T sig = w^T sig`` while they null the interferer's direction, which turns
the station's phase by about ``arg(1 + (w^T e) / (w^T a))`` for a residual
``e``. With ``WEIGHT2`` zero, ``w^T b`` is 0 at 90 degrees and the term
vanishes. The residual falls only as about ``2^(-K/2)`` over ``2^K``
locked groups. ``top_null_pass_lock`` shows the same on a single slot: with
``WEIGHT2`` matched to the E antenna the steered groups are within 11 ns of
the truth and the switch moves the carrier TOA 248 ns off, from where it
decays over the next groups. The RTL's records equal the model's in these
runs, so this is a property of the specification's rules, not of the RTL.

The figures of the table above are those of release 1.1. With nulling before
lock the model-only figures of every trial, each from a run of the target
with ``+model_only`` (the same code as the model part of ``make test``), and
the subsets on the block, each part run by hand with the arguments of
``tests.txt`` and combined with ``+combine+build/test/default`` (not through
``make test``), are:

.. list-table::
   :header-rows: 1
   :widths: 20 40 14 26

   * - target
     - model-only figure, every trial
     - model-only CPU
     - subset on the block, CPU
   * - ``target_null_depth``
     - 12 of 12 held trials met: interferer -16.8 dB at worst, SINR at most
       0.08 dB below the floating-point MVDR
     - 16 s
     - 91 s and 103 s, all four rows equal to the model's
   * - ``target_null_phase``
     - worst move 3.63 ns (means 0.24, 3.63, -1.74 and 0.81 ns over the 40
       adaptive groups after the switch in group 6)
     - 7 s
     - 175 s and 166 s, both rows equal to the model's
   * - ``target_null_rms``
     - 19.2 ns RMS over groups 64 to 95 (mean 0.4 ns), 19.5 ns at group 64;
       528 of 528 groups adaptive
     - 37 s
     - not run
   * - ``target_null_rms_e``
     - 62.4 ns RMS over groups 64 to 95 (mean -10.0 ns), 69.6 ns at group
       64, 528 of 528 groups adaptive: missed (above)
     - 33 s
     - 430 s, both rows equal to the model's
   * - ``target_null_bias``
     - worst bias 7.19 ns (-0.93 to -7.19 ns over the 40 combinations, every
       measured group adaptive): missed, a listed known issue; 6.47 ns over
       groups 44 to 55 (``+groups+56``)
     - 32 s
     - 351 s, all four rows equal to the model's
   * - ``target_null_strong``
     - cost 0.02 dB at worst (SINR 1.62 and 1.67 dB alone, 1.64 and 1.65 dB
       beside the strong station)
     - 4 s
     - not run

The bias now follows the carrier position (-6 to -7 ns at positions 0 to 2
and 9, about -1 ns at 5 and 6), as the CW's leak into the signature does; the
signature counts only locked groups since nulling before lock. That miss has
not been traced further. The subset runs on the block took these CPU times on
the shared machine under a load of about 16, with the RTL of the tracking
unit's commit that adds the switch (its later commits change line lengths
only), and their combining steps passed (``target_null_phase``,
``target_null_depth``) or failed on the figure alone (``target_null_rms_e``,
``target_null_bias``).

The nulling-before-lock tests ran on the block in lockstep, each in a run of
its own, and passed with every record equal to the model's: ``top_null_pass_lock``
(3.8 M cycles, 93 s of CPU), ``top_null_switch_bias`` (2.6 M, 62 s),
``top_null_relock`` (5.3 M, 126 s) and ``top_null_zero_weights`` (1.1 M,
29 s), and the changed ``top_null_fallback`` (71 s), ``top_null_handoff``
(133 s) and ``top_null_short`` (16 s). ``top_e_regression`` (61 s) and
``top_null_commit`` (50 s) passed as well, and so did ``top_null_slots32``
(30 s) and ``top_null_gate_burst`` (18 s), whose 32 NULL slots now compute
steered weights in every first window. In ``top_null_pass_lock`` the
switch moved the carrier TOA by 253.4 ns for a steered bias of 253.0 ns
(``d`` -1,658), and in ``top_null_switch_bias`` by 264.6 ns for 267.9 ns
(``d`` -1,756). There the programmed weights' groups are 836.5 ns off the
truth (the phase of ``w^T a`` with ``WEIGHT2`` 60 degrees off), the steered
ones 564.1 ns and the measured ones 829.5 ns.

The first strong-station figures, those of groups 8 to 11, came from a
second run, ``make test ONLY='^target_null_(bias|strong)' JOBS=2``, 4.4
core-minutes in all, whose first subset run linked the harness. The bias
figures come from
``make test ONLY='^target_null_bias' JOBS=2`` at the settings of the target
above (section "Bias under a nulled CW" below), 3.1 core-minutes with the
harness already built, and its 4 subset rows equalled their model-only rows. With
the gate's ``THRESH`` at 0 every slot is strong, so the weak slot's own pulses
would leave ``R`` as well. The model's amplitude beats put the weak slot's
power ``P`` near 2.5e6 and the strong one's near 2.3e9, and ``THRESH`` 0x8000
(8.4e6) lies between them. With ``TAIL`` 0 and 1,000 the SINR cost in groups
8 to 11 was 1.7 to 2.2 dB in single model-only runs. Neither miss has been
traced further, and neither setting has run since the measurement moved to
groups 16 to 19.

Bias under a nulled CW
~~~~~~~~~~~~~~~~~~~~~~

A CW at 104.3 kHz lies inside the pulse's band, so it reaches the
correlator's tracking point. At 20 dB above the stations' peak it adds 2.8
times the station's own contribution there in A groups and 1.1 times in B
groups, along the CW's steering vector ``c`` (``dv/top/null_bias_float.py``,
a floating-point study of this scene). The slot's signature is then ``a = s +
r c``, with ``s`` the station's steering and ``r`` the leak averaged over about
``2^K`` groups, while a group's own combined point holds that group's leak
``r_g``. The weights keep ``u^T a = w^T a``, and the programmed weights null
``c`` exactly, so the station comes out of the combine as ``w^T s + (r_g - r)
u^T c``. With the gate on, the loaded null leaves ``u^T c`` near ``(2/3)
2^(1-L) (conj(r) + 1/2)`` in the station's scale (1/192 of it at ``L`` 8), so
the error holds the product ``(r_g - r) conj(r)``. The leak turns by 28.8 degrees from one group to the next (the
CW advances 24.08 cycles per GRI of 5,600 samples) and the average lags
behind it, so that product keeps a mean phase, which is the bias. It grows
with the square of the leak and shrinks with a longer average (larger ``K``)
and a lighter loading (larger ``L``). The part that turns with the CW averages
out over a long run but not fully over 12 groups, which spreads the figure
over the combinations. The E phase changes nothing, because it multiplies
channel 2 of every source alike and the weights undo it.

The target was first run at the nulling unit's test settings (``B`` 10,
``A`` 1, ``L`` 8, ``K`` 1, no gate) over groups 12 to 23, and missed with
-3.6 to -9.7 ns. ``K`` 1 averages the signature over two groups, which is far
from the reset value of 4, so the target now runs at the reset settings,
with the gate on at ``THRESH`` 0 and ``TAIL`` 0. The gate's reset ``TAIL`` of
400 does not suit this scene: the two slots' pulse intervals with their tails
then cover every sample of the GRI of 5,600, every block is skipped, and a
model-only run of every combination (``target_null_bias_model1`` without a
``NULL_GATE`` write) had no adaptive group, with the CW never nulled. The model
runs below (each 11 to 24 s of CPU) took the test's options on one
model-only run of every combination, ``dv/top/run.sh default
target_null_bias_model1 83 +model_only`` followed by the options. The earlier
settings are ``+groups+24 +null_b+10 +null_a+1 +null_k+1 +null_gate+0``, and
the rows with ``K`` 4 take 40 groups. The study column is the floating-point
mean over the same 12 groups, without the front end's filters.

.. list-table::
   :header-rows: 1
   :widths: 44 30 26

   * - settings and scene
     - model, bias over the 40 combinations
     - study
   * - ``B`` 10, ``A`` 1, ``L`` 8, ``K`` 1, no gate
     - -9.66 to -3.58 ns (mean -6.79)
     - -14.2 ns
   * - the same, E phases of even and odd runs swapped
     - -9.68 to -3.52 ns (mean -6.79)
     - -14.2 ns
   * - the same, CW 14 dB above the peak
     - -3.31 to 1.38 ns (mean -1.13)
     - -6.9 ns
   * - the same, CW 26 dB above the peak
     - -34.71 to -25.76 ns (mean -30.17)
     - -43.7 ns
   * - the same, CW at 104,286 Hz, whose leak repeats every two groups
     - -0.29 to 4.40 ns (mean 2.12)
     - 0.1 ns
   * - ``L`` 10, no gate
     - -2.99 to 1.10 ns
     - -6.8 ns
   * - ``L`` 12, no gate
     - -1.56 to 2.82 ns
     - -5.0 ns
   * - gate on
     - -9.33 to -5.98 ns
     - -9.7 ns
   * - ``L`` 10, gate on
     - -2.70 to -1.38 ns
     - -2.4 ns
   * - ``L`` 12, gate on
     - -1.03 to -0.21 ns
     - -0.6 ns
   * - ``K`` 4, no gate
     - -0.68 to 4.06 ns
     - -5.5 ns
   * - ``K`` 4, gate on
     - -2.97 to -0.53 ns
     - -4.2 ns
   * - ``L`` 12, ``K`` 4, gate on
     - -0.18 to 0.34 ns
     - -0.3 ns
   * - reset settings (``B`` 12, ``A`` 2, ``L`` 8, ``K`` 4), no gate
     - -3.78 to -1.06 ns
     - as ``K`` 4
   * - reset settings, gate on (the target)
     - -3.78 to -1.53 ns
     - as ``K`` 4
   * - reset settings, gate on, CW 26 dB above the peak
     - -10.85 to -6.46 ns (mean -8.58)
     - -13.9 ns
   * - the same with ``L`` 12
     - -1.40 to -0.95 ns
     - -0.9 ns

The study has no blocks or smoothing, overstates the model's bias at ``L`` 8
by about 1.5 to 2 times, and without the gate it strays further (-5.0 ns at
``L`` 12, where the model gives -1.56 to 2.82 ns), because it takes the
stations' share of ``R`` from their duty cycle alone. With the gate on it
follows the model's trends: the square law in the CW's level, the collapse when the
leak stops turning, and the fall with ``K`` and ``L``. At the reset settings
the target holds with 1.2 ns of margin. The bias still grows with the square
of the leak, so a CW 6 dB stronger misses it again at the reset loading, and
``L`` 12 brings that case back to 1.4 ns. The reset ``L`` of 8 therefore suits
a CW up to about 20 dB over the peak inside the pulse band, and a stronger
one needs ``L`` 12. We have not checked what ``L`` 12 does to the noise
targets, whose loading then falls far below the receiver noise.

The acquisition targets and the notch sweep measure trials that follow one
another in a run, so their subsets take the first trials of a run. A trial of
``target_acq`` or ``target_null_acq`` depends only on the accumulations
before it, and a step of ``top_notch_sweep`` only on the steps before it, so
the block can stop after them and the rows of those trials are still those of
the whole run. The runs are ``target_acq_model1``, ``target_acq_rtl1``,
``target_acq_rtl2`` and ``target_acq``, the same four of
``target_null_acq``, and ``top_notch_sweep_model1``, ``top_notch_sweep_rtl1``
and ``top_notch_sweep``.

.. list-table::
   :header-rows: 1
   :widths: 20 16 16 48

   * - test
     - runs
     - trials
     - what they hold
   * - ``target_acq``
     - first trial of 0, 5, 6 and 9, first two of 3
     - 0, 15, 16, 25, 30, 45
     - every GRI of the trials (4,240 in trial 0, 4,990 in 15 and 16, 5,530
       in 25, 6,000 in 30, 4,620 in 45), both code sets (master in 16 and
       45), true offsets near both ends of the fold circle (19.8 of 750
       samples in 30, 614.5 of 624 in 16), a trial folded while the pass
       before it runs and read after a rearm (16), and one of the three
       misses of the model's run (45, found 1.06 samples from the truth)
   * - ``target_null_acq``
     - first trial of 0 and 3
     - 0, 15
     - both E phases and two bearings of the interferer (90 degrees away at
       E phase 90 on GRI 4,240 in trial 0, 120 degrees away at E phase 45 on
       GRI 4,990 in trial 15), the first accumulation of a run, whose matrix
       comes from the blocks before the START (both), and one of the two
       misses of the model's run (15, found 1.05 samples from the truth)
   * - ``top_notch_sweep``
     - first two steps of the one run
     - 84 and 88 kHz
     - the first adaptation from the start frequencies, and a notch pulled
       back to its tone from the band edge where the step before left it

The acquisition trials nearest the ends of the fold circle (trial 3 at 2.7 of
530 samples and trial 18 at 620.7 of 624) are fourth in their runs and would
cost four accumulations each on the block. The notch steps at 112 and 116 kHz,
on the upper side of the band, are measured on the model alone in
``make test``.

Without the block nothing tells the model when an acquisition pass has ended,
because the acquisition section bounds the pass time without fixing it. In a
model-only run the model closes each pass 1.2 million cycles after its launch,
its bound past the section's limit of 1.1 million. The peak table does not
depend on that time, and the next accumulation takes at least 4.3 million
cycles (GRI 4,240), so the rearm still comes before the next pass ends. The
status and the peak table are read as the model holds them, which the test
allows through ``Env::model_value_ok``, because the model-only harness
otherwise fails a read of a status that the block may show cycles apart from
the model. A trial's row holds its code set and the one found, the true offset
and the one found, the valid bit, the GRI and the pass, and no time.

``top_notch_sweep`` reads the notches back at a fixed sample of every group,
3,400 samples after its start and after its last pulse, because the model
alone hands a record to the scoreboard earlier than the block's ring writer
does, and reads timed by the records would fall on other cycles. A step counts
as settled from the group after which a notch of each loop holds the tone
within 300 Hz. The notches without a tone are left out of that rule, because
at the band edges they move by several hundred hertz from group to group. With
the former rule (every notch within 300 Hz of its last reading) the 112 kHz
step never counted as settled at any fixed read sample tried from 2,900 to
3,600. Without the block the test takes the model's newest notch frequencies
and delays. The notch section leaves a frequency open by one sample for 34
cycles after each acceptance, which at DIV 32 covers every read, so that
choice is checked only by the steps that run on the block.

One run of these seven runs (``dv/run_tests.py --suite top --only
'^(target_acq(_model1|_rtl1|_rtl2)?|top_notch_sweep(_model1|_rtl1)?)$' --jobs
2``, the runs that ``make test ONLY=...`` selects) on the shared machine gave
these figures and CPU times, 9.2 core-minutes in all. Every subset row
equalled its model-only row. An earlier run of the same code, before the
model-only harness refused open status reads, gave the same rows in 178, 201
and 91 s of subset CPU.

.. list-table::
   :header-rows: 1
   :widths: 20 40 14 26

   * - test
     - model-only figure, every trial
     - model-only CPU
     - subset on the block, CPU
   * - ``target_acq``
     - 47 of 50 with the right code set and offset (trials 10, 22 and 45
       found 1.07, 1.05 and 1.06 samples from the truth)
     - 25 s
     - 203 s and 229 s
   * - ``top_notch_sweep``
     - settled carrier TOA means -1.30, -0.44, -0.85 and -0.18 ns at 84, 88,
       112 and 116 kHz, nearest notches 30, 64, 31 and 74 Hz from the tones
     - 2 s
     - 95 s

``top_notch_carrier`` is split the same way. Its two runs (width 6, then
width 4 after a reset) step a frozen notch from one frequency to the next, so
the block takes the first three steps of the width 6 run and the first two of
the width 4 run: 98 kHz and 92.77 kHz, inside the guard band and on its lower
edge, and 101 kHz, inside it on the upper side. The runs are
``top_notch_carrier_model1``, ``top_notch_carrier_rtl1``,
``top_notch_carrier_rtl2`` and ``top_notch_carrier``. One run of the four (seed 43, each run on its own
with the command of its ``tests.txt`` line, then the combining step) gave
these figures. The model-only part took 11 s of CPU for 44.4 M cycles, the
subset runs 120 s (4.4 M cycles) and 107 s (3.5 M cycles) on a loaded
machine, and the 5 subset rows equalled their model-only rows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - width
     - model-only figures, 25 steps each
   * - 6
     - 17 steps asked for 92.77 to 107.21 kHz run on an edge with ``GUARD``
       set (6,080 below 100 kHz, 7,026 above), the other 8 where they were
       asked, as the guard band table gives; mean carrier TOA -1.43 to 0.34 ns,
       the worst at 101 kHz, running at 107.21 kHz
   * - 4
     - 23 steps asked for 90.38 to 109.59 kHz run on an edge with ``GUARD``
       set (5,923 and 7,182), 90 and 110 kHz where they were asked; mean
       carrier TOA -1.15 to 0.20 ns

Every step met the 5 ns bias target. A model-only run of an earlier version of
the test on the model without the guard band lost the carrier cycle from its
first step on (98 kHz at width 6 on both loops), which is what the notch
section's 621 ns at that frequency predicts.

The model-only count of the acquisition target is the one that every trial
on the block gave in the last CI run (47 of 50). That run's rows were not
kept, so only the count was compared. ``target_acq`` took 79.9 core-minutes
in that CI run, and the former ``top_notch_sweep`` took 145 s of CPU on the
block, measured on the same machine before the change. The former notch
figures, with the notches read when each record arrived and the former
settling rule, were -1.07, -0.49, -0.75 and -0.07 ns.

The acquisition target with nulling no longer writes ``NULL_GATE``: no slot
runs during its passes, so the gate has nothing to leave out. After the gate's
reset values changed, its model-only part and both subset runs, each run on
its own with the command of its ``tests.txt`` line, gave the same 48 of 50 with
both subset rows equal to their model-only rows (77 s, 134 s and 169 s of
CPU on a loaded machine). The carrier TOA RMS target, which writes the gate
off, gave the same figures in the same way (38 s and 487 s).

One run of ``make test ONLY='^target_null_acq' JOBS=3`` took 5.1 core-minutes,
50 s of CPU for the model-only part (282.5 M cycles) and 79 s and 178 s for
the two subset runs, and both subset rows equalled their model-only rows. On
the model 48 of 50 trials have the right code set and offset, and every pass
ended with a published matrix. The two misses are at E phase 45, trial 15
(120 degrees) and trial 27 (150 degrees), with the code set right and the
offset 1.05 and 1.25 samples from the truth, just outside the one-sample
window. The same model-only run with nulling off (``+null_mode+0``, not a
test) found 4 of 50, with every pass folding the loops raw, so the count
comes from the nulling.

One run of ``make targets ONLY='^target_null_(depth|phase|strong)' JOBS=2``
put every trial of those three targets on the block, 20.0 core-minutes in
all, and every row equalled its model-only row (24, 4 and 4). That run
measured the strong-station target in groups 8 to 11. After it moved to
groups 16 to 19, ``make targets
ONLY='^(harness_default|target_null_strong_(model1|part[0-9]+|all))$'
JOBS=2`` put its four trials on the block again. Every row equalled its
model-only row, and the worst SINR cost was 0.01 dB, within the 1 dB target.
On the release RTL ``make targets`` ran every target, nulling included, and
every block row equalled its model-only row: 16 of 16 (nulling RMS), 40 of 40
(nulling bias) and 50 of 50 (nulling acquisition) with the figures of the
model-only runs. The README's table of measured results gives them.

``make targets`` runs every trial of the RMS, bias and cycle-identification
targets on the block in lockstep (``TEST_part1`` to ``TEST_partN``, the runs
of ``set=targets`` in ``dv/top/tests.txt``), and ``TEST_all`` compares every
row with the model-only row of its trial and judges the figures from the
block's rows. It takes about 450 M cycles, one to one and a half hours of CPU
at the lockstep harness's speed, and is not part of ``make test`` or CI. The
four parts of ``target_toa_bias`` were run this way (``make targets
ONLY='^target_toa_bias_part1$'``, then the same with ``part[234]``; 292, 292,
293 and 359 s of CPU, the last with a harness build), and
``target_toa_bias_all`` then found all 40 rows from the block equal to the
model-only rows, worst bias 0.53 ns. The other two targets were not run in
full on the block.

``make targets`` also runs the 50 acquisition trials on the block in ten runs
(``target_acq_part1`` to ``_part10``, about 260 M cycles, some 50 minutes of
CPU at the subset's speed) and the whole notch sweep (``top_notch_sweep_part1``,
14.4 M cycles). The sweep was run this way (``dv/run_tests.py --suite top
--set targets --only '^top_notch_sweep_(model1|part1|all)$' --jobs 2``, the
runner command of ``make targets``): 162 s of CPU for the part, and
``top_notch_sweep_all`` found all four rows from the block equal to the
model-only rows. Of the acquisition parts only ``target_acq_part1`` ran (run
0, trials 0 to 4, 21.7 M cycles in 251 s of CPU), and its five rows, compared
by hand, equal the model-only rows. ``target_acq_all`` needs all ten parts and
was not run.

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
correlates. On the block the four targets take about 700 M cycles, roughly two
and a half hours of one core, all in ``make targets``. The acquisition target
has ten parts of five trials because a part of ten took 20 minutes (47.8 M
cycles in 1,204 s). The harness is built with Verilator's ``-O3`` and ``-O3``
for the generated code (``-O0`` for the code that runs once at start-up).
Randomised X assignments cost nothing measurable and
stay on, and ``--threads 2`` ran a test at most 1.35 times faster for twice
the CPU time, so it is left out while the runner fills every job slot with
runs. Splitting a target into parts that run side by side was measured with
``target_toa_bias`` (86.9 M cycles) on a shared 8-core machine, when every
trial still ran on the block in CI: unsplit it took 976 s (719 s of CPU), and
five parts took 120 to 146 s each (650 s of CPU in all), with a combining step
of under a second and all 40 biases identical to the unsplit run.
``make targets`` keeps such parts, four for that target. The simulator's
build runs the same binary's tests about 17 times slower, so it runs the
functional tests, and ``run.sh`` always runs the targets (``target_*``) on the
Verilator build.

Results
-------

Release 1.1 (the three-channel RTL) was checked by one run of
``bash .ci/run`` on a clean clone of its RTL and tests (commit ``91ab1df``, 8
cores, beside ``make targets`` on four cores). It took 34.3 minutes and 164.4
core-minutes over every step and closed with 452 passed, 3 failed, the three
failures being the listed known issues ``target_cycle_id``,
``top_null_ungated`` and ``top_null_cancel_notch``. The tests of both builds
were 396 runs and 158.3 core-minutes, the mutants 4.8 (54 rows, 46 killed, 8
survivors each taken from its committed proof record) and coverage gave
97.3 % of lines and 96.1 % of branches over both builds and the RAM
testbenches (default build alone 97.2 % and 94.7 %, reduced alone 90.1 % and
84.8 %). ``make targets`` on the same RTL is in the README's table of
measured results. The rest of this section gives the figures of release 1.0,
the RTL with the two loops alone, which were not measured again.

One run of ``bash .ci/run`` on a clean clone of the release 1.0 RTL and tests (8
cores, the C++ testbench built by Verilator, unit tests on the simulator) took
22.1 minutes and 91.9 core-minutes over every step. It closed with 361 passed,
1 failed, and the failure is a listed known issue. The machine also ran
``make targets`` at the lowest priority and, for part of the time, the
routed-netlist proofs and the netlist simulation on two cores each.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - result
   * - both builds under one schedule (``make test BUILDS="default reduced"``)
     - 314 passed, 1 failed (315 runs, 88.9 core-minutes); the failure is
       ``target_cycle_id``, listed in ``dv/known_failures.txt`` with its
       reason
   * - coverage (``make coverage``)
     - pass: 98.2 % of lines and 95.9 % of branches over both builds and the
       RAM testbenches (default build alone 98.1 % and 95.0 %, reduced alone
       91.3 % and 86.3 %)
   * - mutants
     - 42 rows: 36 killed, 6 survive their tests and are proved equivalent
       (M08, M14, M32, M36 and M42 on the netlist of the mutated module, M24
       on its RTL), each by its committed proof record
   * - ``target_toa_bias``
     - pass: worst bias 0.53 ns over the 40 combinations on the model, the
       10 of the subset equal on the block
   * - ``target_toa_rms``
     - pass: 13.3 ns RMS at group 64 over 16 trials (mean -3.3 ns), 20.3 ns
       over groups 64 to 95 (512 records), against 40 ns; the 4 trials of
       the subset equal on the block
   * - ``target_cycle_id``
     - fail: 45 of 50 trials on the right cycle after 48 groups, ECD RMS
       error 2.19 us (mean -0.45 us), with the sky wave drawn from 10 to 65
       samples; the 8 trials of the subset equal on the block. The
       specification's bound (about 2.7 us from 128 pulses at 0 dB for the
       whole pulse) puts the ECD target out of reach, and 45 is near the
       average of about 46 that the model and the floating-point study give
   * - ``target_acq``
     - pass: 47 of 50 trials with the right code set and offset, at -6 dB
       within 16 folds; the 6 trials of the subset equal on the block
   * - ``top_notch_sweep``
     - pass: settled carrier TOA means -1.30, -0.44, -0.85 and -0.18 ns with
       the tone at 84, 88, 112 and 116 kHz, against 5 ns; the two steps of
       the subset equal on the block

One run of ``make targets`` on the same RTL and tests put every trial on the
block in 23.8 minutes and 131.2 core-minutes (35 runs on 8 jobs, at the
lowest priority beside the CI run). Every row equalled the model-only row of
its trial: 16 of 16 (RMS), 40 of 40 (bias), 50 of 50 (cycle identification),
50 of 50 (acquisition) and 4 of 4 (notch sweep), so the figures are those of
the table above, and ``target_cycle_id_all`` fails as its listed twin does.

The previous run of ``bash .ci/run``, before the targets moved to the model
and the runs were shortened, took 68 minutes on 8 cores and its tests 432
core-minutes (a later clean-clone run of the same tree took 97 minutes and
631 core-minutes on a busier machine).

Before coverage moved into CI, the coverage script built its own harness and
ran 23 tests of the default build, those then marked ``coverage=1``, plus
the two RAM testbenches. That run passed with 98.1 % of lines (5,438 of 5,543)
and 95.2 % of branches (2,271 of 2,386) of ``rtl/`` after the exclusions, and
every cover point of the plan was reached except ``axi.b_in_stall_window``,
which is listed as unreachable (see "Cover points"). The runs took 21 minutes
with two jobs on a shared 8-core machine once the harness was built.

The four nulling runs were added to the set after the figures below, which
are those of the release RTL. The set of the figures, 19
runs of the default build and three of the reduced build at the lengths of
the test plan above, was run through the test runner of
``make test`` with three jobs and the coverage data folder of ``make test``,
and ``make coverage`` then passed with these figures:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - data
     - lines
     - branches
   * - default build alone
     - 98.1 % (5,441 of 5,546)
     - 95.0 % (2,226 of 2,343)
   * - reduced build alone
     - 91.2 % (4,444 of 4,871)
     - 86.3 % (1,796 of 2,081)
   * - both builds and the RAM testbenches
     - 98.2 % (5,483 of 5,586)
     - 95.9 % (2,307 of 2,406)

Every cover point of the plan was reached except ``axi.b_in_stall_window``,
which is listed as unreachable, and the PPS showed 25 distinct fine codes.
The limits apply to the last row.

CI cost
~~~~~~~

The test runner prints each run's wall time and CPU time (the process and
every child it waited for) and, at the end, the run's wall time and its
core-minutes, the sum of the runs' CPU times. ``.ci/run`` copies that line
into its output. It also runs each of its steps in a subshell that writes the
step's CPU time (bash's ``times``, user and system of the subshell and of
every child it waited for), and it closes with one line of core-minutes per
step, then its wall time and its core-minutes over every step, taken from the
``times`` of its own shell, just before the closing count. A step whose time
cannot be read fails the run. A process that leaves its parent and is never
waited for is not counted. The figures below are CPU times of single runs.

The clean-clone run of release 1.1 is in Results above. The clean-clone run
of the tree with nulling before lock, the notch guard band and the gate's new
reset values (commit ``a8348e0``) took 33.2 minutes on 8 cores and 222.6
core-minutes over every step, over the budget of 200: 212.2 for the tests
of both builds (416 runs), 8.5 for the mutants and under 2 for every other
step. Its costliest runs were the harness builds (519 s and 536 s of CPU for
the profiled plain harnesses, 461 s and 299 s for the coverage harnesses),
the target subsets on the block (about 300 s each for the RMS, cycle and
acquisition subsets) and ``top_acq_handoff`` on the coverage harness
(344 s). The clean-clone run of the tree with the mends of release 1.1's
defects (commit ``2f2adcb``), alone on the machine with an empty HOME, took
20.2 minutes on 8 cores and 147.6 core-minutes over every step: 139.0 for
the tests of both builds (446 runs), 7.7 for the mutants (68 rows, four
netlist proofs run again) and under 1 for every other step. The clean-clone
run of the tree with the per-parity cross-rate decisions and the notch stack
correction (commit ``74b6952``), alone on the machine, took 37.1 minutes on
8 cores and 272.6 core-minutes over every step, over the budget of 200:
258.3 for the tests of both builds (492 runs), 12.9 for the mutants (74
rows) and under 1 for every other step. The clean-clone run of the tree
with the order of a pair in the cross-rate unit (commit ``6ad4fc4``), alone on
the machine with an empty HOME, took 44.7 minutes on 8 cores and 335.4
core-minutes over every step: 325.2 for the tests of both builds (507 runs),
9.2 for the mutants (78 rows) and under 1 for every other step, and closed
with 584 passed, 6 failed (the six listed known issues). The last
clean-clone run of release 1.0, alone on the machine, took 13.3
minutes on 8 cores and 94.6 core-minutes over every step (tests 91.9, mutants
1.8, the rest under 1), within the budget of 45 minutes and 200
core-minutes, and closed with 361 passed, 1 failed (the listed
``target_cycle_id``). The run in Results took 22.1 minutes on 8 cores
and 91.9 core-minutes over every step beside other jobs. Its closing lines gave, by step, 0.0 core-minutes for the
install (the packages were already there), 0.1 and 0.0 for lint and elab of
each build, 88.9 for the tests of both builds (315 runs), 0.8 for the
coverage step's RAM testbenches, 0.0 for the coverage merge and 1.9 for the
mutants. A 2-core machine was not measured. The runs that cost most were the
subset runs of the targets on the block (about 3 minutes of CPU each),
``top_acq_while_tracking`` and ``top_slots32_steps`` (about 3 each) and the
coverage harness build of the default build.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - run
     - cycles
     - CPU before
     - CPU after
   * - ``e2e_short`` at 16 groups, plain harness
     - 2.31 M
     - 46.6 s
     - 46.6 s
   * - ``e2e_short`` at 16 groups, coverage harness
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

A top-level run spends almost all of its CPU in the simulator's evaluation of
the design. We sampled ``e2e_short`` and ``target_toa_bias_part1`` on the
plain harness with perf, and the design took 97.8 % and 97.2 % of the
samples. Of that, 9.9 % and 9.7 % of the run went to the runtime library's
assertion enable checks and sampled values. The reference model took 0.8 % and
0.9 %, the harness loop and the tests 0.7 % and 0.9 %, the drivers, monitors
and scoreboard 0.3 %, and the synthesizer 0.2 % and 0.4 %. A second harness,
built with Verilator's ``--prof-cfuncs`` and debug information so that every
sample names its source module, split the runs as follows. The reference model
and the harness took the rest.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - part of the design
     - ``e2e_short``
     - ``target_toa_bias_part1``
   * - FIFO, divider and CORDIC of ``rtl/lib``, almost all in their assertions
     - 17.7 %
     - 17.6 %
   * - assertion enable checks and sampled values
     - 12.9 %
     - 15.5 %
   * - ``bg_sched``
     - 11.3 %
     - 9.9 %
   * - RAM macro models
     - 11.1 %
     - 11.5 %
   * - ``bg_xrate``
     - 9.7 %
     - 10.4 %
   * - ``bg_acq``
     - 8.1 %
     - 7.2 %
   * - ``bg_track``
     - 5.5 %
     - 5.2 %
   * - ``bg_host``
     - 4.2 %
     - 3.8 %
   * - RAM wrappers
     - 3.8 %
     - 3.8 %
   * - the simulator's scheduling
     - 3.3 %
     - 3.1 %
   * - other units (``bg_corr``, ``bg_ecd``, ``bg_tbase``, ``bg_fe``, ``bg_ppm``, ``bg_notch``)
     - 11.4 %
     - 11.1 %

The 256 ``fakeram_256x64`` tiles of the fold buffers took most of the RAM
models' share, because the simulator handled a delayed array update for every
tile in every cycle. The one-port models now write their array with a blocking
assignment, which only their own process reads, and their pins behave as
before. The RAM testbenches pass on both simulators and in the coverage
build. The synthesizer now skips the cosine of a pulse whose envelope is
zero. Its samples are bit-identical, and an eight-station sample takes a third
of the time, which matters only where the design is not simulated.

The coverage harness spent most of its build compiling one start-up function,
which registers the 6,900 coverage points, at ``-O1``. The code that runs once
at start-up is now compiled at ``-O0`` in every harness. The model, the
synthesizer and the test files other than ``tests.cpp`` are compiled once and
linked into all four harnesses. Link-time optimisation stays, because it
inlines the runtime library's assertion checks into the design. A coverage
harness without it ran ``e2e_short`` 9 % slower, even with the faster RAM
models. In the new plain harness the link-time step inlined the enable checks
at every call, and they no longer show in the profile (2.8 % of ``e2e_short``
before). After the changes, the same sampling of ``e2e_short`` gave the design
97.4 % of the run, 6.8 % of it in the sampled values. Compiling the design at
``-O2`` instead of ``-O3``, or without the compiler's if-conversion, made no
difference to a run.

The harness evaluates the design twice a cycle (the rising edge, then the new
inputs at the falling edge), and each evaluation copies the sampled values of
every assertion. The copies take 7 % of a run. Driving the inputs with the rising
edge would save one copy, but it was not tried, because outputs that follow
inputs in the same cycle would then be seen a cycle late.

The figures below are CPU times (user plus system) from ``/usr/bin/time`` on
the loaded 8-core machine. A run is the harness binary with the arguments that
``dv/top/run.sh`` passes, and each pair of runs was taken side by side. A
build is ``dv/top/build.sh`` with two compile jobs (``BG_JOBS=2``), except the
former coverage build, which had one. The test logs before and after were
identical, including the ``TRIAL`` lines of ``target_toa_bias_part1``, and the
coverage data of ``e2e_short`` was identical point for point outside the macro
models. An earlier pair at a higher load, with the RAM models and the
synthesizer changed but the build as before, gave 30.4 s against 28.9 s on the
plain harness.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - run or build
     - CPU before
     - CPU after
   * - ``e2e_short``, plain harness
     - 21.4 s
     - 20.7 s
   * - ``e2e_short``, coverage harness
     - 33.2 s
     - 30.4 s
   * - ``target_toa_bias_part1``, plain harness
     - 230.5 s
     - 219.3 s
   * - default harness build, plain
     - 108 s
     - 136 s, of which about 60 s are the shared objects
   * - default harness build, coverage
     - 588 s
     - 153 s
   * - reduced harness build, plain
     - (not built)
     - 76 s
   * - reduced harness build, coverage
     - (not built)
     - 157 s

The four harness builds of CI now take about 8.7 core-minutes of CPU. The
reduced builds were not measured before, and counting each like its default
build gives about 23 core-minutes then.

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

The top-level runs of ``tests.cpp``, ``tests_units.cpp`` (without
``top_notch_sweep``) and ``tests_cover.cpp`` were then cut to the lengths
their checks need, those of the test plan above. Their 51 runs of both
builds, each on the harness that its ``coverage=1`` mark selects, took 36.5
core-minutes of CPU before and 21.2 after. Both figures come from the test
runner of ``make test BUILDS="default reduced"``, limited to these runs with
its ``--only`` option, on two or three jobs of the shared 8-core machine, and
leave out the harness builds. The largest savings were in
``top_xrate_gri_real`` (232 s to 115 s in the default build),
``top_reset_all_busy`` (141 s to 62 s) and ``toa_step_slip`` (118 s to 88 s
with coverage).

The aim of about 200 core-minutes, which would let CI finish within two hours
on a 2-core machine, is not met. ``target_cycle_id`` needs its 48 groups,
because fewer groups lower the score, and more of its trials side by side
would need a longer GRI. Meeting the aim needs several times fewer simulated
cycles in the targets and the long top-level runs, or a faster model.

Cycles of the top-level runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A clean-clone run of release 1.1 on another 8-core machine, alone there, took
33.5 minutes and 241 core-minutes, of which the tests took 234.5, over the
budget of 200. The CPU time of a lockstep run follows its cycle count: two runs
cut at 3 M cycles by ``+watchdog``, ``top_acq_while_tracking`` (the
acquisition folds from its first cycles) and ``top_slots32_steps`` (tracking
only), took 85.5 s and 84.7 s of CPU side by side on the shared machine. A
run with ``+model_only`` counts the same cycles about 60 times faster. It
refuses the reads that it cannot time but runs on to the end, so its closing
``cycles:`` line gives the length of the lockstep run (3,019,401 against
3,023,682 cycles for ``top_slots32_ecd``). A run that waits for the ring
memory, which the model-only harness does not have, waits out its limit
there instead, so its count is an upper bound (``top_reset_all_busy``: 8.7 M
alone, 4.9 M in lockstep). We counted every top-level run of ``make test``
of the default build that way, and every target's model-only part, whose
subset runs on the block are the same runs.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - runs
     - M cycles
     - note
   * - the target subsets on the block
     - about 250
     - RMS 35, bias 22, cycle identification 35, the ten nulling and
       acquisition subsets the rest, estimated as the subset's share of the
       model-only cycles
   * - the other runs of the default build
     - 231
     - coverage runs counted twice, for the instrumented harness
   * - the other runs of the reduced build
     - 124
     - each counted as its default twin
   * - of these, ``top_acq_while_tracking``
     - 18.9 per build
     - the longest
   * - ``top_slots32_steps``
     - 17.5
     - default build
   * - ``top_xrate_gri_real``
     - 11.3 per build
     -
   * - ``top_slots32_commit``, ``top_slots32_mixed``
     - 8.5 to 8.6 per build
     -
   * - ``top_slots32_reset``
     - at most 7.1 per build
     - it waits for ring bursts
   * - the acquisition handoff runs (four)
     - 5.4 each
     - one pass of 16 folds at GRI 4,240 each

The runs below were cut to what their case needs. Each cut was checked on the
model alone with the test's own checks (a model-only run refuses the reads it
cannot time, and no other check failed), and the figure is the cycle count of
that run before and after.

.. list-table::
   :header-rows: 1
   :widths: 22 46 16 16

   * - run
     - what the case needs
     - M cycles before
     - after
   * - ``top_slots32_steps``
     - the four-group filter settles in four counted groups, so 7 groups
       before the TOA step are enough, and the slip falls 8 groups after the
       step, so 12 groups from the step leave three after it
       (``+settle+6 +after+10``). The slip, the flag on every slot and the
       truth are checked as before
     - 17.45
     - 14.34
   * - ``toa_step_slip``, both builds
     - the slip falls in group 33, so 36 groups leave three after it
       (``+groups+36``); the default build runs with coverage
     - 5.47
     - 4.93
   * - ``top_xrate_gri_real``, both builds
     - the weak slot's group 2 is blanked in full; four groups (``+groups+4``)
       keep the groups before it and two after it for the truth, whose check
       counts the records after it (two, as it requires)
     - 11.32
     - 9.17
   * - ``top_notch_eight``, coverage
     - the notches hold their tones within 19 Hz from the first reading, and
       the ECD may decide from group 16, so 24 groups (``+groups+24``) read
       the notches over groups 12 to 24 and leave eight groups of decisions
     - 4.60
     - 3.52
   * - ``top_acq_while_tracking``, both builds
     - the four tracked stations had four pulses each and the fifth eight, on
       GRI 8,480. With four pulses in the fifth station too the five fill a
       GRI of 7,000 in the same 1,400-sample places, the tracking load per
       sample is higher, and both passes still find the fifth station
     - 18.90
     - 15.81

Counting the coverage runs twice, these cuts save about 17.4 M cycles, 2.9 %
of the 605 M above, and the two new runs for the gaps of release 1.1 add 4.8 M
(``top_slots32_ecd`` 3.0 M, ``top_xrate_disable_overlap`` 1.7 M). Cuts of
this kind cannot reach the aim of 70 % of release 1.1's test CPU: the target
subsets on the block hold about two fifths of the cycles and cannot be
shortened without dropping trials from the block, and the long functional
runs left are each set by their scene (a real GRI, two acquisition passes of
at least 16 folds, 32 slots at their places).

The harness itself can run faster. The compiler optimises the plain Verilator
harness for a profile of its own branches (``build.sh``): an instrumented
build runs 800,000 cycles of ``top_slots32_ecd`` and of
``top_acq_while_tracking``, and a second build in the same object folder uses
the profile. Pairs of runs side by side on the loaded machine, the harness of
the same sources built once and built with the profile, gave:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - run
     - CPU, built once
     - with the profile
     - less
   * - ``top_slots32_ecd`` (a training test, whole run)
     - 68.5 s
     - 40.3 s
     - 41 %
   * - ``top_notch_eight +groups+24`` (not trained)
     - 70.4 s
     - 45.4 s
     - 36 %
   * - ``top_reset_all_busy``, reduced build (not trained)
     - 75.1 s
     - 54.8 s
     - 27 %

Each pair printed identical logs, cover counts included, and passed. The
profile changes only how the compiler lays out and inlines the code, so every
run computes what it did. For the default harness the two builds and the
training took 486 and 515 s of CPU in two trials, against 375 s for one
build, and for the reduced harness 464 s against 150 s, so the two plain
harnesses of CI cost about seven core-minutes more. Through the test runner
the harness built this way ran ``top_slots32_ecd`` in 43 s and
``top_xrate_disable_overlap`` in 30 s of CPU, against 86 s and 61 s for the
harness built once, measured under a higher load. The coverage harness keeps
one build, and a profile for it was not tried.

Applied to the 513 M cycles that run on the plain harness (the 605 M less the
coverage runs counted twice), a quarter to two fifths less CPU per cycle, a
third on average over these pairs, is about 28 % of the top-level runs' CPU.
With release 1.1's 234.5 core-minutes of tests, about 210 of which are
top-level runs, that is about 59 core-minutes less, or about 52 with the
longer builds, which with the cuts above would bring the tests near 176 and
the whole run near 183 on that machine, before this release's new runs. This
is an estimate from three pairs of runs on a loaded machine and not a
measurement of CI: the gain on an idle machine, on the coverage harness and
on the target subsets was not measured.

Steps other than the top-level runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every step of ``.ci/run`` other than the top-level runs was measured on this
tree, once before the changes below and once after, from a clean build
folder. The machine was shared with other test and layout work the whole
time, and more so during the second run, so a figure that did not change can
read up to a fifth higher there. The unit, model and formal suites ran through
the runner as ``make test`` calls it, limited to those suites
(``dv/run_tests.py --sim team --build default --build reduced --jobs 2`` with
``--suite`` for each), and the figure is the runner's closing line. The other
steps ran under ``/usr/bin/time`` (user plus system).

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - step
     - measured by
     - before
     - after
   * - package install (``apt-get update``, then the install, with
       ``python3-scipy`` new)
     - ``/usr/bin/time``
     - 11 s
     - (unchanged)
   * - ``make lint``, default and reduced
     - ``/usr/bin/time``
     - 3.2 s, 2.7 s
     - (unchanged)
   * - ``make elab``, default and reduced
     - ``/usr/bin/time``
     - 0.4 s, 0.5 s
     - (unchanged)
   * - unit, model and formal suites, both builds (222 runs)
     - the runner
     - 21.2 (12.7 minutes wall)
     - 12.2 (9.3 minutes wall)
   * - of these, the model self-tests (43 runs)
     - the runner's lines
     - 12.7
     - 2.0
   * - of these, the formal suite (8 proofs, 8 simulations)
     - the runner's lines
     - 2.1
     - 2.6
   * - of these, the notch suite (three SciPy scripts)
     - the runner's lines
     - 1.9
     - 2.2
   * - ``make mutants`` with one job (42 rows)
     - ``/usr/bin/time``
     - 6.0
     - 2.0
   * - coverage, the two RAM testbenches
     - ``getrusage`` of the script's children
     - 47 s
     - 49 s, now beside the tests
   * - coverage, the merge
     - (not measured)
     -
     -

The times are core-minutes unless given in seconds. Together these steps went
from about 28 to about 15 core-minutes, which is small beside the 432
core-minutes of the top-level runs.

Each model self-test used to compile the dozen model sources itself, in both
builds, for about 15 s of CPU a run against about 1 s for the test. The
runner now compiles each C++ source once into ``build/cache/cpp``, under a key
of the compiler's version, its options, the source and every project header
that the source includes, and links each test from those objects. Both
builds still run every self-test.

Of the 6.0 core-minutes of the mutants, about 4 went to the six
equivalence proofs of the survivors (M08, M14, M32, M36 and M42 on the
netlist, M24 on the RTL), which gave the same verdict on every run. A proof
that passes is now written to ``dv/mutants/proved/records.tsv`` with a
digest of everything it reads: each source of the unit as written and as
mutated, the tool include and the constraints (or the eqy job), the budget
and the tools' versions. A survivor whose digest matches its row takes the
record, and any other survivor runs its proof, which writes a new row to be
committed. Every mutant is still applied to a copy of the tree and run
against its test on every run, so a survivor is still found by its test.

The coverage step used to build and run its two RAM testbenches after the
tests, which put about 35 s on the tail. They now run at the start
(``dv/top/coverage.py --units-only``) and leave their data under a digest of
the Verilator version, the commands and the sources, and ``make coverage``
takes that data when the digest still matches, so at the end it only merges.
The merge reads the data of the top-level runs and was not measured, because
that needs the coverage harnesses and runs.

CI's wall time on 8 cores is set by the longest chain, a harness build
followed by the longest run, and by the top-level CPU. The runner starts the
chains with the longest sum of time-outs first, so the harness builds start at
once. The unit suites, whose runs take seconds, rank below the top-level runs
and fill the slots that free up towards the end. The mutants' test runs (on a
quarter of the cores, one job on a 2-core machine) and the RAM testbenches
(one at a time) run beside the tests at ``nice`` 10, so they take the cores
that the tests leave idle, such as during the serial link of a harness build,
and do not slow the chain. A proof that has to run keeps the normal priority,
because its budget is wall-clock time. On a 2-core machine the same order
holds, and a harness build takes both job slots while it runs.

After the second measurement, ``ring_ptr`` moved from yices to bitwuzla. The
same k-induction of length 10 passed in 15 s of CPU, where yices took 33 to 42
s in the two runs above. A third run of the three suites with this change gave
12.4 core-minutes (formal 2.1, ``ring_ptr`` 16 s), at a load average of about
19 on the 8 cores. Other solvers did not help ``ring`` (about 70 s on
bitwuzla): with yices it had not finished after 154 s, with boolector not
after 391 s, and with abc pdr not after 300 s, so it stays on bitwuzla. Not
changed: the three notch scripts compute in SciPy, and ``model_cordic_rtl``
builds its four Verilator benches one after the other (about 40 s). The
simulator's unit benches take 0 to 5 s each.

Mutants
-------

The mutant table (``dv/mutants/table.tsv``) holds one-line faults of the
RTL, each as its file, line, old text, new text and the test that should catch
it. These are deliberate test bugs and are never applied to the product.
``dv/mutants/draw.sh UNIT CONTROL DATA TEST`` draws a unit's lines with
``shuf`` from a fixed seed, as many control lines (conditions, cases,
states, valids, readies, enables) and data lines as it is told, and gives
each the first operator of a
fixed list that its line holds (for example ``&&`` to ``||``, ``+`` to
``-``, ``1'b0`` to ``1'b1``). Rows are appended and never redrawn. A row
leaves the table only if it does not build or its line is gone, and a row
whose statement moves follows it to its new line.

With ``--base COMMIT`` the draw takes only the lines that the working tree
adds or changes since that commit (``git diff -U0`` with renames followed),
and its seed names the commit. ``--either N`` draws N rows of whichever class
comes up first, for a unit that gets a single row. Without the options the
script draws as it always did.

M01 to M42 were drawn over whole units, 21 control and 21 data lines. M43 to
M54 cover the E channel and were drawn on the RTL of the three-channel design
after its synthesis lint was cleaned:

.. list-table::
   :header-rows: 1
   :widths: 16 28 56

   * - rows
     - draw
     - lines
   * - M43 to M46
     - ``null 2 2``
     - the whole of ``bg_null``, two control and two data lines
   * - M47, M48
     - ``--base v1.0 track 1 1``
     - lines of the tracking unit changed since release 1.0
   * - M49 to M54
     - ``--base v1.0 --either 1``
     - one changed line each of ``bg_notch``, ``bg_fe``, ``bg_corr``,
       ``bg_xrate``, ``bg_acq`` and ``bg_host``, in that order
   * - M55 to M62
     - over the lines changed since release 1.1
     - the scheduler, tracking, ECD, notch, host and acquisition units
   * - M63 to M68
     - placed on the changed lines
     - the cross-rate held sets, the nulling gate's merge, the scheduler's
       catch-up, the ECD's notch share and the handoff's distance
   * - M69 to M74
     - placed on the mended lines
     - in ``bg_xrate_decide`` whether a relation is held (M69), the
       held cancel limit's compare (M70) and the parity of the cancel
       amplitude (M71); in ``bg_xrate_amp`` the pending cancel flag ``Wk``
       (M72); the stack gate's bound ``CH`` in ``bg_notch_dly`` (M73) and
       the sum of the cubic's pair terms in ``bg_notch_cubic`` (M74)

Each of these rows names the unit test that exercises its line, chosen after
the draw (``null_gate`` for the gate line, ``null_sat`` for the clamp of
``M``). M50 lies in the front end's branch for the build without the E
channel, which the default build does not elaborate.

Each placed row changes one operator (M70 turns ``<=`` into ``<``) and
names the test that should catch it. M69 to M74 and the cross-rate and notch
rows before them were run alone on the mended tree (``run.py --only`` with
the simulator). M69 to M74 were all killed, M69, M70 and M72 by
``xrate_limit``, M71 by ``xrate_parity`` and M73 and M74 by ``tb_notch``
(segments ``stack`` and ``stepped``). M72 survives ``xrate_pending``,
``xrate_lock`` and ``xrate_hold``, whose cases do not turn on whether a
cancelled window's amplitude writes ``V`` or ``U``. M33 to M35, M41 and M49
(on their moved lines), M60, M63 and M64 were killed. M36 survived and
passed by its record, and M42 and M52 survived and passed fresh netlist
proofs, because their units' sources had changed since their records.

``make mutants`` (``dv/mutants/run.py``) applies each row of the units listed
in ``units.txt`` to a copy of the tree and runs its test there, together with
the steps the test needs (the nulling unit's harness build). A mutant is
killed when the test reports a failure, the testbench's cycle watchdog
included. A build error, a needed step that fails, a missing verdict or a
wall-clock time-out fails the check instead. The runs take the default
build. With the simulator in place of Verilator the runner needs the
simulator's run command, which ``make mutants`` passes, and it stops before
the first row without it, because a test that cannot start would otherwise
look killed. A survivor passes only where its proof column names an
equivalence proof that passes: ``team`` proves the mutated module's netlist
against the module as written, ``team-reduced`` does the same in the reduced
build's configuration, and ``eqy`` runs the committed RTL job in
``proved/``. A passed proof is recorded in ``proved/records.tsv`` with the
digest of its inputs, and a later run takes the record while the digest
matches. ``waived.txt`` holds waivers with their reasons and is empty.

One run of ``make mutants`` on two jobs passed all 54 rows: 46 killed and 8
survivors proved equivalent, M08, M14, M32, M36, M42, M50 (``team-reduced``)
and M52 on the netlist and M24 on the RTL, each by its record. It took 4.1
core-minutes of CPU (``/usr/bin/time``), of which the nulling unit's four
harness builds took about 1.3. Of the twelve E-channel rows, M46 and M48
survived their tests when first run. ``null_sat`` now puts an entry of ``M``
exactly on the low end of its range, and ``track_null`` publishes a matrix
while a first window waits for its weights, and both rows are killed since.
M50 sets a valid that only feeds the unused-signal reduction, and M52 runs a
loop one part past the end of a packed array, a write that synthesis drops.

Known limits of the testbench
-----------------------------

* A model-only run checks no pin, ring memory or ``irq_o``, and its register
  slave follows the host section's timing with the access engine idle. It
  fails rather than guess where that timing is open (two accesses in the
  engine together, slot block accesses while slots run or a commit is
  answered, reads of status registers whose change the block may show
  cycles apart from the model); the list is in ``dv/top/README.rst``.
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
  Every later report fails the run, and every later reset is checked from
  the cycle ``rst_n`` falls.
* Shadow words and templates that were never written read whatever the
  random start state left, so tests read only slots they have written.
* At legal settings no window that a disabled source's stored pulse
  overlaps is still undecided when the disable takes effect. A disable of
  an enabled slot takes effect at its advance, at least 1,232 samples after
  the tracking point of its last pulse, and the interface specification's
  bound puts every window that the pulse overlaps through ``bg_xrate``
  within 625 + ``GUARD`` + 170 samples of the pulse's first sample (859 at
  ``GUARD`` 64). ``top_xrate_source_disable`` therefore checks only that no
  cancel follows the disable, and ``top_xrate_disable_overlap`` reaches the
  rule of blanking instead of cancelling with ``GUARD`` 1,250, above the
  legal range, besides the unit test ``xrate_disable``.
