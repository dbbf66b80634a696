Cassis-L1CT interface specification
===================================

Cassis-L1CT is a regional Level-1 calorimeter trigger processor. One chip sees a quarter of
the calorimeter in φ and a half in η, plus a halo of neighbouring towers. It receives 832
trigger towers every bunch crossing on 24 tower lanes, with an out-of-time bit for each ECAL and
HCAL deposit on three timing lanes. It rejects the out-of-time deposits that you enable, finds
jets, e/γ and τ candidates and partial energy sums, and sends the twelve highest objects of each
class on three output lanes at a fixed latency. Accepted crossings are read out on an
AXI4-Stream master.

The block has one clock at 400 MHz and one synchronous active-low reset. A 25 ns bunch
crossing is ten clock cycles, which is also the word rate of every lane. The trigger path has
no backpressure and no dead time. Only the readout path has flow control.

This document specifies what is seen at the ports and registers. A cycle below is one rising
clock edge, and "edge e" means the edge at which a port value is sampled or presented.


Ports
-----

All ports are synchronous to ``clk_i``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk_i``
     - in
     - 1
     - Clock, 400 MHz
   * - ``rst_ni``
     - in
     - 1
     - Synchronous reset, active low
   * - ``rx_valid_i``
     - in
     - 27
     - Input lane word valid, one bit per lane
   * - ``rx_ctrl_i``
     - in
     - 27
     - Input lane control flag, set on header words (the 64b/66b sync header)
   * - ``rx_data_i``
     - in
     - 27 × 64
     - Input lane words, lane ``l`` in ``rx_data_i[l]``, tower lanes 0 to 23 and timing lanes 24
       to 26
   * - ``tx_valid_o``
     - out
     - 3
     - Output lane word valid
   * - ``tx_ctrl_o``
     - out
     - 3
     - Output lane control flag, set on header words
   * - ``tx_data_o``
     - out
     - 3 × 64
     - Output lane words
   * - ``fc_valid_i``
     - in
     - 1
     - Fast-command strobe, once per crossing
   * - ``fc_word_i``
     - in
     - 8
     - Fast-command code word
   * - ``busy_o``
     - out
     - 1
     - Readout busy, asks the trigger system to stop sending L1 accepts
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - Readout stream valid
   * - ``m_axis_tready_i``
     - in
     - 1
     - Readout stream ready
   * - ``m_axis_tdata_o``
     - out
     - 256
     - Readout stream data
   * - ``m_axis_tlast_o``
     - out
     - 1
     - Last beat of a readout event
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 16
     - APB4 byte address, bits 1 and 0 are ignored
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``pready_o``
     - out
     - 1
     - APB4 ready
   * - ``pslverr_o``
     - out
     - 1
     - APB4 error response


Tower geometry
--------------

The chip's tower grid has 26 φ rows and 32 η columns.

.. list-table::
   :header-rows: 1

   * - Range
     - Meaning
   * - rows 0 to 3
     - halo below the core in φ
   * - rows 4 to 21
     - core rows, core φ index 0 to 17 is row − 4
   * - rows 22 to 25
     - halo above the core in φ
   * - columns 0 to 3
     - halo across η = 0, column 3 is next to column 4
   * - columns 4 to 31
     - core columns, core η index 0 to 27 is column − 4, column 4 is next to η = 0
   * - columns 32 to 35
     - outside the calorimeter, read as zero towers

A tower is 16 bits, ECAL ET in the low byte and HCAL ET in the high byte, both at 0.5 GeV per
LSB. Row 26 does not exist and reads as zero.

The region register gives the chip's φ quadrant ``q`` (0 to 3) and η side ``s`` (0 or 1). Objects
are reported in core indices. Global positions are needed only by the seed order below.
Each unit takes a ``REGION`` write as the crossings reach it, so frames whose output headers are
sent within 60 edges after the write's ``pready_o`` may mix the old and the new value.


Input lanes
-----------

Every lane carries one ten-word frame per crossing, one 64-bit word per cycle. Word 0 is the
header, marked by ``rx_ctrl_i``. Words 1 to 9 are payload words. Payload word ``k`` (1 to 9)
carries row group ``g = k − 1``, that is rows ``3g`` to ``3g + 2``. Lanes 0 to 23 are tower
lanes and carry the raw towers. Lanes 24 to 26 are timing lanes and carry one out-of-time bit
per deposit, which the front end sets when the deposit's pulse peaked outside the crossing it
was sent with.

.. list-table:: Payload word ``k = g + 1``
   :header-rows: 1
   :widths: 22 78

   * - Lane
     - Content
   * - tower lane ``l`` (0 to 23)
     - row ``3g + (l div 8)``, columns ``4 (l mod 8)`` to ``4 (l mod 8) + 3``. Tower ``i`` sits
       in bits ``16i + 15`` to ``16i`` and belongs to column ``4 (l mod 8) + i``
   * - timing lane ``24 + t`` (``t`` = 0 to 2)
     - row ``3g + t``, all 32 columns. Bit ``2c`` is the ECAL and bit ``2c + 1`` the HCAL
       out-of-time bit of column ``c``

Row 26 does not exist. Lanes 16 to 23 and lane 26 carry it in word 9, so that word must be zero
on these lanes and is ignored, which means it reads as zero towers and zero bits. The header CRC
still covers the word as it was sent.

.. list-table:: Header word
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - marker, 0xBC
   * - 15:8
     - lane id (0 to 26 on input lanes, 0 to 2 on output lanes)
   * - 27:16
     - crossing number
   * - 31:28
     - zero
   * - 63:32
     - CRC-32 of the previous frame's nine payload words

The CRC is CRC-32/BZIP2: polynomial 0x04C11DB7, initial value 0xFFFFFFFF, no reflection and
a final inversion. It runs over the 72 bytes of the nine payload words in order, each word
most significant byte first. The check value of the ASCII string "123456789" is 0xFC891918.

Crossing numbers count from 0 to the orbit length minus one. The header of crossing 0 is the
crossing-zero header.


Lane receiver
~~~~~~~~~~~~~

Each input lane has a frame lock state machine. Tower and timing lanes are received, checked,
deskewed, masked and counted in the same way, so the rules of this section and the next ones
apply to all 27 lanes.

.. list-table::
   :header-rows: 1

   * - State
     - Behaviour
   * - hunt
     - Waits for a word with valid and control set, marker 0xBC and the lane's own id. That word
       moves the lane to verify.
   * - verify
     - Expects a good header exactly ten cycles after the previous one. After the number of good
       headers set by ``LOCK_CONFIG.verify`` (the first found in hunt included) the lane is
       locked. Any other word at the expected cycle returns the lane to hunt.
   * - locked
     - Expects a header every ten cycles. A good header resets the miss count. A missing or bad
       header increments it, and when it reaches ``LOCK_CONFIG.loss`` the lane returns to hunt
       and its lock-loss counter increments.

A good header has valid and control set, the marker and the lane's own id. Its crossing number
is recorded with it. A locked lane's header that is present (valid set) but bad, a header whose
crossing number is not the expected one, and a control word away from the expected cycle each
increment the lane's header-error counter. The expected number is the previous recorded header's
number plus one, or 0 when that sum reaches ``ORBIT_LENGTH``, so a previous number at or above
``ORBIT_LENGTH`` is also followed by 0. A missed header is not recorded, so the good header after
it counts a header error. The header that completes verification is not checked for its crossing
number, and the check starts with the header after it. This check uses the register value as
written, because the lanes number crossings with the system's orbit whether or not the block has
aligned to it.

A locked lane's frames are written into a 32-word elastic buffer. Headers are recorded from
the one that completes verification onward, with their crossing numbers. Payload words that
were not received (valid low) read as zero towers.


Alignment
~~~~~~~~~

After reset, after a resync and after a write of ``CONTROL.resync``, the receiver realigns. The
realignment starts at edge ``A``:

.. list-table::
   :header-rows: 1

   * - Cause
     - ``A``
   * - reset
     - ``R0``, the first edge at which ``rst_ni`` is sampled high
   * - resync strobe sampled at edge ``f``
     - ``f + 2``
   * - ``CONTROL`` write with ``resync`` set, ``pready_o`` sampled at edge ``W``
     - ``W + 1``

A realignment by a resync has its start edge ``s = A − 1``, the edge after the one at which the
resync strobe is sampled, or the edge at which ``pready_o`` of the ``CONTROL.resync`` write is
sampled.

Lane words sampled at ``A`` and later belong to the new alignment, and a window of the previous
one that has not closed before ``A`` is dropped. In the steps below a lane is locked at edge
``e`` when it is locked after the header word sampled at ``e``, so the header that completes
verification counts. ``LANE_MASK`` and ``LOCK_CONFIG.timeout`` are taken at edge ``e`` as they
stand after every write whose ``pready_o`` is sampled at ``e`` or earlier.

1. The lock wait ends at edge ``E``, the first edge ``e ≥ A`` at which every lane that is not
   masked by ``LANE_MASK`` is locked or ``e ≥ A + 10 T``, with ``T = LOCK_CONFIG.timeout``, both
   taken at ``e``. A timeout written during the wait therefore ends it at once when ``A + 10 T``
   has already passed. When every unmasked lane is locked at ``A``, or ``T`` is 0, ``E = A``.
   ``E`` does not depend on the orbit length.
2. The search starts at ``E``. A crossing-zero header from a locked, unmasked lane, sampled at
   edge ``h``, opens the alignment window when ``h ≥ E + 16`` and no locked unmasked lane showed
   a crossing-zero header at edges ``h − 16`` to ``h − 1``. A header that completes a lane's
   verification comes from a locked lane. Otherwise the search goes on, which normally means it
   waits for the next orbit.
