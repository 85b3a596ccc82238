Layout
======

The block is laid out unit by unit on ASAP7, because the whole top (578,312
cells after ``make synth`` before the third channel was added) is far past what
one run of the flow can take on our machines. Each of the twelve units goes
through synthesis at the slow corner and then the stock OpenROAD flow scripts,
whole and flat, with its RAM macros placed. The layout build folds the
acquisition over 1,024 samples instead of 16,384 (``BG_BUILD_PNR`` selects
``BG_CFG_PNR`` in ``bg_pkg``), so the acquisition's fold buffer needs a few
macros rather than hundreds. Every other unit is the same as in the default
build.

Running it
----------

``make pnr`` lays out every unit, one after the other, and then prints the
table of figures. ``make pnr UNIT=bg_fe`` takes one unit, and ``UNIT`` may list
several. ``PNR_CORES`` sets the cores of each run (3 by default). Each unit has
its own folder ``build/pnr/<unit>``, with the synthesized netlist in ``synth/``
and the flow's logs, reports and results in ``flow/``. ``make pnr-report``
prints the table again from the reports there. Both judge each unit and fail
it, with a line naming the miss, if any of these holds:

- the worst setup or hold slack is negative at the slow or the fast corner,
- the router left a violation,
- a signal net with two or more pins has no wire,
- a port bit other than the clock lacks either its minimum or its maximum
  delay in the final SDC,
- a report or a figure in it is missing or cannot be read.

``make equiv-pnr`` proves every routed netlist equal to its RTL (see below).
The tools that run each step are listed in ``tools/README.rst``.

One set of files serves every unit:

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``syn/pnr/config.mk``
     - flow settings, with ``UNIT`` naming the design
   * - ``syn/pnr/bg_unit.sdc``
     - the unit's clock and port timing
   * - ``syn/pnr/macro_align.tcl``
     - shifts each placed macro so its pins sit between two tracks of the
       layer above
   * - ``syn/pnr/reset_timing.tcl``
     - times the reset from the clock tree step on
   * - ``syn/pnr/final_figures.tcl``
     - writes slack by corner and the count of unrouted nets
   * - ``syn/pnr/report.py``
     - prints one row of figures per unit and fails a unit that misses a
       target

Timing
------

Every unit runs at 320 MHz (3,125 ps) and is timed at the slow (WC) and the
fast (BC) corner. Each port gets the share of the period that we budget for
the neighbouring unit or the top's wires, on the assumption that the units
meet at registers. A neighbour's
register and output logic take at most 30 % of the period before an input, and
its input logic and setup at most 30 % after an output. The earliest change at
an input comes from the neighbour's register alone, clocked no earlier than
the shortest clock tree (about 100 ps at the fast corner) plus its clock-to-Q
(125 ps in all). Each output must keep that promise, since it is some other
unit's input. The hold check at an output port requires the data to arrive
no earlier than the hold uncertainty minus the port's minimum delay after the
edge, so with 30 ps of uncertainty the minimum output delay is -95 ps, and
the check holds every output until 125 ps after the edge. A unit whose
outputs meet hold therefore never changes an input of its neighbours earlier
than their own hold repair has assumed.

The reset comes from the top's synchronizer. Until placement has buffered it,
it drives thousands of register pins from one net, so the SDC leaves it out of
timing, and the clock tree step times its recovery and removal from then on
(40 % of the period at the latest, 125 ps at the earliest). The SDC has no
other exception.

The flow's timing repairs aim for zero slack, except in the tracking unit and
the host, where they keep 100 ps of setup and 10 ps of hold slack in hand
(``SETUP_SLACK_MARGIN`` and ``HOLD_SLACK_MARGIN``). Without the margins the
tracking unit met setup by 43 ps after global routing on a path from ``glb_i``
into the delay register of its notch stage, and then failed it by 35 ps at the
slow corner after detailed routing, because the routed clock tree reached that
register 79 ps earlier than the estimate. Its hold at the fast corner also
ended 3.5 ps short, and the host's 2.8 ps short, at the write data of RAM
macros. With 10 ps the tracking unit of release 1.1 still ended 0.9 ps short
of hold at the fast corner, at write data pins of its accumulator macros, so
since then its hold repair keeps 25 ps.

