Envelope-to-cycle difference (bg_ecd)
=====================================

``bg_ecd`` takes each group result from ``bg_track``, measures where the
pulse envelope lies against the tracked carrier, and decides whether the slot
tracks the right carrier cycle. For every group it projects the 16 combined
points onto the group's carrier phase, moves them onto the tracking point by
the group's sub-sample offset, fits the envelope with two software weight
vectors, and divides the two dot products to get the envelope delay. The fit is
linear only near its centre, so it runs twice. The first pass finds the delay
point nearest the envelope, and the second pass fits again with the points moved
by that many places, so a slot one carrier cycle off reads its error in full.
After the notch correction the delay becomes the ECD, which a per-slot filter
averages. When the filtered ECD strays more than half a carrier cycle plus a
hysteresis from the expected ECD, the slot is moved by whole carrier cycles.
Every group gives one update to ``bg_sched`` and one group record to
``bg_host``.

The unit is four stages joined by small FIFOs. The point pipeline takes one
beat per cycle, keeps the aligned points of the group and ends in the first
pair of dot products. The first library divider gives the first delay. The
refit stage reads the kept points again with the shift, forms the second pair
of dot products and hands them to the second divider. The group pipeline reads
the slot's state, runs the correction, the filter and the cycle choice, writes
the state back and sends the update and the record.

Ports
-----

.. code-block:: systemverilog

   module bg_ecd #(
       parameter bg_pkg::bg_cfg_t CFG = bg_pkg::BG_CFG_DEFAULT,
       parameter type grp_t   = bg_pkg::bg_grp_t,
       parameter type cfgbc_t = bg_pkg::bg_cfgbc_t,
       parameter type glb_t   = bg_pkg::bg_glb_t,
       parameter type upd_t   = bg_pkg::bg_upd_t,
       parameter type rec_t   = bg_pkg::bg_rec_t
   ) (
       input  logic        clk_i,
       input  logic        rst_ni,
       input  grp_t        grp_i,
       input  logic        grp_valid_i,
       output logic        grp_ready_o,
       input  cfgbc_t      cfg_i,
       input  logic        cfg_valid_i,
       output logic        cfg_ready_o,
       input  glb_t        glb_i,
       input  logic [47:0] inc_i,
       input  logic        tb_event_i,
       output upd_t        upd_o,
       output logic        upd_valid_o,
       input  logic        upd_ready_i,
       output rec_t        rec_o,
       output logic        rec_valid_o
   );

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - port
     - dir
     - use
   * - ``grp_*``
     - in
     - group result of ``bg_track``: 16 beats, ``point`` 0 to 15, ``last``
       on 15, the same header on every beat (the notch delays
       included)
   * - ``cfg_*``
     - in
     - config broadcast; words 13 (``ECD``) and 14 (``ECD_EXP``) are kept,
       others ignored; ``cfg_ready_o`` is 1 from the first clock edge after
       reset is released
   * - ``glb_i``
     - in
     - level: ``div`` (DIV) and ``ecd_w`` (``ECD_W0``, ``ECD_W1``)
   * - ``inc_i``
     - in
     - level: running time-base increment, 16.32 ns
   * - ``tb_event_i``
     - in
     - one-cycle pulse when the time base was loaded, stepped or slewed
       (``bg_tb_stat_t.stepped``)
   * - ``upd_*``
     - out
     - group update to ``bg_sched``, one per group
   * - ``rec_*``
     - out
     - group record to ``bg_host``, one per group, valid for one cycle; there
       is no ready, because ``bg_host`` drops a record itself when its FIFO is
       full

Every ready and valid output is 0 during reset.

Slot settings
-------------

The unit keeps its own copy of two shadow words per slot, written from the
config broadcast. They are held in memories that are not reset, so software
commits a slot before enabling it.

.. list-table:: ``ECD`` word (shadow word 13)
   :header-rows: 1
   :widths: 12 12 76

   * - bits
     - field
     - meaning
   * - [3:0]
     - ``K``
     - filter length ``2^K`` groups; ``K`` above 8 acts as 8
   * - [4]
     - ``EN``
     - cycle decisions enabled; with 0 the filter runs but no cycle is ever
       shifted
   * - [9:5]
     - ``NW``
     - notch weight of loop 0 in 1/16 (loop 1 gets ``16 - NW``); above 16
       acts as 16
   * - [15:10]
     - ``AMIN``
     - the fit counts only when ``a >= 2^AMIN``
   * - [31:16]
     - ``HYST``
     - hysteresis ``H``, unsigned, 0.25 ns

.. list-table:: ``ECD_EXP`` word (shadow word 14)
   :header-rows: 1
   :widths: 12 12 76

   * - bits
     - field
     - meaning
   * - [15:0]
     - ``E``
     - expected ECD, signed, 0.25 ns
   * - [23:16]
     - ``SMIN``
     - SNR gate threshold, signed, 0.5 dB
   * - [24]
     - ``SG``
     - SNR gate on: the fit counts only when the slot has an SNR estimate and
       the header's ``snr`` is at least ``SMIN * 128`` (2^-8 dB)
   * - [31:25]
     - ``NS``
     - notch share, signed, in 1/32: the notch correction removes ``NS / 32``
       of the loop-weighted group delay (Notch correction)

With ``SG`` 0 and ``NS`` 0 the word acts as the expected ECD alone.

Settings for the standard pulse are given under Choice of weights, filter and
hysteresis below.

Units
-----

The loops run in sample units, and so does the ECD. Its unit is 1/4,000 of a
sample, which is 0.25 ns at the nominal rate of 1 MSPS, so a carrier cycle
(10 samples) is always 40,000 units and half a cycle 20,000, whatever DIV and
the increment are. The TOAs are real times: they use the sample period
``P = DIV * increment``. All rounding below is spelt out: ``floor`` is toward
minus infinity, and ``rnd(x, s) = floor((x + 2^(s-1)) / 2^s)`` (round half
up) on exact integers.

