zvj design notes
================

The processor is one pipeline in one clock domain. Each event arrives as one
eta column of ``N_PHI`` towers per cycle, and every unit between the lanes and
the global trigger output advances one column slot per cycle. Nothing on that
path stalls or waits on data, so the frame leaves a constant number of cycles
after the trailer. Backpressure exists only behind the object ring, on the
DAQ side.

.. code-block:: text

   lanes --> link_rx --> calib --+--> jet -----+-------------> sort --------+
              |   |        |     |    | sum9   | candidates     ^           |
              |   |        |     |    v        |                |           v
              |   |        |     +--> eg_tau --|----------------+     +--> frame_tx --> GT frame
              |   |        |     |             v                      |       |
              |   |        |     +---------> sums --------------------+       v
              |   |        +-- event SAT -----------------------------+    readout --> AXI4-Stream
              |   +-- event-info queue -------------------------------+
              +------ threshold snapshot bank (by event tag) --> calib, jet, eg_tau, sums
   APB --> regs --> link_rx (enable, lane enable, thresholds)
             +----> table port --> calib (gains, masks)
             +----> table port --> eg_tau (isolation tables)

Terms
-----

* A lane is one phi index. It carries the 64 towers of that phi in eta order.
* A column is the towers of one eta index. A ring is the same set of towers,
  named for its eta. Gains and the pile-up estimate are per ring.
* A slot is one cycle of a frame: slot 0 the header, slots 1 to 64 columns 0
  to 63, slot 65 the trailer.
* ``T`` is the cycle in which the trailer words are at the lane inputs.

The column stream
-----------------

Between link_rx, calib, jet, eg_tau and sums runs one stream of beats
(``col_info_t`` with an array of towers). A beat carries valid, first and
last column flags, the eta index, and the event tag. In slots without a
column (header, trailer, idle) a beat with valid low is sent, so the line
buffers keep shifting and flush an event while the next begins. Data fields
of an invalid beat are don't-care.

The event tag is the event number modulo ``EV_DEPTH``. ``EV_DEPTH`` is the
number of events that can be alive at once, from header to last frame beat,
rounded up to a power of two: 2 at 64 x 72 and 4 at 16 x 24, where frames
are 18 cycles long and four overlap. The event-info queue and the threshold
snapshot bank have ``EV_DEPTH`` entries, and the tag indexes them.

link_rx takes one snapshot of every threshold when a frame opens, into the
bank entry of the new event's tag. Every compare selects the entry by the tag
of the item it judges. An event is therefore judged with one set of
thresholds even though its last centres are decided while the next event has
started.

Per-event information (BX ID, event number, lane masks, flags, tag) does not
ride the stream. link_rx pushes it into the event-info queue once the
trailer is checked, by cycle ``T+4``. Only frame_tx pops it, when it sends
the header beat, and it passes those fields to readout inside the frame.

Unit boundaries and latency
---------------------------

Latencies are in the package (``zvj_pkg``). A column at the lane inputs in
cycle ``t`` leaves link_rx in cycle ``t+4``, so the last column, at the lane
inputs in ``T-1``, leaves in ``T+3``. The table counts the pipeline registers
of each unit and gives the cycle in which the last item of an event leaves
it.

.. list-table::
   :header-rows: 1
   :widths: 12 50 16 22

   * - unit
     - stages
     - constant
     - last item leaves
   * - link_rx
     - three alignment stages, the header decision in the third, and the
       output register
     - ``RX_LAT`` 4
     - column, T+3
   * - calib
     - table read and mask, gain, clamp and tower ET
     - ``CAL_LAT`` 3
     - column, T+6
   * - calib, rho
     - tower select, sum tree of four stages, scale, behind the column at
       the calib output
     - ``RHO_LAT`` 6
     - rho, T+12
   * - calib, SAT
     - column OR, event register, behind the column at the calib output
     - ``SAT_LAT`` 2
     - event SAT flag, T+8
   * - jet
     - strips 3, four more columns for the window 4, seed and 9 x 9 sums 2,
       pile-up subtraction and candidate lanes 3
     - ``WIN_LAT`` 12
     - candidates and sum9, T+18
   * - eg_tau
     - strips 3, three more columns 3, seeds, clusters and e/gamma
       isolation 3, lanes 1, table entry 1, e/gamma bit and tau bound 1, tau
       bit from sum9 1
     - ``CLU_LAT`` 13
     - candidates, T+19
   * - sort
     - input register, column network (``NET_DEPTH``), running merge 2,
       event merge 2 and hold register, the hold loaded 19 cycles after
       the last jet candidates and 18 after the last clusters
     - ``SORT_HOLD`` 37
     - lists held from T+37
   * - sums, MET
     - value select 1, per-phi totals and vector sum 5, CORDIC 16
     - ``CORDIC_LAT`` 16 in zvj_sums
     - X and Y T+12, MET captured T+28
   * - sums, MHT
     - the same behind the jet candidates
     -
     - X and Y T+24, MHT captured T+40, held from T+41
   * - frame_tx
     - delay line from the last column at the link_rx output, one beat
       register
     - ``FRAME_FIRST`` 38, ``FRAME_LAST`` 42
     - header T+38, lists T+39 to T+41, sums T+42