RAM macros
----------

The RAM wrapper's macros come from the platform's fakeram and fakeregfile
views, and only those that the unit's netlist uses are read. The register-file
macros have their signal pins on the left edge, one every three tracks, and the
pins end next to the macro's own power straps. In our runs, wires that reached
such a pin through a via from the layer above ran into a strap, and the router
did not repair them. We therefore keep a 10 um halo around each macro and shift
every macro after placement, by less than one track, so that its pins fall
halfway between two tracks of that layer. The time base and the correlator get
a 15 um halo, and the tracking unit 20 um. The time base packs four macros and
2,522 port bits into a die of 80 um, and the correlator's macros sit in a
corner of its die. With 10 um the router left 652 violations at the time base's
pin edges, 3 at the correlator's and 12 at the tracking unit's accumulator
macros. With its slot memories in a module of their own, the tracking unit's
macros were placed again, and with 15 um the router left 8 violations next to
an accumulator macro, 2 of them shorts to a strap.

The host has 6,218 port bits, mostly its views of the other units' registers,
which is more than every second track along its edge can take, so its pins
may use every track.

Equivalence
-----------

``make equiv-pnr`` proves each unit's routed netlist (without fill and tap
cells) equal to the RTL of the layout build. The reference and the job are the
same as those of ``make equiv-synth``, and the inner stages of the layout
synthesis guide the checker. Only a proof counts: a difference or a run
without an answer fails.

Each routed netlist of the results below was proved equal to the RTL it was
laid out on with ``make equiv-pnr UNIT=<unit> EQUIV_BUDGET=1800`` and two
threads, beside a layout run on the shared machine. The time is the checker's
own wall time, without the reference:

.. list-table::
   :header-rows: 1

   * - unit
     - RTL of the layout
     - macros compared at their pins
     - verdict
     - time (s)
   * - ``bg_tbase``
     - ``1379739``
     - 4
     - EQUIVALENT (exit 0)
     - 4
   * - ``bg_fe``
     - ``1379739``
     - 2
     - EQUIVALENT (exit 0)
     - 59
   * - ``bg_notch``
     - ``1379739``
     - 0
     - EQUIVALENT (exit 0)
     - 77
   * - ``bg_corr``
     - ``1379739``
     - 5
     - EQUIVALENT (exit 0)
     - 108
   * - ``bg_ppm``
     - ``1379739``
     - 0
     - EQUIVALENT (exit 0)
     - 90

A copy of release 1.1's routed ``bg_null`` netlist with one AND2 cell turned into an OR2
ended as NOT-EQUIVALENT (exit 1) in 22 s, so the job does read the routed
netlist.

Results
-------

The units below were laid out with ``make pnr UNIT=<unit> PNR_CORES=3``, one
or two runs at a time on the shared machine, with the settings of ``syn/pnr``
at commit ``817765e``, where outputs are held to 125 ps. The RTL column names
the commit each layout was synthesized from. Each of them meets every target:
every net is routed, the router left no violation, no setup or hold slack is
negative at either corner, so every total negative slack is 0, and every port
bit but the clock has its own minimum and maximum delay.

Cells are standard cells after the flow's repairs, tap cells included and fill
cells left out. Area counts cells and macros. The slack columns give the worst
slack in picoseconds at the slow (WC) and the fast (BC) corner. The reset's
recovery and removal checks are part of the setup and hold figures. The time
is wall time for synthesis and the whole flow.

.. list-table::
   :header-rows: 1

   * - unit
     - RTL
     - cells
     - macros
     - area (um^2)
     - utilization (%)
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - router violations
     - unrouted nets
     - time (min)
   * - ``bg_tbase``
     - ``1379739``
     - 15,301
     - 4
     - 3,169
     - 51.2
     - 256.9 / 1,256.8
     - 24.5 / 4.7
     - 0
     - 0
     - 1.2
   * - ``bg_fe``
     - ``1379739``
     - 39,965
     - 2
     - 6,560
     - 48.8
     - 752.0 / 1,054.3
     - 52.8 / 8.7
     - 0
     - 0
     - 1.2
   * - ``bg_notch``
     - ``1379739``
     - 60,899
     - 0
     - 8,454
     - 51.8
     - 278.1 / 1,560.5
     - 44.0 / 5.0
     - 0
     - 0
     - 1.6
   * - ``bg_corr``
     - ``1379739``
     - 164,648
     - 5
     - 26,281
     - 51.2
     - 510.8 / 1,328.0
     - 26.9 / 6.6
     - 0
     - 0
     - 8.6
   * - ``bg_ppm``
     - ``1379739``
     - 29,205
     - 0
     - 3,809
     - 50.5
     - 617.1 / 1,728.9
     - 21.2 / 3.6
     - 0
     - 0
     - 2.3

