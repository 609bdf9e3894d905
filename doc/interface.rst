zvj interface specification
===========================

zvj is one node of a time-multiplexed level-1 calorimeter trigger. It takes
one event at a time as 72 lane frames, one lane per phi index, finds jets,
e/gamma and tau clusters and energy sums, sends one 256-bit five-beat frame
per event to the global trigger at a constant latency, and keeps the frames
for readout on a level-1 accept (L1A). Everything runs on one clock,
``i_clk`` (440 MHz in the reference flow), with one synchronous active-low
reset, ``i_rst_n``.

This document defines what is seen at the ports and registers. The
arithmetic of the algorithms is defined in the design notes (design notes,
sections "Calibration", "Pile-up estimate", "Jets", "e/gamma and tau",
"Energy sums" and "Tie order"), and those definitions are part of this
specification.

The grid has ``N_ETA`` eta indices (64) and ``N_PHI`` phi indices (72). A
reduced build (16 x 24) is made with the macros ``ZVJ_N_ETA`` and
``ZVJ_N_PHI``. Every rule below holds for both sizes, with 72 and 64 read as
``N_PHI`` and ``N_ETA``, and with a lane frame of ``N_ETA + 2`` slots whose
trailer is slot ``N_ETA + 1`` in place of 66 slots and slot 65.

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
   * - ``i_lane_valid``
     - in
     - N_PHI
     - word valid, one bit per lane
   * - ``i_lane_data``
     - in
     - N_PHI x 24
     - lane words, lane ``l`` at bits ``[24l+23:24l]``
   * - ``i_l1a_valid``
     - in
     - 1
     - level-1 accept strobe, at most one per 11 cycles
   * - ``i_l1a_bx``
     - in
     - 12
     - BX ID of the accepted crossing
   * - ``o_gt_valid``
     - out
     - 1
     - frame beat valid
   * - ``o_gt_first``
     - out
     - 1
     - first beat (header) of a frame
   * - ``o_gt_last``
     - out
     - 1
     - last beat (sums) of a frame
   * - ``o_gt_data``
     - out
     - 256
     - frame beat
   * - ``o_daq_tvalid``
     - out
     - 1
     - AXI4-Stream TVALID
   * - ``i_daq_tready``
     - in
     - 1
     - AXI4-Stream TREADY
   * - ``o_daq_tdata``
     - out
     - 64
     - AXI4-Stream TDATA
   * - ``o_daq_tlast``
     - out
     - 1
     - AXI4-Stream TLAST, last word of a record
   * - ``o_busy``
     - out
     - 1
     - asks upstream to stop sending L1As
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

Cycles are counted as clock periods. A value presented on an input in cycle
``n`` is sampled by the rising edge that ends cycle ``n``. An output said to
be high in cycle ``n`` is high between the edge that starts cycle ``n`` and
the edge that ends it.

Lane frames
-----------

Each lane carries one phi index. For every event a lane sends 66 words on
consecutive cycles, with ``i_lane_valid`` high:

.. list-table::
   :header-rows: 1

   * - slot
     - word
   * - 0
     - header
   * - 1 to 64
     - tower words of eta 0 to 63
   * - 65
     - trailer

Header word:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 23:16
     - marker, 0xBC
   * - 15:12
     - reserved, ignored
   * - 11:0
     - BX ID

Tower word (ET fields in 0.5 GeV steps):

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 8:0
     - EM ET
   * - 17:9
     - hadronic ET
   * - 18
     - EM fine-grain bit
   * - 19
     - hadronic fine-grain bit
   * - 21:20
     - quality, carried and not used
   * - 23:22
     - reserved, ignored

Trailer word:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 23:16
     - marker, 0x7C
   * - 15:0
     - CRC-16

The CRC is CRC-16/CCITT (polynomial 0x1021, initial value 0xFFFF, no
reflection, no final inversion) over the header word and the 64 tower words,
all 24 bits of each, most significant bit first.

Lane words between frames are ignored unless they open a frame. The lane
enable register removes a lane from every decision below.

Frame sequencing
~~~~~~~~~~~~~~~~

A frame opens in a cycle in which no frame is open, ``CTRL.ENABLE`` is set,
and more than half of the enabled lanes show a valid header word
(``i_lane_valid`` high and marker 0xBC). With no lane enabled no frame
opens. That cycle is slot 0. From then on a slot counter defines the frame:
slots 1 to 64 carry eta 0 to 63 and slot 65 is the trailer, whatever the
lanes do. A frame is open from slot 0 to slot 65, so the next frame can open
in the cycle after slot 65. Idle cycles between frames are allowed. Frames
are numbered from 0 after reset (the event number, 24 bits, wrapping).

