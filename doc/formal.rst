Formal proofs
=============

SymbiYosys proves the scheduler's job queue, the scheduler's admission of
tokens and windows into that queue, the ring writer's pointer logic and the
ring writer as a whole. Each proof puts the unit in a small formal top
together with a checker that holds an independent reference of what the unit
must do. Every input is free, apart from the few environment rules listed
below, and the proof starts in reset and allows another reset in any later
cycle. The checkers are written so that the same properties run in simulation
as concurrent SVA, with random traffic, in both simulators.

``bash dv/formal/run.sh`` runs every proof, or a single one when it is given
its name, and prints ``PASS`` or ``FAIL`` per proof and a count line. A proof
that fails, ends undecided (an induction that does not close, for example) or
runs past its time limit (20 minutes, ``FORMAL_TIMEOUT``) counts as failed.
The files are in ``dv/formal``, and the runs go to ``build/formal/proofs``.

.. list-table::
   :header-rows: 1
   :widths: 16 30 20 34

   * - proof
     - unit and size
     - engine
     - result
   * - ``queue_flop4``
     - ``bg_fifo``, 4 entries in flops, 4-bit payload
     - abc pdr
     - proved, unbounded (about 5 s)
   * - ``queue_flop5``
     - ``bg_fifo``, 5 entries in flops
     - abc pdr
     - proved, unbounded (about 15 s)
   * - ``queue_ram4``
     - ``bg_fifo``, 4 entries, RAM-backed (``FLOP_MAX_DEPTH`` 2)
     - abc pdr
     - proved, unbounded (about 10 s)
   * - ``queue_ram5``
     - ``bg_fifo``, 5 entries, RAM-backed
     - abc pdr
     - proved, unbounded (about 20 s)
   * - ``ring_ptr``
     - ``bg_host_ring_ptr``, 32-bit indices, 4 bursts, ring sizes 1 to 20
     - smtbmc (bitwuzla), k-induction of length 10
     - proved, unbounded (about 20 s; about 40 s with yices)
   * - ``sched_queue4``
     - ``bg_sched_slots`` with 4 slots and ``bg_sched_queue`` of 4 entries,
       token reserve 1, 32-bit indices
     - smtbmc (yices), k-induction of length 10
     - proved, unbounded (about 6 s)
   * - ``sched_queue5``
     - the same with a queue of 5 entries
     - smtbmc (yices), k-induction of length 10
     - proved, unbounded (about 8 s)
   * - ``ring``
     - ``bg_host_ring`` as built: 8-record FIFO, ring sizes 1 to 20, 32-bit
       indices, 4 bursts, 40-bit addresses
     - smtbmc (bitwuzla), k-induction of length 4
     - proved, unbounded (about 70 s)

Job queue
---------

The scheduler's job queue is a ``bg_fifo`` of ``QUEUE_DEPTH`` (128) entries,
RAM-backed. We prove the same module at 4 and 5 entries, once with the words
in flops and once with ``FLOP_MAX_DEPTH`` lowered so that the RAM and the
three-entry prefetch buffer are used. Five entries also checks pointers that
wrap at a depth that is not a power of two. The FIFO never looks at its
payload, so a 4-bit payload stands for the scheduler's entry.

The checker counts the words held and follows two tagged words. The
environment picks any pushed word as A and any later one as B. The checker
records each one's payload and how many words are ahead of it, and lowers that
count with every pop. The properties are:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - property
     - statement
   * - count and flags
     - ``count_o`` equals pushes minus pops and never exceeds the depth;
       ``full_o``, ``empty_o`` and ``in_ready_o`` follow from it, so the
       input refuses only when the queue is full
   * - progress
     - ``out_valid_o`` is high exactly when a word is held, so the word at the
       head leaves in the cycle in which ``out_ready_i`` is high and a word
       pushed into an empty queue is at the output one cycle later
   * - tagged words
     - when A (or B) has no word ahead of it, it is at the output with its own
       payload; while both are held, A is ahead of B; B never leaves before A
   * - stall
     - while the output is valid and not taken, it stays valid with the same
       payload in the next cycle

Because the two tagged words and all other payloads are arbitrary, the tagged
word properties say that every word leaves once, in push order, with the
payload it was pushed with, so nothing is lost or duplicated.

Ring writer pointers
--------------------

