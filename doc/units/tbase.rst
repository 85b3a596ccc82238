bg_tbase: time base, sample timing and PPS
==========================================

``bg_tbase`` keeps the time of day, drives the converter strobe, pairs each
converter answer with the timestamp of its strobe, and generates the PPS
output. The time is kept in an accumulator that runs ``BG_TB_LEAD`` (8) cycles
ahead of the visible time of day. The visible time of day is the accumulator
value delayed by eight registers, so everything seen outside (timestamps,
snapshots, the PPS placement) refers to the visible time, while the PPS logic
looks at the accumulator and therefore knows the time eight cycles in advance.
That lead covers the PPS computation time, so the PPS never has to predict:
a command changes the accumulator only for cycles that the PPS logic has not
looked at yet, and an edge found earlier stays exactly right.

In this section ``A(y)`` is the accumulator in cycle ``y`` and ``T(x)`` the
visible time of day in cycle ``x``. Cycle 0 is the first cycle in which
``rst_ni`` is high at the rising edge that ends it, so registers first change
at the end of cycle 0.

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
     - uses ``adc_en``, ``div``, ``adc_lat``, ``pps_en``, ``pps_offset_ns``,
       ``pps_offset_frac``, ``pps_width``
   * - ``cmd_i``
     - in
     - ``bg_tb_cmd_t``
     - time-base commands, each strobe high for one cycle with its operand
   * - ``adc_sample_o``
     - out
     - 1
     - convert strobe (a register; goes straight to the top-level port)
   * - ``adc_valid_i``, ``adc_a_i``, ``adc_b_i``, ``adc_e_i``
     - in
     - 1, 16, 16, 16
     - converter answer, straight from the top-level ports; ``adc_e_i`` is the
       E channel's sample, ignored in a build without the E channel
   * - ``sample_valid_o``, ``sample_ready_i``, ``sample_o``
     - out
     - ``bg_sample_t``
     - one sample per strobe, in strobe order, to ``bg_fe``; the consumer
       must accept at once (``sample_ready_i`` high whenever valid, asserted)
   * - ``tick_valid_o``, ``tick_ready_i``, ``tick_o``
     - out
     - ``bg_tick_t``
     - sample tick for ``bg_sched`` and ``bg_host``, in the same cycle as the
       sample; must be accepted at once (asserted)
   * - ``stat_o``
     - out
     - ``bg_tb_stat_t``
     - running time of day and status, registered
   * - ``pps_o``, ``pps_fine_o``
     - out
     - 1, 5
     - pulse per second and its fine delay code (registers)
   * - ``err_o``
     - out
     - ``bg_err_t``
     - ``adc_frame`` pulses for one cycle per framing error and ``pps_skip``
       for one cycle per skipped PPS slot (below); the other fields are
       always zero

Time of day
-----------

The accumulator holds 48-bit seconds, 32-bit nanoseconds (0 to 10^9 - 1) and
a 32-bit fraction of a nanosecond, of which the upper 16 bits are the visible
``frac`` and the lower 16 are hidden. The increment ``INC`` is 48 bits, 16
whole nanoseconds and 32 fraction bits (reset ``BG_INC_RESET``, 3.125 ns).
Reset clears the accumulator to zero.

Every cycle ``y`` the accumulator adds an addend ``V(y) = I(y) + S(y)``, a
signed number in 2^-32 ns, where ``I(y)`` is the increment of the cycle (the
slew increment while a slew runs, else ``INC``) and ``S(y)`` is the step
scaled to 2^-32 ns in the cycle a step applies (zero otherwise). The update is
exact and takes one cycle:

1. ``add_ns = floor(V / 2^32)`` (signed) and ``add_frac = V mod 2^32``.
2. ``fs = A.frac + add_frac``; the carry ``c`` is 1 when ``fs >= 2^32``, and
   the new fraction is ``fs mod 2^32``.
3. ``r = A.ns + add_ns + c``, computed exactly (34-bit signed).
4. The seconds change ``w`` is 2 if ``r >= 2*10^9``, else 1 if
   ``r >= 10^9``, else 0 if ``r >= 0``, else -1. The new nanoseconds are
   ``r - w*10^9`` and the new seconds ``(sec + w) mod 2^48``.

The hardware computes ``r - w*10^9`` for all four values of ``w`` in parallel
and picks one by the signs, and likewise the four seconds values, so the
nanosecond wrap has no multi-cycle path. With legal operands (``ns`` below
10^9 and a step below 10^9 ns in magnitude) the result always has ``ns``
below 10^9. A loaded ``ns`` of 10^9 or more (which the register interface
refuses) is taken as it is and comes back into range through the same rule.

