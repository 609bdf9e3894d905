zvj_topo interface specification
================================

zvj_topo is a topological correlator for the global trigger. It takes the
object lists of one event at a time, as the five-beat frame that zvj sends
(zvj interface specification, "Global trigger frame"), forms every pair of
objects and evaluates up to eight programmable pair algorithms on
Delta-eta, Delta-phi, Delta-R squared and invariant mass. It returns one
decision per opened frame at a constant latency. Everything runs on one
clock, ``i_clk`` (440 MHz in the reference flow), with one synchronous
active-low reset, ``i_rst_n``.

The input is one merged frame stream. A new frame may start every 11
cycles (one bunch crossing at 440 MHz), indefinitely, and the block never
stalls it and never loses a frame that keeps to that spacing.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
     - legal values
   * - ``N_JETS``
     - 12
     - leading jets read from each frame
     - 1 to 12
   * - ``N_EGS``
     - 8
     - leading e/gamma clusters read
     - 1 to 8
   * - ``N_TAUS``
     - 8
     - leading tau clusters read
     - 1 to 8
   * - ``N_ALGO``
     - 8
     - algorithms
     - 1 to 8
   * - ``N_ETA``
     - 64
     - eta indices of the grid
     - 1 to 64

``N_PHI`` is 72 and is not a parameter. Elaboration stops with an error for
any other value. The reduced build used for proofs and tests sets
``N_JETS = 4``, ``N_EGS = 2``, ``N_TAUS = 2``, ``N_ALGO = 4`` and
``N_ETA = 32``. Every rule below holds for every legal set of values. The
number of object slots is ``S = N_JETS + N_EGS + N_TAUS`` (28 by default).

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``i_clk``
     - in
     - 1
     - core clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_gt_valid``
     - in
     - 1
     - frame beat valid
   * - ``i_gt_first``
     - in
     - 1
     - first beat of a frame, meaningful with ``i_gt_valid``
   * - ``i_gt_last``
     - in
     - 1
     - last beat of a frame, meaningful with ``i_gt_valid``
   * - ``i_gt_data``
     - in
     - 256
     - frame beat
   * - ``o_dec_valid``
     - out
     - 1
     - decision valid
   * - ``o_dec_bx``
     - out
     - 12
     - BX ID of the frame
   * - ``o_dec_event``
     - out
     - 24
     - event number of the frame
   * - ``o_dec_flags``
     - out
     - 5
     - event flags of the frame, header bits ``[44:40]``
   * - ``o_dec_error``
     - out
     - 1
     - FRAME_ERROR, the frame was malformed
   * - ``o_dec_algo``
     - out
     - N_ALGO
     - algorithm ``a`` fired at bit ``a``
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB4
   * - ``i_paddr``
     - in
     - 12
     - APB4 byte address, word aligned
   * - ``i_pwdata``
     - in
     - 32
     - APB4
   * - ``i_pstrb``
     - in
     - 4
     - APB4 byte strobes
   * - ``i_pprot``
     - in
     - 3
     - APB4, ignored
   * - ``o_pready``, ``o_pslverr``
     - out
     - 1
     - APB4
   * - ``o_prdata``
     - out
     - 32
     - APB4

The decision fields carry meaning only while ``o_dec_valid`` is high.

Frames
------

A frame is five beats on consecutive cycles. Beat 0 is the header, beats 1
to 3 carry the object lists and beat 4 the energy sums, in the layout of the
zvj interface specification, "Global trigger frame". Beat 4 is not used
here apart from its framing bits. The cycle of a frame's first beat at the
inputs is called ``F`` below.

Acceptance
~~~~~~~~~~

A beat is a cycle with ``i_gt_valid`` high. ``i_gt_first`` and
``i_gt_last`` are ignored in a cycle with ``i_gt_valid`` low.

* A beat with ``i_gt_first`` high **opens** a frame when no frame was opened
  before it since reset, or when the last frame opened had its first beat
  11 or more cycles earlier. The opened frame spans cycles ``F`` to
  ``F + 4``, whatever the inputs do in them.
