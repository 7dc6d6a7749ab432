module tvn_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    // With BitsPerHeadCopy set, the read select of each slice of that many bits of
    // pop_data takes its own kept copy of the head pointer, so that no pointer flop
    // drives the select of a wide entry alone. Zero keeps one head.
    parameter int unsigned BitsPerHeadCopy = 0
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

  // read select
  if (BitsPerHeadCopy == 0 || BitsPerHeadCopy >= Width) begin : g_one_head
    assign pop_data = entries[head];
  end else begin : g_head_copies
    localparam int unsigned Copies = (Width + BitsPerHeadCopy - 1) / BitsPerHeadCopy;

    for (genvar k = 0; k < Copies; k++) begin : g_copy
      localparam int unsigned First = k * BitsPerHeadCopy;
      localparam int unsigned Bits =
          First + BitsPerHeadCopy > Width ? Width - First : BitsPerHeadCopy;

      logic [IndexWidth-1:0] head_copy;

      // a counter per copy, in step with the head
      tvn_keep_copy #(
          .Width(IndexWidth),
          .Reset(1'b1)
      ) u_head (
          .clk(clk),
          .rst_n(rst_n),
          .en(pop),
          .d(head_copy == LastIndex ? '0 : head_copy + 1'b1),
          .q(head_copy)
      );

      assign pop_data[First+:Bits] = entries[head_copy][First+:Bits];
    end
  end

endmodule
