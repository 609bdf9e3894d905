zvj_topo design notes
=====================

zvj_topo judges every pair of the 28 object slots of an event in eleven
cycles, so that a new frame can come every bunch crossing. The frame
receiver unpacks the lists into an object array that stays still for the
whole schedule of its event. The leg flags of every slot are computed once
per event, and 35 pair engines then take 378 pairs in 11 cycles from a
constant schedule. The window checks of every engine and algorithm are ORed
over the engines and the cycles, and the output unit sends one decision per
opened frame, 32 cycles after its first beat. The registers hold a staged
and an active set of settings, and each stage that reads settings keeps the
copy of the event it holds.

.. code-block:: text

   i_gt_* --> zvj_topo_rx --(objects, header, status)--+---------------------+
                  | open, refused, stray, event         |                     |
                  v                                     v                     v
   APB4 <--> zvj_topo_regs --(active set)--> zvj_topo_qual --> zvj_topo_sched |
                  ^                               |              | operands   |
                  |                               |              v            |
                  |                               |     35 x zvj_topo_slice   |
                  |                               v              v hits       |
                  |                          zvj_topo_check (settings, OR)    |
                  |                                      | fire bits          |
                  |                                      v                    |
                  +------------ decision --------- zvj_topo_out <-------------+
                                                         |
                                                         +--> o_dec_*

Sizes and flop counts below are those of the default build (12 jets, 8
e/gamma, 8 tau, 8 algorithms). The offsets of every stage are the same at
every size, and only the number of engines and the fan-in of the OR tree
change. The latency budget is in section "Latency budget".

Frame receiver
--------------

zvj_topo_rx registers ``i_gt_valid``, ``i_gt_first``, ``i_gt_last`` and
``i_gt_data`` once at the block edge and does all of its work on that
registered beat, so every decision about the beat of cycle ``c`` is made in
cycle ``c + 1``. The valid, first and last flops are reset. The data flop is
not.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``o_open``
     - out
     - the first beat of cycle ``F`` opened a frame, high in ``F + 1``
   * - ``o_refused``
     - out
     - the first beat of cycle ``c`` was refused, high in ``c + 1``
   * - ``o_stray``
     - out
     - the beat of cycle ``c`` was stray, high in ``c + 1``
   * - ``o_event``
     - out
     - the frame opened at ``F`` is complete, high in ``F + 5``
   * - ``o_malformed``
     - out
     - with ``o_event``, the frame was malformed (any kind)
   * - ``o_index_error``
     - out
     - with ``o_event``, a present object was out of range
   * - ``o_objects``
     - out
     - ``object_t [S-1:0]``, slot ``s`` at index ``s``, from ``F + 5`` to
       the next ``o_event``
   * - ``o_header``
     - out
     - ``header_t``, held like ``o_objects``

``o_malformed`` and ``o_index_error`` are low outside ``o_event``. All four
pulses are gated with ``i_rst_n``, so none of them is high in any cycle of
reset, the first one included.

Acceptance state
~~~~~~~~~~~~~~~~

We keep two small counters and no frame state machine:

* ``gap_r`` (4 bits) counts the cycles from the last opened first beat to
  the registered beat and stops at 11. Reset loads 11, which stands for "no
  opened frame in reach", so the first beat after reset always opens. A
  registered first beat opens when ``gap_r`` is 11 and is refused otherwise.
* ``refused_left_r`` (3 bits) counts the cycles of a refused frame still to
  come. A refused first beat loads 4, an opening first beat clears it (the
  refused frame ends early), and it counts down to zero otherwise. A refused
  first beat inside a refused frame reloads it.

Refused first beats do not touch ``gap_r``, so spacing is always measured
from the last opened frame.

Spans
~~~~~

Because opened frames are at least 11 cycles apart, at most one opened frame
is in flight and ``gap_r`` alone gives the position in it. Values 1 to 4 are
beats 1 to 4 of the opened frame, whatever the inputs show. A registered
beat with first low is stray when ``gap_r`` is above 4 and
``refused_left_r`` is zero.

