// Arua-PTV testbench classes

package apv_tb_pkg;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;

  string case_name = "unnamed";
  longint unsigned cycle = 0;

  // Stop the run with a non-zero exit code
  function automatic void fail(string reason);
    $display("FAIL %s: %s", case_name, reason);
    $fatal(1, "%s failed at cycle %0d", case_name, cycle);
  endfunction

  function automatic void note(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  // Expected response, address bits 1:0 ignored
  function automatic bit [1:0] expected_resp(bit [7:0] addr);
    bit [7:0] word;
    word = addr & 8'hFC;
    if (word <= 8'h28 || (word >= 8'h40 && word <= 8'h88)) return RESP_OKAY;
    return RESP_SLVERR;
  endfunction

  `include "apv_tb_axil_master.svh"
  `include "apv_tb_host_monitor.svh"
  `include "apv_tb_reset.svh"
  `include "apv_tb_accounting.svh"
  `include "apv_tb_scoreboard.svh"
  `include "apv_tb_sensor.svh"
  `include "apv_tb_sink.svh"
  `include "apv_tb_watchdog.svh"

endpackage
