zvj implementation notes
========================

We synthesize the whole chip at 64 x 72 for ASAP7 and time it at 440 MHz
(2,272 ps) at the slow corner, data pins only. The chip is far too large to
route on our machines, so the layout goes unit by unit at 16 x 24 with the
OpenROAD flow scripts. The 16 x 24 netlist of the whole chip also runs in the
harness and, from X, in Icarus. None of these runs is part of CI.

Flow
----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - target
     - what it does
   * - ``make synth``
     - synthesizes zvj_top at 64 x 72 and times it at the slow corner.
       ``bash syn/synth.sh UNIT`` does one unit.
   * - ``make pnr``
     - lays out every run of ``syn/pnr_runs.txt`` in turn.
       ``make pnr RUN=name`` lays out one of them.
   * - ``make pnr-report``
     - prints one table from the layout reports, with the worst hold slack
       from the input ports and to the output ports at each corner, and the
       run time and peak memory of each run. ``make pnr-report RUN="a b"``
       reports the named runs only. It fails when a report, a section of one
       or a line is missing or cannot be read, when a run has no timed path
       from an input or to an output, and when a run has an unrouted net, a
       DRC violation or negative slack.
   * - ``make pnr-retime``
     - times the final database of each run named by ``RUN`` against
       ``syn/zvj.sdc`` of the tree, without a new layout, and prints the
       slack lines of ``make pnr-report`` (``build/pnr/name/retime.txt``).
       ``CORNERS=BC`` times the fast corner alone.
   * - ``make gatesim``
     - synthesizes zvj_top at 16 x 24 (``make gatesim-synth``) and runs the
       netlist in the harness (``make gatesim-compare``) and, from X, in
       Icarus (``make gatesim-reset``).

Whole-chip synthesis
--------------------

``make synth`` ran on revision b5e45ea in 1 hour 20 minutes (synthesis)
and 5.4 GB on two cores, beside two layouts. Its RTL is that of release 1.0.

.. csv-table::
   :header: unit, cells, worst setup slack (ps), worst path

   zvj_link_rx, "35,042", "+1,456", reference BX ID into the lost-valid flag
   zvj_calib, "153,098", +983, reciprocal into the ring pile-up estimate
   zvj_jet, "184,620", "+1,033", column mask fan-out into the window maxima
   zvj_eg_tau, "252,923", "+1,068", window edge ET into the ring ET
   zvj_sort, "412,077", "+1,325", network side bits of the jet top-k into its column register
   zvj_sums, "176,887", +481, MHT vector fold into its term
   zvj_frame_tx, "1,123", "+1,677", event-info queue head into the frame
   zvj_readout, "31,398", "+1,244", TREADY into o_busy
   zvj_regs, "18,126", "+1,412", PENABLE into a header error counter
   zvj_top glue, "3,294", ,
   whole chip, "1,268,588 and 4 macros", +481,

The worst path has 38 logic levels. The memories map to three
fakeram7_256x256 macros (object ring) and one fakeram7_64x256
(derandomizer). The timing check for loops, unclocked and unconstrained
endpoints (``sta_check_setup.rpt``) was empty, and the synthesis log maps no
latch. The run before it, on revision d3b7052 (without the VERSION
register), gave 1,263,796 cells and +607 ps on the same path, so the two
runs differ by 0.4 % in cells and 126 ps in the slack of the MHT fold.

The ten kept instances with the most cells of their own level, children
that synthesis flattened included, in the same run:

.. csv-table::
   :header: instance, cells

   u_jet.u_window, "130,264"
   u_eg_tau.u_window, "114,168"
   u_calib, "96,747"
   u_sums.u_mht_vector, "71,358"
   u_sums.u_met_vector, "58,308"
   u_sort/u_tau_topk/u_net, "53,363"
   u_sort/u_eg_topk/u_net, "53,363"
   u_eg_tau.u_iso, "51,399"
   u_eg_tau.u_strip, "50,224"
   u_calib/u_table, "47,754"

Units and cuts
--------------

The whole chip is about 1.28 million cells at 64 x 72 and 549,000 at
16 x 24. About 60,000 ASAP7 cells take 18 GB to route, so the chip is far
past what routes on these 23 GB machines. We therefore lay it out unit by
unit at 16 x 24, and a unit past about 45,000 cells there is laid out by its
submodules.

One ``syn/config.mk`` and one ``syn/zvj.sdc`` serve every run, and the
top, grid, parameters and cut of the run's line in ``syn/pnr_runs.txt`` pick
the design. The cut column removes named submodule instances from a run
during synthesis (``syn/cut.tcl``) and makes their ports ports of the run,
so that a parent with a large child can be laid out without it. A path
through a cut instance is then timed in pieces against the port budget, not
end to end. For hold both pieces check the same minimum delay at the cut.
For setup they do not add up to one cycle (README, "Known issues").