The checker keeps its own ``RING_WR``, ``next`` index and stop flag, and a
list of the bursts in flight with the index each was taken at and whether it
is still live. It decides from the host section's rule list what must happen
to the record at the FIFO head and to each response. The proof runs at the
design's 32-bit indices, so the wrap of the free-running indices is covered.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - property
     - statement
   * - head decision
     - take, full drop, error drop and discard are exactly the rule list's
       choice, at most one at a time, and ``pop_o`` is their OR
   * - progress
     - a record at the head waits only while the writer is enabled, not
       stopped, the ring has room, and either four bursts are in flight or
       the burst engine is busy
   * - write index
     - ``RING_WR`` advances by one for each OKAY of a live burst and at no
       other time, and the burst it confirms was taken at index ``RING_WR``
   * - next index
     - ``next`` is ``RING_WR`` plus the live bursts; it returns to ``RING_WR``
       on an error response
   * - in flight
     - at most four bursts are in flight, stale ones included, and
       ``flight_o`` counts them; the logic's stale count matches the list
   * - drop counting
     - each response is either a live OKAY or exactly one response drop, and
       ``err_o`` marks a live error only
   * - no overwrite
     - a record is taken only at an index less than ``2^RING_SIZE`` ahead of
       ``RING_RD``, and ``RING_WR`` and ``next`` are never more than
       ``2^RING_SIZE`` ahead of it

The environment follows the interface specification: ``RING_SIZE`` is 1 to 20
and changes only while the writer is disabled with nothing in flight and
nothing unread, software moves ``RING_RD`` forward and never past
``RING_WR``, and a response comes only for a burst in flight. Four helper
invariants on the shape of the reference list (stale bursts first, live
indices consecutive from ``RING_WR``) and the match of the logic's stale
count let the induction close.

Scheduler admission
-------------------

This proof follows tokens and windows from the arbiter's grant through the
room check to the output of the job queue. It contains the design's
``bg_sched_slots`` (due compares, request gating by the room flags, the
registered requests, the one-event-per-tick gates, the round-robin arbiter,
the busy bits and the event register) and ``bg_sched_queue`` (the count of
words in flight, the free count, the two room flags and the ``bg_fifo``), the
same modules that ``bg_sched`` instantiates. They are sized through their
parameters: 4 slots (8 channels), a queue of 4 or 5 entries with the words in
flops, a token reserve of 1 and the spare of 3. A window is then granted only
from a free count of at least 4 and a token from at least 3, and up to three
grants can meet one reading, so requests collide at both thresholds. The
indices keep their 32 bits.

The event datapath, ``bg_sched_pipe``, is replaced by a pipeline of the
specified latency, which writes back eight cycles after the grant and writes
a word into the queue for each token and window. Its writeback follows the
event table of the scheduler section. A token arms the first window, a
window the next window or the advance, an interval the next interval or
none, and an advance or an APPLY either arms the next group or sends the slot
to GRANT (or DISABLED) with its interval channel disarmed. Which of the two
outcomes is taken, and every due index written, are free. The commit
handshake is modelled as the host runs it: one grant at a time to any
candidate the channels offer, answered in any later cycle. Everything else is
free in every cycle, including the stream indices and ``tick``, ``SCHED_EN``,
the pending bits, the interval room and the consumer's ready. The payload of
a word is its kind, its slot and two free bits.

The checker keeps its own count of the words held and of the tokens and
windows that have passed the event register but are not yet written, which
is how the scheduler section defines the free count. It tags two jobs, A and a
later B, at the event register, as the job-queue proof does, and follows each
by the number of jobs ahead of it in the pipeline and in the queue.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - property
     - statement
   * - reset
     - while ``rst_ni`` is low no event is on the event register, no job is
       offered, and the free count equals the depth
   * - free count
     - the free count equals the depth less the jobs held and in flight, and
       the jobs held and in flight never exceed the depth, so the free count
       never goes below zero or above the depth
   * - room flags
     - the window room is set exactly when at least reserve plus 3 entries
       are free, and the token room when at least 3 are
   * - valid
     - ``job_valid`` is high exactly when a job is held
   * - tagged jobs
     - A (and B) is written into the queue with the kind, slot and payload it
       was issued with, and is at the output with them when no job is ahead
       of it; while both are in flight A is ahead of B; B never leaves before
       A
   * - latency
     - when the consumer is ready in every cycle from A's event register
       cycle on, A leaves the queue no later than ``DEPTH + 7`` cycles after
       that cycle (11 at 4 entries, 12 at 5), that is seven pipeline stages,
       one cycle in the queue and one per job ahead of it

