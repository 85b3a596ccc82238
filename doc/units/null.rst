Adaptive nulling (bg_null)
==========================

``bg_null`` estimates the spatial covariance ``R`` of the three channels (loop
A, loop B and the E channel) from the 250 kHz samples and turns it into a null
matrix ``M``, close to ``R^-1`` up to a positive scale. ``bg_track`` uses
``M`` to give a slot minimum-variance distortionless weights (tracking section
"Three channels and adaptive weights"), and ``bg_acq`` folds two rows of ``M``
applied to the three-channel sample. ``bg_top`` places the unit in both
builds, and its logic is built when ``CFG.e_en`` is 1. Without the E channel
the unit holds only constant outputs: ``mat_o`` is the identity marker,
``mat_valid_o`` stays 0 and ``stat_o`` is zero.

We accumulate the covariance over a block of samples, smooth it over blocks,
load its diagonal, and compute the adjugate of the loaded matrix, which is its
inverse times its determinant and needs no division. Samples that fall inside
the predicted pulses of strong tracked stations are left out, so that those
stations do not use up the array's two degrees of freedom. Beats wait in a
small input FIFO while the sample path is busy, and one pipelined
24-by-24-bit multiplier serves the covariance and the adjugate.

Ports
-----

.. code-block:: systemverilog

   module bg_null #(
       parameter bg_pkg::bg_cfg_t CFG = bg_pkg::BG_CFG_DEFAULT,
       parameter type bb_t   = bg_pkg::bg_bb_t,
       parameter type glb_t  = bg_pkg::bg_glb_t,
       parameter type gate_t = bg_pkg::bg_gate_t,
       parameter type mat_t  = bg_pkg::bg_null_mat_t,
       parameter type stat_t = bg_pkg::bg_null_stat_t
   ) (
       input  logic  clk_i,
       input  logic  rst_ni,
       input  glb_t  glb_i,
       input  bb_t   bb_i,
       input  logic  bb_valid_i,
       input  gate_t gate_i,
       input  logic  gate_valid_i,
       output mat_t  mat_o,
       output logic  mat_valid_o,
       output stat_t stat_o
   );

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - port
     - dir
     - use
   * - ``glb_i``
     - in
     - ``null_cfg``, the nulling registers (interface section "Adaptive
       nulling"); read only at block ends
   * - ``bb_*``
     - in
     - the front end's 250 kHz stream of all three channels (``loop0``,
       ``loop1``, ``loop2``), no ready; one beat per ``4 DIV`` cycles on
       average, and at least 57 cycles apart while the front end works off a
       burst (front end section "Flow control and throughput")
   * - ``gate_*``
     - in
     - predicted pulse intervals of enabled slots with their power, from
       ``bg_xrate``, no ready
   * - ``mat_*``
     - out
     - a published matrix, one cycle per publication, to ``bg_track`` and
       ``bg_acq``; ``mat_o`` holds the last publication between strobes
   * - ``stat_o``
     - out
     - smoothed ``R`` and the last ``M`` as of the last block end, with the
       exponents and one-cycle events, to ``bg_host``

After reset ``mat_o`` is the identity marker with ``m_last`` 0 and ``k`` 0,
and ``mat_valid_o`` is 0.

Blocks
------

Blocks are aligned to the 250 kHz sample index ``m``: a block ends with the
sample for which ``(m + 1) mod 2^B = 0``. ``B`` is the block exponent of the
settings in force (8 to 16). The settings (``glb_i.null_cfg``) are taken at
reset and again at every block end, in the cycle the block's last sample is
accepted, and hold for the whole next block. A change of a register therefore
takes effect at the first block end after it, for the block that follows.
"At reset" means the value of ``glb_i.null_cfg`` in the first cycle after
reset, which a sample accepted in that cycle already uses. The block's last
sample belongs to the block that ends, so its gate uses that block's settings,
and so does the block end itself: ``B``, ``A``, ``L``, ``MIN``, the mode and
``K`` below are those in force for the block that ends.
The first block after reset and the block after an increase of ``B`` are
shorter than ``2^B`` samples, which the sample count below takes care of.
A sample is accepted in the cycle it arrives on ``bb_valid_i``, even when it
then waits in the input FIFO, so its block and its settings never depend on
the load.

