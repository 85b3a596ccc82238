Acquisition (bg_acq)
====================

``bg_acq`` finds stations that no slot tracks yet. It folds the 62.5 kHz
baseband of both loops modulo two group intervals, so that a station's A and B
groups pile up at fixed entries of a fold buffer. After the programmed number
of folds it correlates every entry of the fold (every offset) against the
acquisition template and the pulse pattern of both code hypotheses, adds the
energies of the two loops, and keeps the eight strongest local maxima in a peak
table. Software picks a peak and hands it to a free slot. The unit then
projects the peak forward to a group start shortly after the present and gives
the host the start time and the code words to commit.

The fold buffers form a ping-pong pair per loop. While a pass correlates the
bank that has just filled, folding goes on in the other one. The pass uses the
correlator's acquisition modes (SUM16, SUM8, SUM4) in chunks of 256 fold
samples, so a tracking job never waits for more than one chunk.

The RTL has one module per job. ``bg_acq`` holds the settings, the pass control
and the peak table. ``bg_acq_fold`` keeps the fold state and the fold RAMs,
``bg_acq_seq`` walks the pass and drives the chunks, ``bg_acq_accum`` holds the
block accumulators, ``bg_acq_peak`` forms energies, local maxima and the
running top eight, ``bg_acq_handoff`` answers handoff commands, and
``bg_acq_null`` forms the nulling product in the build with the E channel.
``bg_acq_pkg`` has the types that pass between them.

Ports
-----

Every stream is a packed ``bg_pkg`` struct. The struct types are type
parameters with the ``bg_pkg`` types as defaults, and ``CFG`` is the usual
configuration parameter, of which only ``fold_depth`` changes this unit. It
must be a multiple of four and at least 64.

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
     - 62.5 kHz samples of both loops with their index ``m``;
       ``bb_ready_o`` equals ``rst_ni``, so every beat out of reset is
       taken, the first cycle after reset included. Beats must be at least
       four cycles apart (they are 16 x DIV apart in the system)
   * - ``mat_i``, ``mat_valid_i``
     - in
     - ``bg_null_mat_t``
     - matrix publications of ``bg_null``, one cycle each, no ready; ignored
       without the E channel
   * - ``cfg_i``
     - in
     - ``bg_acq_cfg_t``
     - acquisition registers; ``start``, ``stop`` and ``rearm`` are
       one-cycle strobes, the other fields are levels
   * - ``stat_o``
     - out
     - ``bg_acq_stat_t``
     - status, events and the peak table
   * - ``hreq_i``, ``hreq_valid_i``, ``hreq_ready_o``
     - in
     - ``bg_handoff_req_t``
     - handoff command from ``bg_host``, after its slot checks
   * - ``hrsp_o``, ``hrsp_valid_o``, ``hrsp_ready_i``
     - out
     - ``bg_handoff_t``
     - exactly one answer per accepted command
   * - ``acq_req_o``, ``acq_req_valid_o``, ``acq_req_ready_i``
     - out
     - ``bg_acq_req_t``
     - chunk header to the correlator
   * - ``acq_smp_o``, ``acq_smp_valid_o``, ``acq_smp_ready_i``
     - out
     - ``bg_acq_smp_t``
     - chunk sample beats
   * - ``acq_rsp_i``, ``acq_rsp_valid_i``, ``acq_rsp_ready_o``
     - in
     - ``bg_acq_rsp_t``
     - tap sums; ``acq_rsp_ready_o`` is high from the first edge after
       reset, so sums are never stalled

The register fields behind ``cfg_i`` and ``stat_o`` are in the interface
specification, section "Acquisition (0x0400)".

Settings and start
------------------

A ``start`` strobe is checked against the current ``cfg_i`` fields. With the
GRI written as ``G = gri + gri_frac / 2^32`` samples, the pulses per group
``P`` (``pulses``, with 0 read as 1 and values above 16 as 16) and the spacing
``S`` in samples, the start is refused when

* ``G <= 120`` or ``G > 8 x fold_depth`` (the fold length, below, would be
  outside 16 to ``fold_depth`` entries), or
* ``(P - 1) x S >= G`` (the group does not fit in one GRI).

