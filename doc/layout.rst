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
halfway between two tracks of that layer. The time base, the correlator and
the scheduler get a 15 um halo, and the tracking unit 20 um. The time base
packs four macros and 2,522 port bits into a die of 80 um, and the
correlator's macros sit in a corner of its die. With 10 um the router left 652
violations at the time base's pin edges, 3 at the correlator's, 12 at the
tracking unit's accumulator macros and 3 at a register file of the
scheduler's queue, one of them a short to a strap. With its slot memories in a module of their own, the tracking unit's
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
laid out on with ``make equiv-pnr UNIT=<unit> EQUIV_BUDGET=1800`` (2400 for
``bg_track``, the default 600 for ``bg_notch`` at ``4aad90f``) and two threads, one or two proofs at a time beside the layout
runs on the shared machine. The time is the checker's own wall time, without
the reference:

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
     - ``4aad90f``
     - 0
     - EQUIVALENT (exit 0)
     - 77
   * - ``bg_sched``
     - ``f95a459``
     - 15
     - EQUIVALENT (exit 0)
     - 26
   * - ``bg_xrate``
     - ``ea863b5``
     - 0
     - EQUIVALENT (exit 0)
     - 162
   * - ``bg_null``
     - ``f95a459``
     - 0
     - EQUIVALENT (exit 0)
     - 23
   * - ``bg_corr``
     - ``1379739``
     - 5
     - EQUIVALENT (exit 0)
     - 108
   * - ``bg_acq``
     - ``2b60a1f``
     - 36
     - EQUIVALENT (exit 0)
     - 65
   * - ``bg_track``
     - ``2b60a1f``
     - 29
     - EQUIVALENT (exit 0)
     - 147
   * - ``bg_ppm``
     - ``1379739``
     - 0
     - EQUIVALENT (exit 0)
     - 90
   * - ``bg_ecd``
     - ``f95a459``
     - 0
     - EQUIVALENT (exit 0)
     - 28
   * - ``bg_host``
     - ``1379739``
     - 9
     - EQUIVALENT (exit 0)
     - 15

A copy of the routed ``bg_null`` netlist below with one AND2 cell turned into
an OR2 ended as NOT-EQUIVALENT (exit 1) in 98 s, with a difference at
``mat_valid_o``, so the job does read the routed netlist.

Results
-------

Every unit was laid out with ``make pnr UNIT=<unit> PNR_CORES=3``, one or two
runs at a time on the shared machine. The RTL column names the commit each
layout was synthesized from. ``bg_notch`` (with the stack correction of its
delay report) and ``bg_xrate`` (with the order of each pair of slots and the
held cancel limit on the cancelled power) were laid out again on ``4aad90f``
and ``ea863b5``, ``bg_xrate`` with four cores,
and each other unit's RTL is the same at ``f95a459``. The settings are those of ``syn/pnr`` at commit ``56cdf63``. The
layouts run before that commit had the same settings, since its only change is
the scheduler's halo, so each row can be run again on them.

Every unit meets every target: every net is routed, the router left no
violation, no setup or hold slack is negative at either corner, so every total
negative slack is 0, and every port bit but the clock has its own minimum and
maximum delay. The scheduler reached this at the second attempt, after the
first left 3 violations at its queue's register file with a 10 um halo (see
RAM macros).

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
     - ``4aad90f``
     - 70,333
     - 0
     - 9,458
     - 50.4
     - 239.0 / 1,508.7
     - 49.6 / 6.4
     - 0
     - 0
     - 3.1
   * - ``bg_sched``
     - ``f95a459``
     - 67,530
     - 15
     - 12,186
     - 50.1
     - 321.0 / 1,358.8
     - 32.5 / 5.1
     - 0
     - 0
     - 2.1
   * - ``bg_xrate``
     - ``ea863b5``
     - 277,933
     - 0
     - 38,345
     - 51.6
     - 398.1 / 942.3
     - 43.2 / 4.7
     - 0
     - 0
     - 5.6
   * - ``bg_null``
     - ``f95a459``
     - 51,811
     - 0
     - 7,014
     - 50.3
     - 371.6 / 1,273.9
     - 24.9 / 7.0
     - 0
     - 0
     - 1.4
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
   * - ``bg_acq``
     - ``2b60a1f``
     - 95,007
     - 36
     - 27,256
     - 49.6
     - 80.7 / 567.5
     - 43.4 / 0.6
     - 0
     - 0
     - 5.4
   * - ``bg_track``
     - ``2b60a1f``
     - 327,982
     - 29
     - 44,062
     - 56.9
     - 25.7 / 661.6
     - 48.8 / 12.5
     - 0
     - 0
     - 6.9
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
   * - ``bg_ecd``
     - ``f95a459``
     - 67,690
     - 0
     - 8,993
     - 50.3
     - 251.4 / 1,636.9
     - 29.0 / 7.0
     - 0
     - 0
     - 1.5
   * - ``bg_host``
     - ``1379739``
     - 62,839
     - 9
     - 9,647
     - 57.6
     - 230.8 / 572.8
     - 31.1 / 6.7
     - 0
     - 0
     - 1.6

The thinnest margins that are met are the acquisition's hold at the fast
corner (0.6 ps, at the write data of a fold buffer macro), where the repairs
aim at zero, and the tracking unit's setup at the slow corner (25.7 ps).

The hold figures include the output ports, whose check requires 125 ps. A
timing run of OpenSTA on each routed netlist and its extracted parasitics at
the fast corner, outside ``make pnr``, gave the earliest output change of each
unit before the two new layouts (not run on those). The earliest of all is 138.9 ps in ``bg_tbase`` (``sample_o[134]``,
straight from a register), and the others range from 147.5 ps (``bg_xrate``)
to 281.1 ps (``bg_track``).