The visible time of day is ``T(x) = A(x - 8)`` with the hidden bits dropped,
and ``T(x) = 0`` for ``x < 8`` (the delay registers reset to zero). After
reset the visible time therefore reads zero for nine cycles and then
advances by 3.125 ns per cycle.

Commands
--------

``cmd_i`` may carry several strobes in one cycle; each strobe is handled as
below, and where two meet the table says which wins. For a strobe in cycle
``c`` the first affected accumulator update is the one at the end of cycle
``c + 1``, so a step or load shows in the visible time from cycle ``c + 10``.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - strobe
     - effect
   * - ``inc_set``
     - ``INC`` takes ``inc`` at the end of cycle ``c``, so ``I(c + 1)`` and
       later use it unless a slew runs.
   * - ``slew``
     - with ``slew_cycles = N > 0``: ``I(y) = slew_inc`` for ``y`` from
       ``c + 1`` to ``c + N``, then ``INC`` again. A slew strobe while a slew
       runs restarts it with the new operands. With ``N = 0`` a running slew
       ends, so ``I(c + 1) = INC``.
   * - ``slew_stop``
     - a running slew ends, so ``I(c + 1) = INC``; wins over a ``slew`` in
       the same cycle.
   * - ``step``
     - ``S(c + 1) = step_val * 2^16``, so
       ``A(c + 2) = A(c + 1) + I(c + 1) + step_val * 2^-16 ns``; the hidden
       fraction bits are not touched. Ignored when ``load`` is strobed in the
       same cycle.
   * - ``load``
     - ``A(c + 2) = load_time`` with the hidden fraction bits cleared. The
       increment keeps running from there.

The slew counter is a 32-bit count of remaining slew cycles. A slew of 2^32 -
1 cycles (about 13 s) is the longest.

Status and tick
---------------

``stat_o`` describes the visible time in the same cycle ``x``:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - field
     - value in cycle ``x``
   * - ``now``
     - ``T(x)``
   * - ``inc``
     - ``I(x - 8)``, the increment that takes ``T(x)`` to ``T(x + 1)`` (the
       slew increment during a slew; ``BG_INC_RESET`` for ``x < 8``)
   * - ``slew_active``
     - 1 when ``I(x - 8)`` is a slew increment
   * - ``stepped``
     - 1 for one cycle, in cycle ``c + 9``, for a ``load``, a ``step`` or a
       ``slew`` with ``N > 0`` and no ``slew_stop`` strobed in cycle ``c``
       (one pulse even when several of these share the cycle)

``tick_o`` leaves with each sample (``tick_valid_o = sample_valid_o``), with
``n`` and ``ts`` copied from the sample and ``inc`` equal to ``stat_o.inc`` in
that cycle.

Sample strobe
-------------

The divider is a 10-bit down counter ``cnt`` and the strobe is a register. In
every cycle ``x`` there is a strobe in cycle ``x + 1`` when ``glb_i.adc_en``
is 1 and ``cnt`` is 0. A nonzero ``cnt`` counts down whatever ``adc_en`` is. A
``cnt`` of 0 becomes ``(glb_i.div - 1) mod 1024`` when ``adc_en`` is 1 and
stays 0 when it is 0. Reset clears ``cnt``.

So the period that follows a strobe in cycle ``s`` is the ``div`` value of
cycle ``s - 1`` (a new DIV is taken at the next strobe), and clearing
``adc_en`` does not shorten it. After ``adc_en`` is set in cycle ``x``, the
next strobe is in cycle ``x + 1`` when there was no strobe since reset or the
last one was at least its period before, and otherwise exactly one period
after the last strobe. For example, at DIV 1023 a host that clears and sets
``ADC_EN`` 300 cycles after a strobe gets the next strobe 1,023 cycles after
that one, as if it had not written at all, and one that clears it for 2,000
cycles gets a strobe in the cycle after it sets it again. A DIV written while
``adc_en`` is clear sets the period after the next strobe, and the gap up to
that strobe is still at least the old period. DIV below 32 is refused by the
registers and is not checked here. An assertion in the unit checks that no
strobe comes before the period taken at the previous one.

The strobe cycle is the cycle in which ``adc_sample_o`` is high. Its timestamp
is ``T(s)``, the visible time in that cycle.

Pairing and framing errors
--------------------------

