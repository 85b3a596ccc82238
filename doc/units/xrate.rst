bg_xrate: cross-rate blanking and canceller
============================================

``bg_xrate`` stands on the job stream between ``bg_sched`` and ``bg_corr``.
It remembers where every slot's next pulses will be, how strong every
tracked station was in the groups of either parity and which other stations'
pulses lay in the windows it was measured in, and for each window it decides
whether a stronger station of another id lands in it. Such a window is
blanked, or, in the canceller build, carries a cancel request that the
canceller carries out on the correlator's sample feed by subtracting the
other station's reconstructed pulse. In the build with the E channel it also
passes every predicted pulse interval of an enabled slot, with that slot's
power, to the gate of ``bg_null``. The rules, the arithmetic and the outcome
where requests meet are in the interface specification, section "Cross-rate
blanking and cancelling"; this section describes the unit that implements
them.

The unit has five parts, each a module of its own:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - module
     - job
   * - ``bg_xrate_cfg``
     - active copy of ``EN``, station id, pulses per group, code words,
       ``RATIO^2``, ``CANCEL_ALLOWED``, ``RATIO_CANCEL``, ``RATIO_CANCEL^2``
       and ``CANCEL_GAIN`` of every slot, taken from the config broadcast;
       signals enabling and disabling commits
   * - ``bg_xrate_int``
     - four interval entries per slot, written as a ring, each with its code
       bit, group parity and disabled mark; the pulse counter, group parity
       and ring position per slot
   * - ``bg_xrate_amp``
     - the per-slot tables below, computed from the amplitude stream in a
       two-stage pipeline, the pending state, and the order of every pair of
       slots, formed two cycles after the tables
   * - ``bg_xrate_decide``
     - the decision pipeline and the job FIFOs
   * - ``bg_xrate_cancel``
     - the subtraction on the sample feed (canceller build only)

The tables of ``bg_xrate_amp`` are those of the interface sections "Held
stations" and "Order of a pair", one entry per slot or per pair of slots:

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - table
     - bits per slot
     - use
   * - ``U_0``, ``U_1``
     - 2 x 33
     - interferer test, cancel limit and the order of a pair
   * - ``H_0``, ``H_1``
     - 2 x 32
     - whether a relation is held, and whether a beat meets the slot
   * - ``T_0``, ``T_1``
     - 2 x 64
     - span of the windows behind ``U_q``, for the meet test
   * - ``G_0``, ``G_1``
     - 2 x 2
     - age of ``U_q`` in the slot's tokens, up to 2, for the meet test
   * - ``K_0``, ``K_1``
     - 2 x 1
     - ``U_q`` from a beat with a loop part at tracking's clamp: the
       relation test, the order and the cancel conditions
   * - ``V_0``, ``V_1``, ``S_0``, ``S_1``
     - 2 x 33, 2 x 5
     - cancel limit of a held relation (canceller build)
   * - ``C_0``, ``C_1``, ``Z_0``, ``Z_1``
     - 2 x 96, 2 x 1
     - cancel request and whether its amplitude was clamped (canceller
       build, the E channel's part with it only)
   * - ``A_0``, ``A_1``
     - 2 x 1
     - parity of the cancel amplitude in a held relation
   * - ``L``
     - 1
     - parity of the cancel amplitude in a relation that is not held, and
       the parity a beat meets first (kept in both builds)
   * - ``P``
     - 33
     - gate stream (kept with the E channel only)
   * - ``W``, ``Wq``, ``Wk``, ``Ws``
     - 32, 1, 1, 5
     - pending state, taken by the next amplitude beat
   * - ``Wf``, ``Wl``
     - 64, and 1 for whether a window has joined
     - pending span, taken with ``W``
   * - order
     - 3 per pair
     - whether the pair has an order, and which of the two it names the
       louder; 496 pairs

Amplitude pipeline
------------------

A beat taken on the amplitude port in cycle ``t`` is registered with its
slot's ``CANCEL_GAIN``, and in ``t + 1`` the four squares of the loop parts
and the six gain products are formed, together with two flags: a loop part at
tracking's bound of -32,767 or 32,767, and any part at it. In ``t + 2`` the
power and the rounded and clamped cancel amplitude are finished and the
tables of the slot are written. ``Z_q`` follows every beat and is set when
any part was at the bound or the gain rule's clamp changed a product. ``K_q``
takes the loop flag alone, so the E channel never changes a blanking
decision, and follows ``U_q`` with ``T_q`` and ``G_q = 0`` on uncancelled
beats. The pending
span keeps the ``lo`` of the first window that joins after the slot's last
token or beat and the ``hi`` of the latest, and is emptied with ``W``. Every
plain token raises both ages of its slot by one, up to 2, after a beat in
the same cycle, and a start token clears them.

Every uncancelled beat then walks two order stages, also one with an empty
held set, because it drops the orders of the slots it did not hold:

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - stage
     - cycle
     - work
   * - o1
     - ``t + 3``
     - for every slot ``y`` and parity ``c``, from the tables as written in
       ``t + 2``: whether ``y`` meets the beat's slot ``x`` (``y`` held,
       ``U_c(y) > 0``, bit ``x`` of ``H_c(y)``, ``G_c(y) < 2`` and both span
       differences below 2^31), and the compares ``U_c(y) > u`` and
       ``U_c(y) < u``
   * - o2
     - ``t + 4``
     - per ``y`` the parity ``c`` (``L(y)`` when ``y`` meets there),
       ``K_c(y)`` against the beat's loop flag, the compares of that parity,
       and the louder of the two; at the end of the cycle the order of every
       pair ``(x, y)`` with a ``y`` that meets is written, and that of every
       pair with a ``y`` outside the held set is cleared

