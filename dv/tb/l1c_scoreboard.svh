// Output frame and readout event scoreboard

class l1c_scoreboard extends l1c_frame_checker;

  function new(l1c_tb_cfg cfg, l1c_tower_store store);
    super.new(cfg, store);
  endfunction

  // Check a complete readout event
  function void check_event(longint e, const ref bit [255:0] beats_q[$]);
    int seen_number;
    int beats;
    int number;
    int result;
    bit [63:0] expected;
    bit [63:0] seen;
    longint copy_start;
    longint copy_edge;
    longint overwritten;
    longint header_edge;
    l1c_group_e group;
    events++;
    seen_number = int'(beats_q[0][23:0]);
    result = l1c_model_next_event(seen_number, beats, number);
    if (result == -2) begin
      events_unexpected++;
      $display("[sb] ERROR edge %0d: event %0d seen, none expected", e, seen_number);
      return;
    end
    if (result == -1) begin
      events_lost++;
      $display("[sb] ERROR edge %0d: event %0d seen, expected %0d that must not be dropped", e,
               seen_number, number);
    end else if (result > 0) begin
      events_dropped += result;
      $display("[sb] event %0d follows %0d dropped event(s) accepted while busy", seen_number,
               result);
    end
    if (beats_q[0][59]) events_nodata++;
    if (beats_q[0][60]) events_crc_flag++;

    // The copy edge fixes the form, and the header beat follows it by four edges or more
    last_forms = l1c_model_event_forms();
    void'(l1c_model_event_copy_edges(copy_start, copy_edge, overwritten, header_edge));
    if (overwritten >= 0 && overwritten <= e && copy_edge >= 0 && overwritten > copy_edge)
      events_overwritten_data++;
    if (overwritten >= 0 && copy_edge >= 0 && overwritten <= copy_edge) events_overwritten_nodata++;
    if (last_forms == 1 && beats_q[0][59]) begin
      $display(
          "[sb] ERROR edge %0d: event %0d sent without data, its first crossing is overwritten after its copy edge %0d",
          e, seen_number, copy_edge);
      form_errors++;
    end else if (last_forms == 2 && !beats_q[0][59]) begin
      $display(
          "[sb] ERROR edge %0d: event %0d sent with data, its window was overwritten by its copy edge %0d or was not in the ring",
          e, seen_number, copy_edge);
      form_errors++;
    end
    if (copy_edge < 0 || header_edge < copy_edge + 4) begin
      $display(
          "[sb] ERROR edge %0d: event %0d header beat first shown at edge %0d, its copy edge is %0d",
          e, seen_number, header_edge, copy_edge);
      copy_errors++;
    end
    if (beats != beats_q.size()) begin
      note(GroupEventHeader, 0, $sformatf(
           "event %0d has %0d beats, expected %0d", seen_number, beats_q.size(), beats));
    end
    for (int b = 0; b < beats && b < beats_q.size(); b++)
    for (int w = 0; w < 4; w++) begin
      expected = 64'(l1c_model_event_word(b, w));
      seen = beats_q[b][64*w+:64];
      group = (b == 0) ? GroupEventHeader : record_group(((b - 1) % 6) * 4 + w);
      note(group, expected == seen, $sformatf(
           "event %0d beat %0d word %0d expected %016x seen %016x",
           seen_number,
           b,
           w,
           expected,
           seen
           ));
    end
    if (cfg.verbose > 0)
      $display(
          "[event] number %0d beats %0d crossing %0d length %0d%s%s at edge %0d",
          seen_number,
          beats_q.size(),
          beats_q[0][55:44],
          beats_q[0][58:56],
          pick(
              beats_q[0][59], " no-data", ""
          ),
          pick(
              beats_q[0][60], " crc", ""
          ),
          e
      );
  endfunction

  // Count every failure
  function int failures();
    int total;
    total = 0;
    for (int g = 0; g < GroupCount; g++) total += group_errors[g];
    for (int c = 0; c < 2; c++) begin
      total += reference_model_differ[c];
      total += reference_errors[c] + object_order_errors[c];
    end
    total += jet_ref_errors + jet_model_differ;
    return total + crc_chain_errors + valid_errors + sequence_errors + unexpected_frames + missing_frames +
        latency_bad + seed_exclusion_errors + seed_errors + sort_errors + events_lost + events_unexpected +
        form_errors + copy_errors;
  endfunction

  function void summary();
    real share;
    $display("[sb] frames %0d, aligned %0d, alignments %0d", frames, aligned_frames, alignments);
    $display("[sb] latency min %0d max %0d over %0d crossings, %0d not 32", latency_min,
             latency_max, latency_count, latency_bad);
    for (int g = 0; g < GroupCount; g++)
    $display("[sb]   %-14s checked %8d mismatches %6d", group_name[g], group_checked[g],
             group_errors[g]);
    $display(
        "[sb] crc chain %0d, lane valid %0d, sequence %0d, unexpected %0d, missing %0d, read within 20 edges of a resync %0d",
        crc_chain_errors, valid_errors, sequence_errors, unexpected_frames, missing_frames,
        resync_frames);
    $display("[sb] jets seen %0d, exclusion violations %0d, order violations %0d", jets_seen,
             seed_exclusion_errors, sort_errors);
    $display("[sb] seed check on %0d frames: %0d jets that are not seeds, %0d saturated jets",
             seed_frames, seed_errors, saturated_jets);
    if (require_ties) begin
      $display(
          "[sb] jet reference on %0d frames: %0d seen lists differ, %0d model lists differ, %0d seeds subtracted to ET 0",
          jet_frames, jet_ref_errors, jet_model_differ, dropped_confirmed);
      $display(
          "[sb] plateau tops with equal 9x9 sums, seeded and not: phi edge %0d and %0d, eta edge %0d and %0d, core %0d and %0d, %0d with unequal sums",
          tie_confirmed[TiePhiEdge][1], tie_confirmed[TiePhiEdge][0], tie_confirmed[TieEtaEdge][1],
          tie_confirmed[TieEtaEdge][0], tie_confirmed[TieCore][1], tie_confirmed[TieCore][0],
          uneven_confirmed);
    end
    for (int c = 0; c < 2; c++) begin
      $display(
          "[sb] %-6s objects expected %0d, seen %0d, field mismatches ET %0d position %0d saturation %0d shape %0d isolation %0d other %0d",
          class_name[c], object_expected[c], object_seen[c], field_errors[c][0],
          field_errors[c][1], field_errors[c][2], field_errors[c][3], field_errors[c][4],
          field_errors[c][5]);
      $display("[sb] %-6s isolated %0d, not isolated %0d (expected objects)", class_name[c],
               isolated_count[c], not_isolated_count[c]);
      $display(
          "[sb] %-6s testbench reference on %0d frames: %0d lists differ from the model, %0d seen lists differ, %0d from a neighbouring crossing, %0d order or range errors",
          class_name[c], reference_frames, reference_model_differ[c], reference_errors[c],
          reference_shifted[c], object_order_errors[c]);
      $display(
          "[sb] %-6s candidates at most %0d in a crossing and %0d in a row group, more than twelve in %0d crossings, %0d isolation flags that rho of a neighbouring crossing flips",
          class_name[c], candidates_most[c], group_most[c], crowded_frames[c], iso_sensitive[c]);
    end
    $display(
        "[sb] rho changed from the previous crossing in %0d of %0d frames, longest run of crossings with more than twelve candidates of both classes %0d",
        rho_changed_frames, reference_frames, crowded_run_longest);
    for (int c = 0; c < 2; c++) begin
      share = residual_total[c] > 0 ? 100.0 * real'(residual_pass[c]) / real'(residual_total[c]) : 100.0;
      $display(
          "[sb] %s ET residual: %0d of %0d above 20 GeV within max(1 LSB, 1%%) = %.2f%% (target 99.5%%), mean %.3f rms %.3f LSB",
          pick(c == 0, "jet", "e/gamma"), residual_pass[c], residual_total[c], share,
          residual_total[c] > 0 ? residual_sum[c] / residual_total[c] : 0.0,
          residual_total[c] > 0 ? $sqrt(residual_square[c] / residual_total[c]) : 0.0);
    end
    $display("[sb] events %0d, dropped %0d, lost %0d, unexpected %0d, no-data %0d, crc flag %0d",
             events, events_dropped, events_lost, events_unexpected, events_nodata,
             events_crc_flag);
    $display(
        "[sb] events whose window was overwritten after their accept: %0d after their copy edge, %0d at or before it, %0d form errors, %0d headers before their copy edge + 4",
        events_overwritten_data, events_overwritten_nodata, form_errors, copy_errors);
  endfunction

  // Stimulus the test asked for with +REQUIRE=
  function int require_errors();
    int total;
    total = 0;
    for (int c = 0; c < 2; c++) begin
      if (require_class[c] && (object_expected[c] == 0 || (seed_check && reference_frames == 0))) begin
        total++;
        $display("[tb] ERROR: no %s object was expected, so the test checks none", class_name[c]);
      end
      if (require_isolation && (isolated_count[c] == 0 || not_isolated_count[c] == 0)) begin
        total++;
        $display("[tb] ERROR: %s objects isolated %0d and not isolated %0d, both must occur",
                 class_name[c], isolated_count[c], not_isolated_count[c]);
      end
      if (require_isolation && (iso_sensitive[c] == 0 || rho_changed_frames == 0)) begin
        total++;
        $display("[tb] ERROR: no %s isolation flag depends on which crossing's rho is used",
                 class_name[c]);
      end
      if (require_dense && (group_most[c] < 28 || crowded_frames[c] == 0)) begin
        total++;
        $display(
            "[tb] ERROR: %s row group holds at most %0d candidates, %0d crossings above twelve",
            class_name[c], group_most[c], crowded_frames[c]);
      end
    end
    if (require_ties && (jet_frames == 0 ||
        tie_confirmed[TiePhiEdge][0] + tie_confirmed[TiePhiEdge][1] == 0 ||
        tie_confirmed[TieEtaEdge][0] + tie_confirmed[TieEtaEdge][1] == 0 ||
        tie_confirmed[TieCore][0] == 0 || tie_confirmed[TieCore][1] == 0 ||
        uneven_confirmed == 0 || dropped_confirmed == 0)) begin
      total++;
      $display(
          "[tb] ERROR: the tie scene did not confirm a plateau at the phi edge, at the eta edge and in the core, one with unequal sums and a seed subtracted to zero");
    end
    if (require_dense && crowded_run_longest < 10) begin
      total++;
      $display("[tb] ERROR: at most %0d consecutive crossings with more than twelve candidates",
               crowded_run_longest);
    end
    return total;
  endfunction

  // Every tower saturated: one object per class, on the quadrant 3 and side 1 chip only
  function int saturated_errors(int quadrant, int side);
    int total;
    int expected_jets;
    int expected[2];
    total = 0;
    expected_jets = (quadrant == 3 && side == 1) ? seed_frames : 0;
    if (saturated_jets != expected_jets || jets_seen != saturated_jets) begin
      total++;
      $display(
          "[tb] ERROR: saturated scene gives %0d jets (%0d at 0xFFF) in %0d frames, expected %0d",
          jets_seen, saturated_jets, seed_frames, expected_jets);
    end

    // The e/gamma object passes H/E only in crossings whose bank has EG_HOE of 1.0 or more
    expected[0] = (quadrant == 3 && side == 1) ? hoe_pass_frames : 0;
    expected[1] = (quadrant == 3 && side == 1) ? reference_frames : 0;
    for (int c = 0; c < 2; c++) begin
      bit ok;
      ok = reference_frames > 0 && lone_saturated[c] == expected[c] &&
          reference_objects[c] == lone_saturated[c];
      $display(
          "[tb] saturated scene: %0d %s objects in %0d frames, %0d alone at row 21 column 31 with ET 0xFFF, expected %0d",
          reference_objects[c], class_name[c], reference_frames, lone_saturated[c], expected[c]);
      if (!ok) begin
        total++;
        $display("[tb] ERROR: saturated scene %s objects differ from one seed on quadrant 3 side 1",
                 class_name[c]);
      end
    end
    return total;
  endfunction

  function bit residual_ok();
    if (residual_total[0] > 0 && 1000 * residual_pass[0] < 995 * residual_total[0]) return 0;
    if (residual_total[1] > 0 && 1000 * residual_pass[1] < 995 * residual_total[1])
      return 0;
    return 1;
  endfunction
endclass
