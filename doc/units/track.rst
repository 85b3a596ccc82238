Tracking (bg_track)
===================

``bg_track`` turns the correlator's window results into one group result per
slot and group. For every pulse it removes the notch phase delay of each loop,
aligns the pulse's carrier to the group's expected phase, combines the two loops
with the slot's bearing weights and adds the 16 delay points into the slot's
group accumulator. After the last pulse of a group a group engine runs the
carrier loop, the envelope loop, the SNR estimate, lock detection and the
per-loop amplitude, and sends the header and the 16 accumulated points to
``bg_ecd``. Data pulses also go to ``bg_ppm``, one beat per delay point.

The pulse path is a pipeline that takes one result beat per cycle. The group
engine is a sequencer with one shared multiplier, one vectoring CORDIC and one
divider, and it works on one group at a time while the pulse path goes on. The
CORDIC and divider are the library's, and their exact arithmetic, given in the
library section, is part of this unit's results.

The RTL follows that structure. ``bg_track`` connects the parts and
keeps the group interlock. ``bg_track_settings`` holds the slot settings
from the config broadcast, ``bg_track_store`` the memories that the
pulse path and the group engine share, with the pulse path first on
the accumulator and statistics ports, and ``bg_track_weights`` the
programmed weights and, with the E channel, the adaptive weights and the
weight engine. ``bg_track_pulse`` is the pulse path, with its combining
datapath (stages 2 to 10) in ``bg_track_combine``, ``bg_track_token``
stores a token and computes its expected phase, and ``bg_track_notch``
turns the notch delays into phasors. The group engine is split in two:
``bg_track_group`` is the sequencer, which reads the memories, drives
the CORDIC and the divider and sends the results, and ``bg_track_loop``
is the loop arithmetic, which holds the captured points, the multiplier,
the slot's loop settings and state, and their updates. Each register of
``bg_track_loop`` moves only on a strobe from the sequencer. In the build
with the E channel ``bg_track_null`` is the weight engine: it holds the
two null matrices and computes the adaptive weights and a switch group's
responses with a multiplier and a divider of its own. ``bg_track_null_sig``
keeps the signatures and applies the signature rules for it. Two modules
without state serve it: ``bg_track_null_schedule`` turns the step index into
the operands and the accumulator of each product, and ``bg_track_null_norm``
works out the shifts that fit the intermediate results to the operand
widths and the denominator's test against ``DEN_E``.

Ports
-----

.. code-block:: systemverilog

   module bg_track #(
       parameter bg_pkg::bg_cfg_t CFG = bg_pkg::BG_CFG_DEFAULT,
       parameter type rsp_t   = bg_pkg::bg_corr_rsp_t,
       parameter type cfgbc_t = bg_pkg::bg_cfgbc_t,
       parameter type glb_t   = bg_pkg::bg_glb_t,
       parameter type notch_t = bg_pkg::bg_notch_dly_t,
       parameter type grp_t   = bg_pkg::bg_grp_t,
       parameter type ppm_t   = bg_pkg::bg_ppm_req_t,
       parameter type amp_t   = bg_pkg::bg_amp_t,
       parameter type mat_t   = bg_pkg::bg_null_mat_t,
       parameter type nullu_t = bg_pkg::bg_null_u_t
   ) (
       input  logic   clk_i,
       input  logic   rst_ni,
       input  rsp_t   rsp_i,
       input  logic   rsp_valid_i,
       output logic   rsp_ready_o,
       input  cfgbc_t cfg_i,
       input  logic   cfg_valid_i,
       output logic   cfg_ready_o,
       input  glb_t   glb_i,
       input  notch_t notch_i,
       input  logic [bg_pkg::BG_SAMPLE_W-1:0] notch_n_i,
       output grp_t   grp_o,
       output logic   grp_valid_o,
       input  logic   grp_ready_i,
       output ppm_t   ppm_o,
       output logic   ppm_valid_o,
       input  logic   ppm_ready_i,
       output amp_t   amp_o,
       output logic   amp_valid_o,
       input  logic   amp_ready_i,
       input  mat_t   mat_i,
       input  logic   mat_valid_i,
       output nullu_t nullu_o,
       output logic   nullu_valid_o
   );

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - port
     - dir
     - use
   * - ``rsp_*``
     - in
     - correlator results: 16 beats (points 0 to 15, ``last`` on 15) for a
       window with ``res`` OK, one beat for TOKEN, BLANK and LOST
   * - ``cfg_*``
     - in
     - config broadcast; ``cfg_ready_o`` is always 1 out of reset, so one
       word per cycle is taken
   * - ``glb_i``
     - in
     - uses ``dc_shift`` for the DC removal correction and
       ``null_cfg.den_e`` for the fallback limit of the adaptive weights
   * - ``notch_i``
     - in
     - notch delay report, a level without handshake; the phase delays set
       the rotation, and the whole report goes into the group header
   * - ``notch_n_i``
     - in
     - sample index of the report on ``notch_i``, changing in the same cycle
       (notch bank section "Delay report"); 0 before the first report
   * - ``grp_*``
     - out
     - group result to ``bg_ecd``, 16 beats per group
   * - ``ppm_*``
     - out
     - data-pulse points to ``bg_ppm``, 16 beats per data pulse; held at 0
       when ``CFG.ppm_en`` is 0
   * - ``amp_*``
     - out
     - per-channel amplitude for the canceller, one beat per measured group
   * - ``mat_*``
     - in
     - null matrix publications of ``bg_null``, taken in the cycle of
       ``mat_valid_i``; ignored without the E channel
   * - ``nullu_*``
     - out
     - the weights a group used, one cycle after the group's last beat, no
       ready; never valid without the E channel

All ready outputs are 0 during reset and in the first cycle after it, and every
valid output is 0 during reset. No ready output depends combinationally on a
ready input. ``rsp_ready_o`` does depend on ``rsp_valid_i`` and ``rsp_i``,
because a token waits while its slot's previous group is in the group engine.

Slot settings
-------------

The unit keeps its own copy of these shadow words, written by the config
broadcast (``cfg_i.word``, ``cfg_i.slot``, ``cfg_i.data``). Other words are
ignored. The weights, ``LOOP`` and ``LOCK`` are held in memories and keep
their values through reset. DATA_ACCUM, NULL and ``s10`` are flops that reset to 0,
so software commits a slot's words again after a reset, as it must before
enabling it anyway.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - word
     - field
     - use
   * - 0 ``CTRL``
     - [2] DATA_ACCUM, [3] NULL
     - data pulses also enter the accumulator; NULL asks for adaptive
       weights (section "Three channels and adaptive weights")
   * - 6 ``PULSES``
     - [15:0] spacing
     - only ``s10 = spacing mod 10`` is kept, for the per-pulse alignment
   * - 9, 10
     - ``WEIGHT0``, ``WEIGHT1``
     - ``w_l = {im[31:16], re[15:0]}``, signed Q1.15; word 10 carries
       ``WEIGHT2`` in ``cfg_i.ext``
   * - 11 ``LOOP``
     - see below
     - loop gains
   * - 12 ``LOCK``
     - see below
     - lock thresholds and SNR settings