Reading in ``t + 3`` rather than in the write cycle costs one stage but
keeps the 33-bit compares and span differences in a stage of their own,
behind only the table registers, and it makes the second beat of an event
find the first even when the two come in consecutive cycles. The o1 and o2
stages hold one beat each, so the port keeps taking a beat every cycle. A
start token of ``x`` or ``y`` in ``t + 3`` or ``t + 4`` came after the read
and drops the write of that pair (a start token in ``t + 2`` has already
cleared the tables that o1 reads), so no order is ever formed from a power
measured before a start token. A start token of ``x`` drops the clears as
well, since it clears the whole row itself, while the clear of a pair with a
``y`` outside the held set needs no such check: no newer order of that pair
can have been written before it. In the write cycle the start token's own
clear of its row and column wins.

Each order is kept once per pair, as an ``ordered`` bit and two ``louder``
bits, and both directions of ``ordered_o`` and ``louder_o`` are wired from
it, so the order is symmetric and has no diagonal by construction. The
assertions at the end of the module check the symmetry, that no pair names
both slots the louder, that a louder bit stands only with an order, that
orders are written only towards held slots, and that after a beat's write
its slot has no order with a slot outside its held set.

Ports
-----

The struct types are type parameters with the ``bg_pkg`` defaults
(``glb_t``, ``cfgbc_t``, ``xint_t``, ``amp_t``, ``job_t``, ``feed_t``,
``gate_t``). ``CFG`` is the configuration parameter, of which ``cancel_en``,
``e_en`` and ``num_slots`` are used, and ``FE_DELAY_Q4`` (default
``bg_pkg::BG_FE_DELAY_Q4``) must match the value given to ``bg_sched``.

.. list-table::
   :header-rows: 1
   :widths: 30 6 18 46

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
     - ``xrate_guard`` and ``cancel_en`` (register ``XRATE_CTRL``)
   * - ``cfg_valid_i``, ``cfg_ready_o``, ``cfg_i``
     - in
     - ``bg_cfgbc_t``
     - config broadcast; words 0, 7 and 15 are used
   * - ``xint_valid_i``, ``xint_ready_o``, ``xint_i``
     - in
     - ``bg_xint_t``
     - predicted pulse intervals from ``bg_sched``
   * - ``amp_valid_i``, ``amp_ready_o``, ``amp_i``
     - in
     - ``bg_amp_t``
     - per-channel amplitudes from ``bg_track``
   * - ``job_valid_i``, ``job_ready_o``, ``job_i``
     - in
     - ``bg_job_t``
     - jobs from ``bg_sched``'s queue
   * - ``job_valid_o``, ``job_ready_i``, ``job_o``
     - out
     - ``bg_job_t``
     - the same jobs with ``blank`` and ``cancel`` decided, to ``bg_corr``
   * - ``feed_valid_i``, ``feed_i``
     - in
     - ``bg_corr_feed_t``
     - ``bg_corr.feed_o``, no ready
   * - ``feed_valid_o``, ``feed_o``
     - out
     - ``bg_corr_feed_t``
     - to ``bg_corr.feed_i``, no ready
   * - ``ctap_bank_o``, ``ctap_addr_o``
     - out
     - 1, 6
     - cancel-tap address of the beat on ``feed_i``, to ``bg_corr``
   * - ``ctap_i``
     - in
     - ``bg_cplx16_t [1:0]``
     - the addressed tap (element 0) one cycle later; element 1 is not used
   * - ``gate_valid_o``, ``gate_o``
     - out
     - ``bg_gate_t``
     - intervals of enabled slots with their power, to ``bg_null``, no
       ready; 0 without the E channel

