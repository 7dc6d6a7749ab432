module tvn_trk_checker
  import tvn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic reserve_valid,
    input logic reserve_ready,
    input tag_t reserve_tag,
    input gen_t reserve_gen,
    input sweep_slot_t reserve_grant,
    input logic result_valid,
    input logic result_ready,
    input sweep_slot_t result_slot,
    input tag_t result_tag,
    input gen_t result_gen,
    input page_offsets_t result_offsets,
    input logic release_valid,
    input sweep_slot_t release_slot,
    input tag_t release_tag,
    input gen_t release_gen,
    input logic kill_valid,
    input tag_t kill_tag,
    input gen_t kill_gen,
    input logic [TagCount-1:0] busy,
    input config_t cfg,
    input logic [SweepSlotCount-1:0][1:0] state,
    input tag_t owner_tag[SweepSlotCount],
    input gen_t owner_gen[SweepSlotCount],
    input logic [PageLevelWidth:0] levels[SweepSlotCount],
    input page_offsets_t centre[SweepSlotCount],
    input logic [SweepStepWidth-1:0] steps,
    input logic figure_store,
    input sweep_slot_t figure_slot,
    input logic search_read_en,
    input sweep_slot_t search_read_slot,
    input logic level_valid,
    input sweep_slot_t level_slot
);

  localparam logic [1:0] SlotFree = 2'd0;
  localparam logic [1:0] SlotCollect = 2'd1;
  localparam logic [1:0] SlotSearch = 2'd2;
  localparam logic [1:0] SlotDone = 2'd3;

  tag_t [SweepSlotCount-1:0] tag_flat;
  gen_t [SweepSlotCount-1:0] gen_flat;
  logic [SweepSlotCount-1:0] owned;
  logic [SweepSlotCount-1:0] kill_match;
  logic [SweepSlotCount-1:0] release_match;
  logic [SweepSlotCount-1:0] reserve_here;
  logic [TagCount-1:0] expected_busy;
  logic result_freed;
  logic [1:0] result_state;
  logic [PageLevelWidth:0] result_levels;
  page_offsets_t result_centre;
  logic [PageLevelsMax-1:0] result_in_range;
  logic signed [11:0] half_steps;
  logic signed [11:0] lowest_offset[PageLevelsMax];
  logic signed [11:0] highest_offset[PageLevelsMax];

  // per-slot terms at module level, because Verilator 5.052 misreads
  // unpacked and generate-block signals inside |=> properties
  for (genvar s = 0; s < SweepSlotCount; s++) begin : g_flat
    assign tag_flat[s] = owner_tag[s];
    assign gen_flat[s] = owner_gen[s];
    assign owned[s] = state[s] != SlotFree;
    assign kill_match[s] = kill_valid && owned[s] && owner_tag[s] == kill_tag &&
        owner_gen[s] == kill_gen;
    assign release_match[s] = release_valid && owned[s] && release_slot == sweep_slot_t'(s) &&
        owner_tag[s] == release_tag && owner_gen[s] == release_gen;
    assign reserve_here[s] = reserve_valid && reserve_ready && reserve_grant == sweep_slot_t'(s);
  end

  always_comb begin
    expected_busy = '0;
    for (int s = 0; s < SweepSlotCount; s++) begin
      if (owned[s]) expected_busy[owner_tag[s]] = 1'b1;
    end
  end

  assign result_freed = kill_match[result_slot] || release_match[result_slot];
  assign result_state = state[result_slot];
  assign result_levels = levels[result_slot];
  assign result_centre = centre[result_slot];

  // every result lies within the offsets the sweep read
  assign half_steps = 12'(steps >> 1);
  for (genvar l = 0; l < PageLevelsMax; l++) begin : g_range
    assign lowest_offset[l] = 12'(result_centre[l]) - half_steps * 12'(cfg.sweep_step);
    assign highest_offset[l] = 12'(result_centre[l]) +
        (12'(steps) - 12'sd1 - half_steps) * 12'(cfg.sweep_step);
    assign result_in_range[l] = 32'(l) >= 32'(result_levels) ? result_offsets[l] == '0 :
        (12'(result_offsets[l]) >= (lowest_offset[l] < -12'sd128 ? -12'sd128 : lowest_offset[l]) &&
         12'(result_offsets[l]) <= (highest_offset[l] > 12'sd127 ? 12'sd127 : highest_offset[l]));
  end

  // reserve
  closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !reserve_ready);

  ready_while_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_ready == (owned != '1 && !(kill_valid && kill_tag == reserve_tag &&
      kill_gen == reserve_gen)));

  grant_is_free :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_ready |-> !owned[reserve_grant]);

  for (genvar s = 0; s < SweepSlotCount; s++) begin : g_slot
    reserve_takes_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        reserve_here[s] |=> owned[s] && tag_flat[s] == $past(
        reserve_tag
    ) && gen_flat[s] == $past(
        reserve_gen
    ));

    kill_frees_slot :
    assert property (@(posedge clk) disable iff (!rst_n) kill_match[s] |=> !owned[s]);

    release_frees_slot :
    assert property (@(posedge clk) disable iff (!rst_n) release_match[s] |=> !owned[s]);

    owner_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        owned[s] && !kill_match[s] && !release_match[s] && !(result_valid && result_ready &&
        result_slot == sweep_slot_t'(s)) |=> owned[s] && $stable(
        tag_flat[s]
    ) && $stable(
        gen_flat[s]
    ));
  end

  // figures and search touch only their own slot states
  figure_into_collect :
  assert property (@(posedge clk) disable iff (!rst_n)
      figure_store |-> state[figure_slot] == SlotCollect);

  search_reads_searching_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_read_en |-> state[search_read_slot] == SlotSearch);

  level_into_searching_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      level_valid |-> state[level_slot] == SlotSearch);

  // result offer
  result_from_done_slot :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> result_state == SlotDone);

  result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !result_ready && !result_freed |=> result_valid && $stable(
      result_slot
  ) && $stable(
      result_tag
  ) && $stable(
      result_gen
  ) && $stable(
      result_offsets
  ));

  result_offsets_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> &result_in_range);

  // kill busy
  busy_matches_slots :
  assert property (@(posedge clk) disable iff (!rst_n) busy == expected_busy);

  // sweep configuration is constant while any slot is held
  sweep_config_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      {cfg.sweep_steps, cfg.sweep_step, cfg.sweep_margin}
  ) |-> owned == '0);

endmodule