The frame's last beat leaves 42 cycles after the trailer, 6 cycles inside
the latency limit of 48. The column network has 10 stages for the jets and
12 for the clusters at 64 x 72, and 6 and 8 at 16 x 24. The sort needs
``NET_DEPTH + 6`` cycles from the last candidates to the hold register, so
the cluster lists at 64 x 72 have no spare cycle and the jet lists three.
frame_tx reads the header fields and the SAT flag in ``T+37``, each list in
the cycle before its beat and the sums in ``T+41``.

The candidates of centre ``c`` leave jet ``WIN_LAT`` cycles after column
``c`` left calib: four columns until the window is complete and eight
cycles of pipeline. The raw 9 x 9 sums and saturated-tower counts leave jet
in the same cycle as the candidates of their column.

Tables
------

Each table is held in the unit that reads it: the gains and tower masks in
calib (``zvj_calib_table``), both isolation tables in eg_tau
(``zvj_iso_table``, one instance per kind inside ``zvj_eg_tau_iso``). They are
flops, because every entry has a reset value and each is read once per column
by one index. regs decodes the region of each transfer and drives one table
port per unit (``table_req_t``), and the unit decodes the entry. A write
leaves regs one cycle after its APB transfer completes and is applied at the
end of that cycle. A read request leaves in
the sample cycle of the APB read, and the unit returns the word from its
read-data register in the next cycle, where it enters the second stage of
the read multiplexer in regs.

calib reads the gains and mask bits of a column in the cycle the column
enters it, ``t+4`` for a column at the lane inputs in cycle ``t``. eg_tau
reads the isolation row of a centre when the centre's clusters are found,
``t+16`` for a centre column at the lane inputs in cycle ``t``. With the write
applied at the end of cycle ``w+1``, this gives the first users ``w-2`` and
``w-14`` that the interface specification states.

Calibration
-----------

calib applies, in this order, the tower mask, the ring gain and saturation.
For a raw value ``r`` (EM or hadronic) and the ring's gain ``g`` (12 bits,
10 fractional):

* ``cal = 511`` when ``r = 511``,
* otherwise ``cal = min(511, (r * g + 512) >> 10)``.

A tower is saturated when its calibrated EM or hadronic value is 511. Its ET
is ``cal_em + cal_had`` (10 bits, at most 1022). A masked tower and a tower of
a zeroed or disabled lane are dead: EM, hadronic, ET, fine-grain and quality bits and the
saturation flag are zero. The saturation flag of a tower counts for every
object built from it, so a tower with a saturated hadronic value also
saturates an e/gamma cluster that contains it. The event's SAT flag is the OR of the saturation flags of all
its towers.

Pile-up estimate
----------------

For each column, over the towers that are not dead and whose ET is below
``PU_THRESHOLD``, let ``n`` be their count and ``S`` the sum of their ET.
With the constant table ``RECIP[n] = floor(2^18 / n + 1/2)`` for
``n = 1 .. N_PHI`` and ``RECIP[0] = 0``:

``rho = (S * RECIP[n] + 2^13) >> 14``

rho is in units of 1/16 of the ET step (4 fractional bits, 14 bits wide).

Tie order
---------

Positions are ordered by absolute index: ``(e1, p1)`` comes before
``(e2, p2)`` when ``e1 < e2``, or ``e1 = e2`` and ``p1 < p2``. It is a total
order, also across the phi 71/0 seam: a neighbour at phi 71 of a centre at
phi 1 comes after the centre even though it lies at offset -2.

A local maximum over a window must be strictly greater than every neighbour
that comes before it and greater than or equal to every neighbour that comes
after it. On a plateau the seed is therefore at the plateau's first
position, and no two seeds can see each other.

Sorted lists order by ET, larger first, then by the same position order.
Keys are unique, and a list is exactly the top ``k``.

Windows only include positions inside the grid and in the same event. Phi
wraps.

