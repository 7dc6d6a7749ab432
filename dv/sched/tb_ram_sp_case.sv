module tb_ram_sp_case #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 16,
    parameter bit ForceMacro = 1'b0,
    parameter int unsigned Cycles = 2000 + 2 * Depth
) (
    input logic clk,
    output logic done,
    output int unsigned errors,
    output int unsigned reads
);
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned Words = (Width + 31) / 32;

  logic en;
  logic we;
  logic [AddrWidth-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;

  logic [Width-1:0] model[Depth];
  bit written[Depth];
  bit check;
  bit check_known;
  logic [Width-1:0] expected;

  tvn_ram_sp #(
      .Width(Width),
      .Depth(Depth),
      .ForceMacro(ForceMacro)
  ) u_dut (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Words*32-1:0] word;
    for (int i = 0; i < Words; i++) begin
      word[i*32+:32] = $urandom;
    end
    return word[Width-1:0];
  endfunction

  initial begin
    done = 0;
    errors = 0;
    reads = 0;
    check = 0;
    en = 0;
    we = 0;
    addr = '0;
    wdata = '0;
    for (int i = 0; i < Depth; i++) begin
      written[i] = 0;
    end

    for (int cycle = 0; cycle < Cycles + 1; cycle++) begin
      @(negedge clk);

      // compare the read of the previous cycle
      if (check && check_known) begin
        reads++;
        if (rdata !== expected) begin
          errors++;
          $display("ram_sp %0dx%0d: read mismatch at cycle %0d", Depth, Width, cycle);
          $display("ram_unit: FAIL (stopped at the first error)");
          $finish;
        end
      end
      check = 0;

      // next access
      en = cycle < Cycles && $urandom_range(0, 9) < 8;
      we = $urandom_range(0, 2) == 0 || cycle < Depth / 2;
      addr = AddrWidth'($urandom_range(0, Depth - 1));
      wdata = random_word();
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1;
      end else if (en) begin
        check = 1;
        check_known = written[addr];
        expected = model[addr];
      end
    end
    done = 1;
  end

endmodule
