bg_corr: correlator
===================

``bg_corr`` correlates the 250 kHz baseband of both loops, and of the E
channel in the build that has it, against each slot's envelope template. Its datapath follows the Convolution Engine of Qadeer et
al., "Convolution Engine: Balancing Efficiency and Flexibility in Specialized
Computing" (ISCA 2013), section 4: one sample shift register feeds 16 complex
multiply lanes by shifted broadcast, a coefficient register supplies the
template, and a reduction tree can be tapped after 4:1, 8:1 and 16:1. Tracking
uses the lanes as 16 independent accumulators, one per delay point (DELAY
mode). Acquisition uses the tree to form 1, 2 or 4 short tap sums per cycle
(SUM16, SUM8 and SUM4 modes).

The unit is split into the wrapper ``bg_corr``, the template RAM with its
loader and host port (``bg_corr_tpl``), the sample ring and window sequencer
(``bg_corr_feed``), the acquisition sequencer (``bg_corr_acq``), the multiply
and reduce datapath (``bg_corr_engine``) and the result buffer
(``bg_corr_out``).

Ports
-----

Every stream is a packed ``bg_pkg`` struct with a valid/ready handshake unless
the table says otherwise. The struct types are type parameters with the
``bg_pkg`` types as defaults, and ``CFG`` is the usual configuration
parameter. ``CFG.cancel_en`` and ``CFG.e_en`` change this unit.

.. list-table::
   :header-rows: 1
   :widths: 26 6 22 46

   * - port
     - dir
     - type
     - use
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - core clock, asynchronous active-low reset
   * - ``bb_i``, ``bb_valid_i``, ``bb_ready_o``
     - in
     - ``bg_bb_t``
     - 250 kHz samples from the front end; ``bb_ready_o`` is high whenever
       the unit is out of reset, so every beat is written
   * - ``job_i``, ``job_valid_i``, ``job_ready_o``
     - in
     - ``bg_job_t``
     - window and token jobs from the scheduler's queue
   * - ``rsp_o``, ``rsp_valid_o``, ``rsp_ready_i``
     - out
     - ``bg_corr_rsp_t``
     - results to tracking, in job order; tracking may hold ``rsp_ready_i``
       low
   * - ``tpl_req_i``, ``tpl_req_valid_i``, ``tpl_req_ready_o``
     - in
     - ``bg_tpl_req_t``
     - host access to the template RAM
   * - ``tpl_rsp_o``, ``tpl_rsp_valid_o``
     - out
     - ``bg_tpl_rsp_t``
     - read data, valid for one cycle, one cycle after the read request's
       handshake; no ready
   * - ``acq_req_i``, ``acq_req_valid_i``, ``acq_req_ready_o``
     - in
     - ``bg_acq_req_t``
     - acquisition chunk header
   * - ``acq_smp_i``, ``acq_smp_valid_i``, ``acq_smp_ready_o``
     - in
     - ``bg_acq_smp_t``
     - acquisition sample beats of the current chunk
   * - ``acq_rsp_o``, ``acq_rsp_valid_o``, ``acq_rsp_ready_i``
     - out
     - ``bg_acq_rsp_t``
     - acquisition tap sums
   * - ``feed_o``, ``feed_valid_o``
     - out
     - ``bg_corr_feed_t``
     - canceller hook, samples out; no ready
   * - ``feed_i``, ``feed_valid_i``
     - in
     - ``bg_corr_feed_t``
     - canceller hook, samples back; no ready
   * - ``ctap_bank_i``, ``ctap_addr_i``
     - in
     - 1, 6
     - canceller tap read address, every cycle
   * - ``ctap_o``
     - out
     - ``bg_cplx16_t [1:0]``
     - cancelled station's taps ``addr`` (element 0) and ``addr + 1``
       (element 1), one cycle after the address
   * - ``err_o``
     - out
     - ``bg_err_t``
     - ``lost_window`` is a one-cycle pulse with ``slot`` when the unit finds
       a window's samples overwritten; the other flags are always 0 and
       ``slot`` is 0 without a pulse