The glue of a parent, the cells at its own level beside its submodules, is
laid out by a run of the parent with every submodule cut. In zvj_jet and
zvj_eg_tau the glue is the column info delay line with the event masks (the
zvj_win_info instance, which stays in the run) and the seed thresholds read
from the snapshot. In zvj_sums it is the tag and kind line beside the CORDIC
and the CORDIC input select. The cut lists of these runs end with
``wiring``, which also leaves out every connection that has no cell at the
parent's level, from a port of the parent to a cut instance or from one cut
instance to another. Such a connection is a wire of the parent, just as the
wires between units are wires of zvj_top. Kept as feedthrough ports, these
wires make the zvj_jet run 7,481 port bits wide and the zvj_eg_tau run
11,165, against 327 and 322 without them, and a die edge long enough for
them takes far more memory to route than these machines can spare (section
"Run log").

.. list-table::
   :header-rows: 1
   :widths: 14 16 50 20

   * - unit
     - cells at 16 x 24
     - layout runs (cells at 16 x 24)
     - left outside runs
   * - zvj_link_rx
     - 15,912
     - ``link_rx``
     - none
   * - zvj_calib
     - 42,653 with its tables
     - ``calib``
     - none
   * - zvj_jet
     - 65,929
     - ``jet_strip`` (15,700), ``jet_window`` (43,462), ``jet_cand``
       (3,147), ``jet_pileup`` (2,236), ``jet_glue`` (436, column info and
       seed threshold)
     - none (wiring only)
   * - zvj_eg_tau
     - 78,891
     - ``eg_tau_strip`` (17,300), ``eg_tau_window`` (38,171),
       ``eg_tau_iso`` (17,223 without its tables), ``iso_table`` (18,261,
       serves both isolation tables), ``eg_tau_glue`` (516, column info and
       thresholds)
     - none (wiring only)
   * - zvj_sums
     - 62,724
     - ``sums_select`` (2,524), ``cordic`` (11,200), ``met_vector``
       (16,600), ``mht_vector`` (20,700), ``sums_store`` (1,849),
       ``sums_glue`` (311, tag and kind beside the CORDIC, its input select)
     - none (wiring only)
   * - zvj_frame_tx
     - 1,302
     - ``frame_tx``
     - none
   * - zvj_readout
     - 30,900 and 4 macros
     - ``readout``
     - none
   * - zvj_regs
     - 7,650
     - ``regs``
     - none
   * - zvj_sort
     - 209,264
     - ``sort_jet`` (39,517, without its network and compare matrices),
       ``sort_jet_net`` (11,174), ``sort_jet_rank`` (14,210, serves all three
       matrices), ``sort_clu`` (32,590, without its network, serves e/gamma
       and tau), ``sort_clu_net`` (24,315)
     - none (wiring only)

The five largest runs were synthesized alone, before their layouts, on revision
6341b46 with ``ZVJ_RUN=name bash syn/synth.sh``, one at a time at nice 10
beside two layouts. Port bits are those of the run's top module in the
flow's ``synth_stat.txt`` report, and the time is the elapsed time of the
synthesis step.

.. list-table::
   :header-rows: 1

   * - run
     - cut
     - cells
     - port bits
     - synthesis
   * - ``jet_window``
     - none
     - 43,462
     - 2,013
     - 3 min 13 s
   * - ``eg_tau_window``
     - none
     - 38,171
     - 3,364
     - 2 min 33 s
   * - ``sort_jet``
     - network and compare matrices
     - 40,237
     - 4,298
     - 1 min 50 s
   * - ``sort_jet``
     - the same and ``wiring``
     - 39,517
     - 3,578
     - 1 min 47 s
   * - ``sort_clu``
     - network
     - 32,590
     - 1,794
     - 2 min 17 s
   * - ``sort_clu``
     - the same and ``wiring``
     - 32,590
     - 1,794
     - 2 min 23 s
   * - ``eg_tau_iso``
     - both isolation tables
     - 17,223
     - 3,288
     - 1 min 14 s
   * - ``eg_tau_iso``
     - the same and ``wiring``
     - 17,159
     - 3,224
     - 1 min 13 s

In ``sort_jet`` and ``eg_tau_iso``, ``wiring`` leaves out feedthrough
buffers and nothing else. In ``sort_jet`` these are 720 buffers that carry
the keys of the network's column list to the two running compare matrices,
and in ``eg_tau_iso`` 64 that carry the entry index, write data and strobes
of the table port to both tables. ``sort_jet`` now takes ``wiring``, and
with 3,578 port bits 30 % utilisation, which fills its die edge about as
much as 20 % did with the feedthroughs (at two tracks a pin on M4 and M5).
``eg_tau_iso`` keeps its cut without ``wiring``, which would remove only
its 64 feedthrough buffers. The ``sort_clu`` network is fed by
registers of the run and read by its registers and compare matrices, so
``wiring`` changes nothing there and the run stays as it was.