As in the job-queue proof, the arbitrary choice of A, B and the payloads
means that every token and window issued leaves exactly once, in issue order
overall and so in issue order for each slot. A push that met a full queue
would be lost, and the free count and tagged-job properties would fail. The
latency bound was proved as an upper bound; whether it is reached was not
checked.

For the induction the formal top also asserts nine invariants, which read the
design's internals: both flight counts equal the tokens and windows in the
pipeline, the queue's count equals the checker's, the read and write
pointers match the count, each slot is busy exactly while one event of it is
on the event register or in the pipeline, a tagged job in the pipeline sits
in the stage given by its age with the number of jobs behind it that its
wait count says, a tagged job in the queue sits in the entry given by the
read pointer and its jobs ahead, and a tagged job's age plus its jobs ahead
stays within the bound while the consumer is ready. With them the induction
closes in fewer than 10 steps.

Ring writer
-----------

This proof takes ``bg_host_ring`` whole: the register block at 0x300, the
two input registers, the 8-record FIFO, the pointer logic and the burst
engine. It runs the unit as the default build instantiates it, with every
legal ring size, the 32-bit indices and counters and 40-bit addresses. The
helper invariants below keep the induction short, so nothing had to be made
smaller.

The checker sees the unit's ports alone. Its reference keeps the ring
registers and drop counters, the two input registers with the turn between
them, the FIFO fill, ``RING_WR``, ``next``, the stop flag, the bursts in
flight (stale ones first) and the burst engine, all following the host
section's rules. It also holds every record on its way (input registers, FIFO
words oldest first, the record in the burst engine) with the two drop marks
of flags bit 9: the one an overflow drop leaves for the next record into the
FIFO, and the one a counted drop at the head or of a burst in flight, or a
marked record discarded while the writer is off, leaves for the next record
taken. A second, separate monitor watches only the AXI channels:
the bursts accepted on AW and those whose last beat was accepted, neither
answered yet, the beat count of the current burst and the accepted addresses
in order. The properties are:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - property
     - statement
   * - burst presented
     - ``awvalid`` and ``wvalid`` are high exactly while a record taken by
       the reference waits for its AW handshake and its four beats, from the
       cycle after the take, so no burst appears that the rules did not take
   * - burst fields
     - AW carries ``RING_BASE + 32 * (next mod 2^RING_SIZE)`` of the take,
       ID 0, ``awlen`` 3, ``awsize`` 3, INCR, ``awcache`` 4'b0011 and
       ``awprot`` 0; ``wstrb`` is all ones and ``wlast`` is high exactly on
       the fourth beat counted by the monitor
   * - beat data
     - beat ``k`` of a burst carries bits ``[64k+63:64k]`` of the record the
       reference took, with bit 41 set when the record was sent with it or
       a drop mark fell to it
   * - stall
     - AW valid and not ready is followed by AW valid with every field
       unchanged; W valid and not ready by W valid with the same data, strobe
       and last
   * - outstanding
     - bursts accepted on AW and not answered, plus one still waiting on AW,
       are at most four; the same holds on W, counted by last beats
   * - confirm
     - a live OKAY answers the oldest burst, and its AW address is the slot
       of ``RING_WR``; the reference advances ``RING_WR`` on a live OKAY
       alone
   * - register reads
     - every access is answered one cycle later with the reference's value or
       SLVERR: ``RING_WR``, ``RING_RD``, ``RING_STATUS``, the three drop
       counters (clear on write, saturation), base, size, enable and
       threshold, and the refused writes
   * - interrupt causes
     - ``err_o`` is high in the cycle after a live error response,
       ``ovf_o`` after a full or overflow drop, ``thresh_o`` after a cycle
       in which the threshold rule held
   * - reset
     - the record readies and ``bready`` equal ``rst_ni``, and no AW or W is
       valid during reset

The ring writer's main guarantees follow from these. ``RING_WR`` as
software reads it moves only on a live OKAY, for the oldest burst, whose
address was the slot of ``RING_WR`` and whose four beats, carrying the next
record in stream order, the slave had accepted. A record at the head of a full ring is dropped (no burst appears)
and counted in ``RING_FULL_DROP``. After an error response no burst is taken
until a re-arm, ``err_o`` rises, ``RING_STATUS`` shows the stop, and
``RING_ERR_DROP`` counts the failed record, the stale responses and every
record dropped at the head. Because reset is free in every cycle, a reset in
the middle of a burst is covered: AW and W drop at once, ``RING_WR`` reads 0
afterwards, the monitor restarts its beat count, and a burst cut off by the
reset is never confirmed.