``cfg_ready_o``, ``xint_ready_o`` and ``amp_ready_o`` are low while
``rst_ni`` is low and in the first cycle after its release, and high
otherwise, so the unit never back-pressures the broadcast, the intervals or
the amplitudes. ``job_ready_o`` is low in the same cycles and while twelve
jobs are in the unit. A beat taken on the broadcast while another unit holds its
ready low is taken again, which changes nothing.

Decision timing
---------------

Every job is written into a twelve-entry payload FIFO in its handshake cycle
and walks through ten stages alongside, which carry only the fields the
decision needs. The stages read the tables as below (cycle ``c`` is the
handshake cycle, ``x`` the window's slot and ``p`` its parity):

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - stage
     - cycle
     - work
   * - 1
     - ``c + 1``
     - window span; own ``U_0``, ``U_1``, ``V_0``, ``V_1``, ``S_0``,
       ``S_1``, ``H_0`` and ``H_1``, and whether ``U_0`` and ``U_1`` are both
       0; each own ``U_q`` times each byte of ``RATIO^2``; each own ``U_q``
       and ``V_q`` times the low and the high seven bits of
       ``RATIO_CANCEL^2``; station id, ``CANCEL_ALLOWED`` and
       ``RATIO_CANCEL``; whether the window's group is a re-measure group
       (``seq mod 16`` below 2), and whether a start token of the window's
       slot was in stages 1 to 8 at the handshake; own ``K_0`` and ``K_1``
   * - 2
     - ``c + 2``
     - overlap of the 128 stored intervals against the span, with each
       entry's parity and every slot's ring position; station ids;
       thresholds ``RATIO^2 * U_q(x)`` and the products
       ``RATIO_CANCEL^2 * U_q(x)`` and ``RATIO_CANCEL^2 * V_q(x)`` as sums
       of their two partial products; which own ``U_q`` are above 0;
       expiry of far-past entries
   * - 3
     - ``c + 3``
     - for the 32 slots and the four parity pairs ``(qx, qy)``,
       ``256 * U_qy(y) > RATIO^2 * U_qx(x)``; bit ``x`` of every slot's
       ``H_0`` and ``H_1``, and for each pair whether it is held (``y`` in
       ``H_qx(x)`` and ``x`` in ``H_qy(y)``); which ``U_q(y)`` are above 0,
       and ``K_0(y)`` and ``K_1(y)``; ``py`` from the most recent
       overlapping entry of every slot; the slots that overlap; row ``x`` of
       the orders (whether the pair has one and whether it names ``y`` the
       louder); both ``U_q(y)`` of every slot are kept for the cancel limit
   * - 4
     - ``c + 4``
     - relations r1, r2 and r3 of every slot, complete, held, and holding
       when not held (at ``RATIO``, or ``K_qy(y)`` 1 and ``K_qx(x)`` 0);
       the interferer test of every slot (the
       order where the pair has one, else a relation that holds); the
       interferer's relation (the first complete held one, else the first
       that holds, else the first complete one), whether it is held, and its
       ``U_qy(y)`` and ``K_qy(y)``; the interferer bit of every entry
   * - 5
     - ``c + 5``
     - interferer count (none, one, more) and the one-hot select; the
       interferer's ``py`` and relation ``(qx, qy)``; by ``qx`` the own
       ``V_qx``, ``S_qx``, ``RATIO_CANCEL^2 * U_qx`` and
       ``RATIO_CANCEL^2 * V_qx``; whether the relation is held, and whether
       the held limit on the cancelled power applies (held, ``V_qx > 0`` and
       ``S_qx = y``); the interferer's ``U_qy(y)`` and ``K_qy(y)`` from the
       stage-3 read
   * - 6
     - ``c + 6``
     - the interferer's entry (first sample, code bit, disabled mark), its
       ``EN``, and the cancel amplitude with its ``Z``, of the parity that
       ``A_py(y)`` picks in a held relation and of ``L(y)`` in one that is
       not held; ``CANCEL_EN``; the cancel conditions other than the limit;
       the plain limit ``64 * Uy <= RATIO_CANCEL^2 * Ux`` and the product
       ``49 * Uy`` of the held limit; tap-0 sample of the source
   * - 7
     - ``c + 7``
     - offset; the held limit ``49 * Uy <= RATIO_CANCEL^2 * V_qx(x)``
   * - 8
     - ``c + 8``
     - none, the job is carried
   * - 9
     - ``c + 9``
     - the cancel limit by the interferer's relation (the held limit on the
       cancelled power, or a re-measure group; always within for a held
       relation without a cancelled power against ``y``; the plain limit for
       one that is not held); no blank or cancel without a measured power; a
       token empties its slot's pending state, and a start token clears
       every table of its slot
   * - 10
     - ``c + 10``
     - the decision is written into the decision FIFO; an unblanked window
       is reported to the pending state with its overlapping slots, its
       parity, its span (``lo`` and ``hi`` of the overlap test) and its
       cancel request

