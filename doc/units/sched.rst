bg_sched: slot scheduler and job queue
======================================

``bg_sched`` keeps the time of every station slot and turns it into work for
the correlator. Each enabled slot runs through its groups: a group token when
the tick stream reaches the group start, one window per pulse when the
correlator's sample ring holds the window's last sample, and a group advance
that computes the next group start from the GRI and the tracking loop's
update. Tokens and windows go into one job queue in front of ``bg_corr``.
Ahead of every pulse the slot's predicted pulse interval goes out on the
cross-rate port. Settings change only at a slot's commit point, through the
grant, commit and config-broadcast handshake with ``bg_host``.

Each slot has two event channels, the main channel (token, windows, advance,
commit) and the interval channel (one predicted interval per pulse). Both
keep their next due index in flops and compare it in parallel with the stream
indices. Due events are taken one per cycle, round robin, into one update
datapath, which reads the slot's row from a register file, computes the
event's outputs and the channel's next due index, and writes everything back
eight cycles after the grant.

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
     - core clock, block reset (asynchronous assertion, synchronous release)
   * - ``sched_en_i``
     - in
     - 1
     - ``CTRL.SCHED_EN`` (``bg_glb_t.sched_en``)
   * - ``commit_pending_i``
     - in
     - 32
     - ``SLOT_COMMIT`` pending bits from ``bg_host``
   * - ``tick_valid_i``, ``tick_ready_o``, ``tick_i``
     - in
     - ``bg_tick_t``
     - sample index broadcast; ``n`` and ``ts`` are used
   * - ``bb_valid_i``, ``bb_ready_o``, ``bb_i``
     - in
     - ``bg_bb_t``
     - the 250 kHz stream written into the correlator's sample ring; only
       ``m`` is used
   * - ``upd_valid_i``, ``upd_ready_o``, ``upd_i``
     - in
     - ``bg_upd_t``
     - group update from ``bg_ecd``
   * - ``grant_valid_o``, ``grant_ready_i``, ``grant_o``
     - out
     - ``bg_grant_t``
     - commit point reached with a pending commit
   * - ``commit_valid_i``, ``commit_ready_o``, ``commit_i``
     - in
     - ``bg_commit_t``
     - the host's answer to a grant
   * - ``cfgbc_valid_i``, ``cfgbc_ready_o``, ``cfgbc_i``
     - in
     - ``bg_cfgbc_t``
     - shadow words of an accepted commit
   * - ``job_valid_o``, ``job_ready_i``, ``job_o``
     - out
     - ``bg_job_t``
     - job queue output to ``bg_corr`` (through ``bg_xrate`` when built)
   * - ``xint_valid_o``, ``xint_ready_i``, ``xint_o``
     - out
     - ``bg_xint_t``
     - predicted pulse intervals for ``bg_xrate``; tie ``xint_ready_i`` high
       when nothing consumes them
   * - ``err_o``
     - out
     - ``bg_err_t``
     - one-cycle error pulses: ``lost_window``, ``late_update``,
       ``queue_full`` and ``slot``; ``adc_frame`` is always 0

Every ready output is low while ``rst_ni`` is low and in the first cycle after
its release, and high otherwise, except ``commit_ready_o``, which is high only
while a grant is waiting for its answer. ``tick``, ``bb``, ``upd`` and
``cfgbc`` are never back-pressured outside reset.

Parameters are ``CFG`` (slots at or above ``CFG.num_slots`` are never granted
and stay disabled), the stream types with the ``bg_pkg`` defaults,
``FE_DELAY_Q4`` (default ``bg_pkg::BG_FE_DELAY_Q4``) and ``QUEUE_DEPTH``
(default 128). An assertion stops the simulation when ``QUEUE_DEPTH`` is
below 64.

Slot settings
-------------

The active settings of a slot are the shadow words of its last accepted
commit. ``bg_sched`` keeps only the fields below and ignores the other words
(9 to 15) and bits.

