Shared library
==============

The library in ``rtl/lib`` holds the blocks that every unit needs and that must
look the same everywhere: a reset synchronizer, a one-port and a two-port RAM
wrapper, a FIFO, an iterative CORDIC and an iterative divider. None of them
imports ``bg_pkg``. They take plain integer parameters, and the streaming ones
take their payload or tag as a type parameter. ``rtl/lib.f`` lists every file
a simulation needs, the macro models included. Synthesis must leave out the
files of ``rtl/lib/macros/models.f``, because the real macros come from the
PDK's LEF and Liberty views.

All modules run on ``clk_i`` and have an active-low asynchronous reset
``rst_ni``. Control state is reset and data registers are not. A ready output
may be high while ``rst_ni`` is low, so the upstream logic must keep its valid
low during reset, which the assertions check. Every handshake is valid/ready,
and its payload must stay stable while valid is high and ready is low, on
requests as well as responses.

Reset synchronizer
------------------

``bg_rst_sync`` is the only place where a reset is synchronized. Its output
falls together with ``rst_ni`` and rises on the ``STAGES``-th rising clock edge
with ``rst_ni`` high (``STAGES`` is at least 2, default 2). A glitch on
``rst_ni`` between two edges restarts the count.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``clk_i``
     - in
     - clock
   * - ``rst_ni``
     - in
     - asynchronous reset, active low
   * - ``rst_no``
     - out
     - reset for the clock domain, asserted at once, released synchronously

One-port RAM
------------

``bg_ram_sp`` stores ``DEPTH`` words of ``WIDTH`` bits with one access per
cycle. A read returns its word in ``rdata_o`` one cycle later, and
``rdata_o`` keeps that word until the next read. Writes and idle cycles never
change it, so the wrapper is neither write-first nor read-first: a write
simply returns no data. There is no write mask, because the fakeram macros
have none. A partial write is a read-modify-write done by the user. The
contents survive a reset, and ``rdata_o`` is undefined after a reset until
the next read.

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``DEPTH``
     - 256
     - number of words
   * - ``WIDTH``
     - 32
     - bits per word
   * - ``IMPL``
     - ``"auto"``
     - ``"auto"``, ``"behav"`` (always an array) or ``"macro"`` (always macros)
   * - ``ADDR_W``
     - ``$clog2(DEPTH)``
     - address width, derived, never overridden

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``req_i``
     - in
     - access this cycle
   * - ``we_i``
     - in
     - 1 writes ``wdata_i``, 0 reads
   * - ``addr_i[ADDR_W-1:0]``
     - in
     - word address, below ``DEPTH``
   * - ``wdata_i[WIDTH-1:0]``
     - in
     - write data
   * - ``rdata_o[WIDTH-1:0]``
     - out
     - last word read

With ``"auto"``, an array of up to 4,096 bits is a behavioural array, which
synthesis turns into flops. A larger one is a tiling of ASAP7 fakeram macros:
rows of macros split the address range on the high address bits, and columns
split the word, with the unused top bits tied to zero. The macro is chosen at
elaboration for the smallest footprint, counted as the tile count times the
macro's LEF area with its 2 um placement halo on every side. For example,
each 4,096 x 44 fold-buffer RAM of the acquisition takes sixteen
``fakeram_256x64`` (four ``fakeram7_2048x39`` would be larger), the 2,048 x 32
template RAM one ``fakeram7_2048x39`` and the 512 x 32 shadow RAM two
``fakeram7_256x32``. The catalogue is ``fakeram7_2048x39``,
``fakeram7_256x256``, ``fakeram7_64x256``, ``fakeram_256x128``,
``fakeram_256x64``, ``fakeram7_256x32``, ``fakeram7_128x64`` and
``fakeram_512x8``.

In the macro build, the read data passes a 2:1 multiplexer behind the macro
(and a row multiplexer if there are several rows) that shows a held copy after
any cycle without a read. The Liberty views define the macro output only after
a read, so the wrapper never relies on it at other times.

Two-port RAM
------------

