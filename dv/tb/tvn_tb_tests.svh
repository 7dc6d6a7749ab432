// traffic mix
int mix_clean;
int mix_erased;
real ber_choices[$];
real retention;
int retention_rate;
int retry_low;
int retry_high;
int budget_low;
int budget_high;
int small_budget_rate;
int cancel_permille;
int next_page;
longint max_cycles;

function automatic void default_knobs();
  cmd_rate = 100;
  fcmd_ready_rate = 100;
  out_ready_rate = 100;
  cpl_ready_rate = 100;
  fdata_gap_rate = 0;
  read_time = 100;
  read_jitter = 0;
  fault_rate = 0;
  short_rate = 0;
  short_beats = 0;
  long_rate = 0;
  wrong_page_rate = 0;
  hold_bursts = 0;
  pause_at_beat = -1;
  pause_tier = -1;
  cpl_ready_at = -1;
  mix_clean = 0;
  mix_erased = 0;
  ber_choices = '{1.0e-3};
  retention = 0.0;
  retention_rate = 0;
  retry_low = 8;
  retry_high = 8;
  budget_low = 16'hFFFF;
  budget_high = 16'hFFFF;
  small_budget_rate = 0;
  cancel_permille = 0;
  next_page = 'h1000;
endfunction

function automatic void expect_that(bit condition, string text);
  if (!condition) sb.error({"expected: ", text});
endfunction

function automatic int budget_for_fire(longint delay);
  longint code;
  code = (delay + cfg.guard + 63) / 64 - 1;
  return code < 0 ? 0 : int'(code);
endfunction

