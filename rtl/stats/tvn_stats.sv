module tvn_stats
  import tvn_pkg::*;
#(
    // narrower counters only for the saturation test
    parameter int unsigned CounterWidth = ApbDataWidth
) (
    input logic clk,
    input logic rst_n,
    tvn_stats_if.stats events,
    tvn_table_if.unit access
);

  localparam int unsigned GroupCount = 5;
  localparam int unsigned WordWidth = 7;
  localparam int unsigned Words = 2 ** WordWidth;
  localparam int unsigned IndexWidth = 5;
  localparam int unsigned GroupSlots = 2 ** IndexWidth;

  // A carry reaches the macro in any cycle without a register read, and ten
  // low bits give it 1,024 events of its counter to land before the next wrap.
  localparam int unsigned LowWidth = 10;
  localparam int unsigned HighWidth = CounterWidth - LowWidth;

  // counter groups in the window, by word address
  localparam int unsigned GroupTier = 0;
  localparam int unsigned GroupStatus = 1;
  localparam int unsigned GroupPasses = 2;
  localparam int unsigned GroupIterations = 3;
  localparam int unsigned GroupDie = 4;

  localparam int unsigned GroupBase[GroupCount] = '{0, 8, 16, 32, 64};
  localparam int unsigned GroupSize[GroupCount] = '{7, 5, BfPassCapMax + 1, IterCap + 1, DieCount};

  typedef logic [IndexWidth-1:0] index_t;

  logic [WordWidth-1:0] word;
  logic [GroupCount-1:0] word_in_group;
  index_t word_index[GroupCount];

  logic [GroupCount-1:0] event_valid;
  index_t event_index[GroupCount];
  logic [GroupCount-1:0] hit_valid;
  index_t hit_index[GroupCount];

  logic [LowWidth-1:0] group_low[GroupCount];
  logic [GroupCount-1:0] group_carry;
  logic [GroupCount-1:0] group_known;
  logic [GroupSlots-1:0] carry_slots[GroupCount];
  logic [GroupSlots-1:0] known_slots[GroupCount];

  // carry engine
  logic [GroupSlots-1:0] waiting[GroupCount];
  logic [GroupCount*GroupSlots-1:0] waiting_flat;
  logic select_found;
  logic [$clog2(GroupCount)-1:0] select_group;
  index_t select_index;
  logic [WordWidth-1:0] select_word;
  logic select_known;
  logic issue;
  logic op_valid;
  logic [$clog2(GroupCount)-1:0] op_group;
  index_t op_index;
  logic [WordWidth-1:0] op_word;
  logic op_known;
  logic op_done;
  logic [HighWidth-1:0] high_read;
  logic [HighWidth-1:0] high_next;

  // register read
  logic read_pending;
  logic read_listed;
  logic [LowWidth-1:0] read_low;
  logic read_carry;
  logic read_known;
  logic [CounterWidth-1:0] read_value;
  logic [ApbDataWidth-1:0] rdata_held;

  if (CounterWidth < LowWidth + 2) begin : g_width_check
    $error("tvn_stats needs counters of at least %0d bits", LowWidth + 2);
  end

  if (GroupCount * GroupSlots > BitSearchWidth) begin : g_slot_check
    $error("tvn_stats has more counter slots than the bit search takes");
  end

  // word decode
  assign word = WordWidth'(access.addr);

  // below the base the difference wraps to a large value, so one compare covers both ends
  for (genvar g = 0; g < GroupCount; g++) begin : g_decode
    assign word_in_group[g] = 32'(word) - GroupBase[g] < GroupSize[g];
    assign word_index[g] = IndexWidth'(32'(word) - GroupBase[g]);
  end

  // events, only values inside a group count
  assign event_valid[GroupTier] = events.done_valid && 32'(events.done_tier) < GroupSize[GroupTier];
  assign event_index[GroupTier] = IndexWidth'(events.done_tier);
  assign event_valid[GroupStatus] = events.done_valid &&
      32'(events.done_status) < GroupSize[GroupStatus];
  assign event_index[GroupStatus] = IndexWidth'(events.done_status);
  assign event_valid[GroupPasses] = events.bf_valid && 32'(events.bf_passes) < GroupSize[GroupPasses];
  assign event_index[GroupPasses] = IndexWidth'(events.bf_passes);
  assign event_valid[GroupIterations] = events.ms_valid &&
      32'(events.ms_iterations) < GroupSize[GroupIterations];
  assign event_index[GroupIterations] = IndexWidth'(events.ms_iterations);
  assign event_valid[GroupDie] = events.done_valid;
  assign event_index[GroupDie] = IndexWidth'(events.done_die);

  // event stage, because done_valid follows the completion handshake at the top-level ports
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_valid <= '0;
    end else begin
      hit_valid <= event_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned g = 0; g < GroupCount; g++) begin
      hit_index[g] <= event_index[g];
    end
  end

  // counter groups
  for (genvar g = 0; g < GroupCount; g++) begin : g_group
    localparam int unsigned SlotWidth = $clog2(GroupSize[g]);

    logic [GroupSize[g]-1:0] carry;
    logic [GroupSize[g]-1:0] known;

    tvn_stats_group #(
        .Count(GroupSize[g]),
        .LowWidth(LowWidth)
    ) u_group (
        .clk(clk),
        .rst_n(rst_n),
        .hit_valid(hit_valid[g]),
        .hit_index(SlotWidth'(hit_index[g])),
        .clear_valid(access.write && word_in_group[g]),
        .clear_index(SlotWidth'(word_index[g])),
        .read_index(SlotWidth'(word_index[g])),
        .read_low(group_low[g]),
        .read_carry(group_carry[g]),
        .read_known(group_known[g]),
        .carry(carry),
        .known(known),
        .carry_done(op_done && op_group == $clog2(GroupCount)'(g)),
        .carry_index(SlotWidth'(op_index)),
        .carry_full(&high_next)
    );

    assign carry_slots[g] = GroupSlots'(carry);
    assign known_slots[g] = GroupSlots'(known);
  end

  // lowest waiting carry, the one in flight left out
  always_comb begin
    for (int g = 0; g < GroupCount; g++) begin
      waiting[g] = carry_slots[g];
      if (op_valid && op_group == $clog2(GroupCount)'(g)) begin
        waiting[g][op_index] = 1'b0;
      end
      waiting_flat[g*GroupSlots+:GroupSlots] = waiting[g];
    end
  end

  assign {select_found, select_group, select_index} = lowest_set_bit(BitSearchWidth'(waiting_flat));

  assign select_word = WordWidth'(GroupBase[select_group] + 32'(select_index));
  assign select_known = known_slots[select_group][select_index];

  // The register read owns the macro read port in its strobe cycle, and a
  // clear of the chosen counter cancels its carry.
  assign issue = select_found && !access.read && !(access.write && word == select_word);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
    end else begin
      op_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      op_group <= select_group;
      op_index <= select_index;
      op_word  <= select_word;
      op_known <= select_known;
    end
  end

  assign op_done   = op_valid && !(access.write && word == op_word);
  assign high_next = (op_known ? high_read : '0) + HighWidth'(1);

  // high parts of the counters, by word address
  tvn_ram_1r1w #(
      .Width(HighWidth),
      .Depth(Words),
      .ForceMacro(1'b1)
  ) u_high (
      .clk(clk),
      .read_en(access.read || issue),
      .read_addr(access.read ? word : select_word),
      .read_data(high_read),
      .write_en(op_done),
      .write_addr(op_word),
      .write_data(high_next)
  );

  // register read, zero outside the groups
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
    end else begin
      read_pending <= access.read;
    end
  end

  always_ff @(posedge clk) begin
    if (access.read) begin
      read_listed <= |word_in_group;
      read_low <= '0;
      read_carry <= 1'b0;
      read_known <= 1'b0;
      for (int unsigned g = 0; g < GroupCount; g++) begin
        if (word_in_group[g]) begin
          read_low   <= group_low[g];
          read_carry <= group_carry[g];
          read_known <= group_known[g];
        end
      end
    end
  end

  assign read_value = read_listed ?
      {(read_known ? high_read : '0) + HighWidth'(read_carry), read_low} : '0;

  // the engine moves the macro read data on, so the answer is held here
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdata_held <= '0;
    end else if (read_pending) begin
      rdata_held <= ApbDataWidth'(read_value);
    end
  end

  assign access.rdata = read_pending ? ApbDataWidth'(read_value) : rdata_held;

endmodule