Every strobe joins a list of pending strobes with its timestamp and issue
cycle ``s``. In each cycle ``c`` only the oldest pending strobe is looked at;
it may be one issued in cycle ``c`` itself. With ``L = glb_i.adc_lat`` of
cycle ``c`` and ``v = adc_valid_i``:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case in cycle ``c``
     - outcome
   * - ``v``, a strobe pending
     - sample with ``a = adc_a_i``, ``b = adc_b_i``, ``e = adc_e_i`` (0
       without the E channel), ``inserted = 0`` and the oldest strobe's
       timestamp; the strobe leaves the list
   * - ``v``, nothing pending
     - the data are dropped; framing error
   * - no ``v``, oldest strobe with ``c - s >= L``
     - zero sample (``a = b = e = 0``, ``inserted = 1``) with that strobe's
       timestamp; the strobe leaves the list; framing error
   * - otherwise
     - nothing

With a constant latency, strobe ``s`` is answered by a valid anywhere in
cycles ``s`` to ``s + L`` (an early valid is accepted without error) and is
zero-filled in cycle ``s + L``, its deadline, which is the last cycle in which
it could still have been answered. A valid in cycle ``s + L + 1`` therefore
finds the strobe gone and is paired with the next pending strobe or dropped.
When ``adc_lat`` changes while strobes are pending (the registers allow it
only while ``ADC_EN`` is clear), each cycle still looks at the oldest strobe
alone, so several overdue strobes are zero-filled in consecutive cycles.
Clearing ``adc_en`` stops new strobes, and the pending ones are answered or
zero-filled as usual.

The sample of cycle ``c`` leaves in cycle ``c + BG_TB_SAMPLE_LAT``
(``BG_TB_SAMPLE_LAT`` = 2) on ``sample_o``, and ``err_o.adc_frame`` pulses in
that same cycle for a drop or a zero fill. ``n`` counts the samples sent since
reset (64 bits, from 0) and ``phase`` is ``n mod 10``, kept as a counter. As
every strobe yields exactly one sample, sample ``n`` belongs to strobe ``n``
and its timestamp is the time of day of that strobe. Samples can leave in
consecutive cycles when a burst of valids answers several pending strobes.

The pending list holds 128 strobes, which covers ``ADC_LAT`` 4,095 at DIV 32
(at most ``floor(ADC_LAT / DIV) + 1`` strobes are pending). Its FIFO has 129
entries because a strobe leaves it one cycle after its valid or deadline. An
overflow needs DIV below 32 and is caught by an assertion. Issue cycles are
kept modulo 8,192, which is exact while no strobe is older than 8,191 cycles
(``ADC_LAT`` below 4,096 plus a backlog of at most 128).

PPS
---

The edge of second ``k`` is at ``k`` s plus the offset
``PPS_OFFSET_NS + PPS_OFFSET_FRAC * 2^-16`` ns. ``pps_o`` rises in the cycle
``x`` whose full-precision time ``t`` (hidden bits included) satisfies
``t <= edge < t + I``, where ``I`` is ``stat_o.inc`` of cycle ``x``, and
``pps_fine_o`` then holds ``floor(32 * (edge - t) / I)``.

Because ``T(x) = A(x - 8)``, the test runs on the accumulator in cycle
``y = x - 8``. With ``t = A.ns * 2^32 + A.frac`` and
``o = off_ns * 2^32 + off_frac * 2^16``, both in 2^-32 ns, where the offset
is the ``glb_i`` value of cycle ``y - 1``, the distance to the next edge at or
after ``t`` is

``D = o - t`` if ``o >= t``, else ``o - t + 10^9 * 2^32``.

Cycle ``x = y + 8`` is a candidate rise when ``D < I(y)``. The code is the
quotient of a five-step restoring division: ``r = D``; for bit 4 down to 0,
``r = 2r``, and if ``r >= I(y)`` the bit is 1 and ``r = r - I(y)``. So the
code is ``floor(32 D / I(y))``, from 0 to 31. An increment of zero gives no
candidate. An edge that falls exactly on a cycle (``D = 0``) rises in that
cycle with code 0.

A candidate is accepted when ``glb_i.pps_en`` is set in cycle ``x - 3`` and
``pps_o`` is low in each of the cycles ``x - 4`` to ``x - 1`` (as driven by
edges accepted earlier); otherwise it is dropped without any effect. An
accepted edge sets ``pps_fine_o`` to its code from cycle
``x - BG_PPS_FINE_LEAD`` (``x - 2``), and ``pps_o`` is high in cycles ``x`` to
``x + W - 1``, where ``W`` is ``glb_i.pps_width`` of cycle ``x - 1`` (0 is
taken as 1). ``pps_fine_o`` keeps its value until the next accepted edge. The
acceptance rule gives the two guarantees an external delay line needs:

* the code is stable from ``BG_PPS_FINE_LEAD`` (2) cycles before ``pps_o``
  rises, through the whole pulse,
* and it does not change until at least ``BG_PPS_FINE_HOLD`` (2) cycles after
  ``pps_o`` has fallen: the next change comes no earlier than the third low
  cycle.

Both are checked by concurrent assertions in the unit and in its testbench.
After reset ``pps_o`` is low, ``pps_fine_o`` is 0, and the cycles before
reset count as low.

Commands and register changes meet the PPS in one place only, the candidate
test on the accumulator, so their outcome follows from the rules above:

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - event
     - outcome
   * - step or load forward across an edge
     - no accumulator cycle sees the edge between ``t`` and ``t + I``, so the
       edge is skipped and reported (below)
   * - step or load back across an edge already fired
     - the edge is crossed again and fires again, unless the acceptance rule
       drops it (for instance while the first pulse is still high), which is
       reported as a skip
   * - step, load, slew or ``inc_set`` shortly before an edge
     - the candidate is taken from the accumulator after the change, so the
       edge lands where the changed time puts it; nothing predicted before
       the change is used
   * - ``PPS_OFFSET`` change
     - used from the candidate test of cycle ``y`` when it was in ``glb_i``
       in cycle ``y - 1``, with the same skip and refire outcomes as a step
       (a move back across the time is a skip)
   * - ``PPS_CTRL`` enable cleared
     - candidates with ``x - 3`` at or after the change are dropped; an
       accepted edge still rises and a running pulse runs to its full width
   * - ``PPS_CTRL`` enable set
     - the first candidate with ``pps_en`` set in cycle ``x - 3`` fires
   * - ``PPS_WIDTH`` change
     - taken by the next pulse to rise
   * - increment of zero
     - no candidates; time stands still

Skipped edges
-------------

An edge is skipped when the time passes it without a pulse while the PPS is
enabled. This happens in two ways, and both are reported on ``err_o.pps_skip``:

* an accumulator update passes an edge that gave no candidate, because a step
  or a load jumped over it or an offset change moved it behind the time,
* or a candidate is dropped by the acceptance rule while ``pps_en`` is set,
  which needs an earlier edge within the last few cycles or a pulse still
  high, so it follows a step or load back, or an offset moved forward, across
  an edge that has already fired.

The first case is found by counting edges. For cycle ``y`` let
``K(y) = sec + 1`` when ``o < t`` and ``K(y) = sec`` otherwise, with ``sec``
the accumulator seconds and ``t``, ``o`` as above, so ``K(y)`` numbers the next
edge at or after the accumulator time. Without a jump an update advances
``K`` by exactly one when its cycle has a candidate and by zero otherwise.

An offset change moves the edge by the new offset minus the old one, taken
into the range from -0.5 s (excluded) to +0.5 s. So a change from 0 to
999,995,000 ns moves the edge 5 us earlier, and a change from 999,999,000 ns
to 200 ns moves it 1.2 us later. Such a change across the end of the second
also renumbers the edge, which ``W(y)`` undoes: with ``d = o(y + 1) - o(y)``,
the offsets used by the candidate tests of the two cycles, ``W(y)`` is 1 when
``d`` is above 0.5 s, -1 when ``d`` is -0.5 s or below, and 0 otherwise.

The update from ``y`` to ``y + 1`` has passed edges without a candidate when
``E = K(y + 1) - K(y) - cand(y) + W(y)``, taken modulo 2^48 as a signed
number, is above zero, where ``cand(y)`` is 1 when cycle ``y`` had a
candidate. A jump
back gives ``E`` of zero or below and is not a skip. A slew or an increment change
never skips, because the time still moves by at most one increment per
cycle.

Both cases are charged to the candidate slot of cycle ``y``, whose rise would
be in cycle ``x = y + 8``, and use the acceptance's ``pps_en`` of cycle
``x - 3``. ``err_o.pps_skip`` is high for one cycle, in cycle ``x - 2``, when
``pps_en`` was set in cycle ``x - 3`` and either ``E > 0`` or the candidate of
cycle ``y`` was dropped. One pulse stands for any number of edges passed by
one update (a load ten seconds ahead passes ten), and a slot with both causes
gives one pulse. Nothing is reported while ``pps_en`` is clear, and a
command that moves the time within the computation lead is no skip of its own:
the candidate is taken from the changed accumulator, so the edge fires where
the new time puts it, or is passed and reported like any other jump.