.. list-table:: ``LOOP`` word
   :header-rows: 1
   :widths: 12 14 74

   * - bits
     - field
     - meaning
   * - [6:0]
     - ``KP_M``
     - phase gain mantissa, unsigned
   * - [10:7]
     - ``KP_E``
     - phase gain exponent, ``Kp = KP_M * 2^-(7 + KP_E)``
   * - [17:11]
     - ``KI_M``
     - rate gain mantissa, unsigned
   * - [21:18]
     - ``KI_E``
     - rate gain exponent, ``Ki = KI_M * 2^-(7 + KI_E)``
   * - [24:22]
     - ``KE_E``
     - envelope loop gain ``2^-KE_E``
   * - [26:25]
     - ``SNR_E``
     - SNR filter gain ``2^-SNR_E``
   * - [28:27]
     - ``GEAR``
     - gear steps after initialisation, 0 to 3 (see Carrier loop)
   * - [31:29]
     - ``GEAR_LEN``
     - groups per gear step in units of 4; 0 turns the gear off

.. list-table:: ``LOCK`` word
   :header-rows: 1
   :widths: 12 14 74

   * - bits
     - field
     - meaning
   * - [7:0]
     - ``ON``
     - signed, 0.5 dB: lock when the SNR is at least ``ON * 128`` (2^-8 dB)
   * - [15:8]
     - ``OFF``
     - signed, 0.5 dB: unlock when the SNR is below ``OFF * 128``
   * - [19:16]
     - ``ON_CNT``
     - groups in a row at or above ``ON`` needed to lock (0 counts as 1)
   * - [23:20]
     - ``OFF_CNT``
     - groups in a row below ``OFF`` needed to unlock (0 counts as 1)
   * - [31:24]
     - ``SNR_OFS``
     - signed, 0.25 dB: processing gain subtracted from the correlation SNR

Recommended settings for 8 pulses per group at a per-pulse SNR near 10 dB:
``KP_M`` 64, ``KP_E`` 2 (``Kp = 1/8``), ``KI_M`` 64, ``KI_E`` 7
(``Ki = 1/256``, so the loop is critically damped), ``KE_E`` 2, ``SNR_E`` 2,
``GEAR`` 3, ``GEAR_LEN`` 3 (12 groups per step), ``ON`` 12 (6 dB), ``OFF`` 6
(3 dB), ``ON_CNT`` 4, ``OFF_CNT`` 4, and ``SNR_OFS`` the template's processing
gain (see SNR below). The ``LOOP`` word is then ``0x7C9E_0140`` and ``LOCK`` is
``0xNN44_060C``.

For the standard pulse envelope, a matched-filter phase estimate at 10 dB per
pulse with 8 pulses has about 0.06 rad (98 ns) of noise per group. A
fixed-gain loop cannot both settle from half a carrier cycle within 64 groups
and bring that noise under 40 ns, so the gear starts the loop eight times wider
(``Kp = 1``, ``Ki = 1/4``) and halves ``Kp`` and quarters ``Ki`` every 12
measured groups. ``dv/track/loop_gains.py`` runs these loop equations in
floating point: after 64 groups the residual from a 5-sample (half-cycle)
start, with or without a rate offset of 0.05 samples per group, is 19 ns, and
the noise of the slot time ``G`` is 0.29 of the per-group noise, 29 ns RMS, so
the loop's share of the carrier TOA error is about 35 ns. This holds for a TOA
taken from the loop's slot time; the raw per-group phase error alone has the
full 98 ns. The rate follows an oscillator offset without a standing phase
error.

Pulse path
----------

Each accepted beat is classified from ``rsp_i.res`` and the slot's state.
A slot has a group *open* from its token to the beat that ends the group. A
beat of a slot with no open group is dropped with no effect at all, which is
what happens to the rest of a group that was in flight at reset.

TOKEN
  Opens the slot's group: the counters ``measured``, ``blanked`` and
  ``lost`` and the ``cancelled`` flag are cleared, the accumulator is marked
  empty, and the token's ``seq``, ``parity``, ``start``, ``late``, ``g`` and
  ``ts`` are stored for the header. The expected phase ``phi(G)`` of the group is
  computed (below). A token for a slot that still has an open group abandons
  that group without output. A token waits (``rsp_ready_o`` low) while the
  slot's previous group is still in the group engine. The token's ``lost``
  bit is not used: when the token found no timestamp (``ts`` 0), the
  scheduler marks every window of its group lost, so the group closes as a
  coast group with all its pulses lost and the lost-data flag.

BLANK, LOST
  Count ``blanked`` or ``lost`` and add nothing.

The group's first window, which is the slot's first beat after the token
whatever its result, also latches the notch set for the slot. The set is
chosen by the window's start ``m0``, not by the cycle in which the window
arrives (see Notch rotation). Every window of the group uses that copy, so a
change of the notch report never takes effect inside a group.

OK
  A window. It is *accumulated* unless it is a data pulse
  (``job.data``) and the slot's DATA_ACCUM is 0. An accumulated window adds
  its 16 combined points into the accumulator, adds to the per-pulse
  statistics and counts in ``measured``. A data pulse is also sent to
  ``bg_ppm`` when ``CFG.ppm_en`` is 1, whether accumulated or not. A window with
  ``job.cancel.en`` set sets ``cancelled``.

The beat with ``rsp_i.last`` of a job with ``job.last`` set (the group's last
pulse, whatever its result) ends the group: the group is closed and handed to
the group engine together with that job's ``sub``.

The accumulator adds the pulses' delay points as they come. They line up
because every pulse of a group has the same ``sub``: a commit refuses a spacing
that is not a multiple of 4 samples. A spacing need not be a multiple of 10,
which the pulse alignment below takes care of.

Data-pulse beats of an abandoned group that are still in the pipeline when a
new token for the slot has computed its phase go out with the new group's
``ref_phase`` and ``ts``. This needs a token that abandons an open group, which the
scheduler never sends, while the PPM output is stalled.

Combined points
~~~~~~~~~~~~~~~

All rounding below is round half up: ``rnd(x, s) = floor((x + 2^(s-1)) / 2^s)``
on exact integers, and ``floor`` is toward minus infinity.

1. Scaling. Each 40-bit correlator component is scaled to 24 bits:
   ``a_l = sat24(rnd(C_l, 12))``, where ``sat24`` clamps to
   ``[-2^23, 2^23 - 1]``.
