zvj verification notes
======================

The top-level testbench is a C++ harness around the Verilated RTL, built
from ``dv/tb`` and the reference model in ``dv/model``. It generates events,
plays them into the design on all lanes and runs the same events through the
model. Every frame, DAQ record, register read and L1A outcome is checked as
it appears. The harness is built twice, ``build/zvj_sim`` at 64 x 72 and
``build/zvj_sim_small`` at 16 x 24. A run passes when every check holds and
at least one event has passed.

Checks
------

Every run checks:

* that every event gives exactly one frame, with well-formed
  ``o_gt_valid``, first and last beats, and a latency of exactly 42 cycles
  from trailer to last beat,
* MET and MHT against double precision, within 0.25 GeV + 0.2 %,
* every DAQ record against the model's frame, in L1A order, with its first
  word on the port within 24 cycles of its match and of the end of the
  record before, and the L1A outcomes and ``o_busy`` against the readout
  rules,
* the AXI4-Stream handshake in every cycle outside reset: ``o_daq_tvalid``,
  ``o_daq_tdata`` and ``o_daq_tlast`` held while ``i_daq_tready`` is low,
  ``o_daq_tvalid`` high to the end of a record, and never high with no
  record waiting,
* the APB responses, ``o_pready`` high only in the access cycle that
  completes a transfer, ``o_pslverr`` high only in such a cycle and never
  during reset, every counter read against its value in the read's
  sample cycle, and all counters and status at the end of the run,
* that no assertion of the design fails.

``--apb-noise`` drives random values on the
APB bits that the register block must ignore (``i_pprot``,
``i_paddr[1:0]`` and ``i_pwdata`` of reads), held for each transfer.

``--reset-cycles N`` sets the length of the reset from power-up, 8 cycles
unless given.

With ``--compare`` every frame is also compared bit for bit with the model:
the header (BX ID, event number, flags, lane masks), the sorted jet, e/gamma
and tau lists, the sums, and the unused bits, which must be zero. The first
object that differs is printed. ``--help`` lists the options.

Tests
-----

``dv/tests/tests.txt`` holds one top-level test per line, with its name, the
harness build and the arguments. ``make test`` runs them through
``dv/run_tests.sh``, which gives each test its line number as Verilator
seed, stops it after an hour and writes its log to ``build/tests/``. It
runs ``TEST_JOBS`` tests at a time (2 by default) and prints each line as
its test ends. ``bash dv/run_tests.sh PATTERN`` runs only the tests whose
names match the regular expression. In CI the 16 x 24 tests run once, in
the coverage build (section "Coverage"), which fails on a failing test in
the same way, and ``make test-full`` runs the others. The ``user_*`` tests are the command lines given for
running the harness by hand.

``dv/tests/known_issues.txt`` lists tests, field groups and mutant rows that
are known to fail. They are reported and do not fail the run.

.. list-table::
   :header-rows: 1

   * - line
     - effect
   * - ``test NAME REASON``
     - a failing test is reported as KNOWN with its reason, a passing one as
       FIXED
   * - ``field GROUP``
     - misses in the field group (``header``, ``jet``, ``eg``, ``tau``,
       ``sums``, ``unused``) are counted and reported, not failed
   * - ``mutant ID REASON``
     - a mutant row that survives is reported as listed and does not fail
       ``make mutants`` (section "Mutants")

Scenarios
---------

``--scenario NAME`` picks the stimulus, ``random`` when none is given. An
unknown name lists them all. For example::

   ./build/zvj_sim --scenario crc_error --events 40 --compare

Unless the table says otherwise, a scenario sends random events from the
generator at the run's pile-up and occupancy. Random gaps between frames are
zero cycles in six cases of ten, 1 to 20 cycles in three and 100 cycles in
one.
A quiet background is a random event at an eighth of the pile-up. The
scenarios from ``readout`` down to ``bit_race``, except ``expiry_live`` and
``copy_phases``, start every frame on one of the node's crossings.