The hold figures include the output ports, whose check requires 125 ps. A
timing run of OpenSTA on each routed netlist and its extracted parasitics at
the fast corner, outside ``make pnr``, gave the earliest output change as
138.9 ps in ``bg_tbase`` (``sample_o[134]``, straight from a register), 148.8
ps in ``bg_ppm``, 166.7 ps in ``bg_notch``, 192.7 ps in ``bg_fe`` and 273.5 ps
in ``bg_corr``. The correlator needed no hold repair at its outputs, so its
layout came out the same as release 1.1's.

Release 1.1 layout
------------------

The other seven units keep the layout of release 1.1 until they are laid out
on the RTL of this release. That layout held each output only to 20 ps after
the edge (a minimum output delay of 10 ps with 30 ps of uncertainty), so it
does not show that the outputs keep the 125 ps that the inputs assume. Its
records follow, those of the five units above included.

Equivalence
~~~~~~~~~~~

The routed netlists of the results below were proved equal to the release RTL
of commit ``0b1e639``, each macro compared at its pins. Each unit's folder for
that run held a file list of that commit's RTL, the routed netlist and the
stages of its layout synthesis, and ``make equiv-pnr EQUIV_BUDGET=1800`` ran
with ``PNR_DIR`` pointing at those folders, one unit after the other with two
threads. It took 6 min 39 s (12.3 CPU minutes) for the ten units laid out
earlier and 45 s (1.4 CPU minutes) for the time base and the scheduler, on the
shared machine. Each time covers the reference and the proof:

.. list-table::
   :header-rows: 1

   * - unit
     - RTL of the layout
     - macros compared at their pins
     - verdict
     - time (s)
   * - ``bg_tbase``
     - ``0b1e639``
     - 4
     - EQUIVALENT (exit 0)
     - 3
   * - ``bg_fe``
     - ``aa8f579``
     - 2
     - EQUIVALENT (exit 0)
     - 51
   * - ``bg_notch``
     - ``aa8f579``
     - 0
     - EQUIVALENT (exit 0)
     - 37
   * - ``bg_sched``
     - ``0b1e639``
     - 13
     - EQUIVALENT (exit 0)
     - 42
   * - ``bg_xrate``
     - ``aa8f579``
     - 0
     - EQUIVALENT (exit 0)
     - 39
   * - ``bg_null``
     - ``aa8f579``
     - 2
     - EQUIVALENT (exit 0)
     - 5
   * - ``bg_corr``
     - ``aa8f579``
     - 5
     - EQUIVALENT (exit 0)
     - 71
   * - ``bg_acq``
     - ``aa8f579``
     - 36
     - EQUIVALENT (exit 0)
     - 38
   * - ``bg_track``
     - ``6f422f1``
     - 29
     - EQUIVALENT (exit 0)
     - 98
   * - ``bg_ppm``
     - ``aa8f579``
     - 0
     - EQUIVALENT (exit 0)
     - 26
   * - ``bg_ecd``
     - ``aa8f579``
     - 0
     - EQUIVALENT (exit 0)
     - 19
   * - ``bg_host``
     - ``62a57ba``
     - 9
     - EQUIVALENT (exit 0)
     - 15

