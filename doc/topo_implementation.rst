zvj_topo implementation notes
=============================

We synthesize zvj_topo at its default size (12 jets, 8 e/gamma, 8 tau,
8 algorithms, 35 pair engines) for ASAP7 and time it at 440 MHz (2,272 ps)
at the slow corner, data pins only, with the flow, configuration and SDC of
zvj (implementation notes of zvj, sections "Flow" and "Constraints"). The
layout is made unit by unit at the default size, and the reduced build runs
as a netlist in the harness and, from X, in Icarus. None of these runs is
part of CI.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - target
     - what it does
   * - ``make topo-synth``
     - synthesizes zvj_topo at its default size and times it at the slow
       corner
   * - ``make pnr RUN=topo_slice`` and the other ``topo_`` runs
     - lays out one unit of zvj_topo (section "Layout")
   * - ``make topo-gatesim``
     - synthesizes the reduced build and runs the netlist in the harness
       and, from X, in Icarus (section "Gate-level runs")

Synthesis
---------

``make topo-synth`` runs ``syn/synth.sh`` on the top ``zvj_topo`` with the
file list ``rtl/zvj_topo.f``. It ran on revision a9e5cd6, whose RTL is that
of release 1.0, in 14 minutes and 2.1 GB on two cores, beside three
layouts.

.. csv-table::
   :header: unit, cells, worst setup slack (ps), worst path

   zvj_topo_rx, "5,383", "+1,729", ``i_gt_first`` into its input register
   zvj_topo_regs, "16,697", "+1,350", registered address into the algorithm word pick
   zvj_topo_qual, "27,443", "+1,574", active set into a leg flag
   zvj_topo_sched, "11,169", "+1,778", schedule phase into an operand feed
   zvj_topo_check, "4,575", "+1,766", frame position into the event copy of the windows
   zvj_topo_out, 181, "+1,751", frame position into the header queue
   35 slices and glue, "240,379", +948, engine operand into the ET partial product of stage 1
   whole block, "305,827", +948,

The worst path has 25 logic levels. It starts at an operand register of
zvj_topo_sched and ends in the 16 x 8 partial product of stage 1 of a pair
engine, as the design notes expect (section "Pair engine"). The timing
check for loops, unclocked and unconstrained endpoints
(``sta_check_setup.rpt``) was empty, the synthesis check found no problem
and no latch was mapped.

The ten largest contributors by module, summed over their instances, in the
same run:

.. csv-table::
   :header: module, instances, cells

   zvj_topo_pair, 35, "178,221"
   zvj_topo_slice (window checks beside its engine), 35, "61,654"
   zvj_topo_qual, 1, "27,443"
   zvj_topo_regs, 1, "14,481"
   zvj_topo_sched, 1, "11,169"
   zvj_topo_rx, 1, "5,383"
   zvj_topo_check, 1, "4,575"
   zvj_topo_regs_read, 1, "2,216"
   zvj_topo (top level), 1, 685
   zvj_topo_out, 1, 181

An earlier run on revision 8fa288b, before the window checks moved into
the slices, gave 298,367 cells and +952 ps on a path of the same stage.

Layout
------

zvj_topo has about 300,000 cells at its default size, well past what one
run can route on these machines, so it is laid out unit by unit from the
configuration and SDC of zvj. The runs are the lines ``topo_`` of
``syn/pnr_runs.txt``. A run whose top is zvj_topo or one of its units reads
``rtl/zvj_topo.f``.

* ``topo_slice`` is one pair engine with the window checks of its results
  (zvj_topo_slice). The 35 slices of the block are alike but for the
  operand muxes in front of them, which sit in zvj_topo_sched.
* ``topo_rx``, ``topo_qual``, ``topo_sched``, ``topo_out`` and
  ``topo_regs`` take one unit each. zvj_topo_regs is laid out with its read
  multiplexer.
