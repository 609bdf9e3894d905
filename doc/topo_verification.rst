zvj_topo verification notes
===========================

zvj_topo is checked against one reference model, written from the interface
specification without the RTL bodies. The model runs
beside the RTL in the top-level harness and compares every output in every
cycle. Two units have testbenches of their own: the pair engine, whose
arithmetic is compared with the model over every index difference, and the
pair schedule, whose cover of every pair is checked at three sizes. The
C header is compared with the model's register constants and with the
register map. ``make topo-test-all`` runs all of it, ``make coverage``
measures the coverage of the topo tests, and ``make formal`` and
``make formal-sva`` prove the frame and commit rules at a small size. All
of these are part of ``make ci``.

Reference model
---------------

The model of zvj_topo is written from the interface specification alone. It
has two levels:

* The transaction level computes the pair quantities (``DETA``, ``DPHI``
  with the wrap at 72, ``DR2`` and the 16-bit mass code), unpacks beats 1
  to 3 into object slots, reads the header of beat 0, tests the index range
  and judges a whole frame against one set of settings.
* The cycle level, class ``Block``, takes the inputs of one cycle and
  returns the outputs of the same cycle. It covers frame acceptance (opened,
  refused, stray, malformed of every kind), the decision in cycle
  ``F + 32``, the APB register file with its wait states and PSLVERR rules,
  the commit rule with PENDING and the locked staging registers, counters
  and STICKY with the delays of the update table, CLEAR, saturation and
  reset.

A frame is judged once, in the cycle of its last beat, with the set it took
when it opened. Counter increments and STICKY sets are kept in a queue keyed
by the cycle at whose end they are made, so every delay is exactly the one
of the update table. At the end of a cycle the due increments are made
first, then a CLEAR of that cycle zeroes the counters, and a W1C write of
STICKY is applied before the sets of the same cycle, so a set wins.

``Block::counter(address)`` returns any register word as it is held after
the last step, which is what a read whose sample cycle is the next step
returns. ``events()`` flags ``malformed`` and ``index_error`` in the cycle
of beat ``F + 4``, when the whole frame has been seen, and not together
with ``opened``.

Mass check
----------

``topo-model-check`` compares the value that every mass code stands for
with the double-precision ``M^2`` over every ``DETA`` of 0 to 63 and every
``DPHI`` of 0 to 36 except (0, 0), and over all pairs of 70 ET codes (4 to
7, 1023, 65534, 65535, the powers of two with their neighbours and random
values in between). This gives 11.6 million cases. The worst relative error
with seed 1 is 0.106 % (ET 37347 x 59727, DETA 2, DPHI 0, code 0xAC08), and
seeds 2 to 4 give 0.102 % to 0.107 %.

The check also bounds the error for every ET pair. The tables round by at
most 0.046 % of the difference (DETA 0, DPHI 1), and the code truncates by
less than 2^-15 per mantissa and 2^-10 in the fraction, which gives a bound
of 0.150 %, well inside the 1 % target. The truncation itself is checked on
two million random pairs: the value of a code always lies at or below the
product of the integer ETs and the table difference, and within 0.104 % of
it.

The same program checks the model against the specification text without
the RTL:

* the tables are monotonic, have the end values and widths given, and
  ``COSH - COS`` is zero only at (0, 0),
* mass codes never fall when the ET product or the table difference grows,
  codes follow the double-precision mass apart from ties within 1 %, and
  the software window bound never exceeds ``m^2``,
* unpack returns what an independent pack of the frame layout put in, for
  the default and the reduced sizes, and the index range test only counts
  present objects that are read,
* judging gives the same bits with the legs of every algorithm swapped and
  with the slots in reverse order, and a directed pair fires exactly at its
  window bounds and for no changed setting,
* the block gives the decision in ``F + 32``, FRAMES from sample cycle
  ``F + 2``, MALFORMED and STICKY from ``F + 6``, drops an increment made in
  the cycle of a CLEAR, applies a commit completing in the cycle of the
  first beat to that frame and not one completing a cycle later, holds
  PENDING from ``w + 1`` to ``F_c + 1``, and forgets every frame in reset.

Each check was seen to fail on a changed copy of the model (a counter
delay, the table rounding, a fraction bit, a field position, a leg order,
the rank limit, the PENDING window, the decision latency, the phi wrap and
the refused span).

Pair testbench
--------------

``topo-pair-tb`` builds zvj_topo_pair with Verilator and drives a new pair
of operands in every cycle. The result is compared with the model
``PAIR_LAT`` = 8 cycles later, field by field. The stream contains:

* every (eta_a, eta_b) of 0 to 63,
* every (phi_a, phi_b) of 0 to 71, so the wrap is taken in both
  directions,