function automatic tvn_tb_request make_request(
    int tag, cells_e cells, real raw_ber = 1.0e-3, real shift = 0.0, int retry_budget = 8,
    int budget_code = 16'hFFFF, int page_type = -1, int die = -1, real disturb = 0.0);
  tvn_tb_request request;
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
  request.page = flash.write_page(
      request.die,
      request.page_addr,
      request.cw_index,
      request.page_type,
      cells,
      raw_ber,
      shift,
      disturb,
      int'(rng.next())
  );
  return request;
endfunction

// another read of a page already written, so its cells and outcome repeat
function automatic tvn_tb_request reread(int tag, tvn_tb_request first, int budget_code = 16'hFFFF);
  tvn_tb_request request;
  request = new();
  request.tag = tag;
  request.die = first.die;
  request.page_addr = first.page_addr;
  request.cw_index = first.cw_index;
  request.page_type = first.page_type;
  request.wl_group = first.wl_group;
  request.retry_budget = first.retry_budget;
  request.budget_code = budget_code;
  request.page = first.page;
  return request;
endfunction

function automatic tvn_tb_request random_request(int tag);
  cells_e cells;
  real shift;
  int budget;
  cells = CellsNormal;
  if (percent(mix_clean)) cells = CellsClean;
  else if (percent(mix_erased)) cells = CellsErased;
  shift  = percent(retention_rate) ? retention : 0.0;
  budget = percent(small_budget_rate) ? rng.range(0, 40) : rng.range(budget_low, budget_high);
  return make_request(
      tag,
      cells,
      ber_choices[rng.below(
          ber_choices.size()
      )],
      shift,
      rng.range(
          retry_low, retry_high
      ),
      budget
  );
endfunction

task automatic send(tvn_tb_request request);
  cmd_beats.push_back(request.command());
  cmd_requests.push_back(request);
endtask

task automatic send_beat(bit [127:0] beat);
  cmd_beats.push_back(beat);
  cmd_requests.push_back(null);
endtask

function automatic bit tag_free(int tag);
  if (sb.busy.exists(tag)) return 0;
  foreach (cmd_requests[i]) if (cmd_requests[i] != null && cmd_requests[i].tag == tag) return 0;
  return 1;
endfunction

function automatic int free_tag();
  int tags[$];
  for (int t = 0; t < 32; t++) if (tag_free(t)) tags.push_back(t);
  return tags.size() == 0 ? -1 : tags[rng.below(tags.size())];
endfunction

task automatic wait_cycles(int count);
  repeat (count) @(posedge clk);
endtask

task automatic wait_done(tvn_tb_request request, int limit = 200000);
  int waited;
  waited = 0;
  while (!request.done && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (!request.done)
    sb.error($sformatf("%s did not complete in %0d cycles", request.name(), limit));
endtask

task automatic wait_read_returned(tvn_tb_request request, int index = 0, int limit = 100000);
  int waited;
  waited = 0;
  while (!(request.reads.size() > index && request.reads[index].last_cycle >= 0) &&
           waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= limit) sb.error($sformatf("%s read %0d never returned", request.name(), index));
endtask

task automatic wait_accepted(tvn_tb_request request);
  while (request.accept_cycle < 0) @(posedge clk);
endtask

task automatic run_traffic(int count, int concurrency);
  int issued;
  int tag;
  int tags[$];
  issued = 0;
  while (issued < count) begin
    @(posedge clk);
    if (sb.busy.size() + cmd_beats.size() < concurrency) begin
      tag = free_tag();
      if (tag >= 0) begin
        send(random_request(tag));
        issued++;
      end
    end
    if (cancel_permille > 0 && rng.below(1000) < cancel_permille && sb.busy.size() > 0) begin
      tags.delete();
      foreach (sb.busy[t]) tags.push_back(t);
      send_beat(cancel_command(tags[rng.below(tags.size())]));
    end
  end
endtask

// latest cycle by which every busy request must have presented its completion
function automatic longint busy_deadline();
  longint latest;
  longint deadline;
  latest = cycle;
  foreach (sb.busy[tag]) begin
    deadline = sb.busy[tag].accept_cycle + cfg.budget_cycles(sb.busy[tag].budget_code) +
        (stalls - sb.busy[tag].stall_at_accept);
    if (deadline > latest) latest = deadline;
  end
  return latest;
endfunction

function automatic bit traffic_pending();
  return sb.busy.size() > 0 || cmd_beats.size() > 0 || outstanding.size() > 0 || fcmd_valid ||
      presented_read != null || burst_active || unknown_bursts.size() > 0;
endfunction

// Requests with large budgets can outlast the limit while the min-sum core is saturated, so
// the wait runs on until every busy request is past its cycle budget.
task automatic drain(int limit = 400000);
  int waited;
  out_ready_rate = 100;
  cpl_ready_rate = 100;
  fcmd_ready_rate = 100;
  hold_bursts = 0;
  pause_at_beat = -1;
  pause_tier = -1;
  waited = 0;
  while (traffic_pending() && (waited < limit || cycle <= busy_deadline())) begin
    @(posedge clk);
    waited++;
  end
  if (traffic_pending())
    sb.error($sformatf(
             {
               "traffic did not drain: %0d busy tags, %0d reads at the channel, burst %0d at beat ",
               "%0d of ID %0d, fdata_tready %0d, fcmd_valid %0d, out_tvalid %0d, cpl_tvalid %0d"
             },
             sb.busy.size(),
             outstanding.size(),
             burst_active,
             burst_beat,
             burst_id,
             fdata_tready,
             fcmd_valid,
             out_tvalid,
             cpl_tvalid
             ));
  wait_cycles(20);
endtask

// wait states of an access, two on a table or statistics read
function automatic int apb_waits(bit write, int addr);
  int word;
  word = addr & 'h1FFC;
  if (write) return 0;
  if ((word >= RegRetryTable && word <= 'h2DC) || (word >= RegLlrTable && word <= 'h69C) ||
      (word >= RegStats && word <= 'h9FC) || (word >= RegStripeMember && word <= 'h17FC))
    return 2;
  return 0;
endfunction

task automatic apb_access(bit write, int addr, int unsigned data, output int unsigned read_data,
                          output bit slave_error);
  int waited;
  @(posedge clk);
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
    waited++;
  end while (!pready && waited < 1000);
  if (!pready) sb.error($sformatf("APB access to 0x%03h never completed", addr));
  else if (rst_n && waited - 1 != apb_waits(write, addr))
    sb.error($sformatf(
             "APB %0s of 0x%03h held PREADY low %0d cycles, expected %0d",
             write ? "write" : "read",
             addr,
             waited - 1,
             apb_waits(write, addr)
             ));
  read_data   = prdata;
  slave_error = pslverr;
  psel <= 1'b0;
  penable <= 1'b0;
endtask

task automatic apb_write(int addr, int unsigned data, bit expect_error = 0);
  int unsigned unused;
  bit slave_error;
  apb_access(1, addr, data, unused, slave_error);
  if (slave_error != expect_error)
    sb.error($sformatf(
             "APB write 0x%08h to 0x%03h PSLVERR %0d, expected %0d",
             data,
             addr,
             slave_error,
             expect_error
             ));
endtask

task automatic apb_read(int addr, output int unsigned data, input bit expect_error = 0);
  bit slave_error;
  apb_access(0, addr, 0, data, slave_error);
  if (slave_error != expect_error)
    sb.error($sformatf(
             "APB read of 0x%03h PSLVERR %0d, expected %0d", addr, slave_error, expect_error));
endtask

// cycles of the access phase with PREADY low
task automatic apb_waits_measure(bit write, int addr, output int waits);
  @(posedge clk);
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= write;
  paddr <= 13'(addr);
  pwdata <= 0;
  @(posedge clk);
  penable <= 1'b1;
  waits = -1;
  do begin
    @(posedge clk);
    waits++;
  end while (!pready && waits < 1000);
  psel <= 1'b0;
  penable <= 1'b0;
endtask

task automatic check_register(int addr, int unsigned expected, int unsigned mask = '1);
  int unsigned value;
  apb_read(addr, value);
  if ((value & mask) != (expected & mask))
    sb.error($sformatf("register 0x%03h reads 0x%08h, expected 0x%08h", addr, value, expected));
endtask

// configuration writes go to the block and its shadow together
task automatic configure(int addr, int unsigned value);
  apb_write(addr, value);
  case (addr)
    RegErasedThreshold: cfg.erased_threshold = value & 32'hFFFF;
    RegMsConfig: cfg.ms_config = value & 32'h3;
    RegIterLimits: cfg.iter_limits = value & 32'h3F3F3F;
    RegRetryEntries: cfg.retry_entries = value & 32'hFFF_FFFF;
    RegIrqEnable: cfg.irq_enable = value & 32'h3FF;
    RegSoftSteps: cfg.soft_steps = value & 32'hF0F;
    RegSweepConfig: cfg.sweep_config = value & 32'hFFFF_0F0F;
    RegBfConfig: cfg.bf_config = value & 32'hF;
    default: begin
      if (addr >= RegRetryTable && addr < RegRetryTable + 4 * 56)
        cfg.retry_table[(addr-RegRetryTable)/32][((addr-RegRetryTable)/4)%8] = value;
      if (addr >= RegLlrTable && addr < RegLlrTable + 4 * 168)
        cfg.llr_table[(addr-RegLlrTable)/96][((addr-RegLlrTable)/12)%8][((addr-RegLlrTable)/4)%3]
              = value;
    end
  endcase
endtask

task automatic check_counters();
  int unsigned value;
  for (int i = 0; i < CountKinds; i++) begin
    apb_read(RegCounters + 4 * i, value);
    sb.check_count(count_e'(i), int'(value));
  end
  for (int i = 0; i < RebuildCountKinds; i++) begin
    apb_read(RegRebuildCounters + 4 * i, value);
    sb.check_rebuild_count(rebuild_count_e'(i), int'(value));
  end
  check_stats();
endtask

// the whole statistics window, listed or not
task automatic check_stats();
  int unsigned value;
  for (int word = 0; word < StatsWords; word++) begin
    apb_read(RegStats + 4 * word, value);
    sb.check_stats_word(word, value);
  end
endtask

task automatic reset_dut(int cycles = 8);
  @(posedge clk);
  rst_n <= 1'b0;
  wait_cycles(cycles);
  clear_channel();
  cmd_beats.delete();
  cmd_requests.delete();
  sb.on_reset();
  cfg.reset();
  @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
endtask

// IDLE may follow the last completion and burst by up to IdleBound cycles, because a decode
// of a cancelled or timed-out request runs on to its next iteration boundary
task automatic finish();
  int unsigned status;
  count_e kind;
  bit idle;
  longint waited;
  drain();
  sb.final_check();
  wait_status_idle(IdleBound, idle, waited);
  if (!idle) begin
    apb_read(RegStatus, status);
    sb.error($sformatf("STATUS 0x%08h %0d cycles after drain, expected idle with no busy tag",
                       status, waited));
  end else $display("tb %s: idle %0d cycles after the drain", test_name, waited);
  apb_read(RegRebuildStatus, status);
  expect_that(status == 0, $sformatf("REBUILD_STATUS 0x%0h once idle, expected no slot in use",
                                     status));
  check_counters();
  $display("tb %s: Z=%0d seed=%0d cycles=%0d", test_name, Z, seed, cycle);
  for (int i = 0; i < CountKinds; i++) begin
    kind = count_e'(i);
    if (sb.count_high[i] > 0)
      $display(
          "tb %s: %s expected %0d to %0d", test_name, kind.name(), sb.count_low[i], sb.count_high[i]
      );
  end
  $display("tb %s: %s", test_name, sb.summary());
  $display("tb %s: checked completions, output data, ladder reads, offsets, budgets, counters",
           test_name);
  if (sb.errors == 0) begin
    $display("tb %s: PASS", test_name);
    $finish;
  end else begin
    $display("tb %s: FAIL (%0d errors)", test_name, sb.errors);
    $fatal(1, "tb %s failed", test_name);
  end
endtask

task automatic test_clean();
  mix_clean = 100;
  out_ready_rate = 70;
  cpl_ready_rate = 80;
  fdata_gap_rate = 10;
  read_jitter = 200;
  run_traffic(48, 16);
  drain();
  expect_that(sb.completions[StatusOk] == 48 && sb.tier_ok[0] == 48,
              "every clean page completes OK at tier 0");
  expect_that(sb.max_iterations == 0, "clean pages bypass decoding");
endtask

// an erased page whose first read level has been crossed by the given number of cells
function automatic void program_zeros(tvn_tb_page page, int count);
  int levels[$];
  int placed;
  int index;
  levels = page_levels(page.page_type);
  placed = 0;
  while (placed < count) begin
    index = int'(rng.below(page.threshold.size()));
    if (page.threshold[index] != flash.state_mean(0, page)) continue;
    page.threshold[index] = flash.level_position(levels[0]) + flash.spacing / 2.0;
    placed++;
  end
endfunction

task automatic test_erased();
  int unsigned thresholds[3] = '{32'h100, 0, 32'h2A};
  tvn_tb_request request;
  mix_erased  = 100;
  read_jitter = 100;
  run_traffic(24, 12);
  drain();
  expect_that(sb.completions[StatusErased] == 24, "every erased page completes as erased");

  // zero counts at the threshold and one above it
  foreach (thresholds[t]) begin
    if (thresholds[t] != cfg.erased_threshold) configure(RegErasedThreshold, thresholds[t]);
    for (int extra = 0; extra < 2; extra++) begin
      request = make_request(free_tag(), CellsErased, 1.0e-3, 0.0, 0);
      program_zeros(request.page, int'(thresholds[t]) + extra);
      send(request);
      wait_done(request);
      expect_that(request.status == (extra == 0 ? StatusErased : StatusUncorrectable), $sformatf(
                  "a page with %0d zero bits and ERASED_THRESHOLD %0d completes with status %0d (status %0d)",
                  thresholds[t] + extra, thresholds[t], extra == 0 ? StatusErased :
                  StatusUncorrectable, request.status));
    end
  end
endtask

task automatic test_hard();
  real choices[3] = '{3.0e-4, 1.0e-3, 3.0e-3};
  out_ready_rate = 80;
  cpl_ready_rate = 90;
  fdata_gap_rate = 5;
  read_jitter = 300;
  retry_low = 0;
  retry_high = 2;
  foreach (choices[i]) begin
    ber_choices = '{choices[i]};
    run_traffic(16, 8);
    drain();
    $display("tb hard: raw BER %0.1e requested, %s", choices[i], sb.summary());
  end
  expect_that(sb.completions[StatusOk] > 24, "most hard reads decode");
endtask

task automatic test_retry();
  retention = 24.0;
  retention_rate = 100;
  read_jitter = 100;
  run_traffic(16, 8);
  drain();
  expect_that(sb.tier_ok[1] > 0, "some shifted pages recover in table retry");
endtask

task automatic test_uncorrectable();
  ber_choices = '{3.0e-2};
  retry_low   = 0;
  retry_high  = 8;
  read_jitter = 100;
  run_traffic(12, 6);
  drain();
  expect_that(sb.completions[StatusUncorrectable] > 0, "noisy pages are reported uncorrectable");
endtask

task automatic test_budget_zero();
  retention = 24.0;
  retention_rate = 100;
  retry_low = 0;
  retry_high = 0;
  run_traffic(12, 6);
  drain();
  expect_that(sb.completions[StatusUncorrectable] > 0, "shifted pages fail with no retries");
  foreach (sb.all[i])
    expect_that(sb.all[i].reads_used == 1, $sformatf("%s used one read", sb.all[i].name()));
endtask

// after a directed stage the block must drain back to idle
task automatic expect_idle(string stage, tvn_tb_request request = null);
  int unsigned status;
  longint drained;
  drain();
  drained = cycle;
  apb_read(RegStatus, status);
  while (!(status[0] == 1'b1 && status[13:8] == 0) && cycle - drained < IdleBound) begin
    apb_read(RegStatus, status);
  end
  expect_that(status[0] == 1'b1 && status[13:8] == 0, $sformatf(
              "idle after %s (STATUS 0x%08h%s)",
              stage,
              status,
              request == null ? "" : {", ", sb.history(
                  request
              )}
              ));
endtask

task automatic sweep_report(string what, int offset, tvn_tb_request request);
  $display("tb %s: offset %0d status %0d beats %0d, completion %0d cycles after acceptance", what,
           offset, request.status, request.beats, request.complete_cycle - request.accept_cycle);
endtask

task automatic test_cancel();
  tvn_tb_request first;
  tvn_tb_request second;
  longint latency;
  longint target;
  int ok;
  int cancelled;

  // before its read issues
  fcmd_ready_rate = 0;
  first = make_request(1, CellsClean);
  send(first);
  wait_cycles(40);
  send_beat(cancel_command(1));
  wait_done(first);
  expect_that(first.status == StatusCancelled, "cancel before the read completes as cancelled");
  fcmd_ready_rate = 100;
  expect_idle("a cancel before the read", first);

  // mid-burst
  pause_at_beat = BurstBeats / 2;
  first = make_request(2, CellsClean);
  send(first);
  for (
      int waited = 0;
      waited < 20000 && !(burst_paused && burst_read != null && burst_read.request == first);
      waited++
  )
    @(posedge clk);
  expect_that(burst_paused, "the read of the mid-burst case is paused at its middle beat");
  send_beat(cancel_command(2));
  wait_done(first);
  pause_at_beat = -1;
  expect_that(first.status == StatusCancelled, "cancel mid-burst completes as cancelled");
  expect_idle("a cancel mid-burst", first);

  // in the decoder
  first = make_request(3, CellsNormal, 3.0e-3);
  send(first);
  wait_read_returned(first);
  wait_cycles(4);
  send_beat(cancel_command(3));
  wait_done(first);
  expect_that(first.status == StatusCancelled, "cancel during decode completes as cancelled");
  expect_idle("a cancel during decode", first);

  // waiting for the output port
  out_ready_rate = 0;
  first = make_request(4, CellsClean);
  second = make_request(5, CellsClean);
  send(first);
  while (!out_tvalid) @(posedge clk);
  send(second);
  wait_read_returned(second);
  wait_cycles(300);
  send_beat(cancel_command(5));
  wait_done(second);
  out_ready_rate = 100;
  wait_done(first);
  expect_that(first.status == StatusOk && second.status == StatusCancelled,
              "a request waiting for the port is cancelled, the streaming one is not");
  expect_idle("a cancel waiting for the port");

  // commit cycle, found from an undisturbed clean read
  first = make_request(6, CellsClean);
  send(first);
  wait_done(first);
  latency = first.first_beat_cycle - first.reads[0].last_cycle;
  $display("tb cancel: last flash beat to first output beat %0d cycles", latency);
  ok = 0;
  cancelled = 0;
  for (int offset = -8; offset <= 4; offset++) begin
    first = make_request(7, CellsClean);
    send(first);
    wait_read_returned(first);
    target = first.reads[0].last_cycle + latency + offset - 1;
    while (cycle < target) @(posedge clk);
    send_beat(cancel_command(7));
    wait_done(first);
    sweep_report("cancel", offset, first);
    if (first.status == StatusOk) ok++;
    if (first.status == StatusCancelled) cancelled++;
    wait_cycles(50);
  end
  expect_that(ok > 0 && cancelled > 0, "the cancel sweep straddles the commit");
endtask

task automatic test_timeout();
  tvn_tb_request first;
  tvn_tb_request second;
  longint to_last;
  longint to_beat;
  int code;
  int ok;
  int timed_out;
  int slide;
  int cancelled;

  // calibrate on clean reads
  repeat (2) begin
    first = make_request(0, CellsClean);
    send(first);
    wait_done(first);
  end
  to_last = first.reads[0].last_cycle - first.accept_cycle;
  to_beat = first.first_beat_cycle - first.accept_cycle;
  $display("tb timeout: acceptance to last flash beat %0d, to first output beat %0d", to_last,
           to_beat);

  // before its read issues
  fcmd_ready_rate = 0;
  first = make_request(1, CellsClean, 1.0e-3, 0.0, 8, budget_for_fire(60));
  send(first);
  wait_done(first);
  expect_that(first.status == StatusTimeout, "timeout before the read");
  fcmd_ready_rate = 100;
  expect_idle("a timeout before the read", first);

  // mid-burst
  pause_at_beat = BurstBeats / 2;
  first = make_request(2, CellsClean, 1.0e-3, 0.0, 8, budget_for_fire(to_last + 100));
  send(first);
  wait_done(first);
  pause_at_beat = -1;
  expect_that(first.status == StatusTimeout, "timeout mid-burst");
  expect_idle("a timeout mid-burst", first);

  // in the decoder
  first = make_request(3, CellsNormal, 3.0e-3, 0.0, 0, budget_for_fire(to_last + 40));
  send(first);
  wait_done(first);
  expect_that(first.status == StatusTimeout, "timeout during decode");
  expect_idle("a timeout during decode", first);

  // waiting for the output port
  out_ready_rate = 0;
  first = make_request(4, CellsClean);
  send(first);
  while (!out_tvalid) @(posedge clk);
  second = make_request(5, CellsClean, 1.0e-3, 0.0, 8, budget_for_fire(to_beat + 200));
  send(second);
  wait_done(second);
  out_ready_rate = 100;
  wait_done(first);
  expect_that(first.status == StatusOk && second.status == StatusTimeout,
              "a request waiting for the port times out, the streaming one does not");
  expect_idle("a timeout waiting for the port");

  // watchdog against commit, sliding the read time under a fixed budget until the first beat
  // lands on the fire cycle
  code  = budget_for_fire(to_beat + 64);
  slide = 100 + int'(cfg.fire_delay(code) - to_beat);
  for (int attempt = 0; attempt < 8; attempt++) begin
    read_time = slide;
    first = make_request(6, CellsClean, 1.0e-3, 0.0, 8, code);
    send(first);
    wait_done(first);
    if (first.status == StatusOk) begin
      slide -= int'(first.first_beat_cycle - first.accept_cycle - cfg.fire_delay(code));
      break;
    end
    slide -= 100;
    wait_cycles(50);
  end
  ok = 0;
  timed_out = 0;
  for (int offset = -4; offset <= 28; offset += 2) begin
    read_time = slide + offset;
    first = make_request(6, CellsClean, 1.0e-3, 0.0, 8, code);
    send(first);
    wait_done(first);
    sweep_report("timeout", offset, first);
    if (first.status == StatusOk) ok++;
    if (first.status == StatusTimeout) timed_out++;
    wait_cycles(50);
  end
  read_time = 100;
  expect_that(ok > 0 && timed_out > 0, "the timeout sweep straddles the commit");
  expect_idle("the timeout sweep");

  // watchdog against cancel
  fcmd_ready_rate = 0;
  timed_out = 0;
  cancelled = 0;
  for (int offset = -3; offset <= 3; offset++) begin
    first = make_request(7, CellsClean, 1.0e-3, 0.0, 8, budget_for_fire(100));
    send(first);
    wait_accepted(first);
    while (cycle < first.accept_cycle + cfg.fire_delay(
        first.budget_code
    ) + offset - 1)
    @(posedge clk);
    send_beat(cancel_command(7));
    wait_done(first);
    sweep_report("timeout against cancel", offset, first);
    if (first.status == StatusTimeout) timed_out++;
    if (first.status == StatusCancelled) cancelled++;
    wait_cycles(20);
  end
  fcmd_ready_rate = 100;
  expect_that(timed_out > 0 && cancelled > 0, "the cancel sweep straddles the watchdog");
endtask

task automatic test_tag_reuse();
  tvn_tb_request old_requests[$];
  tvn_tb_request new_requests[$];
  tvn_tb_request request;

  read_time   = 3000;
  read_jitter = 500;
  for (int tag = 0; tag < 8; tag++) begin
    request = make_request(tag, CellsClean);
    old_requests.push_back(request);
    send(request);
  end
  for (int tag = 8; tag < 16; tag++) begin
    request = make_request(tag, CellsClean, 1.0e-3, 0.0, 8, budget_for_fire(200));
    old_requests.push_back(request);
    send(request);
  end
  foreach (old_requests[i]) while (old_requests[i].reads.size() == 0) @(posedge clk);
  for (int tag = 0; tag < 8; tag++) send_beat(cancel_command(tag));
  foreach (old_requests[i]) begin
    wait_done(old_requests[i]);
    request = make_request(old_requests[i].tag, CellsNormal, 1.0e-3);
    new_requests.push_back(request);
    send(request);
  end
  read_time = 100;
  foreach (new_requests[i]) wait_done(new_requests[i], 400000);
  for (int i = 0; i < 8; i++)
    expect_that(old_requests[i].status == StatusCancelled, "first requests are cancelled");
  for (int i = 8; i < 16; i++)
    expect_that(old_requests[i].status == StatusTimeout, "second requests time out");
  foreach (new_requests[i])
    expect_that(new_requests[i].status == StatusOk, $sformatf(
                "%s on a reused tag completes OK", new_requests[i].name()));
endtask

task automatic test_flash_errors();
  int unsigned status;
  mix_clean = 40;
  fault_rate = 10;
  short_rate = 8;
  long_rate = 8;
  wrong_page_rate = 8;
  read_jitter = 400;
  fdata_gap_rate = 10;
  configure(RegIrqEnable, 32'h7F);
  run_traffic(48, 12);
  drain();
  fault_rate = 0;
  short_rate = 0;
  long_rate = 0;
  wrong_page_rate = 0;
  unknown_bursts = '{3, 17, 30};
  drain();

  // one of each error on consecutive reads of single requests
  mix_clean = 100;
  forced_errors = '{1, 2, 3, 4, 1, 2, 3, 4};
  run_traffic(8, 1);
  drain();
  apb_read(RegIrqStatus, status);
  for (int i = 2; i <= 5; i++)
    if (sb.count_low[i+1] > 0) expect_that(status[i], $sformatf("IRQ_STATUS bit %0d set", i));
  expect_that(irq == (status[6:0] != 0), "irq follows the enabled status");
  expect_that(
      sb.count_low[CountBadLength] > 0 && sb.count_low[CountReadFault] > 0 &&
                sb.count_low[CountMiscorrection] > 0,
      "every flash error case was injected");
endtask

task automatic test_bad_commands();
  tvn_tb_request request;
  tvn_tb_request duplicate;
  tvn_tb_request bad_type;
  bit [127:0] beat;
  int unsigned status;
  bit [7:0] unknown[4] = '{8'h00, 8'h03, 8'h80, 8'hFF};

  configure(RegIrqEnable, 32'h7F);
  read_time = 1500;
  request   = make_request(3, CellsClean);
  send(request);
  wait_accepted(request);
  duplicate = make_request(3, CellsClean);
  send(duplicate);
  foreach (unknown[i]) begin
    beat = cancel_command(4);
    beat[7:0] = unknown[i];
    send_beat(beat);
  end
  bad_type = make_request(6, CellsClean, 1.0e-3, 0.0, 8, 16'hFFFF, 0);
  beat = bad_type.command();
  beat[26:24] = 3'd7;
  send_beat(beat);
  send_beat(cancel_command(9));
  wait_cycles(40);
  expect_that(irq, "irq is high after a busy-tag and an unknown opcode");
  apb_read(RegIrqStatus, status);
  expect_that(status[1:0] == 2'b11, "IRQ_STATUS events 0 and 1 set");
  apb_write(RegIrqStatus, 32'h3);
  apb_read(RegIrqStatus, status);
  expect_that(status[1:0] == 2'b00, "IRQ_STATUS bits clear on write one");
  wait_done(request);
  expect_that(request.status == StatusOk, "the request in flight is not affected");
  expect_that(!duplicate.done && duplicate.accept_cycle < 0, "the busy-tag read is dropped");
endtask

task automatic test_budget_edges();
  tvn_tb_request request;
  int codes[4];
  int at_guard;
  at_guard = cfg.guard / 64 - 1;
  codes = '{0, at_guard, at_guard + 1, 16'hFFFF};
  foreach (codes[i]) begin
    request = make_request(i, CellsClean, 1.0e-3, 0.0, 8, codes[i]);
    send(request);
    wait_done(request);
    $display("tb budget: code %0d budget %0d guard %0d status %0d after %0d cycles", codes[i],
             cfg.budget_cycles(codes[i]), cfg.guard, request.status,
             request.complete_cycle - request.accept_cycle);
    if (i < 3) expect_that(request.status == StatusTimeout, "short budgets time out");
    else expect_that(request.status == StatusOk, "the largest budget completes OK");
    wait_cycles(300);
  end
endtask

task automatic test_reset();
  tvn_tb_request requests[$];
  tvn_tb_read stale[$];
  tvn_tb_request fresh;
  int unsigned value;

  configure(RegErasedThreshold, 32'h40);
  sb.counts_exact = 0;
  read_time = 4000;
  for (int tag = 0; tag < 32; tag++) begin
    requests.push_back(make_request(tag, CellsNormal, 1.0e-3));
    send(requests[$]);
  end
  for (int waited = 0; waited < 20000 && outstanding.size() < 32; waited++) @(posedge clk);
  expect_that(outstanding.size() == 32, $sformatf(
              "32 reads outstanding before reset (%0d reached)", outstanding.size()));
  foreach (outstanding[i]) outstanding[i].ready_cycle = cycle;
  wait_cycles(BurstBeats / 2 + 2);
  expect_that(burst_active, "a burst is in flight when reset asserts");
  stale = outstanding;
  $display("tb reset: %0d reads outstanding and a burst in flight at reset", stale.size() + 1);

  @(posedge clk);
  rst_n <= 1'b0;
  wait_cycles(10);
  clear_channel();
  cmd_beats.delete();
  cmd_requests.delete();
  sb.on_reset();
  cfg.reset();

  // a read and an APB access wait on the ports as reset ends
  fresh = make_request(5, CellsClean);
  send(fresh);
  @(posedge clk);
  rst_n <= 1'b1;
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= 1'b0;
  paddr <= 13'(RegId);
  @(posedge clk);
  expect_that(pready, "PREADY is high in the first cycle after reset");
  penable <= 1'b1;
  @(posedge clk);
  expect_that(fresh.accept_cycle == release_cycle, $sformatf(
              "a command waiting at reset is taken in the first cycle (taken in cycle %0d)",
              fresh.accept_cycle - release_cycle + 1
              ));
  while (!pready) @(posedge clk);
  expect_that(prdata == 32'h54564E01, "ID reads back in the first access after reset");
  psel <= 1'b0;
  penable <= 1'b0;

  // stale bursts come back although the sequencer should have been flushed
  read_time = 100;
  for (int i = 0; i < 4; i++) begin
    stale[i].ready_cycle = cycle + 300 + 40 * i;
    outstanding.push_back(stale[i]);
  end
  check_register(RegErasedThreshold, 32'h100);
  check_register(RegIrqStatus, 0);
  wait_done(fresh);
  expect_that(fresh.status == StatusOk, "the first request after reset completes OK");
  for (int i = 0; i < 4; i++) begin
    fresh = make_request(i + 8, CellsClean);
    send(fresh);
  end
  drain();
  apb_read(RegStatus, value);
  expect_that(value[0], "STATUS.IDLE after traffic following reset");
endtask

// an idle register written in the access cycle in which a read command is taken
task automatic test_idle_write();
  bit met;
  met = 0;
  for (int delay = 0; delay < 6 && !met; delay++) begin
    tvn_tb_request request;
    realtime write_time;
    realtime command_time;
    int unsigned unused;
    bit slave_error;
    request = make_request(free_tag(), CellsClean, 0.0);
    write_time = -1;
    command_time = -1;
    fork
      apb_access(1, RegErasedThreshold, 32'hFFFF, unused, slave_error);
      begin
        repeat (delay) @(posedge clk);
        send(request);
      end
      begin
        do @(posedge clk); while (!(psel && penable && pwrite && pready));
        write_time = $realtime;
      end
      begin
        do @(posedge clk); while (!(cmd_tvalid && cmd_tready));
        command_time = $realtime;
      end
    join
    if (!slave_error) cfg.erased_threshold = 32'hFFFF;
    drain();
    if (write_time == command_time) begin
      met = 1;
      expect_that(!slave_error, "an idle register write in the cycle a read is taken is accepted");
      expect_that(request.status == StatusErased,
                  "a read taken in the cycle of an ERASED_THRESHOLD write uses the new value");
    end else begin
      expect_that(slave_error == (command_time < write_time),
                  "an idle register write after a read is taken ends in PSLVERR");
    end
    configure(RegErasedThreshold, 32'h100);
  end
  expect_that(met, "a read command is taken in the access cycle of an idle register write");
endtask

task automatic test_registers();
  int unsigned value;
  int unsigned build;
  tvn_tb_request request;
  int unmapped[10] = '{'h018, 'h03C, 'h088, 'h0BC, 'h100, 'h2E0, 'h6A0, 'hFFC, 'h1800, 'h1FFC};
  int waits;

  build = {16'(Z), 13'd0, EnableStats, EnableTracker, EnableBitFlip};
  check_register(RegId, 32'h54564E01);
  check_register(RegBuild, build);
  check_register(RegStatus, 32'h1);
  check_register(RegIrqStatus, 0);
  check_register(RegIrqEnable, 0);
  check_register(RegErasedThreshold, 32'h100);
  check_register(RegMsConfig, 32'h3);
  check_register(RegIterLimits, 32'h141410);
  check_register(RegRetryEntries, 32'h4444444);
  check_register(RegSoftSteps, 32'h404);
  check_register(RegSweepConfig, 32'h200409);
  check_register(RegBfConfig, 32'h8);
  check_register(RegWriteStatus, 32'h1);
  check_register(RegWriteSentCount, 0);
  check_register(RegWriteLengthCount, 0);
  check_register(RegRebuildConfig, 32'h400);
  check_register(RegRebuildPageBits, 0);
  check_register(RegRebuildStatus, 0);
  for (int i = 0; i < RebuildCountKinds; i++) check_register(RegRebuildCounters + 4 * i, 0);
  for (int d = 0; d < StripeCount; d++) check_register(RegStripeMembers + 4 * d, 0);
  for (int i = 0; i < CountKinds; i++) check_register(RegCounters + 4 * i, 0);
  check_stats();
  for (int p = 0; p < PageTypeCount; p++)
    for (int e = 0; e < 8; e++)
      check_register(RegRetryTable + 4 * (8 * p + e), cfg.retry_table[p][e]);
  for (int p = 0; p < PageTypeCount; p++)
    for (int w = 0; w < 8; w += 7)
      for (int d = 0; d < 3; d++)
        check_register(RegLlrTable + 4 * (24 * p + 3 * w + d), cfg.llr_table[p][w][d]);

  // writable fields and unlisted bits
  apb_write(RegErasedThreshold, '1);
  check_register(RegErasedThreshold, 32'hFFFF);
  apb_write(RegMsConfig, '1);
  check_register(RegMsConfig, 32'h3);
  apb_write(RegIterLimits, '1);
  check_register(RegIterLimits, 32'h3F3F3F);
  apb_write(RegRetryEntries, '1);
  check_register(RegRetryEntries, 32'hFFFFFFF);
  apb_write(RegIrqEnable, '1);
  check_register(RegIrqEnable, 32'h3FF);
  apb_write(RegRebuildConfig, '1);
  check_register(RegRebuildConfig, 32'hF01);
  apb_write(RegRebuildConfig, 32'h400);
  apb_write(RegRebuildPageBits, '1);
  check_register(RegRebuildPageBits, 32'h1F);
  apb_write(RegRebuildStatus, '1);
  check_register(RegRebuildStatus, 0);
  apb_write(RegRebuildCounters + 4 * CountStripeMismatch, '1);
  check_register(RegRebuildCounters + 4 * CountStripeMismatch, 0);
  check_register(RegStripeMembers + 4 * 9, {24'd1, 8'h00});
  apb_write(RegStripeMembers + 4 * 3, '1);
  check_register(RegStripeMembers + 4 * 3, {24'd2, 8'h3F});
  apb_write(RegStripeMember + 'h80 * 3 + 4 * 31, '1);
  check_register(RegStripeMember + 'h80 * 3 + 4 * 31, 32'h1FFF_FFFF);
  check_register(RegStripeMembers + 4 * 3, {24'd3, 8'h3F});
  apb_write(RegStripeMember + 'h80 * 15, 32'hA5A5_A5A5);
  check_register(RegStripeMember + 'h80 * 15, 32'h05A5_A5A5);
  check_register(RegStripeMembers + 4 * 15, {24'd2, 8'h00});
  check_register(RegStripeMembers + 4 * 3, {24'd3, 8'h3F});
  apb_write(RegSoftSteps, '1);
  check_register(RegSoftSteps, 32'hF0F);
  apb_write(RegSweepConfig, '1);
  check_register(RegSweepConfig, 32'hFFFF0F0F);
  apb_write(RegBfConfig, '1);
  check_register(RegBfConfig, 32'hF);
  apb_write(RegStats + 4 * 5, '1);
  check_register(RegStats + 4 * 5, 0);
  apb_write(RegRetryTable + 4 * 13, 32'hA5C3_0F81);
  check_register(RegRetryTable + 4 * 13, 32'hA5C3_0F81);
  apb_write(RegLlrTable + 4 * 100, 32'h1234_5678);
  check_register(RegLlrTable + 4 * 100, 32'h1234_5678);
  apb_write(RegId, 0);
  check_register(RegId, 32'h54564E01);
  apb_write(RegIrqEnable, 0);

  // wait states: two on a table or statistics read, none elsewhere
  apb_waits_measure(0, RegRetryTable + 8, waits);
  expect_that(waits == 2, $sformatf(
              "a retry-table read holds PREADY low %0d cycles, expected 2", waits));
  apb_waits_measure(0, RegLlrTable + 8, waits);
  expect_that(waits == 2, $sformatf(
              "an LLR-table read holds PREADY low %0d cycles, expected 2", waits));
  apb_waits_measure(0, RegStats + 4 * 40, waits);
  expect_that(waits == 2, $sformatf(
              "a statistics read holds PREADY low %0d cycles, expected 2", waits));
  apb_waits_measure(0, RegStripeMember + 'h80 * 7 + 4 * 9, waits);
  expect_that(waits == 2, $sformatf(
              "a STRIPE_MEMBER read holds PREADY low %0d cycles, expected 2", waits));
  apb_waits_measure(0, RegStripeMembers + 4 * 7, waits);
  expect_that(waits == 0, $sformatf(
              "a STRIPE_MEMBERS read holds PREADY low %0d cycles, expected 0", waits));
  apb_waits_measure(0, RegSoftSteps, waits);
  expect_that(waits == 0, $sformatf(
              "a SOFT_STEPS read holds PREADY low %0d cycles, expected 0", waits));
  apb_waits_measure(1, RegStats + 4 * 40, waits);
  expect_that(waits == 0, $sformatf(
              "a statistics write holds PREADY low %0d cycles, expected 0", waits));

  // unmapped addresses
  foreach (unmapped[i]) begin
    apb_read(unmapped[i], value, 1);
    expect_that(value == 0, $sformatf("unmapped 0x%03h reads zero", unmapped[i]));
    apb_write(unmapped[i], '1, 1);
  end

  // idle-only registers refuse writes while a request is busy
  reset_dut();
  read_time = 2000;
  request   = make_request(2, CellsClean);
  send(request);
  wait_accepted(request);
  apb_read(RegStatus, value);
  expect_that(value[0] == 0 && value[13:8] == 1, "STATUS shows one busy tag");
  apb_write(RegErasedThreshold, 32'h55, 1);
  apb_write(RegMsConfig, 32'h2, 1);
  apb_write(RegIterLimits, 32'h1, 1);
  apb_write(RegRetryEntries, 32'h1, 1);
  apb_write(RegRetryTable, 32'h1, 1);
  apb_write(RegLlrTable, 32'h1, 1);
  apb_write(RegSoftSteps, 32'h1, 1);
  apb_write(RegSweepConfig, 32'h1, 1);
  apb_write(RegBfConfig, 32'h1, 1);
  apb_write(RegRebuildConfig, 32'h1, 1);
  check_register(RegRebuildConfig, 32'h400);
  check_register(RegSoftSteps, 32'h404);
  check_register(RegSweepConfig, 32'h200409);
  check_register(RegBfConfig, 32'h8);
  check_register(RegErasedThreshold, 32'h100);
  check_register(RegMsConfig, 32'h3);
  check_register(RegIterLimits, 32'h141410);
  check_register(RegRetryEntries, 32'h4444444);
  check_register(RegRetryTable, cfg.retry_table[0][0]);
  check_register(RegLlrTable, cfg.llr_table[0][0][0]);
  wait_done(request);
  read_time = 100;

  // counters clear on write
  send_beat(cancel_command(12));
  wait_cycles(20);
  check_register(RegCounters + 4 * CountIdleCancel, 1);
  apb_write(RegCounters + 4 * CountIdleCancel, 0);
  check_register(RegCounters + 4 * CountIdleCancel, 0);
  sb.clear_counts();
endtask

task automatic test_interrupt();
  tvn_tb_request request;
  int unsigned   status;

  configure(RegIrqEnable, 32'h7F);
  expect_that(!irq, "irq low after reset");
  send_beat(128'hFF);
  wait_cycles(20);
  expect_that(irq, "irq rises on an unknown opcode");
  apb_read(RegIrqStatus, status);
  expect_that(status == 32'h2, $sformatf("IRQ_STATUS 0x%0h, expected 0x2", status));
  apb_write(RegIrqStatus, 32'h2);
  wait_cycles(2);
  expect_that(!irq, "irq falls when the status is cleared");

  // a masked event sets the status and leaves irq low
  configure(RegIrqEnable, 32'h0);
  send_beat(128'h00);
  wait_cycles(20);
  expect_that(!irq, "masked event leaves irq low");
  apb_read(RegIrqStatus, status);
  expect_that(status == 32'h2, "masked event still sets its status bit");
  configure(RegIrqEnable, 32'h2);
  wait_cycles(2);
  expect_that(irq, "enabling a pending event raises irq");
  apb_write(RegIrqStatus, 32'h7F);

  // timeout event
  configure(RegIrqEnable, 32'h40);
  request = make_request(1, CellsClean, 1.0e-3, 0.0, 8, 0);
  send(request);
  wait_done(request);
  wait_cycles(4);
  expect_that(irq, "irq rises on a timeout completion");
  apb_read(RegIrqStatus, status);
  expect_that(status == 32'h40, $sformatf("IRQ_STATUS 0x%0h, expected 0x40", status));
  apb_write(RegIrqStatus, 32'h40);
  wait_cycles(2);
  expect_that(!irq, "irq falls after the timeout bit is cleared");
endtask

task automatic test_random();
  mix_clean = 20;
  mix_erased = 5;
  ber_choices = '{5.0e-4, 1.0e-3, 2.0e-3, 4.0e-3};
  retention = 24.0;
  retention_rate = 20;
  retry_low = 0;
  retry_high = 8;
  budget_low = 200;
  budget_high = 16'hFFFF;
  small_budget_rate = 10;
  cancel_permille = 4;
  out_ready_rate = 70;
  cpl_ready_rate = 70;
  fcmd_ready_rate = 80;
  fdata_gap_rate = 10;
  read_jitter = 800;
  fault_rate = 3;
  short_rate = 2;
  long_rate = 2;
  wrong_page_rate = 2;
  sb.counts_exact = 0;
  run_traffic(160, 24);
endtask

task automatic test_end_to_end();
  meet_expect_reset_values("reset value");
  mix_clean = 15;
  mix_erased = 5;
  read_jitter = 300;
  out_ready_rate = 80;
  retry_low = 0;
  retry_high = 4;
  run_traffic(16, 8);
endtask

// user data is K - 32 bits a request
task automatic test_throughput();
  int count;
  real rate;
  longint window;
  if (!$value$plusargs("count=%d", count)) count = 96;
  read_time   = 2000;
  read_jitter = 200;
  write_background_start();
  run_traffic(count, 32);
  drain(50000000);
  window = last_out_cycle - first_out_cycle + 1;
  rate   = real'(sb.completions[StatusOk]) * real'(K - 32) / 8.0 * 320.0e6 / real'(window) / 1.0e9;
  $display(
      "tb throughput: %0d requests OK in %0d cycles, %0.2f GB/s at 320 MHz, read time %0d cycles",
      sb.completions[StatusOk], window, rate, read_time);
  write_background_stop();
  expect_that(sb.completions[StatusOk] == count, "every request decodes");
  expect_that(rate >= 4.0, "sustained throughput of 4.0 GB/s");
endtask

// Each test runs from an initial block of its own, so the simulator compiles every test as
// a separate routine instead of one very large one.
int started_index = -1;

`define TVN_TB_TEST(name, index) \
  initial begin \
    wait (started_index == index); \
    test_``name(); \
    finish(); \
  end

// tests added by name, numbered after the list below as they register at time zero
string named_tests[$];

function automatic int register_test(string name);
  named_tests.push_back(name);
  return 63 + named_tests.size();
endfunction

`define TVN_TB_NAMED_TEST(name) \
  initial begin \
    int index; \
    index = register_test(`"name`"); \
    wait (started_index == index); \
    test_``name(); \
    finish(); \
  end

`TVN_TB_TEST(clean, 0)
`TVN_TB_TEST(erased, 1)
`TVN_TB_TEST(hard, 2)
`TVN_TB_TEST(retry, 3)
`TVN_TB_TEST(uncorrectable, 4)
`TVN_TB_TEST(budget_zero, 5)
`TVN_TB_TEST(cancel, 6)
`TVN_TB_TEST(timeout, 7)
`TVN_TB_TEST(tag_reuse, 8)
`TVN_TB_TEST(flash_errors, 9)
`TVN_TB_TEST(bad_commands, 10)
`TVN_TB_TEST(budget_edges, 11)
`TVN_TB_TEST(reset, 12)
`TVN_TB_TEST(registers, 13)
`TVN_TB_TEST(idle_write, 14)
`TVN_TB_TEST(interrupt, 15)
`TVN_TB_TEST(random, 16)
`TVN_TB_TEST(end_to_end, 17)
`TVN_TB_TEST(throughput, 18)
`TVN_TB_TEST(latency, 19)
`TVN_TB_TEST(soft, 20)
`TVN_TB_TEST(valley, 21)
`TVN_TB_TEST(valley_flat, 22)
`TVN_TB_TEST(history, 23)
`TVN_TB_TEST(soft_cancel, 24)
`TVN_TB_TEST(sweep_cancel, 25)
`TVN_TB_TEST(soft_fault, 26)
`TVN_TB_TEST(llr_saturate, 27)
`TVN_TB_TEST(soft_preempt, 28)
`TVN_TB_TEST(soft_iter_limit, 29)
`TVN_TB_TEST(soft_backpressure, 30)
`TVN_TB_TEST(soft_reset, 31)
`TVN_TB_TEST(stats, 32)
`TVN_TB_TEST(random_soft, 33)
`TVN_TB_TEST(soft_kill, 34)
`TVN_TB_TEST(stress, 35)
`TVN_TB_TEST(stress_soft, 36)
`TVN_TB_TEST(stress_reset, 37)
`TVN_TB_TEST(meet_commands, 38)
`TVN_TB_TEST(meet_cancel, 39)
`TVN_TB_TEST(meet_bursts, 40)
`TVN_TB_TEST(meet_irq, 41)
`TVN_TB_TEST(meet_registers, 42)
`TVN_TB_TEST(meet_stats, 43)
`TVN_TB_TEST(meet_soft_wait, 44)
`TVN_TB_TEST(meet_reset, 45)
`TVN_TB_TEST(meet_id_reuse, 46)
`TVN_TB_TEST(meet_reserved, 47)
`TVN_TB_TEST(spec_counter_delay, 48)
`TVN_TB_TEST(spec_cancel_delay, 49)
`TVN_TB_TEST(spec_wait_tier, 50)
`TVN_TB_TEST(spec_unknown_errors, 51)
`TVN_TB_TEST(spec_id_lookup, 52)
`TVN_TB_TEST(start_wait, 53)
`TVN_TB_TEST(stress_reset_pulse, 54)
`TVN_TB_TEST(soft_priority, 55)
`TVN_TB_TEST(sweep_wait, 56)
`TVN_TB_TEST(write, 57)
`TVN_TB_TEST(write_soft, 58)
`TVN_TB_TEST(write_backpressure, 59)
`TVN_TB_TEST(write_length, 60)
`TVN_TB_TEST(write_reset, 61)
`TVN_TB_TEST(random_write, 62)
`TVN_TB_TEST(write_throughput, 63)

localparam string TestNames[64] = '{
    "clean",
    "erased",
    "hard",
    "retry",
    "uncorrectable",
    "budget_zero",
    "cancel",
    "timeout",
    "tag_reuse",
    "flash_errors",
    "bad_commands",
    "budget_edges",
    "reset",
    "registers",
    "idle_write",
    "interrupt",
    "random",
    "end_to_end",
    "throughput",
    "latency",
    "soft",
    "valley",
    "valley_flat",
    "history",
    "soft_cancel",
    "sweep_cancel",
    "soft_fault",
    "llr_saturate",
    "soft_preempt",
    "soft_iter_limit",
    "soft_backpressure",
    "soft_reset",
    "stats",
    "random_soft",
    "soft_kill",
    "stress",
    "stress_soft",
    "stress_reset",
    "meet_commands",
    "meet_cancel",
    "meet_bursts",
    "meet_irq",
    "meet_registers",
    "meet_stats",
    "meet_soft_wait",
    "meet_reset",
    "meet_id_reuse",
    "meet_reserved",
    "spec_counter_delay",
    "spec_cancel_delay",
    "spec_wait_tier",
    "spec_unknown_errors",
    "spec_id_lookup",
    "start_wait",
    "stress_reset_pulse",
    "soft_priority",
    "sweep_wait",
    "write",
    "write_soft",
    "write_backpressure",
    "write_length",
    "write_reset",
    "random_write",
    "write_throughput"
};

task automatic run_test();
  int index = -1;
  if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 5000000;
  fork
    begin
      while (cycle < max_cycles) @(posedge clk);
      sb.error($sformatf("test ran past %0d cycles", max_cycles));
      $display("tb %s: FAIL (%0d errors)", test_name, sb.errors);
      $fatal(1, "tb %s timed out", test_name);
    end
  join_none
  reset_dut();
  foreach (TestNames[i]) begin
    if (TestNames[i] == test_name) index = i;
  end
  foreach (named_tests[i]) begin
    if (named_tests[i] == test_name) index = 64 + i;
  end
  if (index < 0) begin
    sb.error({"unknown test ", test_name});
    finish();
  end
  started_index = index;
endtask
