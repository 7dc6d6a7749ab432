// Takes the place of the platform's model of this flop in the flat copy of the netlist that
// Verilator builds. The platform's model is a table primitive, which Yosys cannot read.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);

  always @(posedge CLK) Q <= D;

endmodule