2. Notch rotation. ``r_l`` (two signed 16-bit components) is the rotation of
   the notch and DC removal phase delay of loop ``l`` (next section), chosen
   at the group's first window and used for every window of the group.
3. Pulse alignment. Pulse ``p`` has its tracking point ``p * spacing`` after
   ``G``, so its expected phase is ``phi(G) - k/10`` turns with
   ``k = (p * s10) mod 10``. The table ``E[k] = (round(32767 cos(2 pi k/10)),
   round(32767 sin(2 pi k/10)))`` (``round`` is floor of x + 0.5) gives
   ``q_l = rnd15(r_l * E[k])`` with complex multiplication, each component
   ``rnd(x, 15)`` of the exact sum, kept as 17-bit signed.

   .. list-table:: ``E[k]``
      :header-rows: 1

      * - k
        - 0
        - 1
        - 2
        - 3
        - 4
        - 5
        - 6
        - 7
        - 8
        - 9
      * - re
        - 32767
        - 26509
        - 10126
        - -10126
        - -26509
        - -32767
        - -26509
        - -10126
        - 10126
        - 26509
      * - im
        - 0
        - 19260
        - 31163
        - 31163
        - 19260
        - 0
        - -19260
        - -31163
        - -31163
        - -19260

4. Weights. ``v_l = rnd15(w_l * q_l)``, complex, 18-bit signed.
5. Combining. ``P_l = a_l * v_l`` exactly (complex), and the combined point is
   ``y = rnd(P_0 + P_1, 15)`` per component, 27-bit signed.
6. Accumulation. ``acc[d] = y`` for the first accumulated window of the group
   and ``acc[d] + y`` after it, 32-bit signed per component. No overflow can
   occur (``|y| < 2^26``, at most 16 pulses).

For point 8 of an accumulated window the statistics are updated, starting from
zero with the group's first accumulated window:
``Q += y_re^2 + y_im^2`` (60 bits unsigned) and ``A_l += a_l`` for each loop
(28-bit signed per component, the scaled value before rotation and weights).

Data-pulse beats
~~~~~~~~~~~~~~~~

A data pulse gives 16 ``bg_ppm_req_t`` beats, one per point, in order:
``slot``, ``seq``, ``parity``, ``pulse`` and ``sub`` of the job,
``ref_phase = phi(G)`` and ``ts`` of the token of the slot's open group,
``point``, ``last`` on point 15, and ``c = y`` sign-extended to 32 bits. Because of step 3 the points of every pulse have
their carrier referred to ``phi(G)``, not to the pulse's own tracking point.

Notch rotation
~~~~~~~~~~~~~~

The notch delay ``tau_l`` (``phase_delay<l>`` of a notch report, signed,
2^-16 samples) delays the carrier of loop ``l`` by ``tau_l / 10`` cycles, and
the DC removal of the front end advances it by a fixed amount, so the loop is
rotated forward by their sum. With ``Ddc[k]`` the DC removal's delay from the
table below for ``k = DC_SHIFT``, the delay is ``t_l = tau_l + Ddc[k]``, an
exact 33-bit signed sum, and in 2^-16 turns the angle is

``alpha_l = floor((t_l * 6710886 + 2^25) / 2^26) mod 2^16``

(6,710,886 is ``2^26 / 10`` rounded). ``r_l`` is the library CORDIC in rotation
mode (16-bit inputs, 16-bit angle, 16 iterations, default guard bits) applied to
``x = 19897``, ``y = 0`` and ``alpha_l``, each output component clamped to
``[-32767, 32767]``. 19,897 is ``32767 / K`` rounded down, so
``r_l`` is close to ``32767 * exp(j 2 pi alpha_l / 2^16)``.

A *set* is one notch report (the four delays), its sample index ``r`` from
``notch_n_i``, and the phasors ``r_0`` and ``r_1`` computed from it. The unit
keeps two sets, the current one and the previous one. One CORDIC computes both
phasors of the current set from one snapshot of ``notch_i``, ``notch_n_i`` and
``DC_SHIFT``, and then publishes the snapshot and both phasors together, over
and over. When the snapshot's ``r`` differs from that of the current set, the
current set becomes the previous one and the snapshot the current one.
Otherwise the snapshot replaces the current set. A change of ``notch_i`` and
``notch_n_i`` is published within 100 cycles. Out of reset both sets are a
report of zeros with no sample index and both phasors ``(32767, 0)``, and the
first publication, 60 cycles at most after reset, gives the current set its
phasors for the zero report and ``DC_SHIFT``. With the E channel the CORDIC
runs three times per snapshot, about 22 cycles each, so there a change is
published within 140 cycles and the first publication comes 70 cycles at most
after reset. A report whose ``notch_n_i`` is
0 has no sample index. With the notch bank left out ``notch_i`` and
``notch_n_i`` are 0, so the current set is always the zero report, rotated by
the DC removal's delay alone.

The group's first window, with its start ``m0`` (``rsp_i.job.m0``, a 250 kHz
index), chooses the newest report whose sample came before 250 kHz sample
``m0 + 40``, that is with ``r < 4 m0 + 160``. In the unit the current set is
chosen when it has no sample index or when ``(4 m0 + 159 - r) mod 2^34``,
read as a 34-bit signed value, is not negative. Otherwise the previous set is
chosen. The choice is copied into the slot's entry of two memories, the
phasors for the pulse path and the report for the header. That window uses
the chosen set directly, and the group's later windows read the slot's copy.
The group header carries the copy in ``notch``, so ``bg_ecd`` corrects the
group with the delays that its pulses were rotated with.

The rule depends only on sample indices, never on the load of the
correlator, because the right report is always one of the two sets when the
first window arrives. The notch bank publishes the report of sample ``r``
4,096 cycles, at most 128 samples, after the sample reached it, and this unit
takes it within 100 cycles more (140 with the E channel, about five samples
at ``DIV`` 32). A report with ``r < 4 m0 + 160`` is
therefore here before sample ``4 m0 + 315`` reaches the front end, and the
window cannot run before that sample, the newest of 250 kHz sample
``m0 + 78``, has passed the front end. Reports come every 256 samples, so the
newest report with ``r < 4 m0 + 160`` is the current or the previous set
until the report after the next one, with ``r >= 4 m0 + 416``, arrives. That
takes at least 101 samples and 4,100 cycles after sample ``4 m0 + 315``
reached the front end, 7,332 cycles at ``DIV`` 32. A first window whose
result is later than that, which only a window pushed late after a full job
queue or long stalls of this unit's outputs can be, gets the previous set,
which is then older than the rule's report.

As an example, take ``m0 = 960`` for the first window of a group. The rule
wants the newest report with ``r < 4,000``, which is ``r = 3,839``. If the
window arrives after the report of sample 4,095 has been published, the
current set is that of 4,095 and the previous one that of 3,839, and the
previous set is chosen. The old report also applies when the window arrives
before the report of 4,095, since it is then the current set.