zvj_jet_window and zvj_eg_tau_window contain no submodule, so no cut can
split them. Apart from the seed comparisons, every phi of a window is
computed on its own, and zvj_jet_window at 12 phi
(``ZVJ_GRID=small ZVJ_PARAMS="N_PHI 12" bash syn/synth.sh zvj_jet_window``)
has 21,820 cells and 1,017 port bits, about half of ``jet_window``.
Splitting either window in phi would still need an RTL change, because the
jet seed treats phi 0 apart and the e/gamma-tau seed compares every phi with
both neighbours, across the wrap.

Cell counts
-----------

The counts of ``jet_window``, ``eg_tau_window``, ``eg_tau_iso``,
``sort_jet`` and ``sort_clu`` are of revision 6341b46. Those of zvj_calib,
``iso_table`` and zvj_regs are of revision d50b7cf, after the tables moved
beside their readers, and the others are of earlier revisions whose RTL
those units still have. The three glue
runs were synthesized on revision 1a1642a. zvj_regs had
41,067 cells before its read was pipelined and the tables left it, and the
move took it from about 5,100 port bits to 390. ``eg_tau_iso`` went from
about 6,700 port bits to about 2,700 plus the ports of its two cut tables.

The cells of the table above come from the synthesis step of the flow, with
``ZVJ_RUN=name bash syn/synth.sh`` for one run and
``ZVJ_GRID=small bash syn/synth.sh UNIT`` for a unit. A run synthesized
alone can differ from the same module inside its unit. The jet network, for
example, has 11,174 cells alone and 9,733 inside. The layout results count
standard cells after routing, fillers excluded.

Constraints
-----------

* Every input gets 20 % of the cycle at most, and every output 20 % at
  most. Both are taken from the clock pin of one of the block's own flops,
  so that after clock tree synthesis a port sees the same insertion delay
  as a neighbouring unit's flop would.
* Every port changes no earlier than 2 % of the cycle (45.4 ps) after that
  clock pin, about one clock-to-output of a library flop at BC (32 to
  49 ps for the DFFHQN sizes into 0.7 to 1.4 fF). Inputs take it as their
  minimum delay, and outputs are checked against it with a minimum output
  delay of -45.4 ps, so both sides of a cut between two runs check hold
  against one number.
* The 10 ps hold uncertainty is charged on both sides of a cut. An output
  driven straight from a flop therefore gets hold buffers.
  ``make pnr-report`` shows the worst hold slack from the inputs and to
  the outputs of each run at each corner.
* The clock uncertainty is 40 ps for setup and 10 ps for hold, where jitter
  cancels. The input transition is 20 ps.
* Hold is repaired at both corners with 25 ps to spare, after clock tree
  synthesis and again after global routing. Nothing repairs it after
  detailed routing, so the margin covers the move from global-route
  estimates to the extracted routes (section "Run log").
* The reset is a false path until the clock tree is built, because it is
  unbuffered before placement. ``syn/reset_timing.tcl`` removes that
  exception before clock tree synthesis, so the reset is timed from then on.
* Both corners, WC and BC, are timed at 2,272 ps.
* Runs with many ports for their cells take a low utilisation, so that the
  die edge holds every pin. ``eg_tau_iso`` has 3,288 port bits, 618 of
  them for its two cut isolation tables, and ``calib`` 1,761.
* ``sort_jet_rank`` has no flops, so its paths run from input to output
  against a virtual clock.

Layout results
--------------

The runs below were laid out with ``make pnr`` on revision 000f203, whose
RTL is that of release 1.0, and their figures are those of
``make pnr-report``. Slacks are in ps, and cells are standard cells after
routing, fillers excluded. The last four slack columns are the worst hold
slack at each corner of the paths that start at an input of the run and of
those that end at an output.