Jobs and results
----------------

Jobs are handled strictly in order, and every job gives its results in the
same order on ``rsp_o``. A job is classified when it reaches the head of the
window sequencer.

.. list-table::
   :header-rows: 1
   :widths: 40 14 46

   * - job
     - ``res``
     - beats
   * - ``kind`` not ``BG_JOB_WINDOW`` (``BG_JOB_TOKEN`` and the unused codes)
     - TOKEN
     - one beat
   * - window with ``lost`` set
     - LOST
     - one beat
   * - window with ``blank`` set and ``lost`` clear
     - BLANK
     - one beat
   * - other window whose oldest sample is overwritten (see the ring)
     - LOST
     - one beat, and an ``err_o.lost_window`` pulse
   * - other window
     - OK
     - 16 beats, ``point`` 0 to 15, ``last`` on point 15

A one-beat result has ``point`` 0, ``last`` 1 and ``c0`` = ``c1`` = ``c2`` = 0. Every
beat carries the job exactly as it was received in ``rsp_o.job``.

Window arithmetic
-----------------

A window has a tap count ``NT`` taken from ``job.ntaps``: 0 and every value
above 64 mean 64, and 1 to 64 are used as they are. The tap count lets a slot
correlate against a short leading-edge template while another user of the
same template RAM (the canceller) still sees all 64 taps. For channel ``l``
(``s_0`` is ``bb.loop0``, ``s_1`` is ``bb.loop1`` and, with ``CFG.e_en``,
``s_2`` is ``bb.loop2``), delay point ``d`` (0 to 15) of a window with start
``m0`` is

``C_l[d] = sum over j = 0 .. NT-1 of s_l[m0 + d + j] * g[j]``

with ``g[j] = h[j]`` when ``code_neg`` is 0 and ``g[j] = -h[j]`` when it is
1, where ``h`` is the template of ``job.slot`` as stored (both parts already
saturated to plus or minus 32,767, so the negation is exact). The window
reads samples ``m0`` to ``m0 + 14 + NT``. The product is the ordinary complex
product,

``re = s.re * g.re - s.im * g.im`` and ``im = s.re * g.im + s.im * g.re``,

formed exactly. Each real product of two 16-bit operands fits 31 bits plus
sign, each complex part fits 33 bits, and all sums are exact two's complement
integers with no rounding, truncation or saturation anywhere. The largest
possible magnitude of a part is 64 x 2 x 32,768 x 32,767, just under 2^38,
so the 40-bit results can never overflow. ``rsp_o.c0`` is ``C_0[d]``,
``rsp_o.c1`` is ``C_1[d]`` and ``rsp_o.c2`` is ``C_2[d]`` for ``d = point``.
Without the E channel ``c2`` is 0 and ``bb.loop2`` is not read.

In the datapath, lane ``d`` owns delay point ``d``. Loop 0's samples are
pushed into the shift register one per cycle, and once the first 16 are in,
every push broadcasts coefficient ``g[j]`` to all lanes while lane ``d``
reads the sample ``d`` places after the oldest of the newest 16. After
``NT`` such steps the 16 accumulators hold ``C_0``, they are copied into the
result buffer, and loop 1 follows with the same coefficients, then the E
channel when it is built. With ``K`` channels (2, or 3 with ``CFG.e_en``) a
window therefore takes ``K x (15 + NT)`` cycles of the datapath, 158 or 237
for 64 taps.
The broadcast coefficient comes straight from the window's coefficient buffer
(see the template RAM), one read per step, and the 16-entry coefficient
register serves the SUM modes.

