module tvn_seq
  import tvn_pkg::*;
  import tvn_seq_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // the ladder does not depend on the circulant size, the parameter keeps unit lists alike
    parameter int unsigned Z = 512
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk,
    input logic rst_n,

    tvn_start_if.seq start,
    tvn_outcome_if.seq outcome,
    tvn_read_alloc_if.seq read_alloc,
    tvn_read_done_if.seq read_done,
    tvn_job_if.seq job,
    tvn_decode_result_if.seq decode_result,
    tvn_crc_result_if.seq crc_result,
    tvn_kill_if.unit kill,
    tvn_config_if.unit config_bus,
    tvn_table_if.unit retry_table,

    output logic fcmd_valid,
    input logic fcmd_ready,
    output flash_cmd_t fcmd
);

  localparam int unsigned SourceCount = 4;
  localparam int unsigned SourceWidth = $clog2(SourceCount);
  localparam int unsigned JobDepth = 4;
  localparam int unsigned OutcomeDepth = 4;
  localparam int unsigned FcmdDepth = 4;
  localparam int unsigned QueueCountWidth = 3;

  localparam logic [SourceWidth-1:0] SourceStart = 2'd0;
  localparam logic [SourceWidth-1:0] SourceReadDone = 2'd1;
  localparam logic [SourceWidth-1:0] SourceDecode = 2'd2;
  localparam logic [SourceWidth-1:0] SourceCrc = 2'd3;

  context_t contexts[TagCount];

  logic kill_valid;
  logic [TagCount-1:0] kill_mask;

  event_t source_event[SourceCount];
  logic [SourceCount-1:0] source_valid;
  logic [SourceCount-1:0] source_grant;
  logic [SourceWidth-1:0] source_pointer;
  logic [SourceWidth-1:0] granted_source;
  logic queue_room;
  event_t granted_event;

  logic stage1_valid;
  event_t stage1_event;
  logic stage1_killed;

  logic stage2_valid;
  event_t stage2_event;
  context_t stage2_context;
  logic stage2_killed;

  logic stage2_dead;
  logic stage2_current;
  logic failed_attempt;
  logic [RetryEntryWidth-1:0] entry_limit;
  logic [RetryEntryWidth-1:0] next_entry;
  logic [IterWidth-1:0] hard_iter_limit;
  logic context_write;
  context_t next_context;
  logic issue_read;
  logic job_push;
  job_t job_entry;
  logic outcome_push;
  outcome_t outcome_entry;

  logic [TagCount-1:0] issue_wanted;
  logic [TagWidth-1:0] issue_pointer;
  tag_t issue_pick;
  logic issue_select;
  logic alloc_valid;
  tag_t alloc_tag;
  gen_t alloc_gen;
  tier_e alloc_tier;
  logic alloc_grant;
  logic alloc_killed;

  logic form_valid;
  tag_t form_tag;
  read_id_t form_read_id;
  logic form_discard;
  logic [DieWidth-1:0] form_die;
  logic [PageAddrWidth-1:0] form_page_addr;
  logic [CwIndexWidth-1:0] form_cw_index;
  logic [PageTypeWidth-1:0] form_page_type;
  tier_e form_tier;
  logic [EntryIndexWidth-1:0] form_entry;
  logic [RetryIndexWidth-1:0] form_index;
  logic [ApbDataWidth-1:0] form_word;
  flash_cmd_t form_command;

  // verilator lint_off UNUSEDSIGNAL
  // both queues have room reserved before a push, and the bound checker confirms it
  logic fcmd_push_ready;
  logic outcome_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic [QueueCountWidth-1:0] fcmd_count;
  logic [QueueCountWidth-1:0] fcmd_reserved;
  logic [QueueCountWidth-1:0] job_count;
  logic [QueueCountWidth-1:0] outcome_count;
  logic [QueueCountWidth-1:0] events_in_flight;
  outcome_t outcome_head;
  logic [TagCount-1:0] job_busy;

  function automatic logic kill_hits(input tag_t tag, input gen_t gen);
    return kill_valid && kill.tag == tag && kill.gen == gen;
  endfunction

  // lowest set bit, as a tree of depth log2 of the width
  function automatic tag_t lowest_set(input logic [TagCount-1:0] bits);
    logic [2*TagCount-1:1] any;
    tag_t index[2*TagCount];
    for (int node = 2 * TagCount - 1; node >= 1; node--) begin
      if (node >= TagCount) begin
        any[node]   = bits[node-TagCount];
        index[node] = TagWidth'(node - TagCount);
      end else begin
        any[node]   = any[2*node] || any[2*node+1];
        index[node] = any[2*node] ? index[2*node] : index[2*node+1];
      end
    end
    return index[1];
  endfunction

  // first set bit at or above the pointer, wrapping
  function automatic tag_t round_robin_pick(input logic [TagCount-1:0] requests,
                                            input logic [TagWidth-1:0] pointer);
    logic [TagCount-1:0] upper;
    upper = requests & ({TagCount{1'b1}} << pointer);
    return upper != '0 ? lowest_set(upper) : lowest_set(requests);
  endfunction

  // kill of the current generation
  assign kill_valid = rst_n && kill.valid;

  always_comb begin
    kill_mask = '0;
    if (kill_valid && contexts[kill.tag].state != CtxIdle && contexts[kill.tag].gen == kill.gen) begin
      kill_mask[kill.tag] = 1'b1;
    end
  end

  // event sources
  always_comb begin
    for (int unsigned index = 0; index < SourceCount; index++) begin
      source_event[index] = '0;
    end

    source_event[SourceStart].kind = EventStart;
    source_event[SourceStart].tag = start.req.tag;
    source_event[SourceStart].gen = start.req.gen;
    source_event[SourceStart].req = start.req;

    source_event[SourceReadDone].kind = EventReadDone;
    source_event[SourceReadDone].tag = read_done.tag;
    source_event[SourceReadDone].gen = read_done.gen;
    source_event[SourceReadDone].result = read_done.result;
    source_event[SourceReadDone].hard_buf = read_done.hard_buf;

    source_event[SourceDecode].kind = EventDecode;
    source_event[SourceDecode].tag = decode_result.tag;
    source_event[SourceDecode].gen = decode_result.gen;
    source_event[SourceDecode].pass = decode_result.success;

    source_event[SourceCrc].kind = EventCrc;
    source_event[SourceCrc].tag = crc_result.tag;
    source_event[SourceCrc].gen = crc_result.gen;
    source_event[SourceCrc].pass = crc_result.pass;
  end

  assign source_valid = {crc_result.valid, decode_result.valid, read_done.valid, start.valid};

  // arbitration
  // An event is held back while an event of the same tag sits in stage 1, because that
  // one writes its context only at the end of stage 2, after the newcomer would read it.
  // Room is reserved in the job and outcome queues for every event in flight, so the
  // pipeline itself never stalls.
  assign events_in_flight = QueueCountWidth'(stage1_valid) + QueueCountWidth'(stage2_valid);
  assign queue_room = job_count + events_in_flight < QueueCountWidth'(JobDepth) &&
      outcome_count + events_in_flight < QueueCountWidth'(OutcomeDepth);

  always_comb begin
    logic [SourceWidth-1:0] index;
    source_grant   = '0;
    granted_source = '0;
    for (int unsigned offset = 0; offset < SourceCount; offset++) begin
      index = source_pointer + SourceWidth'(offset);
      if (rst_n && queue_room && source_grant == '0 && source_valid[index] &&
          !(stage1_valid && stage1_event.tag == source_event[index].tag)) begin
        source_grant[index] = 1'b1;
        granted_source = index;
      end
    end
  end

  assign granted_event = source_event[granted_source];
  assign start.ready = source_grant[SourceStart];
  assign read_done.ready = source_grant[SourceReadDone];
  assign decode_result.ready = source_grant[SourceDecode];
  assign crc_result.ready = source_grant[SourceCrc];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      source_pointer <= '0;
    end else if (source_grant != '0) begin
      source_pointer <= granted_source + 1'b1;
    end
  end

  // stage 1, context read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= source_grant != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (source_grant != '0) begin
      stage1_event  <= granted_event;
      stage1_killed <= kill_hits(granted_event.tag, granted_event.gen);
    end
  end

  // stage 2, decision and write-back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
    end else begin
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_valid) begin
      stage2_event   <= stage1_event;
      stage2_context <= contexts[stage1_event.tag];
      stage2_killed  <= stage1_killed || kill_hits(stage1_event.tag, stage1_event.gen);
    end
  end

  assign stage2_dead = stage2_killed || kill_hits(stage2_event.tag, stage2_event.gen);
  assign stage2_current = !stage2_dead && stage2_context.state != CtxIdle &&
      stage2_context.gen == stage2_event.gen;

  // table retry limit of the page type, values above 8 used as 8
  always_comb begin
    entry_limit = '0;
    for (int unsigned type_index = 0; type_index < PageTypeCount; type_index++) begin
      if (stage2_context.page_type == PageTypeWidth'(type_index)) begin
        entry_limit = config_bus.cfg.retry_entries[type_index];
      end
    end
    if (entry_limit > RetryEntryWidth'(RetryEntriesMax)) begin
      entry_limit = RetryEntryWidth'(RetryEntriesMax);
    end
  end

  always_comb begin
    hard_iter_limit = config_bus.cfg.iter_hard;
    if (hard_iter_limit == '0) begin
      hard_iter_limit = IterWidth'(1);
    end else if (hard_iter_limit > IterWidth'(IterCap)) begin
      hard_iter_limit = IterWidth'(IterCap);
    end
  end

  assign next_entry = stage2_context.tier == TierHard ? '0 :
      RetryEntryWidth'(stage2_context.entry) + 1'b1;

  always_comb begin
    context_write = 1'b0;
    next_context = stage2_context;
    issue_read = 1'b0;
    failed_attempt = 1'b0;
    job_push = 1'b0;
    job_entry = '0;
    job_entry.tag = stage2_event.tag;
    job_entry.gen = stage2_event.gen;
    job_entry.hard_buf = stage2_event.hard_buf;
    outcome_push = 1'b0;
    outcome_entry = '0;
    outcome_entry.tag = stage2_event.tag;
    outcome_entry.gen = stage2_event.gen;

    if (stage2_valid) begin
      unique case (stage2_event.kind)
        EventStart: begin
          if (!stage2_dead) begin
            context_write = 1'b1;
            issue_read = 1'b1;
            next_context.state = CtxRead;
            next_context.gen = stage2_event.req.gen;
            next_context.die = stage2_event.req.die;
            next_context.page_addr = stage2_event.req.page_addr;
            next_context.cw_index = stage2_event.req.cw_index;
            next_context.page_type = stage2_event.req.page_type;
            next_context.wl_group = stage2_event.req.wl_group;
            next_context.tier = TierHard;
            next_context.entry = '0;
            next_context.reads_left = stage2_event.req.retry_budget;
          end
        end

        EventReadDone: begin
          if (stage2_current && stage2_context.state == CtxRead) begin
            unique case (stage2_event.result)
              ReadClean: begin
                context_write = 1'b1;
                next_context.state = CtxCrc;
                job_push = 1'b1;
                job_entry.op = JobBypass;
              end
              ReadErrors: begin
                context_write = 1'b1;
                next_context.state = CtxDecode;
                job_push = 1'b1;
                job_entry.op = JobHard;
              end
              ReadErased: begin
                context_write = 1'b1;
                next_context.state = CtxIdle;
                outcome_push = 1'b1;
                outcome_entry.status = StatusErased;
                outcome_entry.tier = stage2_context.tier;
              end
              default: failed_attempt = 1'b1;
            endcase
          end else if (stage2_event.result == ReadClean || stage2_event.result == ReadErrors) begin
            // a buffer handed over for a dead request still has to go back
            job_push = 1'b1;
            job_entry.op = JobRelease;
          end
        end

        EventDecode: begin
          if (stage2_current && stage2_context.state == CtxDecode) begin
            if (stage2_event.pass) begin
              context_write = 1'b1;
              next_context.state = CtxCrc;
            end else begin
              failed_attempt = 1'b1;
            end
          end
        end

        // The output unit can report the crc of a decoded codeword before the decode result
        // has been taken here, so the verdict is also accepted while the decode is pending.
        // The decode result that follows then finds the context moved on and is dropped.
        EventCrc: begin
          if (stage2_current &&
              (stage2_context.state == CtxCrc || stage2_context.state == CtxDecode)) begin
            if (stage2_event.pass) begin
              context_write = 1'b1;
              next_context.state = CtxIdle;
            end else begin
              failed_attempt = 1'b1;
            end
          end
        end

        default: ;
      endcase
    end

    // decode jobs carry the request fields
    if (job_entry.op != JobRelease) begin
      job_entry.depth = DepthHard;
      job_entry.page_type = stage2_context.page_type;
      job_entry.wl_group = stage2_context.wl_group;
      job_entry.seed =
          scrambler_seed(stage2_context.die, stage2_context.page_addr, stage2_context.cw_index);
      job_entry.iter_limit = hard_iter_limit;
    end

    // next rung after a failed attempt
    // Tiers 2 to 4 are not built, so the only rung after the hard read is table retry,
    // entered while entries and budget remain.
    if (failed_attempt) begin
      context_write = 1'b1;
      if (stage2_context.reads_left != '0 && next_entry < entry_limit) begin
        issue_read = 1'b1;
        next_context.state = CtxRead;
        next_context.tier = TierRetry;
        next_context.entry = EntryIndexWidth'(next_entry);
        next_context.reads_left = stage2_context.reads_left - 1'b1;
      end else begin
        next_context.state = CtxIdle;
        outcome_push = 1'b1;
        outcome_entry.status = StatusUncorrectable;
        outcome_entry.tier = TierFail;
      end
    end
  end

  // context table
  // A kill takes priority over a write-back to the same tag. The write-back of an event of
  // the killed generation is already suppressed, so the priority never drops live work.
  always_ff @(posedge clk) begin
    for (int unsigned tag = 0; tag < TagCount; tag++) begin
      if (!rst_n) begin
        contexts[tag].state <= CtxIdle;
      end else if (kill_mask[tag]) begin
        contexts[tag].state <= CtxIdle;
      end else if (context_write && stage2_event.tag == TagWidth'(tag)) begin
        contexts[tag] <= next_context;
      end
    end
  end

  // read issue
  // Contexts that want a read are served in turn. The request is held until the read
  // tracker grants an ID and is withdrawn only when a kill names its tag and generation.
  // A context killed in the cycle it is picked is dropped at the register rather than
  // masked out of the pick, to keep the kill off the long pick path.
  // A flash command queue slot is reserved before the request goes out, so an allocated read is
  // never refused by the queue.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_wanted <= '0;
    end else begin
      issue_wanted <= issue_wanted & ~kill_mask &
          ~(issue_select ? TagCount'(1) << issue_pick : '0) |
          (issue_read && context_write ? TagCount'(1) << stage2_event.tag : '0);
    end
  end

  assign issue_pick = round_robin_pick(issue_wanted, issue_pointer);
  assign fcmd_reserved = fcmd_count + QueueCountWidth'(form_valid) + QueueCountWidth'(alloc_valid);
  assign alloc_grant = alloc_valid && read_alloc.ready;
  assign alloc_killed = kill_hits(alloc_tag, alloc_gen);
  assign issue_select = rst_n && issue_wanted != '0 && (!alloc_valid || alloc_grant) &&
      fcmd_reserved < QueueCountWidth'(FcmdDepth);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid   <= 1'b0;
      issue_pointer <= '0;
    end else begin
      if (issue_select) begin
        alloc_valid   <= !kill_hits(issue_pick, contexts[issue_pick].gen);
        issue_pointer <= issue_pick + 1'b1;
      end else if (alloc_grant || alloc_killed) begin
        alloc_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_select) begin
      alloc_tag  <= issue_pick;
      alloc_gen  <= contexts[issue_pick].gen;
      alloc_tier <= contexts[issue_pick].tier;
    end
  end

  assign read_alloc.valid = rst_n && alloc_valid;
  assign read_alloc.tag   = alloc_tag;
  assign read_alloc.gen   = alloc_gen;
  assign read_alloc.kind  = ReadKindHard;
  assign read_alloc.tier  = alloc_tier;

  // flash command forming
  // The context fields stay put after a kill, and the tag reads busy until the command
  // is queued, so a new request cannot overwrite them meanwhile.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      form_valid <= 1'b0;
    end else begin
      form_valid <= alloc_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_grant) begin
      form_tag <= alloc_tag;
      form_read_id <= read_alloc.read_id;
      form_discard <= alloc_killed;
    end
  end

  assign form_die = contexts[form_tag].die;
  assign form_page_addr = contexts[form_tag].page_addr;
  assign form_cw_index = contexts[form_tag].cw_index;
  assign form_page_type = contexts[form_tag].page_type;
  assign form_tier = contexts[form_tag].tier;
  assign form_entry = contexts[form_tag].entry;
  assign form_index = {form_page_type, form_entry};

  tvn_seq_retry_table u_retry_table (
      .clk(clk),
      .rst_n(rst_n),
      .retry_table(retry_table),
      .lookup_index(form_index),
      .lookup_word(form_word)
  );

  always_comb begin
    form_command = '0;
    form_command.read_id = form_read_id;
    form_command.die = form_die;
    form_command.page_addr = form_page_addr;
    form_command.cw_index = form_cw_index;
    form_command.page_type = form_page_type;
    if (form_tier == TierRetry) begin
      form_command.offsets = retry_offsets(form_page_type, form_word);
    end
  end

  // A read granted in the cycle of its kill may miss the tracker's own discard, so it is
  // discarded here once more.
  assign read_alloc.discard_valid = rst_n && form_valid && form_discard;
  assign read_alloc.discard_id = form_read_id;

  tvn_fifo #(
      .Width($bits(flash_cmd_t)),
      .Depth(FcmdDepth)
  ) u_fcmd_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(form_valid),
      .push_ready(fcmd_push_ready),
      .push_data(form_command),
      .pop_valid(fcmd_valid),
      .pop_ready(fcmd_ready),
      .pop_data(fcmd),
      .count(fcmd_count)
  );

  // jobs toward the scheduler
  tvn_seq_job_queue #(
      .Depth(JobDepth)
  ) u_job_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(job_push),
      .push_job(job_entry),
      .kill_valid(kill_valid),
      .kill_tag(kill.tag),
      .kill_gen(kill.gen),
      .pop_valid(job.valid),
      .pop_ready(job.ready),
      .pop_job(job.job),
      .count(job_count),
      .busy(job_busy)
  );

  // outcomes toward the context manager
  tvn_fifo #(
      .Width($bits(outcome_t)),
      .Depth(OutcomeDepth)
  ) u_outcome_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(outcome_push),
      .push_ready(outcome_push_ready),
      .push_data(outcome_entry),
      .pop_valid(outcome.valid),
      .pop_ready(outcome.ready),
      .pop_data(outcome_head),
      .count(outcome_count)
  );

  assign outcome.tag = outcome_head.tag;
  assign outcome.gen = outcome_head.gen;
  assign outcome.status = outcome_head.status;
  assign outcome.tier = outcome_head.tier;

  // tags with work held here
  always_comb begin
    kill.busy = job_busy;
    for (int unsigned tag = 0; tag < TagCount; tag++) begin
      if (contexts[tag].state != CtxIdle) begin
        kill.busy[tag] = 1'b1;
      end
    end
    if (stage1_valid) begin
      kill.busy[stage1_event.tag] = 1'b1;
    end
    if (stage2_valid) begin
      kill.busy[stage2_event.tag] = 1'b1;
    end
    if (alloc_valid) begin
      kill.busy[alloc_tag] = 1'b1;
    end
    if (form_valid) begin
      kill.busy[form_tag] = 1'b1;
    end
  end

endmodule
