localparam int KilledDie = 12;
localparam int HolderDie = 3;
localparam int CalibrationDie = 20;
localparam int KilledPageType = 0;
localparam int KilledWait = 8000;

// Retention of 56 steps moves TLC state 7 below the nominal level 7 and state 3 close to
// level 3, so a read at zero offsets fails and one at the midpoints of the shifted states
// reads almost clean.
localparam real KilledRetention = 56.0;
localparam real KilledBer = 1.0e-4;

function automatic tvn_tb_request shifted_request(int tag, int die, int budget_code = 16'hFFFF);
  return make_request(tag, CellsNormal, KilledBer, KilledRetention, 8, budget_code,
                      KilledPageType, die);
endfunction

// retry-table word with each page level at the midpoint of its two shifted states
function automatic int unsigned midpoint_word(tvn_tb_page page);
  int levels[$];
  real middle;
  int offset;
  int unsigned word;
  levels = page_levels(page.page_type);
  word = 0;
  foreach (levels[i]) begin
    middle = (flash.state_mean(levels[i] - 1, page) + flash.state_mean(levels[i], page)) / 2.0;
    offset = int'(middle - flash.level_position(levels[i]));
    word |= int'(unsigned'(8'(offset))) << (8 * i);
  end
  return word;
endfunction

function automatic int raw_errors_at(tvn_tb_page page, int offsets[ReadLevelCount]);
  return flash.errors(page, flash.read(page, page.page_type, offsets));
endfunction

function automatic bit holder_streaming(tvn_tb_request holder);
  return out_tvalid && int'(out_tid) == holder.tag && holder.beats == 0;
endfunction

// a request that has passed its table retry, killed while another stream holds the port
task automatic history_kill(bit by_watchdog);
  tvn_tb_request calibration;
  tvn_tb_request holder;
  tvn_tb_request killed;
  tvn_tb_request probe;
  int zero[ReadLevelCount];
  int entry[ReadLevelCount];
  int budget_code;
  int expected_status;
  longint to_pass;
  longint passed;
  longint kill;
  string killer;

  foreach (zero[i]) zero[i] = 0;
  budget_code = 16'hFFFF;
  expected_status = by_watchdog ? StatusTimeout : StatusCancelled;
  killer = "cancel";
  if (by_watchdog) killer = "watchdog";

  // entry 0 of the page type follows the shift
  killed = shifted_request(2, KilledDie);
  configure(RegRetryTable + 4 * 8 * KilledPageType, midpoint_word(killed.page));
  cfg.retry_offsets(KilledPageType, 0, entry);
  $display("tb %s: entry 0 at %s, %0d raw errors at zero offsets and %0d at entry 0", test_name,
           sb.offsets_text(entry), raw_errors_at(killed.page, zero),
           raw_errors_at(killed.page, entry));
  expect_that(!sb.same_offsets(entry, zero), "retry-table entry 0 holds nonzero offsets");

  // acceptance to the end of the table-retry burst, on a die of its own
  if (by_watchdog) begin
    calibration = shifted_request(4, CalibrationDie);
    send(calibration);
    wait_done(calibration);
    expect_that(calibration.status == StatusOk && calibration.tier == TierRetry &&
                calibration.reads.size() == 2, $sformatf(
                "the calibration read completes OK at retry entry 0 (%s)", sb.history(calibration)));
    if (calibration.reads.size() < 2) return;
    to_pass = calibration.reads[1].last_cycle - calibration.accept_cycle;
    budget_code = budget_for_fire(to_pass + KilledWait);
    killed = reread(2, killed, budget_code);
  end

  // the holder's stream takes the output port and stalls on its first beat
  out_ready_rate = 0;
  holder = clean_request(1, 0, 16'hFFFF, KilledPageType, HolderDie);
  send(holder);
  while (!(out_tvalid && int'(out_tid) == holder.tag)) @(posedge clk);

  send(killed);
  wait_read_returned(killed, 1);
  if (killed.reads.size() < 2) return;
  passed = killed.reads[1].last_cycle;
  expect_that(killed.reads[0].attempt != null && !killed.reads[0].attempt.terminal(), $sformatf(
              "the tier 0 read at zero offsets fails (%s)", sb.history(killed)));
  expect_that(killed.reads[1].tier == TierRetry && killed.reads[1].tier_index == 0 &&
              killed.reads[1].attempt != null && killed.reads[1].attempt.success(), $sformatf(
              "the read at retry entry 0 passes its CRC (%s)", sb.history(killed)));

  // the kill, with the port still held
  if (by_watchdog) begin
    kill = killed.accept_cycle + cfg.fire_delay(budget_code);
    expect_that(kill - passed >= KilledWait / 2, $sformatf(
                "the watchdog fires %0d cycles after the retry burst, planned about %0d",
                kill - passed, KilledWait));
    meet_wait_until(kill - 1);
  end else begin
    kill = passed + KilledWait;
    meet_command_at(cancel_command(killed.tag), null, kill);
    meet_wait_until(kill);
  end
  expect_that(holder_streaming(holder) && !killed.done && killed.reads.size() == 2, $sformatf(
              "the holder stream holds the port and the passed request waits at edge %0d", kill));
  wait_done(killed);
  $display("tb %s: retry burst ended at %0d, %s at %0d, completion presented at %0d", test_name,
           passed, killer, kill, killed.complete_cycle);
  expect_that(killed.status == expected_status && killed.beats == 0 &&
              killed.tier == TierRetry && killed.reads_used == 2, $sformatf(
              "%s completes with status %0d at tier 1 after two reads and no data (status %0d tier %0d reads %0d beats %0d)",
              killed.name(), expected_status, killed.status, killed.tier, killed.reads_used,
              killed.beats));

  out_ready_rate = 100;
  wait_done(holder);
  expect_that(holder.status == StatusOk && holder.tier == TierHard && holder.beats == OutBeats,
              $sformatf("%s completes OK at tier 0 with every beat (status %0d tier %0d beats %0d)",
                        holder.name(), holder.status, holder.tier, holder.beats));

  // the die history is still zero
  probe = clean_request(3, 8, 16'hFFFF, KilledPageType, KilledDie);
  send(probe);
  wait_done(probe);
  expect_that(probe.reads.size() > 0 && sb.same_offsets(probe.reads[0].offsets, zero), $sformatf(
              "the tier 0 read of die %0d after a kill by %s is at zero offsets (read at %s)",
              KilledDie, killer, probe.reads.size() > 0 ?
              sb.offsets_text(probe.reads[0].offsets) : "none"));
  expect_that(probe.status == StatusOk && probe.tier == TierHard, $sformatf(
              "%s completes OK at tier 0 (status %0d tier %0d)", probe.name(), probe.status,
              probe.tier));
endtask

task automatic test_history_cancel();
  history_kill(0);
endtask

task automatic test_history_timeout();
  history_kill(1);
endtask

`TVN_TB_NAMED_TEST(history_cancel)
`TVN_TB_NAMED_TEST(history_timeout)
