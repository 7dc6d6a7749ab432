// written pages sit far above the page addresses of make_request
int write_page_next = 'h40_0000;
bit write_header_junk = 1;

function automatic bit [127:0] write_header(int tag, int die, int page_addr, int cw_index,
                                            int page_type);
  bit [127:0] beat;
  beat = write_header_junk ? {write_rng.next(), write_rng.next()} : '0;
  beat[12:8] = 5'(tag);
  beat[20:16] = 5'(die);
  beat[26:24] = 3'(page_type);
  beat[55:32] = 24'(page_addr);
  beat[65:64] = 2'(cw_index);
  return beat;
endfunction

// length_delta counts data beats against K/128, so -K/128 puts TLAST on the header beat
function automatic tvn_tb_write make_write(int die, int page_addr, int cw_index, int page_type,
                                           int tag = -1, write_data_e kind = WriteRandom,
                                           int length_delta = 0, real raw_ber = 1.0e-3,
                                           cells_e cells = CellsNormal);
  tvn_tb_write packet;
  bit [127:0] beat;
  packet = new();
  packet.serial = writes.all.size();
  packet.tag = tag >= 0 ? tag : int'(write_rng.below(32));
  packet.die = die;
  packet.page_addr = page_addr;
  packet.cw_index = cw_index;
  packet.page_type = page_type;
  packet.kind = kind;
  packet.length_delta = length_delta;
  packet.raw_ber = raw_ber;
  packet.cells = cells;
  packet.header = write_header(packet.tag, die, page_addr, cw_index, page_type);
  for (int b = 0; b < OutBeats + length_delta; b++) begin
    case (kind)
      WriteZeros: beat = '0;
      WriteOnes: beat = '1;
      default: beat = {write_rng.next(), write_rng.next()};
    endcase
    // the block places the CRC over these bits, and beats past K/128 are dropped
    if (b == OutBeats - 1) beat[127:96] = 32'(write_rng.next());
    if (b >= OutBeats) beat = {write_rng.next(), write_rng.next()};
    packet.beats.push_back(beat);
  end
  writes.prepare(packet);
  writes.all.push_back(packet);
  return packet;
endfunction

function automatic tvn_tb_write queue_write(int die, int page_addr, int cw_index, int page_type,
                                            int tag = -1, write_data_e kind = WriteRandom,
                                            int length_delta = 0, real raw_ber = 1.0e-3,
                                            cells_e cells = CellsNormal);
  tvn_tb_write packet;
  packet = make_write(die, page_addr, cw_index, page_type, tag, kind, length_delta, raw_ber, cells);
  write_queue.push_back(packet);
  return packet;
endfunction

// a fresh page of a random die, codeword index and page type
function automatic tvn_tb_write queue_random_write(write_data_e kind = WriteRandom,
                                                   int length_delta = 0, real raw_ber = 1.0e-3);
  int die;
  int page_addr;
  int cw_index;
  int page_type;
  die = int'(write_rng.below(32));
  page_addr = write_page_next;
  cw_index = int'(write_rng.below(4));
  page_type = int'(write_rng.below(PageTypeCount));
  write_page_next += 1 + int'(write_rng.below(3));
  return queue_write(die, page_addr, cw_index, page_type, -1, kind, length_delta, raw_ber);
endfunction

