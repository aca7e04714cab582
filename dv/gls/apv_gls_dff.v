// Flop cell for the Verilator netlist build

// Stand in for the PDK's flop, whose model is a UDP table behind $setuphold delayed nets
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);

  always @(posedge CLK) Q <= D;

endmodule