* A beat with ``i_gt_first`` high that comes 1 to 10 cycles after the first
  beat of the last opened frame is **refused**. A refused frame gets no
  decision. It spans its first beat and the next four cycles, and ends
  early in the cycle before a first beat that opens a frame. A refused first
  beat inside a refused frame starts a new refused frame, and one inside an
  opened frame also makes that opened frame malformed.
* A beat with ``i_gt_first`` low in a cycle that belongs to no opened and no
  refused frame is a **stray** beat. It is counted and otherwise ignored.

An opened frame is **well formed** when each of the cycles ``F + 1`` to
``F + 4`` has ``i_gt_valid`` high and ``i_gt_first`` low, ``i_gt_last`` is
low in cycles ``F`` to ``F + 3`` and high in ``F + 4``, and every object
index is in range (below). Otherwise it is **malformed**:

.. list-table::
   :header-rows: 1

   * - kind
     - condition
   * - valid low
     - ``i_gt_valid`` low in one of ``F + 1`` to ``F + 4``
   * - first inside
     - a first beat in one of ``F + 1`` to ``F + 4`` (it is also refused)
   * - last early
     - ``i_gt_last`` high on a beat in one of ``F`` to ``F + 3``
   * - last missing
     - beat ``F + 4`` with ``i_gt_last`` low
   * - index out of range
     - a present object (below) with an eta index of ``N_ETA`` or more or a
       phi index of 72 or more

Every opened frame gets exactly one decision, malformed or not. A malformed
frame's decision has ``o_dec_error`` high and every bit of ``o_dec_algo``
low. The header fields of the decision come from ``i_gt_data`` in cycle
``F`` in every case. Nothing in the stream stalls the block or moves a later
decision.

Objects
~~~~~~~

The object lists are taken from ``i_gt_data`` in cycles ``F + 1`` to
``F + 3`` whatever ``i_gt_valid`` shows in them. The block reads the leading
``N_JETS`` jets, ``N_EGS`` e/gamma clusters and ``N_TAUS`` tau clusters of
the frame and ignores the other entries. Each entry read fills one object
slot:

.. list-table::
   :header-rows: 1

   * - slots
     - list
     - rank
   * - 0 to ``N_JETS - 1``
     - jet
     - ``k`` for jet ``k``
   * - ``N_JETS`` to ``N_JETS + N_EGS - 1``
     - e/gamma
     - ``k`` for cluster ``k``
   * - ``N_JETS + N_EGS`` to ``S - 1``
     - tau
     - ``k`` for cluster ``k``

An entry is a **present** object when its ET is not zero. An entry with ET
zero is no object, and its other fields are ignored, so its indices are
never out of range. A slot's fields are its list, its rank, its ET (16 bits,
0.5 GeV, a cluster's 10-bit ET zero-extended), its eta and phi indices, and
its isolation bit (cluster bit 23, zero for jets). A saturated object keeps
its saturated ET code (0xFFFF for a jet, 0x3FF for a cluster) as a number.
The frame's SAT flag reaches the decision in ``o_dec_flags``.

Pairs
-----

Every unordered pair ``{i, j}`` of two different slots, both present, is a
pair of the event. Its quantities are computed from the two objects' ETs
``E_i`` and ``E_j`` and indices, and do not depend on the order:

* ``DETA = |eta_i - eta_j|``.
* ``DPHI = min(d, 72 - d)`` with ``d = |phi_i - phi_j|``, so phi wraps and
  ``DPHI`` is 0 to 36.
* ``DR2 = DETA * DETA + DPHI * DPHI``, 13 bits.
* ``MASS``, a 16-bit code of the squared invariant mass, below.

Mass code
~~~~~~~~~

Two constant tables give the hyperbolic cosine of the eta difference and
the cosine of the phi difference with 18 fraction bits, each rounded to the
nearest integer with halves rounded up (``floor(x + 0.5)``):

* ``COSH[k] = round(cosh(0.087 k) * 2^18)`` for ``k`` = 0 to 63, unsigned
  25 bits.
