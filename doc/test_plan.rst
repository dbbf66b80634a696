Test plan
=========

Cassis-L1CT is verified in simulation against one C reference model, which was written from
the specification. The top-level testbench drives the 27 lane PHY models, the fast-command
source, the APB driver and a randomly ready AXI sink, and it checks every output frame and
every readout event against the model over DPI, together with the fixed latency on every
crossing and the three invariants of the requirements. The hardest units also have testbenches
of their own. Assertions and most cover points sit in the checkers of ``rtl/check``, which are
bound into the units in every unit and top-level build, and the other cover points sit in the
top-level testbench. A few properties are also proved with
SymbiYosys (``make formal``), and ``make mutants`` shows that the tests catch one-line faults.

Expected values always come from the model or from an evaluation in the testbench, never from
the design. Where the model and the design disagree, the specification decides which one is
fixed.


Running the tests
-----------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Command
     - What it runs
   * - ``make test``
     - model self-test, every unit testbench and every top-level test of
       ``dv/tests/top_tests.txt``, in a build with line, branch and cover point counters
   * - ``make coverage``
     - the report below, from the counts that the last ``make test`` left (it runs the tests
       first when their results are missing or older than the sources)
   * - ``make build/test/links/result``
     - one top-level test, leaving ``coverage.dat`` beside its log
   * - ``make build/unit/l1c_readout/result``
     - one unit testbench, likewise
   * - ``make test COVERAGE=``
     - the same tests in a build without counters

A top-level test is a line of ``dv/tests/top_tests.txt``: its name, then the plusargs of the
testbench. Unit testbenches are named after their unit (``l1c_link_rx`` for
``dv/unit/l1c_link_rx``). A test passes when the simulation ends normally and its log holds a
``PASS`` verdict. A failing assertion ends the simulation with an error.

``make coverage`` merges the counts of every run with ``verilator_coverage`` and calls
``dv/coverage_report.py``. The report prints the line and branch figures of the RTL, then every
cover point by name with its count. It fails when a figure is below 90%, when a cover point is
never hit and the waiver table below does not name it, when a waived cover point is hit, and
when a cover point is not named in this plan. A miss that is a known issue is printed as
``KNOWN`` when ``dv/known_issues.txt`` lists it as ``coverage-cover-<name>``.


Features and targets
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 38 32

   * - Feature or target
     - Tests
     - Cover points
   * - Lane lock, header check and lock loss
     - ``l1c_link_rx``, ``links``, ``links_verify_cut`` (the late lane cut while it verifies and
       brought back inside a frame), ``links_lock_slow`` (verify and loss at 15, timeout 128
       crossings), every top-level test at start-up
     - ``lock_hunt``, ``lock_verify``, ``lock_locked``, ``lock_hunt_to_verify``,
       ``lock_verify_to_locked``, ``lock_verify_to_hunt``, ``lock_locked_to_hunt``,
       ``lane_header_error``
   * - Deskew up to 16 cycles and alignment to crossing zero
     - ``l1c_link_rx``, ``links`` (``SKEW=16``), ``jet_skew0`` (``SKEW=0``), ``oot`` (all 27
       lanes unmasked and without skew)
     - ``skew_zero``, ``skew_sixteen``, ``alignment_done``, ``lane_out_of_alignment``
   * - Edges of the lock wait, of a realignment and of a new orbit length
     - ``l1c_link_rx`` (the wait ending 16 and 15 edges before a crossing-zero header on a
       16-crossing orbit by lock, by timeout and with a timeout of 0, realignments from the
       window's last edge to the first aligned crossing, an orbit length written on the edge
       at which both timebases take it and one edge later)
     - ``alignment_done``
   * - First crossing of a new schedule read on the last edge of the alignment window, with no
       idle time after the old schedule's last crossing
     - ``l1c_link_rx``, which realigns with the latest arrival 5 and 15 edges after the window
       opens on all ten offsets of the old read grid and compares every tag and lane word with
       its model
     - none
   * - ``LOCK_CONFIG.verify`` of zero. The specification gives the field as 1 to 15. The test
       expects a lane to lock on its first header, as with one, because the header found in
       hunt always counts
     - ``l1c_link_rx``, whose lanes relock 20 times with a verify setting of zero
     - none
   * - End of the lock wait and the quiet rule on a 16-crossing orbit
     - ``lock_wait_zero16`` (the first crossing zero 16 edges after the header that locks the last
       lane, the first edge at which it may open the window), ``lock_wait_zero15`` (15 edges
       after it, so the window opens one orbit later), ``readout_orbit16`` (crossing zeros at
       any phase of the orbit). ``lock_wait_edges16`` and ``lock_wait_edges`` (orbits of 16 and
       200 crossings) realign 36 times by ``CONTROL.resync`` and place the earliest lane's
       crossing-zero header 12 to 20 edges after the end ``E`` of the lock wait, for each way the
       wait ends: every lane locked at the start (``E = A``), the last unmasked lane locked by a
       header at ``E`` after it came back from silence, a timeout of two crossings with one
       unmasked lane silent (``E = A + 20``), and a timeout of 256 crossings lowered to one by a
       ``LOCK_CONFIG`` write whose ``pready_o`` is sampled at ``E``. The lanes sit on every
       phase of the crossing. For each case the model's ``E`` and window must be those of the
       Alignment section (the window at the crossing zero from 16 edges after ``E``, one orbit
       later below that), and every frame is compared with the model
     - ``align_zero_just_after_lock_wait``, ``lock_wait_by_lock_zero16``,
       ``lock_wait_by_timeout_zero16``, ``lock_wait_by_timeout_write_zero16``,
       ``lock_wait_zero15_waits_an_orbit``
   * - Lane loss, relock and masking
     - ``l1c_link_rx``, ``links``, ``spy_mask``
     - ``lane_lost_and_relocked``, ``lane_lost_then_masked``, ``lane_masked_while_locked``,
       ``lane_late_counted``, ``realign_needed_raised``
   * - Crossing from which a ``LANE_MASK`` write applies
     - ``lane_mask_edges`` (one lane off the latency masked and unmasked by writes whose
       ``pready_o`` falls four, three, two and one edges before a read beat, at it and one edge
       after it, each followed by a read of ``LANE_MASK``. The frames of that read beat and the
       next are compared with the model, and every write must show its change in the lane's
       status of one of them)
     - ``lane_mask_taken_three_before_beat``, ``lane_mask_left_two_before_beat``
   * - CRC-32 check and lane counters
     - ``l1c_link_rx``, ``links``, ``rates_saturate``, ``rates_clear``
     - ``lane_crc_error_counted``, ``lane_counter_saturated``,
       ``lane_counter_cleared_at_saturation``
   * - ``CNT_ALIGNMENT`` cleared by a write and saturated at 0xFFFF
     - ``l1c_link_rx``, which in one section realigns after every window while four groups of
       lanes arrive 40 edges apart on a 16-crossing orbit, so that each window counts the lanes
       of the other three groups. The counter must read 0xFFFF after 3,644 windows (14,567 at the
       reduced geometry), hold it over one more window, and read 0 after a write
     - none
   * - Calibration and saturation flags
     - ``l1c_calo``, ``saturated`` and ``saturated_q0s1`` to ``saturated_q3s1``, ``cal_corners``
     - ``tower_saturated``, ``every_tower_of_beat_saturated``
   * - Pileup density and window sums
     - ``l1c_calo``, ``l1c_window``, ``pileup_short``, ``pileup_iso``
     - none, the unit testbenches compare every ρ and every core site with their own evaluation
   * - Jet seeds, subtraction and sort
     - ``l1c_jet_finder``, ``l1c_jet_sort``, ``jet_single``, ``pileup_short``, ``plateau``,
       ``ties``, ``ties_q3s0``, ``ties_q3s1``, ``ties_q2s1``, ``thresholds_zero``,
       ``thresholds_top``, ``jet_scale_top``
     - ``jet_et_tie``, ``jet_saturated``, ``jet_twelve_sent``, ``jet_tie_inside_core``,
       ``jet_subtracted_to_zero``
   * - e/γ and τ clustering and merge sort
     - ``l1c_cluster``, ``l1c_merge_sort``, ``egamma_single``, ``tau_single``, ``dense`` and
       ``dense_q2s1`` (one crossing in 16 fills all 28 slots of one beat), ``pileup_iso``,
       ``thresholds_zero``, ``thresholds_top``
     - ``eg_28_candidates_on_one_beat``, ``tau_28_candidates_on_one_beat``,
       ``eg_over_12_candidates_in_crossing``, ``tau_over_12_candidates_in_crossing``,
       ``eg_candidate_on_first_beat``, ``eg_candidate_on_last_beat``,
       ``tau_candidate_on_first_beat``, ``tau_candidate_on_last_beat``, ``eg_hoe_veto``,
       ``eg_shape_passed``, ``eg_shape_failed``, ``eg_saturated_candidate``,
       ``tau_saturated_candidate``, ``merge_object_isolated``, ``merge_object_not_isolated``,
       ``merge_object_saturated``, ``merge_et_tie``, ``merge_twelve_sent``
   * - Energy sums on every chip position
     - ``l1c_energy_sums``, ``sums_q0s0`` to ``sums_q3s1``, ``saturated``, ``thresholds_zero``,
       ``thresholds_top``, ``cal_corners``
     - ``sum_saturated_flag``
   * - Output framing, CRC and link quality word
     - ``l1c_out_framer``, every top-level test
     - ``frame_sent_not_aligned``, and every frame is compared with the model
   * - Every input of every frame, with the serial-match assertion of each result store on every
       read the store's reader takes
     - ``l1c_out_framer``, ``l1c_energy_sums``, ``l1c_jet_finder``, ``l1c_merge_sort``, every
       top-level test
     - ``store_missed_before_first_write``, the one miss allowed, which only the energy sums
       store may take
   * - Fixed latency of 32 cycles, independent of skew and occupancy
     - every top-level test (checked on every crossing), ``links``, ``saturated``
     - ``skew_zero``, ``skew_sixteen``
   * - No gap over 20,000 crossings
     - ``make run SCENE=pileup N=20000 SEED=11`` outside CI, every top-level test in CI
       (one frame per crossing), ``saturated`` at full occupancy
     - ``every_tower_of_beat_saturated``
   * - ET residuals against the double-precision evaluation
     - ``make run SCENE=pileup N=20000 SEED=11`` outside CI, ``pileup_short`` in CI
     - none, the testbench counts the residuals
   * - Accept windows of one to five crossings
     - ``l1c_readout``, ``readout_window1`` to ``readout_window4``, ``readout``, ``readout_pre0``,
       ``readout_pre3``, ``readout_straddle``, ``readout_ahead``, ``readout_far``, ``readout_old``
     - ``l1a_window_1``, ``l1a_window_2``, ``l1a_window_3``, ``l1a_window_4``,
       ``l1a_window_5``, ``l1a_windows_overlap``
   * - Descriptor queue, derandomizer and busy
     - ``l1c_readout``, ``readout_harsh``, ``readout``, ``readout_busy_levels``,
       ``readout_lifetime``, ``pending_busy_younger``, ``pending_drop_edge``
     - ``descriptor_queue_full``, ``derandomizer_full``, ``busy_level_raised``,
       ``busy_level_released``, ``busy_port_raised``, ``busy_port_released``,
       ``accept_dropped``, ``tready_low_inside_event``, ``busy_held_by_old_window``,
       ``busy_released_after_old_window``, ``busy_rise_at_younger_window``,
       ``accept_kept_at_drop_edge``, ``accept_dropped_at_drop_edge``
   * - Readout loses nothing and never raises busy under the accept model
     - ``readout`` (4,000 crossings in CI) and ``make run SCENE=readout L1A_MEAN=40 BURST=8
       WINDOW=5 SINK_READY=50``. Counted from 0 in crossings with accepts on, burst k of the
       testbench's accept model starts at a crossing drawn uniformly from the last
       B × (M − W) + 1 crossings up to crossing k × B × M + M − 1, for bursts of B accepts, a mean
       spacing of M crossings and windows of W (281 crossings up to 320k + 39 at the target). Burst
       starts are then M × B crossings apart on average from one start to the next, and any T
       crossings from the first hold at least floor(T / M) accepts. Every run prints the rate its
       accept model reached, and a readout run judged for the target (not ``HARSH``, reset busy
       levels) fails when its T crossings with accepts on hold fewer than floor(T / M) accepts.
     - ``tready_low_inside_event``
   * - Fast-command decoding and the local timebase
     - ``l1c_ctrl``, ``commands``, ``orbit_change``, ``fc_words``, ``readout_orbit16``. The model
       decodes every strobe, the testbench's decoder is compared with it after each one, and
       every read of ``CROSSING``, ``ORBIT_COUNT``, ``STATUS`` and the counters is compared with
       the model. ``timebase_read_edges`` reads ``CROSSING``, ``ORBIT_COUNT`` and ``STATUS`` set
       up one edge before, on and after a strobe that changes them, and ``timebase_read_sweep``
       sets the reads up on every edge from four before to four after such a strobe (``pready_o``
       from one edge before the strobe to seven after it): ``CROSSING`` at a plain strobe and at
       BC0, ``ORBIT_COUNT`` at BC0 and ``STATUS.fc_phase_error`` at a strobe off its phase.
       ``lock_wait_edges16`` also reads ``STATUS`` set up on every edge from four before to four
       after the edge at which the link status of each new schedule's first crossing leaves the
       receiver and ``STATUS.aligned`` sets, cycling through the offsets over its 37 alignments
     - ``timebase_read_at_strobe``, ``timebase_read_swept``, ``status_aligned_read_at_its_edge``,
       ``fc_bc0``, ``fc_l1a``, ``fc_resync``, ``fc_counter_reset``, ``fc_two_commands_in_one_word``,
       ``fc_single_error_corrected``, ``fc_unknown_code_ignored``, ``fc_strobe_off_phase``,
       ``fc_phase_error_raised``, ``fc_phase_relearned``, ``fc_accept_refused``
   * - APB byte strobes, read-back of every setting and of the active-bank mirror
     - ``registers``, every top-level test at its end
     - ``apb_error_response``
   * - Banked configuration and the switch at crossing zero
     - ``l1c_ctrl``, ``reconfig``, ``reconfig_orbit200``, ``spy_bank``
     - ``bank_switch_with_accepts_in_flight``
   * - Spy buffer
     - ``l1c_spy``, ``spy``, ``spy_rearm``, ``spy_reset``, ``spy_bank``, ``spy_faults``,
       ``spy_mask``, ``spy_resync``, ``spy_wrap_zero`` (armed at crossing zero) and
       ``spy_wrap_last`` (armed at a start crossing outside the orbit, which must keep the buffer
       armed for more than an orbit, then at the orbit's last crossing, so that the 64 captured
       crossings wrap through crossing zero)
     - ``spy_idle``, ``spy_armed``, ``spy_capturing``, ``spy_frozen``, ``spy_rearm_while_armed``,
       ``spy_rearm_while_capturing``, ``spy_rearm_when_frozen``, ``spy_read_refused``,
       ``spy_read_refused_while_settling``, ``spy_refill_before_write``, ``spy_refill_forwarded``
   * - Memory wrappers
     - ``l1c_ram_dp`` (eight depths and widths of ``l1c_ram_dp`` with a read latency of 0 or 1,
       random writes and reads compared with a reference array, one read in eight aimed at the
       address written on the same edge, which must return the old word), ``l1c_ram_dp_macro``
       (the same cases built with the synthesis mapping on the fakeram models, where each case
       must map to flops or macros as its size and ``ForceMacros`` give). Each case must check
       reads and same-edge collisions
     - none, the testbench counts the reads and collisions of each case
   * - Rate and error counters
     - ``l1c_ctrl``, ``rates``, ``rates_interval`` (interval lengths written inside an interval
       and next to its close), ``rates_edge`` (frames, accepts and events on closing edges, and
       thresholds at the ET values of the model), ``rates_read`` (results and ``RATE_STATUS`` read
       on one-orbit intervals with ``pready_o`` sampled before a closing edge, at it, and on both
       edges around the copy of the results after it, each compared with the interval the model
       gives for that edge), ``rates_saturate``, ``counters_saturate``, ``rates_clear``,
       ``rates_write_edge``, ``rates_write_sweep``, ``rates_write_stray``. Reads of
       ``RATE_INTERVAL``, the thresholds, ``RATE_STATUS`` and every result except ``RATE_DROPPED``
       and ``RATE_BUSY`` are compared with the model at their setup edge in every top-level test,
       and all of them with the testbench's own interval record
     - ``rate_interval_closed``, ``rate_setting_written_before_close``,
       ``rate_setting_written_at_close``, ``rate_setting_written_after_close``,
       ``rate_setting_written_at_stray_close``, ``ctrl_counter_saturated``,
       ``ctrl_counter_cleared_at_saturation``, ``lane_counter_saturated``,
       ``lane_counter_cleared_at_saturation``
   * - Timing lanes 24 to 26 with the lock, deskew, masking, link status and counters of the
       tower lanes, and ``LANE_MASK`` at its reset value leaving the tests without timing links
       as they were
     - ``l1c_link_rx`` (tower lanes aligned with the timing links absent and masked from reset,
       then the timing lanes unmasked and realigned at the largest skew, their bits checked beside
       the towers, a nonzero word 9 on lane 26 dropped, the bits kept on a CRC error and zero on a
       masked or lost timing lane). For each timing lane in turn it also unmasks the lane one edge
       after the latest tower lane, beside timing lanes at ``P`` and ``P − 27``, and then aligns
       it one edge beyond the window. Either way the lane must read as missing with zero bits on
       every crossing, count each crossing in ``LANE_LATE`` and set ``realign_needed`` in the
       link status of the 16th, while ``LANE_ALIGNED``, ``LANE_LOCKED`` and ``CNT_ALIGNMENT`` follow the
       Alignment section and the tower lanes stay read with their counters at zero. Every
       top-level test without timing links keeps the three lanes silent and masked and compares
       the counters, ``STATUS`` and the link quality word with the model. ``timing_join`` (tower
       lanes at up to 8 edges of skew and timing lanes at 16, unmasked and joined by
       ``CONTROL.resync`` 150 crossings after the accepts start),
       ``timing_join_late`` (the same with the tower lanes at no skew, the largest spread),
       ``timing_lane_lost``, ``timing_crc_readout``
     - ``timing_lanes_masked_at_reset``, ``timing_lanes_joined_on_resync``,
       ``timing_lanes_joined_behind_towers``, ``timing_bits_received``
   * - Out-of-time rejection by mask, ceiling and saturation, ECAL and HCAL apart, halo included
     - ``l1c_calo`` (timing bits on no, some, half or every deposit, masks on no column, every
       column or random columns, ceilings of 0, 255 or random values, at both geometries),
       ``oot`` (``cfg/oot.cfg``, every column at ceilings of 16), ``reject_one_column``,
       ``reject_ceiling0``, ``reject_ceiling255``, ``saturated_timing``. Every frame and event is
       compared with the model
     - ``flagged_deposits_kept``, ``every_flagged_deposit_rejected``,
       ``part_of_flagged_deposits_rejected``, ``ecal_and_hcal_rejected``, ``deposit_rejected``,
       ``saturated_flagged_none_rejected``
   * - Rejection settings in both banks, their mirrors, and the switch at crossing zero
     - ``l1c_ctrl`` (``REJECT_ECAL``, ``REJECT_HCAL`` and ``REJECT_CEILING`` with byte strobes,
       their mirrors read and refused as write targets, the holes after them), ``l1c_calo``,
       ``registers`` (byte strobes on the three registers, bits 31:16 of ``REJECT_CEILING`` read
       as zero, the active-bank mirrors, and the hole at 0x103C and its mirror), ``reject_switch``
     - ``rejection_enabled_by_switch``, ``bank_switch_with_accepts_in_flight``
   * - Pileup density from the towers after rejection
     - ``l1c_calo`` (every ρ compared with the testbench's own evaluation), ``oot_rho``
     - ``pileup_moved_by_rejection``
   * - Out-of-time counts in record words 22 and 23 and in stream beat 5
     - ``l1c_calo`` (the four counts of every crossing, on the edge of the fixed latency table,
       at both geometries), ``l1c_out_framer`` (the timing lane bits
       51 to 56 of the link quality word, counts at the top of their range, and withheld counts
       and crossings read with aligned clear sent as zero words), ``l1c_readout`` (count words
       carried through the ring and the derandomizer, and an event CRC flag set by a timing
       lane), ``oot``,
       ``timing_crc_readout``. Every top-level test with timing links also checks that no count
       word has bits outside 8:0 and 40:32, that no rejected count exceeds its flagged count or a
       flagged count 504, and that a record read with no timing lane has counts of zero. In
       ``oot`` and ``oot_rho`` the model's counts of every aligned crossing whose timing lanes
       arrived whole are also compared with the testbench's own count from the lane words
     - ``ecal_and_hcal_rejected``
   * - ``RATE_REJECT_ECAL`` and ``RATE_REJECT_HCAL``
     - ``l1c_ctrl`` (sums of record word 23 over each interval, saturating), ``rates_reject``
       (results read after every interval, compared with the model). The testbench also counts
       the rejected core deposits of every frame from the lane words it sent, with the rejection
       settings and calibration of the bank that its own writes and switch requests make active
       at crossing zero, and compares the count of each interval with the result read and with
       the model's value. A frame whose bank in the model differs from the testbench's fails the
       test. An interval that holds a frame with a CRC error beside a timing lane that was read,
       or a frame the model did not predict, is not compared. Every top-level test compares its
       final reads in this way. ``rates_reject`` and ``rates_reject_corners`` fail unless a
       result above zero matched the testbench's count. ``l1c_rate_counters`` (the
       rate counters alone, with 504 rejected ECAL and HCAL deposits on every crossing of an
       interval of 2,400 orbits of 3,564 crossings, which fills both results after 8,521,761
       crossings. Both must read 0xFFFFFFFF after the close and through the next interval of one
       orbit, which must then read 3,564 times its own counts. ``RATE_STATUS`` must count every
       interval, and the other results must stay at zero)
     - ``rate_reject_result_read``, ``rate_rejected_ecal_counted``, ``rate_rejected_hcal_counted``
   * - Spy buffer of 27 lanes
     - ``l1c_spy`` (both halves of every timing lane word of the first and last crossing, and the
       step from the upper half of lane 26 to lane 0 of the next beat), ``spy_timing`` (one
       capture armed at crossing zero with the timing lanes of ``cfg/oot.cfg``, every word of the
       27 lanes read back and compared, and the test fails unless a lane 26 word with bits set
       comes back)
     - ``spy_timing_lane26_read_back``, ``spy_timing_lane_read``, ``spy_last_lane_read``
   * - Out-of-time pileup at length
     - ``make run SCENE=oot N=20000 SEED=11`` outside CI, ``oot`` in CI
     - none, every frame and event is compared with the model

