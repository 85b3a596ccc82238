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
prints the table again from the reports there. Both also check the final SDC of
each unit against the routed netlist's ports, and fail the unit if a port bit
other than the clock lacks either its minimum or its maximum delay. ``make
equiv-pnr`` proves every routed netlist equal to its RTL (see below). The tools
that run each step are listed in ``tools/README.rst``.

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
     - prints one row of figures per unit and checks the port delays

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
(40 % of the period at the latest, 125 ps at the earliest). The SDC has no
other exception.

The flow's timing repairs aim for zero slack, except in the tracking unit,
where they keep 100 ps of setup and 10 ps of hold slack in hand
(``SETUP_SLACK_MARGIN`` and ``HOLD_SLACK_MARGIN``). Without the margins that
unit met setup by 43 ps after global routing on a path from ``glb_i`` into the
delay register of its notch stage, and then failed it by 35 ps at the slow
corner after detailed routing, because the routed clock tree reached that
register 79 ps earlier than the estimate. Its hold at the fast corner also
ended 3.5 ps short, at the write data of its RAM macros and at some registers.

RAM macros
----------

The RAM wrapper's macros come from the platform's fakeram and fakeregfile
views, and only those that the unit's netlist uses are read. The register-file
macros have their signal pins on the left edge, one every three tracks, and the
pins end next to the macro's own power straps. In our runs, wires that reached
such a pin through a via from the layer above ran into a strap, and the router
did not repair them. We therefore keep a 10 um halo around each macro and shift
every macro after placement, by less than one track, so that its pins fall
halfway between two tracks of that layer. The time base, the correlator and the
tracking unit get a 15 um halo. The time base packs four macros and 2,522 port
bits into a die of 80 um, and the correlator's macros sit in a corner of its
die. With 10 um the router left 652 violations at the time base's pin edges, 3
at the correlator's and 12 at the tracking unit's accumulator macros.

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

On the routed netlists of the results below, ``make equiv-pnr
EQUIV_BUDGET=1800`` proved all twelve units equal to the RTL of commit
``aa8f579``, each macro compared at its pins. It ran one unit after the other
with two threads, on the shared machine, in 6 min 8 s (8.1 CPU minutes) for
the eleven units of the first layout and 1 min 35 s (2.7 CPU minutes) for
``bg_track`` after its second layout. Each time covers the reference and the
proof:

.. list-table::
   :header-rows: 1

   * - unit
     - macros compared at their pins
     - verdict
     - time (s)
   * - ``bg_tbase``
     - 4
     - EQUIVALENT (exit 0)
     - 9
   * - ``bg_fe``
     - 2
     - EQUIVALENT (exit 0)
     - 121
   * - ``bg_notch``
     - 0
     - EQUIVALENT (exit 0)
     - 31
   * - ``bg_sched``
     - 13
     - EQUIVALENT (exit 0)
     - 22
   * - ``bg_xrate``
     - 0
     - EQUIVALENT (exit 0)
     - 29
   * - ``bg_null``
     - 2
     - EQUIVALENT (exit 0)
     - 4
   * - ``bg_corr``
     - 5
     - EQUIVALENT (exit 0)
     - 65
   * - ``bg_acq``
     - 36
     - EQUIVALENT (exit 0)
     - 31
   * - ``bg_track``
     - 29
     - EQUIVALENT (exit 0)
     - 95
   * - ``bg_ppm``
     - 0
     - EQUIVALENT (exit 0)
     - 20
   * - ``bg_ecd``
     - 0
     - EQUIVALENT (exit 0)
     - 20
   * - ``bg_host``
     - 9
     - EQUIVALENT (exit 0)
     - 14

A copy of the routed ``bg_null`` netlist with one AND2 cell turned into an OR2
ended as NOT-EQUIVALENT (exit 1) in 22 s, so the job does read the routed
netlist.

Results
-------

The figures below are from ``make pnr PNR_CORES=4`` on the RTL of commit
``aa8f579``, where the RTL freeze of release 1.1 began. The run laid out all
twelve units one after the other in 49 minutes, on a machine that other jobs
shared (one-minute load averages from 4 to 28 on its eight cores when sampled).
Eleven units met every target on the settings of that commit. ``bg_track`` did
not (below), and its row comes from ``make pnr UNIT=bg_track PNR_CORES=4`` on
the settings of commit ``204e94b``, which add its slack margins and leave every
other unit's settings as they were. For every unit, every net is routed, the
router left no violation, no setup or hold slack is negative at either corner,
so every total negative slack is 0, and every port bit but the clock has its
own minimum and maximum delay. The reset's recovery and removal checks are part
of the setup and hold figures, since the exception on the reset is taken off at
the clock tree step.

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
     - 15,084
     - 4
     - 3,155
     - 50.9
     - 192 / 1,242
     - 38.2 / 6.5
     - 0
     - 0
     - 1.4
     - 1.6
   * - ``bg_fe``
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
     - 73,131
     - 13
     - 12,203
     - 50.6
     - 296 / 1,293
     - 30.4 / 2.7
     - 0
     - 0
     - 5.8
     - 3.9
   * - ``bg_xrate``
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
     - 282,707
     - 29
     - 39,157
     - 54.5
     - 30 / 667
     - 37.8 / 1.9
     - 0
     - 0
     - 8.9
     - 8.1
   * - ``bg_ppm``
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
     - 61,833
     - 9
     - 9,533
     - 56.9
     - 285 / 566
     - 24.7 / 3.9
     - 0
     - 0
     - 3.8
     - 1.8

On the settings of ``aa8f579`` (repairs aiming at zero slack), ``bg_track`` had
279,386 cells and 54.0 % utilization, and missed two targets. Its worst setup
slack at the slow corner was -34.6 ps at one register, and its hold at the fast
corner was -3.5 ps at worst and -60.3 ps in total, at the write data of its
state and token RAM macros and at registers of the pulse combiner and the loop
multiplier. Every net was routed and the router left no violation. That run
took 7.0 minutes. The timing section above gives the cause.

The thinnest margins are now in the tracking unit, 30 ps of setup at the slow
corner and 1.9 ps of hold at the fast corner, where the flow kept 10 ps in hand
before detailed routing. The acquisition is next for setup (59 ps at the slow
corner). Hold at the fast corner is below 4 ps in ``bg_sched``, ``bg_ppm`` and
``bg_host`` too, since the repairs of every other unit aim at zero.
