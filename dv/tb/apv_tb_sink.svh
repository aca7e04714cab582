// Host sink with random back-pressure

class apv_tb_sink;

  virtual apv_tb_rec_if vif;
  apv_tb_scoreboard scoreboard;
  apv_tb_sensor sensor;
  int bp_pct;
  int bp_burst;
  longint beats;
  int stall_record;
  int stall_cycles;
  bit stall_done;
  int stall_left;
  int hold_after_stream;

  function new(virtual apv_tb_rec_if vif, apv_tb_scoreboard scoreboard);
    this.vif = vif;
    this.scoreboard = scoreboard;
  endfunction

  function void idle();
    vif.tready = 1'b0;
  endfunction

  task run();
    bit [63:0] beat0;
    bit held;
    bit [63:0] held_data;
    bit held_last;
    int burst_left;
    bit ready;

    forever begin
      @(posedge vif.clk);

      if (!vif.rst_n) begin
        held = 1'b0;
        if (beats % 2 != 0) beats--;
      end else begin
        // Check that a stalled beat is held
        if (held && !vif.tvalid) fail("o_rec_tvalid dropped before its beat was taken");
        if (held && (vif.tdata != held_data || vif.tlast != held_last)) begin
          fail($sformatf(
               "record beat changed while stalled: %016h tlast %0d, then %016h tlast %0d",
               held_data,
               held_last,
               vif.tdata,
               vif.tlast
               ));
        end

        // Take a beat
        if (vif.tvalid && vif.tready) begin
          if (beats % 2 == 0) begin
            if (vif.tlast) fail($sformatf("tlast set on the first beat of record %0d", beats / 2));
            beat0 = vif.tdata;
          end else begin
            if (!vif.tlast)
              fail($sformatf("tlast missing on the second beat of record %0d", beats / 2));
            scoreboard.check_record(beat0, vif.tdata);
          end
          beats++;
        end
        held = vif.tvalid && !vif.tready;
        held_data = vif.tdata;
        held_last = vif.tlast;
      end

      // Hold ready low from reset until a set time after the last sensor beat
      if (hold_after_stream > 0) begin
        if (sensor.stream_done) begin
          hold_after_stream--;
          if (hold_after_stream == 0) note("sink: host ready after the hold past the last beat");
        end
        vif.tready <= 1'b0;
        continue;
      end

      // Choose ready for the next cycle, with one long host stall when asked
      if (stall_cycles > 0 && !stall_done && scoreboard.received >= stall_record) begin
        note($sformatf(
             "sink: host stalls for %0d cycles after %0d records", stall_cycles, scoreboard.received
             ));
        stall_done = 1'b1;
        stall_left = stall_cycles;
      end
      if (stall_left > 0) begin
        stall_left--;
        ready = 1'b0;
        if (stall_left == 0) note("sink: host stall over");
      end else if (burst_left > 0) begin
        burst_left--;
      end else if ($urandom_range(99) < bp_pct) begin
        ready = 1'b0;
        burst_left = $urandom_range(1, (bp_burst > 0) ? bp_burst : 1) - 1;
      end else begin
        ready = 1'b1;
      end
      vif.tready <= ready;
    end
  endtask

endclass