A refused start raises ``refused_evt`` for one cycle (one cycle after the
strobe), sets ``err_depth`` and changes nothing else. An accepted start clears
``err_depth``, latches every setting (mode, GRI, fraction, folds, pulses,
spacing, the four code words and the 16 taps), aborts a pass in progress, and
begins a new accumulation with the first beat after the strobe's cycle. A beat
in the strobe's cycle is not folded. The fold count ``F`` is ``folds``
limited to 16 to 64. Later changes of ``cfg_i`` take effect at the next start.
``stop`` ends folding and aborts a pass. If ``start`` and ``stop`` come
together, the start wins.

Folding
-------

The fold length is ``L = G / 8`` 62.5 kHz samples, kept as ``Lint =
floor(L)`` and a 35-bit fraction ``Lfrac = {gri[2:0], gri_frac}`` in units of
2^-35, so ``Lc = ceil(L)`` is ``Lint`` plus one when ``Lfrac`` is not zero.
An accumulation is ``F`` fold intervals of consecutive beats. Interval ``f``
has ``n_f = Lint + (phi_f < Lfrac)`` beats, where ``phi_0 = 0`` and
``phi_{f+1} = (phi_f - Lfrac) mod 2^35``. This places interval ``f`` at
``ceil(f x L)`` beats from the accumulation's first beat, exactly and without
drift. The first interval always has ``Lc`` beats, and a later one has
``Lc`` or ``Lint``.

Beat ``e`` of an interval (from 0) goes to fold entry ``e`` of both loops. An
entry is written with the beat's value the first time an accumulation reaches
it (entry ``e`` at or above the count of entries written so far in this
accumulation), and the beat is added to it otherwise. The banks are therefore
never cleared, and stale contents from an earlier accumulation, another GRI or
before a reset never reach a pass. Entries hold 22-bit two's-complement parts,
enough for 64 folds of full-scale samples, so they never overflow.

The fold origin of an accumulation is ``16 x m0 - BG_FE_ACQ_DELAY_Q4 / 16``
modulo 2^64, where ``m0`` is the index of its first beat. Because the front
end's 62.5 kHz sample ``m`` stands for input sample ``16 m - 43``, the origin is
the input sample index that fold entry 0 stands for. An accumulation that
begins with beat 0, 1 or 2 therefore has its origin up to 43 samples before
sample 0, and the table shows it as 2^64 - 43, 2^64 - 27 or 2^64 - 11.

When the last beat of an accumulation has been written, the banks swap and a
pass starts on the full bank, provided that no pass is running or draining. A
new accumulation then begins in the other bank with the next beat. If a pass
is still busy, the completed accumulation is dropped and the same bank folds
again. At legal settings this cannot happen (see timing). An accepted start or
a stop that comes between the accumulation's last beat and the pass launch
drops the pass too, because the settings change with it. With the last beat
taken at edge ``E``, the pass launches at edge ``E + 4``, so a ``start`` or
``stop`` taken at ``E + 1`` to ``E + 4`` drops it uncounted, and one taken at
``E + 5`` or later aborts a pass that has been counted. A ``start`` or
``stop`` taken at ``E`` itself keeps the beat out of the fold. A refused start
drops nothing. In the build with the E channel the nulling product (below)
puts three more cycles before every fold write, so the pass launches at edge
``E + 7``, and a ``start`` or ``stop`` taken at ``E + 1`` to ``E + 7`` drops it
uncounted. What a ``start`` or ``stop`` at ``E`` does to the beat is the same
in both builds.

Nulling
~~~~~~~

In the build with the E channel the unit keeps the current and the previous
matrix published by ``bg_null`` (``mat_i``, taken in the cycle of
``mat_valid_i``), both the identity marker after reset. The first beat of an
accumulation, with 62.5 kHz index ``q`` (``m`` of the beat), chooses the
newest of the two with ``m_last < 4 q - 64``: the current one when ``(4 q -
65 - m_last) mod 2^32`` read as a signed 32-bit value is not negative, and
otherwise the previous one. The choice holds for the whole accumulation, so
one accumulation uses one matrix. ``bg_null`` publishes a matrix within 400
cycles of its block's last 250 kHz sample, and 64 samples at 250 kHz take
8,192 cycles at ``DIV`` 32, and at least 3,648 while the front end catches up
after a burst, so the choice never depends on the load.

