Layout
======

The block is laid out unit by unit on ASAP7, because the whole top (578,312
cells after ``make synth``) is far past what one run of the flow can take
on our machines. Each of the eleven units goes through synthesis at the slow
corner and then the stock OpenROAD flow scripts, whole and flat, with its RAM
macros placed. The layout build folds the acquisition over 1,024 samples
instead of 16,384 (``BG_BUILD_PNR`` selects ``BG_CFG_PNR`` in ``bg_pkg``), so
the acquisition's fold buffer needs a few macros rather than hundreds. Every
other unit is the same as in the default build.

Running it
----------

``make pnr`` lays out every unit, one after the other, and then prints the
table of figures. ``make pnr UNIT=bg_fe`` takes one unit, and ``UNIT`` may list
several. ``PNR_CORES`` sets the cores of each run (3 by default). Each unit
has its own folder ``build/pnr/<unit>``, with the synthesized netlist in
``synth/`` and the flow's logs, reports and results in ``flow/``.
``make pnr-report`` prints the table again from the reports there, and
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
     - prints one row of figures per unit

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
(125 ps in all). At an output the neighbour, on the same balanced tree, only
needs its hold time (10 ps).

The reset comes from the top's synchronizer. Until placement has buffered it,
it drives thousands of register pins from one net, so the SDC leaves it out of
timing, and the clock tree step times its recovery and removal from then on
(40 % of the period at the latest, 125 ps at the earliest).

RAM macros
----------

The RAM wrapper's macros come from the platform's fakeram and fakeregfile
views, and only those that the unit's netlist uses are read. The register-file
macros have their signal pins on the left edge, one every three tracks, and
the pins end next to the macro's own power straps. In our runs, wires that
reached such a pin through a via from the layer above ran into a strap, and
the router did not repair them. We therefore keep a 10 um halo around each macro and shift
every macro after placement, by less than one track, so that its pins fall
halfway between two tracks of that layer. The time base, the correlator and
the tracking unit get a 15 um halo. The time base packs four macros and 2,165 ports into a die
of 80 um, and the correlator's macros sit in a corner of its die. With 10 um
the router left 652 violations at the time base's pin edges, 3 at the
correlator's and 12 at the tracking unit's accumulator macros.

The host has 5,044 ports, mostly its views of the other units' registers,
which is more than every second track along its edge can take, so its pins
may use every track.

Equivalence
-----------

``make equiv-pnr`` proves each unit's routed netlist (without fill and tap
cells) equal to the RTL of the layout build. The reference and the job are the
same as those of ``make equiv-synth``, and the inner stages of the layout
synthesis guide the checker. Only a proof counts: a difference or a run
without an answer fails.

On the routed netlists of the run in the results below, ``make equiv-pnr``
proved all eleven units equal to their RTL, each macro compared at its pins.
It ran one unit after the other with two threads and took 15 minutes
(12.6 CPU minutes), from 14 s for ``bg_tbase`` to 199 s for ``bg_corr``.

The RTL read for the release then changed assertions, names and formatting
without a change of logic. ``make equiv-pnr EQUIV_BUDGET=3000`` was run again
on the same routed netlists against the release RTL and proved all eleven
units equal. ``make pnr PNR_CORES=8`` was then run once more on the release
RTL, on an otherwise idle machine, and gave the same figures in every column
of the table below in 12.7 minutes (35.8 CPU minutes, each unit between 40 s
and 111 s). ``make equiv-pnr`` proved those routed netlists equal to the
release RTL too (11 of 11, 4 minutes with four threads).

Results
-------

The figures below come from one run of ``make pnr PNR_CORES=2`` on commit
``424faca``, with every unit laid out on the settings above. The run took
45 minutes on a machine that other jobs shared (load averages of 13 to 29 on
its eight cores when sampled). Every unit met every target: every net is routed, the router
left no violation, and no setup or hold slack is negative at either corner,
so every total negative slack is 0. The reset's recovery and removal checks
are part of the setup and hold figures, since the exception on the reset is
taken off at the clock tree step.

Cells are standard cells after the flow's repairs, tap cells included and fill
cells left out. Area counts cells and macros. The slack columns give the worst
slack in picoseconds at the slow (WC) and the fast (BC) corner. The time is
wall time for synthesis and the whole flow, and the CPU column adds up the
flow's steps from the floorplan on (the synthesis step does not report its CPU
time).

.. list-table::
   :header-rows: 1

   * - unit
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
     - 15,202
     - 4
     - 3,154
     - 51.3
     - 181 / 1,207
     - 42.8 / 5.5
     - 0
     - 0
     - 1.1
     - 0.8
   * - ``bg_fe``
     - 28,752
     - 2
     - 4,787
     - 48.9
     - 824 / 1,098
     - 47.2 / 5.6
     - 0
     - 0
     - 1.9
     - 1.4
   * - ``bg_notch``
     - 38,619
     - 0
     - 5,233
     - 50.4
     - 300 / 1,564
     - 38.4 / 4.7
     - 0
     - 0
     - 1.6
     - 1.1
   * - ``bg_sched``
     - 72,672
     - 13
     - 12,118
     - 50.2
     - 412 / 1,399
     - 40.2 / 3.2
     - 0
     - 0
     - 3.9
     - 3.1
   * - ``bg_xrate``
     - 107,714
     - 0
     - 14,593
     - 51.0
     - 241 / 948
     - 34.1 / 7.0
     - 0
     - 0
     - 5.5
     - 4.3
   * - ``bg_corr``
     - 145,167
     - 3
     - 23,450
     - 50.1
     - 557 / 1,348
     - 47.4 / 4.9
     - 0
     - 0
     - 10.4
     - 7.3
   * - ``bg_acq``
     - 77,180
     - 36
     - 24,872
     - 49.5
     - 53 / 492
     - 48.9 / 0.02
     - 0
     - 0
     - 5.6
     - 2.9
   * - ``bg_track``
     - 165,205
     - 14
     - 24,103
     - 51.1
     - 238 / 737
     - 19.6 / 4.3
     - 0
     - 0
     - 7.9
     - 6.4
   * - ``bg_ppm``
     - 28,836
     - 0
     - 3,780
     - 50.2
     - 579 / 1,710
     - 36.1 / 4.8
     - 0
     - 0
     - 1.5
     - 1.3
   * - ``bg_ecd``
     - 63,890
     - 0
     - 8,546
     - 50.0
     - 274 / 1,651
     - 20.6 / 6.6
     - 0
     - 0
     - 2.5
     - 2.6
   * - ``bg_host``
     - 43,998
     - 6
     - 6,942
     - 54.2
     - 312 / 583
     - 41.4 / 5.9
     - 0
     - 0
     - 3.2
     - 2.1

The thinnest margin is the hold slack of ``bg_acq`` at the fast corner,
0.02 ps at the data pin of a fold buffer macro (``wd_in``). The flow repairs
hold paths to a margin of 0 (``HOLD_SLACK_MARGIN`` is left at its default), so
a path it has repaired can end up met with almost nothing to spare. The same
unit has the thinnest setup slack of the block, 53 ps at the slow corner.