* ET codes 0, 1, 2, 4, 5, 0x3FE, 0x3FF, 0x400, 0x7FFF, 0x8000, 0xFFFE,
  0xFFFF and four random codes on both legs, at every ``DETA`` and ``DPHI``,
* each of these vectors again with the legs swapped,
* one million random pairs (``TOPO_PAIR_RANDOM``).

On a mismatch the first case is printed with its operands, the expected and
the seen fields, and a hint when the result belongs to a neighbouring cycle.
With seeds 1, 2 and 3 every one of the 2.2 to 3.2 million pairs matched.

Schedule check
--------------

The schedule testbench (``make topo-sched-check``) drives zvj_topo_sched at
the full, reduced and proof sizes with a distinct ET per slot that also
encodes the event, random eta, phi and leg flags, and random values on the
inputs outside the load cycle. It decodes both slots of every engine in
every schedule cycle from the ETs and fails unless, for each event, every
unordered pair appears exactly once, no engine gets one slot twice or a slot
of another event, eta and phi travel with their ET, the match bits equal the
leg match of the decoded slots, idle engine cycles carry no match and the
markers fall on cycles 0 and 10. Events come mostly 11 cycles apart with
longer gaps now and then, 60 events at each of three seeds.

The schedule is also checked at elaboration. An initial block of
zvj_topo_sched decodes the operand source of every engine and cycle from
the tables and wiring the hardware uses and stops with ``$fatal`` unless
every unordered pair of the slots comes out exactly once.

Header check
------------

``make topo-regs-header-check`` compiles ``sw/zvj_topo_regs.h`` as C99 and
in a C++ program that compares every address with the register constants of
the model and every address, field shift and mask with a table typed in
from the register map. It checks the mass helper of the header against an
exact integer evaluation of the rule of section "Mass code" for masses
``k * 2^-s`` and against a long-double evaluation for decimal masses.

Top-level harness
-----------------

``zvj_topo_sim`` is a Verilator C++ top of ``zvj_topo`` built from
``rtl/zvj_topo.f`` with ``--assert``, ``--x-assign unique`` and
``--x-initial unique``. ``zvj_topo_sim_small`` is the same harness on the
reduced build (``N_JETS = 4``, ``N_EGS = 2``, ``N_TAUS = 2``, ``N_ALGO = 4``,
``N_ETA = 32``). The harness reads the sizes from the defines ``TOPO_N_*``,
which the build sets together with the Verilator parameters, so its
``topo::Params`` always match the RTL. The targets ``build/zvj_topo_sim``,
``build/zvj_topo_sim_small`` and ``topo-test`` are in ``dv/topo/sim.mk``.

The sources are in ``dv/topo``:

* ``topo_sim.cpp`` holds the command line and the usage text.
* ``topo_bench.{h,cpp}`` drive the ports, run the APB master, step the
  model, apply the frame rules, compare, keep the corner tallies and print
  the closing report.
* ``topo_gen.{h,cpp}`` pack and parse frames and contain the two event
  sources.
* ``topo_regs.cpp`` holds the register names, our own encoding of the
  algorithm words from the register table, the settings file reader and the
  known-issues reader.
* ``topo_scenarios.cpp`` plans the stimulus of every scenario.

Every cycle the bench builds one set of inputs, drives it into the RTL,
evaluates, steps ``topo::Block`` on the same inputs and then clocks the RTL.
Cycles without a planned beat carry ``i_gt_valid`` low with random
``i_gt_first``, ``i_gt_last`` and data. Idle APB cycles carry random address,
data and strobes with ``i_psel`` low. Inside a transfer the ignored bits
(``i_paddr[1:0]``, ``i_pprot`` and the write data of a read) are random but
held for the whole transfer.

The APB master runs transfers from a queue. Each transfer has an earliest
setup cycle, and an aimed transfer fails the run if its setup phase is not in
exactly that cycle, so a tally of a race always describes what was driven. A
transfer held in reset stays in its access phase and completes after it.

Checks
~~~~~~

We run these checks in every run, with or without the model:

* Every opened frame gets exactly one decision, exactly 32 cycles after its
  first beat, in frame order, with BX ID, event number and flags of its
  header as driven. No decision comes without an opened frame or in reset.
* ``o_dec_error`` is as our own frame rules give it, and a malformed frame
  has no algorithm bit.
* ``o_pready`` is high exactly in the first access cycle of a write and the
  third of a read outside reset, never outside an access phase and never in
  reset. ``o_pslverr`` comes only with it. ID and VERSION read their values.
* The frame rules of the bench (opened, refused, stray) agree with the
  model's ``events()`` in every cycle, and our parse of beats 1 to 3 agrees
  with the model's ``unpack``.
* No assertion of the design fails.

