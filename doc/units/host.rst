bg_host: registers, commit and ring writer
==========================================

``bg_host`` is the block's software face. It holds every register of the
register map, the per-slot shadow words, and the commit protocol that moves
them into the units. It also writes the 32-byte records into the ring in
memory and raises the interrupt. Everything here runs on the core clock with
no multi-cycle path. The register map, access rules and record layout are in
the interface specification. This section adds what that leaves to the unit:
ports, cycle timing, the exact checks, and the outcomes at every corner.

The unit is split into a wrapper (``bg_host``), the AXI4-Lite slave with its
access engine (``bg_host_axil``), the plain registers (``bg_host_regs``), the
interrupt block (``bg_host_irq``), the slot block with shadow RAM and template
access (``bg_host_slot``), the commit engine (``bg_host_commit``), the
acquisition registers with the handoff engine (``bg_host_acq``), the slot
status monitor (``bg_host_status``), the nulling registers (``bg_host_null``),
the weight status (``bg_host_wgt``), the ring writer (``bg_host_ring``) and its
pointer logic (``bg_host_ring_ptr``).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 6 24 44

   * - port
     - dir
     - type
     - use
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - core clock, reset from the block's reset synchronizer (asynchronous
       assertion, synchronous release)
   * - ``s_axil_*``
     - --
     - AXI4-Lite
     - register slave, names as in the interface specification
   * - ``m_axi_*``
     - --
     - AXI4 write
     - ring master, names as in the interface specification
   * - ``irq_o``
     - out
     - 1
     - ``|(IRQ_STATUS & IRQ_ENABLE)``, registered
   * - ``glb_o``
     - out
     - ``bg_glb_t``
     - global settings, straight from the registers
   * - ``tb_cmd_o``
     - out
     - ``bg_tb_cmd_t``
     - time-base commands; each strobe is high for one cycle, operands are
       the register values and are always driven
   * - ``tb_stat_i``
     - in
     - ``bg_tb_stat_t``
     - time-base status, sampled by ``TB_SNAP_SEC_LO`` and ``TB_STATUS``
       reads
   * - ``tick_valid_i``, ``tick_i``
     - in
     - ``bg_tick_t``
     - sample index broadcast; ``bg_host`` keeps the last ``n``
   * - ``tbase_err_i``, ``sched_err_i``, ``corr_err_i``
     - in
     - ``bg_err_t``
     - error pulses; each set bit is one event in that cycle
   * - ``grant_valid_i``, ``grant_ready_o``, ``grant_i``
     - in
     - ``bg_grant_t``
     - commit point reached (from ``bg_sched``)
   * - ``commit_valid_o``, ``commit_ready_i``, ``commit_o``
     - out
     - ``bg_commit_t``
     - answer to a grant
   * - ``commit_pending_o``
     - out
     - 32
     - ``SLOT_COMMIT`` pending bits, registered, for ``bg_sched``
   * - ``cfgbc_valid_o``, ``cfgbc_ready_i``, ``cfgbc_o``
     - out
     - ``bg_cfgbc_t``
     - shadow word broadcast to every unit
   * - ``tpl_req_valid_o``, ``tpl_req_ready_i``, ``tpl_req_o``
     - out
     - ``bg_tpl_req_t``
     - template RAM access request to ``bg_corr``
   * - ``tpl_rsp_valid_i``, ``tpl_rsp_i``
     - in
     - ``bg_tpl_rsp_t``
     - template read data, one per read request, in order
   * - ``rec_valid_i``, ``rec_ready_o``, ``rec_i``
     - in
     - ``bg_rec_t``
     - records from ``bg_ecd`` (group records)
   * - ``pulse_rec_valid_i``, ``pulse_rec_ready_o``, ``pulse_rec_i``
     - in
     - ``bg_rec_t``
     - records from ``bg_ppm`` (pulse records); ignored when ``ppm_en`` is 0
   * - ``notch_stat_i``
     - in
     - ``bg_notch_stat_t``
     - notch delay report and adapted frequencies for the read-only notch
       registers; ignored when ``notch_en`` is 0
   * - ``acq_cfg_o``
     - out
     - ``bg_acq_cfg_t``
     - acquisition settings from the registers; ``start``, ``stop`` and
       ``rearm`` are one-cycle strobes
   * - ``acq_stat_i``
     - in
     - ``bg_acq_stat_t``
     - acquisition status and peak table for the read-only registers;
       ``done_evt`` and ``refused_evt`` set interrupt causes
   * - ``hreq_valid_o``, ``hreq_ready_i``, ``hreq_o``
     - out
     - ``bg_handoff_req_t``
     - handoff request to ``bg_acq``, held until accepted
   * - ``hrsp_valid_i``, ``hrsp_ready_o``, ``hrsp_i``
     - in
     - ``bg_handoff_t``
     - handoff answer; ``hrsp_ready_o`` is high only while a request waits
       for its answer
   * - ``null_stat_i``
     - in
     - ``bg_null_stat_t``
     - ``bg_null``'s status for the nulling registers; ignored without the E
       channel
   * - ``nullu_valid_i``, ``nullu_i``
     - in
     - ``bg_null_u_t``
     - the weights of each group from ``bg_track``, no ready; ignored
       without the E channel