The header fields used, with ``bg_track``'s units:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - field
     - use here
   * - ``carrier_phase``
     - 2^-32 turns: the measured angle of the tracking point ``Z`` (or
       ``phi(G)`` on a coast group), the phase the points are projected on
   * - ``sub``
     - 2^-32 of a delay point: the tracking point lies ``sub`` after point 8;
       the unsigned ``u = sub[31:16]`` (0 to 65,535) is used
   * - ``phase_err``
     - ``e``, signed 2^-32 turns: the carrier of this group came
       ``delta = 10 e`` 2^-32 samples after ``G`` (the carrier residual)
   * - ``g``
     - ``G``; its fraction ``g.frac`` (2^-32 samples) and ``g.n[15:0]``
   * - ``phase_step``, ``rate``
     - passed to ``bg_sched`` unchanged
   * - ``ts``
     - group time (``sec[31:0]``, ``ns``)
   * - ``notch``
     - notch phase and group delays of both loops, 2^-16 samples, as
       ``bg_track`` saw them for this group
   * - ``coast``, ``start``, ``measured``, ``blanked``, ``lost``,
       ``cancelled``, ``late``, ``snr``, ``lock``, ``slot``, ``seq``,
       ``parity``
     - as named below

``env_err`` and ``lock_chg`` are not used.

Point pipeline
--------------

Projection
~~~~~~~~~~

The carrier phase is rounded to 1/256 of a turn,
``q = rnd(carrier_phase, 24) mod 256``. With the quarter-wave table
``T[k] = floor(32767 sin(2 pi k / 256) + 0.5)`` for ``k`` 0 to 64 and
``q = 64 Q + k`` (``Q`` the quadrant):

.. list-table::
   :header-rows: 1

   * - ``Q``
     - 0
     - 1
     - 2
     - 3
   * - ``cs``
     - ``T[64-k]``
     - ``-T[k]``
     - ``-T[64-k]``
     - ``T[k]``
   * - ``sn``
     - ``T[k]``
     - ``T[64-k]``
     - ``-T[k]``
     - ``-T[64-k]``

so ``cs`` and ``sn`` equal ``floor(32767 cos(2 pi q/256) + 0.5)`` and
``floor(32767 sin(2 pi q/256) + 0.5)``. The table (generated by
``dv/ecd/gen_ecd_table.py``) is

``T = 0, 804, 1608, 2410, 3212, 4011, 4808, 5602, 6393, 7179, 7962, 8739,
9512, 10278, 11039, 11793, 12539, 13279, 14010, 14732, 15446, 16151, 16846,
17530, 18204, 18868, 19519, 20159, 20787, 21403, 22005, 22594, 23170, 23731,
24279, 24811, 25329, 25832, 26319, 26790, 27245, 27683, 28105, 28510, 28898,
29268, 29621, 29956, 30273, 30571, 30852, 31113, 31356, 31580, 31785, 31971,
32137, 32285, 32412, 32521, 32609, 32678, 32728, 32757, 32767``.

Each point ``c`` is turned back by the carrier phase and its real part kept:

``y[j] = rnd(c_re * cs + c_im * sn, 15)``, 32-bit signed.

The rounding to 1/256 turn costs at most 1 - cos(pi/256), under 10^-4 of the
amplitude, because the in-phase part is only second-order sensitive to a
phase error. Since the phase is the measured angle of ``Z``, ``y`` at the
tracking point is positive, and the sign of the envelope never depends on the
loop's phase error.

Alignment to the tracking point
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The points are moved by ``u`` so that point ``j`` lies ``4 (j - 8)`` samples
from the tracking point:

``x[j] = y[j] + floor(((y[j+1] - y[j]) * u + 2^15) / 2^16)`` for ``j`` 0
to 14.

Point 15 has no next point, so it is extrapolated with the step of points 14
and 15 and saturated to 32 bits:

``x[15] = clamp(y[15] + floor(((y[15] - y[14]) * u + 2^15) / 2^16), -2^31, 2^31 - 1)``

The rounded step is the one of ``x[14]``, so ``x[15] - x[14] = y[15] - y[14]``
whenever point 15 does not saturate. ``bg_track`` keeps the points below
2^30, so the saturation acts only when points 14 and 15 differ by more than
that.

Without this step the fit would see the envelope up to 4 samples off its
linearisation point, and its bias would change with ``sub``. That holds for
point 15 as well, because a second pass with ``p`` 3 gives it the largest
weight. At 0 dB, where noise makes ``p`` 3 common, a point 15 left where it
stood pulls the readings down as ``sub`` grows, most of all for a slot one
cycle early, and the study below loses more than twice as many cycles with it.

The aligned points ``x[0]`` to ``x[15]`` of the group are kept for the
second pass. Points of four groups are kept, one row each, written and read
in group order. A group is admitted only while fewer than four groups lie
between their first beat and the group pipeline (see Latency and
throughput), so a group's row is never overwritten before the second pass has
read it, even when groups arrive back to back.

First pass
~~~~~~~~~~

With ``W0[j] = ecd_w[0][j]`` and ``W1[j] = ecd_w[1][j]`` (signed 16 bits):

``a1 = sum W0[j] x[j]`` and ``b1 = sum W1[j] x[j]``, exact, 52-bit signed.

The first divider (library divider, ``NUM_W`` 52, ``DEN_W`` 51, ``QUO_W`` 16,
``FRAC_W`` 18) gets ``num = |b1|`` and ``den = a1`` when ``a1 > 0``, else
``den = 0``, and returns ``q1 = floor(|b1| * 2^18 / a1)`` and its overflow
flag (set when the quotient is ``2^16`` or more, or the divisor is 0). The
shift ``p`` (delay points, -3 to 3) is

* 0 when ``a1 <= 0``;
* 3 when ``a1 > 0``, the quotient overflowed and ``b1 >= 0``;
* -3 when ``a1 > 0``, the quotient overflowed and ``b1 < 0``;
* otherwise, with ``t1 = q1`` for ``b1 >= 0`` and ``t1 = -q1`` for ``b1 < 0``
  (2^-12 samples), ``p = clamp(floor((t1 + 2^13) / 2^14), -3, 3)``.

