Design review
=============

The findings below are those of the design review of the plan, a first set
from before design work, the N rows on the third channel and adaptive
nulling, and the S rows on the changes after release 1.1 and on sky-wave
estimation. Each finding has its failing case, severity,
the fix (or the reason for none) and the test or run that covers it. A
covering entry names tests and proofs as they are listed in
``dv/*/tests.txt``, with "top test" before those of the top level.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 26 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - With the time loaded to a whole second and a zero offset the PPS edge
       falls exactly on a cycle, and "the last cycle before the edge" needs a
       fine code of 32.
     - serious
     - ``pps_o`` rises in the cycle with ``t <= edge < t + increment``, so the
       code is 0 to 31.
     - ``tb_tbase_pps`` (edge on a cycle and one fraction LSB either side), ``tb_tbase_finecode`` (every code boundary)
   * - R2
     - A handoff that bypassed the shadow registers was undone by a later
       commit and left the per-slot state of other units stale.
     - serious
     - The handoff writes the shadow and commits through the host; the first
       group token carries a start bit.
     - ``acq_handoff`` (secondary code set in the answer), ``host_acq`` (shadow writes, commit through the normal path, a handoff racing a software commit), top tests ``top_acq_handoff`` and ``top_acq_handoff_commit``; the start bit path by ``track_rand`` and ``ecd_rand``
   * - R3
     - A long AWREADY stall filled the record FIFO, stalled the ECD and made
       every update late until windows were lost.
     - serious
     - Records never back-pressure tracking; a full FIFO drops and counts.
     - ``host_ring`` (AWREADY stall with exact drop counts), top test ``ring_stalls``, proof ``ring`` (a full FIFO or ring drops and counts, whole writer) with its simulation ``ring_sim``
   * - R4
     - A fractional fold length left the extra entry of the fold buffer
       holding stale data.
     - serious
     - An entry is written, not added, the first time a pass reaches it.
     - ``acq_fold`` (fractional fold length, restart onto banks holding another GRI's data), ``acq_reset``
   * - R5
     - A handoff projected a peak with the GRI and origin of a different
       pass.
     - serious
     - The peak table carries pass, GRI and origin and is frozen; stale
       handoffs are refused.
     - ``acq_restart`` (restart mid-pass leaves the table), ``acq_handoff`` (stale pass refused), top test ``top_acq_handoff_refused``
   * - R6
     - A stronger station's pulse inside a weaker slot's window was unknown
       when the window was issued.
     - serious
     - Predicted pulse intervals are sent a window span plus guard ahead.
     - ``xrate_pair`` (22 collisions where the stronger pulse starts inside the weaker window and its own window comes later), ``sched_place`` (intervals sent 384 samples ahead), top tests ``xrate_collide`` and ``top_xrate_cancel``
   * - R7
     - A converter latency of 40 cycles at DIV 32 shifted every sample by a
       whole period.
     - serious
     - Converter-latency register; each valid is paired with the oldest
       unanswered strobe.
     - ``tb_tbase_latency`` (ADC_LAT 0, 10, 31, 70, 100 and 4,095 at DIV 32), top test ``e2e_latency``
   * - R8
     - A 2^-16 ns increment LSB limited the time base rate to 2.4 ppm.
     - serious
     - 16.32 ns increment with 16 hidden fraction bits.
     - ``tb_tbase_fineinc``
   * - R9
     - The envelope-delay Cramer-Rao bound at 0 dB lies above the ECD
       target.
     - serious
     - None to the targets; the bound is stated and any miss is listed.
     - top test ``target_cycle_id``, missed and listed as a known issue with the bound. In ``make test`` all 50 trials run on the model alone and give the figure, 45 of 50 on the right cycle and ECD RMS 2.19 us against 0.6 us (earlier designs gave 28 and 41 of 50), and eight of them run on the block and match the model row for row. ``make targets`` runs all 50 on the block (``target_cycle_id_all``), which has not been run in full
   * - R10
     - The statistical targets as first planned needed far more simulated
       cycles than CI allows.
     - serious
     - Target runs use DIV 32, minimum spacing and shared short GRIs. The
       figures are measured on the bit-accurate model, and a subset of the
       same trials runs on the block.
     - ``target_toa_rms``, ``target_toa_bias``, ``target_cycle_id`` and ``target_acq`` at DIV 32, the first three with two trials to a run on a GRI of 5,600 samples. In ``make test`` every trial runs on the model alone and gives the figure (13.3 ns RMS at group 64, worst bias 0.53 ns, 45 of 50 on the right cycle, 47 of 50 acquired), and a named subset of the same trials runs on the block in lockstep and must match the model row for row. ``make targets``, outside CI, runs every trial on the block. Trials, cycles and subsets are in the verification plan
   * - R11
     - A 48-bit sample index wrapped with the mixer phase broken.
     - minor
     - 64-bit index and signed-difference compares.
     - ``sched_wrap32``, ``sched_wrap34``, ``tb_tbase_random``
   * - R12
     - A queued window cancelled a slot that had since been disabled.
     - minor
     - Blank instead of cancel when the source slot was disabled.
     - ``xrate_disable``, top test ``top_xrate_source_disable``
   * - R13
     - An acquisition GRI longer than the fold depth aliased silently.
     - minor
     - Refused with an error bit.
     - ``acq_refuse`` (GRI above 8 x fold depth refused, the exact limit accepted)
   * - R14
     - The canceller's template reads did not fit a one-port template RAM in
       80 cycles per loop.
     - minor
     - Each window's template and cancel taps are read once into buffers
       that every channel uses, so the 160-cycle window budget holds with
       the canceller, and the 240-cycle budget of three channels too.
     - ``corr_arb`` (64-tap windows with cancel requests back to back, each 158 cycles after the previous one, 237 with the E channel), ``xrate_corr`` (canceller on every window with the real correlator of the default build: 237 cycles per window of three channels)
   * - R15
     - A template tap of -32,768 cannot be negated by the code sign.
     - minor
     - Taps are stored saturated to plus or minus 32,767.
     - ``corr_window`` and ``host_commit`` (a written -32,768 reads back as -32,767)
   * - R16
     - Thirty-two due events take a whole sample period at DIV 32.
     - minor
     - Pending bits and signed-difference compares.
     - ``sched_stress`` (32 slots due on one sample at DIV 32, no window lost), proofs ``sched_queue4`` and ``sched_queue5`` (every admitted token and window leaves once, in order, within a bound) with ``sched_queue4_sim`` and ``sched_queue5_sim``
   * - R17
     - The correlator load was stated for 1 ms spacing only.
     - minor
     - Budget corrected to 50% at 320-sample spacing.
     - ``corr_arb`` (32 windows behind a 256-beat chunk drain in 5,336 cycles, under 5,420, on the two loops of the reduced build, and in 7,864 cycles, under 7,980, on the three channels of the default build), ``sched_stress``
   * - R18
     - A group whose pulses were all blanked or lost fed the CORDIC a zero
       vector and the ECD fit a zero over zero, moving the loops and the
       filter.
     - serious
     - Such a group coasts: loop and ECD state are held, the update keeps the
       rate with a zero step, and the record is flagged as having no
       measurement.
     - ``track_coast``, ``ecd_rand`` (coast groups hold the filter and flag the record), top test ``top_xrate_gri_real`` (fully blanked groups of a 67,310-sample GRI against a 99,600-sample station)
   * - R19
     - One 64-tap template served both the leading-edge fit, which a sky wave
       spoils late in the pulse, and the canceller, which needs the whole
       pulse.
     - serious
     - Per-slot correlation tap count; the correlator treats later taps as
       zero while the canceller uses all 64.
     - ``corr_window`` (random NTAPS from 0 to 70)
   * - R20
     - Notch group delay that differs from phase delay reached the ECD and
       could choose the adjacent cycle.
     - serious
     - The carrier is rotated by the phase delay per loop before combining,
       so the carrier TOA is corrected once by the phase delay. Before
       filtering, the ECD subtracts from the envelope the share ``NS / 32``
       of the loop-weighted group delay, which software sets for its fit and
       the slot's notch set (ECD section, "Notch correction"), because the
       fit reads only part of the group delay of a notch near the carrier.
     - ``ecd_notch`` (ECD and envelope TOA moved by the share, carrier TOA not), ``ecd_notch_fit`` (the shares of 307 notch sets in floating point, each residual within the section's bound), ``track_notch`` (the report latched per group), top tests ``top_ecd_notch_edges`` (four notches on the guard band's edges with their share, slots started a cycle off end on the station's cycle) and ``top_notch_eight`` (eight notches settled at 84 to 116 kHz, the chosen cycle stays right)
   * - R21
     - The PPS fine code changed on the clock edge that raised ``pps_o``.
     - serious
     - The code is driven a fixed number of cycles before the edge and held
       past the pulse.
     - ``tb_tbase_finecode`` and the lead and hold assertions of ``bg_tbase_pps``, on in every run that contains the time base
   * - R22
     - A slot enabled with a start in the past made many groups due at once
       and flooded the job queue.
     - serious
     - An enabling commit is refused unless its start lies between
       ``START_LEAD`` and 2^30 samples ahead.
     - ``host_commit`` (start in the past, one sample short of the lead, beyond 2^30), ``sched_lead``

Review of the two-pass ECD estimator
------------------------------------

The redesigned cycle-identification estimator (ECD section of the unit
specifications) was reviewed from its specification by a reviewer who had no
part in its design, working concrete cases through it: slots one cycle early
and late, sky waves at several delays inside the leading edge, a start bit, a
coast group and a time-base step. Its RTL was written alongside the review
rather than after it, so every finding was fixed in the specification and the
RTL together. E5 came from the same reviewer's work on the notch correction.

.. list-table::
   :header-rows: 1
   :widths: 6 9 40 30 15

   * - id
     - severity
     - failing case
     - fix or reason for none
     - covering test
   * - E1
     - serious
     - With the first recommended weights (one ignored sky-wave column at 37.5 samples), a sky wave of
       relative amplitude 0.5 in phase at 60 samples, noise free: a slot on the right cycle read -7.2
       samples and was moved one cycle early, a slot one cycle late was never corrected, and one
       cycle early was moved by two. Biases of 3 to 4.4 samples against a band of 5.75 at 5 to 25
       and 45 to 55 samples.
     - Partly fixed: the ignored column moved to 45 samples, which removes the false cycles from 30
       to 65 samples. Noise free, a sky wave at 10 to 25 samples still holds a slot one cycle off (in
       phase at 20 and 25 samples an early slot, in anti-phase at 10 to 20 samples a late slot) or
       moves it by two. Two ignored columns cost too much noise at 0 dB. The section states the
       biases by delay, and a miss at those delays goes to the known-issues list.
     - ``model_ecd_pass2`` (45 and 60 samples corrected, 20 samples not); top test ``target_cycle_id`` draws
       the delay from 10 to 65 samples, across the leading edge (45 of 50 on the model alone in
       ``make test``, eight trials on the block, among them trial 23 at 10.7 samples on a wrong cycle;
       all 50 on the block in ``make targets``, not yet run in full)
   * - E2
     - serious
     - No station in the input (noise only) with ``AMIN`` 0: a quarter of the groups counted, and in
       300 groups the slot slipped twice and its cycle field ended at +2.
     - Fixed: SNR gate in ``ECD_EXP`` (``SG``, ``SMIN``), recommended at -3 dB. The same model run
       with the gate counts no group and keeps the cycle.
     - ``ecd_range``; ``model_ecd_pass2`` (gate edge)
   * - E3
     - minor
     - Two groups back to back: the second group's beats could overwrite the kept points of the
       first before its second pass read them, and the section did not say how many groups are kept.
     - Fixed in the text: four groups' points are kept, and admission holds a row until its second
       pass has read it.
     - ``ecd_burst``
   * - E4
     - minor
     - The overflow rule of the shift read as "-3 whenever ``b1 < 0``".
     - Fixed in the text: -3 only with ``a1 > 0``, an overflow and ``b1 < 0``.
     - ``model_ecd_pass2`` (hand cases of both overflow signs)
   * - E5
     - serious
     - A frozen full notch at 50 kHz, width 3, on the loop that carries the station (phase delay
       -0.104 samples, group delay 0.180 samples): the carrier TOA moves by 0.4 ns, but the envelope
       TOA and the ECD move by 104 ns, the phase delay, because tracking has already removed the phase
       delay from the slot time and the ECD subtracts group minus phase delay.
     - Fixed: the phase delay takes no part in the correction, because the slot time already sits at
       the true carrier time, and the correction is the share ``NS / 32`` of the loop-weighted group
       delay (ECD section, "Notch correction"). With ``NS`` 32, the whole group delay, which the fit
       reads for these notches far from the carrier, the model leaves 0.5 ns (50 kHz) and 6 ns
       (80 kHz, width 5).
     - ``model_top_notch``; ``model_ecd_pass2`` (the section's example)

Findings from verifying the new units
-------------------------------------

The reference model and the top-level tests of the acquisition unit, the
cross-rate unit, the notch bank and the data-pulse unit found the faults below
in the specification or the design (V10 came from the list of known
weaknesses rather than from a test). Each is fixed in both.

.. list-table::
   :header-rows: 1
   :widths: 6 9 40 30 15

   * - id
     - severity
     - failing case
     - fix
     - covering test
   * - V1
     - serious
     - Two slots at 320-sample spacing on GRIs 5,000 and 5,700, the second
       10 dB stronger: with only the previous and next interval of each slot
       kept, the stronger pulses' intervals were replaced before the weak
       windows that overlap them passed, so 119 of 158 colliding windows were
       neither blanked nor cancelled and the weak slot's carrier TOA jumped by
       a quarter cycle.
     - The last four intervals of every slot are kept and compared in
       parallel; with ``GUARD`` at most 64 no overlapping pulse is replaced
       before its window passes at legal settings.
     - ``xrate_dense``, top tests ``top_xrate_cancel``, ``xrate_collide``
   * - V2
     - serious
     - A station 20 dB stronger on GRI 23,130.1875: the cancelled window
       kept 11 to 19 % of the strong correlation peak, because the
       reconstruction uses the previous group's amplitude phase, so
       cancelling tracked worse than blanking.
     - A per-slot cancel limit (``RATIO_CANCEL``) blanks instead of
       cancelling where the residual would exceed the slot's own pulse, and
       the suppression figures are stated. The limit weighs the source's
       power against a power of the slot free of its pulse: the measured
       power of the interferer's relation where it is not held, and where it
       is held the slot's cancelled power against that source (the held
       limit), a held relation without one being within the limit. A source
       whose amplitude reached tracking's clamp is never cancelled.
     - ``xrate_second``, ``xrate_suppression``, ``xrate_limit`` (held
       limit at equality and one step above), ``xrate_heldlimit``,
       ``xrate_clamp``, ``top_xrate_cancel_clamp``, ``xrate_lock``,
       ``xrate_early``, ``xrate_mixed`` (plain limit), top tests
       ``top_xrate_cancel_own`` (four seeds), ``top_xrate_cancel_beyond`` and
       ``top_xrate_cancel_first_5877``
   * - V3
     - serious
     - The notch delay report could change anywhere in a 4,096-cycle span,
       so half of the groups at DIV 32 could latch either set.
     - The report is published exactly 4,096 cycles after its sample.
     - ``tb_notch``
   * - V4
     - serious
     - Adapting notches with no interferer pulled onto the 100 kHz carrier,
       and a tracked station fell to -4 dB SNR.
     - Adapting notches are held out of 90 to 110 kHz on the side of their
       initial frequency; a frozen notch may sit inside the band.
     - ``tb_notch`` (band segment), ``notch_multi``, top test ``top_notch_sweep`` (as in V7)
   * - V5
     - minor
     - At the reset values a handoff's projected start could land inside
       ``START_LEAD`` of the sample index, so the handoff reported
       "committed" and its commit was then refused.
     - ``HANDOFF_LEAD`` resets to 2,200 and must be at least ``START_LEAD``
       plus 100.
     - ``host_regs``, ``model_top_acq``
   * - V6
     - minor
     - A PPS offset changed across the second boundary lost an edge with no
       skip reported.
     - An offset change moves the edge by the difference taken into one half
       second either way, and the skip rule counts it.
     - ``tb_tbase_skip`` (cases 9 and 10)
   * - V7
     - serious
     - A CW tone of 3,000 LSB stepped across four notches (width 6, step 9)
       left a settled carrier TOA bias of -27 to +39 ns: the product
       correction let the station's pulses, beating with the tone, shake each
       notch by up to 4 kHz, and the tone leaked past it.
     - The frequency correction is sign-sign, a fixed step of ``2^(22-s)``
       whose speed does not depend on the amplitudes; the settled notches
       stay within about 100 Hz of the tone.
     - ``notch_split``, ``tb_notch``, top test ``top_notch_sweep`` (in
       ``make test`` all four steps on the model alone, settled means
       -1.30 to -0.18 ns and notches 30 to 74 Hz from the tones, the 84
       and 88 kHz steps also on the block; every step on the block in
       ``make targets``)
   * - V8
     - serious
     - With the tone's leakage gone, a notch parked on a band edge still
       moved the carrier TOA by about 4.6 ns, because the phase delay at
       100 kHz alone misses the pulse's dispersion through it (-6.3 ns at
       116 kHz in the sweep).
     - The reported phase delay adds a curvature term from the phase at
       plus and minus 488 Hz; the top-level sweep settled at -3.5 to -2.5 ns,
       most of which was the front end's DC removal (V12). For notches
       within ``D[w]`` of their guard band's edge the report also takes a
       stack correction, a cubic of the gated notches' sums less the cubics
       of each notch alone, so that a notch set stays within 5 ns plus 1 ns
       per notch (notch section, "Accuracy").
     - ``notch_split``, ``notch_scipy``, top test ``top_notch_sweep`` (as in
       V7); for the stack correction ``notch_stack`` (5,647 checked sets),
       ``notch_stack_relative`` (a listed known failure: 45 sets more than
       1 ns worse than the second-order rule alone), ``tb_notch`` (segment
       ``stack``), top tests ``top_notch_stack``, ``top_notch_stack_upper``
       and ``top_notch_stack_mixed``
   * - V9
     - minor
     - The pass number in ``ACQ_STATUS`` and the cycle at which the 62.5 kHz
       sample reaches the acquisition unit were stated for information only,
       so the model started the next pass about 80 cycles early and refused a
       handoff the design accepted.
     - The front end states the exact cycle of every 250 kHz and 62.5 kHz
       beat after its completing strobe, and the acquisition section the
       edge at which the pass number changes.
     - ``tb_fe_acq_time``, ``acq_race``, top test ``top_acq_handoff_refused``
   * - V10
     - minor
     - A slot whose SNR estimate was still empty read 0 dB and passed the
       ECD's -3 dB gate.
     - The ECD keeps a bit per slot and counts a group under the gate only
       from the group that fills the estimate.
     - ``ecd_range``, ``ecd_rand``
   * - V11
     - serious
     - Slot 15 of a run with every unit busy (GRI 44,800, a multiple of 256
       samples) had each group's first window about 135 cycles before a
       notch report change, so whether the group got the old or the new
       notch set depended on the correlator queue's load.
     - A group takes the newest report of a sample before ``4 m0 + 160``,
       with ``m0`` its first window's start. The notch bank publishes each
       report's sample index, and ``bg_track`` keeps the current and the
       previous set, so the choice is fixed in sample time.
     - ``track_notch`` (both sets, the wrap), ``tb_notch`` (report index),
       ``model_notch_choice``, top test ``top_reset_all_busy`` (both builds)
   * - V12
     - serious
     - The DC removal leads 100 kHz by 1.5 mrad at ``DC_SHIFT`` 10, which
       moved every record's carrier TOA by -2.4 ns, notch or not, about half
       the 5 ns bias budget.
     - ``bg_track`` adds the constant ``Ddc[DC_SHIFT]`` to each loop's
       rotation together with the notch phase delay, in both builds.
     - ``track_rand``, ``track_notch``, ``model_dc_rotation``, top tests
       ``target_toa_bias`` (worst bias 0.53 ns over 40 trials on the model
       alone in ``make test``, ten of them on the block, all 40 on the block
       in ``make targets`` with the same rows) and ``top_notch_sweep``
       (V7)
   * - V13
     - minor
     - Built with fewer than 32 slots, the scheduler's interval channels
       landed at a bit that its grant decoder does not read, because the
       slot module took its channel count from the package.
     - The channels are sized from the module's own slot count, with an
       assertion that it is a power of two.
     - proofs ``sched_queue4`` and ``sched_queue5`` (4 slots)
   * - V14
     - minor
     - A front-end testbench that drove strobes on consecutive cycles made
       ``a_input_order`` fire under Verilator only. The bench wrote its valid
       twice in one time step, and Verilator 5.052 kept the first write, so
       samples were lost in the bench and not in the design.
     - No design change. The new bench writes each input once per clock edge.
     - ``tb_fe_burst``, ``fe_burst_verilator``

Third channel and adaptive nulling
----------------------------------

The plan's section on the E-field channel and ``bg_null`` was reviewed the
same way before its design work, across ordinary operation, limits and mode
changes, and budgets. The figures assume steering vectors ``[cos, sin,
g e^(j psi)]`` with ``g = 1`` and ``psi = 90`` degrees, unit noise per channel
and loading ``trace x 2^-8``. A target that a row names runs every trial on
the model in ``make test``, with a subset of the same trials on the block, as
the verification plan describes.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 26 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - N1
     - The first target, "attenuated by at least 30 dB, on against off",
       cannot be met: with interferer and noise in the output the ratio is
       at most ``1 + INR |w^H v|^2 / |w|^2``, 25.7 dB at 90 degrees and
       10 dB at 150 degrees for an INR of 30 dB, and negative where the
       programmed weights already null the interferer.
     - serious
     - Target restated: the interferer at least 10 dB below the noise in the
       combined output and the SINR within 1 dB of a floating-point MVDR,
       measured by passing the synthesizer's components through the
       block's own weights; bearings the programmed pattern nulls are
       reported.
     - ``mvdr_scipy`` (floating-point figures at 30 to 180 degrees), top
       tests ``top_null_modes`` (30 dB interferer 120 degrees off through the
       weights read from ``SLOT_U``) and ``target_null_depth`` (12 of 12
       held trials, the interferer 16.9 dB below the noise at worst and the
       SINR at most 0.07 dB below the floating-point MVDR)
   * - N2
     - Weights constrained on the programmed weights: an E-channel phase
       error of 5 degrees moves the carrier TOA by 23 ns when a 20 dB
       interferer at 90 degrees is nulled, and an open E antenna moves the
       weight onto the dead channel and drops the station by 36 dB.
     - serious
     - Constrain on the slot's measured signature ``a``, averaged over
       ``2^K`` groups, ``u = ((w^T a)/(a^H M a)) conj(M a)`` in the combine's
       convention, only while locked.
     - ``track_null`` (every weight and fallback case against the unit
       model), ``model_null_track``, top tests ``top_null_dead_e`` and
       ``target_null_phase`` (``WEIGHT2`` 10 degrees off the E antenna, a
       20 dB interferer nulled: the carrier TOA moves 1.83 ns at worst)
   * - N3
     - Tracked stations in the covariance: a 50 dB-per-pulse station is a
       28 dB average source at GRI 9960, so a second slot 30 degrees away
       loses 8.6 dB on every group, and two strong stations leave the
       interferer unnulled.
     - serious
     - Samples inside the predicted pulse intervals plus a sky-wave tail of
       enabled slots above a power threshold are left out of ``R``; a block
       with too few samples publishes nothing in RUN.
     - ``null_gate``, ``null_merge`` and ``null_pause`` (the gate against
       the unit model), ``null_order`` (restarts against the gate's rule),
       ``xrate_random`` (the gate stream), top tests ``top_null_settings``,
       ``top_null_few_samples`` and ``target_null_strong`` (a
       station 30 dB stronger 30 degrees away costs the weak slot 0.01 dB of
       SINR at worst, measured after 16 groups)
   * - N4
     - Notches that differ per channel: a CW at 95 kHz from 90 degrees is
       notched on loop B and E only, and a 30 dB noise interferer then
       looks rank 2, with a null of 19.8 dB at 120 degrees against 62 dB
       with identical notches.
     - serious
     - ``NOTCH_LINK``: one coefficient set per notch for the three channels,
       adapted on the sum of their gradient products; the interface states
       the outcome without it.
     - ``tb_notch`` (linked segments, a CW on the E channel alone), top tests
       ``top_notch_link`` and ``top_null_link_depth`` (a notched CW and a
       30 dB noise interferer: interferer 21.1 dB below the noise with the
       link on, 8.6 dB above it with the link off)
   * - N5
     - A cancel amplitude measured after notch rotation leaves a -16 dB
       coherent residual with a 98 kHz notch, about 740 ns of carrier error
       on a pulse from a station 10 dB stronger.
     - serious
     - The cancel amplitude stays per channel and before notch rotation.
     - ``xrate_feed`` (channel-2 subtraction with ``amp2``), ``track_echan``
       (``amp_2`` from the scaled value before rotation), top test
       ``top_null_cancel_notch``, which passes (1.8 ns RMS) now that the E
       notch asked for 98 kHz is held at the edge of its guard band (notch
       section "Guard band"); before, the weak slot was about 300 ns off
       because the reported phase delay at 98 kHz did not describe the
       pulse. ``top_null_cancel_notch_90k`` runs the scene with the notch at
       90 kHz, width 4, and passes (2.8 ns RMS)
   * - N6
     - Weights computed in the previous group's update contradict the
       matrix-choice rule, so at the minimum GRI every adaptive record would
       differ from the model.
     - minor
     - ``u`` is computed when the group's first window arrives, within 200
       cycles, from the matrix chosen by ``m0``.
     - ``track_null`` (choice across publications), ``track_null_burst``
       (32 first windows back to back, longest wait 112 cycles)
   * - N7
     - The factor ``a^H w / a^H M a`` reaches 8.8 at 30 degrees and up to
       ``2^L`` near the interferer, so ``u`` in the weights' 16-bit format
       saturates silently.
     - minor
     - ``u`` is Q3.15, and a component outside it falls back with the flag.
     - ``track_null`` (the range fallback), ``model_null_track``
   * - N8
     - With real steering vectors ``M`` is real, so ``M`` in place of
       ``conj(M)`` passes every test and gives no null at 90 degrees.
     - minor
     - The tracking and acquisition forms are both written out; runs use E
       phases of 90 and 45 degrees.
     - ``mvdr_scipy`` (the conjugation error leaves the interferer at
       +28 dB), ``model_null_track``, top tests ``top_e_weight`` and
       ``top_null_modes``

Changes after release 1.1 and sky-wave estimation
-------------------------------------------------

The plan's sections on the changes after release 1.1 and on ``bg_sky`` had the
same kind of review, by one reviewer who had no part in them, with the
standard pulse ``t^2 exp(-2t/65 us)`` and the requirements' SNR. The reviewer
also recomputed the correlator load at the spacing rule, the queue backlog,
the worst burst, the memory sizes and the engine time, and found them to
hold. ``bg_sky`` is specified (its unit section) and studied in floating
point (``dv/sky/sky_study.py``) but not built, so rows S1, S2 and S4 have no
test on the block yet.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 26 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - The deconvolved response to one wave is about 20 us wide, so "the
       first tap that reaches a fraction of the largest" puts the ground
       wave 12 us early for a sky wave of amplitude 0.5 and 4 us early for
       2.0, and the parabola through that flank has no maximum.
     - serious
     - Ground wave at the first local maximum that reaches the fraction,
       sky wave at the strongest local maximum at least the programmed
       distance later, interpolation only at a local maximum.
     - The floating-point study (``dv/sky/sky_study.py``, the rows at
       amplitudes 0.5 and 2.0); no test on the block, because the unit is
       not built
   * - S2
     - 32 samples end about 112 us after the ground wave, so a sky wave at
       100 us leaves three samples of its edge and about 2 dB of
       power-ratio error even at the bound.
     - serious
     - 48 samples per channel (about 176 us), with the budgets recomputed
       (about 408 cycles per window, a SKY spacing of about 544 samples).
     - The floating-point study (48 samples, delays to 100 us); no test on
       the block yet
   * - S3
     - A steered bias of 60 degrees moves the carrier TOA and the windows
       by 1.67 us at the signature switch, while ``bg_ecd`` shifts its
       filter only at a cycle change, so the ECD ramps through the next
       records.
     - minor
     - At a switch ``bg_ecd`` shifts its filter state by the same step
       (ECD section "Cycle choice"), and the record carries the switch
       flag. The sky period's restart at a switch comes with ``bg_sky``.
     - ``ecd_slip`` (a 60 degree switch), ``ecd_rand`` (random switch
       headers), ``track_null``, ``track_switch_coast``, top tests
       ``top_null_switch_bias`` (``WEIGHT2`` 60 degrees off: the switch
       group's carrier TOA and ECD steps, every record against the model)
       and ``top_null_pass_lock``
   * - S4
     - Moving slots off a ``G`` bank to rewrite it restarts their periods,
       because the bank is a sky setting, and throws away up to 2^12
       groups.
     - minor
     - The bank is latched into the engine's queue entry at the period's
       end, and a bank change does not restart the period.
     - Specified in the sky unit section; no test yet, because the unit is
       not built
   * - S5
     - Steered weights for an unlocked NULL slot never take effect while
       the fallback list still sends an unlocked slot to its programmed
       weights, and model and RTL could disagree on the flag.
     - minor
     - Not being locked is no longer a fallback reason. The tracking
       section gives the flags of every kind of group in a table.
     - ``track_null``, top tests ``top_null_pass_lock`` (locks only through
       the steered weights), ``top_null_fallback``,
       ``top_null_zero_weights`` and ``top_null_relock``
