// port events by the number of the clock edge that samples them, counted here in step with
// the testbench's cycle count
bit meet_log;
longint meet_edge;
longint meet_cmd_edges[$];
longint meet_beat0_edges[$];
longint meet_last_edges[$];
longint meet_irq_rises[$];
longint meet_irq_falls[$];
bit meet_irq_level;
bit meet_burst_open;
longint meet_access_start;
longint meet_access_end;

always @(posedge clk) begin
  meet_edge++;
  if (!rst_n) begin
    meet_irq_level = 1'b0;
    meet_burst_open = 1'b0;
  end else begin
    if (meet_log && cmd_tvalid && cmd_tready) meet_cmd_edges.push_back(meet_edge);
    if (fdata_tvalid && fdata_tready) begin
      if (meet_log && !meet_burst_open) meet_beat0_edges.push_back(meet_edge);
      if (meet_log && fdata_tlast) meet_last_edges.push_back(meet_edge);
      meet_burst_open = !fdata_tlast;
    end
    if (meet_log && irq && !meet_irq_level) meet_irq_rises.push_back(meet_edge);
    if (meet_log && !irq && meet_irq_level) meet_irq_falls.push_back(meet_edge);
    meet_irq_level = irq;
  end
end

function automatic void meet_clear_log();
  meet_cmd_edges.delete();
  meet_beat0_edges.delete();
  meet_last_edges.delete();
  meet_irq_rises.delete();
  meet_irq_falls.delete();
endfunction

// register checks