``bg_ram_tp`` has one write port and one read port on the same clock, each
usable every cycle. Reads behave as in ``bg_ram_sp``: one cycle of latency and
the word held until the next read. A read of the word that is written in the
same cycle returns the old word. Parameters are those of ``bg_ram_sp``.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``we_i``, ``waddr_i``, ``wdata_i``
     - in
     - write port
   * - ``re_i``, ``raddr_i``
     - in
     - read port
   * - ``rdata_o[WIDTH-1:0]``
     - out
     - last word read

Above 4,096 bits the array is a tiling of ``fakeregfile_128x64``,
``fakeregfile_64x64`` or ``fakeregfile_32x46``, chosen the same way. Both
macro clocks are tied to ``clk_i`` and the write mask to all ones. A
256 x 64 sample ring, for example, takes two ``fakeregfile_128x64``. Pairs of
one-port macros are not offered, since they cannot serve a read and a write to
any two addresses in one cycle.

Macro models
------------

``rtl/lib/macros`` holds our own simulation model of each macro, named as
the macro and with its LEF pins. The Liberty views give the pins and their
timing but not every rule, so the models state what we assume: ``ce_in``,
``we_in``, ``wen_in`` and ``ren_in`` are active high, a set bit of
``wmask_in`` writes that bit, a register file read of the word written on the
same edge returns the old word, and the data outputs are unknown (``x``) after
any cycle that is not a read. Simulating with unknown outputs makes sure the
wrappers never depend on them.

FIFO
----

``bg_fifo`` is a synchronous FIFO of ``DEPTH`` entries of type ``T``. Its
output is valid exactly when it holds a word, so a word pushed into an empty
FIFO is on ``out_data_o`` one cycle later, and a steady stream moves one word
per cycle with no bubble. ``in_ready_o`` is ``!full_o`` and does not depend on
``out_ready_i``, so a full FIFO refuses a push even in a cycle in which it
pops. A one-entry FIFO therefore moves one word every two cycles.

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``T``
     - ``logic [7:0]``
     - payload type
   * - ``DEPTH``
     - 4
     - capacity in words
   * - ``FLOP_MAX_DEPTH``
     - 16
     - largest depth kept in flops
   * - ``CNT_W``
     - ``$clog2(DEPTH + 1)``
     - width of ``count_o``, derived

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``in_valid_i``, ``in_ready_o``, ``in_data_i``
     - in, out, in
     - push side
   * - ``out_valid_o``, ``out_ready_i``, ``out_data_o``
     - out, in, out
     - pop side
   * - ``count_o``
     - out
     - words held
   * - ``full_o``, ``empty_o``
     - out
     - ``count_o`` equal to ``DEPTH`` or to zero

Up to ``FLOP_MAX_DEPTH`` entries the words sit in a flop array read through a
multiplexer. A deeper FIFO stores them in a ``bg_ram_tp`` of ``DEPTH`` words
and keeps a three-entry prefetch buffer in flops in front of the output. A push
goes straight into the buffer when the RAM holds nothing and the buffer has
room behind any word still on its way out of the RAM. Otherwise it is written
to the RAM, and the RAM is read whenever the buffer and the read in flight
leave room. Three entries are enough to cover the one-cycle RAM latency
without a combinational path from ``out_ready_i`` to the RAM.

CORDIC
------