The DC removal's delay comes from the linear model of the front end's DC
removal, ``H(z) = (1 - z^-1) / (1 - (1 - 2^-k) z^-1)``, by the notch bank's
rule for the carrier phase that the tracking point sees (notch bank section
"Delay report"). With ``phi(f)`` the phase of ``H`` in turns at ``f`` cycles
per sample, ``S = P + (133 / 8) C`` with ``P = phi(0.1)`` and
``C = phi(0.1 + 2^-11) + phi(0.1 - 2^-11) - 2 P``, and
``Ddc[k] = floor(-10 S * 2^16 + 0.5)``, computed in double precision by
``dv/track/gen_tables.py``, which writes the table into ``bg_track_pkg``. The
values are negative because the stage advances the carrier. The DC removal's
group delay at 100 kHz (2.6 ns at ``k`` = 10 and 1 MSPS) is not removed from
the envelope.

.. list-table:: ``Ddc[k]``, 2^-16 samples
   :header-rows: 1

   * - ``k``
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - ``Ddc``
     - -131,072
     - -83,272
     - -43,232
     - -21,124
     - -10,330
     - -5,096
     - -2,529
     - -1,260
   * - ``k``
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - ``Ddc``
     - -629
     - -314
     - -157
     - -78
     - -39
     - -20
     - -10
     - -5

At the reset value 10 the correction is -157 / 65,536 samples, which moves the
carrier TOA of every record by +2.40 ns at 1 MSPS. ``DC_SHIFT`` is read into
each snapshot, so a change reaches the current set within 100 cycles (140
with the E channel), and the
previous set keeps the value it had as the current one. ``DC_SHIFT`` should
be set before slots are enabled, since a change also starts a transient of the
DC removal itself.

The carrier phase that leaves this unit therefore has the notch phase delay
and the DC removal's phase delay removed once, here, and a later unit must not
remove them again from the carrier time.

Expected phase
~~~~~~~~~~~~~~

For the token's ``g = (G_int, G_frac)``, ``V = (G_int mod 10) * 2^32 + G_frac``
and ``f = floor(V / 10)``, which is ``frac(G / 10)`` in 2^-32 turns. The
expected phase is ``phi(G) = (2^32 - f) mod 2^32`` in 2^-32 turns. The token
holds the input for the division, 40 cycles at most.

Group engine
------------

The engine takes closed groups in the order they were closed. With
``N = measured``, the group is a *coast* group when ``N`` is 0, or when the
interpolated tracking point ``Z`` below is exactly (0, 0). A coast group
changes no loop state and sends no amplitude.
The record's no-measurement flag is not this coast bit. ``bg_ecd`` sets it
when its envelope fit does not count, which happens for every coast group but
also for measured groups, for example when a stronger station's pulse that
was neither blanked nor cancelled pulls the carrier phase. Such a record
carries measured pulses and a carrier TOA from a normal loop update.

State is initialised first when the token had ``start`` set, or when the slot
has not been initialised since reset: ``rate = 0``, ``xenv = 0``, SNR empty,
``lock = 0``, lock counter 0, ``gear = 0``.

The engine then works through the group in this order: the source switch's
phase difference (switch groups only, section "Source switch"), the
interpolation and the carrier loop, the envelope loop, the SNR, lock, the
amplitude, the write of the loop state and the signature rules (section
"Spatial signature"), the 16 result beats, and the weights on ``nullu_o``.

.. list-table:: Loop state per slot
   :header-rows: 1
   :widths: 16 14 70

   * - name
     - width
     - meaning
   * - ``rate``
     - 48 signed
     - rate trim, 2^-32 samples per group
   * - ``xenv``
     - 24 signed
     - envelope position after ``8 + sub``, 2^-16 delay points
   * - ``snr``
     - 16 signed
     - filtered SNR, 2^-8 dB, and a flag that it holds a value
   * - ``lock``
     - 1
     - lock state
   * - ``count``
     - 4
     - groups in a row towards a lock change
   * - ``gear``
     - 6
     - measured (not coast) groups since initialisation, saturating at 63

Interpolation
~~~~~~~~~~~~~

``P[d]`` is the accumulated point ``d`` and ``s16 = sub[31:16]``.
``interp(Pa, Pb, u) = Pa + floor(((Pb - Pa) * u + 2^15) / 2^16)`` per
component for a 16-bit unsigned ``u``. The tracking point is
``Z = interp(P[8], P[9], s16)``.

Carrier loop
~~~~~~~~~~~~

The CORDIC (vectoring, 32-bit inputs, 16-bit angle, 16 iterations, default
guard bits) gives ``theta``, the angle of ``Z`` in 2^-16 turns. The phase error
in 2^-32 turns is ``e = (phi(G) - theta * 2^16) mod 2^32``, read as signed,
and the time error is ``delta = 10 * e`` in 2^-32 samples (36-bit signed). A
positive ``delta`` means the pulse came later than ``G``.

The gear boost is ``b = max(0, GEAR - n)``, where ``n`` counts how many of
``4 * GEAR_LEN``, ``8 * GEAR_LEN`` and ``12 * GEAR_LEN`` are at most ``gear``
(the state before this group), and ``b = 0`` when ``GEAR_LEN`` is 0. With
``sp = 7 + KP_E - b`` and ``si = 7 + KI_E - 2 b``:

``step = floor((delta * KP_M + 2^(sp - 1)) / 2^sp)``

``rate' = sat48(rate + floor((delta * KI_M + 2^(si - 1)) / 2^si))``

and ``gear`` counts up by one, to at most 63.