The shift register has 17 complex entries, numbered from the oldest. DELAY
mode reads entries 1 to 16, and the SUM modes read entries 0 to 15 (SUM16), 7
to 15 (SUM8) and 9 to 15 (SUM4). A 32-entry register, as in the paper's
one-dimensional engine, would only add 15 older entries that no lane reads.
The datapath stages are: input register, multiply (four 16 x 16 products per
lane), complex combine (one 33-bit adder level), accumulate (one 40-bit
level) or the tree's first two levels, and the tree's last two levels.

Sample ring
-----------

Every ``bb_i`` beat is written into a two-port ring of 256 entries at
address ``bb.m mod 256``. An entry holds ``loop0`` and ``loop1`` (64 bits),
and ``loop2`` too (96 bits) with the E channel. The ring keeps two registers:
``W``, the low 32 bits of ``m`` of the last beat written, and ``F``, the
number of beats written since reset, saturating at 256. The ring contents survive reset, ``W`` and
``F`` do not.

When a window reaches the head of the sequencer, the unit forms
``D = W - m0`` as a signed 32-bit difference. The window then

1. waits while no beat has been written since reset or ``D < 14 + NT``
   (its newest sample is not written yet),
2. is LOST when ``D >= 252`` or ``D >= F`` (its oldest sample has been
   overwritten, or was written before the last reset),
3. runs otherwise.

The distance 252 leaves room for three more ring writes before the window
reads its oldest sample for the last time (at most 80 cycles after the check
per channel, so 160 for the E channel), where at the smallest DIV of 32 at
most two writes can happen.
The decision uses ``W`` of the previous cycle, so a testbench must accept either LOST or OK for a window
whose ``D`` reaches 252 between its acceptance on ``job_i`` and its first
result beat, and must require LOST when ``D >= 252`` already at acceptance
and OK when ``D < 252`` still at the first result beat (with ``F`` at 256).
A window that runs always returns the samples that the front end wrote for
its indices.

The scheduler issues a window only after ``m0 + 78`` has been written, so the
waiting case does not happen in the system, but it is defined and tested
here. A waiting window holds every later job behind it.

Template RAM and host port
--------------------------

The template RAM holds 32 slots x 64 taps of ``{im[31:16], re[15:0]}`` at
address ``64 x slot + tap``, in one single-port RAM behind the library
wrapper. A host write stores the request's data with each part saturated, so
that -32,768 becomes -32,767. A host read returns the stored word on
``tpl_rsp_o`` one cycle after the handshake. The window loader has priority
on the RAM, and ``tpl_req_ready_o`` is low in the cycles in which the loader
reads it, which is at most 128 of every window's cycles. The unit does not
check whether a slot is enabled, because the host refuses writes to enabled
slots.

Each window job is loaded once, as soon as it is accepted and a buffer bank
is free: the loader copies ``g[0..NT-1]`` (code sign applied) into one bank of
a two-bank coefficient buffer, and in the canceller build
(``CFG.cancel_en`` = 1) with ``job.cancel.en`` set it also copies all 64 taps of ``job.cancel.slot``, as
stored and without any code sign, into one bank of a two-bank cancel-tap
buffer. Every channel then uses the buffered copy, so the RAM is read at
most ``NT + 64`` times per window whatever the channel count, and the next
window's load overlaps the current window's run. This is what keeps one RAM
port enough for three channels with the canceller. Blank, lost and token jobs are not loaded.

Canceller hook
--------------

