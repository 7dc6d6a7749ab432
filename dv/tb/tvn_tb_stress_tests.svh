// request kinds of the stress mix
typedef enum int {
  StressClean,
  StressErased,
  StressHard,
  StressNoisy,
  StressUncorrectable,
  StressRetention,
  StressShifted,
  StressDisturb,
  StressSoft2,
  StressSoft3,
  StressFlat,
  StressKinds
} stress_kind_e;

// points of a request's life at which it is cancelled
typedef enum int {
  CancelAtOnce,
  CancelFirstRead,
  CancelSweep,
  CancelSoftRead,
  CancelDecode,
  CancelCommitted,
  CancelAnyTime,
  CancelCompletion,
  CancelPlans
} cancel_plan_e;

// The specification gives no delay from an event to its counter or status bit, so during
// traffic only the statistics words, whose rule is tied to the access phase, get a lower
// bound, taken this many cycles ahead of the access.
localparam int StressSettle = 16;

// The first output beat follows the grant response within three cycles, four after the
// context manager's grant, and two more cycles cover the cycle in which the watchdog is said
// to fire.
localparam int CommitLead = 3;
localparam int FireSlack = 2;

int stress_weight[StressKinds];
int stress_plan_weight[CancelPlans];

// longer and harder runs than make test, set by plusargs
int stress_wave_count;
int stress_wave_size;
bit stress_aggressive;
int stress_soft_fault_rate;
int stress_soft_delay_rate;
int stress_soft_reset_rate;
int stress_concurrency;
int stress_issue_permille;
int stress_cancel_rate;
int stress_reuse_rate;
int stress_bad_permille;
int stress_apb_gap;
int stress_issued;
bit stress_pause;
bit stress_apb_active;
bit stress_traffic_done;
tvn_tb_request stress_blocker;
tvn_tb_request stress_reused_from;
tvn_tb_request stress_last_on_tag[32];
tvn_tb_request stress_wave[$];

// pending cancels
tvn_tb_request plan_request[$];
cancel_plan_e plan_kind[$];
longint plan_at[$];

// cycle in which the first output beat of a request was presented, by request serial
longint stress_presented[int];

// figures for the log
int stress_plans_sent[CancelPlans];
int stress_reuses;
int stress_bad_commands;
int stress_mid_reads;
int stress_refused_writes;
int stress_resets;
int stress_soft_resets;
int stress_soft_rules;
int stress_unknown_bursts;
int stress_waves;
int stress_busy_max;
longint stress_ok_after_cancel;
longint stress_cancel_lead_max;
longint stress_fire_to_present_max = -1;

// fewest cycles from the last beat of a clean burst to the first data beat, to aim cancels
// at the commit
longint stress_bypass_latency = -1;