.. list-table::
   :header-rows: 1
   :widths: 16 22 62

   * - name
     - source
     - use
   * - ``EN``
     - ``CTRL[0]``
     - slot enabled
   * - ``RESTART``
     - ``CTRL[1]``
     - an enabled slot takes the new start
   * - ``N``
     - ``CTRL[20:16]``
     - pulses per group, 1 to 16
   * - ``START``
     - ``START_HI``, ``START_LO``, ``START_FRAC``
     - first group start, 64.32, used only by an enabling commit
   * - ``GRI``
     - ``GRI[23:0]``, ``GRI_FRAC``
     - group repetition interval, unsigned 24.32 samples
   * - ``SP``
     - ``PULSES[15:0]``
     - pulse spacing in samples
   * - ``DMASK``
     - ``PULSES[31:16]``
     - data pulses, bit ``p`` for pulse ``p``
   * - ``CODE_A``, ``CODE_B``
     - ``CODE[15:0]``, ``CODE[31:16]``
     - phase code, bit ``p`` set makes pulse ``p`` negative
   * - ``TP``
     - ``TRACK[7:0]``
     - tracking point in samples
   * - ``NTAPS``
     - ``TRACK[14:8]``
     - correlation taps; 0 is taken as 64

Slot state
----------

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - name
     - width
     - meaning (reset value)
   * - ``G``
     - 64.32
     - start of the current group (not reset, written by the enabling commit)
   * - ``R``
     - signed 16.32
     - rate trim per group (set to 0 by the enabling commit)
   * - ``seq``
     - 16
     - sequence number of the current group (0)
   * - ``start_seq``
     - 16
     - sequence number of the slot's first group since its last enabling
       commit (0)
   * - ``parity``
     - 1
     - 0 for an A group, 1 for a B group (set to 0 by the enabling commit)
   * - ``p_w``, ``p_i``
     - 4 each
     - next pulse of the main and of the interval channel
   * - main state
     - 3
     - DISABLED, TOKEN, WINDOW, ADVANCE, GRANT, ANSWER or APPLY (DISABLED)
   * - interval armed
     - 1
     - the interval channel waits for a pulse (0)
   * - ``untimed``
     - 1
     - the current group's token found no timestamp (not reset, written by
       every TOKEN)

All sample arithmetic is modulo 2^64 on the integer part. Slot times are
64.32 fixed point (``bg_stime_t``). Due indices and the compares use the low
32 bits of the sample index ``n`` and of the 250 kHz index ``m``.

Events
------

Normal operation of one group ``k`` of an enabled slot runs through these
events, each at its due index.

.. list-table::
   :header-rows: 1
   :widths: 14 10 36 40

   * - event
     - channel
     - due when
     - action
   * - INTERVAL ``p``
     - interval
     - ``n >= first(p) - 384``
     - send ``{slot, first(p), last(p)}`` on ``xint_o``; arm pulse ``p + 1``
       if ``p < N - 1``, else disarm
   * - TOKEN
     - main
     - ``n >= floor(G)``
     - push the group token; set ``untimed`` when its tick has left the tick
       history; arm window 0
   * - WINDOW ``p``
     - main
     - ``m >= m0(p) + 78``
     - push the window; arm window ``p + 1`` if ``p < N - 1``, else arm the
       advance
   * - ADVANCE
     - main
     - ``n >= floor(G) + GRI_int - 768``, and the interval channel
       disarmed
     - take the slot's group update, compute the next ``G``, then either go
       to GRANT (commit pending) or arm the next TOKEN and INTERVAL 0
   * - APPLY
     - main
     - the commit answer (and, if accepted, the last word) has arrived
     - apply the commit, arm TOKEN and INTERVAL 0 of the active ``G``

``x >= d`` means that ``(x - d) mod 2^32`` is below 2^31, where ``x`` is the
low word of the last ``n`` received on the tick stream (or of the last ``m``
on the 250 kHz stream), and at least one beat of that stream has arrived since
reset. So a due index that has been passed stays due, however late the event
is handled, as long as it is less than 2^31 samples in the past.

