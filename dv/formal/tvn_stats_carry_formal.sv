module tvn_stats_carry_formal
  import tvn_pkg::*;
  import tvn_stats_formal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [2:0] watched_group,
    input logic [4:0] watched_index,
    tvn_table_if access
);

  localparam int unsigned Slots = GroupCount * GroupSlots;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned Counters = GroupSize[0] + GroupSize[1] + GroupSize[2] + GroupSize[3] +
      GroupSize[4];

  // While a carry waits, each of the other 73 counters leaves the queue at
  // most once and the engine has at least every second cycle, so the carry is
  // written within 148 cycles and its low part never passes 148.
  localparam int unsigned WaitMax = 2 * (Counters - 1) + 2;

  // counters by engine slot
  logic [Slots-1:0] listed;
  logic [Slots-1:0] carry;
  logic [Slots-1:0] full;
  logic [LowWidth-1:0] low[Slots];

  for (genvar g = 0; g < GroupCount; g++) begin : g_group
    assign carry[g*GroupSlots+:GroupSlots] = u_stats.carry_slots[g];

    for (genvar i = 0; i < GroupSlots; i++) begin : g_slot
      if (i < GroupSize[g]) begin : g_listed
        assign listed[g*GroupSlots+i] = 1'b1;
        assign full[g*GroupSlots+i] = u_stats.g_group[g].u_group.full[i];
        assign low[g*GroupSlots+i] = u_stats.g_group[g].u_group.low[i];
      end else begin : g_unlisted
        assign listed[g*GroupSlots+i] = 1'b0;
        assign full[g*GroupSlots+i] = 1'b0;
        assign low[g*GroupSlots+i] = '0;
      end
    end
  end

  // carry engine
  logic [SlotWidth-1:0] op_slot;
  logic [SlotWidth-1:0] select_slot;
  logic progress;

  assign op_slot = {u_stats.op_group, u_stats.op_index};
  assign select_slot = {u_stats.select_group, u_stats.select_index};

  // In a cycle without a register read the lowest waiting carry is either
  // issued or cleared by the write that blocks it.
  assign progress = u_stats.select_found && !access.read;

  // watched counter
  logic [SlotWidth-1:0] watched_slot;
  logic [6:0] watched_word;
  logic waiting;
  logic in_flight;
  logic hit;
  logic clear;

  assign watched_slot = {watched_group, watched_index};
  assign watched_word = 7'(GroupBase[watched_group] + 32'(watched_index));
  assign waiting = carry[watched_slot];
  assign in_flight = u_stats.op_valid && op_slot == watched_slot;
  assign hit = u_stats.hit_valid[watched_group] &&
      u_stats.hit_index[watched_group] == watched_index;
  assign clear = access.write && access.addr == watched_word;

  // state after the first reset
  logic started = 1'b1;
  logic initialized = 1'b0;
  logic last_read = 1'b0;
  logic [2:0] watched_group_q;
  logic [4:0] watched_index_q;

  always_ff @(posedge clk) begin
    started <= 1'b0;
    watched_group_q <= watched_group;
    watched_index_q <= watched_index;
    last_read <= access.read;
    if (!rst_n) initialized <= 1'b1;
  end

  // wait of the watched carry
  logic [7:0] age;
  logic [Slots-1:0] retired;
  logic [7:0] retired_count;

  always_ff @(posedge clk) begin
    if (!rst_n || !waiting) begin
      age <= '0;
      retired <= '0;
    end else begin
      age <= age + 1'b1;
      if (progress && select_slot != watched_slot) retired[select_slot] <= 1'b1;
    end
  end

  assign retired_count = 8'($countones(retired));

  // environment
  always_comb begin
    assume (watched_group < 3'(GroupCount));
    assume (32'(watched_index) < GroupSize[watched_group]);
    if (!started) assume (watched_group == watched_group_q && watched_index == watched_index_q);

    // read strobes never in two cycles running
    assume (!(access.read && last_read));
  end

  // The bound is taken as given for another counter only in the cycle that
  // writes its carry. In the first cycle to break the bound, either this holds
  // or the counter being written breaks it, and the proof of that counter
  // assumes nothing in that cycle. The solver picks the watched counter, so
  // the proof covers all 73.
  always_comb begin
    if (initialized && u_stats.op_done && op_slot != watched_slot) begin
      assume (32'(low[op_slot]) <= WaitMax);
    end
  end

  // carry engine and event stage
  always_comb begin
    if (initialized) begin
      if (u_stats.op_valid) begin
        op_waits : assert (listed[op_slot] && carry[op_slot]);
        op_word_matches :
        assert (32'(u_stats.op_word) == GroupBase[u_stats.op_group] + 32'(u_stats.op_index));
      end
      for (int g = 0; g < GroupCount; g++) begin
        if (u_stats.hit_valid[g]) begin
          assert (32'(u_stats.hit_index[g]) < GroupSize[g]);
        end
      end
      retired_listed : assert ((retired & ~listed) == '0 && !retired[watched_slot]);
    end
  end

  // the watched carry
  always_comb begin
    if (initialized) begin
      carry_written_before_wrap :
      assert (!(waiting && hit && &low[watched_slot] && !full[watched_slot] && !clear));
      if (waiting) begin
        low_bounded : assert (32'(low[watched_slot]) <= WaitMax);
        low_within_wait : assert (32'(low[watched_slot]) <= 32'(age));
      end
      if (waiting && !in_flight) begin
        engine_keeps_pace : assert (32'(age) <= 2 * 32'(retired_count) + 32'(last_read));
      end
      if (in_flight) begin
        issued_in_pace : assert (waiting && 32'(age) <= 2 * 32'(retired_count) + 2);
      end
    end
  end

  // counters that left the queue stay out of it
  always_comb begin
    if (initialized && waiting) begin
      for (int j = 0; j < Slots; j++) begin
        if (retired[j] && !(u_stats.op_valid && op_slot == SlotWidth'(j))) begin
          assert (!carry[j] && 32'(low[j]) <= WaitMax + 32'(age));
        end
      end
    end
  end

endmodule

// u_stats in the properties is found upward, in the harness
bind tvn_stats_harness tvn_stats_carry_formal u_formal (.*);
