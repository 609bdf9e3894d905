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
  derandomizer, AXI4-Stream records with backpressure and busy.
- APB4 register block and a C header (`sw/zvj_regs.h`).

The interface is specified in `doc/interface.rst`, the algorithms and the
latency budget in `doc/design.rst`, and the review findings with their tests
in `doc/design_review.rst`.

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
and `make mutants`. `make synth`
synthesizes for ASAP7 and times the result at 440 MHz, outside CI.

The harness can be run by hand:

```
make build/zvj_sim
./build/zvj_sim --events 200 --pileup 140 --seed 1 --compare --latency-histogram
./build/zvj_sim --scenario crc_error --events 40 --compare
./build/zvj_sim --reg JET_SEED=20 --reg GAIN=dv/tests/cases/gain.hex --compare
./build/zvj_sim --l1a-rate 1/40 --daq-stall 0.3 --events 5000
```

The harness counts bunch crossings of 11 cycles from cycle 0 (the
`orbit_wrap` scenario starts that count late in an orbit) and sends every
frame for one of the node's own crossings, every sixth at 64 x 72 and every
second at 16 x 24, on a phase chosen by the seed. A frame's BX ID is its
crossing number modulo 3,564, and idle cycles between frames move the
following frames to later crossings. Back-to-back frames at 16 x 24 take 18
cycles against 22 for two crossings, so they run ahead of the count until a
gap lets it catch up. The upstream trigger model sends L1As for the
crossings of every node. Each L1A is judged twice, by BX ID as the design
does and by the crossing it asks for, and the run fails unless the matches
equal the L1As for the node's own events less duplicates, too-old L1As
(refused, expired or rewritten slots) and overflows.

`dv/tests/tests.txt` lists every top-level test with its arguments.
`dv/tests/known_issues.txt` lists tests and field groups that are known to
fail. Those are reported and do not fail the run.

## Measured results

Figures from `make test`, `make coverage` and `make mutants` on this
revision.

| target | measured by | result |
| --- | --- | --- |
| constant latency, trailer to last frame beat, at most 48 | `make test` (`latency`, `latency_small`, checked in every run) | 42 cycles for every event at 64 x 72 and 16 x 24 |
| one event every 66 cycles, no loss | `make test` (`gaps`, back-to-back frames in every random run) | no frame lost or reordered |
| objects and sums bit for bit with the model | `make test` (every `--compare` run) | every frame of every test equal |
| readout loses, duplicates or corrupts no accepted event | `make test` (`readout_*`, `l1a_*`, `orbit_wrap*`), readout testbench | every matched L1A gives exactly one record equal to the model's frame, and the matches equal the L1As for the node's own crossings less those refused by the readout rules |
| MET within 0.25 GeV + 0.2 % of double precision | `make test` (every `--compare` run) | worst error 0.068 GeV (1.750 GeV against 1.682 GeV, `readout_too_old_small`), so every event is at least 0.185 GeV inside the limit; MHT stays inside the same limit |
| line and branch coverage at least 90 % | `make coverage` (16 x 24) | 99.7 % of lines, 99.6 % of branches, 32 of 32 cover points hit |
| sorter and readout properties | `make formal` | see below |
| mutants | `make mutants` | 28 of 30 killed, 2 waived as equivalent (`dv/mutants/waived.tsv`) |

Formal proofs (`make formal`, SymbiYosys, smtbmc with bitwuzla and abc
pdr), each property also run as SVA in Verilator by `make formal-sva`:

| proof | what it shows | depth |
| --- | --- | --- |
| `sort_topk.control` | hold register loaded at the fixed cycle with the right tag, stable otherwise (15 lanes, top 12) | unbounded |
| `sort_topk.n3k2`, `n4k3` | the held list is exactly the top k in key order, nothing lost or duplicated, over three back-to-back events | 22 and 16 |
| `readout.control` | AXI4-Stream hold, tlast on word 20, no word without a matched L1A, first word within 24 cycles, outcome pulses and busy | 44 (one whole record) |
| `readout.content` | record header word and the data words of the first record | 30 (words 0 to about 9) |

Record order, exactly-once across several records, too-old, expiry and
overflow are not proved formally. The readout testbench and the top-level
readout tests check them in simulation.

CI (`.ci/run` on a clean clone) took 33 minutes on two cores.

Synthesis for ASAP7 and static timing at the slow corner at 440 MHz
(2,272 ps), data pins only (`make synth`, whole chip, 70 minutes and 5.5 GB
on two cores). The run used this design before the last changes to
`zvj_sums` (registered value selection) and `zvj_readout` (room check);
those two units were then synthesized alone with `bash syn/synth.sh UNIT`.

| unit | cells | worst setup slack (ps) | worst path |
| --- | --- | --- | --- |
| zvj_link_rx | 35,019 | +1,495 | slot counter to event number |
| zvj_calib | 118,091 | +1,012 | gain multiply |
| zvj_jet | 192,126 | +1,095 | column mask fan-out into the window maxima |
| zvj_eg_tau | 226,411 | +1,124 | column mask into the e/gamma seed |
| zvj_sort | 410,724 | +1,365 | compare-exchange of the jet network |
| zvj_sums | 177,558 | +158 (+623 alone after the change) | jet value select into the MHT accumulator |
| zvj_frame_tx | 1,123 | +1,716 | event-info queue head into the header beat |
| zvj_readout | 30,805 (30,900 alone after the fix, +1,200) | +1,204 | TREADY into the entry count |
| zvj_regs | 85,066 | +1,130 | APB read multiplexer |
| whole chip | 1,276,923 and 4 macros | +158 | |

The memories map to three fakeram7_256x256 macros (object ring) and one
fakeram7_64x256 (derandomizer). No latch, loop or undriven net was reported.
Input and output delays are 20 % of the period on every data port, and the
reset is excluded from timing before placement, because it is unbuffered
until then (`syn/zvj.sdc`).

## Known issues

- The whole chip has not been synthesized again after the last `zvj_sums`
  and `zvj_readout` changes. Both units were synthesized alone afterwards
  and meet 440 MHz with margin. Layout (`make pnr`) is not built.
- Coverage is measured at 16 x 24 only. One reachable branch is reported as
  not hit: the clamp of the isolation ET bin inside a function of
  `zvj_eg_tau`. The `isolation` tests send unsaturated clusters of 128 GeV
  and more against table entries that decide their bit, and they match the
  model, so the clamp works, but the branch is not counted.
- The readout formal proofs reach one whole record. Properties that need
  many frames are checked in simulation only.