So ``p`` is the first delay rounded to whole delay points (4 samples), half
up.

Second pass
~~~~~~~~~~~

The same weights meet the kept points moved by ``p`` places, with the index
held inside the group:

``x2[j] = x[clamp(j + p, 0, 15)]``

``a = sum W0[j] x2[j]`` and ``b = sum W1[j] x2[j]``, exact, 52-bit signed.

The second divider (same widths) gets ``num = |b|`` and ``den = a`` when
``a > 0``, else ``den = 0``:

``qd = floor(|b| * 2^18 / a)``, valid when ``qd < 2^16``.

With ``t2 = qd`` when ``b >= 0`` and ``-qd`` otherwise, the delay in 2^-12
samples is

``tau12 = 2^14 p + t2``

(19-bit signed, ``|tau12| < 2^16 + 3 * 2^14``). The fit *counts* when all of
these hold:

* the group is not coast;
* ``a > 0`` and ``floor(log2 a) >= AMIN``;
* the second quotient did not overflow (``4 |b| < a``);
* ``SG`` is 0, or the slot's SNR estimate holds a value (``v1`` below) and
  the header's ``snr`` (signed, 2^-8 dB) is at least ``SMIN * 128``.

``bg_track`` sends ``snr`` 0 while its SNR estimate for the slot is still
empty, and 0 dB would pass the recommended gate. Its estimate fills at the
first group since the slot's initialisation that is not coast and has at
least two measured pulses, so the unit keeps a bit ``v`` of its own in the
slot state and forms

``v1 = v or (not coast and measured >= 2)``

with this group included. With ``SG`` 1 the first group that can count is
therefore that filling group, which carries its own estimate in ``snr``.
Groups of fewer than two pulses and coast groups before it never count, however
high their ``snr``. ``v1`` is written back with the state after every group.

A group whose fit does not count is handled like a coast group by the filter
and the cycle choice, and its record has the no-measurement flag. A coast
group runs through both passes like any other, and its fit never counts.

The weights are read when a point meets them in either pass, so software
changes them only while no group is in flight.

Fit weights
~~~~~~~~~~~

The weights are a least-squares fit of amplitude and delay to the linearised
envelope. Let ``e(t)`` be the complex baseband envelope of the expected pulse
as it leaves the front end, that is after its CIC and FIR filters and referred
to their fixed delay, ``t`` in samples from its tracking point, and ``h`` the
slot's template. The expected correlation ``t`` samples from the tracking
point is

``R(t) = sum over i < NTAPS of h[i] e(4 i - TRACK_PT + t)``

and the fitted shape is ``s(t) = Re(R(t) conj(R(0))) / |R(0)|``, which is
``R`` itself for a real template. A pulse of amplitude ``A`` that arrives
``tau`` samples late gives ``x[j] = A s(t_j - tau) ~ A s_j - A tau d_j`` with
``t_j = 4 (j - 8)``, ``s_j = s(t_j)`` and ``d_j = s'(t_j)``.

Software picks the fitted points ``J``, forms the ``|J|`` by ``2 + n`` matrix
``M = [s_j, -d_j, c1_j .. cn_j]`` over ``J``, where the optional columns
``c`` are shapes the fit must ignore (below), and with ``C`` the covariance of
the noise on the points ``J``

``L = (M^T C^-1 M)^-1 M^T C^-1``

(with ``C`` the identity this is the plain least-squares fit). Then

``W0[j] = round(K0 * L[0][j])`` and ``W1[j] = round(K0 * L[1][j] / 64)``

for ``j`` in ``J``, and 0 elsewhere. ``K0`` is any positive scale that keeps
every weight within +-32,767 (the largest such power of two wastes little).
So ``a ~ K0 A`` and ``b ~ K0 A tau / 64``, and the delay is

``tau = 64 b / a`` samples.

The second pass moves the points by up to 3 places, so ``J`` must leave 3
points free at each end (points 3 to 12 at most) for the second pass to see
only measured points. A wider ``J`` still works for a slot near its right
cycle, but the reading range shrinks because the clamped index repeats the
end points.

Reading range
~~~~~~~~~~~~~

One pass alone is linear in ``tau`` only near zero, and further out the
curvature of ``s`` bends the reading. The second pass is linearised about
``4 p`` instead. For the standard template and the recommended weights below,
noise-free delays of -15, -10, 0, +10 and +15 samples read as -15.4, -10.3,
-0.2, +9.7 and +14.6, against an overflow, -12.2, -0.2, +7.9 and +10.7 for one
pass alone. The constant -0.2 comes from rounding the weights to 16 bits.
Around it every delay from -15 to +15 reads within 0.3 samples, except from
+12 to +13.5, where ``4 p`` falls up to 5.5 samples short of the delay and the
reading up to 0.6 samples short. The reading rises with the delay throughout,
so a slot one carrier cycle early or late reads its error within 0.1 samples
of the reading on the right cycle.

Choice of weights, filter and hysteresis
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the full 64-tap template of the standard pulse the correlation is broad:
``s`` falls only to 0.86 of its peak at point 0 and 0.89 at point 15. Two
facts follow from that, and they decide the choice.

A sky wave ``D`` samples after the ground wave adds ``c R(t - D)`` to the
points, with ``c`` up to its relative amplitude times the cosine of its phase.
At ``D`` 37.5 samples and relative amplitude 0.5 the plain fit reads from -21
to +9 samples depending on the sky wave's phase, more than a cycle, and no
filter averages that away. A shape ``R(t - D0)`` is therefore given to the fit
as a column to ignore. That costs noise: over 16 groups of 8 pulses at a
per-pulse SNR of 0 dB in each loop (the loops combined at 45 degrees) the plain
fit of points 3 to 12 has 1.96 samples RMS, and the same fit with one ignored
column 4.05 samples at ``D0`` 37.5.

The noise on the 16 points is nearly common to all of them, because every
point sums nearly the same samples. A fit weighted by the inverse noise
covariance ``C`` recovers part of the loss, but its weights cancel each other so
finely that 16-bit weights cannot hold them. We use ``(C + 10^-4 I)^-1``
instead, with ``C`` scaled to a mean diagonal of 1, which keeps the rounding
bias at 0.2 samples.