3. The window covers the opening edge ``w0`` and the 16 edges after it. Every locked unmasked
   lane whose crossing-zero header arrives in ``[w0, w0 + 16]`` is aligned. The latest of these
   arrivals is ``P``. Other lanes that are locked and unmasked at ``w0 + 16`` are out of
   alignment. They are counted in ``CNT_ALIGNMENT`` and cleared in ``LANE_ALIGNED``. A masked
   lane is neither aligned nor out of alignment, which after reset is the case of the three
   timing lanes.
4. The read timebase finishes the crossing it is reading, stays idle for less than one frame
   time, and then reads crossing ``k`` with its header beat leaving the receiver at edge
   ``P + 4 + 10k``, for the first ``k ≥ 0`` that allows this (see Read schedule).

The read timebase and the local crossing counter of the fast-command decoder take a new orbit
length at one edge. It is the value of ``ORBIT_LENGTH`` after every write whose ``pready_o`` is
sampled at or before edge ``P + 13 + 10k``. The read timebase wraps at it from crossing ``k`` on,
and the local crossing counter from the strobe sampled at ``P + 13 + 10k`` on. Before the first
alignment both wrap at the reset value of the orbit length.

The latest aligned lane defines the latency. For crossing ``n`` its header arrives at
``P_n = P + 10n`` (in orbit-relative crossings) and its last payload word at ``X_n = P_n + 9``.

A lane's frame for crossing ``n`` is on time when its header arrived at an edge ``p`` with
``P_n − 27 ≤ p ≤ P_n``. Only on-time frames are read. Lanes within 16 cycles of skew of the
latest lane are therefore always on time.

Before the first alignment the read timebase runs freely from crossing 0 at reset. Every crossing
read before crossing ``k`` of the first alignment has ``aligned`` clear. After a later
realignment, the crossings whose header beat leaves the receiver at ``A + 4`` or later have
``aligned`` clear, up to and not including crossing ``k`` of the alignment that completes. A
crossing whose header beat leaves at ``A + 3`` or earlier is read as the previous alignment
reads it. The lanes keep their lock meanwhile. While ``aligned`` is clear every lane reads as
missing, and the output frames carry zero objects and zero sums (see Output lanes).

A realignment that starts at ``w0 + 16`` drops the window, because the lane words of its start
edge belong to the new alignment, and the read timebase goes on as before. Let ``K`` be the edge
at which the header beat of crossing ``k`` of step 4 would leave the receiver. A realignment
that starts at ``A`` from ``w0 + 17`` to ``K − 3`` cancels that switch, and alignment starts
again at step 1. The read timebase keeps its old crossing count and its old orbit length. Let
``B`` be the header beat of the last crossing of the old count, the last one whose header beat
leaves at ``w0 + 18`` or earlier, so ``B ≤ A + 1``. That crossing is read in full, and the next
crossing of the old count has its header beat at the later of ``B + 10`` and ``A + 3``, with
headers every ten edges from there. A cancel from ``w0 + 17`` to ``B + 6`` therefore keeps the
old slots, and one from ``B + 7`` to ``K − 3``, while the read timebase is idle, reads the next
crossing at once. Either way it idles for less than one frame time. A realignment that starts at
``K − 2`` or later leaves crossing ``k`` aligned, and the crossings after it follow the rule
above.

Read schedule
~~~~~~~~~~~~~

Every crossing the read timebase reads gets the next crossing serial, starting at 0 after reset.
The schedule is fixed to the edge ``R0``, the first edge at which ``rst_ni`` is sampled high.

.. list-table::
   :header-rows: 1

   * - Situation
     - Output header of the frame
   * - before the first alignment or cancelled switch
     - serial ``j`` at edge ``R0 + 47 + 10 j``, crossing number ``j`` modulo the orbit length
   * - at an alignment
     - the frame whose header is sent at or before ``w0 + 55`` is completed. The next header
       is sent at ``P + 41 + 10 k`` for the first ``k ≥ 0`` that is at least ten edges after
       that header. It carries crossing ``k`` and the next serial
   * - after an alignment
     - every ten edges, crossing numbers counting up and wrapping at the orbit length
   * - at the start ``A`` of a realignment
     - no change. The frames whose headers are sent at ``A + 40`` or earlier are the last ones
       read as the previous alignment reads them. From ``A + 41`` on, frames carry ``aligned``
       clear until the frame of crossing ``k`` of the alignment that completes
   * - at a cancelled switch
     - the next header is sent at the later of ``H + 10`` and ``A + 40``, where ``H`` is the
       previous header, which is never more than 19 edges after ``H``. It carries the next
       crossing number of the old count and the next serial. Headers then follow every ten edges

Consecutive output headers are ten edges apart, except at an alignment or a cancelled switch,
where they are 10 to 19 edges apart.

Edges are counted at the ports. For the receiver this means the header beat of a crossing
leaves it 37 edges before the frame's output header.


Link status
~~~~~~~~~~~

Each lane gets two status bits per crossing, ``missing`` and ``crc_error``.

.. list-table::
   :header-rows: 1

   * - Condition for lane ``l`` in crossing ``n``
     - Towers
     - Status
     - Counted
   * - block not aligned
     - zero raw towers
     - missing
     - no
   * - masked by ``LANE_MASK``
     - zero raw towers
     - missing
     - no
   * - not locked when header ``n`` arrived, or no on-time header for crossing ``n``
     - zero raw towers
     - missing
     - late crossings, when unmasked and aligned
   * - header ``n + 1`` absent, bad, not ten cycles after header ``n``, a payload word of
       ``n`` not received, or CRC mismatch
     - as received, missing words zero
     - crc_error
     - CRC errors
   * - otherwise
     - as received
     - none
     - no

A crossing whose header beat leaves the receiver at edge ``B`` is read with ``LANE_MASK`` as it
stands after every write whose ``pready_o`` is sampled at ``B − 3`` or earlier. A write whose
``pready_o`` is sampled at edge ``W`` therefore applies, for masking and unmasking alike, from the
first crossing whose header beat leaves at ``W + 3`` or later. The alignment takes ``LANE_MASK``
at its own edges (see Alignment).

On a timing lane the rows of the table apply to the out-of-time bits of its three rows. Where
the table gives zero raw towers the bits read as zero, so no deposit of those rows is flagged or
rejected. A timing lane with a CRC error is flagged and counted like a tower lane, and the bits
that arrived are used.

``crc_error`` is never set together with ``missing``. A lane that relocks rejoins by itself as
soon as its frames are on time. When an unmasked lane is missing for 16 consecutive crossings
after alignment, ``STATUS.realign_needed`` is set until the next alignment, because only a
resync can move the read timebase without breaking the fixed latency. Bit 49 of the link quality
word is set in the frame of the 16th missing crossing and in every frame after it, with
``aligned`` set or clear, up to the frame of crossing ``k`` of the next alignment, where it is
clear. Crossings read with ``aligned`` clear end a run of missing crossings, and so does a
crossing in which the lane is masked.

``STATUS.aligned`` and ``STATUS.realign_needed`` belong to the link status of a crossing. A
crossing read while the block is not aligned has ``aligned`` clear. Both bits change at the edge
at which the link status of a crossing leaves the receiver, with the header beat of the next
crossing, 37 edges before that next crossing's output header.

Every counter of the register map, per lane or global, is 16 bits wide, saturates at 0xFFFF and
is cleared by any write. A write in the cycle of a count clears the counter.

A fast-command count is taken at the edge at which its strobe is sampled at the ports. This
holds for ``CNT_L1A``, ``CNT_REFUSED``, ``CNT_FC_SINGLE``, ``CNT_FC_DOUBLE``, ``CNT_FC_PHASE``,
``CNT_BC0`` and the event number in ``EVENT_COUNT``. A write whose ``pready_o`` is sampled at
the edge of a counting strobe therefore clears that count, and a read set up at that edge
returns it. ``CNT_DROPPED`` is the exception. The readout finds the descriptor queue full at the
third edge after the strobe of the accept, and the drop is counted at that edge.

Timing lanes after reset
~~~~~~~~~~~~~~~~~~~~~~~~

``LANE_MASK`` resets to 0x07000000, with the three timing lanes masked. A system whose timing
links are not running therefore aligns, counts and flags its tower lanes exactly as a block
without timing lanes would. The timing lanes read as missing, so their missing bits in the link
quality word (51, 53 and 55) are set, no deposit carries an out-of-time bit and nothing is
rejected. A masked lane never raises ``STATUS.realign_needed`` and counts no late crossing, and an
absent link leaves its lane in hunt, so none of the lane's counters moves.

Once the timing links run, bring the lanes in as follows:

1. Clear bits 26:24 of ``LANE_MASK``, keeping the tower lane bits as they are.
2. Write ``CONTROL.resync``. The realignment waits for the timing lanes to lock and aligns them
   with the tower lanes.
3. Wait until ``STATUS.resync_active`` is clear, then check that bits 26:24 of
   ``LANE_LOCKED`` and ``LANE_ALIGNED`` are set.
4. Write the rejection settings into the shadow bank and request a bank switch (see Banks).

You must unmask before the resync. The alignment that ran with the timing lanes masked placed the
read timebase on the tower lanes alone. An unmasked timing lane whose frames are on time is read
without a resync, but one that arrives after the latest tower lane is missing on every crossing,
is counted late and raises ``STATUS.realign_needed`` after 16 crossings. Unmask a timing lane only
while its link runs, for the same reason. An unmasked lane that never locks makes every lock wait
last the whole ``LOCK_CONFIG.timeout``.


