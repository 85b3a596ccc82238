Envelope-to-cycle difference (bg_ecd)
=====================================

``bg_ecd`` takes each group result from ``bg_track``, measures where the
pulse envelope lies against the tracked carrier, and decides whether the slot
tracks the right carrier cycle. For every group it projects the 16 combined
points onto the group's carrier phase, moves them onto the tracking point by
the group's sub-sample offset, fits the leading edge with two software weight
vectors, and divides the two dot products to get the envelope delay. After the
notch correction the delay becomes the ECD, which a per-slot filter averages.
When the filtered ECD strays more than half a carrier cycle plus a hysteresis
from the expected ECD, the slot is moved by whole carrier cycles. Every group
gives one update to ``bg_sched`` and one group record to ``bg_host``.

The unit is three pipelines joined by small FIFOs. The point pipeline takes
one beat per cycle and ends in the two dot products. The divider stage holds
one library divider. The group pipeline reads the slot's state, runs the
correction, the filter and the cycle choice, writes the state back and sends
the update and the record.

Ports
-----

.. code-block:: systemverilog

   module bg_ecd #(
       parameter bg_pkg::bg_cfg_t CFG = bg_pkg::BG_CFG_DEFAULT,
       parameter type grp_t   = bg_pkg::bg_grp_t,
       parameter type cfgbc_t = bg_pkg::bg_cfgbc_t,
       parameter type glb_t   = bg_pkg::bg_glb_t,
       parameter type notch_t = bg_pkg::bg_notch_dly_t,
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
       input  notch_t      notch_i,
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
       on 15, the same header on every beat
   * - ``cfg_*``
     - in
     - config broadcast; words 13 (``ECD``) and 14 (``ECD_EXP``) are kept,
       others ignored; ``cfg_ready_o`` is 1 from the first clock edge after
       reset is released
   * - ``glb_i``
     - in
     - level: ``div`` (DIV) and ``ecd_w`` (``ECD_W0``, ``ECD_W1``)
   * - ``notch_i``
     - in
     - level: notch phase and group delays of both loops, 2^-16 samples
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

``ECD_EXP`` (shadow word 14) holds the expected ECD ``E`` in [15:0], signed,
in 0.25 ns. Bits [31:16] are ignored.

A reasonable start for a standard pulse is ``K`` 4 (16 groups), ``EN`` 1,
``NW`` 8 (both loops alike), ``AMIN`` a little above the noise of ``a`` and
``HYST`` 4,000 (1 us).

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
       ``u = sub[31:16]`` is used
   * - ``phase_err``
     - ``e``, signed 2^-32 turns: the carrier of this group came
       ``delta = 10 e`` 2^-32 samples after ``G`` (the carrier residual)
   * - ``g``
     - ``G``; its fraction ``g.frac`` (2^-32 samples) and ``g.n[15:0]``
   * - ``phase_step``, ``rate``
     - passed to ``bg_sched`` unchanged
   * - ``ts``
     - group time (``sec[31:0]``, ``ns``)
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
to 14, and ``x[15] = y[15]``.

Without this step the fit would see the envelope up to 4 samples off its
linearisation point, and its bias would change with ``sub``.

Dot products
~~~~~~~~~~~~

With ``W0[j] = ecd_w[0][j]`` and ``W1[j] = ecd_w[1][j]`` (signed 16 bits):

``a = sum W0[j] x[j]`` and ``b = sum W1[j] x[j]``, exact, 52-bit signed.

The weights are read when the point ``x[j]`` meets them, so software changes
them only while no group is in flight.

Fit weights
~~~~~~~~~~~

The weights are a least-squares fit of amplitude and delay to the linearised
leading edge. Let ``e(t)`` be the complex baseband envelope of the expected
pulse as it leaves the front end, that is after its CIC and FIR filters and
referred to their fixed delay, ``t`` in samples from its tracking point, and
``h`` the slot's template. Weights computed from the raw envelope instead
leave a bias (about 78 ns on the standard pulse in the reference model's ECD
test, against 16 ns with the filtered envelope). The expected correlation ``t`` samples from the tracking point is

``R(t) = sum over i < NTAPS of h[i] e(4 i - TRACK_PT + t)``

and the fitted shape is ``s(t) = Re(R(t) conj(R(0))) / |R(0)|``, which is
``R`` itself for a real template. A pulse of amplitude ``A`` that arrives
``tau`` samples late gives ``x[j] = A s(t_j - tau) ~ A s_j - A tau d_j`` with
``t_j = 4 (j - 8)``, ``s_j = s(t_j)`` and ``d_j = s'(t_j)``.

Software picks the fitted points ``J`` (the leading edge, for example the
points from the pulse start to a little before the envelope peak, where the
sky wave has not yet arrived), forms the ``|J|`` by 2 matrix
``M = [s_j, -d_j]`` over ``J`` and ``L = (M^T M)^-1 M^T``. Then

