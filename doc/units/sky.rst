Sky-wave estimation (bg_sky)
============================

.. note::

   This is the specification of a unit that is not yet in the RTL. The
   registers, the shadow word and the record below are proposals of this
   section. The interface specification does not list them yet, and they
   change there first if the two disagree.

``bg_sky`` estimates, for every slot with its SKY bit set, the sky wave that
follows the ground wave: its delay after the ground wave, its power against
the ground wave and its carrier phase against the ground wave. For every
tracked pulse of the slot the correlator returns 48 consecutive 250 kHz
samples per channel around the leading edge, and ``bg_track`` combines the
channels as it does for the delay points. We turn each pulse back by the
group's predicted carrier phase, move it onto the tracking point's grid and
add it into the slot's period accumulator. After ``2^S`` locked groups the
accumulator holds a clean copy of the pulse as received, ground and sky wave
together. An engine then deconvolves it with a matrix ``G`` that software
computes from the pulse shape, finds the ground and the sky wave as local
maxima of the result and sends one sky record per period.

Software refines the record against a noise-free model of the engine, which
takes out the bias of the overlapping responses, and uses it to tell the ECD
fit where the sky wave is. The ECD weights become eight sets, and a slot
names the set it uses. With every SKY bit clear and every slot on set 0, all
records and registers are those of release 1.1.

The unit exists when ``CFG.sky_en`` is 1 (the default build). The reduced
build leaves it out, together with weight sets 1 to 7.

Structure
---------

The unit has three parts, each a module of its own:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - module
     - job
   * - ``bg_sky_acc``
     - per-slot period bookkeeping, rotation, alignment and accumulation
       into the double-banked accumulators; queues finished banks
   * - ``bg_sky_engine``
     - normalization, ``h = G r``, tap powers, noise floor, the local-maximum
       rules, interpolation, phase and the record
   * - ``bg_sky_gram``
     - the two ``G`` banks and their host port

Ports
-----

The struct types are type parameters with ``bg_pkg`` defaults. ``CFG`` is
the configuration parameter (``sky_en``, ``num_slots``).

.. list-table::
   :header-rows: 1
   :widths: 26 6 20 48

   * - port
     - dir
     - type
     - use
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - core clock, asynchronous active-low reset
   * - ``smp_i``, ``smp_valid_i``, ``smp_ready_o``
     - in
     - ``bg_sky_smp_t``
     - combined sky samples from ``bg_track``, 48 beats per pulse
   * - ``grec_i``, ``grec_valid_i``
     - in
     - ``bg_rec_t``
     - group records of ``bg_ecd`` as they go to ``bg_host`` (watched, no
       ready)
   * - ``cfg_i``, ``cfg_valid_i``, ``cfg_ready_o``
     - in
     - ``bg_cfgbc_t``
     - config broadcast; the ``SKY`` word and the commit's ``restart`` mark
       are used
   * - ``glb_i``
     - in
     - ``bg_glb_t``
     - levels: the ``SKY_*`` global registers
   * - ``g_req_i``, ``g_req_valid_i``, ``g_req_ready_o``
     - in
     - ``bg_sky_greq_t``
     - host access to the ``G`` banks
   * - ``g_rsp_o``, ``g_rsp_valid_o``
     - out
     - ``bg_sky_grsp_t``
     - read data, one cycle after the request's handshake
   * - ``rec_o``, ``rec_valid_o``, ``rec_ready_i``
     - out
     - ``bg_rec_t``
     - sky records to ``bg_host``
   * - ``stat_o``, ``stat_valid_o``
     - out
     - ``bg_sky_stat_t``
     - newest result of a slot, with every record, for its status words
   * - ``evt_o``
     - out
     - ``bg_sky_evt_t``
     - one-cycle pulse with the slot when its found or leading-edge flag
       changes; period dropped
   * - ``eng_o``
     - out
     - ``bg_sky_eng_t``
     - level: engine busy, ``G`` bank in use, queue entries

Every ready and valid output is 0 during reset.