Covariance
----------

For each accepted sample that the gate does not exclude, with ``x_c`` the
sample of channel ``c`` (``loop0``, ``loop1``, ``loop2``), the unit forms the
exact products

- ``p_cc = re(x_c)^2 + im(x_c)^2`` for ``c`` = 0, 1, 2,
- ``p_ij = x_i * conj(x_j)`` for ``ij`` = 01, 02, 12, that is
  ``re = re_i re_j + im_i im_j`` and ``im = im_i re_j - re_i im_j``,

and adds them into the block sums, 49-bit signed, which start at zero with
each block and cannot overflow. It also counts the samples taken. These are 18
real products per sample.

At the block end, with ``S`` the block sums and ``n`` the count:

1. If ``n`` is below ``MIN``, the block is *skipped*: nothing below happens,
   and ``stat_o.skip_evt`` pulses. In RUN a skipped block publishes nothing,
   while OFF and HOLD publish as usual (below), so a mode change always takes
   effect at the next block end.
2. The block mean is ``Rb = clamp32(S >>> B)`` per real value, where ``>>>``
   is the arithmetic shift (floor) and ``clamp32`` clamps to
   ``[-2^31, 2^31 - 1]``. A clamp marks the block as saturated.
3. Smoothing: ``Rs = Rb`` for the first block that is not skipped since
   reset, and ``Rs = Rs + ((Rb - Rs) >>> A)`` per real value for every later
   one, exact and then kept in 32 bits (the result lies between the old and
   the new value). ``A`` is the smoothing shift, 0 to 15, so ``A = 0`` uses
   the last block alone.

Gate
----

``bg_xrate`` sends every predicted pulse interval of a slot that is enabled
in its active settings, when the interval arrives from the scheduler, together
with that slot's power ``P`` (cross-rate section "Window span and
interferers", loops 0 and 1 only) at that time. The unit keeps the waiting
intervals per slot, at most two for each slot, in arrival order. A gate entry
is *strong* when ``GATE_EN`` is 1 and ``P > THRESH * 2^8``. ``GATE_EN``,
``THRESH`` and ``TAIL`` are those of the block of the sample that removes the
entry, which travel with the sample through the input FIFO (Budget below), so
a setting that changes at a block end never applies to a sample of the block
before.

The reset values (``GATE_EN`` 1, ``THRESH`` 0, ``TAIL`` 400) leave out
every enabled slot whose ``P`` is above zero, so every NULL slot's own pulses
are out of ``R`` from its first amplitude beat on. ``TAIL`` 400 covers a sky
wave up to 100 us behind its ground wave and twice as strong, which falls
below -45 dB of the ground wave's peak within those 400 samples after the
window. We keep the rule by power rather than limiting it to the NULL slots.
The gate exists so that strong tracked stations do not use up the array's two
degrees of freedom, and a rule that left out only NULL slots would keep every
other tracked station in ``R``, where the weights would spend a null on it.
Collisions with a tracked station are the canceller's work instead. A rule by
the NULL bit would also need that bit to travel with every interval from the
commit path through ``bg_xrate``, with a timing rule of its own for a commit
in flight. The cost of the power rule is that with many slots little of a
block may be left (a slot at the 320-sample spacing of eight pulses leaves out
about 3,000 input samples per group with its tail), so a block can take fewer
than ``MIN`` samples and publish nothing. A slot's pulses also stay in ``R``
until its first amplitude beat, since ``P`` is 0 after its start token.

