# zvj

zvj is a fixed-latency level-1 calorimeter trigger processor for one node of
a time-multiplexed trigger. Each event arrives as 72 lane frames, one phi
index per lane, and leaves as one 256-bit, five-beat frame to the global
trigger, a constant 42 cycles after its trailer. Accepted events are read
out over AXI4-Stream. The RTL is SystemVerilog, one clock (440 MHz in the
ASAP7 reference flow) and one synchronous active-low reset.

```
 lanes (72 x 24 bit)
   |
 zvj_link_rx --- event-info queue, threshold snapshots ------------+
   |                                                               |
 zvj_calib -------+------------------+                             |
   |              |                  |                             |
 zvj_jet ----> zvj_eg_tau         zvj_sums <-- jets                |
   | jets         | e/gamma, tau     | ET, HT, MET, MHT (CORDIC)   |
 zvj_sort <-------+                  |                             |
   | lists                           |                             |
 zvj_frame_tx <----------------------+-----------------------------+
   |
   +--> global trigger frame (o_gt_*)
   +--> zvj_readout --> AXI4-Stream DAQ (o_daq_*), o_busy  <-- L1A

 APB4 --> zvj_regs (control, thresholds, counters)
            +--> table ports --> zvj_calib (gains, masks), zvj_eg_tau (isolation)
```

## Release 1.0

Release 1.0 reads 0x00000100 in the VERSION register (0x03C). It contains
every unit of the diagram above at both grids, the register header, the
documents below and the tests of `make ci`. Every layout run of the units
at 16 x 24 meets timing at both corners, and paths across cuts are timed
only in pieces (Known issues). The whole chip is synthesized and
timed at 64 x 72 (section "Layout" and the measured results). It leaves out
a layout of the whole chip, gate-level runs of the register races, resets in
flight and table writes under traffic, and the companion blocks. The first
companion block, the correlator zvj_topo, has a release of its own (section
"Topological correlator zvj_topo").

## Features

- 64 x 72 tower grid, one eta column per cycle, one event every 66 cycles
  with no dead time. A 16 x 24 build is made with
  `+define+ZVJ_N_ETA=16 +define+ZVJ_N_PHI=24`.
- Majority frame opening, bitwise-majority reference BX ID, per-lane header,
  BX, valid and CRC-16 checks, lane zeroing, per-lane error counters.
- Per-ring EM and hadronic gains, tower masks, saturation flags, per-ring
  pile-up estimate.
- 9 x 9 jets with area pile-up subtraction, e/gamma and tau clusters with
  table-based isolation, absolute (eta, phi) tie order throughout.
- Sorted top-12 jets, top-8 e/gamma and top-8 tau.
- Total ET, HT, MET and MHT through one pipelined 13-iteration CORDIC.
- 128-event object ring, L1A matching against all slots at once, 12-event
  derandomizer, AXI4-Stream records with backpressure and busy. Ring slots,
  derandomizer entries, slot expiry and the refused window are parameters
  of zvj_readout.
- APB4 register block with zero-wait writes and two-wait reads, ID and
  VERSION registers, and a C header (`sw/zvj_regs.h`). Each table is held
  in the unit that reads it and is written and read back through one narrow
  table port per unit.

The documents are in `doc/`:

- `doc/interface.rst`, the interface specification (ports, frames, registers)
- `doc/design.rst`, the design notes (algorithms, latency budget)
- `doc/verification.rst`, the verification notes (testbench, scenarios,
  table files, proofs)
- `doc/implementation.rst`, the implementation notes (synthesis, layout,
  gate-level runs)
- `doc/design_review.rst`, the review findings with their tests
- `doc/topo_interface.rst`, `doc/topo_design.rst`,
  `doc/topo_verification.rst` and `doc/topo_implementation.rst`, the same
  documents for the correlator zvj_topo

## Running

CI runs `make ci` through `.ci/run`. It runs `make lint` (Verilator `-Wall`
and slang on the full, reduced and macro builds), `make elab` (Yosys checks
for latches, loops, undriven and multiply driven nets), `make test-full`
(reference model self-check, unit testbenches, the 64 x 72 top-level tests,
register header check), `make topo-test-all` (the tests of zvj_topo), `make coverage` (the 16 x 24 top-level tests and the
unit testbenches in a coverage build, failing on any failed test),
`make formal` (SymbiYosys),
`make formal-sva` (the same properties as SVA in Verilator) and
`make mutants` (every row of the mutant table).

