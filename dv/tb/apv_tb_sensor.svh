// Sensor model with blanking and stalls

class apv_tb_sensor;

  virtual apv_tb_pix_if vif;
  apv_tb_axil_master axil;
  apv_tb_reset reset;
  apv_tb_scoreboard scoreboard;
  string case_dir;
  string beats_path;
  int stall_pct;
  int hblank;
  int vblank;
  longint reset_beat;

  int reg_beat[$];
  bit [7:0] reg_addr[$];
  bit [31:0] reg_data[$];

  longint beats_sent;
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
    beats_path = {case_dir, "/beats.txt"};
    load_writes({case_dir, "/regs.txt"});
  endfunction

  function void idle();
    vif.tvalid = 1'b0;
    vif.tdata  = '0;
    vif.tuser  = 1'b0;
    vif.tlast  = 1'b0;
  endfunction

  function void load_writes(string path);
    int fd;
    int line_number;
    int beat;
    bit [7:0] addr;
    bit [31:0] data;
    string line;

    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    forever begin
      if ($fgets(line, fd) == 0) break;
      line_number++;
      if (line.len() <= 1) continue;
      if ($sscanf(line, "%d %h %h", beat, addr, data) != 3) begin
        fail($sformatf("%s line %0d unparsed: %s", path, line_number, line));
      end
      if (reg_beat.size() > 0 && beat < reg_beat[$]) begin
        fail($sformatf("%s line %0d: beat index %0d goes backwards", path, line_number, beat));
      end
      reg_beat.push_back(beat);
      reg_addr.push_back(addr);
      reg_data.push_back(data);
    end
    $fclose(fd);
  endfunction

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

    fd = $fopen(beats_path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", beats_path));
    have_beat = next_beat(fd, line_number, tdata, tuser, tlast);

    while (have_beat) begin
      // Reset in mid-traffic, then repeat the writes made so far
      if (beats_sent == reset_beat) begin
        note($sformatf("sensor: reset before beat %0d", beats_sent));
        reset.apply($urandom_range(4, 40));
        scoreboard.restart({case_dir, "/expected_after_reset.txt"});
        for (int i = 0; i < write_index; i++) axil.write(reg_addr[i], reg_data[i]);
      end

      // Finish the writes due before this beat
      while (write_index < reg_beat.size() && longint'(reg_beat[write_index]) <= beats_sent) begin
        axil.write(reg_addr[write_index], reg_data[write_index]);
        write_index++;
      end

      // Stall at random
      while ($urandom_range(99) < stall_pct) @(posedge vif.clk);
      while (!vif.tready) @(posedge vif.clk);

      // Offer the beat until it is taken
      vif.tvalid <= 1'b1;
      vif.tdata  <= tdata;
      vif.tuser  <= tuser;
      vif.tlast  <= tlast;
      do @(posedge vif.clk); while (!vif.tready);
      beats_sent++;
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

      // Insert line or frame blanking
      if (tlast) begin
        repeat ((!have_next || next_tuser) ? vblank : hblank) @(posedge vif.clk);
      end

      have_beat = have_next;
      tdata = next_tdata;
      tuser = next_tuser;
      tlast = next_tlast;
    end
    $fclose(fd);

    // Finish writes placed after the last beat
    while (write_index < reg_beat.size()) begin
      axil.write(reg_addr[write_index], reg_data[write_index]);
      write_index++;
    end

    note($sformatf("sensor: %0d beats and %0d register writes sent", beats_sent, write_index));
  endtask

endclass