.. csv-table::
   :header: run, cells, area um2, util, routed nets, DRC, WC setup WNS / TNS, WC hold WNS / TNS, BC setup WNS / TNS, BC hold WNS / TNS, WC hold from inputs, WC hold to outputs, BC hold from inputs, BC hold to outputs, result

   ``link_rx``, "21,603", "3,454", 52 %, "21,016 of 21,016", 0, +831.4 / 0, +25.3 / 0, "+1,361.2 / 0", +19.8 / 0, +25.3, +94.8, +30.2, +19.8, pass
   ``calib``, "46,053", "5,846", 47 %, "44,864 of 44,864", 0, +640.6 / 0, +46.5 / 0, "+1,279.1 / 0", +20.5 / 0, +46.5, +94.7, +39.4, +20.5, pass
   ``frame_tx``, "3,426", 372, 25 %, "4,127 of 4,127", 0, "+1,358.2 / 0", +56.1 / 0, "+1,585.0 / 0", +23.1 / 0, +56.1, +107.0, +46.6, +23.1, pass
   ``jet_strip``, "20,333", "2,716", 52 %, "19,668 of 19,668", 0, "+1,035.4 / 0", +27.6 / 0, "+1,683.1 / 0", +18.4 / 0, +27.6, +97.2, +33.4, +18.4, pass
   ``jet_window``, "51,819", "8,421", 50 %, "50,539 of 50,539", 0, +383.1 / 0, +24.7 / 0, "+1,082.3 / 0", +13.4 / 0, +24.7, +83.2, +30.6, +13.4, pass
   ``jet_pileup``, "2,468", 314, 48 %, "2,251 of 2,251", 0, +761.9 / 0, +83.5 / 0, "+1,313.8 / 0", +21.8 / 0, +126.1, +113.3, +80.6, +21.8, pass
   ``jet_cand``, "7,013", "1,162", 48 %, "7,090 of 7,090", 0, "+1,015.0 / 0", +22.4 / 0, "+1,425.7 / 0", +19.9 / 0, +22.4, +100.5, +29.6, +22.1, pass
   ``jet_glue``, 767, 102, 25 %, 657 of 657, 0, "+1,435.0 / 0", +53.4 / 0, "+1,620.7 / 0", +24.1 / 0, +53.4, +113.8, +48.5, +24.1, pass
   ``eg_tau_strip``, "25,163", "3,556", 55 %, "24,446 of 24,446", 0, "+1,237.0 / 0", +26.0 / 0, "+1,669.6 / 0", +19.5 / 0, +26.0, +108.6, +31.4, +21.0, pass
   ``eg_tau_window``, "50,445", "8,738", 52 %, "49,653 of 49,653", 0, +560.4 / 0, +26.2 / 0, "+1,140.3 / 0", +14.9 / 0, +26.2, +87.3, +30.4, +14.9, pass
   ``eg_tau_iso``, "21,294", "2,787", 34 %, "22,535 of 22,535", 0, "+1,165.7 / 0", +32.4 / 0, "+1,245.9 / 0", +17.6 / 0, +32.4, +60.3, +27.7, +17.6, pass
   ``iso_table``, "19,069", "2,395", 47 %, "18,196 of 18,196", 0, +445.3 / 0, +97.1 / 0, "+1,132.8 / 0", +19.8 / 0, +103.1, +107.6, +70.2, +19.8, pass
   ``eg_tau_glue``, 890, 120, 26 %, 806 of 806, 0, "+1,467.7 / 0", +53.9 / 0, "+1,630.6 / 0", +24.1 / 0, +53.9, +116.0, +48.7, +24.1, pass
   ``sort_jet``, "38,065", "4,903", 32 %, "37,263 of 37,263", 0, +640.5 / 0, +22.5 / 0, "+1,000.4 / 0", +20.3 / 0, +22.5, +101.0, +29.6, +20.3, pass
   ``sort_jet_net``, "13,077", "1,881", 49 %, "12,584 of 12,584", 0, +855.7 / 0, +28.2 / 0, "+1,338.8 / 0", +23.1 / 0, +28.2, +115.6, +33.5, +25.2, pass
   ``sort_jet_rank``, "14,896", "1,634", 46 %, "14,951 of 14,951", 0, +426.5 / 0, +134.7 / 0, +905.8 / 0, +60.9 / 0, +134.7, +134.7, +60.9, +60.9, pass
   ``sort_clu``, "27,278", "3,509", 47 %, "27,014 of 27,014", 0, +684.5 / 0, +30.1 / 0, "+1,261.2 / 0", +20.2 / 0, +30.1, +100.4, +30.8, +20.2, pass
   ``sort_clu_net``, "24,922", "3,686", 48 %, "24,168 of 24,168", 0, "+1,006.0 / 0", +52.1 / 0, "+1,424.6 / 0", +21.2 / 0, +52.1, +107.3, +41.8, +22.0, pass
   ``sums_select``, "5,213", 616, 36 %, "5,288 of 5,288", 0, +845.8 / 0, +47.5 / 0, "+1,355.3 / 0", +20.1 / 0, +47.5, +102.9, +40.9, +20.1, pass
   ``cordic``, "11,664", "1,584", 46 %, "11,019 of 11,019", 0, +761.2 / 0, +38.4 / 0, "+1,315.8 / 0", +25.0 / 0, +38.4, +117.6, +36.2, +26.4, pass
   ``met_vector``, "20,549", "2,628", 46 %, "19,735 of 19,735", 0, +624.2 / 0, +55.7 / 0, "+1,207.8 / 0", +25.8 / 0, +55.7, +123.1, +48.5, +28.8, pass
   ``mht_vector``, "27,944", "3,596", 46 %, "27,082 of 27,082", 0, +273.6 / 0, +49.0 / 0, "+1,017.3 / 0", +22.8 / 0, +49.0, +114.9, +42.1, +22.8, pass
   ``sums_store``, "2,492", 339, 52 %, "2,335 of 2,335", 0, "+1,181.2 / 0", +83.4 / 0, "+1,497.2 / 0", +25.8 / 0, +84.4, +117.7, +60.5, +25.8, pass
   ``sums_glue``, 677, 66, 22 %, 698 of 698, 0, +917.5 / 0, +61.0 / 0, "+1,141.5 / 0", +26.5 / 0, +61.0, +61.0, +27.8, +26.5, pass
   ``readout``, "37,744 and 4 macros", "15,293", 31 %, "34,658 of 34,658", 0, +913.4 / 0, +33.5 / 0, "+1,300.9 / 0", +9.5 / 0, +33.5, +95.5, +34.5, +19.8, pass
   ``regs``, "8,389", "1,166", 48 %, "8,028 of 8,028", 0, +678.8 / 0, +25.9 / 0, "+1,210.4 / 0", +24.2 / 0, +25.9, +79.8, +29.0, +24.2, pass