Each netlist of the results was also proved equal to the RTL it was laid out on
(the host's and the tracking unit's with the same job, the time base's and the
scheduler's by the run above). The twelve netlists of the first run were proved
against ``aa8f579`` with ``make equiv-pnr EQUIV_BUDGET=1800`` in 6 min 8 s and
8.1 CPU minutes for eleven units, and in 1 min 35 s for the second layout of
``bg_track`` on that RTL.

A proof of those netlists against the RTL of commit ``3071c4b`` found eleven
units equal and the host different, at ``s_axil_rdata[0]`` after 21 cycles.
That commit sets the VERSION register to 0x00010001. The same host netlist
proved equal to that RTL with the old VERSION value put back, so the new value
was the only change of logic, and the host was laid out again.

Figures
~~~~~~~

Every unit of release 1.1 has been laid out with ``make pnr PNR_CORES=4``. The
layout started on the RTL of commit ``aa8f579``, where the RTL freeze began,
and eight units keep that layout. Four units changed their logic after it and
were laid out again: the host for its VERSION value, the tracking unit for its
split into modules (which also gives one more register a reset value), and the
time base and the scheduler for their fixes of the strobe spacing and the tick
history. The RTL column names the commit each layout was synthesized from. The
settings are those of ``syn/pnr`` at commit ``0a54f9e``, which differ from
those of ``aa8f579`` only for the tracking unit and the host (their slack
margins and the tracking unit's halo), so each row can be run again on them.

Eleven units meet every target: every net is routed, the router left no
violation, no setup or hold slack is negative at either corner, so every total
negative slack is 0, and every port bit but the clock has its own minimum and
maximum delay. ``bg_track`` misses one, with hold at the fast corner 0.9 ps
short at worst and 1.6 ps in total, at three write data pins of its accumulator
macros, where the flow had kept 10 ps in hand before detailed routing. That is
its best figure after two attempts on the split RTL (below). The reset's
recovery and removal checks are part of the setup and hold figures, since the
exception on the reset is taken off at the clock tree step.

Cells are standard cells after the flow's repairs, tap cells included and fill
cells left out. Area counts cells and macros. The slack columns give the worst
slack in picoseconds at the slow (WC) and the fast (BC) corner. The time is
wall time for synthesis and the whole flow, and the CPU column adds up the
flow's steps from the floorplan on (the synthesis step does not report its CPU
time). The machine was shared with other jobs throughout.

.. list-table::
   :header-rows: 1

   * - unit
     - RTL
     - cells
     - macros
     - area (um^2)
     - utilization (%)
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - router violations
     - unrouted nets
     - time (min)
     - flow CPU (min)
   * - ``bg_tbase``
     - ``0b1e639``
     - 15,297
     - 4
     - 3,174
     - 51.2
     - 246 / 1,252
     - 37.1 / 4.8
     - 0
     - 0
     - 1.2
     - 1.9
   * - ``bg_fe``
     - ``aa8f579``
     - 39,964
     - 2
     - 6,560
     - 48.8
     - 752 / 1,097
     - 52.6 / 8.6
     - 0
     - 0
     - 3.0
     - 2.1
   * - ``bg_notch``
     - ``aa8f579``
     - 61,453
     - 0
     - 8,315
     - 51.5
     - 339 / 1,463
     - 46.1 / 5.7
     - 0
     - 0
     - 4.2
     - 2.5
   * - ``bg_sched``
     - ``0b1e639``
     - 134,013
     - 13
     - 20,091
     - 52.7
     - 337 / 1,342
     - 37.4 / 1.4
     - 0
     - 0
     - 2.4
     - 5.2
   * - ``bg_xrate``
     - ``aa8f579``
     - 117,867
     - 0
     - 15,983
     - 51.4
     - 236 / 950
     - 34.4 / 6.4
     - 0
     - 0
     - 6.8
     - 4.5
   * - ``bg_null``
     - ``aa8f579``
     - 24,260
     - 2
     - 3,600
     - 51.6
     - 351 / 1,551
     - 51.2 / 6.8
     - 0
     - 0
     - 1.7
     - 0.9
   * - ``bg_corr``
     - ``aa8f579``
     - 164,648
     - 5
     - 26,281
     - 51.2
     - 511 / 1,328
     - 26.9 / 6.6
     - 0
     - 0
     - 9.6
     - 7.6
   * - ``bg_acq``
     - ``aa8f579``
     - 94,966
     - 36
     - 27,186
     - 49.8
     - 59 / 540
     - 47.3 / 5.1
     - 0
     - 0
     - 3.3
     - 2.8
   * - ``bg_track``
     - ``6f422f1``
     - 278,783
     - 29
     - 38,677
     - 53.8
     - 110 / 692
     - 17.7 / **-0.9**
     - 0
     - 0
     - 4.5
     - 10.5
   * - ``bg_ppm``
     - ``aa8f579``
     - 29,177
     - 0
     - 3,809
     - 50.5
     - 618 / 1,747
     - 28.9 / 3.6
     - 0
     - 0
     - 0.8
     - 0.9
   * - ``bg_ecd``
     - ``aa8f579``
     - 63,662
     - 0
     - 8,532
     - 49.9
     - 226 / 1,645
     - 30.1 / 6.0
     - 0
     - 0
     - 1.6
     - 1.7
   * - ``bg_host``
     - ``62a57ba``
     - 64,280
     - 9
     - 9,729
     - 58.1
     - 363 / 614
     - 26.9 / 7.4
     - 0
     - 0
     - 1.2
     - 2.2

The first run laid out all twelve units on the RTL and settings of ``aa8f579``
one after the other in 49 minutes (one-minute load averages from 4 to 28 on the
eight cores when sampled). Eleven units met every target there. The table below
lists every other layout of this release, in order.

.. list-table::
   :header-rows: 1

   * - unit
     - RTL
     - settings
     - result
   * - ``bg_track``
     - ``aa8f579``
     - ``aa8f579``
     - setup -34.6 ps (WC), hold -3.5 ps at worst and -60.3 ps in total (BC); 279,386 cells; 7.0 min
   * - ``bg_track``
     - ``aa8f579``
     - ``204e94b`` (margins)
     - every target met: setup 30 / 667 ps, hold 37.8 / 1.9 ps; 282,707 cells; 8.9 min
   * - ``bg_host``
     - ``3071c4b``
     - ``204e94b``
     - hold -2.8 ps at one macro data pin (BC), every other target met; 1.4 min
   * - ``bg_host``
     - ``62a57ba``
     - ``fef1f08`` (margins)
     - every target met (row above)
   * - ``bg_track``
     - ``6f422f1``
     - ``fef1f08``
     - 8 router violations next to an accumulator macro, 2 of them shorts to a strap; the flow stopped at its final report, whose extraction refuses shorts; 3.8 min
   * - ``bg_track``
     - ``6f422f1``
     - ``0a54f9e`` (20 um halo)
     - every net routed, no router violation, hold -0.9 ps (BC) (row above)
   * - ``bg_tbase``, ``bg_sched``
     - ``0b1e639``
     - ``0a54f9e``
     - every target met (rows above)

The thinnest margins that are met are the scheduler's and the time base's hold
at the fast corner (1.4 ps and 4.8 ps), where the repairs aim at zero, and the
acquisition's setup at the slow corner (59 ps).

Since release 1.1
^^^^^^^^^^^^^^^^^

The third attempt at the tracking unit's hold kept 25 ps of hold slack in
hand in its repairs (the settings' only change) and was run twice with
``make pnr UNIT=bg_track``, on a machine shared with other jobs:

.. list-table::
   :header-rows: 1

   * - RTL
     - cells
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - result
   * - ``6f7452b`` (release 1.1), 2 cores
     - 304,327
     - 92.9 / 680.3
     - 40.6 / 7.9
     - every target met, no router violation, 4,010 port bits with minimum
       and maximum delays; 26.8 min
   * - the RTL with nulling before lock (the tracking unit of this landing),
       3 cores
     - 327,982
     - 25.7 / 661.6
     - 48.8 / 12.5
     - every target met, no router violation, 4,027 port bits with minimum
       and maximum delays; 21.3 min

``make equiv-pnr UNIT=bg_track EQUIV_BUDGET=2400`` proved the second routed
netlist equal to its RTL. On the first one the proof ran out of its default
600 s budget on the loaded machine (INCONCLUSIVE, not a pass) and was not run
again, because that RTL has since changed. The other units have not been laid
out again since release 1.1, though the RTL of several changed (the
scheduler's tick history, the notch guard band, the ECD shift, the host's
registers and the read of the acquisition, time base, front end, correlator,
cross-rate and data-pulse units).
