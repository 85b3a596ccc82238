burgundy-eloran interface specification
=======================================

burgundy-eloran is an eLoran timing receiver for two crossed H-field loops. It
samples both loops at 1 MSPS, tracks up to 32 station slots, and writes one
32-byte record per tracked group into a ring in memory. Everything a user or a
testbench sees is on the ports below and in the register map. The arithmetic of
each unit is in the unit sections (``doc/units``), which this document names
where they matter.

All logic runs on one clock, ``clk``, at 320 MHz. There are no other clock
domains.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - port
     - dir
     - width
     - function and timing
   * - ``clk``
     - in
     - 1
     - core clock, 320 MHz nominal; every port is sampled and driven on its
       rising edge
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset; assertion resets the whole block at
       once, release is synchronized inside (two flops), so logic leaves reset
       on the second rising edge after ``rst_n`` rises
   * - ``adc_sample_o``
     - out
     - 1
     - convert strobe, high for one cycle every DIV cycles while
       ``CTRL.ADC_EN`` is set
   * - ``adc_valid_i``
     - in
     - 1
     - converter data valid, expected ``ADC_LAT`` cycles after each strobe
   * - ``adc_a_i``, ``adc_b_i``
     - in
     - 16
     - loop A and loop B samples, two's complement, taken when
       ``adc_valid_i`` is high
   * - ``adc_e_i``
     - in
     - 16
     - E-field channel sample, two's complement, taken with the loops'
       samples; ignored in a build without the E channel
   * - ``s_axil_*``
     - --
     - --
     - AXI4-Lite slave: 16-bit byte address, 32-bit data, ``awprot`` and
       ``arprot`` ignored
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - --
     - --
     - AXI4 write master: ``awid`` 4 bits (always 0), ``awaddr`` of
       ``axi_addr_w`` bits, 64-bit data; the block never reads memory
   * - ``pps_o``
     - out
     - 1
     - pulse per second, high for ``PPS_WIDTH`` cycles from the cycle that
       holds the edge (time-base section)
   * - ``pps_fine_o``
     - out
     - 5
     - fine delay code of the current PPS edge for an external delay line;
       it takes the new code ``BG_PPS_FINE_LEAD`` (2) cycles before ``pps_o``
       rises and holds it through the pulse and at least
       ``BG_PPS_FINE_HOLD`` (2) cycles after ``pps_o`` falls
   * - ``irq_o``
     - out
     - 1
     - level interrupt, high while any enabled cause is pending

The AXI4 master drives ``awlen`` 3, ``awsize`` 3 (8 bytes), ``awburst`` INCR,
``awcache`` 4'b0011, ``awprot`` 0, ``wstrb`` all ones and ``wlast`` on the
fourth beat. ``bready`` and the slave's ``*ready`` outputs are low while the
block is in reset, so no transfer is accepted then.

Build configuration
-------------------

``bg_top`` takes one parameter, ``CFG`` of type ``bg_pkg::bg_cfg_t``. Its
default is ``bg_pkg::BG_CFG_BUILD``, which is the default build below unless
the sources are compiled with ``BG_BUILD_REDUCED`` (the reduced build) or
``BG_BUILD_PNR`` (the layout build).

.. list-table::
   :header-rows: 1

   * - field
     - default
     - meaning
   * - ``notch_en``
     - 1
     - notch bank built; otherwise the notch hook is a wire and its registers
       read as zero
   * - ``cancel_en``
     - 1
     - canceller built; otherwise the correlator's sample feed is a wire and
       cancel requests are turned into blanking
   * - ``ppm_en``
     - 1
     - data-pulse demodulator built; otherwise data pulses are dropped after
       tracking and the PPM registers read as zero
   * - ``e_en``
     - 1
     - E channel and adaptive nulling built (section "Adaptive nulling");
       otherwise ``adc_e_i`` is ignored, the E channel's weight, notch and
       nulling registers read as zero and ignore writes (``WEIGHT2`` keeps
       the shadow words' refusal), and every window correlates the two loops
       only
   * - ``num_slots``
     - 32
     - station slots
   * - ``fold_depth``
     - 16,384
     - acquisition fold buffer entries per bank (1,024 in the layout build)
   * - ``axi_addr_w``
     - 40
     - ring master address width

The reduced build has ``notch_en``, ``cancel_en``, ``ppm_en`` and ``e_en``
cleared.

In the default build, with every slot's ``WEIGHT2`` zero, ``NOTCH_LINK`` 0,
the E channel's notches disabled and ``NULL_MODE`` OFF, every record equals
what the same loop inputs give in a build with ``e_en`` cleared, whatever
``adc_e_i`` carries. So does every register except ``BUILD`` (whose bit 3
tells the builds apart), the E channel's notch registers, the nulling block
and the weight status words at 0x2400 (which show the programmed weights).
Only the correlator's time per window differs (240 cycles instead of 160,
correlator section).

Reset
-----

``rst_n`` low clears every control register to its reset value, empties every
queue and FIFO, stops the ADC strobe, drops ``pps_o``, ``irq_o`` and all AXI
valid outputs, and clears the time of day to zero with the nominal increment.
Memories (templates, shadow words, loop state) are not cleared, so software
must write a slot's shadow words and template before enabling it. The slave
port holds ``awready``, ``wready`` and ``arready`` low from the assertion of
``rst_n`` until the first cycle after the internal reset is released, and
accepts a transfer in that first cycle. An AXI4 burst in flight at reset is
abandoned without waiting for its response. There is only one reset domain.
``rst_n`` is the ARESETn of the AXI4-Lite slave and the AXI4 master ports, so
the interconnect on both must be reset with the block.

Sample timing
-------------

The strobe divider counts ``DIV`` cycles per sample (reset 320, legal 32 to
1023). A new DIV value is taken at the next strobe. The divider keeps counting
while ``ADC_EN`` is clear and then waits at the end of its count, so two
strobes are never closer than the DIV taken at the first of them, whatever the
host writes. When ``ADC_EN`` is set, the first strobe comes at once if the last
strobe since reset lies at least that DIV back, and otherwise exactly that DIV
after the last strobe (time-base section).

Each strobe gets a 64-bit sample index ``n``, counted from 0 after reset, and
the timestamp of the time base in the strobe cycle. The converter answers
``ADC_LAT`` cycles after each strobe (0 to 4,095; a latency of 0 means
``adc_valid_i`` in the strobe cycle itself). Each valid is paired with the
oldest unanswered strobe. A valid that arrives with no strobe outstanding is
dropped, and a strobe still unanswered ``ADC_LAT`` + 1 cycles after it was
issued gets a zero sample. Both set ``ADC_FRAME`` and count in
``ADC_ERR_COUNT``. So sample ``n`` always belongs to strobe ``n``, and its
timestamp is exactly the time of day in the strobe cycle. Only the oldest
pending strobe is examined in a cycle, so a valid arriving ``ADC_LAT`` + 1
cycles after its strobe pairs with the next pending strobe or is dropped. The
sample leaves the time base a fixed ``BG_TB_SAMPLE_LAT`` cycles after its
``adc_valid_i``, or, for an inserted zero, after the strobe's deadline
``ADC_LAT`` cycles after the strobe (time-base section).

The mixer phase of sample ``n`` is ``n mod 10``. The 250 kHz stream has index
``m`` and the 62.5 kHz stream index ``k``. Front-end output ``m`` represents
the baseband signal at input time ``4m - BG_FE_DELAY_Q4/16`` samples, and
62.5 kHz output ``k`` the signal at ``16k - BG_FE_ACQ_DELAY_Q4/16``, both
constants of the front-end section.

Slot time and carrier phase
---------------------------

A slot's time ``G`` is a sample index with a 32-bit fraction (64.32, unsigned).
``G`` is the time of the tracking point of the slot's first pulse in the
current group. Pulse ``p`` of the group has its tracking point at
``G + p * SPACING``. The spacing is a multiple of 4 samples, so every pulse of
a group has the same position on the 250 kHz grid and the same ``sub``. The template's tap 0 lies ``TRACK_PT`` samples before the
tracking point, and tap ``j`` is ``4j`` samples after tap 0.

The carrier reference is a cosine that peaks at every slot time, times the
pulse's code sign. After the mixer (``exp(-j 2 pi n / 10)``) a carrier peaking at
time ``t`` has baseband phase ``-2 pi t / 10``. So the expected phase of a pulse
whose tracking point is at ``t`` is

``phi(t) = -frac(t / 10)`` turns,

computed as ``frac`` of ``((t_int mod 10) * 2^32 + t_frac) / 10`` with the
quotient truncated to 32 fraction bits. A carrier phase error of ``e`` turns is
a time error of ``10 e`` samples. Phase steps, rates and cycle shifts are all
applied to ``G`` in samples, and a cycle shift of ``c`` moves ``G`` by exactly
``10 c`` samples. Because the reference is recomputed from ``G`` in every
group, carrier phase and slot time cannot drift apart.

Window placement
----------------

For a pulse whose template tap 0 is at ``t0 = G + p*SPACING - TRACK_PT``, let
``u = (t0 + BG_FE_DELAY_Q4/16) / 4`` in 250 kHz samples. The window starts at
``m0 = floor(u) - 8`` and carries ``sub = frac(u)`` as 32 fraction bits. Delay
point ``d`` (0 to 15) of loop ``l`` is

``C_l[d] = sum over j < NTAPS of s_l[m0 + d + j] * code * h[j]``

with complex multiplication, ``code`` the pulse's sign (+1 or -1) and ``h``
the slot's template. With no timing error the pulse lies ``sub`` of a 250 kHz
sample after delay point 8. A window is issued when the front end has written
sample ``m0 + 15 + 63`` into the correlator's sample ring.

Register access
---------------

Registers are 32 bits wide at word-aligned byte addresses. A write must have
``wstrb`` 4'hF and a read or write must be word aligned; anything else
returns SLVERR and changes nothing. Unmapped addresses, and registers of units
left out of the build, read as zero; unmapped addresses return SLVERR, while
the registers of a removed unit return OKAY. AW and W may arrive in any order
and the write takes effect when both are held. At most one read and one write
are in progress. When a read and a write to the same address are accepted in
the same cycle, the write is performed first and the read returns the new
value. Fields marked RO ignore writes; W1C bits clear where a 1 is written; a
hardware set in the same cycle as a software clear leaves the bit set. A
counter incremented by hardware in the cycle software clears it then holds
that cycle's increments (1 for a single event). Counters saturate at all ones.

Register map
------------

Global (0x0000)
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - offset
     - name
     - access
     - fields (reset value)
   * - 0x000
     - ``ID``
     - RO
     - 0x42474C4E
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010001
   * - 0x008
     - ``BUILD``
     - RO
     - [0] notch_en, [1] cancel_en, [2] ppm_en, [3] e_en, [14:8] num_slots,
       [20:16] log2 of fold_depth
   * - 0x010
     - ``CTRL``
     - RW
     - [0] ADC_EN, lets the strobe divider issue strobes (0), never closer
       than DIV (sample timing); [1] SCHED_EN, lets slots schedule windows
       (0)
   * - 0x014
     - ``DIV``
     - RW
     - [9:0] cycles per sample (320), taken at the next strobe; a value
       outside 32 to 1023 returns SLVERR
   * - 0x018
     - ``ADC_LAT``
     - RW
     - [11:0] converter latency in cycles (0); writes while ``ADC_EN`` is set
       return SLVERR
   * - 0x01C
     - ``FE_CTRL``
     - RW
     - [3:0] DC_SHIFT, DC removal time constant (10); set it before
       enabling slots, since the carrier correction follows it
   * - 0x020
     - ``SAMPLE_LO``
     - RO
     - low word of the sample index ``n`` of the last sample that has left
       the time base (the last tick); a read also copies the high word into
       ``SAMPLE_HI``
   * - 0x024
     - ``SAMPLE_HI``
     - RO
     - high word captured by the last ``SAMPLE_LO`` read
   * - 0x028
     - ``LOST_COUNT``
     - RO, write clears
     - windows recorded as lost
   * - 0x02C
     - ``ADC_ERR_COUNT``
     - RO, write clears
     - ADC framing errors
   * - 0x030
     - ``LATE_COUNT``
     - RO, write clears
     - group updates applied one group late
   * - 0x034
     - ``START_LEAD``
     - RW
     - [23:0] minimum lead in samples of an enabling commit's start (2,000)
   * - 0x038
     - ``XRATE_CTRL``
     - RW
     - [15:0] GUARD, cross-rate guard in samples, legal up to 64 (0); [16] CANCEL_EN, lets
       windows cancel instead of blank (0; reads 0 and ignores writes
       without the canceller)