When the chosen matrix has ``ident`` 0 and ``sat`` 0, every beat of the
accumulation folds, in place of loop 0 and loop 1, the first two rows of
``M`` applied to the three channels:

``z_k = sat16(rnd(sum_j M_kj x_j, 15))`` for ``k`` = 0, 1,

with ``x_j`` the beat's ``loop0``, ``loop1`` and ``loop2``, ``M_10 =
conj(M_01)``, the complex products exact, ``rnd`` as in the tracking section
and ``sat16`` clamping each part to ``[-32768, 32767]``. These are 20 real
products per beat. For a strong interferer ``M`` is close to a projection
that removes it, so it is removed from both folded outputs, and the two-loop
non-coherent combination of the pass works on them unchanged. With an
identity or saturated matrix, and without the E channel, the loops fold raw
as above, so NULL_MODE OFF gives the two-loop acquisition bit for bit.

The product adds 3 cycles between the front end and the fold write, in every
accumulation whatever its matrix, so the timing never depends on the
matrix. The beat is counted (its entry, its fold interval, first reach and
last beat) in the cycle it is taken, exactly as without the E channel, and
the choice of the first beat is made in that cycle too. Its read, add and
write then follow three cycles later than in the two-loop build, and the
bank they use is the filling bank at that time. So the bank swap, the pass
launch and ``pass`` all come three cycles later, and a ``start`` or ``stop``
drops a completed accumulation up to ``E + 7`` (section "Folding"). Beats are
at least four cycles apart, so the choice of one accumulation never meets the
product of another. The three stages hold the channels, the 20 products and
the row sums with the rounding constant. The shift and the clamp are done in
the cycle the fold takes the result. ``M_10 = conj(M_01)`` is formed in the
row sum from the products of ``M_01``, so an imaginary part of -32,768 needs
no negation.

Pass arithmetic
---------------

The pass uses the template length ``T`` and samples per beat ``Q`` of the
latched mode.

.. list-table::
   :header-rows: 1

   * - mode
     - ``T``
     - ``Q``
     - beats per chunk
     - offsets per block ``B``
   * - SUM16 (0)
     - 16
     - 1
     - 256
     - 240
   * - SUM8 (1)
     - 8
     - 2
     - 128
     - 248
   * - SUM4 (2, and 3)
     - 4
     - 4
     - 64
     - 252

Fold entries are scaled to correlator samples by an arithmetic right shift of
each part, ``x[e] = entry[e] >>> s`` with ``s`` = 4 for ``F`` = 16, 5 for 17
to 32 and 6 for 33 to 64. Every ``x`` fits 16 bits. Pulse ``j`` of the pair
(group ``g`` = 0 for A and 1 for B, pulse ``p`` = 0 to ``P - 1``) sits at fold
delay

``d_j = floor((g x G x 2^32 + p x S x 2^32 + 2^35) / 2^36)``

which is its position rounded half up to the 62.5 kHz grid, reduced by ``Lc``
once if it is ``Lc`` or more. For offset ``o`` (0 to ``Lc - 1``), loop ``l``
and pulse ``j`` the tap sum is the correlator's exact complex sum

``y_lj[o] = sum over k = 0 .. T-1 of x_l[(o + d_j + k) mod Lc] x tap[k]``

with ``tap[k] = cfg.taps[k]`` as ``{im[31:16], re[15:0]}``. Each part is
scaled to ``z = y >>> 8`` and added, with the sign of the pulse's code bit,
into the coherent sum of each hypothesis:

``C_hl[o] = sum over j of c_h(j) x z_lj[o]``

where ``c_h(j)`` is -1 when bit ``p`` of the code word is set and +1
otherwise, and the code words are ``code_ma`` (A) and ``code_mb`` (B) for the
master hypothesis (code set 0) and ``code_sa`` and ``code_sb`` for the
secondary one (code set 1). The sums are 34-bit and cannot overflow. The
energy is the non-coherent sum over both loops,

``E_h[o] = sum over l and both parts of (C_hl[o] >>> 2)^2``

which is below 2^62.

The pass walks the offsets in blocks of ``B``, starting at 0. For each block it
sends one chunk per loop and pulse, loop 0 first and then loop 1, pulses in the
order A0 to A(P-1), B0 to B(P-1). A chunk starts at fold entry
``(o_b + d_j) mod Lc`` for block base ``o_b`` and carries 256 consecutive
entries around the fold circle, so its ``256 - T`` sums are the block's
offsets. Offsets at or beyond ``Lc`` in the last block are computed and
dropped.