Fast commands
-------------

``fc_word_i`` is sampled when ``fc_valid_i`` is set. It is an extended Hamming (8,4) code over
four command bits.

.. list-table::
   :header-rows: 1

   * - Bit
     - Content
   * - 0
     - p1 = d0 ⊕ d1 ⊕ d3
   * - 1
     - p2 = d0 ⊕ d2 ⊕ d3
   * - 2
     - d0, BC0 (crossing zero)
   * - 3
     - p4 = d1 ⊕ d2 ⊕ d3
   * - 4
     - d1, L1 accept
   * - 5
     - d2, resync
   * - 6
     - d3, counter reset
   * - 7
     - p0, even parity over all eight bits

The syndrome ``(s4 s2 s1)`` gives the position (1 to 7) of a single error in bits 0 to 6. A
word with odd overall parity has a single error, which is corrected and counted in
``CNT_FC_SINGLE`` (a zero syndrome means bit 7 was wrong). A word with even parity and a
non-zero syndrome has a double error. It is counted in ``CNT_FC_DOUBLE`` and ignored.

Strobes must arrive every ten cycles. The first strobe after reset sets the phase. A strobe on
another phase is counted in ``CNT_FC_PHASE`` and ignored, and ``STATUS.fc_phase_error`` and
busy are raised. After ``FC_CONFIG.relearn`` consecutive strobes on one new phase, each ten
cycles after the last, the phase is learned again, the flag clears and the last of these
strobes is decoded normally.

The local crossing counter steps on every accepted strobe, and a counter at or above orbit
length − 1 wraps to zero at the next strobe. A strobe with BC0 sets it to zero and increments
the orbit counter. A BC0 that
arrives when the counter was not at orbit length − 1 is counted in ``CNT_BC0``, except the first
BC0 after reset or after a phase relearn. The orbit length here is the one that the BC0's own
strobe wraps at, so a counter that a shorter length taken at that strobe leaves above orbit
length − 1 is counted too. Until that first BC0 the counter is not trusted, busy stays raised
and L1 accepts are refused. The local crossing of a strobe is the counter value after that
strobe's update. The counter wraps at the orbit length that the read timebase took at
its latest alignment, from the strobe given in the Alignment section on.

The local crossing counter, the orbit counter, ``STATUS.fc_phase_error`` and
``STATUS.bc0_seen`` change at the edge at which the strobe that changes them is sampled at the
ports.

An L1 accept is refused, and counted in ``CNT_REFUSED``, before the first BC0, during a phase
error, during a resync and while readout is disabled. Readout is disabled for a strobe sampled at
``f`` when ``CONTROL.readout_enable`` is clear as it stands after edge ``f + 1``, so a write whose
``pready_o`` is sampled at ``W`` applies to strobes sampled at ``W − 1`` and later. A refused
accept does not advance the event number. Counter reset clears the orbit counter and the event
number. A counter reset by ``CONTROL.counter_reset`` clears them like a counter write, after the
accepts and BC0 strobes of every strobe up to the edge at which its ``pready_o`` is sampled.

.. list-table:: Fast-command corner cases
   :header-rows: 1

   * - Case
     - Outcome
   * - double-error word
     - ignored, but the strobe still steps the crossing counter
   * - BC0 and L1 accept in one word
     - the accept is taken at crossing 0
   * - BC0 and counter reset in one word
     - the orbit counter ends at 0
   * - strobes back on the learned phase during a phase error
     - decoded, accepts still refused, and ``FC_CONFIG.relearn`` of them clear the flag
       without waiting for a BC0. The strobe that clears the flag is decoded normally, so its
       accept is taken
   * - relearn
     - ``CNT_FC_PHASE`` counts the ignored strobes only, so it grows by ``relearn − 1``
   * - ``FC_CONFIG.relearn`` of 0
     - acts as 1


Trigger algorithms
------------------

Every value below is computed exactly. Rounding happens once, at the output ET.

Calibration
~~~~~~~~~~~

Each chip column ``c`` (0 to 31, halo included) has its own ECAL and HCAL calibration. A raw
value ``x`` falls in segment 0 when ``x < b1``, segment 1 when ``b1 ≤ x < b2``, segment 2 when
``b2 ≤ x < b3`` and segment 3 otherwise, with ``b0 = 0``. The tests are made in this order, so
with breakpoints out of order the first segment whose test holds is used. The calibrated value
is

   ``v = o_s + m_s × (x − b_s)``

with 8-bit breakpoints, 8-bit slopes ``m`` in Q1.7 and 16-bit offsets ``o`` with seven fraction
bits of the 0.5 GeV LSB. ``v`` has the same format. A result above 0xFFFF is clamped to 0xFFFF.
A raw value of 255 or a clamp sets the tower's ECAL or HCAL saturation flag. The tower total
is ``T = E + H`` (17 bits), saturated when either flag is set.

Out-of-time rejection
~~~~~~~~~~~~~~~~~~~~~

The ECAL and HCAL deposits of a tower are judged apart, so a tower can lose one part and keep
the other. A deposit in chip column ``c`` is rejected when all of these hold, with the settings
of the crossing's bank:

* its out-of-time bit is set,
* bit ``c`` of ``REJECT_ECAL`` (ECAL) or ``REJECT_HCAL`` (HCAL) is set,
* its raw value is at or below its kind's ceiling in ``REJECT_CEILING``,
* its saturation flag is clear.

A rejected deposit has a calibrated value of 0 and keeps its saturation flag, which is clear. A
saturated deposit is never rejected, because its pulse timing is not reliable and a saturated
tower must always reach the objects and sums. Rejection applies to every tower of the grid, halo
included. Every later stage, from the pileup density to the energy sums, takes ``E``, ``H`` and
``T`` after rejection. The spy buffer stores the lane words as the receiver reads them. With the reset
values of the registers, which enable no column, nothing is rejected.

The calibration counts four numbers for each crossing, over the core deposits only (rows 4 to
21, columns 4 to 31). A deposit of the halo is rejected like any other but is not counted.

.. list-table:: Out-of-time counts of a crossing
   :header-rows: 1
   :widths: 20 56 24

   * - Count
     - Core deposits counted
     - Record bits
   * - flagged ECAL
     - ECAL deposits with the out-of-time bit set, whatever the masks, ceiling and saturation
     - word 22, 8:0
   * - flagged HCAL
     - the same for HCAL
     - word 22, 40:32
   * - rejected ECAL
     - ECAL deposits rejected
     - word 23, 8:0
   * - rejected HCAL
     - HCAL deposits rejected
     - word 23, 40:32

A rejected deposit is counted whatever its calibrated value was, so a raw 0 with an offset of 0
counts as well. Each count is 9 bits wide and never saturates, because the core holds 504 towers.
A crossing read with ``aligned`` clear has counts of 0, because every lane reads as missing.
The counts go into the crossing record (see Latency ring) and the rate counters, and not on the
output lanes.

Pileup density
~~~~~~~~~~~~~~

For every chip column ``c``, the towers of core rows 4 to 21 whose ``T`` after rejection is below
``PILEUP_THR × 128`` are summed (``S``, 20 bits) and counted (``n``, 0 to 18). A rejected deposit
adds 0, so it can bring its tower below the threshold. With the identity calibration and
``PILEUP_THR`` of 6, for example, a tower of ECAL raw 20, rejected, and HCAL raw 4 has
``T = 512`` and takes part, while without rejection its ``T`` of 3,072 would leave it out. The
density is

   ``ρ_c = (S × R[n]) >> 20``,  ``R[n] = floor(2^22 / n + 1/2)`` for ``n ≥ 1``,  ``ρ_c = 0`` for ``n = 0``

which gives ρ with nine fraction bits of the 0.5 GeV LSB. Columns 32 to 35 have ``ρ = 0``.

Seed order
~~~~~~~~~~

Seeds are local maxima under a total order of tower positions, which is the same on every
chip. The global φ key of row ``r`` is ``(18 q + r − 4) mod 72``. The global η key of column
``c`` is ``c`` on η side 1 and ``35 − c`` on η side 0. A neighbour is in the upper half of a
site when its φ key is larger, or its φ key is equal and its η key is larger.

A site seeds when its value is at or above the class's seed threshold (a threshold of 0 acts as
1 LSB), strictly greater than every neighbour in its upper half, and greater than or equal to
every other neighbour. Only core sites seed.

.. list-table::
   :header-rows: 1

   * - Class
     - Value
     - Neighbourhood
     - Threshold register
   * - jet
     - ``T``
     - 9 × 9, 80 neighbours
     - ``JET_SEED_THR``
   * - e/γ
     - ``E``
     - 3 × 3
     - ``EG_SEED_THR``
   * - τ
     - ``T``
     - 3 × 3
     - ``TAU_SEED_THR``

Thresholds are in 0.5 GeV units, so a site seeds only if its value is at least ``threshold ×
128``.

A plateau is a set of equal towers that lie pairwise within the comparison radius (4 for jets,
1 for e/γ and τ) and are higher than every other tower in their neighbourhoods. It gives
exactly one seed, at its member that is highest in the order. That member can lie in the halo,
in which case the neighbouring chip reports it. Equal towers farther apart than the radius are
separate local maxima. Two jet seeds are never within four towers of each other. With every
tower saturated, the calorimeter gives one seed of each class, on the chip of quadrant 3 and
η side 1, at row 21 and column 31. The e/γ seed gives an object only when ``EG_HOE`` lets it
pass the H/E test.