``bg_sky_smp_t`` carries ``slot``, ``seq`` and ``parity`` of the group,
``pulse``, ``k`` (0 to 47) with ``last`` on 47, ``phase`` (the group's
predicted carrier phase ``phi(G)``, 2^-32 turns), ``sub`` of the window,
``sat`` (the correlator's sample was at full scale in a channel) and the
combined sample ``re``, ``im`` (22-bit signed each). ``bg_track`` forms the
sample exactly as a combined point (notch rotation, pulse alignment, bearing
weights), with the correlator's 16-bit sample in place of the scaled
correlation.

Samples
-------

The correlator's sample pass returns samples ``m0 + SKY_OFS`` to
``m0 + SKY_OFS + 47`` of the window, where ``m0`` is the window start of the
interface specification. The ground wave's envelope starts about 8 + ``sub``
samples of 4 us after ``m0`` (exactly there with ``TRACK_PT`` 30 and an ECD
of 0), so with ``SKY_OFS`` 0 the samples cover 32 us ahead of the ground
wave's start to 156 us after it. ``SKY_OFS`` is 0 to 31, so the samples always
lie inside the window's 79.

Accumulation
------------

Per beat, with ``T`` the quarter-wave table of the ECD section and
``q = rnd(-phase, 24) mod 256``:

1. Rotation. ``z = (re, im) * (cs[q], sn[q])``, complex, each part
   ``rnd(x, 15)`` of the exact sum, 23-bit signed.
2. Alignment. With ``u = sub[31:16]``, sample ``k`` is moved toward sample
   ``k + 1``: ``x[k] = z[k] + floor(((z[k+1] - z[k]) * u + 2^15) / 2^16)``
   for ``k`` 0 to 46, and ``x[47]`` is extrapolated with the step of samples
   46 and 47, as ``bg_ecd`` does with point 15, and saturated to 24 bits
   per part. Beat ``k`` leaves the alignment when beat ``k + 1`` has
   arrived.
3. Accumulation. ``acc[s][b][k] = x[k]`` for the first pulse of a period and
   ``acc[s][b][k] + x[k]`` after it, 40-bit signed per part, where ``b`` is
   the slot's fill bank. No overflow can occur, because a period has at
   most 2^16 pulses of at most 2^23.

After the alignment, sample ``k`` lies ``4 (k + SKY_OFS - 8)`` samples after
the template's tap 0, whatever ``sub`` and ``m0`` are, so pulses of different
groups add on one grid even when the window start moves by a sample.

A group's pulses are accumulated when the slot has SKY set and its last group
record had lock set. The group counts when its own record arrives with lock
set, and the period ends with the record of its ``2^S``-th counted group.
The period restarts, with no record, when any of these arrives for the slot:

* a group record without lock, with slip, with start, or marking a
  signature switch of a NULL slot;
* a commit with ``restart`` marked (``bg_host`` marks a commit that changes
  words 1 to 8 of the slot or its ``SKY``, ``S`` or ``SKY_OFS``), and a
  commit that disables the slot;
* a pulse of a new group before the record of the slot's previous accumulated
  group (a late group update).

A time-base step and a change of ``GBANK`` or ``ESET`` do not restart it. A
restart clears the slot's group count, so the next accumulated pulse writes.

Double banks and the queue
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each slot has two banks of 48 complex sums. At a period end the fill bank is
handed to the engine and the other bank becomes the fill bank. The queue
entry holds the slot, the bank, the ``G`` bank named by the slot's ``GBANK``
at that moment, the group count, the sequence, parity and time of the last
group and the saturation flag. The queue has one entry per slot at most, so
it is 32 deep. If a slot's period ends while its previous entry is still
queued, the finished period is dropped (``SKY_DROP`` counts it), and its bank
stays the fill bank. With the engine's pace below this cannot happen while
``S`` is at least 4.

The accumulators are one ``bg_ram_tp`` of 3,072 words of 80 bits (32 slots,
two banks, 48 samples), 245,760 bits. The accumulation's read-modify-write
owns the read port while beats flow, and the engine reads in the gaps. A
pulse's 48 beats write 48 different words, and two pulses of one slot are a
window apart, so the read-modify-write needs no bypass.

Engine
------

The engine takes one queue entry at a time.

Normalization. It reads the bank once to find
``m = max |acc|`` over the 96 parts, and then again to form
``r[k] = rnd(acc[k], sr)`` with ``sr`` the smallest shift such that
``m < 2^(14 + sr)`` (``r = acc`` when ``sr`` is 0), so every part of ``r``
fits 16 bits. The noise floor is
formed on the second pass from the first ``2^NFS`` samples:
``fl = (sum over k < 2^NFS of re^2 + im^2) >> NFS``.

Deconvolution. ``h[i] = sum over k of G[i][k] r[k]`` for ``i`` below the
bank's ``NT`` rows, separately for the real and imaginary parts, exact
(36-bit signed). ``G`` is 16-bit signed. Two multipliers take the real and
the imaginary product of one coefficient per cycle, with multiply and
accumulate in separate stages, so a bank of 32 rows takes 1,536 cycles.

Powers. With ``sh`` the smallest shift such that every part of every ``h[i]``
is below ``2^(14 + sh)`` in magnitude, ``h16[i] = rnd(h[i], sh)`` (``h``
itself when ``sh`` is 0) and
``p[i] = h16_re^2 + h16_im^2`` (30-bit unsigned). The powers are kept in
registers, and the scan below reads them one per cycle.

Local maxima. Tap ``i`` (1 to ``NT - 2``) is a local maximum when
``p[i] >= p[i-1]`` and ``p[i] >= p[i+1]``. With ``pmax`` the largest power:

* The ground wave is the first local maximum ``g`` with
  ``256 p[g] >= GFRAC * pmax``. Without one, the record has the no-ground
  flag and no estimate.
* The sky wave is the strongest local maximum ``s`` with ``s >= g + DIST``
  (the first of equal ones). It is found when
  ``65536 p[s] >= SFRAC * p[g]`` and
  ``16 p[s] 2^(2 sh) >= NM * 2^NE * fl``. Both comparisons are exact.

Interpolation. At a local maximum ``i`` with ``a = p[i-1]``, ``b = p[i]``,
``c = p[i+1]`` and ``den = 2 (2b - a - c)``, the library divider
(``FRAC_W`` 8) gives ``d = floor(|c - a| * 2^8 / den)``, signed like
``c - a``, which is the offset of the parabola's vertex toward tap ``i + 1``
in 2^-8 taps, from -128 to 128. A ``den`` of 0 gives ``d = 0``. The
interpolated power is ``P = b + floor((c - a) * d / 2^10)``.

Delays, in 2^-8 samples, with the bank's grid ``FIRST`` and ``TSTEP``:

``ground = FIRST + g * TSTEP + rnd(dg * TSTEP, 8)``

``sky = (s - g) * TSTEP + rnd((ds - dg) * TSTEP, 8)``

Ratio. The library divider gives ``floor(Ps * 2^12 / Pg)``, saturated to
16 bits.

Phase. The library CORDIC (vectoring, 16-bit angle) gives the angles of
``h16[g]`` and ``h16[s]``, and the relative phase is their difference modulo
2^16, in 2^-16 turns. It is the phase of the sky wave's baseband against the
ground wave's. The synthesizer's sky-wave phase ``psi`` at delay ``D``
samples shows as ``psi - 2 pi D / 10``.

The leading-edge flag is set when the sky wave is found and ``sky < EDGE``.

An entry takes about 1,850 cycles: two reads of the bank (about 110 cycles),
1,536 products, 32 power products, the scan, three divisions of about 25
cycles and two CORDIC runs. 32 entries thus finish in under 60,000 cycles,
200 us at 320 MHz, while the shortest period (16 groups) lasts more than
0.6 s.

The ``G`` banks
~~~~~~~~~~~~~~~

Each bank holds 32 rows of 48 coefficients (1,536 words of 16 bits), and the
two banks are one ``bg_ram_tp`` of 3,072 words. The host port and the engine
share the RAM (the host's write uses the write port, and its read waits for a
free read cycle of the engine). Each bank has its tap grid in ``SKY_GRID``
and its row count in ``SKY_ROWS``.

A write to a bank's coefficients, grid or row count while the engine works on
an entry of that bank (from its first product to its record) takes effect at
once. The engine then marks the entry: its record
has the ``G`` written flag, found 0 and no estimate, and the slot's status
and its events stay as they were. ``SKY_ENGINE`` shows the bank in use, so
software that rewrites a bank can wait until no slot names it and the engine
is not using it.

Records and status
------------------

Every queue entry gives one sky record (type 0x03). The period ends with the
slot's group record of its last group on ``grec_i``, so the sky record
always follows that record in the ring.

.. list-table::
   :header-rows: 1
   :widths: 12 15 73

   * - beat
     - bits
     - sky record field
   * - 0
     - [7:0]
     - type, 0x03
   * - 0
     - [12:8]
     - slot
   * - 0
     - [13]
     - parity of the period's last group
   * - 0
     - [31:16]
     - sequence of the period's last group
   * - 0
     - [47:32]
     - flags: [0] found, [1] inside the leading edge, [2] saturated,
       [3] ``G`` bank, [4] no ground wave, [5] ``G`` written during the
       computation, [9] a record was dropped before this one
   * - 0
     - [63:48]
     - groups in the period
   * - 1
     - [31:0], [63:32]
     - time of the period's last group, nanoseconds and seconds [31:0]
   * - 2
     - [15:0]
     - ground-wave delay after the tracking point, signed 2^-8 samples
   * - 2
     - [31:16]
     - sky delay after the ground wave, unsigned 2^-8 samples (0 when not
       found)
   * - 2
     - [47:32]
     - sky-to-ground power ratio, unsigned 2^-12
   * - 2
     - [63:48]
     - relative phase, 2^-16 turns
   * - 3
     - [15:0], [21:16]
     - noise floor ``F`` and its exponent ``E``: the floor samples' mean
       power in the period's sums is ``F * 2^E``, with ``F = fl >> e``
       for the smallest ``e`` that leaves ``F`` below 2^16 and
       ``E = 2 sr + e``
   * - 3
     - [28:24], [36:32]
     - taps ``g`` and ``s``

Other bits are 0. Saturated means that a sample of the period came from a
full-scale correlator sample. With the no-ground or the ``G`` written flag,
beats 2 and 3 are 0.

The status words of slot ``s`` hold the fields of its newest record that
has neither of those flags. The event fires when found or inside the leading
edge differs from the slot's previous status (after reset, from 0).

Registers
---------

The proposed addresses lie in blocks that the register map leaves free.

.. list-table:: Global registers (``SKY_*``, reset 0 unless given)
   :header-rows: 1
   :widths: 14 18 8 60

   * - offset
     - name
     - access
     - fields
   * - 0xA00
     - ``SKY_RULE``
     - RW
     - [4:0] ``DIST`` taps, [9:8] ``NFS``, [23:16] ``GFRAC`` in 2^-8
   * - 0xA04
     - ``SKY_SFRAC``
     - RW
     - [15:0] ``SFRAC`` in 2^-16
   * - 0xA08
     - ``SKY_NOISE``
     - RW
     - [15:0] ``NM`` in 2^-4, [21:16] ``NE``
   * - 0xA0C
     - ``SKY_EDGE``
     - RW
     - [15:0] ``EDGE``, 2^-8 samples
   * - 0xA10 + 4b
     - ``SKY_GRID[b]``
     - RW
     - bank ``b``: [15:0] ``FIRST``, signed 2^-8 samples after the tracking
       point; [31:16] ``TSTEP``, 2^-8 samples
   * - 0xA18
     - ``SKY_ROWS``
     - RW
     - [5:0] ``NT`` of bank 0, [13:8] of bank 1 (3 to 32; other values act
       as 32)
   * - 0xA20
     - ``SKY_ENGINE``
     - RO
     - [0] busy, [1] bank in use, [13:8] queue entries
   * - 0xA24
     - ``SKY_DROP``
     - RO, write clears
     - periods dropped
   * - 0xA28
     - ``SKY_EVENT``
     - W1C
     - per slot: found or leading-edge flag changed
   * - 0xA2C
     - ``SKY_MASK``
     - RW
     - per slot: the event raises ``IRQ_STATUS`` bit 13 (SKY)
   * - 0x6000 + 0x1000b + 0x80i + 4j
     - ``SKY_G[b][i]``
     - RW
     - bank ``b``, row ``i``: [15:0] column ``2j``, [31:16] column
       ``2j + 1``, ``j`` 0 to 23
   * - 0xB00 + 0x80(n-1) + 4j
     - ``ECD_W0[n][j]``
     - RW
     - weight set ``n`` (1 to 7), first weight of delay point ``j``
   * - 0xB40 + 0x80(n-1) + 4j
     - ``ECD_W1[n][j]``
     - RW
     - second weight

Set 0 stays at ``ECD_W0`` and ``ECD_W1`` (0x800, 0x840).

.. list-table:: ``SKY`` shadow word of slot ``s`` (0x3080 + 4s, reset 0)
   :header-rows: 1
   :widths: 12 14 74

   * - bits
     - field
     - meaning
   * - [0]
     - ``SKY``
     - sky estimation on
   * - [4:1]
     - ``S``
     - period of ``2^S`` groups, 4 to 12
   * - [12:8]
     - ``SKY_OFS``
     - first sample after the window start, 0 to 31
   * - [13]
     - ``GBANK``
     - ``G`` bank
   * - [18:16]
     - ``ESET``
     - ECD weight set, also with ``SKY`` clear

The word is a shadow word like ``WEIGHT2``: committed with the slot's 16,
refused while the slot's commit is pending, and 0 after reset.

.. list-table:: Status words of slot ``s`` (0x2800 + 16s, RO)
   :header-rows: 1
   :widths: 14 86

   * - offset
     - fields
   * - +0x0
     - [0] found, [1] inside the leading edge, [2] saturated, [3] bank,
       [31:16] sequence
   * - +0x4
     - [15:0] ground delay, [31:16] sky delay
   * - +0x8
     - [15:0] power ratio, [31:16] relative phase
   * - +0xC
     - [15:0] noise floor ``F``, [21:16] its exponent ``E``

Spacing rule
~~~~~~~~~~~~

A SKY slot's window costs ``136 K`` cycles of the correlator (``K``
channels: 272 with two, 408 with three). A commit of a slot with ``SKY`` set
is refused, like the other refused commits, when ``S`` is outside 4 to 12 or
when ``SPACING * DIV`` is below ``ceil(32 * 136 K / 0.75)`` cycles (11,606
with two channels, 17,408 with three), with the ``DIV`` in force at the
commit. That keeps the correlator at or below 75% with all 32 slots on SKY,
for example 544 samples at ``DIV`` 32 with the E channel. A burst of 32 SKY
windows then drains in about 104 samples at ``DIV`` 32, inside the 256-entry
sample ring. Software that lowers ``DIV`` commits its SKY slots again.