One ignored column removes the bias only at its own delay. The recommended
weights put it at ``D0`` 45 samples, inside the leading edge (the envelope
peaks 65 samples after the pulse starts), and their noise is 2.99 samples. For
an in-phase or anti-phase sky wave of relative amplitude 0.5 the noise-free
reading of a slot on the right cycle is then

.. list-table::
   :header-rows: 1

   * - ``D``, samples
     - 10
     - 20
     - 30
     - 37.5
     - 45
     - 55
     - 65
   * - in phase
     - +2.7
     - +4.1
     - +3.6
     - +1.3
     - -0.2
     - -2.9
     - -4.2
   * - anti-phase
     - -5.1
     - -4.3
     - -2.7
     - -2.0
     - -0.1
     - +1.6
     - +2.5

so a strong sky wave from 10 to 25 samples, or beyond 60, can hold a slot
within a cycle of the band edge, or over it, without any noise. Two ignored
columns (30 and 50 samples) keep that bias within 2.7 samples over the whole
range, but raise the noise to 7.2 samples, which at 0 dB loses far more
cycles than the bias does. The cycle-identification requirement places its
sky wave inside the leading edge without fixing the delay, so the figures
below are given for delays across it.

The weights below are for the standard pulse through the front end, a 64-tap
template and ``TRACK_PT`` 30, and ``dv/ecd/ecd_float.py`` prints them, with
``K0 = 2^28``.

.. list-table::
   :header-rows: 1

   * - j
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
   * - ``W0``
     - 3917
     - -587
     - -4631
     - -6091
     - -3775
     - 1904
     - 8540
     - 11743
     - 5591
     - -16538
   * - ``W1``
     - 2811
     - -600
     - -3444
     - -4353
     - -2670
     - 1177
     - 5515
     - 7537
     - 3678
     - -9841

Every other weight is 0.

With 3 samples of noise over 16 groups, one group alone has about 12 samples,
more than a cycle, and its errors have heavy tails because ``a`` is noisy too.
Two rules keep that noise from choosing cycles. A second-pass quotient of 16
samples or more does not count, which drops the worst groups without moving
the mean much. And ``K`` is 4: the filter is a running mean of the first 16
counted groups and no decision is taken before that. In the study below ``K``
5 and ``K`` 3 both did worse (6.3 and 5.8 wrong cycles in 50 against 3.0 for
``K`` 4, with the ignored column at 37.5 samples). The hysteresis is 0.75 us
(``HYST`` 3,000). It must stay above ``40000 * 2^-K'`` (0.625 us), or a late
update could undo a shift, and each further microsecond costs about 0.7
wrong cycles in 50.

A slot without a station must not count its groups at all: noise alone gives
``a > 0`` and a small quotient often enough that the filter fills and slips
the cycle. ``AMIN`` cannot tell, because ``a`` scales with the station's
amplitude, so the SNR gate does it. The header's ``snr`` for noise alone is
about ``10 log10(1/N) - SNR_OFS / 4`` dB (-9 dB for 8 pulses), and for a station at the requirement's 0 dB per
pulse in each loop about +3 dB plus the processing gain that ``SNR_OFS`` does
not remove. ``SMIN`` -6 (-3 dB) lies between the two with 6 dB to spare on
either side when ``SNR_OFS`` is 0 or the full processing gain.

For the standard pulse the settings are therefore ``K`` 4, ``EN`` 1, ``NW`` 8
(both loops alike), ``AMIN`` 0 and ``HYST`` 3,000, so the ``ECD`` word is
``0x0BB8_0114``, and ``ECD_EXP`` has ``SG`` 1 and ``SMIN`` -6, that is
``0x01FA_0000`` plus the expected ECD in [15:0] and the notch share ``NS`` of
the slot's notches in [31:25] (Notch correction), 0 without notches.

``dv/ecd/ecd_float.py`` runs this section's arithmetic in floating point on
modelled points: the correlation of the standard pulse through the front end
with a sky wave of relative amplitude 0.5 and random phase, noise of the exact
covariance at 0 dB per pulse in each loop, slots started on the right cycle or
one cycle either side, 48 groups, and a carrier loop that sits at its
noise-free lock point. It does not model the SNR gate. With the sky wave at
37.5 samples it finds, in 50 trials (seed 1), 49 right cycles and an ECD RMS
error of 2.2 us, and over 50 such sets of 50 trials 3.1 wrong cycles per 50 on
average, with 9 of the 50 sets reaching 49 right cycles and a mean ECD RMS
error of 2.3 us. Over 20 sets each, the mean number of wrong cycles per 50 is

.. list-table::
   :header-rows: 1

   * - ``D``, samples
     - 10
     - 20
     - 30
     - 37.5
     - 45
     - 55
     - 65
   * - recommended
     - 3.6
     - 6.5
     - 5.4
     - 2.8
     - 2.4
     - 2.1
     - 3.6
   * - one pass, plain
     - 11.3
     - 19.3
     - 24.4
     - 26.3
     - 25.2
     - 25.1
     - 23.8

where "one pass, plain" is a single pass with the plain fit of points 0 to 8
and ``HYST`` 1 us, for comparison. The ECD RMS error lies between 2.1 and 2.6 us at every
delay, close to the noise bound of the interface specification's SNR section,
and the 0.6 us target is below that bound. The script models the points
directly rather than from ADC samples, so its figures are not the measurement
of the requirement, which the top-level cycle-identification test makes.