The build folders are not kept in the repository, so on a fresh clone the
report fails for every run until it is made again.

Run log
-------

Before the minimum port delays were corrected, ``frame_tx`` was laid out
with the earlier SDC on revision 594c39c (``make pnr RUN=frame_tx``, 7
minutes on two cores), and its final database was timed again with
``make pnr-retime RUN=frame_tx`` against each SDC. Against the earlier one
the retime gives the run's own report (WC hold +78.9 ps, BC hold +31.7 ps).
Against the corrected one the outputs miss hold at BC:

.. list-table::
   :header-rows: 1

   * - ``frame_tx`` on 594c39c, worst hold slack (ps)
     - earlier SDC
     - corrected SDC
   * - WC, from inputs
     - +236.2
     - +54.4
   * - WC, to outputs
     - +107.3
     - +61.9
   * - BC, from inputs
     - +227.2
     - +45.4
   * - BC, to outputs
     - +44.2
     - -1.2 (TNS -10.1)

Laid out on 000f203, ``frame_tx`` has 538 more cells than on 594c39c, 224
of them hold buffers where the earlier run inserted none, and ends at
+23.1 ps to its outputs at BC.

The runs of 000f203 were made with ``syn/pnr.sh``, three or four side by
side on eight cores. Each had two cores, but ``calib``, ``jet_window``,
``eg_tau_window``, ``readout`` and ``sort_jet`` had four. The machine had a
16 GB swap file. A second swap file was added for the last seven runs
(``eg_tau_iso``, ``sort_jet``, ``sort_clu``, ``sort_clu_net``, ``readout``,
``topo_qual`` and ``topo_sched``), and up to 18 GB of swap was in use while
three of them routed. Every zvj run routed every net with no DRC violation
and passed on its first attempt on 000f203. Run times and peak memory, from
``make pnr-report``:

.. csv-table::
   :header: run, run time, peak memory

   ``link_rx``, 34 min, 9.2 GB
   ``calib``, 52 min, 11.8 GB
   ``frame_tx``, 7 min, 1.9 GB
   ``jet_strip``, 30 min, 5.7 GB
   ``jet_window``, 58 min, 14.7 GB
   ``jet_pileup``, 5 min, 1.6 GB
   ``jet_cand``, 14 min, 2.7 GB
   ``jet_glue``, 2 min, 1.2 GB
   ``eg_tau_strip``, 38 min, 6.3 GB
   ``eg_tau_window``, 55 min, 14.3 GB
   ``eg_tau_iso``, 48 min, 7.2 GB
   ``iso_table``, 41 min, 5.8 GB
   ``eg_tau_glue``, 3 min, 1.2 GB
   ``sort_jet``, 110 min, 14.1 GB
   ``sort_jet_net``, 26 min, 4.2 GB
   ``sort_jet_rank``, 24 min, 2.6 GB
   ``sort_clu``, 94 min, 7.6 GB
   ``sort_clu_net``, 58 min, 6.8 GB
   ``sums_select``, 8 min, 2.0 GB
   ``cordic``, 16 min, 3.6 GB
   ``met_vector``, 30 min, 5.2 GB
   ``mht_vector``, 37 min, 7.5 GB
   ``sums_store``, 5 min, 1.6 GB
   ``sums_glue``, 2 min, 1.2 GB
   ``readout``, 55 min, 12.4 GB
   ``regs``, 17 min, 3.1 GB