Both record inputs are always ready outside reset (``rec_ready_o`` and
``pulse_rec_ready_o`` equal ``rst_ni``). Every ready output of the unit
(``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``, ``m_axi_bready``,
``grant_ready_o``, the record readies) is low while ``rst_ni`` is low, so
nothing is accepted during reset.


Register access
---------------

The slave holds one write address, one write data word and one read address.
``awready`` is high until the address of the current write has been accepted
and ``wready`` until its data has been accepted; both then stay low until the
write's B handshake. ``arready`` is low from an AR handshake until the R
handshake of that read. So AW and W can come in either order and in any
cycles, and a second write waits until the first has been answered.
Because ``rst_ni`` gates the readies directly, a transfer presented in the
first cycle with ``rst_ni`` high is accepted at the first rising edge after
reset ends.

One access engine performs the accesses, one at a time. When the engine is
free it takes the write if both its halves are held and the write has not been
performed, and otherwise the read. A write whose last half was accepted at or
before the edge that accepted a read is therefore performed before that read,
and a read of the same address returns the new value. With the engine idle a
write accepted (both halves held) at edge ``k`` is performed at edge ``k+2``
and ``bvalid`` rises after edge ``k+3``. A read accepted at edge ``k`` is
performed at edge ``k+2`` and ``rvalid`` rises after edge ``k+3``. The slot
blocks (0x1000 to 0x5FFF) latch the access first, so they perform it at edge
``k+3`` at the earliest and answer one or two cycles later than the other
blocks. Shadow accesses also wait while the commit engine reads the shadow
RAM, and template accesses wait for ``bg_corr``.

The response is SLVERR with zero read data when the address is not word
aligned, when a write has ``wstrb`` other than 4'hF, when the address is
unmapped, or when the register's own rule refuses the write (below). An
SLVERR write changes nothing. Reserved offsets inside a block (for example
0x00C, 0x2018, 0x201C) are unmapped. Slot addresses of slots at or above
``num_slots`` are unmapped. Writes to RO fields are ignored with OKAY, reads of
WO registers (``TB_CMD``, ``HANDOFF``) return zero with OKAY. Bits outside a
register's fields read as zero and are ignored on write, except for the shadow
words and templates, which hold all 32 bits.

.. list-table:: Writes refused with SLVERR
   :header-rows: 1
   :widths: 30 70

   * - register
     - refused when
   * - ``DIV``
     - the whole 32-bit write data is below 32 or above 1023
   * - ``ADC_LAT``
     - ``CTRL.ADC_EN`` is set
   * - ``TB_CMD``
     - bits [4:0] have no bit or more than one bit set (bits [31:5] are
       ignored); LOAD with ``TB_LOAD_NS`` of 10^9 or more; STEP with
       ``|step| >= 10^9`` ns, where ``step = {TB_STEP_NS, TB_STEP_FRAC[15:0]}``
       as a signed 48-bit number in 2^-16 ns
   * - ``PPS_OFFSET_NS``
     - the write data is 10^9 or more (unsigned)
   * - ``PPS_WIDTH``
     - the write data [23:0] is 0
   * - ``RING_BASE_LO``, ``RING_BASE_HI``, ``RING_SIZE``
     - ``RING_CTRL.ENABLE`` is 1
   * - ``RING_SIZE``
     - the whole write data is 0 or above 20
   * - shadow word of slot ``s``
     - ``SLOT_COMMIT`` bit ``s`` is pending
   * - ``TEMPLATE[s][j]``
     - ``SLOT_ENABLED`` bit ``s`` is set (reads are allowed)

Register details
----------------

The counters (``LOST_COUNT``, ``ADC_ERR_COUNT``, ``LATE_COUNT``,
``PPS_SKIP_COUNT``,
``RING_FULL_DROP``, ``RING_OVF_DROP``, ``RING_ERR_DROP``) are 32 bits and
saturate at all ones. A write of any value clears one. In a cycle with both a
clear and hardware increments the counter becomes the number of increments.
``LOST_COUNT`` adds one for each of ``tbase_err_i``, ``sched_err_i`` and
``corr_err_i`` whose ``lost_window`` bit is set in the cycle, so it can add up
to three per cycle. ``ADC_ERR_COUNT`` counts ``adc_frame`` bits and
``LATE_COUNT`` ``late_update`` bits the same way. The sticky bits
``ADC_FRAME``, ``LOST_WINDOW`` and ``LATE_UPDATE`` of ``IRQ_STATUS`` are set by
any of those bits, and ``LOST_WINDOW`` also by any ``queue_full`` bit
(``queue_full`` is not counted on its own).

``SAMPLE_LO`` returns bits [31:0] of the last tick's ``n`` at the edge that
performs the read, and the same edge copies bits [63:32] into ``SAMPLE_HI``
(reset 0). ``TB_SNAP_SEC_LO`` likewise captures ``tb_stat_i.now`` at the edge
that performs the read into the snapshot (``TB_SNAP_SEC_HI``, ``TB_SNAP_NS``,
``TB_SNAP_FRAC``, reset 0) and returns seconds [31:0] of it. ``TB_STATUS``
[0] is ``tb_stat_i.slew_active``. Its bit [1] is sticky, set in every cycle
``tb_stat_i.stepped`` is high and cleared by a read, and a set in the read's
own cycle is kept.

