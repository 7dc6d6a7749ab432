// Takes the place of the platform's model of this flop in the Verilator build only. The
// platform's model is a table primitive with timing-check nets, and Verilator did not finish
// elaborating the 55,000 flops of the Z = 64 netlist with it in 25 minutes.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);

  always @(posedge CLK) Q <= D;

endmodule