ECD weight sets
---------------

``bg_ecd`` keeps eight weight sets of 16 pairs of weights, and each group
uses the set named by its slot's ``ESET``, taken from the same commit as the
slot's other ECD settings. The sets are a flop array of 4,096 bits, read at
the group's point beats and again in the refit, as the single set was.
Software writes a set only while no slot names it, and then moves a slot
onto it with a commit, which takes effect at a group boundary.

Recommended settings
--------------------

``dv/sky/sky_study.py`` models the estimator in floating point and sets the
values below for the standard pulse through the front end, a 64-tap template
and ``TRACK_PT`` 30. It prints ``G`` with ``--dump-g``.

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - setting
     - value
     - reason
   * - ``SKY_OFS``
     - 0
     - four samples 20 to 32 us ahead of the ground wave for the floor,
       where the ground wave's front-end ringing is 50 dB down
   * - ``NT``, ``FIRST``, ``TSTEP``
     - 32, -10,240 (-40 samples), 928 (3.625 samples)
     - taps from 10 us before the ground wave's start to 102.4 us after it,
       so a sky wave 100 us late still has a tap on either side
   * - ``G``
     - coefficients at 2^13
     - rows fitted to a narrow response near the ground wave and a quiet one
       further out (below)
   * - ``NFS``
     - 2
     - four floor samples
   * - ``GFRAC``
     - 32 (1/8)
     - below a ground wave 6 dB under a sky wave of amplitude 2.0
   * - ``SFRAC``
     - 2,621 (1/25)
     - above the ground wave's sidelobes (-23.3 dB) with noise on them and
       below a sky wave of amplitude 0.3 (-10.5 dB)
   * - ``DIST``
     - 3 (10.9 us)
     - past the ground wave's own peak
   * - ``NM``, ``NE``
     - 1,619, 26
     - four times the largest tap noise (101.2 sample noise powers) at the
       coefficients' scale of 2^13
   * - ``EDGE``
     - 16,640 (65 samples)
     - the envelope's peak