``sat48`` clamps to ``[-(2^47 - 1), 2^47 - 1]``. The header carries
``phase_err = e``, ``phase_step = step``, ``rate = rate'`` and
``carrier_phase = theta * 2^16``. ``bg_sched`` moves the next group start by
``step`` once and uses ``rate'`` as the trim of every group interval from then
on. A coast group sends ``phase_err = 0``, ``phase_step = 0``,
``rate = rate`` (held) and ``carrier_phase = phi(G)``. A switch group of a
slot with adaptive weights changes ``e`` and ``phase_step`` (section "Source
switch").

Envelope loop
~~~~~~~~~~~~~

The loop keeps ``xenv``, the position of the correlation peak after ``8 + sub``
in 2^-16 delay points, clamped to ``[-6 * 2^16, 5 * 2^16]``. With
``pos = 8 * 2^16 + s16 + xenv``, ``i = floor(pos / 2^16)`` (2 to 13) and
``u = pos mod 2^16``, the early and late points are
``Ee = interp(P[i-1], P[i], u)`` and ``La = interp(P[i+1], P[i+2], u)``, one
point before and after ``pos``. The CORDIC gives their magnitudes
``me``, ``ml`` (its ``x`` output, scaled by the CORDIC gain, which cancels). The
discriminator is

``D = sign(ml - me) * floor(|ml - me| * 2^16 / (ml + me))``

from the library divider, and ``D = 0`` when ``ml + me`` is 0. The update is
``xenv' = clamp(xenv + floor(D / 2^KE_E))``. The header carries
``env_err = 4 * xenv'``, the envelope position in 2^-16 samples after the
expected position. The loop settles where the early and late magnitudes are
equal, whatever the slope of the correlation, so its gain affects only its
speed.

SNR
~~~

With ``S = P[8]`` (the accumulated point, not interpolated), ``Q`` and ``N``,
and ``N`` at least 2:

``num = S_re^2 + S_im^2`` and ``den = N * Q - num`` (64-bit unsigned; ``den``
is never negative because ``S`` is the exact sum of the ``y`` values).

``L(x)`` is a base-2 logarithm in 2^-12 units: for ``x`` at least 1 with its
leading one at bit ``b``, ``m`` is the 8 bits below the leading one
(``floor(x * 2^(8 - b)) - 256``, zero-filled when ``b < 8``) and
``L(x) = b * 4096 + T[m]`` with ``T[m] = round(4096 * log2(1 + m / 256))``.
``L(0) = 0``.

``snr_g = sat16(floor(((L(num) - L(den)) * 12330 + 2^15) / 2^16) + C[N] - 64 * SNR_OFS)``

in 2^-8 dB, where ``12330 / 2^16`` converts 2^-12 log2 units to 2^-8 dB and
``C[N] = round(2560 * log10((N - 1) / N))`` corrects the estimator
``(N - 1) |S|^2 / (N (N Q - |S|^2))``, the per-pulse power of the mean over the
unbiased per-pulse noise variance. ``sat16`` clamps to ``[-32768, 32767]``.
When ``den`` is 0, ``snr_g = 32767``.

.. list-table:: ``C[N]``
   :header-rows: 1

   * - N
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
     - 16
   * - C
     - -771
     - -451
     - -320
     - -248
     - -203
     - -171
     - -148
     - -131
     - -117
     - -106
     - -97
     - -89
     - -82
     - -77
     - -72

The filter is ``snr' = snr + floor((snr_g - snr) / 2^SNR_E)`` (17-bit
difference), or ``snr' = snr_g`` when the SNR state is empty. A group with
``N`` below 2 keeps ``snr``. The header carries ``snr'`` (``snr`` when held; 0
when the state is still empty).

The estimate is that of the correlator output at the tracking point, which is
the per-pulse SNR of the interface specification plus the template's
processing gain. ``SNR_OFS`` removes that gain. The estimator has a small
upward bias of ``10 log10(1 + 1/(N rho))`` for a per-pulse correlation SNR
``rho`` (0.5 dB at 0 dB and 8 pulses).

Lock
~~~~

Lock is updated only when the SNR is updated. Unlocked: a group with
``snr' >= ON * 128`` increments ``count``, any other clears it, and ``count``
reaching ``max(ON_CNT, 1)`` sets ``lock`` and clears ``count``. Locked: a group
with ``snr' < OFF * 128`` increments ``count``, any other clears it, and
``count`` reaching ``max(OFF_CNT, 1)`` clears ``lock`` and ``count``.
``lock_chg`` is set when ``lock`` differs from its value before the group
(0 after an initialisation).

Amplitude
~~~~~~~~~

For a group that is not coast, ``amp_o`` carries
``amp_l = sat16s(floor((A_l * R[N] + 2^21) / 2^22))`` per component with
``R[N] = round(65536 / N)``. ``sat16s`` clamps to ``[-32767, 32767]``. This is
the mean code-removed correlation of loop ``l`` at point 8, before notch
rotation and weights, in units of 2^18 correlator LSBs. For a template ``h``
and a received baseband pulse ``A h / 2^15`` (``A`` in sample LSBs),
``amp_l = A * sum(|h_j|^2) / 2^33`` approximately.

Group result
~~~~~~~~~~~~

The 16 beats carry the same header and ``point`` 0 to 15 with ``last`` on 15.
``c`` is ``P[point]``, or zero when ``N`` is 0.

.. list-table:: Header
   :header-rows: 1
   :widths: 20 80

   * - field
     - value
   * - ``slot``, ``seq``, ``parity``, ``start``, ``late``, ``g``, ``ts``
     - from the group's token (``late`` is the token's ``job.late``)
   * - ``coast``
     - coast group (no measurement)
   * - ``measured``, ``blanked``, ``lost``
     - the group's counters
   * - ``cancelled``
     - some accumulated or data window of the group had ``cancel.en``
   * - ``sub``
     - ``sub`` of the job that ended the group
   * - ``phase_err``, ``phase_step``, ``rate``, ``carrier_phase``
     - carrier loop
   * - ``env_err``
     - envelope loop (held value on coast)
   * - ``snr``, ``lock``, ``lock_chg``
     - SNR and lock (held on coast)
   * - ``notch``
     - the notch report chosen at the group's first window (without the DC
       removal's delay)
   * - ``adaptive``, ``fallback``
     - the group's weights (section "Adaptive weights")
   * - ``sig_switch``, ``switch_phase``
     - a switch group and its ``d`` in 2^-16 turns, else 0 and 0 (section
       "Source switch")

Three channels and adaptive weights
-----------------------------------

In the build with the E channel (``CFG.e_en``) every window result carries a
third channel, ``c2``, and everything the pulse path does per loop it does for
channel 2 as well: scaling ``a_2``, the notch rotation ``r_2`` from
``phase_delay2`` (the same CORDIC runs a third time per set), the pulse
alignment ``q_2`` and the statistics ``A_2``. The third weight ``w_2`` is the
slot's ``WEIGHT2`` word, which the config broadcast carries in ``cfg_i.ext``
of every beat (taken with word 10). The amplitude output carries ``amp_2``
from ``A_2`` by the same rule. In the build without the E channel ``c2``,
``w_2`` and ``amp_2`` are zero, and so is everything computed from them. The
E channel's delays of the notch report are then left out of the sets, so the
header's ``phase_delay2`` and ``group_delay2`` are zero as well.

Combining becomes