For pulse ``p`` of a group with start ``G`` the pulse times are:

- ``t0(p) = G + p * SP - TP``, the time of template tap 0, exact in 64.32;
- ``first(p) = floor(t0(p)) mod 2^32`` and
  ``last(p) = (first(p) + 4 * NTAPS - 1) mod 2^32``, the predicted pulse
  interval in input samples;
- ``u(p) = (t0(p) + FE_DELAY_Q4 / 16) / 4``, exact;
- ``m0(p) = (floor(u(p)) - 8) mod 2^32``;
- ``sub(p) = floor(frac(u(p)) * 2^32)``, that is, the fraction is truncated
  toward minus infinity to 32 bits.

The window's due index is ``m0(p) + 78``, its last sample. As an example,
with ``G = 1000.75``, ``SP = 1000``, ``TP = 20``, ``FE_DELAY_Q4 = 0`` and
``p = 1``: ``t0 = 1980.75``, ``u = 495.1875``, ``m0 = 487``,
``sub = 0x3000_0000``, the window is due at ``m = 565``, and the interval is
``first = 1980``, ``last = 2235`` for 64 taps, sent at ``n = 1596``.

The fixed leads are 384 samples for the interval (one window span of
316 samples plus a guard of 68) and 768 samples for the advance ahead of the
next nominal group start. With the minimum GRI of ``(N - 1) * SP + 2000`` the
advance comes at least ``952 - FE_DELAY_Q4 / 16`` samples (about 30,000 cycles
at DIV 32) after the last window of the group is due, and the next group's
first interval falls due ``384 - TP`` samples (at least 129) after the
advance, less any negative phase step or cycle shift the advance applied.
The lead does not depend on ``TP``, so a commit that changes ``TP`` cannot
put the first interval behind the advance.

Group advance and updates
-------------------------

The advance of group ``k`` computes

``G(k+1) = G(k) + GRI + R + P + 10 * C * 2^32``

in 2^-32 samples, modulo 2^96, where ``GRI`` is ``GRI_int * 2^32 +
GRI_FRAC``, ``R`` is the slot's rate trim after this advance, ``P`` the sum of
the phase steps and ``C`` the sum of the cycle shifts of the updates it takes.
The advance then sets ``seq = seq + 1`` and toggles ``parity``.

The fields of ``bg_upd_t`` mean:

.. list-table::
   :header-rows: 1
   :widths: 16 20 64

   * - field
     - format
     - meaning
   * - ``slot``, ``seq``
     - 5, 16
     - slot and group sequence of the group the update was computed from
   * - ``phase_step``
     - signed 16.32 samples
     - one-time shift of the next group start
   * - ``rate``
     - signed 16.32 samples per group
     - the slot's new total rate trim ``R``; it replaces the previous value
       and is added at every advance from this one on
   * - ``cycle_shift``
     - signed carrier cycles
     - one-time shift of ``10 * cycle_shift`` samples

An update is taken into the slot's update store in the cycle after its
handshake, where it is classified against the slot's ``seq`` at that moment,
with ``age = (seq - upd.seq) mod 2^16`` and ``span = (seq - start_seq) mod
2^16``:

- slot disabled, or ``age > span``: the update belongs to a track that has
  ended and is discarded;
- ``age = 0``: the update is in time;
- ``1 <= age <= span``: the update is late. ``err_o.late_update`` pulses with
  its slot, and the update is taken into the store marked late.

The APPLY event of a commit writes its result in the same pipeline cycle in
which an advance takes the store. An update of that slot classified in that
cycle is discarded only when the commit clears the store (accepted with
``EN`` 0, or an enabling commit). After a refusal or an accepted commit with
``EN`` 1 and ``RESTART`` 0 the slot stays enabled with an unchanged ``seq``
and ``start_seq``, so the update is classified as above and kept for the
next advance.

