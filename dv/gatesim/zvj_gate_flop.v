// Two-state model of the ASAP7 flop cell for the Verilator netlist build.

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) Q <= D;

endmodule