``v_l = rnd15(w'_l * q_l)`` for ``l`` = 0, 1, 2 (20-bit signed), and
``y = sat28(rnd(P_0 + P_1 + P_2, 15))`` per component, with ``P_l = a_l * v_l``
exact and ``sat28`` clamping to ``[-2^27, 2^27 - 1]``,

where ``w'`` is the group's weight set: the programmed weights ``w_l``
(Q1.15, sign-extended) or the adaptive weights ``u_l`` (Q3.15, 18-bit). The
accumulator stays 32-bit and cannot overflow, nor can the 60-bit ``Q``. With
the programmed weights, ``w_2 = 0`` and the E channel at zero this is the
two-loop arithmetic above, bit for bit, since ``|y| < 2^27`` there.

Spatial signature
~~~~~~~~~~~~~~~~~

For point 8 of every accumulated window the pulse path also adds
``b_l = rnd(a_l * q_l, 15)`` (complex, exact product, 27-bit) into
``S_l``, 30-bit signed per component, starting from zero with the group's
first accumulated window. ``b_l`` is channel ``l``'s contribution in the
combine's domain before the weight, so the station's combined response is
``sum(w'_l b_l)``. The pulse alignment has already referred every pulse to
the group's expected carrier phase ``phi(G)``, which the carrier loop holds
on the station's carrier, so ``S`` carries the station's spatial signature
with the common carrier phase removed, without a further rotation.

Each slot keeps a signature ``sig_l`` (32-bit signed per component) and a
count ``nsig`` (0 to 2^15) of the groups it holds. Only groups in which the
slot was locked enter it, because an unlocked carrier loop does not hold
``phi(G)`` on the station's carrier, so its ``S`` is turned by the loop's
phase error. At the end of every group the group engine applies these rules
in order, with ``K`` the ``k`` of the group's matrix (below) and *locked
before* meaning ``lock`` of the loop state before this group, which is 0
after an initialisation:

1. Initialisation of the slot's state (start token or first group since
   reset) sets ``nsig`` to 0.
2. A group that is not coast and was locked before is counted:
   ``sig = S`` when ``nsig`` is 0, and otherwise
   ``sig_l = sig_l + ((S_l - sig_l) >>> K)`` per component, exact. Then
   ``nsig = min(nsig + 1, 2^15)``.
3. A group whose lock update clears ``lock`` (locked before, ``lock`` 0
   after) sets ``nsig`` to 0, after rule 2.

The words ``sig_l`` keep their values through rules 1 and 3 until the next
counted group loads ``S``, and a source switch on loss of lock (section
"Source switch") reads them. The signature is *full* once ``nsig >= 2^K``.
This is an exponential average over about ``2^K`` locked groups.
Matrix choice
~~~~~~~~~~~~~

The unit keeps the current and the previous published matrix, from
``bg_null``'s ``mat_*`` port, taken in the cycle of ``mat_valid_i``. A new
publication makes the current matrix the previous one. Both are the identity
marker after reset, with ``m_last`` 0 and ``k`` 0. The group's first window (the slot's first beat after
the token, as for the notch set) chooses the newest matrix with ``m_last <
m0 + 40``: the current one when ``(m0 + 39 - m_last) mod 2^32`` read as a
signed 32-bit value is not negative, and otherwise the previous one. This is
the notch set's rule in 250 kHz samples. The choice, with its ``k``, is kept
for the group. A first window that waits for its weights keeps the matrix it
chose when it was first presented, even if a publication comes during the
wait. A matrix for a block ending at ``m0 + 39`` is published by
``bg_null`` 400 cycles at most after that sample, and the first window cannot
arrive before sample ``m0 + 78`` has passed the front end, 39 samples
(4,992 cycles at ``DIV`` 32, at least 2,223 while the front end catches up
after a burst) later.

Adaptive weights
~~~~~~~~~~~~~~~~

A group of a slot whose NULL bit (``CTRL[3]`` of the active settings) is 1
and whose chosen matrix has ``ident`` 0 is a *nulling group*. Every other
group uses the programmed weights with no flag, so NULL_MODE OFF gives exactly
the programmed result. A nulling group takes adaptive weights from its first
group on, locked or not. It computes them for a look direction ``a`` that
comes from one of two *sources*, chosen at its first window:

measured
  The slot is locked (``lock`` of the loop state before this group) and its
  signature is full. ``a = sig``.

steered
  Otherwise. The programmed weights stand in for the signature, with the
  look direction of the programmed pattern, ``a = conj(w)``. A group whose
  state is initialised (a start token, or the slot's first group since
  reset) counts as not locked, so it is steered.

The group *falls back* to the programmed weights, and carries the fallback
flag, when the matrix has ``sat`` set or the computation below meets one of
its fallback cases. Not being locked is no reason to fall back, and zero
programmed weights always fall back (step 1). With ``M`` the chosen matrix
(``M_ji = conj(M_ij)`` below the diagonal) and ``w`` the programmed weights:

1. The components of ``a`` are 32-bit signed: ``sig_l`` for the measured
   source, and ``(re(w_l), -im(w_l))`` sign-extended for the steered one.
   ``sh`` is the smallest shift from 0 to 16 for which every component of
   ``a >>> sh`` lies in ``[-2^15, 2^15 - 1]``, and ``alpha_l = a_l >>> sh``.
   A programmed weight with an imaginary part of -32768 gives 32768 here, so
   ``sh`` is 1. All ``alpha`` zero: fallback.
2. ``b = M alpha`` exactly, ``b_i = sum_j M_ij alpha_j`` (34-bit signed).
   ``sb`` is the smallest shift for which every component of ``b >>> sb``
   lies in ``[-2^17, 2^17 - 1]``, and ``beta = b >>> sb``.
3. ``den = sum_l (re(alpha_l) re(beta_l) + im(alpha_l) im(beta_l))``, which
   is ``Re(alpha^H beta)``, exact. ``den < 2^DEN_E``: fallback, with
   ``DEN_E`` the field of ``NULL_LOAD`` (``glb_i.null_cfg.den_e``) when the
   weights are computed.
4. ``num = sum_l w_l alpha_l``, complex and exact (``w^T alpha``, no
   conjugate). ``sn`` is the smallest shift for which both components of
   ``num >>> sn`` lie in ``[-2^17, 2^17 - 1]``, and ``nu = num >>> sn``.
5. With ``e = msb(den)``, ``dn = den * 2^(17 - e)`` (a shift either way, exact
   for a left shift and floor for a right one), so ``dn`` lies in
   ``[2^17, 2^18)``, and ``rec = floor(2^35 / dn)`` from the library divider.
6. ``f = rnd(nu * rec, 18)`` per component (19-bit signed).
7. ``T = e - sn``. ``T < 1``: fallback. Otherwise
   ``u_l = rnd(f * conj(beta_l), T)`` per component, where
   ``f * conj(beta) = (re(f) re(beta) + im(f) im(beta), im(f) re(beta) -
   re(f) im(beta))``. A component outside ``[-2^17, 2^17 - 1]``: fallback.