always @(negedge clk)
  if (rst_n && out_tvalid && sb != null && sb.busy.exists(int'(out_tid)))
    if (!stress_presented.exists(sb.busy[int'(out_tid)].serial))
      stress_presented[sb.busy[int'(out_tid)].serial] = cycle + 1;

// interrupt event e is counted by the counter at 0x040 + 4 e, idle cancels excepted
function automatic count_e event_counter(int event_index);
  return count_e'(event_index < 2 ? event_index : event_index + 1);
endfunction

function automatic int pick_weighted(int weights[], int fallback);
  int total;
  int pick;
  total = 0;
  foreach (weights[i]) total += weights[i];
  if (total == 0) return fallback;
  pick = int'(rng.below(total));
  foreach (weights[i]) begin
    if (pick < weights[i]) return i;
    pick -= weights[i];
  end
  return fallback;
endfunction

function automatic bit queued(tvn_tb_request request);
  foreach (cmd_requests[i]) if (cmd_requests[i] == request) return 1;
  return 0;
endfunction

// fields a cancel ignores
function automatic bit [127:0] cancel_noise();
  return {rng.next(), rng.next()} & ~128'h1FFF;
endfunction

function automatic bit [127:0] reserved_noise();
  bit [127:0] mask;
  mask = '0;
  mask[15:13] = '1;
  mask[23:21] = '1;
  mask[27] = 1'b1;
  mask[31] = 1'b1;
  mask[63:56] = '1;
  mask[71:66] = '1;
  mask[79:78] = '1;
  mask[127:96] = '1;
  return {rng.next(), rng.next()} & mask;
endfunction

// a clean page reads as its codeword at any offset, without a cell model
function automatic tvn_tb_request clean_request(int tag, int retry_budget = 0,
                                                int budget_code = 16'hFFFF, int page_type = -1,
                                                int die = -1);
  tvn_tb_request request;
  tvn_tb_page page;
  request = new();
  request.tag = tag;
  request.die = die >= 0 ? die : int'(rng.below(32));
  request.page_addr = next_page;
  next_page += 1 + int'(rng.below(5));
  request.cw_index = int'(rng.below(4));
  request.page_type = page_type >= 0 ? page_type : int'(rng.below(PageTypeCount));
  request.wl_group = int'(rng.below(8));
  request.retry_budget = retry_budget;
  request.budget_code = budget_code;
  page = new();
  page.die = request.die;
  page.page_addr = request.page_addr;
  page.cw_index = request.cw_index;
  page.page_type = request.page_type;
  page.cells = CellsClean;
  model_make_codeword(request.die, request.page_addr, request.cw_index, int'(rng.next()), cfg.n,
                      cfg.k, page.info, page.codeword);
  flash.pages[page_key(request.die, request.page_addr, request.cw_index)] = page;
  request.page = page;
  return request;
endfunction

function automatic tvn_tb_request stress_request(int tag);
  int weights[];
  stress_kind_e kind;
  int retry_budget;
  int budget;
  real choices[3] = '{5.0e-4, 1.0e-3, 2.0e-3};
  tvn_tb_request request;

  weights = new[StressKinds];
  foreach (weights[i]) weights[i] = stress_weight[i];
  kind = stress_kind_e'(pick_weighted(weights, StressClean));
  retry_budget = percent(30) ? rng.range(0, 3) : rng.range(retry_low, retry_high);
  if (kind inside {StressUncorrectable, StressFlat} && percent(70)) retry_budget = rng.range(0, 12);
  budget = percent(small_budget_rate) ? rng.range(0, 40) : rng.range(budget_low, budget_high);

  case (kind)
    StressClean: request = clean_request(tag, retry_budget, budget);
    StressErased: request = make_request(tag, CellsErased, 1.0e-3, 0.0, retry_budget, budget);
    StressHard:
    request = make_request(tag, CellsNormal, choices[rng.below(3)], 0.0, retry_budget, budget);
    StressNoisy:
    request =
        make_request(tag, CellsNormal, 4.0e-3 + 3.0e-3 * rng.uniform(), 0.0, retry_budget, budget);
    StressUncorrectable:
    request = make_request(tag, CellsNormal, 3.0e-2, 0.0, retry_budget, budget);
    StressRetention: request = make_request(tag, CellsNormal, 1.0e-3, 24.0, retry_budget, budget);
    StressShifted:
    request =
        make_request(tag, CellsNormal, 1.0e-3, 30.0 + real'(rng.below(13)), retry_budget, budget);
    StressDisturb:
    request = make_request(tag, CellsNormal, 1.0e-3, 36.0, retry_budget, budget, 2, -1, 10.0);
    StressSoft2: request = make_request(tag, CellsNormal, Soft2Ber, 0.0, retry_budget, budget);
    StressSoft3: request = make_request(tag, CellsNormal, Soft3Ber, 0.0, retry_budget, budget);
    default: begin
      request = make_request(tag, CellsClean, 1.0e-3, 0.0, retry_budget, budget);
      flash.strong_errors(request.page, 140);
    end
  endcase
  return request;
endfunction

task automatic stress_plan(tvn_tb_request request);
  int weights[];
  cancel_plan_e kind;
  if (!percent(stress_cancel_rate)) return;
  weights = new[CancelPlans];
  foreach (weights[i]) weights[i] = stress_plan_weight[i];
  kind = cancel_plan_e'(pick_weighted(weights, CancelAnyTime));
  if (kind == CancelAtOnce) begin
    send_beat(cancel_command(request.tag) | (percent(50) ? cancel_noise() : '0));
    stress_plans_sent[CancelAtOnce]++;
    return;
  end
  plan_request.push_back(request);
  plan_kind.push_back(kind);
  plan_at.push_back(-1);
endtask

// a faulted or late read in a soft tier the request may reach
function automatic void stress_soft_trouble(tvn_tb_request request);
  int tier;
  if (!stress_aggressive) return;
  tier = percent(60) ? TierSoft2 : TierSoft3;
  if (percent(stress_soft_fault_rate)) begin
    add_rule(request, tier, int'(rng.below(tier == TierSoft2 ? Soft2Reads : Soft3Reads)), 0, 1);
    stress_soft_rules++;
  end
  if (percent(stress_soft_delay_rate)) begin
    add_rule(request, tier, int'(rng.below(tier == TierSoft2 ? Soft2Reads : Soft3Reads)), rng.range(
             500, 4000));
    stress_soft_rules++;
  end
endfunction

task automatic stress_issue(int tag);
  tvn_tb_request request;
  request = stress_request(tag);
  cmd_beats.push_back(request.command() | (percent(50) ? reserved_noise() : '0));
  cmd_requests.push_back(request);
  stress_wave.push_back(request);
  stress_last_on_tag[tag] = request;
  stress_issued++;
  stress_soft_trouble(request);
  stress_plan(request);
endtask

// a plan waits for its point, then fires after a random delay while the request is busy
task automatic stress_cancel_step();
  tvn_tb_request request;
  tvn_tb_read last;
  for (int i = plan_request.size() - 1; i >= 0; i--) begin
    request = plan_request[i];
    if ((request.done && !(plan_kind[i] == CancelCompletion && plan_at[i] >= 0)) ||
        (request.accept_cycle < 0 && !queued(
            request
        ))) begin
      plan_request.delete(i);
      plan_kind.delete(i);
      plan_at.delete(i);
      continue;
    end
    if (request.accept_cycle < 0) continue;
    last = request.reads.size() > 0 ? request.reads[$] : null;
    if (plan_at[i] < 0)
      case (plan_kind[i])
        CancelFirstRead:
        if (last != null && last.index == 0 && last.last_cycle < 0)
          plan_at[i] = cycle + rng.below(read_time / 2 + 1);
        CancelSweep:
        if (last != null && last.tier == TierValley) plan_at[i] = cycle + rng.below(400);
        CancelSoftRead:
        if (last != null && last.tier >= TierSoft2) plan_at[i] = cycle + rng.below(1500);
        CancelDecode:
        if (last != null && last.last_cycle >= 0 && request.first_beat_cycle < 0 && sb.hard_read(
                last
            )) begin
          if (request.page != null && request.page.threshold.size() == 0 &&
              stress_bypass_latency > 0)
            plan_at[i] = last.last_cycle + stress_bypass_latency - 8 + rng.below(12);
          else plan_at[i] = cycle + rng.below(400);
        end
        CancelCommitted:
        if (out_tvalid && int'(out_tid) == request.tag) plan_at[i] = cycle + rng.below(3);
        CancelCompletion:
        if ((out_tvalid && out_tlast && int'(out_tid) == request.tag) ||
            (cpl_tvalid && int'(cpl_tdata[4:0]) == request.tag))
          plan_at[i] = cycle + rng.below(4);
        default: plan_at[i] = request.accept_cycle + rng.below(6000);
      endcase
    // a cancel aimed at the completion is sent even when the tag is idle or reused by then
    if (plan_at[i] >= 0 && cycle >= plan_at[i]) begin
      if (plan_kind[i] == CancelCompletion || (sb.busy.exists(
              request.tag
          ) && sb.busy[request.tag] == request)) begin
        send_beat(cancel_command(request.tag));
        stress_plans_sent[plan_kind[i]]++;
      end
      plan_request.delete(i);
      plan_kind.delete(i);
      plan_at.delete(i);
    end
  end
endtask

task automatic stress_bad_command();
  bit [127:0] beat;
  int tag;
  int kind;
  stress_bad_commands++;
  kind = int'(rng.below(3));
  case (kind)
    0: begin
      beat = {rng.next(), rng.next()};
      while (beat[7:0] == 8'h01 || beat[7:0] == 8'h02) beat[7:0] = 8'(rng.next());
      send_beat(beat);
    end
    1: begin
      beat = reserved_noise();
      beat[7:0] = 8'h01;
      beat[12:8] = 5'(rng.below(32));
      beat[26:24] = 3'd7;
      send_beat(beat);
    end
    default: begin
      tag = free_tag();
      if (tag >= 0) send_beat(cancel_command(tag) | cancel_noise());
    end
  endcase
endtask

function automatic bit stress_wave_done();
  if (cmd_beats.size() > 0) return 0;
  foreach (stress_wave[i])
  if (stress_wave[i] != stress_blocker && stress_wave[i].accept_cycle >= 0 && !stress_wave[i].done)
    return 0;
  return 1;
endfunction

// new requests, cancels and reused tags until the wave is issued, then cancels until it ends
task automatic stress_traffic(int count);
  int tag;
  int start;
  tvn_tb_request request;
  start = stress_issued;
  while (stress_issued - start < count) begin
    @(posedge clk);
    if (stress_pause) continue;
    if (sb.busy.size() > stress_busy_max) stress_busy_max = sb.busy.size();
    stress_cancel_step();
    // the completion may have been taken in this very cycle
    if (cpl_tvalid && stress_reuse_rate > 0) begin
      tag = int'(cpl_tdata[4:0]);
      if (sb.busy.exists(tag)) request = sb.busy[tag];
      else if (stress_last_on_tag[tag] != null && stress_last_on_tag[tag].done)
        request = stress_last_on_tag[tag];
      else request = null;
      if (request != null && request != stress_reused_from && request != stress_blocker) begin
        stress_reused_from = request;
        if (percent(stress_reuse_rate)) begin
          stress_issue(request.tag);
          stress_reuses++;
        end
      end
    end
    if (sb.busy.size() + cmd_beats.size() < stress_concurrency && int'(rng.below(
            1000
        )) < stress_issue_permille) begin
      tag = free_tag();
      if (tag >= 0) stress_issue(tag);
    end
    if (stress_bad_permille > 0 && rng.below(1000) < stress_bad_permille) stress_bad_command();
  end
  for (int waited = 0; waited < 2000000 && !stress_wave_done(); waited++) begin
    @(posedge clk);
    if (stress_pause) continue;
    stress_cancel_step();
    if (stress_bad_permille > 0 && rng.below(1000) < stress_bad_permille) stress_bad_command();
  end
  expect_that(stress_wave_done(), "every request of the wave completes");
  stress_traffic_done = 1;
endtask

// one APB access, with the busy tags of the testbench sampled in every cycle of it
task automatic stress_apb_sampled(bit write, int addr, int unsigned data, output int unsigned value,
                                  output bit slave_error, output int busy_low,
                                  output int busy_high);
  int waited;
  busy_low  = sb.busy.size();
  busy_high = busy_low;
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= write;
  paddr <= 13'(addr);
  pwdata <= data;
  @(posedge clk);
  penable <= 1'b1;
  waited = 0;
  do begin
    @(posedge clk);
    if (sb.busy.size() < busy_low) busy_low = sb.busy.size();
    if (sb.busy.size() > busy_high) busy_high = sb.busy.size();
    waited++;
  end while (!pready && waited < 1000);
  if (!pready) sb.error($sformatf("APB access to 0x%03h never completed", addr));
  value = prdata;
  slave_error = pslverr;
  psel <= 1'b0;
  penable <= 1'b0;
  @(posedge clk);
  if (sb.busy.size() < busy_low) busy_low = sb.busy.size();
  if (sb.busy.size() > busy_high) busy_high = sb.busy.size();
endtask

function automatic bit stats_from_completions(int word);
  return word < StatsPasses || word >= StatsDie;
endfunction

function automatic int unsigned table_value(int addr);
  if (addr < RegLlrTable)
    return cfg.retry_table[(addr-RegRetryTable)/32][((addr-RegRetryTable)/4)%8];
  return cfg.llr_table[(addr-RegLlrTable)/96][((addr-RegLlrTable)/12)%8][((addr-RegLlrTable)/4)%3];
endfunction

function automatic int random_table_address();
  if (percent(50)) return RegRetryTable + 4 * int'(rng.below(8 * PageTypeCount));
  return RegLlrTable + 4 * int'(rng.below(24 * PageTypeCount));
endfunction

// idle registers and their writable bits
function automatic void random_idle_register(output int addr, output int unsigned mask);
  int pick;
  pick = int'(rng.below(9));
  case (pick)
    0: begin
      addr = RegErasedThreshold;
      mask = 32'hFFFF;
    end
    1: begin
      addr = RegMsConfig;
      mask = 32'h3;
    end
    2: begin
      addr = RegIterLimits;
      mask = 32'h3F3F3F;
    end
    3: begin
      addr = RegRetryEntries;
      mask = 32'hFFF_FFFF;
    end
    4: begin
      addr = RegSoftSteps;
      mask = 32'hF0F;
    end
    5: begin
      addr = RegSweepConfig;
      mask = 32'hFFFF_0F0F;
    end
    6: begin
      addr = RegBfConfig;
      mask = 32'hF;
    end
    default: begin
      addr = random_table_address();
      mask = '1;
    end
  endcase
endfunction

function automatic int unsigned idle_register_value(int addr);
  case (addr)
    RegErasedThreshold: return cfg.erased_threshold;
    RegMsConfig: return cfg.ms_config;
    RegIterLimits: return cfg.iter_limits;
    RegRetryEntries: return cfg.retry_entries;
    RegSoftSteps: return cfg.soft_steps;
    RegSweepConfig: return cfg.sweep_config;
    RegBfConfig: return cfg.bf_config;
    default: return table_value(addr);
  endcase
endfunction

// APB reads and refused writes beside the traffic, each checked against what the
// testbench knows for certain at that point
task automatic stress_apb_traffic();
  int unsigned value;
  int unsigned expected;
  int unsigned mask;
  bit slave_error;
  int busy_low;
  int busy_high;
  int addr;
  int word;
  count_e counter;
  int low_stats[StatsWords];
  int pick;
  bit held;

  while (!stress_traffic_done) begin
    wait_cycles(rng.range(40, stress_apb_gap));
    if (stress_traffic_done || stress_pause) continue;
    stress_apb_active = 1;
    stress_mid_reads++;
    low_stats = sb.stats_low;
    wait_cycles(StressSettle);
    pick = int'(rng.below(8));
    case (pick)
      0: begin
        stress_apb_sampled(0, RegStatus, 0, value, slave_error, busy_low, busy_high);
        expect_that(int'(value[13:8]) >= busy_low && int'(value[13:8]) <= busy_high, $sformatf(
                    "STATUS shows %0d busy tags during traffic, the testbench %0d to %0d",
                    value[13:8],
                    busy_low,
                    busy_high
                    ));
        if (busy_low > 0) expect_that(!value[0], "STATUS.IDLE is low while a tag is busy");
      end
      1: begin
        stress_apb_sampled(0, RegIrqStatus, 0, value, slave_error, busy_low, busy_high);
        expect_that(
            !((value & cfg.irq_enable) != 0 && !irq), $sformatf(
            "irq is high while IRQ_STATUS 0x%02h meets IRQ_ENABLE 0x%02h", value, cfg.irq_enable));
      end
      2: begin
        counter = count_e'(rng.below(CountKinds));
        stress_apb_sampled(0, RegCounters + 4 * counter, 0, value, slave_error, busy_low,
                           busy_high);
        if (counter inside {CountBusyTag, CountBadOpcode, CountIdleCancel})
          expect_that(int'(value) <= sb.count_high[counter], $sformatf(
                      "counter %s reads %0d during traffic, at most %0d seen",
                      counter.name(),
                      value,
                      sb.count_high[counter]
                      ));
      end
      3: begin
        do word = int'(rng.below(StatsWords)); while (!sb.stats_listed(word));
        stress_apb_sampled(0, RegStats + 4 * word, 0, value, slave_error, busy_low, busy_high);
        if (!EnableStats) expect_that(value == 0, "statistics read zero without the counters");
        else begin
          expect_that(int'(value) >= low_stats[word], $sformatf(
                      "statistics 0x%03h (%s) reads %0d during traffic, at least %0d before",
                      RegStats + 4 * word,
                      sb.stats_name(
                          word
                      ),
                      value,
                      low_stats[word]
                      ));
          if (stats_from_completions(word))
            expect_that(int'(value) <= sb.stats_high[word], $sformatf(
                        "statistics 0x%03h (%s) reads %0d during traffic, at most %0d taken",
                        RegStats + 4 * word,
                        sb.stats_name(
                            word
                        ),
                        value,
                        sb.stats_high[word]
                        ));
        end
      end
      4: begin
        addr = random_table_address();
        stress_apb_sampled(0, addr, 0, value, slave_error, busy_low, busy_high);
        expect_that(value == table_value(addr) && !slave_error, $sformatf(
                    "table word 0x%03h reads 0x%08h during traffic, written 0x%08h",
                    addr,
                    value,
                    table_value(
                        addr
                    )
                    ));
      end
      5: begin
        held = stress_blocker != null && sb.busy.exists(stress_blocker.tag) &&
            sb.busy[stress_blocker.tag] == stress_blocker;
        if (held) begin
          random_idle_register(addr, mask);
          expected = idle_register_value(addr);
          stress_apb_sampled(1, addr, ~expected & mask | 32'h1, value, slave_error, busy_low,
                             busy_high);
          stress_refused_writes++;
          expect_that(slave_error, $sformatf(
                      "a write to idle register 0x%03h while busy ends in PSLVERR", addr));
          stress_apb_sampled(0, addr, 0, value, slave_error, busy_low, busy_high);
          expect_that((value & mask) == (expected & mask), $sformatf(
                      "idle register 0x%03h keeps 0x%08h after a refused write (reads 0x%08h)",
                      addr,
                      expected,
                      value
                      ));
        end
      end
      6: begin
        addr = percent(50) ? RegId : RegBuild;
        expected = addr == RegId ? 32'h54564E01 :
            {16'(Z), 13'd0, EnableStats, EnableTracker, EnableBitFlip};
        stress_apb_sampled(0, addr, 0, value, slave_error, busy_low, busy_high);
        expect_that(value == expected && !slave_error, $sformatf(
                    "0x%03h reads 0x%08h during traffic, expected 0x%08h", addr, value, expected));
      end
      default: begin
        stress_apb_sampled(0, percent(50) ? 'h0B0 : 'hA00 + 4 * int'(rng.below(128)), 0, value,
                           slave_error, busy_low, busy_high);
        expect_that(slave_error && value == 0, "an unmapped read during traffic ends in PSLVERR");
      end
    endcase
    stress_apb_active = 0;
  end
endtask

function automatic int unsigned llr_word(int depth);
  int values[8];
  int unsigned word;
  word = 0;
  case (depth)
    DepthHard: begin
      values[0] = rng.range(1, 7);
      values[1] = -rng.range(1, 8);
      for (int i = 2; i < 8; i++) values[i] = rng.range(-8, 7);
    end
    DepthSoft2: begin
      values[0] = rng.range(4, 7);
      values[1] = rng.range(0, 3);
      values[2] = -rng.range(0, 3);
      values[3] = -rng.range(4, 8);
      for (int i = 4; i < 8; i++) values[i] = rng.range(-8, 7);
    end
    default: begin
      values[0] = rng.range(5, 7);
      values[1] = rng.range(3, 5);
      values[2] = rng.range(1, 3);
      values[3] = rng.range(0, 1);
      values[4] = -rng.range(0, 1);
      values[5] = -rng.range(1, 3);
      values[6] = -rng.range(3, 5);
      values[7] = -rng.range(5, 8);
    end
  endcase
  foreach (values[i]) word |= (values[i] & 15) << (4 * i);
  return word;
endfunction

function automatic int unsigned retry_word(int entry);
  int unsigned word;
  int base;
  base = (entry % 2 == 0 ? -1 : 1) * (entry / 2 + 1) * rng.range(3, 9);
  if (percent(30)) base = -rng.range(10, 40);
  word = 0;
  for (int i = 0; i < 4; i++) word |= (sb.saturate(base + rng.range(-6, 6)) & 255) << (8 * i);
  return word;
endfunction

// idle configuration of a wave: every field drawn, some out of range to test the clamps
task automatic stress_configure(bit soft_heavy);
  int unsigned value;
  int hard_limit;
  int soft_low;
  int soft_high;
  int entries;
  int address;
  int picks[$];
  configure(RegIrqEnable, int'(rng.below(128)) | (percent(30) ? 32'hFFFF_FF00 : 0));
  configure(RegMsConfig, rng.below(4));
  hard_limit = percent(5) ? (percent(50) ? 0 : 63) : rng.range(2, 5);
  soft_low = soft_heavy ? 6 : 3;
  soft_high = soft_heavy ? 12 : 8;
  value = hard_limit | (rng.range(soft_low, soft_high) << 8);
  value |= (percent(5) ? 63 : rng.range(soft_low, soft_high)) << 16;
  configure(RegIterLimits, value | (percent(30) ? 32'hC0C0_C0C0 : 0));
  value = 0;
  for (int p = 0; p < PageTypeCount; p++) begin
    if (soft_heavy) entries = rng.range(0, 2);
    else entries = percent(10) ? rng.range(9, 15) : rng.range(0, 6);
    value |= entries << (4 * p);
  end
  configure(RegRetryEntries, value);
  configure(RegSoftSteps, rng.range(1, 8) | (rng.range(1, 6) << 8));
  picks = '{0, 1, 2, 3, 4, 5, 7, 9, 15};
  value = picks[rng.below(picks.size())] | (rng.range(2, 10) << 8);
  picks = '{0, 8, 32, 200};
  value |= picks[rng.below(picks.size())] << 16;
  configure(RegSweepConfig, value);
  configure(RegBfConfig, rng.below(16));
  picks = '{'h100, 'h100, 'h40, 'h300};
  configure(RegErasedThreshold, picks[rng.below(picks.size())]);

  // table words of a few page types and wordline groups, with junk in the unused nibbles
  for (int i = 0; i < 2; i++) begin
    int page_type;
    page_type = int'(rng.below(PageTypeCount));
    for (int e = 0; e < 8; e++) configure(RegRetryTable + 4 * (8 * page_type + e), retry_word(e));
  end
  for (int i = 0; i < 6; i++) begin
    int depth;
    depth = int'(rng.below(3));
    address = RegLlrTable +
        4 * (24 * int'(rng.below(PageTypeCount)) + 3 * int'(rng.below(8)) + depth);
    configure(address, llr_word(depth));
  end
  for (int i = 0; i < 4; i++) begin
    address = random_table_address();
    check_register(address, table_value(address));
  end
endtask

task automatic stress_knobs(bit soft_heavy);
  int picks[$];
  picks = '{100, 90, 70, 40, 10};
  out_ready_rate = picks[rng.below(picks.size())];
  picks = '{100, 80, 50};
  cpl_ready_rate = picks[rng.below(picks.size())];
  fcmd_ready_rate = picks[rng.below(picks.size())];
  picks = '{100, 100, 60};
  cmd_rate = picks[rng.below(picks.size())];
  picks = '{0, 10, 30};
  fdata_gap_rate = picks[rng.below(picks.size())];
  read_time = rng.range(20, 1500);
  read_jitter = rng.range(0, 1000);
  fault_rate = rng.range(0, 5);
  short_rate = rng.range(0, 3);
  long_rate = rng.range(0, 3);
  wrong_page_rate = rng.range(0, 3);
  picks = soft_heavy ? '{4, 8, 12} : '{8, 16, 24, 32, 32};
  stress_concurrency = picks[rng.below(picks.size())];
  stress_issue_permille = rng.range(2, 30);
  picks = '{10, 25, 40};
  stress_cancel_rate = picks[rng.below(picks.size())];
  picks = '{10, 25, 60};
  stress_reuse_rate = picks[rng.below(picks.size())];
  stress_bad_permille = rng.range(0, 3);
  stress_apb_gap = rng.range(100, 2000);
  retry_low = soft_heavy ? 8 : 0;
  retry_high = rng.range(soft_heavy ? 12 : 4, soft_heavy ? 40 : 63);
  budget_low = rng.range(40, 300);
  budget_high = percent(50) ? 16'hFFFF : rng.range(300, 3000);
  small_budget_rate = rng.range(0, 12);
endtask

// every read ID is free: 32 reads are issued with their bursts held
task automatic stress_read_ids();
  tvn_tb_request requests[32];
  int unsigned   status;
  hold_bursts = 1;
  for (int tag = 0; tag < 32; tag++) begin
    requests[tag] = clean_request(tag);
    send(requests[tag]);
  end
  for (int waited = 0; waited < 40000 && outstanding.size() < 32; waited++) @(posedge clk);
  expect_that(
      outstanding.size() == 32, $sformatf(
      "32 reads outstanding at once after the wave drained (%0d reached)", outstanding.size()));
  apb_read(RegStatus, status);
  expect_that(status[13:8] == 32 && !status[0], $sformatf(
              "STATUS shows 32 busy tags (0x%08h)", status));
  hold_bursts = 0;
  drain();
  foreach (requests[tag])
    expect_that(requests[tag].status == StatusOk, $sformatf(
                "%s of the read-ID check completes OK", requests[tag].name()));
endtask

// commit, watchdog and cancel rules of the requests of the wave, at the cycle of the first
// data beat
task automatic stress_check_wave();
  tvn_tb_request request;
  tvn_tb_request longest;
  longint fire;
  longint presented;
  longest = null;
  foreach (stress_wave[i]) begin
    request = stress_wave[i];
    if (request.accept_cycle < 0 || request.loose || request.status < 0) continue;
    if (longest == null || request.complete_cycle - request.accept_cycle >
        longest.complete_cycle - longest.accept_cycle)
      longest = request;
    fire = request.accept_cycle + cfg.fire_delay(request.budget_code);
    presented = stress_presented.exists(request.serial) ? stress_presented[request.serial] : -1;
    if (presented >= 0 && request.status != StatusOk)
      sb.error($sformatf(
               "%s presented a data beat in cycle %0d and completed with status %0d",
               request.name(),
               presented,
               request.status
               ));
    if (request.status != StatusOk || presented < 0) continue;
    if (request.tier == TierHard && request.iterations == 0 && request.reads.size() > 0 &&
        request.reads[0].last_cycle >= 0 && (stress_bypass_latency < 0 ||
                                             presented - request.reads[0].last_cycle < stress_bypass_latency))
      stress_bypass_latency = presented - request.reads[0].last_cycle;
    if (presented - fire > stress_fire_to_present_max)
      stress_fire_to_present_max = presented - fire;
    if (fire + FireSlack < presented - CommitLead)
      sb.error($sformatf(
               "%s completed OK although its watchdog fired in cycle %0d, %0d cycles before its first data beat",
               request.name(),
               fire,
               presented - fire
               ));
    if (request.cancel_cycle >= 0 && request.cancel_cycle < presented) begin
      stress_ok_after_cancel++;
      if (presented - request.cancel_cycle > stress_cancel_lead_max)
        stress_cancel_lead_max = presented - request.cancel_cycle;
    end
  end
  if (longest != null)
    $display(
        "tb %s: longest request of the wave %0d cycles, status %0d tier %0d, %0d reads",
        test_name,
        longest.complete_cycle - longest.accept_cycle,
        longest.status,
        longest.tier,
        longest.reads_used
    );
endtask

task automatic stress_check_irq();
  int unsigned status;
  count_e kind;
  apb_read(RegIrqStatus, status);
  for (int e = 0; e < 7; e++) begin
    kind = event_counter(e);
    if (sb.count_low[kind] > 0)
      expect_that(status[e], $sformatf(
                  "IRQ_STATUS bit %0d set after %0d events (0x%02h)", e, sb.count_low[kind], status
                  ));
    if (sb.count_high[kind] == 0)
      expect_that(!status[e], $sformatf("IRQ_STATUS bit %0d clear with no event (0x%02h)", e, status
                  ));
  end
  expect_that(irq == ((status & cfg.irq_enable) != 0), $sformatf(
              "irq %0d with IRQ_STATUS 0x%02h and IRQ_ENABLE 0x%02h", irq, status, cfg.irq_enable));
endtask

// counters, interrupt status and, now and then, the statistics start the next wave at zero
task automatic stress_clear();
  for (int i = 0; i < CountKinds; i++) apb_write(RegCounters + 4 * i, rng.next());
  sb.clear_counts();
  apb_write(RegIrqStatus, 32'h7F);
  check_register(RegIrqStatus, 0);
  expect_that(!irq, "irq falls once every status bit is cleared");
  if (percent(50)) begin
    for (int word = 0; word < StatsWords; word++)
    if (sb.stats_listed(word)) apb_write(RegStats + 4 * word, rng.next());
    sb.clear_stats();
    check_stats();
  end
  for (int i = 0; i < CountKinds; i++) check_register(RegCounters + 4 * i, 0);
endtask

// the faulted and wrong-length bursts of the wave, for a counter that does not match
function automatic void stress_flash_errors();
  tvn_tb_read read;
  foreach (stress_wave[i])
  foreach (stress_wave[i].reads[j]) begin
    read = stress_wave[i].reads[j];
    if (read.last_cycle >= 0 && (read.fault || read.length_delta != 0))
      $display(
          "%s",
          $sformatf(
              {
                "tb %s: %s read %0d tier %0d.%0d ID %0d fault %0d length %0d, burst %0d to %0d%s, ",
                "accepted %0d, cancel %0d, watchdog %0d, status %0d tier %0d reads %0d (%s)"
              },
              test_name,
              stress_wave[i].name(),
              j,
              read.tier,
              read.tier_index,
              read.read_id,
              read.fault,
              read.length_delta,
              read.issue_cycle,
              read.last_cycle,
              read.discarded ? " discarded" : "",
              stress_wave[i].accept_cycle,
              stress_wave[i].cancel_cycle,
              stress_wave[i].accept_cycle + cfg.fire_delay(
                  stress_wave[i].budget_code
              ),
              stress_wave[i].status,
              stress_wave[i].tier,
              stress_wave[i].reads_used,
              sb.history(
                  stress_wave[i]
              )
          )
      );
  end
endfunction

task automatic stress_wave_end();
  int errors;
  bit idle;
  bit exact;
  longint waited;
  int count;
  if (stress_blocker != null)
    foreach (outstanding[i])
      if (outstanding[i].request == stress_blocker) outstanding[i].ready_cycle = cycle;
  drain();
  fault_rate = 0;
  short_rate = 0;
  long_rate = 0;
  wrong_page_rate = 0;
  read_time = 100;
  read_jitter = 0;
  clear_rules();
  wait_status_idle(IdleBound, idle, waited);
  expect_that(idle, $sformatf("STATUS.IDLE within %0d cycles of the wave's end", IdleBound));
  if (!idle) wait_status_idle(40000, idle, waited);
  expect_that(sb.owner.size() == 0, $sformatf(
              "every read ID answered after the wave (%0d still held)", sb.owner.size()));
  stress_check_wave();
  errors = sb.errors;
  check_counters();
  stress_check_irq();
  if (sb.errors > errors) stress_flash_errors();

  // bursts for read IDs that are all free
  exact = sb.counts_exact;
  sb.counts_exact = 1;
  count = rng.range(1, 3);
  for (int i = 0; i < count; i++) unknown_bursts.push_back(int'(rng.below(32)));
  stress_unknown_bursts += count;
  drain();
  check_counters();
  stress_check_irq();
  sb.counts_exact = exact;

  stress_read_ids();
  stress_clear();
  stress_wave.delete();
  stress_waves++;
  $display("tb %s: wave %0d done at cycle %0d, %s", test_name, stress_waves, cycle, sb.summary());
endtask

// a clean request with its read held at the channel keeps the block busy for the wave
task automatic stress_hold_blocker();
  int tag;
  tag = free_tag();
  stress_blocker = clean_request(tag);
  add_rule(stress_blocker, TierHard, 0, HeldReadDelay);
  send(stress_blocker);
  wait_accepted(stress_blocker);
endtask

task automatic stress_wave_run(int count, bit soft_heavy, int resets = 0, bit full = 0);
  bit idle;
  longint waited;
  wait_status_idle(IdleBound, idle, waited);
  stress_configure(soft_heavy);
  stress_knobs(soft_heavy);
  if (full) begin
    stress_concurrency = 32;
    stress_issue_permille = 1000;
    read_time = 2000;
    read_jitter = 1000;
  end
  $display(
      "%s",
      $sformatf(
          {"tb %s: wave %0d, %0d requests, up to %0d in flight, issue %0d per mille, cancel %0d%%, ",
           "reuse %0d%%, bad commands %0d per mille, read time %0d+%0d, ready out/cpl/fcmd ",
           "%0d/%0d/%0d%%, faults %0d/%0d/%0d/%0d%%, retry budget %0d to %0d, %0d resets"},
            test_name, stress_waves + 1, count, stress_concurrency, stress_issue_permille,
            stress_cancel_rate, stress_reuse_rate, stress_bad_permille, read_time, read_jitter,
            out_ready_rate, cpl_ready_rate, fcmd_ready_rate, fault_rate, short_rate, long_rate,
            wrong_page_rate, retry_low, retry_high, resets));
  stress_traffic_done = 0;
  stress_hold_blocker();
  fork
    stress_traffic(count);
    stress_apb_traffic();
    stress_resets_during(resets, count);
  join
endtask

// Reset while traffic runs, then a read command and an APB access waiting as reset ends. The
// channel model is reset with the block and drops every read issued before it, because the
// Interface specification, Reset, requires that of the channel sequencer.
task automatic stress_reset_pulse();
  int dropped;
  tvn_tb_request fresh;
  int unsigned value;
  int unsigned expected;
  bit write;
  bit command;
  int addr;
  int picks[$];
  int length;

  stress_pause = 1;
  while (stress_apb_active) @(posedge clk);
  dropped = outstanding.size() + (burst_active && burst_read != null);
  @(posedge clk);
  rst_n <= 1'b0;
  picks  = '{1, 2, 8, 12};
  length = picks[rng.below(picks.size())];
  $display("tb %s: reset of %0d cycles from cycle %0d, %0d reads at the channel, burst %0s",
           test_name, length, cycle, dropped, burst_active ? "in flight" : "idle");
  wait_cycles(length);
  clear_channel();
  cmd_beats.delete();
  cmd_requests.delete();
  clear_rules();
  plan_request.delete();
  plan_kind.delete();
  plan_at.delete();
  sb.on_reset();
  cfg.reset();
  stress_blocker = null;
  stress_resets++;

  command = percent(60);
  write   = percent(40);
  if (command) begin
    fresh = percent(50) ? clean_request(int'(rng.below(32))) : stress_request(int'(rng.below(32)));
    send(fresh);
    stress_wave.push_back(fresh);
  end
  if (write) begin
    addr  = RegErasedThreshold;
    value = percent(50) ? 32'h80 : 32'h200;
  end else begin
    picks = '{
        RegId,
        RegStatus,
        RegIrqStatus,
        RegErasedThreshold,
        RegIterLimits,
        RegCounters + 4 * CountUnknownId,
        RegStats + 4 * StatsStatus,
        RegRetryTable + 4 * 9,
        RegLlrTable + 4 * 50
    };
    addr = picks[rng.below(picks.size())];
    value = 0;
  end

  @(posedge clk);
  rst_n <= 1'b1;
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= write;
  paddr <= 13'(addr);
  pwdata <= value;
  @(posedge clk);
  expect_that(pready, "PREADY is high in the first cycle after reset");
  penable <= 1'b1;
  @(posedge clk);
  if (command)
    expect_that(fresh.accept_cycle == release_cycle, $sformatf(
                "a read waiting at reset is taken in the first cycle (taken %0d cycles later)",
                fresh.accept_cycle - release_cycle
                ));
  while (!pready) @(posedge clk);
  if (write) begin
    expect_that(pslverr == command, $sformatf(
                "a write of ERASED_THRESHOLD just after reset PSLVERR %0d with%0s a read taken",
                pslverr,
                command ? "" : "out"
                ));
    if (!pslverr) cfg.erased_threshold = value;
  end else begin
    case (addr)
      RegId: expected = 32'h54564E01;
      RegStatus: expected = command ? 32'h100 : 32'h1;
      RegErasedThreshold: expected = 32'h100;
      RegIterLimits: expected = 32'h141410;
      RegRetryTable + 4 * 9: expected = cfg.retry_table[1][1];
      RegLlrTable + 4 * 50: expected = cfg.llr_table[2][0][2];
      default: expected = 0;
    endcase
    expect_that(prdata == expected && !pslverr, $sformatf(
                "0x%03h reads 0x%08h in the first access after reset, expected 0x%08h",
                addr,
                prdata,
                expected
                ));
  end
  psel <= 1'b0;
  penable <= 1'b0;

  stress_pause = 0;
endtask

// A busy request whose soft tier has every read merged, so its decode is running or about to
// start. The scoreboard decides the tier at the last merge, so neither its outcome nor its
// failure is looked at here.
function automatic bit stress_soft_decoding();
  foreach (sb.busy[tag])
  if (!sb.busy[tag].loose && sb.busy[tag].tier_now >= TierSoft2 && sb.busy[tag].merged > 0 &&
      sb.busy[tag].merged == sb.busy[tag].tier_size)
    return 1;
  return 0;
endfunction

task automatic stress_resets_during(int resets, int count);
  int start;
  int target;
  bit aimed;
  start = stress_issued;
  for (int r = 0; r < resets; r++) begin
    target = start + int'(rng.below(count));
    while (stress_issued < target && !stress_traffic_done) @(posedge clk);
    aimed = 0;
    if (percent(stress_soft_reset_rate)) begin
      for (int waited = 0; waited < 60000 && !stress_traffic_done && !aimed; waited++) begin
        @(posedge clk);
        aimed = stress_soft_decoding();
      end
      wait_cycles(rng.range(0, 1200));
    end else wait_cycles(rng.range(0, 3000));
    if (stress_traffic_done) break;
    if (aimed) stress_soft_resets++;
    stress_reset_pulse();
  end
endtask

function automatic void stress_mix(int clean, int erased, int hard, int noisy, int uncorrectable,
                                   int retention_weight, int shifted, int disturb, int soft2,
                                   int soft3, int flat);
  stress_weight = '{
      clean,
      erased,
      hard,
      noisy,
      uncorrectable,
      retention_weight,
      shifted,
      disturb,
      soft2,
      soft3,
      flat
  };
endfunction

function automatic void stress_report();
  $display(
      "tb %s: %0d waves, %0d requests issued, %0d tags reused at their completion, %0d bad commands",
      test_name, stress_waves, stress_issued, stress_reuses, stress_bad_commands);
  $display("tb %s: at most %0d tags busy during traffic and %0d reads at the channel at once",
           test_name, stress_busy_max, max_outstanding);
  $display(
      "tb %s: cancels at once/first read/sweep/soft read/decode/committed/any %0d/%0d/%0d/%0d/%0d/%0d/%0d",
      test_name, stress_plans_sent[CancelAtOnce], stress_plans_sent[CancelFirstRead],
      stress_plans_sent[CancelSweep], stress_plans_sent[CancelSoftRead],
      stress_plans_sent[CancelDecode], stress_plans_sent[CancelCommitted],
      stress_plans_sent[CancelAnyTime]);
  $display(
      "tb %s: %0d APB accesses beside traffic, %0d refused idle writes, %0d resets, %0d unknown-ID bursts",
      test_name, stress_mid_reads, stress_refused_writes, stress_resets, stress_unknown_bursts);
  $display(
      "tb %s: %0d cancels at a completion, %0d resets aimed at a soft decode, %0d faulted or late soft reads planned",
      test_name, stress_plans_sent[CancelCompletion], stress_soft_resets, stress_soft_rules);
  $display(
      "tb %s: %0d OK after a cancel taken before the first beat, at most %0d cycles before it; latest first beat after the watchdog %0d cycles",
      test_name, stress_ok_after_cancel, stress_cancel_lead_max, stress_fire_to_present_max);
endfunction

// +stress_waves and +stress_requests lengthen a run, and +stress_aggressive=1 adds cancels
// at completions, faulted and late soft reads and, in the reset test, soft waves with resets
// aimed at soft decodes
function automatic void stress_options(int waves);
  int value;
  stress_wave_count = waves;
  stress_wave_size  = 0;
  void'($value$plusargs("stress_waves=%d", stress_wave_count));
  void'($value$plusargs("stress_requests=%d", stress_wave_size));
  value = 0;
  void'($value$plusargs("stress_aggressive=%d", value));
  stress_aggressive = value != 0;
  stress_soft_fault_rate = stress_aggressive ? 25 : 0;
  stress_soft_delay_rate = stress_aggressive ? 25 : 0;
  stress_soft_reset_rate = stress_aggressive ? 60 : 0;
  if (stress_aggressive) stress_plan_weight[CancelCompletion] = 4;
endfunction

function automatic int stress_size(int size);
  return stress_wave_size > 0 ? stress_wave_size : size;
endfunction

task automatic test_stress();
  stress_plan_weight = '{2, 2, 1, 1, 4, 2, 2, 0};
  stress_options(4);
  for (int wave = 0; wave < stress_wave_count; wave++) begin
    case (wave % 3)
      0: stress_mix(30, 4, 30, 10, 3, 10, 4, 2, 3, 1, 1);
      1: stress_mix(15, 3, 20, 10, 4, 15, 8, 4, 6, 3, 1);
      default: stress_mix(40, 6, 20, 10, 2, 10, 2, 2, 2, 1, 0);
    endcase
    stress_wave_run(stress_size(wave == 0 ? 31 : 24), 0, 0, wave == 0);
    stress_wave_end();
  end
  stress_report();
endtask

task automatic test_stress_soft();
  stress_plan_weight = '{1, 1, 3, 4, 2, 1, 2, 0};
  stress_options(3);
  for (int wave = 0; wave < stress_wave_count; wave++) begin
    stress_mix(10, 2, 10, 4, 2, 4, 10, 6, 20, 12, 2);
    stress_wave_run(stress_size(10), 1);
    stress_wave_end();
  end
  stress_report();
endtask

task automatic test_stress_reset();
  bit soft_wave;
  stress_plan_weight = '{2, 2, 1, 1, 4, 2, 2, 0};
  stress_options(4);
  for (int wave = 0; wave < stress_wave_count; wave++) begin
    soft_wave = stress_aggressive && wave % 2 == 1;
    if (soft_wave) stress_mix(10, 2, 10, 4, 2, 4, 10, 6, 20, 12, 2);
    else stress_mix(30, 4, 30, 10, 3, 10, 4, 2, 3, 1, 1);
    sb.counts_exact = wave == 0;
    stress_wave_run(stress_size(20), soft_wave, wave == 0 ? 0 : rng.range(1, 2));
    stress_wave_end();
  end
  stress_report();
endtask

// reset as the stress test pulses it, rst_n low for length + 1 sampled edges
task automatic stress_short_reset(int length);
  @(posedge clk);
  rst_n <= 1'b0;
  wait_cycles(length);
  clear_channel();
  cmd_beats.delete();
  cmd_requests.delete();
  clear_rules();
  sb.on_reset();
  cfg.reset();
  @(posedge clk);
  rst_n <= 1'b1;
endtask

// The shortest reset of the stress test at a spread of points after the last soft read of a
// 2-bit soft tier has arrived, every other step with a min-sum hard read beside it. After each
// reset a clean read must complete OK, and a soft read at the end must decode in its tier.
task automatic test_stress_reset_pulse();
  tvn_tb_request request;
  tvn_tb_request hard;
  tvn_tb_request fresh;
  int delays[$];
  delays = '{0, 1, 2, 3, 5, 13, 55, 233, 987};
  foreach (delays[i]) begin
    soft_only_ladder();
    request = soft2_request(1, 1.3e-2, 3);
    send(request);
    wait_soft_merged(request, TierSoft2);
    if (i % 2 == 1) begin
      hard = min_sum_request(2, 1.0e-2);
      send(hard);
    end
    wait_cycles(delays[i]);
    $display("tb %s: reset %0d cycles after the last soft read, %0s, soft request %0s", test_name,
             delays[i], i % 2 == 1 ? "hard read beside it" : "alone",
             request.done ? "done" : "busy");
    stress_short_reset(1);
    fresh = clean_request(3);
    send(fresh);
    wait_done(fresh);
    expect_that(fresh.status == StatusOk, $sformatf(
                "a clean read completes OK after a reset %0d cycles into a soft decode", delays[i]
                ));
    drain();
  end
  soft_only_ladder();
  request = soft2_request(4, Soft2Ber, 3);
  send(request);
  wait_done(request, 400000);
  expect_that(request.status == StatusOk && request.tier == TierSoft2,
              "a soft read decodes in its tier after the resets");
  expect_idle("resets in soft decodes");
endtask