Note that the early end of a refused frame has no visible effect. The
opened frame that ends it covers the rest of the refused span, so no beat
changes between stray and not stray. We keep the rule in the RTL because it
is the rule of the specification.

Frame checks
~~~~~~~~~~~~

``bad_r`` collects the beat errors of beats 0 to 3: last on beat 0, and
valid low, first or last on beats 1 to 3. First and last are not qualified
with valid because a beat with valid low is an error anyway. Beat 4 is
checked in ``F + 5`` itself (valid low, first, or last missing) and goes
straight into ``o_malformed`` with ``bad_r`` and the index error.

The index check runs on the unpacked list in ``F + 4``, when beat 3 is in
the input register, and is registered into ``index_error_r``. An entry with
ET zero is never out of range, and entries past the leading ``N_JETS``,
``N_EGS`` and ``N_TAUS`` are not looked at.

Capture and double buffer
~~~~~~~~~~~~~~~~~~~~~~~~~

Beats 1 to 3 are taken whatever ``i_gt_valid`` shows. Beats 1 and 2 are
held in ``beat1_r`` and ``beat2_r``. In ``F + 4`` the whole list field,
beat 3 from the input register and beats 1 and 2 from their registers, is
loaded into ``list_r``, and the header captured in ``F + 1`` moves from
``header_r`` to ``o_header``. ``o_objects`` is unpacked from ``list_r``
combinationally (field slicing, ET not zero for present, ET 0x3FF for a
cluster's saturation, constant list and rank).

``list_r`` and ``o_header`` therefore change only at the end of ``F + 4``
and show the frame from ``F + 5``. The next frame's beats land in
``beat1_r`` and ``beat2_r`` from ``F' + 2`` with ``F' >= F + 11``, and reach
``list_r`` only at ``F' + 4``, so the array the core reads from ``F + 5``
to ``F + 16`` is never disturbed. The load is held off in reset, so the
array keeps the last event's values through a reset.

Only the entry bits that are read keep their flops (760 of ``list_r`` by
default). The rest have no load and are removed in synthesis.

.. list-table:: Cycles of a frame opened at ``F``
   :header-rows: 1

   * - cycle
     - at the inputs
     - in the input register
     - rx
   * - ``F``
     - beat 0
     - (previous beat)
     -
   * - ``F + 1``
     - beat 1
     - beat 0
     - ``o_open``, ``gap_r`` to 1, ``bad_r`` from last, header to
       ``header_r``
   * - ``F + 2``
     - beat 2
     - beat 1
     - beat check, ``beat1_r`` loaded
   * - ``F + 3``
     - beat 3
     - beat 2
     - beat check, ``beat2_r`` loaded
   * - ``F + 4``
     - beat 4
     - beat 3
     - beat check, index check, ``list_r``, ``o_header`` and
       ``index_error_r`` loaded
   * - ``F + 5``
     -
     - beat 4
     - beat 4 check, ``o_event``, ``o_malformed``, ``o_index_error``,
       new ``o_objects`` and ``o_header``

Reset
~~~~~

Reset sets ``gap_r`` to 11 and clears ``refused_left_r``, ``bad_r`` and the
registered valid, first and last. A frame in flight loses its ``gap_r``
position, so it never reaches ``o_event``. A beat in the last cycle of reset
is dropped by the input register, and a first beat in the first cycle after
reset opens in the cycle after that.

Decision output
---------------

zvj_topo_out pairs each frame's header and malformed flag, taken at
``o_event`` (``F + 5``), with the core's ``i_fire_valid`` and ``i_fire`` in
``F + 31``, and drives the decision from its own registers in ``F + 32``.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``i_event``, ``i_header``, ``i_malformed``
     - in
     - rx ``o_event``, ``o_header`` and ``o_malformed``
   * - ``i_fire_valid``, ``i_fire``
     - in
     - algorithm bits of the oldest waiting frame
   * - ``o_dec_valid``, ``o_dec_bx``, ``o_dec_event``, ``o_dec_flags``,
       ``o_dec_error``, ``o_dec_algo``
     - out
     - decision, as in the port table of the specification

A frame waits 26 cycles between ``i_event`` and ``i_fire_valid``. With
frames 11 or more cycles apart, no more than three wait at once, so we use
a three-entry queue (header and malformed flag, 42 bits an entry) with
write and read pointers that wrap at 3. A delay line would need 26 stages
of the same 42 bits. The queue is written at ``i_event`` and read at
``i_fire_valid``. Only the pointers and the valid register are reset.

``o_dec_algo`` is loaded with zero when the entry is malformed.
``o_dec_valid`` is the valid register gated with ``i_rst_n``, because the
register still holds its value in the first cycle of reset. The decision
fields are loaded only with ``i_fire_valid`` and hold in between.

Correlator core
---------------

The core takes the object array of one event and judges every pair of it
against every algorithm in eleven schedule cycles, one bunch crossing at
440 MHz. It has four units. zvj_topo_qual turns the objects and the active
set into two leg flags per slot and algorithm. zvj_topo_sched feeds the pair
engines with the operands of the constant pair schedule and with one leg
match bit per algorithm. Each zvj_topo_slice holds one pair engine
(zvj_topo_pair) and compares its results with the windows of the event.
zvj_topo_check holds the window settings and ORs the hits over the engines
and the eleven cycles. The slices are placed in the top, one per column of
the schedule.

Events overlap in the core. The schedule of the next event may start while
the checks of the current one are still in flight, so every stage that reads
settings holds its own copy, loaded when the event enters that stage.

.. code-block:: text

   rx objects ---+--------------------------+
                 v                          v
   regs active -> qual --(leg flags)--> sched --(operands, match)--> E x slice
        |                                 |                          ^    |
        |                                 |                  windows |    | hits
        |                                 +--(markers)-------+       |    v
        +--------------------------------------------------> check (settings, OR) --> out

Sizes
~~~~~

With ``S = N_JETS + N_EGS + N_TAUS`` slots there are ``P = S (S - 1) / 2``
pairs and ``E = ceil(P / 11)`` engines.

.. list-table::
   :header-rows: 1

   * - build
     - slots S
     - pairs P
     - engines E
     - engine slots
     - schedule
   * - 12 / 8 / 8 (default)
     - 28
     - 378
     - 35
     - 385
     - rotating
   * - 4 / 2 / 2 (reduced)
     - 8
     - 28
     - 3
     - 33
     - fixed muxes
   * - 2 / 1 / 1 (proof)
     - 4
     - 6
     - 1
     - 11
     - fixed muxes

Leg flags
~~~~~~~~~

zvj_topo_qual computes, for every slot ``s`` and algorithm ``a``, the flags
``A[s][a]`` and ``B[s][a]`` from the rx object array and ``o_active`` in
cycle ``F + 5``, and registers them on ``o_event``. A slot qualifies for a leg
when the object is present, the leg list equals the list of the slot, the
rank of the slot is below the leg's rank limit, the ET is at least ET_MIN,
the eta index is within ETA_MIN to ETA_MAX, and, if the leg asks for
isolation, the isolation bit is set.

* List and rank are constants of the slot position, so the rank test is a
  4-bit compare against a constant and LIST 3 matches no slot.
* A jet slot never passes an isolation leg, whatever the record carries.
* The enable bit is not part of the flags. It is applied in the check stage.

The flags hold until the next ``o_event``, which comes 11 or more cycles
later. ``o_valid`` is high in ``F + 6``.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``i_event``
     - in
     - 1
     - rx ``o_event``, ``F + 5``
   * - ``i_objects``
     - in
     - S object_t
     - rx object array
   * - ``i_active``
     - in
     - N_ALGO algo_t
     - regs active set, legs used
   * - ``o_valid``
     - out
     - 1
     - flags of a new event, ``F + 6``
   * - ``o_leg_a``, ``o_leg_b``
     - out
     - S x N_ALGO
     - leg flags, slot-major

Pair schedule
~~~~~~~~~~~~~

The schedule is built at elaboration by constant functions of the three list
sizes. It is never typed in. Each engine ``e`` and schedule cycle ``c`` (0 to
10) either carries one pair or is idle.

When ``E >= S`` (``S >= 23``, including the default build) the schedule
rotates. Engine ``e < S`` pairs slot ``e`` with slot ``(e + 1 + c) mod S``,
which covers every pair at distance 1 to 11 around the slot ring, ``11 S``
pairs in all (308 at full size). Distances 1 to 11 are always full in this
case because ``S > 22``, which the elaboration check asserts. The pairs of
the longer distances are listed by distance and then by first slot, with
the half distance of an even ``S`` taken only once, and they fill engines
``S`` to ``E - 1`` eleven at a time. At full size these are distances 12,
13 and 14, 70 pairs on engines 28 to 34, and the last engine is idle in its
last seven cycles.

When ``E < S`` there is no rotation. Every pair, in slot order
``(0,1), (0,2), ...``, goes to the engines eleven at a time, so engine ``e``
takes list entries ``11 e`` to ``11 e + 10``.

An initial block in zvj_topo_sched, outside synthesis, decodes the operand
source of every engine and cycle from the same tables and wiring the
hardware uses, and stops elaboration with ``$fatal`` unless every unordered
pair of the ``S`` slots comes out exactly once, no engine gets one slot on
both sides, and every other engine cycle selects nothing. We ran it for 15
sizes from ``S = 3`` to ``S = 28``, and it fails on a schedule with a pair
missing or doubled.

Operand feeds
~~~~~~~~~~~~~

The schedule starts on ``o_valid`` of qual. At the end of that cycle
(``F + 6``) sched loads two copies of the event records. A record is ET, eta,
phi and the two leg flag vectors of one slot, 45 bits at full size.

* The base copy ``base_r`` holds the slots in order for the whole event.
* The rotating copy ``rotate_r`` (only when ``E >= S``) is loaded with
  position ``p`` holding slot ``p + 1`` and rotates by one position every
  schedule cycle, so position ``p`` holds slot ``(p + 1 + c) mod S`` in cycle
  ``c``.

A one-hot phase register counts the eleven cycles.

* Engines ``e < S`` with rotation read ``base_r[e]`` and ``rotate_r[e]``
  without any mux.
* The other engines with rotation read ``rotate_r`` at positions
  ``(slot - 1 - c) mod S``. A run of listed pairs whose first slot steps with
  the cycle reads one fixed position, so each operand mux has one or two
  inputs at full size.
* Without rotation every engine reads ``base_r`` at the listed slots. At the
  reduced size the muxes have 2 to 7 inputs.

A fed operand is an AND-OR of the selected positions under the one-hot phase,
so an idle engine cycle gives an all-zero record. The engine inputs are
registered. In the same cycle the leg match of the pair is formed per
algorithm, ``(A(a) and B(b)) or (A(b) and B(a))``, and registered with the
operands, forced to zero outside the schedule. Only this bit per algorithm
travels with the pair, not the flags.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``i_load``
     - in
     - 1
     - qual ``o_valid``, ``F + 6``
   * - ``i_objects``
     - in
     - S object_t
     - rx object array, ET, eta and phi used
   * - ``i_leg_a``, ``i_leg_b``
     - in
     - S x N_ALGO
     - qual leg flags
   * - ``o_first``, ``o_last``
     - out
     - 1
     - operands of schedule cycles 0 and 10 at the outputs
   * - ``o_et_a``, ``o_eta_a``, ``o_phi_a``, ``o_et_b``, ``o_eta_b``, ``o_phi_b``
     - out
     - E x field
     - engine operands, from registers
   * - ``o_match``
     - out
     - E x N_ALGO
     - leg match of each engine's pair, with the operands

Window checks and settings
~~~~~~~~~~~~~~~~~~~~~~~~~~

The window checks are split by engine, so that one engine and its compares
can be laid out as a unit. zvj_topo_slice takes the operands and the match
bits of one engine, delays the match bits by ``PAIR_LAT`` in step with its
pair engine, and forms a hit for every algorithm when the match bit is set,
the algorithm is enabled and DETA, DPHI, DR2 and MASS all lie within their
windows, bounds included. The hits are registered in the slice, so
``o_hit`` comes ``PAIR_LAT + 1`` cycles after the operands. The slice has no
reset.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``i_et_a``, ``i_eta_a``, ``i_phi_a``, ``i_et_b``, ``i_eta_b``, ``i_phi_b``
     - in
     - field
     - sched operands of the engine
   * - ``i_match``
     - in
     - N_ALGO
     - sched match bits, with the operands
   * - ``i_limits``
     - in
     - N_ALGO limits_t
     - compare copy of the windows and enable bits
   * - ``o_hit``
     - out
     - N_ALGO
     - registered hits, ``PAIR_LAT + 1`` after the operands

zvj_topo_check holds the settings of the compares and drives the same
compare copy to every slice. It delays the schedule markers so that they
meet the hits.

The windows and the enable bit of an event are copied twice.

* The event copy ``event_set_r`` is loaded from ``o_active`` on ``o_event``
  at the end of ``F + 5``, inside the cycles ``F + 2`` to ``F + 12`` in which
  ``o_active`` is known to hold the set of the frame.
* The compare copy ``compare_set_r`` is loaded from the event copy at the end
  of ``F + 15``, the cycle before the first pair result, and is the only
  copy the compares read.

.. list-table::
   :header-rows: 1

   * - copy
     - loaded at end of
     - holds the event in
     - read in
     - overwritten at end of (next frame at ``F' >= F + 11``)
   * - ``o_active`` (regs)
     - ``F + 1``
     - ``F + 2`` to ``F' + 1``
     - ``F + 5`` by qual and the event copy
     - ``F' + 1 >= F + 12``
   * - qual flags
     - ``F + 5``
     - ``F + 6`` to ``F' + 5``
     - ``F + 6`` by sched
     - ``F' + 5 >= F + 16``
   * - event copy
     - ``F + 5``
     - ``F + 6`` to ``F' + 5``
     - ``F + 15`` by the compare copy
     - ``F' + 5 >= F + 16``
   * - compare copy
     - ``F + 15``
     - ``F + 16`` to ``F' + 15``
     - ``F + 16`` to ``F + 26`` by the compares
     - ``F' + 15 >= F + 26``

At the frame spacing of 11 the event copy is read by the compare copy, and
the compare copy by the last compare, in the last cycle before each is
overwritten. Both copies are therefore needed, and the compare copy cannot
be loaded later than ``F + 15``. The assertions of the check unit hold the
compare copy stable through the eleven result cycles and check that
``o_event`` never comes twice within 11 cycles. The slice asserts that a
hit never comes without its match bit.

OR tree
~~~~~~~

The registered hits of the slices are ORed over the engines in
``OR_LEVELS`` registered levels of equal fan-in, one word per algorithm at
the last level. ``OR_LEVELS`` is what the latency budget leaves, 3, and the fan-in is the smallest that
reaches one word, 4 at full size (35, 9, 3, 1 words) and 2 at the reduced
size. The last stage ORs the word into an accumulator that is cleared by
the marker of schedule cycle 0, and on the marker of cycle 10 the final
value goes to the output register with ``o_fire_valid``. A malformed frame
gets its bits like any other, and zvj_topo_out zeroes them.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``i_event``
     - in
     - 1
     - rx ``o_event``, ``F + 5``
   * - ``i_active``
     - in
     - N_ALGO algo_t
     - regs active set, enable and windows used
   * - ``i_first``, ``i_last``
     - in
     - 1
     - sched markers
   * - ``i_hit``
     - in
     - E x N_ALGO
     - slice hits, ``PAIR_LAT + 1`` after the operands
   * - ``o_limits``
     - out
     - N_ALGO limits_t
     - compare copy, to every slice
   * - ``o_fire_valid``
     - out
     - 1
     - ``F + 31``, once per opened frame
   * - ``o_fire``
     - out
     - N_ALGO
     - algorithm ``a`` fired at bit ``a``

Latency budget
~~~~~~~~~~~~~~

Schedule cycle ``c`` runs 0 to 10. The fixed offsets below hold for every
size. Only the fan-in of the OR tree changes with ``E``.

.. list-table::
   :header-rows: 1

   * - cycle
     - unit
     - work
   * - ``F + 5``
     - qual, check
     - leg compares, event copy of the windows
   * - ``F + 6``
     - sched
     - load of the base and rotating copies
   * - ``F + 7 + c``
     - sched
     - operand select and leg match of cycle ``c``
   * - ``F + 8 + c``
     - pair
     - operands at the engine inputs (``o_first`` at ``F + 8``)
   * - ``F + 15``
     - check
     - compare copy of the windows
   * - ``F + 16 + c``
     - slice
     - window compares of the results
   * - ``F + 17 + c`` to ``F + 19 + c``
     - check
     - OR levels 1 to 3
   * - ``F + 20 + c``
     - check
     - accumulate, final value at ``c = 10`` (``F + 30``)
   * - ``F + 31``
     - check
     - ``o_fire_valid``, ``o_fire``
   * - ``F + 32``
     - out
     - decision

Timing and size
~~~~~~~~~~~~~~~

Every stage starts and ends at a flop. The longest core paths are the leg
compares in qual (a 16-bit and two 6-bit magnitude compares and an AND) and
the window compares in the slices (two 16-bit, two 13-bit and four 6-bit
compares and a 10-input AND). Each compare-copy bit drives the compares of
all 35 slices from one flop in check, which synthesis must buffer. The fed
operand muxes are at most 2:1 at full size.

For layout every slice is a unit of its own, as are rx, qual, sched, regs
and out. check is laid out with the glue of the top.

Flop counts at full size from yosys after ``proc; opt``:

.. list-table::
   :header-rows: 1

   * - unit
     - flops
     - main contents
   * - zvj_topo_qual
     - 449
     - 2 x 28 x 8 leg flags
   * - zvj_topo_sched
     - 4,843
     - base and rotating copies (2 x 1,260), engine inputs (35 x 66)
   * - zvj_topo_slice
     - 72
     - match delay (8 x 8), hits (8), without its pair engine
   * - zvj_topo_check
     - 1,473
     - two window copies (2 x 664), markers, OR levels and accumulator

Pair engine
-----------

zvj_topo_pair computes the four quantities of one pair (DETA, DPHI, DR2 and
the 16-bit MASS code) and takes a new pair every cycle. Operands presented in
cycle ``t`` give ``o_pair`` in cycle ``t + PAIR_LAT``, from a register, with
``PAIR_LAT`` = 8. The engine is pure datapath. It has no reset and no valid
bit, so the core carries the validity of a pair alongside it. 35 engines are
placed at full size, and each one holds 471 flops.

The mass code follows the specification step by step, and every value is
exact. ``P`` is built from two 16 x 8 partial products, and ``D`` from the
two table reads. Both mantissas are taken as the top 16 bits of the value
shifted left until its leading one reaches the top bit, which gives the same
bits as the right or left shift of the specification in either case. ``D``
is padded to 32 bits so that one leading-one function and one shifter serve
both values, and the pad is taken back out of the exponent. The
leading-one function halves its window five times, so its depth grows with
the log of the width. ``R`` is again two 16 x 8 partial products. Only
``R[31:20]`` is kept, because the low eight bits of the low partial product
can never carry into those bits and are dropped when it is registered.

A pair is zero when either ET is zero or when both indices are equal. ``D``
is zero only at DETA = DPHI = 0, where both table entries are exactly 2^18.
The zero flag is taken from the leading-one stages and forces the code to
zero in the last stage.

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - stage
     - work
     - registered
   * - 1
     - DETA, phi distance and its wrap to DPHI, the two partial products of
       ``P``
     - DETA, DPHI, partial products
   * - 2
     - sum of the partial products, COSH and COS reads
     - ``P``, table entries
   * - 3
     - ``D`` as COSH minus the sign-extended COS, leading one of ``P``
     - ``P``, ``p``, ``D``
   * - 4
     - shift of ``P`` to ``MP``, leading one of ``D``
     - ``MP``, ``D``, ``q``
   * - 5
     - shift of ``D`` to ``MD``, exponent ``p + q``, zero flag
     - ``MP``, ``MD``, exponent, zero
   * - 6
     - the two partial products of ``R``
     - partial products
   * - 7
     - sum of the partial products
     - ``R[31:20]``
   * - 8
     - ``r``, fraction select, exponent plus ``r``, zero forcing, DR2 from
       the two squares
     - ``o_pair``

The longest stages are 1 and 6, which hold a 16 x 8 multiply of about
1.5 ns at the slow corner. The operands of stage 1 should therefore come
straight from flops. The next longest is the 25-bit subtraction of stage 3.

Both tables are in the package ``zvj_topo_tables``, which is written by
``luts/make_topo_tables.py`` and must not be edited by hand. Running the
script with ``--check`` fails when the committed file differs from what the
script would write. An elaboration check in the engine stops when the sizes
in that package differ from those of ``zvj_topo_pkg``.

Indices outside the grid are not checked. A phi index of 72 or more gives an
undefined DPHI, DR2 and MASS, and DETA stays correct. Such an object is
either absent or makes its frame malformed, so the result is never used.

The assertions start from the operands at the inputs rather than from a
stage register, because no flop is reset and the first stages hold random
values after power-up. They check the DPHI range, bit 15 of both mantissas,
``R`` of at least 2^30, an exponent of 9 or more for every nonzero code, a
zero code for a zero ET or equal indices, and a nonzero code otherwise.
Registers
---------

zvj_topo_regs holds the APB4 register map, the staged and the active
algorithm settings, the counters and STICKY. It is split in two modules.
zvj_topo_regs decodes the transfer, holds every register and applies writes.
zvj_topo_regs_read is the two-stage read multiplexer.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``i_open``
     - in
     - rx ``o_open``, a frame opened at ``F``, high in ``F + 1``
   * - ``i_refused``, ``i_stray``
     - in
     - rx pulses, high in ``c + 1`` for a beat at ``c``
   * - ``i_event``
     - in
     - rx ``o_event``, high in ``F + 5``
   * - ``i_malformed``, ``i_index_error``
     - in
     - rx frame status, taken only with ``i_event``
   * - ``i_dec_valid``, ``i_dec_algo``
     - in
     - the block's decision outputs, cycle ``F + 32``
   * - ``o_active``
     - out
     - ``algo_t [N_ALGO-1:0]``, the active set, straight from flops

Staging and commit
~~~~~~~~~~~~~~~~~~

The staged set is held as ``algo_t`` per algorithm, so only named bits have
flops and unnamed bits read 0 by construction. Each algorithm is also shown
as eight 32-bit words (``algo_words``) in register-map layout. The read path
picks from these words. A staging write merges the bus data into the
addressed word under the byte strobes and unpacks the word back into the
struct, so reads and writes share one field layout.

A COMMIT write with bit 0 set and ``i_pstrb[0]`` high sets ``pending_r`` at
the end of its completion cycle ``w``. While ``pending_r`` is high, a write
to any algorithm register or to COMMIT completes with PSLVERR and changes
nothing. The lock uses the same flop that STATUS reads, so a write is refused
exactly when a read in its cycle would return PENDING high (``w + 1`` to
``F_c + 1``).

The active set
~~~~~~~~~~~~~~

In a cycle with ``i_open`` and ``pending_r`` both high, ``active_r`` loads
the whole staged set and ``pending_r`` clears. ``i_open`` is high in
``F + 1``, so:

* a commit completing in ``F`` is pending in ``F + 1`` and is taken by that
  frame,
* a commit completing in ``F + 1`` is not yet pending there and waits for the
  next opening,
* the new set is on ``o_active`` from ``F + 2`` until the next opening's
  ``F' + 1``, which is what the core reads for the frame opened at ``F``.

A COMMIT write is refused while one is pending, and a frame takes only a
pending commit, so setting and clearing ``pending_r`` never meet. Refused
frames do not raise ``i_open`` and take nothing.

Counters and their timing
~~~~~~~~~~~~~~~~~~~~~~~~~

FRAMES, MALFORMED, REFUSED, STRAY and FIRED[a] are 32-bit flops that stop at
0xFFFFFFFF. Each is incremented at the end of the cycle its pulse is high.
With the pulse timing of the rx and output units this is the end of cycle
``c + d - 1`` of the update table:

.. list-table::
   :header-rows: 1

   * - counter
     - pulse
     - cycle
   * - FRAMES
     - ``i_open``
     - ``F + 1``
   * - REFUSED, STRAY
     - ``i_refused``, ``i_stray``
     - ``c + 1``
   * - MALFORMED
     - ``i_event`` and ``i_malformed``
     - ``F + 5``
   * - FIRED[a]
     - ``i_dec_valid`` and ``i_dec_algo[a]``
     - ``F + 32``

A CLEAR write takes priority over an increment in the same cycle, so an
increment at the end of the CLEAR's completion cycle is dropped. STICKY sets
from the same pulses (MALFORMED and INDEX with ``i_event``). A write of 1
clears a bit, but a set in the same cycle wins, and CLEAR does not touch
STICKY.

Reset returns the staged set, the active set, the counters, STICKY and
``pending_r`` to zero. The registered address and the read data stages are
not reset.

The read path
~~~~~~~~~~~~~

``i_paddr[11:2]`` is registered every cycle. The master holds PADDR from
setup to completion, so the decode in an access cycle starts at a flop. This
also holds for a transfer whose setup phase fell in reset. Writes complete in
the first access cycle, with PSLVERR for unmapped addresses, read-only
registers and locked words.

A read launches in its first access cycle, which is the sample cycle. In that
cycle stage 1 registers the addressed word of each region: the fixed word
(ID to FIRED, one multiplexer over flops) and the algorithm word (a 64-way
AND-OR at N_ALGO of 8). Stage 2 ORs the two into ``o_prdata`` one cycle
later, and ``o_pready`` rises in the third access cycle. A value updated at
the end of the sample cycle is therefore not seen by that read. The launch
and stage flags are reset, so a read cut by reset launches again in the
first cycle after it, and ``o_pready`` is gated with ``i_rst_n``.

Assertions
~~~~~~~~~~

The module ends with SVA for the PREADY rules, a reference read taken from
PADDR through a decode of its own, the settings handshake (``o_active``
changes only after a take, PENDING clears only on a take, the staged set is
stable while PENDING is high and after any refused write), and counters that
step by at most one and never wrap.

Assertions
----------

The rx assertions check that open, refused and stray never share a cycle,
that ``o_open`` is followed by ten cycles without ``o_open``, that
``o_event`` comes exactly four cycles after ``o_open`` and only then, that
no stray is reported in the four cycles after an open or a refusal, that
every beat error kind of the specification gives ``o_malformed``, and that
``o_objects`` and ``o_header`` change only with ``o_event``.

zvj_topo_out checks that ``i_fire_valid`` equals ``i_event`` delayed by
26 cycles (an assertion-only delay line that is reset), that the queue
neither overflows nor underflows, that decisions are 11 or more cycles
apart, and that a decision with ``o_dec_error`` has ``o_dec_algo`` zero.