``TB_CMD`` drives ``tb_cmd_o`` for one cycle after the performing edge:
LOAD sets ``load`` with ``load_time = {TB_LOAD_SEC_HI[15:0], TB_LOAD_SEC_LO,
TB_LOAD_NS, TB_LOAD_FRAC[15:0]}``; STEP sets ``step`` with ``step_val =
{TB_STEP_NS, TB_STEP_FRAC[15:0]}``; SLEW sets ``slew`` with ``slew_inc =
{TB_SLEW_NS[15:0], TB_SLEW_FRAC}`` and ``slew_cycles = TB_SLEW_CYCLES``;
INC_SET sets ``inc_set`` with ``inc = {TB_INC_NS[15:0], TB_INC_FRAC}``;
SLEW_STOP sets ``slew_stop``. The operand fields always carry the register
values, so they are stable around the strobe.

``glb_o`` carries ``CTRL``, ``DIV``, ``ADC_LAT``, ``FE_CTRL``, the PPS
registers, ``XRATE_CTRL`` (``xrate_guard = XRATE_CTRL[15:0]``, ``cancel_en =
XRATE_CTRL[16]``) and the ECD weights (``ecd_w[0][j] = ECD_W0[j][15:0]``,
``ecd_w[1][j] = ECD_W1[j][15:0]``). From the PPM registers it carries
``ppm_offset[i] = PPM_OFFSET[i][15:0]``, ``ppm_en = PPM_CTRL[0]`` and
``ppm_noff = PPM_CTRL[3:1]``, and from the notch registers ``notch_en =
NOTCH_CTRL[0]``, ``notch_step = NOTCH_CTRL[7:4]`` and ``notch_cfg[l][i] =
NOTCH_CFG[l][i]`` (bits [31:8], [6:4] and [1:0] as written, the others 0).
``glb_o`` carries them without delay, so a unit sees a written value from the
cycle after the edge that performs the write.
These fields are zero when their unit is left out of the build, and then the
PPM and notch registers read zero and ignore writes (OKAY). Without the
canceller (``CFG.cancel_en`` 0) ``XRATE_CTRL`` bit 16 reads 0 and ignores
writes, so ``glb_o.cancel_en`` stays 0, and a shadow write to word 15 stores
bits [31:16] and [8] as 0, so they read and broadcast as 0. ``NOTCH_FREQ[l][i]`` reads
``{14'b0, notch_stat_i.guard[l][i], notch_stat_i.limit[l][i], notch_stat_i.freq[l][i]}``,
``NOTCH_CLIP`` reads ``{clip[1], clip[0]}`` and the four delay registers read
``notch_stat_i.dly``.

The E channel's notch registers follow the loops' rules with ``l`` = 2:
``glb_o.notch_cfg[2][i] = NOTCH_CFG[2][i]`` with the same fields,
``NOTCH_FREQ[2][i]`` reads ``{14'b0, guard[2][i], limit[2][i], freq[2][i]}``,
``NOTCH_CLIP2`` reads ``{16'b0, clip[2]}`` and the two delay registers read
``phase_delay2`` and ``group_delay2``. ``glb_o.notch_link`` is
``NOTCH_LINK[0]``. The offsets of page 0x0A00 that the interface table does
not list (0x0A00, 0x0AF4 and 0x0AFC among them) are unmapped. Without the E
channel or without the notch bank these registers read zero and ignore writes
(OKAY), and ``notch_cfg[2]`` and ``notch_link`` are zero.

``PPS_SKIP_COUNT`` counts the ``pps_skip`` bits of the three error inputs
like the other counters, and any of them sets ``IRQ_STATUS`` PPS_SKIP.

Nulling
-------

The nulling registers (0x0900 to 0x09FF) sit in their own block, which
answers one cycle after the access like the plain registers. The offsets that
the interface table does not list (0x0934 to 0x093C, 0x0964 to 0x096C and
0x0988 upward) are unmapped. ``glb_o.null_cfg`` carries the settings without
delay:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - field
     - value (reset)
   * - ``mode``
     - ``NULL_MODE[1:0]`` (OFF); a write of 3 is refused with SLVERR
   * - ``b``, ``shift``
     - ``NULL_BLOCK[4:0]`` (12) and ``[11:8]`` (2); a write with ``[4:0]``
       outside 8 to 16 is refused with SLVERR, and neither field changes
   * - ``l``, ``den_e``
     - ``NULL_LOAD[3:0]`` (8) and ``[13:8]`` (16)
   * - ``k``
     - ``NULL_AVG[3:0]`` (4)
   * - ``min``
     - ``NULL_MIN[16:0]`` (128)
   * - ``thresh``, ``tail``, ``gate_en``
     - ``NULL_GATE[15:0]`` (0), ``[27:16]`` (400) and ``[31]`` (1)

``NULL_STATUS`` [1:0] and ``NULL_LAST`` are taken from ``null_stat_i.mat``
(``ident``, ``sat`` and ``m_last``) in every cycle in which
``null_stat_i.pub_evt`` is high, so ``bg_null`` must present the published
matrix on ``stat_o.mat`` in the cycle of the event. Both are 0 from reset
until the first publication. ``NULL_STATUS`` [13:8] and [19:16] read
``null_stat_i.m_exp`` and ``r_exp`` as they are in the cycle of the read.

The four counters follow the rules of the error counters: 32 bits,
saturating, a write clears, and a clear in a cycle with an event leaves a
count of one. ``NULL_SAT_COUNT``, ``NULL_SKIP_COUNT`` and
``NULL_PUB_COUNT`` count the cycles with ``sat_evt``, ``skip_evt`` and
``pub_evt``, and ``NULL_FALLBACK_COUNT`` the beats on ``nullu_i`` with
``fallback`` set, whatever their slot.

A ``NULL_SNAP`` write copies, at the edge that performs it,
``null_stat_i.r_diag`` and ``r_off`` into ``NULL_R[0..8]`` (the diagonal,
then ``re`` and ``im`` of ``r01``, ``r02`` and ``r12``) and
``null_stat_i.mat`` into ``NULL_M_DIAG01`` to ``NULL_M_LAST``. The
snapshot is zero from reset until the first such write.

Without the E channel every register of the block reads zero and ignores
writes with OKAY, the refusals included, the counters stay at zero and
``null_cfg`` is zero. The unmapped offsets still answer SLVERR.

Acquisition
-----------

The acquisition registers (0x0400 to 0x05FF) sit in their own block, which
answers one cycle after the access like the plain registers. ``acq_cfg_o``
carries them without delay:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - field
     - value
   * - ``start``, ``stop``, ``rearm``
     - high for one cycle after the edge that performs an ``ACQ_CTRL`` write
       with bit 0, 1 or 2 set (several may be set in one write); the bits
       read 0
   * - ``mode``
     - ``ACQ_CTRL[9:8]``, with 3 taken as 2 (four taps)
   * - ``gri``, ``gri_frac``, ``folds``
     - ``ACQ_GRI[23:0]``, ``ACQ_GRI_FRAC``, ``ACQ_FOLDS[6:0]`` as written
   * - ``pulses``, ``spacing``
     - ``ACQ_PULSES[4:0]`` and ``ACQ_PULSES[31:16]`` as written
   * - ``code_ma``, ``code_mb``, ``code_sa``, ``code_sb``
     - ``ACQ_CODE_M[15:0]``, ``[31:16]``, ``ACQ_CODE_S[15:0]``, ``[31:16]``
   * - ``taps[j]``
     - ``ACQ_TAP[j]``

Limits of these values are applied by ``bg_acq``, so the registers take any
value. ``ACQ_STATUS`` reads ``{pass, 13'b0, err_depth, done, busy}`` of
``acq_stat_i``, and ``PEAK[i]`` and the ``PEAK_*`` registers read its peak
table fields directly, as they are in the cycle of the read.
``done_evt`` sets ``IRQ_STATUS`` ACQ_DONE and ``refused_evt`` ACQ_REFUSED.

Handoff
-------

A ``HANDOFF`` write is always answered OKAY. At the edge that performs it
the handoff engine checks, with ``s = HANDOFF[28:24]``, that ``s`` is below
``num_slots``, that ``SLOT_ENABLED`` and ``SLOT_COMMIT`` bit ``s`` are 0, that
software has written at least one of slot ``s``'s shadow words since reset
(the slot is configured), and that no handoff is busy. If any check fails
the handoff is refused: ``HANDOFF_STATUS`` shows it with cause 0,
``IRQ_STATUS`` HANDOFF_REFUSED is set, and nothing is sent. A busy handoff is
not disturbed by a refused one.

Otherwise the handoff is busy and claims slot ``s``. It sends ``hreq_o =
{pass HANDOFF[15:0], peak HANDOFF[18:16], slot s, lead HANDOFF_LEAD[23:0]}``
from the next cycle until ``hreq_ready_i``, with the lead as it stood when the
``HANDOFF`` write was performed, so a later ``HANDOFF_LEAD`` write leaves a
waiting request alone, and then waits for the answer
with ``hrsp_ready_o`` high. An answer with ``ok`` 0 ends the handoff as
refused with cause 1 (and HANDOFF_REFUSED). An answer with ``ok`` 1 makes the
engine read the slot's ``CTRL`` word and write, one word per cycle, ``CTRL``
with bit 0 set (the other bits kept), ``START_LO = start.n[31:0]``,
``START_HI = start.n[63:32]``, ``START_FRAC = start.frac`` and ``CODE =
{code_b, code_a}``. In the cycle after the last write it sets ``SLOT_COMMIT``
bit ``s``, and the handoff ends as committed. From there the commit runs as
any other one, and its checks can still refuse it (``COMMIT_ERR``). The
engine uses the shadow RAM after the commit engine and before software, so
with the RAM free the handoff ends 8 cycles after the answer.

The handoff's timing is fixed apart from the RAM. With the ``HANDOFF`` write
performed at edge ``P`` (``k+2`` for a write accepted at edge ``k`` with the
engine idle), ``bvalid`` rises after edge ``P+1`` and busy is set at ``P``.
``bg_acq`` holds ``hreq_ready_i`` high while it has no command, so the
request handshake is at ``P+1``. An ``ACQ_CTRL`` write performed at an
earlier edge ``R`` has its strobe taken by ``bg_acq`` at ``R+1``, at or before
``P``, so a ``HANDOFF`` written after a REARM always reaches ``bg_acq`` after
the REARM. The acquisition unit answers a refused
command one edge after taking it and an accepted one 60 edges after it, or
one edge after it when ``now + lead`` does not pass the peak's first start
and no division is needed. An
answer with ``ok`` 0 ends the handoff at the answer's edge. After an answer
with ``ok`` 1 the handoff ends 8 edges after the answer's edge, or up to 16
edges later when the commit engine reads another slot's shadow (16 cycles)
in between, so 8 to 24 edges after it. Busy clears and the pending bit is set
at the edge that ends the handoff. With ``bready`` high the B handshake of
the ``HANDOFF`` write is at ``P+2``, so an accepted handoff that needs the
division ends at ``P+69``, 67 cycles after that handshake (at most 83 with a
commit read in between), and one refused by the acquisition unit at ``P+2``.

While slot ``s`` is claimed, from the cycle after the accepted ``HANDOFF``
write until its pending bit is set or the handoff is refused, these
software accesses are refused:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - access during the claim
     - outcome
   * - shadow write to slot ``s``
     - SLVERR, nothing written
   * - ``SLOT_COMMIT`` write with bit ``s`` set
     - SLVERR, no pending bit set (not even those of other slots)
   * - shadow read of slot ``s``, accesses to other slots
     - served as usual
   * - another ``HANDOFF`` write
     - refused with cause 0

The other order is covered by the checks: a ``SLOT_COMMIT`` of slot ``s``
performed before the ``HANDOFF`` write makes the handoff refused, and a
shadow write performed before it is simply part of the shadow. After the
claim the pending bit protects the slot as for any commit. A reset ends a
handoff at once.

``HANDOFF_STATUS`` reads ``{19'b0, slot[4:0], 3'b0, cause[1:0], committed,
refused, busy}`` (reset 0). Busy belongs to the engine: it is high from the
edge that performs an accepted ``HANDOFF`` write until the edge that ends that
handoff, whatever the other fields show. The other fields hold the most recent
of two events:

- a ``HANDOFF`` write performed: its slot, with refused 1 and cause 0 when the
  checks refuse it, and refused 0, committed 0 when it is accepted;
- the end of the busy handoff: its slot, with committed 1, or refused 1 and
  cause 1 after an answer with ``ok`` 0.

When both fall on one edge, the write wins, and the outcome of the handoff
that ended shows only in ``SLOT_COMMIT``. For example, ``HANDOFF`` for slot 4
followed by ``HANDOFF`` for slot 6 while the first is busy reads 0x603 (slot 6
refused, busy) until slot 4's handoff ends, and 0x404 (slot 4 committed)
after it.

``BUILD`` reads ``{11'b0, log2(fold_depth)[4:0], 1'b0, num_slots[6:0], 4'b0,
e_en, ppm_en, cancel_en, notch_en}``.

Interrupts
----------

``IRQ_STATUS`` bits 2 to 12 are sticky and W1C. Bit 0 reads
``|(LOCK_EVENT & LOCK_MASK)`` and bit 1 ``|(SLIP_EVENT & SLIP_MASK)``; writes
to bits 0 and 1 are ignored. The causes:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - bit
     - set by
   * - RING_THRESH (2)
     - every cycle in which ``RING_THRESH`` is non-zero and
       ``RING_WR - RING_RD`` (32-bit, wrapping) is at least ``RING_THRESH``,
       so the bit cannot stay cleared while the fill is at or above the
       threshold
   * - RING_ERR (3)
     - an error response (``bresp`` not OKAY) to a live burst
   * - RING_OVF (4)
     - a record dropped because the ring was full or the FIFO was full
   * - ADC_FRAME, LOST_WINDOW, LATE_UPDATE (6, 7, 8)
     - the error inputs, as above
   * - COMMIT_REFUSED (9)
     - a refused commit (together with ``COMMIT_ERR`` bit ``s``)
   * - ACQ_DONE (5), ACQ_REFUSED (12)
     - ``acq_stat_i.done_evt`` and ``acq_stat_i.refused_evt``
   * - HANDOFF_REFUSED (10)
     - a handoff refused by the host checks or by an answer with ``ok`` 0
   * - PPS_SKIP (11)
     - any ``pps_skip`` bit of the error inputs

``LOCK_EVENT``, ``SLIP_EVENT`` and ``COMMIT_ERR`` are per slot and W1C, with
hardware set winning over a clear in the same cycle. ``irq_o`` is registered,
so it follows a status change by one cycle.

Slot status
-----------

Group records (type 0x01) arriving on ``rec_i`` update their slot's status
(slot below ``num_slots``) whether or not the record later finds room in the
FIFO. With the record handshake at edge ``k``, the status words and
``LOCK_STATE`` take the record at edge ``k+1`` and ``LOCK_EVENT`` and
``SLIP_EVENT`` at edge ``k+2``. Records on ``pulse_rec_i`` and
records of other types do not. The fields come from the record:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - register
     - value
   * - ``SLOT_STATE``
     - [0] ``SLOT_ENABLED`` bit ``s`` (live), [1] ``LOCK_STATE`` bit ``s``,
       [15:8] beat 3 [23:16] (cycle), [31:16] beat 0 [31:16] (sequence)
   * - ``SLOT_SNR``
     - [15:0] beat 3 [47:32]
   * - ``SLOT_ECD``
     - [15:0] beat 3 [15:0]
   * - ``SLOT_CTOA``
     - beat 2 [31:0]
   * - ``SLOT_ETOA``
     - beat 2 [63:32]
   * - ``SLOT_TIME_NS``
     - beat 1 [31:0]

Beat ``k`` of a record is bits ``[64k+63:64k]`` of ``bg_rec_t``. The status
words are held in a two-port RAM, and a per-slot valid bit (reset 0) makes
every word except bits [1:0] of ``SLOT_STATE`` read zero until the slot's
first group record after reset. The record's lock flag (beat 0 bit 32) is
compared with ``LOCK_STATE`` bit ``s`` (reset 0). If they differ,
``LOCK_EVENT`` bit ``s`` is set and ``LOCK_STATE`` takes the flag. A slip flag
(beat 0 bit 33) sets ``SLIP_EVENT`` bit ``s``.

Commit
------

A write to ``SLOT_COMMIT`` sets the pending bit of every slot whose bit is 1.
Writing 1 to a pending slot changes nothing, and pending bits cannot be
cleared by software. ``commit_pending_o`` shows the pending bits, and
``bg_sched`` grants a pending slot at its commit point (at once when the slot
is disabled). The commit engine takes one grant at a time (``grant_ready_o``
is high while it is idle).

On a grant for slot ``s`` the engine first latches the current sample index
``n`` (the last tick's ``n`` as held at the grant handshake). It then reads
the slot's 16 shadow words into a buffer, one per cycle. The commit engine has
priority over software on the shadow RAM, so a software shadow access waits
at most 16 cycles. The engine then checks the words. The commit is refused
when any of these holds, with ``P = CTRL[20:16]``, ``S = PULSES[15:0]``,
``G = GRI[23:0]``, ``T = TRACK[14:8]``:

- ``P`` is 0 or above 16,
- ``S`` is below 320 or not a multiple of 4,
- ``G < (P - 1) * S + 2000`` (evaluated only when ``P`` is 1 to 16),
- ``T`` is above 64,
- the commit enables the slot (``CTRL[0]`` is 1 and either ``SLOT_ENABLED``
  bit ``s`` is 0 or ``CTRL[1]`` RESTART is 1) and the start is not between
  ``START_LEAD`` and 2^30 samples ahead: with
  ``d = {START_HI, START_LO} - n`` taken modulo 2^64 as a signed number, the
  start is legal when ``START_LEAD[23:0] <= d <= 2^30``. The start fraction is
  not checked.

Every commit goes through these checks, disabling ones too, so a slot must
hold legal settings before it can be disabled by commit.

A refused commit sets ``COMMIT_ERR`` bit ``s`` and ``IRQ_STATUS``
COMMIT_REFUSED, and answers ``commit_o = {s, accepted 0}``. An accepted commit
first sends the 16 words on ``cfgbc_o`` in word order, ``{slot s, word w,
data, last = (w == 15)}``, one beat per cycle while ``cfgbc_ready_i`` is high,
and then answers ``commit_o = {s, accepted 1}``. ``SLOT_ENABLED`` bit ``s``
takes ``CTRL[0]`` and the pending bit clears in the cycle of the ``commit_o``
handshake, for refusals too. So when ``bg_sched`` sees the answer, every beat
has been delivered. A grant for a slot that is not pending is answered at once
with ``accepted 0`` and changes nothing. With ``cfgbc_ready_i`` and
``commit_ready_i`` high, the answer handshake of an accepted commit comes 36
cycles after the grant handshake, that of a refused one 20 cycles after it, and
that of a grant without a pending commit one cycle after it. Software never
delays the engine.

A disabled slot's commit therefore has a fixed timing as software sees it,
when no other commit is pending or being answered. ``bg_sched`` then presents
the grant in the cycle after the pending bit rises (scheduler section
"Commit").
With the ``SLOT_COMMIT`` write performed at edge ``P`` (``k+3`` for a write
accepted at edge ``k`` with the slot block idle), the pending bit is set at
``P``, ``bvalid`` rises after edge ``P+1`` and the grant handshake is at
``P+2``. The answer, which clears the pending bit and updates ``SLOT_ENABLED``,
is at ``P+38`` for an accepted commit and at ``P+22`` for a refused one. An
access performed at edge ``e`` sees the bits as they were before ``e``, so a
shadow write to the slot performed from ``P+1`` to ``P+38`` (``P+22``) is
refused with SLVERR and one performed later is taken. Counted from the B
handshake of the ``SLOT_COMMIT`` write with ``bready`` high (``P+2``), the bit
clears 36 cycles later, or 20 for a refused commit. A commit that waits
behind other grants starts only after the scheduler has applied them, because
it holds one grant at a time and serves them round robin.

E channel weight and weight status
----------------------------------

``WEIGHT2`` (0x3000 + 4s) is a shadow word of its own, held in flops beside
the shadow RAM and cleared by reset. It takes the shadow words' rules: a write is refused with
SLVERR while ``SLOT_COMMIT`` bit ``s`` is pending or a handoff claims the
slot, a write marks the slot as configured for the handoff checks, and all 32
bits are held. A write is answered in the cycle after the slot block takes
it, and a read one cycle later, like a shadow read with the RAM free.
Offsets 0x3080 to 0x30FF are unmapped. Without the E channel no word is
stored. A read returns zero and a write is answered OKAY and ignored, and it
does not mark the slot as configured. The refusal stays, so a write while the
slot's commit is pending or a handoff claims it still gets SLVERR, as in the
default build.

The commit engine copies the granted slot's ``WEIGHT2`` while it checks the
words and sends it in ``cfgbc_o.ext`` of every one of the 16 beats. It cannot
change during a commit, because writes to a pending slot are refused. The
commit keeps its timing (36 and 20 cycles). ``ext`` is zero without the E
channel.

``CTRL[3]`` (NULL) is a plain shadow bit, stored, read and broadcast like the
word's other bits in both builds, as before the E channel existed. Without
the E channel no unit reads it.

The weight status (0x2400 + 32s + 4w, ``w`` = 0 to 6) is held in a two-port
RAM written by every beat on ``nullu_i`` for a slot below ``num_slots``:
word ``2l`` reads ``u[l].re`` and word ``2l + 1`` reads ``u[l].im``, each
sign-extended from 18 bits, and word 6 (``SLOT_NULL``) reads ``{30'b0,
fallback, adaptive}``. A per-slot valid bit (reset 0) makes the words read
zero until the slot's first beat after reset. Word 7 is unmapped, writes to
words 0 to 6 are ignored with OKAY, and reads answer like the status words.
Without the E channel nothing is built and the words read zero.

Template access
---------------

A template write (0x4000 + 256s + 4j) to a slot that is not enabled sends
``tpl_req_o = {write 1, s, j, data}`` with data -32,768 in either half
replaced by -32,767, and the B response follows the request handshake. A
template read sends ``{write 0, s, j, 0}`` and the R response carries the next
``tpl_rsp_i``. The engine waits for ``tpl_req_ready_i`` and for the response
without limit.

Ring writer
-----------

Records enter through two one-record input registers, one per record port.
Each cycle at most one of them moves into the 8-record FIFO; when both are
full the port that did not win last time goes first. A register that stays
full while the other moves therefore holds the older record, so a record
accepted earlier on either port enters the FIFO first, and records accepted in
one cycle on both ports may enter in either order. Since ``bg_ppm`` delivers a
data pulse's record well before ``bg_ecd`` delivers its group's record (the
data-pulse section), a group's pulse records reach the ring before that
group's record, unless they are dropped. A record that finds its
input register still full, or that moves while the FIFO is full, is dropped
and counts in ``RING_OVF_DROP``. At the FIFO's head the pointer logic decides,
in this order:

1. writer stopped by an error: drop, count in ``RING_ERR_DROP``;
2. ``RING_CTRL.ENABLE`` 0: discard without counting;
3. ring full, ``(next - RING_RD) mod 2^32 >= 2^RING_SIZE``: drop, count in
   ``RING_FULL_DROP``;
4. fewer than 4 records in flight and the burst engine free: take the record
   for writing at index ``next``, then ``next`` advances by one;
5. otherwise wait.

``next`` is ``RING_WR`` plus the records in flight (taken for writing, no
response yet). A record taken for writing goes out as one burst at
``RING_BASE + 32 * (next mod 2^RING_SIZE)``, AW and W in parallel (the W beats
do not wait for AW), beat ``k`` carrying record bits ``[64k+63:64k]``. The
burst engine holds one record, so a long AW or W stall fills the FIFO and
later records are dropped. ``bready`` is always high. Responses come back in
order. An OKAY for a live burst advances ``RING_WR`` by one. Any other
response stops the writer: that record and every burst still in flight behind
it are dropped (counted in ``RING_ERR_DROP`` as their responses arrive, whatever
those say), ``next`` returns to ``RING_WR`` and IRQ RING_ERR is set. A write of
1 to ``RING_CTRL`` bit 0 while the writer is stopped re-arms it at once; later
records are written again from ``RING_WR``, while responses still due for
bursts from before the error are dropped as above.

Every counted drop marks the next record after it in stream order, which then
goes out with beat 0 bit 41 (flags [9], "a record was dropped before this
one") set. The bit is ORed into what the producer sent. Two marks do the work:

- an overflow drop marks the next record that enters the FIFO (a record
  entering in the same cycle as the drop is older and is not marked);
- a full or error drop at the head, and an error drop of a burst in flight,
  mark the next record taken for writing, including one taken in the same
  cycle as a stale response; a drop at the head in the cycle of a take
  cannot happen.

A marked record that is itself dropped or discarded passes its mark on to the
next record taken. Records discarded while ``ENABLE`` is 0 add no mark of
their own. A mark left when traffic stops stays until the next record is
taken. For example, during a long AWREADY stall with one record in the burst
engine and eight in the FIFO, the records arriving later are dropped, and the
first record to enter the FIFO after the stall ends carries the bit.

``RING_STATUS`` is ``{27'b0, in_flight[2:0], stopped, ENABLE & !stopped}``,
with ``in_flight`` counting every record taken for writing whose response has
not arrived (stale ones included). ``RING_BASE_LO`` holds base [31:5],
``RING_BASE_HI`` base [axi_addr_w-1:32]. A reset abandons every burst at
once: the valid outputs drop with ``rst_ni`` and nothing waits for a
response.

A few cycle-level details follow from the structure above and are relied on by
the ring writer's proof. After reset the group-record port wins the first tie
of the input registers. The burst engine presents AW and W from the cycle
after the take, with no gap between beats while ``wready`` is high, and is
free again in the cycle after both its AW handshake and its last beat. An
error response in the cycle of a re-arm leaves the writer stopped, so
software re-arms again after reading the error. The ring's interrupt causes
follow their cause by one cycle: RING_ERR a live error response, RING_OVF a
full or overflow drop, and RING_THRESH a cycle in which the threshold rule
holds.

Assertions
----------

The unit checks AXI payload stability while valid and not ready (both sides),
aligned burst addresses, at most four bursts in flight, a
response only with a burst in flight, ``m_axi_bid`` 0, no ``grant_valid_i``,
``rec_valid_i``, ``tpl_rsp_valid_i`` or ``hrsp_valid_i`` during reset, a
template response only while a read waits, a grant only for a slot within
``num_slots``, beats ``cfgbc_o`` in word order ending with ``last``, a stable
``hreq_o`` while it waits, a handoff answer only while one is awaited and for
the requested slot, no software shadow write to a claimed slot, and a claimed
slot that stays disabled with no commit pending.

Unit tests
----------

The benches in ``dv/host`` drive the register slave with random handshake
delays and independent AW and W, and compare every response and read value
with a C++ model of the unit's software-visible behaviour written from the
interface specification and this section (``dv/host/host_model.cpp``). The
benches whose names end in ``_reduced`` build the unit in the reduced
configuration.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - test
     - what it covers
   * - ``host_regs``, ``host_regs_reduced``
     - reset values and random reads and writes of every register of the
       blocks 0x0000 to 0x08FF and of many unmapped addresses, the SLVERR
       rules, AW and W in either order, a read and a write of one address in
       one cycle, a hardware set against a software clear in the same cycle,
       the snapshots, the error counters, the time-base strobes, and accesses
       in reset and in the first cycle after it; with the E channel also the
       notch link and E channel notch registers, the nulling settings with
       their refusals and ``null_cfg`` fields, ``NULL_STATUS`` and
       ``NULL_LAST`` from random publications, the four nulling counters
       under random events and a clear at the edge of an event, the
       snapshot, ``WEIGHT2`` of every slot with its refusal while pending,
       and the weight status of four slots from random weight beats; in the
       reduced build the notch, PPM, E channel and nulling registers read
       zero
   * - ``host_commit``
     - the commit protocol against a model scheduler and a model template
       RAM: shadow words of every slot, pending commits, at least 50 accepted
       and 50 refused commits, the start-lead cases (a start in the past, one
       sample short of the lead, one past 2^30, and both limits exactly), the
       broadcast, software accesses racing commits, template writes to
       enabled slots refused, -32,768 stored as -32,767, a reset during a
       commit, the slot status from random group records, and ``WEIGHT2``
       written beside the shadow words and checked in ``ext`` of every beat
   * - ``host_ring``
     - the ring writer against a memory model with random AW, W and B stalls
       and error responses: exact drop counts, no partial record below
       ``RING_WR``, in-order advance, re-arm, a long AWREADY stall under
       continuous records, reset in mid-burst, the dropped-record flag, and
       the order of group and pulse records
   * - ``host_acq``, ``host_acq_reduced``
     - the acquisition registers and their settings and status ports, the
       acquisition and PPS-skip interrupts, and every handoff outcome: host
       refusals, refusal by the acquisition unit, the handoff's commit, and a
       handoff meeting shadow writes, commit requests, a second handoff and
       a reset
   * - ``host_timing``, ``host_timing_reduced``
     - the cycle timing of a disabled slot's commit (36 cycles accepted, 20
       refused, after the grant handshake) and of the handoff engine (its
       commit request 8 cycles after an answer that comes 60 edges after the
       request), with the scheduler and the acquisition unit stood in by
       their specified handshakes, and ``HANDOFF_STATUS`` while a second
       handoff is refused
   * - ``regs_header``
     - every register row of the interface specification's register map
       against a macro of the same offset in ``include/bg_regs.h``, and the
       reverse for the macros it lists
