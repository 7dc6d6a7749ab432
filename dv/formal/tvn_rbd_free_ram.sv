module fakeram7_256x32 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [7:0] addr_in,
    input logic [31:0] wd_in,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] rd_out
);

  // The descriptor macro of the proof leaves its read data undriven, so the
  // solver picks any word at every read and the proof holds for every content
  // of the descriptor table.
  logic [31:0] free_word;

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= free_word;
    end
  end

endmodule