With ``--compare`` the bench also compares every cycle with the model:
``o_dec_valid``, with it the five decision fields, and ``o_pready``,
``o_pslverr`` and the read data of every completed read. The first
mismatching decision is printed with its cycle, the frame's BX ID and event
number, the field, the expected and the seen value, and the first
mismatching APB response likewise.

The frame rules are a second implementation of section "Acceptance", written
in the bench. They decide which frames are owed a decision, so the
invariants do not depend on the model. A fault planted in them fails the run
(see below).

The closing report gives the latency histogram from the RTL outputs, the
statistics line (frames opened, malformed, refused, stray, decisions, fires
per algorithm, commits taken, APB transfers), the corner groups and the
summary lines that ``dv/run_tests.sh`` reads. A run fails when any check
fails, a required corner was not reached, or no decision passed.

Event sources
-------------

The zvj source fills tower events with zvj's generator at the given pile-up
(140 by default) on a grid of ``N_ETA`` by 72, runs zvj's ``run_event`` and
takes the five beats of ``pack_frame``. The isolation limits are set near
the median isolation of the generator, so both isolation outcomes occur.

The object source builds frames from entries. Lists have random occupancy,
are sorted by ET in most frames and carry random fields in absent entries.
The directed scenarios place objects on top of these frames at the
positions, ETs and indices they aim at.

Scenarios
---------

.. list-table::
   :header-rows: 1

   * - scenario
     - stimulus
   * - ``random``
     - frames of ``--source`` at ``--rate`` with ``--gaps``, 5 % with a
       framing error, random algorithm sets committed now and then, random
       reads, CLEAR and STICKY writes
   * - ``full_rate``
     - every entry of all three lists present, one frame every 11 cycles
   * - ``zvj``
     - zvj events with four algorithms for dijets, e/gamma pairs,
       back-to-back taus and jet with e/gamma, the rest random
   * - ``phi_wrap``, ``dphi_36``, ``deta_max``, ``saturated``,
       ``equal_positions``, ``sparse``
     - one special pair per frame for the legs of one algorithm, whose
       windows put the special value at a bound, inside or just outside
   * - ``windows``
     - one qualifying pair per frame (the other objects lie below the ET
       minimum), every algorithm with one bound of one quantity at, one step
       inside or one step outside the pair's value from the model
   * - ``legs``
     - rounds of asymmetric ET minima (30 and 20 GeV), rank limits, eta
       windows, isolation and ET minima at the objects' ET
   * - ``frame_errors``
     - every error kind at every beat in turn, refused frames from first
       beats inside running past the opened frame or not
   * - ``index_range``
     - eta of ``N_ETA`` or more and phi of 72 or more in each list, absent
       and unread entries with bad indices, indices at the edges
   * - ``refused``
     - refused first beats at every spacing 1 to 10, complete and cut short,
       refused frames inside refused ones, stray beats
   * - ``commit_race``
     - commits at ``F - 3`` to ``F + 3``, the enable bit written just before
       each commit, staging writes and STATUS reads aimed around the frame
       that takes the commit, refused frames and pauses while it waits
   * - ``counter_race``
     - CLEAR and STICKY writes in the cycle of an increment or set, one
       before and one after, and reads sampled at the update and after it,
       for every counter and STICKY bit
   * - ``reset``
     - resets of 1 to 3 cycles at every offset 0 to 40 after a first beat,
       with a write completing, a read sampled or a cut read sampled again
       in the first cycle after it, and a frame opening there
   * - ``registers``
     - reads of every register, unmapped reads and writes, writes to
       read-only registers, staging, COMMIT, CONTROL and STICKY writes with
       random strobes during traffic

Corner tallies
--------------

Corners are counted from the stimulus, the bench's frame rules and the
model (``events()``, ``active()``, ``pair_quantities``, decisions and APB
responses). A window corner counts only when the pair decides its algorithm
alone: its legs qualify, the other three windows hold and no other pair
meets all four. A commit offset counts only for a commit that the model
accepted. Each group below can be named in ``--require``, and a run prints
the count of every corner of the groups it aims at.