The 250 kHz sample ``m`` stands for input samples ``lo = 4m - 55`` to ``hi =
4m - 52``, both modulo 2^32 (55 is ``BG_FE_DELAY_Q4 / 16``). For each accepted
sample the unit first removes every waiting entry with ``first <= hi``, of
every slot, where a slot's newer entry leaves only after its older one. A
strong removed entry sets ``E = last + TAIL`` if ``E < last + TAIL`` or no
strong entry has been removed since reset. The sample is excluded when a
strong entry has been removed since reset and ``lo <= E``. Every comparison
``x <= y`` here means that ``(y - x) mod 2^32`` is below 2^31. ``E`` only
grows, so the order in which the slots' entries leave within one sample does
not matter.

An interval that arrives while its slot already has two entries waiting is
merged: the two waiting entries become one, with the older one's ``first``,
the newer one's ``last`` (the older one's when ``newer.last <= older.last``)
and the larger ``P``, and the new interval waits behind it. As an example,
with entries ``[1000, 1255]`` and ``[1320, 1575]`` waiting, an interval
``[1640, 1895]`` leaves ``[1000, 1575]`` and ``[1640, 1895]``. The merged
entry leaves when the older one would have and moves ``E`` at least as far as
the two would have, so every sample they would have left out stays out, and at
most the samples from the older interval's first sample to the newer one's are
left out in addition. Nothing is ever dropped. The one exception to "at least
as far" is a change of ``GATE_EN``, ``THRESH`` or ``TAIL`` at a block end that
falls between the two intervals' first samples, since the merged entry is
judged by the settings of the earlier sample.

A slot's intervals arrive in the order of their first samples except after a
commit that enables the slot or restarts it. ``START_LEAD`` has no lower
bound, so the new track's first interval can start before an interval of the
old track that still waits. An interval whose ``first`` lies before the
``first`` of its slot's newest waiting entry is therefore joined with every
waiting entry of its slot into one entry, with the earliest ``first``, the
latest ``last`` and the largest ``P``, and the slot then has one entry. For
example, with ``[5000, 5255]`` of the old track waiting, a restart that sends
``[4700, 4955]`` leaves ``[4700, 5255]``. That entry leaves at the first
sample that any of them would have left at, so every sample they would have
left out stays out, together with the samples between them.

In steady flow a merge never happens. The scheduler sends an interval 384
input samples before its first sample, so it waits before the samples it
covers reach the unit, and a slot's intervals start at least 320 samples
apart (the least pulse spacing; groups are further apart) and arrive in
order (but see the restart above). A slot's waiting intervals therefore start within about 440 samples
(the 384 of the lead plus the 55 of the front end's delay and the sample
period), which holds at most two of them. A third waits only in these cases:

- After ``CTRL.SCHED_EN`` has been low, the scheduler releases a slot's held
  intervals at one per sample, and most of them start at samples the unit
  has already passed. Those merge with each other and leave at the next
  sample, as they would have. Extra samples stay out only when a merge joins
  an interval that the samples have not reached yet: then the samples from
  the merge up to that interval are left out as well. Of a slot's held
  intervals only the first that the samples had not reached when the slot
  resumed can be joined that way.
- A backlog of the front end above about 200 input samples, because the
  scheduler sends intervals by the time base's count while the samples that
  remove them come later. At legal settings the backlog stays near 128
  samples: the time base holds at most 128 pending strobes (``ADC_LAT``
  4,095 at DIV 32), and the notch bank drains a burst of them at one sample
  per 28 cycles. ``top_null_gate_burst`` drives that case and measures a lag
  of 128 samples when a slot's third interval is sent, so no merge happens
  there.

The unit removes the entries of a sample while the sample scans, after it
leaves the input FIFO, so an interval that arrives between the sample's
acceptance and the start of its scan can meet the sample's test. An interval
that arrives once the scan has begun is not removed by this sample, unless a
merge joins it to an entry that was waiting when the scan began, so a scan
removes at most the 64 entries that were waiting when it began. Under the
lead such an interval starts after the sample anyway.

Loading and adjugate
--------------------