Jets
----

For centre ``(e, p)``:

* ``sum9`` is the sum of tower ET over the 9 x 9 window, and ``nsat9`` the
  number of saturated towers in it.
* The centre is a seed when its ET is at least ``JET_SEED`` and it is a local
  maximum of tower ET over the 9 x 9 window.
* ``P`` is the sum of rho over the window's columns (``e-4 .. e+4`` inside
  the grid), and ``sub = (9 * P + 8) >> 4``.
* ``et = max(0, sum9 - sub)``.
* The seed is a jet when ``nsat9 > 0`` or ``et > 0``. Its ET field is 0xFFFF
  with the saturated bit when ``nsat9 > 0``, and ``min(et, 0xFFFF)``
  otherwise.

No two jets lie within four towers of each other in both eta and phi. Seeds
of one column are at least five apart in phi, so there are at most 14 at full
size (``N_PHI / 5`` in general). They
travel on 15 candidate lanes, lane ``p / 5`` for phi ``p`` (the last lane has
phi 70 and 71), so no lane ever holds two.

e/gamma and tau
---------------

e/gamma, centre ``(e, p)``:

* seed: calibrated EM at least ``EG_SEED`` and a local maximum of EM over
  3 x 3.
* cluster ET: 0x3FF when a tower of the 3 x 3 is saturated, otherwise
  ``min(sum of 3 x 3 EM, 0x3FF)``. A cluster of ET 0 is dropped.
* isolation ``I``: the 7 x 7 tower ET sum minus the 3 x 3 tower ET sum. It is
  0xFFFF when a saturated tower lies in the 7 x 7 window outside the 3 x 3
  core, otherwise ``min(I, 0xFFFF)``. A saturated core does not make its own
  isolation saturate.
* isolated: ``I <= EG_ISO_LUT[r][b]`` with ``r = e * 8 / N_ETA`` and
  ``b = min(cluster ET >> 4, 15)``.
* fine-grain bit: the seed tower's EM fine-grain bit.

tau, centre ``(e, p)``:

* seed: tower ET at least ``TAU_SEED`` and a local maximum of tower ET over
  3 x 3.
* cluster ET: 0x3FF when a tower of the 3 x 3 is saturated, otherwise
  ``min(sum of 3 x 3 tower ET, 0x3FF)``. A cluster of ET 0 is dropped.
* isolation: ``sum9`` minus the 3 x 3 tower ET sum, 0xFFFF when
  ``nsat9`` exceeds the 3 x 3 saturated count, otherwise clamped at 0xFFFF.
  ``sum9`` and ``nsat9`` come from jet.
* isolated: as e/gamma with TAU_ISO_LUT.
* fine-grain bit: the seed tower's hadronic fine-grain bit.

Seeds of one kind in one column are at least two apart in phi, so they travel
on ``N_PHI / 2`` lanes, lane ``p / 2``.

Sorting
-------

Each list is kept by one instance of ``zvj_sort_topk``. Per cycle the
column's candidates go through a pipelined network that reduces them to the
column's top ``k`` outside any loop. Bitonic sorters on groups of lanes take
one compare-exchange level per stage, and a tree of merges then takes a
compare and a select stage per level. The jet lists use one 16-lane sorter
at 64 x 72, the cluster lists 8-lane sorters and three merge levels. The
merge into the running list also takes a compare cycle and a select cycle,
so columns go to two running lists by cycle parity, which are merged once
after the event's last column. A list restarts on a column with the first
flag or a new tag, never on a gap. The final list is loaded into a hold
register a fixed number of cycles after the last column, so it is held from
``T+SORT_HOLD``, and stays until the next event's load.

Both running lists must see columns of the event, so an event has at least
two contiguous columns. The merged list must be loaded before the next
event's merge overwrites it, which needs the last columns of two events at
least ``LATENCY - NET_DEPTH - 5`` cycles apart (parameters of
zvj_sort_topk), 8 cycles at most for the lists of either grid. Frames are
at least ``N_SLOT`` cycles apart, so every grid of at least 16 eta columns
meets both. The sort proofs assume first
columns at least 18 cycles apart.

Energy sums
-----------

Sums stay numeric. Saturated towers and jets enter with their clamped values,
and the SAT flag marks the event.

* ``E[p]`` is the sum of tower ET over the towers of lane ``p`` with ET at
  least ``MET_THRESHOLD``. Total ET is the sum of ``E[p]``.
* ``J[p]`` is the sum of the ET fields of the jets at phi ``p`` with ET at
  least ``HT_THRESHOLD``, over every jet of the event, not only the twelve
  sent. HT is the sum of ``J[p]``.