``bg_cordic`` computes with one shift-add micro-rotation per clock. In
vectoring mode it returns the angle and the scaled magnitude of a vector. In
rotation mode it turns a vector by an angle, counter-clockwise, which is what
tracking uses to rotate points onto the carrier phase. Angles are unsigned
fractions of a turn in units of 2^-``ANGLE_W`` (so 0x4000 is a quarter turn at
16 bits) and wrap modulo one turn.

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``IN_W``
     - 16
     - width of the signed input coordinates
   * - ``ANGLE_W``
     - 16
     - angle bits, at least 2
   * - ``ITER``
     - 16
     - micro-rotations, 2 to 40
   * - ``GUARD``
     - 2
     - extra fraction bits of the coordinates, at least 1
   * - ``ANGLE_GUARD``
     - 4
     - extra fraction bits of the angle, at least 1, with ``ANGLE_W + ANGLE_GUARD`` below 40
   * - ``TAG_T``
     - ``logic``
     - user tag carried from request to response

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``req_valid_i``, ``req_ready_o``
     - in, out
     - request handshake
   * - ``req_rotate_i``
     - in
     - 0 vectoring, 1 rotation
   * - ``req_x_i``, ``req_y_i``
     - in
     - signed ``IN_W``-bit vector
   * - ``req_angle_i``
     - in
     - rotation angle, ``ANGLE_W`` bits (ignored in vectoring)
   * - ``req_tag_i``, ``rsp_tag_o``
     - in, out
     - tag
   * - ``rsp_valid_o``, ``rsp_ready_i``
     - out, in
     - response handshake
   * - ``rsp_x_o``, ``rsp_y_o``
     - out
     - signed ``IN_W + 2``-bit result
   * - ``rsp_angle_o``
     - out
     - the angle (vectoring) or the residual angle (rotation)
   * - ``rsp_zero_o``
     - out
     - the input vector was (0, 0)

The engine works on ``IN_W + 2 + GUARD``-bit coordinates (the input shifted
left by ``GUARD``) and a ``Z = ANGLE_W + ANGLE_GUARD``-bit angle. The
algorithm, which the testbench model follows bit for bit, is:

#. Pre-rotation. In vectoring mode a vector with ``x < 0`` is negated and the
   angle starts at half a turn, otherwise at zero. In rotation mode the angle
   starts at ``req_angle_i`` shifted left by ``ANGLE_GUARD``, and when its top
   two bits differ (a quarter to three quarters of a turn) the vector is
   negated and half a turn is subtracted. Negation is exact, so vectoring
   starts in the right half-plane and rotation with a residual below a
   quarter turn.
#. Steps ``i = 0 .. ITER-1``. The step turns counter-clockwise when
   ``y < 0`` (vectoring) or when the angle is non-negative as a signed
   ``Z``-bit value (rotation), and clockwise otherwise. Counter-clockwise is
   ``x' = x - (y >>> i)``, ``y' = y + (x >>> i)``, ``z' = z - a(i)``, and
   clockwise the opposite signs. The shifts are arithmetic, so they round
   towards minus infinity, and ``z`` wraps modulo 2^Z.
#. Table. ``a(i)`` is atan(2^-i) in turns, first rounded to 40 fraction bits
   (the generated constant table in ``bg_cordic_atan_pkg``, written by
   ``dv/lib/gen_atan.py``) and then rounded half up to ``Z`` bits.
#. Output. Coordinates and angle are rounded half up (add half an LSB, then
   shift arithmetically) by ``GUARD`` and ``ANGLE_GUARD`` bits.

The result carries the CORDIC gain K = prod sqrt(1 + 2^-2i), which the block
does not remove: K is 1.646760193 for 12 steps and 1.646760258 for 16 or more.
In vectoring, ``rsp_x_o`` is K times the magnitude (at most about 2.33 times
2^(``IN_W``-1), so it fits) and ``rsp_y_o`` is the small residual. The input
(0, 0) gives angle 0, magnitude 0 and ``rsp_zero_o`` set. The flag is set for
(0, 0) in rotation mode too, where the output is (0, 0).

A request is accepted when the engine is idle, or in the cycle its previous
result moves to the output register, provided that register is empty. The
response is valid ``ITER + 2`` cycles after the request is accepted, and at
full rate one request is accepted every ``ITER + 1`` cycles. A stalled
response holds the engine in its final state until the output register frees.

The library testbench (``tb_bg_cordic``) measured these worst errors against
real arithmetic for vectors of at least a quarter of full scale. They are the
worst over its own random vectors only. A wider sweep of 3,000 vectors by the
reference model's test of the same algorithm found larger ones at
16 / 16 / 16 (angle 2.0, magnitude 3.0 and rotation 4.2 LSB), so users should
budget for those.