Run times and peak memory of the earlier runs, with the earlier SDC:

* ``cordic`` took 23 minutes and 4.3 GB on four cores.
* ``link_rx`` and ``jet_strip`` took about 95 minutes and 6.6 GB on three
  cores under a heavy load.
* ``eg_tau_strip`` and ``met_vector`` took 56 and 52 minutes and 6.9 and
  6.3 GB.
* The four small runs took 14 to 29 minutes and at most 2.7 GB on two cores
  each.
* ``sort_jet_net`` and ``sort_jet_rank`` took 43 and 50 minutes and 4.6 and
  3.0 GB on three cores.
* ``sort_clu_net`` took 93 minutes and 8.3 GB, and ``mht_vector`` 48
  minutes and 8.7 GB on five cores.
* ``regs`` took 43 minutes and 3.2 GB on two cores, on revision d50b7cf
  and again on ef0f95c, and 33 minutes and 3.1 GB on two cores on b5e45ea,
  with the VERSION register. The first ``readout`` attempt took 2 hours 25
  minutes and 15.0 GB on four cores, most of it in detailed routing.
* ``sort_clu`` took 1 hour 50 minutes and 9.1 GB on four cores beside the
  whole-chip synthesis, an hour of it in detailed routing.
* ``eg_tau_window`` took 1 hour 26 minutes and 15.2 GB on five cores. It
  has 3,364 port bits, and detailed routing left 340 violations after its
  second pass and none at the end.
* ``jet_window`` took 2 hours 19 minutes and 14.8 GB on four cores, beside
  mutant runs and a CI run on two other cores. Detailed routing took 86
  minutes of it.
* ``calib`` took 2 hours 41 minutes and 12.1 GB on four cores, and
  ``eg_tau_iso`` 2 hours 56 minutes and 7.2 GB on two, side by side and
  beside other builds. Detailed routing took about half of each.
* ``iso_table`` took 58 minutes and 6.0 GB on three cores, on revision
  e9c394f with the 25 ps hold margin. It has 311 port bits.
* ``jet_glue``, ``eg_tau_glue`` and ``sums_glue`` took 7, 8 and 7 minutes
  and 1.2 GB each on two cores beside two layouts.
* ``sort_jet`` took 2 hours 31 minutes and 14.1 GB on four cores beside
  ``readout``, the whole-chip synthesis, a gate-level run and a CI run, with
  a 16 GB swap file beside the 23 GB of memory. Detailed routing took about
  1 hour 50 minutes and left 12,603 violations after its third pass and
  none after its ninth.

The first ``jet_glue`` attempt, on revision ac04c62, kept the wiring of
zvj_jet as ports, 7,481 port bits with 3,610 feedthrough buffers, and took a
core of 48,800 um2
(0.7 % utilisation) to place them at the default pin spacing of two tracks
on M4 and M5. Detailed routing held 9.4 GB after a tenth of its first pass,
and we stopped it. The glue runs have left the wiring out since (section
"Units and cuts").

The first ``readout`` attempt routed every net with no DRC violation and met
setup at both corners, but missed hold at BC by 6.7 ps (TNS -13.0 ps). The
failing endpoints are write-data pins of the object ring macros
(``fakeram7_256x256``), whose library hold time is 50 ps and whose clock pins
sit at the end of a long clock tree branch. Hold was repaired at both corners
with a 10 ps margin, and the BC clock skew to the macros ate it after
routing. The macros have one Liberty model, which serves both corners.

The second ``readout`` attempt, with the 25 ps margin on revision 48d8353
(the RTL of zvj_readout is unchanged since), took 1 hour 52 minutes and
12.3 GB on four cores beside ``sort_jet``. It again routed every net with no
DRC violation and met setup at both corners and hold at WC, and missed hold
at BC by 4.3 ps (TNS -5.1 ps). The worst endpoint is the write data of ring
tile 2 from ``beat_data_r[228]``, whose path is one flop with 16 ps of wire,
against a macro clock pin 47 ps of wire past its last buffer and the macro's
hold time of 50 ps. The repair after global routing stopped at +3.8 ps on
the same pins with "unable to repair all hold checks within margin", after
25 hold buffers, so a larger margin alone does not reach them.