At the end of a block that is not skipped, with ``d_c`` the diagonal of
``Rs``, ``r01``, ``r02``, ``r12`` its complex entries above the diagonal and
``L`` the loading exponent:

1. Loading: ``t = d_0 + d_1 + d_2`` and ``d'_c = d_c + (t >> L)``, exact.
2. Scaling: ``sr`` is the smallest shift from 0 upward for which every
   ``d'_c >> sr`` is below 2^23. The scaled entries are ``D_c = d'_c >> sr``
   and ``Z_ij = clamp24(r_ij >>> sr)`` per part, ``clamp24`` to
   ``[-2^23, 2^23 - 1]``. These are 24-bit signed values. A clamp of ``Z``
   does not mark saturation.
3. Adjugate, exact (no entry exceeds 50 bits):

   - ``C_00 = D_1 D_2 - |Z_12|^2``
   - ``C_11 = D_0 D_2 - |Z_02|^2``
   - ``C_22 = D_0 D_1 - |Z_01|^2``
   - ``C_01 = Z_02 conj(Z_12) - D_2 Z_01``
   - ``C_02 = Z_01 Z_12 - D_1 Z_02``
   - ``C_12 = Z_02 conj(Z_01) - D_0 Z_12``

   with ``|z|^2 = re^2 + im^2``. These are 27 real products.
4. Normalization: with ``X = max(C_00, C_11, C_22)``, if ``X <= 0`` the
   matrix is saturated and published as the identity entries with ``sat`` set,
   and ``sm`` is reported as 0.
   Otherwise ``sm = msb(X) - 14``, where ``msb`` is the position of the
   leading one, so ``X`` scaled by ``2^-sm`` lies in ``[2^14, 2^15)``; ``sm``
   may be negative, which is a left shift. ``M_cc = clamp(C_cc >>> sm, 0,
   32767)`` and ``M_ij = clamp16(C_ij >>> sm)`` per part, ``clamp16`` to
   ``[-32768, 32767]``. A clamp marks ``M`` as saturated.