The result is ``u = ((w^T a) / (a^H M a)) conj(M a)`` in Q3.15, the minimum
variance distortionless weight in the combine's convention, where the
combined output is ``u^T x`` without a conjugate. A station with signature
``a`` is received with the gain ``u^T a = w^T a`` that the programmed
weights give it, and the output power ``u^T R conj(u)`` is the least that
meets this constraint. In the conjugating convention ``y = h^H x`` the same
weight is ``h = conj(u) = ((a^H conj(w)) / (a^H M a)) M a``. ``u`` does not
change when ``M`` or ``a`` are scaled by a positive number, so ``M``'s scale
and the signature's amplitude cancel, and a dead channel, whose signature
component is near zero, gets no weight.

For the steered source ``a = conj(w)`` this is
``u = ((w^T conj(w)) / (w^T M conj(w))) conj(M conj(w))``, or
``h = ((w^H w) / (w^H M w)) M w`` in the conjugating convention: a null
steered on the programmed pattern, which keeps the programmed pattern's gain
in its look direction and removes an interferer that the programmed weights
pass, so the slot can lock. With an identity matrix the steered weights would
be ``w`` itself, which is why an identity matrix needs no computation.

The adaptive weights are computed when the group's first window arrives, and
its beats wait (``rsp_ready_o`` low) until they are ready. A group that is not
a nulling group never waits. Every other first window waits until its weights
or its fallback are known, including the fallback for ``sat``, which takes a
few cycles to read the slot's signature and weights. The computation has 62
products on one multiplier and one division, and a switch group (next
section) adds the products of its responses: 12 for a switch to the measured
source and 54 for a switch to the steered one, whose responses need a pass
over the signature ahead of the steered computation. The computations of
different slots never overlap, and because a three-channel window takes 240
cycles in the correlator, whose result buffer holds two windows, 32 first
windows back to back lose no window. A window beat waits at most 200 cycles
after it is first presented, which an assertion checks (section "Latency and
throughput" gives the measured figure). The weight engine reads the
programmed weights through the pulse path's weight port, in a cycle in which
the pulse path takes no beat and its first stage moves on, which is the case
while the window waits unless the PPM output is stalled.

The group uses ``w'`` for every window, data pulses included. The header
carries ``adaptive`` (adaptive weights used), ``fallback`` and
``sig_switch``, which become the record flags, and after the group engine has
sent the group the unit sends ``{slot, adaptive, fallback, u}`` on
``nullu_o`` (no ready needed: the host takes one beat per cycle), with ``u``
the adaptive weights or, for the programmed weights, ``w`` sign-extended to
Q3.15.

.. list-table:: Flags of each kind of group
   :header-rows: 1
   :widths: 52 12 12 12 12

   * - group
     - adaptive
     - fallback
     - sig_switch
     - weights
   * - without the E channel, NULL clear, or an identity matrix
     - 0
     - 0
     - 0
     - ``w``
   * - nulling group, steered or measured, computed
     - 1
     - 0
     - s
     - ``u``
   * - nulling group, ``sat``, zero ``alpha``, low ``den``, ``T < 1`` or
       ``u`` out of range
     - 0
     - 1
     - s
     - ``w``

``s`` is 1 exactly in a switch group. A nulling group with an initialised
state is steered and never a switch group, so zero programmed weights in a
freshly started NULL slot give fallback 1 and switch 0.

Source switch
~~~~~~~~~~~~~

Each slot keeps ``src``, the source of its last nulling group. Initialisation
of the slot's state sets it to steered, and so does reset. A nulling group
whose state is not initialised and whose source differs from ``src`` is a
*switch group*. Every nulling group then sets ``src`` to its own source. A
group that is not a nulling group leaves ``src`` as it is, so a slot that
meets an identity matrix or has NULL cleared for a while continues with the
source it had. An identity matrix gives the same carrier phase under either
source, but clearing NULL of a slot on steered weights steps its carrier
phase by the steered bias without a switch, so software sets NULL before it
starts a slot.

A station with signature ``s`` is received with ``w^T s`` under the
measured weights and with ``c w^T M s``, ``c`` real and positive, under the
steered weights. The arguments of the two differ by the *steered bias* when
the programmed weights do not match the station, and the carrier loop would
see that as a phase step at a switch. The switch group measures the step with
the newest signature, the ``sig`` that its first window reads (after every
earlier group's update), and the unit takes it out of the loop in the same
group:

1. The weight engine runs steps 1, 2 and 4 above with the measured source's
   ``a = sig``, whatever the group's source, and forms the two responses,
   complex and exact: ``r_m = num = sum_l w_l alpha_l`` (34-bit signed per
   component) and ``r_s = sum_l w_l beta_l`` (36-bit signed). These are
   ``w^T a`` and ``w^T M a`` scaled by positive powers of two. It does this
   also when the matrix has ``sat`` set or the weights fall back, and a zero
   signature gives zero responses.
2. Each response is fitted to the CORDIC: ``c = r >>> s`` with the smallest
   ``s`` from 0 for which both components lie in ``[-2^31, 2^31 - 1]``. The
   new response is that of the group's source: ``c_new = c_m`` and
   ``c_old = c_s`` for a switch to the measured source, the other way round
   for a switch to the steered source.
3. The group engine runs the CORDIC (as for ``Z``) on ``c_new`` and then on
   ``c_old``, which gives ``t_new`` and ``t_old`` in 2^-16 turns (0 for a
   zero vector), and ``d = (t_new - t_old) mod 2^16`` read as 16-bit signed.
   This is done ahead of the carrier loop, for coast groups as well.
4. The carrier loop uses ``e = (phi(G) + d * 2^16 - theta * 2^16) mod 2^32``,
   read as signed, instead of the rule of section "Carrier loop", and
   everything after it (``delta``, ``step``, ``rate'``, the header's
   ``phase_err``) follows from this ``e`` as usual.
5. The header carries ``phase_step = step - 655,360 d``, or ``-655,360 d``
   in a coast group, ``sig_switch = 1`` and ``switch_phase = d``. Every other
   group carries ``sig_switch = 0`` and ``switch_phase = 0``.

``bg_sched`` moves ``G`` once by ``phase_step``, and the extra
``-10 d / 2^16`` samples raise ``phi(G)`` by ``d / 2^16`` turns, so from the
next group on ``phi(G)`` sits on the new source's response and the carrier
loop sees no step. The rate is untouched. The carrier TOA of the switch
group, which includes ``phase_step``, moves once by the steered bias, and
``bg_ecd`` shifts its filter state by the same step (ECD section "Cycle
choice"). As an example, take a station whose response under the steered
weights leads its response under the measured ones by 60 degrees. At the
switch to the measured source ``d`` is about -10,923, ``phase_step`` gains
7,158,497,280 (2^-32 samples), and the carrier TOA and the windows move 1.67
samples later.

A loss of lock clears ``nsig`` in the group that loses it (section "Spatial
signature"), so the next nulling group is steered and switches back. Its
responses use the signature words as the losing group left them, that group
included, because it was locked before. A switch group to the measured
source is the first nulling group with a full signature while locked, which
may be later than the lock itself when ``K`` grows with a new matrix.

Latency and throughput
----------------------

The pulse path accepts one beat per cycle and writes the accumulator 11 cycles
after a beat is accepted. It stalls only while a token computes its expected
phase, while a token waits for its slot's previous group, while a first window
waits for its weights (section "Adaptive weights") and while the PPM output
buffer (4 beats) is full. The group engine takes about 180 cycles per
group plus the time ``bg_ecd`` and the canceller take to accept its output,
and a switch group adds two CORDIC runs, about 50 cycles.
With both always ready, 32 groups of 8 pulses that end together have left
5,702 cycles after the last window beat in the build with the E channel (the
``track_burst`` test checks a limit of 8,000). At DIV 32 and 32 slots a window
arrives at most every 160 cycles on average, or every 240 with the E channel,
far below the pulse path's rate.

A first window of a nulling group waits for its own computation only, at
most 200 cycles. The longest is a switch to the steered source, which runs
the response pass and then the whole steered computation.
``track_null_burst`` presents rounds of 32 first windows of nulling groups
back to back, steered, switching to the measured source and switching back
to the steered one, and checks the 200-cycle bound. The longest wait of a
window beat there is 179 cycles (``make test ONLY=track_null_burst``).

Reset
-----

Reset clears the open, empty, pending and initialised flags of every slot,
the counters and the engine's job queue, so results of a group in flight
are dropped and each slot's next group starts from initial state. It also
clears DATA_ACCUM, NULL and ``s10``, the settings kept in flops (section
"Slot settings"). In the weight engine it returns both matrices to the
identity marker, clears each slot's ``k``, sets each slot's ``src`` to
steered and ends a computation in flight, with the sequencer's state, step
index and issue bound. The accumulators,
statistics, stored tokens, latched notch sets, loop state, weights and
``LOOP`` and ``LOCK`` words are memories and are not cleared; nothing reads
them before they are written again. The signatures, their counts and the
engine's copy of the weights and the switch responses are memories too, and
the first group of a slot after reset initialises its state, which clears
``nsig``. A switch response is read only in a switch group, which comes after
the weight engine has written it.

Unit tests
----------

The tests in ``dv/track`` compare every output beat with ``dv/track/track_model.py``,
a Python model written from this section, except ``track_loop`` and
``track_gains``, which check behaviour. The model-compared tests other than
``track_burst`` and ``track_null_burst`` drive random gaps on the input and
random backpressure on the three outputs with a ready, with long PPM stalls.
``track_burst``, ``track_null_burst`` and ``track_loop`` keep every output
ready, because they measure the unit's own time and its closed loop. The
tests written before the E channel drive it at zero with ``WEIGHT2`` zero and
NULL clear, so their expected records are those of the two-channel
arithmetic. Every bench has a cycle watchdog. ``track_reduced`` and ``track_loop``
run in both builds, the other tests in the default build only.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - test
     - content
   * - ``track_rand``
     - five slots, 10 rounds of interleaved groups of 1 to 16 pulses, start
       bits, blanked, lost, data and cancelled pulses, random weights, gains,
       lock words and spacings, two notch settings, saturating correlator
       values, envelope peaks off the expected position
   * - ``track_coast``
     - fully blanked, fully lost, data-only and all-zero groups between
       measured ones (coast, no loop change, zero points), a group abandoned
       by the next token, identical pulses (no noise estimate), a group with
       one pulse
   * - ``track_reset``
     - reset in the middle of a group, and reset while a group result is
       being sent, with requests in the first cycle after reset
   * - ``track_notch``
     - notch reports that change inside open groups of two slots: after some
       windows of a group, between a token and its first window, after a
       blanked first window, and at random between interleaved windows; every
       group must keep the report chosen by its first window in its points,
       data beats and header. The first windows' ``m0`` choose the previous
       set where the newest report came too late for them, the zero set of
       reset before and after the first report, and both sets across the
       34-bit wrap; ``DC_SHIFT`` takes the values 0, 10 and 15
   * - ``track_burst``
     - 32 slots whose groups of 8 pulses end together, windows back to back;
       the last result must leave within 8,000 cycles of the last window beat
   * - ``track_echan``
     - ``track_rand`` traffic with E channel correlations, non-zero
       ``WEIGHT2`` and E notch delays
   * - ``track_null``
     - slots with NULL set: identity, published and saturated matrices with
       ``k`` 0 and 2, steered and measured weights, every fallback case (zero
       programmed weights, zero signature, ``den`` below ``2^DEN_E``,
       ``T < 1``, ``u`` out of range), switch groups in both directions
       (lock with a full signature, loss of lock), a switch group that is
       coast, switch groups with a saturated matrix, NULL cleared and set
       again on a running slot, a start token on a slot with the measured
       source (in a nulling group, and in a group with an identity matrix), a
       blanked first window, data pulses with adaptive weights, and the
       matrix choice on both sides of ``m_last + 40`` and across the 32-bit
       wrap, a reset while a first window waits for its weights, and an
       identity publication during such a wait that the window would choose
       if it were presented again (it keeps its matrix); the header flags and
       every ``nullu_o`` beat are compared as well
   * - ``track_null_burst``
     - 32 slots with NULL set whose first windows come back to back, each
       waiting for its weights, first all steered and then all switching to
       the steered source; no window beat may wait more than 200 cycles
       and the last result must leave within 8,000 cycles
   * - ``track_switch_coast``
     - coast groups that the engine takes right after a switch group: of
       the same slot, of a slot without nulling after a switch to the
       measured source, and of a nulling slot that keeps its source after a
       switch to the steered one; a coast group as the first group after
       power-up, and as the first group after a reset that follows a switch
       group. Each must carry ``phase_step = 0`` and ``switch_phase = 0``
   * - ``track_reduced``
     - ``track_rand`` traffic on the reduced build (no PPM output)
   * - ``track_loop``
     - closed loop: the testbench moves ``G`` by the reported step and rate;
       pulses start 2 samples late and drift by 0.05 samples per group, and
       after 48 groups the error must stay within 0.02 samples, the rate must
       match the drift and the slot must be locked
   * - ``track_gains``
     - the recommended gains against the carrier TOA figure, in floating point

Planted faults in the switch logic, each on a copy of the RTL, were all
caught by ``track_null``: the jump of ``G`` with the wrong sign, the phase
difference left out of ``e``, the two responses swapped, the steered look
direction without the conjugate, unlocked groups counted into the signature,
``nsig`` kept at a loss of lock, and ``src`` not returned to steered by a
start token in a group that is not a nulling group. ``track_null_burst``
caught the first five as well. With the engine's ``d`` cleared when it loads
a group instead of when it takes the job, every coast group of
``track_switch_coast`` fails: the first one after power-up sends an unknown
``phase_step``, and the others send the previous switch group's jump.