``W0[j] = round(K0 * L[0][j])`` and ``W1[j] = round(K0 * L[1][j] / 64)``

for ``j`` in ``J``, and 0 elsewhere. ``K0`` is any positive scale that keeps
every weight within +-32,767 (the largest such power of two wastes little).
So ``a ~ K0 A`` and ``b ~ K0 A tau / 64``, and the delay is

``tau = 64 b / a`` samples.

For example, the testbench models the in-phase correlation as the standard
pulse ``s(t) = r^2 exp(2 (1 - r))`` with ``r = (t + 30) / 65`` (zero for
``t <= -30``), so the pulse starts 30 samples before the tracking point and
peaks 35 samples after it. Fitting points 1 to 8 (``t`` from -28 to 0) gives
``K0 = 2^14`` and

.. list-table::
   :header-rows: 1

   * - j
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - ``W0``
     - -6418
     - -13261
     - -13995
     - -10458
     - -4082
     - 4024
     - 13021
     - 22278
   * - ``W1``
     - -1882
     - -4067
     - -4627
     - -4038
     - -2668
     - -807
     - 1327
     - 3568

with every other weight 0.

The fit is linear in ``tau`` only near zero, which is where a slot on the
right cycle sits. Further out the leading edge's curvature compresses late
delays and stretches early ones. With the standard pulse ``t^2 exp(-2t/65)``
starting 30 samples before the tracking point and points 1 to 8 fitted (the
weights of the testbench), a delay of +10 samples reads as +6.4 and one of -9
as -13.8, while -1 to +1 read within 0.2 samples of the truth. A whole-cycle
error is therefore still seen beyond half a cycle, but with little margin on
the late side, so ``HYST`` should stay below about 4,000 (1 us) for that
template.

Divider stage
-------------

Each group makes one request to the library divider (``NUM_W`` 52,
``DEN_W`` 51, ``QUO_W`` 16, ``FRAC_W`` 18) with ``num = |b|`` and
``den = a`` when ``a > 0``, else ``den = 0``:

``qd = floor(|b| * 2^18 / a)``, valid when ``qd < 2^16``.

``tau12 = qd`` when ``b >= 0`` and ``-qd`` otherwise is the delay in 2^-12
samples (``64 * 2^-18``), and ``|tau| < 16`` samples. The fit *counts* when
all of these hold:

* the group is not coast;
* ``a > 0`` and ``floor(log2 a) >= AMIN``;
* the quotient did not overflow (``4 |b| < a``).

A group whose fit does not count is handled like a coast group by the filter
and the cycle choice, and its record has the no-measurement flag.

Group pipeline
--------------

Notch correction
~~~~~~~~~~~~~~~~

``bg_track`` has removed the notch phase delay from the carrier of each loop,
so ``G`` and the carrier TOA need nothing more. The envelope still lags by the
group delay minus the phase delay. We weight the two loops with ``NW``, which
software sets from the bearing weights (for example
``16 |w0|^2 / (|w0|^2 + |w1|^2)``, or 8 when both loops count alike):

``D_l = group_delay_l - phase_delay_l`` (33-bit signed, 2^-16 samples)

``Dw = floor((NW' * D_0 + (16 - NW') * D_1) / 16)`` with ``NW' = min(NW, 16)``.

``Dw`` is 0 when ``CFG.notch_en`` is 0. ``notch_i`` is sampled when the group
enters the group pipeline, so a testbench changes it only between groups.

ECD measurement
~~~~~~~~~~~~~~~

In 2^-16 samples:

``dc = rnd(10 e, 16)`` (carrier residual) and
``v = 16 tau12 - Dw - dc`` (envelope minus carrier, corrected)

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

``f2 = f1 - 40000 * 256 * k`` and ``cyc2 = (cyc + k) mod 256``,

and the state ``(f2, n1, cyc2)`` is written back. A positive ``k`` means the
tracked carrier was ``k`` cycles early, and ``bg_sched`` moves ``G`` by
``10 k`` samples later, which lowers the next measurements by
``40000 k``. The filter is moved by the same amount in the same group, and
the slip flag is set exactly when ``k`` is non-zero. The filtered ECD that is
reported is ``ecd = clamp(floor(f2 / 256), -32768, 32767)``.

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

``et = clamp(gf + 16 tau12 - Dw, -2^23, 2^23 - 1)`` when the fit counts,
otherwise ``et = ct``

and the record fields in 2^-8 ns after the group time are

``CTOA = rnd(ct * P, 24)`` and ``ETOA = rnd(et * P, 24)``.