With ``--draw`` each trial draws its sky-wave delay from 10 to 65 samples, as
the top-level test does. Over 20 sets of 50 trials the script then finds 3.2
wrong cycles per 50 and an ECD RMS error of 2.4 us, and only one set reaches 49
right cycles. The sky wave and the noise share the blame about equally.
Without noise (``--snr 200``) the sky wave's bias alone leaves 1.0 wrong
cycles per 50 and an ECD RMS error of 2.2 us, and without a sky wave
(``--sky-amp 0``) the noise at 0 dB alone gives 1.1 wrong cycles per 50 and
2.0 us. Each cause alone thus sits at the requirement's limit of one wrong
cycle in 50 and misses its 0.6 us ECD target by more than three times. The
settings do not close the gap: in the same draw at 0 dB, ``HYST`` 0.4 or
1.5 us gives 3.5 or 4.4 wrong cycles per 50, and ``K`` 5, which settles only
after 32 of the 48 groups, 6.0 to 7.2. A sky wave 10 to 25 samples
late moves the noise-free reading of a slot on the right cycle by -5.2 to
+4.2 samples over its phase (the script prints the span for each ``--sky``
delay), which leaves well under a sample between the readings of the right
cycle and those of a slot one cycle off.

The figures above put the tracking point on point 8. In the block it lies
anywhere up to one point later, and the alignment interpolates. With
``--sub extrapolated`` each trial draws that offset and the points are aligned
as this section specifies. In the same draw over 20 sets the script then finds
5.3 wrong cycles per 50 and an ECD RMS error of 2.4 us. The interpolation
smooths the noise of points 0 to 14 but not that of the extrapolated point
15, which the second pass uses when ``p`` is 3, so some of the dependence on
``sub`` remains. With ``--sub held``, point 15 left unaligned, the script
finds 12.2 wrong cycles per 50.

Group pipeline
--------------

Notch correction
~~~~~~~~~~~~~~~~

``bg_track`` has removed the notch phase delay and the front end's DC removal
delay from the carrier of each loop, so ``G``, the carrier TOA and the window
placed from ``G`` sit at the true carrier time and need nothing more. That
rotation moves only the carrier phase. The envelope in the window is still
delayed and reshaped by the notches, and the fit does not read that as the
group delay. A notch near the carrier adds late ringing, which the fit partly
takes for a sky wave, so what the fit reads depends on its weights as much as
on the notches. The unit therefore removes the share ``NS / 32`` of the
loops' group delay, and software sets ``NS`` to what its fit reads:

``D_l = group_delay_l`` (33-bit signed, 2^-16 samples)

``Dn = floor(NS * (NW' * D_0 + (16 - NW') * D_1) / 512)`` with ``NW' = min(NW, 16)``

where ``NS`` is the signed share of ``ECD_EXP`` and ``group_delay_l`` is the
field of the group header's ``notch``, as ``bg_track`` used it for this group,
so the envelope and the carrier of one group are always corrected from the
same report. ``NW`` weights the two loops, and software sets it from the
bearing weights (for example ``16 |w0|^2 / (|w0|^2 + |w1|^2)``, or 8 when both
loops count alike). ``Dn`` is thus ``NS / 32`` of the loop-weighted group delay
``Dw = (NW' * D_0 + (16 - NW') * D_1) / 16``. The phase delays take no part in
``Dn`` and only count for the notch-active flag. ``Dn`` is 0 when
``CFG.notch_en`` is 0, and with ``NS`` 0.

The share is defined on the slot's own signal. We put the slot's train of
standard pulses (its GRI, pulse count, spacing and phase codes, in steady
state, with the codes removed) through each loop's notch set, the front end
and the slot's template, remove each loop's notch phase at the carrier, weight
the loops with ``NW`` and take the 16 points at their true place. The slot's
two-pass fit reads them, and the share is that reading less the reading
without notches, divided by ``Dw``. Frozen notches count as written and
adapting notches at the frequencies the bank reports. Software writes

``NS = clamp(round(32 * share), -64, 63)``

into the slot's ``ECD_EXP`` and commits the slot whenever the notch set
changes. ``Dn`` then matches the fit's reading within ``Dw / 64`` plus
2^-15 samples of rounding, which is 0.31 samples at the largest ``Dw`` (20
samples) of the notch sets below. A share outside -2 to +63/32 is clamped, and
the residual then grows by the excess times ``Dw``. No notch set checked here
needs that.

The share depends mostly on the width of the notches and on how close they
sit to the carrier. Notches far from the carrier read close to 1 with any
fit, but their group delay is small. For one full notch on its guard-band edge
(notch section "Guard band") the recommended weights and the plain fit of
points 3 to 12 (Fit weights) read these shares:

.. list-table::
   :header-rows: 1

   * - width
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - recommended weights
     - +0.87
     - +0.84
     - +0.68
     - +0.32
     - -0.03
     - -0.28
     - -0.46
     - -0.63
   * - plain fit, points 3 to 12
     - +1.00
     - +1.03
     - +1.08
     - +1.14
     - +1.16
     - +1.04
     - +0.99
     - +0.91

Stacked notches do not add their shares. So ``NS`` must come from the whole
set, and one fixed ``NS`` cannot serve every set. Over the sets below the
recommended fit reads -0.66 to +1.09 of ``Dw``, so the best fixed ``NS`` (7)
leaves up to 0.88 ``Dw``, and the plain fit reads +0.89 to +1.26, so ``NS`` 34
leaves up to 0.19 ``Dw``.

The share holds for a slot on the station's cycle. A slot one cycle early or
late sees the notches from 10 samples away and reads them differently. Over
the sets below with ``Dw`` under 10 samples the change is at most 1.81
samples, well within the margin of the cycle choice. With four pairs of width
2 or 3 stacked on both edges (``Dw`` 19 to 20 samples) the recommended fit
reads up to 7.93 samples differently, more than the 4.25 samples that half a
cycle less the recommended hysteresis leaves, so such a slot may stay one
cycle off. The plain fit reads at most 3.19 samples differently, but one cycle
early it reads four pairs of width 3 beyond its range and the group does not
count.
These figures are of the floating-point model. In the block, a slot one cycle
early behind eight full notches of width 0 or of width 3 stacked on one edge
has stayed off as well.