Window sums
~~~~~~~~~~~

For a core site at row ``r`` and column ``c``, ``T3``, ``T5`` and ``T9`` are the sums of ``T``
over the 3 × 3, 5 × 5 and 9 × 9 squares centred on it, ``E3`` and ``H3`` the ECAL and HCAL sums
over the 3 × 3 square, and ``Estrip`` the ECAL sum of rows ``r − 1`` to ``r + 1`` in column
``c``. Towers outside the grid are zero. ``sat9``, ``sat3`` and ``esat3`` are set when a tower
of the 9 × 9 or 3 × 3 square is saturated, or its ECAL is saturated, respectively.

The window values of a site in a halo row (rows 0 to 3 and 22 to 25) are not defined, because
its squares reach rows of the crossings before and after. No later stage reads them, since jet,
e/γ and τ seeds and candidates are taken at core sites only.

Jets
~~~~

Jet candidates fill 24 fixed slots, one per 5 × 5 block of the core. Block rows are 4–8, 9–13,
14–18 and 19–21, block columns are 4–8, 9–13, 14–18, 19–23, 24–28 and 29–31. No block can hold
two seeds. The subtracted and calibrated ET of a seed in column ``c`` is

   ``D = max(0, 4 × T9 − 9 × Σ ρ_j)`` over ``j = c − 4 … c + 4``, with nine fraction bits

   ``ET = min(0xFFF, (D × K_c + 2^16) >> 17)``

where ``K_c`` is the 10-bit scale ``JET_SCALE`` of core column ``c − 4`` (eight fraction bits).
When ``sat9`` is set, ``ET = 0xFFF``. A candidate with ``ET = 0`` is dropped. Quality bit 0
carries ``sat9``.

e/γ and τ
~~~~~~~~~

An e/γ seed gives a candidate unless ``H3 × 128 > EG_HOE × E3``. Its ``ET = min(0xFFF, (E3 +
64) >> 7)``, or 0xFFF when ``esat3`` is set. A τ seed gives a candidate with ``ET = min(0xFFF,
(T3 + 64) >> 7)``, or 0xFFF when ``sat3`` is set.

The isolation energy of a candidate in column ``c`` is

   ``I = max(0, 4 × (T5 − T3) − (5 ρ_{c−2} + 2 ρ_{c−1} + 2 ρ_c + 2 ρ_{c+1} + 5 ρ_{c+2}))``

and the candidate is isolated when ``I ≤ ISO_THR × 512`` (``EG_ISO_THR`` or ``TAU_ISO_THR``).
An e/γ candidate passes the shower shape when ``Estrip × 256 ≥ EG_SHAPE × E3``.

.. list-table:: Quality bits
   :header-rows: 1

   * - Bit
     - Jet
     - e/γ
     - τ
   * - 0
     - ``sat9``
     - ``esat3``
     - ``sat3``
   * - 1
     - 0
     - shower shape passed
     - 0
   * - 2
     - 0
     - isolated
     - isolated
   * - 9:3
     - 0
     - 0
     - 0

Energy sums
~~~~~~~~~~~

A core tower contributes to the sums when ``T ≥ SUM_THR × 128`` and its core column is set in
``ET_MASK``. The row ET ``Y_r`` is the sum of the contributing towers of core row ``r``. With
``C[φ] = round(1024 cos((φ + 1/2) × 2π / 72))`` and ``S[φ]`` the same with sin, rounded half away
from zero, and ``φ_r = (18 q + r − 4) mod 72``:

.. list-table::
   :header-rows: 1

   * - Sum
     - Value
   * - ET
     - ``(Σ_r Y_r + 64) >> 7``, 24 bits unsigned
   * - HT
     - sum of ``ET`` of every jet candidate (all 24 slots) with ``ET ≥ HT_THR`` whose core column
       is set in ``HT_MASK``, 24 bits unsigned
   * - MEx
     - ``floor((−Σ_r C[φ_r] × Y_r + 2^16) / 2^17)``, 24 bits two's complement
   * - MEy
     - ``floor((−Σ_r S[φ_r] × Y_r + 2^16) / 2^17)``, 24 bits two's complement

Each sum word carries the value in bits 23:0, zero in bits 30:24 and a saturation flag in bit
31. The flag of ET, MEx and MEy is set when a contributing tower is saturated, and the flag of HT
when a contributing jet has ``sat9`` set. Only a saturated contribution sets a flag. The value is
never clamped, because no sum can leave its 24 bits on the 18 × 28 core towers of a chip:

.. list-table:: Largest sums
   :header-rows: 1

   * - Sum
     - Bound of the magnitude
     - Range of the field
   * - ET
     - 516,088, from 504 towers of ``T = 131,070``
     - 0 to 16,777,215
   * - HT
     - 98,280, from 24 jets of ``ET = 0xFFF``
     - 0 to 16,777,215
   * - MEx, MEy
     - 516,088, with ``|C[φ]|`` and ``|S[φ]|`` bounded by 1024
     - −8,388,608 to 8,388,607

The energy sums unit (``l1c_energy_sums``) computes these bounds at elaboration from the grid and
the formats: ET from every core tower at ``T = 2 × (2^16 − 1)`` with the rounding above, HT from
every jet slot at ``ET = 0xFFF``, and MEx and MEy from the same towers with a coefficient of 1024.
Elaboration stops with an error when the ET or HT bound reaches 2^24 or the MEx and MEy bound
reaches 2^23. A larger grid or a wider format therefore needs a clamp before it builds.

Sort order
~~~~~~~~~~

Objects of a class are sorted by the key (valid, ET, inverted φ index, inverted η index),
highest first. The order is descending ET, ties to the smaller φ, then the smaller η. Only the
twelve highest are sent. Fewer than twelve leave zero words. A candidate of any class whose
output ET is 0 is dropped.

.. list-table:: Object word
   :header-rows: 1

   * - Bits
     - Field
   * - 11:0
     - ET, 0.5 GeV per LSB
   * - 16:12
     - core η index, 0 to 27
   * - 21:17
     - core φ index, 0 to 17
   * - 31:22
     - quality

An all-zero word means no object.


Output lanes
------------

The three output lanes use the input framing. Each sends a header and nine payload words for
every crossing the read timebase reads, on the same cycles.

.. list-table::
   :header-rows: 1

   * - Word
     - Lane 0
     - Lane 1
     - Lane 2
   * - 0
     - header, lane id 0
     - header, lane id 1
     - header, lane id 2
   * - 1 to 6
     - jets
     - e/γ
     - τ
   * - 7
     - ET in bits 31:0, HT in bits 63:32
     - same
     - same
   * - 8
     - MEx in bits 31:0, MEy in bits 63:32
     - same
     - same
   * - 9
     - link quality
     - same
     - same

Payload word ``k`` (1 to 6) carries object ``2k − 2`` in bits 31:0 and object ``2k − 1`` in
bits 63:32, so object 0 is the highest. The header's CRC covers the lane's previous frame. The
first header after reset carries zero in the CRC field.

.. list-table:: Link quality word
   :header-rows: 1

   * - Bits
     - Field
   * - ``2l``
     - tower lane ``l`` (0 to 23) missing
   * - ``2l + 1``
     - tower lane ``l`` CRC error
   * - 48
     - aligned
   * - 49
     - realign needed
   * - 50
     - configuration bank used by the crossing
   * - ``51 + 2t``
     - timing lane ``24 + t`` (``t`` = 0 to 2) missing
   * - ``52 + 2t``
     - timing lane ``24 + t`` CRC error
   * - 63:57
     - zero

A masked lane shows as missing, so bits 51, 53 and 55 are set after reset, while ``LANE_MASK``
holds its reset value.

``tx_valid_o`` is set on every word of a frame. It is clear in reset, before the first frame
after reset, and during the idle gap at alignment, which is shorter than one frame.

Every frame carries the objects, the sums and the link status of its own crossing. Reset clears
every unit together and drops the crossings in flight. A frame cut by reset is not finished, and
the next frame is that of the first crossing read after reset. Every crossing that the read
timebase reads after reset passes whole through every unit, so no frame lacks an input, before
the first alignment and after it alike. The framer itself, driven at its own ports as in its
unit testbench, sends an input that never arrived for a crossing as zero words, a missing
link status as a link quality word that carries only the bank, and missing out-of-time counts
as zero record words 22 and 23. A class without candidates in a
crossing is sent as twelve zero object words, and a crossing without a contributing tower or jet
has sums of zero with clear flags.

A crossing read with ``aligned`` clear (see Alignment) still gets a full frame at its slot, with
its crossing number and serial in the header and the CRC of the previous frame. Words 1 to 8 are
zero. Its link quality word has all 27 lanes missing and no CRC error, aligned clear, the realign
needed bit as described under Link status, and the bank. After a resync these frames run from
the first header sent at ``A + 41`` or later up to the frame of crossing ``k``, which is the
first with aligned set and follows the idle gap. A cancelled switch adds more of them.

Fixed latency
~~~~~~~~~~~~~

The header of crossing ``n`` appears on the output lanes at edge ``X_n + L`` with ``L = 32``,
in every configuration, for any skew of up to 16 cycles and any occupancy. The latency is
counted from the last payload word of the latest aligned lane.