* Constants, for phi centres ``phi_p = (p + 1/2) * 2 pi / N_PHI``, with
  ``M = N_PHI / 6`` (12 at full size, 4 at 16 x 24). ``N_PHI`` must be a
  multiple of 12:

  - ``C[p] = round(32768 cos phi_p)`` for ``p < M``, rounding half away from
    zero,
  - ``C[M + p] = C[p] - C[M - 1 - p]`` for ``p < M``,
  - ``C[2M + p] = -C[M - 1 - p]`` for ``p < M``,
  - ``C[3M + p] = -C[p]`` for ``p < 3M``,
  - ``S[p] = C[(N_PHI / 4 - 1 - p) mod N_PHI]``.

  Only the first ``M`` values are rounded. The others follow from identities
  of the exact cosines, so the table keeps every symmetry of the phi grid:
  mirror images, the half turn and the third of a turn. Any pattern that is
  symmetric under those rotations then sums to exactly zero, as its exact
  MET does. Independently rounded constants leave up to 1 GeV on three lanes
  120 degrees apart at full ET. Each constant is within 1 LSB of
  ``32768 cos phi_p``.
* ``X = -(sum of E[p] C[p])`` and ``Y = -(sum of E[p] S[p])``, exact
  integers in units of 2^-16 GeV. For MHT the same with ``J[p]``.
* CORDIC input: ``x0 = X >>> 8``, ``y0 = Y >>> 8`` (arithmetic shifts, units
  of 2^-8 GeV).

The vectoring CORDIC, on signed integers with arithmetic shifts:

1. If ``x0 < 0``: ``x = -x0``, ``y = -y0``, ``z = 32768``. Otherwise
   ``x = x0``, ``y = y0``, ``z = 0``.
2. For ``i = 0 .. 12``: if ``y >= 0`` then ``x, y, z = x + (y >>> i),
   y - (x >>> i), z + A[i]``, else ``x, y, z = x - (y >>> i),
   y + (x >>> i), z - A[i]``, with
   ``A[i] = round(65536 atan(2^-i) / (2 pi))``.
3. Magnitude: ``min((x * 19898 + 2^19) >> 20, 2^25 - 1)`` in 0.125 GeV.
   19898 is ``round(32768 / K)`` for the gain ``K`` of 13 iterations.
4. Angle: ``((z + 8) >>> 4) mod 4096``, counterclockwise from the x axis.
   A zero vector gives magnitude 0 and the angle that the iterations
   produce, with every step taken in the ``y >= 0`` direction.

The magnitude target is ``|MET - MET_double| <= 0.25 GeV + 0.2 %`` of the
double-precision magnitude of the same calibrated, clamped towers with exact
cosines. The target applies to the events of the harness's generator. Lane
sums of tens of TeV, which no collision gives, can miss it, because each
constant is only within 1 LSB of ``32768 cos phi_p``.

Readout
-------

The object ring holds 128 frames. 500 crossings of trigger latency are 84
events of this node, which leaves 44 of margin. Each slot's BX ID, a valid
bit, an accepted bit and an expiry time sit in flops, so an L1A is matched
against every slot in one cycle. A slot matches for 8,448 cycles after its
frame's last beat and no longer, so after a pause in the frames no event of
an earlier orbit can match. The eight oldest slots are refused, so a copy never reads a slot
while it is rewritten. Ring writes take priority over every read.

The sizes are parameters of zvj_readout (``SLOTS``, ``EVENTS``, ``EXPIRY``,
``REFUSED``), and zvj_top passes the values above. The ring memory has
``5 * SLOTS`` rows, addressed by row and slot, and the derandomizer memory
``5 * EVENTS`` rows rounded up to a power of two (64 at 12 events). Both go
through zvj_ram_sp, which picks fakeram7_64x256 up to 64 rows and tiles of
fakeram7_256x256 above that when ``ZVJ_ASAP7_MACROS`` is defined. The copy of
a matched event is written to the derandomizer at most ``2 * 5 + 4`` = 14
cycles after the L1A. The refused window must outlast that copy plus a frame
already in flight, so elaboration stops unless ``REFUSED * N_SLOT`` exceeds 19.
The unit testbench runs the full size on both grids, and 8 slots, 2 entries,
a 300-cycle expiry and 2 refused slots on the 16 x 24 grid.

The event-info queue and the streamer's row buffer are both zvj_fifo, a FIFO
of power-of-two depth with a registered fill count. It ignores a push when
full and a pop when empty, and asserts that neither happens.