Every sample that enters the datapath for a window leaves on ``feed_o`` as one
beat (``chan``, the channel 0 to 2, ``index`` = sample ``m0 + index``, the window's tap bank in
``bank``, the job's ``cancel`` request, the sample in ``s``), and one-beat
results pass as a beat with ``cancel.en`` = 0. The canceller must return every
beat on ``feed_i`` exactly once and in order, at most one per cycle, with any
latency, and may change only ``s``, and only on beats with ``cancel.en`` set.
To reconstruct a pulse it reads the cancelled station's taps through
``ctap_bank_i``/``ctap_addr_i``, which return taps ``addr`` and ``addr + 1``
of that bank one cycle later (tap 64 reads as 0). A bank holds its taps until
the window's last beat has come back on ``feed_i``.

With ``CFG.cancel_en`` = 0 the hook is a wire inside the unit: ``feed_valid_o``
and ``ctap_o`` are 0, ``feed_i`` is ignored, no cancel taps are loaded and
``job.cancel`` has no effect. With ``CFG.cancel_en`` = 1 the top level must
connect ``feed_o`` back to ``feed_i`` until a canceller is built, which is the
state of the default build now.

Acquisition modes
-----------------

An acquisition chunk is one ``acq_req_i`` header followed by ``nbeats`` beats
on ``acq_smp_i``. The mode gives the tap count ``T`` and the samples per beat
``P``: SUM16 has ``T`` = 16 and ``P`` = 1, SUM8 has 8 and 2, SUM4 has 4 and 4,
and the unused mode code 3 acts as SUM4. Coefficients ``coef[k]`` for ``k < T``
and samples ``smp[q]`` for ``q < P`` are ``{im[31:16], re[15:0]}`` with the
full 16-bit range, and ``smp[0]`` is the oldest sample of a beat. The chunk's
samples ``x[0 .. N-1]``, ``N = P x nbeats``, give the sums

``y[n] = sum over k = 0 .. T-1 of x[n + k] * coef[k]`` for ``n = 0 .. N-T-1``,

with the same exact complex product as above. After sample beat ``b`` (from 0)
the unit emits one ``acq_rsp_o`` beat when ``b >= T/P``, with ``count`` =
``P`` and ``sum[q] = y[P x (b - T/P) + q]``, so a chunk of ``nbeats`` beats
gives ``nbeats - T/P`` response beats (``N - T`` sums). ``last`` is set on
the response to beat ``nbeats - 1``. A chunk with ``nbeats <= T/P`` produces
no sums and gives exactly one response beat with ``count`` 0 and ``last`` 1,
which for ``nbeats`` = 0 follows the header alone. Sums are
``{re[79:40], im[39:0]}``, sign-extended from at most 37 bits, and
``sum[q]`` for ``q >= count`` is 0. ``acq_smp_i.last`` must be set on beat
``nbeats - 1`` and is otherwise ignored.

In SUM_T mode lane ``i`` is lane ``k = i mod T`` of group ``q = i / T``, takes
``coef[k]`` from the coefficient register and the shift-register sample that
holds ``x[P x b - T + q + k]``. The lane products of one group are added by the
reduction tree, whose 4:1, 8:1 and 16:1 taps give the SUM4, SUM8 and SUM16
results.

Tracking has priority over acquisition. A header is accepted only when no
window or token is ready to start and no tracking beat is still in the
datapath, and a window or token waits for the end of a started chunk. A chunk
must have at most 256 beats, and bg_acq must deliver its beats without gaps
and take its responses without stall, so that a tracking job that is ready
waits less than 300 cycles. A chunk that breaks these rules is still
processed correctly (an assertion flags more than 256 beats), but it can
stretch the wait.

Timing
------

Windows of ``NT`` taps follow each other every ``K x (15 + NT)`` cycles
(158 for 64 taps with two channels, 237 with three) as long as jobs are
queued, results are taken and the loader keeps up. The loader needs
``NT + 64`` reads for a window with a cancel request, so such windows take
about ``NT + 70`` cycles instead when that is longer, which is below 35 taps
with two channels and below 13 taps with three. Thirty-two 64-tap windows
that arrive together therefore drain within 32 x 160 + 300 cycles, or
32 x 240 + 300 with the E channel, even behind a 256-beat acquisition chunk
that has just started. The result buffer holds two windows and four
jobs, so the next window starts while the previous one's 16 beats leave, and
they leave in consecutive cycles while ``rsp_ready_i`` is high. A one-beat
job takes one cycle of the sequencer, but because at most four jobs can wait
for their results, a long run of one-beat jobs passes at about four every
nine cycles.

On an idle unit without a cancel request, ``rsp_valid_o`` rises ``3 x NT +
41`` cycles after the job's handshake cycle with two channels (233 for 64
taps) and ``4 x NT + 56`` with three (312): one cycle to take the job,
``NT + 2`` to load its coefficients, one to start, ``K x (15 + NT)`` to feed
the channels and the rest through the datapath and the result buffer. In
the canceller build every window is later by the canceller's latency, and a
window with a cancel request also by its 64 extra load cycles. The response
to an acquisition sample beat is valid 6 cycles after the beat's handshake
cycle. A header cannot be taken in the cycle after a sample beat, so chunks
back to back cost ``nbeats + 2`` cycles each.