The reference BX ID is the bitwise majority of the BX IDs of the enabled
lanes that showed a valid header: bit ``b`` is 1 when more than half of those
lanes have bit ``b`` set, and 0 on a tie.

Lane checks
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - condition, enabled lane
     - towers
     - header mask
     - trailer mask
     - counter
   * - no valid header in slot 0, wrong marker, or BX ID not the reference
     - zero for the whole event
     - set
     - no
     - header error
   * - valid low in a tower slot, lane live
     - zero from that slot to the end of the event
     - set
     - no
     - header error
   * - valid low in slot 65, wrong trailer marker, or CRC mismatch, lane live
       in slots 0 to 64
     - used
     - no
     - set
     - trailer error

An enabled lane is live from slot 0, when its header is valid and carries the
reference BX ID, until the first tower slot in which its valid is low. A
disabled lane's towers are zeroed, and it is never flagged or counted. Each
lane is counted at most once per event in each counter. A zeroed tower has
zero EM and hadronic ET, zero fine-grain bits, and is dead (design notes,
"Calibration").

The event flags are:

.. list-table::
   :header-rows: 1

   * - flag
     - set when
   * - BX_SPLIT
     - no more than half of the enabled lanes show a valid header whose BX ID
       equals the reference
   * - LOST_VALID
     - some lane lost valid in a tower slot
   * - TRAILER
     - some lane has its trailer mask bit set
   * - LINK_ERROR
     - BX_SPLIT, LOST_VALID or TRAILER
   * - SAT
     - some tower of the event is saturated after calibration

A lane's trailer is checked while its towers are already in use, because
holding an event until its CRC is known would cost 65 cycles against a
latency limit of 48. The towers of a lane with a trailer error are therefore
used, and LINK_ERROR tells the global trigger to veto the event. A lane that
fails at the header costs a header error and nothing else, so with three
or more lanes enabled one dead or slipped fibre never vetoes events.

Global trigger frame
--------------------

Each event leaves as five 256-bit beats on consecutive cycles, with
``o_gt_valid`` high on all five, ``o_gt_first`` on beat 0 and ``o_gt_last``
on beat 4, and both are low in every other cycle. There is no
backpressure. If the trailer slot of an event is in
cycle ``T``, beat 0 is in cycle ``T+38`` and beat 4 in cycle ``T+42`` for
every event. The latency of 42 cycles is the same for every frame content and
error condition. Unused bits are zero.

Beat 0, header:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 11:0
     - reference BX ID
   * - 39:16
     - event number
   * - 40
     - LINK_ERROR
   * - 41
     - SAT
   * - 42
     - BX_SPLIT
   * - 43
     - LOST_VALID
   * - 44
     - TRAILER
   * - 119:48
     - header mask, lane ``l`` at bit ``48+l``
   * - 191:120
     - trailer mask, lane ``l`` at bit ``120+l``

Beats 1 to 3 carry the object lists as one 768-bit field ``L``, beat ``b``
holding ``L[256b-1:256(b-1)]``. Lists are sorted, best first (design notes,
"Tie order"). Unfilled entries are zero.

.. list-table::
   :header-rows: 1

   * - bits of L
     - content
   * - 30k+29 : 30k, k = 0..11
     - jet ``k``
   * - 360+25k+24 : 360+25k, k = 0..7
     - e/gamma cluster ``k``
   * - 560+25k+24 : 560+25k, k = 0..7
     - tau cluster ``k``

Jet, 30 bits:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 15:0
     - ET, 0.5 GeV, 0xFFFF when saturated
   * - 21:16
     - eta index
   * - 28:22
     - phi index
   * - 29
     - saturated

Cluster (e/gamma and tau), 25 bits:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 9:0
     - ET, 0.5 GeV, 0x3FF when saturated or above
   * - 15:10
     - eta index
   * - 22:16
     - phi index
   * - 23
     - isolated
   * - 24
     - fine-grain bit of the seed tower (EM for e/gamma, hadronic for tau)

Beat 4, sums:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 23:0
     - total ET, 0.5 GeV
   * - 47:24
     - HT, 0.5 GeV
   * - 72:48
     - MET magnitude, 0.125 GeV
   * - 84:73
     - MET angle, 4096 per turn
   * - 109:85
     - MHT magnitude, 0.125 GeV
   * - 121:110
     - MHT angle, 4096 per turn