The environment is a free AXI slave and free software. The slave's ready
signals and response codes are free. It answers with ID 0 and only for a
burst whose address and last beat it has accepted since the last reset,
because the slave shares the block's reset. Records may arrive on both ports
in any cycle outside reset. Software accesses any register in any cycle, with
these limits: it moves ``RING_RD`` forward and never past ``RING_WR``, it
writes ``RING_SIZE`` only with values up to 20, and it writes
``RING_BASE_LO``, ``RING_BASE_HI`` and ``RING_SIZE`` only while the writer is
enabled (when the write is refused) or with nothing in flight and nothing
unread.

The induction closes with helper invariants. The reference's own shape
(stale bursts first, live addresses at consecutive indices from
``RING_WR``, monitor counts that agree with the engine) is checked in the
checker. The top compares the reference with the design's registers of the
same meaning: ring registers, counters, input registers and turn, FIFO count
and pointers, indices, flight and stale counts, stop flag, engine flags and
beat count, the two marks, and the records in the input registers, in the
FIFO from its read pointer on and in the burst engine.

The proofs on the three-channel RTL
-----------------------------------

Every proof reads the design's own files from ``rtl/``, as its ``.sby`` file
lists them, and sizes them only through their parameters. No proof holds a
copy of a design module. The words that each proof carries are these:

.. list-table::
   :header-rows: 1
   :widths: 18 38 44

   * - proof
     - design modules
     - payload
   * - ``queue_*``
     - ``bg_fifo``, ``bg_ram_tp``
     - a 4-bit word. The job queue's FIFO holds the scheduler's 230-bit
       queue entry, and the FIFO only stores and moves its words
   * - ``sched_queue4``, ``sched_queue5``
     - ``bg_sched_slots``, ``bg_sched_arb``, ``bg_sched_queue``,
       ``bg_fifo``, ``bg_ram_tp``
     - the scheduler's own queue entry (``entry_t`` of ``bg_sched_pkg``,
       230 bits), as ``bg_sched`` gives it to ``bg_sched_queue``, with the
       kind, the slot and two bits of the sequence field driven and the
       rest zero
   * - ``ring_ptr``
     - ``bg_host_ring_ptr``
     - no record, 32-bit indices as ``bg_host_ring`` sets them
   * - ``ring``
     - ``bg_host_ring`` with ``bg_host_ring_ptr``, ``bg_fifo`` and
       ``bg_ram_tp``
     - the 256-bit record ``bg_rec_t`` of ``bg_pkg``, every bit free

Of the files that the ``.sby`` files read, only ``rtl/bg_pkg.sv`` and
``rtl/host/bg_host_pkg.sv`` have changed since release 1.0 (tag ``v1.0``),
and neither change touches what is proved:

* The job descriptor ``bg_job_t`` grew from 390 to 422 bits, because its
  cancel field gained the E channel's amplitude ``amp2``. The job queue does
  not hold ``bg_job_t``. It holds the scheduler's entry, still 230 bits, and
  ``bg_sched`` forms the descriptor at the queue's output with the cancel
  field zero, which the cross-rate unit fills in later. So the admission
  proof already runs on the entry that the design queues.
* The group record's flags gained bit 10 (adaptive weights) and bit 11
  (fallback) in place of two reserved bits, so the record stays 256 bits and
  its flags 16. The ring writer sets only bit 41 (flags bit 9, dropped
  before) and carries every other bit through. The ring proof drives every
  record bit freely and checks each beat against the record taken, so the
  two new flags are covered like any other bit.
* The host's internal bus gained the target ``TGT_NULL`` in the same 3-bit
  field. The ring writer answers ``TGT_RING`` alone, and the proof drives
  the target freely, so accesses to the nulling page are among those it
  must ignore.

No harness fixes a width that the package no longer has, so no harness was
changed. We ran every proof again on commit aa8f579 (the three-channel RTL)
through the runner, as ``make test`` runs the formal suite in CI, with
``make test ONLY='^(queue_(flop|ram)[45]|ring_ptr|sched_queue[45]|ring)$'
JOBS=2`` (Yosys 0.69, Bitwuzla 0.8.2, Yices 2.7.0). All eight were proved,
2.0 core-minutes in all, with these CPU times from the runner's lines:

.. list-table::
   :header-rows: 1
   :widths: 30 20 30 20

   * - proof
     - CPU
     - proof
     - CPU
   * - ``queue_flop4``
     - 3 s
     - ``ring_ptr``
     - 14 s
   * - ``queue_flop5``
     - 6 s
     - ``sched_queue4``
     - 4 s
   * - ``queue_ram4``
     - 5 s
     - ``sched_queue5``
     - 4 s
   * - ``queue_ram5``
     - 15 s
     - ``ring``
     - 68 s

The eight simulations of the same tops (``make test
ONLY='^(queue_(flop|ram)[45]|ring_ptr|sched_queue[45]|ring)_sim$' JOBS=2``)
passed on the same commit, 0.1 core-minutes in all.

After that run the files the proofs read changed again before the release,
in ways that leave what is proved as it was. ``bg_pkg.sv`` was reformatted
and gained three nulling constants, ``bg_sched_pkg.sv`` gained a deeper tick
history, which lives in ``bg_sched_pipe`` and so outside the proofs, and the
assertions of ``bg_sched_arb``, ``bg_sched_queue``, ``bg_sched_slots``,
``bg_host_ring`` and ``bg_host_ring_ptr`` gained failure messages. The queue
entry stays 230 bits and the record 256. All eight proofs and their
simulations ran again in the formal suite of the clean-clone
``bash .ci/run`` of the release's RTL and passed; the proofs took 3 s to 16 s
of CPU each and ``ring`` 74 s, on a machine busy with other runs.

What is not proved
------------------

* The job queue is proved at 4 and 5 entries, not at 128. Its RAM is the
  behavioural array of ``bg_ram_tp``; the macro tiling used above 4,096 bits
  is not in the proof.
* Where the host section leaves a detail of the ring writer open, its
  checker takes one reading, and the design agrees with it. The group-record
  port wins the first tie of the input registers after reset. The burst
  engine presents AW and W from the cycle after the take without gaps, and
  is free again in the cycle after its AW handshake and last beat. An error
  response in the cycle of a re-arm leaves the writer stopped. ``err_o``,
  ``ovf_o`` and ``thresh_o`` follow their cause by one cycle.
* Two refused writes are left out by the software limits: a ``RING_SIZE``
  above 20, and a ``RING_SIZE`` of 0 while the writer is off with records in
  flight or unread. The refusal of a size of 0 is proved only while the
  writer is on or idle.
* Software that writes ``RING_RD`` backwards or past ``RING_WR``, or changes
  ``RING_SIZE`` (or, for the whole writer, ``RING_BASE``) with records unread
  or in flight, is outside the proofs. So is a slave that answers a burst
  from before a reset.
* The scheduler admission proof does not contain the event datapath
  (``bg_sched_pipe``), the update store, the commit unit, the stream
  registers, the interval queue or the error pulses. It takes the pipeline's
  latency and the writeback rules from the specification, not from
  ``bg_sched_pipe``, and leaves the interval room free.
* The admission is proved at 4 slots and 4 or 5 entries, with the words in
  flops, not at 32 slots and 128 RAM-backed entries. The RAM-backed FIFO is
  proved on its own in ``queue_ram4`` and ``queue_ram5``.
* How long a due token or window waits for its grant is not proved, because
  it depends on the other slots and on the room.

Simulation of the same properties
---------------------------------

Each proof has a testbench (``tb_queue_*``, ``tb_ring_ptr``, ``tb_ring``,
``tb_sched_queue*``) that drives the same formal top with random traffic on
fixed seeds and runs the checker's properties as concurrent SVA, with the
environment rules as assertions on the stimulus. The queue testbenches also
compare every popped word with a plain queue, and the ring pointer testbench
requires a minimum number of takes, OKAYs, response drops, full and error
drops, discards, waits at four bursts in flight and re-arms.
``tb_ring`` runs the whole writer at the design's FIFO depth
of 8 and ring sizes 1 to 4 for 500,000 cycles, with phases of AW and W
backpressure, error responses, software that reads at changing rates and a
reset in the middle of a burst every 9,000 cycles or so. It requires a
minimum number of takes, OKAYs, error and stale responses, full, overflow and
error drops, discards, re-arms, waits at four bursts in flight, AW and W
stalls, ``RING_WR`` reads and resets in mid-burst.
The scheduler admission testbenches also run the nine induction
invariants and the design's own assertions, compare every job leaving the
queue with a plain queue of the jobs issued, and require at least 5,000
tokens, 5,000 windows, 1,000 tagged pairs, 1,000 runs of three tokens or
windows issued in three cycles and 1,000 cycles in which only the window room
is low. Index wrap at 2^32 is not reached in simulation.
