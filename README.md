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

 APB4 --> zvj_regs (control, thresholds, tables, counters)
```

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
- APB4 register block with zero-wait writes and two-wait reads, and a C
  header (`sw/zvj_regs.h`).

The interface is specified in `doc/interface.rst`, the algorithms and the
latency budget in `doc/design.rst`, the testbench in `doc/verification.rst`,
and the review findings with their tests in `doc/design_review.rst`.

## Running

The test command, which CI runs through `.ci/run`:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the full, reduced and
macro builds), `make elab` (Yosys: no latch, loop, undriven or multiply
driven net), `make test` (reference model self-check, unit testbenches, all
top-level tests, register header check), `make coverage`, `make formal`
(SymbiYosys), `make formal-sva` (the same properties as SVA in Verilator)
and `make mutants`.

After `make test` the harness can be run by hand:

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

## Synthesis, layout and gate-level runs

These run outside CI.

- `make synth` synthesizes zvj_top at 64 x 72 for ASAP7 and times it at
  440 MHz at the slow corner, data pins only (`bash syn/synth.sh UNIT` does
  one unit).
- `make pnr` lays out every run of `syn/pnr_runs.txt` in turn with the
  OpenROAD flow scripts, `make pnr RUN=name` one of them, and
  `make pnr-report` prints one table from their reports. It fails when a
  report, a section of one or a line is missing or cannot be read, and when
  a run has an unrouted net, a DRC violation or negative slack.
- `make gatesim` synthesizes zvj_top at 16 x 24 and runs the netlist in the
  harness (`make gatesim-compare`) and, from X, in Icarus
  (`make gatesim-reset`).

One `syn/config.mk` and one `syn/zvj.sdc` serve every run, and the run's top,
grid, parameters and cut pick the design. The whole chip is about 1.28
million cells at 64 x 72 and 549,000 at 16 x 24, far past what routes on
these 24 GB machines (about 60,000 ASAP7 cells take 18 GB), so the layout
goes unit by unit at 16 x 24. A unit past about 45,000 cells there is laid
out by its submodules. The `cut` column of `syn/pnr_runs.txt` removes named
submodule instances from a run during synthesis (`syn/cut.tcl`) and makes
their ports ports of the run, so that a parent with a large child can be
laid out without it. A path through a cut instance is then timed in pieces
against the port budget, not end to end.

| unit | cells at 16 x 24 | layout runs (cells at 16 x 24) | left outside runs |
| --- | --- | --- | --- |
| zvj_link_rx | 15,912 | `link_rx` | none |
| zvj_calib | 38,310 | `calib` | none |
| zvj_jet | 65,929 | `jet_strip` (15,700), `jet_window` (43,800), `jet_cand` (3,147), `jet_pileup` (2,236) | about 264 (column info, seed threshold) |
| zvj_eg_tau | 78,891 | `eg_tau_strip` (17,300), `eg_tau_window` (37,500), `eg_tau_iso` (23,013) | 503 (column info, thresholds) |
| zvj_sums | 62,724 | `sums_select` (2,524), `cordic` (11,200), `met_vector` (16,600), `mht_vector` (20,700), `sums_store` (1,849) | about 345 (tag and kind beside the CORDIC, its input select) |
| zvj_frame_tx | 1,302 | `frame_tx` | none |
| zvj_readout | 30,900 and 4 macros | `readout` | none |
| zvj_regs | 41,067 before the pipelined read | `regs` | none |
| zvj_sort | 209,264 | `sort_jet` (40,237, without its network and compare matrices), `sort_jet_net` (11,174), `sort_jet_rank` (14,210, serves all three matrices), `sort_clu` (32,590, without its network, serves e/gamma and tau), `sort_clu_net` (24,315) | none (wiring only) |

Cells come from the synthesis step of the flow (`ZVJ_RUN=name bash
syn/synth.sh` for one run, `ZVJ_GRID=small bash syn/synth.sh UNIT` for a
unit). A run synthesized alone can differ from the same module inside its
unit (the jet network has 11,174 cells alone and 9,733 inside). Runs with
many ports for their cells take a low utilisation so that the die edge
holds every pin (`eg_tau_iso` enters both isolation tables as 4,096 ports).
`sort_jet_rank` has no flops and is timed in to out against a virtual
clock.

The SDC gives every input 20 % of the cycle at most and 10 % at least, every
output 20 % at most and nothing at least, all taken from the clock pin of one
of the block's own flops, so that after clock tree synthesis a port sees the
same insertion delay as a neighbouring unit's flop would. The clock
uncertainty is 40 ps for setup and 10 ps for hold, where jitter cancels, and
the input transition is 20 ps. Hold is repaired with 10 ps to spare. The reset is a false path until the clock tree
is built, because it is unbuffered before placement, and `syn/reset_timing.tcl`
removes that exception before clock tree synthesis, so it is timed from then
on. Both corners (WC and BC) are timed at 2,272 ps.

## Measured results

Simulation, coverage, formal and mutant figures are from `make ci` (run by
`.ci/run` on a clean clone) on revision 8298cb8, where all 90 top-level
tests pass. The other figures name their revision.

| target | measured by | result |
| --- | --- | --- |
| constant latency, trailer to last frame beat, at most 48 | `make test` (`latency`, `latency_small`, checked in every run) | 42 cycles for every event at 64 x 72 and 16 x 24 |
| one event every 66 cycles, no loss | `make test` (`gaps`, back-to-back frames in every random run) | no frame lost or reordered |
| objects and sums bit for bit with the model | `make test` (every `--compare` run) | every frame of every test equal |
| readout loses, duplicates or corrupts no accepted event | `make test` (`readout_*`, `l1a_*`, `orbit_wrap*`), readout testbench | every matched L1A gives exactly one record equal to the model's frame, and the matches equal the L1As for the node's own crossings less those refused by the readout rules |
| 500 crossings of trigger latency, back-to-back accepts under a stalled DAQ | `make test` (`l1a_latency_500`, 64 x 72) | 464 L1As matched, 464 records, o_busy high 41.7 % of the run, no overflow |
| MET within 0.25 GeV + 0.2 % of double precision | `make test` (every `--compare` run) | worst error 0.068 GeV (1.750 GeV against 1.682 GeV, `readout_too_old_small`), so every event is at least 0.185 GeV inside the limit. MHT stays inside the same limit |
| line and branch coverage at least 90 % | `make coverage` (16 x 24) | 100.0 % of lines (1,778), 100.0 % of branches (515), 32 of 32 cover points hit |
| line and branch coverage at least 90 %, 64 x 72 | `make coverage COV_GRIDS=full COV_DIR=build/coverage_full`, outside CI, revision 5024039 | 99.9 % of lines, 99.6 % of branches, 31 of 32 cover points (verification notes, section "Coverage") |
| sorter and readout properties | `make formal` | all seven proofs pass, five of them unbounded (verification notes, section "Formal proofs") |
| mutants | `make mutants` | 28 of 30 killed, 2 waived as equivalent (`dv/mutants/waived.tsv`). Three rows whose lines left their files (m02, m15, m27) were replaced by m31 to m33 |

`.ci/run` on a clean clone of revision 8298cb8 passed in 42 minutes on
this machine while two layouts and the end of a whole-chip synthesis ran
beside it. An earlier CI run with the machine to itself took 37 minutes.

Whole-chip synthesis for ASAP7 and static timing at the slow corner at
440 MHz (2,272 ps), data pins only (`make synth` on revision d72ea7f, whose
RTL is that of this revision, 1 hour 47 minutes and 5.5 GB on two cores
beside two layouts):

| unit | cells | worst setup slack (ps) | worst path |
| --- | --- | --- | --- |
| zvj_link_rx | 35,064 | +1,455 | slot counter into the event number |
| zvj_calib | 118,068 | +948 | gain multiply |
| zvj_jet | 187,665 | +1,021 | column mask fan-out into the window maxima |
| zvj_eg_tau | 226,377 | +1,163 | column mask fan-out into the window edge ET |
| zvj_sort | 412,922 | +1,325 | network side bits of the jet top-k into its column register |
| zvj_sums | 174,420 | +609 | MHT vector fold into its term |
| zvj_frame_tx | 1,123 | +1,677 | event-info queue head into the frame |
| zvj_readout | 31,442 | +1,241 | TREADY into o_busy |
| zvj_regs | 64,637 | +1,314 | PENABLE into the tower mask write |
| zvj_top glue | 3,389 | | |
| whole chip | 1,255,107 and 4 macros | +609 | |

The ten kept instances with the most cells of their own level (children that
synthesis flattened included) from the same run:

| instance | cells |
| --- | --- |
| u_jet.u_window | 131,436 |
| u_eg_tau.u_window | 114,488 |
| u_calib | 109,535 |
| u_sums.u_mht_vector | 69,672 |
| u_eg_tau.u_iso | 60,299 |
| u_sums.u_met_vector | 58,083 |
| u_regs | 53,602 |
| u_eg_tau.u_strip | 51,436 |
| u_sort/u_tau_topk/u_net | 51,111 |
| u_sort/u_eg_topk/u_net | 51,111 |

The memories map to three fakeram7_256x256 macros (object ring) and one
fakeram7_64x256 (derandomizer). The timing check for loops, unclocked and
unconstrained endpoints (`sta_check_setup.rpt`) was empty, and the
synthesis log maps no latch.

Layout of the units at 16 x 24 (`make pnr`, then `make pnr-report`):

| run | cells | area um2 | util | routed nets | DRC | WC setup WNS / TNS | WC hold WNS / TNS | BC setup WNS / TNS | BC hold WNS / TNS | result | revision |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `frame_tx` | 2,889 | 333 | 23 % | 3,590 of 3,590 | 0 | +1,394.0 / 0 | +49.6 / 0 | +1,589.0 / 0 | +5.0 / 0 | pass | 3812283 |
| `cordic` | 11,860 | 1,599 | 47 % | 11,215 of 11,215 | 0 | +803.3 / 0 | +57.8 / 0 | +1,392.2 / 0 | +15.8 / 0 | pass | 142cd40 |
| `link_rx` | 18,981 | 3,263 | 50 % | 18,394 of 18,394 | 0 | +838.7 / 0 | +45.8 / 0 | +1,373.7 / 0 | +15.7 / 0 | pass | 77ee2cc |
| `jet_strip` | 19,105 | 2,626 | 50 % | 18,440 of 18,440 | 0 | +1,029.3 / 0 | +75.1 / 0 | +1,688.4 / 0 | +16.1 / 0 | pass | 96e0716 |
| `eg_tau_strip` | 20,358 | 3,205 | 49 % | 19,641 of 19,641 | 0 | +1,230.6 / 0 | +46.8 / 0 | +1,687.5 / 0 | +15.7 / 0 | pass | b5b5e8f |
| `met_vector` | 20,267 | 2,608 | 46 % | 19,453 of 19,453 | 0 | +633.0 / 0 | +55.0 / 0 | +1,198.5 / 0 | +22.8 / 0 | pass | 0397bee |
| `jet_cand` | 5,031 | 1,018 | 42 % | 5,108 of 5,108 | 0 | +1,012.0 / 0 | +43.1 / 0 | +1,427.6 / 0 | +12.9 / 0 | pass | 6589131 |
| `jet_pileup` | 2,430 | 311 | 47 % | 2,213 of 2,213 | 0 | +760.5 / 0 | +82.8 / 0 | +1,313.7 / 0 | +31.3 / 0 | pass | 6589131 |
| `sums_select` | 3,932 | 522 | 31 % | 4,007 of 4,007 | 0 | +849.6 / 0 | +109.4 / 0 | +1,360.2 / 0 | +46.9 / 0 | pass | 6589131 |
| `sums_store` | 2,248 | 321 | 49 % | 2,091 of 2,091 | 0 | +1,179.0 / 0 | +83.8 / 0 | +1,494.8 / 0 | +36.1 / 0 | pass | 806a5aa |
| `sort_jet_net` | 11,924 | 1,797 | 47 % | 11,431 of 11,431 | 0 | +852.2 / 0 | +49.9 / 0 | +1,337.5 / 0 | +18.3 / 0 | pass | 69048af |
| `sort_jet_rank` | 14,896 | 1,634 | 46 % | 14,951 of 14,951 | 0 | +426.5 / 0 | +361.9 / 0 | +905.8 / 0 | +288.1 / 0 | pass | d72ea7f |
| `sort_clu_net` | 23,859 | 3,608 | 47 % | 23,105 of 23,105 | 0 | +1,003.5 / 0 | +43.0 / 0 | +1,428.0 / 0 | +16.0 / 0 | pass | 69048af |
| `mht_vector` | 27,728 | 3,580 | 46 % | 26,866 of 26,866 | 0 | +286.9 / 0 | +54.0 / 0 | +1,028.3 / 0 | +21.5 / 0 | pass | 269dfb1 |

Slacks are in ps, cells are standard cells after routing, fillers excluded.
`frame_tx` ran without a hold margin and `cordic` and `jet_strip` with a
hold uncertainty of 40 ps and a 20 ps margin, both stricter than today's
SDC. The RTL of those units has not changed since. `cordic` took 23 minutes
and 4.3 GB on four cores, `link_rx` and `jet_strip` about 95 minutes and
6.6 GB on three cores under a heavy load, `eg_tau_strip` and `met_vector`
56 and 52 minutes and 6.9 and 6.3 GB, the four small runs 14 to 29
minutes and at most 2.7 GB on two cores each. `sort_jet_net` and
`sort_jet_rank` took 43 and 50 minutes and 4.6 and 3.0 GB on three cores,
`sort_clu_net` 93 minutes and 8.3 GB, and `mht_vector` 48 minutes and
8.7 GB on five cores.
`sort_jet_rank` has no flops, so its paths run from input to output against
the virtual clock. The RTL of every run above is that of this revision.
`eg_tau_iso` did not finish (see the known issues), and the other runs of
`syn/pnr_runs.txt` have not been made, so `make pnr-report` fails on this
revision.

Gate-level runs (`make gatesim`) use the 16 x 24 netlist of zvj_top
(`make gatesim-synth`). The netlist was synthesized on revision 6d00462
(533,277 cells, 4 of them RAM macros, 46 minutes and 2.5 GB). The RTL, the
flow configuration, the SDC and the synthesis script have not changed since,
so it is the netlist of the current RTL. The runs below were made on
revision af63cd0.

- `make gatesim-compare` runs the harness on the netlist with the platform's
  combinational cell models, the RAM macro models and the plain flop of
  `dv/gatesim/zvj_gate_flop.v`. A whole-netlist Verilator build holds about
  5 GB before it starts code generation and did not finish in 30 minutes,
  so `dv/gatesim/split_netlist.py` writes one file per module and every
  module of 20,000 cells or more is built alone as a Verilator library, two
  at a time (21 minutes and 2.1 GB under load, of which 7.5 minutes for the
  top and the harness). The test is the RTL test `gatesim_stimulus_small`
  of `dv/tests/tests.txt`: the `readout` scenario with 40 events and an L1A
  in every crossing, with the gains and tower masks of `dv/tests/cases/`,
  the isolation tables of `luts/`, BUSY_THRESHOLD at 4 and a DAQ that stalls
  in half of the cycles. On the netlist every event and record matched the
  model: 40 events with jets, both cluster kinds and nonzero sums, 380 L1As
  (17 withheld while o_busy was high), 33 records, o_busy rising 6 times and
  high in 377 cycles, 125 isolated and 195 non-isolated e/gamma clusters and
  82 and 238 tau clusters (16 seconds). The target fails below 20 such
  events, without a record, when o_busy never rises at the port, or when a
  cluster kind lacks isolated or non-isolated clusters. The earlier stimulus
  (`--daq-stall 0.3`, reset tables) also passed on this netlist.
- `make gatesim-reset` starts the netlist from X in Icarus with the
  platform's cell models and no initial value anywhere, holds reset for 8
  cycles in one run and for 1 cycle in another, and then checks o_gt_valid,
  o_gt_first, o_gt_last, o_daq_tvalid, o_daq_tlast, o_busy, o_pready and
  o_pslverr in each of the next 400 cycles. Both runs pass with all eight
  outputs known in all 400 cycles (Icarus compile 1.7 minutes and 5.7 GB,
  each run about 3 minutes and 2.0 GB). An earlier netlist (revision
  96e0716) failed on o_pslverr until the first register read completed,
  because the read error flop had no reset.

## Known issues

- The layout is not complete. Of the 22 runs in `syn/pnr_runs.txt`,
  `frame_tx`, `cordic`, `link_rx`, `jet_strip`, `eg_tau_strip`,
  `met_vector`, `jet_cand`, `jet_pileup`, `sums_select`, `sums_store`,
  `sort_jet_net`, `sort_jet_rank`, `sort_clu_net` and `mht_vector` pass.
  `calib`, `jet_window`, `eg_tau_window`, `readout`, `regs`, `sort_jet` and
  `sort_clu` have not been made (about 264,000 cells before layout, some 17
  hours of runs here one at a time). The earlier `link_rx`
  attempts missed hold at BC or stopped at the flow's limit of hold buffers,
  because inputs were timed against the ideal clock edge and hold carried
  the 40 ps of jitter. Both were changed in `syn/zvj.sdc` before the passing
  run.
- `eg_tau_iso` misses its layout after two attempts. Both were killed by the
  out-of-memory killer in the first pass of detailed routing, at 5 %
  utilisation with 14.3 GB (revision d72ea7f) and at 9 % with 16.9 GB after
  a fifth of the pass (revision 8298cb8), each beside another layout on this
  23 GB machine. The best figures are from the second attempt after global
  routing: 32,276 instances, setup slack +753.8 ps and hold slack +10.2 ps at
  WC, no negative TNS. The run has about 6,700 port bits, most of them the
  two isolation tables, so a layout that takes the tables from registers
  inside the run, or one run per cluster kind, would need far fewer pins.
- About 260, 500 and 350 cells of zvj_jet, zvj_eg_tau and zvj_sums (column
  info, thresholds, the tag line beside the CORDIC) sit in no layout run.
  Paths through a cut instance are timed only in pieces against the port
  budget.
- The pipelined register read took zvj_regs from 84,093 to 63,752 cells at
  64 x 72 (`bash syn/synth.sh zvj_regs`, revisions 3812283 and 315b23a), and
  it has 64,637 in the whole-chip run. What remains is mostly the table
  flops with their write logic and the saturating counters.
- The gate-level compare run has no saturated tower, link error or BX
  split, and no cluster of ET 256 or more beside an isolation table entry.
- The `bit_race` scenario aims its reads with the harness's own delays, so
  its race counts are counted on the harness's timeline. FRAME_OPEN is not
  read while CTRL.ENABLE or the lane enables change.
- `counter_race` aims its reads at the L1A and frame-fault updates, whose
  cycles it knows. RECORDS_SENT and BUSY_CYCLES depend on when the DAQ
  accepts a word, so their reads fall in the gaps and meet their updates
  less often than the aimed ones. The scenario's own L1As ignore o_busy, as
  the upstream does within its busy reaction of 120 crossings.
- The tables of the `tables_files` tests isolate 1 of 480 clusters of each
  kind. The `tables_mixed` tests isolate about half, but their clusters
  reach few ET bins. None of ET 256 or more lies beside a table entry, and at
  64 x 72 only 54 e/gamma and 77 tau table entries of 128 see both outcomes.
