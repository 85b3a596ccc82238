bg_fe: front end
================

``bg_fe`` turns the real 1 MSPS streams of the two loops and, in a build with
``CFG.e_en``, of the E channel into complex baseband. Each channel goes
through DC removal, out through the notch hook and back, then an
exact 100 kHz mixer, a fourth-order CIC decimator by 4 and a 27-tap FIR at
250 kHz. The FIR output is the 250 kHz tracking stream, and every fourth FIR
output is also the 62.5 kHz acquisition stream, because the FIR already
rejects everything that would alias into the +-10 kHz band at 62.5 kHz. A
256-entry input FIFO absorbs bursts from the time base. One multiplier,
shared over both loops and both components, runs the loops' FIR, and the E
channel has a FIR of its own beside it, so that its third chain leaves every
cycle of the loops' chains as it was.

The arithmetic is exact and deterministic: given the samples in order, every
output value follows from this section alone. Only the cycle in which an
output leaves depends on the traffic.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 6 20 46

   * - port
     - dir
     - type
     - use
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - core clock, block reset
   * - ``glb_i``
     - in
     - ``bg_glb_t``
     - uses ``dc_shift`` only
   * - ``sample_valid_i``, ``sample_ready_o``, ``sample_i``
     - in
     - ``bg_sample_t``
     - samples from ``bg_tbase``; ``a``, ``b`` and ``e`` are used, ``n`` is
       checked against the unit's own count by an assertion
   * - ``notch_valid_o``, ``notch_ready_i``, ``notch_o``
     - out
     - ``bg_real_t``
     - DC-removed samples to the notch bank
   * - ``notch_valid_i``, ``notch_ready_o``, ``notch_i``
     - in
     - ``bg_real_t``
     - samples back from the notch bank; ``n``, ``phase``, ``a``, ``b`` and
       ``e`` are used
   * - ``bb_valid_o``, ``bb_ready_i``, ``bb_o``
     - out
     - ``bg_bb_t``
     - 250 kHz stream, index ``m``; the consumer must accept at once
       (asserted)
   * - ``acq_valid_o``, ``acq_ready_i``, ``acq_o``
     - out
     - ``bg_bb_t``
     - 62.5 kHz stream, index ``k`` in the ``m`` field; the consumer must
       accept at once (asserted)

Where the notch bank is not built, the top connects ``notch_o`` to
``notch_i`` with its valid and ready, so the hook is a wire. With
``CFG.e_en`` clear the third chain is not built, ``sample_i.e`` and
``notch_i.e`` are ignored, and ``notch_o.e`` and ``loop2`` of both output
streams are zero.

Input and numbering
-------------------

Samples from ``bg_tbase`` enter a 256-entry FIFO of ``{a, b, e}`` (``{a, b}``
without the E channel).
``sample_ready_o`` is the FIFO's not-full flag, and an assertion checks that
it is high whenever a sample arrives, since the time base cannot wait. The
unit numbers the samples it takes from the FIFO itself, from 0 after reset,
and sends the numbers out on ``notch_o`` as ``n``, with ``phase = n mod 10``
kept as a counter. A second assertion checks that ``sample_i.n`` counts up
from 0 after reset, so both numberings agree.

The time base can send samples in consecutive cycles, when a burst of
converter valids answers several pending strobes, and the FIFO takes one per
cycle. ``tb_fe_burst`` feeds bursts of up to 64 such samples, each followed
by enough idle cycles to keep one sample per 32 cycles on average, from a
clocked process that writes the inputs once per edge as the time base does.
It compares every output with the model, and it runs on the team simulator
and, through ``fe_burst_verilator``, under Verilator. A bench must not write
``sample_valid_i`` twice with nonblocking assignments in one time step from
a process that waits on clock edges (for example a clear at the end of one
sample and a set for the next). Verilator 5.052 keeps the first of the two
writes, so the samples after the first of a burst never reach the unit while
``n`` goes on counting, and the second assertion reports the gap. The unit
and the assertion are right in that case.

DC removal
----------

Each channel has a 32-bit signed accumulator ``acc``, the DC estimate in units of
2^-16 input LSB, reset to zero. For each input sample ``x`` (16-bit two's
complement) with ``k = glb_i.dc_shift`` (0 to 15) as it is in the cycle the
sample leaves the FIFO:

1. ``est = floor((acc + 2^15) / 2^16)``, the estimate rounded half up to a
   whole LSB, from -32,768 to 32,768.
2. ``y = sat16(x - est)``, saturated to -32,768 .. 32,767.
3. ``acc = acc + floor((x * 2^16 - acc) / 2^k)``, the difference taken exactly
   in 33 bits and shifted arithmetically.

``y`` uses the estimate before the update, so the filter is
``y[n] = x[n] - round(dc[n])`` with ``dc[n+1] = dc[n] + 2^-k (x[n] - dc[n])``.
The accumulator always lies between its old value and ``x * 2^16``, so it
never overflows. With ``k = 0`` the estimate is the previous sample and the
stage becomes a first difference. With a constant input the accumulator
settles within ``2^k`` below ``x * 2^16``, so the residual DC is below half
an LSB. The time constant is ``2^k`` samples (1,024 at the reset value 10).

The stage leads the carrier a little (``k`` = 10 advances 100 kHz by 1.5
mrad, 2.4 ns at 1 MSPS), so ``bg_track`` rotates the carrier back by a fixed
delay per ``k`` (tracking section "Notch rotation").

``notch_o`` carries ``{n, phase, a = y_A, b = y_B, e = y_E}``. The stage takes at most
one sample every two cycles, because the accumulator update is split over two
cycles.

The stage's latency is fixed. Say sample ``n`` is on ``sample_valid_i`` in
the cycle that ends at clock edge ``e`` (the cycle of ``bg_tbase``'s
``tick_valid_o`` for that sample). When the input FIFO is empty and the
previous sample came at least two cycles earlier, the sample leaves the FIFO
at edge ``e + 1``, its ``y`` is registered at edge ``e + 2``, and
``notch_valid_o`` is high with it from the cycle that ends at edge ``e + 3``.
A consumer that is ready then takes it at edge ``e + 3``. While
``notch_ready_i`` is low the sample waits, and ``notch_o`` holds it. The notch
bank takes a sample 28 cycles after the previous one at the earliest, so with
strobes at least 28 cycles apart, which every legal ``DIV`` gives, every sample
enters the notch bank at exactly edge ``e + 3``. ``tb_notch_fe`` checks this
at ``DIV`` 32 and at random spacings of 28 to 40 cycles (2,940 of its 3,000
samples, the others queued behind a burst of strobes).

Mixer
-----

The samples back from the notch hook (``y`` is ``notch_i.a`` for loop A,
``notch_i.b`` for loop B and ``notch_i.e`` for the E channel) are mixed with ``exp(-j 2 pi n / 10)`` using
``p = notch_i.phase``, and ``notch_i.n`` gives the block boundaries and the
output index below:

``re = floor((y * C[p] + 2^12) / 2^13)``,
``im = floor((y * N[p] + 2^12) / 2^13)``,

with the table ``C[p] = round(32767 cos(2 pi p / 10))`` and
``N[p] = -round(32767 sin(2 pi p / 10))`` (no value is a tie):

.. list-table::
   :header-rows: 1

   * - ``p``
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
   * - ``C[p]``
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
   * - ``N[p]``
     - 0
     - -19260
     - -31163
     - -31163
     - -19260
     - 0
     - 19260
     - 31163
     - 31163
     - 19260

Phases 10 to 15 never occur (an assertion checks it) and read zero from the
table. The products are 32 bits, and ``re`` and ``im`` are 19-bit signed values
(rounded half up, at most 131,068 in magnitude) with two fraction bits
relative to the input LSB. A real input ``A cos(2 pi n / 10 + phi)`` gives a
baseband term of ``2 A exp(j phi)`` at this point, plus the image at
-200 kHz.

CIC decimator
-------------

Each of the six channels (loop A, loop B and E, ``re`` and ``im``) has a CIC
with
``N = 4`` stages, decimation ``R = 4`` and differential delay 1. The four
integrators run on every sample and the four combs on every sample with
``n mod 4 = 3``, all in 27-bit two's-complement arithmetic that wraps. The
integrators and comb delays reset to zero. The result equals the direct-form
filter ``(1 + z^-1 + z^-2 + z^-3)^4`` (13 taps summing to 256) evaluated at
``n = 4m + 3``:

``c[m] = sum over i = 0..12 of g[i] * v[4m + 3 - i]``