For example, take one full notch of width 2 on its lower edge (f0 5,376) in
both loops, ``NW`` 8, the recommended weights and the train of the top-level
tests (GRI 4,240, 8 pulses at spacing 320). Each loop reports a group delay of
153,464 (2.34 samples) and the fit reads +1.60 samples, a share of +0.68, so
``NS`` is 22 and ``ECD_EXP`` is ``0x2DFA_0000`` with ``SG`` 1, ``SMIN`` -6 and
an expected ECD of 0. Then ``Dn = floor(22 * 16 * 153,464 / 512) = 105,506``
(1.61 samples), which moves the envelope TOA 1,610 ns earlier at 1 MSPS and
lowers ``m`` below by about 6,440 ECD units. The ECD is left 0.01 samples low.

``dv/ecd/ecd_notch_fit.py`` does this in floating point. It models the notch
sections with the bank's coefficients, the front end, the 64-tap template and
the two-pass fit, and prints the ``NS`` of one set::

    dv/ecd/ecd_notch_fit.py --notch F0,WIDTH,DEPTH ... [--notch1 F0,WIDTH,DEPTH ...]
        [--nw NW] [--weights recommended|"plain 3-12"] [--gri GRI] [--pulses N]
        [--spacing S]

where ``--notch`` gives loop 0's notches (and loop 1's unless ``--notch1``
does). Without those options it runs the check of the suite
(``ecd_notch_fit``, default build). It takes the same set on both loops and
the train of the top-level tests, and computes ``NS`` and the residual after
``Dn`` for each notch set and both fits. It fails when a residual exceeds the
bound above, when a set needs a share outside the field, or when the shares,
the fixed-``NS`` figures and the figures one cycle off differ from this
section (shares by more than 0.006, samples by more than 0.02). The
notch sets are one full notch on each guard-band edge of every width, both
edges of a width, two and eight notches stacked on one edge, widths 0 to 3
stacked on one edge, widths 3 and 4 on both edges, half depth on an edge,
notches between the guard band and the band limits, and 200 random sets of up
to eight notches at legal frequencies, widths and depths, 307 in all. Their
``NS`` runs from -21 to 35 with the recommended weights and from 29 to 40
with the plain fit.

ECD measurement
~~~~~~~~~~~~~~~

In 2^-16 samples:

``dc = rnd(10 e, 16)`` (carrier residual) and
``v = 16 tau12 - Dn - dc`` (envelope minus carrier, corrected)

and in ECD units (``4000 / 2^16 = 125 / 2^11``):

``m = clamp(rnd(125 v, 11), -2^17, 2^17 - 1)``.

A positive ``m`` means the envelope lies later than the carrier cycle that
the slot tracks.

Filter
~~~~~~

The slot state is

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - name
     - width
     - meaning
   * - ``f``
     - 26 signed
     - filtered ECD, 2^-8 ECD units
   * - ``n``
     - 9 unsigned
     - counted fits since initialisation, saturating at 256
   * - ``cyc``
     - 8 signed
     - cycles shifted since initialisation, modulo 256
   * - ``v``
     - 1
     - the header's SNR holds an estimate (see Second pass)

The state is initialised to all zeros before the group is used when the
header's ``start`` is set, or when the slot has not been initialised since
reset.