* ``COS[k] = round(cos(2 pi k / 72) * 2^18)`` for ``k`` = 0 to 36, signed
  20 bits.

For a pair, with all arithmetic exact on integers:

1. ``P = E_i * E_j`` (32 bits) and ``D = COSH[DETA] - COS[DPHI]`` (25 bits,
   never negative).
2. If ``P`` or ``D`` is zero, ``MASS = 0``. Otherwise:
3. ``p = floor(log2 P)`` and ``q = floor(log2 D)``. The 16-bit mantissas
   are ``MP = P >> (p - 15)`` for ``p >= 15`` and ``MP = P << (15 - p)``
   otherwise, and ``MD`` likewise from ``D`` and ``q``. Bits shifted out are
   dropped, so both mantissas have bit 15 set.
4. ``R = MP * MD`` (32 bits, at least 2^30). ``r`` is bit 31 of ``R``.
5. ``f`` is ``R[30:21]`` when ``r`` is 1 and ``R[29:20]`` when ``r`` is 0.
6. ``MASS = ((p + q + r) << 10) | f``.

The code grows with the mass, so windows compare codes. A code other than
zero stands for a squared mass of

  ``M^2 = 2^(e - 19) * (1 + f / 1024)`` GeV^2, with ``e = MASS >> 10`` and
  ``f = MASS & 0x3FF``,

which is ``2 E_i E_j (cosh(0.087 DETA) - cos(2 pi DPHI / 72))`` with the
ETs in GeV, within the rounding of the tables and the truncation of the
mantissas. Software sets a window bound for a mass ``m`` GeV by taking
``V = m^2 * 2^19``, ``e = floor(log2 V)`` and
``f = floor((V / 2^e - 1) * 1024)``. For every pair whose objects both have
at least 2 GeV, the value the code stands for is within 1 % of the
double-precision ``M^2`` computed from the same integer ETs and index
differences, with a tower width of 0.087 in eta and 2 pi / 72 in phi. A
present object has ET 0.5 GeV or more, so a nonzero ``P`` and ``D`` give
``e`` of 9 or more and code zero means no mass.

Algorithms
----------

Algorithm ``a`` has an enable bit, two legs A and B and four windows. A leg
has a list, a rank limit ``n``, an ET minimum, an eta window and an
isolation requirement. A slot qualifies for a leg when all of these hold:

* the object is present and in the leg's list (LIST 3 matches no object),
* its rank is below ``n`` (a limit of 0 matches no object),
* its ET is at least the ET minimum,
* ``ETA_MIN <= eta <= ETA_MAX``,
* its isolation bit is set, if the leg asks for isolation. A jet has no
  isolation bit, so such a jet leg matches no jet.

A pair meets the windows of algorithm ``a`` when each quantity lies within
its window, bounds included:
``DETA_MIN <= DETA <= DETA_MAX``, ``DPHI_MIN <= DPHI <= DPHI_MAX``,
``DR2_MIN <= DR2 <= DR2_MAX`` and ``MASS_MIN <= MASS <= MASS_MAX``.

Algorithm ``a`` **fires** for a well-formed frame when it is enabled and
some pair ``{i, j}`` of the event meets its windows with slot ``i``
qualifying for leg A and slot ``j`` for leg B, or slot ``j`` for leg A and
slot ``i`` for leg B. The two legs may be set alike. Bit ``a`` of
``o_dec_algo`` is high exactly when algorithm ``a`` fires.

Every frame is judged with one whole set of settings, the **active set**.
Software writes settings into staging registers and copies them into the
active set with a commit (section "Commit").

Decision
--------

The decision of a frame whose first beat is in cycle ``F`` has
``o_dec_valid`` high in cycle ``F + 32`` and in no other cycle. The latency
of 32 cycles is the same for every frame content and error condition. Since
opened frames are 11 or more cycles apart, so are decisions.

Registers
---------