.. list-table::
   :header-rows: 1

   * - group
     - corners
   * - ``all_slots``
     - all 28 entries present, and so at exactly 11 cycles from the frame
       before
   * - ``zvj``
     - zvj frames, objects in all three read lists, clusters of both
       isolation outcomes
   * - ``phi_wrap``, ``dphi_36``, ``deta_max``
     - a read pair at phi 0 and 71, at ``DPHI`` 36, at ``DETA`` of
       ``N_ETA - 1``
   * - ``saturated``
     - pairs of saturated jets, of saturated clusters and mixed
   * - ``equal_positions``
     - equal eta and phi in one list and in two lists
   * - ``sparse``
     - no object, one object, each list empty with others filled
   * - ``windows``
     - the four quantities at each bound, one step inside and outside (24)
   * - ``legs``
     - ET at and one below ET_MIN, eta at and one past each bound, rank
       ``n - 1`` and ``n``, limit 0, LIST 3, isolation on jets, passing and
       failing clusters, asymmetric legs firing and not
   * - ``frame_errors``
     - valid low at beats 1 to 4, first inside at 1 to 4, last early at 0 to
       3, last missing
   * - ``index_range``
     - phi and (at ``N_ETA`` below 64) eta out of range in each list, an
       index error alone, bad indices in absent and in unread entries
   * - ``refused``, ``stray``
     - refused frames at spacing 1 to 10, complete and short, refused inside
       refused, stray beats
   * - ``commit_offsets``, ``commit_cases``, ``staging``
     - commits at ``F - 3`` to ``F + 3``, the new set deciding the taking
       frame and the one before otherwise, a refused frame and a pause while
       it waits, staging writes at ``F_c - 3`` to ``F_c + 3``, locked and just
       before the commit, PENDING read at ``F_c + 1`` and ``F_c + 2``
   * - ``clear_races``, ``sticky_races``, ``read_edges``
     - CLEAR and W1C in the cycle of an update of every counter and bit,
       reads sampled just after and at the update
   * - ``reset_offsets``, ``reset_access``
     - resets at offsets 0 to 40, a frame opening, a write, a read and a cut
       read in the first cycle after reset, stray beats after it
   * - ``register_map``
     - a read of every mapped register, unmapped reads and writes, read-only
       writes, partial strobes
   * - ``fires``
     - every algorithm firing and quiet

Test lines
----------

All lines run with ``--compare``.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - events
     - drives
   * - ``topo_full_rate_small``, ``topo_full_rate``
     - both
     - 6000, 4000
     - every entry present at one frame every 11 cycles, latency histogram
   * - ``topo_zvj_small``, ``topo_zvj``
     - both
     - 400
     - zvj events at pile-up 140
   * - ``topo_zvj_pileup_small``
     - small
     - 300
     - zvj events at pile-up 200 with gaps
   * - ``topo_settings_small``
     - small
     - 300
     - zvj events with the settings of ``dv/tests/cases/topo_dijet.txt``
   * - ``topo_phi_wrap_small``, ``topo_dphi_36_small``,
       ``topo_equal_positions_small``, ``topo_sparse_small``
     - small
     - 400
     - the pair geometry of their names
   * - ``topo_deta_max_small``, ``topo_deta_max``
     - both
     - 400
     - ``DETA`` of 31 and of 63
   * - ``topo_saturated_small``, ``topo_saturated``
     - both
     - 400
     - saturated legs, at full size also at ``DETA`` 63 and ``DPHI`` 36
   * - ``topo_windows_small``, ``topo_windows``
     - both
     - 400, 300
     - every window at both bounds, 4 and 8 algorithms
   * - ``topo_legs_small``, ``topo_legs``
     - both
     - 400, 300
     - asymmetric legs and rank limits
   * - ``topo_frame_errors_small``
     - small
     - 450
     - every frame error kind
   * - ``topo_index_range_small``, ``topo_index_range``
     - both
     - 400, 300
     - out-of-range indices in every list
   * - ``topo_refused_small``
     - small
     - 400
     - refused frames at every spacing below 11, stray beats
   * - ``topo_commit_race_small``, ``topo_commit_race``
     - both
     - 800, 600
     - commits and staging writes around a first beat
   * - ``topo_counter_race_small``
     - small
     - 600
     - counter CLEAR and STICKY races, counter reads at their updates
   * - ``topo_reset_small``, ``topo_reset``
     - both
     - 600, 500
     - resets in mid-frame and mid-pipeline, access and first beat after
   * - ``topo_registers_small``, ``topo_registers``
     - both
     - 600, 400
     - random register traffic
   * - ``topo_random_small``, ``topo_random``
     - both
     - 1000
     - random frames, faults, gaps and register traffic

Checks that fail
----------------

We planted four faults in scratch copies, never committed, and each run
failed at its first mismatch:

* The mass fraction bits of the model swapped between ``r = 1`` and
  ``r = 0``: ``windows`` fails on ``o_dec_algo``.
* FRAMES counted with a delay of 3 in the model: ``counter_race`` fails on
  the read data of FRAMES.
* A commit completing in the cycle of a first beat applied to the next frame
  in the model: ``commit_race`` fails on ``o_pslverr`` of a staging write and
  on ``o_dec_algo``.
* The bench's frame rules opening a frame 10 cycles after the last one:
  ``refused`` fails on the rule check and on the latency.

Coverage
--------

Build and runs
~~~~~~~~~~~~~~