// returns at the completion, or at a reset that ends the packet
task automatic wait_write(tvn_tb_write packet, int limit = 200000);
  int waited;
  waited = 0;
  while (!packet.done && !packet.lost && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (!packet.done && !packet.lost)
    sb.error($sformatf("%s got no completion in %0d cycles", packet.name(), limit));
endtask

function automatic bit writes_pending();
  return write_queue.size() > 0 || !writes.quiet() || wr_tvalid;
endfunction

task automatic write_drain(int limit = 200000);
  int waited;
  wr_gap_rate = 0;
  prog_ready_rate = 100;
  wcpl_ready_rate = 100;
  prog_pause_beat = -1;
  wcpl_hold = 0;
  waited = 0;
  while (writes_pending() && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (writes_pending())
    sb.error($sformatf(
             "writes did not drain: %0d packets to drive, %0d open, %0d program packets and %0d completions expected",
             write_queue.size(),
             writes.open.size(),
             writes.programs.size(),
             writes.completions.size()
             ));
  wait_cycles(8);
endtask

task automatic wait_tag(output int tag);
  tag = free_tag();
  while (tag < 0) begin
    @(posedge clk);
    tag = free_tag();
  end
endtask

// a read of a written page, held against what the programmed cells hold now
function automatic tvn_tb_request read_back(int tag, tvn_tb_write packet, int retry_budget = 8,
                                            int budget_code = 16'hFFFF);
  tvn_tb_request request;
  request = new();
  request.tag = tag;
  request.die = packet.die;
  request.page_addr = packet.page_addr;
  request.cw_index = packet.cw_index;
  request.page_type = packet.page_type;
  request.wl_group = int'(rng.below(8));
  request.retry_budget = retry_budget;
  request.budget_code = budget_code;
  request.page = flash.exists(packet.die, packet.page_addr, packet.cw_index) ?
      flash.lookup(packet.die, packet.page_addr, packet.cw_index) : null;
  return request;
endfunction

task automatic send_read_back(tvn_tb_write packet, output tvn_tb_request request,
                              input int retry_budget = 8);
  int tag;
  wait_tag(tag);
  request = read_back(tag, packet, retry_budget);
  send(request);
endtask

function automatic bit same_data(tvn_tb_request request, tvn_tb_write packet);
  return request.status == StatusOk && same_bits(request.data, packet.info);
endfunction

task automatic check_write_registers(string stage);
  int unsigned value;
  apb_read(RegWriteStatus, value);
  expect_that(value == 32'h1, $sformatf("WRITE_STATUS 0x%08h %s, expected 0x1", value, stage));
  apb_read(RegWriteSentCount, value);
  expect_that(value == writes.sent, $sformatf(
              "WRITE_SENT_COUNT %0d %s, expected %0d", value, stage, writes.sent));
  apb_read(RegWriteLengthCount, value);
  expect_that(value == writes.length_errors, $sformatf(
              "WRITE_LENGTH_COUNT %0d %s, expected %0d", value, stage, writes.length_errors));
  apb_read(RegIrqStatus, value);
  expect_that(value[7] == writes.length_event, $sformatf(
              "IRQ_STATUS bit 7 is %0d %s, expected %0d", value[7], stage, writes.length_event));
endtask

// every packet not ended by a reset is completed, and the sequencer model programmed exactly
// the packets sent whole
task automatic write_finish();
  write_drain();
  foreach (writes.all[i]) begin
    tvn_tb_write packet;
    packet = writes.all[i];
    if (packet.lost || packet.cut) continue;
    if (!packet.done) begin
      sb.error($sformatf("%s never completed", packet.name()));
      continue;
    end
    if (packet.status == 0 && !packet.programmed && packet.page_type < PageTypeCount)
      sb.error($sformatf(
               "%s completed as sent, the sequencer did not program it (%s)",
               packet.name(),
               packet.dropped ? packet.drop_reason : "no packet"
               ));
    if (packet.status == 1 && (packet.programmed || !packet.dropped))
      sb.error($sformatf(
               "%s completed with a length error, the sequencer %s it",
               packet.name(),
               packet.programmed ? "programmed" : "did not see"
               ));
  end
  expect_that(program_bad_length == 0 && program_stray == 0, $sformatf(
              "every program packet leaves whole (%0d of bad length, %0d stray beats)",
              program_bad_length,
              program_stray
              ));
  check_write_registers("after the writes drained");
  $display("tb %s: %s", test_name, writes.summary());
  $display(
      "tb %s: sequencer programmed %0d, dropped %0d cut, %0d aborted, %0d of bad length, %0d stray beats",
      test_name, programmed_pages, program_cut, program_aborted, program_bad_length, program_stray);
endtask

task automatic expect_read_backs(tvn_tb_request requests[$], tvn_tb_write packets[$]);
  foreach (requests[i]) begin
    wait_done(requests[i], 400000);
    expect_that(same_data(requests[i], packets[i]), $sformatf(
                "%s returns the data of %s (status %0d)",
                requests[i].name(),
                packets[i].name(),
                requests[i].status
                ));
  end
endtask

task automatic test_write();
  tvn_tb_write packets[$];
  tvn_tb_write overwrites[$];
  tvn_tb_request requests[$];
  tvn_tb_request request;
  int count;

  // back to back over every page type and codeword index, two of them all zero and all one
  count = 21;
  for (int i = 0; i < count; i++)
    packets.push_back(queue_write(
                      (7 * i) % 32,
                      write_page_next + i / 4,
                      i % 4,
                      i % PageTypeCount,
                      i,
                      i == 3 ? WriteZeros : (i == 10 ? WriteOnes : WriteRandom)
                      ));
  write_page_next += count;

  // each page is read once its completion reports it sent
  foreach (packets[i]) begin
    wait_write(packets[i]);
    expect_that(packets[i].done && packets[i].status == 0 && packets[i].programmed, $sformatf(
                "%s completes as sent and is programmed", packets[i].name()));
    send_read_back(packets[i], request);
    requests.push_back(request);
  end
  expect_read_backs(requests, packets);

  // written again with gaps on the write data port, the read returns the new data
  wr_gap_rate = 40;
  requests.delete();
  for (int i = 0; i < 6; i++) begin
    overwrites.push_back(queue_write(
                         packets[3*i].die,
                         packets[3*i].page_addr,
                         packets[3*i].cw_index,
                         packets[3*i].page_type,
                         31 - i,
                         i == 1 ? WriteOnes : WriteRandom
                         ));
  end
  foreach (overwrites[i]) begin
    wait_write(overwrites[i]);
    send_read_back(overwrites[i], request);
    requests.push_back(request);
  end
  expect_read_backs(requests, overwrites);
  write_finish();
  $display("tb write: %s", sb.summary());
endtask

task automatic test_write_soft();
  tvn_tb_write packets[$];
  tvn_tb_request requests[$];
  tvn_tb_request request;
  real raw_ber;

  // with no table retry and a budget short of valley search, the ladder goes from the hard
  // read straight to the soft tiers
  configure(RegRetryEntries, 0);
  configure(RegIterLimits, 32'h0014_1405);
  read_jitter = 300;
  for (int i = 0; i < 8; i++) begin
    raw_ber = i < 4 ? Soft2Ber : Soft3Ber;
    packets.push_back(
        queue_write(i, write_page_next + i, i % 4, i % PageTypeCount, i, WriteRandom, 0, raw_ber));
  end
  write_page_next += 8;
  foreach (packets[i]) begin
    wait_write(packets[i]);
    send_read_back(packets[i], request, Soft2Reads + Soft3Reads);
    requests.push_back(request);
  end
  foreach (requests[i]) begin
    wait_done(requests[i], 400000);
    expect_that(same_data(requests[i], packets[i]) && requests[i].tier >= TierSoft2, $sformatf(
                "%s returns the data of %s from a soft tier (status %0d tier %0d)",
                requests[i].name(),
                packets[i].name(),
                requests[i].status,
                requests[i].tier
                ));
  end
  $display("tb write_soft: %s", sb.summary());
  expect_that(sb.tier_ok[TierSoft2] > 0, "some written pages recover in the 2-bit soft tier");
  expect_that(sb.tier_ok[TierSoft3] > 0, "some written pages recover in the 3-bit soft tier");
  write_finish();
endtask

task automatic test_write_backpressure();
  tvn_tb_write packets[$];
  tvn_tb_request requests[$];
  tvn_tb_request request;
  int unsigned value;
  int waited;
  bit taken;

  // completion port held until four completions wait and the write data port stalls
  prog_ready_rate = 60;
  wr_gap_rate = 10;
  wcpl_hold = 1;
  for (int i = 0; i < 7; i++) packets.push_back(queue_random_write());
  for (waited = 0; waited < 20000 && writes.completions.size() < WriteQueueDepth; waited++)
    @(posedge clk);
  expect_that(writes.completions.size() == WriteQueueDepth, $sformatf(
              "%0d completions wait with wcpl_tready low (%0d reached)",
              WriteQueueDepth,
              writes.completions.size()
              ));
  taken = 0;
  for (int i = 0; i < 400; i++) begin
    @(posedge clk);
    if (packets[WriteQueueDepth].header_cycle >= 0) taken = 1;
  end
  expect_that(!taken && wr_tvalid && !wr_tready,
              "the fifth header waits while four completions are held");
  apb_read(RegWriteStatus, value);
  expect_that(value == 32'h400, $sformatf(
              "WRITE_STATUS 0x%08h with four completions waiting, expected 0x400", value));
  wcpl_hold = 0;
  wcpl_ready_rate = 50;
  foreach (packets[i]) wait_write(packets[i]);

  // random backpressure on both ports
  prog_ready_rate = 35;
  wcpl_ready_rate = 40;
  wr_gap_rate = 20;
  for (int i = 0; i < 14; i++) packets.push_back(queue_random_write());
  foreach (packets[i]) begin
    wait_write(packets[i]);
    expect_that(packets[i].done && packets[i].status == 0, $sformatf(
                "%s completes as sent under backpressure", packets[i].name()));
    send_read_back(packets[i], request);
    requests.push_back(request);
  end
  expect_read_backs(requests, packets);
  foreach (packets[i])
    expect_that(packets[i].mismatches == 0, $sformatf("%s leaves exact", packets[i].name()));
  write_finish();
endtask

// Event 7 is set within two cycles of the edge that takes the last program beat, so irq is
// seen high at one of the three edges after it.
task automatic expect_length_irq(tvn_tb_write packet);
  while (packet.last_program_cycle < 0 && !packet.lost) @(posedge clk);
  wait_cycles(5);
  expect_that(
      irq_rise_cycle > packet.last_program_cycle && irq_rise_cycle <= packet.last_program_cycle + 3,
      $sformatf(
      "irq rises within two cycles of the last program beat of %s (%0d edges after it)",
      packet.name(),
      irq_rise_cycle - packet.last_program_cycle
      ));
endtask

task automatic test_write_length();
  int deltas[6] = '{-OutBeats, -OutBeats / 2, -1, 1, 3, -OutBeats + 1};
  tvn_tb_write previous[$];
  tvn_tb_write bad[$];
  tvn_tb_write packet;
  tvn_tb_request request;
  tvn_tb_request requests[$];
  int unsigned value;

  apb_write(RegIrqEnable, 32'h80);
  cfg.irq_enable = 32'h80;

  // odd cases hit a page written before, even ones a page never written
  foreach (deltas[i])
    if (i % 2 == 1)
      previous.push_back(queue_write(i, write_page_next + i, i % 4, i % PageTypeCount, i));
  foreach (previous[i]) wait_write(previous[i]);

  foreach (deltas[i]) begin
    packet = queue_write(
        i,
        write_page_next + i,
        i % 4,
        i % PageTypeCount,
        16 + i,
        i == 2 ? WriteOnes : WriteRandom,
        deltas[i]
    );
    bad.push_back(packet);
    expect_length_irq(packet);
    wait_write(packet);
    expect_that(packet.done && packet.status == 1, $sformatf(
                "%s completes with a length error", packet.name()));
    expect_that(
        packet.dropped && !packet.programmed && packet.drop_reason == "abort flag on the last beat",
        $sformatf(
        "the sequencer drops %s for its abort flag (%s)", packet.name(), packet.drop_reason));
    apb_read(RegIrqStatus, value);
    expect_that(value[7], "IRQ_STATUS bit 7 after a length error");
    apb_write(RegIrqStatus, 32'h80);
    writes.length_event = 0;
    wait_cycles(2);
    expect_that(!irq, "irq falls once IRQ_STATUS bit 7 is cleared");
    apb_read(RegWriteLengthCount, value);
    expect_that(value == i + 1, $sformatf(
                "WRITE_LENGTH_COUNT %0d after %0d length errors", value, i + 1));
  end
  write_page_next += $size(deltas);

  // sent packets around them, one with the reserved page type
  packet = queue_random_write();
  void'(queue_write(3, write_page_next, 1, 7, 9));
  write_page_next++;
  packet = queue_write(4, write_page_next, 2, 5, 10, WriteRandom, 2);
  bad.push_back(packet);
  write_page_next++;
  packet = queue_random_write(WriteZeros);
  wait_write(packet);
  check_write_registers("after length errors and sent packets");
  expect_that(writes.sent == writes.all.size() - bad.size(), $sformatf(
              "%0d packets sent whole", writes.sent));

  // a dropped packet leaves the page as it was
  foreach (bad[i]) begin
    send_read_back(bad[i], request, 0);
    requests.push_back(request);
  end
  foreach (requests[i]) begin
    wait_done(requests[i], 400000);
    expect_that(!same_data(requests[i], bad[i]), $sformatf(
                "%s does not return the data of the dropped %s", requests[i].name(), bad[i].name()
                ));
    if (i % 2 == 1 && i < $size(deltas))
      expect_that(same_data(requests[i], previous[i/2]), $sformatf(
                  "%s returns the earlier data of %s", requests[i].name(), previous[i/2].name()));
    else
      expect_that(requests[i].status == StatusUncorrectable, $sformatf(
                  "%s of a never written page is uncorrectable (status %0d)",
                  requests[i].name(),
                  requests[i].status
                  ));
  end

  // counters clear on write
  apb_write(RegWriteLengthCount, 0);
  apb_write(RegWriteSentCount, 0);
  writes.clear_counts();
  check_write_registers("after the write counters are cleared");
  apb_write(RegIrqEnable, 0);
  cfg.irq_enable = 0;
  write_finish();
endtask

// reset with the next packet waiting on the write data port, so it is taken in the first
// cycle after reset
task automatic write_reset_dut(int die = -1, int page_addr = 0, int cw_index = 0, int page_type = 0,
                               output tvn_tb_write fresh);
  @(posedge clk);
  rst_n <= 1'b0;
  wait_cycles(8);
  clear_channel();
  cmd_beats.delete();
  cmd_requests.delete();
  sb.on_reset();
  cfg.reset();
  prog_pause_beat = -1;
  wcpl_hold = 0;
  fresh = die >= 0 ? queue_write(die, page_addr, cw_index, page_type, 30) : null;
  @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
endtask

// a packet cut at a program beat, by a reset with a fresh packet waiting
task automatic write_cut(int pause_beat, string stage, tvn_tb_write earlier,
                         output tvn_tb_write cut, output tvn_tb_write fresh);
  int waited;
  int cut_before;
  tvn_tb_request request;
  prog_pause_beat = pause_beat;
  cut = queue_write(earlier.die, earlier.page_addr, earlier.cw_index, earlier.page_type, 20);
  for (
      waited = 0;
      waited < 20000 && !(prog_paused && writes.programs.size() > 0 && writes.programs[0] == cut);
      waited++
  )
    @(posedge clk);
  wait_cycles(20);
  expect_that(prog_paused && writes.program_beat == pause_beat, $sformatf(
              "the program packet is held at beat %0d %s", pause_beat, stage));
  if (pause_beat <= OutBeats)
    expect_that(cut.last_in_cycle < 0, "data beats are still to come at the reset");
  else expect_that(cut.last_in_cycle >= 0, "every data beat was taken before the reset");
  cut_before = program_cut;
  write_reset_dut(7, write_page_next, 3, 2, fresh);
  write_page_next++;
  wait_cycles(2);
  expect_that(fresh.header_cycle == release_cycle, $sformatf(
              "the header waiting at reset is taken in the first cycle after it (taken %0d cycles later)",
              fresh.header_cycle - release_cycle
              ));
  wait_write(fresh);
  expect_that(fresh.done && fresh.status == 0 && fresh.programmed && fresh.mismatches == 0,
              $sformatf("%s after a reset %s completes as sent", fresh.name(), stage));
  expect_that(cut.lost && !cut.done && cut.cut == (pause_beat <= OutBeats), $sformatf(
              "%s is ended by the reset", cut.name()));
  expect_that(program_cut == cut_before + 1 && cut.dropped && !cut.programmed, $sformatf(
              "the sequencer drops %s at the next start flag", cut.name()));
  send_read_back(fresh, request);
  wait_done(request);
  expect_that(same_data(request, fresh), "the page written after the reset reads back");
  send_read_back(earlier, request);
  wait_done(request);
  expect_that(same_data(request, earlier), $sformatf(
              "the page of the cut packet keeps the data of %s", earlier.name()));
endtask

task automatic test_write_reset();
  tvn_tb_write earlier[2];
  tvn_tb_write cut;
  tvn_tb_write fresh;
  tvn_tb_write held[$];
  int waited;
  int completed;

  for (int i = 0; i < 2; i++) begin
    earlier[i] = queue_write(5 + i, write_page_next + i, i, 3 * i, i);
    wait_write(earlier[i]);
  end
  write_page_next += 2;

  // during information beats, then during parity beats
  write_cut(11, "during information beats", earlier[0], cut, fresh);
  write_cut(2 + OutBeats, "during parity beats", earlier[1], cut, fresh);

  // completions waiting on the port are lost
  wcpl_hold = 1;
  for (int i = 0; i < 2; i++) held.push_back(queue_random_write());
  for (waited = 0; waited < 20000 && writes.completions.size() < 2; waited++) @(posedge clk);
  expect_that(writes.completions.size() == 2, "two completions wait at the reset");
  completed = writes.completed_total;
  write_reset_dut(-1, 0, 0, 0, fresh);
  check_write_registers("after a reset with two completions waiting");
  wait_cycles(200);
  expect_that(writes.completed_total == completed, "no completion is presented for a lost write");
  foreach (held[i])
    expect_that(held[i].lost && !held[i].done, $sformatf("%s loses its completion", held[i].name()
                ));

  // traffic after it
  held.delete();
  for (int i = 0; i < 3; i++) held.push_back(queue_random_write());
  foreach (held[i]) wait_write(held[i]);
  foreach (held[i])
    expect_that(held[i].done && held[i].status == 0, $sformatf(
                "%s after the reset completes as sent", held[i].name()));
  write_finish();
endtask

// writes with read-backs beside the random read traffic
bit write_stream_done;

task automatic write_stream(int count);
  tvn_tb_write packets[$];
  tvn_tb_request request;
  int read_backs;
  wr_gap_rate = 20;
  prog_ready_rate = 70;
  wcpl_ready_rate = 60;
  for (int i = 0; i < count; i++) begin
    packets.push_back(
        queue_random_write(
        write_rng.below(6) == 0 ? WriteZeros : WriteRandom, write_rng.below(8) == 0 ? 1 : 0));
    wait_cycles(int'(write_rng.below(600)));
  end
  read_backs = 0;
  foreach (packets[i]) begin
    wait_write(packets[i]);
    if (!packets[i].done || packets[i].status != 0) continue;
    send_read_back(packets[i], request);
    read_backs++;
  end
  $display("tb %s: %0d of %0d written pages read back", test_name, read_backs, count);
  write_stream_done = 1;
endtask

task automatic test_random_write();
  write_stream_done = 0;
  fork
    write_stream(30);
  join_none
  test_random();
  while (!write_stream_done) @(posedge clk);
  write_finish();
  expect_that(writes.length_errors > 0 && writes.sent > 0,
              "the write stream has sent packets and length errors");
endtask