Both fit in 32 signed bits, because ``|et|`` is at most 2^23 and ``P`` below
2^32 (``et = -2^23`` at the largest period gives -2,147,483,647).

Update and record
-----------------

The update carries ``slot``, ``seq``, ``phase_step`` and ``rate`` from the
header and ``cycle_shift = k``. A coast group thus sends ``bg_track``'s zero
step, its held rate and no shift.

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
     - ``CFG.notch_en`` is 1 and one of the four notch delays is non-zero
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
   * - 9 to 15
     - 0
     - bit 9 is set by ``bg_host``

Each slot has a time-step bit, reset to 0 and set in every cycle in which
``tb_event_i`` is high. A record reports its slot's bit as it stood at the
start of the record's cycle, and clears it unless ``tb_event_i`` is high in
that cycle. So a record flags every event seen since the slot's previous
record.

Latency and throughput
----------------------

The point pipeline accepts one beat per cycle and adds no bubble between
groups. The divider accepts a group every 17 cycles, and the group pipeline
(12 stages) holds one group at a time, which the divider's pace never lets it
notice. So groups that arrive back to back leave at one per 17 cycles, and
``grp_ready_o`` falls at a group's first beat while four groups are between
that point and the group pipeline. From the cycle in which a group's last beat
is accepted to the cycle in which its update is valid and its record is out,
an idle unit takes exactly 42 cycles: 10 in the point pipeline, 2 through the
dot-product FIFO and the operand register, 18 in the divider and 12 in the
group pipeline.

``bg_track`` sends a group at most every 180 cycles or so, so ``bg_ecd`` never
holds it back. For 32 slots whose groups end together, our share of the chain
to ``bg_sched`` is these 42 cycles after ``bg_track``'s last group (which
leaves 5,640 cycles after the last window in ``bg_track``'s own burst test),
well inside the 20,000-cycle budget. Even 32 groups arriving back to back
leave within 32 * 17 + 42 cycles of the first beat.

The update FIFO holds four updates. A group enters the group pipeline only
when the updates not yet taken by ``bg_sched`` (in the pipeline or the FIFO)
number fewer than four, so updates are never lost and records still leave in
group order, each exactly once. A stalled ``bg_sched`` eventually stops
``grp_ready_o``.

Reset
-----

The slot state (43 bits per slot) and the two settings words (32 and 16 bits
kept per slot) sit in three library two-port RAMs of 32 words, which are small
enough to be flop arrays.

Reset empties every FIFO and pipeline, so groups in flight give neither
update nor record, and an update still waiting in the update FIFO (whose
record has already left) is lost with it. After reset the unit drops beats until it sees a beat with
``point`` 0, so the rest of a group cut by the reset is ignored. Reset clears
the slots' initialised bits and time-step bits. The slot state and the
settings are memories and are not cleared. A slot's state is initialised at
its first group after reset whether or not the header has ``start``.

Verification
------------

The tests in ``dv/ecd`` drive the unit with groups made by a pulse generator
(the pulse shape above, random amplitude, delay, carrier phase, ``sub`` and
noise), with pure noise, with random full-scale points and with coast groups.
A C++ model written from this section computes every record and update, and
the testbench compares them bit for bit, the time-step flag included.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - test
     - what it checks
   * - ``ecd_rand``
     - 1,032 groups over 32 slots with random settings, weights, notch
       delays, DIV and increment (saturating values included), beat gaps,
       update backpressure, time-base events, start bits and coast groups
       (with and without points); 60 groups built so that every rounding step
       lands on its half-way point; then a 2,000-cycle update stall that must
       stop the input without losing anything
   * - ``ecd_slip``
     - a pulse delay drifting from -1 to 12.8 samples: exactly one slip, in
       the group where the filtered ECD first leaves the band, the cycle field
       at 1 from then on, the filter moved by one cycle in the same record;
       then coast groups that hold everything, a start bit that clears
       the cycle, and one group replayed with the expected ECD set so that
       the distance lies exactly on the band edges, one unit beyond them and
       on the rounding steps between one and two cycles on both sides
   * - ``ecd_notch``
     - pairs of equal groups without and with notch delays for several
       ``NW``: the ECD moves by the weighted excess, the carrier TOA does not,
       the notch flag follows the delays
   * - ``ecd_reset``
     - resets inside a group (whose remaining beats must be dropped) and
       with groups in flight, slots starting over afterwards
   * - ``ecd_burst``
     - the 42-cycle latency of a lone group, and 32 groups back to back
       leaving at one per 17 cycles
   * - ``ecd_reduced``
     - the reduced build ignores the notch delays

Planted faults on a copy of the RTL (rounding constants of the projection and
the interpolation, the filter gain, the settling compare, the band and
rounding compares of the cycle choice, the coast check and the time-step
clear) each made at least one of these tests fail.