The job is valid on ``job_o`` in cycle ``c + 11`` when the FIFOs are empty,
and a stream of jobs passes at one per cycle. A start token clears its
slot's tables when it leaves stage 9. Windows behind it that read the tables
earlier see the clear through a compare with the tokens in the stages ahead
(stages 1 to 8 in the handshake cycle for the reads of stage 1, whose results
stage 2 zeroes, and 4 to 9 for stage 3), so the clear is exact in job order.
Stage 3 masks an order where a start token of either of its two slots is
ahead. Stage 6 needs no compare, because a single
interferer's start token ahead of the window would have been in stages 4 to
6 at stage 3 and cleared its power and its orders there. Every token empties its slot's
``W`` and ``Wk`` when it leaves stage 9. The token wins over the window one
stage ahead of it, which updates the pending state in the same cycle, so
that window's slots and cancel flag are dropped while ``Wq`` takes its
parity, except behind a start token, which clears ``Wq`` as well. An amplitude beat of the slot written in the token's cycle is taken
as ahead of a plain token, so it takes the pending state before the
emptying, and as behind a start token, so it lands in the cleared tables as
a measured amplitude of parity 0 with an empty held set. The other inputs
update the tables in the cycle after their handshake (intervals, settings),
two cycles after it (the disabled mark) and three cycles after it
(amplitudes, which also take the pending state), which gives the visibility
rule of the interface specification. An amplitude beat in the cycle of a
window's pending update takes that window's slots, parity and cancel flag,
so a beat accepted eight or more cycles after the window's handshake holds
them. A beat accepted seven cycles after a token's handshake is written in
the token's cycle.

The canceller takes the tap address from ``feed_i`` in the beat's own cycle
and returns the beat five cycles later: the tap with its code sign is
registered, then the four products with the amplitude of the beat's channel
(``amp0``, ``amp1`` or ``amp2`` by ``feed_i.chan``), the complex sums with
rounding, and the saturated difference. Beats without a cancel request and
beats outside the source's 64 taps go through the same stages unchanged.

Measured in ``xrate_corr`` with the real correlator of the default build,
windows follow each other every 237 cycles (79 per channel) with the
canceller in the feed and a cancel request on every window, the same as
without it, and windows of 16 own taps with all 64 source taps every 93
cycles.