We read how this version of the OpenROAD flow scripts repairs hold
(``cts.tcl``, ``global_route.tcl``, ``detail_route.tcl``,
``final_report.tcl``, the ``repair_timing_helper`` of ``util.tcl`` and
``variables.yaml``):

* ``repair_timing`` repairs setup and hold after clock tree synthesis, on
  placement parasitics, unless ``SKIP_CTS_REPAIR_TIMING`` is set. Placement
  repairs setup only.
* It runs again after global routing, on global-route parasitics, unless
  ``SKIP_INCREMENTAL_REPAIR`` is set.
* Both repairs take ``HOLD_SLACK_MARGIN``, ``SETUP_SLACK_MARGIN`` and
  ``TNS_END_PERCENT``.
* Nothing repairs timing after detailed routing. The final report extracts
  the routes with OpenRCX and times them. The only hook after detailed
  routing is ``POST_DETAIL_ROUTE_TCL``, which would have to extract, repair,
  place and route the change itself.
* The repair takes the worst hold slack over every corner of ``CORNERS``, so
  BC drives it in our runs. On the clock tree database of ``jet_glue``, with
  hold slacks of +82.8 ps at WC and +36.2 ps at BC, ``repair_timing -hold
  -hold_margin 60`` found 184 endpoints to repair, which only the BC slacks
  can give.

A larger margin is therefore the smallest change, and ``syn/config.mk`` now
sets ``HOLD_SLACK_MARGIN`` to 25 ps, for every run. If the repair after
global routing reached its 10 ps margin at the readout's macro pins, the
extracted routes moved them by 16.7 ps, and 25 ps leaves about 8 ps beyond
that. The margin was checked on ``jet_cand`` on revision 06021ba, laid out
with ``syn/pnr.sh`` on two cores, against its run with 10 ps:

.. list-table::
   :header-rows: 1

   * - ``jet_cand``
     - 10 ps margin (revision 6589131)
     - 25 ps margin (revision 06021ba)
   * - cells
     - 5,031
     - 5,407
   * - area, utilisation
     - 1,018 um2, 42 %
     - 1,045 um2, 43 %
   * - routed nets, DRC
     - 5,108 of 5,108, 0
     - 5,484 of 5,484, 0
   * - WC setup / hold WNS (ps)
     - +1,012.0 / +43.1
     - +1,012.0 / +54.9
   * - BC setup / hold WNS (ps)
     - +1,427.6 / +12.9
     - +1,426.8 / +21.0
   * - TNS, every corner and check
     - 0
     - 0

The run with 25 ps passes with the same setup slack. It inserted 312 hold
buffers after clock tree synthesis and 67 after global routing, and left
global routing with a worst hold slack of +25.0 ps, which ended at +21.0 ps
at BC on the extracted routes. It took 39 minutes and 2.6 GB beside two
layouts. Its figures are those of ``make pnr-report RUN=jet_cand``.

With the new margin ``readout`` still missed hold at BC, by 4.3 ps, because
the repair after global routing could not reach the margin at its ring
macro pins (see the second attempt above). Its third attempt, on 000f203
with the corrected port delays, passes. The repair after global routing
inserted 1,543 hold buffers and left a worst hold slack of +25.0 ps, and on
the extracted routes the worst BC hold slack, +9.5 ps, is again at
the write data of ring tile 2.

The earlier ``link_rx`` attempts missed hold at BC or stopped at the flow's
limit of hold buffers, because inputs were timed against the ideal clock
edge and hold carried the 40 ps of jitter. Both were changed in
``syn/zvj.sdc`` before the passing run.

Before the tables moved beside their readers, both attempts at
``eg_tau_iso`` were killed by the out-of-memory killer in the first pass of
detailed routing, each beside another layout on this 23 GB machine. The run
then took both isolation tables as about 4,100 port bits:

.. list-table::
   :header-rows: 1

   * - utilisation
     - revision
     - memory when killed
   * - 5 %
     - d72ea7f
     - 14.3 GB
   * - 9 %
     - 8298cb8
     - 16.9 GB, after a fifth of the pass

The best figures are from the second attempt after global routing, with
32,276 instances, setup slack +753.8 ps and hold slack +10.2 ps at WC, and
no negative TNS.

Gate-level runs
---------------

``make gatesim`` uses the 16 x 24 netlist of zvj_top
(``make gatesim-synth``). We made the whole target on revision df779eb,
whose RTL is that of release 1.0. The netlist has 548,634 cells, 4 of them
RAM macros. Every step ran beside two layouts. The first ``make gatesim``
was stopped in its Icarus compile to leave memory to the layouts, and a
second one, with the netlist and the Verilator build up to date, ran the
compare runs again and the Icarus steps.