with ``g = 1, 4, 10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1`` and ``v`` the
mixer output (zero before sample 0). ``|c|`` stays below 2^25, so the wrap
never shows. The FIR input is ``d = floor((c + 2^6) / 2^7)``, a 20-bit signed
value.

FIR and output
--------------

The FIR has 27 symmetric taps, ``h[j] = h[26 - j]``, as signed 16-bit values
that sum to exactly 32,768:

.. list-table::
   :header-rows: 1

   * - ``j``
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
     - 10
     - 11
     - 12
     - 13
   * - ``h[j]``
     - 15
     - 37
     - 40
     - -30
     - -216
     - -485
     - -693
     - -601
     - 21
     - 1260
     - 2958
     - 4727
     - 6068
     - 6566

For each channel and each ``m``:

``acc = sum over j = 0..12 of h[j] * (d[m - j] + d[m - 26 + j]) + h[13] * d[m - 13]``

exactly (``d`` is zero before ``m = 0``), and the output component is
``sat16(floor((acc + 2^16) / 2^17))``, rounded half up and saturated to
-32,768 .. 32,767. The overall gain makes a real input
``A cos(2 pi n / 10 + phi)`` come out as ``A exp(j phi)`` (to within the
passband ripple and rounding), so a full-scale tone just reaches full scale.

``bb_o`` carries ``m``, ``loop0 = {re_A, im_A}``, ``loop1 = {re_B, im_B}``
and ``loop2 = {re_E, im_E}``.
When ``m mod 4 = 3`` the same values also leave on ``acq_o`` in the same
cycle, with ``acq_o.m = k = m / 4`` (integer division), so the acquisition
stream is sample ``k = n / 16`` of the sample ``n = 16k + 15`` that completes
it.

Delays
------

The CIC is symmetric about its tap 6 and is evaluated at ``n = 4m + 3``, so it
represents input time ``4m - 3``. The FIR is symmetric about tap 13, thirteen
250 kHz samples or 52 input samples. Output ``m`` therefore represents the
baseband signal at input time ``4m - 55``:

* ``BG_FE_DELAY_Q4 = 880`` (55 samples),
* ``BG_FE_ACQ_DELAY_Q4 = 688`` (43 samples), since output ``k`` is ``m = 4k +
  3`` and represents ``16k + 12 - 55 = 16k - 43``.

Both are exact, because both filters have linear phase and integer delays.

Frequency response
------------------

The coefficients come from a Parks-McClellan design at 250 kHz with the
passband 0 to 10 kHz shaped to undo the CIC droop, a low-weight stopband from
40 to 52.5 kHz (where the CIC already removes the image) and a heavy stopband
from 52.5 to 125 kHz (which aliases into +-10 kHz at 62.5 kHz), quantized to
16 bits with the centre tap adjusted to make the sum 32,768. The figures
below are for the cascade of CIC and FIR at the 1 MHz input rate, apart from
the FIR's own stopband. ``fe_response`` recomputes the cascade figures in
floating point from the coefficients above and checks each with the last
digit as margin. No test checks the FIR's own stopband:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - figure
     - value
   * - passband ripple, -10 to +10 kHz (peak to peak)
     - 0.082 dB
   * - mixer image, -210 to -190 kHz
     - -100.4 dB
   * - bands aliasing into +-10 kHz at 250 kHz (250 +- 10, 500 - 10 kHz)
     - -107.1 dB
   * - bands aliasing into +-10 kHz at 62.5 kHz (62.5 k +- 10 kHz, k not 0)
     - -75.9 dB
   * - FIR alone, 40 to 125 kHz
     - -47.5 dB
   * - group delay (exact)
     - 55 input samples

Flow control and throughput
---------------------------

The mixer and the CIC take one sample per cycle. The FIR engine takes one
CIC output from a two-entry queue, shifts it into the delay lines in one
cycle, and then runs 56 multiply steps (14 per channel, pairs pre-added, the
four channels in the order ``re_A``, ``im_A``, ``re_B``, ``im_B``) through a
pipeline of read, pre-add, multiply, accumulate and round stages. It can take
the next CIC output right after its last read step, so it finishes one ``m``
every 57 cycles. The E channel's FIR is the same engine with two channels
(``re_E``, ``im_E``, 28 steps). It takes each CIC output in the same cycle as
the loops' FIR, from the same queue entry, and finishes 28 steps earlier. Its
result stays in its output register until its next block, and the unit puts
it into ``loop2`` of the beat that the loops' FIR sends. Two assertions check
that the E FIR is idle whenever the loops' FIR takes a block and that both
results carry the same ``m``. ``notch_ready_o`` goes low for a sample with
``n mod 4 = 3`` while that queue has no free entry for the CIC output it will
produce, and is high otherwise. So the front end sustains four samples per 57
cycles, against the 128 cycles that four samples take at DIV 32, and a burst
of up to 256 samples from the time base waits in the input FIFO.