Readout proofs
~~~~~~~~~~~~~~

We prove the readout with SymbiYosys at 4 slots, 2 derandomizer entries, a
44-cycle expiry and 2 refused slots, on the 16 x 24 grid, where frames come
every 18 cycles. The proofs use four BX IDs, which with four slots still gives
repeated IDs, IDs that match nothing and every outcome. The harness
(readout_formal) keeps its own slot table and derandomizer count and follows
one L1A that the solver picks with ``i_track``. When the model matches it,
the harness notes how many records are owed ahead of it and counts them down
as records end, so the tracked record is known when it starts. The solver
also picks one frame with ``i_track_frame``, whose five rows the harness keeps
as they arrive. When the tracked L1A matches the slot that holds the tracked
frame, every word of its record is checked. Because the tracked L1A and the
tracked frame are arbitrary, a property shown for them holds for every
matched L1A and its frame, and no property needs a depth per record.

* ``readout.control`` closes by k-induction at depth 24 (smtbmc with yices).
  It shows that the outcome pulses and ``o_derand_overflow`` equal the model
  for every L1A, so an L1A that finds no room is counted as an overflow and
  no other matched L1A is dropped. It also shows that no word leaves without
  an owed record, that the tracked record is still owed until it ends, that
  a record owed to an idle stream starts within 24 cycles whatever TREADY
  does, the AXI4-Stream hold and TLAST rules, ``o_busy`` and BUSY_CYCLES, and
  that with a threshold of at least 1 an upstream that stops 16 cycles after
  ``o_busy`` rises never meets an overflow.
* The induction needs invariants, which are asserted with the properties:
  the model's bookkeeping (L1A pipeline, frame beats, unique valid BX IDs,
  slot ages), the design's slot table against the model's table one cycle
  late (valid, BX ID, time left, accepted, refused window), the match
  pipeline, the entry counts and row positions from the ring copy to the
  output register, and for the reaction rule how long ``o_busy`` has been
  high when the derandomizer is one entry short of full or full.
* ``readout.content`` closes by k-induction at depth 1 (smtbmc with
  bitwuzla). It shows that the tracked record has word 0 with the header
  fields and the L1A count of its own L1A, then the 20 words of the tracked
  frame in order, and that its words hold while TREADY is low. Frames are
  dense there, so a word from the wrong row, lane, entry or frame shows up.
  With ``readout.control`` this gives exactly one record for every matched
  L1A, equal to the frame of its slot, records in the order of their
  matches, and no record without a matched L1A.
* ``readout.content`` takes every check and invariant of
  ``readout.control`` as an assumption. This is sound because the control
  proof shows them for the same design, harness and input rules, and the
  content proof adds no other assumption. Its own invariants
  follow the tracked frame and record: the frame's rows in its ring slot
  (and the beat on its way in), the entry order and the copy and read
  pointers, the tracked entry's slot and L1A count, its rows in the copy
  pipeline, the derandomizer, the read stage and the row buffer, and a race
  bound. The race bound says that the ring reads still owed for the tracked
  entry fit into the cycles without a ring write before the next frame for
  its slot can start, so the copy always ends before the slot is rewritten.
  With this bound the step needs no more than one cycle.
* A step that fails in ``readout.content`` is reported as undecided, which
  fails ``make formal`` as any other result but a pass does. Such a step
  gives no trace from reset, so a fault found this way is chased with the
  readout testbench, which asserts the same invariants.
* ``readout.cover`` reaches a tracked record with its words checked (also
  with the derandomizer full), an overflow, a duplicate, a too-old L1A and
  an expired slot.

Every check is also a concurrent assertion in readout_sva, bound into the
same harness and run by ``make formal-sva`` in Verilator, at the proof size
and at the full size, both on the 16 x 24 grid.

Notes against the RTL
---------------------

At revision 2df8b20 every section above but "Readout proofs" was read
against ``rtl/*.sv``: the algorithms, the column stream, each stage count
and cycle of the latency table against the pipeline registers of the units
and the constants of ``zvj_pkg``, the tables, the readout sizes and
``zvj_ram_sp``, and the sizes of the readout testbench against
``dv/unit/unit.mk``. "Readout proofs" was read against
``dv/formal/readout.sby`` and ``dv/formal/formal.mk`` for sizes, depths and
engines only, and the proof harness was not read. The phi and CORDIC
constants were read as code, not recomputed. These notes give no account of
link errors and reset, which the interface specification covers, and the
error and reset paths of link_rx, regs and readout were read only where a
statement above rests on them.