zvj_topo is measured as a block of its own, apart from the zvj figures.
``make topo-coverage`` (``dv/coverage/topo_coverage.mk``) builds the
top-level harness twice in ``build/coverage_topo``, at the default size and
at the reduced size (``N_JETS = 4``, ``N_EGS = 2``, ``N_TAUS = 2``,
``N_ALGO = 4``, ``N_ETA = 32``). Both builds use the Verilator options of the
zvj coverage build: line and user coverage, ``--assert``,
``--x-assign unique``, ``--x-initial unique`` and ``-O1``. Toggle coverage is
not built.

``dv/coverage/run.sh topo``, the runner of the zvj coverage, runs every
``topo_`` line of ``dv/tests/tests.txt`` on its binary, two at a time, with the seed that
``dv/run_tests.sh`` gives the line. A run that fails or times out fails the
target unless its test is listed in ``dv/tests/known_issues.txt``, and so
does a test list without any ``topo_`` line. ``make coverage`` runs the
target after the zvj runs and report, so ``make ci`` includes it and no line
of the Makefile has to change.

The report is ``dv/coverage/report.sh``, the one zvj uses, pointed at
``rtl/zvj_topo.f``, ``dv/coverage/topo_exclusions.txt`` and
``dv/coverage/topo_cover_points.txt`` by the variables ``COV_FILELIST``,
``COV_EXCLUSIONS`` and ``COV_POINTS``. Without them it reads the zvj files as
before, and the zvj report of one set of runs was checked to be identical
with the old and the new script. The report merges the data of all runs and
counts the lines and branches of the files in ``rtl/zvj_topo.f`` only.
Branches are the if, else and case arms and the conditional operators that
Verilator line coverage marks in procedural code. The target fails when
lines or branches are below 90 %, when a cover point is missing from the data
or never hit, when an exclusion matches no coverage point and when a file
has no coverage points without being listed as empty. It writes
``report.txt`` and ``uncovered.txt`` in ``build/coverage_topo``.

From an empty build folder and without the compiler cache, the target took
1 min 56 s on two cores (``make topo-coverage``, one make job, each
Verilator build with two compile jobs) in two runs, while the machine
carried other load. The two builds take about 1 min 30 s and the 31 runs 26 s.

Figures
~~~~~~~

At revision ab96997, which has the slice split (``zvj_topo_slice``), every
line and branch was hit with the exclusions below applied:

.. list-table::
   :header-rows: 1

   * - file
     - lines
     - branches
   * - zvj_topo_pair.sv
     - 61 / 61
     - 12 / 12
   * - zvj_topo_slice.sv
     - 7 / 7
     - 0 / 0
   * - zvj_topo_rx.sv
     - 91 / 91
     - 28 / 28
   * - zvj_topo_regs_read.sv
     - 26 / 26
     - 11 / 11
   * - zvj_topo_regs.sv
     - 195 / 195
     - 52 / 52
   * - zvj_topo_qual.sv
     - 14 / 14
     - 4 / 4
   * - zvj_topo_sched.sv
     - 53 / 53
     - 25 / 25
   * - zvj_topo_check.sv
     - 39 / 39
     - 12 / 12
   * - zvj_topo_out.sv
     - 34 / 34
     - 18 / 18
   * - total
     - 520 / 520 (100 %)
     - 162 / 162 (100 %)

Without the exclusions the figures are 520 of 560 lines (92.9 %) and 162 of
189 branches (85.7 %), all of the difference in the constant functions and
the case default below. No stimulus had to be added.

Note that the stop of a counter at 0xFFFFFFFF shares its branch with the
cycles without an increment, so the branch figure does not show it. It is
still not driven (section "Not covered").

Exclusions
~~~~~~~~~~

``dv/coverage/topo_exclusions.txt`` has the format of the zvj file (file,
line or range, kind, reason). No reachable line is excluded.

* ``zvj_topo_pkg.sv``, ``zvj_topo_tables.sv`` and ``zvj_topo.sv`` are listed
  as empty. They hold types, constant tables, instances, elaboration checks
  and assertions, which Verilator line coverage does not instrument.
* The constant functions ``list_of`` and ``rank_of`` of zvj_topo_qual,
  ``listed_slot`` and ``mask_table`` of zvj_topo_sched and ``fan_in`` of
  zvj_topo_check are called only from localparams, so they run at
  elaboration and never in simulation. ``power`` and ``count_at`` of the
  check are also called by its initial check of the OR tree, so they are
  counted and not excluded.
* The default arm of the case on the 3-bit word index in ``algo_unpack``
  (zvj_topo_regs) cannot be selected, because each of the eight values has
  an arm of its own.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements of ``zvj_topo_cover`` in
``dv/coverage/topo_cover.sv``, which is bound into zvj_topo together with a
module that writes the coverage data from the model's ``final()``. The
report reads their counts from the user points of the merged data, as it
does for zvj. ``topo_cover_points.txt`` gives each point's name, the test
that aims at it and its condition. The report does not check the test
column.