Readout
-------

Every frame sent is also written into an object ring of 128 events. Each
slot keeps the frame and its BX ID. A slot's BX ID is valid for 8,448
cycles (768 crossings) after the frame's last beat, or until the slot is
rewritten if that comes first, and never for an event with BX_SPLIT. The age
limit keeps an L1A from matching an event of an earlier orbit after a pause
in the frames.

The sizes are parameters of zvj_readout. zvj_top sets them to the values
used throughout this section:

.. list-table::
   :header-rows: 1

   * - parameter
     - zvj_top
     - meaning
     - legal values
   * - ``SLOTS``
     - 128
     - object ring slots
     - a power of two, at least 4
   * - ``EVENTS``
     - 12
     - derandomizer entries
     - at least 2
   * - ``EXPIRY``
     - 8448
     - cycles a slot stays valid after its last beat
     - at least 1
   * - ``REFUSED``
     - 8
     - oldest slots refused to an L1A
     - 1 to ``SLOTS - 1``, and ``REFUSED * N_SLOT`` above 19

Elaboration stops with an error for any other value. The last rule keeps a
slot from being rewritten before the copy of a matched event has finished,
which takes at most 14 cycles after the L1A, plus the five beats of a frame
already under way.

An L1A is matched against every valid slot at once. The outcome is exactly
one of the following, the first row that applies:

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - no valid slot holds the BX ID
     - L1A_UNMATCHED counted
   * - the matching slot is one of the eight oldest written
     - L1A_TOO_OLD counted
   * - the matching slot was accepted before
     - L1A_DUPLICATE counted
   * - derandomizer has no free entry
     - L1A_OVERFLOW counted, STICKY.DERAND_OVERFLOW set
   * - otherwise
     - L1A_MATCHED counted, event copied to the derandomizer

An L1A counts in L1A_RECEIVED and takes one outcome when ``i_rst_n`` is high
in its cycle and the two after it. Otherwise it is dropped. The derandomizer
holds 12 events. ``o_busy`` is high while the number of free entries is at
or below ``BUSY_THRESHOLD``, as defined below.

The rules where events meet in the ring and the derandomizer are:

* A frame is in the ring for an L1A from the cycle after its last beat
  leaves ``o_gt`` (beat 4, cycle ``t4``) until cycle ``t4 + 8448``
  inclusive. The
  event previously held in the slot is gone once the new frame's first beat
  has left.
* When a frame's last beat has left, every older slot with the same BX ID is
  invalid, also when the new frame has BX_SPLIT. At most one slot can match.
* The eight oldest slots are the slot being written or next to be written
  and the seven after it. Before the ring has filled once they are empty, so
  an L1A for them is unmatched.
* An event refused for overflow is not marked accepted, so a later L1A for
  it can still be matched.
* A derandomizer entry is taken two cycles after its L1A, when the match
  completes, and is free again from the cycle in which the record's last word
  is accepted. An L1A whose match completes in that cycle or later can use
  it, so whether the derandomizer is full is judged two cycles after the
  L1A, counting the record finished in that cycle as free.
* ``o_busy`` is registered. It is high in cycle ``c + 1`` when the free
  entries left at the end of cycle ``c``, after that cycle's match and
  finished record, are at or below the BUSY_THRESHOLD held in cycle ``c``.
  It therefore rises three cycles after the L1A that takes the entry, and
  falls in the cycle after the last word of a record is accepted. Upstream
  must allow for this in its reaction time. If upstream sends no L1A from
  ``R`` cycles after the first cycle of ``o_busy`` high on, and
  ``BUSY_THRESHOLD`` is at least ``(R + 2) / 11`` rounded down, no L1A is
  refused for overflow. For ``R`` up to 19 a threshold of 1 is enough.
* Records leave in L1A order. Inside a record ``o_daq_tvalid`` stays high
  until the last word is accepted. With ``i_daq_tready`` high, the first word
  of a record leaves within 24 cycles of the later of its match and the end
  of the previous record.
* The L1A count in word 0 is the low 12 bits of the number of L1As received
  since reset, counting this one. It does not follow CNT_CLEAR and does not
  saturate, so it can differ from the L1A_RECEIVED register.

Records leave on the AXI4-Stream port, 21 words each, with ``o_daq_tlast``
on word 20. ``o_daq_tdata`` and ``o_daq_tlast`` hold while
``o_daq_tvalid`` is high and ``i_daq_tready`` is low.

