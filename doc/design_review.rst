Design review
=============

The plan of the block was reviewed before design work by working concrete cases through it, and
only faults that could be shown were kept. A second reading of
the plan against the requirements added cases 11 to 14. Case 15 records edges of the
specification that were moved after the design was built, cases 16 to 21 and 23 readout faults
found after it was built, and case 22 a rule of the specification that the block never
followed. The tower timing change (timing lanes and out-of-time rejection) was reviewed in the
same way before its design work, against the requirements, the plan and the specification. Its
findings are cases T1 to T3. The table keeps
each failing case, its
severity, the fix, and the test or run that covers it. Test names are ``make`` targets or test
names in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - ρ of a crossing is read by isolation about 15 cycles after it is produced, and the sums
       leave in words 7 and 8, so single result registers hand every isolation flag and sum
       word the next crossing's value in any pileup scene.
     - data corruption
     - Per-crossing results consumed later than ten cycles sit in small stores indexed by the
       crossing serial and are read with the consumer's own tag. Every store has a serial-match
       assertion.
     - The serial-match assertions of the jet finder's ρ store, the merge sorters' ρ stores, the
       energy sums' tower store, which the jets of HT read, and the framer's five input stores, on
       for every read in every top-level test, with ρ different on every crossing in
       ``pileup_short``. The energy sums store alone may miss a read before its first write after
       reset.
       ``pileup_iso`` compares every e/γ and τ isolation flag with the model and with the
       testbench's own evaluation, and fails unless some flags would flip with the ρ of the
       previous or next crossing. The ``sums_q*`` tests and every pileup test compare words 7
       and 8 of every crossing with the model, and HT changes from crossing to crossing there.
   * - 2
     - With every tower saturated, each core site has an equal tower in its strict half, so no
       chip reports any object. Three equal towers at (10,12), (9,13) and (10,14) gave two
       e/γ seeds under a per-window plateau rule.
     - missed requirement
     - The comparison uses global φ 0 to 71 without wrap and global η, which makes the order
       total. A plateau is a set of equal towers pairwise within the comparison radius.
     - ``saturated`` and ``saturated_q3s1`` (one jet of 0xFFF on the quadrant 3, η side 1 chip and
       none elsewhere), ``saturated_q0s1`` to ``saturated_q3s0`` on the other six chip positions,
       ``plateau``, the ``ties`` tests (equal 9 × 9 sums across the φ edge, across η = 0 and in
       the core), the model self-test over all eight chips, and the window unit test with
       plateaus at the core and halo boundary, the quadrant seam and across η = 0.
   * - 3
     - Empty slots keyed (0, 0, 0) sort ahead of a jet whose subtracted ET rounds to zero.
     - model mismatch
     - The valid bit is the top of every sort key and an object with ET 0 is not sent.
     - ``pileup_short`` and the jet sorter unit test (empty slots and valid slots with ET 0).
       For e/γ and τ, ``dense`` (five e/γ candidates behind five higher seeds vetoed by H/E, ten
       τ candidates), ``egamma_single``, ``tau_single`` and ``plateau``, with zero words after
       the last object checked in every frame. The ``ties`` tests subtract seeds to ET 0 on
       every chip.
   * - 4
     - The ρ reciprocal multiply was 22 by 26 bits in the cycle after the last accumulate.
     - timing risk
     - The pileup threshold is 8 bits and ρ keeps nine fraction bits, so the multiply is 20 by
       23 bits. The first synthesis reports this path.
     - ``make synth DESIGN=l1c_pileup``: the ρ multiply stage has +711 ps of slack at the slow
       corner.
   * - 5
     - The merge sorter had a latency of 9 in one table and 10 in another, which would misplace
       e/γ and τ words in the frame.
     - minor
     - One latency table in the specification. The framer reads every result from a store by
       serial at its own fixed slot.
     - The latency check on every crossing of every top-level test (32 cycles). For e/γ and τ,
       ``dense`` and ``pileup_iso`` compare the objects of every crossing with the model and with
       the testbench's evaluation of that crossing's towers, which names the crossing a
       misplaced list belongs to.
   * - 6
     - A lane lost after payload word 5 of a crossing passed that frame as good.
     - data corruption
     - A crossing is flagged as a CRC error (unverified) when header ``n + 1`` is missing or
       bad, or a payload word was not received.
     - ``links`` (lane 7 cut inside a frame) and the link receiver unit test (lane lost after
       payload word 4, link quality and counters).
   * - 7
     - Resync flushed events already accepted.
     - missed requirement
     - Resync raises busy, refuses further accepts and drains every accepted event.
     - The readout unit test (resync in mid-burst), ``commands`` (resync under traffic at the
       top) and ``resync_queued`` (three resyncs with accepted events still queued and one event
       half sent, every one sent with data).
   * - 8
     - The latest lane at 16 cycles of skew locks just after the lock timeout and stays late
       with no counter moving, or alignment waits forever for a lane whose crossing numbers
       never read zero.
     - missed requirement, hang
     - Alignment uses a 16-cycle window from the first crossing-zero header, flags and counts
       lanes outside it, counts late crossings per lane and sets realign-needed.
     - The link receiver unit test (lane locking after the window, lane with wrong crossing
       numbers) and ``links`` at 16 cycles of skew.
   * - 9
     - After a restart of the fast-command source on a new phase, every command was ignored
       until a chip reset.
     - hang
     - The phase is learned again after a programmed number of strobes on one new phase, with
       a status flag and busy meanwhile. Resync can also be requested through APB.
     - The control unit test (phase change under traffic and relearn), ``commands`` and
       ``busy_causes`` (a phase glitch and a phase change relearned without BC0, with ``busy_o``
       compared with the model on every edge).
   * - 10
     - Writing the orbit length while running made the read timebase run past the new length.
     - missed requirement
     - The orbit length is written only while readout is disabled, takes effect at the next
       alignment, and every wrap test is greater-or-equal.
     - The control unit test (``ORBIT_LENGTH`` write while readout is enabled returns PSLVERR,
       and the local orbit changes length only when an alignment completes) and
       ``reconfig_orbit200`` (length 200 written after reset, in effect from the first
       alignment) and ``orbit_change`` (length 200 changed to 250 with readout disabled, then a
       resync).
   * - 11
     - A resync at a fixed orbit position starts the search between early and late
       crossing-zero headers that are within 16 cycles of each other. The window opens on a
       late lane and the early lanes fall outside it, so half the towers are lost until the
       next resync.
     - data loss
     - The window opens only on a crossing-zero header that follows at least 16 cycles of
       searching without one. Otherwise the search waits for the next orbit.
     - The link receiver unit test (crossing-zero headers at cycles 0 and 16 with the search
       starting at cycle 6, all lanes aligned one orbit later, and exactly 15 and 16 quiet
       cycles).
   * - 12
     - After reset or a relearned fast-command phase, the local crossing counter is wrong until
       the next BC0, so an accept reads another crossing whose integrity bits still match.
     - data corruption
     - Until the first BC0 after reset or a relearn, busy stays raised and accepts are refused
       and counted.
     - The control unit test (accepts refused before the first BC0 and after a relearn),
       ``commands`` (an accept before the first BC0) and ``busy_causes`` (busy held until the
       first BC0 and through a relearn's wait for BC0, compared with the model on every edge).
   * - 13
     - Three bursts of eight accepts starting within 39 crossings of each other raise busy at
       a derandomizer watermark of 12, under the specification's own accept model, in about
       one run in three.
     - missed target
     - Accepted windows wait in a 32-entry descriptor queue while their records remain in the
       ring. Busy counts every pending event with levels 32 and 24, and also rises when the
       oldest uncopied window nears the end of its ring lifetime. Drops happen only on a full
       queue.
     - The readout unit test (three bursts starting at crossings 0, 13 and 26 must pile up at
       least 12 pending events with busy never raised, and reach 14 with seed 1 with or without
       coverage counters, and the accept model over 20,000 crossings with busy never raised, both
       checked at the full geometry) and ``readout``.
   * - 14
     - A lane that drops valid after payload word 4 leaves buffer slots holding towers of an
       older crossing, which enter the pipeline six rows from their position.
     - data corruption
     - The elastic buffer keeps a valid bit per word and is written every cycle, so a payload
       word that was not received reads as zero towers.
     - The link receiver unit test (lane lost after payload word 4, its words read as zero towers).
   * - 15
     - The specification cleared ``aligned`` from the start of a realignment until its window
       closed, and gave neither edge at the ports. The read timebase sets ``aligned`` only with
       the first crossing of the new alignment, so a crossing of the old schedule read just
       after the window closed had two readings. The lock wait ended two edges later in the
       receiver than in the C model, and the local crossing counter took a written orbit length
       up to twelve edges after the read timebase.
     - model mismatch
     - A realignment starts at a given edge after the resync strobe, the ``CONTROL`` write or
       reset. The crossings whose header beat leaves the receiver four edges after it or later
       have ``aligned`` clear, up to the first crossing of the new alignment. The lock wait ends
       at the header that locks the last unmasked lane, or ten edges per timeout crossing after
       the start, and that edge is the first of the search. Both timebases take the orbit length
       at one edge, ten edges after the first aligned header beat.
     - The link receiver unit test (the lock wait ending 16 and 15 edges before a crossing-zero
       header on a 16-crossing orbit, by lock, by timeout and with a timeout of 0, an orbit
       length written on the edge at which both timebases take it and one edge later, and
       realignments from the window's last edge to the first aligned crossing). At the top,
       ``lock_wait_zero16`` and ``lock_wait_zero15`` place the first crossing zero 16 and 15
       edges after the end of the lock wait, ``resync_status_edges`` reads ``STATUS`` set up one
       edge before, at and after the edge at which ``STATUS.aligned`` sets, and ``restart_align``,
       ``cancel_switch`` and ``cancel_switch_idle`` start realignments inside a window, just
       before one opens, and between its close and the first crossing of the new schedule, each
       compared with the model. ``lock_wait_edges16`` and ``lock_wait_edges`` place the first
       crossing zero 12 to 20 edges after each way the lock wait ends, ``resync_start_edges``
       starts realignments so that read beats fall three and four edges after the start, and
       ``orbit_take_edges`` writes ``ORBIT_LENGTH`` at the take edge and one edge after it.
   * - 16
     - A window that waits in the descriptor queue for 65,536 crossings or more, because the
       sink stalls, finds in the ring a record written 128 × 512 serials later with the same
       16-bit serial. When the orbit length divides 65,536 (16, 256 or 4,096 crossings) the
       crossing number matches too, and the event is sent with the frames of other crossings.
       Busy from the ring lifetime also fell after 32,768 crossings of waiting, because the
       distance to the latest record wraps.
     - data corruption
     - Every queued descriptor and the copy engine's working event keep a sticky flag. It is set
       when the ring writes the serial 512 after the window's first serial, or at the push when
       the first record is already overwritten. A window with the flag set is sent without data,
       and the flag of the oldest uncopied window also holds busy.
     - The readout unit test (the sink stalled for 65,636 crossings on a 256-crossing orbit, the
       windows left in the queue sent without data by the testbench's own rule, at least four of
       them, and busy held from the third edge after the first queued window is 384 serials
       behind to the end of the stall), at both geometries. At the top, ``readout_overwrite_wrap``
       releases the sink 65,060 crossings after the last overwrite on a 1,024-crossing orbit, and
       every waiting window must be sent without data.
   * - 17
     - The copy engine wrapped the expected crossing number of each record at the live
       ``ORBIT_LENGTH``. With the sink stalled, a window on crossings 1000 to 1004 accepted,
       readout disabled and ``ORBIT_LENGTH`` written to 200, the second record was expected at
       crossing 0 and the event was sent without data.
     - data loss
     - The orbit length at the accept travels with the event, and the copy wraps at it. The
       Accept windows section states which length is used and that you must resync before
       enabling the readout again.
     - The readout unit test (orbit length and region changed while a window waits behind a
       full derandomizer), at both geometries, and ``pending_orbit`` at the top (``ORBIT_LENGTH``
       written from 3564 to 200 while windows on crossings 1000 to 1019 wait, each sent with
       data).
   * - 18
     - The quadrant and η side of the event header were taken from ``REGION`` when the header
       beat was loaded, so a ``REGION`` write with events pending changed their headers.
     - data corruption
     - The three bits are taken at the accept and kept with the event.
     - The readout unit test (the same case as 17, every header compared with the bits at its
       accept), at both geometries, and ``pending_region`` at the top (18 events accepted on
       quadrant 1, η side 1 wait while ``REGION`` is written, and every header must carry the
       region of its accept).
   * - 19
     - Busy from the ring lifetime for a window already 384 serials behind at its accept reached
       ``busy_o`` at the sixteenth edge after the strobe, not the fourteenth, because the guard
       saw the window only once it left the accept pipeline for the queue.
     - missed requirement
     - The accept pipeline compares its last two stages with the latest record and raises the
       same lifetime busy until the queue's guard takes over. The edges after the record are
       unchanged.
     - The readout unit test (a window 400 serials behind accepted with the derandomizer full,
       busy checked from the tenth edge after the accept reaches the readout), at both
       geometries, and ``pending_busy_edge`` at the top (``busy_o`` set from the fourteenth edge
       after the strobe on every edge at which the model requires it).
   * - 20
     - A window that waited about 40,000 crossings behind a stalled sink read as ahead when it
       was popped, because its distance to the latest record wraps at 32,768. The copy engine
       then waited about 25,500 more crossings before sending it without data, holding busy and
       every later event.
     - loss of service
     - An overwritten window is copied at once, whatever its distance reads.
     - The readout unit test (the sink stalled for 40,000 crossings, drained within 1,000
       crossings of its release), at both geometries, and ``pending_long_stall`` at the top (the
       same stall with 20 events pending, every header beat within 1,000 edges of the beat
       before it after the release).
   * - 21
     - An accept taken before the first ring record after reset counted from a latest record of
       serial 0 and crossing 0. An accept at crossing 5 with a latency of 0 and a window of one
       was taken as five crossings ahead and later sent with data.
     - missed requirement
     - Such an accept is marked at the accept and sent without data, and the lifetime guard
       ignores it. The Copy timing section states the rule.
     - The readout unit test (that accept, with the record source started afterwards), at both
       geometries, the ``accept_before_first_record`` cover point, and ``pending_first_record``
       at the top (six accepts straddling the first record, those taken before it sent without
       data and the later ones with data).
   * - 22
     - A realignment that started at ``w0 + 17`` while the old schedule's last crossing had its
       header beat at ``w0 + 18`` was specified to read the next old crossing at ``A + 3``,
       ``w0 + 20``, because the Alignment section took the last crossing as the one at or before
       ``A``. The block reads the crossing at ``w0 + 18`` in full, as the Read schedule section
       states, and the next one at ``w0 + 28``. The C model followed the Alignment text and
       expected every later frame two edges late.
     - model mismatch
     - The Alignment section takes the last old crossing as the last one whose header beat
       leaves at ``w0 + 18`` or earlier, at most ``A + 1``, and gives the edges of the cancel for
       every start from ``w0 + 17`` to ``K − 3``. The block is unchanged.
     - ``switch_gap_edges`` (every start from ``w0 + 17`` to one edge after the first new read
       beat, with the last old read beat at each edge from ``w0 + 9`` to ``w0 + 18``), the model
       self-test (cancelled switch) and the ``switch_cancelled_before_last_old_beat`` cover
       point.
   * - 23
     - Busy from the ring lifetime watched only the oldest event not yet copied. A window
       accepted 400 serials behind, while the older event in the copy engine waited for a window
       15 crossings ahead, held busy for two edges of the accept pipeline and then let it fall
       until the older window arrived, so the later window could be overwritten before its copy
       with ``busy_o`` clear.
     - missed requirement
     - The descriptor queue keeps a sticky lifetime flag for every queued window, set at the push
       when the window is already 384 serials behind or when the latest record reaches that
       distance, and any flag holds busy. The Busy and drops section gives the edges.
     - The readout unit test (that case, and its own copy of the schedule comparing ``busy`` on
       every edge of the test), at both geometries, and ``pending_busy_younger`` at the top
       (``busy_o`` equal to the model on every edge, so it must rise when a younger window
       reaches 384 serials behind while the older one waiting is still short of it).
   * - T1
     - The timing links are not running and rejection is off, as at reset, with the timing
       lanes unmasked. Every reset and resync waits the whole lock timeout for lanes 24 to 26
       and can miss the next crossing zero. Afterwards the three lanes are late on every
       crossing, so their late counters saturate, ``CNT_ALIGNMENT`` grows by three at every
       alignment, and realign needed stays set in every frame, which hides a real request from
       a tower lane.
     - missed requirement
     - ``LANE_MASK`` resets to 0x07000000, with the timing lanes masked, and software unmasks
       them and resyncs once their links run. A masked timing lane shows as missing in the link
       quality word like any masked lane. Zero there would have kept the reset frame of a block
       without timing lanes, but one rule for every lane was kept.
     - Every top-level test that does not unmask the timing lanes, with ``LANE_MASK`` at its
       reset value and the counters, ``STATUS`` and the link quality word compared with the
       model. ``timing_join`` unmasks the timing lanes, at 16 edges of skew, once traffic runs
       and aligns them on a resync. ``timing_join_late`` does the same with the tower lanes at
       no skew, so that the timing lanes arrive the full 16 edges behind them.
   * - T2
     - The spy buffer of 640 × 1536 bits in 18 macros has no room for the timing lanes. With
       27 lanes of 64 bits a beat is 1728 bits, 6.75 macros wide, and the spare rows cannot take
       the timing words, because they share a write cycle with the bottom macro row.
     - minor
     - The buffer is 640 × 1728 bits in 21 macros, and ``SPY_ADDR`` takes lanes 0 to 26.
     - ``l1c_spy`` and ``spy_timing``, which captures timing lane words and reads them back up to
       lane 26, the last lane address.
   * - T3
     - An ECAL deposit of raw 20 is rejected and the HCAL deposit of raw 40 kept, so ``T`` is
       5,120, above the default pileup threshold of 768. The plan counted the tower in ``n``,
       the rule of the specification left it out, and ρ differed (``S / 17`` against
       ``S / 18``).
     - model mismatch
     - The pileup rule is stated once, in the Pileup density section. A core tower takes part
       when its ``T`` after rejection is below the threshold.
     - ``oot_rho``, out-of-time pileup with ``PILEUP_THR`` of 10 and both ceilings at 32, so
       that rejected deposits move towers across the threshold. Every frame is compared with the
       model, and the test fails unless such a crossing occurs.