Time base and PPS (0x0100)
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - offset
     - name
     - access
     - fields (reset value)
   * - 0x100
     - ``TB_CMD``
     - WO
     - one bit per write: [0] LOAD, [1] STEP, [2] SLEW, [3] INC_SET,
       [4] SLEW_STOP; a write with no bit or several bits, a LOAD with
       ``TB_LOAD_NS`` of 10^9 or more, or a STEP of 10^9 ns or more in
       magnitude returns SLVERR
   * - 0x104
     - ``TB_INC_FRAC``
     - RW
     - low 32 bits of the increment in 2^-32 ns (0x20000000)
   * - 0x108
     - ``TB_INC_NS``
     - RW
     - [15:0] whole nanoseconds of the increment (3); INC_SET makes both
       words the running increment
   * - 0x110
     - ``TB_LOAD_SEC_LO``
     - RW
     - seconds [31:0] for LOAD (0)
   * - 0x114
     - ``TB_LOAD_SEC_HI``
     - RW
     - [15:0] seconds [47:32] (0)
   * - 0x118
     - ``TB_LOAD_NS``
     - RW
     - nanoseconds for LOAD (0)
   * - 0x11C
     - ``TB_LOAD_FRAC``
     - RW
     - [15:0] 2^-16 ns for LOAD (0)
   * - 0x120
     - ``TB_STEP_NS``
     - RW
     - signed whole nanoseconds of the step (0)
   * - 0x124
     - ``TB_STEP_FRAC``
     - RW
     - [15:0] 2^-16 ns added to the step; the step is
       ``TB_STEP_NS * 2^16 + TB_STEP_FRAC`` in 2^-16 ns (0)
   * - 0x128
     - ``TB_SLEW_FRAC``
     - RW
     - slew increment, 2^-32 ns (0)
   * - 0x12C
     - ``TB_SLEW_NS``
     - RW
     - [15:0] slew increment, whole ns (0)
   * - 0x130
     - ``TB_SLEW_CYCLES``
     - RW
     - cycles to run the slew increment (0)
   * - 0x134
     - ``TB_STATUS``
     - RO
     - [0] slew running, [1] a step, load or slew occurred since the last
       read (cleared by the read)
   * - 0x140
     - ``TB_SNAP_SEC_LO``
     - RO
     - a read snapshots the whole time of day and returns seconds [31:0]
   * - 0x144
     - ``TB_SNAP_SEC_HI``
     - RO
     - [15:0] seconds [47:32] of the snapshot
   * - 0x148
     - ``TB_SNAP_NS``
     - RO
     - nanoseconds of the snapshot
   * - 0x14C
     - ``TB_SNAP_FRAC``
     - RO
     - [15:0] 2^-16 ns of the snapshot
   * - 0x150
     - ``PPS_CTRL``
     - RW
     - [0] enable (0)
   * - 0x154
     - ``PPS_OFFSET_NS``
     - RW
     - edge offset after each second, below 10^9, else SLVERR (0)
   * - 0x158
     - ``PPS_OFFSET_FRAC``
     - RW
     - [15:0] 2^-16 ns of the offset (0)
   * - 0x15C
     - ``PPS_WIDTH``
     - RW
     - [23:0] pulse width in cycles, at least 1, a write of 0 returns SLVERR
       (3,200,000)
   * - 0x160
     - ``PPS_SKIP_COUNT``
     - RO, write clears
     - PPS skips (0)

A PPS edge is skipped when the time passes it without a pulse while
``PPS_CTRL`` is set: a step or load jumps over it, an offset change moves it
behind the time, or the edge is crossed again (after a step back or an offset
moved ahead) while the pulse of its first crossing is still high or has just
ended. Every skip sets ``IRQ_STATUS`` PPS_SKIP and adds one to
``PPS_SKIP_COUNT``. One update that passes several edges (a load seconds
ahead) counts once. An offset change moves the edge by the difference of the
new and the old offset taken between -0.5 s and +0.5 s, so 0 to 999,995,000
ns moves it 5 us earlier. Nothing is counted while ``PPS_CTRL`` is clear, and
a slew or increment change never skips. The time-base section gives the exact
rule and its timing.

Interrupts (0x0200)
~~~~~~~~~~~~~~~~~~~

