Data-pulse demodulator (bg_ppm)
===============================

``bg_ppm`` measures every data pulse that ``bg_track`` passes on and writes one
pulse record per pulse into the ring. A data pulse is sent at one of up to
eight nominal offsets from its place in the group, and software decides which
symbol it carried. For that it needs, per pulse, how well the pulse matches
each nominal offset and how far the pulse's carrier lies from the expected
carrier. We give it both: the carrier phase of the pulse at its tracking point,
measured by a CORDIC against the group's expected phase, and one soft metric
per nominal offset, the coherent correlation of the 16 delay points at that
offset. Symbol decoding stays in software.

The unit is a fixed pipeline. It stores the 16 points of a pulse as they
arrive, then interpolates the points at the tracking point and at the eight
nominal offsets, one position per cycle, projects each onto the carrier phase
expected for its offset, and ends in a small record FIFO. It takes one beat per
cycle and never stalls its input.

Ports
-----

.. code-block:: systemverilog

   module bg_ppm #(
       parameter bg_pkg::bg_cfg_t CFG = bg_pkg::BG_CFG_DEFAULT,
       parameter type glb_t = bg_pkg::bg_glb_t,
       parameter type req_t = bg_pkg::bg_ppm_req_t,
       parameter type rec_t = bg_pkg::bg_rec_t
   ) (
       input  logic clk_i,
       input  logic rst_ni,
       input  glb_t glb_i,
       input  logic req_valid_i,
       output logic req_ready_o,
       input  req_t req_i,
       output logic rec_valid_o,
       input  logic rec_ready_i,
       output rec_t rec_o
   );

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - port
     - dir
     - use
   * - ``glb_i``
     - in
     - level: ``ppm_en`` (``PPM_CTRL[0]``), ``ppm_noff`` (``PPM_CTRL[3:1]``)
       and ``ppm_offset`` (``PPM_OFFSET[0..7]``)
   * - ``req_*``
     - in
     - data-pulse points from ``bg_track``: 16 beats per pulse, ``point`` 0
       to 15 in order, ``last`` on 15
   * - ``rec_*``
     - out
     - pulse records to ``bg_host`` (``pulse_rec_i``)

``req_ready_o`` is 0 during reset and in the first cycle after it, and 1 from
then on. ``rec_valid_o`` is 0 during reset. Only ``CFG.ppm_en`` matters among
the configuration fields: a build with ``ppm_en`` 0 does not instantiate the
unit.

A pulse is taken when its 16 beats arrive in order, ``point`` 0 first. A beat
whose ``point`` is not the one expected ends the pulse being collected without
a record, and a beat with ``point`` 0 always starts a new one, so after reset
the unit ignores the rest of a pulse cut by the reset. All fields other than
``point``, ``last`` and ``c`` are taken from the beat with ``point`` 15.

Settings
--------

The settings are read from ``glb_i`` in the cycle in which the point-15 beat of
a pulse is accepted, and that copy serves the whole pulse. ``EN`` is
``ppm_en``, ``NOFF`` is ``ppm_noff`` (offsets 0 to ``NOFF`` are in use) and
``o_i`` is ``ppm_offset[i]``, a signed 16-bit nominal offset in 2^-8 samples.
A positive offset means a pulse sent later than its place in the group. With
``EN`` 0 the pulse is measured but gives no record.

Measurement
-----------

All rounding is round half up, ``rnd(x, s) = floor((x + 2^(s-1)) / 2^s)`` on
exact integers for ``s`` at least 1, and ``rnd(x, 0) = x``. ``floor`` is
toward minus infinity. ``P[d]`` is ``c`` of the beat with ``point`` ``d``, two
signed 32-bit components. ``interp`` is that of the tracking section:
``interp(Pa, Pb, u) = Pa + floor(((Pb - Pa) * u + 2^15) / 2^16)`` per
component, which always lies between ``Pa`` and ``Pb``.

The points of a data pulse come out of ``bg_track`` with their carrier
referred to ``ref_phase``, the expected phase of the group, and with the
pulse's tracking point ``sub`` of a 250 kHz sample after point 8. A pulse that
arrives ``tau`` samples late has its envelope ``tau / 4`` delay points later
and its carrier phase ``tau / 10`` turns behind ``ref_phase``.