Software computes ``G`` row by row. With ``e(t)`` the pulse envelope after
the front end and ``t_k = 4 (k + SKY_OFS - 8)`` the sample times after the
ground wave's nominal start, row ``i`` minimizes, over waves starting at every
``d`` on a 0.5 us grid across the taps, the distance between ``G_i e(t_k - d)``
and the Gaussian ``exp(-(tap_i - d)^2 / (2 w_i^2))``, plus ``q_i`` times the
row's noise power (the front end's noise covariance plus 1% white noise). Up
to a tap delay of 25 us ``w_i`` is 5 us and ``q_i`` is ``3 * 10^-3``, and from
50 us on they are 8 us and 0.1. In between ``w_i`` goes linearly and ``q_i``
geometrically. Each row is then scaled so that its largest response to one
wave is 1, so that powers compare across rows, and the whole matrix by the
power of two that brings its largest coefficient into 16 bits.

The near rows keep the ground wave's response narrow, so a sky wave of 0.5
from about 31 us late on shows as a maximum of its own. A wave at the ground wave's
start gives 0.93, 0.59 and 0.16 of its peak power one to three taps early,
0.89, 0.68, 0.43 and 0.21 one to four taps late, and nothing above -23.3 dB
further out. The far rows, with their heavier weight on noise, have about a
twentieth of the near rows' tap noise (1.3 against 25 sample noise powers) and
a wide response: a wave at 80 us gives 0.95, 0.84, 0.70 and 0.55 of its peak
power one to four taps early and about the same late. The delay of such a
wide peak is biased by the ground wave's response under it, and the
refinement below takes that bias out.