A group whose fit counts updates, with ``K' = min(K, 8)`` and
``g = min(K', floor(log2(n + 1)))``:

``f1 = f + floor((256 m - f) / 2^g)`` and ``n1 = min(n + 1, 256)``.

The first fit after initialisation (``n = 0``, ``g = 0``) loads ``f1 = 256 m``,
and the gain then falls to ``2^-K'``, so the filter acts as a running mean
while it fills. Any other group keeps ``f1 = f`` and ``n1 = n``.

Cycle choice
~~~~~~~~~~~~

With ``F = floor(f1 / 256)`` (18-bit signed) and ``d = F - E``, a cycle
decision is made when all of these hold:

* the fit of this group counts,
* ``EN`` is 1,
* the filter has settled: ``n1 >= 2^K'``,
* ``d > 20000 + H`` or ``d < -(20000 + H)``.

The shift is then the nearest whole number of cycles,
``k = floor((d + 20000) / 40000)``, found by comparing ``d + 20000`` with the
multiples of 40,000 (no divider). ``d`` lies within +-163,839, so ``k`` is
between -4 and 4, and the condition above makes it non-zero. Without a
decision ``k = 0``. Then

``f2 = clamp(f1 - 40000 * 256 * k + sw, -2^25, 2^25 - 1)`` and
``cyc2 = (cyc + k) mod 256``,

where ``sw = floor((625 * switch_phase + 2) / 4)`` when the header's
``sig_switch`` is set and 0 otherwise, and the state ``(f2, n1, cyc2, v1)``
is written back. The clamp can act only in a switch group (below). A
positive ``k`` means the
tracked carrier was ``k`` cycles early, and ``bg_sched`` moves ``G`` by
``10 k`` samples later, which lowers the next measurements by
``40000 k``. The filter is moved by the same amount in the same group, and
the slip flag is set exactly when ``k`` is non-zero. The filtered ECD that is
reported is ``ecd = clamp(floor(f2 / 256), -32768, 32767)``.

A source switch of a NULL slot (tracking section "Source switch") moves the
carrier in the same way. Its header's ``phase_step`` contains
``-655,360 switch_phase`` (2^-32 samples), so ``bg_sched`` moves ``G`` by
``-10 switch_phase / 2^16`` samples, and the measurements from the next
group on rise by ``4000 * 10 * switch_phase / 2^16``, that is
``625 * switch_phase / 1024`` ECD units or ``625 * switch_phase / 4`` in
the filter's 2^-8 units. ``sw`` moves the filter by that amount, rounded, in
the switch group itself, as ``k`` does for a cycle. The switch group's own
measurement is not affected, because its ``phase_err`` carries no step.
Without the shift the filter would ramp through the next ``2^K'`` groups
and could cross the cycle threshold on the way. ``sw`` lies within
+-5,120,000, half a carrier cycle in 2^-8 ECD units at ``switch_phase`` of
+-32,768.

Settling counts only groups whose fit counts, from the last initialisation. A
late update (one that ``bg_sched`` applies a group late) means that the next
group is still measured against the old cycle. The filter absorbs that group
with weight ``2^-K'``, so ``HYST`` should stay well above
``40000 * 2^-K'``.

TOAs
~~~~

The sample period is ``P = min(floor(DIV * inc / 2^16), 2^32 - 1)`` in
2^-16 ns, from ``glb_i.div`` and ``inc_i`` sampled when the group enters
the group pipeline (both are levels that a testbench keeps still while a group
is in flight). In 2^-16 samples after ``floor(G)``:

``gf = rnd(g.frac, 16)`` (0 to 65,536)

``st = clamp(rnd(phase_step, 16), -2^20, 2^20 - 1)`` (the carrier loop's
phase step of this group, zero for a coasting group)

``ct = gf + st``

``et = clamp(gf + 16 tau12 - Dn, -2^23, 2^23 - 1)`` when the fit counts,
otherwise ``et = ct``

and the record fields in 2^-8 ns after the group time are

``CTOA = rnd(ct * P, 24)`` and ``ETOA = rnd(et * P, 24)``.

Both fit in 32 signed bits, because ``|et|`` is at most 2^23 and ``P`` below
2^32 (``et = -2^23`` at the largest period gives -2,147,483,647).

Update and record
-----------------

The update carries ``slot``, ``seq``, ``phase_step`` and ``rate`` from the
header and ``cycle_shift = k``. A coast group thus sends ``bg_track``'s zero
step (or a switch group's ``-655,360 switch_phase``), its held rate and no
shift.

The record is the group record of the interface specification:

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - beat
     - bits
     - value
   * - 0
     - [7:0]
     - 0x01
   * - 0
     - [12:8], [13], [31:16]
     - ``slot``, ``parity``, ``seq``; [15:14] are 0
   * - 0
     - [47:32]
     - flags (below)
   * - 0
     - [52:48], [60:56]
     - ``blanked``, ``lost``; [55:53] and [63:61] are 0
   * - 1
     - [31:0], [63:32]
     - ``ts.ns``, ``ts.sec[31:0]``
   * - 2
     - [31:0], [63:32]
     - ``CTOA``, ``ETOA``
   * - 3
     - [15:0], [23:16]
     - ``ecd``, ``cyc2``
   * - 3
     - [28:24], [31:29]
     - ``measured``, 0
   * - 3
     - [47:32], [63:48]
     - ``snr``, ``g.n[15:0]``

.. list-table:: Flags
   :header-rows: 1
   :widths: 10 22 68

   * - bit
     - name
     - set when
   * - 0
     - lock
     - header ``lock``
   * - 1
     - slip
     - ``k`` is non-zero
   * - 2
     - time step
     - the slot's time-step bit (below)
   * - 3
     - cancelled
     - header ``cancelled``
   * - 4
     - notch active
     - ``CFG.notch_en`` is 1 and one of the four notch delays of the
       loops in the header is non-zero (the E channel's delays do not
       count, so a notch on the E channel alone leaves the flag clear)
   * - 5
     - late update
     - header ``late``
   * - 6
     - lost data
     - header ``lost`` is non-zero
   * - 7
     - no measurement
     - the fit does not count (coast groups included)
   * - 8
     - start
     - header ``start``
   * - 9
     - dropped before
     - set by ``bg_host``, 0 here
   * - 10
     - adaptive
     - header ``adaptive`` (0 without the E channel)
   * - 11
     - fallback
     - header ``fallback`` (0 without the E channel)
   * - 12
     - signature switch
     - header ``sig_switch`` (0 without the E channel)
   * - 13 to 15
     - 0
     - never

Each slot has a time-step bit, reset to 0 and set in every cycle in which
``tb_event_i`` is high. A record reports its slot's bit as it stood at the
start of the record's cycle, and clears it unless ``tb_event_i`` is high in
that cycle. So a record flags every event seen since the slot's previous
record.

Latency and throughput
----------------------

The point pipeline accepts one beat per cycle and adds no bubble between
groups. Each divider takes 18 cycles per group. The refit stage works on one
group for 23 cycles (the shift, 16 reads, the products and the two halves of
the accumulation, the hand-over to the second divider), which sets the pace,
and the group pipeline (12 stages) holds one group at a time, which that pace
never lets it notice. So groups that arrive back to back leave at one per 23
cycles, and ``grp_ready_o`` falls at a group's first beat while four groups
are between that point and the group pipeline. From the cycle in which a
group's last beat is accepted to the cycle in which its update is valid and its
record is out, an idle unit takes exactly 83 cycles: 11 in the point pipeline,
2 through the dot-product FIFO and the operand register, 18 in the first
divider, 22 in the refit stage, 18 in the second divider and 12 in the group
pipeline.

The dot products are accumulated in two halves of 26 bits, one stage apart,
so that no carry runs the full 52 bits in one cycle, and the sample period's
product is formed from two partial products in separate stages. Synthesis of
``bg_ecd`` alone at the slow corner then meets 3,125 ps by its estimate of
the layout. Synthesis trades the spare time for area by building the products
small, so only a few picoseconds are left over, and the latest paths are the
32 by 16 products of the projection and of the refit stage. By a guess that
leaves out the loads, a build for speed would have about 1.5 ns to spare.

``bg_track`` sends a group at most every 180 cycles or so, so ``bg_ecd`` never
holds it back. For 32 slots whose groups end together, our share of the chain
to ``bg_sched`` is these 83 cycles after ``bg_track``'s last group, well inside
the 20,000-cycle budget. Even 32 groups arriving back to back leave within
32 * 23 + 83 cycles of the first beat.

The update FIFO holds four updates. A group enters the group pipeline only
when the updates not yet taken by ``bg_sched`` (in the pipeline or the FIFO)
number fewer than four, so updates are never lost and records still leave in
group order, each exactly once. A stalled ``bg_sched`` eventually stops
``grp_ready_o``.

Reset
-----

The slot state (44 bits per slot) and the two settings words (32 bits each
per slot) sit in three library two-port RAMs of 32 words, which are small
enough to be flop arrays. The points kept for the second pass (four groups of 16
words of 32 bits) are flops as well.

Reset empties every FIFO and pipeline, so groups in flight give neither
update nor record, and an update still waiting in the update FIFO (whose
record has already left) is lost with it. After reset the unit drops beats until it sees a beat with
``point`` 0, so the rest of a group cut by the reset is ignored. Reset clears
the slots' initialised bits and time-step bits. The slot state, the
settings and the kept points are memories and are not cleared (the row
pointers of the kept points are). A slot's state is initialised at
its first group after reset whether or not the header has ``start``.

Verification
------------

The tests in ``dv/ecd`` drive the unit with groups made by a pulse generator
(random amplitude, delay, carrier phase, ``sub`` and noise), with pure noise,
with random full-scale points and with coast groups. The generator's in-phase
shape is the standard pulse ``s(t) = r^2 exp(2 (1 - r))`` with
``r = (t + 30) / 65`` (zero for ``t <= -30``), and the testbench computes plain
least-squares weights from it, for points 3 to 12 in ``ecd_slip``,
``ecd_range`` and ``ecd_burst`` and for points 1 to 8 (or random weights) in
the others. A C++ model written
from this section computes every record and update, and the testbench
compares them bit for bit, the time-step flag included. Every test builds the
unit in the configuration the runner is given, so the suite runs on both the
default and the reduced build, and ``ecd_reduced`` runs on the reduced build
only.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - test
     - what it checks
   * - ``ecd_rand``
     - 1,040 groups over 32 slots with random settings, weights, notch
       delays in the header, pulse delays from -16 to +16 samples, DIV and
       increment (saturating values included), beat gaps, update
       backpressure, time-base events, start bits and coast groups (with and
       without points), random adaptive and fallback bits in the header
       (record flags 10 and 11, which stay 0 in the reduced build), signature
       switches in about one group in eight with random steps and the
       extremes -32,768 and 32,767 (flag 12 and the filter shift, clamped
       where the step takes the filter past its width), the SNR
       gate on about half the slots with random
       thresholds; every shift from -3 to 3 at least five times; 60
       groups built so that every rounding step lands on its half-way point,
       and 8 whose first delay lies exactly half a point from a whole point or
       beyond the clamp; 200 groups on gated slots with frequent start bits,
       one to three pulses, coast groups and header SNRs of 0 or about the
       threshold, so that the SNR estimate is often still empty (at least 5
       groups must be held by that alone); then a 2,000-cycle update stall
       that must stop the input without losing anything
   * - ``ecd_slip``
     - a pulse delay drifting from -1 to 12.8 samples: exactly one slip, in
       the group where the filtered ECD first leaves the band, the cycle field
       at 1 from then on, the filter moved by one cycle in the same record;
       then coast groups that hold everything, a start bit that clears
       the cycle, and one group replayed with the expected ECD set so that
       the distance lies exactly on the band edges, one unit beyond them and
       on the rounding steps between one and two cycles on both sides; then
       a settled slot whose signature switch of -10,923 (60 degrees) moves
       ``G`` 1.67 samples later: the record of the switch carries flag 12 and
       the ECD moved by about -6,667, and the next 12 records stay within 500
       of it with no slip
   * - ``ecd_range``
     - noise-free delays from -15 to +15 samples in steps of 0.5, read from
       the envelope TOA, must rise with the delay and lie within 0.6 samples
       of it (the generator's pulse has a kink where it starts, and the
       alignment interpolates linearly, so the far ends read up to 0.5
       short); a slot one cycle early and one cycle late (delays +10.3 and
       -9.7 with noise) must slip once by the right cycle at the first
       settled group and then read the residual; a coast group and a
       time-base step after the correction change neither the filter nor the
       cycle, the step is flagged once, and a start bit clears both; the SNR
       gate: a header SNR exactly on ``SMIN * 128`` counts, one step below
       does not, and 12 groups below it leave filter and cycle alone, while
       the same groups count with ``SG`` 0; an empty SNR estimate (header 0 dB):
       groups of one pulse and coast groups do not count and leave it empty,
       the first group of two pulses counts, a start bit and a reset empty it
       again, and with ``SG`` 0 a group of one pulse counts
   * - ``ecd_notch``
     - pairs of equal groups without and with notch delays in the header for
       several ``NW`` and ``NS`` (0, 7, 21, 32, -11 and the extremes -64 and
       63): the ECD and the envelope TOA move by ``NS / 32`` of the weighted
       group delay, a phase delay alone leaves them in place, the carrier TOA
       does not move, and the notch flag follows the delays; in the reduced
       build neither the ECD nor the flag moves
   * - ``ecd_reset``
     - resets inside a group (whose remaining beats must be dropped) and
       with groups in flight, slots starting over afterwards
   * - ``ecd_burst``
     - the latency of a lone group, and 32 groups back to back leaving at
       the pace given above
   * - ``ecd_reduced``
     - the reduced build ignores the notch delays

``dv/ecd/ecd_float.py`` is the floating-point study behind the recommended
settings, and ``ecd_notch_fit`` (``dv/ecd/ecd_notch_fit.py``) the one behind
the notch shares (Notch correction), which the suite runs on the default
build. Neither is a test of the RTL.

Planted faults on a copy of the RTL were each caught: the shift held at 0
(``ecd_range``), the rounding constant of the shift (``ecd_rand``, by the
half-point groups), the upper clamp of the moved index, the low-half carry of
the accumulation and the overflow shift (``ecd_rand``), the shift's weight in
the delay (``ecd_range``), the notch delays taken as 0 (``ecd_notch``), the
notch share read as unsigned or scaled by 1/16 instead of 1/32
(``ecd_notch``, ``ecd_rand``), the SNR gate held open or its compare made
strict (``ecd_range``), the gate opened without an SNR estimate
(``ecd_range``, ``ecd_rand``), a coast group or a group of one pulse taken as
filling the estimate (``ecd_range``), the estimate bit never written back
(``ecd_range``, ``ecd_rand``), and the switch shift applied with the wrong
sign (``ecd_rand``, ``ecd_slip``).