Most points read the ports and the signals of the top level. Where a corner
needs an internal signal, it is connected through hierarchical names:

* rx ``gap_r``, ``refused_left_r`` and the input register for the frame
  errors, the refused spacings and the reset in mid-frame,
* regs ``commit_set``, ``take``, ``pending_r``, ``algo_hit``,
  ``counter_clear``, ``count_inc``, ``write_en``, ``fixed_index``,
  ``strobe_mask`` and ``sticky_set`` for the register races,
* ``pair``, ``match_r`` and ``hit`` of the slice of every engine, read
  upward as ``zvj_topo.g_engine[e].u_slice``, for DPHI 36, DETA at its
  maximum and the window bounds.

The slices have no reset and hold random values after power-up, so their
points count only in the eleven result cycles of a frame, which the cover
module finds from the schedule markers delayed by ``PAIR_LAT`` and clears in
reset. A window bound counts only when it is not the end of its field
(DETA_MIN of 0, DPHI_MAX of 63), as open windows have it. The points of
resets are not disabled in reset, and a register that starts low at time 0
keeps the power-up reset from counting as a reset start.

The counts below are summed over the 31 runs. Every point is hit.

.. list-table::
   :header-rows: 1

   * - corner
     - points
     - test
     - fewest hits
   * - all 28 slots at one frame every 11 cycles
     - ``cp_topo_all_slots_full_rate``
     - ``topo_full_rate``
     - 22,017
   * - pair across phi 0 and 71, DPHI 36, DETA at its maximum
     - ``cp_topo_phi_wrap``, ``cp_topo_dphi_36``, ``cp_topo_deta_max``
     - ``topo_phi_wrap_small``, ``topo_dphi_36_small``,
       ``topo_deta_max_small``
     - 2,407
   * - saturated leg, equal positions in two lists
     - ``cp_topo_saturated_leg``, ``cp_topo_equal_positions_lists``
     - ``topo_saturated_small``, ``topo_equal_positions_small``
     - 1,460
   * - empty list, single object
     - ``cp_topo_list_empty``, ``cp_topo_single_object``
     - ``topo_sparse_small``
     - 215
   * - each window at its minimum and maximum bound
     - ``cp_topo_{deta,dphi,dr2,mass}_{min,max}_bound``
     - ``topo_windows_small``
     - 171
   * - asymmetric legs firing, rank limit cutting an object
     - ``cp_topo_asymmetric_fire``, ``cp_topo_rank_cut``
     - ``topo_legs_small``
     - 10,674
   * - frame errors
     - ``cp_topo_valid_low``, ``cp_topo_first_inside``,
       ``cp_topo_last_early``, ``cp_topo_last_missing``
     - ``topo_frame_errors_small``
     - 299
   * - eta and phi out of range in each list
     - ``cp_topo_{eta,phi}_range_{jet,eg,tau}``
     - ``topo_index_range_small``
     - 84
   * - refused at spacing 1 to 10, refused frame cut short
     - ``cp_topo_refused_1`` to ``cp_topo_refused_10``,
       ``cp_topo_refused_cut``
     - ``topo_refused_small``
     - 36
   * - commit in the cycle of the first beat and the one after, staging
       write refused while pending
     - ``cp_topo_commit_same_cycle``, ``cp_topo_commit_next_cycle``,
       ``cp_topo_staging_locked``
     - ``topo_commit_race_small``
     - 323
   * - counter clear meeting an increment, STICKY set meeting its clear
     - ``cp_topo_clear_meets_increment``, ``cp_topo_sticky_set_meets_clear``
     - ``topo_counter_race_small``
     - 206
   * - reset in mid-frame and mid-pipeline, first beat and APB access in
       the first cycle after reset
     - ``cp_topo_reset_mid_frame``, ``cp_topo_reset_mid_pipeline``,
       ``cp_topo_first_beat_after_reset``, ``cp_topo_apb_after_reset``
     - ``topo_reset_small``
     - 89

A few conditions are narrower than the names suggest:

* ``cp_topo_all_slots_full_rate`` counts only at the default size, where
  there are 28 slots.
* ``cp_topo_asymmetric_fire`` takes an algorithm with both legs on one list
  that fires while every pair of its frame that meets the legs meets them in
  one order only. Legs on two lists meet in one order by their lists alone.
* ``cp_topo_refused_cut`` is an opening first beat that ends a refused frame
  early (``refused_left_r`` not zero).
* The eta points can only be hit at the reduced build, because a 6-bit eta
  index cannot reach 64.

Formal proofs
-------------