1. References. ``ref16 = rnd(ref_phase, 16) mod 2^16`` in 2^-16 turns and
   ``s16 = sub[31:16]``.
2. Carrier phase. ``Z = interp(P[8], P[9], s16)``. The library CORDIC in
   vectoring mode (``IN_W`` 32, ``ANGLE_W`` 16, ``ITER`` 14, default guard
   bits) gives ``theta``, the angle of ``Z`` in 2^-16 turns (0 for ``Z`` = 0).
   The phase offset is ``e = (ref16 - theta) mod 2^16`` read as signed: how
   far the pulse's carrier lies behind the expected phase, in 2^-16 turns, so
   ``10 * e`` is its lateness in 2^-16 samples, modulo 10 samples.
3. Offset phases. For each ``i`` from 0 to 7,
   ``oq_i = floor((o_i * 6710886 + 2^17) / 2^18)``, which is ``o_i / 10``
   samples as a carrier phase in 2^-16 turns (6,710,886 is ``2^26 / 10``
   rounded, as in the notch rotation). The expected carrier angle of a pulse
   at offset ``i`` is ``A_i = (ref16 - oq_i) mod 2^16``.
4. Positions. ``pos_i = 8 * 2^16 + s16 + 64 * o_i`` in 2^-16 delay points
   (one delay point is 4 samples, so 64 of these units are 2^-8 samples),
   clamped to ``[0, 15 * 2^16 - 1]``. With ``k_i = floor(pos_i / 2^16)``
   (0 to 14) and ``u_i = pos_i mod 2^16``,
   ``Z_i = interp(P[k_i], P[k_i + 1], u_i)``. Offset 0 with ``o_0 = 0`` gives
   ``Z_0 = Z``. An offset more than 24 to 28 samples late or 32 to 36 samples
   early (the limits move with ``sub``) reaches the clamp and is measured at
   the window's edge.
5. Projection. ``n_i = rnd(A_i, 6) mod 1024`` and, from the tables below,
   ``x_i = Z_i.re * COS[n_i] + Z_i.im * SIN[n_i]`` exactly. The metric is
   ``M_i = rnd(x_i, 15)``, 34-bit signed. This is the real part of ``Z_i``
   turned back by ``A_i``, the coherent correlation of the pulse with a pulse
   at offset ``i``, and it is largest for the offset the pulse was sent at.
6. Best offset. ``b`` is the smallest ``i`` in ``0..NOFF`` whose ``M_i`` is
   the largest of ``M_0 .. M_NOFF``.
7. Scaling. ``Mmax`` is the largest ``|M_i|`` for ``i`` in ``0..NOFF``, and
   ``E = max(0, bitlen(Mmax) - 11)``, where ``bitlen(x)`` is the number of
   bits of ``x`` (0 for 0). The reported metric is
   ``m_i = clamp(rnd(M_i, E), -2048, 2047)`` for ``i`` up to ``NOFF`` and 0
   above it. So the largest metric keeps 11 bits, and ``m_i * 2^E`` is the
   metric in the units of ``P``.
8. Time offset. ``r = (e - oq_b) mod 2^16`` read as signed, the carrier phase
   left after removing offset ``b``, and ``dt = rnd(10 * r, 4)``, the pulse's
   time after nominal offset ``b`` in 2^-12 samples (plus or minus 5 samples,
   since the carrier repeats every 10).

The tables hold ``COS[n] = round(32767 * cos(2 pi n / 1024))`` and
``SIN[n] = round(32767 * sin(2 pi n / 1024))``, with ``round`` to the nearest
integer (no value lies on a half). They are generated from a quarter wave of
257 entries by ``dv/ppm/gen_tables.py`` into ``rtl/ppm/bg_ppm_pkg.sv``.

For example, with ``o = (0, 256, -256)`` (0 and plus and minus one sample, so
``oq = (0, 6554, -6554)``, a tenth of a turn each way) and a clean pulse sent
one sample late, ``e`` is close to 6,554, ``M_1`` is the pulse's correlation
amplitude, ``M_0`` is at most cos 36 degrees (0.81) of it and ``M_2`` at most
cos 72 degrees (0.31) of it, ``b = 1``, and ``dt`` is near 0.

Pulse record
------------

