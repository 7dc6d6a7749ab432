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
  localparam int unsigned IndexWidth = 5;

  // counter groups in the window, by word address
  localparam int unsigned GroupTier = 0;
  localparam int unsigned GroupStatus = 1;
  localparam int unsigned GroupPasses = 2;
  localparam int unsigned GroupIterations = 3;
  localparam int unsigned GroupDie = 4;

  localparam int unsigned GroupBase[GroupCount] = '{0, 8, 16, 32, 64};
  localparam int unsigned GroupSize[GroupCount] = '{6, 5, BfPassCapMax + 1, IterCap + 1, DieCount};

  typedef logic [IndexWidth-1:0] index_t;

  logic [WordWidth-1:0] word;
  logic [GroupCount-1:0] word_in_group;
  index_t word_index[GroupCount];

  logic [GroupCount-1:0] event_valid;
  index_t event_index[GroupCount];
  logic [GroupCount-1:0] hit_valid;
  index_t hit_index[GroupCount];

  logic [CounterWidth-1:0] group_value[GroupCount];
  logic [CounterWidth-1:0] word_value;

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
    tvn_stats_group #(
        .Count(GroupSize[g]),
        .CounterWidth(CounterWidth)
    ) u_group (
        .clk(clk),
        .rst_n(rst_n),
        .hit_valid(hit_valid[g]),
        .hit_index($clog2(GroupSize[g])'(hit_index[g])),
        .clear_valid(access.write && word_in_group[g]),
        .clear_index($clog2(GroupSize[g])'(word_index[g])),
        .read_index($clog2(GroupSize[g])'(word_index[g])),
        .read_value(group_value[g])
    );
  end

  // register read, zero outside the groups
  always_comb begin
    word_value = '0;
    for (int unsigned g = 0; g < GroupCount; g++) begin
      if (word_in_group[g]) begin
        word_value = group_value[g];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access.rdata <= '0;
    end else if (access.read) begin
      access.rdata <= ApbDataWidth'(word_value);
    end
  end

endmodule