.. list-table::
   :header-rows: 1

   * - step
     - measured by
     - elapsed
     - peak memory
   * - synthesis
     - ``make gatesim-synth``
     - 32 min
     - 2.31 GiB
   * - Verilator build of netlist and harness
     - ``make gatesim-compare``
     - 17 min
     - 1.80 GiB
   * - each compare run
     - ``make gatesim-compare``
     - 2 to 5 s
     - 0.03 GiB
   * - Icarus compile
     - ``make gatesim-reset``
     - 0.7 min
     - 5.80 GiB
   * - each Icarus run
     - ``make gatesim-reset``
     - 1.3 to 1.5 min
     - 2.03 GiB

``make gatesim-compare`` runs the harness on the netlist with the
platform's combinational cell models, the RAM macro models and the plain
flop of ``dv/gatesim/zvj_gate_flop.v``. A whole-netlist Verilator build
holds about 5 GB before it starts code generation and did not finish in 30
minutes. ``dv/gatesim/split_netlist.py`` therefore writes one file per
module, and every module of 20,000 cells or more is built alone as a
Verilator library, two at a time. The netlist of revision df779eb gives 12
such blocks.

The target makes four runs, each with the arguments of the RTL test of the
same name, so that ``make test`` notices when a stimulus stops reaching its
bounds. A run fails when the harness finds a mismatch with the model or a
missing record, when its test line is missing, or when a figure of its
summary is missing or below its bound (``GATESIM_LEAST_<test>`` in
``dv/gatesim/gatesim.mk``).

.. list-table::
   :header-rows: 1

   * - run
     - stimulus
     - bounds checked by the target
   * - ``gatesim_stimulus_small``
     - ``readout`` scenario, 40 events, an L1A in every crossing, gains and
       tower masks of ``dv/tests/cases/``, isolation tables of ``luts/``,
       BUSY_THRESHOLD at 4 and a DAQ that stalls in half of the cycles
     - 20 events passed and with jets, both cluster kinds and nonzero sums,
       one record, one rise of ``o_busy`` at the port, isolated and
       non-isolated clusters of both kinds
   * - ``gatesim_links_small``
     - ``link_chaos`` scenario at full occupancy, 80 events, an L1A in every
       other crossing and a DAQ that stalls in 30 % of the cycles
     - 20 events passed and with objects, one record, one event each with
       SAT, LINK_ERROR, LOST_VALID and TRAILER, one lane header error and
       one lane trailer error
   * - ``gatesim_bx_split_small``
     - ``bx_split`` scenario, 80 events, L1As and DAQ as above
     - 20 events passed, 10 with objects, one record, one event with
       BX_SPLIT
   * - ``gatesim_isolation_small``
     - ``isolation`` scenario, 60 events, without L1As
     - 20 events passed and with objects, one event with SAT, and for both
       cluster kinds isolated and non-isolated clusters, clusters at and one
       above their table entry, and a cluster of ET 256 or more at or one
       above its entry

Every event and record of the four runs matched the model on the netlist.
The figures are from the model, as printed by the harness.

.. list-table::
   :header-rows: 1

   * - run
     - events passed
     - records
     - content
   * - ``gatesim_stimulus_small``
     - 40
     - 33
     - 40 events with objects. 380 L1As, 17 of them withheld while
       ``o_busy`` was high. ``o_busy`` rose 6 times and was high in 377
       cycles. e/gamma clusters 125 isolated and 195 not, tau clusters 82
       and 238
   * - ``gatesim_links_small``
     - 80
     - 45
     - SAT in 64 events, LINK_ERROR in 33, LOST_VALID in 21, TRAILER in 22.
       76 lane header errors (lost valid included) and 26 lane trailer
       errors
   * - ``gatesim_bx_split_small``
     - 72
     - 10
     - BX_SPLIT and LINK_ERROR in 48 events. The other 8 events send a
       header on half the lanes and open no frame, as specified
   * - ``gatesim_isolation_small``
     - 60
     - none
     - SAT in 40 events. e/gamma clusters 113 isolated and 65 not, 63 at
       their table entry, 64 one above it and 14 of ET 256 or more beside
       it. Tau clusters 134 and 79, 74, 76 and 18

``make gatesim-reset`` starts the netlist from X in Icarus with the
platform's cell models and no initial value anywhere. It holds reset for 8
cycles in one run and for 1 cycle in another, and then checks
``o_gt_valid``, ``o_gt_first``, ``o_gt_last``, ``o_daq_tvalid``,
``o_daq_tlast``, ``o_busy``, ``o_pready`` and ``o_pslverr`` in each of the
next 400 cycles. Both runs pass with all eight outputs known in all 400
cycles. An earlier netlist (revision 96e0716) failed on ``o_pslverr`` until
the first register read completed, because the read error flop had no
reset.