The store holds the sum of the phase steps (52 bits), the sum of the cycle
shifts (12 bits), the latest rate and a late mark, so two updates that meet in
the store (a late one and the next in-time one, say) are both applied. The
advance takes the whole store and clears it in one cycle, the second cycle
after its grant, and an update classified in that same cycle is included. That
cycle is the deadline for the update of group ``k``. It lies no earlier than
the cycle in which ``n`` reaches ``floor(G(k)) + GRI_int - 768``. With no
competing request it is the fourth cycle after the tick that made the advance
due, so an update handed over up to three cycles after that tick is in time
and one handed over four cycles after it is late. An update that misses the
deadline is applied by the advance of group ``k + 1``. If the store held no
update, the advance keeps ``R`` and adds no step or shift.

A late update is flagged twice: by the ``late_update`` pulse when it arrives,
and by the ``late`` bit of the token of the group whose start it was applied
to (the token of group ``k + 2`` for a late update of group ``k``).

Commit
------

The commit point of an enabled slot is its ADVANCE event. In the advance's
second pipeline cycle (the cycle it takes the update store) the slot samples
``commit_pending_i[s]``. If the bit is set the slot goes to GRANT after the
advance has computed and stored ``G(k+1)``. A disabled slot goes to GRANT in
any cycle in which its pending bit is set and it is not in the pipeline. So
the last update of the group has been taken (if it was in time), no window of
group ``k + 1`` has been issued, and ``G(k+1)`` is known.

The protocol with ``bg_host``:

1. ``bg_sched`` holds at most one grant outstanding. Among slots in GRANT it
   presents the next one after the last granted slot (round robin) as
   ``grant_o = {slot, enabled}``, ``enabled`` being 1 for an enabled slot.
   The grant stays valid and stable until ``grant_ready_i``. The slot then
   waits in ANSWER.
2. The host may send the broadcast beats of the slot, in any word order, each
   word written into a one-slot staging buffer. ``last`` marks the final
   beat. Beats for another slot, or with no grant outstanding, are a protocol
   error (assertion) and are ignored.
3. The host answers once with ``commit_i = {slot, accepted}``;
   ``commit_ready_o`` is high only while a grant waits for its answer.
4. A refused answer sends the slot to APPLY at once. An accepted answer sends
   it to APPLY when the ``last`` beat has also arrived (before, with or after
   the answer). The next grant can be presented in the cycle after.
5. The APPLY event (main channel, not gated by ``sched_en_i`` or the tick)
   writes the result:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - case
     - outcome
   * - refused
     - active settings unchanged; an enabled slot arms TOKEN and INTERVAL 0
       of the ``G(k+1)`` it computed, a disabled slot stays disabled
   * - accepted, ``EN`` 0
     - new settings stored; the slot is (or stays) disabled and its update
       store is cleared
   * - accepted, ``EN`` 1, slot enabled, ``RESTART`` 0
     - new settings stored; the slot arms TOKEN and INTERVAL 0 of ``G(k+1)``
       with the new settings (``G(k+1)`` itself was computed with the old GRI)
   * - accepted, ``EN`` 1, slot disabled or ``RESTART`` 1
     - new settings stored; ``G = START``, ``R = 0``, ``parity = 0``,
       ``start_seq = seq`` (unchanged ``seq``), update store cleared, the
       first token carries ``start``; the slot arms TOKEN and INTERVAL 0 of
       ``START``

While a slot waits in GRANT, ANSWER or APPLY its channels handle no events. An
enabled slot has at least 129 samples between its advance and its first
interval due, so a host that answers within that time never delays a token,
window or interval. A slower answer delays them but loses nothing: the
events fire late, in order. The host must clear the pending bit no later than
the cycle of its answer (it clears it in that cycle). The host refuses an
enabling start that is not between ``START_LEAD`` and 2^30 samples ahead,
which keeps every due index less than 2^31 samples away.

Jobs and the queue
------------------