A reader fetches four consecutive entries of the circle per cycle from four
one-port RAMs split by the low two address bits. Where the circle wraps inside
one read, the entries after the wrap (0 to 2) would share a RAM with entries
before it unless ``Lc`` is a multiple of four. We therefore take them from a
copy of entries 0 to 2, which the reader loads with one read in the cycle
that starts each chunk, ahead of the chunk's own reads. Every read then
yields four entries at any fold length, as fast as SUM4 takes them. A header
is offered once 12 samples wait in a 24-entry FIFO, so in every mode and at
every legal fold length the beats follow the header with no gap.

Each sum goes into the block accumulators, four two-port RAMs of 64 words that
hold the offsets of one block by ``offset mod 4``. The first chunk of a loop
writes its values, later chunks add. After the last chunk of a block the
accumulators are scanned, one offset every two cycles, and every offset leaves
once per hypothesis for the energy pipeline. The next block's chunks wait for
the scan.

Peaks
-----

An offset is a local maximum of hypothesis ``h`` when ``E_h[o] >
E_h[o-1]`` and ``E_h[o] >= E_h[o+1]``, indices taken modulo ``Lc``. Of a flat
top, only the first offset counts, and a fold whose energies are all equal has
no maximum. The peak list holds the eight best local maxima of both
hypotheses. They are ordered by energy, higher first, and equal energies by
offset and then by code set, lower first. Entries that are not filled have
``valid`` 0.

At the end of a pass the list, the pass number, the latched GRI and fraction,
the fold origin and the code words are copied into the table together, if the
table is not frozen (``done`` is 0) or a ``rearm`` is taken at the same edge.
``done`` is then set and ``done_evt`` pulses for one cycle. The table stays
frozen until ``rearm``, which clears ``done``. A pass that ends while the
table is frozen is discarded. ``pass`` counts passes started since reset,
aborted ones included (the first is 1), and ``peak_pass`` is the number of the
pass in the table (0 after reset, with every peak invalid).

Handoff
-------

A command is accepted when the unit has no command of its own in progress
(``hreq_ready_o``). It is refused (``ok`` = 0, zero start and codes, the
slot echoed) when ``done`` is 0, ``pass`` differs from ``peak_pass``, or the
named peak is not valid, all as they stand in the cycle of acceptance.
A command accepted at the edge that takes a ``rearm`` therefore still sees
the frozen table, and one accepted at the edge at which a pass writes the
table still sees the old ``done`` and ``peak_pass``.

Otherwise, with ``o`` the peak's offset, ``O`` the table's origin and ``I =
2 x (gri x 2^32 + gri_frac)`` the fold interval of the table's GRI in 2^-32
samples, the answer carries the first start on the station's grid that is not
earlier than ``now + lead``. ``now`` is 16 times the index of the newest beat
taken before the command. Sample indices are counted modulo 2^64, so the
peak's first start is the integer ``P`` that equals ``O + 16 o`` modulo 2^64
and lies within 2^63 samples of ``now + lead``:

``P = now + lead - D``, with ``D = (now + lead - O - 16 o) mod 2^64`` read as
a signed 64-bit number.

The answer is

``start = P x 2^32 + k x I``

for the smallest ``k >= 0`` with ``start >= (now + lead) x 2^32``, and its
sample index is given modulo 2^64. For example, a table whose accumulation
began with beat 0 has ``O`` = 2^64 - 43, so offset 0 stands for sample -43,
and at GRI 208 with ``now + lead`` = 9,500 the start is ``-43 + 23 x 416`` =
9,525. The code words are the table's ``code_ma`` and ``code_mb`` for code
set 0, or ``code_sa`` and ``code_sb`` for code set 1, as ``code_a`` and
``code_b``.

The unit finds the start without a multiplier. When ``D <= 0`` it answers
``P`` with a zero fraction. Otherwise it asks ``bg_div`` for the remainder
``R`` of ``D x 2^32`` over ``I`` and answers ``(now + lead) x 2^32 - R``, plus
``I`` when ``R`` is not zero. Commands are independent of restarts and of
passes that end meanwhile, because the table is frozen.

