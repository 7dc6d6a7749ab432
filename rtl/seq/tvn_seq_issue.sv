module tvn_seq_issue
  import tvn_pkg::*;
  import tvn_seq_pkg::*;
#(
    parameter int unsigned FcmdDepth = 4
) (
    input logic clk,
    input logic rst_n,

    input logic plan_valid,
    input tag_t plan_tag,
    input issue_plan_t plan,
    input logic plan_start,
    input logic [BudgetWidth-1:0] plan_budget,
    input logic [DieWidth-1:0] plan_die,
    input logic [PageTypeWidth-1:0] plan_page_type,

    input logic answer_valid,
    input tag_t answer_tag,

    input logic peer_load,
    input rebuild_slot_t peer_load_slot,
    input peer_read_t peer_load_read,
    output logic [RebuildSlotCount-1:0] peer_pending,

    input logic stop_valid,
    input tag_t stop_tag,

    input logic kill_valid,
    input tag_t kill_tag,
    input gen_t kill_gen,
    input logic [TagCount-1:0] kill_mask,

    input tag_t budget_tag,
    output logic [BudgetWidth-1:0] budget_left,

    input logic discard_request_valid,
    input tag_t discard_request_tag,
    input gen_t discard_request_gen,

    input logic [SweepStepWidth-1:0] sweep_steps,
    input logic [ StepSizeWidth-1:0] sweep_step,
    input logic [ StepSizeWidth-1:0] soft2_step,
    input logic [ StepSizeWidth-1:0] soft3_step,

    input logic record_hold,
    tvn_read_alloc_if.seq read_alloc,
    output logic record_claimed,

    output logic [DieWidth-1:0] lookup_die,
    output logic [PageTypeWidth-1:0] lookup_page_type,
    output logic [EntryIndexWidth-1:0] lookup_entry,
    input page_offsets_t lookup_page,

    output logic record_read,
    output tag_t record_tag,

    output tag_t form_tag,
    input logic form_valley_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the command takes no stripe fields, wordline group or retry offsets of the record
    input record_t form_record,
    // verilator lint_on UNUSEDSIGNAL
    input logic [ApbDataWidth-1:0] form_word,
    output logic offsets_valid,
    output logic offsets_retry,
    output page_offsets_t offsets_page,

    output logic fcmd_push_valid,
    output logic fcmd_push_ready,
    output logic fcmd_valid,
    input logic fcmd_ready,
    output flash_cmd_t fcmd,

    output logic [TagCount-1:0] busy
);

  localparam int unsigned QueueCountWidth = $clog2(FcmdDepth + 1);
  localparam int unsigned IndexWidth = SweepStepWidth + 1;

  typedef logic signed [DeltaWidth-1:0] delta_t;

  // a command as queued, with its offsets still on the page levels
  typedef struct packed {
    page_offsets_t page;
    logic [PageTypeWidth-1:0] page_type;
    logic [CwIndexWidth-1:0] cw_index;
    logic [PageAddrWidth-1:0] page_addr;
    logic [DieWidth-1:0] die;
    read_id_t read_id;
  } queued_command_t;

  gen_t plan_gens[TagCount];
  read_kind_e plan_kinds[TagCount];
  logic [TierReadsWidth-1:0] remaining[TagCount];
  logic [InFlightWidth-1:0] in_flight[TagCount];
  logic [SweepStepWidth-1:0] steps[TagCount];
  logic [PageLevelWidth-1:0] sweep_levels[TagCount];
  logic [BudgetWidth-1:0] budgets[TagCount];
  logic [TagCount-1:0] wanted;
  logic [TagCount-1:0] record_writer;
  logic [TagCount-1:0] pickable;

  logic [TierReadsWidth-1:0] next_remaining[TagCount];
  logic [InFlightWidth-1:0] next_in_flight[TagCount];
  logic [SweepStepWidth-1:0] next_steps[TagCount];
  logic [PageLevelWidth-1:0] next_sweep_levels[TagCount];
  logic [TagCount-1:0] next_wanted;

  peer_read_t peer_reads[RebuildSlotCount];
  logic [RebuildSlotCount-1:0] next_peer_pending;
  peer_read_t next_peer_reads[RebuildSlotCount];
  logic [TagCount-1:0] peer_wanted;
  logic [RebuildSlotCount-1:0] pick_peer_slots;
  logic pick_peer;
  rebuild_slot_t pick_slot;

  logic [TagWidth-1:0] pointer;
  tag_t pick_tag;
  read_kind_e pick_kind;
  logic [SweepStepWidth-1:0] pick_step;
  logic [PageLevelWidth-1:0] pick_level;
  logic [SweepStepWidth-1:0] pick_next_step;
  logic [PageLevelWidth-1:0] pick_next_level;
  logic select;
  plan_word_t plan_word;
  plan_word_t plan_mask;
  logic [BudgetWidth-1:0] alloc_budget;
  logic budget_spend;

  logic alloc_valid;
  tag_t alloc_tag;
  gen_t alloc_gen;
  read_kind_e alloc_kind;
  tier_e alloc_tier;
  read_aux_t alloc_aux;
  plan_word_t alloc_word;
  logic alloc_writer;
  logic [SweepStepWidth-1:0] alloc_step;
  logic [PageLevelWidth-1:0] alloc_sweep_level;
  read_aux_t alloc_peer_aux;
  logic signed [IndexWidth-1:0] alloc_sweep_index;
  logic [StepSizeWidth-1:0] alloc_sweep_size;
  logic [StepSizeWidth-1:0] alloc_soft2_size;
  logic [StepSizeWidth-1:0] alloc_soft3_size;
  logic signed [IndexWidth-1:0] alloc_index;
  logic [StepSizeWidth-1:0] alloc_size;
  delta_t alloc_delta;
  logic alloc_peer;
  logic [DieWidth-1:0] alloc_die;
  logic [PageAddrWidth-1:0] alloc_page_addr;
  logic [RetryEntryWidth-1:0] alloc_attempt;
  logic alloc_grant;
  logic alloc_killed;
  logic alloc_stopped;

  logic form_valid;
  read_id_t form_read_id;
  logic form_discard;
  read_kind_e form_kind;
  tier_e form_tier;
  logic [PageLevelWidth-1:0] form_level;
  delta_t form_delta;
  logic form_peer;
  logic form_peer_history;
  logic [DieWidth-1:0] form_die;
  logic [PageAddrWidth-1:0] form_page_addr;
  page_offsets_t form_page;
  queued_command_t form_command;
  queued_command_t head_command;

  logic [QueueCountWidth-1:0] fcmd_count;
  logic [QueueCountWidth-1:0] fcmd_reserved;

  // peer reads, one pending a slot
  // The arbiter takes a peer read only while its slot has room, so a load never finds the slot
  // full. A kill or a failed rebuild of the owner drops the read.
  always_comb begin
    peer_wanted = '0;
    for (int unsigned slot = 0; slot < RebuildSlotCount; slot++) begin
      next_peer_pending[slot] = peer_pending[slot];
      next_peer_reads[slot]   = peer_reads[slot];
      if (select && pick_peer_slots[slot]) begin
        next_peer_pending[slot] = 1'b0;
      end
      if ((kill_valid && kill_tag == peer_reads[slot].tag && kill_gen == peer_reads[slot].gen) ||
          (stop_valid && stop_tag == peer_reads[slot].tag)) begin
        next_peer_pending[slot] = 1'b0;
      end
      if (peer_load && peer_load_slot == RebuildSlotWidth'(slot)) begin
        next_peer_pending[slot] = 1'b1;
        next_peer_reads[slot]   = peer_load_read;
      end
      if (next_peer_pending[slot]) begin
        peer_wanted[next_peer_reads[slot].tag] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peer_pending <= '0;
    end else begin
      peer_pending <= next_peer_pending;
    end
  end

  always_ff @(posedge clk) begin
    peer_reads <= next_peer_reads;
  end

  // step and sweep level after the pick
  always_comb begin
    pick_next_step  = pick_step + 1'b1;
    pick_next_level = pick_level;
    if (pick_kind == ReadKindSweep && pick_step == sweep_steps - 1'b1) begin
      pick_next_step  = '0;
      pick_next_level = pick_level + 1'b1;
    end
  end

  // tag state
  // A failed tier stops its tag in the cycle the ladder decides, so that no read of it is
  // granted after the decision has spent the budget. The plan that follows a cycle later
  // replaces whatever the tag was sending.
  always_comb begin
    for (int unsigned tag = 0; tag < TagCount; tag++) begin
      logic picked;
      picked = select && pick_tag == TagWidth'(tag);
      next_remaining[tag] = remaining[tag];
      next_in_flight[tag] = in_flight[tag];
      next_steps[tag] = steps[tag];
      next_sweep_levels[tag] = sweep_levels[tag];

      if (picked && !pick_peer) begin
        next_remaining[tag] = remaining[tag] - 1'b1;
      end
      if (picked) begin
        next_in_flight[tag] = next_in_flight[tag] + 1'b1;
        next_steps[tag] = pick_next_step;
        next_sweep_levels[tag] = pick_next_level;
      end
      if (answer_valid && answer_tag == TagWidth'(tag) && in_flight[tag] != '0) begin
        next_in_flight[tag] = next_in_flight[tag] - 1'b1;
      end

      if (plan_valid && plan_tag == TagWidth'(tag)) begin
        next_remaining[tag] = plan.count;
        next_in_flight[tag] = '0;
        next_steps[tag] = '0;
        next_sweep_levels[tag] = '0;
      end
      if (kill_mask[tag] || (stop_valid && stop_tag == TagWidth'(tag))) begin
        next_remaining[tag] = '0;
      end

      next_wanted[tag] = (next_remaining[tag] != '0 || peer_wanted[tag]) &&
          next_in_flight[tag] < InFlightWidth'(ReadsInFlightMax);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wanted <= '0;
      for (int unsigned tag = 0; tag < TagCount; tag++) begin
        remaining[tag] <= '0;
        in_flight[tag] <= '0;
      end
    end else begin
      wanted <= next_wanted;
      remaining <= next_remaining;
      in_flight <= next_in_flight;
    end
  end

  always_ff @(posedge clk) begin
    steps <= next_steps;
    sweep_levels <= next_sweep_levels;
    for (int unsigned tag = 0; tag < TagCount; tag++) begin
      if (plan_valid && plan_tag == TagWidth'(tag)) begin
        plan_gens[tag] <= plan.gen;
        plan_kinds[tag] <= plan.kind;
        record_writer[tag] <= plan.kind == ReadKindHard &&
            (plan.tier == TierHard || plan.tier == TierRetry);
      end
      if (plan_valid && plan_start && plan_tag == TagWidth'(tag)) begin
        budgets[tag] <= plan_budget;
      end else if (budget_spend && alloc_tag == TagWidth'(tag)) begin
        budgets[tag] <= alloc_budget - 1'b1;
      end
    end
  end

  // reads left to the request, with a grant of this cycle already taken off
  // Peer reads are not paid from the budget.
  assign alloc_budget = budgets[alloc_tag];
  assign budget_spend = alloc_grant && !alloc_peer && alloc_budget != '0;
  assign budget_left = budgets[budget_tag] - BudgetWidth'(budget_spend && alloc_tag == budget_tag);

  // plan file
  // The fields below are read only for the picked tag, a cycle before the read is offered.
  // A start writes the die and page type of the request with its first plan, and every later
  // plan leaves them.
  assign plan_word.die = plan_die;
  assign plan_word.page_type = plan_page_type;
  assign plan_word.tier = plan.tier;
  assign plan_word.unit = plan.unit;
  assign plan_word.level = plan.level;
  assign plan_word.entry = plan.entry;

  always_comb begin
    plan_mask = '1;
    if (!plan_start) begin
      plan_mask.die = '0;
      plan_mask.page_type = '0;
    end
  end

  tvn_ram_1r1w #(
      .Width($bits(plan_word_t)),
      .Depth(TagCount),
      .ForceMacro(1'b1)
  ) u_plan_file (
      .clk(clk),
      .read_en(select),
      .read_addr(pick_tag),
      .read_data(alloc_word),
      .write_en(plan_valid),
      .write_addr(plan_tag),
      .write_data(plan_word),
      .write_mask(plan_mask)
  );

  // pick
  // A tier 0 or tier 1 read is not picked while a start or sweep result is held for the record
  // port. A read already on offer stays there, because a read-ID request is withdrawn only by
  // its kill or the stop of its tier.
  assign pickable   = wanted & ~({TagCount{record_hold}} & record_writer);
  assign pick_tag   = round_robin_pick(pickable, pointer);
  assign pick_kind  = plan_kinds[pick_tag];
  assign pick_step  = steps[pick_tag];
  assign pick_level = sweep_levels[pick_tag];

  // A tag in the rebuild tier reads only through its slot, which no other tag holds.
  always_comb begin
    pick_slot = '0;
    for (int unsigned slot = 0; slot < RebuildSlotCount; slot++) begin
      pick_peer_slots[slot] = peer_pending[slot] && peer_reads[slot].tag == pick_tag;
      if (pick_peer_slots[slot]) begin
        pick_slot = RebuildSlotWidth'(slot);
      end
    end
  end

  assign pick_peer = pick_peer_slots != '0;
  assign fcmd_reserved = fcmd_count + QueueCountWidth'(form_valid) + QueueCountWidth'(alloc_valid);
  assign alloc_grant = alloc_valid && read_alloc.ready;
  assign alloc_killed = kill_valid && kill_tag == alloc_tag && kill_gen == alloc_gen;
  assign alloc_stopped = stop_valid && stop_tag == alloc_tag;
  assign select = rst_n && pickable != '0 && (!alloc_valid || alloc_grant) &&
      fcmd_reserved < QueueCountWidth'(FcmdDepth);

  // offset step of the read on offer from the centre, in DAC steps
  // The tier comes from the plan file a cycle after the pick, so the step sizes and the sweep
  // index are taken at the pick to keep the settings of that cycle.
  always_comb begin
    alloc_index = '0;
    alloc_size  = '0;
    if (alloc_kind == ReadKindSweep) begin
      alloc_index = alloc_sweep_index;
      alloc_size  = alloc_sweep_size;
    end else if (alloc_kind == ReadKindSoft && alloc_word.tier == TierSoft2) begin
      alloc_index = IndexWidth'(alloc_step) - IndexWidth'(1);
      alloc_size  = alloc_soft2_size;
    end else if (alloc_kind == ReadKindSoft) begin
      alloc_index = IndexWidth'(alloc_step) - IndexWidth'(3);
      alloc_size  = alloc_soft3_size;
    end
    alloc_delta = DeltaWidth'(alloc_index) * $signed({1'b0, alloc_size});
  end

  // read-ID request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid <= 1'b0;
      pointer <= '0;
    end else begin
      if (select) begin
        alloc_valid <= !(kill_valid && kill_tag == pick_tag && kill_gen == plan_gens[pick_tag]) &&
            !(stop_valid && stop_tag == pick_tag);
        pointer <= pick_tag + 1'b1;
      end else if (alloc_grant || alloc_killed || alloc_stopped) begin
        alloc_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (select) begin
      alloc_tag <= pick_tag;
      alloc_gen <= plan_gens[pick_tag];
      alloc_kind <= pick_peer ? ReadKindHard : pick_kind;
      alloc_writer <= record_writer[pick_tag] && !pick_peer;
      alloc_step <= pick_step;
      alloc_sweep_level <= pick_level;
      alloc_sweep_index <= IndexWidth'(pick_step) - IndexWidth'(sweep_steps >> 1);
      alloc_sweep_size <= sweep_step;
      alloc_soft2_size <= soft2_step;
      alloc_soft3_size <= soft3_step;
      alloc_peer <= pick_peer;
      alloc_peer_aux <= peer_aux(pick_slot, peer_reads[pick_slot].member);
      alloc_die <= peer_reads[pick_slot].die;
      alloc_page_addr <= peer_reads[pick_slot].page_addr;
      alloc_attempt <= peer_reads[pick_slot].attempt;
    end
  end

  // fields of the read on offer that the plan file holds
  always_comb begin
    alloc_tier = alloc_word.tier;
    alloc_aux.unit = alloc_word.unit;
    alloc_aux.level = alloc_kind == ReadKindSweep ? alloc_sweep_level : alloc_word.level;
    alloc_aux.step = alloc_step;
    if (alloc_peer) begin
      alloc_tier = TierRebuild;
      alloc_aux  = alloc_peer_aux;
    end
  end

  // A tier 0 or tier 1 read claims the record write port for its offsets only in the cycle
  // it is granted. A read on offer without a free read ID must not hold a start back.
  assign record_claimed   = rst_n && alloc_grant && alloc_writer;

  assign read_alloc.valid = rst_n && alloc_valid;
  assign read_alloc.tag   = alloc_tag;
  assign read_alloc.gen   = alloc_gen;
  assign read_alloc.kind  = alloc_kind;
  assign read_alloc.tier  = alloc_tier;
  assign read_alloc.aux   = alloc_aux;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      form_valid <= 1'b0;
    end else begin
      form_valid <= alloc_grant;
    end
  end

  // A read granted in the cycle of its kill may miss the tracker's own discard, so it is
  // discarded once more when its command is formed.
  always_ff @(posedge clk) begin
    if (alloc_grant) begin
      form_tag <= alloc_tag;
      form_read_id <= read_alloc.read_id;
      form_discard <= alloc_killed;
      form_kind <= alloc_kind;
      form_tier <= alloc_tier;
      form_level <= alloc_aux.level;
      form_delta <= alloc_delta;
      form_peer <= alloc_peer;
      form_peer_history <= alloc_attempt == '0;
      form_die <= alloc_die;
      form_page_addr <= alloc_page_addr;
    end
  end

  // The history is looked up for the read on offer, so its answer reaches the command
  // forming stage of a granted read, and every write before the grant is seen. A peer read
  // looks up its own die, and from its second attempt on takes retry entry a - 1.
  assign lookup_die = alloc_peer ? alloc_die : alloc_word.die;
  assign lookup_page_type = alloc_word.page_type;
  assign lookup_entry = alloc_peer ? EntryIndexWidth'(alloc_attempt - 1'b1) : alloc_word.entry;

  // record of the granted read, for its forming stage
  assign record_read = alloc_grant;
  assign record_tag = alloc_tag;

  // command forming
  // The context fields stay put after a kill, and the tag reads busy until the command is
  // queued, so a new request cannot overwrite them meanwhile.
  always_comb begin
    page_offsets_t centre;
    centre = form_valley_valid ? form_record.valley : form_record.centre;
    form_page = form_record.centre;
    unique case (form_kind)
      ReadKindSweep: begin
        form_page[form_level] = offset_add(form_record.centre[form_level], form_delta);
      end
      ReadKindSoft: begin
        for (int unsigned level = 0; level < PageLevelsMax; level++) begin
          form_page[level] = offset_add(centre[level], form_delta);
        end
      end
      default: begin
        if (form_tier == TierHard) begin
          form_page = lookup_page;
        end else if (form_tier == TierRetry) begin
          form_page = form_word;
        end else if (form_tier == TierValley) begin
          form_page = form_record.valley;
        end else if (form_tier == TierRebuild) begin
          form_page = form_peer_history ? lookup_page : form_word;
        end
      end
    endcase

    // a peer read goes to the die and page address of its member
    form_command.page = form_page;
    form_command.page_type = form_record.page_type;
    form_command.cw_index = form_record.cw_index;
    form_command.page_addr = form_peer ? form_page_addr : form_record.page_addr;
    form_command.die = form_peer ? form_die : form_record.die;
    form_command.read_id = form_read_id;
  end

  // The tier 0 offsets become the centre of the later tiers, and those of a table retry are
  // kept for the history write.
  assign offsets_valid = form_valid && form_kind == ReadKindHard &&
      (form_tier == TierHard || form_tier == TierRetry);
  assign offsets_retry = form_tier == TierRetry;
  assign offsets_page = form_page;

  assign read_alloc.discard_valid = rst_n && form_valid && form_discard;
  assign read_alloc.discard_id = form_read_id;
  assign read_alloc.discard_request_valid = rst_n && discard_request_valid;
  assign read_alloc.discard_tag = discard_request_tag;
  assign read_alloc.discard_gen = discard_request_gen;

  assign fcmd_push_valid = form_valid;

  tvn_fifo #(
      .Width($bits(queued_command_t)),
      .Depth(FcmdDepth)
  ) u_fcmd_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(form_valid),
      .push_ready(fcmd_push_ready),
      .push_data(form_command),
      .pop_valid(fcmd_valid),
      .pop_ready(fcmd_ready),
      .pop_data(head_command),
      .count(fcmd_count)
  );

  // The queue holds the four page-level offsets, and they are placed on the read levels of the
  // page type as the command leaves, which keeps 88 bits an entry out of the queue.
  always_comb begin
    fcmd = '0;
    fcmd.offsets = spread_offsets(head_command.page_type, head_command.page);
    fcmd.page_type = head_command.page_type;
    fcmd.cw_index = head_command.cw_index;
    fcmd.page_addr = head_command.page_addr;
    fcmd.die = head_command.die;
    fcmd.read_id = head_command.read_id;
  end

  // tags with reads held here
  always_comb begin
    busy = '0;
    for (int unsigned tag = 0; tag < TagCount; tag++) begin
      if (remaining[tag] != '0) begin
        busy[tag] = 1'b1;
      end
    end
    if (alloc_valid) begin
      busy[alloc_tag] = 1'b1;
    end
    if (form_valid) begin
      busy[form_tag] = 1'b1;
    end
    for (int unsigned slot = 0; slot < RebuildSlotCount; slot++) begin
      if (peer_pending[slot]) begin
        busy[peer_reads[slot].tag] = 1'b1;
      end
    end
  end

endmodule
