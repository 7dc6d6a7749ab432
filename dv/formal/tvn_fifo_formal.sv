module tvn_fifo_formal #(
    parameter int unsigned Width = 4,
    parameter int unsigned Depth = 4
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic [Width-1:0] push_data,
    input logic pop_ready,
    input logic mark
);

  localparam int unsigned IndexWidth = Depth > 1 ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic [CountWidth-1:0] Full = CountWidth'(Depth);

  logic push_ready;
  logic pop_valid;
  logic [Width-1:0] pop_data;
  logic [CountWidth-1:0] count;

  logic push;
  logic pop;
  logic started = 1'b1;

  logic [CountWidth-1:0] expected_count;
  logic tracking;
  logic [Width-1:0] tracked_data;
  logic [CountWidth-1:0] ahead;
  logic held_valid;
  logic [Width-1:0] held_data;
  logic [CountWidth:0] head_plus_count;
  logic [IndexWidth-1:0] expected_tail;
  logic [CountWidth:0] head_plus_ahead;
  logic [IndexWidth-1:0] tracked_slot;

  tvn_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_fifo (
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

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  // Only the solver sees the initial value of started. It forces a reset in
  // the first cycle, and rst_n stays free after that to reset mid-traffic.
  always_ff @(posedge clk) started <= 1'b0;

  always_comb begin
    if (started) assume (!rst_n);
  end

  // reference count, tracked entry and held output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_count <= '0;
      tracking <= 1'b0;
      ahead <= '0;
      held_valid <= 1'b0;
    end else begin
      expected_count <= expected_count + CountWidth'(push) - CountWidth'(pop);
      held_valid <= pop_valid && !pop_ready;
      if (tracking) begin
        if (pop) begin
          if (ahead == '0) tracking <= 1'b0;
          else ahead <= ahead - 1'b1;
        end
      end else if (push && mark) begin
        tracking <= 1'b1;
        ahead <= count - CountWidth'(pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!tracking && push && mark) tracked_data <= push_data;
    held_data <= pop_data;
  end

  // ring positions implied by the count
  assign head_plus_count = (CountWidth + 1)'(u_fifo.head) + (CountWidth + 1)'(count);
  assign expected_tail = IndexWidth'(head_plus_count >= (CountWidth + 1)'(Depth) ?
      head_plus_count - (CountWidth + 1)'(Depth) : head_plus_count);
  assign head_plus_ahead = (CountWidth + 1)'(u_fifo.head) + (CountWidth + 1)'(ahead);
  assign tracked_slot = IndexWidth'(head_plus_ahead >= (CountWidth + 1)'(Depth) ?
      head_plus_ahead - (CountWidth + 1)'(Depth) : head_plus_ahead);

  // occupancy
  always_comb begin
    if (rst_n) begin
      no_overflow : assert (!push || count != Full);
      no_underflow : assert (!pop || count != '0);
      count_bounded : assert (count <= Full);
      count_matches_transfers : assert (count == expected_count);
      ready_when_not_full : assert (push_ready == (count != Full));
      valid_when_not_empty : assert (pop_valid == (count != '0));
    end else begin
      closed_in_reset : assert (!push_ready && !pop_valid);
    end
  end

  // order and data of one tagged entry
  always_comb begin
    if (rst_n && tracking) begin
      tracked_inside : assert (ahead < count);
      tracked_in_place : assert (u_fifo.entries[tracked_slot] == tracked_data);
      tracked_leaves_in_order : assert (!pop || ahead != '0 || pop_data == tracked_data);
    end
  end

  // output held while refused
  always_comb begin
    if (rst_n && held_valid) begin
      pop_held : assert (pop_valid && pop_data == held_data);
    end
  end

  // pointers agree with the count, which makes the proof inductive
  always_comb begin
    if (rst_n) begin
      pointers_agree : assert (u_fifo.tail == expected_tail);
      head_in_range : assert (CountWidth'(u_fifo.head) < Full);
    end
  end

endmodule
