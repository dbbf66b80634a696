Reference model
===============

The reference model is a transaction-level C model of the whole block, written from the
interface specification. It computes every output frame and readout event bit for bit: tower
calibration with the out-of-time rejection, pileup density, seeds, jets, e/γ, τ, energy sums, sorting, the output framing with
its CRC chain, the 24 tower lanes and 3 timing lanes with their receivers, alignment and read schedule, link status, the latency ring
and the readout events. It also evaluates the jet and e/γ ET in double precision, so you can
measure the residuals of the fixed-point arithmetic, and it contains the seeded scene
generators that feed the testbench.

The sources are in ``dv/model``. The same files build the standalone program and the DPI-C
library of the testbench.

Building
--------

The program needs a C11 compiler and the maths library only.

.. code-block:: sh

   gcc -std=c11 -O2 -Wall -o build/l1c_model dv/model/*.c -lm

For the testbench, compile every file in ``dv/model`` except ``l1c_model_main.c`` into the
simulation, and include ``l1c_model.h`` for the function list. Never build with
``-march=native``.

Running alone
-------------

.. code-block:: sh

   ./build/l1c_model --scene plateau --config cfg/default.cfg --dump --n 8
   ./build/l1c_model --scene jet --eta 12 --phi 5 --et 240 --dump
   ./build/l1c_model --config cfg/reconfig_b.cfg --apb
   ./build/l1c_model --scene oot --config cfg/oot.cfg --seed 11 --n 20000 --study
   ./build/l1c_model --selftest

``--dump`` evaluates the algorithms on the scene's towers and timing bits of each crossing, with
the banked values of the file, and prints the objects, the sums and the four timing counts. It
does not run the lanes. ``--study`` prints the out-of-time study described below.

.. list-table:: Options
   :header-rows: 1
   :widths: 28 72

   * - Option
     - Meaning
   * - ``--scene NAME``
     - Scene, see below (default ``pileup``)
   * - ``--config FILE``
     - Configuration file (default ``cfg/default.cfg``)
   * - ``--seed N``
     - Scene seed (default 1)
   * - ``--n N``
     - Number of crossings to dump (default 4)
   * - ``--eta E --phi P --et V``
     - One object placed by hand, at core indices η 0 to 27 and φ 0 to 17 of the chip, with
       ``V`` the deposited ET in GeV
   * - ``--quadrant Q --side S``
     - Chip region, overriding ``REGION`` of the file
   * - ``--oot-mean PERCENT``
     - Mean of the out-of-time deposits of the ``oot`` scene in percent of the in-time pileup
       (default 100)
   * - ``--reject 0|1``
     - With 0, ``REJECT_ECAL`` and ``REJECT_HCAL`` of the file are replaced by zero in the APB
       list and the dump (default 1)
   * - ``--study``
     - Run the out-of-time study over ``--n`` crossings
   * - ``--apb``
     - Print the APB writes that program the file
   * - ``--selftest``
     - Run the self-tests, which end with a PASS or FAIL line

Object ET in the dump is in 0.5 GeV units. ``double`` is the double-precision ET of the same
object in the same units.

Scenes
------

Every scene is drawn per input crossing from the seed and the crossing's sequence number only,
so any crossing can be drawn again on its own. The generator is splitmix64. The state of
crossing ``seq`` is ``seed ^ (seq × 0xD1B54A32D192ED03)``, advanced once before the first
draw. Uniform numbers take the top 53 bits of a draw, Poisson numbers use the product of
uniforms, and exponential numbers use inversion.

The scenes are drawn on the whole calorimeter (72 φ by 56 η towers), and the chip's 26 × 32
view, halo included, is cut from it for the quadrant and side of ``REGION``. Tower values are
in 0.5 GeV units and each byte is clamped at 255, which saturates it.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Scene
     - Content
   * - ``pileup``
     - Pileup on every tower of the view, plus Poisson(1.5) jets (20 GeV plus an exponential
       of mean 40 GeV, at most 400 GeV), Poisson(0.8) e/γ showers (10 GeV plus mean 20 GeV)
       and Poisson(0.5) τ deposits (15 GeV plus mean 20 GeV)
   * - ``jet``
     - Pileup and 1 + Poisson(1) jets (30 GeV plus mean 60 GeV)
   * - ``egamma``
     - Pileup and 1 + Poisson(1) showers (10 GeV plus mean 25 GeV)
   * - ``tau``
     - Pileup and 1 + Poisson(0.7) τ deposits (15 GeV plus mean 20 GeV)
   * - ``plateau``
     - Equal-tower plateaus without pileup, variant ``seq mod 8``, see below
   * - ``saturated``
     - Every tower of the calorimeter at 0xFFFF
   * - ``dense``
     - Seed lattices that fill whole row groups with e/γ and τ seeds, see below
   * - ``sums``
     - Fixed deposits for the energy sums without pileup, variant ``seq mod 12``, see below
   * - ``ties``
     - Jet plateaus whose members also have equal 9 × 9 sums, on every chip at once, see below
   * - ``oot``
     - ``pileup``, plus the out-of-time pileup of the previous and next crossings with timing
       bits, see below
   * - ``links``, ``readout``, ``reconfig``
     - Same as ``pileup``

Pileup draws a Poisson ECAL value of mean ``0.5 + f`` and a Poisson HCAL value of mean
``0.4 + 1.2 f`` for each tower, where ``f`` is the core η index divided by 27 (0 in the halo
across η = 0). Random objects are centred on rows 2 to 23 and columns 2 to 31 of the view, so
that they reach the halo. Jets are Gaussian deposits over 9 × 9 towers with a width of 0.9 to
1.4 towers, an ECAL fraction of 0.25 to 0.6 and 15 % jitter per tower. An e/γ shower puts 78 %
in its centre, 7 % in each φ neighbour, 2 % in each η neighbour and 0.5 % in each corner, with
up to 4 % HCAL leakage in the centre. A τ deposit puts 70 % in its centre and 22 % in one
neighbour with an ECAL fraction of 0.2 to 0.5, and 1 % HCAL in the other neighbours.

The ``oot`` scene draws the crossing exactly as ``pileup`` draws it, which is its in-time part.
It then adds, to every ECAL and HCAL deposit of the view, two Poisson values for the previous
and the next crossing, each with half the out-of-time mean. With the default mean of 100 % the
out-of-time part of a deposit has the mean of its in-time pileup. These values come from a
generator state of their own (the crossing's state XOR 0x6F6F742070696C65), so the in-time
towers equal those of the ``pileup`` scene with the same seed. A deposit's timing bit is set
when its out-of-time part is larger than its in-time part, and the sum is clamped at 255 as
usual. Every other scene has no timing bits.

With ``--eta``, ``--phi`` and ``--et`` the ``jet``, ``egamma`` and ``tau`` scenes hold that one
object and nothing else, with a fixed shape (jet width 1.1 and ECAL fraction 0.4, e/γ leakage
2 %, τ ECAL fraction 0.35 with the second tower at η + 1). The other scenes add a jet of that
shape on top. The ET given is the deposited total before the towers are rounded to 0.5 GeV,
so a wide jet reads a few GeV lower.

Plateau towers hold 60 ECAL and 6 HCAL units, so every class sees them.

.. list-table:: Plateau variants, in rows and columns of the chip view
   :header-rows: 1
   :widths: 12 88

   * - Variant
     - Towers
   * - 0
     - Rows 21 and 22, columns 12 and 13 (upper core and halo boundary)
   * - 1
     - Rows 3 and 4, columns 20 and 21 (lower core and halo boundary)
   * - 2
     - Rows 10 and 11, columns 3 and 4 (across η = 0)
   * - 3
     - Global φ 71 and 0 at columns 16 and 17 (the quadrant seam where the φ key wraps)
   * - 4
     - Rows 19 and 23 in column 9 (four rows apart across the boundary)
   * - 5
     - Row 12, columns 10 and 15 (separate maxima)
   * - 6
     - (10, 12), (9, 13) and (10, 14) (not a plateau for the 3 × 3 classes)
   * - 7
     - Rows 12 to 14, columns 15 to 17 (inside the core)

A plateau whose highest member lies in the halo gives no seed on this chip, because the
neighbouring chip reports it. Variant 0 therefore shows nothing except on quadrant 3, where the
φ key wraps above row 21, and variant 1 shows nothing on quadrant 0 only.

The ``ties`` scene is drawn for all eight chips in the same crossing, so two neighbouring chips
see the same towers at their common boundary. A structure is a pair of equal towers within four
towers of each other, except for the core variants 4 and 5 below. Its shoulders, two to five lower towers within two of the first
member, are each repeated at the mirror position through the centre of the pair, which makes the
9 × 9 sums of the two members equal. A member holds 24 to 120 ECAL units and up to a sixth of that
in HCAL, and every shoulder tower is at or above ``PILEUP_THR`` of the default file, so ρ is zero.
Structures lie at least five towers apart, so no member's 9 × 9 window reaches another structure. For
every quadrant and side, a crossing holds:

- a pair across the φ edge, on rows 21 and 22 of the chip, which are rows 3 and 4 of the next
  quadrant's chip, at columns 9 to 30, half of the pairs in one column and the others up to four
  columns apart
- a pair across η = 0 (columns 3 and 4, rows 10 to 15, drawn once per quadrant), half of the pairs
  in one row and the others up to three rows apart
- one core structure on rows 10 to 15 and columns 10 to 30, listed below

Every eighth crossing (``seq mod 8`` = 7) holds no plateau. Each chip then has a lone seed of 10
to 14 units whose 9 × 9 sum is below the pileup subtraction, because its own column and the next
hold four towers of (3, 2) units on rows 4, 5, 20 and 21, outside its window. Its ET subtracts
to zero and it is dropped. A second lone seed of 30 to 69 units, five columns away, keeps a
non-zero ET.

.. list-table:: Core structures of the ties scene, members as (row, column) offsets
   :header-rows: 1
   :widths: 12 88

   * - Variant
     - Members
   * - 0, 1, 2
     - (0, 0) and (1, 0), (0, 1), or (1, ±1)
   * - 3
     - (0, 0) and (4, ±4), the corner of the window
   * - 4
     - (0, 0) and (1, ±5), two separate seeds of equal ET, ordered by the tie rule of the sort
   * - 5
     - (0, 0), (2, ±2) and (4, ±4), mirrored through the middle member
   * - 6
     - (0, 0) and (1, 0) on rows 13 to 15, with towers of half the member's ECAL four rows below
       the first member, outside the second member's window, so the lower member has the larger
       9 × 9 sum and still does not seed

A dense row group ``g`` (rows ``3g`` to ``3g + 2``) holds two seeds in every bin of two core
columns, one on row ``3g`` and one on row ``3g + 2``. Along each row the seeds are at least two
columns apart, so every seed is a local maximum for e/γ and τ and a full core group gives 28 of
each. A seed holds 100 to 107 ECAL units. A third of the seeds also put 30 % of their ECAL in
one η neighbour, which fails the shower shape. A vetoed seed holds 150 to 199 units in both
ECAL and HCAL, so it seeds τ and fails H/E for e/γ. Crossing ``seq`` takes variant 3 when
``seq mod 16`` is 15 and variant ``(seq mod 16) mod 3`` otherwise, so runs of 15 crossings
have more than twelve candidates of each class. A full row group is drawn from groups 2 to 6.

.. list-table:: Dense variants
   :header-rows: 1
   :widths: 12 88

   * - Variant
     - Seeds
   * - 0
     - One full row group on pileup, 28 lattice seeds per class
   * - 1
     - Row groups 1, 3, 5 and 7 on pileup, 84 lattice seeds per class in the core
   * - 2
     - Row groups 2, 4 and 6 on pileup with the row ``3g`` seeds vetoed, 84 lattice seeds, of which
       42 pass H/E for e/γ
   * - 3
     - The first five bins of one full row group without pileup, with the row
       ``3g`` seeds vetoed, 10 τ and 5 e/γ candidates

The ``sums`` scene is meant to run with ``dv/tests/cases/sums.cfg``, which sets ``SUM_THR`` to 4,
``HT_THR`` to 25, leaves core columns 5 and 20 out of ``ET_MASK`` and core column 14 out of
``HT_MASK``, and adds half an LSB of ECAL offset to chip column 31 so that ET rounds on a half.
Its towers are given below as (ECAL, HCAL) in 0.5 GeV units at (row, column) of the chip view, so
the signs of MEx and MEy follow from the quadrant. A lone tower of ``x`` units away from other
deposits is a jet of ET ``x``.

.. list-table:: Sums variants
   :header-rows: 1
   :widths: 12 88

   * - Variant
     - Towers
   * - 0
     - None
   * - 1
     - (40, 10) at column 10, on row ``4 + (seq div 12) mod 18``, so every core row is visited
   * - 2
     - (3, 0) at row 8, columns 5 to 14, under ``SUM_THR``, and (2, 2) at columns 16 to 25, exactly
       at it
   * - 3
     - (100, 0) at (12, 9) outside ``ET_MASK``, and (60, 20) at (15, 22)
   * - 4
     - (255, 30) at (13, 16), a saturated tower inside both masks, and (30, 30) at (5, 26)
   * - 5
     - (20, 255) at (6, 24), a saturated tower outside ``ET_MASK`` whose jet is inside ``HT_MASK``,
       and (50, 0) at (17, 12)
   * - 6
     - (255, 0) at (19, 18), a saturated tower inside ``ET_MASK`` whose jet is outside ``HT_MASK``,
       and (35, 15) at (7, 8)
   * - 7
     - Jets of ET 24 at (6, 8) and 25 at (16, 26) around ``HT_THR``, and (40, 0) at (11, 17)
   * - 8
     - ECAL ``a`` at (5, 12) and ``b`` at (17, 20), the first pair from 12 to 200 with
       ``a C[φ_5] + b C[φ_17] ≡ 512 (mod 1024)``, which puts MEx exactly on a half
   * - 9
     - The same for MEy with ``S``
   * - 10
     - (200, 54) on every core tower, the largest sums without saturation
   * - 11
     - (255, 255) on every core tower

No sum can leave its 24 bits on this geometry, as the Energy sums section shows, so the model
does not clamp the sums. When a sum would not fit its field, the model prints an error naming the
sum and its value and exits with status 1, which ends a testbench run without a verdict.

Out-of-time study
-----------------

The study measures what rejection buys on the ``oot`` scene. For each crossing the model
evaluates three sets of towers with the banked values of the file: the in-time towers alone,
which are the truth, and every tower with its timing bits, once with rejection off
(``REJECT_ECAL`` and ``REJECT_HCAL`` zero) and once with the file's rejection settings. Jets and
e/γ candidates above 20 GeV (output ET above 40) are compared. A truth object is matched by the
highest unmatched object of its class within one tower in η and φ, and the excess is the ET of
the matched object minus the truth ET.

.. list-table:: Study columns
   :header-rows: 1
   :widths: 20 80

   * - Column
     - Content
   * - ``truth``
     - Objects of the in-time towers above 20 GeV
   * - ``matched``
     - Truth objects matched
   * - ``extra``
     - Objects above 20 GeV that match no truth object
   * - ``excess GeV``
     - Mean excess of the matched objects
   * - ``residual``
     - Share of the objects above 20 GeV whose output ET is within the larger of 1 LSB and 1 %
       of the double-precision ET, which applies the same rejection
   * - ``worst``
     - Largest of these residuals, in LSB

The run below, 20,000 crossings of seed 11 with ``cfg/oot.cfg`` on quadrant 0, side 0, took
4.6 s on one core. ``make run SCENE=oot N=20000 SEED=11`` prints the same study over the 20,496
crossings that the testbench generates, so its figures differ a little from these.

.. code-block:: text

   class    rejection   truth  matched    extra   excess GeV   residual     worst
   jets     off         28960    28107    51970       34.615    100.00%     0.626
   jets     on          28960    28295    33237       24.877    100.00%     0.619
   e/gamma  off          7526     4784      250        4.009    100.00%     0.000
   e/gamma  on           7526     6887      517        2.611    100.00%     0.000

In this run rejection lowers the jet excess by 9.7 GeV and the e/γ excess by 1.4 GeV, and it
finds 6,887 of the 7,526 in-time e/γ candidates where 4,784 are found without it. These figures
are a measurement, not a target.

Configuration files
-------------------

A configuration file sets register values by name, one per line. Names and indices are those
of the register map. A value is decimal or ``0x`` hexadecimal, ``*`` stands for every index, and
``#`` starts a comment. Registers that a file does not name keep their reset values.

.. code-block:: text

   ORBIT_LENGTH    3564
   WINDOW          0x25        # length 5, pre 2
   CONTROL         1           # readout_enable
   JET_SEED_THR    10
   JET_SCALE[*]    256
   JET_SCALE[27]   384
   CAL_ECAL[*][0]  0x80808080

A file may name the read-write registers, ``CONTROL`` (bit 0 only) and every banked register.
The model refuses an illegal ``WINDOW``, an ``ORBIT_LENGTH`` below 16, ``BUSY_LEVELS`` with a high
level above 32 or a low level not below it, and a value that does not fit its field.

.. list-table:: Files in ``cfg``
   :header-rows: 1
   :widths: 24 76

   * - File
     - Content
   * - ``default.cfg``
     - Every register at its reset value, readout enabled. The timing lanes stay masked
       (``LANE_MASK`` 0x07000000) and rejection is off, so the towers, objects and sums are those
       of a block without timing lanes
   * - ``reconfig_b.cfg``
     - Second set for bank switches: higher thresholds, ECAL gain 1.25, a forward jet scale
       up to 1.5 and narrower masks
   * - ``saturated.cfg``
     - Reset values with ``EG_HOE`` at 255, so a saturated e/γ candidate passes H/E
   * - ``oot.cfg``
     - Reset values with the timing lanes unmasked (``LANE_MASK`` 0) and rejection enabled on
       every column for ECAL and HCAL, with both ceilings at raw 16

The model turns a file into a list of APB writes in this order: the read-write registers, every
banked register (these reach the shadow bank), a ``BANK_SWITCH`` request and ``CONTROL``.
Because both banks reset to the same values, the banked values of the file are used from the
first crossing 0 read after the request, and the model follows that switch exactly. A second
file for a bank switch under traffic gives only the banked writes and the request.

Testbench interface
-------------------

``dv/model/l1c_model.h`` lists the DPI-C functions with their units and call order. The
testbench reports what it did at the ports (lane frames as the PHY sent them, APB writes,
resyncs, counter resets and L1 accepts, each with its edge), and fetches the expected output
frames and readout events in order, which it compares word by word. Every edge that the
testbench passes is one of its own clock counts, and the model never looks at the design.

The model predicts every counter, each 16 bits wide and holding at 0xFFFF, and the read data
of ``STATUS``, ``ORBIT_COUNT``, ``EVENT_COUNT`` and ``CROSSING``. The testbench reports each
fast-command strobe to the model before its effects, and the model decodes it as the block does:
the phase and its relearn, single error correction, the local crossing counter, the orbit counter
and the BC0 check. The testbench's own decoder runs beside it and is compared with it after
every strobe. The testbench decides which accepts are refused before the first BC0, during a phase
error and while readout is disabled, and passes that decision with each accept. It takes
``CONTROL.readout_enable`` as it stands after the edge after the strobe, so a ``CONTROL`` write
still in flight counts when its ``pready_o``, three edges after its setup edge, falls at that
edge. ``STATUS.busy`` is ``busy_o`` as sampled at the setup edge of the read, which the
testbench gives.

``STATUS.aligned`` and ``STATUS.realign_needed`` are bits 48 and 49 of the link quality word of
the last crossing whose link status has left the receiver, which happens at the next crossing's
read beat. ``STATUS.resync_active`` is set at the resync's start edge, one edge before the start
of its realignment. It clears once the link status of crossing ``k`` of an alignment that started
after that edge has set ``STATUS.aligned``, at the first edge with ``STATUS.aligned`` set and no
event pending, counting the events fetched at that edge. Crossing ``k`` of an alignment that
started earlier, as when a realignment from ``K − 2`` on keeps its switch, does not end the
resync. A dropped accept is not pending. The model refuses an accept whose strobe is at the start edge or later and
before the end, and takes one at the end edge, so the testbench reports the sink handshakes and
the APB write that ends at an edge (``l1c_model_apb_ending``) before the strobe of that edge.
The start edge of a ``CONTROL.resync`` write is the edge at which its ``pready_o`` is sampled,
so an accept strobed at that edge is refused and one strobed at the edge before is taken,
unless the same write clears ``CONTROL.readout_enable``.

The model places each window from the latest record at the accept as the Accept windows section
gives, with every crossing number reduced modulo ``ORBIT_LENGTH`` at the accept. A latest record
read before the first alignment carries the free-running count, which can be at or above that
length, so its number is reduced too, and the records of the window must hold the reduced
crossing numbers that the window expects.

The model copies the kept events one at a time, in accept order, as the Copy timing section
gives. It computes every edge of the copy from three kinds of edge that the testbench reports:
the strobe of each accept, the edge at which word 9 of each frame is sent (which writes the
record), and the edge at which the last beat of each event is taken, at which the testbench
fetches the event. The copy of an event starts at the first edge ``P`` that is at least 13 edges
after its accept, at least two edges after the copy edge of the event before it, and after the
edge at which the last beat of the event 16 places earlier was taken. It then takes one read
edge per crossing from ``P + 2`` on, skipping the edge after each record write and, for a
window that lies ahead, every edge up to the one after the write of its last crossing. The last
read edge is the copy edge ``G``. The scoreboard fails an event whose header beat first appears
before ``G + 4``, or that the model has not finished copying when its last beat is taken.

The model also keeps the rate counters and answers reads of ``RATE_INTERVAL``, the three
thresholds, ``RATE_STATUS``, ``RATE_JET``, ``RATE_EGAMMA``, ``RATE_TAU``, ``RATE_L1A``,
``RATE_EVENTS``, ``RATE_REJECT_ECAL`` and ``RATE_REJECT_HCAL`` at their setup edge. Every decoded BC0 ends an orbit, and the interval when it has
its length. A frame counts at the edge at which its word 9 is sent, an accept at its strobe and an
event at the edge at which its last beat is taken, and the counts of the closing edge belong to
the closing interval. The results and ``RATE_STATUS`` take the closed interval at the fourth edge
after the closing edge. A ``RATE_INTERVAL`` or threshold write, reported with
``l1c_model_rate_write`` at the edge of its ``pready_o``, applies from the interval that opens
after the first closing edge at or after that edge, so one at the closing edge itself still
reaches the next interval. ``RATE_DROPPED`` and ``RATE_BUSY`` are left to the testbench.

An accept is dropped at the third edge after its strobe when 32 kept events before it have not
started their copies by the second edge after it, and the drop is counted in ``CNT_DROPPED`` at
that edge. The model decides every drop this way, whether or not ``busy_o`` was set at the accept,
and the scoreboard fails the run when the block skips an accept that the model kept or sends one
that the model dropped.

The model also counts the pending events for the busy levels. An event is pending from the third
edge after its accept up to the edge before the one at which its last beat is taken, and a
dropped accept is never pending. The model keeps the ``BUSY_LEVELS`` hysteresis state of every
edge, and ``busy_o`` at edge ``e`` shows the state of edge ``e − 2``. ``readout_busy_levels``
also counts the edges it checked at each level case.

A crossing record is the latest in the ring from the edge at which word 9 of its frame is sent,
as the Latency ring section gives, and an accept at that edge sees it. The model judges the form
of each event from its copy edge:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Window
     - Form
   * - No record in the ring at the accept, a crossing never written, or a crossing that holds
       another crossing number
     - without data, counted in ``CNT_NODATA`` at the fetch
   * - First crossing overwritten at or before the copy edge, which includes a window 512 or more
       serials behind at its accept
     - without data, counted likewise
   * - Every other window
     - with data

The model keeps the records of the last 65,536 crossings, so it checks each pending window's
records and notes its first overwrite as the records are written, and a window can wait any
number of crossings. The ``readout_overwrite_sides`` test places the copy edge one edge before
the overwrite and on it.

The model also gives the part of busy that the ring lifetime sets, for every kept event whose
ring held a record at its accept and whatever its place in the queue. Such an event sets
``busy_o`` from the later of the fourteenth edge after its strobe and the fourth edge after the
record that puts its first crossing 384 serials behind is written, through the third edge after
its copy edge.

The model predicts ``busy_o`` on every edge from the release of reset as the OR of every cause
at its own edges, as the Busy and drops section gives them. Besides the levels and the ring
lifetime, it keeps for each cause of the control unit the spans of edges over which the cause
holds, taken as the state stands after each edge:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Cause held after edge ``x``
     - ``busy_o`` set from
     - ``busy_o`` set through
   * - reset (``rst_ni`` low)
     - ``x + 1``
     - ``x + 1``, so ``R0``
   * - ``CONTROL.readout_enable`` clear
     - ``x + 2``
     - ``x + 3``
   * - ``STATUS.resync_active`` set
     - ``x + 3``
     - ``x + 3``
   * - ``STATUS.fc_phase_error`` set
     - ``x + 3``
     - ``x + 3``
   * - ``STATUS.bc0_seen`` clear
     - ``x + 3``
     - ``x + 3``

The testbench calls the model once on every edge, after every other report and read of that
edge, because the model takes the causes as they stand at the end of the edge. The model then
judges the end of a resync at that edge, leaving out its accepts, as a ``STATUS`` read does.
The answer is a set of bits, one per cause, and the testbench requires ``busy_o`` to be set
exactly when one of them is set, in every top-level test. Busy in reset is checked apart from
the model, because the model starts at ``R0``.

On request the model fills word 9 of lanes 16 to 23 and of lane 26, which would carry row 26,
with a non-zero pattern. The header CRC covers it and the towers and timing bits of row 26 still
read as zero.

Timing lane ``24 + t`` carries row ``3g + t`` of the scene's timing bits in payload word
``g + 1``, ECAL in bit ``2c`` and HCAL in bit ``2c + 1`` of column ``c``. The testbench sends and
reports it like a tower lane, with lane ids 24 to 26. The model reads a masked, missing, late or
unaligned timing lane as zero bits and sets its missing bit (``51 + 2t``) in the link quality
word, and it uses the bits that arrived when it sets the CRC error bit (``52 + 2t``). The lane
counters, ``LANE_MASK`` and the alignment cover all 27 lanes, and ``LANE_MASK`` resets to
0x07000000. Each frame carries its four timing counts in record words 22 and 23, which
``l1c_model_frame_timing`` also returns, and ``RATE_REJECT_ECAL`` and ``RATE_REJECT_HCAL`` add
the rejected counts of every frame at the edge at which its word 9 is sent. The event header's
CRC flag is set by a CRC error on any of the 27 lanes.

The testbench passes ``+OOT_MEAN`` and ``+REJECT`` to ``l1c_model_oot_knobs`` after
``l1c_model_init`` and before it takes the APB list. The model keeps the out-of-time study of
every crossing it makes in the ``oot`` scene, which ``l1c_model_study`` returns and
``l1c_model_study_print`` prints in the table above.

The testbench reports the events of one edge in a fixed order. The APB write that ends at the
edge comes first as a notice, so that the alignment of that edge takes a ``LANE_MASK`` or lock
timeout it writes, then the lane words and sink handshakes of the edge, the fast-command strobe,
and the APB transfer last. A write
is reported at the edge at which ``pready_o`` is sampled and takes effect after every count of
that edge, because a write in the cycle of a count clears the counter. A read is reported at
the edge at which its setup phase is sampled, where it takes its value, so it sees every count
up to and including that edge, as the specification gives for every register. The alignment
takes ``LANE_MASK`` and ``LOCK_CONFIG.timeout`` as written up to that edge before it looks at the
lane words of the edge, and a state-dependent write error (a banked write while a switch is
pending) is judged at the setup edge, three edges before ``pready_o``. A strobe one edge after a
transfer therefore always reaches the model after it, and the ``counters_strobe_edges`` and
``timebase_read_edges`` tests place reads and clears one edge before, on and after a strobe.

A realignment starts at ``R0`` after reset, two edges after a resync strobe and one edge after
the ``pready_o`` of a ``CONTROL.resync`` write, and the model follows the Alignment section from
there: the end of the lock wait, the quiet rule, the window, the read beats that keep the
previous alignment's reading, a window dropped by a realignment that starts as it closes, a
cancelled switch, and the edge at which a new orbit length is taken. A cancelled switch reads the
old count's last crossing, the last whose read beat is at ``w0 + 18`` or earlier, at its own beat
even when the realignment starts one edge before it, and the next one at the later of ten edges
after it and three edges after the start. A strobe at that edge
wraps at the value that an ``ORBIT_LENGTH`` write ending at the same edge leaves. The bank flips at the first crossing 0 whose read beat is at least three edges after the
request's ``pready_o``. In the same way a crossing is read with the ``LANE_MASK`` of the last write
whose ``pready_o`` is at least three edges before its read beat, as the Link status section gives.

Where the specification leaves an edge open, the model fixes it as below. Stimulus should
stay a few edges clear of each of these points.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Point
     - Model choice
   * - Record in the ring
     - From the edge at which word 9 of its frame is sent (output header edge + 9), and an
       accept at that edge sees it

Self-tests
----------

``./build/l1c_model --selftest`` runs the checks below with the file given by ``--config``
(``cfg/default.cfg`` by default) and exits non-zero on any failure.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Group
     - Checks
   * - codes
     - CRC-32/BZIP2 check value 0xFC891918, Hamming (8,4) round trip, correction of every
       single error and detection of every double error, cos and sin table values
   * - saturated
     - With every tower saturated and all eight chips evaluated, exactly one seed of each
       class, at quadrant 3, side 1, row 21, column 31, with ET 0xFFF and saturated sums
   * - sum fields
     - A sum at either end of its field is packed, and one past either end is refused with an
       error, which a real evaluation turns into a stop
   * - plateaus
     - Every plateau variant on five regions, all eight chips: the chip seeds equal a seed search
       written directly on the global grid, each plateau gives one seed per class at its highest
       member, and no two jet seeds are within four towers
   * - ties
     - 64 crossings of the ``ties`` scene on all eight chips: the chip seeds equal the global
       seed search, no two jet seeds are within four towers, and each subtraction crossing drops
       one jet of ET 0 and keeps one on every chip
   * - tie-break
     - Equal-ET objects sorted by smaller φ, then smaller η, and a jet of output ET 0 (scale 0)
       dropped while its seed stays
   * - residuals
     - 2,000 pileup crossings: jets and e/γ above 20 GeV within the larger of 1 LSB or 1 % of the
       double-precision ET, no two jet seeds in one 5 × 5 block
   * - pipeline
     - Ideal tower lanes with up to 16 cycles of skew and the timing lanes masked, through the
       DPI functions: latency of 32 after
       the latest lane, consecutive crossings, link status and counters for a dropped lane, a
       flipped bit and a cut frame, objects equal to a direct evaluation, and one readout event
   * - alignment and readout
     - Frames before alignment, the output CRC chain, the quiet rule, the idle gap at each
       alignment, realign needed, lane masking, APB error responses, and no-data, behind, ahead
       events, and no drop of a busy accept with two events pending. From the fourth edge after the start of a realignment to the
       first crossing of the new schedule every frame has aligned clear, all lanes missing, no
       objects and zero sums, the frames read before it and from that crossing on are aligned,
       and no late crossing is counted
   * - cancelled switch
     - A resync four edges after a window closes, while the free-running schedule still reads its
       last crossing, keeps the free-running crossing count and slots. A resync whose realignment
       starts in the idle gap before the new schedule keeps the count, and the next crossing is
       read three edges after the start. A ``CONTROL.resync`` whose realignment starts at
       ``w0 + 17``, one edge before the free-running schedule's last read beat, keeps the slots
       and reads that crossing at its beat. In each case the next window aligns the block with
       the lanes' crossing numbers
   * - resync on a kept switch
     - A resync whose realignment starts at ``K − 2`` of the switch after reset keeps that switch,
       and ``STATUS.aligned`` sets with its crossing ``k`` while ``STATUS.resync_active`` stays set.
       The resync ends, and ``STATUS.resync_active`` reads clear, at the edge at which the link
       status of crossing ``k`` of the next alignment leaves the receiver
   * - copy forms
     - On a 1,000-crossing orbit, an event whose header beat shows before any overwrite goes
       with data, so does one whose first record is overwritten after its copy edge and before
       its header beat, and one whose window is 600 serials behind at its accept goes without
       data, with ``CNT_NODATA`` counting it. Busy from the ring lifetime is set for that window
       from the fourteenth edge after its accept through the third edge after its copy edge, and
       clear on the edges around it
   * - full derandomizer
     - Seventeen accepts into a stalled sink: the last beat of the first event is taken eight
       edges before the first crossing of the 17th window is overwritten, so that its copy starts
       at the next edge and its last read is one edge before the overwrite, and the event goes
       with data. With the last beat one edge later the last read falls on the overwrite and the
       event goes without data. The first two events go with data
   * - full descriptor queue
     - Forty-eight accepts into a stalled sink, then a 49th and a 50th ten edges apart. With the
       last beat of the first event taken one edge after the 49th accept, the 49th is kept and the
       50th is dropped and counted at its third edge. With the last beat two edges after it, the
       49th is dropped at its third edge and the 50th is kept. Every other event comes out with
       data and the drop is skipped once
   * - younger window
     - A one-crossing window 15 crossings ahead is read at the second edge after its record is
       written, the next accept's window is 400 serials behind and its copy starts two edges
       after that copy edge. Busy from the ring lifetime is set for the younger window alone
       from the fourteenth edge after its strobe through the third edge after its copy edge, and
       both events go with data
   * - counters
     - ``CNT_REFUSED`` and ``LANE_HEADER`` hold at 0xFFFF past 65,535 events, and a write of any
       data clears only the counter written
   * - rate settings
     - With a BC0 every 50 edges, a ``RATE_INTERVAL`` of 3 written at a closing edge gives the
       next interval three orbits, one of 2 written one edge after a closing edge waits for the
       interval after it, ``RATE_STATUS`` changes at the fourth edge after each close, and an
       accept at a closing edge counts in the closing interval
   * - rejection
     - Hand-built towers: a deposit at its ceiling is rejected and one above it kept, a column
       left out of the mask and a deposit without its bit are kept, ECAL and HCAL are decided
       apart, raw 255 and a clamped deposit are never rejected while raw 254 is, the halo is not
       counted, and ρ of a column in which rejection moves towers across ``PILEUP_THR`` equals
       the formula
   * - out-of-time scene
     - The in-time towers of ``oot`` equal ``pileup`` of the same seed, every timing bit follows
       its rule, a mean of 0 gives ``pileup`` without bits, and over 2,000 crossings the residual
       target holds with rejection on and off and rejection lowers the mean excess of jets and e/γ
   * - timing registers
     - ``LANE_MASK`` resets to 0x07000000 and holds 27 bits, ``VERSION`` reads 0x00010100, the
       rejection registers reset with their mirrors and are written to the shadow bank, the lane
       counters end at 0x02AC, the two rejection rates are predicted, and ``--reject 0`` writes
       zero rejection masks
   * - timing lanes
     - 27 lanes with up to 16 cycles of skew through the DPI functions, once with ``oot.cfg``
       and once with the file given. Unmasked, the timing lane words follow their layout, a
       dropped and a flipped timing lane set bits 53, 54 and 56 and their counters, and the
       objects, sums and counts equal a direct evaluation with the bits that arrived. Masked,
       the lanes show as missing and give no bits and no counts. The rejection rates equal the
       sum of record word 23 over the interval, an event's beat 5 carries the counts of its
       records, a timing lane CRC error sets the event's CRC flag, and ``l1c_model_study``
       equals a direct study of the crossings made
   * - row 26
     - Word 9 of lane 26 is zero, and filled on request like that of lanes 16 to 23
