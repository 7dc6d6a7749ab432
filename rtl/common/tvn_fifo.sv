module tvn_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    output logic push_ready,
    input logic [Width-1:0] push_data,
    output logic pop_valid,
    input logic pop_ready,
    output logic [Width-1:0] pop_data,
    output logic [$clog2(Depth+1)-1:0] count
);

  localparam int unsigned IndexWidth = Depth > 1 ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic [IndexWidth-1:0] LastIndex = IndexWidth'(Depth - 1);

  logic [Width-1:0] entries[Depth];
  logic [IndexWidth-1:0] head;
  logic [IndexWidth-1:0] tail;
  logic push;
  logic pop;

  // both sides stay closed during reset
  assign push_ready = rst_n && count != CountWidth'(Depth);
  assign pop_valid = rst_n && count != '0;
  assign pop_data = entries[head];

  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;

  // pointers and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (push) begin
        tail <= tail == LastIndex ? '0 : tail + 1'b1;
      end
      if (pop) begin
        head <= head == LastIndex ? '0 : head + 1'b1;
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entries[tail] <= push_data;
    end
  end

endmodule