The proofs run zvj_topo inside the harness ``dv/formal/topo_formal.sv`` at
``N_JETS = 2``, ``N_EGS = 1``, ``N_TAUS = 1`` and ``N_ETA = 32``, which gives
4 slots, 6 pairs and a single pair engine. ``N_ALGO`` is 1, and 2 for the
commit proof so that the algorithm decode is exercised. The harness reads
``rtl/zvj_topo.f``, so the proofs follow the file list. The output of every
pair engine is cut with ``cutpoint w:*.u_pair.o_pair``, which makes the pair
results free inputs and removes the engine logic. The decision timing, the
header fields and ``o_dec_error`` do not depend on the pair results, and
``o_dec_algo`` is not checked.

The harness holds its own reference, written from the interface
specification:

* A first beat opens a frame when no frame opened in the 10 cycles before
  it since reset. Otherwise it is refused and spans 5 cycles, which end
  early at an opening. A beat without first outside both spans is stray.
* ``due_r`` shifts the opened first beats, and a decision is due 32 cycles
  after one, unless a reset came in between. A second line holds the BX ID,
  event number and flags of every beat for 32 cycles.
* The staged set is kept as the register words of the table, written by
  completed APB writes under their strobes, with unnamed bits zero. A write
  to an algorithm register or to COMMIT is locked while PENDING would read
  high (``w + 1`` to ``F_c + 1``). A commit keeps the staged set of its
  cycle ``w``, and the first frame opened at ``w`` or later moves it to the
  active reference. It is compared with ``o_active`` of zvj_topo_regs from
  ``F_c + 2``, the cycle the design notes give for the new set.

The APB master is assumed to hold address, direction, data and strobes from
the setup cycle to the access cycle that completes the transfer. Frame
inputs, data and resets are free.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 46 20 20

   * - proof
     - property
     - engine and bound
     - time
   * - ``topo.timing``
     - every opened frame has ``o_dec_valid`` exactly 32 cycles after its
       first beat (``decided_ok``), and ``o_dec_valid`` is high in no other
       cycle (``opened_ok``)
     - abc pdr, unbounded
     - 2 s
   * - ``topo.header``
     - every decision carries the BX ID, event number and flags of the first
       beat 32 cycles before it (``header_ok``)
     - smtbmc yices, k-induction to 34, unbounded
     - 30 s
   * - ``topo.unshifted``
     - a second zvj_topo gets the same inputs with ``i_gt_valid`` low in
       every cycle outside an opened frame, so it sees no refused frame and
       no stray beat. Both give the same ``o_dec_valid`` in every cycle and,
       with it, the same BX ID, event number, flags and ``o_dec_error``
       (``unshifted_ok``).
     - smtbmc yices, k-induction to 34, unbounded
     - 122 s
   * - ``topo.commit``
     - ``o_active`` equals the active reference in every cycle
       (``active_ok``), changes only in the cycle after a take
       (``active_held_ok``), and a locked write completes with PSLVERR
       (``lock_ok``)
     - abc pdr, unbounded
     - 51 s
   * - ``topo.cover``
     - a decision 11 cycles after the one before with a refused first beat
       and a stray beat in its 32 cycles, a decision with ``o_dec_error``, a
       locked write in the cycle of a take, and a take that changes the set
     - smtbmc yices, cover to 60
     - 4 s

The reference of ``topo.timing`` ignores refused and stray beats, so that
proof already shows that they never move a decision. ``topo.unshifted``
shows it directly, on every field but the algorithm bits.

abc pdr did not close ``header_ok`` or ``unshifted_ok`` in 5 minutes (it
reached frame 45), because both need the contents of the decision queue.
They are therefore proved by k-induction with these invariants, which are
asserted in the same runs:

* ``shadow_ok``, the opened first beats in ``due_r`` are 11 or more cycles
  apart and the reference gap counter counts from the newest,
* ``receiver_ok``, the gap counter and the registered valid and first of
  zvj_topo_rx equal the reference one cycle late,
* ``queue_ok``, both pointers of zvj_topo_out are below 3 and their
  difference modulo 3 equals the frames between ``o_event`` and their
  algorithm bits,
* ``clean_receiver_ok`` and ``clean_queue_ok``, the same for the second
  design.

With them every other flop of the decision path is a delay line or is
reloaded within the 32 cycles of a frame, so the induction closes once its
window holds a whole decision latency. Depth 32 is the shortest that
closes (31 and 30 are undecided), and we run 34.

SVA runs
~~~~~~~~

``dv/formal/topo_sva.sv`` is bound into the harness and asserts every
check term as ``assert property``, together with sequence forms of the same
rules:

* ``open_now |-> ##32 o_dec_valid`` and ``o_dec_valid |-> $past(open_now, 32)``,
* ``o_dec_valid |=> !o_dec_valid [* 10]``,
* a refused first beat or a stray beat is followed by no decision 32 cycles
  later,
* ``!take_r |=> $stable(active)`` and ``take_r |=> active`` equal to the
  set of the commit cycle.