Synthesis of the unit alone at the ASAP7 slow corner (``make synth
TOP=bg_xrate LIST=rtl/xrate.f``, default build) gives 214,751 cells, 49,337
of them registers, and meets the 3,125 ps clock with 45 ps to spare by the
synthesis estimate, which trades spare time for area (a build for speed would
have about 917 ps). The latest path is stage 1's product of an own
``U_q`` with seven bits of ``RATIO_CANCEL^2``, behind the select of the
window's slot.
The compare with the start tokens ahead is made in the handshake cycle and
registered, and stage 2 zeroes the products it flags, so the compare stays
off that path. Stage 3 reads the powers of every slot once and carries them
to stage 6 (2,112 bits in stage 4, and in stage 5 the 1,056 bits of each
slot's power in its relation), so that the cancel limit uses the read of the
interferer test. The
row of the window's slot in the order tables is read in stage 3 beside the
compares, and stage 4 lets a slot's order override its relations with one
select per slot, so the order stays off the compare path. We keep
``RATIO^2`` and ``RATIO_CANCEL^2`` per slot so that the own products of
stage 1 are each one byte or seven bits wide. Stages 7 and 8 hold no
arithmetic since the held limit became one compare, and are kept so that the
timing of the tables against the job stream stays as the interface gives it.
Most of the registers hold the tables (674 bits a slot with the pending
state, 21,568 for 32 slots, of which
6,144 are the cancel amplitudes of both parities and 4,096 the spans), the
1,488 bits of the pair orders, the 8,192 bits of the four intervals per slot and the twelve-entry
payload FIFO (5,064 bits, kept as two halves because synthesis limits the
size of one inferred memory).

Four intervals per slot are enough because a slot's fourth interval after a
pulse arrives at least ``4 * 320 - 384 = 896`` samples after the pulse's
first sample, while a window that overlaps the pulse falls due at most
``625 + GUARD`` samples after it. The interface section gives the bound.

With the E channel a window takes 240 cycles in the correlator, so the 32
windows that can fall due together leave the job queue over 32 x 240 + 300
cycles, 249 input samples at ``DIV`` 32, which is more than the 207 samples
that the four intervals leave at ``GUARD`` 64. A window is decided within 11
cycles of entering this unit, though, and the twelve jobs held here and the
correlator's head and running window are ahead of it, so the last of the 32
enters after 18 windows and a 300-cycle stall, about 4,650 cycles or 145
input samples. This count comes from reasoning only, and no test holds a
window that long.

The canceller's suppression is computed in floating point by
``xrate_suppression`` from the front end's filters and the placement rule: a
standard pulse cancelled at its grid point leaves 2.0 % of its correlation
peak on average and 3.6 % at worst over 32 start fractions, with either the
raw envelope or the received shape as the template. An amplitude whose phase
is off by ``a`` leaves ``2 sin(a / 2)`` on top: 11.8 % at 6.75 degrees, which
a source GRI of 23,130.1875 samples gives over the one group of the
amplitude of a relation that is not held, and 23.5 % at 13.5 degrees over
the two groups between its amplitudes of one parity in a held relation.

Gate stream
-----------

With ``CFG.e_en`` every interval taken on ``xint_i`` leaves on ``gate_o``
in the next cycle, with ``gate_valid_o`` high for that one cycle, when its
slot's ``EN`` is set in the active settings. The beat carries the interval's
``slot``, ``first`` and ``last`` and ``power``, the slot's ``P`` as the
table holds it in the interval's handshake cycle, so an amplitude beat is
seen by intervals that arrive three or more cycles after it, the same
visibility as for a window, and the clear by a start token by intervals that
arrive ten or more cycles after the token's handshake. ``P`` is the power over loops 0 and 1 of the
slot's last amplitude beat, whatever its parity and whether its group was
cancelled, and 0 after reset and after the slot's start token. The
interferer test does not use it. No held set travels with it, so the power
of a slot whose windows held a stronger station's pulse includes that pulse,
and the slot is gated as a strong one, as is the stronger station itself. Intervals of a slot that is
not enabled leave nothing, and ``bg_null`` takes one beat per cycle, so the
stream needs no ready. An assertion checks that every beat follows an
interval of its slot taken in the cycle before. Without the E channel
``gate_o`` and ``gate_valid_o`` are 0.

Reduced build
-------------

With ``CFG.cancel_en`` = 0 the canceller is not built: ``feed_o`` and
``feed_valid_o`` are wires from ``feed_i`` and ``feed_valid_i``, the tap
address is 0, ``CANCEL_ALLOWED`` and ``CANCEL_GAIN`` are kept as 0, and no
job leaves with ``cancel.en`` set. Blanking works as in the default build.
Without the E channel (also cleared in the reduced build) the E channel's
amplitude is taken as 0, so ``cancel.amp2`` is 0, and the gate stream is
silent.

Reset
-----

``rst_ni`` clears the settings copy, the interval entries and their marks,
the pulse counters, parities and ring positions, every table of every slot,
the orders, the pending state and the order stages, the stage valids, both FIFOs, the canceller's valids
and ``gate_valid_o``. Jobs and feed beats in flight are dropped. The interval
values and parities and the payload data are not cleared, because every use
is qualified by a cleared valid bit.

Unit tests
----------

The testbenches in ``dv/xrate`` check the unit against a model written from
the interface specification inside the testbench. Events on the settings,
interval and amplitude ports are kept at least two cycles before and ten
cycles after each job handshake, so every outcome is exact, except in
``xrate_pending``, which places them on the cycles that the decision timing
above names. Jobs come in bursts and the output has random back-pressure.
Each test also checks that its scenario produced the outcomes it is meant to
cover, so it cannot pass on a unit that blanks or cancels nothing. The model
keeps the tables and the pending state by the interface's rule, and a window's
parity is its group's wherever a test follows groups. Every amplitude beat also carries a random E channel
amplitude, which must reach ``cancel.amp2`` by the gain rule and must not
change ``P``, and the model predicts every gate beat: in the default build
each test requires at least five gate beats and one with a nonzero power, the
random and reset tests also an interval of a disabled slot that is not gated,
and the reduced build requires none.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - what it covers
   * - ``xrate_pair``
     - two slots on GRIs of 20,000 and 23,130.1875 samples, the second 20 dB
       stronger, placed as the scheduler places them, 24 groups each; the
       stronger pulse starts inside the weaker window while its own window
       comes later (22 such cases); blanking in the first half, cancelling
       in the second
   * - ``xrate_dense``
     - two slots at a spacing of 320 samples (GRIs 5,000 and 5,700, the
       second 10 to 20 dB stronger), guard 64, windows held up to 200 samples
       after they fall due; the testbench also keeps every interval ever
       sent and requires that the kept four find every overlap (with two
       kept, 119 of 158 overlapping windows were missed); blanking, then
       cancelling, then a cancel limit of 4.0
   * - ``xrate_suppression``
     - the canceller's suppression in floating point (above), required at
       most 2.5 % on average and 4 % at worst
   * - ``xrate_ratio``
     - the relation compare at equality and one above it, ratios 0, 16 and
       255, the span edges with guards 0 and 20 and tap counts 0, 16, 64 and
       100, and 300 random ratio and power pairs, all windows of parity 0; the
       same equality cases again through r2 and r3, with the powers held in
       the other parities
   * - ``xrate_second``
     - a second interfering station, both pulses of one station, a second
       station below the ratio, cancel not allowed, cancel disabled, and a
       cancel limit of 2.0 with a source exactly at it (cancelled) and one
       power step above it (blanked), all taken on measured powers
   * - ``xrate_same_id``
     - a far stronger slot with the same station id never blanks; lost
       windows and tokens pass unchanged
   * - ``xrate_disable``
     - a source disabled mid-group (blank instead of cancel), enabled again
       (old intervals blank, new ones cancel), a restart resetting the pulse
       count and the code bits, and a start token clearing the amplitude
   * - ``xrate_random``, ``xrate_random_seed2``
     - random settings, commits, intervals, amplitudes, window parities,
       guards, cancel enables, cancel limits and job bursts around a sample
       index that wraps 2^32
   * - ``xrate_burst``
     - 32 slots, four bursts of 64 jobs back to back, output ready at 100,
       50, 70 and 90 percent
   * - ``xrate_reset``
     - reset in the middle of a job burst, every input offered in the first
       cycle after the release (none taken) and taken once in the next, then
       random traffic again
   * - ``xrate_hold``
     - two stations on GRI 2,000 with one pulse and all code bits 0, 60
       samples apart and 23 times apart in power, so that every window holds
       the other pulse; each window's parity is its group's, and the
       testbench makes each amplitude as tracking would (a passed window
       holds 0.63 of the other pulse, a cancelled one 0.63 of what the
       subtraction leaves, so it also loses part of its own pulse, and a
       blanked group sends none). Committed together at ``RATIO`` 48 and
       255, the strong slot tracked first with the weak one enabled later
       (``RATIO_CANCEL`` 100), and the weak slot tracked first with the
       strong one enabled two groups later; from the group after both have
       started, every weak window must be blanked (cancelled where the
       canceller is built) and every strong one must pass
   * - ``xrate_flip``
     - the cases of ``xrate_hold`` with the weak station's pulse positive in
       A groups and negative in B groups and the strong one's negative in
       both, so the sign between them flips every group, and each pulse in
       the other window at 0.7 with its carrier half a cycle off, so that the
       weak slot's power of an A group exceeds the strong slot's power of a B
       group; the strong slot also enabled three groups after the weak one.
       The same requirement from the group after both have started
   * - ``xrate_limit``
     - the cancel limit on held pairs set up with ``V``, ``S`` and ``H`` of
       one parity (the source's power holding the window's slot): the first
       cancel of a held relation without a cancelled power, a source exactly
       at ``49 Uy = RATIO_CANCEL^2 V`` (``Uy`` 6.4e8, ``V`` 4.9e8,
       cancelled) and one power step above it (blanked) at ``RATIO_CANCEL``
       8, the largest source power within the limit and one above it at 127
       with powers near 2^32, the window one step beyond in a re-measure
       group (cancelled), equal powers followed by a cancelled power of 1
       (blanked), a held source other than the one ``S`` names (cancelled),
       and the plain limit of a clean relation (blanked); then the pair of
       ``xrate_hold`` at ``RATIO_CANCEL`` 50, where ``V`` is about 0.36 of
       the weak slot's own power: with all code bits 0 the source's power
       holds the weak pulse in phase, so ``49 Uy > RATIO_CANCEL^2 V`` and the
       weak slot is cancelled in its two groups without ``V`` and blanked
       from then on, and with the codes of ``xrate_flip`` the source's power
       holds it out of phase and is within the limit, so the weak slot is
       cancelled in every group after its first (blanked in the reduced
       build)
   * - ``xrate_parity``
     - the parity kept with each interval: two overlapping intervals of one
       station of different parities, with the most recent first and last in
       the ring and a newer interval that does not overlap, a restart of the
       source between them, and pulses per group of 1 and 3; r1, r2 and r3
       chosen by which powers are present; in a clean relation the source's
       latest cancel amplitude, also where it is not of the pulse's parity,
       and in a held relation the amplitude of the pulse's parity rather than
       the latest, and of the other parity while the first has none
   * - ``xrate_pending``
     - amplitude beats six, seven and eight cycles after a plain token and a
       start token, a beat in the cycle of a window's pending update, a
       window, a token and a beat meeting in one cycle, and a token between a
       cancelled window and its amplitude (the beat is a measured power that
       removes the pair's order, so the window passes, where a cancelled
       power would fail the held limit and blank it); each case is judged by the outcome
       of a later window that differs with the parity and the table that the
       beat wrote, against a strong slot whose power holds the weak one where
       the case turns on the held set and a clean one where it turns on
       ``RATIO``
   * - ``xrate_lock``
     - the harness of ``xrate_hold`` with the strong station 125 samples after
       the weak one and 4.8 times its amplitude, its pulse entering the weak
       window at ``rho = -0.20``, so that the weak slot's first measured power
       is about 0.1 % of its own; strong slot tracked first, weak one enabled
       at group 3 with ``RATIO_CANCEL`` 100, all code bits 0 and the codes of
       ``xrate_flip``; every weak group after the first must be cancelled
       (blanked in the reduced build) and every strong one must pass
   * - ``xrate_remeasure``
     - the harness of ``xrate_hold``, each window carrying its group number
       as its sequence, stations 55 samples apart (``rho = -0.7``), the
       strong slot tracked first and the weak one enabled at group 3: at
       ``RATIO_CANCEL`` 17 an amplitude ratio of 2 (all code bits 0) and of 4
       (codes of ``xrate_flip``), where the held limit refuses from group 6
       (``49 Uy`` at least 1.1 times ``RATIO_CANCEL^2 V``), so the weak slot must be cancelled in groups 4, 5, 16, 17, 32 and 33
       and blanked in all others up to 35; at ``RATIO_CANCEL`` 40 a ratio of
       2 whose strong signal rises to 18,000 LSB at group 8, so that the
       cancelled powers of groups 8 and 9 are too low and the weak slot must
       be blanked in groups 10 to 15 and cancelled in all others from group
       4 to 23; the strong slot must always pass (the weak one is blanked
       throughout in the reduced build)
   * - ``xrate_stale``
     - the harness of ``xrate_hold`` with stations 1.96 apart in power, 55
       samples apart (``rho = -0.63``), the weak slot tracked alone until the
       strong station comes on the air and its slot is enabled (groups 2 and
       3); from the group after that on the weak slot must be blanked and the
       strong one must pass
   * - ``xrate_early``
     - the harness of ``xrate_hold`` with a station 15 times the weak one in
       amplitude, 151 samples later (``rho = 0.10``), on the air from group 0
       but enabled at group 1 or 2, ``RATIO_CANCEL`` 100; after the first
       cancel of each parity every weak group must be blanked and every
       strong one must pass (the re-measure groups 0 and 1 come before that)
   * - ``xrate_mixed``
     - mixed relations, each slot measured in parity 0 only: a weak window
       whose power is clean against a strong power that holds the weak slot,
       100 times the weak one, at ``RATIO`` 48 (blanked) and 255 (passes,
       and blanked at 300 times), and at ``RATIO_CANCEL`` 64 (the plain limit
       refuses, blanked) and 127 (cancelled); a stronger window whose power
       holds the weaker pulse out of phase (3.6e6) against the weaker slot's
       clean 6.8e6 at ``RATIO`` 48, which passes, as does the weaker window
   * - ``xrate_token``
     - a weak slot at ``RATIO`` 255 next to a station about 23 times
       stronger whose power holds the weak slot, three pairs of slots,
       windows of parity 0: a window that passes with the strong pulse in a
       group without amplitude, a token that follows a passing window in the
       same burst and one that comes just ahead of it; after each the weak
       slot's next overlapping window must pass (only the strong side holds
       the other), and once an amplitude follows a passing window it must be
       blanked
   * - ``xrate_heldlimit``
     - the held limit against ``V`` alone: a source one power step above
       ``49 Uy = 64 V`` at ``RATIO_CANCEL`` 8 (``Uy`` 522,448,980 against
       ``V`` 4e8, blanked, and cancelled in a re-measure group), ``V`` a
       quarter of ``Uy`` where the plain limit on ``Ux`` would refuse
       (cancelled), a third slot held by either side with a tiny ``V``
       (blanked), an order removed when the window stops holding the source
       and formed again at the next crossing, an E part at the clamp that
       does not decide the order, and a clamped power that exceeds
       ``RATIO`` 255 where one step inside the clamp does not
   * - ``xrate_order``
     - the order of a pair: formed by the second amplitude of an event
       whichever slot sends first, also in consecutive cycles; neither
       louder for equal powers; a beat with a loop part at the clamp the
       louder; no order from a power of age 2 or with a span apart; a start
       token removes it
   * - ``xrate_gri``
     - two held slots on different GRIs whose powers of different events
       disagree (one 25.3 samples after the other, 0.563 samples later each
       group, and four more geometries, two with one slot started three
       groups late): from the
       group after both have powers every window of the quieter slot is
       blanked or cancelled and no window of the louder one is blanked
   * - ``xrate_clamp``
     - a source whose beat has a part at -32767 or 32767, or whose gain
       product passes the clamp of ``C``: its pulse is blanked, never
       cancelled, also in re-measure groups, and an E part at the clamp
       refuses it where the E channel is built
   * - ``xrate_feed``
     - the canceller alone: 600 windows of random tap counts, offsets, code
       signs, amplitudes and samples (with extremes that saturate), gaps in
       the feed, marker beats, a reset with beats in flight, every channel of
       the build; each beat exact, once, in order and five cycles late
       (passing straight through in the reduced build), and at least 300
       changed E channel samples in the default build
   * - ``xrate_corr``
     - ``bg_xrate`` in front of ``bg_corr``: every delay point of 36 windows
       against the correlation of the cancelled samples on all three
       channels (64 own taps, then 16 own taps with the source's 64), the
       time between windows against the 240 cycles of three channels, and
       the one gate beat of the source's interval (default build only)

Every test except ``xrate_corr`` and ``xrate_suppression`` runs in the
default and the reduced build.