.. list-table::
   :header-rows: 1

   * - ``IN_W`` / ``ANGLE_W`` / ``ITER``
     - angle (LSB)
     - magnitude (LSB)
     - rotation (LSB)
   * - 16 / 16 / 16
     - 0.99
     - 2.4
     - 3.6
   * - 12 / 10 / 12
     - 0.97
     - 1.2
     - 9.0
   * - 24 / 24 / 24
     - 1.08
     - 3.7
     - 3.6

Divider
-------

``bg_div`` is an unsigned restoring divider producing one quotient bit per
cycle. It extends the numerator by ``FRAC_W`` zero bits, so it returns
``quo = floor(num * 2^FRAC_W / den)`` with ``FRAC_W`` fraction bits, and
``rem = num * 2^FRAC_W - quo * den``. For example, ``NUM_W`` 48, ``FRAC_W`` 5
and ``QUO_W`` 5 give floor(32 num / den) for num below den.

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``NUM_W``
     - 32
     - numerator bits
   * - ``DEN_W``
     - 32
     - denominator and remainder bits
   * - ``QUO_W``
     - 32
     - quotient bits, one per cycle, at least 2
   * - ``FRAC_W``
     - 0
     - zero bits appended to the numerator
   * - ``TAG_T``
     - ``logic``
     - user tag carried from request to response

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``req_valid_i``, ``req_ready_o``
     - in, out
     - request handshake
   * - ``req_num_i``, ``req_den_i``
     - in
     - operands
   * - ``req_tag_i``, ``rsp_tag_o``
     - in, out
     - tag
   * - ``rsp_valid_o``, ``rsp_ready_i``
     - out, in
     - response handshake
   * - ``rsp_quo_o``, ``rsp_rem_o``
     - out
     - quotient and remainder
   * - ``rsp_div_zero_o``
     - out
     - the denominator was zero
   * - ``rsp_overflow_o``
     - out
     - the quotient needs more than ``QUO_W`` bits

The dividend bits above the lowest ``QUO_W`` are compared with the denominator
when the request is accepted. If they are not below it, the quotient does not
fit and the result saturates. A zero denominator gives ``rsp_div_zero_o``, and
an overflow with a non-zero denominator gives ``rsp_overflow_o``. Either way
the quotient is all ones and the remainder zero. Each step subtracts the
denominator from the partial remainder with the next dividend bit shifted in,
and keeps the difference when it is not negative, so a step is one
``DEN_W + 2``-bit subtraction and a multiplexer. The response is valid
``QUO_W + 2`` cycles after the request is accepted, and at full rate one
request is accepted every ``QUO_W + 1`` cycles.

Verification
------------

``dv/lib/tests.txt`` lists one testbench per module with its top and file
list. Each runs several configurations side by side on fixed seeds, applies
resets between clock edges in mid-traffic, has a cycle watchdog and fails if
it checked too little. The RAM tests compare every read with a reference
array, include read-write collisions on the two-port RAM, and check that each
configuration chose the expected array or macro. The FIFO test compares data,
count and flags with a queue in every cycle under random valid/ready phases,
which also checks the one-cycle latency and the absence of bubbles. The reset
synchronizer test drives sub-cycle glitches and long pulses at random offsets.
The CORDIC test compares every result bit for bit with an integer model of the
algorithm above, whose table it rebuilds from real arithmetic, and checks it
against atan2, the scaled magnitude and a real rotation within a bound derived
from the convergence, table and truncation errors. The divider test checks
every result by multiplication and the saturation rules. Both iterative
blocks are checked for exact latency and accept interval at full rate.

Known limitations
-----------------

* A behavioural array with a ``DEPTH`` that is not a power of two draws a
  synthesis warning that a read past the end is undefined. Such a read cannot
  happen, because an address at or above ``DEPTH`` is an assertion failure.
* The macro models rest on the assumptions listed above, which the Liberty
  views neither confirm nor contradict.
* The CORDIC and divider serve one request at a time. A unit that needs more
  throughput instantiates several.