Every property is disabled by reset. ``dv/formal/topo_tb.sv`` drives
200,000 cycles of random input. Each first beat draws the spacing to the
next one (11 cycles in 35 % of frames, 1 to 10 in 25 %, 12 to 80 in the
rest), so every spacing occurs, and a spacing under 5 puts a first beat
inside the frame before. A quarter of the frames lose a valid, get an early
last or miss the last. Idle cycles carry a stray beat one time in twelve,
half of the frames carry empty lists and the others random ones. Resets of
1 to 3 cycles come about every 3,000 cycles at any offset. The APB master
sends staging writes (also to unmapped algorithms), commits with and
without bit 0 and strobe 0, STATUS reads, and random reads and writes. The
run fails unless decisions with and without error, decisions with a
refused and a stray beat in their 32 cycles, opens exactly 11 cycles apart,
refused first beats at every spacing 1 to 10, stray beats, resets, commits,
takes, set changes and locked writes all occur.

.. list-table::
   :header-rows: 1

   * - run
     - sizes
     - build
     - run
   * - ``formal-sva topo proof``
     - 2 / 1 / 1, ``N_ALGO = 2``, ``N_ETA = 32``
     - 13 s
     - 1 s
   * - ``formal-sva topo full``
     - 12 / 8 / 8, ``N_ALGO = 8``, ``N_ETA = 64``
     - 41 s
     - 14 s

Both runs also carry the second design. A seeded run at each size gave
9,227 decisions, 5,867 of them with error at the proof size, and 2,844
takes out of 2,867 commits.

Planted faults
~~~~~~~~~~~~~~

Each fault was applied to a copy of the tree outside the repository, and
the topo proofs and both SVA runs were made on it. Each fault fails the
proofs named in its row and both SVA runs.

.. list-table::
   :header-rows: 1
   :widths: 16 34 26 24

   * - fault
     - change
     - failing proof checks
     - failing SVA properties
   * - decision one cycle late
     - zvj_topo_rx ``last_beat`` at gap 5
     - timing (``opened_ok``), header and unshifted (``queue_ok``)
     - decided, opened, header, unshifted, queue
   * - decision one cycle early
     - zvj_topo_check ``fire_valid_r`` from ``last_r[ACC_MARK-1]``
     - timing (``opened_ok``), header and unshifted (``opened_ok``,
       ``queue_ok``)
     - decided, opened, queue, stray
   * - refused beat restarts the spacing
     - zvj_topo_rx ``gap_r`` loaded on any first beat
     - timing (``decided_ok``), header and unshifted (``receiver_ok``)
     - decided, opened, header, unshifted, refused
   * - stray beat stalls the spacing
     - zvj_topo_rx ``gap_r`` held on a stray beat
     - timing (``opened_ok``), header and unshifted (``receiver_ok``)
     - decided, opened, header, unshifted, receiver
   * - wrong queue entry for the BX ID
     - zvj_topo_out ``o_dec_bx`` read at ``write_r``
     - header (``header_ok``) and unshifted (``unshifted_ok``), while
       timing passes
     - header
   * - commit applied one frame early
     - zvj_topo_regs loads the active set at the commit write
     - commit (``active_ok``, ``active_held_ok``)
     - active, active held
   * - refused frame takes a commit
     - zvj_topo_regs ``take`` also on ``i_refused``
     - commit (``lock_ok``)
     - active, active held, active taken, lock
   * - no lock while pending
     - zvj_topo_regs ``locked`` tied low
     - commit (``lock_ok``)
     - active, active held, active taken, lock

The k-induction runs stop at the first failing step, which is often an
invariant. To see ``unshifted_ok`` fail by itself we ran the two-copy check
without invariants and timing checks on the refused, stray and late faults.
It fails in each (abc pdr in 4 s on the stray fault, a BMC to 60 in 5 s on
the others). A BMC to 60 of the stray fault did not finish in 10 minutes.
Verilator stops at the first failing assertion, and the design's own
assertions often fire first, so the fault runs used
``+verilator+error+limit+100000`` to list every failing property. The CI
runs keep the default and fail on the first.

Run time
~~~~~~~~

``make formal`` took 3 min 6 s with the topo proofs on two jobs, which add
about 209 s of solver time, or about 105 s on two cores. ``formal-sva``
adds about 70 s. The numbers are from revision af1a1c1, which contains the
split of zvj_topo_check into ``zvj_topo_slice``. The proofs also passed
before the split, in 53 s (header), 127 s (unshifted) and 61 s (commit),
run two at a time.

Not covered
-----------

* Counters at 0xFFFFFFFF cannot be reached in these runs, so counter
  saturation is not driven.
* At the default size an eta index cannot reach ``N_ETA`` (64) in a 6-bit
  field, so eta out of range is driven only on the reduced build.
