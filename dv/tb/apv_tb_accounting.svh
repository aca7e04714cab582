// Record accounting and track identity checks

class apv_tb_accounting;

  localparam int PHASE_LOST = 0;
  localparam int PHASE_POINTS = 1;
  localparam int PHASE_LATE = 2;
  localparam int PHASE_STOP = 3;
  localparam int SATURATED = 65535;

  // Batch under way
  int batch_records;
  int batch_trk;
  int batch_new;
  int batch_end;
  int batch_late_end;
  int phase;
  int last_end_slot;
  bit new_open;
  bit [31:0] new_id;
  bit [23:0] trk_frames[$];
  bit [23:0] new_frames[$];
  bit [23:0] lost_frames[$];
  bit trk_points[string];
  bit new_points[string];
  bit outcome[bit [31:0]];

  // Tracks alive after the records so far
  bit live[bit [31:0]];

  // Per-frame counts, by frame number
  int trk_count[int];
  int new_count[int];
  int stored[int];
  int detection_drops[int];
  int link_drops[int];
  int peaks[int];

  // Totals
  int batches;
  int first_batch_frame;
  int last_batch_frame;
  int frames_checked;
  int peaks_checked;
  int born;
  int ended;
  int ended_late;

  function new();
    clear();
  endfunction

  function void clear();
    end_batch();
    live.delete();
    trk_count.delete();
    new_count.delete();
    stored.delete();
    detection_drops.delete();
    link_drops.delete();
    peaks.delete();
    batches = 0;
    last_batch_frame = -1;
    frames_checked = 0;
    peaks_checked = 0;
    born = 0;
    ended = 0;
    ended_late = 0;
  endfunction

  function void end_batch();
    batch_records = 0;
    batch_trk = 0;
    batch_new = 0;
    batch_end = 0;
    batch_late_end = 0;
    phase = PHASE_LOST;
    last_end_slot = -1;
    new_open = 1'b0;
    trk_frames.delete();
    new_frames.delete();
    lost_frames.delete();
    trk_points.delete();
    new_points.delete();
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

  // Check one record against the rules of the record order and the counts
  function void check(bit [63:0] beat0, bit [63:0] beat1);
    bit [ 3:0] kind;
    bit [ 3:0] flags;
    bit [23:0] frame;
    bit [31:0] id;
    int        slot;
    int        section;

    kind = beat0[63:60];
    flags = beat0[59:56];
    frame = beat0[55:32];
    id = beat0[31:0];
    slot = int'(id[12:0]);
    batch_records++;

    if (new_open && !(kind == 4'd1 && id == new_id)) begin
      violation(frame, $sformatf("NEW id %0d is not followed by a TRK of the same ID", new_id));
    end
    if (kind inside {4'd1, 4'd2, 4'd3} && id[31:21] != '0) begin
      violation(frame, $sformatf("track ID 0x%08h has bits 31:21 set", id));
    end

    case (kind)
      // Point of a track in frame k+1
      4'd1: begin
        if (phase > PHASE_POINTS) violation(frame, "TRK record after a late or stop END");
        phase = PHASE_POINTS;
        if (new_open) begin
          new_open = 1'b0;
          if (beat1[15:0] != 16'd1) violation(frame, $sformatf("TRK after NEW id %0d has age %0d", id, beat1[15:0]));
        end else begin
          if (!live.exists(id)) violation(frame, $sformatf("TRK for id %0d, which is not a live track", id));
          if (outcome.exists(id)) violation(frame, $sformatf("track %0d has two outcomes in one batch", id));
        end
        outcome[id] = 1'b1;
        if (trk_points.exists(point(frame, beat1))) begin
          violation(frame, $sformatf("particle at x=%s y=%s joins two tracks (second is id %0d)",
                                     apv_tb_scoreboard::fixed(beat1[63:48]),
                                     apv_tb_scoreboard::fixed(beat1[47:32]), id));
        end
        trk_points[point(frame, beat1)] = 1'b1;
        trk_frames.push_back(frame);
        trk_count[int'(frame)] = (trk_count.exists(int'(frame)) ? trk_count[int'(frame)] : 0) + 1;
        batch_trk++;
      end

      // Birth, from a frame-k orphan
      4'd2: begin
        if (phase > PHASE_POINTS) violation(frame, "NEW record after a late or stop END");
        phase = PHASE_POINTS;
        if (live.exists(id)) violation(frame, $sformatf("NEW id %0d while a live track has that ID", id));
        if (beat1[15:0] != 16'd0) violation(frame, $sformatf("NEW id %0d has age %0d", id, beat1[15:0]));
        if (new_points.exists(point(frame, beat1))) begin
          violation(frame, "one frame-k orphan starts two tracks");
        end
        new_points[point(frame, beat1)] = 1'b1;
        live[id] = 1'b1;
        new_open = 1'b1;
        new_id = id;
        new_frames.push_back(frame);
        new_count[int'(frame)] = (new_count.exists(int'(frame)) ? new_count[int'(frame)] : 0) + 1;
        batch_new++;
        born++;
      end

      // End of a track, in slot order inside each reason
      4'd3: begin
        case (flags)
          4'd1: section = PHASE_LOST;
          4'd2: section = PHASE_LATE;
          4'd3: section = PHASE_STOP;
          default: violation(frame, $sformatf("END id %0d has reason %0d", id, flags));
        endcase
        if (section < phase) violation(frame, $sformatf("END reason %0d out of record order", flags));
        if (section != phase) last_end_slot = -1;
        phase = section;
        if (slot <= last_end_slot) begin
          violation(frame, $sformatf("END records not in slot order (slot %0d after %0d)", slot, last_end_slot));
        end
        last_end_slot = slot;
        if (!live.exists(id)) violation(frame, $sformatf("END for id %0d, which is not a live track", id));
        if (section != PHASE_STOP && outcome.exists(id)) begin
          violation(frame, $sformatf("track %0d has two outcomes in one batch", id));
        end
        if (beat1[31:16] != 16'd0) violation(frame, $sformatf("END id %0d has amp %0d", id, beat1[31:16]));
        outcome[id] = 1'b1;
        live.delete(id);
        if (section == PHASE_LOST) lost_frames.push_back(frame);
        if (section == PHASE_LATE) begin
          batch_late_end++;
          ended_late++;
        end
        batch_end++;
        ended++;
      end

      4'd4: check_eob(beat0, beat1);

      default: violation(frame, $sformatf("record of unknown type %0d", kind));
    endcase
  endfunction

  // Close a batch: its counts, its frame numbers and the exactly-once rule
  function void check_eob(bit [63:0] beat0, bit [63:0] beat1);
    int frame;
    int previous;
    bit late;
    bit skipped;

    frame = int'(beat0[55:32]);
    previous = frame - 1;
    late = beat0[56];
    skipped = beat0[57];

    if (batches == 0 && first_batch_frame >= 0 && frame != first_batch_frame) begin
      violation(frame, $sformatf("first EOB carries frame %0d, expected %0d with frames numbered from 0",
                                 frame, first_batch_frame));
    end
    if (last_batch_frame >= 0 && frame != last_batch_frame + 1) begin
      violation(frame, $sformatf("EOB frame %0d follows EOB frame %0d", frame, last_batch_frame));
    end
    if (beat1[63:48] != 16'(batch_trk) || beat1[47:32] != 16'(batch_new) || beat1[31:16] != 16'(batch_end)) begin
      violation(frame, $sformatf("EOB counts TRK %0d NEW %0d END %0d, the batch holds %0d, %0d and %0d",
                                 beat1[63:48], beat1[47:32], beat1[31:16], batch_trk, batch_new, batch_end));
    end
    foreach (trk_frames[i]) begin
      if (int'(trk_frames[i]) != frame) violation(frame, $sformatf("TRK of frame %0d in this batch", trk_frames[i]));
    end
    foreach (new_frames[i]) begin
      if (int'(new_frames[i]) != previous) violation(frame, $sformatf("NEW of frame %0d in this batch", new_frames[i]));
    end
    foreach (lost_frames[i]) begin
      if (int'(lost_frames[i]) != frame) violation(frame, $sformatf("END lost of frame %0d in this batch", lost_frames[i]));
    end
    if (batch_late_end > 0 && !late && !skipped) violation(frame, "late END records, but the EOB late bit is clear");
    if (skipped && batch_trk + batch_new > 0) violation(frame, "a skipped linking sent TRK or NEW records");

    // Stored, detection and link drop counts
    link_drops[previous] = int'(beat0[15:0]);
    if (stored.exists(previous)) check_frame(previous);

    // The last batch of a run ends every track and counts an empty stand-in frame, whose number
    // the first frame of the next run takes
    if (beat0[58]) begin
      if (live.size() != 0) violation(frame, $sformatf("%0d tracks still live after the stop batch", live.size()));
      note($sformatf("accounting: run ends with the batch of frame %0d", frame));
      batches++;
      last_batch_frame = frame;
      end_batch();
      return;
    end
    stored[frame] = int'(beat1[15:0]);
    detection_drops[frame] = int'(beat0[31:16]);
    if (peaks.exists(frame) && detection_drops[frame] != SATURATED) begin
      if (peaks[frame] != stored[frame] + detection_drops[frame]) begin
        violation(frame, $sformatf("%0d peaks detected, but %0d stored plus %0d detection drops",
                                   peaks[frame], stored[frame], detection_drops[frame]));
      end
      peaks_checked++;
    end

    batches++;
    last_batch_frame = frame;
    end_batch();
  endfunction

  // Every stored particle of a frame leaves as TRK, as NEW or as a link drop
  function void check_frame(int frame);
    int trk;
    int born_here;

    if (link_drops[frame] == SATURATED || stored[frame] == SATURATED) return;
    trk = trk_count.exists(frame) ? trk_count[frame] : 0;
    born_here = new_count.exists(frame) ? new_count[frame] : 0;
    if (stored[frame] != trk + born_here + link_drops[frame]) begin
      violation(frame, $sformatf("%0d particles stored, but %0d TRK plus %0d NEW plus %0d link drops",
                                 stored[frame], trk, born_here, link_drops[frame]));
    end
    frames_checked++;
  endfunction

  // A batch left open at the end of the run never got its EOB
  function void finish();
    if (batch_records > 0) begin
      fail($sformatf("accounting: %0d records after the last EOB (frame %0d) without an EOB",
                     batch_records, last_batch_frame));
    end
    note($sformatf(
         "accounting: %0d batches, exactly-once held on %0d frames, peaks on %0d frames, %0d tracks live",
         batches, frames_checked, peaks_checked, live.size()));
  endfunction

endclass
