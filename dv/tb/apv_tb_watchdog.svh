// Cycle watchdog

class apv_tb_watchdog;

  virtual apv_tb_pix_if vif;
  apv_tb_sensor sensor;
  apv_tb_scoreboard scoreboard;
  longint unsigned max_cycles;
  longint unsigned report_every;

  function new(virtual apv_tb_pix_if vif, apv_tb_sensor sensor, apv_tb_scoreboard scoreboard,
               longint unsigned max_cycles);
    this.vif = vif;
    this.sensor = sensor;
    this.scoreboard = scoreboard;
    this.max_cycles = max_cycles;
    report_every = 1_000_000;
  endfunction

  function string progress();
    return $sformatf(
        "%0d beats sent, %0d of %0d records received",
        sensor.beats_sent,
        scoreboard.received,
        scoreboard.expected_count()
    );
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (cycle % report_every == 0) note(progress());
      if (cycle >= max_cycles) fail($sformatf("watchdog after %0d cycles, %s", cycle, progress()));
    end
  endtask

endclass