`make test` runs every top-level test at both grids without coverage. After
it the harness can be run by hand:

```
./build/zvj_sim --events 2000 --pileup 140 --seed 7 --compare
./build/zvj_sim --events 500 --occupancy full --latency-histogram
./build/zvj_sim --reg JET_SEED=10 --reg EG_ISO_LUT=luts/iso.hex --events 300 --compare
./build/zvj_sim --l1a-rate 1/40 --daq-stall 0.3 --events 5000
```

Every run checks the latency, the framing, the DAQ records and the L1A
bookkeeping, and `--compare` adds a bit-for-bit comparison with the reference
model. `./build/zvj_sim --help` lists the options. The scenarios, the
`--require` outcomes and the table files in `luts/` are described in the
verification notes (sections "Scenarios", "Required outcomes" and "Table
files").

Synthesis, layout and gate-level runs (`make synth`, `make pnr`,
`make pnr-report`, `make pnr-retime`, `make gatesim`) run outside CI, as
described in the implementation notes (section "Flow").

## Measured results

The CI figures are from `make ci` (`.ci/run` on a clean clone with an empty
HOME, held to two cores with `taskset`) on revision dd4a577. All 156
top-level tests pass, 72 at 64 x 72 in `make test-full` and 84 at 16 x 24
in the coverage build. It took 27 minutes, 14 of them in the mutant stage
on every row of the table. The release differs from dd4a577 in this README
and in one harness function that now serves the register model and the
lane-counter reads of the fault plan alike. After that change the lane and
register tests passed again at both grids and the counter tests at
16 x 24. The coverage run at 64 x 72 was made on 23fe515, whose RTL and
tests are those of the release.

| target | measured by | result | revision |
| --- | --- | --- | --- |
| constant latency, trailer to last frame beat, at most 48 | `make test` (`latency`, `latency_small`, checked in every run) | 42 cycles for every event at 64 x 72 and 16 x 24 | dd4a577 |
| one event every 66 cycles, no loss | `make test` (`gaps`, `back_to_back_l1a`, back-to-back frames in every random run) | no frame lost or reordered | dd4a577 |
| objects and sums bit for bit with the model | `make test` (every `--compare` run) | every frame of every test equal | dd4a577 |
| readout loses, duplicates or corrupts no accepted event | `make test` (`readout_*`, `l1a_*`, `back_to_back_l1a*`, `orbit_wrap*`), readout testbench | every matched L1A gives exactly one record equal to the model's frame, and the matches equal the L1As for the node's own crossings less those refused by the readout rules. With an L1A for every event of a back-to-back run, 500 of 500 frames at 64 x 72 and 1,000 of 1,000 at 16 x 24 give one record each | dd4a577 |
| 500 crossings of trigger latency, back-to-back accepts under a stalled DAQ | `make test` (`l1a_latency_500`, 64 x 72) | 464 L1As matched, 464 records, o_busy high 41.7 % of the run, no overflow | dd4a577 |
| MET within 0.25 GeV + 0.2 % of double precision | `make test` (every `--compare` run) | worst margin at `isolation_entries_small` (1.750 GeV against 1.675 GeV), so every event is at least 0.178 GeV inside the limit. MHT stays at least 0.193 GeV inside it | dd4a577 |
| line and branch coverage at least 90 % | `make coverage` (16 x 24) | 100.0 % of lines (1,815), 100.0 % of branches (533), 32 of 32 cover points hit | dd4a577 |
| the same at 64 x 72 | `make coverage COV_GRIDS=full COV_DIR=build/coverage_full` (outside CI) | 100.0 % of lines (1,815) and branches (533), 31 of 32 cover points. The target fails on the one it misses, two events in the event-info queue, which only the 16 x 24 timing reaches (verification notes, section "Coverage") | 23fe515 |
| sorter and readout properties | `make formal`, `make formal-sva` | all seven proofs pass, five of them unbounded, and the four SVA runs pass (verification notes, section "Formal proofs") | dd4a577 |
| mutants | `make mutants` (in `make ci`) | 87 rows, at least two in every RTL file with logic but zvj_jet and zvj_sort_rank: 75 killed, 11 proved equivalent, m63 waived as it does not elaborate, none open (verification notes, section "Mutants") | dd4a577 |
| 440 MHz (2,272 ps) at the slow corner, data pins only | `make synth` (whole chip, 64 x 72, ASAP7) | worst setup slack +481 ps, 1,268,588 cells and 4 macros (implementation notes, section "Whole-chip synthesis") | b5e45ea |
| gate-level netlist equal to the model | `make gatesim` (`gatesim-compare`, 16 x 24 netlist) | every event and record of the four `gatesim_*_small` stimuli matched the model, with L1As and o_busy, saturated towers, lane faults, BX splits and clusters of ET 256 or more beside their isolation table entry (implementation notes, section "Gate-level runs") | df779eb |
| known outputs after reset from X | `make gatesim` (`gatesim-reset`, same netlist, Icarus) | all eight checked outputs known in the 400 cycles after a reset of 8 cycles and of 1 cycle | df779eb |

The RTL of revisions b5e45ea and df779eb is that of release 1.0.

## Layout

The units are laid out at 16 x 24, by submodule where a unit is large
(implementation notes, sections "Units and cuts" and "Layout results"). A
run passes when it routes every net with no DRC violation and has no
negative slack at the WC or BC corner. Every port of a run changes no
earlier than 45.4 ps after a clock pin of the run, or after the ideal edge
in a run without flops (`sort_jet_rank`). Inputs are timed with
that minimum delay and outputs are checked against it, so the runs on the
two sides of a cut check hold against one number (implementation notes,
section "Constraints"). Slacks are in ps, and cells are standard cells
after routing, fillers excluded. Each row's figures are those of
`make pnr-report RUN=name` on the build of that run (`make pnr RUN=name`),
with the worst hold slack at BC of the paths from the run's inputs and to
its outputs. Build folders are not part of the repository, so on a fresh
clone `make pnr-report` fails until the runs are made again.

The 26 zvj runs of `syn/pnr_runs.txt` were laid out on revision 000f203,
whose RTL is that of release 1.0, and all pass:

| run | cells | util | WC setup WNS | BC hold WNS | BC hold from inputs | BC hold to outputs | result |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `link_rx` | 21,603 | 52 % | +831.4 | +19.8 | +30.2 | +19.8 | pass |
| `calib` | 46,053 | 47 % | +640.6 | +20.5 | +39.4 | +20.5 | pass |
| `frame_tx` | 3,426 | 25 % | +1,358.2 | +23.1 | +46.6 | +23.1 | pass |
| `jet_strip` | 20,333 | 52 % | +1,035.4 | +18.4 | +33.4 | +18.4 | pass |
| `jet_window` | 51,819 | 50 % | +383.1 | +13.4 | +30.6 | +13.4 | pass |
| `jet_pileup` | 2,468 | 48 % | +761.9 | +21.8 | +80.6 | +21.8 | pass |
| `jet_cand` | 7,013 | 48 % | +1,015.0 | +19.9 | +29.6 | +22.1 | pass |
| `jet_glue` | 767 | 25 % | +1,435.0 | +24.1 | +48.5 | +24.1 | pass |
| `eg_tau_strip` | 25,163 | 55 % | +1,237.0 | +19.5 | +31.4 | +21.0 | pass |
| `eg_tau_window` | 50,445 | 52 % | +560.4 | +14.9 | +30.4 | +14.9 | pass |
| `eg_tau_iso` | 21,294 | 34 % | +1,165.7 | +17.6 | +27.7 | +17.6 | pass |
| `iso_table` | 19,069 | 47 % | +445.3 | +19.8 | +70.2 | +19.8 | pass |
| `eg_tau_glue` | 890 | 26 % | +1,467.7 | +24.1 | +48.7 | +24.1 | pass |
| `sort_jet` | 38,065 | 32 % | +640.5 | +20.3 | +29.6 | +20.3 | pass |
| `sort_jet_net` | 13,077 | 49 % | +855.7 | +23.1 | +33.5 | +25.2 | pass |
| `sort_jet_rank` | 14,896 | 46 % | +426.5 | +60.9 | +60.9 | +60.9 | pass |
| `sort_clu` | 27,278 | 47 % | +684.5 | +20.2 | +30.8 | +20.2 | pass |
| `sort_clu_net` | 24,922 | 48 % | +1,006.0 | +21.2 | +41.8 | +22.0 | pass |
| `sums_select` | 5,213 | 36 % | +845.8 | +20.1 | +40.9 | +20.1 | pass |
| `cordic` | 11,664 | 46 % | +761.2 | +25.0 | +36.2 | +26.4 | pass |
| `met_vector` | 20,549 | 46 % | +624.2 | +25.8 | +48.5 | +28.8 | pass |
| `mht_vector` | 27,944 | 46 % | +273.6 | +22.8 | +42.1 | +22.8 | pass |
| `sums_store` | 2,492 | 52 % | +1,181.2 | +25.8 | +60.5 | +25.8 | pass |
| `sums_glue` | 677 | 22 % | +917.5 | +26.5 | +27.8 | +26.5 | pass |
| `readout` | 37,744 and 4 macros | 31 % | +913.4 | +9.5 | +34.5 | +19.8 | pass |
| `regs` | 8,389 | 48 % | +678.8 | +24.2 | +29.0 | +24.2 | pass |

## Topological correlator zvj_topo

zvj_topo is a block of its own for the global trigger. It takes the merged
stream of zvj frames, one event at most every 11 cycles, forms all 378 pairs
of the 12 jets, 8 e/gamma and 8 tau clusters of each event on 35 pair
engines in 11 cycles, and judges up to eight programmable pair algorithms on
Delta-eta, Delta-phi, Delta-R squared and invariant mass. Every opened frame
gets one decision word (BX ID, event number, flags, FRAME_ERROR and one bit
per algorithm) 32 cycles after its first beat. Its file list is
`rtl/zvj_topo.f`, its C header `sw/zvj_topo_regs.h`, and it shares no RTL
with zvj.

```
 frames (5 x 256 bit) --> zvj_topo_rx --> zvj_topo_qual --> zvj_topo_sched --> 35 x zvj_topo_slice
                              |                ^                                 (pair engine, windows)
 APB4 <--> zvj_topo_regs -----+-- active set --+------------------> zvj_topo_check <------+
                ^                                                   (event OR)
                +------------------------ zvj_topo_out <-------------+--> o_dec_*
```

- Frame acceptance with the 11-cycle spacing rule, beat checks, refused
  frames, stray beats and index range checks, with a decision for every
  opened frame, malformed or not.
- Mass from constant COSH and COS tables with 18 fraction bits
  (`rtl/zvj_topo_tables.sv`, generated by `luts/make_topo_tables.py`) and
  two 16 x 16 multiplies, compared as a 16-bit exponent and fraction code.
- Legs by list, rank limit, ET minimum, eta window and isolation, judged in
  both orders of a pair.
- Staged settings with a COMMIT register and a PENDING bit, taken whole by
  the first frame opened from the commit's cycle on, and 32-bit saturating
  counters with one clear.
- List sizes, algorithm count and eta range are parameters. The reduced
  build (4 jets, 2 e/gamma, 2 tau, 4 algorithms, 32 eta indices) runs the
  same tests.

`make topo-test-all` runs the model self-check, the pair engine and schedule
testbenches, the header check and the topo lines of `dv/tests/tests.txt`.
After it the harness can be run by hand:

```
./build/zvj_topo_sim --events 2000 --seed 7 --compare --latency-histogram
./build/zvj_topo_sim --source zvj --settings dv/tests/cases/topo_dijet.txt --events 300 --compare
./build/zvj_topo_sim_small --scenario commit_race --events 500 --compare
```

Every run checks one decision per opened frame at 32 cycles, the framing and
the APB handshake, and `--compare` adds a cycle-by-cycle comparison of the
decisions and register reads with the reference model.
`./build/zvj_topo_sim --help` lists the options, the settings file format
and the corner groups.

### Release 1.0 of zvj_topo

zvj_topo 1.0 reads 0x00000100 in its VERSION register (0x004). It has every
unit of the diagram above at both sizes, the register header, its four
documents, the tests, coverage, proofs and mutants of `make ci`, a layout
of every unit, and gate-level runs of the reduced build.

The CI figures are from `make ci` (`.ci/run` on a clean clone with an empty
HOME, held to two cores with `taskset` while layouts and gate-level runs
used the other cores) on revision 0c9f331, which ran both blocks in 45
minutes. Later commits change this README, the implementation notes of
zvj_topo and the coverage runner, which now serves both blocks; `make
coverage` gave the same figures with it.

| target | measured by | result | revision |
| --- | --- | --- | --- |
| one frame every 11 cycles, no loss | `make topo-test-all` (`topo_full_rate`, `topo_full_rate_small`) | 20,000 and 30,000 frames with every list entry present, one decision each | 0c9f331 |
| one decision per opened frame at a constant latency of at most 40 | `make topo-test-all` (checked in every run), `make formal` (`topo.timing`) | 32 cycles for every frame, malformed ones included; proved unbounded at 2/1/1 | 0c9f331 |
| refused frames and stray beats never shift a decision | `make formal` (`topo.timing`, `topo.unshifted`) | proved unbounded at 2/1/1 | 0c9f331 |
| a commit is applied whole at one frame | `make formal` (`topo.commit`), `make topo-test-all` (`topo_commit_race`, `topo_commit_race_small`) | proved unbounded at 2/1/1 with two algorithms; every decision equal to the model around every commit offset | 0c9f331 |
| decisions, pair quantities and counters bit-exact with the model | `make topo-test-all` (every `--compare` run, `topo-pair-tb`) | every decision and register read of every test equal; every pair of the engine testbench equal | 0c9f331 |
| mass within 1 % of double precision for legs of 2 GeV or more | `make topo-model-check` | worst 0.106 % over every Delta-eta and Delta-phi at 70 ET codes, bound 0.150 % | 0c9f331 |
| schedule covers every pair once per event | `make topo-sched-check` | at 12/8/8, 4/2/2 and 2/1/1 | 0c9f331 |
| line and branch coverage at least 90 % | `make coverage` (`topo-coverage`, both sizes) | 100.0 % of 520 lines and 162 branches, 48 of 48 cover points (verification notes of zvj_topo, section "Coverage") | 0c9f331 |
| mutants | `make mutants` (rows m88 to m118) | 30 rows: 25 killed, 5 proved equivalent, none waived or open | 0c9f331 |
| 440 MHz (2,272 ps) at the slow corner, data pins only | `make topo-synth` | worst setup slack +948 ps, 305,827 cells | a9e5cd6 |
| gate-level netlist equal to the model | `make topo-gatesim` (`topo-gatesim-compare`, reduced build) | 10,000 of 10,000 frames of `topo_random_small` matched | 5639a4f |
| known outputs after reset from X | `make topo-gatesim` (`topo-gatesim-reset`, Icarus) | o_dec_valid, o_pready and o_pslverr known after resets of 8 and 1 cycles | 5639a4f |

The layout is made unit by unit at the default size, because the block has
about 300,000 cells: one pair engine with its window checks
(`topo_slice`, one of 35), the units rx, qual, sched, out and regs, and the
cells of the top level (`topo_glue`). The runs take the flow and SDC of
zvj, and their figures are those of `make pnr-report RUN=name` on the
build of `make pnr RUN=name`. Slacks are in ps. These runs were laid out
on revision 000f203, whose RTL is that of release 1.0, and all pass with
every net routed and no DRC violation:

| run | cells | util | WC setup WNS | BC hold WNS | BC hold from inputs | BC hold to outputs | result |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `topo_slice` | 7,777 | 49 % | +723.9 | +23.7 | +33.6 | +23.7 | pass |
| `topo_rx` | 8,624 | 32 % | +785.6 | +22.2 | +30.2 | +22.2 | pass |
| `topo_qual` | 27,682 | 25 % | +839.9 | +16.8 | +57.2 | +16.8 | pass |
| `topo_sched` | 23,628 | 13 % | +820.7 | +13.3 | +34.5 | +13.3 | pass |
| `topo_out` | 1,003 | 54 % | +1,218.1 | +25.5 | +37.2 | +25.5 | pass |
| `topo_regs` | 21,113 | 52 % | +540.0 | +17.9 | +35.3 | +17.9 | pass |
| `topo_glue` | 8,386 | 13 % | +1,160.9 | +19.8 | +43.6 | +19.8 | pass |

As for zvj, build folders are not part of the repository.

## Known issues

- A port's maximum delay is 20 % of the cycle on both sides of a cut, so
  the sending run may take up to 80 % of the cycle before its output and
  the receiving run up to 80 % after its input. A path through n runs is
  therefore shown to meet setup only where their WC setup slacks add up to
  at least n - 1 times 1,323.2 ps (the cycle less twice the 20 % budget
  and the 40 ps setup uncertainty). Each run's slack is that of its worst
  path, which need not cross the cut. Within the units, with the runs
  that meet at a cut read from the instances of the RTL, the following
  chains fall short, so the layout does not show that their paths across
  those cuts meet setup:

  | runs | WC setup WNS added, `make pnr-report` (ps) | needed (ps) |
  | --- | --- | --- |
  | `sort_jet`, `sort_jet_rank`, `sort_jet` | 1,707.5 | 2,646.4 |
  | `sort_jet_net`, `sort_jet_rank`, `sort_jet` | 1,922.7 | 2,646.4 |
  | `sort_jet_net`, `sort_jet`, `sort_jet_rank`, `sort_jet` | 2,563.2 | 3,969.6 |
  | `sums_select`, `mht_vector` | 1,119.4 | 1,323.2 |
  | `mht_vector`, `sums_glue` | 1,191.1 | 1,323.2 |
  | `met_vector`, `sums_glue`, `cordic` | 2,302.9 | 2,646.4 |
  | `mht_vector`, `sums_glue`, `cordic` | 1,952.3 | 2,646.4 |
  | `regs`, `eg_tau_iso`, `iso_table` | 2,289.8 | 2,646.4 |

  The boundaries between units, where zvj_top joins runs of different
  units, follow the same rule and have not been listed in full. One of
  them falls short: `regs` to `calib` (1,319.4 of 1,323.2 ps). The
  whole-chip synthesis times these paths end to end, without wires.
- The flow times WC and BC in one OpenSTA session with the WC libraries
  read first, and its BC figures depend on that order. Timed with the FF
  libraries alone (`make pnr-retime RUN=name CORNERS=BC`), the worst BC
  hold slack of the 33 runs moves by -1.9 to +4.9 ps, the hold slack from
  their inputs and to their outputs by -2.3 to +3.3 ps and the BC setup
  WNS by -57.7 to -0.7 ps. Every slack stays positive, the lowest hold
  slack being +12.1 ps (`topo_sched`). The tables give the flow's figures.
- The glue runs lay out the cells at the parent's own level but not its
  wiring between submodules and ports, and paths through a cut instance are
  timed only in pieces against the port budget, because the whole chip is
  too large to route on these 23 GB machines and its parents are laid out
  without their cut children.
- Resets in flight, table writes under traffic, counter saturation and the
  register races have run only on the RTL, not on the gate-level netlist,
  because `make gatesim` runs four stimuli chosen for the data path, the
  lane faults and the readout.
- `bit_race` and `counter_race` aim their reads with the harness's own
  delays, so their race counts are counted on the harness's timeline.
  FRAME_OPEN is not read while CTRL.ENABLE or the lane enables change,
  because `bit_race` moves FRAME_OPEN only with frames and idle crossings.
  `counter_race` meets the RECORDS_SENT and BUSY_CYCLES updates less often
  than the others, because they depend on when the DAQ accepts a word.
- Only the `isolation_entries` tests judge clusters by every isolation table
  entry, with no pile-up, no saturated tower, the reset gains and limits
  below 0x100, because the clusters of the other tests reach only part of
  each table.
- The mutant m63 does not elaborate and is waived. m71 and m87 are killed
  only by `sums_tb`, which drives random tags on invalid beats. Every
  top-level test misses them, because link_rx holds the tag after the last
  column. The m64 and m54 proofs hold at the sizes of the formal harnesses
  only.
- `sums_tb` has no reset in the middle of a run, so resets in flight are
  checked for the sums at the top level only (`reset_sweep_small`).
- zvj_topo's counters are never driven to saturation, because no test
  reaches 0xFFFFFFFF, and an eta index out of range is driven only on the
  reduced build, because a 6-bit eta cannot reach 64.
- The zvj_topo proofs cut the pair engine outputs, so they say nothing of
  the algorithm bits, which the simulation compares with the model. Two of
  them lean on invariants that name registers of zvj_topo_rx and
  zvj_topo_out.
- The zvj_topo layout is made unit by unit, and the glue run lays out the
  cells of the top level only, so paths through a cut unit are timed in
  pieces against the port budget, as for zvj.