.. list-table::
   :header-rows: 1

   * - word
     - content
   * - 0
     - ``[23:0]`` event number, ``[35:24]`` BX ID, ``[47:36]`` L1A count,
       ``[55:48]`` header beat bits 47:40, ``[63:56]`` 0x5A
   * - 1 + 4b + w, b = 0..4, w = 0..3
     - frame beat ``b``, bits ``[64w+63:64w]``

Registers
---------

APB4, 32-bit data, 12-bit byte address. Writes complete without wait
states. Every read takes two wait states, because the read data passes two
register stages. The first access cycle of a read is its sample cycle, in
which the addressed word is picked from the registers (a table word by the
unit that holds the table), and ``o_pready`` is high in the third access
cycle with ``o_prdata`` and ``o_pslverr``. ``o_pready`` is high only in the
access cycle that completes a transfer, and ``o_pslverr`` only with it.
While ``i_rst_n`` is low, ``o_pready`` is low and no transfer completes. A
read of an unmapped address completes with ``o_pslverr`` high and read data
zero. A write to an unmapped address or to a read-only register completes
with ``o_pslverr`` high and has no effect. ``o_prdata`` carries meaning only
when a read completes. Writes honour ``i_pstrb``. Bits not named in the
table read 0 and ignore writes. Lanes at or above
``N_PHI`` and eta indices at or above ``N_ETA`` are unmapped in the tables,
and their bits in LANE_ENABLE and TOWER_MASK read zero and ignore writes.

.. list-table::
   :header-rows: 1

   * - transfer
     - addresses
     - wait states
     - ``o_pready`` high in
   * - write
     - every address, mapped or not, read-only or not
     - 0
     - first access cycle
   * - read
     - every address, mapped or not
     - 2
     - third access cycle
   * - write or read whose access phase is held across a reset
     - every address
     - as above, counted from the first cycle after the reset
     - first or third cycle after the reset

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
     - 0x5A564A01
     - block identifier
   * - 0x004
     - CTRL
     - RW
     - 0x00000001
     - ``[0]`` ENABLE, ``[1]`` CNT_CLEAR (reads 0; writing 1 clears every
       counter)
   * - 0x008
     - STATUS
     - RO
     - 0
     - ``[0]`` FRAME_OPEN, ``[1]`` BUSY
   * - 0x00C
     - STICKY
     - W1C
     - 0
     - ``[0]`` LINK_ERROR, ``[1]`` BX_SPLIT, ``[2]`` DERAND_OVERFLOW
   * - 0x010
     - JET_SEED
     - RW
     - 10
     - ``[9:0]``
   * - 0x014
     - EG_SEED
     - RW
     - 4
     - ``[8:0]``
   * - 0x018
     - TAU_SEED
     - RW
     - 8
     - ``[9:0]``
   * - 0x01C
     - PU_THRESHOLD
     - RW
     - 8
     - ``[9:0]``
   * - 0x020
     - MET_THRESHOLD
     - RW
     - 1
     - ``[9:0]``
   * - 0x024
     - HT_THRESHOLD
     - RW
     - 40
     - ``[15:0]``
   * - 0x028
     - BUSY_THRESHOLD
     - RW
     - 3
     - ``[3:0]``
   * - 0x02C
     - EVENT_COUNT
     - RO
     - 0
     - frames opened, 32 bits, wrapping
   * - 0x030, 0x034, 0x038
     - LANE_ENABLE0..2
     - RW
     - 1 for every lane
     - lanes 31:0, 63:32, 71:64
   * - 0x03C
     - VERSION
     - RO
     - 0x00000100
     - ``[7:0]`` MINOR, ``[15:8]`` MAJOR (release 1.0)
   * - 0x040
     - L1A_RECEIVED
     - RO
     - 0
     - 32 bits, saturating
   * - 0x044
     - L1A_MATCHED
     - RO
     - 0
     - 32 bits, saturating
   * - 0x048
     - L1A_UNMATCHED
     - RO
     - 0
     - 32 bits, saturating
   * - 0x04C
     - L1A_DUPLICATE
     - RO
     - 0
     - 32 bits, saturating
   * - 0x050
     - L1A_TOO_OLD
     - RO
     - 0
     - 32 bits, saturating
   * - 0x054
     - L1A_OVERFLOW
     - RO
     - 0
     - 32 bits, saturating
   * - 0x058
     - RECORDS_SENT
     - RO
     - 0
     - 32 bits, saturating
   * - 0x05C
     - BUSY_CYCLES
     - RO
     - 0
     - 32 bits, saturating
   * - 0x100 + 4e
     - GAIN[e], e < N_ETA
     - RW
     - 0x04000400
     - ``[11:0]`` EM gain, ``[27:16]`` hadronic gain, 10 fractional bits
   * - 0x400 + 8l + 4h
     - TOWER_MASK[l], l < N_PHI, h = 0, 1
     - RW
     - 0
     - bit ``i`` masks eta ``32h+i`` of lane ``l``
   * - 0x800 + 4l
     - HDR_ERR_COUNT[l], l < N_PHI
     - RO
     - 0
     - ``[15:0]`` saturating
   * - 0xA00 + 4l
     - TRL_ERR_COUNT[l], l < N_PHI
     - RO
     - 0
     - ``[15:0]`` saturating
   * - 0xC00 + 4(16r + b)
     - EG_ISO_LUT[r][b], r = 0..7, b = 0..15
     - RW
     - 0xFFFF
     - ``[15:0]`` isolation limit for eta bin ``r``, ET bin ``b``
   * - 0xE00 + 4(16r + b)
     - TAU_ISO_LUT[r][b]
     - RW
     - 0xFFFF
     - as EG_ISO_LUT