A bank serves the slots with one pulse shape, ``TRACK_PT`` and
``SKY_OFS``.

Refining the record
~~~~~~~~~~~~~~~~~~~

The engine's delays, ratio and phase are biased, because the two waves'
responses overlap and a parabola does not have the response's shape. Both
effects are fixed functions of the two waves, so software that knows ``G``
removes them from the record alone before it uses the record:

1. Start from the record: ground delay ``tg``, sky delay ``D`` and
   ``rho = sqrt(ratio) exp(j phase)``, and keep the record's ``rho`` as
   ``z``.
2. Form the noise-free samples ``x_k = e(t_k - tg) + rho e(t_k - tg - D)``,
   the taps ``G x`` with ``G`` as written, and apply the engine's rules to
   them in floating point (local maxima, ``GFRAC``, ``DIST``, ``SFRAC``,
   parabolic interpolation and the phase of the two taps, without the noise
   test).
3. Add to ``tg`` and ``D`` the record's delays minus the model's, and
   multiply ``rho`` by ``z`` over the model's
   ``sqrt(ratio) exp(j phase)``.
4. Repeat from step 2 until ``D`` moves by less than 0.01 us, ten passes at
   most. If the model finds no sky wave, the record is used unchanged.

The result is the sky delay ``D``, the ratio ``|rho|^2`` and the phase
``arg rho``, and the leading-edge decision is made again on ``D``. The
procedure needs no change to the engine or the record. Without noise, over
200 draws from 25 to 100 us, the sky delay error falls from 3.50 to 0.41 us
RMS at amplitude 0.5 and from 3.17 to 0.32 us at 2.0, the ratio error to
0.07 and 0.02 dB and the phase error to 0.8 and 0.7 degrees. A sky wave that
nearly merges with the ground wave moves the engine's delay little, and the
inversion then multiplies the noise. That gives the few large delay errors
of the 0.5 row, most of them for sky waves 28 to 40 us late.

