// Sensor model with blanking and stalls

class apv_tb_sensor;

  virtual apv_tb_pix_if vif;
  apv_tb_axil_master axil;
  apv_tb_reset reset;
  apv_tb_scoreboard scoreboard;
  apv_tb_host_monitor monitor;
  string case_dir;
  string beats_path;
  int stall_pct;
  int hblank;
  int vblank;
  longint reset_beat;
  int reset_record;
  bit first_cycle;

  int reg_beat[$];
  byte reg_kind[$];
  bit [7:0] reg_addr[$];
  bit [31:0] reg_data[$];
  bit [31:0] reg_extra[$];

  longint pause_beat[$];
  int pause_cycles[$];
  int pause_index;
  longint pause_idle;
  int pauses_behind_tail;
  int row_beats;
  bit row_joined;
  bit waited;

  longint beats_sent;
  bit stream_done;
  int frames_started;
  longint frame_start;
  longint longest_frame;

  function new(virtual apv_tb_pix_if vif, apv_tb_axil_master axil, apv_tb_reset reset,
               apv_tb_scoreboard scoreboard, string case_dir);
    this.vif = vif;
    this.axil = axil;
    this.reset = reset;
    this.scoreboard = scoreboard;
    this.case_dir = case_dir;
    reset_beat = -1;
    reset_record = -1;
    beats_path = {case_dir, "/beats.txt"};
    load_writes({case_dir, "/actions.txt"});
  endfunction

  function void idle();
    vif.tvalid = 1'b0;
    vif.tdata  = '0;
    vif.tuser  = 1'b0;
    vif.tlast  = 1'b0;
  endfunction

  // Register accesses, one a line: beat, kind (W, S, R or I), address, data, strobe or mask
  function void load_writes(string path);
    int fd;
    int line_number;
    int beat;
    string kind;
    bit [7:0] addr;
    bit [31:0] data;
    bit [31:0] extra;
    string line;

    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    forever begin
      if ($fgets(line, fd) == 0) break;
      line_number++;
      if (line.len() <= 1) continue;
      if ($sscanf(
              line, "%d %s %h %h %h", beat, kind, addr, data, extra
          ) != 5 || !(kind inside {"W", "S", "R", "I"})) begin
        fail($sformatf("%s line %0d unparsed: %s", path, line_number, line));
      end
      if (reg_beat.size() > 0 && beat < reg_beat[$]) begin
        fail($sformatf("%s line %0d: beat index %0d goes backwards", path, line_number, beat));
      end
      reg_beat.push_back(beat);
      reg_kind.push_back(kind.getc(0));
      reg_addr.push_back(addr);
      reg_data.push_back(data);
      reg_extra.push_back(extra);
    end
    $fclose(fd);
  endfunction

  // Pauses, given as beat:cycles pairs in stream order
  function void load_pauses(string text);
    longint value;
    longint beat;
    bit have_digit;
    bit have_beat;
    byte character;

    for (int i = 0; i <= text.len(); i++) begin
      character = (i < text.len()) ? text[i] : ",";
      if (character >= "0" && character <= "9") begin
        value = value * 10 + longint'(character - "0");
        have_digit = 1'b1;
      end else if (character == ":" && have_digit && !have_beat) begin
        beat = value;
        have_beat = 1'b1;
        value = 0;
        have_digit = 1'b0;
      end else if (character == "," && have_digit && have_beat && value > 0) begin
        if (pause_beat.size() > 0 && beat <= pause_beat[$]) begin
          fail($sformatf("+pauses: beat %0d does not follow beat %0d", beat, pause_beat[$]));
        end
        pause_beat.push_back(beat);
        pause_cycles.push_back(int'(value));
        value = 0;
        have_digit = 1'b0;
        have_beat = 1'b0;
      end else begin
        fail($sformatf("+pauses unparsed at character %0d: %s", i, text));
      end
    end
  endfunction

  // Wait one cycle without a beat
  task idle_cycle();
    @(posedge vif.clk);
    waited = 1'b1;
  endtask

  // Make one register access due before a beat
  task access (int index);
    case (reg_kind[index])
      "W": axil.write(reg_addr[index], reg_data[index], 4'(reg_extra[index]));
      "R": axil.check_read(reg_addr[index], reg_data[index], reg_extra[index]);
      "I": axil.wait_irq(reg_data[index][0], 4096);
      default: fail($sformatf("write placed on beat %0d was passed", reg_beat[index]));
    endcase
  endtask

  // Offer a beat and a write so that both are taken at the same edge
  task offer_with_write(int index, bit [39:0] tdata, bit tuser, bit tlast, bit now);
    bit taken;
    bit aw_done;
    bit w_done;

    if (now) begin
      vif.tvalid <= 1'b1;
      vif.tdata  <= tdata;
      vif.tuser  <= tuser;
      vif.tlast  <= tlast;
      axil.offer_write(reg_addr[index], reg_data[index], 4'(reg_extra[index]), 1'b0);

      // Nothing is taken in the first cycle after reset, and both are taken in the second
      @(posedge vif.clk);
      if (vif.tready || axil.vif.awready || axil.vif.wready) begin
        fail($sformatf(
             "port ready in the first cycle after reset (tready %0d awready %0d wready %0d)",
             vif.tready,
             axil.vif.awready,
             axil.vif.wready
             ));
      end
    end else begin
      axil.wait_write_ready(64);
      vif.tvalid = 1'b1;
      vif.tdata  = tdata;
      vif.tuser  = tuser;
      vif.tlast  = tlast;
      axil.offer_write(reg_addr[index], reg_data[index], 4'(reg_extra[index]), 1'b1);
    end
    @(posedge vif.clk);
    taken   = vif.tready;
    aw_done = axil.vif.awready;
    w_done  = axil.vif.wready;
    if (!taken) fail($sformatf("beat %0d offered with a write was not taken at once", beats_sent));
    if (!aw_done || !w_done) begin
      fail($sformatf(
           "write 0x%02h offered with beat %0d was not taken in the same cycle (awready %0d wready %0d)",
           reg_addr[index],
           beats_sent,
           aw_done,
           w_done
           ));
    end
    note($sformatf(
         "sensor: write 0x%02h = 0x%08h taken in the cycle of beat %0d (tuser %0d)",
         reg_addr[index],
         reg_data[index],
         beats_sent,
         tuser
         ));
    vif.tvalid <= 1'b0;
    axil.finish_write(reg_addr[index], reg_data[index], aw_done, w_done);
  endtask

  // A reset placed after a record must cut a batch that the host holds back, before its linking finishes
  task check_held_output();
    bit [31:0] cycles;
    bit [31:0] tracks;
    bit [1:0] resp;
    int batch_records;
    int finished_live;
    int running_live;
    string cut;

    axil.read(8'h70, cycles, resp);
    axil.read(8'h80, tracks, resp);
    batch_records = monitor.batch_records;
    finished_live = monitor.live_at_last_batch_start;
    running_live = monitor.live_at_batch_start;
    cut = $sformatf(
        "reset after %0d records, %0d of them in the batch in progress",
        scoreboard.received,
        batch_records
    );
    if (!monitor.rec.tvalid) fail($sformatf("%s: no record beat waits at the output", cut));
    if (batch_records == 0) fail($sformatf("%s: the reset cuts no batch", cut));

    // The LINK figures still describe the linking before, or no linking when this is the first batch
    if (monitor.batches == 0) begin
      if (cycles != 0) begin
        fail($sformatf(
             "%s: LINK_CYCLES reads %0d, so the first linking after reset has finished", cut, cycles
             ));
      end
    end else if (finished_live == running_live) begin
      fail($sformatf(
           "%s: %0d tracks were live at the start of both linkings, so LINK_TRACKS cannot tell whether the batch's linking has finished",
           cut,
           running_live
           ));
    end else if (tracks != 32'(finished_live)) begin
      fail($sformatf(
           "%s: LINK_TRACKS reads %0d, not %0d, so the linking of the batch in progress has finished",
           cut,
           tracks,
           finished_live
           ));
    end
    note($sformatf(
         "sensor: %s, whose linking has not finished (LINK_CYCLES %0d, LINK_TRACKS %0d)",
         cut,
         cycles,
         tracks
         ));
  endtask

  // Read the next beat, returning 0 at the end of the file
  function bit next_beat(int fd, ref int line_number, output bit [39:0] tdata, output bit tuser,
                         output bit tlast);
    string line;
    int    user;
    int    last;

    forever begin
      if ($fgets(line, fd) == 0) break;
      line_number++;
      if (line.len() <= 1) continue;
      if ($sscanf(line, "%h %d %d", tdata, user, last) != 3 || user > 1 || last > 1) begin
        fail($sformatf("%s line %0d unparsed: %s", beats_path, line_number, line));
      end
      tuser = user[0];
      tlast = last[0];
      return 1'b1;
    end
    return 1'b0;
  endfunction

  task run();
    int fd;
    int line_number;
    int write_index;
    bit have_beat;
    bit have_next;
    bit [39:0] tdata;
    bit tuser;
    bit tlast;
    bit [39:0] next_tdata;
    bit next_tuser;
    bit next_tlast;
    int blank;

    fd = $fopen(beats_path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", beats_path));
    have_beat = next_beat(fd, line_number, tdata, tuser, tlast);

    while (have_beat) begin
      // Reset in mid-traffic, after a given record if asked, then repeat the writes made so far
      if (beats_sent == reset_beat) begin
        if (reset_record >= 0) begin
          note($sformatf("sensor: waiting for record %0d to reset", reset_record));
          while (scoreboard.received < reset_record) @(posedge vif.clk);
          check_held_output();
        end
        note($sformatf(
             "sensor: reset before beat %0d, after %0d records", beats_sent, scoreboard.received));
        reset.apply($urandom_range(4, 40), 1'b0, 1'b1);
        waited = 1'b1;
        scoreboard.restart({case_dir, "/expected_after_reset.txt"});
        scoreboard.accounting.load_peaks({case_dir, "/peaks_after_reset.txt"});
        for (int i = 0; i < write_index; i++) begin
          if (reg_kind[i] inside {"W", "S"}) axil.write(reg_addr[i], reg_data[i], 4'(reg_extra[i]));
        end
      end

      // Finish the accesses due before this beat
      while (write_index < reg_beat.size() && longint'(reg_beat[write_index]) <= beats_sent &&
             !(reg_kind[write_index] == "S" && longint'(reg_beat[write_index]) == beats_sent)) begin
        access (write_index);
        write_index++;
        waited = 1'b1;
      end

      // Hold tvalid low for a pause placed before this beat
      if (pause_index < pause_beat.size() && pause_beat[pause_index] == beats_sent) begin
        if (row_joined && row_beats >= 1 && row_beats <= 4) pauses_behind_tail++;
        repeat (pause_cycles[pause_index]) @(posedge vif.clk);
        pause_idle += pause_cycles[pause_index];
        pause_index++;
        waited = 1'b1;
      end

      // Place a write in the cycle of this beat
      if (write_index < reg_beat.size() && reg_kind[write_index] == "S" &&
          longint'(reg_beat[write_index]) == beats_sent) begin
        offer_with_write(write_index, tdata, tuser, tlast, first_cycle && beats_sent == 0);
        write_index++;
      end else begin
        // Stall at random
        while ($urandom_range(99) < stall_pct) idle_cycle();
        while (!vif.tready) idle_cycle();

        // Offer the beat until it is taken
        vif.tvalid <= 1'b1;
        vif.tdata  <= tdata;
        vif.tuser  <= tuser;
        vif.tlast  <= tlast;
        do @(posedge vif.clk); while (!vif.tready);
      end
      beats_sent++;

      // Note whether a row starts in the cycle after the row before it ends
      if (row_beats == 0) row_joined = !waited && !tuser && beats_sent > 1;
      row_beats = tlast ? 0 : row_beats + 1;
      waited = 1'b0;

      if (tuser) begin
        note($sformatf(
             "sensor: frame %0d of the stream starts at beat %0d", frames_started, beats_sent - 1));
        frames_started++;
        frame_start = beats_sent - 1;
      end
      if (beats_sent - frame_start > longest_frame) longest_frame = beats_sent - frame_start;

      // Drive noise while idle, which the block must ignore
      vif.tvalid <= 1'b0;
      vif.tdata  <= 40'({$urandom, $urandom});
      vif.tuser  <= 1'($urandom);
      vif.tlast  <= 1'($urandom);

      have_next = next_beat(fd, line_number, next_tdata, next_tuser, next_tlast);
      if (!have_next) stream_done = 1'b1;

      // Insert line or frame blanking
      if (tlast) begin
        blank = (!have_next || next_tuser) ? vblank : hblank;
        repeat (blank) @(posedge vif.clk);
        if (blank > 0) waited = 1'b1;
      end

      have_beat = have_next;
      tdata = next_tdata;
      tuser = next_tuser;
      tlast = next_tlast;
    end
    $fclose(fd);
    if (pause_index < pause_beat.size()) begin
      fail($sformatf(
           "pause before beat %0d lies beyond the %0d beats of the stream",
           pause_beat[pause_index],
           beats_sent
           ));
    end
    if (pause_beat.size() > 0) begin
      note($sformatf(
           "sensor: %0d pauses of %0d idle cycles in all, %0d of them after the first 1 to 4 beats of a row that started in the cycle after the row before ended",
           pause_index,
           pause_idle,
           pauses_behind_tail
           ));
    end
    if (reset_beat >= beats_sent) begin
      fail($sformatf(
           "reset_beat %0d lies beyond the %0d beats of the stream", reset_beat, beats_sent));
    end

    // Finish accesses placed after the last beat
    while (write_index < reg_beat.size()) begin
      if (reg_kind[write_index] == "S") begin
        axil.write(reg_addr[write_index], reg_data[write_index], 4'(reg_extra[write_index]));
      end else begin
        access (write_index);
      end
      write_index++;
    end

    note($sformatf("sensor: %0d beats and %0d register writes sent", beats_sent, write_index));
  endtask

endclass
