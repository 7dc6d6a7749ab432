module tb_fifo;

  localparam int unsigned Cases = 6;
  localparam int unsigned Depths[Cases] = '{1, 2, 3, 4, 5, 16};

  logic clk = 0;
  logic [Cases-1:0] done;
  int unsigned errors[Cases];
  int unsigned pops[Cases];
  int unsigned full_cycles[Cases];

  always #5 clk = ~clk;

  bind tvn_fifo tvn_fifo_checker #(
      .Width(Width),
      .Depth(Depth)
  ) u_checker (.*);

  for (genvar i = 0; i < Cases; i++) begin : g_case
    tb_fifo_case #(
        .Width(12),
        .Depth(Depths[i])
    ) u_case (
        .clk(clk),
        .done(done[i]),
        .errors(errors[i]),
        .pops(pops[i]),
        .full_cycles(full_cycles[i])
    );
  end

  initial begin
    int unsigned failures = 0;
    wait (&done);
    for (int i = 0; i < Cases; i++) begin
      $display("fifo depth %2d: %0d pops checked in order, %0d cycles full, %0d errors", Depths[i],
               pops[i], full_cycles[i], errors[i]);
      if (errors[i] != 0 || pops[i] < 500 || full_cycles[i] < 50) failures++;
    end
    if (failures == 0) begin
      $display("fifo_unit: PASS");
    end else begin
      $display("fifo_unit: FAIL (%0d depths)", failures);
    end
    $finish;
  end

endmodule