The cycle in which a beat leaves is fixed by the strobe of the sample that
completes it and by the notch hook, and does not depend on ``DIV``. Say the
sample ``n = 4m + 3`` is on ``sample_valid_i`` in cycle ``T``, which is the
cycle of ``bg_tbase``'s ``tick_valid_o`` for it. Whenever every strobe comes
at least 28 cycles after the previous one, as at every legal ``DIV``,
``bb_valid_o`` for ``m`` is high in exactly cycle ``T + 77 + H``. Here ``H``
is the latency of the hook, 18 cycles for the notch bank (notch bank section
"Flow and timing") and 0 for the wire of a build without it. The 77 cycles
are 3 to the hook, 12 through the mixer and CIC and 62 through the FIR queue
and the FIR's 56 steps. So for the acquisition stream, with ``T`` the strobe
cycle of sample ``n = 16k + 15``, ``acq_valid_o`` for ``k`` is high in exactly
cycle ``T + 95`` in a build with the notch bank and ``T + 77`` in one without.
``tb_fe_acq_time`` checks the cycle of every beat of both streams over 4,096
samples at DIV 32, at a random DIV from 33 to 1,023 and at random spacings of
28 to 1,023 cycles, in both builds.

Reset
-----

Reset empties the FIFO and clears the sample count, the DC accumulators, the
CIC state, the delay lines of both FIRs and the queue, so the unit starts again from
sample 0 with all filter state zero, as after power-up.

Unit tests
----------

The benches ``tb_fe_exact``, ``tb_fe_stall`` and ``tb_fe_burst`` compare
every beat of both output streams, the E channel's ``loop2`` included, with
vectors that ``dv/fe/fe_gen.py`` writes from the bit-exact Python model
``dv/fe/fe_model.py`` before each run. Built without the E channel, the
benches require ``loop2`` to be zero instead. The
vectors hold eLoran-band tones with noise and a DC offset, full-scale random
samples, square waves at the extremes with image and out-of-band tones,
100 kHz square waves that saturate the output both ways, steps and impulses,
and random segments at random ``DC_SHIFT``, half of them cut by a reset in
mid-stream. The E channel gets a stream of its own in every segment (a
100 kHz tone with a large DC offset, full-scale random samples, a 100 kHz
square wave in another phase than loop A's, an impulse train and random
tones), from a second generator, so the loops' samples of a seed are those
of the two-channel benches.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - what it covers
   * - ``tb_fe_exact``
     - the vectors with the notch hook as a wire
   * - ``tb_fe_stall``
     - the same with a stand-in hook that stalls and delays the samples
       without changing them
   * - ``tb_fe_burst``
     - strobes from a clocked process, as the time base drives them, in
       bursts on consecutive cycles; segments cut by a reset are left to the
       other benches
   * - ``fe_burst_verilator``
     - ``tb_fe_burst`` built and run by Verilator with the test runner's
       options, so that it also runs under Verilator when the suite runs on
       the simulator
   * - ``tb_fe_acq_time``
     - the exact output cycle of every beat of both streams (above), in both
       builds
   * - ``fe_response``
     - the response figures above, and the bit-exact model's delay: tones
       across the passband land where ``BG_FE_DELAY_Q4`` and
       ``BG_FE_ACQ_DELAY_Q4`` put them, and the package constants equal the
       filters' group delays

Every test but ``tb_fe_acq_time`` runs in the default build only.

Synthesis of the unit alone at the ASAP7 slow corner
(``make synth TOP=bg_fe LIST=rtl/fe.f``, default build, with the E channel)
gives 32,815 cells, 8,188 of them registers, area 6,041 um^2, and meets
320 MHz by the synthesis estimate of the layout with 4 ps to spare (latest
path in the loops' FIR multiplier, whose speed estimate leaves about
1,045 ps). The two-channel unit gave 23,007 cells, 5,863 registers and
180 ps.