APB4, 32-bit data, 12-bit byte address, with the conventions of zvj.
Writes complete without wait states. Every read takes two wait states. The
first access cycle of a read is its sample cycle, in which the addressed
word is taken, and ``o_pready`` is high in the third access cycle with
``o_prdata`` and ``o_pslverr``. ``o_pready`` is high only in the access
cycle that completes a transfer, and ``o_pslverr`` only with it. While
``i_rst_n`` is low, ``o_pready`` is low and no transfer completes. A read of
an unmapped address completes with ``o_pslverr`` high and read data zero. A
write to an unmapped address or to a read-only register completes with
``o_pslverr`` high and has no effect. ``o_prdata`` carries meaning only when
a read completes. Writes honour ``i_pstrb``, ``i_paddr[1:0]`` are ignored,
and bits not named below read 0 and ignore writes.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x5A565401
     - block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00000100
     - ``[7:0]`` MINOR, ``[15:8]`` MAJOR
   * - 0x008
     - CONTROL
     - W
     - 0
     - ``[0]`` CLEAR, writing 1 clears every counter
   * - 0x00C
     - COMMIT
     - W
     - 0
     - ``[0]`` COMMIT, writing 1 commits the staged settings
   * - 0x010
     - STATUS
     - RO
     - 0
     - ``[0]`` PENDING, a commit waits for its frame
   * - 0x014
     - STICKY
     - W1C
     - 0
     - ``[0]`` MALFORMED, ``[1]`` REFUSED, ``[2]`` STRAY, ``[3]`` INDEX
   * - 0x020
     - FRAMES
     - RO
     - 0
     - frames opened
   * - 0x024
     - MALFORMED
     - RO
     - 0
     - opened frames that were malformed
   * - 0x028
     - REFUSED
     - RO
     - 0
     - refused first beats
   * - 0x02C
     - STRAY
     - RO
     - 0
     - stray beats
   * - 0x040 + 4a
     - FIRED[a]
     - RO
     - 0
     - decisions with bit ``a`` of ``o_dec_algo`` high, ``a < N_ALGO``
   * - 0x100 + 0x20a
     - ALGO_CTRL[a]
     - RW
     - 0
     - ``[0]`` ENABLE
   * - 0x104 + 0x20a
     - LEG_A[a]
     - RW
     - 0
     - ``[1:0]`` LIST (0 jet, 1 e/gamma, 2 tau, 3 none), ``[7:4]`` RANK,
       ``[8]`` ISO, ``[21:16]`` ETA_MIN, ``[29:24]`` ETA_MAX
   * - 0x108 + 0x20a
     - LEG_A_ET[a]
     - RW
     - 0
     - ``[15:0]`` ET_MIN, 0.5 GeV
   * - 0x10C + 0x20a
     - LEG_B[a]
     - RW
     - 0
     - as LEG_A
   * - 0x110 + 0x20a
     - LEG_B_ET[a]
     - RW
     - 0
     - as LEG_A_ET
   * - 0x114 + 0x20a
     - DELTA[a]
     - RW
     - 0
     - ``[5:0]`` DETA_MIN, ``[13:8]`` DETA_MAX, ``[21:16]`` DPHI_MIN,
       ``[29:24]`` DPHI_MAX
   * - 0x118 + 0x20a
     - DR2[a]
     - RW
     - 0
     - ``[12:0]`` DR2_MIN, ``[28:16]`` DR2_MAX
   * - 0x11C + 0x20a
     - MASS[a]
     - RW
     - 0
     - ``[15:0]`` MASS_MIN, ``[31:16]`` MASS_MAX

Addresses of FIRED and of the algorithm registers with ``a`` of ``N_ALGO``
or more are unmapped. CONTROL and COMMIT read 0 without error. The
algorithm registers are staging registers. A read returns the staged value,
which the active set holds only after a commit has been taken. The active
set cannot be read.

Counters are 32 bits and stop at 0xFFFFFFFF. STICKY bits are set by
hardware and cleared by writing 1:

.. list-table::
   :header-rows: 1

   * - bit
     - set by
   * - MALFORMED
     - an opened frame that is malformed, of any kind
   * - REFUSED
     - a refused first beat
   * - STRAY
     - a stray beat
   * - INDEX
     - an opened frame with an index out of range