Reset
-----

``rst_ni`` clears the job stages, the result buffer's bookkeeping, the
acquisition chunk state and the ring's ``W`` and ``F``, so every job and
chunk in progress is dropped without a result. Every ready output is low
while ``rst_ni`` is low and in the first cycle after, and ``bb_ready_o`` too.
The RAMs and the datapath registers are not cleared. A job accepted after
reset whose samples predate it is returned as LOST under rule 2 above.

Unit tests
----------

One bench, ``tb_corr``, drives the unit with random jobs, templates, 250 kHz
beats, host template accesses and acquisition chunks, and compares every
result beat, template read and tap sum with a C++ model written from this
section (``dv/corr/corr_model.cpp``), ``c2`` included in the default build
and required to be 0 in the reduced one. Its canceller hook is a stand-in
with a latency of 0 to 5 cycles that XORs each sample with the two taps read
through the tap port and with the beat's channel, so a wrong tap address,
timing or channel changes the result.
Every test also requires the activity it is meant to produce. The templates
are written with taps of -32,768, -32,767 and 32,767 among random ones, and
window tap counts are drawn from 0 to 70.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - test
     - what it covers
   * - ``corr_window``, ``corr_window_seed2``
     - random windows and one-beat jobs with results back-pressured, host
       template reads in between, windows that fall out of the sample ring,
       baseband beats every 128 cycles and then every 32 (every 64 with the
       E channel, whose windows read their oldest sample up to 160 cycles
       after the ring check); at least 100 windows, 20 one-beat jobs, 5 lost to the ring and, with
       the canceller, 20 cancelled windows (hook latency 5 and 1)
   * - ``corr_acq``, ``corr_acq_seed2``
     - chunks in every acquisition mode with random lengths, gaps and
       response stalls, then chunks among tracking windows; at least 3,000
       sum beats (hook latency 0 and 3)
   * - ``corr_arb``
     - the latency of its first window, a 64-tap window on an idle unit,
       exactly as above (with a cancel request and a hook without latency in
       the canceller build, so 64 cycles later); 64-tap windows back to back
       (with cancel requests in the canceller build), each exactly
       ``K x (15 + NT)`` cycles after the previous one, then windows behind
       gapless chunks (the longest wait must exceed 100 cycles), then the
       worst burst: 32 windows of 64 taps just after a 256-beat chunk has
       started, all answered within 32 x 160 + 300 cycles (32 x 240 + 300
       with the E channel)
   * - ``corr_lone``
     - the latency of a window alone on an idle unit, each window sent after
       the previous one has left, exactly as in the Timing section for
       ``NTAPS`` 0, 1, 2, 7, 12, 13, 34, 35, 48, 63, 64, 65, 70 and 127 (0 and
       values above 64 taken as 64). In the canceller build each count runs
       with and without a cancel request through a hook of 3 cycles, so the
       figure there is 3 cycles later and 64 more with the request
   * - ``corr_reset``, ``corr_reset_seed2``
     - six resets in the middle of windows and chunks, after which windows
       whose samples predate the reset come back LOST (hook latency 2 and 0)

Every test runs in the default and the reduced build. In ``make test``
(team simulator, both builds) each run takes 1 to 2 s of CPU.
