// Record accounting and track identity checks

class apv_tb_accounting;

  localparam int PHASE_ENDS = 0;
  localparam int PHASE_GIVEN_UP = 1;
  localparam int PHASE_POINTS = 2;
  localparam int PHASE_CUT = 3;
  localparam int PHASE_STOP = 4;
  localparam int SATURATED = 65535;
  localparam int AGE_LIMIT = 4095;
  localparam int GAP_LIMIT = 3;

  // Batch under way
  int batch_records;
  int batch_trk;
  int batch_new;
  int batch_end;
  int batch_late_end;
  int batch_stop_end;
  int batch_cut_end;
  int batch_given_up_end;
  int phase;
  int last_end_slot;
  bit [23:0] record_frames[$];
  bit points[string];
  bit [31:0] coasted_late[$];
  bit outcome[bit [31:0]];

  // Tracks alive after the records so far, with what their records say about them
  bit live[bit [31:0]];
  int live_age[bit [31:0]];
  int live_gap[bit [31:0]];
  bit live_one_point[bit [31:0]];

  // Peaks the model detected, by frame number
  int peaks[int];

  // Every batch so far, in order
  int batch_frame[$];
  bit batch_late[$];
  bit batch_skipped[$];
  int batch_trk_count[$];

  // Totals
  int batches;
  int first_batch_frame;
  int last_batch_frame;
  bit last_was_stop;
  int frames_checked;
  int peaks_checked;
  int stop_batches;
  int lost_batches;
  int born;
  int ended;
  int ended_late;
  longint link_drop_total;

  function new();
    clear();
  endfunction

  function void clear();
    end_batch();
    live.delete();
    live_age.delete();
    live_gap.delete();
    live_one_point.delete();
    peaks.delete();
    batch_frame.delete();
    batch_late.delete();
    batch_skipped.delete();
    batch_trk_count.delete();
    batches = 0;
    last_batch_frame = -1;
    last_was_stop = 1'b0;
    frames_checked = 0;
    peaks_checked = 0;
    stop_batches = 0;
    lost_batches = 0;
    born = 0;
    ended = 0;
    ended_late = 0;
    link_drop_total = 0;
  endfunction

  function void end_batch();
    batch_records = 0;
    batch_trk = 0;
    batch_new = 0;
    batch_end = 0;
    batch_late_end = 0;
    batch_stop_end = 0;
    batch_cut_end = 0;
    batch_given_up_end = 0;
    phase = PHASE_ENDS;
    last_end_slot = -1;
    record_frames.delete();
    coasted_late.delete();
    points.delete();
    outcome.delete();
  endfunction

  // Peaks the model detected per frame, as "<frame> <peaks>" lines
  function void load_peaks(string path);
    int fd;
    string line;
    int frame;
    int count;

    peaks.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      note($sformatf("accounting: no %s, peaks not checked", path));
      return;
    end
    forever begin
      if ($fgets(line, fd) == 0) break;
      if (line.len() <= 1) continue;
      if ($sscanf(line, "%d %d", frame, count) != 2) fail($sformatf("%s unparsed: %s", path, line));
      peaks[frame] = count;
    end
    $fclose(fd);
  endfunction

  function void violation(int frame, string rule);
    fail($sformatf("accounting, frame %0d: %s", frame, rule));
  endfunction

  static function string point(bit [23:0] frame, bit [63:0] beat1);
    return $sformatf("%0d %0d %0d %0d", frame, beat1[63:48], beat1[47:32], beat1[31:16]);
  endfunction

  static function int next_age(int age);
    return (age < AGE_LIMIT) ? age + 1 : AGE_LIMIT;
  endfunction

  // A particle leaves as one TRK or one NEW, never both
  function void claim_point(bit [23:0] frame, bit [63:0] beat1, bit [31:0] id);
    string key;

    key = point(frame, beat1);
    if (points.exists(key)) begin
      violation(frame, $sformatf(
                "particle at x=%s y=%s leaves twice (second time as id %0d)",
                apv_tb_scoreboard::fixed(
                    beat1[63:48]
                ),
                apv_tb_scoreboard::fixed(
                    beat1[47:32]
                ),
                id
                ));
    end
    points[key] = 1'b1;
  endfunction

  // Check one record against the rules of the record order and the track state
  function void check(bit [63:0] beat0, bit [63:0] beat1);
    bit [ 3:0] kind;
    bit [ 3:0] flags;
    bit [23:0] frame;
    bit [31:0] id;
    int        slot;
    int        section;
    int        age;
    int        expected_age;

    kind = beat0[63:60];
    flags = beat0[59:56];
    frame = beat0[55:32];
    id = beat0[31:0];
    slot = int'(id[12:0]);
    age = int'(beat1[15:0]);
    batch_records++;

    if (kind inside {4'd1, 4'd2, 4'd3}) begin
      if (id[31:21] != '0) violation(frame, $sformatf("track ID 0x%08h has bits 31:21 set", id));
      record_frames.push_back(frame);
    end

    case (kind)
      // Point of a live track
      4'd1: begin
        if (phase > PHASE_POINTS)
          violation(frame, "TRK record after a late END of a cut walk or a stop END");
        phase = PHASE_POINTS;
        if (!live.exists(id))
          violation(frame, $sformatf("TRK for id %0d, which is not a live track", id));
        if (outcome.exists(id))
          violation(frame, $sformatf("track %0d has two outcomes in one batch", id));
        expected_age = next_age(live_age[id]);
        if (age != expected_age) begin
          violation(frame, $sformatf(
                    "TRK id %0d has age %0d, expected %0d%s",
                    id,
                    age,
                    expected_age,
                    live_one_point[id] ? " after its NEW" : ""
                    ));
        end
        outcome[id] = 1'b1;
        live_age[id] = age;
        live_gap[id] = 0;
        live_one_point[id] = 1'b0;
        claim_point(frame, beat1, id);
        batch_trk++;
      end

      // Start of a one-point track
      4'd2: begin
        if (phase > PHASE_POINTS)
          violation(frame, "NEW record after a late END of a cut walk or a stop END");
        phase = PHASE_POINTS;
        if (live.exists(id))
          violation(frame, $sformatf("NEW id %0d while a live track has that ID", id));
        if (age != 0) violation(frame, $sformatf("NEW id %0d has age %0d", id, age));
        claim_point(frame, beat1, id);
        live[id] = 1'b1;
        live_age[id] = 0;
        live_gap[id] = 0;
        live_one_point[id] = 1'b1;
        outcome[id] = 1'b1;
        batch_new++;
        born++;
      end

      // End of a track: lost and late in slot order, late ones of a given-up linking in slot order again,
      // late ones after a cut walk, then stop
      4'd3: begin
        case (flags)
          4'd1: section = PHASE_ENDS;
          4'd2: begin
            if (phase >= PHASE_POINTS) section = PHASE_CUT;
            else if (phase == PHASE_GIVEN_UP || slot <= last_end_slot) section = PHASE_GIVEN_UP;
            else section = PHASE_ENDS;
          end
          4'd3: section = PHASE_STOP;
          default: violation(frame, $sformatf("END id %0d has reason %0d", id, flags));
        endcase
        if (section < phase)
          violation(frame, $sformatf("END reason %0d out of record order", flags));
        if (section != phase) last_end_slot = -1;
        phase = section;
        if (slot <= last_end_slot) begin
          violation(frame, $sformatf(
                    "END records not in slot order (slot %0d after %0d)", slot, last_end_slot));
        end
        last_end_slot = slot;
        if (!live.exists(id))
          violation(frame, $sformatf("END for id %0d, which is not a live track", id));
        if (outcome.exists(id))
          violation(frame, $sformatf("track %0d has two outcomes in one batch", id));
        if (beat1[31:16] != 16'd0)
          violation(frame, $sformatf("END id %0d has amp %0d", id, beat1[31:16]));

        // A stopped track has coasted in the coast and end pass of the same batch, and an established
        // track that ends in a given-up linking has coasted there unless it held a particle
        expected_age = (section == PHASE_STOP) ? next_age(live_age[id]) : live_age[id];
        if (section == PHASE_GIVEN_UP && !live_one_point[id] && age == next_age(live_age[id]))
          expected_age = age;

        // A given-up linking whose late END records keep the slot order looks like a deadline until its EOB
        if (section == PHASE_ENDS && flags == 4'd2 && !live_one_point[id] && age == next_age(
                live_age[id]
            ) && age != live_age[id]) begin
          expected_age = age;
          coasted_late.push_back(id);
        end
        if (age != expected_age) begin
          violation(frame, $sformatf(
                    "END id %0d reason %0d has age %0d, expected %0d%s",
                    id,
                    flags,
                    age,
                    expected_age,
                    live_one_point[id] ? " for a one-point track" : ""
                    ));
        end
        if (section == PHASE_STOP && live_one_point[id]) begin
          violation(frame, $sformatf("one-point track %0d ends with reason stop, not lost", id));
        end
        outcome[id] = 1'b1;
        live.delete(id);
        live_age.delete(id);
        live_gap.delete(id);
        live_one_point.delete(id);
        if (flags == 4'd2) begin
          batch_late_end++;
          ended_late++;
        end
        if (section == PHASE_STOP) batch_stop_end++;
        if (section == PHASE_CUT) batch_cut_end++;
        if (section == PHASE_GIVEN_UP) batch_given_up_end++;
        batch_end++;
        ended++;
      end

      4'd4: check_eob(beat0, beat1);

      default: violation(frame, $sformatf("record of unknown type %0d", kind));
    endcase
  endfunction

  // Close a batch: its counts, its frame numbers, the tracks that coasted and the exactly-once rule
  function void check_eob(bit [63:0] beat0, bit [63:0] beat1);
    int frame;
    bit late;
    bit skipped;
    bit stop;
    bit counts_lost;
    int stored;
    int detection_drops;
    int link_drops;

    frame = int'(beat0[55:32]);
    late = beat0[56];
    skipped = beat0[57];
    stop = beat0[58];
    counts_lost = beat0[59];
    detection_drops = int'(beat0[31:16]);
    link_drops = int'(beat0[15:0]);
    stored = int'(beat1[15:0]);

    // Frame numbers: one batch a frame, and the stop batch shares its number with the next run's first
    if (batches == 0 && first_batch_frame >= 0 && frame != first_batch_frame) begin
      violation(frame, $sformatf(
                "first EOB carries frame %0d, expected %0d", frame, first_batch_frame));
    end
    if (last_batch_frame >= 0 && last_was_stop && frame != last_batch_frame) begin
      violation(frame, $sformatf(
                "EOB frame %0d follows the stop batch of frame %0d, expected the same number",
                frame,
                last_batch_frame
                ));
    end
    if (last_batch_frame >= 0 && !last_was_stop && frame != last_batch_frame + 1) begin
      violation(frame, $sformatf("EOB frame %0d follows EOB frame %0d", frame, last_batch_frame));
    end
    foreach (record_frames[i]) begin
      if (int'(record_frames[i]) != frame) begin
        violation(frame, $sformatf(
                  "record of frame %0d in the batch of frame %0d", record_frames[i], frame));
      end
    end

    // Record counts and flags
    if (beat1[63:48] != 16'(batch_trk) || beat1[47:32] != 16'(batch_new) || beat1[31:16] != 16'(batch_end)) begin
      violation(frame, $sformatf(
                "EOB counts TRK %0d NEW %0d END %0d, the batch holds %0d, %0d and %0d",
                beat1[63:48],
                beat1[47:32],
                beat1[31:16],
                batch_trk,
                batch_new,
                batch_end
                ));
    end
    if (batch_late_end > 0 && !late)
      violation(frame, "late END records, but the EOB late bit is clear");
    if (skipped && !late) violation(frame, "a skipped linking without the late bit");
    if (skipped && batch_trk + batch_new > 0)
      violation(frame, "a skipped linking sent TRK or NEW records");
    if (skipped && live.size() != 0) begin
      violation(frame, $sformatf("%0d tracks still live after a skipped linking", live.size()));
    end
    if (batch_stop_end > 0 && !stop)
      violation(frame, "END records with reason stop, but the EOB stop bit is clear");
    if (batch_cut_end > 0 && link_drops == 0) begin
      violation(frame,
                "late END records after the walk, but no late drop shows that the walk was cut");
    end
    if (coasted_late.size() > 0 && (!late || skipped || batch_trk + batch_new > 0 || link_drops != stored)) begin
      violation(frame, $sformatf(
                "late END id %0d gives the coasted age, but the batch is not a given-up linking",
                coasted_late[0]
                ));
    end
    if (batch_given_up_end > 0 && (batch_trk + batch_new > 0 || link_drops != stored)) begin
      violation(frame, $sformatf(
                "late END records restart the slot order, but the batch sends %0d TRK and NEW and drops %0d of %0d particles",
                batch_trk + batch_new,
                link_drops,
                stored
                ));
    end

    // Tracks without a record in this batch coasted, which a one-point track never does
    foreach (live[id]) begin
      if (outcome.exists(id)) continue;
      if (live_one_point[id]) begin
        violation(frame, $sformatf(
                  "one-point track %0d has neither TRK nor END in the batch after its NEW", id));
      end
      live_age[id] = next_age(live_age[id]);
      live_gap[id]++;
      if (live_gap[id] > GAP_LIMIT) begin
        violation(frame, $sformatf("track %0d has coasted %0d batches in a row", id, live_gap[id]));
      end
    end

    if (link_drops != SATURATED) link_drop_total += link_drops;
    batch_frame.push_back(frame);
    batch_late.push_back(late);
    batch_skipped.push_back(skipped);
    batch_trk_count.push_back(batch_trk);
    batches++;
    last_batch_frame = frame;
    last_was_stop = stop;

    // The last batch of a run ends every track and reports the empty stand-in frame
    if (stop) begin
      if (live.size() != 0)
        violation(frame, $sformatf("%0d tracks still live after the stop batch", live.size()));
      if (batch_trk + batch_new != 0 || stored != 0 || link_drops != 0) begin
        violation(frame, $sformatf(
                  "stop batch reports %0d TRK, %0d NEW, %0d stored and %0d link drops",
                  batch_trk,
                  batch_new,
                  stored,
                  link_drops
                  ));
      end
      note($sformatf("accounting: run ends with the batch of frame %0d", frame));
      stop_batches++;
      end_batch();
      return;
    end

    // A batch whose counts left the history reports zeros and is flagged, so it is not balanced
    if (counts_lost) begin
      if (stored != 0 || detection_drops != 0) begin
        violation(frame, $sformatf(
                  "counts-lost EOB reports %0d stored and %0d detection drops, expected 0",
                  stored,
                  detection_drops
                  ));
      end
      note($sformatf("accounting: batch of frame %0d has lost its counts", frame));
      lost_batches++;
      end_batch();
      return;
    end

    // Every stored particle of the frame leaves in this batch, as TRK, as NEW or as a link drop
    if (stored != SATURATED && link_drops != SATURATED) begin
      if (stored != batch_trk + batch_new + link_drops) begin
        violation(frame, $sformatf(
                  "%0d particles stored, but %0d TRK plus %0d NEW plus %0d link drops",
                  stored,
                  batch_trk,
                  batch_new,
                  link_drops
                  ));
      end
      frames_checked++;
    end
    if (peaks.exists(frame) && detection_drops != SATURATED) begin
      if (peaks[frame] != stored + detection_drops) begin
        violation(frame, $sformatf(
                  "%0d peaks detected, but %0d stored plus %0d detection drops",
                  peaks[frame],
                  stored,
                  detection_drops
                  ));
      end
      peaks_checked++;
    end
    end_batch();
  endfunction

  // After the first late batch, a batch with TRK records and no late bit must come within the given count
  function void check_recovery(int limit);
    int first_late;
    int recovered;

    first_late = -1;
    foreach (batch_late[i]) begin
      if (batch_late[i]) begin
        first_late = i;
        break;
      end
    end
    if (first_late < 0)
      fail("late recovery: no batch was late, so the case did not force a late linking");
    if (batch_skipped[first_late]) begin
      fail($sformatf(
           "late recovery: the batch of frame %0d was skipped, not just late",
           batch_frame[first_late]
           ));
    end
    recovered = -1;
    for (int i = first_late + 1; i < batch_late.size() && i <= first_late + limit; i++) begin
      if (!batch_late[i] && batch_trk_count[i] > 0) begin
        recovered = i;
        break;
      end
    end
    if (recovered < 0) begin
      fail($sformatf(
           "late recovery: none of the %0d batches after the late batch of frame %0d has TRK records and no late bit",
           limit,
           batch_frame[first_late]
           ));
    end
    for (int i = recovered + 1; i < batch_late.size(); i++) begin
      if (batch_late[i])
        fail($sformatf("late recovery: the batch of frame %0d is late again", batch_frame[i]));
    end
    note($sformatf(
         "late recovery: batch of frame %0d late, batch of frame %0d has %0d TRK records and is on time",
         batch_frame[first_late],
         batch_frame[recovered],
         batch_trk_count[recovered]
         ));
  endfunction

  // A batch left open at the end of the run never got its EOB
  function void finish();
    if (batch_records > 0) begin
      fail($sformatf(
           "accounting: %0d records after the last EOB (frame %0d) without an EOB",
           batch_records,
           last_batch_frame
           ));
    end
    if (frames_checked + stop_batches + lost_batches != batches) begin
      fail($sformatf(
           "accounting: %0d of %0d batches were balanced, %0d stop batches and %0d with lost counts",
           frames_checked,
           batches,
           stop_batches,
           lost_batches
           ));
    end
    note($sformatf(
         "accounting: %0d batches, exactly-once closed in its own batch for %0d frames, peaks on %0d frames, %0d stop batches, %0d with lost counts, %0d tracks live",
         batches,
         frames_checked,
         peaks_checked,
         stop_batches,
         lost_batches,
         live.size()
         ));
  endfunction

endclass
