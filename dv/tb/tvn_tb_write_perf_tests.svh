// write traffic as seen on the ports, in a cycle count of its own because the order of this
// block against the driver's is not defined
longint rate_cycle;
bit rate_expect_header = 1;
longint rate_first_data[$];
longint rate_last_data[$];
longint rate_program_end[$];

always @(posedge clk) begin
  rate_cycle++;
  if (!rst_n) rate_expect_header = 1;
  else begin
    if (wr_tvalid && wr_tready) begin
      if (!rate_expect_header) begin
        if (rate_first_data.size() == rate_last_data.size()) rate_first_data.push_back(rate_cycle);
        if (wr_tlast) rate_last_data.push_back(rate_cycle);
      end
      rate_expect_header = wr_tlast;
    end
    if (prog_tvalid && prog_tready && prog_tlast) rate_program_end.push_back(rate_cycle);
  end
end

function automatic void write_rate_restart();
  rate_first_data.delete();
  rate_last_data.delete();
  rate_program_end.delete();
endfunction

// user data from the first data beat taken to the end of the last program packet counted
function automatic real write_rate(int packets, output longint window);
  if (packets == 0 || rate_first_data.size() == 0) begin
    window = 0;
    return 0.0;
  end
  window = rate_program_end[packets-1] - rate_first_data[0] + 1;
  return real'(packets) * real'(K - 32) / 8.0 * 320.0e6 / real'(window) / 1.0e9;
endfunction

function automatic void release_write(tvn_tb_write packet);
  packet.info.delete();
  packet.program_bits.delete();
  packet.program_user.delete();
endfunction

task automatic test_write_throughput();
  tvn_tb_write packets[$];
  tvn_tb_write checked[$];
  tvn_tb_request requests[$];
  tvn_tb_request request;
  int count;
  int ended;
  longint window;
  longint interval;
  longint interval_low;
  longint interval_high;
  longint data_span;
  real rate;
  if (!$value$plusargs("count=%d", count)) count = 32;
  expect_that(count >= 24, $sformatf("at least 24 packets (%0d asked)", count));

  // every packet waits on the port before the first header is taken
  wr_gap_rate = 0;
  prog_ready_rate = 100;
  wcpl_ready_rate = 100;
  write_rate_restart();
  for (int i = 0; i < count; i++) packets.push_back(queue_random_write());
  foreach (packets[i]) wait_write(packets[i]);

  ended = rate_program_end.size();
  rate  = write_rate(ended, window);
  $display("tb write_throughput: %0d packets in %0d cycles, %0.2f GB/s at 320 MHz", ended, window,
           rate);
  expect_that(ended == count && rate_first_data.size() == count, $sformatf(
              "%0d program packets and %0d first data beats counted for %0d write packets",
              ended,
              rate_first_data.size(),
              count
              ));
  expect_that(rate >= 4.0, "write throughput of 4.0 GB/s");
  foreach (packets[i])
    expect_that(
        packets[i].done && packets[i].status == 0 && packets[i].programmed &&
                packets[i].mismatches == 0,
        $sformatf("%s completes as sent, exact and programmed", packets[i].name()));

  // no data beat of a packet before the previous program packet has ended
  interval_low = -1;
  interval_high = -1;
  data_span = 0;
  for (int i = 0; i < ended && i < rate_last_data.size(); i++) begin
    if (rate_last_data[i] - rate_first_data[i] + 1 > data_span)
      data_span = rate_last_data[i] - rate_first_data[i] + 1;
    if (i == 0) continue;
    expect_that(rate_first_data[i] >= rate_program_end[i-1], $sformatf(
                "no data beat of %s before the previous program packet ends (first taken %0d cycles after it)",
                packets[i].name(),
                rate_first_data[i] - rate_program_end[i-1]
                ));
    interval = rate_program_end[i] - rate_program_end[i-1];
    if (interval_low < 0 || interval < interval_low) interval_low = interval;
    if (interval > interval_high) interval_high = interval;
  end
  $display(
      "tb write_throughput: program packets end %0d to %0d cycles apart, data beats of a packet span at most %0d cycles",
      interval_low, interval_high, data_span);

  // the first, a middle and the last page read back
  checked.push_back(packets[0]);
  checked.push_back(packets[count/2]);
  checked.push_back(packets[count-1]);
  foreach (checked[i]) begin
    send_read_back(checked[i], request);
    requests.push_back(request);
  end
  expect_read_backs(requests, checked);
  write_finish();
endtask

// Background writes stay on page addresses above every page of the read traffic, because the
// block does not order writes against reads.
bit write_background_run;
int write_background_base;
tvn_tb_write write_background_held[$];

// These pages carry the reserved page type, which the block passes on unchanged and the
// sequencer model frames but does not program. Building NAND cells for pages that are never
// read would make the read tests markedly slower.
localparam int UnprogrammedPageType = 7;

function automatic tvn_tb_write queue_background_write();
  tvn_tb_write packet;
  packet = queue_write(int'(write_rng.below(32)), write_page_next, int'(write_rng.below(4)),
                       UnprogrammedPageType);
  write_page_next++;
  return packet;
endfunction

task automatic write_background();
  while (write_background_run) begin
    if (write_queue.size() < 2) write_background_held.push_back(queue_background_write());
    while (write_background_held.size() > 0 && write_background_held[0].done)
    release_write(write_background_held.pop_front());
    @(posedge clk);
  end
endtask

task automatic write_background_start();
  wr_gap_rate = 0;
  prog_ready_rate = 100;
  wcpl_ready_rate = 100;
  write_background_base = write_page_next;
  write_rate_restart();
  write_background_run = 1;
  fork
    write_background();
  join_none
endtask

// the rate is taken over the packets ended while the reads ran
task automatic write_background_stop();
  int ended;
  longint window;
  real rate;
  ended = rate_program_end.size();
  rate = write_rate(ended, window);
  write_background_run = 0;
  $display("tb %s: %0d write packets beside the reads in %0d cycles, %0.2f GB/s at 320 MHz",
           test_name, ended, window, rate);
  expect_that(ended > 0, "write packets ended beside the reads");
  expect_that(next_page <= write_background_base, $sformatf(
              "read pages below 0x%0h stay clear of the written pages from 0x%0h",
              next_page,
              write_background_base
              ));
  write_finish();
  foreach (write_background_held[i]) release_write(write_background_held[i]);
  write_background_held.delete();
endtask
