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
  task apply(int cycles, bit overlap = 1'b0);
    note($sformatf("reset: held for %0d cycles", cycles));
    vif.rst_n <= 1'b0;
    repeat (cycles) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
    resets++;
    if (!overlap) begin
      first_read();
      return;
    end

    // Return at once, so the caller offers its own first-cycle accesses beside the read
    fork
      first_read();
    join_none
    #0;
  endtask

  task first_read();
    bit [31:0] id_value;
    bit [ 1:0] id_resp;

    axil.read(8'h00, id_value, id_resp);
    if (axil.address_wait != 1) begin
      fail($sformatf("ID read offered in the first cycle after reset waited %0d cycles for arready",
                     axil.address_wait));
    end
  endtask

endclass