Tokens and windows are written into one queue (``bg_fifo``, ``QUEUE_DEPTH``
entries, RAM-backed) and leave it in order on ``job_o``.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - field
     - token
     - window
   * - ``kind``
     - ``BG_JOB_TOKEN``
     - ``BG_JOB_WINDOW``
   * - ``slot``, ``seq``, ``parity``
     - the group's
     - the group's
   * - ``start``
     - 1 on the first group after an enabling commit
     - 0
   * - ``pulse``, ``last``
     - 0, 0
     - ``p``, ``p == N - 1``
   * - ``data``
     - 0
     - ``DMASK[p]``
   * - ``code_neg``
     - 0
     - bit ``p`` of ``CODE_A`` (parity 0) or ``CODE_B`` (parity 1)
   * - ``blank``, ``cancel``
     - 0
     - 0 (filled by ``bg_xrate``)
   * - ``lost``
     - 1 if the tick of ``floor(G)`` had left the tick history (``ts`` is
       then 0)
     - 1 if the window met a full queue (see below), was taken more than
       ``WINDOW_LATE`` samples after its due index (below), or the slot is
       ``untimed``
   * - ``late``
     - 1 if the advance that computed ``G`` took a late update
     - 0
   * - ``m0``, ``sub``, ``ntaps``
     - 0
     - ``m0(p)``, ``sub(p)``, ``NTAPS`` (0 taken as 64)
   * - ``g``
     - ``G``
     - ``G``
   * - ``ts``
     - timestamp of tick ``floor(G)``
     - 0
   * - ``npulses``
     - ``N``
     - ``N``

The token's timestamp comes from a history of the last 128 ticks. Every
tick writes its ``ts`` into a two-port RAM of 128 words at the low seven
bits of ``n``. A token reads the word at the low seven bits of ``floor(G)``
and hits when the tick of ``floor(G)`` came after reset and is less than 128
ticks old, that is, when ``n_last - floor(G)`` (modulo 2^32) is below both
128 and the number of ticks since reset. Because ticks come one sample apart,
the word read then holds exactly the timestamp of ``floor(G)``, so the RAM
needs no tag or valid bit, only a tick count that stops at 128. For example,
with the first tick after reset at ``n = 1000`` and ``n_last = 1060``, a
token with ``floor(G) = 1003`` hits and one with ``floor(G) = 998`` is lost.

A token that misses the history still goes out, with ``lost`` set and ``ts``
0, and its group has no time. We then mark every window of that group lost
as well, so that nothing is measured in a group whose record could carry no
group time. The token sets ``untimed``, and each window pushed while it is
set carries ``lost = 1`` and pulses ``err_o.lost_window``, like a window that
met a full queue. ``bg_corr`` returns these windows as lost, and the group's
record has the lost-data flag, its pulses counted as lost and each window in
``LOST_COUNT`` (interface section "Records"). The group is a coast group for
the loops, and the next token clears ``untimed`` when it hits. For example, a
slot with one pulse whose token is handled 250 samples after ``floor(G)``
because ``sched_en_i`` was low gives a token with ``lost`` set, one window
with ``lost`` set and one ``lost_window`` pulse.

The depth covers the largest delay a token can see under legal settings while
``sched_en_i`` stays high. When the converter answers its pending strobes in a
burst, ticks arrive one per cycle, so a token ages by one tick for every cycle
it waits. The lookup is made three ticks after the token's own tick when the
token is granted at once. A request waits at most 63 grants (see the
arbitration section below), and at most ten more cycles when its slot is in
the pipeline, so the token is at most 76 ticks old at the lookup. Thirty-two
tokens due on one sample need only 34.