.. list-table:: Examples (increment 3.125 ns, edge ``L`` cycles ahead)
   :header-rows: 1
   :widths: 60 20 20

   * - event
     - pulses
     - skips
   * - step +5 us with ``L`` = 400
     - 0
     - 1
   * - step -1 us after the edge fired, pulse still high (width 1,000)
     - 1
     - 1
   * - same with width 3
     - 2
     - 0
   * - offset moved 5 us back with ``L`` = 400
     - 0
     - 1
   * - offset moved 1 us ahead after the edge fired (width 3)
     - 2
     - 0
   * - step +5 us with ``pps_en`` clear
     - 0
     - 0
   * - load five seconds ahead, edge 320 cycles after the loaded time
     - 1
     - 1
   * - step +10 ns strobed 7 cycles before the accumulator reaches the edge
     - 1
     - 0
   * - same with +50 ns
     - 0
     - 1
   * - offset 0 changed to 999,995,000 ns with ``L`` = 400
     - 0
     - 1
   * - offset 999,999,000 ns changed to 200 ns with ``L`` = 400
     - 1
     - 0

Latency summary
---------------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - path
     - cycles
   * - ``adc_valid_i`` or zero-fill deadline to ``sample_valid_o``,
       ``tick_valid_o`` and ``err_o``
     - 2 (``BG_TB_SAMPLE_LAT``)
   * - command strobe to the first changed accumulator update
     - end of cycle ``c + 1``
   * - command strobe to visible time (step, load)
     - ``T(c + 10)``
   * - accumulator to visible time
     - 8 (``BG_TB_LEAD``)
   * - new fine code before ``pps_o`` rises
     - 2 (``BG_PPS_FINE_LEAD``)
   * - ``err_o.pps_skip`` before the skipped slot's rise cycle
     - 2
   * - fine code held after ``pps_o`` falls, at least
     - 2 (``BG_PPS_FINE_HOLD``)

Samples and ticks can leave once per cycle, and every strobe produces one
sample. The time update, command handling and PPS test all run every cycle.

Unit tests
----------

Five of the tests run one bench, ``tb_tbase_core``, which compares every
output in every cycle with a cycle model written from this section
(``dv/tbase/tbase_model.cpp``) and checks the fine-code lead and hold on its
own, and that no strobe comes sooner than the DIV the bench drove in the cycle
before the previous one. The cycle model carries the loops' samples only, so
the bench drives ``adc_e_i`` as loop A's sample XOR 0x5A5A and expects that
value in ``e`` of every paired sample and zero in every inserted one. Each
scenario also requires the activity it is meant to produce, so it cannot pass
on a quiet unit. ``tb_tbase_finecode`` is a bench of its own with expected
edges worked out from the placement rule.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - what it covers
   * - ``tb_tbase_random``
     - random loads, steps, slews, increments and several strobes in one
       cycle, the largest increment with a load just before a second wrap and
       a step of almost a second, random PPS settings, a converter with
       missing, extra and early valids, ``adc_en`` toggled (also cleared for
       1 to 12 cycles only), DIV written while strobes run, and resets in
       mid-traffic; at least 1,000 samples, 10 zero fills, 20 framing errors,
       10 steps, 3 PPS edges and 100 strobes held back to their period after
       ``adc_en`` was set
   * - ``tb_tbase_pps``
     - loads that put the edge exactly on a cycle or one visible LSB either
       side, random commands near the edge, changing offsets, widths and
       increments (the largest included), ``pps_en`` toggled, resets; at
       least 1,000 edges, 50 of them with code 0 and 50 with code 31
   * - ``tb_tbase_latency``
     - ``ADC_LAT`` 0, 10, 31, 70, 100 and 4,095 at DIV 32 or a random DIV up
       to 131, a clean converter or one with missing, extra and early valids,
       steps meanwhile; the two-cycle sample latency on at least 1,000 clean
       samples and at least 10 zero fills
   * - ``tb_tbase_fineinc``
     - an increment 7 x 2^-32 ns above nominal from a load at zero, the time
       of day compared in every cycle with its closed form over 1,000,000
       cycles
   * - ``tb_tbase_finecode``
     - an edge on every fine-code boundary for four increments and offsets,
       each also one hidden LSB and one visible LSB either side, ``pps_en``
       cleared three cycles before the rise (edge dropped) or around it (edge
       kept), and two edges in a row at several gaps and widths (the second
       kept only after four low cycles)
   * - ``tb_tbase_skip``
     - the eleven skip cases of the table above, each in its own window, the
       rises and skips of every window counted against the table