* ``topo_glue`` lays out the cells of the top level (zvj_topo_check and the
  wiring that has cells) with every other unit cut out. The cut list takes
  ``fanout``, which gives a signal that feeds several cut instances one
  port, so the compare copy of the windows leaves the run on one bus for
  all 35 slices.

The units with many ports for their cells take a lower utilisation, so
that the die edge holds every pin (``topo_sched`` 10 %, ``topo_glue``
10 %, ``topo_rx`` and ``topo_qual`` 25 %). Paths through a cut unit are
timed in pieces against the port budget of the SDC, as for zvj.

The runs below were laid out on revision 000f203, whose RTL is that of
release 1.0, with the minimum port delays of the SDC in use (implementation
notes of zvj, section "Constraints"). Every one routed every net with no
DRC violation and met setup and hold at WC and BC. Slacks are in ps, and
cells are standard cells after routing, fillers excluded. Each row is
``make pnr-report RUN=name`` on the build of ``make pnr RUN=name``. Each
was made on two cores, three or four runs side by side on eight cores
(implementation notes of zvj, section "Run log"). ``topo_qual`` and
``topo_sched`` had each been started once before on 000f203 and stopped
during detailed routing to free memory. The last four slack
columns are the worst hold slack at each corner of the paths from the run's
inputs and to its outputs.

.. list-table::
   :header-rows: 1

   * - run
     - cells
     - util
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - WC hold from inputs
     - WC hold to outputs
     - BC hold from inputs
     - BC hold to outputs
     - time
     - memory
   * - ``topo_slice``
     - 7,777
     - 49 %
     - +723.9
     - +29.1
     - +1,289.2
     - +23.7
     - +29.1
     - +117.3
     - +33.6
     - +23.7
     - 11 min
     - 2.6 GB
   * - ``topo_rx``
     - 8,624
     - 32 %
     - +785.6
     - +25.7
     - +1,050.6
     - +22.2
     - +25.7
     - +100.8
     - +30.2
     - +22.2
     - 14 min
     - 3.4 GB
   * - ``topo_qual``
     - 27,682
     - 25 %
     - +839.9
     - +77.2
     - +1,350.3
     - +16.8
     - +77.2
     - +91.7
     - +57.2
     - +16.8
     - 83 min
     - 9.0 GB
   * - ``topo_sched``
     - 23,628
     - 13 %
     - +820.7
     - +55.0
     - +1,244.2
     - +13.3
     - +60.5
     - +85.4
     - +34.5
     - +13.3
     - 63 min
     - 11.4 GB
   * - ``topo_out``
     - 1,003
     - 54 %
     - +1,218.1
     - +55.2
     - +1,271.4
     - +25.5
     - +55.2
     - +83.5
     - +37.2
     - +25.5
     - 3 min
     - 1.2 GB
   * - ``topo_regs``
     - 21,113
     - 52 %
     - +540.0
     - +31.1
     - +1,151.4
     - +17.9
     - +31.1
     - +91.9
     - +35.3
     - +17.9
     - 49 min
     - 6.1 GB
   * - ``topo_glue``
     - 8,386
     - 13 %
     - +1,160.9
     - +55.4
     - +1,463.0
     - +19.8
     - +55.4
     - +94.9
     - +43.6
     - +19.8
     - 14 min
     - 4.5 GB

The wiring that spreads the compare copy to the 35 slices and the operand
buses from zvj_topo_sched to them is laid out by no run. It is timed only
in pieces against the port budget of the SDC. For hold both sides of a
cut check the same minimum delay. For setup they do not add up to one cycle
(README, "Known issues").

Gate-level runs
---------------

``make topo-gatesim`` synthesizes zvj_topo in the reduced build
(``N_JETS = 4``, ``N_EGS = 2``, ``N_TAUS = 2``, ``N_ALGO = 4``,
``N_ETA = 32``) and runs the netlist in the harness against the model and,
from X, in Icarus. The steps can also be made alone with
``make topo-gatesim-synth``, ``make topo-gatesim-compare`` and
``make topo-gatesim-reset`` (``dv/gatesim/topo.mk``). Synthesis uses
``dv/gatesim/synth.sh`` and ``syn/config.mk`` as ``make gatesim`` does,
with ``rtl/zvj_topo.f`` and the reduced parameters. The target ends with
``dv/gatesim/report.sh``, which lists every step with its time and peak
memory and fails when a step did not run, exited with an error or left no
pass line in its log. The report runs after a failed step too.