The queue keeps ``TOKEN_RESERVE = 32`` entries for tokens. The free count is
``QUEUE_DEPTH`` minus the entries held minus the entries that events already
in the pipeline will write. A request is formed from the free count of one
cycle and granted in the next, and a grant enters the count two cycles after
it is made (through the event register and the count register). So when a
request formed in cycle ``c`` is granted in cycle ``c + 1``, the grants of
cycles ``c - 1`` and ``c`` are missing from the count it saw, and three
entries can be taken against one reading. We therefore keep three entries
spare: a window is taken only while the free count is at least 35
(``TOKEN_RESERVE + 3``), a token only while it is at least 3, and an interval
only while at least 3 of the 8 entries of the interval FIFO are free. The
free counts then never drop below zero, and the queue never holds more than
``QUEUE_DEPTH`` entries.
Between two tokens a slot pushes at least one window, so tokens never wait
for the queue unless the window entries are full. A window that is due (and
would otherwise be taken) while no window entry is free has met a full queue:
``err_o.queue_full`` pulses with its slot once, the window waits, and when it
is pushed later it carries ``lost = 1`` and ``err_o.lost_window`` pulses. So a
window is never dropped: it reaches the queue exactly once, marked when the
queue overflowed, and ``bg_corr`` returns it as lost. The job queue cannot
fill under legal settings with ``bg_corr`` taking one window per 160 cycles
(240 with the E channel) and stalls of 300 cycles: 32 windows due on one
sample drain in 5,420 cycles (7,980 with the E channel).

When ``err_o`` has several pulses in one cycle, ``slot`` is that of
``lost_window``, else of ``late_update``, else of ``queue_full``. The three
come from different slots only in that case.

The interval port has an eight-entry FIFO. An INTERVAL event is taken only
while at least three entries are free (the spare of the rule above), so
``xint_o`` can stall the interval channel, and an ADVANCE waits for the interval channel to be disarmed.
``bg_xrate`` must therefore accept intervals within a few hundred cycles.

Arbitration, latency and throughput
-----------------------------------

A channel requests when its event is due, the slot is not in the pipeline,
the global gate ``sched_en_i`` is 1 (APPLY ignores it), its queue or
interval entry is available, and the channel has not been served since the
last tick arrived. The last rule allows each channel at most one event per
sample period, which bounds the events of one sample to 64 (two per slot) and
the windows to one per slot. A round-robin arbiter over the 64 requests
(main channels 0 to 31, interval channels 32 to 63) grants one per cycle, so
a request waits at most 63 grants. A slot stays out of arbitration for ten
cycles after its grant.

The datapath takes one event per cycle. From the cycle a tick or 250 kHz beat
is accepted to the job being written into the queue is 10 cycles with no
competing request, and it is valid on ``job_o`` (or ``xint_o``) one cycle
later when the queue is empty. With 32 slots at DIV 32 the worst burst is 32
tokens, 32 windows or 32 intervals due on one sample, which take 32 cycles.
Under legal settings each slot has at most two due events in any 20 samples,
so the load stays below two events per slot per 20 samples.

The datapath has eight stages. In stage 0 the granted slot addresses the
settings and timing register files. Stage 1 takes their rows, the update
store or the commit words and the slot flags, and for a token it addresses
the tick history with the low bits of ``floor(G)`` and decides the hit. Stage
2 takes the timestamp from the history, one cycle after its read, and starts
the group advance with the first carry-save level. Stages 3 to 5 resolve the
next group start 32 bits per stage, stage 6 computes the due indices and the
queue entry, and stage 7 writes the timing row, the channel state and the
queue or interval FIFO.

A slot enabled with a start at least ``TP + 384`` samples ahead (the host
asks for ``START_LEAD``, 2,000 by default) has every due index in the future
when it is armed, and each event is handled within the arbitration bound of
its due sample. The testbench checks this with a start exactly at the minimum
lead and ``TP`` of 255: every token and window is written into the queue
within 24 cycles of its due beat. A start in the past (which the host
refuses) makes the slot's events due at once. They still come out at most one
per sample and channel, and the first token carries ``lost = 1`` when its
tick has left the history, and so do the windows of its group. The
testbench checks this pacing too.