Counter updates
~~~~~~~~~~~~~~~

Every counter increment has a cause in some cycle ``c`` and is seen by
every read whose sample cycle is ``c + d`` or later, with ``d`` fixed per
counter and cause:

.. list-table::
   :header-rows: 1

   * - counter
     - cause in cycle ``c``
     - ``d``
   * - L1A_RECEIVED, L1A_MATCHED, L1A_UNMATCHED, L1A_DUPLICATE,
       L1A_TOO_OLD, L1A_OVERFLOW
     - ``i_l1a_valid`` high
     - 4
   * - RECORDS_SENT
     - last word of a record accepted (``o_daq_tvalid``, ``i_daq_tready``
       and ``o_daq_tlast`` high)
     - 2
   * - BUSY_CYCLES
     - ``o_busy`` high
     - 2
   * - EVENT_COUNT
     - slot 0 of a frame
     - 5
   * - HDR_ERR_COUNT[l]
     - slot 0 of a frame whose header fails on lane ``l``
     - 6
   * - HDR_ERR_COUNT[l]
     - tower slot in which lane ``l`` loses valid
     - 5
   * - TRL_ERR_COUNT[l]
     - trailer slot of a frame whose trailer fails on lane ``l``
     - 5

The increment is made at the end of cycle ``c + d - 1``. A header error
takes one cycle more than lost valid, because each lane's header is compared
with the reference BX ID, whose majority vote takes a pipeline stage of its
own.

Status and sticky updates
~~~~~~~~~~~~~~~~~~~~~~~~~

A STICKY bit set by a cause in cycle ``c`` is seen by every read whose
sample cycle is ``c + d`` or later:

.. list-table::
   :header-rows: 1

   * - bit
     - cause in cycle ``c``
     - ``d``
   * - LINK_ERROR
     - trailer slot of a frame with LINK_ERROR
     - 5
   * - BX_SPLIT
     - trailer slot of a frame with BX_SPLIT
     - 5
   * - DERAND_OVERFLOW
     - ``i_l1a_valid`` high for an L1A counted in L1A_OVERFLOW
     - 4

The event flags of a frame are complete only at its trailer, so the frame
causes set their bits from there, with the delay of TRL_ERR_COUNT. A read
whose sample cycle is ``s`` returns in STATUS.FRAME_OPEN whether a frame was
open (slot 0 to slot 65) in cycle ``s - 4``, and in STATUS.BUSY the value of
``o_busy`` in cycle ``s``. Reset drops every set not yet seen, and
FRAME_OPEN reads 0 in the first four cycles after reset.

Counters and registers that meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* A CNT_CLEAR write completing in cycle ``w`` drops every increment made at
  the end of cycle ``w`` or earlier, so a counter cleared and incremented in
  the same cycle reads zero.
* STICKY bits are set by hardware and cleared by writing 1. A set and a
  clear in the same cycle leave the bit set.
* JET_SEED to HT_THRESHOLD, LANE_ENABLE and CTRL.ENABLE apply per event. An
  event whose header words are at the lanes in cycle ``n`` uses the values
  written by transfers completing in cycle ``n - 1`` or earlier. A write
  completing in cycle ``n`` or later applies to the next event.
  BUSY_THRESHOLD is not taken per event. A write to it completing in cycle
  ``w`` is used for ``o_busy`` from cycle ``w + 2`` on.