Status
------

``busy`` is high while folding runs, a pass runs, or the chunk of an aborted
pass and its sums drain. ``done``, ``err_depth`` and ``pass`` are described
above, and the ``peak_*`` fields and ``peaks`` show the table.

Every field of ``stat_o`` comes from a register, so a change made at an edge
shows from that edge on. For a strobe taken at edge ``K`` (high on ``cfg_i``
in the cycle that ends at ``K``):

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - cause
     - change of ``stat_o``
   * - accepted ``start`` at ``K``
     - ``busy`` 1 and ``err_depth`` 0 from ``K``; ``pass`` unchanged, also
       when a running pass is aborted
   * - refused ``start`` at ``K``
     - ``err_depth`` 1 from ``K``, ``refused_evt`` high in the cycle after
       ``K``
   * - ``stop`` at ``K``
     - ``busy`` 0 from ``K`` when no pass runs or drains, otherwise once the
       aborted pass's chunk and sums have drained
   * - ``rearm`` at ``K``
     - ``done`` 0 from ``K``, unless a pass writes the table at ``K``
   * - last beat of an accumulation taken at ``E``
     - ``pass`` incremented from ``E + 4`` (the launch, ``E + 7`` with the E
       channel), unless the pass is dropped
   * - pass end at ``F``
     - table, ``peak_pass`` and ``done`` 1 from ``F`` if the table is written,
       ``done_evt`` high in the cycle after ``F``

Timing
------

A chunk is 256 beats at one per cycle once its header is taken. Chunks of one
block follow every 262 cycles on an idle correlator, and the block scan adds
about 500 cycles per block. A full pass at ``fold_depth`` 16,384 with
``Lc`` = 16,375 (GRI 131,000 samples), 16 taps, eight pulses per group and no
tracking load measured 611,951 cycles from the last folded beat to ``done``,
against the specification's limit of 1.1 million. In general a pass takes
about ``ceil(Lc / B) x (4 P x 262 + 500)`` cycles, while the next accumulation
takes at least ``16 x Lc`` beats of ``16 x DIV`` cycles, which is 8,192 ``Lc``
cycles at DIV 32. A pass therefore always ends long before the other bank
fills, even when tracking takes most of the correlator. SUM8 and SUM4 need
fewer cycles per offset because their chunks are shorter. With the same
fold, pulses and idle correlator, ``acq_full_modes`` measured 320,731 cycles
for SUM8 and 179,015 for SUM4, and checks both against the 1.1 million.

The answer's handshake comes exactly 60 cycles after the request's handshake
when the projection needs its division (``D > 0``), and 1 cycle after it for a
refused handoff or when ``D <= 0``. ``refused_evt`` and ``done_evt`` are
registered, one cycle after their cause.

Reset
-----

``rst_ni`` clears the fold state, the pass control, the block scan, the peak
list and table (``done`` 0, ``peak_pass`` 0, every peak invalid), ``pass``,
``err_depth``, the latched settings and the handoff engine. The fold RAMs and
block accumulators are not cleared, which the write-on-first rule makes
harmless. ``hreq_ready_o`` and ``acq_rsp_ready_o`` are low during reset and in
the first cycle after it, while ``bb_ready_o`` and the ``cfg_i`` strobes work
from the first cycle after reset. The correlator shares the reset, so a chunk
in flight is dropped on both sides.

Memories
--------

.. list-table::
   :header-rows: 1

   * - memory
     - organisation
     - wrapper
   * - fold buffers
     - 2 banks x 2 loops x 4 RAMs of ``fold_depth / 4`` words of 44 bits
     - ``bg_ram_sp``
   * - block accumulators
     - 4 RAMs of 64 words of 272 bits (2 loops x 2 hypotheses x complex
       34-bit sums)
     - ``bg_ram_tp``

Verification
------------