task automatic meet_expect_reg(int addr, int unsigned expected, string what);
  int unsigned value;
  apb_read(addr, value);
  expect_that(value == expected, $sformatf(
              "%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr, value, expected));
endtask

task automatic meet_expect_counts(string what, count_e kind = CountKinds, int value = 0,
                                  count_e other = CountKinds, int other_value = 0);
  int unsigned read_value;
  int expected;
  for (int i = 0; i < CountKinds; i++) begin
    expected = i == int'(kind) ? value : (i == int'(other) ? other_value : 0);
    apb_read(RegCounters + 4 * i, read_value);
    expect_that(read_value == expected, $sformatf(
                "%s: %s reads %0d, expected %0d", what, count_e'(i), read_value, expected));
  end
endtask

task automatic meet_expect_irq(int unsigned bits, string what);
  int unsigned value;
  apb_read(RegIrqStatus, value);
  expect_that(value == bits, $sformatf(
              "%s: IRQ_STATUS 0x%02h, expected 0x%02h", what, value, bits));
  expect_that(irq == ((bits & cfg.irq_enable) != 0), $sformatf(
              "%s: irq %0d with IRQ_STATUS 0x%02h and IRQ_ENABLE 0x%02h", what, irq, bits,
              cfg.irq_enable));
endtask

// every error counter and the interrupt status back to zero once the block is quiet
task automatic meet_settle();
  drain();
  for (int i = 0; i < CountKinds; i++) apb_write(RegCounters + 4 * i, 32'hFFFF_FFFF);
  apb_write(RegIrqStatus, 32'h3FF);
  sb.clear_counts();
  meet_expect_counts("counters after their clear");
  meet_expect_irq(0, "interrupt status after its clear");
endtask

// cycle-exact stimulus

// a beat queued at the falling edge before edge e - 1 is presented for edge e
task automatic meet_command_at(bit [127:0] beat, tvn_tb_request request, longint at);
  @(negedge clk);
  while (cycle + 2 < at) @(negedge clk);
  if (cycle + 2 != at) sb.error($sformatf("command for edge %0d queued late", at));
  cmd_beats.push_back(beat);
  cmd_requests.push_back(request);
endtask

task automatic meet_unknown_burst_at(int read_id, longint at);
  @(negedge clk);
  while (cycle + 2 < at) @(negedge clk);
  if (cycle + 2 != at) sb.error($sformatf("burst for edge %0d queued late", at));
  unknown_bursts.push_back(read_id);
endtask

// An APB transfer whose access phase starts at the given edge, or at once. The phases are
// driven from the falling edge, so the edges that sample them are known exactly, and the
// first and last edges of the access phase are kept.
task automatic meet_apb(bit write, int addr, int unsigned data, output int unsigned read_data,
                        output bit slave_error, input longint access_at = -1);
  int waited;
  @(negedge clk);
  while (access_at >= 0 && cycle + 2 < access_at) @(negedge clk);
  if (access_at >= 0 && cycle + 2 != access_at)
    sb.error($sformatf("APB access for edge %0d started late", access_at));
  meet_access_start = cycle + 2;
  psel = 1'b1;
  penable = 1'b0;
  pwrite = write;
  paddr = 13'(addr);
  pwdata = data;
  @(negedge clk);
  penable = 1'b1;
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
  end while (!pready && waited < 1000);
  if (!pready) sb.error($sformatf("APB access to 0x%03h never completed", addr));
  meet_access_end = meet_access_start + waited - 1;
  read_data   = prdata;
  slave_error = pslverr;
  psel <= 1'b0;
  penable <= 1'b0;
endtask

task automatic meet_wait_until(longint at);
  while (cycle < at) @(posedge clk);
endtask

function automatic longint meet_last(longint edges[$]);
  return edges.size() > 0 ? edges[$] : -1;
endfunction

function automatic tvn_tb_read meet_read_of(tvn_tb_request request, int index = 0);
  return request.reads.size() > index ? request.reads[index] : null;
endfunction

// one read of a clean page, its burst handled as forced (1 fault, 2 short, 3 long, 4 another
// page), and no retry after it
task automatic meet_forced_burst(int kind, int tag, output tvn_tb_request request);
  request = make_request(tag, CellsClean, 1.0e-3, 0.0, 0);
  forced_errors.push_back(kind);
  send(request);
  wait_done(request);
  forced_errors.delete();
endtask

// one event of the given interrupt bit and nothing else, on a quiet block
task automatic meet_event(int index);
  tvn_tb_request holder;
  tvn_tb_request request;
  case (index)
    0: begin
      fcmd_ready_rate = 0;
      holder = make_request(free_tag(), CellsClean);
      send(holder);
      wait_accepted(holder);
      request = make_request(holder.tag, CellsClean);
      send(request);
      wait_cycles(20);
      fcmd_ready_rate = 100;
      wait_done(holder);
    end
    1: send_beat(128'hFF);
    2: unknown_bursts.push_back(int'(rng.below(32)));
    3: meet_forced_burst(2, free_tag(), request);
    4: meet_forced_burst(1, free_tag(), request);
    5: meet_forced_burst(4, free_tag(), request);
    default: begin
      request = make_request(free_tag(), CellsClean, 1.0e-3, 0.0, 8, 0);
      send(request);
      wait_done(request);
    end
  endcase
  drain();
endtask

// commands

// a tag is busy up to and including the cycle its completion beat is taken
task automatic meet_tag_edge(bit cancel, int shift);
  tvn_tb_request request;
  tvn_tb_request next;
  longint take;
  longint taken;
  bit busy;

  cpl_ready_rate = 0;
  request = make_request(5, CellsClean);
  send(request);
  for (int waited = 0; waited < 20000 && !(cpl_tvalid && int'(cpl_tdata[4:0]) == request.tag);
       waited++)
    @(posedge clk);
  expect_that(cpl_tvalid, "the completion of the first request is presented");
  take = cycle + 12;
  cpl_ready_at = take - 1;
  meet_clear_log();
  if (cancel) meet_command_at(cancel_command(5), null, take + shift);
  else begin
    next = make_request(5, CellsClean);
    meet_command_at(next.command(), next, take + shift);
  end
  meet_wait_until(take + 8);
  cpl_ready_rate = 100;
  taken = meet_last(meet_cmd_edges) - cpl_take_cycle;
  expect_that(request.done && cpl_take_cycle == take && taken == shift, $sformatf(
              "completion taken at edge %0d and command %0d edges after it, planned %0d and %0d",
              cpl_take_cycle, taken, take, shift));
  busy = taken <= 0;
  wait_done(request);
  if (next != null && !busy) wait_done(next);
  drain();
  $display("tb meet_commands: %s taken %0d cycles after the completion, tag %s", cancel ?
           "cancel" : "read", taken, busy ? "busy" : "idle");
  expect_that(request.status == StatusOk, "the first request completes OK");
  if (cancel) begin
    meet_expect_irq(0, "a cancel at the end of a completion");
    meet_expect_counts($sformatf("a cancel %0d cycles after the completion is taken", taken),
                       CountIdleCancel, busy ? 0 : 1);
  end else begin
    meet_expect_irq(busy ? 32'h1 : 32'h0, "a read at the end of a completion");
    meet_expect_counts($sformatf("a read %0d cycles after the completion is taken", taken),
                       CountBusyTag, busy ? 1 : 0);
    expect_that(busy ? next.accept_cycle < 0 : next.status == StatusOk, $sformatf(
                "a read taken %0d cycles after the completion is %s", taken,
                busy ? "dropped" : "accepted and completes OK"));
  end
  meet_settle();
endtask

task automatic test_meet_commands();
  tvn_tb_request holder;
  tvn_tb_request duplicate;
  tvn_tb_request request;
  bit [127:0] beat;
  bit [7:0] opcodes[6] = '{8'h00, 8'h03, 8'h04, 8'h7F, 8'h81, 8'hFF};

  configure(RegIrqEnable, 32'h7F);
  meet_log = 1;

  // read on a busy tag
  fcmd_ready_rate = 0;
  holder = make_request(3, CellsClean);
  send(holder);
  wait_accepted(holder);
  duplicate = make_request(3, CellsClean);
  send(duplicate);
  wait_cycles(30);
  meet_expect_irq(32'h1, "a read on a busy tag");
  meet_expect_counts("a read on a busy tag", CountBusyTag, 1);
  fcmd_ready_rate = 100;
  wait_done(holder);
  expect_that(holder.status == StatusOk && holder.beats == OutBeats,
              "the request in flight completes OK with all its data");
  expect_that(duplicate.accept_cycle < 0 && !duplicate.done, "the busy-tag read is dropped");
  meet_settle();

  // unknown opcodes with random payloads, one at a time
  foreach (opcodes[i]) begin
    beat = {rng.next(), rng.next()};
    beat[7:0] = opcodes[i];
    send_beat(beat);
    wait_cycles(30);
    meet_expect_irq(32'h2, $sformatf("opcode 0x%02h", opcodes[i]));
    meet_expect_counts($sformatf("opcode 0x%02h", opcodes[i]), CountBadOpcode, i + 1);
    apb_write(RegIrqStatus, 32'h2);
  end
  meet_settle();

  // page type 7 on an idle tag and on a busy one is an unknown opcode, not a busy tag
  request = make_request(12, CellsClean);
  beat = request.command();
  beat[26:24] = 3'd7;
  send_beat(beat);
  wait_cycles(30);
  meet_expect_irq(32'h2, "a read of page type 7 on an idle tag");
  meet_expect_counts("a read of page type 7 on an idle tag", CountBadOpcode, 1);
  fcmd_ready_rate = 0;
  holder = make_request(13, CellsClean);
  send(holder);
  wait_accepted(holder);
  beat = holder.command();
  beat[26:24] = 3'd7;
  send_beat(beat);
  wait_cycles(30);
  fcmd_ready_rate = 100;
  wait_done(holder);
  expect_that(holder.status == StatusOk, "a page-type-7 read leaves the busy tag's request alone");
  meet_expect_irq(32'h2, "a read of page type 7 on a busy tag");
  meet_expect_counts("a read of page type 7 on a busy tag", CountBadOpcode, 2);
  meet_settle();

  // cancel on an idle tag, reserved bits set, raises no interrupt event
  beat = {rng.next(), rng.next()};
  beat[7:0] = 8'h02;
  beat[12:8] = 5'd9;
  beat[26:24] = 3'(rng.below(7));
  send_beat(beat);
  wait_cycles(30);
  meet_expect_irq(0, "a cancel on an idle tag");
  meet_expect_counts("a cancel on an idle tag", CountIdleCancel, 1);
  meet_settle();

  // a cancel ignores its page-type field, 7 included, on an idle tag and on a busy one
  beat = cancel_command(9);
  beat[26:24] = 3'd7;
  send_beat(beat);
  wait_cycles(30);
  meet_expect_irq(0, "a cancel with page type 7 on an idle tag");
  meet_expect_counts("a cancel with page type 7 on an idle tag", CountIdleCancel, 1);
  fcmd_ready_rate = 0;
  holder = make_request(10, CellsClean);
  send(holder);
  wait_accepted(holder);
  beat = cancel_command(10);
  beat[26:24] = 3'd7;
  send_beat(beat);
  wait_done(holder, 20000);
  fcmd_ready_rate = 100;
  expect_that(holder.done && holder.status == StatusCancelled, $sformatf(
              "a cancel with page type 7 cancels its busy tag (status %0d)", holder.status));
  drain();
  meet_expect_irq(0, "a cancel with page type 7 on a busy tag");
  meet_expect_counts("a cancel with page type 7 on a busy tag", CountIdleCancel, 1);
  meet_settle();

  // read and cancel on a tag from two cycles before its completion is taken to two after
  for (int shift = -2; shift <= 2; shift++) meet_tag_edge(0, shift);
  for (int shift = -2; shift <= 2; shift++) meet_tag_edge(1, shift);
  meet_log = 0;
endtask

// Reserved bits of a command are ignored. Kept apart from the meeting cases, because a read
// that never completes would hold up every case after it.
task automatic test_meet_reserved();
  tvn_tb_request request;
  tvn_tb_request cancelled;
  bit [127:0] beat;
  bit [127:0] reserved;

  reserved = '0;
  reserved[15:13] = '1;
  reserved[23:21] = '1;
  reserved[27] = 1'b1;
  reserved[31] = 1'b1;
  reserved[63:56] = '1;
  reserved[71:66] = '1;
  reserved[79:78] = '1;
  reserved[127:96] = '1;

  request = make_request(14, CellsClean);
  cmd_beats.push_back(request.command() | reserved);
  cmd_requests.push_back(request);
  wait_done(request, 20000);
  expect_that(request.done && request.status == StatusOk,
              "a read with every reserved bit set completes OK");

  // a cancel carries no read fields, so only its tag and opcode count
  fcmd_ready_rate = 0;
  cancelled = make_request(15, CellsClean);
  send(cancelled);
  wait_accepted(cancelled);
  beat = cancel_command(15) | reserved;
  beat[26:24] = 3'd6;
  beat[20:16] = '1;
  beat[95:32] = {rng.next()};
  send_beat(beat);
  wait_done(cancelled, 20000);
  fcmd_ready_rate = 100;
  expect_that(cancelled.done && cancelled.status == StatusCancelled,
              "a cancel with every other bit set cancels its tag");
  drain();
  meet_expect_counts("reads and cancels with reserved bits set");
endtask

// cancels and watchdogs

task automatic test_meet_cancel();
  tvn_tb_request request;
  tvn_tb_request probe;
  bit [63:0] word;
  longint to_beat;
  longint fire;
  longint take;
  int code;
  int timed_out;
  int cancelled;
  bit late;

  configure(RegIrqEnable, 32'h7F);
  meet_log = 1;

  // before its read returns: cancelled, one read counted, its burst dropped
  request = make_request(1, CellsClean);
  add_rule(request, TierHard, 0, 2000);
  send(request);
  for (int waited = 0; waited < 2000 && request.reads.size() == 0; waited++) @(posedge clk);
  wait_cycles(20);
  send_beat(cancel_command(1));
  wait_done(request);
  expect_that(request.status == StatusCancelled && request.tier == TierHard &&
              request.reads_used == 1 && request.beats == 0, $sformatf(
              "a cancel with the read outstanding completes cancelled at tier 0 with one read (status %0d tier %0d reads %0d)",
              request.status, request.tier, request.reads_used));
  wait_read_returned(request);
  clear_rules();
  meet_expect_irq(0, "a cancel before commit and its dropped burst");
  meet_expect_counts("a cancel before commit and its dropped burst");
  meet_settle();

  // completing: the completion is presented and held
  cpl_ready_rate = 0;
  request = make_request(2, CellsClean);
  send(request);
  while (!(cpl_tvalid && int'(cpl_tdata[4:0]) == request.tag)) @(posedge clk);
  word = cpl_tdata;
  send_beat(cancel_command(2));
  wait_cycles(40);
  expect_that(cpl_tvalid && cpl_tdata == word, "the held completion is unchanged by the cancel");
  cpl_ready_rate = 100;
  wait_done(request);
  expect_that(request.status == StatusOk && request.beats == OutBeats,
              "a cancel on a completing request has no effect");
  meet_expect_irq(0, "a cancel on a completing request");
  meet_expect_counts("a cancel on a completing request");
  meet_settle();

  // committed: its first beat is presented but not taken
  out_ready_rate = 0;
  request = make_request(3, CellsClean);
  send(request);
  while (!(out_tvalid && int'(out_tid) == request.tag)) @(posedge clk);
  send_beat(cancel_command(3));
  wait_cycles(40);
  expect_that(request.beats == 0, "no beat is taken before the cancel");
  out_ready_rate = 100;
  wait_done(request);
  expect_that(request.status == StatusOk && request.beats == OutBeats, $sformatf(
              "a cancel after the first beat is presented has no effect (status %0d, %0d beats)",
              request.status, request.beats));
  meet_expect_counts("a cancel on a committed request");

  // committed and half streamed
  out_ready_rate = 30;
  request = make_request(4, CellsClean);
  send(request);
  while (request.beats < OutBeats / 2) @(posedge clk);
  send_beat(cancel_command(4));
  wait_done(request);
  out_ready_rate = 100;
  expect_that(request.status == StatusOk && request.beats == OutBeats,
              "a cancel in the middle of the stream has no effect");
  meet_expect_irq(0, "cancels on committed requests");
  meet_expect_counts("a cancel in the middle of the stream");
  meet_settle();

  // the watchdog fires while the first beat waits on the output port
  probe = make_request(5, CellsClean);
  send(probe);
  wait_done(probe);
  to_beat = probe.first_beat_cycle - probe.accept_cycle;
  code = budget_for_fire(to_beat + 40);
  out_ready_rate = 0;
  request = make_request(5, CellsClean, 1.0e-3, 0.0, 8, code);
  send(request);
  wait_accepted(request);
  fire = request.accept_cycle + cfg.fire_delay(code);
  while (!(out_tvalid && int'(out_tid) == request.tag) && cycle < fire + 200) @(posedge clk);
  expect_that(out_tvalid && cycle < fire, $sformatf(
              "the first beat is presented before the watchdog fires (%0d cycles before)", fire - cycle));
  meet_wait_until(fire + 100);
  out_ready_rate = 100;
  wait_done(request);
  $display("tb meet_cancel: first beat %0d cycles after acceptance, watchdog at %0d, held to %0d",
           to_beat, cfg.fire_delay(code), cfg.fire_delay(code) + 100);
  expect_that(request.status == StatusOk && request.beats == OutBeats,
              "a committed request whose watchdog fires while its beat waits completes OK");
  meet_expect_irq(0, "a watchdog after commit");
  meet_expect_counts("a watchdog after commit");
  meet_settle();

  // cancel and watchdog together: one completion, and the counter and bit of a timeout only
  // when the status is timeout; a cancel after the completion is taken finds an idle tag
  fcmd_ready_rate = 0;
  timed_out = 0;
  cancelled = 0;
  late = 0;
  for (int offset = -6; offset <= 10; offset++) begin
    request = make_request(6, CellsClean, 1.0e-3, 0.0, 8, budget_for_fire(100));
    send(request);
    wait_accepted(request);
    fire = request.accept_cycle + cfg.fire_delay(request.budget_code);
    meet_clear_log();
    meet_command_at(cancel_command(6), null, fire + offset);
    wait_done(request);
    wait_cycles(30);
    take = cpl_take_cycle;
    $display("tb meet_cancel: cancel at watchdog %0d, completion taken at %0d, status %0d",
             meet_last(meet_cmd_edges) - fire, take - fire, request.status);
    expect_that(request.status inside {StatusCancelled, StatusTimeout},
                "cancel against watchdog completes cancelled or timed out");
    if (request.status == StatusCancelled) begin
      cancelled++;
      expect_that(timed_out == 0, "no cancel wins after a later-or-equal cancel has lost");
    end else timed_out++;
    expect_that(meet_last(meet_cmd_edges) <= take || request.status == StatusTimeout,
                "a cancel after the completion is taken cannot win");
    if (meet_last(meet_cmd_edges) > take) late = 1;
    meet_expect_irq(request.status == StatusTimeout ? 32'h40 : 0, $sformatf(
                    "cancel at watchdog %0d", offset));
    meet_expect_counts($sformatf("cancel at watchdog %0d", offset), CountTimeout,
                       request.status == StatusTimeout ? 1 : 0, CountIdleCancel,
                       meet_last(meet_cmd_edges) > take ? 1 : 0);
    fcmd_ready_rate = 100;
    meet_settle();
    fcmd_ready_rate = 0;
  end
  fcmd_ready_rate = 100;
  expect_that(cancelled > 0 && timed_out > 0 && late,
              "the sweep has cancels that win, cancels that lose, and cancels on the idle tag");
  meet_log = 0;
endtask

// bursts

// a burst on the ID of the given read, the given number of cycles after its last beat,
// finds the ID free
task automatic meet_replay(tvn_tb_read read, int expected_unknown, string what, int gap = 4);
  int unsigned value;
  for (int waited = 0; waited < 20000 && !(burst_active && burst_read == read); waited++)
    @(posedge clk);
  expect_that(burst_active && burst_read == read, {what, ": the burst is on the port"});
  if (gap > 0) begin
    for (int waited = 0; waited < 20000 && read.last_cycle < 0; waited++) @(posedge clk);
    wait_cycles(gap - 1);
  end
  $display("tb %s: %s, then a burst on read ID %0d %0d cycles after its last beat", test_name,
           what, read.read_id, gap);
  $fflush();
  unknown_bursts.push_back(read.read_id);
  for (int waited = 0; waited < 20000 && (unknown_bursts.size() > 0 || burst_active); waited++)
    @(posedge clk);
  wait_cycles(20);
  expect_that(gap > 0 || meet_last(meet_beat0_edges) == read.last_cycle + 1, $sformatf(
              "%s: the burst on read ID %0d starts %0d cycles after the last beat, planned %0d",
              what, read.read_id, meet_last(meet_beat0_edges) - read.last_cycle - 1, gap));
  apb_read(RegCounters + 4 * CountUnknownId, value);
  expect_that(int'(value) == expected_unknown, $sformatf(
              "%s: a burst on read ID %0d after its last beat counts as unknown (UNKNOWN_ID_COUNT %0d, expected %0d)",
              what, read.read_id, value, expected_unknown));
endtask

// a page that decodes to another page's codeword: the decode succeeds and the CRC fails
function automatic tvn_tb_request meet_miscorrecting_request(int tag);
  tvn_tb_request request;
  tvn_tb_request other;
  tvn_tb_attempt attempt;
  int offsets[ReadLevelCount];
  foreach (offsets[i]) offsets[i] = 0;
  for (int tries = 0; tries < 20; tries++) begin
    request = make_request(tag, CellsNormal, 1.0e-3, 0.0, 0);
    other = make_request(tag, CellsNormal, 1.0e-3, 0.0, 0, 16'hFFFF, request.page_type);
    flash.pages[page_key(request.die, request.page_addr, request.cw_index)] = other.page;
    attempt = sb.evaluate(request, flash.read(other.page, request.page_type, offsets), 0, 0);
    if (attempt.kind == AttemptCrcFail && attempt.syndrome_weight > 0) return request;
  end
  sb.error("no page decodes to another page's codeword");
  return request;
endfunction

task automatic test_meet_bursts();
  tvn_tb_request request;
  tvn_tb_request first;
  tvn_tb_read read;
  int unknown;
  string kinds[5] = '{"", "read fault", "short burst", "long burst", "another page's codeword"};
  int counts[5] = '{0, CountReadFault, CountBadLength, CountBadLength, CountMiscorrection};
  int bits[5] = '{0, 32'h10, 32'h08, 32'h08, 32'h20};

  configure(RegIrqEnable, 32'h7F);
  meet_log = 1;

  // unknown ID on an idle block, then the ID of a finished read
  unknown_bursts.push_back(11);
  drain();
  meet_expect_irq(32'h4, "a burst on an unknown read ID");
  meet_expect_counts("a burst on an unknown read ID", CountUnknownId, 1);
  request = make_request(1, CellsClean);
  send(request);
  wait_done(request);
  unknown_bursts.push_back(request.reads[0].read_id);
  drain();
  meet_expect_irq(32'h4, "a burst on a freed read ID");
  meet_expect_counts("a burst on a freed read ID", CountUnknownId, 2);
  meet_settle();

  // one flash error at a time, on a request with no retry, and the ID free right after it
  for (int kind = 1; kind <= 4; kind++) begin
    request = make_request(2, CellsClean, 1.0e-3, 0.0, 0);
    forced_errors.push_back(kind);
    send(request);
    for (int waited = 0; waited < 20000 && request.reads.size() == 0; waited++) @(posedge clk);
    read = meet_read_of(request);
    if (read != null) meet_replay(read, 1, kinds[kind]);
    wait_done(request);
    forced_errors.delete();
    expect_that(request.status == StatusUncorrectable && request.tier == UncorrectableTier &&
                request.reads_used == 1, $sformatf(
                "a %s is a failed attempt that ends a request with no retry (status %0d tier %0d)",
                kinds[kind], request.status, request.tier));
    meet_expect_irq(bits[kind] | 32'h4, kinds[kind]);
    meet_expect_counts(kinds[kind], count_e'(counts[kind]), 1, CountUnknownId, 1);
    meet_settle();
  end

  // a decoder success on another page's codeword
  request = meet_miscorrecting_request(3);
  send(request);
  wait_done(request);
  expect_that(request.status == StatusUncorrectable, "a decode to another page fails its CRC");
  meet_expect_irq(32'h20, "a decoder success then a CRC failure");
  meet_expect_counts("a decoder success then a CRC failure", CountMiscorrection, 1);
  meet_settle();

  // a failed attempt moves on: a fault, then table retry decodes
  request = make_request(4, CellsClean, 1.0e-3, 0.0, 2);
  forced_errors.push_back(1);
  send(request);
  wait_done(request);
  forced_errors.delete();
  expect_that(request.status == StatusOk && request.tier == TierRetry && request.reads_used == 2,
              "a read fault moves the request to its next read");
  meet_expect_irq(32'h10, "a read fault with a retry after it");
  meet_expect_counts("a read fault with a retry after it", CountReadFault, 1);
  meet_settle();

  // faulted, short and long bursts of a cancelled request count nothing, and each frees its
  // ID at its last beat
  unknown = 0;
  for (int kind = 1; kind <= 3; kind++) begin
    request = make_request(5, CellsClean);
    add_rule(request, TierHard, 0, 1500);
    send(request);
    for (int waited = 0; waited < 2000 && request.reads.size() == 0; waited++) @(posedge clk);
    wait_cycles(20);
    send_beat(cancel_command(5));
    wait_done(request);
    expect_that(request.status == StatusCancelled, "the request is cancelled before its burst");
    forced_errors.push_back(kind);
    read = meet_read_of(request);
    unknown++;
    if (read != null) meet_replay(read, unknown, {kinds[kind], " of a cancelled request"});
    forced_errors.delete();
    clear_rules();
    drain();
    meet_expect_irq(32'h4, {kinds[kind], " of a cancelled request"});
    meet_expect_counts({kinds[kind], " of a cancelled request"}, CountUnknownId, unknown);
  end
  meet_settle();

  // the same for a request that timed out
  for (int kind = 1; kind <= 3; kind++) begin
    request = make_request(6, CellsClean, 1.0e-3, 0.0, 8, budget_for_fire(200));
    add_rule(request, TierHard, 0, 1500);
    send(request);
    wait_done(request);
    expect_that(request.status == StatusTimeout, "the request times out before its burst");
    forced_errors.push_back(kind);
    read = meet_read_of(request);
    if (read != null) meet_replay(read, 1, {kinds[kind], " of a timed-out request"});
    forced_errors.delete();
    clear_rules();
    drain();
    meet_expect_irq(32'h44, {kinds[kind], " of a timed-out request"});
    meet_expect_counts({kinds[kind], " of a timed-out request"}, CountTimeout, 1, CountUnknownId, 1);
    meet_settle();
  end

  // a short soft burst fails tier 3, its other reads come back faulted after the discard and
  // count nothing, and the ladder goes on with tier 4
  soft_only_ladder();
  for (int kind = 2; kind <= 3; kind++) begin
    request = soft2_request(7, Soft2Ber, 10);
    for (int i = 0; i < Soft2Reads; i++)
      add_rule(request, TierSoft2, i, HeldReadDelay, i > 0, 0);
    send(request);
    wait_soft_reads_waiting(request);
    forced_errors.push_back(kind);
    release_read(request, 0, cycle);
    wait_tier_read(request, TierSoft3, 0);
    forced_errors.delete();
    release_read(request, 1, cycle);
    release_read(request, 2, cycle + 100);
    wait_done(request, 400000);
    drain();
    $display("tb meet_bursts: %s in tier 3, then status %0d tier %0d after %0d reads",
             kinds[kind], request.status, request.tier, request.reads_used);
    expect_that(request.tier >= TierSoft3 && request.reads_used >= 1 + Soft2Reads,
                "a wrong-length soft burst fails the tier and the ladder goes on with tier 4");
    meet_expect_irq(32'h08, {kinds[kind], " in a soft tier"});
    meet_expect_counts({kinds[kind], " in a soft tier"}, CountBadLength, 1);
    clear_rules();
    meet_settle();
  end
  configure(RegRetryEntries, 32'h4444444);
  meet_log = 0;
endtask

// A burst whose first beat follows the last beat of the previous burst on the same read ID,
// one case at a time, because a failure here stops the simulation in the design's checkers.
task automatic test_meet_id_reuse();
  tvn_tb_request request;
  tvn_tb_read read;
  string kinds[6] = '{"clean burst", "read fault", "short burst", "long burst",
                      "another page's codeword", "burst of a cancelled request"};
  configure(RegIrqEnable, 32'h7F);
  meet_log = 1;
  for (int kind = 0; kind < 6; kind++) begin
    $display("tb meet_id_reuse: %s, then a burst on its read ID in the next cycle", kinds[kind]);
    $fflush();
    request = make_request(2, CellsClean, 1.0e-3, 0.0, 0);
    if (kind == 5) add_rule(request, TierHard, 0, 1500);
    else if (kind > 0) forced_errors.push_back(kind);
    send(request);
    for (int waited = 0; waited < 20000 && request.reads.size() == 0; waited++) @(posedge clk);
    if (kind == 5) begin
      wait_cycles(20);
      send_beat(cancel_command(2));
      wait_done(request);
    end
    read = meet_read_of(request);
    if (read != null) meet_replay(read, 1, kinds[kind], 0);
    wait_done(request);
    forced_errors.delete();
    clear_rules();
    drain();
    expect_that(request.status == (kind == 0 ? StatusOk : (kind == 5 ? StatusCancelled :
                                                            StatusUncorrectable)), $sformatf(
                "%s: status %0d", kinds[kind], request.status));
    meet_expect_counts(kinds[kind], CountUnknownId, 1, kind == 1 ? CountReadFault :
                       (kind == 2 || kind == 3 ? CountBadLength :
                        (kind == 4 ? CountMiscorrection : CountKinds)), 1);
    meet_settle();
  end
  meet_log = 0;
endtask

// interrupt status

// Edges from a command or a first flash beat to the irq edge it causes, and from the access
// edge of a W1C write to the irq edge it causes. The irq line follows IRQ_STATUS through one
// fixed path, so equal irq edges mean equal status edges.
longint meet_command_to_irq;
longint meet_burst_to_irq;
longint meet_write_to_irq;

task automatic meet_calibrate_irq();
  int unsigned unused;
  bit slave_error;
  longint at;

  meet_clear_log();
  at = cycle + 10;
  meet_command_at(128'hFF, null, at);
  wait_cycles(40);
  meet_command_to_irq = meet_last(meet_irq_rises) - meet_last(meet_cmd_edges);
  meet_clear_log();
  meet_apb(1, RegIrqStatus, 32'h2, unused, slave_error);
  wait_cycles(10);
  meet_write_to_irq = meet_last(meet_irq_falls) - meet_access_end;
  meet_clear_log();
  at = cycle + 10;
  meet_unknown_burst_at(21, at);
  wait_cycles(BurstBeats + 40);
  meet_burst_to_irq = meet_last(meet_irq_rises) - meet_last(meet_beat0_edges);
  apb_write(RegIrqStatus, 32'h4);
  $display("tb meet_irq: irq follows an unknown opcode by %0d edges, a first flash beat of an unknown ID by %0d, a W1C access by %0d",
           meet_command_to_irq, meet_burst_to_irq, meet_write_to_irq);
  expect_that(meet_command_to_irq > 0 && meet_burst_to_irq > 0 && meet_write_to_irq >= 0,
              "every calibration event moves irq");
  meet_settle();
endtask

task automatic test_meet_irq();
  int unsigned value;
  int unsigned unused;
  bit slave_error;
  longint at;
  longint event_edge;
  longint clear_edge;
  int met;

  meet_log = 1;

  // each event alone: its bit with irq masked, then enabled, then cleared by W1C of its own bit
  for (int index = 0; index < 7; index++) begin
    configure(RegIrqEnable, 0);
    meet_event(index);
    meet_expect_irq(32'(1 << index), $sformatf("event %0d with every bit masked", index));
    meet_expect_counts($sformatf("event %0d alone", index), count_e'(index < 2 ? index : index + 1),
                       1);
    configure(RegIrqEnable, 32'h7F & ~(32'(1 << index)));
    wait_cycles(4);
    expect_that(!irq, $sformatf("event %0d: irq stays low with only other bits enabled", index));
    configure(RegIrqEnable, 32'(1 << index));
    wait_cycles(4);
    expect_that(irq, $sformatf("event %0d: irq rises when its bit is enabled", index));
    apb_write(RegIrqStatus, 32'h7F & ~(32'(1 << index)));
    meet_expect_irq(32'(1 << index), $sformatf("event %0d after a W1C of every other bit", index));
    apb_write(RegIrqStatus, 32'(1 << index));
    meet_expect_irq(0, $sformatf("event %0d after a W1C of its bit", index));
    meet_settle();
  end

  configure(RegIrqEnable, 32'h7F);
  meet_calibrate_irq();

  // an unknown opcode and a burst on an unknown ID whose status edges close in on each other
  met = 0;
  for (int shift = -3; shift <= 3; shift++) begin
    meet_clear_log();
    at = cycle + 20 + (meet_burst_to_irq > meet_command_to_irq ?
                       meet_burst_to_irq - meet_command_to_irq : 0);
    fork
      meet_command_at(128'hFF, null, at);
      meet_unknown_burst_at(22, at + meet_command_to_irq - meet_burst_to_irq + shift);
    join
    wait_cycles(BurstBeats + 40);
    event_edge = meet_last(meet_cmd_edges) + meet_command_to_irq;
    if (event_edge == meet_last(meet_beat0_edges) + meet_burst_to_irq) met++;
    $display("tb meet_irq: unknown opcode and unknown ID %0d edges apart at the status",
             meet_last(meet_beat0_edges) + meet_burst_to_irq - event_edge);
    meet_expect_irq(32'h6, $sformatf(
                    "an unknown opcode and an unknown ID %0d edges apart at the status",
                    meet_last(meet_beat0_edges) + meet_burst_to_irq - event_edge));
    meet_expect_counts("an unknown opcode and an unknown ID together", CountBadOpcode, 1,
                       CountUnknownId, 1);
    meet_settle();
  end
  expect_that(met > 0, "two events reach the interrupt status in one cycle");

  // W1C of bit 1 against a new unknown opcode, the bit set beforehand
  met = 0;
  for (int shift = -3; shift <= 3; shift++) begin
    send_beat(128'hFF);
    wait_cycles(30);
    meet_clear_log();
    clear_edge = cycle + 20;
    fork
      meet_apb(1, RegIrqStatus, 32'h2, unused, slave_error, clear_edge);
      meet_command_at(128'hFF, null, clear_edge + meet_write_to_irq - meet_command_to_irq + shift);
    join
    clear_edge = meet_access_end + meet_write_to_irq;
    wait_cycles(30);
    event_edge = meet_last(meet_cmd_edges) + meet_command_to_irq;
    if (event_edge == clear_edge) met++;
    $display("tb meet_irq: W1C and event %0d edges apart at the status", event_edge - clear_edge);
    meet_expect_irq(event_edge >= clear_edge ? 32'h2 : 32'h0, $sformatf(
                    "a W1C and a new event %0d edges apart at the status", event_edge - clear_edge));
    meet_expect_counts("W1C against an event", CountBadOpcode, 2);
    meet_settle();
  end
  expect_that(met > 0, "a W1C and an event of its bit reach the status in one cycle");

  // A counter clear against a new event of that counter, with two events counted before.
  // The counter is taken to see its event in the cycle the event's status bit is set, and its
  // clear to land like a W1C, both from the same pulse and the same access phase.
  met = 0;
  for (int shift = -3; shift <= 3; shift++) begin
    send_beat(128'hFF);
    send_beat(128'hFF);
    wait_cycles(30);
    apb_write(RegIrqStatus, 32'h2);
    meet_clear_log();
    clear_edge = cycle + 20;
    fork
      meet_apb(1, RegCounters + 4 * CountBadOpcode, 32'h1234_5678, unused, slave_error, clear_edge);
      meet_command_at(128'hFF, null, clear_edge + meet_write_to_irq - meet_command_to_irq + shift);
    join
    clear_edge = meet_access_end + meet_write_to_irq;
    wait_cycles(30);
    event_edge = meet_last(meet_irq_rises);
    if (event_edge == clear_edge) met++;
    apb_read(RegCounters + 4 * CountBadOpcode, value);
    $display("tb meet_irq: counter clear and event %0d edges apart, BAD_OPCODE_COUNT %0d",
             event_edge - clear_edge, value);
    expect_that(value == (event_edge >= clear_edge ? 1 : 0), $sformatf(
                "BAD_OPCODE_COUNT %0d after a clear and an event %0d edges apart", value,
                event_edge - clear_edge));
    sb.count_low[CountBadOpcode] = int'(value);
    sb.count_high[CountBadOpcode] = int'(value);
    meet_settle();
  end
  expect_that(met > 0, "a counter clear and an event of that counter meet in one cycle");
  meet_log = 0;
endtask

// registers

// idle registers: offset, reset value and writable bits
localparam int MeetIdleCount = 8;
localparam int MeetIdleAddr[MeetIdleCount] = '{
    'h020, 'h024, 'h028, 'h02C, 'h030, 'h034, 'h038, 'h068
};
localparam int unsigned MeetIdleReset[MeetIdleCount] = '{
    32'h100, 32'h3, 32'h141410, 32'h4444444, 32'h404, 32'h200409, 32'h8, 32'h400
};
localparam int unsigned MeetIdleMask[MeetIdleCount] = '{
    32'hFFFF, 32'h3, 32'h3F3F3F, 32'hFFFFFFF, 32'hF0F, 32'hFFFF0F0F, 32'hF, 32'hF01
};

function automatic int unsigned meet_build_word();
  return {16'(Z), 13'd0, EnableStats, EnableTracker, EnableBitFlip};
endfunction

// reset value of every register, each table word and the whole statistics window
task automatic meet_expect_reset_values(string what);
  meet_expect_reg(RegId, 32'h54564E01, what);
  meet_expect_reg(RegBuild, meet_build_word(), what);
  meet_expect_reg(RegStatus, 32'h1, what);
  meet_expect_reg(RegIrqStatus, 0, what);
  meet_expect_reg(RegIrqEnable, 0, what);
  for (int i = 0; i < MeetIdleCount; i++)
    meet_expect_reg(MeetIdleAddr[i], MeetIdleReset[i], what);
  for (int i = 0; i < CountKinds; i++) meet_expect_reg(RegCounters + 4 * i, 0, what);
  meet_expect_reg(RegRebuildPageBits, 0, what);
  meet_expect_reg(RegRebuildStatus, 0, what);
  for (int i = 0; i < RebuildCountKinds; i++) meet_expect_reg(RegRebuildCounters + 4 * i, 0, what);
  for (int d = 0; d < StripeCount; d++) meet_expect_reg(RegStripeMembers + 4 * d, 0, what);
  for (int word = 0; word < 8 * PageTypeCount; word++)
    meet_expect_reg(RegRetryTable + 4 * word, {4{8'(((word % 8) / 2 + 1) * 4 * ((word % 2) == 0 ? -1 : 1))}},
                    what);
  for (int word = 0; word < 24 * PageTypeCount; word++)
    meet_expect_reg(RegLlrTable + 4 * word, word % 3 == 0 ? 32'h000000C4 :
                    (word % 3 == 1 ? 32'h0000AE26 : 32'hADEF1236), what);
  for (int word = 0; word < StatsWords; word++) meet_expect_reg(RegStats + 4 * word, 0, what);
endtask

task automatic test_meet_registers();
  tvn_tb_request request;
  tvn_tb_request holders[3];
  int unsigned value;
  int unsigned pattern;
  int unsigned unused;
  bit slave_error;
  int waits;
  longint waited;
  bit idle;
  int unmapped[16] = '{'h018, 'h01C, 'h03C, 'h088, 'h0BC, 'h100, 'h1FC, 'h2E0, 'h3FC, 'h6A0,
                       'h7FC, 'hA00, 'hFFC, 'h1800, 'h1C00, 'h1FFC};
  int unsigned patterns[3] = '{32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'h0};

  meet_expect_reset_values("reset value");

  // read-only registers ignore writes
  apb_write(RegId, 32'hFFFF_FFFF);
  apb_write(RegBuild, 32'hFFFF_FFFF);
  apb_write(RegStatus, 32'hFFFF_FFFF);
  meet_expect_reg(RegId, 32'h54564E01, "ID after a write");
  meet_expect_reg(RegBuild, meet_build_word(), "BUILD after a write");
  meet_expect_reg(RegStatus, 32'h1, "STATUS after a write");

  // every field takes exactly the bits written, unlisted bits read zero
  foreach (patterns[p]) begin
    for (int i = 0; i < MeetIdleCount; i++) begin
      apb_write(MeetIdleAddr[i], patterns[p]);
      meet_expect_reg(MeetIdleAddr[i], patterns[p] & MeetIdleMask[i],
                      "an idle register after a write");
    end
    apb_write(RegIrqEnable, patterns[p]);
    meet_expect_reg(RegIrqEnable, patterns[p] & 32'h3FF, "IRQ_ENABLE after a write");
    apb_write(RegRebuildPageBits, patterns[p]);
    meet_expect_reg(RegRebuildPageBits, patterns[p] & 32'h1F, "REBUILD_PAGE_BITS after a write");
    for (int d = p; d < StripeCount; d += 4) begin
      apb_write(RegStripeMembers + 4 * d, patterns[p]);
      // the shadow takes the write on the edge that ends the access, after this task resumes
      @(posedge clk);
      meet_expect_reg(RegStripeMembers + 4 * d, {24'(cfg.stripe_writes[d]), 2'b00, patterns[p][5:0]},
                      "STRIPE_MEMBERS after a write");
      apb_write(RegStripeMember + 'h80 * d + 4 * (31 - p), patterns[p] ^ d);
      meet_expect_reg(RegStripeMember + 'h80 * d + 4 * (31 - p), (patterns[p] ^ d) & 32'h1FFF_FFFF,
                      "a STRIPE_MEMBER word after a write");
    end
    for (int word = p; word < 8 * PageTypeCount; word += 5) begin
      apb_write(RegRetryTable + 4 * word, patterns[p] ^ word);
      meet_expect_reg(RegRetryTable + 4 * word, patterns[p] ^ word, "a retry-table word after a write");
    end
    for (int word = p; word < 24 * PageTypeCount; word += 7) begin
      apb_write(RegLlrTable + 4 * word, patterns[p] ^ (word << 8));
      meet_expect_reg(RegLlrTable + 4 * word, patterns[p] ^ (word << 8), "an LLR word after a write");
    end
  end
  reset_dut();
  configure(RegIrqEnable, 0);

  // the two low address bits are ignored
  for (int low = 1; low < 4; low++) meet_expect_reg(RegId + low, 32'h54564E01, "ID at an unaligned address");
  apb_write(RegIrqEnable + 3, 32'h55);
  meet_expect_reg(RegIrqEnable, 32'h55, "IRQ_ENABLE written at an unaligned address");
  apb_write(RegIrqEnable, 0);

  // unmapped addresses: PSLVERR, zero read data, no wait state and no effect
  foreach (unmapped[i]) begin
    apb_waits_measure(0, unmapped[i], waits);
    expect_that(waits == 0, $sformatf("an unmapped read of 0x%03h waits %0d cycles", unmapped[i], waits));
    apb_read(unmapped[i], value, 1);
    expect_that(value == 0, $sformatf("unmapped 0x%03h reads 0x%08h", unmapped[i], value));
    apb_write(unmapped[i], 32'hFFFF_FFFF, 1);
  end
  meet_expect_reset_values("reset value after unmapped writes");

  // three busy tags: STATUS counts them, idle registers refuse writes and keep their values,
  // the others take them
  fcmd_ready_rate = 0;
  foreach (holders[i]) begin
    holders[i] = make_request(20 + i, CellsClean);
    send(holders[i]);
    wait_accepted(holders[i]);
  end
  meet_expect_reg(RegStatus, 32'h0000_0300, "STATUS with three busy tags");
  for (int i = 0; i < MeetIdleCount; i++) begin
    apb_write(MeetIdleAddr[i], ~MeetIdleReset[i], 1);
    meet_expect_reg(MeetIdleAddr[i], MeetIdleReset[i],
                    "an idle register after a refused write");
  end
  apb_write(RegRetryTable + 4 * 9, 32'h1234_5678, 1);
  meet_expect_reg(RegRetryTable + 4 * 9, cfg.retry_table[1][1], "a retry-table word after a refused write");
  apb_write(RegLlrTable + 4 * 50, 32'h1234_5678, 1);
  meet_expect_reg(RegLlrTable + 4 * 50, cfg.llr_table[2][0][2], "an LLR word after a refused write");
  configure(RegIrqEnable, 32'h7F);
  meet_expect_reg(RegIrqEnable, 32'h7F, "IRQ_ENABLE written while busy");
  apb_write(RegRebuildPageBits, 32'h6);
  meet_expect_reg(RegRebuildPageBits, 32'h6, "REBUILD_PAGE_BITS written while busy with no rebuild");
  apb_write(RegStripeMembers + 4 * 5, 32'h2);
  meet_expect_reg(RegStripeMembers + 4 * 5, {24'd2, 8'h02},
                  "STRIPE_MEMBERS written while busy with no rebuild");
  meet_expect_reg(RegStripeMembers + 4 * 6, {24'd1, 8'h00},
                  "another descriptor after a REBUILD_PAGE_BITS write");
  send_beat(cancel_command(30));
  wait_cycles(20);
  apb_write(RegCounters + 4 * CountIdleCancel, 32'hFFFF_FFFF);
  apb_write(RegIrqStatus, 32'h3FF);
  apb_write(RegStats + 4 * StatsStatus, 32'hFFFF_FFFF);
  sb.clear_counts();
  meet_expect_counts("a counter cleared while busy");
  meet_expect_irq(0, "IRQ_STATUS cleared while busy");
  fcmd_ready_rate = 100;
  foreach (holders[i]) wait_done(holders[i]);
  drain();

  // no tag busy but a read ID still allocated: STATUS.IDLE is 0 and idle writes are refused
  request = make_request(24, CellsClean);
  add_rule(request, TierHard, 0, 3000);
  send(request);
  for (int i = 0; i < 3000 && request.reads.size() == 0; i++) @(posedge clk);
  wait_cycles(20);
  send_beat(cancel_command(24));
  wait_done(request);
  wait_cycles(600);
  expect_that(request.reads[0].last_cycle < 0, "the cancelled request's read is still outstanding");
  meet_expect_reg(RegStatus, 0, "STATUS with no busy tag and a read ID allocated");
  apb_write(RegErasedThreshold, 32'h55, 1);
  meet_expect_reg(RegErasedThreshold, 32'h100, "ERASED_THRESHOLD after a write refused for a read ID");
  wait_read_returned(request);
  clear_rules();
  wait_status_idle(IdleBound, idle, waited);
  expect_that(idle, "STATUS.IDLE returns after the burst ends");
  configure(RegErasedThreshold, 32'h55);
  meet_expect_reg(RegErasedThreshold, 32'h55, "ERASED_THRESHOLD written once idle again");
  configure(RegErasedThreshold, 32'h100);

  // a write of any value clears only the addressed counter
  for (int i = 0; i < 3; i++) send_beat(cancel_command(i));
  for (int i = 0; i < 2; i++) send_beat(128'hFF);
  wait_cycles(30);
  meet_expect_counts("idle cancels and unknown opcodes", CountIdleCancel, 3, CountBadOpcode, 2);
  apb_write(RegCounters + 4 * CountIdleCancel, 32'h0);
  meet_expect_counts("after a zero written to IDLE_CANCEL_COUNT", CountBadOpcode, 2);
  apb_write(RegCounters + 4 * CountBadOpcode, 32'h8000_0001);
  meet_expect_counts("after a write to BAD_OPCODE_COUNT");
  sb.clear_counts();

  // a statistics write clears only its word
  for (int i = 0; i < 3; i++) begin
    request = make_request(i, CellsClean, 1.0e-3, 0.0, 8, 16'hFFFF, -1, 9);
    send(request);
    wait_done(request);
  end
  check_stats();
  apb_write(RegStats + 4 * (StatsStatus + StatusOk), 32'hDEAD_BEEF);
  sb.stats_low[StatsStatus+StatusOk] = 0;
  sb.stats_high[StatsStatus+StatusOk] = 0;
  check_stats();
  if (EnableStats) meet_expect_reg(RegStats + 4 * (StatsDie + 9), 3, "die 9 completions");
  apb_write(RegIrqEnable, 0);
  cfg.irq_enable = 0;
endtask

// statistics read against a completion taken around its access phase

task automatic test_meet_stats();
  tvn_tb_request request;
  int unsigned value;
  int unsigned prior;
  int unsigned after;
  int unsigned unused;
  bit slave_error;
  longint access;
  longint access_start;
  longint access_end;
  longint taken;
  int words[3];
  int word;
  int seen[3];

  seen = '{0, 0, 0};
  for (int round = 0; round < 27; round++) begin
    int shift;
    shift = round % 9 - 4;
    request = make_request(3, CellsClean, 1.0e-3, 0.0, 8, 16'hFFFF, -1, round % 32);
    words = '{StatsStatus + StatusOk, StatsTier + TierHard, StatsDie + request.die};
    word = words[round / 9];
    cpl_ready_rate = 0;
    send(request);
    while (!(cpl_tvalid && int'(cpl_tdata[4:0]) == request.tag)) @(posedge clk);
    apb_read(RegStats + 4 * word, prior);
    access = cycle + 12;
    cpl_ready_at = access + shift - 1;
    meet_apb(0, RegStats + 4 * word, 0, value, slave_error, access);
    access_start = meet_access_start;
    access_end = meet_access_end;
    meet_wait_until(access + shift + 4);
    cpl_ready_rate = 100;
    wait_done(request);
    taken = cpl_take_cycle;
    apb_read(RegStats + 4 * word, after);
    expect_that(access_start == access && access_end == access + 2 && taken == access + shift,
                $sformatf("access at edge %0d to %0d and completion at %0d, planned %0d and %0d",
                          access_start, access_end, taken, access, access + shift));
    $display("tb meet_stats: %s read, completion taken %0d edges from its access phase, %0d prior, %0d read, %0d after",
             sb.stats_name(word), taken - access_start, prior, value, after);
    if (!EnableStats) begin
      expect_that(prior == 0 && value == 0 && after == 0, "statistics read zero without the counters");
      continue;
    end
    expect_that(after == prior + 1, $sformatf("%s counts the completion", sb.stats_name(word)));
    if (taken < access_start) begin
      seen[0]++;
      expect_that(value == prior + 1, $sformatf(
                  "a read includes a completion taken %0d edges before its access phase",
                  access_start - taken));
    end else if (taken < access_end) begin
      seen[1]++;
      expect_that(value == prior || value == prior + 1, "a read during the wait states");
    end else begin
      seen[2]++;
      expect_that(value == prior, $sformatf(
                  "a read excludes a completion taken %0d edges after its access phase ended",
                  taken - access_end));
    end
  end
  if (EnableStats) expect_that(seen[0] > 0 && seen[1] > 0 && seen[2] > 0,
                               "completions before, during and after the access phase");
  check_stats();
endtask

// soft buffers and sweep slots all held

task automatic test_meet_soft_wait();
  tvn_tb_request holders[2];
  tvn_tb_request waiting;
  tvn_tb_request queued[2];
  longint fire;

  configure(RegIrqEnable, 32'h40);
  configure(RegIterLimits, 32'h0014_1404);
  soft_only_ladder();

  // both soft buffers held by reads kept at the channel
  foreach (holders[i]) begin
    holders[i] = soft2_request(1 + i, Soft2Ber, 3);
    for (int r = 0; r < Soft2Reads; r++) add_rule(holders[i], TierSoft2, r, HeldReadDelay);
    send(holders[i]);
  end
  foreach (holders[i]) wait_soft_reads_waiting(holders[i]);

  // a third request waits for a buffer until its watchdog fires
  waiting = soft2_request(3, Soft2Ber, 3);
  waiting.budget_code = budget_for_fire(4000);
  send(waiting);
  wait_accepted(waiting);
  fire = waiting.accept_cycle + cfg.fire_delay(waiting.budget_code);
  wait_done(waiting);
  $display("tb meet_soft_wait: waiting request status %0d tier %0d reads %0d, completion %0d cycles after its watchdog",
           waiting.status, waiting.tier, waiting.reads_used, waiting.complete_cycle - fire);
  expect_that(waiting.status == StatusTimeout && waiting.reads_used == 1 &&
              waiting.tier == TierHard && read_at(waiting, TierSoft2, 0) == null,
              "a request waiting for a soft buffer sends no soft read and times out in tier 0");
  meet_expect_irq(32'h40, "a timeout while waiting for a soft buffer");
  meet_expect_counts("a timeout while waiting for a soft buffer", CountTimeout, 1);

  // two more wait, and both are served once the holders finish
  foreach (queued[i]) begin
    queued[i] = soft2_request(4 + i, Soft2Ber, 3);
    send(queued[i]);
  end
  foreach (queued[i]) wait_read_returned(queued[i]);
  wait_cycles(3000);
  foreach (queued[i])
    expect_that(read_at(queued[i], TierSoft2, 0) == null, "no soft read while both buffers are held");
  foreach (holders[i])
    for (int r = 0; r < Soft2Reads; r++) release_read(holders[i], r, cycle);
  foreach (holders[i]) wait_done(holders[i], 400000);
  foreach (queued[i]) wait_done(queued[i], 400000);
  foreach (holders[i])
    expect_that(holders[i].status == StatusOk && holders[i].tier == TierSoft2, "the holders decode");
  foreach (queued[i])
    expect_that(queued[i].status == StatusOk && queued[i].tier == TierSoft2,
                "both waiting requests get a buffer and decode");
  clear_rules();
  meet_settle();

  // both sweep slots held by a slow first sweep read, and a third sweep times out waiting
  if (EnableTracker) begin
    foreach (holders[i]) begin
      holders[i] = flat_request(6 + i);
      add_rule(holders[i], TierValley, 0, HeldReadDelay);
      send(holders[i]);
    end
    foreach (holders[i]) wait_tier_read(holders[i], TierValley, 0);
    waiting = flat_request(8, budget_for_fire(3000));
    send(waiting);
    wait_done(waiting);
    expect_that(waiting.status == StatusTimeout && read_at(waiting, TierValley, 0) == null,
                "a request waiting for a sweep slot sends no sweep read and times out");
    expect_that(waiting.tier == TierHard && waiting.reads_used == 1, $sformatf(
                "a request that times out waiting for a sweep slot reports tier 0 and one read (tier %0d, reads %0d)",
                waiting.tier, waiting.reads_used));
    meet_expect_irq(32'h40, "a timeout while waiting for a sweep slot");
    meet_expect_counts("a timeout while waiting for a sweep slot", CountTimeout, 1);
    foreach (holders[i]) send_beat(cancel_command(holders[i].tag));
    foreach (holders[i]) wait_done(holders[i]);
    foreach (holders[i])
      expect_that(holders[i].status == StatusCancelled, "the sweep holders are cancelled");
    foreach (outstanding[k]) outstanding[k].ready_cycle = cycle;
    clear_rules();
    meet_settle();
  end
endtask

// reset

// Reset held for the given number of edges, driven from the falling edge. A command queued
// here is presented for the first edge after reset, and an APB transfer to the given address
// has its setup phase in that first cycle. The outputs are sampled in the first cycle too.
task automatic meet_reset(int length, tvn_tb_request command, bit write, int addr,
                          int unsigned data, output int unsigned read_data,
                          output bit slave_error, output bit ready_at_release);
  @(negedge clk);
  rst_n = 1'b0;
  psel = 1'b0;
  penable = 1'b0;
  clear_channel();
  cmd_beats.delete();
  cmd_requests.delete();
  forced_errors.delete();
  clear_rules();
  sb.on_reset();
  cfg.reset();
  if (command != null) send(command);
  repeat (length) @(negedge clk);
  expect_that(!cmd_tready && !fdata_tready && !pready && !fcmd_valid && !out_tvalid &&
              !cpl_tvalid && !irq, "every ready, valid and irq is low in the last cycle of reset");
  rst_n = 1'b1;
  psel = 1'b1;
  pwrite = write;
  paddr = 13'(addr);
  pwdata = data;
  #0.5;
  ready_at_release = cmd_tready && pready;
  @(negedge clk);
  penable = 1'b1;
  do @(posedge clk); while (!pready);
  read_data = prdata;
  slave_error = pslverr;
  psel <= 1'b0;
  penable <= 1'b0;
endtask

// the block holds every kind of work: reads at the channel, a burst half sent, a result
// waiting for the output port, a completion waiting, soft buffers and sweep slots reserved
task automatic meet_load(int first_tag, output tvn_tb_request requests[$]);
  tvn_tb_request request;
  expect_idle("the traffic before a reset");
  soft_only_ladder();
  configure(RegIterLimits, 32'h0014_1404);
  configure(RegIrqEnable, 32'h7F);
  unknown_bursts.push_back(31);
  send_beat(cancel_command(first_tag + 25));
  send_beat(128'hFF);
  read_time = 400;
  for (int i = 0; i < 2; i++) begin
    request = soft2_request(first_tag + i, Soft2Ber, 3);
    for (int r = 0; r < Soft2Reads; r++) add_rule(request, TierSoft2, r, HeldReadDelay);
    requests.push_back(request);
    send(request);
  end
  for (int i = 2; i < 4; i++) begin
    request = flat_request(first_tag + i);
    add_rule(request, TierValley, 0, HeldReadDelay);
    requests.push_back(request);
    send(request);
  end
  for (int i = 4; i < 16; i++) begin
    request = make_request(first_tag + i, i < 10 ? CellsClean : CellsNormal, 3.0e-3);
    requests.push_back(request);
    send(request);
  end
  for (int waited = 0; waited < 60000 && !(read_at(requests[1], TierSoft2, 2) != null &&
       (!EnableTracker || (read_at(requests[2], TierValley, 0) != null &&
                           read_at(requests[3], TierValley, 0) != null))); waited++)
    @(posedge clk);
  expect_that(read_at(requests[1], TierSoft2, 2) != null && (!EnableTracker ||
              (read_at(requests[2], TierValley, 0) != null && read_at(requests[3], TierValley, 0) != null)),
              "both soft buffers and both sweep slots are held before reset");

  // a result held at the output port, a burst paused in its middle, completions held
  out_ready_rate = 0;
  cpl_ready_rate = 0;
  request = make_request(first_tag + 16, CellsClean);
  requests.push_back(request);
  send(request);
  for (int waited = 0; waited < 20000 && !out_tvalid; waited++) @(posedge clk);
  pause_at_beat = BurstBeats / 2;
  for (int i = 17; i < 19; i++) begin
    request = make_request(first_tag + i, CellsClean);
    requests.push_back(request);
    send(request);
  end
  for (int i = 19; i < 21; i++) send(make_request(first_tag + i, CellsClean, 1.0e-3, 0.0, 8, 0));
  for (int waited = 0; waited < 20000 && !(cpl_tvalid && burst_paused); waited++) @(posedge clk);
  $display("tb meet_reset: reset with output %0d, completion %0d, burst paused %0d, %0d reads at the channel",
           out_tvalid, cpl_tvalid, burst_paused, outstanding.size());
  expect_that(out_tvalid && cpl_tvalid && burst_paused && outstanding.size() > 4,
              "output, completion and flash ports are busy when reset asserts");
endtask

task automatic meet_expect_quiet(int cycles, string what);
  bit moved;
  moved = 0;
  repeat (cycles) begin
    @(posedge clk);
    if (fcmd_valid || out_tvalid || cpl_tvalid) moved = 1;
  end
  expect_that(!moved, $sformatf("%s: no flash command, output beat or completion for %0d cycles",
                                what, cycles));
endtask

task automatic test_meet_reset();
  tvn_tb_request requests[$];
  tvn_tb_request fresh;
  tvn_tb_request recovered;
  tvn_tb_request probe;
  tvn_tb_read stale[$];
  tvn_tb_read ghost;
  int unsigned value;
  bit slave_error;
  bit ready;
  int found;
  int levels[$];

  // alone: each register read in the first cycle after a reset of an idle block whose
  // registers, counters and interrupt status were all moved off their reset values
  for (int round = 0; round < 6 + MeetIdleCount; round++) begin
    int addr;
    int unsigned expected;
    for (int i = 0; i < MeetIdleCount; i++) configure(MeetIdleAddr[i], ~MeetIdleReset[i]);
    configure(RegIrqEnable, 32'h7F);
    apb_write(RegRebuildPageBits, 32'h9);
    apb_write(RegStripeMembers + 4 * (round % StripeCount), 32'h3);
    configure(RegLlrTable + 4 * 77, 32'h1357_9BDF);
    configure(RegRetryTable + 4 * 33, 32'h0102_0304);
    send_beat(cancel_command(round));
    send_beat(128'hFF);
    fresh = make_request(round, CellsClean);
    send(fresh);
    wait_done(fresh);
    drain();
    case (round)
      0: begin addr = RegIrqStatus; expected = 0; end
      1: begin addr = RegIrqEnable; expected = 0; end
      2: begin addr = RegCounters + 4 * CountBadOpcode; expected = 0; end
      3: begin addr = RegStats + 4 * (StatsDie + fresh.die); expected = 0; end
      4: begin addr = RegRebuildPageBits; expected = 0; end
      5: begin addr = RegStripeMembers + 4 * round; expected = 0; end
      default: begin
        addr = MeetIdleAddr[round-6];
        expected = MeetIdleReset[round-6];
      end
    endcase
    meet_reset(1 + round % 8, null, 0, addr, 0, value, slave_error, ready);
    expect_that(ready, "cmd_tready and pready are high in the first cycle after reset");
    expect_that(value == expected && !slave_error, $sformatf(
                "0x%03h read in the first cycle after a %0d-cycle reset returns 0x%08h, expected 0x%08h",
                addr, 1 + round % 8, value, expected));
  end
  meet_expect_reset_values("after a reset of an idle block");

  // Alone: the offset history of a die written by a table-retry success. Hard decodes are cut
  // to two iterations so that the reads that fail do so quickly, except without the
  // bit-flipping decoder, where two min-sum iterations would fail every read.
  configure(RegIterLimits, EnableBitFlip ? 32'h0014_1402 : 32'h0014_1410);
  found = 0;
  for (int attempt = 0; attempt < 12 && !found; attempt++) begin
    recovered = make_request(1, CellsNormal, 1.0e-3, 32.0, 8, 16'hFFFF, 3, 5);
    send(recovered);
    wait_done(recovered);
    found = recovered.status == StatusOk && recovered.tier == TierRetry;
  end
  expect_that(found, "a shifted page on die 5 recovers in table retry");
  probe = make_request(2, CellsClean, 1.0e-3, 0.0, 8, 16'hFFFF, 3, 5);
  send(probe);
  wait_done(probe);
  levels = page_levels(3);
  if (EnableTracker)
    expect_that(probe.reads[0].offsets[levels[0]-1] != 0, "die 5 history is written before the reset");
  else
    for (int i = 0; i < ReadLevelCount; i++)
      expect_that(probe.reads.size() > 0 && probe.reads[0].offsets[i] == 0,
                  "the history of die 5 stays zero without the tracker");
  fresh = make_request(3, CellsClean, 1.0e-3, 0.0, 8, 16'hFFFF, 3, 5);
  meet_reset(2, fresh, 0, RegStatus, 0, value, slave_error, ready);
  expect_that(ready && value == 32'h100, $sformatf(
              "STATUS 0x%08h in the access after a read taken in the first cycle, expected one busy tag",
              value));
  expect_that(fresh.accept_cycle == release_cycle, "a read waiting at reset is taken in the first cycle");
  wait_done(fresh);
  for (int i = 0; i < ReadLevelCount; i++)
    expect_that(fresh.reads.size() > 0 && fresh.reads[0].offsets[i] == 0,
                "the history of die 5 reads zero after reset");

  // mid-traffic: nothing completes after reset, every register is back, and the read IDs,
  // soft buffers and sweep slots are all free
  meet_load(0, requests);
  meet_reset(3, null, 0, RegStatus, 0, value, slave_error, ready);
  expect_that(ready && value == 32'h1, $sformatf(
              "STATUS 0x%08h in the first access after a reset in mid-traffic", value));
  pause_at_beat = -1;
  out_ready_rate = 100;
  cpl_ready_rate = 100;
  read_time = 100;
  meet_expect_quiet(2000, "after a reset in mid-traffic");
  meet_expect_reset_values("after a reset in mid-traffic");

  // two soft tiers and two sweeps at once, 32 reads outstanding
  configure(RegIrqEnable, 32'h7F);
  configure(RegIterLimits, 32'h0014_1404);
  soft_only_ladder();
  requests.delete();
  for (int i = 0; i < 2; i++) begin
    requests.push_back(soft2_request(i, Soft2Ber, 3));
    for (int r = 0; r < Soft2Reads; r++) add_rule(requests[$], TierSoft2, r, HeldReadDelay);
    send(requests[$]);
  end
  if (EnableTracker)
    for (int i = 2; i < 4; i++) begin
      requests.push_back(flat_request(i));
      add_rule(requests[$], TierValley, 0, HeldReadDelay);
      send(requests[$]);
    end
  for (int waited = 0; waited < 60000 && !(read_at(requests[0], TierSoft2, 0) != null &&
       read_at(requests[1], TierSoft2, 0) != null && (!EnableTracker ||
       (read_at(requests[2], TierValley, 0) != null && read_at(requests[3], TierValley, 0) != null)));
       waited++)
    @(posedge clk);
  expect_that(read_at(requests[0], TierSoft2, 0) != null && read_at(requests[1], TierSoft2, 0) != null,
              "both soft buffers are free after reset");
  if (EnableTracker)
    expect_that(read_at(requests[2], TierValley, 0) != null &&
                read_at(requests[3], TierValley, 0) != null, "both sweep slots are free after reset");
  foreach (requests[i]) send_beat(cancel_command(requests[i].tag));
  foreach (requests[i]) wait_done(requests[i]);
  read_time = 4000;
  for (int tag = 4; tag < 32; tag++) send(make_request(tag, CellsClean));
  for (int waited = 0; waited < 20000 && outstanding.size() < 32; waited++) @(posedge clk);
  expect_that(outstanding.size() == 32, $sformatf(
              "32 reads outstanding after reset (%0d reached)", outstanding.size()));
  foreach (outstanding[i]) outstanding[i].ready_cycle = cycle;
  read_time = 100;
  clear_rules();
  drain();
  meet_expect_irq(0, "traffic after reset");
  meet_expect_counts("traffic after reset");

  // mid-traffic with stale bursts returned after it: one on an ID that is free, one on the
  // ID of a new request, which fails its CRC, and then that request's own burst on a free ID
  meet_load(0, requests);
  stale = outstanding;
  fresh = make_request(7, CellsClean, 1.0e-3, 0.0, 0);
  meet_reset(5, fresh, 1, RegIrqEnable, 32'h7F, value, slave_error, ready);
  cfg.irq_enable = 32'h7F;
  expect_that(ready && !slave_error, "a write in the first access after reset is taken");
  meet_expect_reg(RegIrqEnable, 32'h7F, "IRQ_ENABLE written in the first access after reset");
  pause_at_beat = -1;
  out_ready_rate = 100;
  cpl_ready_rate = 100;
  read_time = 100;
  expect_that(fresh.accept_cycle == release_cycle, "a read waiting at reset is taken in the first cycle");
  for (int waited = 0; waited < 2000 && fresh.reads.size() == 0; waited++) @(posedge clk);
  foreach (outstanding[i]) outstanding[i].ready_cycle = cycle + 1000000;
  ghost = new();
  ghost.read_id = fresh.reads.size() > 0 ? fresh.reads[0].read_id : 0;
  ghost.die = requests[4].die;
  ghost.page_addr = requests[4].page_addr;
  ghost.cw_index = requests[4].cw_index;
  ghost.page_type = requests[4].page_type;
  foreach (ghost.offsets[i]) ghost.offsets[i] = 0;
  ghost.request = requests[4];
  ghost.ready_cycle = cycle;
  outstanding.push_front(ghost);
  wait_done(fresh);
  foreach (outstanding[i]) outstanding[i].ready_cycle = cycle + 200;
  drain();
  $display("tb meet_reset: the new request on read ID %0d completes with status %0d",
           fresh.reads.size() > 0 ? fresh.reads[0].read_id : -1, fresh.status);
  expect_that(fresh.status == StatusUncorrectable,
              "a stale burst on a reused read ID fails the CRC and ends a request with no retry");
  meet_expect_irq(32'h24, "stale bursts after reset");
  meet_expect_counts("stale bursts after reset", CountMiscorrection, 1, CountUnknownId, 1);
  for (int i = 0; i < 3 && i < stale.size(); i++) begin
    stale[i].ready_cycle = cycle;
    outstanding.push_back(stale[i]);
  end
  drain();
  meet_expect_counts("three stale bursts on free IDs", CountMiscorrection, 1, CountUnknownId, 4);
  meet_settle();
endtask
