module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);

  // used in the flat copy for verilator in place of the platform's model, a table primitive
  // that yosys cannot read
  always @(posedge CLK) Q <= D;

endmodule