``irq_o`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero. The LOCK and
SLIP bits of ``IRQ_STATUS`` are not sticky of their own: they read as the OR
of the per-slot events under their masks, and clear when those are cleared.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - offset
     - name
     - access
     - fields (reset value 0)
   * - 0x200
     - ``IRQ_STATUS``
     - W1C
     - [0] LOCK, [1] SLIP, [2] RING_THRESH, [3] RING_ERR, [4] RING_OVF,
       [5] ACQ_DONE, [6] ADC_FRAME, [7] LOST_WINDOW, [8] LATE_UPDATE,
       [9] COMMIT_REFUSED, [10] HANDOFF_REFUSED, [11] PPS_SKIP,
       [12] ACQ_REFUSED
   * - 0x204
     - ``IRQ_ENABLE``
     - RW
     - same bits
   * - 0x208
     - ``LOCK_EVENT``
     - W1C
     - per slot: lock state changed
   * - 0x20C
     - ``LOCK_MASK``
     - RW
     - per slot: lock event raises LOCK
   * - 0x210
     - ``SLIP_EVENT``
     - W1C
     - per slot: cycle slip reported
   * - 0x214
     - ``SLIP_MASK``
     - RW
     - per slot: slip event raises SLIP
   * - 0x218
     - ``COMMIT_ERR``
     - W1C
     - per slot: a commit was refused
   * - 0x21C
     - ``LOCK_STATE``
     - RO
     - per slot: current lock

Ring writer (0x0300)
~~~~~~~~~~~~~~~~~~~~

The ring holds ``2^RING_SIZE`` records of 32 bytes at ``RING_BASE``. The
write index ``RING_WR`` and software's read index ``RING_RD`` are free-running
record counts; the record at index ``i`` is at
``RING_BASE + 32 * (i mod 2^RING_SIZE)``. The ring is full when
``RING_WR - RING_RD`` equals ``2^RING_SIZE``.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - offset
     - name
     - access
     - fields (reset value 0)
   * - 0x300
     - ``RING_BASE_LO``
     - RW
     - base address [31:5]; bits [4:0] read 0
   * - 0x304
     - ``RING_BASE_HI``
     - RW
     - base address [axi_addr_w-1:32]
   * - 0x308
     - ``RING_SIZE``
     - RW
     - [4:0] log2 of the record count, 1 to 20, others return SLVERR (1)
   * - 0x30C
     - ``RING_CTRL``
     - RW
     - [0] ENABLE; writing 1 when the writer is stopped by an error re-arms
       it. Base and size may be changed only while ENABLE is 0 (otherwise
       SLVERR); ``RING_RD`` may be written at any time
   * - 0x310
     - ``RING_WR``
     - RO
     - records written and acknowledged OKAY
   * - 0x314
     - ``RING_RD``
     - RW
     - records consumed by software
   * - 0x318
     - ``RING_THRESH``
     - RW
     - RING_THRESH is raised when ``RING_WR - RING_RD`` reaches this count;
       0 never raises it
   * - 0x31C
     - ``RING_FULL_DROP``
     - RO, write clears
     - records dropped because the ring was full
   * - 0x320
     - ``RING_OVF_DROP``
     - RO, write clears
     - records dropped because the record FIFO was full
   * - 0x324
     - ``RING_ERR_DROP``
     - RO, write clears
     - records lost to an error: the record whose burst got the error
       response, the bursts outstanding behind it, and every record that
       reaches the writer until software re-arms it. Records leaving the FIFO
       while ENABLE is 0 are discarded uncounted, so every record is written
       or counted in exactly one drop counter
   * - 0x328
     - ``RING_STATUS``
     - RO
     - [0] running, [1] stopped by error, [4:2] bursts outstanding

Acquisition (0x0400)
~~~~~~~~~~~~~~~~~~~~

Acquisition folds the 62.5 kHz baseband of both loops modulo two group
intervals, correlates every offset of the fold against the master and
secondary code hypotheses and keeps the eight strongest peaks in a table.
With the E channel and a null matrix in force it folds two rows of the matrix
applied to the three channels in place of the loops (section "Adaptive
nulling"). The arithmetic, the peak order and the energy scale are in the
acquisition unit section. A START latches every acquisition setting below, so
later writes take effect at the next START.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - offset
     - name
     - access
     - fields (reset value 0)
   * - 0x400
     - ``ACQ_CTRL``
     - RW
     - [0] START, [1] STOP, [2] REARM (all three self-clearing, read 0),
       [9:8] template length (0: 16 taps, 1: 8 taps, 2 and 3: 4 taps)
   * - 0x404
     - ``ACQ_GRI``
     - RW
     - [23:0] group repetition interval in samples
   * - 0x408
     - ``ACQ_GRI_FRAC``
     - RW
     - fraction of the GRI in 2^-32 samples
   * - 0x40C
     - ``ACQ_FOLDS``
     - RW
     - [6:0] folds per pass, 16 to 64; smaller values act as 16 and larger
       ones as 64
   * - 0x410
     - ``ACQ_CODE_M``
     - RW
     - master hypothesis: [15:0] A code, [31:16] B code; bit p set makes
       pulse p of the group negative
   * - 0x414
     - ``ACQ_CODE_S``
     - RW
     - secondary hypothesis, same layout
   * - 0x418
     - ``ACQ_STATUS``
     - RO
     - [0] busy (folding, or a pass still running or draining), [1] done
       (peak table frozen), [2] settings error (the last START was refused),
       [31:16] number of the most recent pass started (0 after reset, the
       first pass is 1, wraps at 16 bits)
   * - 0x41C
     - ``ACQ_PULSES``
     - RW
     - [4:0] pulses per group, 1 to 16 (0 acts as 1, 17 to 31 as 16),
       [31:16] pulse spacing in samples
   * - 0x440 + 4j
     - ``ACQ_TAP[j]``
     - RW
     - j = 0..15, complex template tap {im[31:16], re[15:0]}; a template of
       T taps uses ``ACQ_TAP[0]`` to ``ACQ_TAP[T-1]``
   * - 0x480 + 16i
     - ``PEAK[i]``
     - RO
     - peak i = 0..7, strongest first: +0 [17:0] offset in 62.5 kHz samples
       from the fold origin, +4 [0] code set (0 master, 1 secondary), [1]
       valid, +8 energy [31:0], +12 energy [63:32]; entries that are not
       filled, and every entry after reset, read 0 in every field
   * - 0x500
     - ``PEAK_PASS``
     - RO
     - [15:0] pass number of the peak table
   * - 0x504
     - ``PEAK_GRI``
     - RO
     - [23:0] GRI of that pass
   * - 0x508
     - ``PEAK_GRI_FRAC``
     - RO
     - its fraction
   * - 0x50C
     - ``PEAK_ORIGIN_LO``
     - RO
     - fold origin of that pass, input sample index modulo 2^64 [31:0]
   * - 0x510
     - ``PEAK_ORIGIN_HI``
     - RO
     - fold origin [63:32]
   * - 0x520
     - ``HANDOFF``
     - WO
     - [15:0] pass, [18:16] peak, [28:24] slot; a write starts a handoff and
       always answers OKAY
   * - 0x524
     - ``HANDOFF_LEAD``
     - RW
     - [23:0] lead in samples between now and the handed-off start (2,200)
   * - 0x528
     - ``HANDOFF_STATUS``
     - RO
     - [0] busy (a handoff runs), [1] refused, [2] committed, [4:3] refusal
       cause (0: slot check in the host, 1: refused by the acquisition unit),
       [12:8] slot; bits [12:1] describe the latest HANDOFF write or the end of
       the running handoff, the write winning when both fall in one cycle, so
       a HANDOFF refused while another runs reads busy with its own slot (for
       example 0x603), until the running one's outcome replaces it (0x404)

A START is refused when the fold length ``L = GRI / 8`` (62.5 kHz samples,
fraction included) rounds up to more than the build's fold depth or to fewer
than 16 entries, that is, unless 120 < ``GRI`` <= 8 x ``fold_depth`` (131,072
samples in the default build, 8,192 with a fold depth of 1,024). It is also
refused when the group's pulses do not fit in one GRI, that is, when
(pulses - 1) x spacing >= ``GRI``, counting pulses after the limits above. A
refused START sets the settings error and ``IRQ_STATUS`` bit 12 (ACQ_REFUSED) and
changes nothing else, so an acquisition already running goes on. An accepted
START clears the settings error, aborts any pass in progress, latches the
settings and begins a new accumulation with the next 62.5 kHz sample. The
banks are never cleared, because an entry is written rather than added the
first time an accumulation reaches it.

After ``ACQ_FOLDS`` fold intervals the accumulation is complete, the banks
swap, and a pass correlates the full bank while folding goes on in the other.
When a pass ends and the table is not frozen, the eight peaks, the pass
number, the GRI and the fold origin are written to the table together, done
is set and ``IRQ_STATUS`` bit 5 (ACQ_DONE) is raised. The table then stays
frozen until a REARM. Passes that end while it is frozen are counted in
``ACQ_STATUS`` but leave the table alone. The fold origin is the input sample
index ``n`` that fold entry 0 stands for, with the front end's acquisition
delay removed, so an offset ``o`` puts the A group's first pulse at sample
``PEAK_ORIGIN + 16 o`` and at every multiple of two GRIs after it.
``PEAK_ORIGIN`` is taken modulo 2^64 and may lie up to 43 samples before
sample 0. A START written before ``ADC_EN`` is set, for example, begins the
accumulation with 62.5 kHz sample 0, whose origin is sample -43 and reads
2^64 - 43. STOP ends folding and aborts the pass, and busy falls once the
correlator chunk in flight has drained.

The acquisition unit acts on an ``ACQ_CTRL`` write at the edge after the one
that performs it, so an ``ACQ_STATUS`` read performed two or more edges after
that edge shows the effect: busy set and the settings error cleared or set
after START, busy cleared after STOP when no pass was running, done cleared
after REARM. START never changes the pass number, even when it aborts a pass.
The pass number changes four edges after the unit takes the 62.5 kHz sample
that completes an accumulation, seven with the E channel, and a START or STOP
taken in those edges drops that pass uncounted. That sample reaches the unit
exactly 95 cycles after the strobe of the input sample that completes it, or
77 cycles in a build without the notch bank, at every DIV (front-end section
"Flow control and throughput").

The handoff sequence is:

#. Configure the target slot's shadow (pulses, spacing, template, tracking
   point, weights) with the slot disabled.
#. Wait for done, read the peak table and choose a peak.
#. Write ``HANDOFF`` with ``PEAK_PASS``, the peak index and the slot.
#. The host refuses the command at once when the slot is enabled, has a
   commit pending, has no shadow word written since reset, or another handoff
   is busy. Otherwise the acquisition unit refuses it when done is 0, the
   pass is not ``PEAK_PASS``, or the peak is not valid.
#. If neither refuses, the acquisition unit projects the start ``S``, the
   first time ``PEAK_ORIGIN + 16 o + k x 2 x GRI`` (k = 0, 1, ..., GRI with
   its fraction, exact to 2^-32 samples) that is not earlier than ``now +
   HANDOFF_LEAD``, where ``now`` is 16 times the index of the newest 62.5 kHz
   sample. Times are counted modulo 2^64 here, with ``PEAK_ORIGIN + 16 o``
   taken as the time within 2^63 samples of ``now + HANDOFF_LEAD``, so an
   origin of 2^64 - 43 counts as 43 samples before sample 0 and the start is
   the first grid time at or after ``now + HANDOFF_LEAD`` (acquisition unit
   section "Handoff"). The host writes ``S`` into the slot's ``START_LO``,
   ``START_HI`` and ``START_FRAC``, the peak's code set into ``CODE`` (A code
   in [15:0], B code in [31:16]), sets the slot's enable bit and requests its
   commit, which then follows the ordinary commit rules.
#. ``HANDOFF_STATUS`` shows the outcome. A refusal raises ``IRQ_STATUS``
   bit 10 (HANDOFF_REFUSED).

The command is busy while it runs. With ``bready`` high, an accepted handoff
ends 67 cycles after the B handshake of its ``HANDOFF`` write, when busy clears
and the slot's pending bit is set in the same cycle. It ends 8 cycles after
that handshake instead when ``now + HANDOFF_LEAD`` does not pass the peak's
first start ``PEAK_ORIGIN + 16 o``, counted modulo 2^64 as above, because no
remainder is needed. A commit
of another slot reading the shadow words at the same time delays the end by
up to 16 cycles. A handoff refused by the acquisition unit has ended by that B
handshake.

``now`` lags the sample index by less than 100 samples: a 62.5 kHz sample is
complete 15 samples after its first one and leaves the front end after its
acquisition delay, and the projection and the shadow writes take a few
samples more. ``HANDOFF_LEAD`` must therefore be at least ``START_LEAD`` plus
100, or the start can land inside ``START_LEAD`` and the commit is refused.
The reset values (2,200 and 2,000) leave 200 samples.

.. list-table:: Outcomes where acquisition requests meet
   :header-rows: 1
   :widths: 40 60

   * - requests
     - outcome
   * - START while a pass runs
     - the pass is aborted and never reaches the table; the table, done and
       ``PEAK_*`` are unchanged
   * - START and STOP in one write
     - START wins (a restart)
   * - START and REARM in one write
     - both take effect
   * - refused START while acquisition runs
     - the running acquisition continues unchanged
   * - accumulation complete while the previous pass still runs
     - the accumulation is discarded and the same bank folds again from the
       next sample; at legal settings a pass always ends first
   * - pass ends while the table is frozen
     - results discarded, pass number counted
   * - REARM in the cycle a pass ends
     - the pass writes the table and done stays set
   * - handoff and REARM
     - a handoff that reached the acquisition unit before the REARM, or at
       the edge at which it takes the REARM, uses the frozen table; one that
       reaches it after the REARM is refused until the next pass freezes the
       table again
   * - handoff and START (restart)
     - the handoff uses the frozen table's own GRI and origin and is unaffected
   * - handoff naming a pass that has since been replaced by a REARM and a
       new pass
     - refused as stale
   * - handoff racing a software commit of the same slot
     - as in the general table: the first accepted wins; a shadow write or
       ``SLOT_COMMIT`` for that slot during the handoff returns SLVERR
   * - HANDOFF written while a handoff is busy
     - refused by the host; ``HANDOFF_STATUS`` shows the refusal with busy set
       until the busy handoff ends and its outcome replaces the refusal

Notch bank (0x0600)
~~~~~~~~~~~~~~~~~~~

Each loop has eight notches in cascade, notch 0 first. The arithmetic, the
adaptation and the delay report are specified in the notch bank's unit section.
With ``CFG.notch_en`` cleared every register of this block reads as zero and
writes are ignored (OKAY response).

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - offset
     - name
     - access
     - fields (reset value 0)
   * - 0x600
     - ``NOTCH_CTRL``
     - RW
     - [0] enable (``glb.notch_en``), [7:4] adaptation step shift
       (``glb.notch_step``); other bits read as zero
   * - 0x604
     - ``NOTCH_CLIP``
     - RO
     - [15:0] loop 0, [31:16] loop 1: samples in which a notch of the loop
       saturated, each a 16-bit count that wraps
   * - 0x608
     - ``NOTCH_LINK``
     - RW
     - [0] LINK: one coefficient set per notch for all three channels (notch
       bank section "Link mode"); reads 0 and ignores writes without the E
       channel
   * - 0x640 + 8(8l+i)
     - ``NOTCH_CFG[l][i]``
     - RW
     - loop l, notch i (``glb.notch_cfg[l][i]``): [0] enable, [1] freeze,
       [6:4] width ``w``, [15:8] depth ``d``, [31:16] initial frequency in
       2^-16 of the sample rate; [3:2] and [7] read as zero
   * - 0x644 + 8(8l+i)
     - ``NOTCH_FREQ[l][i]``
     - RO
     - [15:0] adapted frequency in 2^-16 of the sample rate, [16] held at a
       limit of the frequency range in the last sample, [17] GUARD: on the
       edge of the guard band of its width after the last sample
   * - 0x6F0
     - ``NOTCH_PHASE_DLY0``
     - RO
     - loop 0 carrier phase delay as the tracking point sees it (100 kHz
       with the pulse's dispersion), signed, 2^-16 samples
   * - 0x6F4
     - ``NOTCH_PHASE_DLY1``
     - RO
     - loop 1
   * - 0x6F8
     - ``NOTCH_GROUP_DLY0``
     - RO
     - loop 0 group delay at 100 kHz, signed, 2^-16 samples
   * - 0x6FC
     - ``NOTCH_GROUP_DLY1``
     - RO
     - loop 1

A notch runs when both its own enable and ``NOTCH_CTRL`` enable are set. A
notch that does not run passes its input unchanged, and its state is cleared
with the frequency set to the initial frequency, so enabling a notch always
starts it from the initial frequency. Freeze stops the adaptation and keeps
the filter running at the frequency it has reached. The width selects the pole
radius ``1 - 2^-(w+3)``, so ``w = 0`` is the widest notch (3 dB width near 40
kHz) and ``w = 7`` the narrowest (near 300 Hz). The depth removes ``(d+1)/256``
of the band that the notch takes out, so ``d = 255`` is a full notch and
``d = 127`` attenuates its centre by 6 dB. An adapting notch moves by a fixed
step of ``2^(22-s)`` in 2^-32 of the sample rate per sample (1.9 Hz at 1 MSPS
for ``s = 9``), in the direction given by the signs of its error and its
state, so the speed does not depend on the interferer's amplitude. A larger
``s`` adapts more slowly and sits more steadily on the interferer.

Frequencies are held between 256 and 32,512 (3.9 kHz from 0 and from half the
sample rate), and an initial frequency outside that range is clamped into it.
An adapting notch also stays out of the eLoran band, 5,898 to 7,209 (90 to
110 kHz at 1 MSPS). A notch whose initial frequency is below 6,554 (100 kHz)
adapts within 256 to 5,898, any other within 7,209 to 32,512, so a notch started
inside the band is moved out of it, to its side, by its first correction.
Bit 16 of ``NOTCH_FREQ`` is set when the latest sample's correction was
clamped, and is 0 for a frozen notch, which makes no correction.

Every notch, adapting or frozen, is also kept out of the guard band of its
width around the carrier, where its delay report would no longer describe the
pulse. The band runs from 3,856 to 9,208 (58.8 to 140.5 kHz) at ``w = 0`` down
to 6,105 to 7,002 (93.2 to 106.8 kHz) at ``w = 7``, and the notch bank's unit
section gives every width ("Guard band"). A notch whose frequency would lie
inside it runs on the edge on its side instead, and ``GUARD`` (bit 17) is set
while it sits there. A frozen notch asked for 98 kHz at width 6, for example,
runs at 6,080 (92.8 kHz) with ``GUARD`` set, so a CW interferer inside the
guard band cannot be notched and is left to the nulling. A disabled notch
reads its initial frequency, clamped into range and held out of the guard
band, with both flags clear. All ``NOTCH_FREQ`` read as zero from reset until
the first sample has passed.

The notch bank takes a snapshot of ``NOTCH_CTRL`` and all ``NOTCH_CFG`` when it
accepts a sample. Sample ``n`` (counted from 0 after reset) is processed with
the snapshot taken at sample ``n - 1``, and sample 0 passes every notch
unchanged. So a register write takes effect from the second sample accepted
after it, and all fields of one write take effect together. In the block,
the bank accepts a sample exactly 3 cycles after its strobe from the time base
(its ``tick_valid_o`` cycle) at every legal ``DIV``, as the notch bank's unit
section states.

The delay registers (these four, and the E channel's two below) describe the
notches that run, with their depth, width and frequency after every 256th
sample (``n mod 256 = 255``). They hold their value until the next report
replaces all of them in one cycle, exactly 4,096 clock cycles after the notch
bank accepted that sample (the unit section gives the edge). ``bg_track`` sees
the same change on the bank's report port in the same cycle, together with the
sample index of the report. They are zero from reset until the first report.
The phase delay is the one that ``bg_track`` removes from the carrier, and
``bg_ecd`` removes ``NS / 32`` of the loop-weighted group delay from the
envelope (ECD section).

The E channel (channel 2) has eight notches of its own, with registers in the
same layout 0x400 higher, which read as zero and ignore writes without the E
channel. Only the offsets below exist, so the page has no ``NOTCH_CTRL`` or
``NOTCH_LINK`` of its own and its other offsets are unmapped:

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - offset
     - name
     - access
     - fields (reset value 0)
   * - 0xA04
     - ``NOTCH_CLIP2``
     - RO
     - [15:0] samples in which a notch of the E channel saturated
   * - 0xA40 + 8i
     - ``NOTCH_CFG[2][i]``
     - RW
     - as ``NOTCH_CFG[l][i]`` (``glb.notch_cfg[2][i]``)
   * - 0xA44 + 8i
     - ``NOTCH_FREQ[2][i]``
     - RO
     - as ``NOTCH_FREQ[l][i]``
   * - 0xAF0
     - ``NOTCH_PHASE_DLY2``
     - RO
     - E channel carrier phase delay, as ``NOTCH_PHASE_DLY0``
   * - 0xAF8
     - ``NOTCH_GROUP_DLY2``
     - RO
     - E channel group delay, as ``NOTCH_GROUP_DLY0``

With ``NOTCH_LINK`` set, notch ``i`` of every channel runs with the settings
of ``NOTCH_CFG[0][i]`` and one frequency, adapted on the sum of the three
channels' gradients, so the three channels see the same filter and the same
delays, and ``NOTCH_FREQ[l][i]`` and the delay registers of all three
channels read alike. ``NOTCH_CFG[1][i]`` and ``NOTCH_CFG[2][i]`` keep their
values and take effect again when the link is cleared. A change of
``NOTCH_LINK`` takes effect like a change of ``NOTCH_CFG`` and restarts every
notch from its initial frequency.

Nulling should run with the link on. Without it, notches that differ between
channels give an interferer a different response per channel across its
band, so it no longer looks like one direction to the array. The null then
becomes shallower, about 20 dB instead of 60 dB for a 30 dB noise interferer
with a CW notched on two channels only, and ``bg_track`` still corrects each
channel's carrier by that channel's own phase delay. The envelope's group
delay correction (``NW`` of the ECD section) uses loops 0 and 1 only.

Adaptive nulling (0x0900)
~~~~~~~~~~~~~~~~~~~~~~~~~

``bg_null`` estimates the covariance ``R`` of the three channels over blocks
of ``2^B`` samples at 250 kHz, smooths it over blocks, loads its diagonal by
``trace(R) x 2^-L`` and publishes the null matrix ``M``, the normalized
adjugate of the loaded matrix, at every block end (its unit section gives the
arithmetic). A slot with its NULL bit set then uses minimum-variance
distortionless weights computed from ``M`` (tracking section "Three channels
and adaptive weights"), and the acquisition folds two rows of ``M`` applied to the
three-channel sample (acquisition section "Nulling"). Without the E channel
every register of this block reads as zero and ignores writes (OKAY), and
the nulling never engages.

A NULL slot takes adaptive weights from its first group that has a published
matrix, locked or not. Until it is locked with a full signature, the
programmed weights stand in for the signature, which steers the null on the
programmed pattern's look direction. Then it switches to its measured
signature, and it returns to the steered weights when it loses lock. A
station that the programmed weights do not match is received with a
different carrier phase under the two, the steered bias. In the group where
the source changes the tracking unit removes that step from its carrier loop,
so the carrier TOA and the windows move once by the bias, the ECD filter
moves with them, and the record has the signature switch flag. The flags of
each kind of group are:

.. list-table::
   :header-rows: 1
   :widths: 58 14 14 14

   * - group
     - adaptive [10]
     - fallback [11]
     - switch [12]
   * - NULL clear, identity matrix (NULL_MODE OFF), or no E channel
     - 0
     - 0
     - 0
   * - NULL set, adaptive weights computed (steered or measured)
     - 1
     - 0
     - s
   * - NULL set, fell back to the programmed weights (saturated matrix, zero
       look direction, small denominator, or a weight out of range)
     - 0
     - 1
     - s

``s`` is set in the group where the source changes, and never in a slot's
first group after a start.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - offset
     - name
     - access
     - fields (reset value)
   * - 0x900
     - ``NULL_MODE``
     - RW
     - [1:0] MODE: 0 OFF, 1 RUN, 2 HOLD (0); a write of 3 returns SLVERR
   * - 0x904
     - ``NULL_BLOCK``
     - RW
     - [4:0] B, block of ``2^B`` samples (12); [11:8] A, smoothing shift (2);
       a write with B outside 8 to 16 returns SLVERR
   * - 0x908
     - ``NULL_LOAD``
     - RW
     - [3:0] L, loading ``trace x 2^-L`` (8); [13:8] DEN_E, fallback limit
       ``2^DEN_E`` of ``a^H M a`` (16)
   * - 0x90C
     - ``NULL_AVG``
     - RW
     - [3:0] K, signature average over ``2^K`` groups (4)
   * - 0x910
     - ``NULL_MIN``
     - RW
     - [16:0] MIN, samples a block must take not to be skipped (128); a
       skipped block publishes nothing in RUN and the identity or the held
       matrix in OFF and HOLD
   * - 0x914
     - ``NULL_GATE``
     - RW
     - [15:0] THRESH, a slot is left out of ``R`` when ``P > THRESH x 2^8``
       (0); [27:16] TAIL, sky-wave tail after each pulse in input samples
       (400); [31] GATE_EN (1)
   * - 0x918
     - ``NULL_STATUS``
     - RO
     - [0] ident and [1] sat of the last publication (0 until the first),
       [13:8] sm (signed) and [19:16] sr of the last block that was not
       skipped
   * - 0x91C
     - ``NULL_LAST``
     - RO
     - ``m_last`` of the last publication (0 until the first)
   * - 0x920
     - ``NULL_SAT_COUNT``
     - RO, write clears
     - blocks whose ``Rb`` or ``M`` saturated
   * - 0x924
     - ``NULL_SKIP_COUNT``
     - RO, write clears
     - blocks that took fewer than MIN samples
   * - 0x928
     - ``NULL_FALLBACK_COUNT``
     - RO, write clears
     - groups that fell back to the programmed weights
   * - 0x92C
     - ``NULL_PUB_COUNT``
     - RO, write clears
     - publications
   * - 0x930
     - ``NULL_SNAP``
     - WO
     - a write of any value copies ``Rs`` of the last block that was not
       skipped and the last published matrix, with its ``m_last``, into the
       snapshot below; in OFF the matrix is the identity marker
   * - 0x940 + 4i
     - ``NULL_R[i]``
     - RO
     - snapshot of ``Rs``, signed 32-bit: i = 0 to 2 the diagonal ``d_0``,
       ``d_1``, ``d_2``; 3, 4 ``re``, ``im`` of ``r01``; 5, 6 of ``r02``;
       7, 8 of ``r12``
   * - 0x970
     - ``NULL_M_DIAG01``
     - RO
     - snapshot of ``M``: [15:0] ``M_00``, [31:16] ``M_11``
   * - 0x974
     - ``NULL_M_DIAG2``
     - RO
     - [15:0] ``M_22``, [16] ident, [17] sat
   * - 0x978 + 4i
     - ``NULL_M_OFF[i]``
     - RO
     - i = 0 to 2: ``M_01``, ``M_02``, ``M_12`` as {im[31:16], re[15:0]}
   * - 0x984
     - ``NULL_M_LAST``
     - RO
     - ``m_last`` of the snapshot's matrix

The counters follow the rules of the other counters (32 bits, saturating, a
write clears). A setting change takes effect at the next block end of
``bg_null``, so it follows the same sample-time rule as a new matrix. ``K``
travels with the matrix. ``DEN_E`` is read by tracking when a group's weights
are computed. The snapshot registers are zero from reset until the first
``NULL_SNAP`` write.

Nulling runs with the gate on and the NULL slots' own pulses left out of
``R``, which is what the reset values do: every enabled slot whose tracked
power is above zero is left out, with 400 samples after each pulse interval
for its sky wave. A slot's own station left in ``R`` meets its measured
signature only approximately, so its weights partly cancel it and the
interferer's null becomes shallow and unsteady from group to group. Clearing
``GATE_EN`` brings that back. A larger ``THRESH`` keeps tracked stations
weaker than it in ``R``, so that the weights can null them, and must stay
below the power of every NULL slot. The nulling unit's
section "Gate" says why the rule is by power rather than by the NULL bit.

The modes act at block ends. OFF publishes the identity marker, which a
group takes as its programmed weights exactly, so a slot's records equal
those of a slot without NULL. RUN publishes each new matrix. HOLD keeps the
last published matrix (identity after reset) while the estimate continues,
so a return to RUN starts from a current estimate.

Data pulses and ECD weights (0x0700, 0x0800)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - offset
     - name
     - access
     - fields (reset value 0)
   * - 0x700
     - ``PPM_CTRL``
     - RW
     - [0] enable, [3:1] number of nominal offsets minus one (``NOFF``)
   * - 0x720 + 4i
     - ``PPM_OFFSET[i]``
     - RW
     - i = 0..7: [15:0] signed nominal offset in 2^-8 samples, positive for
       a pulse sent later than its place in the group
   * - 0x800 + 4j
     - ``ECD_W0[j]``
     - RW
     - j = 0..15: [15:0] signed first fit weight of delay point j
   * - 0x840 + 4j
     - ``ECD_W1[j]``
     - RW
     - j = 0..15: [15:0] signed second fit weight of delay point j

With ``PPM_CTRL`` enable set, every data pulse (a pulse whose bit is set in
the slot's data pulse mask) gives one pulse record. It holds the pulse's
carrier phase against the group's expected phase and, for each nominal offset
0 to ``NOFF``, a soft metric: the correlation of the pulse's delay points with
a pulse at that offset, largest for the offset the pulse was sent at. The
settings are read once per pulse, when its last delay point reaches the
demodulator, so a change takes effect at a pulse boundary. The arithmetic is in
the unit section of the data-pulse demodulator.

Slots (0x1000 to 0x5FFF)
~~~~~~~~~~~~~~~~~~~~~~~~

Slot ``s`` has 16 shadow words at ``0x1000 + 64s + 4w``, a status block at
``0x2000 + 32s`` and a template of 64 taps at ``0x4000 + 256s + 4j``.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - word
     - name
     - fields
   * - 0
     - ``CTRL``
     - [0] ENABLE, [1] RESTART (an enabled slot takes the new start),
       [2] DATA_ACCUM (data pulses also enter the group accumulator),
       [3] NULL (adaptive weights, section "Adaptive nulling"),
       [15:8] station id, [20:16] pulses per group (1 to 16)
   * - 1
     - ``START_LO``
     - first group start, sample index [31:0]
   * - 2
     - ``START_HI``
     - sample index [63:32]
   * - 3
     - ``START_FRAC``
     - 2^-32 samples
   * - 4
     - ``GRI``
     - [23:0] group repetition interval in samples
   * - 5
     - ``GRI_FRAC``
     - 2^-32 samples
   * - 6
     - ``PULSES``
     - [15:0] pulse spacing in samples (at least 320, a multiple of 4),
       [31:16] data pulse mask, bit p for pulse p
   * - 7
     - ``CODE``
     - [15:0] A code, [31:16] B code; bit p set makes pulse p negative
   * - 8
     - ``TRACK``
     - [7:0] TRACK_PT in samples, [14:8] NTAPS, correlation taps 1 to 64
       (0 means 64)
   * - 9
     - ``WEIGHT0``
     - loop 0 bearing weight {im[31:16], re[15:0]}, signed Q1.15
   * - 10
     - ``WEIGHT1``
     - loop 1 bearing weight
   * - 11
     - ``LOOP``
     - loop gains, tracking section
   * - 12
     - ``LOCK``
     - lock thresholds, tracking section
   * - 13
     - ``ECD``
     - filter and hysteresis, ECD section
   * - 14
     - ``ECD_EXP``
     - [15:0] E, expected ECD, [23:16] SMIN and [24] SG, SNR gate,
       [31:25] NS, notch share in 1/32; see the ECD section
   * - 15
     - ``XRATE``
     - [7:0] RATIO, blanking ratio in 2^-4, [8] CANCEL_ALLOWED,
       [15:9] RATIO_CANCEL, cancel limit in 2^-3 (0: none),
       [31:16] CANCEL_GAIN; see cross-rate blanking (bits 8 and 31:16 read
       0 without the canceller, and RATIO_CANCEL has no effect there)

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - offset
     - name
     - access
     - fields
   * - 0x3000 + 4s
     - ``WEIGHT2``
     - RW
     - E channel weight of slot s {im[31:16], re[15:0]}, signed Q1.15; a
       shadow word like the 16 above (same refusal, committed with them),
       but 0 after reset; reads 0 and ignores writes without the E channel,
       where it still refuses a write with SLVERR while its slot's commit
       is pending or a handoff claims the slot, like every shadow word
   * - 0x1800
     - ``SLOT_COMMIT``
     - RW
     - write: bit s requests a commit of slot s; read: commits pending
   * - 0x1804
     - ``SLOT_ENABLED``
     - RO
     - bit s: slot s is enabled in the active settings
   * - 0x2000 + 32s
     - ``SLOT_STATE``
     - RO
     - [0] enabled, [1] lock, [15:8] cycle, [31:16] last group sequence
   * - 0x2004 + 32s
     - ``SLOT_SNR``
     - RO
     - [15:0] last SNR, 2^-8 dB
   * - 0x2008 + 32s
     - ``SLOT_ECD``
     - RO
     - [15:0] last filtered ECD, 0.25 ns
   * - 0x200C + 32s
     - ``SLOT_CTOA``
     - RO
     - last carrier TOA, 2^-8 ns
   * - 0x2010 + 32s
     - ``SLOT_ETOA``
     - RO
     - last envelope TOA, 2^-8 ns
   * - 0x2014 + 32s
     - ``SLOT_TIME_NS``
     - RO
     - last group time, ns
   * - 0x4000 + 256s + 4j
     - ``TEMPLATE[s][j]``
     - RW
     - tap j: {im[31:16], re[15:0]}; a written -32,768 is stored as -32,767
   * - 0x2400 + 32s + 8l
     - ``SLOT_U_RE[l]``
     - RO
     - l = 0 to 2: real part of the weight of channel l that the slot's last
       group used, signed Q3.15 in [17:0], sign-extended
   * - 0x2404 + 32s + 8l
     - ``SLOT_U_IM[l]``
     - RO
     - imaginary part
   * - 0x2418 + 32s
     - ``SLOT_NULL``
     - RO
     - [0] the last group used adaptive weights, [1] it fell back

The status words of a slot read zero until its first group record after
reset, apart from bits [1:0] of ``SLOT_STATE``. The weight words
(0x2400 to 0x27FF) read zero without the E channel and until the slot's
first group after reset, and are written when tracking sends the group's
weights, shortly before its record.

Commit
------

A commit request sets the slot's pending bit. While it is pending, writes to
that slot's shadow words return SLVERR. The commit takes effect at the slot's
commit point: at once for a disabled slot, and otherwise after the slot's last
group update has been applied and before its next group's first window. For
an enabled slot whose start has not come, that point is the advance of its
first group, ``GRI - 768`` samples after ``START``, so its first group runs
with the old settings. Then the shadow is checked and either every unit
receives all 16 words, or the
commit is refused: ``COMMIT_ERR`` bit s and ``COMMIT_REFUSED`` are set and the
active settings stay as they were. A commit is refused when the pulses per
group are 0 or above 16, the spacing is under 320 or not a multiple of 4,
``GRI`` is below
``(pulses - 1) * spacing + 2000``, NTAPS is above 64, or, for a commit that
enables a disabled slot (or has RESTART set), the start is not between
``START_LEAD`` and 2^30 samples ahead of the current sample index. An enabling
commit marks the slot's first group token with the start bit. Template writes
to an enabled slot return SLVERR.

The commit of a disabled slot, with no other commit pending or in progress,
clears the pending bit and updates ``SLOT_ENABLED`` 36 cycles after the B
handshake of the ``SLOT_COMMIT`` write (taken with ``bready`` high), or 20
cycles after it when the commit is refused. Shadow writes to the slot return
SLVERR until then, and the host section gives the exact cycle. Commits of
several slots are granted one at a time, so a commit behind others finishes
later by their own time.

Cross-rate blanking and cancelling
----------------------------------

``bg_xrate`` sits between the scheduler's job queue and the correlator. It
keeps the four most recent predicted pulse intervals of every slot (``first``
and ``last`` of the INTERVAL event, see the scheduler section) and, for every
slot and group parity, the last amplitude that tracking measured. When a
window passes, it compares the window against every stored interval at once
and either lets it through, blanks it (``job.blank``, so the correlator
returns it as BLANK and the group record counts it in ``blanked``), or
attaches a cancel request (``job.cancel``), which subtracts the other
station's pulse from the window's samples and sets the group record's
``cancelled`` flag.

Window span and interferers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A window of slot ``x`` with start ``m0`` and tap count ``NT`` (0 and values
above 64 mean 64) reads the 250 kHz samples ``m0`` to ``m0 + 14 + NT``, so in
input samples, with ``D = 55`` (``BG_FE_DELAY_Q4 / 16``) and the guard
``GUARD`` from ``XRATE_CTRL``, it covers

``lo = 4 * m0 - D - GUARD`` to ``hi = 4 * (m0 + 14 + NT) + 3 - D + GUARD``,

modulo 2^32. A stored interval ``[f, l]`` of slot ``y`` *overlaps* the window
when both of these hold:

- ``y`` differs from ``x``, and the station id (``CTRL[15:8]``) of ``y``
  differs from that of ``x`` in the active settings;
- the interval overlaps the span: ``(l - lo) mod 2^32`` and
  ``(hi - f) mod 2^32`` are both below 2^31.

Every stored interval keeps the group parity it was sent in, next to its code
bit (below). The test against ``y`` uses the measured powers ``U_q`` and the
held sets ``H_q`` of both slots (section "Held stations"). A window of ``x``
has the parity ``p`` of its group, and ``py`` is the parity of the most
recent of ``y``'s stored intervals that overlap the window. A *relation*
pairs a parity ``qx`` of ``x`` with a parity ``qy`` of ``y``. It is
*complete* when ``U_qx(x)`` and ``U_qy(y)`` are both above 0. A complete
relation is *held* when ``y`` is in ``H_qx(x)`` and ``x`` is in ``H_qy(y)``,
and *not held* otherwise. A relation that is not held is *clean* when
neither held set names the other slot and *mixed* when exactly one does,
and the two are treated alike. The test takes the relations in this order:

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - relation
     - ``(qx, qy)``
     - used
   * - r1
     - ``(p, py)``
     - when complete
   * - r2
     - ``(1 - p, 1 - py)``
     - when complete
   * - r3
     - ``qx`` is 0 when ``U_0(x)`` is above 0 and 1 otherwise, ``qy`` the
       same from ``U_0(y)``
     - only when neither r1 nor r2 is complete, and then when complete

A complete relation that is not held holds when

``256 * U_qy(y) > R^2 * U_qx(x)``,

with ``R = RATIO(x)`` (``XRATE[7:0]``), or when ``K_qy(y)`` is 1 and
``K_qx(x)`` is 0 (section "Held stations": a clamped power is below its
station's, so it exceeds any ratio of an unclamped one); a held relation never
holds. The pair
``(x, y)`` can also have an *order*, formed from two powers measured in one
event (section "Held stations"). ``y`` is an *interferer* of the window when

- the pair has an order, and the order names ``y`` the louder; or
- the pair has no order, and r1 or r2 holds, or r3 holds where it is used.

So the order, where there is one, decides alone, and ``y`` is not an
interferer when the pair has no order and none of the three relations is
complete. The *interferer's relation*, which the cancel limit and the cancel
amplitude use, is the first of r1, r2 and r3 (r3 only where it is used) that
is complete and held, or, when none is, the first that holds, or, when none
holds, the first that is complete, or, when none is complete (an order can
outlive a power of 0), the parities of r3, not held. The powers are
``re0^2 + im0^2 + re1^2 + im1^2`` of an amplitude beat (``amp_o`` of the
tracking section). The E channel's amplitude takes no part in them, so the
E channel never changes a blanking decision. Both pulses of one station can
be interferers of one window, and each counts.

With ``RATIO`` 48 (3.0) a pulse is blanked, while the pair has no order,
when the other station is more than three times stronger in RMS over both
loops, and, once the pair has an order, as soon as the other station is the
stronger one. ``RATIO`` acts only on a pair without an order.

Held stations
~~~~~~~~~~~~~

A measured amplitude holds every pulse that lay in the slot's windows, so the
unit keeps, for every slot ``s`` and group parity ``q``, the tables below.
All are 0 or empty after reset and after the slot's start token.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - table
     - content
   * - ``U_q(s)``
     - measured power, from the last amplitude of ``s`` for a group of parity
       ``q`` in which no window of ``s`` carried a cancel request
   * - ``H_q(s)``
     - held set, the ``W(s)`` that the same amplitude took (below)
   * - ``T_q(s)``
     - span of the same group, the ``[Wf(s), Wl(s)]`` that the same amplitude
       took (below)
   * - ``G_q(s)``
     - age of ``U_q(s)``: the tokens of ``s`` since the amplitude that set it,
       counted up to 2
   * - ``V_q(s)``
     - cancelled power, from the last amplitude of parity ``q`` for a group
       with a cancelled window; 0 once a later amplitude of parity ``q`` is
       uncancelled
   * - ``S_q(s)``
     - the cancel source (``cancel.slot``) of the last cancelled window of
       that group
   * - ``C_q(s)``
     - cancel amplitude of all three channels from the last amplitude of
       parity ``q``, cancelled or not
   * - ``K_q(s)``
     - 1 when the amplitude that set ``U_q(s)`` had a loop part at the clamp
       (below)
   * - ``Z_q(s)``
     - 1 when the amplitude that formed ``C_q(s)`` was clamped (below)
   * - ``A_q(s)``
     - 1 once an amplitude of parity ``q`` has arrived
   * - ``L(s)``
     - parity of the last amplitude of ``s``
   * - ``P(s)``
     - power of the last amplitude of ``s`` of either parity, which only the
       gate of ``bg_null`` uses (nulling section)

and, for every pair of slots, the order of section "Order of a pair".

An amplitude belongs to the group of the slot's windows before it, and the
unit gathers what those windows leave behind in pending state:

.. list-table::
   :header-rows: 1
   :widths: 14 50 36

   * - pending
     - set when a window of ``s`` that is not lost leaves ``bg_xrate`` with
       ``blank`` 0
     - emptied by
   * - ``W(s)``
     - every slot with an interval that overlaps the window joins, whatever
       its power, its ``EN`` and its disabled mark
     - every token of ``s``, every amplitude of ``s``
   * - ``Wf(s)``, ``Wl(s)``
     - ``Wf`` takes the window's ``lo`` when ``W(s)`` was empty and no window
       has joined since the last token or amplitude, ``Wl`` takes its ``hi``
       (section "Window span and interferers", full 32 bits)
     - as ``W``
   * - ``Wq(s)``
     - the window's parity
     - the start token
   * - ``Wk(s)``, ``Ws(s)``
     - 1 and ``cancel.slot`` when the window carries a cancel request
     - ``Wk`` as ``W``

An amplitude beat of ``s`` with power ``u`` is of parity ``q = Wq(s)``. It
sets ``P(s) = u`` and ``L(s) = q``, forms ``C_q(s)`` and ``Z_q(s)`` by the
gain rule (below) and sets ``A_q(s)``. When ``Wk(s)`` is 1 it sets
``V_q(s) = u`` and ``S_q(s) = Ws(s)`` and leaves ``U_q``, ``H_q``, ``T_q``,
``G_q`` and ``K_q`` as they are, and otherwise it sets ``U_q(s) = u``,
``H_q(s) = W(s)``, ``T_q(s) = [Wf(s), Wl(s)]``, ``G_q(s) = 0``, ``K_q(s)``
and ``V_q(s) = 0``, and forms and removes orders (below). It then empties ``W(s)``, ``Wf(s)``, ``Wl(s)`` and ``Wk(s)``.
Every token of ``s`` adds 1 to ``G_0(s)`` and ``G_1(s)`` up to 2. When a
group's amplitude arrives before the slot's next token, ``H_q(s)`` names
exactly the slots that overlapped the unblanked windows of the group that set
``U_q(s)``, and ``T_q(s)`` runs from the first of those windows to the last. A
group that sends no amplitude (its windows all blanked or lost, or a coast
group) leaves the tables as they were, and the next token drops what its
windows added to the pending state.

At legal settings with ``SCHED_EN`` set the amplitude arrives first. The last
window of a group falls due at most 625 samples after the first sample of
the group's last pulse. The next token falls due at ``G(k+1)``, which is
``GRI - (N - 1) * SPACING + TRACK_PT`` samples after that pulse's tap 0, so
at least 2,000 by the commit rule, less the group's correction of ``G`` (the
loop's step, the rate trim and ``10 * cycle_shift``). The window passes
``bg_xrate`` at most about 4,650 cycles after it falls due (below), its
result leaves the correlator within about 3,700 cycles more (twelve jobs held
in ``bg_xrate``, the correlator's head and running window, and a 300-cycle
stall), and tracking sends the amplitude ahead of the group's result, within
8,000 cycles of the last window's result. That is about 16,400 cycles, or 510
samples at ``DIV`` 32, against at least 1,375 samples less the correction of
``G``, and a larger ``DIV`` adds to the margin. The number of pulses and the
queue's legal stalls are inside these bounds. A pause (``SCHED_EN`` 0) that
holds back a group's last window long enough lets the window and the next
token fire late, a few samples apart, so the token can pass ``bg_xrate``
ahead of the amplitude. The token then empties the pending state before
the amplitude takes it, so the amplitude counts as measured with an empty
held set and forms no order. Until an amplitude of that parity again arrives
before the slot's next token, the windows of ``s`` are tested at ``RATIO``
against a slot that only the earlier group's windows overlapped, where the
pair has no order. Software should disable the slots before a pause of more
than a few hundred samples, which also keeps their windows from coming back
lost.

Order of a pair
~~~~~~~~~~~~~~~

Two slots ``x`` and ``y`` whose windows hold each other measure, in one
*event*, a group of ``x`` and a group of ``y`` whose windows overlap each
other's pulses,
``U(x) = |a(x)|^2 + |rho|^2 |a(y)|^2 + K`` and
``U(y) = |a(y)|^2 + |rho|^2 |a(x)|^2 + K``, where ``a`` is a station's own
amplitude, ``rho`` is the correlation of the template with the pulse at the
offset between the two pulses, relative to its peak, with ``|rho| <= 1``, and
the cross term ``K`` depends on the codes and the carrier phase between the
pulses in that event. ``K`` is the same in both, so
``U(y) - U(x) = (|a(y)|^2 - |a(x)|^2) (1 - |rho|^2)``: the order of two
powers of one event is the order of the stations, whatever the GRIs, the
codes and the carrier phase. Two powers from different events hold
different cross terms, and their order says nothing. The unit therefore
orders a pair only from powers of one event, and keeps the order until a
later event of the same pair replaces it.

An uncancelled amplitude of ``x`` of power ``u``, with the held set ``W``
and the span ``[f, l]`` that it takes, *meets* a slot ``y`` in ``W`` other
than ``x`` in parity ``c`` when all of these hold:

- ``U_c(y)`` is above 0 and ``x`` is in ``H_c(y)``;
- ``G_c(y)`` is below 2;
- the spans intersect: ``(l_c - f) mod 2^32`` and ``(l - f_c) mod 2^32``
  are both below 2^31, with ``T_c(y) = [f_c, l_c]``.

When ``y`` meets in one parity or both, the amplitude orders the pair from
``u`` and ``U_c(y)``, with ``c = L(y)`` when ``y`` meets in ``L(y)`` and the
other parity otherwise: ``y`` is the louder when ``K_c(y)`` is 1 and the
amplitude of ``x`` has no loop part at the clamp, or when neither or both
are clamped and ``U_c(y) > u``; ``x`` is the louder in the opposite cases, and neither is when
the two are equal and alike. The order is one fact about the pair, which the
windows of both slots read: it names ``y`` the louder for the windows of
``x`` exactly when it names ``x`` the quieter for the windows of ``y``. The
amplitude of ``x`` that arrives second in an event finds the other's power in
the tables and orders the pair; the first finds no power of this event and
leaves the order as it was. The age and the span make sure that a power of
an earlier group, which a blanked group of ``y`` leaves in the tables, never
meets. The same uncancelled amplitude removes the order of every pair
``(x, z)`` whose ``z`` is not in ``W``: the two no longer overlap, and a later
crossing orders them afresh. A start token of ``s`` removes the order of
every pair with ``s``.

This gives the rule these properties and limits:

- Once a pair has an order, exactly one of its slots, the quieter, has the
  other as an interferer, or neither when the powers were equal, so two
  slots never blank each other through their pair. The order stays while the
  quieter slot is blanked, because its group sends no amplitude, and the
  louder slot's later amplitudes meet no power of the quieter one.
- A slot's first group after its start token passes (below), and so does the
  other slot's window of that event, since it has no interferer with a
  power. Both amplitudes of that event hold each other, so the pair has its
  order from the next group on, whatever the GRIs and codes, unless the other
  slot's window of that event is cancelled or blanked against a third slot,
  passes the unit ahead of the slot's start token (a restart, where the old
  order still decides it), or its amplitude loses its held set to a pause;
  the pair is then ordered by its first later event in which both windows
  pass uncancelled.
- A pair that holds each other but has no order, because no event of the
  two has yet been measured on both sides, passes both windows, so that such
  an event comes about.
- ``K`` is the same in both powers when the two amplitudes are normalised
  alike: ``amp_o`` is the mean over the group's pulses, so the two slots need
  the same pulse count ``N``, every pulse of each group overlapping the other
  station's alike, and templates of the same energy ``E``. Otherwise the
  cross terms differ by the ratio of the normalisations, and for a pair with
  a large ``|rho|`` and close amplitudes the order can name the quieter
  station the louder (for ``N`` 8 against 1, ``|a(x)| = 1.5 |a(y)|`` and
  ``rho`` 0.9, at some carrier phases). The pair then still has exactly one
  interferer.
- A third pulse in either window adds its own share and cross terms to that
  window's power that the other power lacks, so the order of a pair is the
  order of the stations for two stations per window. With three or more
  stations in each other's windows the orders of the pairs need not be
  consistent: three pairs can name each slot the quieter of one other, and
  all three are then blanked while they overlap. Each pair still has exactly
  one interferer.
- The order follows the stations only through events in which both windows
  pass. A quieter station whose power later rises above the louder one's,
  or one that noise put below a station of nearly the same power, stays
  blanked against it while the two overlap, until software restarts one of
  the slots; one that is cancelled is compared on the order of the last
  event in which it passed uncancelled. Noise decides the order of an event
  whose two powers are close: stations of nearly the same power, or pulses
  less than about ten samples apart, where ``|rho|`` is near 1 and
  ``1 - |rho|^2`` is small. A station that a noisy event named the quieter
  stays blanked in the same way, and so does a station whose louder partner
  goes off the air while its slot stays enabled.
- A pair without an order is tested on relations that are not held. A clean
  relation pairs two powers each free of the other station's pulse, so
  ``RATIO`` keeps its meaning there: blank when the other station exceeds
  ``RATIO / 16`` of the own amplitude. A mixed relation pairs a power that
  holds the other station's pulse with one measured before that station was
  tracked, or in a group whose window was clear of its pulse, and is
  therefore tested at ``RATIO`` like a clean one. The power that holds the
  other pulse is off by about that pulse's share (``|rho|`` times its
  amplitude), so a station clearly more than ``RATIO / 16`` times stronger
  in amplitude is an interferer. When both slots of a pair without an order
  have ``RATIO`` below 16 and each clean power exceeds ``(R / 16)^2`` times
  the other, with ``R`` that slot's own ``RATIO``, each is an interferer of
  the other and neither sends an amplitude while their windows overlap; no
  event of the two forms. Two slots have clean powers and overlapping windows
  only when their pulses have moved together (different GRIs, for as long as
  they cross) or software has widened the guard or moved a slot; on one GRI
  a pair whose windows overlap from the start has its order from its first
  common group.
- r3 pairs the parities that have a power, whatever ``p`` and ``py``, and is
  used only while neither r1 nor r2 is complete, so it lasts at most until
  both slots have powers of both parities.
- A window of a slot without a measured power (``U_0`` and ``U_1`` both 0)
  is neither blanked nor cancelled, because the unit can't tell which of two
  overlapping stations is the stronger before both are measured. A slot's
  first group after its start token therefore passes unblanked, and so does
  every later group until one sends an uncancelled amplitude. Its first loop
  update, amplitude and group record can hold a stronger station's pulse.
  The overlapping slots join ``W`` as usual, so the next groups of both
  slots form held relations and the pair's order.

As an example, take slot ``x`` with ``RATIO`` 48 (3.0, so 9 in power) and a
slot ``y`` of another station whose next pulse overlaps a window of ``x``.
If the pair has an order, ``y`` is an interferer exactly when the order names
it the louder. If it has none and a relation that is not held has
``U_qy(y) = 2 U_qx(x)``, ``y`` is an interferer only once
``U_qy(y) > 9 U_qx(x)``.

Outcome
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - job
     - leaves ``bg_xrate`` with
   * - token, or window with ``lost`` set
     - no change
   * - window of a slot without a measured power (``U_0`` and ``U_1`` 0)
     - no change
   * - window without interferers
     - no change
   * - window with exactly one interferer, and the cancel conditions hold
     - ``cancel`` filled as below, ``blank`` 0
   * - any other window with interferers
     - ``blank`` 1, ``cancel`` 0

The cancel conditions are: the canceller is built (``BUILD[1]``),
``XRATE_CTRL.CANCEL_EN`` is 1, ``CANCEL_ALLOWED`` of slot ``x`` is 1, the
interferer's slot ``y`` is enabled in the active settings and has not been
disabled by a commit since the interval arrived, neither the cancel
amplitude ``C_c(y)`` that the request takes (below) nor the power
``U_qy(y)`` of the interferer's relation comes from a clamped beat
(``Z_c(y)`` and ``K_qy(y)`` are 0), and ``y`` is within the cancel limit of
``x``. A second interferer, a source slot disabled since its pulse was
predicted, a source whose amplitude or power was clamped, or a source above
the cancel limit therefore blanks the pulse, and a clamped source does so in
the re-measure groups as well.

Cancel limit
~~~~~~~~~~~~

The cancel limit takes the interferer's relation ``(qx, qy)``, with
``Ux = U_qx(x)`` and ``Uy = U_qy(y)``. ``y`` is within the limit when
``RATIO_CANCEL(x)`` (``XRATE[15:9]``, in 2^-3) is 0, or else as this table
gives:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - interferer's relation
     - within the limit when
   * - held, with ``V_qx(x) > 0`` and ``S_qx(x) = y``
     - ``49 * Uy <= RATIO_CANCEL(x)^2 * V_qx(x)``, or the window's group is a
       re-measure group: ``seq mod 16`` is 0 or 1, with ``seq`` the group
       sequence that the window carries (``job.seq``)
   * - held, any other
     - always
   * - not held
     - ``64 * Uy <= RATIO_CANCEL(x)^2 * Ux``

Both sides are exact integers of at most 47 bits. The limit weighs the
source's power against a power of ``x`` free of ``y``'s pulse: the clean or
mixed ``Ux`` where the relation is not held, and the cancelled power where it
is held. A cancelled window of ``x`` measures ``a'(x) + e``. ``a'(x)`` is what
the cancel leaves of ``x``: ``C(y)`` holds ``rho* a(x)``, so the subtraction
takes that part of ``x`` as well, which leaves ``a(x) (1 - |rho|^2)`` where
the carrier of ``x`` repeats from group to group and
``a(x) (1 - |rho|^2 e^(-2 i alpha))`` where it moves by ``alpha`` a group,
because a held relation takes an amplitude of ``y`` two groups old. ``e`` is
the residual that the subtraction leaves of ``y``'s pulse (section
"Subtraction"), ``r |a(y)|`` for a residual fraction ``r``. ``Uy`` is ``|a(y)|^2`` within a factor
``(1 +- |rho| / Q)^2`` for an amplitude ratio ``Q`` of ``y`` to ``x``. With
``RATIO_CANCEL`` set to ``4 / r`` for the residual fraction ``r`` that the
geometry leaves (below), the held limit passes only where
``|e| <= 4/3 |a'(x)|``: ``sqrt(V)`` is at most ``|a'(x)| + |e|`` and must
reach ``7/4 |e|``, so the residual is at most four thirds of what the cancel
leaves of the weak pulse. The limit for a relation that is not held passes
only where ``r Q <= 1 / 2``, a residual of at most half the weak pulse. Both
trust the residual fraction that ``RATIO_CANCEL`` is set for: the cancelled
power holds the residual, so a residual of twice that fraction or more, from
a carrier phase that moves faster than was allowed for, can pass at any
``Q`` in a held relation. Clamped amplitudes and powers are refused before
the limit (section "Outcome"), because their residual has no bound.

A held relation without a cancelled power of ``x`` against ``y`` in that
parity is within the limit, because ``Ux`` holds ``rho a(y)`` and says
nothing about the stations' ratio. The window is then cancelled, its
amplitude writes ``V_qx(x)``, and the limit decides from then on. A
cancelled power is used nowhere else.

A blanked group sends no amplitude, so once the held limit refuses,
``V_qx(x)`` would keep the value that made it refuse. The re-measure groups
avoid that. They are two consecutive groups, one of each parity, so in every
16 groups each parity's cancelled power is measured again and the limit
decides on fresh powers from the next group on. The cost is that a held
station beyond its cancel limit is cancelled in 2 of every 16 groups, with
the residual that the limit would have refused. A cancelled power that noise
or a changing source has put below its station's true share therefore blanks
``x`` at most until the next re-measure group of that parity. The
re-measure groups take no part in a relation that is not held or one
without a cancelled power against the source.

A window that is cancelled leaves ``U_qx(x)`` and the order as they are, so
while every group of ``x`` is cancelled, the interferer test and both limits
use the power and the order of the last group of ``x`` that was not
cancelled. That power can be older than
the other station's tracking, and the relation is then not held.

The cancel request is:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - field
     - value
   * - ``en``, ``slot``
     - 1, ``y``
   * - ``code_neg``
     - the code bit of the interfering pulse (below)
   * - ``offset``
     - ``(floor((16 * f + BG_FE_DELAY_Q4) / 64) - m0) mod 2^16``, signed: the
       window sample that holds tap 0 of ``y``'s template
   * - ``amp0``, ``amp1``, ``amp2``
     - the cancel amplitude ``C_c(y)`` of loop 0, loop 1 and the E channel
       (``amp2`` is 0 without the E channel). For a held relation ``c`` is
       ``py`` when ``A_py(y)`` is 1 and ``1 - py`` otherwise, and for a
       relation that is not held ``c = L(y)``, the parity of ``y``'s last
       amplitude

The code bit of an interval is bit ``n`` of ``CODE_A`` (parity 0) or
``CODE_B`` (parity 1) of slot ``y`` when the interval arrives. The pulse
``n`` and the parity count the slot's intervals: the first interval after a
commit that enables the slot (or has ``RESTART`` set) is pulse 0 of parity 0,
each interval advances ``n``, and after pulse ``N - 1`` (``CTRL[20:16]``)
``n`` returns to 0 and the parity toggles, as the scheduler sends them. The
interval keeps this parity for the test above.

The cancel amplitude is formed when an amplitude beat arrives, per component
``C = clamp(floor((a * CANCEL_GAIN + 2^10) / 2^11), -32767, 32767)`` with the
beat's component ``a`` and the slot's ``CANCEL_GAIN`` at that time, and is
kept as ``C_q`` of the beat's parity. A loop part (re or im of loop 0 or
1) is *at the clamp* when it is -32767 or 32767, the bounds of tracking's
``sat16s``. ``K_q`` of a beat that sets ``U_q`` is 1 when a loop part is at
the clamp, so the E channel never changes a blanking decision. ``Z_q`` is 1
when a loop part or, where the E channel is built, an E part is at the
clamp, or when, where the canceller is built, the clamp of ``C`` above
changes any component. Tracking reports a received pulse
``A h / 2^15`` as about ``A * E / 2^33``, where ``E`` is the sum of
``re^2 + im^2`` over the 64 taps of the slot's template, so software sets
``CANCEL_GAIN = round(2^44 / E)`` and ``C`` is then close to ``A`` for a
beat that is not clamped. For example ``E = 2^34`` gives a gain of 1,024.

The cancel therefore holds for a source whose amplitude beat stays inside
the clamp: each part of ``A * E / 2^33`` (the received amplitude's real and
imaginary parts on each loop and channel) below 32,767 in magnitude; the
gain rule then keeps ``C`` near ``A``, inside its own clamp. With
``E = 2^34`` that is a part up to 16,383 sample LSBs; with the standard
envelope sampled every 4 us from the pulse start, 32,767 at its peak
(``E`` = 22,314,402,477), it is a part up to 12,613 LSBs, so a pulse on a loop reaches the clamp above 12,613
LSBs at a carrier phase of 0 and above 17,838 LSBs at 45 degrees. A stronger
source is blanked against, never cancelled.

Subtraction
~~~~~~~~~~~

In the correlator's sample feed every beat of a window with ``cancel.en``
set has its sample replaced. With ``j = index - offset`` and ``h`` the
cancelled slot's 64 stored taps, whatever the window's own tap count:

- for ``0 <= j <= 63``, ``g = h[j]`` (or ``-h[j]`` when ``code_neg`` is 1),
  ``r = C * g`` as a complex product with each part rounded as
  ``floor((x + 2^14) / 2^15)``, and ``s = clamp(s - r, -32768, 32767)`` per
  part, with ``C`` the amplitude of the beat's channel;
- otherwise the sample is unchanged.

The reconstruction is placed at the source's whole 250 kHz sample. In a
relation that is not held it uses the source's last amplitude, which is one
group old while the source sends an amplitude every group. In a held relation
it uses the source's last amplitude of the interfering pulse's parity, two
groups old, so that the share of ``x`` that this amplitude holds is taken in
the same relation in every group. Software writes the source slot's template
as the received pulse shape (the standard pulse as it leaves the front end),
which also serves the source's own correlation. For a standard pulse whose
carrier phase repeats from group to group (a GRI that is a multiple of 10
samples and a stable clock), the grid placement leaves on average 2 % and at
most 4 % of the source's correlation peak in the weak slot's correlation. A
carrier phase that moves by ``a`` from group to group adds a residual of
``2 sin(a / 2)`` of that peak in a relation that is not held (6 % for 3.6
degrees, 11.8 % for a GRI of 23,130.1875 samples, whose carrier moves 6.75
degrees a group) and ``2 sin(a)`` in a held relation (23.5 % for that GRI),
and a spacing that is not a multiple of 10 samples leaves the carrier of
single pulses off the mean in the same way. The residual in the weak window
is that fraction times the amplitude ratio, so ``RATIO_CANCEL`` should be set
near ``4 / r`` (in 2^-3) for a residual fraction ``r``, which blanks where
the residual would exceed half the weak pulse in a relation that is not held,
and four thirds of what the cancel leaves of the weak pulse in a held one
(section "Cancel limit"). For a relation that is not
held that gives 100 (12.5) for a repeating phase, 63 (7.9) for 6 % and 34
(4.2) for 11.8 %, and for a held relation at 23.5 % it gives 17 (2.1). The
canceller adds 5 cycles to every window and does not change the correlator's
rate of one window per 160 cycles, or 240 with the E channel.

Where requests meet
~~~~~~~~~~~~~~~~~~~

Jobs are decided in their order on the job port, and a token takes
effect for exactly the jobs behind it. The other ports are not ordered
against the jobs: a window reads the tables over the six cycles after its
handshake on the job port, so an interval, amplitude beat or config broadcast
accepted two or more cycles before that handshake is seen in full, and one
accepted six or more cycles after it is not seen. For one accepted in
between, each part of the decision may see the table before or after it.
The measured power ``U_qy(y)`` of every overlapping slot is read once, in
the third cycle after the handshake, and the interferer test and the cancel
limit both use that read. A
write of ``XRATE_CTRL`` is treated the same way, from the cycle in which the
register changes. In the other direction, what a window adds to the pending
state of ``x`` (``W``, ``Wf``, ``Wl``, ``Wq``, ``Wk`` and ``Ws``) is taken by
an amplitude beat of ``x`` accepted eight or more cycles after the window's
handshake, and not by one accepted earlier.

An amplitude beat accepted in cycle ``t`` writes its own slot's tables in
cycle ``t + 2`` and forms and removes its orders from the other slots'
``U``, ``H``, ``T``, ``G``, ``K`` and ``L`` as they stand after that cycle. It
therefore finds every beat accepted before it, also one accepted in cycle
``t - 1``, so that beats of one event may arrive in consecutive cycles, and
every token accepted seven or more cycles before it. The orders it forms and
the ones it removes are written together in cycle ``t + 4``, so a window sees
them when its handshake comes two or more cycles after ``t`` and not when it
comes earlier (the decision reads them once, in the third cycle after the
handshake, with the measured powers).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests
     - outcome
   * - a pulse predicted for slot ``y`` and a window of slot ``x``
     - the scheduler sends the interval 384 samples before the pulse's first
       sample, and a window passes only after its last sample, so every pulse
       that can overlap the window is known. The interval is replaced by
       ``y``'s fourth interval after it, which arrives no earlier than
       ``first + 4 * 320 - 384``. A window that overlaps the pulse falls due
       no later than ``first + 625 + GUARD``, so with ``GUARD`` at most 64 it
       sees the pulse when it passes ``bg_xrate`` within 200 samples after it
       falls due. At legal settings a window passes ``bg_xrate`` at most
       5,420 cycles after it falls due (scheduler section), under 170 samples
       at ``DIV`` 32, and about 4,650 cycles or 145 samples with the E channel
       (cross-rate section), so every overlapping pulse is decided. After a
       pause of ``CTRL.SCHED_EN`` a window is lost when the scheduler takes
       it more than 16 samples after it falls due, or before every slot has
       caught up with the intervals that the pause held back (scheduler
       section "Arbitration, latency and throughput"), so the windows that
       are measured keep this bound
   * - commit of the window's own slot
     - ``RATIO``, station id and ``CANCEL_ALLOWED`` are those in effect when
       the window passes
   * - commit of the interfering slot, ``EN`` 1
     - the station id in effect when the window passes; the code bit of each
       stored interval stays as it was when it arrived; the gain takes effect
       with the slot's next amplitude; an enabling or restarting commit
       restarts the pulse count and keeps the stored intervals
   * - disable of the interfering slot (commit with ``EN`` 0)
     - its stored intervals and amplitudes are kept and still make
       interferers, so a window they overlap is blanked, never cancelled
   * - disable of the interfering slot after a window has passed
     - the cancel request stands and the correlator reads the taps when it
       takes the job. Software must wait 2,000 cycles after the slot shows
       clear in ``SLOT_ENABLED`` before it rewrites that slot's template
   * - token of a slot
     - the slot's pending state (``W``, ``Wf``, ``Wl`` and ``Wk``) is empty
       for every job behind the token, and what the slot's windows ahead of
       the token added to it is dropped. An amplitude beat of the slot
       accepted up to six cycles after the token's handshake lands before the
       emptying, one accepted seven cycles after counts as ahead of the token,
       and a later one lands after it. The token adds 1 to ``G_0`` and
       ``G_1`` in the same cycle, after a beat that counts as ahead of it, so
       an amplitude of another slot accepted seven or more cycles after the
       token's handshake reads the raised age
   * - start token of a slot
     - in addition, every table of that slot (``U``, ``H``, ``T``, ``G``,
       ``K``, ``V``, ``S``, ``C``, ``Z``, ``A``, ``L``, ``P`` and ``Wq``),
       and the order of every pair with the slot become 0 or empty for every
       job behind the token. An amplitude beat of the slot accepted seven
       cycles after the token's handshake counts as behind it. No beat,
       whenever it is accepted, forms an order with the slot from a power that
       the slot measured before the token
   * - stored interval far in the past
     - an interval whose ``last`` is more than 2^24 samples before a passing
       window's ``lo`` is dropped, so it can never seem to overlap after the
       sample index wraps

A reset clears the stored intervals, every table of every slot, the pending
state, the pulse counts and the copy of the settings, drops the jobs and samples in flight, and holds
every ready output low while it lasts and for one cycle after. Without the
canceller the blanking is unchanged, the cancel conditions never hold and the
feed passes through untouched.

Outcomes where requests meet
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests
     - outcome
   * - read and write of one address in one cycle
     - write first, read returns the new value
   * - software write and hardware update of one register in one cycle
     - W1C and sticky bits: the hardware set wins; counters: the write's
       clear happens and the increment is kept; RW fields: software wins
   * - commit request meeting its slot's commit point
     - the commit point samples the pending bits in one cycle; a request
       accepted after that cycle waits for the next commit point
   * - handoff racing a software commit of the same slot
     - whichever is accepted first wins; the other is refused (the handoff
       with ``HANDOFF_REFUSED`` when the slot's commit is already pending; a
       shadow write or a ``SLOT_COMMIT`` write naming the slot with SLVERR
       from the accepted ``HANDOFF`` write until the handoff has set the
       slot's pending bit or has been refused)
   * - template write to an enabled slot
     - SLVERR, template unchanged
   * - step, slew or load inside the PPS computation lead
     - see the time-base section

Records
-------

Each record is 32 bytes, written as four 64-bit beats in address order.
Beat ``k`` is bits ``[64k+63:64k]`` of ``bg_rec_t``.

.. list-table::
   :header-rows: 1
   :widths: 12 15 73

   * - beat
     - bits
     - group record field
   * - 0
     - [7:0]
     - type, 0x01
   * - 0
     - [12:8]
     - slot
   * - 0
     - [13]
     - A/B parity (1 for B)
   * - 0
     - [31:16]
     - group sequence
   * - 0
     - [47:32]
     - flags: [0] lock, [1] slip, [2] time step, [3] cancelled,
       [4] notch active, [5] late update, [6] lost data, [7] no envelope
       measurement (the ECD fit did not count; set for every coast group),
       [8] start, [9] a record was dropped before this one, [10] adaptive
       weights used, [11] fell back to the programmed weights, [12] signature
       switch (the carrier TOA moved by the steered bias, section "Adaptive
       nulling")
   * - 0
     - [52:48]
     - pulses blanked
   * - 0
     - [60:56]
     - pulses lost
   * - 1
     - [31:0]
     - group time, nanoseconds
   * - 1
     - [63:32]
     - group time, seconds [31:0]
   * - 2
     - [31:0]
     - carrier TOA, signed 2^-8 ns after the group time
   * - 2
     - [63:32]
     - envelope TOA, signed 2^-8 ns after the group time
   * - 3
     - [15:0]
     - ECD, signed 0.25 ns
   * - 3
     - [23:16]
     - cycle, signed carrier cycles shifted since the slot's start
   * - 3
     - [28:24]
     - pulses accumulated
   * - 3
     - [47:32]
     - SNR, signed 2^-8 dB
   * - 3
     - [63:48]
     - group start sample index [15:0]

The group time is the timestamp of sample ``floor(G)`` (seconds and
nanoseconds, fraction dropped). The scheduler keeps the timestamps of the last
128 samples, so a group token handled later than that after its sample, which
only a pause of ``CTRL.SCHED_EN`` can cause, finds none. Such a group gets no
time and no measurement: its record has group time 0, the lost-data and
no-envelope flags, and every pulse counted as lost, each of its windows adds
one to ``LOST_COUNT`` and raises ``LOST_WINDOW``, and it has no pulse records
(scheduler section "Jobs and the queue"). The carrier TOA is the fraction of
``G`` plus the group's phase step from the carrier loop (zero for a coasting
group), and the envelope TOA adds the envelope loop's residual instead (ECD
section), both times the sample period ``DIV * increment``. The raw per-group
phase error is not used, because the loop's filtered estimate is the one that
meets the carrier accuracy target.

Notch delays are removed once each. ``bg_track`` rotates each channel (the
loops and the E channel) by its notch phase delay, and by the phase delay of
the front end's DC removal, before the channels are combined, so ``G`` and
the carrier TOA are already free of both and nothing subtracts them again.
The DC removal's delay is a constant per ``DC_SHIFT``, ``Ddc[DC_SHIFT]`` in
2^-16 samples (tracking section "Notch rotation"). It is -157 at the reset
value 10, so the carrier TOA is 2.40 ns later at 1 MSPS than without the
correction, and it applies in the reduced build as well. The notch report
used for a group is fixed in sample time by the group's first window: with
``m0`` its window start, the group takes the newest report of a sample
``r < 4 m0 + 160`` (``r`` being the sample after which the report was
computed, ``r mod 256 = 255``), or the report of zeros when there is none
since reset. It applies to every pulse of the group, and it travels with the
group to ``bg_ecd``, so a change of the notch report takes effect at a group
boundary. The envelope is still delayed and reshaped by the notches, and
``bg_ecd`` subtracts ``NS / 32`` of the loop-weighted group delay, with
``NS`` the notch share in the slot's ``ECD_EXP`` (the E channel's group delay
takes no part). It does so before the ECD filter and the cycle choice, so the
envelope TOA and the ECD are both corrected by that amount. Software sets
``NS`` to the share of the group delay that the slot's fit reads through the
slot's notches (ECD section "Notch correction").

Pulse records (type 0x02) carry one data pulse each. Beat 0 holds the type,
slot, parity and sequence as above, and beat 1 the group time. Within one
slot, the pulse records of a group reach the ring before the group's record.
The data-pulse section defines the values.

.. list-table::
   :header-rows: 1
   :widths: 12 15 73

   * - beat
     - bits
     - pulse record field
   * - 0
     - [41]
     - a record was dropped before this one
   * - 0
     - [47:42]
     - pulse records dropped by the demodulator since its previous record,
       saturating at 63
   * - 0
     - [50:48]
     - best nominal offset ``b``
   * - 0
     - [53:51]
     - ``NOFF``, nominal offsets in use minus one
   * - 0
     - [58:54]
     - metric exponent ``E``
   * - 0
     - [63:60]
     - pulse index in the group
   * - 2
     - [15:0]
     - carrier phase offset ``e``, signed 2^-16 turns behind the group's
       expected phase
   * - 2
     - [27:16], [39:28], [51:40], [63:52]
     - metrics ``m_0`` to ``m_3``, signed, in units of ``2^E``
   * - 3
     - [11:0], [23:12], [35:24], [47:36]
     - metrics ``m_4`` to ``m_7``; metrics above ``NOFF`` are 0
   * - 3
     - [63:48]
     - time offset ``dt`` after nominal offset ``b``, signed 2^-12 samples

Other bits of a pulse record are 0.

Signal-to-noise ratio
---------------------

The per-pulse SNR is the RMS carrier amplitude at the envelope peak over the
RMS noise in the 90 to 110 kHz band, in each loop. At this definition the
Cramer-Rao bound for the envelope delay from 128 pulses at 0 dB is about
2.7 us for the whole pulse, and larger for the leading edge alone, so the
0.6 us ECD target lies below the bound and the 49-of-50 cycle target is near
its limit. Both are measured and any miss is listed with its best figure.