* A table write (GAIN, TOWER_MASK, EG_ISO_LUT, TAU_ISO_LUT) completing in
  cycle ``w`` reaches its table at the end of cycle ``w + 1``. A column is
  named by the cycle of its slot, and a cluster by the slot of its centre
  column. The write is seen by every column or cluster from the first one
  below on, and by none before it:

  .. list-table::
     :header-rows: 1

     * - table
       - first user of a write completing in cycle ``w``
     * - GAIN, TOWER_MASK
       - the column in slot cycle ``w - 2``
     * - EG_ISO_LUT, TAU_ISO_LUT
       - the cluster whose centre column is in slot cycle ``w - 14``

  A write under traffic follows this rule, so one event can see two sets
  of tables. To give every event one set, software changes tables only
  after the last beat of the last frame sent has left ``o_gt`` (the cycle
  after its ``o_gt_last``), with ENABLE clear. A frame can
  still be inside the pipeline when FRAME_OPEN reads 0, so FRAME_OPEN alone
  is not enough.
* A read returns the values held in its sample cycle, STATUS included. A
  hardware update made at the end of the sample cycle or in the wait states
  after it (a counter increment, a STICKY set) is not seen by that read and
  is seen by the next one. An update made at the end of the setup cycle is
  held in the sample cycle, so it is seen.
* APB carries one transfer at a time, so a register write never falls
  inside the wait states of a read. A read after a write to the same word
  returns the written value, because the write completes before the read's
  setup phase.
* ``i_paddr[1:0]`` are ignored. A write with every strobe low to a
  read-write register completes and changes nothing.
* CTRL.ENABLE and CTRL.CNT_CLEAR share byte 0, so a counter clear also
  writes ENABLE.

Reset
-----

There is one clock domain and one reset. While ``i_rst_n`` is low no frame
opens, L1As are ignored and not counted, APB transfers do not complete
(``o_pready`` and ``o_pslverr`` are low), and every register, table,
counter, queue, ring slot and derandomizer entry returns to its reset state.
Event numbers restart at 0.

``o_gt_valid``, ``o_gt_first``, ``o_gt_last``, ``o_daq_tvalid``,
``o_daq_tlast`` and ``o_busy`` are registered, so they are low from the
second cycle of reset on and still show the value of the cycle before in the
first. A reset drops every event and record in flight, from the lane
inputs to the ports. A frame or record under way on ``o_gt`` or the DAQ port
ends with the beat or word shown in the first cycle of reset, without its
last beat or TLAST, and is never resumed.

In the first cycle after ``i_rst_n`` returns high a header at the lane
inputs opens a frame normally, an APB write access phase completes, and a
read access phase is the sample cycle of the read, which completes with the
reset values two cycles later. A read whose wait states are cut by reset is
sampled again in the first cycle after it. After reset ``o_busy`` stays low
until matched L1As bring the free entries down to BUSY_THRESHOLD (reset
value 3), and the other registered outputs stay low until the first frame
beat or record word. Datapath flops are not reset, so ``o_gt_data`` and
``o_daq_tdata`` carry no meaning while their valid is low. Every valid bit
and event tag is reset, so no stale value is sent as valid.

Revision read
-------------

This text was read statement by statement against the RTL at revision
2df8b20. The register map, the APB rules and the update delays were read
against zvj_regs.sv, zvj_regs_read.sv, zvj_calib_table.sv, zvj_calib.sv,
zvj_iso_table.sv, zvj_eg_tau_iso.sv, zvj_eg_tau.sv and zvj_win_info.sv, and
``sw/zvj_regs.h`` against the map. The lane frame and its checks were read
against zvj_link_rx.sv, zvj_crc16.sv and zvj_lane_count.sv, the global
trigger frame against zvj_frame_tx.sv, zvj_evq.sv and zvj_pkg.sv, readout
against zvj_readout.sv, zvj_readout_match.sv, zvj_readout_stream.sv and
zvj_fifo.sv, and the reset rules in every one of these units. Not read were
the algorithm units (jet, eg_tau windows, sort, sums), so the values of the
object and sum fields rest on the design notes, and the reset of their valid
bits on the reset tests. The 24-cycle bound on a
record's first word and the unbroken ``o_daq_tvalid`` inside a record were
not derived by reading, and rest on the readout formal proof at reduced
sizes and on the harness tests.
