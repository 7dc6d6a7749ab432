module tb_fifo_case #(
    parameter int unsigned Width  = 8,
    parameter int unsigned Depth  = 4,
    parameter int unsigned Cycles = 4000
) (
    input logic clk,
    output logic done,
    output int unsigned errors,
    output int unsigned pops,
    output int unsigned full_cycles
);
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic rst_n;
  logic push_valid;
  logic push_ready;
  logic [Width-1:0] push_data;
  logic pop_valid;
  logic pop_ready;
  logic [Width-1:0] pop_data;
  logic [CountWidth-1:0] count;

  logic [Width-1:0] model[$];

  tvn_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data(push_data),
      .pop_valid(pop_valid),
      .pop_ready(pop_ready),
      .pop_data(pop_data),
      .count(count)
  );

  task automatic fail(input string what);
    errors++;
    $display("fifo depth %0d: %s at %0t", Depth, what, $time);
    $display("fifo_unit: FAIL (stopped at the first error)");
    $finish;
  endtask

  initial begin
    int unsigned push_bias;
    int unsigned pop_bias;
    bit held;
    done = 0;
    errors = 0;
    pops = 0;
    full_cycles = 0;
    rst_n = 0;
    push_valid = 0;
    pop_ready = 0;
    push_data = '0;
    push_bias = 5;
    pop_bias = 5;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);

      // reset at the start and once in mid-traffic
      rst_n = !(cycle < 3 || (cycle >= Cycles / 2 && cycle < Cycles / 2 + 2));
      if (!rst_n) begin
        model.delete();
        push_valid = 0;
        pop_ready = 0;
        held = 0;
        #1;
        if (push_ready || pop_valid) fail("port open during reset");
        continue;
      end

      // phases that fill, drain and mix
      if (cycle % 500 == 0) begin
        push_bias = $urandom_range(1, 9);
        pop_bias  = $urandom_range(1, 9);
      end

      // a refused push is held
      if (!held) begin
        push_valid = $urandom_range(0, 9) < push_bias;
        push_data  = Width'($urandom);
      end
      pop_ready = $urandom_range(0, 9) < pop_bias;
      #1;

      // outputs against the model
      if (count != CountWidth'(model.size())) fail("count differs from model");
      if (pop_valid != (model.size() != 0)) fail("pop_valid differs from model");
      if (push_ready != (model.size() < Depth)) fail("push_ready differs from model");
      if (pop_valid && pop_data !== model[0]) fail("pop_data differs from model");
      if (model.size() == Depth) full_cycles++;

      // transfers at the coming edge
      if (pop_valid && pop_ready) begin
        void'(model.pop_front());
        pops++;
      end
      if (push_valid && push_ready) begin
        model.push_back(push_data);
      end
      held = push_valid && !push_ready;
    end
    done = 1;
  end

endmodule