.. list-table:: Latency by unit, edges after ``X_n``
   :header-rows: 1

   * - Point
     - Edge
   * - receiver, beat ``b`` of crossing ``n`` leaves (beat 0 is the header beat)
     - ``X_n − 5 + b``
   * - tower calibration and out-of-time rejection, beat ``b`` leaves
     - ``X_n − 2 + b``
   * - out-of-time counts of the crossing leave the calibration
     - ``X_n + 13`` (``X_n + 11`` at the reduced geometry)
   * - pileup ρ leaves
     - ``X_n + 8``
   * - window engine, sites of beat ``b`` leave
     - ``X_n + 2 + b``
   * - jet finder, 24 calibrated candidates leave
     - ``X_n + 15``
   * - jet sorter, twelve jets leave
     - ``X_n + 23``
   * - e/γ and τ sorters, twelve objects each leave
     - ``X_n + 28`` at the latest
   * - energy sums leave
     - ``X_n + 38`` at the latest
   * - output header
     - ``X_n + 32``
   * - crossing record in the latency ring
     - ``X_n + 48`` at the latest

The link status of crossing ``n`` leaves the receiver with the header beat of crossing ``n + 1``.
The out-of-time bits of row group ``g`` leave the receiver on the same beat as the towers of that
group, and rejection takes no stage of its own, so every lane and every setting of the rejection
registers gives the same ``L``.


Readout
-------

Latency ring
~~~~~~~~~~~~

Every crossing that the read timebase reads is written into a ring of 512 crossing records,
addressed by the crossing serial (the count of read crossings since reset) modulo 512. A
crossing's record is written at the edge at which word 9 of its output frames is sampled on
``tx_data_o``, and from that edge it is the latest record.

.. list-table:: Crossing record, 24 words of 64 bits
   :header-rows: 1

   * - Words
     - Content
   * - 0 to 5
     - output lane 0, words 1 to 6
   * - 6 to 11
     - output lane 1, words 1 to 6
   * - 12 to 17
     - output lane 2, words 1 to 6
   * - 18, 19
     - words 7 and 8 (sums)
   * - 20
     - word 9 (link quality)
   * - 21
     - crossing number in bits 11:0, serial in bits 31:16, zero elsewhere
   * - 22
     - out-of-time deposits flagged, ECAL in bits 8:0, HCAL in bits 40:32, zero elsewhere (see
       Out-of-time rejection)
   * - 23
     - deposits rejected, ECAL in bits 8:0, HCAL in bits 40:32, zero elsewhere

Accept windows
~~~~~~~~~~~~~~

An L1 accept at local crossing ``t`` accepts crossing ``c0 = (t − L1A_LATENCY) mod orbit``. Its
window covers ``WINDOW.length`` crossings (1 to 5) starting at ``c0 − WINDOW.pre``, modulo the
orbit length. The crossing numbers are turned into serials from the latest record in the ring
at the time of the accept, ``(s_L, c_L)``, which is the latest record at the second edge after
the edge at which the accept's strobe is sampled at the ports. With ``d = (c_L − c_last) mod orbit`` for the last
crossing of the window, the window lies ``orbit − d`` crossings ahead when ``d ≥ orbit − 16`` and
is copied once those crossings are written. Otherwise its last serial is ``s_L − d``.

The orbit length in these steps, and in the crossing numbers that the copy expects of each
record, is the value of ``ORBIT_LENGTH`` at the accept. After a write to ``ORBIT_LENGTH`` the
crossing counters keep the old length until the next alignment, so an accept taken in between
mixes the two lengths. You must therefore resync after writing ``ORBIT_LENGTH`` and before you
set ``CONTROL.readout_enable`` again. A window accepted before that alignment may be sent
without data. Until the first record of the new alignment is written, ``c_L`` can be at or above
the new orbit length, and it is taken modulo the orbit like ``t``.

Each record is checked when it is copied. When the stored crossing number or serial differs
from the expected one, the whole event is sent with the no-data flag and no records, and
``CNT_NODATA`` increments.

Events
~~~~~~

Accepts are queued in a 32-entry descriptor queue, copied into a 16-event derandomizer, and
sent on the AXI4-Stream master in accept order. An event is one header beat followed by six
beats per record, oldest crossing first. ``m_axis_tlast_o`` marks the last beat. Beat ``j`` of a
record carries record words ``4j`` to ``4j + 3``, word ``4j`` in bits 63:0. Beat 5 therefore
carries the link quality word, the crossing number and serial, the flagged counts in bits 191:128
and the rejected counts in bits 255:192.

.. list-table:: Event header beat
   :header-rows: 1

   * - Bits
     - Field
   * - 23:0
     - event number
   * - 31:24
     - zero
   * - 43:32
     - local crossing ``t`` of the accept
   * - 55:44
     - first crossing number of the window
   * - 58:56
     - window length
   * - 59
     - no data
   * - 60
     - a record of the window has a CRC error on a tower or timing lane
   * - 63:61
     - zero
   * - 95:64
     - orbit counter at the accept
   * - 97:96
     - quadrant in ``REGION`` at the accept
   * - 98
     - η side in ``REGION`` at the accept
   * - 255:99
     - zero

Event numbers start at 0 after reset and after counter reset and advance on every accept that
is not refused, dropped ones included. ``m_axis_tvalid_o`` and ``m_axis_tdata_o`` hold until
``m_axis_tready_i`` is seen. ``m_axis_tvalid_o`` may drop between beats.

Copy timing
~~~~~~~~~~~

The readout copies one event at a time from the ring into the derandomizer, in accept order. The
copy of an event reads one record of its window at each of its read edges, oldest crossing first,
and the edges of the copy follow from three kinds of edge that you can see at the ports:

* ``A``, the edge at which the strobe of the event's accept is sampled,
* ``W(s)``, the edge at which the record of serial ``s`` is written (see Latency ring),
* the edge at which an event's last beat is taken (``m_axis_tvalid_o``, ``m_axis_tready_i`` and
  ``m_axis_tlast_o`` set).

Kept events are numbered in accept order from 0 after reset, and a dropped accept has no copy.
The copy of event ``k`` starts at the first edge ``P`` at which all of these hold:

* ``P`` is ``A + 13`` or later,
* ``P`` is at least two edges after the copy edge ``G`` of event ``k − 1``,
* the last beat of event ``k − 16`` was taken before ``P``, which frees a derandomizer slot.

The read edges of the event are the edges after ``P + 1`` except every edge ``W(s) + 1``, at which
the ring writes the record taken at ``W(s)``. When the last serial ``l`` of the window is written
after ``P`` (a window that lies ahead), the read edges start after ``W(l) + 1`` instead. A window
accepted before the first record takes its read edges after ``P + 1`` like any other. The event
takes one read edge per crossing of its window, and the last of them is its copy edge ``G``. The
header beat of the event first appears on ``m_axis_tdata_o`` at ``G + 4`` or later.

For example, take an empty readout, records written at ``W(s) = 10s + 5`` and an accept at
``A = 1000`` whose five-crossing window ends at serial 95. The copy starts at ``P = 1013``, the
read edges are 1015, 1017, 1018, 1019 and 1020, because 1016 follows the write of serial 101, and
the copy edge is ``G = 1020``.

Every event is sent in exactly one of two forms:

* With data, one record per crossing of the window, each equal to the record written for that
  crossing (words 0 to 20 are the frame sent for that crossing, word 21 its crossing number and
  serial, words 22 and 23 its out-of-time counts). The CRC flag is set when one of these records
  has a CRC error on any of the 27 lanes.
* Without data, the header beat alone with the no-data flag set and the CRC flag clear.
  ``CNT_NODATA`` increments at the edge at which this beat is taken.

The other header fields are the same in both forms. A crossing is overwritten when the record
512 serials after it is written. An event is sent without data when

* the ring held no record at its accept,
* a crossing of its window was not written since reset, or holds another crossing number or
  serial, or
* the first crossing of its window, serial ``f``, is overwritten at or before its copy edge
  (``W(f + 512) ≤ G``).

In every other case the event is sent with data. The last case includes a window whose first
crossing is overwritten before the accept (the latest record at the accept is 512 or more serials
past it). Such an accept is otherwise taken like any other. It is counted in ``CNT_L1A`` and
``RATE_L1A`` and uses up an event number, and it is dropped only when the descriptor queue is full
(see Busy and drops). A kept one is pending, is copied in its turn, and sets ``busy_o`` from the
ring lifetime from ``A + 14`` through ``G + 3``, edges that ``RATE_BUSY`` counts. Its header beat
is its last beat, and ``CNT_NODATA`` and ``RATE_EVENTS`` increment at the edge at which it is
taken.

Busy and drops
~~~~~~~~~~~~~~

Pending events are kept events whose last beat has not been taken. An event is pending from the
third edge after the strobe of its accept up to the edge before the one at which its last beat is
taken. Busy rises when they reach ``BUSY_LEVELS.high`` and falls when they drop to
``BUSY_LEVELS.low``, and ``busy_o`` at edge ``e`` shows this state at edge ``e − 2``.

Busy is also set from the ring lifetime, by every pending event whose window is not yet copied,
whatever its place in the queue. An event whose ring held a record at its accept, with accept
``A``, first serial ``f`` and copy edge ``G``, sets ``busy_o`` at every edge ``e`` from the later
of ``A + 14`` and the fourth edge after the latest record reaches serial ``f + 384``, through
``G + 3``. The ring lifetime sets busy at no other edge.

The control unit sets busy for five more causes. ``busy_o`` is set at edge ``e`` exactly when
at least one of them, the pending levels or the ring lifetime sets it at ``e``, each at its own
edges. A ``STATUS`` flag is taken as it stands after an edge, which is the value that a read with
that setup edge returns (see APB access). ``CONTROL.readout_enable`` is taken as it stands after
an edge, which includes a write whose ``pready_o`` is sampled at that edge.

