module tvn_trk
  import tvn_pkg::*;
  import tvn_seq_pkg::PageLevel;
  import tvn_seq_pkg::PageTypeCount;
(
    input logic clk,
    input logic rst_n,
    tvn_sweep_if.tracker sweep,
    tvn_sweep_figures_if.tracker figures,
    tvn_history_if.tracker history,
    tvn_kill_if.unit kill,
    tvn_config_if.unit config_bus
);

  localparam int unsigned StepSlots = 2 ** SweepStepWidth;
  localparam int unsigned FigureWidth = 2 * CountWidth;
  localparam int unsigned FigureDepth = SweepSlotCount * PageLevelsMax * StepSlots;
  localparam int unsigned FigureAddrWidth = $clog2(FigureDepth);
  localparam int unsigned StepsMin = 2;

  typedef enum logic [1:0] {
    SlotFree = 2'd0,
    SlotCollect = 2'd1,
    SlotSearch = 2'd2,
    SlotDone = 2'd3
  } slot_state_e;

  typedef logic [PageLevelWidth:0] level_count_t;
  typedef logic [PageLevelsMax-1:0][StepSlots-1:0] position_mask_t;

  function automatic level_count_t page_levels(input logic [PageTypeWidth-1:0] page_type);
    level_count_t count = '0;
    for (int unsigned type_index = 0; type_index < PageTypeCount; type_index++) begin
      if (page_type == PageTypeWidth'(type_index)) begin
        for (int unsigned level = 0; level < PageLevelsMax; level++) begin
          if (PageLevel[type_index][level] != 4'd0) begin
            count = count + level_count_t'(1);
          end
        end
      end
    end
    return count;
  endfunction

  // slots
  slot_state_e [SweepSlotCount-1:0] state;
  tag_t owner_tag[SweepSlotCount];
  gen_t owner_gen[SweepSlotCount];
  level_count_t levels[SweepSlotCount];
  page_offsets_t centre[SweepSlotCount];
  page_offsets_t result_offsets[SweepSlotCount];
  position_mask_t received[SweepSlotCount];
  position_mask_t required[SweepSlotCount];

  logic [SweepSlotCount-1:0] slot_free;
  logic [SweepSlotCount-1:0] complete;
  logic [SweepSlotCount-1:0] release_here;
  logic [SweepSlotCount-1:0] kill_here;
  logic [SweepSlotCount-1:0] take_here;
  logic [SweepSlotCount-1:0] free_here;
  logic [SweepSlotCount-1:0] search_waiting;
  logic [SweepSlotCount-1:0] done_waiting;
  logic [SweepStepWidth-1:0] steps;
  sweep_slot_t grant;
  logic reserve_take;

  // figures
  logic figure_valid;
  tag_t figure_tag;
  gen_t figure_gen;
  read_aux_t figure_aux;
  logic [CountWidth-1:0] figure_ones;
  logic [CountWidth-1:0] figure_weight;
  sweep_slot_t figure_slot;
  logic figure_store;
  logic [FigureWidth-1:0] figure_read_data;

  // search engine
  logic search_start;
  logic search_ready;
  sweep_slot_t search_slot;
  sweep_slot_t engine_slot;
  logic search_abort;
  logic search_read_en;
  sweep_slot_t search_read_slot;
  logic [PageLevelWidth-1:0] search_read_level;
  logic [SweepStepWidth-1:0] search_read_step;
  logic level_valid;
  sweep_slot_t level_slot;
  logic [PageLevelWidth-1:0] level_index;
  offset_t level_offset;
  logic search_done;

  // result offer
  logic offer_valid;
  sweep_slot_t offer_slot;
  sweep_slot_t done_slot;

  assign steps = config_bus.cfg.sweep_steps < SweepStepWidth'(StepsMin) ?
      SweepStepWidth'(StepsMin) : config_bus.cfg.sweep_steps;

  // slot conditions
  always_comb begin
    for (int s = 0; s < SweepSlotCount; s++) begin
      for (int l = 0; l < PageLevelsMax; l++) begin
        for (int i = 0; i < StepSlots; i++) begin
          required[s][l][i] = 32'(l) < 32'(levels[s]) && 32'(i) < 32'(steps);
        end
      end
    end
  end

  for (genvar s = 0; s < SweepSlotCount; s++) begin : g_slot_terms
    assign slot_free[s] = state[s] == SlotFree;
    assign complete[s] = state[s] == SlotCollect && received[s] == required[s];
    assign release_here[s] = sweep.release_valid && sweep.release_slot == sweep_slot_t'(s) &&
        !slot_free[s] && owner_tag[s] == sweep.release_tag && owner_gen[s] == sweep.release_gen;
    assign kill_here[s] = kill.valid && !slot_free[s] && owner_tag[s] == kill.tag &&
        owner_gen[s] == kill.gen;
    assign take_here[s] = sweep.result_valid && sweep.result_ready && offer_slot == sweep_slot_t'(s);
    assign free_here[s] = release_here[s] || kill_here[s] || take_here[s];
    assign search_waiting[s] = state[s] == SlotSearch && !free_here[s];
    assign done_waiting[s] = state[s] == SlotDone && !free_here[s];
  end

  // reserve, lowest free slot first
  assign grant = sweep_slot_t'(lowest_set_bit(BitSearchWidth'(slot_free)));

  // A reservation in the cycle of its own kill is refused, because the kill
  // would find no owner and the slot would stay held.
  assign sweep.reserve_ready = rst_n && |slot_free &&
      !(kill.valid && kill.tag == sweep.reserve_tag && kill.gen == sweep.reserve_gen);
  assign sweep.reserve_grant = grant;
  assign reserve_take = sweep.reserve_valid && sweep.reserve_ready;

  // a slot freed in this cycle can be granted again from the next
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SweepSlotCount; s++) begin
        state[s] <= SlotFree;
      end
    end else begin
      for (int s = 0; s < SweepSlotCount; s++) begin
        if (free_here[s]) begin
          state[s] <= SlotFree;
        end else if (reserve_take && grant == sweep_slot_t'(s)) begin
          state[s] <= SlotCollect;
        end else if (complete[s]) begin
          state[s] <= levels[s] == '0 ? SlotDone : SlotSearch;
        end else if (state[s] == SlotSearch && search_done && engine_slot == sweep_slot_t'(s)) begin
          state[s] <= SlotDone;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SweepSlotCount; s++) begin
      if (reserve_take && grant == sweep_slot_t'(s)) begin
        owner_tag[s] <= sweep.reserve_tag;
        owner_gen[s] <= sweep.reserve_gen;
        levels[s] <= page_levels(sweep.reserve_page_type);
        centre[s] <= sweep.reserve_centre;
      end
    end
  end

  // figures, registered before the owner check
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      figure_valid <= 1'b0;
    end else begin
      figure_valid <= figures.valid;
    end
  end

  always_ff @(posedge clk) begin
    figure_tag <= figures.tag;
    figure_gen <= figures.gen;
    figure_aux <= figures.aux;
    figure_ones <= figures.ones_count;
    figure_weight <= figures.syndrome_weight;
  end

  // a repeated figure of one position keeps the first
  assign figure_slot = sweep_slot_t'(figure_aux.unit);
  assign figure_store = figure_valid && state[figure_slot] == SlotCollect &&
      owner_tag[figure_slot] == figure_tag && owner_gen[figure_slot] == figure_gen &&
      required[figure_slot][figure_aux.level][figure_aux.step] &&
      !received[figure_slot][figure_aux.level][figure_aux.step];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SweepSlotCount; s++) begin
        received[s] <= '0;
      end
    end else begin
      for (int s = 0; s < SweepSlotCount; s++) begin
        if (reserve_take && grant == sweep_slot_t'(s)) begin
          received[s] <= '0;
        end else if (figure_store && figure_slot == sweep_slot_t'(s)) begin
          received[s][figure_aux.level][figure_aux.step] <= 1'b1;
        end
      end
    end
  end

  tvn_ram_1r1w #(
      .Width(FigureWidth),
      .Depth(FigureDepth),
      .ForceMacro(1'b1)
  ) u_figures (
      .clk(clk),
      .read_en(search_read_en),
      .read_addr(FigureAddrWidth'({search_read_slot, search_read_level, search_read_step})),
      .read_data(figure_read_data),
      .write_en(figure_store),
      .write_addr(FigureAddrWidth'({figure_slot, figure_aux.level, figure_aux.step})),
      .write_data({figure_ones, figure_weight})
  );

  // valley search, one slot at a time
  assign search_slot  = sweep_slot_t'(lowest_set_bit(BitSearchWidth'(search_waiting)));

  assign search_start = |search_waiting;
  assign search_abort = !search_ready && free_here[engine_slot];

  always_ff @(posedge clk) begin
    if (search_start && search_ready) begin
      engine_slot <= search_slot;
    end
  end

  tvn_trk_search u_search (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(search_start),
      .start_ready(search_ready),
      .start_slot(search_slot),
      .start_levels(levels[search_slot]),
      .start_centre(centre[search_slot]),
      .abort(search_abort),
      .steps(steps),
      .step_size(config_bus.cfg.sweep_step),
      .margin(config_bus.cfg.sweep_margin),
      .read_en(search_read_en),
      .read_slot(search_read_slot),
      .read_level(search_read_level),
      .read_step(search_read_step),
      .read_ones(figure_read_data[FigureWidth-1:CountWidth]),
      .read_weight(figure_read_data[CountWidth-1:0]),
      .level_valid(level_valid),
      .level_slot(level_slot),
      .level_index(level_index),
      .level_offset(level_offset),
      .done_valid(search_done)
  );

  // result offsets, zero for levels outside the page type
  always_ff @(posedge clk) begin
    for (int s = 0; s < SweepSlotCount; s++) begin
      if (reserve_take && grant == sweep_slot_t'(s)) begin
        result_offsets[s] <= '0;
      end else if (level_valid && level_slot == sweep_slot_t'(s)) begin
        result_offsets[s][level_index] <= level_offset;
      end
    end
  end

  // result offer, held on one slot until taken or freed
  assign done_slot = sweep_slot_t'(lowest_set_bit(BitSearchWidth'(done_waiting)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_valid <= 1'b0;
    end else if (offer_valid) begin
      offer_valid <= !free_here[offer_slot];
    end else begin
      offer_valid <= |done_waiting;
    end
  end

  always_ff @(posedge clk) begin
    if (!offer_valid) begin
      offer_slot <= done_slot;
    end
  end

  assign sweep.result_valid = offer_valid;
  assign sweep.result_slot = offer_slot;
  assign sweep.result_tag = owner_tag[offer_slot];
  assign sweep.result_gen = owner_gen[offer_slot];
  assign sweep.result_offsets = result_offsets[offer_slot];

  // tags holding a slot
  always_comb begin
    kill.busy = '0;
    for (int s = 0; s < SweepSlotCount; s++) begin
      if (!slot_free[s]) begin
        kill.busy[owner_tag[s]] = 1'b1;
      end
    end
  end

  tvn_trk_history u_history (
      .clk(clk),
      .rst_n(rst_n),
      .history(history)
  );

endmodule