Commit
~~~~~~

A write of COMMIT with bit 0 set (and ``i_pstrb[0]`` high) that completes in
cycle ``w`` sets PENDING. The first frame opened with its first beat in
cycle ``w`` or later takes the whole staged set as its active set, and
PENDING clears. That frame and every later one are judged with the new set
until the next commit is taken. Frames opened with their first beat before
cycle ``w`` keep the set they opened with, even while they are still in the
pipeline. If no frame opens, PENDING stays set. Refused frames do not take a
commit. A read whose sample cycle is ``s`` returns PENDING high for
``w + 1 <= s <= F_c + 1``, where ``F_c`` is the first beat of the frame that
takes the commit, and low from ``F_c + 2`` on.

While PENDING is set, the staged set is locked. A write to any algorithm
register or to COMMIT that completes while PENDING would read high in that
cycle (``w + 1`` to ``F_c + 1``) completes with ``o_pslverr`` high and
changes nothing, whatever its data and strobes. So the set a frame takes is
exactly the staged set of cycle ``w``. Software writes the staging
registers, writes COMMIT, and waits for PENDING to read low before the next
staging write.

Reset sets the active set and the staged set to the reset values of the
table, so every algorithm is disabled until a commit is taken.

Counter and sticky updates
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every counter increment and every STICKY set has a cause in some cycle
``c`` and is seen by every read whose sample cycle is ``c + d`` or later,
and by none before:

.. list-table::
   :header-rows: 1

   * - counter or STICKY bit
     - cause in cycle ``c``
     - ``d``
   * - FRAMES
     - first beat of an opened frame
     - 2
   * - REFUSED, STICKY.REFUSED
     - refused first beat
     - 2
   * - STRAY, STICKY.STRAY
     - stray beat
     - 2
   * - MALFORMED, STICKY.MALFORMED
     - first beat of a malformed opened frame
     - 6
   * - STICKY.INDEX
     - first beat of an opened frame with an index out of range
     - 6
   * - FIRED[a]
     - decision with bit ``a`` high (``o_dec_valid``)
     - 1

Each increment is made at the end of cycle ``c + d - 1``.

Requests that meet
~~~~~~~~~~~~~~~~~~

* A CLEAR write completing in cycle ``w`` drops every increment made at the
  end of cycle ``w`` or earlier, so a counter cleared and incremented in the
  same cycle reads zero. A CLEAR write does not touch STICKY.
* A STICKY set and a clear of the same bit in the same cycle leave the bit
  set.
* A commit completing in the cycle of a first beat that opens a frame
  applies to that frame. One completing in the cycle after applies to the
  next opened frame.
* A staging write completing in cycle ``w`` with PENDING low is part of the
  set of any commit completing in cycle ``w + 1`` or later, and is never
  part of a set taken before.
* A read returns the values held in its sample cycle, STATUS included. An
  update made at the end of the sample cycle or in the wait states after it
  is not seen by that read and is seen by the next one.
* APB carries one transfer at a time, so a write never falls inside the wait
  states of a read.
* A frame error and a reset meet as in section "Reset": the frame is
  dropped with its counts not yet made.

Reset
-----

While ``i_rst_n`` is low no frame opens and none completes, no decision
leaves (``o_dec_valid`` is low in every cycle of reset), APB transfers do
not complete (``o_pready`` and ``o_pslverr`` are low), and the staged and
active settings, counters, STICKY and PENDING return to their reset values.
Frames whose first beat came before the end of reset get no decision and
make no later count, opened, refused or malformed. Reset forgets every
frame, so a valid beat without first after reset is stray until the next
first beat, and the first beat of the first frame after reset opens it
whatever came before.

In the first cycle after ``i_rst_n`` returns high a first beat opens a
frame normally, an APB write access phase completes, and a read access
phase is the sample cycle of the read, which completes with the reset
values two cycles later. A read whose wait states are cut by reset is
sampled again in the first cycle after it. Datapath flops are not reset,
so every valid bit is reset and no stale value is sent as valid.