Netlist and compare run
~~~~~~~~~~~~~~~~~~~~~~~

The netlist has 5,204 flops, all of them DFFHQx4, and no RAM macro. No
module reaches the 20,000 cells of ``GATESIM_BLOCK_CELLS``, so
``dv/gatesim/split_netlist.py`` gives no blocks, and the whole netlist is
verilated with the harness as one top. As for zvj, the build takes the
platform's combinational cell models and the plain flop of
``dv/gatesim/zvj_gate_flop.v``, and every flop starts at a random value
(``+verilator+rand+reset+2``).

The compare run takes the arguments of ``topo_random_small`` from
``dv/tests/tests.txt`` and refuses a line without ``--compare``. The
harness needed no change, because it reads only the ports of zvj_topo. Its
check that no assertion of the design fails is empty on the netlist,
because synthesis drops the assertions (``SYNTHESIS``). Every other check
is that of the RTL test. ``TOPO_GATESIM_TESTS`` can name more lines of the
reduced build.

Reset from X
~~~~~~~~~~~~

``make topo-gatesim-reset`` runs ``dv/gatesim/zvj_topo_gate_reset_tb.v`` on
the netlist with the platform's cell models and no initial value in any
flop. Reset is held for 8 cycles in one run and for 1 cycle in another. In
the 400 cycles after reset the testbench reads ID, enables algorithm 0 on
any two jets and commits, then sends five opened frames (one without its
last flag) and one refused first beat, and reads STATUS, FRAMES, STICKY and
FIRED[0]. A run fails on any of these:

* ``o_dec_valid``, ``o_pready`` or ``o_pslverr`` unknown in a cycle,
* ``o_dec_valid`` high in a cycle other than 32 cycles after an opened
  first beat, or low in such a cycle,
* a decision field unknown while ``o_dec_valid`` is high,
* a read that completes with unknown data or with ``o_pslverr`` high, or an
  ID other than 0x5A565401,
* an APB transfer that does not complete.

Results
~~~~~~~

We made the target on revision 5639a4f, whose RTL is that of release 1.0,
with two cores beside three layouts and the gate-level run of zvj. Every
step passed. The netlist has 37,933 cells.

.. list-table::
   :header-rows: 1

   * - step
     - time
     - peak memory
   * - synthesis
     - 1 min 28 s
     - 0.24 GiB
   * - Verilator build of netlist and harness
     - 1 min 44 s
     - 0.73 GiB
   * - compare run, ``topo_random_small``
     - 5.1 s
     - 0.01 GiB
   * - Icarus compile
     - 3.8 s
     - 0.41 GiB
   * - Icarus runs, reset of 8 and of 1 cycle
     - 3.7 s and 3.2 s
     - 0.14 GiB

The compare run passed 10,000 of 10,000 frames with the statistics of the
RTL run of the same line. In each reset run the five decisions came exactly
32 cycles after their frames, and all twelve APB transfers completed.
Earlier runs on the revisions before and after the slice split (4653b72 and
c31d722) passed in the same way, and all 20 reduced-build topo lines passed
on both of those netlists. With one output flop of ``o_dec_algo`` tied to
0 in a scratch netlist, the compare run failed, and without a reset cycle
the Icarus run failed on X.

The gate-level scripts that zvj and zvj_topo share (``dv/gatesim/synth.sh``,
``blocks.mk``, ``split_netlist.py`` and ``report.sh``) take the top, file
list and parameters from the environment since zvj_topo was added. ``make
gatesim`` of zvj passed all nine of its steps again with them on revision
fb328f5, whose zvj RTL is that of zvj release 1.0.