``sched_en_i`` low stops every token, window, interval and advance event;
commits still proceed, and events already granted leave the pipeline within
ten cycles. Events that fall due meanwhile are handled when it is set again,
paced as above. A pause that holds a token back by more than 127 samples
loses that token's group (above), and windows held back by more than
``WINDOW_LATE`` are lost (below), so software should disable the slots before
clearing ``SCHED_EN`` for longer than a few samples. The held intervals go out
at one per sample and slot, most of them for samples that have already
passed, and the nulling gate takes any number of them without a drop
(nulling section "Gate").

A window that is taken more than ``WINDOW_LATE = 4`` samples of the 250 kHz
stream (16 input samples) after its due index, that is, when ``m_last - (m0 +
78)`` is above 4 at its grant, is pushed with ``lost = 1`` and pulses
``err_o.lost_window``. The limit keeps every window that is measured within
reach of the four intervals per slot that ``bg_xrate`` stores. An interval
with first sample ``f`` is replaced by its slot's fourth interval after it,
which is sent no earlier than ``f + 4 * 320 - 384 = f + 896``, while a window
that overlaps it falls due no later than ``f + 625 + GUARD``, so a window must
pass ``bg_xrate`` within ``271 - GUARD`` samples, 207 at the largest
``GUARD`` of 64, after it falls due. Once pushed, a measured window passes
``bg_xrate`` within about 175 samples (cross-rate section), because under the
limit the measured windows in the queue fall due within 320 samples of each
other and so come from different slots, and the lost windows ahead of it take
a few cycles each in the correlator, under 10 samples for the queue's 96
window entries. The 16 samples of the limit keep the sum under 207. At legal
settings without a
pause a window is granted within 73 cycles of its due beat (the arbitration
bound above), during which at most two beats arrive even when the front end
drains a burst of the converter (one beat per 57 cycles), so the limit is
never reached. A window that waits for queue room is already lost. As an
example, a window due at ``m = 5000`` and granted when ``m_last`` is 5004 is
measured, and one granted at 5005 is lost.

A pause holds back intervals as well, and they go out at one per sample and
slot after it, so a window that is on time could pass ``bg_xrate`` before an
interval that it overlaps has been sent. After ``sched_en_i`` has been low,
every window is therefore pushed lost until all slots have caught up, which
is the first cycle with ``sched_en_i`` high in which no slot has an armed
interval, a due token or a due advance more than ``CATCH_UP = 128`` samples
past its due index, a window later than ``WINDOW_LATE``, or a commit in
progress (GRANT, ANSWER or APPLY). From then on every interval is sent within
128 samples of its due index, at least 256 samples before its first sample,
while a window that overlaps the interval falls due no earlier than 9
samples before that first sample, since with ``GUARD`` 64 its ``hi`` lies at
most 9 samples past the last input sample of its due beat. A pause short
enough that nothing falls that far behind costs no window. As an example, after a pause of 1,000 samples with 32 slots of 16
pulses at the least spacing, each slot has up to four intervals and its
windows held back, and the windows pushed in the first few tens of samples
after ``SCHED_EN`` is set again are lost.

Memories
--------

The scheduler holds four RAMs, each a ``bg_ram_tp`` (one write and one read
port), which map to the ASAP7 register-file macros as the library section
describes.

.. list-table::
   :header-rows: 1
   :widths: 18 16 24 42

   * - RAM
     - words x bits
     - macros
     - use
   * - settings
     - 32 x 140
     - 4 ``fakeregfile_32x46``
     - written by an accepted APPLY in stage 1, read in stage 0
   * - timing rows
     - 32 x 188
     - 5 ``fakeregfile_32x46``
     - written in stage 7, read in stage 0
   * - tick history
     - 128 x 96
     - 2 ``fakeregfile_128x64``
     - written by every tick, read by a token in stage 1
   * - job queue
     - 128 x 230
     - 4 ``fakeregfile_128x64``
     - the ``bg_fifo`` of ``QUEUE_DEPTH`` entries

A read of a word written in the same cycle returns the old word. For the
history that is the timestamp of the tick 128 samples before the one being
written, which is the word a token that is 127 ticks old needs.

Reset
-----