.. list-table::
   :header-rows: 1
   :widths: 16 56 28

   * - scenario
     - stimulus
     - tests
   * - ``random``
     - Random events with random gaps. Isolation tables not given with
       ``--reg`` are written by the scenario before the first event (section
       "Isolation tables of the random scenario").
     - ``random_s1``, ``random_s2``, ``random_s3``, ``random_small_s4``,
       ``random_small_s5``, ``full_occupancy``, ``full_occupancy_small``,
       ``tables_files``, ``tables_files_small``, ``tables_mixed``,
       ``tables_mixed_small``, ``lane_enable_reg``, ``luts``,
       ``luts_small``, ``l1a_interleaved``, ``l1a_interleaved_small``,
       ``user_random``, ``user_full_occupancy``, ``user_iso_lut``,
       ``user_l1a``
   * - ``plateau``
     - Towers of equal value: a whole ring, two adjacent rings, small
       rectangles (one across the phi seam), a ring of saturated towers, and
       single towers four and five apart. Every other event has a quiet
       background.
     - ``plateau``, ``plateau_small``
   * - ``seam``
     - Deposits at the phi seam: a pair on the last phi and phi 0, seeds at
       phi 4 and the last phi, a seed every five phi from phi 1, and small
       clusters across the seam. Two events in three have a quiet background.
     - ``seam``, ``seam_small``
   * - ``eta_edge``
     - Deposits on the first and last eta columns, slightly larger towers
       one to four columns inside them, and a saturated tower on an edge
       column in every fourth event.
     - ``eta_edge``, ``eta_edge_small``
   * - ``saturated``
     - Random events with one to six saturated towers (EM, hadronic or
       both). Every eighth event is saturated throughout.
     - ``saturated``, ``saturated_small``, ``extremes_small``,
       ``thresholds_top_small``, ``thresholds_below_top_small``
   * - ``crc_error``
     - In the middle event one lane has a CRC bit flipped. Two events later
       the next lane has a bad trailer marker, and two events after that
       the lane after it loses valid in its trailer slot.
     - ``crc_error``, ``crc_error_small``
   * - ``dead_lane``
     - One lane is silent in every event. After each event both error
       counters of that lane and of a healthy lane are read, from the cycle
       that first sees the event's trailer errors. Each read is judged by
       the register model and by the counts that the scenario's own fault
       plan gives under the lane checks of the interface specification.
     - ``dead_lane``, ``dead_lane_small``
   * - ``slipped_lane``
     - One lane is one cycle late in every event, with frames mostly back to
       back. The counters are read as in ``dead_lane``.
     - ``slipped_lane``, ``slipped_lane_small``
   * - ``lost_valid``
     - In every other event one lane loses valid from a random tower slot
       on, one for a single slot, and one from slot 1 or from the last
       tower slot. The counters are read as in ``dead_lane``, for the three
       faulty lanes in turn, and after an event without faults for the lane
       read last.
     - ``lost_valid``, ``lost_valid_small``
   * - ``bx_mismatch``
     - In every other event one to five lanes carry a flipped BX ID, and
       every sixth event has a lane with a bad header marker.
     - ``bx_mismatch``, ``bx_mismatch_small``
   * - ``bx_split``
     - BX IDs 6 and 12 on the two halves of the lanes or on alternate lanes,
       and three BX IDs on the lanes in turn. In every tenth event only half
       the lanes send a header, so no frame may open.
     - ``bx_split``, ``bx_split_small``, ``gatesim_bx_split_small``
   * - ``link_chaos``
     - Half the events have one to four lane faults of a random kind:
       silent, one cycle early or late, valid lost from a slot on or for one
       to three slots, a bad header or trailer marker, a CRC flip or a
       flipped BX ID bit. Frames are at least one cycle apart.
     - ``link_chaos``, ``link_chaos_small``, ``chaos_readout_small``,
       ``gatesim_links_small``
   * - ``link_corners``
     - Random events with lane faults in combinations, nine kinds in turn,
       where a wrong marker has one random bit flipped:
       the frame words kept on the data where valid is low (two silent
       lanes, a tower slot and a trailer slot), two faults on one lane
       (a header fault then lost valid, a header and a trailer fault, valid
       lost twice, lost valid and a trailer fault), a header, lost-valid and
       trailer fault on three neighbouring lanes, faults on the first and
       last lane, one lane failing in two events in a row in different ways,
       exactly half the lanes with a valid header and the rest with the
       header word but valid low or with valid high and a wrong marker, so
       no frame may open, a BX ID vote that those lanes would turn, and
       half the lanes or one lane less with a flipped BX ID bit. Its tests
       require ``link_corners``.
     - ``link_corners``, ``link_corners_small``
   * - ``counter_saturation``
     - Empty events with one dead lane and one lane failing its CRC. The
       65,540 events of the test take the per-lane counters past
       saturation.
     - ``counter_saturation_small``
   * - ``counter_clear``
     - As ``counter_saturation``, then a CNT_CLEAR that completes in the
       cycle in which one more faulty frame makes its trailer error
       increment, so it drops it, and three faulty frames counted from
       zero. All counters are read after each step.
     - ``counter_clear_small``
   * - ``l1a_readout``
     - Random events, then L1As of the scenario at least 40 cycles apart
       for two in three events past the first eight, well after their
       frames left. One L1A in ten repeats an earlier BX ID and one in ten
       asks for a BX ID above 3,563, which no frame carries. The DAQ is
       ready in three cycles of four.
     - ``l1a_readout``, ``l1a_readout_small``
   * - ``gaps``
     - Random gaps. A gap longer than two cycles holds junk words on four
       lanes and a header on half the lanes. Every ninth frame starts in the
       trailer slot of the one before, where it must not open, so it is lost
       and the earlier trailers fail.
     - ``gaps``, ``gaps_small``
   * - ``thresholds``
     - Every threshold is rewritten at a random slot of every event,
       HT_THRESHOLD now and then with one byte strobe only. In every seventh
       event CTRL.ENABLE is cleared for a few cycles near the trailer, which
       drops the next frame when it covers its header.
     - ``thresholds``, ``thresholds_small``
   * - ``reset``
     - A 4-cycle reset while one frame leaves and the next is in flight, a
       30-cycle reset in an idle gap with a read in the first cycle after it
       and L1As in and after it, and a one-cycle reset early in a frame.
     - ``reset``, ``reset_small``
   * - ``reset_sweep``
     - Frames back to back or with small random gaps, rich in jets, clusters
       and sums, with short resets (mostly one cycle, some of two or three)
       at every cycle from a frame's header slot to its last ``o_gt`` beat.
       The offset moves by a seed-chosen stride that shares no factor with
       the span, and a frame opens in the first cycle after each reset.
     - ``reset_sweep``, ``reset_sweep_small``,
       ``reset_sweep_readout_small``
   * - ``tables``
     - Three rounds of random GAIN, TOWER_MASK, EG_ISO_LUT and TAU_ISO_LUT
       contents, each loaded with CTRL.ENABLE clear and followed by a third
       of the events.
     - ``tables_reload``, ``tables_reload_small``
   * - ``tables_live``
     - One table word per event is written with CTRL.ENABLE set, taking the
       four tables in turn. Each write completes one cycle before, in, or one
       cycle after the cycle that makes a chosen column (GAIN, TOWER_MASK)
       or cluster (isolation tables) its first user, with a value that
       changes that user's result. The model takes per-column tables for
       such events.
     - ``tables_live``, ``tables_live_small``
   * - ``tables_early``
     - CTRL.ENABLE is cleared during the last frame of a batch, and the first
       table write completes in the cycle after that frame's ``o_gt_last``.
       All four tables get random values, then ENABLE is set and the next
       batch is sent.
     - ``tables_early``, ``tables_early_small``
   * - ``lane_enable``
     - Three disabled lanes that misbehave (silent, BX ID flip, CRC flip),
       then three enabled lanes of which two send the header, then no lane
       enabled, so no frame opens, then every lane enabled.
     - ``lane_enable``, ``lane_enable_small``
   * - ``lane_enable_live``
     - Lane faults as in ``link_chaos`` on up to four lanes, and one
       LANE_ENABLE word written per event with CTRL.ENABLE set, completing
       from two cycles before to two after the header slot in two events of
       three and at a random slot otherwise. The write mostly turns off
       faulty lanes, now and then one more lane, and one write in eight
       takes a random value. Frames have the random gaps, so a lane one
       cycle early can put its header in the trailer slot of the frame
       before.
     - ``lane_enable_live_small``
   * - ``latency``
     - Empty, random and fully saturated events in turn.
     - ``latency``, ``latency_small``, ``pslverr_idle_small``
   * - ``registers``
     - Reset values of every register and a few table words, writes and
       reads at unmapped addresses and read-only registers, writes with
       random byte strobes read back, STICKY W1C and CTRL byte strobes
       around link errors, then four events. Every table word is then
       written away from its reset value and read back, and read again after
       a reset in the middle of a frame. VERSION is written with each of the
       16 strobe patterns and read back, and it is read with its access phase
       in the first cycle after that reset and again after a write.
       ``--events`` has no effect.
     - ``registers``, ``registers_small``
   * - ``register_map``
     - Two passes over the whole address space. Every word is written in
       random order with random data and with no, some or all byte strobes,
       then every word is read in random order and all counters and status
       are read. A write that lands on another word shows in the reads.
       Working values are then written and ``--events`` events follow,
       while every word is read once more in random order, half of them
       after a write that must change nothing (no strobes to a writable
       word, any strobes to a read-only or unmapped one). The word at 0x03C
       is judged as VERSION, a read-only register.
     - ``register_map_small``, ``register_map``
   * - ``apb_strobes``
     - Every word of the address space is written with each of the 16 byte
       strobe patterns, in random order and with random data, and each
       write is followed at once by a read of the word, with no idle cycle
       between transfers. Working values and ``--events`` events follow.
     - ``apb_strobes_small``
   * - ``readout``
     - Random events on the node's crossings. One frame in ``4 F`` at
       random, with ``F`` the crossings per frame (6 at 64 x 72, 2 at
       16 x 24), skips one crossing of the node, a quarter of a crossing
       per frame on average. After seven eighths of the events
       the read-only readout counters are written and read, DERAND_OVERFLOW
       is cleared by W1C and the counters by CNT_CLEAR, and the rest follow.
       L1As come from the upstream model.
     - ``readout_obedient``, ``readout_obedient_small``, ``readout_late``,
       ``readout_late_small``, ``readout_long_stall``,
       ``readout_long_stall_small``, ``readout_duplicates``,
       ``readout_duplicates_small``, ``readout_too_old``,
       ``readout_too_old_small``, ``readout_beyond_ring``,
       ``readout_beyond_ring_small``, ``l1a_latency_500``,
       ``gatesim_stimulus_small``, ``derandomizer_freed_small``,
       ``daq_toggle_small``, ``daq_held_ends_small``, ``overflow_rematch_small``
   * - ``back_to_back``
     - Random events on every crossing of the node, none skipped. Frames are
       back to back at 64 x 72 (66 cycles) and 22 cycles apart at 16 x 24,
       the densest spacing at which the upstream can ask for every frame.
       Its tests send an L1A for every frame, 100 crossings late, to a DAQ
       sink that never stalls, and require ``every_event``.
     - ``back_to_back_l1a``, ``back_to_back_l1a_small``
   * - ``expiry``
     - Frames, then a pause longer than the ring age of 8,448 cycles. L1As
       for the last 20 frames fall 12 or 40 cycles before or after the age
       limit. More frames follow, with L1As for some of the old BX IDs.
     - ``readout_expiry``, ``readout_expiry_small``
   * - ``expiry_edges``
     - Frames on the node's crossings, each with an L1A in the cycle of its
       last beat or the cycle after it. The last 20 frames get a second L1A
       in the last cycle of the ring age or the cycle after it. The four
       combinations alternate over the frames.
     - ``readout_expiry_edges_small``, ``readout_expiry_edges``
   * - ``expiry_long``
     - 24 frames on the node's crossings, then a pause of more than 2^17
       cycles. L1As for those frames fall at ages of 2^14 to 2^17 cycles
       plus 0 to 8,448, where slot ages kept modulo a power of two would
       make the slots live again. The rest of the frames follow, each with
       an L1A up to 200 cycles after its last beat.
     - ``readout_expiry_long_small``
   * - ``expiry_live``
     - Frames with gaps of 48 to 100 cycles, so slots expire while the ring is
       still written. Each frame gets an L1A in the last cycle of its ring
       age or the cycle after it, and one in four an earlier one as well,
       which makes the later L1A a duplicate or finds the slot expired.
       Half the frames, where the gap allows, are placed so that one of
       their beats on ``o_gt`` falls in the cycle of the next such L1A still
       ahead.
     - ``readout_expiry_live``, ``readout_expiry_live_small``, ``readout_latency_500_small``
   * - ``copy_phases``
     - Frames back to back, so ring writes fill 5 cycles of every frame
       length, and bursts of one to four L1As 11 cycles apart with up to
       300 cycles between bursts. Each L1A asks for the oldest frame not
       yet asked for that has left and is less than 100 frames old, so
       matches and their copies meet the ring writes at every phase and
       the first word of a record is due while other copies run. The
       longest wait for a first word seen in its test was 22 cycles.
     - ``copy_phases``, ``copy_phases_small``
   * - ``ring_edges``
     - Frames on every crossing of the node, each with one L1A in the cycle
       of a ring boundary or the cycle after it. The last beat of a frame is
       the boundary for that frame and for the frame 120 older, which then
       enters the refused window. The first beat is the boundary for the
       frame 128 older, whose slot it rewrites. The six kinds take turns,
       with a turn of their own for frames that go to slot 0 or whose
       refused window holds slot 0. An L1A in the last cycle before the refused window takes its frame
       is skipped when that frame was accepted, so it must match.
       One frame in eight has a BX split, with half its lanes one BX ID
       off, and still takes its slot and moves the refused window.
       L1A_MATCHED, L1A_UNMATCHED and L1A_TOO_OLD are read after every L1A.
       At least 384 frames are sent, so the ring wraps three times.
     - ``ring_edges``, ``ring_edges_small``
   * - ``busy_sweep``
     - Frames on the node's crossings with L1As from the upstream model.
       BUSY_THRESHOLD is written every 200 to 500 cycles, taking every
       value from 0 to 15 in shuffled rounds, and STATUS and BUSY_CYCLES
       are read after each write. In one case in three a value of 12 or
       more, which keeps ``o_busy`` high, is followed by a one-cycle reset,
       and the value is written again in the first cycle after it.
     - ``busy_sweep``, ``busy_sweep_small``
   * - ``reset_words``
     - Frames on the node's crossings with L1As from the upstream model, and
       ``--events`` short resets 300 to 500 cycles apart. Every other reset
       lasts one or two cycles and starts in a cycle with the word of a
       record on the DAQ port that resets have met least often so far. The
       others last one cycle and start 1 to 15 cycles after an L1A that
       found a slot, at the offset met least often, so they cut its match or
       its copy to the derandomizer.
     - ``reset_words``, ``reset_words_small``
   * - ``orbit_wrap``
     - Frames across the end of an orbit, with the wrap in the middle of the
       run. The last frame of the orbit and the first of the next get an L1A
       each after the trigger latency, and the upstream model sends the
       rest. The scenario requires ``wrap``.
     - ``orbit_wrap``, ``orbit_wrap_small``
   * - ``busy_reaction``
     - An upstream of the scenario's own sends an L1A every 11 cycles, each
       for a frame that has left and is not yet accepted, while TREADY is
       held low, and sends none from R cycles after the first cycle of
       ``o_busy`` high on. R is 11 T + 8 for BUSY_THRESHOLD T, taking 0 to 3
       in turn, the longest reaction for which the interface specification
       promises no overflow. ``--events`` rounds are run, each from an
       empty derandomizer, and any overflow fails the run.
     - ``busy_reaction``, ``busy_reaction_small``
   * - ``busy_reaction_late``
     - As ``busy_reaction``, with R one cycle longer, so one more L1A passes
       in each round and overflows
     - ``busy_reaction_late``, ``busy_reaction_late_small``
   * - ``apb_reset``
     - Frames on the node's crossings with L1As from the upstream model and
       ``--events`` resets of one to four cycles, each met by an APB
       transfer. The transfer is set up before the reset with its access
       phase held across it (a write one cycle before, a read one to three
       cycles before), set up inside the reset, or set up in its last cycle.
       It goes to JET_SEED, BUSY_THRESHOLD, STICKY, a GAIN word,
       L1A_RECEIVED, EVENT_COUNT, STATUS or the unmapped word 0x060, writes
       carry random data, and each transfer is followed by a read of its
       word.
     - ``apb_reset``, ``apb_reset_small``
   * - ``readout_reset``
     - A 5-cycle reset while a record is on the DAQ port and more wait. In
       the first cycle after it an L1A arrives for an event from before the
       reset and an APB write completes.
     - ``readout_reset``, ``readout_reset_small``
   * - ``counter_race``
     - Counter reads aimed at their updates (section "Counter reads").
     - ``counter_race``, ``counter_race_small``
   * - ``hidden_slot``
     - Frames that carry the BX ID of an older frame (section "Crossings and
       L1As").
     - ``hidden_slot``, ``hidden_slot_small``
   * - ``bit_race``
     - STICKY and STATUS reads aimed at their changes (section "STICKY and
       STATUS reads").
     - ``bit_race``, ``bit_race_small``
   * - ``met``
     - In turn random, full-occupancy and partly saturated events, three
       adjacent saturated lanes or a fully saturated event, one to four
       lanes of random raw values, and up to 40 random towers on a quiet
       background.
     - ``met_accuracy``, ``met_accuracy_small``
   * - ``met_symmetric``
     - Three full lanes 120 degrees apart with every tower at the same EM
       and hadronic value (511 in every other event), where the exact MET is
       zero.
     - ``met_symmetric``
   * - ``jet_limits``
     - Five kinds of event in turn. The first is a random event. The
       second is a full-occupancy event with PU_THRESHOLD at its lowest
       tower, which leaves no tower for rho, or one above it. In the third a
       lone seed sits on a raised background whose area subtraction leaves
       -1, 0 or 1. In the fourth a 9 x 9 block of unsaturated towers has a
       sum less the subtraction of 0xFFFE, 0xFFFF, 0x10000 or above, with a
       saturated jet elsewhere in half of them, at random. In the fifth
       PU_THRESHOLD lies above every tower, so the subtraction of a full
       window exceeds 16 bits, and it leaves -1, 0, 1 or more, with a
       saturated EM tower below the seed in half of them. Before
       every event JET_SEED, PU_THRESHOLD, MET_THRESHOLD and HT_THRESHOLD
       are written at a tower or jet value of that event or one above it,
       where the kind does not set them. In turn, the event's last write
       completes in the cycle before its header slot, or the next event's
       first write completes in the header slot itself. Each of these writes
       goes to a register whose change there alters the frame, where one
       does, and the run fails when it misses its cycle.
     - ``jet_limits``, ``jet_limits_small``
   * - ``jet_ties``
     - In turn, at least 13 lone seeds in columns five apart and spread
       around the ring (13 to 16 at 16 x 24, up to 182 at 64 x 72), of one
       ET, of two adjacent ET values with the lower one at the list's cut,
       or saturated, and two pairs of equal towers across the phi seam
       within a 9 x 9 window, one pair on or next to the first eta column
       and one on or next to the last.
     - ``jet_ties``, ``jet_ties_small``
   * - ``met_axes``
     - Towers and their mirror images about the x axis, the y axis and both
       diagonals, each pair at least five towers from every other deposit,
       so every tower is a jet of its own. In every other round low towers
       below JET_SEED are mirrored as well. The other turns take events
       whose sums cancel exactly (empty, opposite lanes, lanes a third of a
       turn apart), a saturated half ring along an axis, which gives the
       largest MET, and saturated jets in every fifth column on lanes five
       apart (five lanes at 64 x 72, two or three at 16 x 24), which give an
       MHT several times larger.
     - ``met_axes``, ``met_axes_small``
   * - ``isolation``
     - A few clusters per event, spaced so that their windows never meet,
       with ring energy in one quadrant. Some have a saturated centre,
       neighbour or ring tower, and every third event leads with an
       unsaturated core of ET 256 or more. Before each event the tables are
       written one below, at or one above the isolation of the leading
       cluster of each cell. The scenario requires ``isolation``.
     - ``isolation``, ``isolation_small``, ``gatesim_isolation_small``
   * - ``isolation_entries``
     - Deposits on an empty grid, one per phi band of at least 9 towers
       (eight bands at 64 x 72, two at 16 x 24), each making an e/gamma and
       a tau cluster on the same centre and in the same ET bin (section
       "Isolation table entries").
     - ``isolation_entries``, ``isolation_entries_small``
   * - ``isolation_edges``
     - As ``isolation_entries``, with both clusters of every deposit below
       ET 256 on the first or last ET of their ET bin.
     - ``isolation_edges``, ``isolation_edges_small``
   * - ``calib_corners``
     - Gains and tower masks reloaded every eight events, with one gain per
       ring from 0, 0x001, 0x3FF to 0x401, 0x7FF to 0x801, 0xFFE, 0xFFF and
       steps in between, random bits in the unused bits of each GAIN word,
       and about one tower in six masked. Even events put
       on every tower the raw values of its ring's gains that meet a
       rounding tie, the first value reaching 511 and the one below it, and
       0, 1, 510 and 511. Odd events hold low rings under a grid of jets,
       each ring with every tower, none, one or the towers at the edge below
       PU_THRESHOLD, which is 0, 1, 1023 or random for the event, one ring
       in two events with towers of 900 to 1010, and raw 511 on masked
       towers only. Its tests require ``calib_corners``.
     - ``calib_corners``, ``calib_corners_small``
   * - ``frame_extremes``
     - Isolation tables at 0xFFFE, then in turn: a 9 x 9 block of towers of
       490 to 510 in both parts (some with a saturated ring tower), objects
       of every kind on the last eta and phi index, a grid of seeds, most
       with fine-grain bits, that fills every list (in every other such
       event with saturated seeds), every header flag at once, every lane
       losing valid, every lane failing its trailer, and the reference BX
       ID 0xFFF on every lane. Its tests require ``frame_extremes``.
     - ``frame_extremes``, ``frame_extremes_small``
   * - ``seed_ties``
     - Two pairs of seed towers per event, tied in EM, in ET or in both,
       with low towers around them in the 9 x 9 window. The first pair lies
       across the phi seam on the first or second eta column, the second on
       the last two columns, straight or diagonal in phi or side by side in
       eta. In every fourth event the columns are random. Two events in
       three have an empty background.
     - ``seed_ties``, ``seed_ties_small``

Combined runs
~~~~~~~~~~~~~

Nine tests at 16 x 24, and ``power_up_reset_1`` at 64 x 72, combine options
that the tests above run apart. All but ``lane_enable_live_small`` use the
scenarios of other tests.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - test
     - combination
   * - ``chaos_readout_small``
     - ``link_chaos`` lane faults with L1As on every crossing and repeats, a
       DAQ sink stalled nine cycles in ten with ``o_busy`` obeyed, lanes 0
       and 14 disabled, gains and tower masks from table files, and
       ``--apb-noise``
   * - ``lane_enable_live_small``
     - ``lane_enable_live`` with L1As on every crossing and repeats. The
       7,250 L1As over 2,500 events (``dv/run_tests.sh``) make the 12-bit
       L1A count of record word 0 wrap at 16 x 24 and rewrite every ring
       slot about 20 times. Other tests go past 4,096 L1As as well, among
       them ``derandomizer_freed_small`` (7,040) and ``reset_words_small``
       (7,531).
   * - ``reset_sweep_readout_small``
     - the ``reset_sweep`` resets with L1As on every crossing at a trigger
       latency of 10 crossings and a DAQ sink stalled in 400-cycle bursts,
       so resets cut L1A matches, record copies and records on the port
   * - ``derandomizer_freed_small``
     - ``readout`` with BUSY_THRESHOLD at 0, an upstream that goes on for 30
       crossings after ``o_busy`` rises and a DAQ sink stalled in half the
       cycles at random, so the derandomizer is full and overflows often
       and matches take the entry of a record that ends in their cycle
   * - ``extremes_small``
     - saturated events at pile-up 300 with the seeds and MET_THRESHOLD at
       0, PU_THRESHOLD and HT_THRESHOLD at the largest field values, gains
       of 0xFFF, EG_ISO_LUT at 0 and TAU_ISO_LUT at 0xFFFE, and
       ``--apb-noise``
   * - ``power_up_reset_1_small``, ``power_up_reset_1``
     - ``random`` after a reset of one cycle from power-up, so that a
       pipeline without reset has taken in a single input cycle when the
       reset ends
   * - ``thresholds_top_small``
     - saturated events with JET_SEED, EG_SEED, TAU_SEED, MET_THRESHOLD and
       HT_THRESHOLD at their largest field values and PU_THRESHOLD at 0, so
       no tower reaches the jet or tau seed or the MET threshold and only
       towers with a saturated EM part seed e/gamma clusters
   * - ``thresholds_below_top_small``
     - the same one below the largest values, so only towers saturated in
       both parts seed jets and tau clusters and count in the total ET
   * - ``readout_latency_500_small``
     - ``expiry_live`` frames, 66 to 118 cycles apart at 16 x 24, so that a trigger
       latency of 500 crossings stays inside the ring, with L1As from the
       upstream on every crossing at that latency and a DAQ sink stalled in
       85 % of the cycles. The upstream goes on for 4 crossings after
       ``o_busy`` rises, above BUSY_THRESHOLD, because the scenario's own
       L1As do not obey ``o_busy``.

Required outcomes
-----------------

``--require OUTCOME`` fails the run unless it reaches the outcome. It can be
given more than once, and an unknown name fails the run.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - outcome
     - the run fails unless
   * - ``matched``, ``unmatched``, ``duplicate``, ``too_old``, ``overflow``
     - at least one L1A has that outcome
   * - ``busy``
     - ``o_busy`` is high in at least one cycle
   * - ``hidden``
     - L1As meet an older slot hidden by a newer frame with their BX ID, also
       in the cycle before the hiding and in its first cycle
   * - ``ring_edges``
     - L1As of each kind of the ``ring_edges`` scenario fall at least 4
       times in the cycle of their boundary and 4 times in the cycle after
       it, and once each for a frame that goes to slot 0 or whose refused
       window holds slot 0. Slots are counted as frames written since reset
       modulo 128.
   * - ``expiry_live``
     - at least 20 L1As fall in the last cycle of their frame's ring age and
       20 in the cycle after it, 3 of each in a cycle with a frame beat on
       ``o_gt``
   * - ``busy_thresholds``
     - for every BUSY_THRESHOLD value, ``o_busy`` is high in a cycle that
       follows a free count equal to the threshold (12 for thresholds above
       12), and for values up to 11 low after a free count one above it
   * - ``reset_words``
     - a reset starts in a cycle with each of the 21 record words on the
       DAQ port, once with TREADY low and once with it high
   * - ``busy_reaction``
     - for each BUSY_THRESHOLD from 0 to 3, at least 3 rounds end with the
       model's derandomizer full and, only in the late scenario, one
       overflow
   * - ``apb_resets``
     - at least 5 reads and 5 writes complete in each of three ways: set up
       before a reset and held across it, set up inside a reset and held,
       and set up in the last cycle of a reset
   * - ``reset_matches``
     - a reset starts 1 to 15 cycles after an L1A that found a slot, at
       every one of these offsets
   * - ``every_event``
     - every frame that left ``o_gt`` gave exactly one record, so the
       matched L1As and the records sent equal the frames, and no L1A was
       refused or withheld for ``o_busy``
   * - ``held_ends``
     - at least 20 records have word 0 held by TREADY low, and 20 their last
       word
   * - ``rematched``
     - a frame is matched by an L1A after an earlier L1A for it was refused
       for overflow
   * - ``freed_entry``
     - an L1A is matched in the cycle in which the last word of a record is
       accepted, with every derandomizer entry taken before it, so the match
       takes the entry that record frees
   * - ``wrap``
     - L1As are matched for crossings less than a ring age before and after
       the start of the same orbit
   * - ``races``
     - every counter meets its updates at least 20 times in each race class,
       and an increment meets a CNT_CLEAR (section "Counter reads")
   * - ``bit_races``
     - every STICKY cause and both edges of every STATUS bit meet a read in
       each race class, and W1C writes complete around the sets of every
       cause (section "STICKY and STATUS reads")
   * - ``isolation_split``
     - isolated and non-isolated clusters occur for both kinds
   * - ``reset_offsets``
     - every offset from the header slot to the last frame beat met a reset,
       and every reset was followed by a frame that opened in the next cycle
       and was compared
   * - ``table_boundaries``
     - for every table and each of the three write offsets of
       ``tables_live``, at least 4 writes change their column's or cluster's
       result in the model
   * - ``isolation_share``
     - each outcome makes up at least 30 % of the clusters of each kind
   * - ``isolation``
     - as ``isolation_split``, and clusters of both kinds lie at their table
       entry and one above it, also at ET 256 or more
   * - ``jet_limits``
     - a column has no live tower below PU_THRESHOLD and one has every
       tower below it. Among the local maxima of tower ET there are a jet
       whose seed tower
       is at JET_SEED and one that would be a jet one below it, unsaturated
       windows whose sum less the area subtraction is negative, 0, 1,
       0xFFFE, 0xFFFF and above 0xFFFF, windows with a subtraction above
       0xFFFF that make a jet and that do not, and a saturated window with
       nothing left after the subtraction. A clamped unsaturated jet meets
       a saturated one, a jet lies at HT_THRESHOLD and one below it, towers
       lie at MET_THRESHOLD and PU_THRESHOLD and one below each, and
       threshold writes that change the frame complete in the cycle before
       a header slot and in the header slot.
   * - ``jet_ties``
     - the 12th and 13th jets tie in ET, unsaturated and saturated, a column
       holds ``N_PHI / 5`` jets, and jets have a tower of equal ET in their
       window across the phi seam in their own column, at a higher eta on
       either side of the seam, and on an eta edge column
   * - ``met_axes``
     - the CORDIC inputs of MET and of MHT lie on each of the eight octant
       boundaries and at zero, an event reaches the largest MET of the
       grid, and an MHT exceeds twice that
   * - ``isolation_entries``
     - every entry of both isolation tables judges at least one isolated and
       one non-isolated sent cluster, and so does ET bin 15 of every eta bin
       among clusters of ET 256 to 1022. Each cluster is counted in the
       entry the model judged it by.
   * - ``link_corners``
     - every corner of the ``link_corners`` scenario is seen at the lane
       inputs of a frame that opened, or for the no-open case in a cycle
       with no frame open: a header or trailer word with valid low and the
       tower words kept on the data after valid is lost (shown by a matching
       CRC over the data), a wrong marker with the reference BX ID, each
       double fault, no frame and a BX ID vote that header words with valid
       low or valid words with a wrong marker would turn, neighbouring lanes
       failing differently, the first and last lane failing, a lane failing
       differently in two events in a row, header and trailer markers
       wrong in each single bit, and exactly half and one lane more than
       half of the lanes matching the reference BX ID
   * - ``calib_corners``
     - every calibration corner is met by a live tower (a rounding tie, a
       result of exactly 511, a clamped result, gain 0 on raw 511, the
       largest gain on raw 510 and unclamped, both for EM and hadronic), raw
       511 lies on a masked tower and in an event that is not saturated,
       and every pile-up corner is met in a ring under a sent unsaturated
       jet (every tower, no tower or one tower below PU_THRESHOLD, a tower
       at it, dead towers beside live ones below it, a rho of 8192 or more,
       and PU_THRESHOLD at 0 and 1023)
   * - ``frame_extremes``
     - a sent jet is clamped at 0xFFFF without saturation, a saturated jet
       is in the last place of a full list, e/gamma and tau ET are clamped
       without saturation, a tau isolation is clamped without saturation
       against a limit that the wrapped value would pass, objects of every
       kind lie on the last eta and phi index, the lists are full with an
       isolated fine-grain cluster of each kind in the last place, and
       frames carry every header flag, every lane in the header mask, every
       lane in the trailer mask and the reference BX ID 0xFFF
   * - ``seed_ties``
     - sent e/gamma and tau clusters have a core neighbour tied with the
       seed (in EM for e/gamma, in ET for tau) across the phi seam on an
       eta edge column, tied with a different value of the other kind, and
       tied at the next eta, and clusters of both kinds on an eta edge
       column have nonzero isolation below the clamp
   * - ``isolation_edges``
     - sent clusters of both kinds on the first or last ET of an ET bin, and
       on the first or last column of an eta bin, are judged by an entry
       whose neighbour in that direction gives the other outcome

Crossings and L1As
------------------

The harness counts bunch crossings of 11 cycles from cycle 0, and every
frame is sent for one of the node's own crossings: every sixth crossing at
64 x 72 and every second at 16 x 24, on a phase chosen by the seed. The
``orbit_wrap`` scenario starts the count late in an orbit. A frame's BX ID
is its crossing number modulo 3,564. Idle cycles between frames move the
following frames to later crossings. Back-to-back frames at 16 x 24 take 18
cycles, against 22 for two crossings, so they run ahead of the count until a
gap lets it catch up.

The upstream trigger model sends at most one L1A per crossing, in a fixed
cycle of the crossing, for the crossing one trigger latency earlier. It
sends L1As for the crossings of every node, not only this one.

.. list-table::
   :header-rows: 1

   * - option
     - upstream behaviour
   * - ``--l1a-latency``
     - trigger latency in crossings (300)
   * - ``--l1a-rate 1/N``
     - L1A probability per crossing
   * - ``--l1a-own-rate 1/N``
     - the same for crossings of this node's events, ``--l1a-rate`` when not
       given
   * - ``--l1a-repeat 1/N``
     - probability of repeating a recent L1A
   * - ``--busy-reaction``
     - crossings in which L1As still come after ``o_busy`` rises (2). Then
       none come until ``o_busy`` falls, and those held back are counted.
   * - ``--daq-stall P``
     - probability that TREADY is low in a cycle
   * - ``--daq-stall-burst``
     - TREADY low for bursts of this many cycles
   * - ``--daq-pattern toggle``
     - TREADY high in every other cycle, in place of ``--daq-stall``
   * - ``--daq-pattern ends``
     - TREADY low when the first or the last word of a record comes up, for
       1 to 3 cycles or, in half the records, 4 to 200 cycles, and high
       otherwise

L1As that a scenario schedules itself keep their cycles, and the upstream
sends none within a crossing of them. When the busy reaction is no longer
than BUSY_THRESHOLD, a derandomizer overflow fails the run.

The ``busy_reaction`` scenarios drive the reaction rule of the interface
specification at the cycle. L1As come once per crossing and ``o_busy`` rises
three cycles after the L1A that takes an entry, so 11 T + 8 is the longest
reaction that threshold T covers, and ``busy_reaction_late_small`` shows that
one cycle more lets an overflow through.

Each L1A is judged twice, by BX ID as the design does and by the crossing it
asks for, and both must find the same frame. The run fails unless the
matches equal the L1As for the node's own events less duplicates, too-old
L1As (refused, expired or rewritten slots), overflows and L1As lost in a
reset. An L1A one cycle before a reset counts as lost, because its match
would complete in the reset. Every matched L1A must have its record by the
end of the run.

At 16 x 24 frames sent back to back for tens of thousands of events
(``counter_saturation``) can run more than an orbit ahead of the crossing
count. Such a frame shares its BX ID with the crossing an orbit earlier
that an L1A asks for, so its L1As are judged by BX ID alone, as for a
relabeled frame.

The ``hidden_slot`` scenario sends frames on every crossing of the node, so
the oldest slots have not yet expired at 64 x 72. About one frame in five
after the first 16 carries the BX ID of a frame 1 to 8, 9 to 119 or 120 to
128 frames older, so the newer frame hides the older slot once its last beat
has left. One in five of those has a BX split with the shared BX ID as
reference. An L1A for the shared BX ID falls well before, one cycle before,
in the cycle of, one or two cycles after, or well after the newer frame's
last beat. The older frame is sometimes accepted before that, and the newer
one is sometimes asked for again later. Other frames get an L1A now and
then, and an L1A within a crossing of an earlier one is dropped. For an L1A
with a shared BX ID the crossing asked for is not known, so it is judged by
BX ID alone and left out of the count of matches by crossing.

Counter reads
-------------

Every counter read is judged with its sample cycle. An increment is seen
from the delay after its cause that the interface specification gives for
each counter and cause (interface specification, section "Counter
updates"). The causes are the L1A, a cycle with ``o_busy`` high, the last
word of a record, slot 0 of a frame, and the slot of a header, lost-valid or
trailer fault. A read that differs fails and names the increment nearest
its sample cycle.

An update made at the end of cycle ``u`` meets a read in one of three race
classes:

.. list-table::
   :header-rows: 1

   * - race class
     - read set up in cycle
   * - end of the setup cycle
     - ``u``
   * - end of the sample cycle
     - ``u - 1``
   * - wait states
     - ``u - 2`` or ``u - 3``

For every counter that a read met while it counted, a run prints how many
updates fell in each class, and how many increments met a CNT_CLEAR in
their cycle.

The ``counter_race`` scenario reads the counters back to back while they
count. Frames come on the node's crossings with header faults or lost valid
on two lanes and trailer faults on two others, and CNT_CLEAR is written now
and then. The scenario sends L1As of its own, whose outcome (matched,
unmatched, duplicate, too old or overflow) it knows from the frames it sent
and the harness's derandomizer model. Each read is aimed at the race class
met least often so far for its counter. Other reads of the L1A counters are
aimed at whatever L1A the upstream sends, and the rest fill the gaps. With
``--require races`` the run fails unless every class of every counter is met
at least 20 times, the header error from lost valid among them at the end
of the setup and sample cycles, and an increment meets a CNT_CLEAR.

STICKY and STATUS reads
-----------------------

STICKY and STATUS reads are judged in the same way, with the delays of the
interface specification (section "Status and sticky updates").

The ``bit_race`` scenario sends frames on the node's crossings, three in
four with a BX split, a lane that loses valid for one tower slot, or a
trailer error. An idle crossing now and then lets FRAME_OPEN fall and rise
at both grids. The upstream sends L1As against a stalling DAQ sink, so the
derandomizer overflows, and with BUSY_THRESHOLD at 11 ``o_busy`` is high
while any record waits. APB transfers are aimed at the first cycle that sees
a change:

* a STICKY read after a W1C of every bit,
* a W1C write, now and then of some bits only or without byte 0, and a read
  after it,
* a STATUS read.

A read samples in the aimed cycle or one to three cycles before it, now and
then one cycle earlier or later. A W1C completes in the cycle before the
set, in its cycle or in the cycle after. STATUS reads fill the time up to
each aim, so they also meet the falls of ``o_busy``, which no aim can
foresee. Halfway through the run a reset in the middle of a frame cuts the
wait states of a STICKY read, and both registers are read after it.

With ``--require bit_races`` the run fails unless every STICKY cause and
both edges of every STATUS bit meet a read at the end of the setup cycle, at
the end of the sample cycle and in the wait states, and a W1C completes in
the cycle before, in and after a set of every cause.

Isolation tables of the random scenario
---------------------------------------

Every isolation table entry resets to 0xFFFF, which isolates every cluster.
The random scenario therefore writes its own isolation tables, with
CTRL.ENABLE clear, before its first event. Each cell gets the median
isolation of the clusters of that cell over 32 sample events, and a cell
with fewer than five clusters gets the median of its kind. The limit is
kept below 0xFFFF. The sample events come from a generator of their own
with the run's pile-up and occupancy, so the run sends the same events as
with the reset tables. A table given with ``--reg`` is kept as given. A
run of 20 events or more fails unless isolated and non-isolated clusters
both occur for each kind whose table it wrote. The rule is dropped, with a
note, for a kind whose sample clusters do not split under the written
table. This happens when a gain near 4 saturates every tower, so every
isolation is 0xFFFF and the limit stays one below it.

Isolation table entries
-----------------------

The ``isolation_entries`` scenario aims clusters at both outcomes of every
isolation table entry. It reads the tables as loaded, which for its tests are
the entry tables of ``dv/tests/cases/`` (section "Table files"), and writes
EG_SEED 4 and TAU_SEED 8. Each deposit is built as follows:

* EM goes to the centre and up to eight core neighbours, each below the
  centre, and all hadronic ET to the centre, so the centre is the seed of
  both kinds. The e/gamma and tau cluster ET lie in the same ET bin.
* The e/gamma isolation is spread over the towers at distance 2 and 3 from
  the centre, and the tau ring adds the towers at distance 4. A ring tower
  holds at most 3 of EM and 7 of ET, so it never forms a cluster.
* The isolation lies at the entry or one above it, and in a quarter of the
  clusters 1 to 8 further away.
* The deposit takes a random column of its eta bin whose rings can hold its
  isolation. The bands start at a random phi, so windows also cross the phi
  seam.

A round gives every entry two deposits with opposite outcomes for each kind,
and every eta bin two more of ET 256 to 1022, 272 deposits in all. Because
the tau ring contains the e/gamma ring, the tau isolation of a deposit cannot
lie below its e/gamma isolation. The entry tables therefore keep every tau
limit above the e/gamma limit of the same entry, and every pair of outcomes
fits. An event holds at most eight deposits, so every cluster is sent. The
tests run with the reset gains, where calibrated and raw ET are equal.

Table files
-----------

Whole tables are loaded with ``--reg TABLE=FILE``. Those in ``luts/`` are
written for the 64 x 72 grid.

.. list-table::
   :header-rows: 1

   * - file
     - table
     - words
     - content
   * - ``luts/iso.hex``
     - EG_ISO_LUT
     - 128
     - e/gamma isolation limits, eta bin ``r`` and ET bin ``b`` in word
       ``16r + b``
   * - ``luts/tau_iso.hex``
     - TAU_ISO_LUT
     - 128
     - tau isolation limits, same order
   * - ``luts/gain.hex``
     - GAIN
     - 64
     - ring ``e`` in word ``e``, EM gain in bits 11:0, hadronic gain in
       bits 27:16, 10 fractional bits
   * - ``luts/tower_mask.hex``
     - TOWER_MASK
     - 144
     - lane ``l`` in words ``2l`` (eta 31 to 0) and ``2l + 1`` (eta 63 to
       32), no tower masked

A table file holds hexadecimal words of up to eight digits, without a
``0x`` prefix, separated by spaces or line breaks. A ``#`` starts a comment
that runs to the end of the line. Word ``i`` is written to the table's base
address plus ``4i``, so the words follow the register map. A file with fewer
words than the table is refused. Words beyond the table are ignored with a
note, so the 16 x 24 build takes the first 16 gains, the masks of lanes 0 to
23 and every isolation word.

The four files are generated by ``python3 luts/make_luts.py``, which says so
in their first lines. The isolation limit of eta bin ``r`` and ET bin ``b``,
in 0.5 GeV steps, is ``round(n * (a + 0.8 * |x|) + 4b)``, where:

* ``n`` is the number of towers around the core, 40 for e/gamma and 72 for
  tau,
* ``x = (r + 0.5) / 4 - 1`` is the centre of the eta bin on a scale from -1
  to 1,
* ``a`` is 2.0 for e/gamma and 1.9 for tau.

The allowance grows towards the eta edges, where the generator puts more
pile-up. The gains are an example profile, not a calibration, with
1.0 + 0.1 x² for EM and 1.15 + 0.25 x² for hadronic, where ``x`` is the
ring centre on the same scale. With the reset gains, ``luts/iso.hex``
isolates 1,609 of the 2,400 e/gamma clusters of the ``user_iso_lut`` test.

The test inputs in ``dv/tests/cases/`` use the same format.

.. list-table::
   :header-rows: 1

   * - files
     - tests
   * - ``gain.hex``, ``tower_mask.hex``, ``eg_iso_lut.hex``,
       ``tau_iso_lut.hex``
     - ``tables_files``, ``tables_files_small``, and the gains and tower
       masks of ``gatesim_stimulus_small`` and ``chaos_readout_small``
   * - ``gain_mixed.hex``, ``eg_iso_lut_mixed.hex``,
       ``tau_iso_lut_mixed.hex`` with ``tower_mask.hex``
     - ``tables_mixed``
   * - ``gain_mixed.hex``, ``eg_iso_lut_mixed_small.hex``,
       ``tau_iso_lut_mixed_small.hex`` with ``tower_mask.hex``
     - ``tables_mixed_small``
   * - ``eg_iso_lut_entries.hex``, ``tau_iso_lut_entries.hex``
     - ``isolation_entries``, ``isolation_entries_small``,
       ``isolation_edges``, ``isolation_edges_small``, ``seed_ties``,
       ``seed_ties_small``

The mixed tables (``*_mixed*.hex``) are generated by
``python3 dv/tests/cases/make_tables.py`` for the random scenario at pile-up
140, with separate isolation tables for 16 x 24, whose eta edges cut the
isolation windows. With them the ``tables_mixed`` tests of ``make test``
(``--require isolation_share``) isolated 1,561 of 3,200 e/gamma and 1,601 of
3,200 tau clusters at 64 x 72, and 3,394 of 6,730 and 3,199 of 6,296 at
16 x 24.

The entry tables (``*_entries.hex``) are generated by
``python3 dv/tests/cases/make_entry_tables.py`` and serve both grids. The
e/gamma limit of eta bin ``r`` and ET bin ``b`` is ``10 + 8b + o(r)`` and the
tau limit ``30 + 9b + o((r + 3) mod 8)``, with the eta order
``o = (3, 6, 0, 5, 2, 7, 4, 1)``. No two entries of a table hold the same
limit, so of two clusters at an entry's limit and one above it, one changes
its decision when both are judged by any other entry. The tau limit of every entry lies above its
e/gamma limit, and every limit fits in the rings of an eta edge column, as
the ``isolation_entries`` scenario needs. In ``make test`` the
``isolation_entries`` tests reached the following, with 1,600 clusters of
each kind at each grid:

.. list-table::
   :header-rows: 1

   * - test
     - entries with both outcomes, e/gamma and tau
     - fewest clusters of one outcome in an entry
     - entries with clusters at and one above the limit
     - eta bins with both outcomes at ET 256 to 1022
   * - ``isolation_entries`` (64 x 72, 200 events)
     - 128 and 128 of 128
     - 5
     - 128 and 128
     - 8 and 8 of 8
   * - ``isolation_entries_small`` (16 x 24, 800 events)
     - 128 and 128 of 128
     - 5
     - 128 and 128
     - 8 and 8 of 8

Rules not checked
-----------------

The harness does not check these rules of the interface specification:

* The wrap of the 24-bit event number and of EVENT_COUNT, and the
  saturation of the 32-bit readout counters. They need 16.7 million frames
  or 2^32 counts, far beyond a simulation run. The 16-bit lane counters are
  taken past saturation by ``counter_saturation_small`` and cleared there
  by ``counter_clear_small``.
* ``o_gt_valid``, ``o_daq_tvalid`` and ``o_busy`` in the first cycle of a
  reset. They are checked low from the second reset cycle on, because a
  registered output still shows the cycle before the reset edge.
* The legal values of the zvj_readout parameters and the elaboration error
  for any other value. The top-level harness builds only the sizes of
  zvj_top.
* The reaction rule of ``o_busy`` for reaction times that are not whole
  crossings, in the upstream model. It sends L1As in one fixed cycle of a
  crossing, so a derandomizer overflow fails the run only when the busy
  reaction in crossings is at most BUSY_THRESHOLD. The ``busy_reaction``
  scenarios check the rule at the cycle for BUSY_THRESHOLD 0 to 3.

Plan against the harness
------------------------

At revision 2df8b20 the sections from "Checks" to "Rules not checked" were
read against ``dv/tests/tests.txt``, ``dv/tests/known_issues.txt`` (empty
at that revision), ``dv/tb/zvj_scenarios.cpp`` and ``dv/tb/zvj_sim.cpp``.
Every test the plan names exists with the arguments described, each of the
154 lines of ``tests.txt`` is named in the plan, and the scenario
descriptions follow the stimulus the code drives. The outcome names of
``--require`` were read in ``zvj_bench.cpp`` and ``zvj_corners.cpp``, but
the rules behind each outcome and check there and in ``zvj_check.cpp``,
``zvj_regs.cpp`` and ``zvj_link.cpp`` were not read. The L1A counts of
``lane_enable_live_small``, ``derandomizer_freed_small`` and
``reset_words_small`` come from ``dv/run_tests.sh`` on the 16 x 24 build at
that revision, whose runs failed only on reads of word 0x03C (VERSION),
which the harness register model still takes for an unmapped word. The other
figures of test runs were not measured again, and the sections from "Unit
testbenches" on were not read.

Unit testbenches
----------------

Five units have a Verilated testbench of their own in ``dv/unit/``, built at
both grids. ``make test`` runs each with its directed list and with random
events, at seeds 1 to 3. Expected values come from the reference model,
and for the readout from the testbench's own model of the readout rules.

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - testbench
     - unit
     - stimulus
   * - ``jet_tb``
     - zvj_jet
     - calibrated columns and rho, jets checked against ``find_jets``
   * - ``sort_tb``
     - zvj_sort
     - jet and cluster candidates at the densest spacing the finder rules
       allow, lists checked against ``top_k``
   * - ``cordic_tb``
     - zvj_cordic
     - vectors at the widths zvj_sums gives it, against ``cordic``
   * - ``readout_tb``
     - zvj_readout
     - frames, L1As and DAQ stalls, also with a ring of 8 slots, records
       checked against the frames and the readout rules
   * - ``sums_tb``
     - zvj_sums
     - calibrated columns and jet candidates, sums checked against
       ``compute_sums`` in every cycle from their load to the next event's

``sums_tb`` drives random values into every data field of an invalid beat
(tag, eta, towers and jet words) in four gaps of five, as the column stream
allows, and keeps the data of the beat before in the others, as link_rx
does. The valid, first and last flags and the jet lane valids of an invalid
beat are low. Gaps between events are two beats in six events of ten, up to
122 beats in most others and up to 3,000 beats in one of fifty, and each
result is checked in every cycle until the next event's load. A random event
is put between two events with equal sums, so that a missed load shows.
The bench does not reset zvj_sums in the middle of a run. Resets in flight
are covered at the top level only (``reset_sweep_small``).

Coverage
--------

``make coverage`` runs every 16 x 24 top-level test of ``tests.txt`` with
its seed and the unit testbenches, two at a time, in a build with line and
user coverage. A run that fails fails the target, unless its test is listed
as known. It runs at 16 x 24 in CI. A run at 64 x 72
(``make coverage COV_GRIDS=full COV_DIR=build/coverage_full``) adds about 15
minutes, so it runs outside CI. At revision 23fe515 it reached every line
and branch and missed one cover point (two events in the event-info queue),
which only occurs at 16 x 24, so the target fails there. Both grids
together (``COV_GRIDS="small full"``) hit every cover point.

Formal proofs
-------------

``make formal`` runs the proofs with SymbiYosys, each with smtbmc (yices or
bitwuzla) or abc pdr, two at a time, and fails on any result but a pass. ``make
formal-sva`` runs each property as SVA in Verilator. The readout proofs run
zvj_readout at 4 slots, 2 derandomizer entries, an expiry of 44 cycles and 2
refused slots. They follow one L1A and one frame chosen by the solver and
use four BX IDs, and the busy-reaction invariants cover a reaction of up to
16 cycles. The design notes describe the readout proofs in full (design
notes, section "Readout proofs").

.. list-table::
   :header-rows: 1
   :widths: 20 60 20

   * - proof
     - what it shows
     - depth
   * - ``sort_topk.control``
     - the hold register is loaded at the fixed cycle with the right tag and
       is stable otherwise (15 lanes, top 12)
     - unbounded (pdr)
   * - ``sort_topk.n3k2``, ``sort_topk.n4k3``
     - the held list is exactly the top k in key order, with nothing lost or
       duplicated, for every event (3 lanes top 2, 4 lanes top 3). Invariants
       tie the tags of the running lists to the event stream.
     - unbounded (k-induction, depth 12)
   * - ``sort_topk.cover``
     - a chosen object kept in the last place of the list, a present object
       dropped, and the load of a third event (3 lanes, top 2)
     - cover to 22
   * - ``readout.control``
     - outcome pulses and DERAND_OVERFLOW equal the model for every L1A (an
       L1A without room is an overflow, no other is dropped), no word
       without an owed record, the tracked record owed until sent, the first
       word within 24 cycles of an idle stream, AXI4-Stream hold and TLAST,
       busy and BUSY_CYCLES, and no overflow with a threshold of 1 or more
       and a 16-cycle busy reaction
     - unbounded (k-induction, depth 24)
   * - ``readout.content``
     - every word of the tracked record on dense frames (word 0 with the
       header fields and L1A count, then the 20 words of its frame) and its
       hold while TREADY is low. It takes the checks that
       ``readout.control`` proves as assumptions, so the two together show
       exactly one record per matched L1A, equal to its slot's frame, in
       match order, and none without a match.
     - unbounded (k-induction, depth 1)
   * - ``readout.cover``
     - tracked record sent, overflow, duplicate, too old, expired slot, and
       a record sent with the derandomizer full
     - cover to 60

In the CI run of revision 8298cb8 the longest proofs were
``sort_topk.n4k3`` (87 seconds) and ``readout.content`` (83 seconds).

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line RTL faults as old text, new text
and the test that should kill each, named before the row is run. The rows
are drawn by ``dv/mutants/draw.sh FILE[@SECTION]:COUNT...``, which picks
lines of a file with ``shuf`` and applies the first operator of a fixed list
that matches the line: a dropped reset or valid term, a flipped compare, an
off-by-one bound or pipeline tap, a swapped logic or arithmetic operator and
a flipped constant. It keeps the table at half control and half data, and
the table is committed before any of its rows is run. Rows never leave the
table. A row whose line has moved is found by its text, and a row whose job
has moved to another line takes the same fault there.

``dv/mutants/run.sh`` applies each row to its own copy of the tree and runs
its test. A build error or a wall-clock time-out is reported and is never a
kill.

A row with a proof in ``dv/mutants/equiv/`` is judged by that proof alone,
and every proof of the row must pass:

* A Yosys script (``.ys``) reads the design and the mutant, matches the two
  netlists (``equiv_make``) and proves every matched signal equal
  (``equiv_simple`` and ``equiv_induct``, two cycles back, with
  ``equiv_status -assert``). A script can give its own steps after the label
  ``equiv:``. We use this where a register differs by design in a reset
  cycle: the register is left unmatched (``rename -hide``) and its readers
  are proved equal over more cycles, which carries the reset invariant.
  The default steps were checked against three mutants that are not
  equivalent, and fail each.
* An SBY file (``.sby``) proves a miter of gold and mutant under its own
  input rules. Each task must end in PASS with at least one assertion, and a
  cover task shows that the rules still allow the traffic of interest.

We do not use eqy for this. Its ``sat`` strategy proved a write flag stuck
at 1 equal to the design, and its ``sby`` strategy judges each partition
apart, so it cut the reset term of ``write_en`` away from the flag it gates
and failed an equivalent row.

.. list-table::
   :header-rows: 1
   :widths: 8 30 46 16

   * - row
     - proof
     - context and invariant
     - time
   * - m34, m62, m73
     - Yosys, two cycles
     - the mutated line is in a branch that no instance builds
     - not rerun
   * - m78
     - Yosys, two cycles
     - zvj_regs, ``write_en`` already carries ``i_rst_n``
     - not rerun
   * - m03
     - Yosys, two cycles, ``sat_valid_r`` unmatched
     - zvj_calib at 16 x 24. In the cycle after reset the accumulator loads
       ``event_sat_nxt``, which is 0 because its inputs are reset to 0, and
       the event result and its pulse also need ``sat_last_r``, reset to 0
     - 18 s
   * - m25
     - Yosys, two cycles, ``column_sat_r`` and ``event_sat_nxt`` unmatched
     - zvj_calib at 16 x 24. The readers of ``event_sat_nxt`` load only while
       ``sat_valid_r`` is high, which the same reset clears
     - 18 s
   * - m51
     - Yosys, up to five cycles, lane counts and BX reference unmatched
     - zvj_link_rx at 16 x 24. The counts are stale for two cycles after
       reset, while ``enable_r3`` keeps every frame closed
     - 44 s
   * - m54
     - Yosys, two cycles
     - zvj_readout at the size of its formal proofs, with the rings mapped
       to flip-flops. ``beat_first_r`` is loaded with ``beat_valid_r`` and
       already carries the valid term
     - 68 s
   * - m60
     - Yosys, two cycles, ``step_phase_r`` unmatched
     - zvj_sort_topk as the jet list of the 16 x 24 build. Every reader of
       ``step_phase_r`` is gated by ``step_valid_r``, which the same reset
       clears
     - 289 s
   * - m64
     - SBY miter, k-induction to depth 14, and a cover of a third event's
       load
     - zvj_sort_topk inside the input contract of its formal proofs (3 lanes
       top 2 and 4 lanes top 3, keys of 4 bits). Keys are unique within an
       event (design notes, section "Tie order"), so only zero entries tie
     - 881 s, of which 736 s for 4 lanes
   * - m68
     - Yosys, up to four cycles, jet values of zvj_sums_select unmatched
     - zvj_jet driving zvj_sums at 16 x 24, wired as in zvj_top. An invalid
       jet lane has ET 0 except in the cycle after reset, when the candidate
       column info is still invalid
     - 204 s

The times are from one run of ``run.sh`` with ``MUTANT_JOBS=1``, beside
layout runs on the same machine. Every proof added for m03, m25, m51, m54,
m60, m64 and m68 was also run on a mutant of the same lines that is not
equivalent, and fails. The mutants were ``sat_valid_r`` and ``column_sat_r``
held at 1, the lane count reset in every cycle, the beat valid without the
first flag, the running lists swapped, the rank compare reversed (a
counterexample at step 11) and the jet phi match dropped. m03 and m25
applied together fail both proofs, each at the register that the other
leaves unmatched. The swapped lists and the dropped phi match left over a
thousand cells unproven in ``equiv_simple`` and were stopped by the 900 s
limit in ``equiv_induct``. The m64 miter holds the outputs of both sides at
zero in the reset cycle, because registers that the reset loads still hold
their free initial values there.

The m64 proof is the longest row of the table. We tried other settings for
its 4-lane task beside other runs. Boolector, and bitwuzla with ``--stbv``
or ``--syn``, had not finished after 900 s. abc pdr and yices were stopped
after five minutes and one, still far from done. Induction depths of 12 and
13 took 767 s and 681 s, no clear gain over the 736 s of depth 14.

The m64 proof covers the two harness sizes only, not the 15 lanes and top
12 of the product. The m54 proof runs the readout with 4 slots and 2
derandomizer entries, because the product rings do not fit in flip-flops.

Some rows were drawn again or moved, and the faults they lost are back as
rows of their own:

* m35, m36, m47, m61, m67 and m74 first read an element outside its array
  (a pipeline tap at ``[LAT]`` for ``[LAT-1]``, and in m61 a generate branch
  whose other side then indexes ``[AHEAD-1]`` at zero). They did not
  elaborate in slang, and Verilator built them with a warning, so their
  kills rested on its value for the out-of-range read. They were drawn
  again inside their arrays, the taps at ``[LAT-2]`` and m61 as
  ``AHEAD <= 1``. The out-of-range forms are not legal designs and are not
  in the table.
* The first redraw of m74, the event tag of zvj_sums_vector one stage
  early, survived ``met_accuracy_small``, and m74 was drawn again on the
  valid tap of the line above. The tag fault is back as m87.
* m02 (the empty flag of the event-info queue), m15 (the reset of the
  cluster finder's column info) and m27 (PSLVERR loaded with PSEL in reset)
  lost their lines when that logic moved. They are back with their first
  ids on the lines that now do those jobs: the empty flag of zvj_fifo,
  which the queue is built on, the reset of zvj_win_info, and the PREADY
  gate of PSLVERR.
* m63 (``OUT_SIZE < K`` made ``OUT_SIZE <= K`` in zvj_sort_net) is back with
  its first fault. Where ``OUT_SIZE`` equals ``K`` it selects
  ``o_list[K-1:K]``, which slang rejects. Verilator drops the assignment
  with a SELRANGE warning, so its build is the design itself and no test
  can fail. It is reported as NOBUILD and waived. A new draw from that
  file gave ``side_r[DEPTH]``, past the end of its array, which does not
  elaborate either and was not added.

``make mutants`` (CI) runs every row, the rows with a proof first, and
prints the number killed, proved equivalent, waived, listed as known and
left open. The whole table fits in CI because each row is cheap:

* Mutant builds compile the harness and the unit testbenches at ``-O0``
  (``SIM_OPT``, ``UNIT_OPT``), which about halves a build.
* Every model file compiles on its own, as in every build here
  (``--output-groups``). One build of the unchanged tree fills the shared
  compiler cache first, so a row recompiles only the files its change
  touches.
* A top-level test of a mutant ends at its first failure
  (``--stop-at-failure``).

A row is killed only when its test ends with status 1, which a testbench
gives for a failure it counted. A crash, a setup error, a time-out, a line
that is gone and a failed proof leave the row open. Before the rows, every
test that judges one runs on the unchanged tree with the same command and
must pass. A row that is neither killed nor proved equivalent fails the run
unless it is waived in ``dv/mutants/waived.tsv`` (two rows at most, each
with its reason) or listed with its reason in ``dv/tests/known_issues.txt``,
and either covers only a row that survives or does not build. A row names the test that kills it. Rows
that survived the test first named and were killed by a test added later
name that test: m40 and m69 (``reset_sweep_small``), m85
(``thresholds_small``, the only scenario that changes TAU_SEED between
events), and m71 and m87 (``sums_tb``). The other rows of zvj_sums,
zvj_sums_store, zvj_sums_tree and zvj_sums_vector were killed by
``met_accuracy_small`` and now name ``sums_tb``, whose mutant builds take
about 10 s against about a minute for the harness. m43 and m44 of
zvj_frame_tx now name ``random_small_s4``, which kills them as
``l1a_readout_small`` did and is already run for other rows.

m71 (the MET store written on every cycle but a MET capture) and m87
survive every top-level test, because link_rx keeps the event's tag on the
beats after its last column, so the idle CORDIC slots write the same MET
into the entry before its MHT capture. The column stream leaves the data
fields of an invalid beat undefined (design notes, section "The column
stream"), and ``sums_tb`` drives a random tag there in four gaps of five.
Both rows then fail it, m71 on the MET of an event and m87 on the tag
assertions of zvj_sums (``a_met_in_cycle``), and on the sums when it is
built without assertions. With the tag held in every gap both survive the
bench as well.