The invariants of the requirements are checked in every top-level test. The frame checker
expects exactly one output frame per crossing with that crossing's number. The scoreboard
checks one seed per plateau and the five-tower separation of jet seeds with its own evaluation
of the towers (the seed check of the ``plateau``, ``saturated`` and ``dense`` tests). In the
``ties`` tests it also computes every jet of the crossing from the input towers (seeds, 9 × 9
sums, ρ, subtraction, scale and sort) and compares the list with the frame and with the model. The
readout scoreboard and the checker ``l1c_readout_flow_checker`` expect one event per accepted
L1 accept, in order, unless busy was raised first.


Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 32 36 32

   * - Corner case
     - Tests
     - Cover points
   * - Equal-ET plateaus straddling the core and halo boundary
     - ``plateau``, ``plateau_q3s1``, ``plateau_q3s0``, ``plateau_q1s1``, ``l1c_window``,
       ``l1c_cluster``, and ``ties`` (quadrant 0, η side 0), ``ties_q3s0``, ``ties_q3s1`` and
       ``ties_q2s1``, which draw the same towers on every chip, so each boundary plateau is seen
       from both of its chips: the quadrant seam by ``ties`` and ``ties_q3s0``, the φ edge
       between quadrants 2 and 3 by ``ties_q2s1`` and ``ties_q3s1``, and η = 0 by ``ties_q3s0``
       and ``ties_q3s1``
     - ``plateau_across_phi_edge``, ``plateau_across_eta_edge``, ``eg_plateau_across_phi_edge``,
       ``eg_plateau_across_eta_edge``, ``jet_tie_won_across_phi_edge``,
       ``jet_tie_lost_across_phi_edge``, ``jet_tie_won_across_eta_edge``,
       ``jet_tie_lost_across_eta_edge``
   * - Every tower saturated
     - ``saturated`` (quadrant 0, η side 0) and ``saturated_q0s1`` to ``saturated_q3s1``, one test
       per chip position, of which only quadrant 3, η side 1 reports objects
     - ``every_tower_of_beat_saturated``, ``jet_saturated``, ``merge_object_saturated``,
       ``sum_saturated_flag``
   * - A lane lost and masked mid-orbit while the others sit at maximum skew
     - ``links`` (lane 7 cut inside a frame and masked 30 crossings later, ``SKEW=16``)
     - ``lane_lost_then_masked``, ``skew_sixteen``
   * - A CRC error in a crossing that an L1 accept reads out
     - ``links`` (an accept reads the first corrupted crossing), ``spy_faults``
     - ``crc_error_in_event``
   * - A configuration switch requested at crossing zero with a burst of accepts in flight
     - ``reconfig`` (eight accepts three crossings apart around each flip),
       ``reconfig_orbit200``
     - ``bank_switch_with_accepts_in_flight``, ``l1a_windows_overlap``
   * - Calibration segments whose breakpoints are out of order, a clamp below a raw value of 255,
       and a zero slope whose offset gives empty towers energy
     - ``cal_corners``, compared with the model and with the testbench's own sums of the
       calibrated towers
     - ``tower_saturated``, ``sum_saturated_flag``
   * - Every algorithm threshold at 0 (seed thresholds acting as 1 LSB, ρ of 0, every tower in
       the sums and every jet in HT), and at the top of its field (H/E, shower shape and
       isolation at 255, a jet scale of 1023 that clamps ET at 0xFFF without the saturation flag)
     - ``thresholds_zero``, ``thresholds_top``, ``jet_scale_top``, each required to check frames
       on the bank of its own file
     - none, every frame is compared with the model
   * - Accept windows that lie ahead of the latest record in the ring (``L1A_LATENCY`` of 0), that
       hold it (``L1A_LATENCY`` of 4 with a window of five and ``pre`` 4), on an orbit of 200
       crossings so that windows span crossing zero, windows near the far end of the ring
       (``L1A_LATENCY`` of 370), and windows with ``pre`` of 0 and 3
     - ``readout_ahead``, ``readout_straddle``, ``readout_far``, ``readout_pre0``,
       ``readout_pre3``
     - ``l1a_window_4``, ``l1a_window_5``, ``l1a_windows_overlap``
   * - Accept windows older than the ring at the accept: BC0 comes 600 crossings after the lanes'
       crossing zero, so the local crossing counter lags them and every window starts about 720
       serials behind the latest record. Every such event must go without data, with
       ``CNT_NODATA`` as the model counts it, and busy must fall by the third edge after the last
       of these windows has its header beat shown
     - ``readout_old``
     - ``accept_window_older_than_ring``, ``event_sent_without_data``,
       ``busy_released_after_old_window``
   * - An overloaded readout: four bursts of 20 accepts (``L1A_LATENCY`` of 370) into a sink
       stalled for 250, 120, 400 and 100 crossings, so that 16 events fill the derandomizer, the
       others wait in the descriptor queue past 384 and 512 serials, and events already copied
       see their records overwritten before their header beat. Each event must be sent in the form
       that its copy edge fixes, its header beat must come four or more edges after that edge,
       ``busy_o`` is compared with the ring lifetime on every edge, and nothing else raises busy
     - ``readout_lifetime``, and the form check in every test with accepts (``readout_harsh``)
     - ``overwritten_window_sent_with_data``, ``overwritten_window_sent_without_data``,
       ``busy_held_by_old_window``, ``busy_released_after_old_window``
   * - Windows that wait in the descriptor queue behind a full derandomizer while the sink is
       stalled, until the ring overwrites them. Sixteen accepts fill the derandomizer, a BC0 out of
       place moves the windows of the next eight accepts, and those eight are overwritten while 16
       older events are pending, so each must go without data. In ``readout_overwrite`` the first
       sixteen windows are older than the ring, the sink is released 50 crossings after the last
       overwrite, and seven later accepts must go with data. In ``readout_overwrite_edge`` the first
       sixteen go with data, and the last beat of each is taken 1, 2 or 3 edges after the overwrite
       of the window waiting behind it. In ``readout_overwrite_wrap`` the sink is released 65,060
       crossings after the last overwrite on a 1,024-crossing orbit, so each waiting window's ring
       record again holds its crossing number and 16-bit serial when it is copied. That test runs
       67,019 crossings and took 370 s beside other jobs
       (``make build/test/readout_overwrite_wrap/result``). In ``readout_overwrite_sides`` the first
       sixteen go with data, and the last beat of each is taken so that the copy of the window
       waiting behind it starts at the next edge and its last read falls one edge before the
       overwrite of its first crossing (four events, sent with data) or on it (four events, sent
       without data). Every event must take the one form that the model fixes, and busy is
       compared with the ring lifetime
     - ``readout_overwrite``, ``readout_overwrite_edge``, ``readout_overwrite_wrap``,
       ``readout_overwrite_sides``
     - ``waiting_window_overwritten_without_data``,
       ``waiting_window_overwritten_just_before_slot``,
       ``waiting_window_overwritten_past_serial_wrap``, ``busy_held_by_old_window``,
       ``copy_edge_before_overwrite``, ``copy_edge_at_overwrite``
   * - Events that wait while a setting changes. Twenty accepts whose windows start at crossings
       1000 to 1019 of the 3564-crossing orbit go into a stalled sink, readout is disabled and
       ``ORBIT_LENGTH`` is written to 200 before the sink is released, so the last four windows
       are copied after the write. Each event must be sent with data and match the model, which
       keeps the window computed at the accept. In the same way 18 events accepted on quadrant 1,
       η side 1 wait while ``REGION`` is written to quadrant 2, η side 0, and every header must
       carry the region of its accept. All lanes are masked while ``REGION`` changes, so that no
       frame depends on the edge at which the trigger path takes the new region
     - ``pending_orbit``, ``pending_region``
     - ``window_kept_across_orbit_write``, ``region_kept_across_region_write``
   * - Busy from the ring lifetime where the accept strobe gives the edge: 16 events fill the
       derandomizer behind a stalled sink, ``L1A_LATENCY`` is raised to 450, and a 17th accept
       comes with its window already about 440 serials behind. ``busy_o`` must be set from the
       fourteenth edge after its strobe on every edge the model requires, and the accept must
       find ``busy_o`` clear
     - ``pending_busy_edge``
     - ``busy_from_accept_strobe``
   * - A sink stalled for 40,000 crossings with 20 events pending, so the four windows behind the
       full derandomizer wait past the ring and past half the 16-bit serial. They must be sent
       without data, busy must be set while they wait and clear from the third edge after their
       headers, and after the release every event's header beat must appear within 1,000 edges
       of the last beat before it (the sink is then always ready). The specification gives no
       copy edge, so this bound is the testbench's own. It lies far below the 25,536 crossings
       that a window judged ahead of the ring by a wrapped serial would wait
     - ``pending_long_stall``
     - ``waiting_window_sent_without_data``
   * - Busy from the ring lifetime of a window that is not the oldest one waiting: 16 events
       fill the derandomizer behind a stalled sink, a 17th waits with its window about 130
       serials behind, ``L1A_LATENCY`` is raised to 300 with readout disabled, and an 18th accept
       comes whose window reaches 384 serials behind while the 17th is still short of it. The
       sink is released 150 crossings after that accept. ``busy_o`` must equal the model on
       every edge, so it must stay clear until the younger window crosses and rise at the fourth
       edge after that record
     - ``pending_busy_younger``
     - ``busy_rise_at_younger_window``
   * - Accepts whose window is 512 or more serials behind: BC0 comes 600 crossings after the
       lanes' crossing zero, one accept reaches an idle readout, then 17 come on consecutive
       crossings into a sink stalled for 100 crossings after the last. Each is taken, copied in
       its turn and sent without data, and ``busy_o`` must equal the model on every edge.
       The first must show busy clear at ``A + 13``, set at ``A + 14`` and ``G + 3`` and clear at
       ``G + 4``, and the last, copied after the release, set at ``G + 3`` and clear at ``G + 4``
     - ``pending_old_accept``
     - ``old_window_busy_span``, ``old_window_busy_until_copy``
   * - Drops at the edge that the copy schedule gives: 50 accepts on consecutive crossings into a
       stalled sink, one more two and one five crossings later, and one after the release, with a
       window of one crossing. The last beats of the first three events are taken one edge after
       the 49th accept, one edge after the 51st and two edges after the 52nd, so that the copy
       that decides each of them starts at ``A + 2`` (kept, twice) or ``A + 3`` (dropped). The 50th
       accept finds 32 copies waiting and is dropped too. The event stream and ``CNT_DROPPED`` must
       follow the model
     - ``pending_drop_edge``
     - ``accept_kept_at_drop_edge``, ``accept_dropped_at_drop_edge``
   * - Accepts before the first ring record: ``L1A_LATENCY`` of 0, a window of one crossing and
       readout enabled before BC0, which comes on the fourth strobe after reset, then six accepts
       on the strobes after it. Those taken before the first record is written must be sent
       without data, and the later ones lie ahead of the ring and are sent with data. The test
       fails unless the accepts straddle the first record
     - ``pending_first_record``
     - ``event_without_record_sent_without_data``
   * - Accepts whose latest record is a crossing read before the first alignment, numbered by the
       free-running count at or above ``ORBIT_LENGTH``. Each case releases reset 50 edges before a
       crossing zero of the lanes, which comes too soon after the lock wait to open a window, writes
       ``ORBIT_LENGTH``, ``WINDOW`` and ``L1A_LATENCY`` and a ``CONTROL`` of 2, so that the block
       aligns on the next orbit's crossing zero, reads ``STATUS`` until ``resync_active`` is clear,
       enables readout and sends an accept on each of the next eight crossings. The first accepts
       see records numbered 24 to 27 (serial and crossing number alike), and the distance to the
       window is taken modulo the orbit length of the accept. Every ``L1A_LATENCY`` from 0 to 5 is
       run with six windows of one to five crossings and ``pre`` 0 to 4. On the 22-crossing orbit a
       window that ends an orbit length or more below that record lies behind it, finds records of
       other crossing numbers and goes without data. On the 20-crossing orbit some such windows lie
       11 to 16 crossings ahead, so the copy waits for their records and checks them. ``CNT_NODATA``
       is read after each case, and the test fails unless windows behind and, on 20 crossings, ahead
       were reached from a latest record at least an orbit length above the window's last crossing
     - ``l1c_readout``, ``readout_free_count22``, ``readout_free_count20``
     - ``window_behind_free_count_record``, ``window_ahead_of_free_count_record``
   * - APB reads whose ``pwdata_i`` changes on every cycle of the transfer, setup and the three
       access cycles, while ``pstrb_i`` stays low as AMBA APB4 requires in a read. Only a write
       must hold ``pwdata_i``. Every read of the register test, at least 100 of them, is compared
       with the model
     - ``l1c_ctrl``, ``registers_read_wdata``
     - ``read_wdata_changed_in_wait_state``
   * - ``RATE_INTERVAL`` and threshold writes whose ``pready_o`` is sampled three, two and one
       edges before a closing edge, at it, and one, two and three edges after it, each placement
       with both kinds of write. Lengths alternate between one and two orbits and thresholds
       between 0 and 4095, so a write applied to the wrong interval moves a close or changes a
       result. ``RATE_STATUS`` is read after every orbit end and the results after every close
     - ``rates_write_edge``, and ``rates_write_sweep`` with the writes from six edges before to
       six after the close. ``rates_write_stray`` closes each interval with a BC0 strobe halfway
       to the regular one, which ``CNT_BC0`` counts at a wrong count, and writes from three edges
       before to three after that closing edge
     - ``rate_setting_written_before_close``, ``rate_setting_written_at_close``,
       ``rate_setting_written_after_close``, ``rate_setting_written_at_stray_close``
   * - The shortest orbit of 16 crossings, on which every accept window lies ahead of the ring and
       an accept often shares its word with BC0
     - ``readout_orbit16``
     - ``fc_two_commands_in_one_word``
   * - Busy from every cause at its own edges: readout disabled and enabled 20 times, each
       write one edge later against the strobe phase than the one before and held 5 to 17 edges,
       a fast-command resync and a ``CONTROL.resync``, a four-strobe phase glitch cleared by
       strobes back on the phase, and a phase change relearned without BC0, on an orbit of 1,000
       crossings. ``busy_o`` must equal the model's OR of every cause on every edge from the
       release of reset, in this and in every other top-level test
     - ``busy_causes``
     - ``busy_fall_after_resync``, ``busy_fall_after_readout_enable``,
       ``busy_fall_after_phase_error``, ``busy_fall_after_first_bc0``
   * - Accepts next to a ``CONTROL.readout_enable`` write: one accept on a strobe from three edges
       before to three edges after the edge ``W`` at which the write's ``pready_o`` is sampled,
       for a write that clears the bit and for one that sets it, 14 cases in all. An accept
       strobed at ``W − 1`` or later is judged by the new value, so a clear refuses it and a set
       takes it, and one strobed at ``W − 2`` or earlier by the old value. ``EVENT_COUNT``,
       ``CNT_REFUSED`` and ``CNT_L1A`` are read after each accept and compared with the model,
       and the event stream with the model's events. The testbench also checks its own verdict
       against that rule, and ``busy_o`` at ``W + 1``, ``W + 2`` and ``W + 3``, which must be
       clear, set and set after a clear, and set, set and clear after a set
     - ``readout_enable_edges``
     - ``accept_three_before_readout_disable``, ``accept_two_before_readout_disable``,
       ``accept_one_before_readout_disable``, ``accept_at_readout_disable``,
       ``accept_one_after_readout_disable``, ``accept_two_after_readout_disable``,
       ``accept_three_after_readout_disable``, ``accept_three_before_readout_enable``,
       ``accept_two_before_readout_enable``, ``accept_one_before_readout_enable``,
       ``accept_at_readout_enable``, ``accept_one_after_readout_enable``,
       ``accept_two_after_readout_enable``, ``accept_three_after_readout_enable``
   * - Accepts next to a ``CONTROL.resync`` write: one accept on a strobe from three edges before
       to three edges after the edge ``W`` at which the write's ``pready_o`` is sampled, which is
       the start edge of the resync, for a write that keeps ``CONTROL.readout_enable`` set and
       for one that clears it, 14 cases in all. Readout is enabled before each write, and each
       case starts in the middle of an orbit of 200 crossings, two orbits after the one before,
       once the block has aligned again. With readout kept enabled, an accept strobed at
       ``W − 1`` or earlier must be taken, counted in ``CNT_L1A`` and given an event number, and
       one strobed at ``W`` or later must be refused and counted in ``CNT_REFUSED``. With
       readout disabled by the same write, the accept at ``W − 1`` is refused as well.
       ``EVENT_COUNT``, ``CNT_REFUSED`` and ``CNT_L1A`` are read after each accept and compared
       with the model, and the event stream with the model's events. The testbench also checks
       the model's verdict against these rules, and ``busy_o`` at ``W + 1``, ``W + 2`` and
       ``W + 3``, which must be clear, clear and set, or clear, set and set when the write
       disables readout
     - ``resync_accept_edges``
     - ``accept_three_before_control_resync``, ``accept_two_before_control_resync``,
       ``accept_one_before_control_resync``, ``accept_at_control_resync``,
       ``accept_one_after_control_resync``, ``accept_two_after_control_resync``,
       ``accept_three_after_control_resync``, ``accept_three_before_control_resync_disable``,
       ``accept_two_before_control_resync_disable``,
       ``accept_one_before_control_resync_disable``, ``accept_at_control_resync_disable``,
       ``accept_one_after_control_resync_disable``,
       ``accept_two_after_control_resync_disable``,
       ``accept_three_after_control_resync_disable``
   * - Busy at programmed levels (high 6, low 3): raised at the high level, held inside the band,
       released at the low level
     - ``readout_busy_levels``. The model follows the pending events, and ``busy_o`` is compared
       with the model's OR of every cause on every edge, as in every top-level test. The test
       fails unless edges at or above high, at or below low and inside the band with busy both
       set and clear were reached, with nothing dropped
     - ``busy_level_raised``, ``busy_level_released``, ``busy_port_raised``,
       ``busy_port_released``
   * - Word 9 of lanes 16 to 23, which would carry row 26, not zero, with a header CRC that covers
       it
     - ``row26_filled``
     - none, every frame is compared with the model
   * - Every tower saturated with both out-of-time bits set, rejection enabled on every column
       at ceilings of 255 and ``EG_HOE`` of 255. Every record read with the timing lanes present
       must count 504 flagged ECAL and HCAL deposits and none rejected
     - ``saturated_timing``
     - ``saturated_flagged_none_rejected``, ``every_core_deposit_flagged``,
       ``every_tower_of_beat_saturated``
   * - Rejection ceilings at both ends of their field, on every column. At 0 only raw 0 deposits
       can be rejected, and some flagged deposits must be kept. At 255 every unsaturated flagged
       deposit is rejected, and some record must have all its flagged deposits rejected
     - ``reject_ceiling0``, ``reject_ceiling255``
     - ``flagged_deposits_kept``, ``every_flagged_deposit_rejected``
   * - Rejection enabled in chip column 10 only, at ceilings of 16, so that flagged deposits of
       the other columns are kept
     - ``reject_one_column``
     - ``part_of_flagged_deposits_rejected``
   * - Rejection switched on at crossing zero with accepts in flight. The active bank rejects
       nothing and the other enables every column at ceilings of 16. Eight accepts three
       crossings apart arrive up to the flip, and eight more read windows across it
     - ``reject_switch``
     - ``rejection_enabled_by_switch``, ``bank_switch_with_accepts_in_flight``
   * - Rejected deposit rates with ceilings among the pileup deposits (ECAL 3, HCAL 2), ECAL
       rejection off in chip columns 16 to 19 and HCAL rejection off in 4 to 7 and 28 to 31. The
       ECAL calibration of chip column 8 reaches exactly 0xFFFF at raw 2 and clamps from raw 3,
       and the HCAL calibration of column 12 does the same at raw 1 and 2, so a deposit at the
       ceiling can be saturated. Every interval's result must equal the testbench's count from
       the lane words and the model, and the test fails unless flagged core deposits lay at a
       ceiling, one above it, saturated at or below it and in a disabled column
     - ``rates_reject_corners``
     - ``rate_reject_result_read``, ``rate_rejected_ecal_counted``, ``rate_rejected_hcal_counted``
   * - A timing lane lost and masked mid-orbit while the others sit at maximum skew. Lane 25 is
       cut inside crossing 100 of a 200-crossing orbit, which an accept reads, and masked 30
       crossings later. In ``timing_lane_lost`` every lane is at 16 edges of skew. In
       ``timing_lane_lost_spread`` the tower lanes span 0 to 16 edges, lane 25 is at 16 and
       lanes 24 and 26 are at 0 (``+TIMING_SKEWS=0,16,0``), and the test fails unless a frame
       after the mask is reached with that spread
     - ``timing_lane_lost``, ``timing_lane_lost_spread``
     - ``timing_lane_lost_unmasked``, ``timing_lane_lost_masked``,
       ``timing_lane_lost_masked_at_full_spread``
   * - A CRC error on a timing lane in a crossing that an L1 accept reads out (four payload bits
       of lane 24 flipped, each in a crossing that an accept reads)
     - ``timing_crc_readout``
     - ``timing_crc_error_read_out``, ``crc_error_in_event``


