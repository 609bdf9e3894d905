Design review
=============

The findings below come from working concrete cases through the plan before
design work. A second reading of the plan added cases on the readout,
isolation saturation, the reference BX ID and the reduced grid, and the
last rows come from the layout of the isolation tables and the table move
that followed. Each row gives the failing case, its severity, what we
changed, and the test or run that covers it. Tests are named as in
``dv/tests/tests.txt`` and the unit testbenches in ``dv/unit/``.

We read the scenarios and checks of the tests and testbench cases named in
every row at revision 2df8b20. Every test and unit testbench named in the
rows passes in ``make ci`` at revision 23fe515, which also runs the lane
counter reads of row 2 and the ``back_to_back_l1a`` tests of row 6 at both
grids. The synthesis figure of row 8 is from ``make synth`` at b5e45ea, whose
RTL is that of 23fe515.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - A threshold rewritten during event N is sampled again by a later unit
       when column 0 of N+1 arrives, so N's last centres are judged with
       N+1's value.
     - serious
     - link_rx snapshots every threshold when a frame opens into a bank
       indexed by the event tag, and every compare selects by tag.
     - ``thresholds``, ``thresholds_small``, jet testbench (JET_SEED per tag)
   * - A lane zeroed at its header also failed its trailer check, so one
       dead fibre vetoed every event.
     - serious
     - Trailer and CRC checks, the trailer mask and LINK_ERROR apply only to
       lanes live at the header. Lost valid sets LINK_ERROR.
     - ``dead_lane``, ``slipped_lane``, ``lost_valid`` and their ``_small``
       runs (flags and lane masks of every frame against the model, both
       error counters of the faulty lane and of a healthy lane read after
       every event and judged by the register model and by the scenario's
       fault plan, every counter read at the end of the run)
   * - A ring of equal towers has no seed under an offset tie order, and
       phi 71/0 is read differently by RTL and model.
     - serious
     - Local maxima use the absolute (eta, phi) order, the same order as the
       sorters.
     - ``plateau``, ``seam``, ``saturated``, jet testbench plateau and seam
       cases
   * - Fourteen candidate lanes cannot hold seeds at phi 66 and 71.
     - serious
     - 15 lanes of five phi, the last holding phi 70 and 71.
     - jet testbench cases with seeds at phi 1, 6, ..., 66, 71 and at phi 4
       and 71, ``seam`` (the same two columns at 64 x 72), ``seam_small``
       (the same patterns on 24 lanes)
   * - Lists and CORDIC results were overwritten by the next event before the
       frame was sent.
     - serious
     - Every result is copied to a hold register at a stated cycle, checked
       by assertions.
     - ``gaps`` and ``gaps_small`` (back-to-back frames of random content),
       sort testbench hold check, ``random_small_s4``, ``random_small_s5``
   * - Two consumers popped the event-info queue, so a frame could carry the
       next event's BX ID.
     - serious
     - Only frame_tx pops. Readout takes the BX ID and masks from the frame.
     - every ``--compare`` run (BX ID and event number of every frame),
       ``l1a_interleaved`` and ``l1a_interleaved_small`` (L1As for nearly
       every event, 981 of 1,000 at 16 x 24, most frames back to back, BX ID
       and content of every record against the model), ``back_to_back_l1a``
       and ``back_to_back_l1a_small`` (an L1A for every frame, frames on
       every crossing of the node with none skipped, no DAQ stall, and
       ``every_event``, which fails unless every frame gives exactly one
       record with no L1A refused)
   * - MET of a single saturated tower was reported as the maximum code,
       missing the accuracy target.
     - serious
     - Energy sums stay numeric from clamped values, and the SAT flag marks
       the event.
     - MET accuracy check in the harness over every event of every run,
       ``saturated``, ``full_occupancy`` and their ``_small`` runs
   * - One compare-exchange level fits a stage, so six cycles cannot sort a
       top-8 of 36.
     - serious
     - Sorting gets 19 cycles, lists held by T+37, last beat at T+42.
     - ``latency`` and ``latency_small`` (42 cycles for every event), sort
       testbench, ``make synth`` (zvj_sort at +1,325 ps in the whole chip),
       layouts ``sort_jet``, ``sort_jet_net``, ``sort_jet_rank``,
       ``sort_clu_net`` and ``sort_clu``, all passing at WC and BC.
   * - The CORDIC latency appeared as 16 and as 18 cycles.
     - minor
     - At most 13 iterations and 16 cycles.
     - CORDIC testbench (16-cycle latency, accuracy), ``met_accuracy``,
       ``met_accuracy_small``, every ``--compare`` run
   * - Derandomizer depth depended on an unstated frame length.
     - minor
     - The frame is exactly five beats.
     - readout testbench (back-to-back accepts with a stalled DAQ until
       busy), ``readout_obedient``, ``readout_obedient_small`` and
       ``l1a_latency_500`` (an L1A on every crossing of the node until o_busy
       stops the upstream, DAQ stalled, every record against the model)
   * - A very late L1A could copy a ring slot while it is rewritten.
     - minor
     - A match on one of the eight oldest slots is refused and counted.
     - readout testbench (L1As on the eight oldest slots, counter and
       record checks), ``readout_too_old``, ``readout_too_old_small``,
       ``ring_edges``, ``ring_edges_small``
   * - After a pause in the frames an L1A matches a ring slot of an earlier
       orbit, or two slots match.
     - serious
     - A ring slot's BX ID matches for 8,448 cycles after the frame's last
       beat and no longer.
     - readout testbench (L1A after a pause longer than 8,448 cycles)
   * - A saturated e/gamma or tau core makes its own isolation saturate, and
       a raw 9 x 9 sum cannot tell core from ring.
     - serious
     - Isolation saturates only for a saturated tower outside the core. jet
       passes a 9 x 9 count of saturated towers with the raw sum.
     - ``saturated``, ``sum9_nsat`` checked by the jet testbench, cluster
       isolation compared in every ``--compare`` run
   * - 36 lanes carry BX 6 and 36 carry BX 12. The bitwise majority invents
       BX 4, every lane is zeroed, and an empty event leaves with no veto.
     - serious
     - Ties give 0. BX_SPLIT, and with it LINK_ERROR, is set when no more
       than half of the enabled lanes match the reference. Readout will not
       make the slot valid.
     - ``bx_split``
   * - At 16 x 24 frames are 18 cycles long and four events are alive at
       once, overflowing a two-entry event-info queue and aliasing a one-bit
       tag.
     - serious
     - Queue depth, snapshot bank and tag width follow from the event
       lifetime over the frame length (2 at 64 x 72, 4 at 16 x 24).
     - ``gaps_small`` and the other 16 x 24 runs, queue and tag assertions
   * - Three lanes 120 degrees apart at full ET give an exact MET of zero,
       but independently rounded 16-bit constants leave 1 GeV, beyond the
       0.25 GeV allowance.
     - serious
     - Only the first sixth of the cosine table is rounded. The rest follows
       from identities of the exact cosines, so symmetric patterns cancel.
     - ``met_symmetric``, model self-check of the constant table
   * - With the derandomizer full, an L1A whose entry frees one or two
       cycles later is matched by the rule of the specification but was refused by
       a full flag sampled one cycle after the L1A, and its record was lost.
     - serious
     - Room is judged in the cycle the match completes, counting a record
       finished in that cycle as free. Assertions tie every match to exactly
       one record.
     - ``readout_late``, ``derandomizer_freed_small``, readout testbench
       full-derandomizer cases
   * - The layout of zvj_eg_tau_iso ran out of memory twice in detailed
       routing. Its 6,700 port bits were mostly the two isolation tables,
       which zvj_regs held as flops and drove across the top level with the
       gains and masks, about 10,000 nets at 64 x 72.
     - moderate
     - Each table is held in the unit that reads it (gains and masks in
       zvj_calib, both isolation tables in zvj_eg_tau_iso). zvj_regs drives
       one narrow table port per unit, with one register stage on writes and
       read data back one cycle after the request, so reads keep two wait
       states.
     - ``registers`` and ``registers_small`` (every table word read back
       after a reset in mid-traffic), ``tables_reload``, ``tables_files``,
       ``tables_mixed``, ``luts``, ``user_iso_lut``, ``tables_live``, table
       port assertions, ``isolation_entries``, layout runs ``regs``,
       ``calib``, ``eg_tau_iso`` and ``iso_table``
   * - A table write could reach its table one column later than the first
       user the specification allowed.
     - minor
     - A write leaves regs through one register stage and is applied at the
       end of cycle w+1 for a transfer completing in cycle w. The interface
       specification states the first column (w-2) and the first cluster
       (w-14) that see a write.
     - ``tables_live``, ``tables_live_small`` (writes completing one cycle
       before, in and one cycle after the first user, each changing the
       frame, compared with the model column by column), table port
       assertions
   * - The registers paragraph still placed the tables in zvj_regs after
       they had moved to their readers.
     - minor
     - Paragraph corrected. The design notes (section "Tables") and the
       interface specification (section "Registers") place each table in
       the unit that reads it.
     - none, a document change
   * - With ENABLE clear and the last trailer at T, FRAME_OPEN reads 0 by
       T+5 and a table write can complete by T+9, while zvj_eg_tau still
       judges the last centres of that event around T+18, so a write made
       under the old rule changed the isolation of the last event.
     - minor
     - The interface specification gives, for every table, the first column
       or cluster that sees a write. To give every event one set of tables,
       software changes them only after the last frame has left ``o_gt``.
     - ``tables_early``, ``tables_early_small``, ``tables_live``,
       ``tables_live_small``