Figures of the study
~~~~~~~~~~~~~~~~~~~~

At a per-pulse SNR of 10 dB in each loop (the loops combined at 45 degrees),
one period of 64 groups, random sky-wave phase and 50 trials per row, the
study's default run takes nine seeds (1, 11 to 81) and finds the figures
below. Each cell gives the mean over the seeds, the worst seed in
parentheses, and the mean Cramer-Rao bound. Delay, ratio and phase errors are
taken over the trials in which the sky wave was found, after the refinement.

.. list-table::
   :header-rows: 1
   :widths: 18 12 22 12 16 20

   * - row
     - found
     - delay RMS (worst), bound; worst mean
     - ratio RMS (worst), bound
     - phase RMS (worst), bound
     - target
   * - 0.5, 25 to 100 us
     - 48.7 (47)
     - 1.56 (2.09), 1.08 us; -0.25 us
     - 0.52 (0.59), 0.32 dB
     - 3.8 (4.8), 1.4 deg
     - 2 us, mean 1 us, 1 dB, 10 deg
   * - 2.0, 25 to 100 us
     - 48.1 (46)
     - 0.97 (1.22), 0.52 us; -0.18 us
     - 0.49 (0.54), 0.15 dB
     - 2.8 (3.3), 0.7 deg
     - the same
   * - 0.3, 30 to 100 us
     - 49.2 (48)
     - 2.52 (3.14), 1.69 us; -0.30 us
     - 0.77 (0.90), 0.40 dB
     - 4.9 (6.1), 2.0 deg
     - found in 48
   * - no sky wave
     - 0 (0)
     -
     -
     -
     - at most 1
   * - 0.5, 10 to 25 us
     - 16.6 (13)
     - 7.34 (10.84), 3.24 us; +5.66 us
     - 2.36 (3.60), 3.33 dB
     - 11.3 (17.9), 7.8 deg
     - reported only

The bounds are the Cramer-Rao bounds of the two-wave model (ground amplitude,
phase and delay, sky ratio, phase and delay) on the same 48 samples in the
front end's noise, as an RMS over the row's draws. They hold for unbiased
estimates, so a biased figure (10 to 25 us) can lie below its bound.

The power-ratio, phase, mean-delay, detection and false-report targets are
met in every seed. The delay RMS target at amplitude 0.5 is met on average
(1.56 us) and in eight of the nine seeds, and missed in seed 61 (2.09 us),
where a single trial near 31 us carries most of the error. The estimator stays
about 1.4 times the bound in delay at amplitude 0.5, and 1.9 times at 2.0. A
sky wave of 0.5 from 25 to about 31 us late still merges with the ground wave
and is not found, and a sky wave of 2.0 up to about 32 us late still hides the
ground wave's peak, so the record gives the sky wave as the ground wave and
no sky wave. The 2.0 row has no detection target, and it
finds 46 to 50.

Variants measured
~~~~~~~~~~~~~~~~~

``--compare`` runs the rows over the same nine seeds for the variants below
(without bounds). The first plan's ``G`` is the single Gaussian response of
6 us with the weight ``3 * 10^-3`` on every row, unscaled rows and taps every
4 us from -16 us.