Every measured pulse with ``EN`` 1 gives one record of type 0x02 (layout in
the interface specification). Its fields:

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - beat
     - bits
     - value
   * - 0
     - [7:0]
     - 0x02
   * - 0
     - [12:8], [13], [31:16]
     - ``slot``, ``parity``, ``seq``
   * - 0
     - [41]
     - some record before this one was dropped: set when ``[47:42]`` is not
       0 (``bg_host`` also sets it for a record it dropped)
   * - 0
     - [47:42]
     - pulse records this unit dropped since its previous record, saturating
       at 63
   * - 0
     - [50:48]
     - ``b``
   * - 0
     - [53:51]
     - ``NOFF``
   * - 0
     - [58:54]
     - ``E``
   * - 0
     - [63:60]
     - ``pulse``
   * - 1
     - [31:0], [63:32]
     - ``ts.ns`` and ``ts.sec[31:0]``, the group time
   * - 2
     - [15:0]
     - ``e``
   * - 2, 3
     - ``[144 + 12 i +: 12]`` of the record
     - ``m_i`` for ``i`` = 0 to 7 (beat 2 [27:16], [39:28], [51:40],
       [63:52], beat 3 [11:0], [23:12], [35:24], [47:36])
   * - 3
     - [63:48]
     - ``dt``

All other bits are 0.

Flow control and order
----------------------

``req_ready_o`` is 1 in every cycle after the first one out of reset, so
``bg_track`` is never held up. A data pulse has 16 beats, so pulses arrive at
least 16 cycles apart, and the pipeline starts one pulse every 16 cycles at
most, which it can always do. The record enters a two-entry FIFO. If the FIFO
is full, the record is dropped and counted in beat 0 [47:42] of the next
record that enters the FIFO. ``bg_host`` accepts a record in every cycle out
of reset, so this FIFO never fills in the block. Records that ``bg_host``
itself cannot take count in ``RING_OVF_DROP``, as group records do, and the
ring writer's drops in ``RING_FULL_DROP`` and ``RING_ERR_DROP``.

The record of a pulse is valid on ``rec_o`` exactly 26 cycles after its
point-15 beat is accepted, when the FIFO is empty and ``rec_ready_i`` is high.
This bound keeps a group's pulse records ahead of the group's record. In
``bg_track``, a data pulse's point-15 beat leaves for ``bg_ppm`` in the cycle
after it enters the PPM buffer, and the job that ends its group leaves the
pulse pipeline three cycles after that beat entered the buffer, or later. The
group engine then needs at least three cycles before its first group beat and
16 beats, so the group's last beat is accepted by ``bg_ecd`` at least 21
cycles after ``bg_ppm`` took the data pulse's last beat, and ``bg_ecd`` needs
83 more cycles for the record (ECD section "Latency and throughput"). The
group record therefore reaches ``bg_host`` at least 104 cycles after that
beat, the pulse record after 26. ``bg_host``
takes the two record inputs in turn, so a record accepted earlier on either
input enters its FIFO first. This holds while ``bg_ppm`` is ready, which it
always is out of reset, so ``bg_track``'s PPM buffer never holds a beat back.

Reset
-----

Reset empties the pipeline and the FIFO, clears the drop count and the pulse
being collected, so a pulse in flight gives no record. The stored points and
the datapath registers are not reset and are never read before they are
written again.

Unit tests
----------

The tests in ``dv/ppm`` compare every record with ``dv/ppm/ppm_model.py``, a
Python model written from this section.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - test
     - content
   * - ``ppm_offsets``
     - noisy data pulses sent at each of eight nominal offsets, with random
       carrier phases, ``sub``, amplitudes and ``NOFF``, beats back to back
       and with gaps, settings changed between pulses and inside a pulse,
       disabled and broken pulses, points over the whole 32-bit range, and
       offsets clamped at both ends of the window; the model also requires
       the best offset to be the one sent in at least 95 % of the pulses at
       20 dB, and the testbench checks the 26-cycle latency of a lone pulse
   * - ``ppm_drop``
     - the record output held off so that the FIFO fills, with 3 and with 68
       records dropped: the count (saturating at 63) and the flag in the next
       record, and no record lost otherwise
   * - ``ppm_reset``
     - reset in the middle of a pulse and while records wait, and a pulse
       whose first beat is presented in the first cycle after reset