Error cases
-----------

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Error case of the specification
     - Tests
     - Cover points
   * - Lane not locked, late, out of alignment or masked
     - ``links`` (``LANE_ALIGNED`` read at the end), ``l1c_link_rx``
     - ``lane_late_counted``, ``lane_out_of_alignment``, ``lane_lost_then_masked``
   * - Header bad, wrong crossing number or control word off the expected cycle
     - ``l1c_link_rx``, ``links``, ``stray_control`` (20 payload words sent with the control flag,
       counted in ``LANE_HEADER`` with the frame's towers and status unchanged)
     - ``lane_header_error``
   * - CRC mismatch, or frame unverified because header ``n + 1`` never came
     - ``links``, ``l1c_link_rx``, ``spy_faults``
     - ``lane_crc_error_counted``, ``crc_error_in_event``
   * - Timing lane missing, late, masked or with a CRC error
     - ``l1c_link_rx``, ``timing_lane_lost``, ``timing_lane_lost_spread``, ``timing_crc_readout``
     - ``timing_lane_lost_unmasked``, ``timing_lane_lost_masked``, ``timing_crc_error_read_out``
   * - Fast-command single and double errors
     - ``commands``, ``l1c_ctrl``
     - ``fc_single_error_corrected``, ``fc_unknown_code_ignored``
   * - Fast-command strobe off its phase, and the relearn
     - ``commands``, ``l1c_ctrl``, ``commands_relearn0`` (``FC_CONFIG.relearn`` of 0, which acts
       as 1, so each new phase is learned on its first strobe and ``CNT_FC_PHASE`` stays 0)
     - ``fc_strobe_off_phase``, ``fc_phase_error_raised``, ``fc_phase_relearned``
   * - BC0 at a wrong count, accept refused
     - ``commands``, ``l1c_ctrl``
     - ``fc_bc0``, ``fc_accept_refused``
   * - Accept with the descriptor queue full
     - ``readout_harsh``, ``pending_drop_edge``, ``l1c_readout``
     - ``descriptor_queue_full``, ``accept_dropped``
   * - Accept window no longer in the ring
     - ``readout_harsh``, ``readout_old``, ``readout_lifetime``, ``readout_overwrite``,
       ``readout_overwrite_sides``, ``pending_long_stall``, ``pending_first_record``,
       ``pending_old_accept``, ``l1c_readout``
     - ``event_sent_without_data``, ``accept_window_older_than_ring``,
       ``overwritten_window_sent_without_data``, ``waiting_window_overwritten_without_data``
   * - Window overwritten while it waits in the descriptor queue past the 16-bit serial, on an
       orbit that divides it
     - ``l1c_readout`` (sink stalled for 65,636 crossings on a 256-crossing orbit),
       ``readout_overwrite_wrap`` (released 65,060 crossings after the last overwrite on a
       1,024-crossing orbit)
     - ``waiting_window_overwritten_past_serial_wrap``
   * - Window that waits in the descriptor queue for 40,000 crossings, so that its distance to
       the latest record reads as ahead, sent without data within 1,000 crossings of the sink's
       release
     - ``l1c_readout``
     - none, the testbench bounds the drain
   * - Accept before the first ring record after reset, with a window (crossing 5, latency 0,
       length 1) that the first records later cover, sent without data
     - ``l1c_readout``
     - ``accept_before_first_record``
   * - ``ORBIT_LENGTH`` changed to 200 and ``REGION`` changed with readout disabled while a
       window on crossings 1000 to 1004 waits behind a full derandomizer, which is then sent with
       data and with the region bits of its accept
     - ``l1c_readout``
     - none, every header and record is compared
   * - A window whose first crossing is 400 serials behind at its accept, taken with the
       derandomizer full. The unit's busy must be set from the tenth edge after the accept
       reaches it, which is the fourteenth edge after the strobe at the ports
     - ``l1c_readout``
     - ``busy_port_raised``
   * - The copy schedule of the Copy timing section and the busy and drop rules of the Busy and
       drops section, followed edge by edge by the readout unit testbench from the edges at the
       unit's ports. Every event's form comes from its copy edge, its header beat must not come
       before the fourth edge after that edge, every drop comes from the copies started, and
       ``busy`` is compared on every edge with the pending count, the ring lifetime and the
       enable. A window 400 serials behind is also accepted while an older window lies 15
       crossings ahead and waits for its records, and busy must stay set until the later window
       is copied
     - ``l1c_readout``
     - none, the testbench follows the schedule itself
   * - APB access to an unmapped address, a read-only register, a banked register while the
       switch is pending, a locked setting, or with a value out of range
     - ``l1c_ctrl``, ``reconfig``, every top-level test at start-up, ``registers`` (every range
       check of ``WINDOW``, ``ORBIT_LENGTH`` and ``BUSY_LEVELS`` with readout disabled, the locked
       settings with readout enabled, byte strobes on global and banked registers, and holes in
       the register map and the bank space)
     - ``apb_error_response``
   * - Spy data read while armed or capturing, spy address out of range
     - ``l1c_spy``, ``spy``
     - ``spy_read_refused``, ``spy_read_refused_while_settling``
   * - Error counter at 0xFFFF, then cleared by a write
     - ``rates_saturate`` (``LANE_LATE``, ``LANE_CRC`` and ``CNT_BC0``), ``counters_saturate``
       (``CNT_REFUSED`` and ``CNT_FC_SINGLE`` cleared at the top while counting goes on, and
       ``LANE_CRC`` of lane 3), ``rates_clear``
     - ``lane_counter_saturated``, ``lane_counter_cleared_at_saturation``,
       ``ctrl_counter_saturated``, ``ctrl_counter_cleared_at_saturation``
   * - Counter read or cleared next to the strobe that counts (``CNT_L1A``, ``EVENT_COUNT``,
       ``CNT_REFUSED``, ``CNT_FC_SINGLE``, ``CNT_FC_DOUBLE``, ``CNT_FC_PHASE`` and ``CNT_BC0``,
       with the read's last edge or setup edge and the clear's last edge one edge before, on
       and after the strobe)
     - ``counters_strobe_edges``, ``l1c_ctrl``
     - ``ctrl_counter_clear_meets_count``. The checker ``l1c_ctrl_checker`` also asserts that
       every count arrives two edges after its strobe at the ports, that a counter write leaves
       zero once those edges have passed, and that a read of a control counter or of
       ``EVENT_COUNT`` returns the value the counter holds when ``pready_o`` is sampled
   * - ``CROSSING``, ``ORBIT_COUNT``, ``STATUS``, ``EVENT_COUNT`` and ``CNT_L1A`` read with the
       setup edge at every offset from a strobe, ``STATUS`` read one edge before, at and after a
       stray strobe and a resync strobe, and ``STATUS``, ``BANK_SWITCH`` and the active-bank
       mirror read one edge before, at and after a bank flip
     - ``l1c_ctrl``
     - The testbench compares each read with its model as it stands after the setup edge
   * - ``CONTROL.counter_reset`` with ``pready_o`` one edge before, at and after an accept strobe
     - ``l1c_ctrl``
     - The testbench checks the event number that the accept carries to the readout and the
       ``EVENT_COUNT`` and ``ORBIT_COUNT`` reads after it. The checker ``l1c_ctrl_checker``
       asserts that every accept carries the count before its own step, and that the accepts
       are numbered one by one from each counter reset, dropped ones included


Resets
------

The block has one clock domain and one reset, so the chip reset is the only reset of a clock
domain. A resync and a counter reset restart part of the state while the block keeps running,
and they are tested in the same way: alone, in mid-traffic, followed by an access at once.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Reset
     - Tests
     - Cover points
   * - ``rst_ni`` in mid-traffic, APB access in the first cycle after it
     - ``reset_traffic``, ``spy_reset``, ``rates_reset``, and the unit testbenches
       ``l1c_readout``, ``l1c_ctrl``, ``l1c_link_rx``, ``l1c_calo``, ``l1c_cluster``,
       ``l1c_merge_sort``, ``l1c_energy_sums``, ``l1c_spy``
     - ``reset_during_readout``, ``apb_access_first_cycle_after_reset``,
       ``spy_reset_while_capturing``
   * - ``rst_ni`` low for exactly one edge in mid-traffic, with bank 1 active after the switch of
       the configuration and no switch pending (``BANK_SWITCH`` is read until it shows both), and
       an APB access in the first cycle after it. Traffic then runs on, and every frame and event
       is compared with the model
     - ``l1c_calo``, ``reset_one_edge``
     - ``one_edge_reset_on_bank_one``, ``apb_access_first_cycle_after_reset``
   * - A crossing cut by reset: the frame on the lanes is cut, and a unit whose input bus runs on
       through reset drops the crossing, so that the energy sums store misses the crossing's jets
       before its first write
     - ``spy_reset`` and ``rates_reset`` for the frame, ``l1c_merge_sort`` and
       ``l1c_energy_sums`` for the units, whose testbenches keep the bus running through reset
     - ``frame_cut_by_reset``, ``merge_crossing_cut_by_reset``,
       ``store_missed_before_first_write``
   * - A reset that ends on any beat of a crossing in the energy sums. The crossing's sums cover
       core rows 4 to 21, which arrive on beats 2 to 8, so a crossing whose beat 2 is sampled
       before reset ends has lost rows and must leave no sums word, while one whose core beats
       all follow reset must leave its full sums. The block cannot show this, because its one
       reset restarts every unit together
     - ``l1c_energy_sums``, whose last phase ends nine resets on beats 0 to 8 of a crossing and
       three more on beats 3 to 5, one starting before the crossing and two after its beat 2. It
       checks the three crossings that follow each reset as well
     - ``store_missed_before_first_write``
   * - An input of the framer that never arrives, so that a result store misses. The
       specification gives no rule for it, because in the block every crossing read after reset
       passes whole through every unit. The test expects the frame at its slot with its header
       and CRC chain and the empty form of each missing input: zero object words, zero sums with
       clear flags, and a link quality word with only the bank bit, never an older crossing's
       words from the same store slot
     - ``l1c_out_framer``, which after its main run withholds one to five of the five inputs from
       32 of 60 crossings, three of them read with aligned clear and four of them in a row, and
       counts the reads that miss. Every assertion is off over those 32 frames, because the
       serial-match assertion of each store fires on every miss and Verilator applies
       ``$assertoff`` to the whole design
     - none, the testbench counts the missed reads of each input
   * - Resync by fast command and by ``CONTROL.resync`` under traffic
     - ``commands``, ``spy_resync``, ``resync_queued``, ``orbit_change``, ``l1c_readout``,
       ``l1c_ctrl``. The frames read in the first 20 edges after a resync are compared with the
       model like every other frame, a frame with aligned clear that follows an aligned one must
       have its read beat four or more edges after the start of the last realignment, and
       ``spy_resync`` checks every spy word of the crossings read there exactly.
       ``resync_status_edges`` reads ``STATUS`` set up one edge before, at and
       after the edge at which the link status of the first crossing of each new schedule leaves
       the receiver, where ``STATUS.aligned`` sets and a resync with no event pending ends.
       ``resync_start_edges`` starts ten realignments by ``CONTROL.resync``, on every edge from a
       read beat to nine edges after it, each once the block has aligned again, so the crossings
       whose read beats are three and four edges after the start ``A`` are both reached: the one
       at ``A + 3`` must be read as before and the one at ``A + 4`` with aligned clear, each equal
       to the model. ``spy_resync_edge`` places the ``CONTROL.resync`` of ``spy_resync`` so that a
       read beat falls at ``A + 3``, and checks every spy word of the crossings read within 20
       edges of it
     - ``fc_resync``, ``resync_with_accepts_in_flight``, ``resync_with_events_queued``,
       ``resync_inside_event``, ``resync_with_accept_in_word``, ``resync_frame_compared``,
       ``resync_beat_three_after_start_read``, ``resync_beat_four_after_start_unaligned``
   * - Resync while aligning, which restarts the alignment
     - ``restart_align`` (``CONTROL.resync`` eight edges into the first window after reset, and six
       edges before the next orbit's window would open, so that the quiet rule defers it again).
       The block must first align on the third crossing zero, and every frame is compared with
       the model
     - ``alignment_done``
   * - Resync after an alignment window has closed and before the first crossing of the new
       schedule is read, which cancels the switch
     - ``cancel_switch`` (two switches after reset cancelled by ``CONTROL.resync`` four edges
       after the window closed, while the free-running schedule still reads its last crossing,
       then an alignment that completes). Every frame is compared with the model, which keeps the
       free-running crossing count and slots, and ``CNT_BC0`` shows that the local timebase
       kept the reset orbit length until the alignment completed. ``cancel_switch_idle`` cancels
       the first switch with a realignment that starts while the read timebase is idle between
       the old and the new schedule, so the next crossing of the old count is read three edges
       after the start. ``switch_gap_edges`` starts the realignment on every edge from
       ``w0 + 17``, the first after the window closes, to one edge after the new schedule's
       first read beat ``K``, for every gap of 0 to 9 edges between ``B + 10`` and ``K``, where
       ``B`` is the old schedule's last read beat, in 130 cases. The old slots are kept from
       ``w0 + 17`` to ``B + 6``, including a start one edge before ``B`` at ``w0 + 18``, the next
       old crossing is read at once from ``B + 7`` to ``K − 3``, and the switch is kept from
       ``K − 2``. Before each case a reset is released at the edge that gives the free-running
       read beats the case's gap, and the ``CONTROL.resync`` is planned from the model's read
       beats once the window opens. The model decides each case, the testbench checks that
       decision against the rule, and every frame is compared with the model
     - ``alignment_done``, ``switch_cancelled_while_idle``, ``switch_cancelled_at_gap_start``,
       ``switch_cancelled_at_gap_end``, ``switch_kept_two_before_beat``,
       ``switch_cancelled_before_last_old_beat``
   * - A second resync whose realignment keeps the switch that the first one brought. With
       readout enabled and nothing pending on a 16-crossing orbit, a ``CONTROL`` write of 3 opens
       a window at ``w0``, and a second one, with ``pready_o`` sampled at ``A − 1``, starts a
       realignment at ``A`` from ``K − 2`` to ``K + 9``, one case per edge, where ``K`` is the
       edge at which the header beat of the first alignment's crossing ``k`` leaves the receiver.
       From the second write on an accept is sent on every crossing, and ``STATUS`` is read back to
       back. Crossing ``k`` of the first alignment sets ``STATUS.aligned``, but the resync must
       last, with busy set and accepts refused, until the link status of crossing ``k`` of the
       alignment that its own realignment completes, one orbit later. ``busy_o``, every
       ``STATUS`` read, frame and event are compared with the model, and every case must hold
       the resync past the kept switch
     - ``l1c_ctrl``, ``resync_twice_edges``
     - ``resync_held_past_kept_switch``
   * - Resync with accepts dropped on a full descriptor queue
     - ``resync_drop_status`` (three times, the sink stalls while 58 accepts arrive one per
       crossing and a 59th comes in the word of a fast-command resync, so that it is dropped at
       the second edge of the resync; the sink then drains before the next alignment). ``STATUS`` is
       read set up one edge before, at and after the edge at which the resync ends, and every
       read is compared with the model, which does not count the dropped accepts as pending
     - ``resync_ended_after_drop``
   * - First accept taken at the end of a resync
     - ``resync_end_accepts`` (as ``resync_drop_status``, with an accept on every crossing from
       each resync's start to three crossings after its end, and the strobes on the read beats,
       so that one strobe falls on the edge at which the resync ends). The model decides which
       accepts are refused, and the events and ``CNT_REFUSED`` are compared with it
     - ``accept_taken_at_resync_end``
   * - ``ORBIT_LENGTH`` written at the edge at which an alignment takes it
     - ``orbit_take_edges`` (with readout disabled, a realignment whose ``ORBIT_LENGTH`` write has
       its ``pready_o`` one edge after the take edge ``P + 13 + 10 k``, then one whose write ends
       at that edge, each with the value that the local crossing counter reaches at the strobe of
       that edge, followed by a read of ``CROSSING``. The register is set back to the run's
       length of 200 before each realignment, so each write changes it to a shorter length and
       the counter wraps at the strobe of the take edge only if the write itself is taken there.
       A block that takes the length one edge early or late leaves the counter unwrapped in the
       second case)
     - ``orbit_length_taken_at_strobe``, ``orbit_length_after_take_edge``
   * - Realignment that starts as a window closes
     - ``window_close_edges`` (``CONTROL.resync`` so that realignments start at ``w0 + 15``,
       ``w0 + 16`` and ``w0 + 17`` of three successive windows, with 13 edges of skew, so that the
       old schedule reads a crossing at ``w0 + 17`` and a cancelled switch would move it). Every
       frame is compared with the model
     - ``realign_at_window_close``
   * - Counter reset, alone and with an accept in one word
     - ``commands``, ``l1c_ctrl``, ``l1c_readout``, ``fc_words`` (BC0, accept and counter reset in
       one word, accept and counter reset, and BC0 and counter reset, each followed by an accept
       three crossings later, then BC0 and accept in one word). The event number and orbit
       counter of every event are compared with the model
     - ``fc_counter_reset``, ``fc_two_commands_in_one_word``


Design review findings
----------------------

For each finding of the design review, the table gives the tests that work through its failing
case and the cover points that show the case was reached.

.. list-table::
   :header-rows: 1
   :widths: 6 34 34 26

   * - No.
     - Finding
     - Tests
     - Cover points
   * - 1
     - Late consumers of ρ and the sums read another crossing's value
     - ``pileup_short``, ``pileup_iso``, ``sums_q0s0`` to ``sums_q3s1``, with the serial-match
       assertions on
     - ``merge_object_isolated``, ``merge_object_not_isolated``
   * - 2
     - No object at all with every tower saturated
     - ``saturated`` and ``saturated_q0s1`` to ``saturated_q3s1`` (all eight chip positions),
       ``plateau``, ``ties``, ``ties_q3s0``, ``ties_q3s1``, ``ties_q2s1``, ``l1c_window``
     - ``every_tower_of_beat_saturated``, ``jet_saturated``
   * - 3
     - Empty slots sorted ahead of a jet of ET 0
     - ``pileup_short``, ``l1c_jet_sort``, ``dense``, ``ties`` (a seed whose 9 × 9 sum is below
       its pileup subtraction in every eighth crossing)
     - ``jet_subtracted_to_zero``, and zero words after the last object are checked in every
       frame
   * - 4
     - ρ reciprocal multiply too wide for one cycle
     - ``make synth DESIGN=l1c_pileup``, outside simulation
     - none
   * - 5
     - Two latencies of the merge sorter
     - the latency check of every top-level test, ``dense``, ``pileup_iso``
     - ``merge_twelve_sent``
   * - 6
     - A frame cut by a lost lane passed as good
     - ``links``, ``l1c_link_rx``
     - ``lane_crc_error_counted``, ``lock_locked_to_hunt``
   * - 7
     - Resync flushed accepted events
     - ``l1c_readout``, ``commands``, ``resync_queued``
     - ``resync_with_accepts_in_flight``, ``resync_with_events_queued``, ``resync_inside_event``
   * - 8
     - A late lane stays late unseen, or alignment waits forever
     - ``l1c_link_rx``, ``links``
     - ``lane_out_of_alignment``, ``realign_needed_raised``, ``skew_sixteen``
   * - 9
     - Commands ignored for good after a phase change of the source
     - ``l1c_ctrl``, ``commands``, ``busy_causes``
     - ``fc_phase_relearned``, ``busy_fall_after_phase_error``
   * - 10
     - Orbit length written while running
     - ``l1c_ctrl``, ``reconfig_orbit200``, ``resync_queued`` (a length in range written while
       readout is enabled is refused), ``orbit_change`` (200 to 250 with readout disabled, the
       system's orbit changed, then ``CONTROL.resync``: lane header errors and ``CNT_BC0`` as the
       model and the testbench's decoder predict, and frames numbered up to 249 after the
       alignment)
     - ``apb_error_response``
   * - 11
     - Alignment window opened on a late lane
     - ``l1c_link_rx``
     - ``alignment_done``, ``lane_out_of_alignment``
   * - 12
     - Accepts read the wrong crossing before the first BC0
     - ``l1c_ctrl``, ``commands``, ``busy_causes``
     - ``fc_accept_refused``, ``busy_fall_after_first_bc0``
   * - 13
     - Busy under the specification's own accept model
     - ``l1c_readout``, ``readout``
     - ``busy_level_raised``, ``busy_level_released``
   * - 14
     - A lane that drops valid leaves an older crossing's words in the buffer
     - ``l1c_link_rx``
     - ``lane_lost_and_relocked``
   * - 15
     - Edges of a realignment, the lock wait and a new orbit length moved in the specification
     - ``l1c_link_rx``, ``lock_wait_zero16``, ``lock_wait_zero15``, ``lock_wait_edges16``,
       ``lock_wait_edges``, ``resync_status_edges``, ``resync_start_edges``, ``orbit_take_edges``,
       ``restart_align``, ``cancel_switch``, ``cancel_switch_idle``, ``switch_gap_edges``
     - ``alignment_done``, ``align_zero_just_after_lock_wait``, ``lock_wait_by_lock_zero16``,
       ``lock_wait_by_timeout_zero16``, ``lock_wait_by_timeout_write_zero16``,
       ``lock_wait_zero15_waits_an_orbit``, ``resync_beat_three_after_start_read``,
       ``resync_beat_four_after_start_unaligned``, ``orbit_length_taken_at_strobe``,
       ``orbit_length_after_take_edge``, ``switch_cancelled_while_idle``,
       ``switch_cancelled_at_gap_start``, ``switch_cancelled_at_gap_end``,
       ``switch_kept_two_before_beat``
   * - 16
     - A window held in the queue past the 16-bit serial is sent with another crossing's frames
     - ``l1c_readout``, ``readout_overwrite_wrap``
     - ``event_sent_without_data``, ``waiting_window_overwritten_past_serial_wrap``, and the
       unit testbench counts the windows lost in the queue
   * - 17
     - A window copied after an ``ORBIT_LENGTH`` write wraps at the new length and is sent
       without data
     - ``l1c_readout``, ``pending_orbit``
     - ``window_kept_across_orbit_write``
   * - 18
     - A ``REGION`` write changes the headers of pending events
     - ``l1c_readout``, ``pending_region``
     - ``region_kept_across_region_write``
   * - 19
     - Busy for a window already past the ring lifetime at its accept comes two edges late
     - ``l1c_readout``, ``pending_busy_edge``
     - ``busy_from_accept_strobe``, ``busy_port_raised``
   * - 20
     - A window that waits past half the serial range reads as ahead and holds the readout
     - ``l1c_readout``, ``pending_long_stall``
     - ``waiting_window_sent_without_data``
   * - 21
     - An accept before the first ring record is sent with data
     - ``l1c_readout``, ``pending_first_record``
     - ``accept_before_first_record``, ``event_without_record_sent_without_data``
   * - 22
     - A cancel one edge before the old schedule's last read beat read that crossing two edges
       late in the model
     - ``switch_gap_edges``, the model self-test (cancelled switch)
     - ``switch_cancelled_before_last_old_beat``
   * - 23
     - Busy from the ring lifetime watches only the oldest window not yet copied
     - ``l1c_readout``, ``pending_busy_younger``
     - ``busy_rise_at_younger_window``
   * - T1
     - Unmasked timing lanes without links change the alignment, counters and status
     - every top-level test without timing links, ``timing_join``, ``timing_join_late``,
       ``l1c_link_rx``
     - ``timing_lanes_masked_at_reset``, ``timing_lanes_joined_on_resync``,
       ``timing_lanes_joined_behind_towers``
   * - T2
     - The spy buffer has no room for the timing lanes
     - ``l1c_spy``, ``spy_timing``
     - ``spy_timing_lane26_read_back``, ``spy_last_lane_read``
   * - T3
     - ρ counts a tower whose ``T`` after rejection is at or above the pileup threshold
     - ``oot_rho``, ``l1c_calo``
     - ``pileup_moved_by_rejection``


Cover points
------------

Every cover point is a ``cover property`` in a bound checker or in the top-level testbench, and
its label is the name that the report prints. Counts are summed over every instance of the checker (27 lane receivers, two
merge sorters) and over every test. The points whose checker is ``tb_l1c_top`` belong to the
top-level testbench. They fire on what its own evaluation of the inputs predicted and the ports
then showed, so they confirm a case at the ports rather than a condition inside a unit.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Cover point
     - Checker
     - Hit when
   * - ``lock_hunt``, ``lock_verify``, ``lock_locked``
     - ``l1c_lane_rx_checker``
     - a lane is in the state
   * - ``lock_hunt_to_verify``, ``lock_verify_to_locked``, ``lock_verify_to_hunt``,
       ``lock_locked_to_hunt``
     - ``l1c_lane_rx_checker``
     - a lane takes the transition
   * - ``lane_lost_and_relocked``
     - ``l1c_lane_rx_checker``
     - a lane locks again after a lock loss
   * - ``lane_header_error``, ``lane_crc_error_counted``, ``lane_late_counted``
     - ``l1c_lane_rx_checker``
     - a lane counts the error
   * - ``lane_lost_then_masked``
     - ``l1c_lane_rx_checker``
     - a lane that lost its lock becomes masked before it relocks
   * - ``skew_zero``
     - ``l1c_link_rx_checker``
     - the crossing-zero headers of all 27 lanes, locked and unmasked, arrive on one edge
   * - ``skew_sixteen``
     - ``l1c_link_rx_checker``
     - the last crossing-zero header of an orbit arrives 16 edges after the first
   * - ``alignment_done``, ``lane_out_of_alignment``, ``realign_needed_raised``
     - ``l1c_link_rx_checker``
     - an alignment ends, a lane falls outside its window, ``realign_needed`` rises
   * - ``lane_masked_while_locked``
     - ``l1c_link_rx_checker``
     - ``LANE_MASK`` masks a locked lane
   * - ``lane_counter_saturated``, ``lane_counter_cleared_at_saturation``
     - ``l1c_link_rx_checker``
     - a lane counter reaches 0xFFFF, and a write clears it from there
   * - ``timing_bits_received``
     - ``l1c_link_rx_checker``
     - a beat read by the receiver carries a timing lane word with a bit set
   * - ``tower_saturated``, ``every_tower_of_beat_saturated``
     - ``l1c_tower_cal_checker``
     - a calibrated tower carries a saturation flag, and every tower of a full beat does
   * - ``deposit_rejected``
     - ``l1c_tower_cal_checker``
     - the counts of a crossing have both ECAL and HCAL deposits rejected
   * - ``every_core_deposit_flagged``
     - ``l1c_tower_cal_checker``
     - the counts of a crossing have every core ECAL and HCAL deposit flagged
   * - ``plateau_across_phi_edge``, ``plateau_across_eta_edge``
     - ``l1c_tower_cal_checker``
     - a core tower and a touching halo tower have equal T of at least 5 GeV, across the φ edge
       (rows 3 and 4, or 21 and 22) or across η = 0 (columns 3 and 4)
   * - ``eg_plateau_across_phi_edge``, ``eg_plateau_across_eta_edge``
     - ``l1c_tower_cal_checker``
     - the same with equal E
   * - ``jet_tie_won_across_phi_edge``, ``jet_tie_lost_across_phi_edge``
     - ``tb_l1c_top``
     - a frame whose jets equal the testbench's evaluation has a core tower at the top of a
       plateau with an equal halo tower beyond the φ edge, both with the same 9 × 9 sum, and the
       core tower seeds (won) or the halo tower is higher in the order (lost)
   * - ``jet_tie_won_across_eta_edge``, ``jet_tie_lost_across_eta_edge``
     - ``tb_l1c_top``
     - the same with the equal halo tower across η = 0
   * - ``jet_tie_inside_core``
     - ``tb_l1c_top``
     - the same frame check, with two core towers of one plateau and equal 9 × 9 sums, one
       seeding and one not
   * - ``jet_subtracted_to_zero``
     - ``tb_l1c_top``
     - a jet seed whose ET subtracts to zero is missing from a frame that equals the testbench's
       evaluation
   * - ``eg_28_candidates_on_one_beat``, ``tau_28_candidates_on_one_beat``
     - ``l1c_cluster_checker``
     - all 28 candidate slots of a class are valid on one beat
   * - ``eg_over_12_candidates_in_crossing``, ``tau_over_12_candidates_in_crossing``
     - ``l1c_cluster_checker``
     - a crossing gives more than twelve candidates of the class
   * - ``eg_candidate_on_first_beat``, ``eg_candidate_on_last_beat``,
       ``tau_candidate_on_first_beat``, ``tau_candidate_on_last_beat``
     - ``l1c_cluster_checker``
     - a candidate comes on beat 3 (row group 2) or beat 9 (row group 8)
   * - ``eg_hoe_veto``
     - ``l1c_cluster_checker``
     - a crossing has fewer e/γ candidates than e/γ seeds
   * - ``eg_shape_passed``, ``eg_shape_failed``
     - ``l1c_cluster_checker``
     - an e/γ candidate passes or fails the shower shape
   * - ``eg_saturated_candidate``, ``tau_saturated_candidate``
     - ``l1c_cluster_checker``
     - a candidate carries the saturation flag
   * - ``merge_object_isolated``, ``merge_object_not_isolated``, ``merge_object_saturated``
     - ``l1c_merge_sort_checker``
     - a sent e/γ or τ object has the flag set, or clear
   * - ``merge_et_tie``, ``merge_twelve_sent``
     - ``l1c_merge_sort_checker``
     - two sent objects have equal ET, or all twelve objects are sent
   * - ``jet_et_tie``, ``jet_saturated``, ``jet_twelve_sent``
     - ``l1c_jet_sort_checker``
     - the same for jets
   * - ``sum_saturated_flag``
     - ``l1c_energy_sums_checker``
     - a sum word carries its saturation flag
   * - ``merge_crossing_cut_by_reset``
     - ``l1c_merge_sort_checker``
     - the last beat of a crossing whose first beat came before reset ended passes, and no
       objects are sent for it
   * - ``store_missed_before_first_write``
     - ``l1c_serial_store_checker``
     - a store that allows it (the energy sums store) misses a read before its first write after
       reset
   * - ``frame_sent_not_aligned``
     - ``l1c_out_framer_checker``
     - the header of a crossing read with ``aligned`` clear is sent
   * - ``frame_cut_by_reset``
     - ``l1c_out_framer_checker``
     - reset is asserted while words 1 to 8 of a frame are on the lanes
   * - ``l1a_window_1``, ``l1a_window_2``, ``l1a_window_3``, ``l1a_window_4``,
       ``l1a_window_5``
     - ``l1c_readout_checker``
     - an accept is taken with ``WINDOW.length`` of 1 to 5
   * - ``l1a_windows_overlap``
     - ``l1c_readout_checker``
     - an accept comes fewer crossings after the previous one than the window length
   * - ``descriptor_queue_full``, ``derandomizer_full``
     - ``l1c_readout_checker``
     - 32 descriptors are reserved, or 16 derandomizer events are allocated
   * - ``busy_level_raised``, ``busy_level_released``
     - ``l1c_readout_checker``
     - the pending count crosses the high or the low level
   * - ``busy_port_raised``, ``busy_port_released``
     - ``l1c_readout_checker``
     - ``busy_o`` rises or falls, for any reason
   * - ``tready_low_inside_event``
     - ``l1c_readout_checker``
     - the sink holds ``m_axis_tready_i`` low on a valid beat after the header of an event
   * - ``accept_dropped``, ``event_sent_without_data``
     - ``l1c_readout_checker``
     - an accept is dropped, or an event is sent with the no-data flag
   * - ``accept_before_first_record``
     - ``l1c_readout_checker``
     - an accept is kept while no ring record has been written since reset
   * - ``crc_error_in_event``
     - ``l1c_readout_checker``
     - an event header with the lane CRC error bit is taken by the sink
   * - ``fc_bc0``, ``fc_l1a``, ``fc_resync``, ``fc_counter_reset``
     - ``l1c_ctrl_checker``
     - a strobe on the learned phase decodes to the command
   * - ``fc_two_commands_in_one_word``
     - ``l1c_ctrl_checker``
     - a decoded word carries two or more commands
   * - ``fc_single_error_corrected``, ``fc_unknown_code_ignored``
     - ``l1c_ctrl_checker``
     - a word is corrected, or a word with a double error, which decodes to no code, is
       ignored
   * - ``fc_strobe_off_phase``, ``fc_phase_error_raised``, ``fc_phase_relearned``
     - ``l1c_ctrl_checker``
     - a strobe is ignored off its phase, the phase error flag rises, the phase is learned
       again
   * - ``fc_accept_refused``
     - ``l1c_ctrl_checker``
     - an accept is refused
   * - ``bank_switch_with_accepts_in_flight``
     - ``l1c_ctrl_checker``
     - the active bank flips while accepted events are pending
   * - ``resync_with_accepts_in_flight``
     - ``l1c_ctrl_checker``
     - a resync, by fast command or by ``CONTROL.resync``, is under way while accepted events
       are pending
   * - ``resync_with_events_queued``
     - ``tb_l1c_top``
     - a resync starts while at least two accepted events have not been taken by the sink
   * - ``resync_inside_event``
     - ``tb_l1c_top``
     - a resync starts after the sink has taken the header of an event and before its last beat
   * - ``resync_with_accept_in_word``
     - ``tb_l1c_top``
     - a fast-command word carries both an accept that is taken and the resync
   * - ``resync_frame_compared``
     - ``tb_l1c_top``
     - a frame whose crossing is read within 20 edges after a resync is compared with the model
   * - ``resync_beat_three_after_start_read``
     - ``tb_l1c_top``
     - the crossing whose read beat is three edges after the start of a realignment by a resync
       has aligned set and its frame equals the model's
   * - ``resync_beat_four_after_start_unaligned``
     - ``tb_l1c_top``
     - the crossing whose read beat is four edges after the start of a realignment by a resync has
       aligned clear and its frame equals the model's
   * - ``align_zero_just_after_lock_wait``
     - ``tb_l1c_top``
     - the model's first crossing zero after the end of a lock wait arrives within 20 edges of
       it, and the alignment completes
   * - ``lock_wait_by_lock_zero16``, ``lock_wait_by_timeout_zero16``,
       ``lock_wait_by_timeout_write_zero16``
     - ``tb_l1c_top``
     - a window opens on a crossing-zero header 16 edges after a lock wait that ended when the
       last unmasked lane locked, by its timeout, or by a ``LOCK_CONFIG`` write that lowered the
       timeout, at the edges the model gives, and every frame since the realignment equals the
       model's
   * - ``lock_wait_zero15_waits_an_orbit``
     - ``tb_l1c_top``
     - a crossing-zero header 15 edges after the end of a lock wait opens no window, the window
       opens one orbit later as the model gives, and every frame since the realignment equals
       the model's
   * - ``timebase_read_at_strobe``
     - ``tb_l1c_top``
     - a read of ``CROSSING``, ``ORBIT_COUNT`` or ``STATUS`` set up at the edge of a strobe that
       changes it returns the model's new value
   * - ``timebase_read_swept``
     - ``tb_l1c_top``
     - every read of ``CROSSING``, ``ORBIT_COUNT`` or ``STATUS`` set up from four edges before to
       four edges after a strobe that changes it returns the model's value
   * - ``status_aligned_read_at_its_edge``
     - ``tb_l1c_top``
     - a ``STATUS`` read set up at the edge at which the link status of a new schedule's first
       crossing leaves the receiver shows ``aligned`` set and equals the model
   * - ``switch_cancelled_while_idle``
     - ``tb_l1c_top``
     - the model cancels an alignment switch with a realignment that starts while the read
       timebase is idle, seven or more edges after the old schedule's last read beat
   * - ``switch_cancelled_at_gap_start``
     - ``tb_l1c_top``
     - the model cancels a switch with a realignment that starts seven edges after the old
       schedule's last read beat, the first start that reads the next old crossing at once, and
       every frame up to 120 edges after the start equals the model's
   * - ``switch_cancelled_at_gap_end``
     - ``tb_l1c_top``
     - the same, with the start from seven edges after the old schedule's last read beat on and
       three edges before the new schedule's first read beat, the last edge that cancels
   * - ``switch_cancelled_before_last_old_beat``
     - ``tb_l1c_top``
     - the same, with the start at ``w0 + 17`` one edge before the old schedule's last read beat
       at ``w0 + 18``, which is still read at its own beat
   * - ``switch_kept_two_before_beat``
     - ``tb_l1c_top``
     - the model keeps a switch whose realignment starts two edges before the new schedule's
       first read beat, and every frame up to 120 edges after the start equals the model's
   * - ``resync_ended_after_drop``
     - ``tb_l1c_top``
     - busy falls at the end of a resync during which the model found an accept dropped
   * - ``accept_taken_at_resync_end``
     - ``tb_l1c_top``
     - the model takes an accept whose strobe is at the edge at which a resync ends
   * - ``orbit_length_taken_at_strobe``
     - ``tb_l1c_top``
     - a ``CROSSING`` read after an ``ORBIT_LENGTH`` write that ends at the take edge shows the
       counter wrapped at the strobe of that edge, as the model does
   * - ``orbit_length_after_take_edge``
     - ``tb_l1c_top``
     - a ``CROSSING`` read after an ``ORBIT_LENGTH`` write that ends one edge after the take edge
       shows the counter not wrapped, as the model does
   * - ``realign_at_window_close``
     - ``tb_l1c_top``
     - a realignment starts at ``w0 + 16``, the edge at which its window would close
   * - ``lane_mask_taken_three_before_beat``
     - ``tb_l1c_top``
     - a ``LANE_MASK`` write whose ``pready_o`` is sampled three edges before a read beat shows in
       the lane's status from that crossing on, and the frames of that crossing and the next
       equal the model's
   * - ``lane_mask_left_two_before_beat``
     - ``tb_l1c_top``
     - a ``LANE_MASK`` write whose ``pready_o`` is sampled two edges before a read beat leaves that
       crossing with the previous mask and shows from the next crossing on, and both frames equal
       the model's
   * - ``resync_held_past_kept_switch``
     - ``tb_l1c_top``
     - a resync whose realignment starts two edges before the first read beat of the switch that
       an earlier resync brought ends with crossing ``k`` of its own alignment, and every frame,
       event, ``STATUS`` read and ``busy_o`` edge of the case equals the model's
   * - ``one_edge_reset_on_bank_one``
     - ``tb_l1c_top``
     - the first aligned frame after a reset of one edge, taken with bank 1 active, equals the
       model's, as every frame before it does
   * - ``read_wdata_changed_in_wait_state``
     - ``tb_l1c_top``
     - a read whose ``pwdata_i`` changed after its first access cycle returns the model's value
   * - ``window_behind_free_count_record``, ``window_ahead_of_free_count_record``
     - ``tb_l1c_top``
     - an event whose latest record at the accept carried a free-running crossing number at least
       an orbit length above the window's last crossing equals the model's, with the window
       behind that record or ahead of it
   * - ``accept_window_older_than_ring``
     - ``tb_l1c_top``
     - an event whose first crossing was 512 or more serials behind the latest record at its
       accept is taken without data
   * - ``overwritten_window_sent_with_data``, ``overwritten_window_sent_without_data``
     - ``tb_l1c_top``
     - an event whose window was overwritten after its copy edge and before its header beat first
       appeared is taken with data, or one whose window was overwritten after its accept and at
       or before its copy edge is taken without data, each as the model fixes it
   * - ``copy_edge_before_overwrite``, ``copy_edge_at_overwrite``
     - ``tb_l1c_top``
     - an event whose copy edge is one edge before the overwrite of its first crossing is taken
       with data, and one whose copy edge is that overwrite is taken without data, each equal to
       the model's
   * - ``waiting_window_overwritten_without_data``
     - ``tb_l1c_top``
     - an event whose window was overwritten after its accept while 16 older events were pending
       is taken without data, as the model fixes it
   * - ``waiting_window_overwritten_just_before_slot``
     - ``tb_l1c_top``
     - the same, with the overwrite one to three edges before the last beat that frees the
       event's derandomizer slot
   * - ``waiting_window_overwritten_past_serial_wrap``
     - ``tb_l1c_top``
     - the same, with the event taken 65,024 or more crossings after the overwrite, so its ring
       record has been rewritten with the same 16-bit serial
   * - ``busy_held_by_old_window``
     - ``tb_l1c_top``
     - ``busy_o`` is set on an edge at which the model requires it because the event waiting
       behind a full derandomizer is 384 or more serials behind
   * - ``busy_released_after_old_window``
     - ``tb_l1c_top``
     - ``busy_o`` is clear on the first edge at which the model requires it after a window not
       yet sent was 384 or more serials behind
   * - ``window_kept_across_orbit_write``
     - ``tb_l1c_top``
     - an event that waited for a derandomizer slot across an ``ORBIT_LENGTH`` write is taken
       with data, equal to the model's
   * - ``region_kept_across_region_write``
     - ``tb_l1c_top``
     - an event that waited for a derandomizer slot across a ``REGION`` write is taken with the
       quadrant and η side of its accept, equal to the model's
   * - ``busy_from_accept_strobe``
     - ``tb_l1c_top``
     - ``busy_o`` is set on the fourteenth edge after the strobe of an accept that waits behind a
       full derandomizer with its window 384 or more serials behind from the accept on
   * - ``waiting_window_sent_without_data``
     - ``tb_l1c_top``
     - an event whose window was overwritten while it waited for a derandomizer slot is taken
       without data, equal to the model's, within 1,000 edges of a free slot
   * - ``event_without_record_sent_without_data``
     - ``tb_l1c_top``
     - an event accepted before the first record was written is taken without data, equal to
       the model's
   * - ``busy_rise_at_younger_window``
     - ``tb_l1c_top``
     - ``busy_o`` rises, as the model requires, on the edge at which the ring lifetime of a window
       behind an older event not yet copied starts to set it, with nothing else setting busy
   * - ``old_window_busy_span``
     - ``tb_l1c_top``
     - for an accept of a window 512 or more serials behind on an idle readout, ``busy_o`` is
       clear at ``A + 13``, set at ``A + 14`` and ``G + 3`` and clear at ``G + 4``
   * - ``old_window_busy_until_copy``
     - ``tb_l1c_top``
     - for such an accept that waited more than 1,000 edges for a derandomizer slot, ``busy_o`` is
       set at ``G + 3`` and clear at ``G + 4``
   * - ``accept_kept_at_drop_edge``
     - ``tb_l1c_top``
     - an accept that finds 31 waiting copies because the copy of the 32nd started at ``A + 2`` is
       kept and its event equals the model's
   * - ``accept_dropped_at_drop_edge``
     - ``tb_l1c_top``
     - an accept whose 32nd waiting copy starts at ``A + 3`` is dropped, and the next event follows
       the drop as the model gives
   * - ``accept_three_before_readout_disable``, ``accept_two_before_readout_disable``,
       ``accept_one_before_readout_disable``, ``accept_at_readout_disable``,
       ``accept_one_after_readout_disable``, ``accept_two_after_readout_disable``,
       ``accept_three_after_readout_disable``
     - ``tb_l1c_top``
     - an accept strobed three, two or one edges before, at, or one, two or three edges after
       the ``pready_o`` edge of a write that clears ``CONTROL.readout_enable`` is taken or refused
       as the model gives, and no check of the testbench failed from four edges before the
       write to the end of the ``EVENT_COUNT``, ``CNT_REFUSED`` and ``CNT_L1A`` reads after the
       accept
   * - ``accept_three_before_readout_enable``, ``accept_two_before_readout_enable``,
       ``accept_one_before_readout_enable``, ``accept_at_readout_enable``,
       ``accept_one_after_readout_enable``, ``accept_two_after_readout_enable``,
       ``accept_three_after_readout_enable``
     - ``tb_l1c_top``
     - the same for a write that sets ``CONTROL.readout_enable``
   * - ``busy_fall_after_resync``, ``busy_fall_after_readout_enable``,
       ``busy_fall_after_phase_error``, ``busy_fall_after_first_bc0``
     - ``tb_l1c_top``
     - ``busy_o`` falls, as the model requires, on the edge after one at which a single cause
       held it: a resync, readout disabled, a fast-command phase error, or no BC0 since reset or
       a phase relearn
   * - ``accept_three_before_control_resync``, ``accept_two_before_control_resync``,
       ``accept_one_before_control_resync``, ``accept_at_control_resync``,
       ``accept_one_after_control_resync``, ``accept_two_after_control_resync``,
       ``accept_three_after_control_resync``
     - ``tb_l1c_top``
     - the same for a ``CONTROL.resync`` write that keeps ``CONTROL.readout_enable`` set
   * - ``accept_three_before_control_resync_disable``,
       ``accept_two_before_control_resync_disable``,
       ``accept_one_before_control_resync_disable``, ``accept_at_control_resync_disable``,
       ``accept_one_after_control_resync_disable``,
       ``accept_two_after_control_resync_disable``,
       ``accept_three_after_control_resync_disable``
     - ``tb_l1c_top``
     - the same for a ``CONTROL.resync`` write that clears ``CONTROL.readout_enable``
   * - ``rate_interval_closed``
     - ``l1c_ctrl_checker``
     - a rate interval ends
   * - ``rate_rejected_ecal_counted``, ``rate_rejected_hcal_counted``
     - ``l1c_ctrl_checker``
     - a rate interval ends with rejected ECAL or HCAL deposits counted
   * - ``rate_reject_result_read``
     - ``tb_l1c_top``
     - a read of ``RATE_REJECT_ECAL`` or ``RATE_REJECT_HCAL`` returns a value above zero that
       equals the model's
   * - ``rate_setting_written_before_close``, ``rate_setting_written_at_close``,
       ``rate_setting_written_after_close``
     - ``tb_l1c_top``
     - a ``RATE_INTERVAL`` or threshold write has its ``pready_o`` sampled one to three edges
       before a closing edge, at it, or one to three edges after it
   * - ``rate_setting_written_at_stray_close``
     - ``tb_l1c_top``
     - a ``RATE_INTERVAL`` or threshold write has its ``pready_o`` sampled at the closing edge of
       an interval that a BC0 before the orbit's last crossing closes
   * - ``apb_error_response``
     - ``l1c_ctrl_checker``
     - a transfer ends with PSLVERR
   * - ``apb_access_first_cycle_after_reset``
     - ``l1c_ctrl_checker``
     - an APB setup phase falls in the first cycle after reset
   * - ``reset_during_readout``
     - ``l1c_ctrl_checker``
     - reset is asserted while readout is enabled
   * - ``ctrl_counter_saturated``, ``ctrl_counter_cleared_at_saturation``
     - ``l1c_ctrl_checker``
     - a control error counter reaches 0xFFFF, and a write clears it from there
   * - ``ctrl_counter_clear_meets_count``
     - ``l1c_ctrl_checker``
     - a counter write clears a control counter at the edge at which a count of a strobe up to
       the write's own edge arrives
   * - ``spy_idle``, ``spy_armed``, ``spy_capturing``, ``spy_frozen``
     - ``l1c_spy_checker``
     - the spy buffer is in the state
   * - ``spy_rearm_while_armed``, ``spy_rearm_while_capturing``, ``spy_rearm_when_frozen``
     - ``l1c_spy_checker``
     - ``SPY_CONTROL.arm`` is written in the state
   * - ``spy_read_refused``
     - ``l1c_spy_checker``
     - a ``SPY_DATA`` read is refused while the buffer is busy
   * - ``spy_timing_lane_read``, ``spy_last_lane_read``
     - ``l1c_spy_checker``
     - ``SPY_DATA`` is read at a timing lane, or at lane 26
   * - ``spy_timing_lane26_read_back``
     - ``tb_l1c_top``
     - a ``SPY_DATA`` read of a payload word of lane 26 returns the word the testbench expects,
       with bits set
   * - ``spy_read_refused_while_settling``
     - ``l1c_spy_checker``
     - a ``SPY_DATA`` read is refused in the cycle after the last word is stored, while the read
       word is refilled
   * - ``spy_refill_before_write``
     - ``l1c_spy_checker``
     - a refill reads the buffer memory while a stored beat still waits to be written
   * - ``spy_refill_forwarded``
     - ``l1c_spy_checker``
     - a refill finds its row still waiting to be written and takes the word from the write
       register
   * - ``spy_reset_while_capturing``
     - ``l1c_spy_checker``
     - reset is asserted during a capture
   * - ``timing_lanes_masked_at_reset``
     - ``tb_l1c_top``
     - an aligned frame equal to the model's shows the three timing lanes missing while
       ``LANE_MASK`` holds them masked as at reset
   * - ``timing_lanes_joined_on_resync``
     - ``tb_l1c_top``
     - an aligned frame equal to the model's, sent after the write that unmasked the timing
       lanes, shows all three present
   * - ``timing_lanes_joined_behind_towers``
     - ``tb_l1c_top``
     - the same, with the timing lanes at more skew than every tower lane
   * - ``timing_lane_lost_unmasked``, ``timing_lane_lost_masked``
     - ``tb_l1c_top``
     - an aligned frame equal to the model's shows a cut timing lane missing, more than 60 edges
       after the cut, before the write that masks it or more than 60 edges after that write
   * - ``timing_lane_lost_masked_at_full_spread``
     - ``tb_l1c_top``
     - the same after the write that masks it, with the tower lanes 16 edges of skew apart, the
       timing lanes 16 edges apart and the cut lane at 0 or 16
   * - ``timing_crc_error_read_out``
     - ``tb_l1c_top``
     - an event equal to the model's carries a record with the CRC error bit of the corrupted
       timing lane
   * - ``flagged_deposits_kept``, ``every_flagged_deposit_rejected``,
       ``part_of_flagged_deposits_rejected``
     - ``tb_l1c_top``
     - a record of an event equal to the model's has flagged deposits, and none, every one or
       only some of them rejected
   * - ``ecal_and_hcal_rejected``
     - ``tb_l1c_top``
     - a record of an event equal to the model's has both ECAL and HCAL deposits rejected
   * - ``saturated_flagged_none_rejected``
     - ``tb_l1c_top``
     - with every timing bit set, a record of an event equal to the model's, read with the
       timing lanes present, counts 504 flagged ECAL and HCAL deposits and none rejected
   * - ``rejection_enabled_by_switch``
     - ``tb_l1c_top``
     - an event equal to the model's holds a record with flagged deposits and none rejected,
       followed by a record of the other bank with deposits rejected
   * - ``pileup_moved_by_rejection``
     - ``tb_l1c_top``
     - an aligned frame equal to the model's belongs to a crossing in which the testbench's own
       evaluation of the lane words finds a core tower that rejection moves across the pileup
       threshold


Cover point waivers
-------------------

A cover point that no test can reach is waived in a table in this section, with one row per
cover point: its name in the first cell and the reason in the second. The report reads the
table, fails on a waived point that is hit, and fails on a name that is no cover point. No cover
point is waived, so the section holds no table.


Formal proofs
-------------

``make formal`` runs every ``dv/formal/*.sby`` file with SymbiYosys, 240 s each, and fails unless
every proof ends in PASS. A time-out counts as a failure. Each proof reads the RTL and one of the
checkers that simulation binds, at a reduced size that the head of its file states, with a
harness in ``dv/formal`` that constrains the inputs as the specification allows.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Proof
     - Checker
     - Property
   * - ``bank_switch``
     - ``l1c_bank_switch_checker``
     - the read timebase flips the bank exactly at a requested crossing zero and holds it for the
       crossing (full size, unbounded)
   * - ``deskew_align``
     - ``l1c_deskew_align_checker``
     - a window opens only after 16 quiet cycles, lanes within 16 cycles of each other are all
       aligned, a larger skew leaves a lane out of alignment, and aligned crossing k is read
       2 + 10k edges after the latest arrival of the window, and timing lanes masked as at reset are
       neither aligned nor out of alignment (one tower lane and the three timing lanes,
       k-induction at depth 40)
   * - ``merge_rank``
     - ``l1c_merge_rank_checker``
     - after every merge the held list is the top of the old list and the new beat, in order,
       with zero in its empty places (3 slots, 2 held entries, k-induction at depth 4)
   * - ``out_order``
     - ``l1c_out_order_checker``
     - every output header carries the previous crossing plus one, or zero after a nonzero
       crossing, and wraps at the same crossing every orbit (k-induction at depth 40)
   * - ``out_slot``
     - ``l1c_out_order_checker``
     - every crossing read leaves as exactly one frame at the fixed slot with the same crossing
       number (k-induction at depth 30)
   * - ``out_spacing``
     - ``l1c_out_order_checker``
     - consecutive output headers are ten to nineteen cycles apart (unbounded)
   * - ``readout_order``
     - ``l1c_readout_flow_checker``
     - events leave in accept order with none lost, duplicated or made up (k-induction at
       depth 20)
   * - ``readout_busy``
     - ``l1c_readout_flow_checker``
     - an accept is dropped only while busy is asserted, and the pending count matches the
       queues (unbounded)
   * - ``readout_serve``
     - ``l1c_readout_flow_checker``
     - a complete event is never held longer than ``StallBound`` cycles (its derandomizer rows
       plus four) while the sink is ready (k-induction at depth 20)

The three output framer proofs run the receiver's read timebase with 4 lanes, 6-bit crossing
numbers, an orbit of 50 and a fixed latency of 8 edges. The readout proofs use 2 descriptors,
2 derandomizer events and 16 ring records, with the record stores and the window timing cut.


Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults of the RTL, one per row: the file, the line,
the operator, the unit testbench that must catch it, and the line before and after the fault.
``dv/mutants/draw.py`` draws the lines, half from control logic and half from datapath logic,
and applies the first operator of its fixed list that fits. A draw for a later change takes only
the lines that the change added or edited (``--since``), as rows 64 to 78 were drawn for the
timing lanes and out-of-time rejection, with 7 of the change's 7 control lines among them. Later
draws only add rows, and a row
leaves the table only when its line is gone or the mutant no longer builds.

``make mutants`` applies every row to its own copy of the RTL and runs the row's unit testbench.
A mutant is killed when that testbench fails. A build failure is no kill and fails the run. A
mutant that survives passes only when ``dv/mutants/dispositions.tsv`` waives it with a reason or
names a proof of equivalence, which ``dv/mutants/prove.sh`` runs again with Yosys on every
``make mutants``, or when ``dv/known_issues.txt`` lists it. Row 19 is proved equivalent: padding
entries of the jet sort network hold invalid keys, and every exchange moves a saturation bit
with its key, so an object word never receives a padding bit. Row 65 is proved equivalent too:
the framer's counts store is a four-entry flop array read with no latency, so the read strobe that
the row inverts drives no logic. No row is waived.


Results
-------

The figures below come from one ``.ci/run`` of commit 2fc8989 on a clean clone, the run that
also gives the project's measured results.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Result
     - Figure
     - Measured by
   * - Line coverage of the RTL
     - 97.6% (773 of 792 points)
     - ``make coverage``
   * - Branch coverage of the RTL
     - 98.4% (957 of 973 arms)
     - ``make coverage``
   * - Cover points
     - 217 of 217 hit, none waived
     - ``make coverage``
   * - Runs
     - 154 unit and top-level runs passed
     - ``make coverage``
   * - Formal proofs
     - nine of nine pass, all unbounded
     - ``make formal``
   * - Mutants
     - 62 rows, 60 killed, rows 19 and 65 proved equivalent, none waived
     - ``make mutants``


Line and branch coverage
------------------------

Line and branch points are counted in the RTL only. ``dv/coverage.vlt`` switches them off in the
testbenches and in ``rtl/check``, which leaves the cover points counted, and
``dv/coverage_exclusions.txt`` lists the files and constant functions left out of the figures,
each with its reason. Both figures must stay at or above 90%.

The points that no test counts are listed below. None of them can be counted from the block's
ports. Two groups are run by the tests but not counted by Verilator. A ``case`` in a function
that is called with the index of an unrolled loop is folded to one arm for each call, and the
arm counters are dropped. An ``if`` arm that ends in a ``return`` from a function is never
counted. Written with a single ``return`` in a copy of the RTL, the arms of ``output_et`` and
``pick_newest`` were counted by the ``l1c_cluster`` and ``l1c_link_rx`` unit tests.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Points
     - Line, branch
     - Reason
   * - ``l1c_tower_cal_table``, lines 108 to 111, the arms of ``table_word``
     - 4, 4
     - Called only with the index of an unrolled loop, so every evaluation of the read data
       runs all four arms, and their counters are dropped
   * - ``l1c_cluster``, line 142, the arm of ``output_et`` that returns 0xFFF
     - 0, 1
     - Ends in a ``return``. With a single ``return`` the ``l1c_cluster`` unit test takes it
       28,097 times, on saturated and clamped candidates
   * - ``l1c_lane_rx``, lines 343 to 347, the three arms of ``pick_newest`` that return an entry
     - 2, 3
     - End in a ``return``. With a single ``return`` the ``l1c_link_rx`` unit test takes them
       1,149,442, 290,138 and 77,678 times
   * - ``l1c_jet_finder``, lines 48 to 77, ``make_bin_first_column``, ``make_bin_width``,
       ``make_band_first_row`` and ``make_band_last_row``
     - 8, 4
     - Constant functions of localparams, evaluated during elaboration only
   * - ``l1c_jet_sort``, lines 55 to 65, ``make_register_after``
     - 3, 2
     - Constant function of a localparam, evaluated during elaboration only
   * - ``l1c_rate_counters``, line 126, the delay loop of the accepts
     - 1, 0
     - The accepts are delayed by one stage, so the loop over the further stages has no
       iteration
   * - ``l1c_deskew``, line 259, the arm that holds the lock wait counter at all ones
     - 0, 1
     - The wait ends once the counter passes ten times ``LOCK_CONFIG.timeout``, at most 655,351,
       so the 20-bit counter never reaches all ones while the wait lasts
   * - ``l1c_readout_copy``, line 137, the ``default`` arm of the copy state
     - 1, 1
     - The state has three values in two bits, and reset and every transition set one of them