The testbench ``dv/acq/tb_acq.sv`` connects the unit to the real
``bg_corr`` (with the canceller left out, and no tracking jobs except the
held-back headers of ``acq_load``) and replays event files written by
the reference model ``dv/acq/acq_model.py``, which implements this section
with integer arithmetic. The bench builds the unit without the E channel,
except in the tests whose names end in ``_e`` and in ``acq_null``, whatever
the build of the run. The model's folds, sums, energies, local maxima,
ordering and handoff starts are independent of the RTL. The testbench checks
every table field, status bit, event count and handoff answer, and monitors
that chunks have at most 256 beats and no gaps and that sums are never
stalled. ``acq_race`` places its ``rearm`` relative to a pass end that it
cannot see while the table is frozen, so it measures the first pass from the
launch to ``done_evt`` and relies on later passes of the same settings taking
exactly as long on the idle correlator.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - test
     - content
   * - ``acq_fold``
     - fractional fold lengths, a second accumulation during the first pass,
       a pass that ends while the table is frozen, a restart onto banks full of
       another GRI's data (write on first reach), re-arm; depth 256
   * - ``acq_load``
     - the ``acq_fold`` sequence on another seed, with three in ten chunk
       headers held back for up to 300 cycles, as if tracking had the
       correlator
   * - ``acq_modes``
     - SUM8, SUM4, mode code 3 and SUM16 with 1 to 16 pulses, 16 to 64
       folds, and fold lengths that put the wrap at every alignment of a
       four-entry read
   * - ``acq_ties``
     - equal energies: flat tops, equal peaks of both code sets, fewer than
       eight maxima
   * - ``acq_restart``
     - restart and stop in mid-pass, table and ``done`` unchanged, ``busy``
       falls
   * - ``acq_overrun``
     - beats four cycles apart and a 17-entry fold, so most accumulations
       complete during a pass and are dropped; the next table must equal the
       model's table of the accumulation with the same origin
   * - ``acq_refuse``
     - GRI one fraction LSB above the depth limit, at 120 samples, a group
       that does not fit; the running acquisition goes on; the exact limit
       is accepted
   * - ``acq_handoff``
     - projections for several leads, one landing exactly on a group start,
       checked to land on the synthesized station's A group; refusals before
       any pass, after a re-arm, for a stale pass and for empty peaks; a
       restart between two commands
   * - ``acq_origin``
     - tables folded from beat 0 (origin 2^64 - 43) and from beat 2^60 - 3
       (origin 2^64 - 91, ``now`` wrapping to 0), every peak handed off with
       leads from 0 to 2^24, and handoffs after a beat from before the
       table's first starts, so that ``D <= 0``
   * - ``acq_sweep``
     - every fold length from 16 to 256 in SUM4, SUM8 and SUM16, one to three
       pulses, random GRI fractions, 16 folds: every table and no gaps
   * - ``acq_sweep_long``
     - fold lengths from 257 to 1,024 (the layout build's depth) in steps of
       53, plus 511 to 514 and 1,021 to 1,024, in the three modes
   * - ``acq_reset``
     - reset in mid-pass, then a start, a beat and a handoff in the first
       cycle after reset
   * - ``acq_full``
     - depth 16,384, GRI 131,000, 16 taps: the full table and the pass time
       against 1.1 million cycles
   * - ``acq_full_modes``
     - the same fold in SUM8 and then SUM4: tables and pass times against
       1.1 million cycles
   * - ``acq_race``
     - a handoff accepted at the edge of a ``rearm``; handoffs 1 to 6 cycles
       after a ``rearm`` of a frozen table; a ``rearm`` from three cycles
       before to one cycle after the edge at which a frozen-table pass ends,
       with handoffs of the old and the new pass before, at and after that
       edge; ``start`` and then ``stop`` from the last beat's cycle to one
       cycle after the launch, and a refused ``start`` between the two, with
       the pass number and the next table
   * - ``acq_null``
     - the unit built with the E channel: the identity marker from reset,
       matrices published with ``m_last`` exactly at the choice boundary and
       one above it, a matrix published in the middle of an accumulation, a
       saturated matrix, entries at their limits (``M_01`` with an imaginary
       part of -32,768) with a strong interferer in all three channels so
       that both clamps act, the identity marker again, and indices past
       2^30 so that ``4 q`` wraps; every table against the model's fold of
       ``z``
   * - ``acq_race_e``
     - ``acq_race`` with the E channel built and the identity marker, with
       the launch at ``E + 7``, so ``start`` and ``stop`` run from the last
       beat's cycle to ``E + 8``
   * - ``acq_fold_e``
     - ``acq_fold`` with the E channel built and the identity marker: the
       tables equal the two-loop ones