.. list-table:: Mean over nine seeds (worst seed)
   :header-rows: 1
   :widths: 34 26 14 13 13

   * - variant
     - 0.5: delay RMS, ratio RMS, phase RMS
     - 2.0: delay RMS
     - 0.3: found
     - no sky wave: found
   * - first plan's ``G``, record as the engine gives it
     - 2.28 (2.90) us, 0.87 dB, 6.8 deg
     - 1.41 (1.62) us
     - 48.0 (47)
     - 0.2 (2)
   * - first plan's ``G``, refined record
     - 2.19 (2.72) us, 0.81 dB, 5.9 deg
     - 1.21 (1.42) us
     - 48.0 (47)
     - 0.2 (2)
   * - first plan's ``G``, 2x2 amplitude
     - 2.28 (2.90) us, 0.81 dB, 5.9 deg
     - 1.41 (1.62) us
     - 48.0 (47)
     - 0.2 (2)
   * - recommended ``G``, record as the engine gives it
     - 3.77 (4.34) us, 0.72 dB, 5.1 deg
     - 3.17 (3.70) us
     - 49.2 (48)
     - 0 (0)
   * - recommended ``G``, 2x2 amplitude
     - 3.77 (4.34) us, 0.54 dB, 3.7 deg
     - 3.17 (3.70) us
     - 49.2 (48)
     - 0 (0)
   * - recommended ``G``, refined record (recommended)
     - 1.56 (2.09) us, 0.52 dB, 3.8 deg
     - 0.97 (1.22) us
     - 49.2 (48)
     - 0 (0)
   * - the same with a noise threshold per tap
     - 1.56 (2.09) us, 0.52 dB, 3.8 deg
     - 0.97 (1.22) us
     - 49.7 (49)
     - 0 (0)
   * - the same with the parabola on log power
     - 1.56 (2.09) us, 0.52 dB, 3.8 deg
     - 0.97 (1.24) us
     - 49.2 (48)
     - 0 (0)
   * - the same with a noise multiple of 2.5
     - 1.56 (2.09) us, 0.52 dB, 3.8 deg
     - 0.97 (1.22) us
     - 49.7 (49)
     - 0 (0)
   * - the same without the noise test
     - 1.56 (2.09) us, 0.52 dB, 3.8 deg
     - 0.97 (1.22) us
     - 49.7 (49)
     - 0 (0)
   * - recommended rows on taps every 4 us from -16 us, refined
     - 1.72 (2.12) us, 0.50 dB, 3.6 deg
     - 1.14 (1.34) us
     - 49.4 (49)
     - 0 (0)
   * - recommended rows on taps every 3.75 us from -12 us, refined
     - 1.64 (2.08) us, 0.52 dB, 3.8 deg
     - 1.01 (1.15) us
     - 49.2 (48)
     - 0 (0)

The refinement is what makes a wide, quiet response usable: without it the
recommended ``G`` reads the sky delay about 2 us short (3.77 us RMS at
amplitude 0.5). The 2x2 solve takes
the sky wave's complex amplitude from the taps ``g`` and ``s`` with the
responses of two waves at the record's delays; it gives the same ratio and
phase as the refinement but leaves the delays biased, so it adds nothing
once software refines the record.

A noise threshold per tap (a table of 32 multiples per bank in place of
``NM``) raises the detections of the 0.3 row from 49.2 to 49.7 of 50 (worst
seed 48 to 49) and leaves the other rows as they are. So does a single
multiple of 2.5, or no noise test at all. At 10 dB and 64 groups the noise
test decides none of the 450 trials without a sky wave, which ``SFRAC`` and
the local-maximum rules already hold, and it only drops weak sky waves. The
multiple is there for a lower SNR or a shorter period, which no acceptance
row measures, so it stays at four times the largest tap noise, with the
target met in every seed. The row without a sky wave therefore does not test
``NM``, and a lower multiple or the table per tap is the change to make if
the block shows too thin a margin at 0.3.

A parabola on log power (a log table and an exponent table beside the
divider) changes nothing that the refinement does not already correct, so
the engine keeps the parabola on power. Taps every 3.625 us in place of 4 us
lower the delay error by about a tenth at amplitude 0.5 and by 15% at 2.0,
and both grids are in the registers' format.

Software procedure for the ECD weights
--------------------------------------

After a record with found set (and neither the no-ground nor the ``G``
written flag), software writes a weight set for the slot:

1. Take ``D`` (sky delay, samples) and ``rho = sqrt(ratio) exp(j phase)``
   from the record refined as above.
2. Find where the carrier loop will sit: starting from ``b = 0``, repeat
   ``b = b + 10 / (2 pi) arg(exp(-j 2 pi b / 10) (R(-b) + rho R(-b - D)))``
   until it settles, with ``R`` the correlation of the ECD section.