.. list-table:: Busy from the control unit
   :header-rows: 1

   * - Cause
     - ``busy_o`` is set at edge ``e`` when
   * - reset
     - ``rst_ni`` is sampled low at ``e − 1``
   * - readout disabled
     - ``CONTROL.readout_enable`` is clear after edge ``e − 2`` or after edge ``e − 3``
   * - resync
     - ``STATUS.resync_active`` is set after edge ``e − 3``
   * - fast-command phase error
     - ``STATUS.fc_phase_error`` is set after edge ``e − 3``
   * - wait for the first BC0 after reset or a phase relearn
     - ``STATUS.bc0_seen`` is clear after edge ``e − 3``

Readout is disabled in reset and stays disabled until you enable it, so after reset ``busy_o``
stays set at least through the later of ``W + 2`` of your enabling write and ``b + 2`` of the
first BC0, both given below. A write whose ``pready_o`` is sampled at ``W`` and which clears
``CONTROL.readout_enable`` sets ``busy_o`` from ``W + 2``. A write at ``W`` that sets it holds
``busy_o`` through ``W + 2``, so the earliest edge at which busy is low is ``W + 3``. A resync started at ``s`` sets ``busy_o`` from ``s + 3`` through the second edge
after its end (see Reset and resync). Busy after reset does not wait for the receiver to align.

A strobe sampled at ``f`` that is ignored for its phase sets ``busy_o`` from ``f + 3``. The
strobe sampled at ``f′`` that clears ``STATUS.fc_phase_error`` ends this cause, which then holds
``busy_o`` through ``f′ + 2``. When that strobe relearns the phase and carries no BC0, it also
clears ``STATUS.bc0_seen`` at ``f′``, so busy stays set without a gap until the first BC0. A
relearning strobe that carries BC0 leaves ``STATUS.bc0_seen`` set. A relearn without a phase
error (``FC_CONFIG.relearn`` of 0 or 1) sets ``busy_o`` from ``f′ + 3`` in the same way. A BC0
strobe sampled at ``b`` that sets ``STATUS.bc0_seen`` ends the wait, which then holds ``busy_o``
through ``b + 2``, so ``busy_o`` can be low from ``b + 3``.

Busy is a request to the trigger system and comes later than the refusal of accepts. An accept
whose strobe is sampled at ``f`` is refused, for instance, when a resync has started at ``f`` or
earlier, although ``busy_o`` rises only at ``f + 3``.

An accept is dropped when the descriptor queue is full at the third edge after its strobe, which
is when 32 kept events before it have not started their copies by the second edge after its
strobe (their ``P`` is ``A + 3`` or later). The drop is counted in ``CNT_DROPPED`` at ``A + 3``,
and its event number is used up, so the loss shows in the event stream. Every accept that arrives
while busy is low and is not refused (see Fast commands) yields exactly one event, in order.

The readout target is judged with this L1 accept model: bursts of eight accepts spaced by the
window length ``w`` in crossings, and a sink ready on a random half of the cycles. With a mean
accept spacing of ``m`` crossings, burst ``k`` starts at a crossing drawn uniformly from the
``8(m − w) + 1`` crossings that end at crossing ``8km + m − 1``. The mean spacing of eight times
the mean accept spacing is therefore from one burst start to the next, no burst starts inside
another, and any ``T`` crossings hold at least ``floor(T/m)`` accepts. At one accept per 40
crossings and five-crossing windows, busy never rises and nothing is lost.


Configuration
-------------

APB access
~~~~~~~~~~

Every transfer has two wait states: ``pready_o`` is set in the third cycle of the access phase.
``pslverr_o`` is valid with ``pready_o``. An error has no effect, and a read with an error
returns zero. Bytes not selected by ``pstrb_i`` keep their value. Any write to a counter clears
it, whatever its data and strobes.

The setup edge of a transfer is the edge at which ``psel_i`` is sampled high with ``penable_i``
low, three edges before ``pready_o`` is sampled. A read returns every register as it stands after
its setup edge, so it includes every change placed at that edge or earlier and none placed later.
The access errors that depend on the block's state (``BANK_SWITCH.pending`` and
``CONTROL.readout_enable``) are judged at the same edge. A write takes effect at the edge at
which its ``pready_o`` is sampled.

The registers that follow the fast commands and the receiver are taken at the setup edge in the
same way, although the block sends the value late in the access. A read whose ``pready_o`` is
sampled at edge ``R`` has its setup edge at ``S = R − 3`` and returns:

.. list-table:: Values taken by a read
   :header-rows: 1

   * - Register or field
     - Value
   * - ``CROSSING``, ``ORBIT_COUNT``, ``STATUS.fc_phase_error``, ``STATUS.bc0_seen``
     - after every strobe sampled at ``S`` or earlier, each wrapping at the orbit length in force
       at its own strobe
   * - ``STATUS.aligned``, ``STATUS.realign_needed``
     - the link status that left the receiver at ``S`` or earlier, with the header beat of the
       crossing after it
   * - ``STATUS.busy``
     - ``busy_o`` as sampled at ``S``
   * - ``STATUS.resync_active``
     - set when a resync started at ``S`` or earlier and has not ended at ``S`` or earlier
   * - ``STATUS.switch_pending``, ``STATUS.active_bank``
     - after a flip or a clear of pending at ``S`` or earlier

A BC0 strobe sampled at edge ``f`` therefore shows as ``CROSSING`` 0 and the incremented
``ORBIT_COUNT`` in a read whose ``pready_o`` is sampled at ``f + 3`` or later, and not in one
whose ``pready_o`` is sampled at ``f + 2``.

.. list-table:: Access errors
   :header-rows: 1

   * - Access
     - Response
   * - unmapped address
     - PSLVERR
   * - write to a read-only register or to the active-bank mirror
     - PSLVERR
   * - write to a banked register while ``BANK_SWITCH.pending`` is set
     - PSLVERR
   * - write to ``REGION``, ``ORBIT_LENGTH``, ``L1A_LATENCY``, ``WINDOW`` or ``BUSY_LEVELS``
       while ``CONTROL.readout_enable`` is set
     - PSLVERR
   * - write to ``WINDOW`` with a length outside 1 to 5 or ``pre`` not below the length
     - PSLVERR
   * - write to ``ORBIT_LENGTH`` below 16
     - PSLVERR
   * - write to ``BUSY_LEVELS`` with high above 32 or low not below high
     - PSLVERR

The value checks of ``WINDOW``, ``ORBIT_LENGTH``, ``BUSY_LEVELS`` and ``SPY_ADDR`` apply to the
register value after the strobes are merged.

Banks
~~~~~

Thresholds, calibration tables, jet scales, sum masks and rejection settings (addresses 0x1000
to 0x15FF) exist in two banks. Every crossing uses one bank from start to end. APB writes and
reads at these addresses reach the shadow bank. The same offsets plus 0x2000 read the active
bank, for example 0x3030 to 0x3038 for the rejection settings.

A write of 1 to ``BANK_SWITCH.request`` sets ``BANK_SWITCH.pending``. At the next crossing 0
of the read timebase the active bank flips, and 64 cycles later, when the last crossing of the
old bank has left the pipeline, pending clears. Both banks reset to the same values.