Topological correlator
----------------------

The plan of zvj_topo was reviewed in the same way, with back-to-back
frames, the pair schedule, frame errors, settings changes, reset and the
budgets worked through it. The pair count (378), the engine count (35), the
schedule cover, the object double buffer and the latency were recomputed
and hold. The rows below are the faults found and what covers them. Tests
are named as in ``dv/tests/tests.txt`` and make targets as in the Makefile.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - Settings that span several registers took effect one write at a
       time. Algorithm 0 rewritten from two jets above 30 and 20 GeV with a
       mass above 500 GeV to two e/gamma of 80 to 100 GeV, mass window
       first, judged the events in between with two jets of 80 to 100 GeV,
       a menu nobody wrote.
     - serious
     - Staging registers and a COMMIT register. A commit sets PENDING, the
       first frame opened with its first beat in the commit's cycle or
       later takes the whole staged set, and staging writes are refused
       while PENDING is set. Each stage that reads settings keeps the copy
       of the event it holds.
     - ``topo_commit_race``, ``topo_commit_race_small`` (commits at
       ``F - 3`` to ``F + 3``, staging writes around the taking frame,
       locked writes, PENDING reads), ``topo-model-check``, regs and check
       assertions on the settings handshake
   * - An out-of-range phi passed the frame checks. Phi 110 against phi 0
       gave Delta-phi 90 in 7-bit arithmetic, outside the cosine table, and
       Delta-R squared wrapped to a small value that passed a window.
     - serious
     - A present object with an eta index of ``N_ETA`` or more or a phi
       index of 72 or more makes its frame malformed, with FRAME_ERROR,
       no algorithm bit and STICKY.INDEX.
     - ``topo_index_range``, ``topo_index_range_small`` (phi at full size,
       eta and phi at the reduced size, in every list, in absent and unread
       entries too)
   * - A 16-bit table cannot meet the 1 % mass target. cosh(0.087) - 1 =
       0.0038 rounds with 9 fraction bits to 0.0039, 3 % off.
     - minor
     - Tables with 18 fraction bits, the ET product and the table
       difference normalized to 16-bit mantissas, so both multiplies are
       16 x 16, and a 16-bit code of a 6-bit exponent and a 10-bit fraction. The widths and the
       rounding are in the specification.
     - ``topo-model-check`` (every Delta-eta and Delta-phi at the ET
       extremes, worst 0.106 %), ``topo-pair-tb`` (engine against the model
       over every index pair)
   * - A refused frame's beats were counted both as refused and as stray.
     - minor
     - A refused frame spans its first beat and the next four cycles, ended
       early by a first beat that opens a frame, and its beats are not
       stray.
     - ``topo_refused_small`` (every spacing 1 to 10, complete and cut
       short, refused inside refused, STRAY and REFUSED compared),
       ``topo_frame_errors_small``
   * - Proofs at small list sizes never build the engines of distances 12
       to 14.
     - minor
     - The constant schedule is checked at the full size as well as at the
       reduced and proof sizes, in CI.
     - ``topo-sched-check`` (12/8/8, 4/2/2 and 2/1/1), the elaboration check
       of zvj_topo_sched