3. Form the expected composite on that carrier,
   ``c(t) = Re(exp(-j 2 pi b / 10) (R(t - b) + rho R(t - b - D)))``, and
   fit it as the ECD section does over points 3 to 12, weighted by
   ``(C + 10^-4 I)^-1``, with the columns ``c(t_j)``, ``-c'(t_j)`` and
   ``R(t_j - b - D)``. The third column's diagonal element of ``M^T W M`` is
   raised by a tenth before the inverse, which holds that column's
   coefficient toward 0. Scale to 16 bits as there.
4. Write the weights into a set that no slot names, and commit the slot
   with ``ESET`` naming it. Without a found sky wave the slot goes back to
   set 0.

The fit then reads the ground wave's envelope against the carrier where the
sky wave has pulled it, so the expected ECD stays the station's own. The
third column lets the fit take up part of an error in the reported sky wave,
and the hold keeps it from costing the noise of a free column.

In the cycle-identification scene of the requirements (0 dB, a sky wave of
0.5 from 10 to 65 us, 16-group filter, 48 groups from a start up to one cycle
off), after one 256-group sky period the study finds (``--sets 10``, mean of
10 sets of 50):

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - weights
     - right cycle
     - ECD RMS
   * - set 0 (cold)
     - 45.5 of 50 (1 set reaches 49)
     - 2.31 us
   * - procedure above
     - 48.1 of 50 (3 sets reach 49)
     - 2.03 us
   * - composite and slope alone (no third column)
     - 48.0 of 50 (5 sets reach 49)
     - 2.05 us
   * - set 0 with its ignored column moved to the reported delay
     - 45.7 of 50
     - 2.26 us
   * - procedure above, from the true sky wave
     - 49.5 of 50
     - 1.66 us
   * - composite and slope alone, from the true sky wave
     - 50.0 of 50
     - 1.37 us
   * - ignored column at the true delay
     - 38.2 of 50
     - 2.58 us

The targets are 49 of 50 and an ECD RMS of 0.6 us, and both are missed. The
procedure reaches 49 in three of the ten sets, and no set of weights reaches
the ECD RMS target, which lies below the noise of the ECD fit at 0 dB (even
with the true sky wave the RMS is 1.4 to 1.7 us). The sky period at 0 dB
finds 381 of the 500 sky waves (those 10 to 25 us late are mostly merged)
with a refined delay RMS of 3.65 us. With the first plan's ``G`` and
unrefined records it found 75% with 6.4 us, the procedure gave 48.3 of 50
and the composite alone 46.7. The refined records make the composite alone as
good as the procedure, so the third column's hold now buys little. An
ignored column close to the ground wave is nearly the slope column, so its
noise grows even at the true delay. The hold of 0.1 was chosen among 0, 0.1,
1 and 10 on these ten sets with the first plan's estimator. The check on ten
other sets (``--seed 49901 --sets 10``: 48.2 of 50 with the procedure against
45.2 cold, and 47.4 and 47.5 with holds of 0.03 and 0.3) was also made with
that estimator and has not been repeated. Seed 1's single set gives 49 of 50
cold and 50 of 50 with the procedure. The top-level test measures the row on
the block.

What the study leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

The study models the combined channel of both loops at 45 degrees, the
front end's CIC and FIR (not its DC removal), the carrier loop at its
noise-free lock point, the alignment with a random ``sub`` per trial (fixed
through the period) and the 16-bit normalization and coefficients. It leaves
out the notch, the canceller, blanking, the rounding of the accumulation, of
the powers, of the divider and of the CORDIC, the loop's phase noise within
the period, clock drift across the period, ADC quantization and clipping,
interferers, and the period's restart rules. The refinement's model takes the
same pulse shape as the trials and leaves out the alignment's interpolation,
so a pulse that differs from the one ``G`` was computed for is not
measured. The cycle scene models the ECD
points directly, as the ECD section's study does (without the SNR gate), and
runs the ECD filter afresh after the sky period on the cycle the slot
started on, rather than on the block.

Reset
-----

Reset empties the queue and the engine and clears every slot's group count,
so each slot's next period starts afresh with a write. The accumulators, the
``G`` banks and the weight sets are memories and keep their contents. A
record in the engine at reset is lost.

Verification
------------

None of this is written yet. The reference model is to compute the
accumulators, ``h``, the powers, the rules and every record field bit for bit
from this section. The unit tests are to drive ``bg_sky`` with sample beats
from the synthesizer's sky waves and with random beats, and check the
records, the restarts, the queue's drop rule, a ``G`` write during a
computation and a ``GBANK`` change mid-period against the model. The
acceptance figures are to be measured on the block by the suite, with the
requirements' per-pulse SNR and the settings above. The harness refines each
record as software would (Refining the record) before it compares the sky
delay, ratio and phase with the synthesizer's, and it reports the figures of
the unrefined record beside them.