The next crossing 0 is the first crossing 0 whose header beat leaves the receiver at least three
edges after the edge at which ``pready_o`` of the request is sampled, including one read at once
after a cancelled switch. For its output header at edge ``H``, the active bank
(``BANK_SWITCH.active`` and ``STATUS.active_bank``) flips at edge ``H − 37``, the edge at which
that header beat leaves the receiver, and pending clears at edge ``H + 27``. A read of the
active-bank mirror reaches the bank that is active after its setup edge. A request whose
``pready_o`` is sampled at or after the edge at which pending clears starts a new switch.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 14 48

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x4C314354
     -
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010100
     -
   * - 0x0008
     - ``CONTROL``
     - RW
     - 0
     - 0 readout_enable, 1 resync (write 1 starts a resync, reads 0), 2 counter_reset (write 1,
       reads 0)
   * - 0x000C
     - ``STATUS``
     - RO
     - 0x08
     - 0 aligned, 1 realign_needed, 2 fc_phase_error, 3 busy (``busy_o`` as sampled at the
       setup edge of the read), 4 bc0_seen, 5 switch_pending, 6 active_bank, 7 resync_active
   * - 0x0010
     - ``REGION``
     - RW
     - 0
     - 1:0 quadrant, 2 η side
   * - 0x0014
     - ``ORBIT_LENGTH``
     - RW
     - 3564
     - 11:0 crossings per orbit, 16 to 4095
   * - 0x0018
     - ``BANK_SWITCH``
     - RW
     - 0
     - 0 request (write 1) and pending (read), 1 active bank (read)
   * - 0x001C
     - ``LANE_MASK``
     - RW
     - 0x07000000
     - 26:0 lane masked by configuration, timing lanes 24 to 26 masked at reset
   * - 0x0020
     - ``LOCK_CONFIG``
     - RW
     - 0x01000304
     - 3:0 verify and 11:8 loss (1 to 15, 0 acts as 1), 31:16 timeout in crossings
   * - 0x0024
     - ``FC_CONFIG``
     - RW
     - 8
     - 3:0 relearn, strobes on a new phase (1 to 15)
   * - 0x0028
     - ``L1A_LATENCY``
     - RW
     - 128
     - 8:0 crossings
   * - 0x002C
     - ``WINDOW``
     - RW
     - 0x25
     - 2:0 length, 6:4 pre
   * - 0x0030
     - ``BUSY_LEVELS``
     - RW
     - 0x1820
     - 5:0 high, 13:8 low
   * - 0x0040
     - ``ORBIT_COUNT``
     - RO
     - 0
     - orbit counter
   * - 0x0044
     - ``EVENT_COUNT``
     - RO
     - 0
     - 23:0 next event number
   * - 0x0048
     - ``CROSSING``
     - RO
     - 0
     - 11:0 local crossing counter
   * - 0x004C
     - ``LANE_LOCKED``
     - RO
     - 0
     - 26:0 lane locked
   * - 0x0050
     - ``LANE_ALIGNED``
     - RO
     - 0
     - 26:0 lane inside the last alignment window
   * - 0x0060
     - ``CNT_L1A``
     - counter
     - 0
     - accepts not refused
   * - 0x0064
     - ``CNT_DROPPED``
     - counter
     - 0
     - accepts dropped on a full queue
   * - 0x0068
     - ``CNT_NODATA``
     - counter
     - 0
     - events sent with no data
   * - 0x006C
     - ``CNT_REFUSED``
     - counter
     - 0
     - accepts refused
   * - 0x0070
     - ``CNT_FC_SINGLE``
     - counter
     - 0
     - corrected fast-command words
   * - 0x0074
     - ``CNT_FC_DOUBLE``
     - counter
     - 0
     - ignored fast-command words
   * - 0x0078
     - ``CNT_FC_PHASE``
     - counter
     - 0
     - strobes off phase
   * - 0x007C
     - ``CNT_BC0``
     - counter
     - 0
     - BC0 at a wrong count
   * - 0x0080
     - ``CNT_ALIGNMENT``
     - counter
     - 0
     - lanes out of alignment
   * - 0x0100 + 16 l, ``l`` = 0 to 26
     - ``LANE_CRC[l]``
     - counter
     - 0
     - CRC errors of lane ``l``
   * - 0x0104 + 16 l
     - ``LANE_HEADER[l]``
     - counter
     - 0
     - header errors of lane ``l``
   * - 0x0108 + 16 l
     - ``LANE_LOCK_LOSS[l]``
     - counter
     - 0
     - lock losses of lane ``l``
   * - 0x010C + 16 l
     - ``LANE_LATE[l]``
     - counter
     - 0
     - late crossings of lane ``l``
   * - 0x1000
     - ``JET_SEED_THR``
     - banked
     - 10
     - 7:0
   * - 0x1004
     - ``PILEUP_THR``
     - banked
     - 6
     - 7:0
   * - 0x1008
     - ``EG_SEED_THR``
     - banked
     - 4
     - 7:0
   * - 0x100C
     - ``TAU_SEED_THR``
     - banked
     - 6
     - 7:0
   * - 0x1010
     - ``EG_HOE``
     - banked
     - 32
     - 7:0, Q1.7
   * - 0x1014
     - ``EG_SHAPE``
     - banked
     - 204
     - 7:0, Q0.8
   * - 0x1018
     - ``EG_ISO_THR``
     - banked
     - 8
     - 7:0
   * - 0x101C
     - ``TAU_ISO_THR``
     - banked
     - 10
     - 7:0
   * - 0x1020
     - ``SUM_THR``
     - banked
     - 1
     - 7:0
   * - 0x1024
     - ``HT_THR``
     - banked
     - 60
     - 11:0
   * - 0x1028
     - ``ET_MASK``
     - banked
     - 0x0FFFFFFF
     - 27:0, one bit per core column
   * - 0x102C
     - ``HT_MASK``
     - banked
     - 0x0FFFFFFF
     - 27:0, one bit per core column
   * - 0x1030
     - ``REJECT_ECAL``
     - banked
     - 0
     - 31:0, ECAL rejection enabled in chip column ``c`` (0 to 31) by bit ``c``
   * - 0x1034
     - ``REJECT_HCAL``
     - banked
     - 0
     - 31:0, HCAL rejection enabled in chip column ``c`` by bit ``c``
   * - 0x1038
     - ``REJECT_CEILING``
     - banked
     - 0xFFFF
     - 7:0 ECAL ceiling and 15:8 HCAL ceiling in raw ET, 31:16 read as zero
   * - 0x1100 + 4 j
     - ``JET_SCALE[j]``
     - banked
     - 256
     - 9:0, core column ``j`` (0 to 27), eight fraction bits
   * - 0x1200 + 16 c + 4 w
     - ``CAL_ECAL[c][w]``
     - banked
     - identity
     - ECAL calibration of chip column ``c`` (0 to 31), word ``w`` below
   * - 0x1400 + 16 c + 4 w
     - ``CAL_HCAL[c][w]``
     - banked
     - identity
     - HCAL calibration, same layout

.. list-table:: Calibration words
   :header-rows: 1

   * - Word
     - Bits
     - Identity value
   * - 0
     - slopes, ``m0`` in 7:0 to ``m3`` in 31:24
     - 0x80808080
   * - 1
     - offsets ``o0`` in 15:0, ``o1`` in 31:16
     - 0x20000000
   * - 2
     - offsets ``o2`` in 15:0, ``o3`` in 31:16
     - 0x60004000
   * - 3
     - breakpoints ``b1`` in 7:0, ``b2`` in 15:8, ``b3`` in 23:16
     - 0x00C08040

The identity calibration gives ``v = 128 x``. Addresses 0x0800 to 0x0FFF that the spy buffer
and rate counter tables below do not list answer with PSLVERR. The C register header
``sw/l1c_regs.h`` gives every address and field.

Spy buffer
~~~~~~~~~~

The spy buffer keeps the input lane words of 64 consecutive crossings of the read timebase, as
the receiver reads them: for each crossing the header beat and the nine payload beats of all 27
lanes, timing lanes included, in 640 × 1728 bits. A lane that reads as missing in a crossing is
stored as ten zero words, so every crossing read with ``aligned`` clear is stored as zeros on all
lanes. After a resync that starts at ``A`` the last crossing stored as read before it is the one
whose header beat leaves the receiver at ``A + 3`` or earlier. A lane with a CRC error is stored
as read, with payload words that were not received as zero. Word 9 of lanes 16 to 23 and 26,
which would carry row 26, is stored as zero. Timing lane words are stored as the receiver
reads them, before any rejection.

A write of 1 to ``SPY_CONTROL.arm`` arms the buffer. With ``SPY_CONTROL.at_crossing`` clear the
capture starts at the next crossing whose header beat the receiver reads. With it set the capture
starts at the next crossing read whose number equals ``SPY_START``. After 64 crossings the buffer
freezes and keeps its contents until it is armed again. ``SPY_STATUS.first_crossing`` gives the
number of the first captured crossing.

The buffer still reads as capturing for one clock cycle after the last word of the 64th crossing
is stored, because that cycle fetches the word at ``SPY_ADDR`` from the buffer memory. From the
next cycle on ``SPY_STATUS.frozen`` is set and reads of ``SPY_DATA`` are accepted. Every accepted
read returns the word that the last capture stored at ``SPY_ADDR``, so you can read as soon as
``SPY_STATUS`` shows the buffer frozen.

Stored words are read through ``SPY_DATA``, 32 bits at a time, at the position held in
``SPY_ADDR``. Each read of ``SPY_DATA`` advances ``SPY_ADDR`` to the next half word, then the next
lane up to lane 26, then the next beat, then the next crossing, and from crossing 63 back to
crossing 0. Crossing index 0 is the first captured crossing, the one that
``SPY_STATUS.first_crossing`` gives.

.. list-table:: Spy registers
   :header-rows: 1
   :widths: 10 20 8 10 52

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0800
     - ``SPY_CONTROL``
     - RW
     - 0
     - 0 arm (write 1, reads 0), 1 at_crossing
   * - 0x0804
     - ``SPY_START``
     - RW
     - 0
     - 11:0 crossing number that starts the capture
   * - 0x0808
     - ``SPY_STATUS``
     - RO
     - 0
     - 0 armed (waiting for the start), 1 capturing, 2 frozen, 27:16 first captured crossing
   * - 0x080C
     - ``SPY_ADDR``
     - RW
     - 0
     - 0 upper half, 5:1 lane (0 to 26), 9:6 beat (0 is the header), 15:10 crossing index
       (0 to 63)
   * - 0x0810
     - ``SPY_DATA``
     - RO
     - 0
     - the addressed 32 bits, bits 31:0 of the lane word when bit 0 of ``SPY_ADDR`` is clear

.. list-table:: Spy requests that meet
   :header-rows: 1

   * - Requests
     - Outcome
   * - read of ``SPY_DATA`` while armed or capturing
     - PSLVERR, ``SPY_ADDR`` unchanged
   * - write of ``SPY_ADDR`` with a lane above 26 or a beat above 9
     - PSLVERR, no effect
   * - arm while armed or capturing
     - the capture restarts and waits for its start again, the words already captured are lost
   * - bank switch or ``LANE_MASK`` change during a capture
     - no effect on the capture, the words are stored as read
   * - resync or realignment during a capture
     - the capture goes on with the crossings the read timebase reads, those read with
       ``aligned`` clear as zeros
   * - reset during a capture
     - the buffer returns to idle, neither armed nor frozen, and its contents are undefined

Rate counters
~~~~~~~~~~~~~

The rate counters count over an interval of ``RATE_INTERVAL`` orbits. An orbit ends at every
decoded BC0 strobe, and the first interval starts at ``R0`` (see Alignment), which ``RATE_BUSY``
counts. The edge at which the BC0
strobe that ends an interval is sampled at the ports is the closing edge of that interval. Each
count is taken at an edge seen at the ports, and a count at the closing edge belongs to the
closing interval.

