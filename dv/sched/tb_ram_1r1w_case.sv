module tb_ram_1r1w_case #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 16,
    parameter bit ForceMacro = 1'b0,
    parameter bit Masked = 1'b0,
    parameter int unsigned Cycles = 2000 + 2 * Depth
) (
    input logic clk,
    output logic done,
    output int unsigned errors,
    output int unsigned reads,
    output int unsigned collisions
);
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned Words = (Width + 31) / 32;

  logic read_en;
  logic [AddrWidth-1:0] read_addr;
  logic [Width-1:0] read_data;
  logic write_en;
  logic [AddrWidth-1:0] write_addr;
  logic [Width-1:0] write_data;
  logic [Width-1:0] write_mask;

  logic [Width-1:0] model[Depth];
  bit written[Depth];
  bit check;
  bit check_known;
  logic [Width-1:0] expected;

  // an unmasked case leaves the mask port at its default
  if (Masked) begin : g_masked
    tvn_ram_1r1w #(
        .Width(Width),
        .Depth(Depth),
        .ForceMacro(ForceMacro)
    ) u_dut (
        .clk(clk),
        .read_en(read_en),
        .read_addr(read_addr),
        .read_data(read_data),
        .write_en(write_en),
        .write_addr(write_addr),
        .write_data(write_data),
        .write_mask(write_mask)
    );
  end else begin : g_plain
    tvn_ram_1r1w #(
        .Width(Width),
        .Depth(Depth),
        .ForceMacro(ForceMacro)
    ) u_dut (
        .clk(clk),
        .read_en(read_en),
        .read_addr(read_addr),
        .read_data(read_data),
        .write_en(write_en),
        .write_addr(write_addr),
        .write_data(write_data)
    );
  end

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
    collisions = 0;
    check = 0;
    read_en = 0;
    write_en = 0;
    read_addr = '0;
    write_addr = '0;
    write_data = '0;
    write_mask = '1;
    for (int i = 0; i < Depth; i++) begin
      written[i] = 0;
    end

    for (int cycle = 0; cycle < Cycles + 1; cycle++) begin
      @(negedge clk);

      // compare the read of the previous cycle
      if (check && check_known) begin
        reads++;
        if (read_data !== expected) begin
          errors++;
          $display("ram_1r1w %0dx%0d: read mismatch at cycle %0d", Depth, Width, cycle);
          $display("ram_unit: FAIL (stopped at the first error)");
          $finish;
        end
      end
      check = 0;

      // next read and write, often on one address
      write_en = cycle < Cycles && $urandom_range(0, 3) != 0;
      write_addr = AddrWidth'($urandom_range(0, Depth - 1));
      write_data = random_word();
      write_mask = Masked && written[write_addr] ? random_word() : '1;
      read_en = cycle < Cycles && cycle >= Depth / 2 && $urandom_range(0, 3) != 0;
      read_addr = $urandom_range(0, 3) == 0 ? write_addr : AddrWidth'($urandom_range(0, Depth - 1));
      if (read_en) begin
        check = 1;
        check_known = written[read_addr];
        expected = model[read_addr];
        if (write_en && write_addr == read_addr && check_known) begin
          collisions++;
        end
      end
      // the first write of a word is whole, as in the history of the tracker
      if (write_en) begin
        model[write_addr]   = (model[write_addr] & ~write_mask) | (write_data & write_mask);
        written[write_addr] = 1;
      end
    end
    done = 1;
  end

endmodule