``rst_ni`` clears every slot to DISABLED with its interval channel disarmed,
empties the pipeline, the queue, the interval FIFO and the update store,
clears the commit handshake, ``seq`` and ``start_seq``, and drops every valid
and error output. The register files holding ``G``, ``R`` and the settings are
not cleared, because the enabling commit writes every field a slot uses, and
neither is the tick history, whose count of ticks since reset is cleared
instead.

Unit tests
----------

The testbench in ``dv/sched`` drives ticks, 250 kHz beats, the host's commit
handshake, group updates and a correlator, and checks every job and interval
against a transaction model written from this section. It also checks that no
job or interval comes before its due beat, how late it comes, that nothing due
is missing after the queue drains, and the error pulses. Every window pushed
more than ``WINDOW_LATE + 2`` beats after its due beat must be lost, and one
pushed at most ``WINDOW_LATE`` beats after it may be lost only for another
reason, since the testbench can count up to two beats between the grant and
the push. After a pause, a window must be lost when it was pushed at least
16 cycles before an interval that was then already more than ``CATCH_UP +
4`` samples overdue, and any window pushed in the first 100 samples after the
pause may be lost, because the testbench does not see the advance and commit
states. Every token written
into the queue is checked against the history rule above, with one tick of
tolerance for the lookup's cycle, which the testbench does not see.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - test
     - what it covers
   * - ``sched_place``
     - window placement with ``FE_DELAY_Q4`` 37, random spacing, tracking
       point, taps, codes, fractions and updates
   * - ``sched_commit``
     - commits at the commit point and at once, settings changes, restarts,
       disables, refusals, broadcast words in random order, answer before or
       after the words
   * - ``sched_update``
     - updates in time, late, missing, two in one group, stale after a
       restart, the ``late`` token bit and pulse count
   * - ``sched_deadline``
     - an update handed over two to five cycles after the tick that makes the
       advance due
   * - ``sched_stress``
     - 32 slots at DIV 32 and 320-sample spacing from one start, a correlator
       taking 160 cycles per window with 300-cycle stalls; no window lost
   * - ``sched_overflow``
     - the same with a long correlator stall: windows marked lost, none
       dropped or duplicated, pulse count equal to the lost windows
   * - ``sched_wrap32``, ``sched_wrap34``
     - groups across the wrap of the low 32 bits of ``n`` and of ``m``
   * - ``sched_reset``
     - reset in mid-traffic with a commit in flight, then a new run
   * - ``sched_lead``
     - starts at exactly ``START_LEAD`` with ``TP`` 255 (no burst), and a start
       3,000 samples in the past (paced catch-up, first token and the windows
       of its group lost)
   * - ``sched_freeze``
     - ``sched_en_i`` low for 600 samples while slots run, so that some tokens
       miss the history and their groups' windows are lost and windows held
       back by more than ``WINDOW_LATE`` are lost; then, with the updates
       stopped, pauses of up to 700 samples, each ended when a slot's window
       has just fallen due while another slot holds two intervals more than
       ``CATCH_UP`` samples overdue, until such an on-time window has been
       pushed (and must be lost)
   * - ``sched_keep``, ``sched_keep_apply``
     - group updates stored while a commit without restart is open, and
       updates handed over around the APPLY event of such a commit or a
       refusal; both are applied by the next advance
   * - ``sched_full``
     - queue-full pulses in a burst of 32 windows that meets the window
       reserve
   * - ``sched_room``
     - a burst of 32 tokens that meets a queue filled to the window reserve;
       tokens wait for room and the queue never overfills
   * - ``sched_history``
     - token timestamps at the bounds of the tick history: eight tokens due
       on consecutive samples while ``sched_en_i`` is low, looked up 124 to
       132 ticks after their ticks, two starts just before and just after the
       first tick after reset, and eight rounds of one token 127 ticks old
       resumed at successive cycles, so that one reads its entry in the cycle
       the next tick overwrites it and must get the old word; every window of
       a group whose token missed is lost, and no other outside the catch-up
       after a pause