The counts of an interval are copied into the result registers at the fourth edge after its
closing edge (the copy edge), because an accept dropped at the closing edge is only known then.
``RATE_STATUS.intervals`` increments at the same edge. A read returns the new results when its
setup phase is sampled at the copy edge or later, which is when ``pready_o`` is sampled at the
seventh edge after the closing edge or later. An earlier read returns the interval before. Every
result register and ``RATE_STATUS`` change at the copy edge and a read takes its value at a
single edge, so a read never returns a half-counted interval.
Before the first interval ends the results read as zero.

.. list-table:: Edges after the closing edge
   :header-rows: 1

   * - Edge
     - Event
   * - 0
     - BC0 strobe sampled, last edge counted in the closing interval
   * - 1
     - first edge counted in the next interval
   * - 4
     - copy edge, results and ``RATE_STATUS`` updated
   * - 6
     - latest ``pready_o`` of a read that returns the interval before
   * - 7
     - earliest ``pready_o`` of a read that returns the closed interval

.. list-table::
   :header-rows: 1

   * - Result
     - Counts
     - Edge
   * - ``RATE_JET``, ``RATE_EGAMMA``, ``RATE_TAU``
     - crossings whose highest object of the class has an ET of at least the class threshold
       (a threshold of 0 acts as 1)
     - word 9 of the crossing's output frame is sent
   * - ``RATE_L1A``
     - accepts that are not refused, dropped ones included
     - the fast-command strobe is sampled
   * - ``RATE_EVENTS``
     - events sent
     - the last beat of the event is taken (``m_axis_tvalid_o``, ``m_axis_tready_i`` and
       ``m_axis_tlast_o`` set)
   * - ``RATE_DROPPED``
     - accepts dropped on a full descriptor queue
     - the fast-command strobe is sampled
   * - ``RATE_BUSY``
     - cycles with ``busy_o`` set
     - every edge at which ``busy_o`` is set
   * - ``RATE_REJECT_ECAL``, ``RATE_REJECT_HCAL``
     - rejected ECAL or HCAL deposits, adding the crossing's count from record word 23 (bits 8:0
       or 40:32)
     - word 9 of the crossing's output frame is sent

.. list-table:: Rate registers
   :header-rows: 1
   :widths: 10 20 8 10 52

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0900
     - ``RATE_INTERVAL``
     - RW
     - 1
     - 15:0 orbits per interval, 0 acts as 1
   * - 0x0904
     - ``RATE_JET_THR``
     - RW
     - 0
     - 11:0 ET threshold of the leading jet
   * - 0x0908
     - ``RATE_EG_THR``
     - RW
     - 0
     - 11:0 ET threshold of the leading e/γ candidate
   * - 0x090C
     - ``RATE_TAU_THR``
     - RW
     - 0
     - 11:0 ET threshold of the leading τ candidate
   * - 0x0910
     - ``RATE_STATUS``
     - RO
     - 0
     - 15:0 intervals completed since reset, wrapping
   * - 0x0920 to 0x0938
     - ``RATE_JET``, ``RATE_EGAMMA``, ``RATE_TAU``, ``RATE_L1A``, ``RATE_EVENTS``,
       ``RATE_DROPPED``, ``RATE_BUSY``
     - RO
     - 0
     - 31:0 result of the last whole interval, saturating at 0xFFFFFFFF
   * - 0x093C
     - ``RATE_REJECT_ECAL``
     - RO
     - 0
     - 31:0 result of the last whole interval, saturating at 0xFFFFFFFF
   * - 0x0940
     - ``RATE_REJECT_HCAL``
     - RO
     - 0
     - 31:0 result of the last whole interval, saturating at 0xFFFFFFFF

A write of ``RATE_INTERVAL`` or of a threshold whose ``pready_o`` is sampled at edge ``W``
applies from the interval that opens at ``c + 1``, where ``c`` is the first closing edge at or
after ``W``, so every interval is counted with one length and one set of thresholds. A write at
a closing edge therefore still applies to the next interval, and one at the edge after it waits
for the end of the interval that has just opened. This holds for every decoded BC0 that closes an
interval, also one that arrives before the local crossing counter reaches orbit length − 1.
A read of ``RATE_INTERVAL`` or a threshold returns the written value, also before the interval
that uses it. Writes to the result registers answer with PSLVERR. Counter reset does not affect
the rate counters.


Reset and resync
----------------

The block has one clock domain and one reset. In reset all control state is cleared, the output
lanes' valid, ``m_axis_tvalid_o`` and ``pready_o`` are low and ``busy_o`` is high. Memory
contents are not reset. An APB transfer whose setup phase is in the first cycle after reset is
accepted normally.

A resync (fast command, or ``CONTROL.resync``) raises busy and refuses further accepts. Every
event already accepted is still sent, and its ring records stay valid because the ring keeps
being written. The receiver realigns meanwhile, starting two edges after a resync strobe and one
edge after the ``CONTROL`` write (see Alignment). The resync ends, and busy falls, when the block
is aligned and no event is pending.

The resync starts at the start edge ``s`` of its realignment (see Alignment), where
``STATUS.resync_active`` is set. It ends at the first edge at which ``STATUS.aligned`` has been
set by the link status of crossing ``k`` of the alignment that follows ``s`` and no event is
pending, the last beat of every pending event having been taken at that edge or earlier.
``STATUS.resync_active`` clears at that edge. The status of crossing ``k`` of the previous
alignment, which a realignment from ``K − 2`` on leaves aligned, does not end the resync. An
accept whose strobe is sampled at ``s`` or later and before the end is refused. The
resync holds ``busy_o`` high from the value sampled at ``s + 3`` through the value sampled at the
second edge after its end.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - shadow write in the cycle the bank switch is requested
     - the switch is requested by the earlier transfer; APB transfers never overlap, so the
       write either precedes the request (accepted) or follows it (PSLVERR)
   * - bank switch requested while pending
     - no effect, no error
   * - L1 accept with the descriptor queue full
     - dropped and counted at the third edge after its strobe, event number advances (see Busy
       and drops)
   * - L1 accept of a window whose first crossing is 512 or more serials behind the latest record
     - taken, copied in its turn and sent without data, with busy set until its copy (see Copy
       timing)
   * - L1 accept and resync in one command word
     - the accept is taken before the resync starts
   * - resync during an event
     - the event and every queued event are sent in full
   * - resync while aligning
     - alignment restarts. A resync whose realignment starts after the last edge of the window
       and up to three edges before the header beat of the first aligned crossing cancels the switch,
       and the read timebase keeps its old crossing count and orbit length (see Alignment)
   * - counter reset and L1 accept in one command word
     - the accept takes the old event number, then the counters clear
   * - APB access in the first cycle after reset
     - accepted
   * - ``LANE_MASK`` change
     - applies from the first crossing whose header beat leaves the receiver three or more edges
       after the edge at which ``pready_o`` is sampled (see Link status)
   * - register read set up at the edge of a fast-command strobe
     - the read includes that strobe's effect on ``CROSSING``, ``ORBIT_COUNT``, ``STATUS``,
       ``EVENT_COUNT`` and the counters, except a resync, which starts at the next edge
   * - ``CONTROL.counter_reset`` and an L1 accept strobe at the edge of its ``pready_o``
     - the accept takes the old event number, then the event number and the orbit counter clear
   * - L1 accept strobe at the edge at which a resync ends
     - the accept is taken
   * - ``RATE_INTERVAL`` or threshold write and the closing BC0 of an interval
     - a write whose ``pready_o`` is sampled at the closing edge ``c`` or before it applies to
       the interval that opens at ``c + 1``, one sampled at ``c + 1`` or later to the interval
       after it (see Rate counters)
   * - resync while the read timebase is idle at an alignment switch (realignment start ``A``
       from ``B + 7`` to ``K − 3``, see Alignment)
     - the switch is cancelled and the next crossing of the old count is read at once, its
       header beat at ``A + 3`` and its output header at ``s + 41`` (see Read schedule)
   * - bank switch request and the edge at which pending clears
     - a request whose ``pready_o`` is sampled at that edge or later starts a new switch
   * - register read set up at the edge at which the active bank flips
     - ``STATUS``, ``BANK_SWITCH`` and the mirror show the new active bank
   * - ``REJECT_ECAL``, ``REJECT_HCAL`` or ``REJECT_CEILING`` written around a bank switch
     - a write accepted before the request is in the bank that becomes active at the flip. From
       the request until pending clears every write returns PSLVERR and has no effect, so no write
       meets the flip. Each crossing is rejected and counted with the masks and ceilings of its
       own bank, never a mix of the two
   * - timing lane masked mid-orbit
     - from the crossing given for a ``LANE_MASK`` change its rows' out-of-time bits read as zero,
       so nothing in those rows is flagged or rejected, and its missing bit in the link quality
       word is set. The mask counts no late crossing and raises no ``STATUS.realign_needed``,
       although one raised before it stays set until the next alignment. The other lanes and the
       alignment are unaffected
   * - timing lane unmasked mid-orbit
     - its bits are used from the same crossing whenever its frames are on time. Otherwise it is
       missing and counted late (see Timing lanes after reset)
   * - timing lane lost inside a frame
     - the crossing is flagged as a CRC error and the bits that arrived are used, with the words
       not received as zero. Later crossings read the lane as missing and count it late while it
       is unmasked, and its 16th missing crossing raises ``STATUS.realign_needed`` as on any lane
