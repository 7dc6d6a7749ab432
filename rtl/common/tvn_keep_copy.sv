module tvn_keep_copy #(
    parameter int unsigned Width = 1,
    parameter bit Reset = 1'b0,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input logic clk,
    // unused without Reset
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic en,
    input logic [Width-1:0] d,
    output logic [Width-1:0] q
);

  // Every copy is marked keep, or synthesis merges the copies of one value into a single
  // register of full fanout. Bits of one instance that take the same input are merged all
  // the same, so separate values take separate instances.
  if (Reset) begin : g_reset
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        q <= ResetValue;
      end else if (en) begin
        q <= d;
      end
    end
  end else begin : g_no_reset
    (* keep *)
    always_ff @(posedge clk) begin
      if (en) begin
        q <= d;
      end
    end
  end

endmodule
