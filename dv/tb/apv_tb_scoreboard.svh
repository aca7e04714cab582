// In-order record scoreboard

class apv_tb_scoreboard;

  bit [63:0] expected_beat0[$];
  bit [63:0] expected_beat1[$];
  int received;
  int received_before_reset;
  int dump_fd;
  apv_tb_accounting accounting;
  bit exact;
  int expected_batches;
  int batches_override;

  function new(string expected_path, string dump_path);
    accounting = new();
    exact = 1'b1;
    batches_override = -1;
    load(expected_path);
    dump_fd = 0;
    if (dump_path != "") begin
      dump_fd = $fopen(dump_path, "w");
      if (dump_fd == 0) fail($sformatf("cannot write %s", dump_path));
    end
  endfunction

  function void load(string path);
    int fd;
    int line_number;
    string line;
    bit [63:0] beat0;
    bit [63:0] beat1;

    expected_beat0.delete();
    expected_beat1.delete();
    expected_batches = 0;
    accounting.first_batch_frame = -1;
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    forever begin
      if ($fgets(line, fd) == 0) break;
      line_number++;
      if (line.len() <= 1) continue;
      if ($sscanf(line, "%h %h", beat0, beat1) != 2) begin
        fail($sformatf("%s line %0d unparsed: %s", path, line_number, line));
      end
      expected_beat0.push_back(beat0);
      expected_beat1.push_back(beat1);
      if (beat0[63:60] == 4'd4) begin
        if (expected_batches == 0) accounting.first_batch_frame = int'(beat0[55:32]);
        expected_batches++;
      end
    end
    $fclose(fd);
    if (batches_override >= 0) expected_batches = batches_override;
  endfunction

  // Keep only the accounting and identity checks, for records that depend on cycle timing
  function void compare_accounting(string reason, int batches);
    exact = 1'b0;
    batches_override = batches;
    if (batches >= 0) expected_batches = batches;
    note($sformatf("scoreboard: exact record comparison skipped, because %s", reason));
    note($sformatf("scoreboard: waiting for %0d EOB records, checking accounting and track IDs only",
                   expected_batches));
  endfunction

  // Records before a reset must be a prefix of the run without it
  function void restart(string path);
    received_before_reset += received;
    note($sformatf(
         "scoreboard: %0d records matched before the reset, now comparing with %s", received, path
         ));
    received = 0;
    accounting.clear();
    load(path);
  endfunction

  function int expected_count();
    return expected_beat0.size();
  endfunction

  function bit complete();
    if (!exact) return accounting.batches >= expected_batches;
    return received >= expected_beat0.size();
  endfunction

  function void close();
    accounting.finish();
    if (dump_fd != 0) $fclose(dump_fd);
    dump_fd = 0;
  endfunction

  // Compare one record with the next expected one
  function void check_record(bit [63:0] beat0, bit [63:0] beat1);
    if (dump_fd != 0) begin
      $fdisplay(dump_fd, "%016h %016h", beat0, beat1);
      $fflush(dump_fd);
    end

    if (!exact) begin
      accounting.check(beat0, beat1);
      if (accounting.batches > expected_batches) begin
        fail($sformatf("batch %0d was not expected, %0d EOB records expected", accounting.batches,
                       expected_batches));
      end
      received++;
      return;
    end

    if (received >= expected_beat0.size()) begin
      $display("record %0d was not expected:", received);
      $display("  actual   %016h %016h  %s", beat0, beat1, decode(beat0, beat1));
      fail($sformatf("extra record %0d after the %0d expected", received, expected_beat0.size()));
    end

    if (beat0 != expected_beat0[received] || beat1 != expected_beat1[received]) begin
      if (received > 0) begin
        $display("record %0d matched:", received - 1);
        $display("  %016h %016h  %s", expected_beat0[received-1], expected_beat1[received-1],
                 decode(expected_beat0[received-1], expected_beat1[received-1]));
      end
      $display("record %0d differs:", received);
      $display("  expected %016h %016h  %s", expected_beat0[received], expected_beat1[received],
               decode(expected_beat0[received], expected_beat1[received]));
      $display("  actual   %016h %016h  %s", beat0, beat1, decode(beat0, beat1));
      fail($sformatf("record %0d of %0d differs", received, expected_beat0.size()));
    end

    accounting.check(beat0, beat1);
    received++;
  endfunction

  static function string fixed(bit [15:0] value);
    return $sformatf("%0d.%05d", value >> 5, (value & 16'd31) * 3125);
  endfunction

  static function string decode(bit [63:0] beat0, bit [63:0] beat1);
    bit    [ 3:0] kind;
    bit    [ 3:0] flags;
    bit    [23:0] frame;
    bit    [31:0] id;
    string        x;
    string        y;
    string        body;
    string        reason;

    kind = beat0[63:60];
    flags = beat0[59:56];
    frame = beat0[55:32];
    id = beat0[31:0];
    x = fixed(beat1[63:48]);
    y = fixed(beat1[47:32]);
    body = $sformatf("x=%s y=%s amp=%0d age=%0d", x, y, beat1[31:16], beat1[15:0]);

    case (kind)
      4'd1, 4'd2: begin
        return $sformatf(
            "%s f=%0d id=%0d (gen %0d slot %0d) %s fallback=%0d sat=%0d",
            (kind == 4'd1) ? "TRK" : "NEW",
            frame,
            id,
            id[20:13],
            id[12:0],
            body,
            flags[0],
            flags[1]
        );
      end
      4'd3: begin
        case (flags)
          4'd1: reason = "lost";
          4'd2: reason = "late";
          4'd3: reason = "stop";
          default: reason = $sformatf("reason%0d", flags);
        endcase
        return $sformatf(
            "END f=%0d id=%0d (gen %0d slot %0d) reason=%s %s",
            frame,
            id,
            id[20:13],
            id[12:0],
            reason,
            body
        );
      end
      4'd4: begin
        return $sformatf(
            "EOB f=%0d late=%0d skipped=%0d stop=%0d counts_lost=%0d det_drops=%0d link_drops=%0d trk=%0d new=%0d end=%0d stored=%0d",
            frame,
            flags[0],
            flags[1],
            flags[2],
            flags[3],
            beat0[31:16],
            beat0[15:0],
            beat1[63:48],
            beat1[47:32],
            beat1[31:16],
            beat1[15:0]
        );
      end
      default: return $sformatf("type %0d (unknown)", kind);
    endcase
  endfunction

endclass