``M`` is then close to ``(R + (t / 2^L) I)^-1`` times a positive scale. The
scale does not matter to its users, because the weights and the acquisition
are invariant to it. ``sm`` and ``sr`` are published in ``stat_o.m_exp``
(6-bit two's complement) and ``stat_o.r_exp``. Loading, adjugate and
normalization run at every block that is not skipped, in every mode, so these
exponents and ``sat_evt`` follow the estimate even when the mode publishes
something else.

Publication and modes
---------------------

At each block end the unit acts by the mode in force for the block that ends:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - mode
     - action at the block end
   * - OFF
     - publishes the identity marker: ``ident`` 1, ``sat`` 0, diagonal
       16,384, off-diagonal 0
   * - RUN
     - publishes the new ``M`` (``ident`` 0, ``sat`` set when the block's
       ``Rb`` or its ``M`` saturated); a skipped block publishes nothing
   * - HOLD
     - publishes the last published matrix again, with the new ``m_last`` and
       ``k``; identity after reset

The estimate (sums, smoothing, gate and counts) runs in every mode, so a
switch from HOLD or OFF to RUN publishes a matrix of the running estimate at
the first block end. A skipped block publishes nothing in RUN and publishes
as usual in OFF and HOLD, as step 1 of the covariance says, and a mode value
of 3, which the register refuses, acts as OFF. Every publication carries ``m_last``, the low 32 bits of
the index of the block's last sample, and ``k``, the signature exponent ``K``
of the settings in force for the block that ends. ``stat_o.pub_evt`` pulses
with every publication and ``stat_o.sat_evt`` with every block whose ``Rb``
or ``M`` saturated.

``stat_o.mat`` is the last publication, the same value as ``mat_o``. The
fields ``r_diag``, ``r_off``, ``m_exp`` and ``r_exp`` of ``stat_o`` change in
the cycle of ``mat_valid_o`` of every block that is not skipped, so the host
never sees ``Rs`` of one block end beside ``M`` of another. A publication at a
skipped block end leaves them as they were. ``sat_evt`` pulses in that cycle too,
and ``skip_evt`` a few cycles after the skipped block's last sample.

A matrix is published within 400 cycles of the acceptance of the block's last
sample (Budget below). Its users pick it by ``m_last``, never by its time of
arrival: ``bg_track`` takes for a group the newest matrix with
``m_last < m0 + 40`` for the group's first window start ``m0``, and
``bg_acq`` the newest with
``m_last < 4 q - 64`` for the first 62.5 kHz sample ``q`` of an accumulation
(acquisition section "Nulling"), both compared modulo 2^32 as signed
differences. Blocks are at least 256 samples long, so the matrix a user needs
is always the current one or the one before it.

Reset
-----

Reset clears the sums, the count, ``Rs`` and its first-block flag, the
waiting gate entries and ``E``, takes the settings, and publishes nothing. ``mat_o`` returns
to the identity marker. A reset in the middle of a block therefore starts the
estimate afresh, and the first block after it is shorter. A sample or an
interval is taken from the first cycle after reset on. ``gate_valid_i`` must
be low while reset is asserted, which an assertion checks.

Budget
------

Beats come one per ``4 DIV`` cycles on average, 128 cycles apart at ``DIV``
32, but after a burst of converter samples the front end sends them 57 cycles
apart for up to 64 beats. Every beat goes into a four-entry input FIFO (the
library FIFO, in flops) in its cycle, together with its block-end flag and its
block's gate settings. The sample path takes one sample at a time from the
FIFO. A sample takes 21 cycles plus one for every gate entry it removes, and
two more when it removes any: one to leave the FIFO, the removals, two to
bring the last removed entry into ``E``, the last test, one to win the
multiplier and its 18 products, which issue one per cycle. An excluded sample is done
after its test. In a burst the path therefore gains 36 cycles on every beat
that removes nothing.

Two things hold the path up. At a block end the next sample stays in the FIFO
until the last sample's sums are in, four cycles after its last product, and
the engine has taken the count and read and cleared the nine block sums, nine
cycles more. The next block's products therefore never reach the sums while
the engine reads them. The engine then takes the multiplier for its 27
adjugate products, as a whole schedule: it goes first when both ask in the
same cycle, and otherwise waits for the sample's products, at most 18 cycles.
The other hold-up is gate removals, which come in clusters of at most 64 (two
entries of every slot), while in steady flow a slot sends at most one interval
per 320 input samples (80 beats), its least pulse spacing. The worst case is a
sample that removes 64 entries at a block end. It takes 87 cycles, the block
end and the adjugate add about 42, and two more beats arrive in those 129
cycles. So at most two
beats wait, and the FIFO's four entries leave two of margin. A beat that found
the FIFO full would be lost, which an assertion flags.

Two block ends are at least 256 samples apart, so the engine is always idle
when a block end reaches it. Assertions check this, and that no pair sum is
written into the block sums while the engine reads or clears them. Once it has
the block end, the engine walks the nine sums into ``Rs``, loads and scales in
four cycles, issues the adjugate and normalizes nine entries, about 60 cycles
in all. Added to the worst case above (two samples ahead of the last one, 64
removals and its own products) the publication comes under 250 cycles after
the last sample is accepted, within the bound of 400. The unit's testbench
measures at most 87 cycles in every case, bursts included (``make test
ONLY=null``, the longest publication latency that each case prints). Tracking
and acquisition pick a matrix at least 39 and 64 samples after its ``m_last``,
which even in a burst are 2,223 and 3,648 cycles. The gate keeps its 64
entries in flops, because every scan cycle compares the older entry of all 32
slots with ``hi`` in parallel and removes the lowest-numbered slot's that
qualifies. The power is kept as ``min(ceil(P / 2^8), 2^16)``, 17 bits, which
decides ``P > THRESH * 2^8`` exactly for every ``THRESH``.

The unit's own testbench (``dv/null``) checks every publication and the
snapshot against the reference model.
