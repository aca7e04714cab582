// Reset driver

class apv_tb_reset;

  virtual apv_tb_reset_if vif;
  apv_tb_axil_master axil;
  int resets;

  function new(virtual apv_tb_reset_if vif, apv_tb_axil_master axil);
    this.vif  = vif;
    this.axil = axil;
  endfunction

  // Hold reset, then read the ID in the first cycle after it
  task apply(int cycles);
    bit [31:0] id_value;
    bit [ 1:0] id_resp;

    note($sformatf("reset: held for %0d cycles", cycles));
    vif.rst_n <= 1'b0;
    repeat (cycles) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
    axil.read(8'h00, id_value, id_resp);
    resets++;
  endtask

endclass
