module tb_ram;
  import tvn_macro_pkg::*;

  typedef struct {
    string kind;
    int unsigned width;
    int unsigned depth;
  } shape_t;

  localparam int unsigned SpCases = 9;
  localparam int unsigned DualCases = 11;
  localparam int unsigned SpWidth[SpCases] = '{3584, 448, 6656, 512, 64, 512, 8, 39, 128};
  localparam int unsigned SpDepth[SpCases] = '{72, 72, 8, 72, 72, 8, 16, 3000, 32};
  localparam bit SpForce[SpCases] = '{0, 0, 0, 0, 0, 0, 0, 0, 1};

  // output buffers at Z = 64 and 512, tracker figures and history, masked flops
  localparam int unsigned DualWidth[DualCases] = '{
      3584,
      448,
      6656,
      512,
      8,
      100,
      128,
      512,
      32,
      120,
      24
  };
  localparam int unsigned DualDepth[DualCases] = '{72, 72, 8, 72, 16, 200, 64, 128, 128, 32, 16};
  localparam bit DualForce[DualCases] = '{0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 0};
  localparam bit DualMasked[DualCases] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1};

  logic clk = 0;
  logic [SpCases-1:0] sp_done;
  int unsigned sp_errors[SpCases];
  int unsigned sp_reads[SpCases];
  logic [DualCases-1:0] dual_done;
  int unsigned dual_errors[DualCases];
  int unsigned dual_reads[DualCases];
  int unsigned dual_collisions[DualCases];

  always #5 clk = ~clk;

  for (genvar i = 0; i < SpCases; i++) begin : g_sp
    tb_ram_sp_case #(
        .Width(SpWidth[i]),
        .Depth(SpDepth[i]),
        .ForceMacro(SpForce[i])
    ) u_case (
        .clk(clk),
        .done(sp_done[i]),
        .errors(sp_errors[i]),
        .reads(sp_reads[i])
    );
  end

  for (genvar i = 0; i < DualCases; i++) begin : g_dual
    tb_ram_1r1w_case #(
        .Width(DualWidth[i]),
        .Depth(DualDepth[i]),
        .ForceMacro(DualForce[i]),
        .Masked(DualMasked[i])
    ) u_case (
        .clk(clk),
        .done(dual_done[i]),
        .errors(dual_errors[i]),
        .reads(dual_reads[i]),
        .collisions(dual_collisions[i])
    );
  end

  function automatic string describe(input bit dual, input bit force_macro,
                                     input int unsigned width, input int unsigned depth);
    macro_shape_t shape;
    if (!force_macro && width * depth <= FlopBitsMax) begin
      return "flops";
    end
    shape = dual ? regfile_shape(best_regfile(depth, width)) : sram_shape(best_sram(depth, width));
    return $sformatf(
        "%0d x %s_%0dx%0d",
        tiles(
            depth, shape.depth
        ) * tiles(
            width, shape.width
        ),
        dual ? "fakeregfile" : "fakeram7",
        shape.depth,
        shape.width
    );
  endfunction

  initial begin
    int unsigned failures = 0;
    wait (&sp_done && &dual_done);
    for (int i = 0; i < SpCases; i++) begin
      $display("ram_sp   %4d x %4d (%s): %0d reads checked, %0d errors", SpDepth[i], SpWidth[i],
               describe(0, SpForce[i], SpWidth[i], SpDepth[i]), sp_reads[i], sp_errors[i]);
      if (sp_errors[i] != 0 || sp_reads[i] < 100) failures++;
    end
    for (int i = 0; i < DualCases; i++) begin
      string note = "";
      if (DualMasked[i]) note = ", masked";
      $display("ram_1r1w %4d x %4d (%s%s): %0d reads checked, %0d same-address, %0d errors",
               DualDepth[i], DualWidth[i], describe(1, DualForce[i], DualWidth[i], DualDepth[i]),
               note, dual_reads[i], dual_collisions[i], dual_errors[i]);
      if (dual_errors[i] != 0 || dual_reads[i] < 100 || dual_collisions[i] < 10) failures++;
    end
    if (failures == 0) begin
      $display("ram_unit: PASS");
    end else begin
      $display("ram_unit: FAIL (%0d shapes)", failures);
    end
    $finish;
  end

endmodule
