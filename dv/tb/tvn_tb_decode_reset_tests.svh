// Reset points, in cycles after the min-sum core takes the start. The decode begins once the
// 72 load columns are in, so the first iteration ends near LoadCycles + IterationCycles.
localparam int DecodeResetPoints[10] = '{
    LoadCycles + 8,
    195,
    LoadCycles + IterationCycles / 2,
    LoadCycles + IterationCycles - 4,
    LoadCycles + IterationCycles,
    LoadCycles + IterationCycles + 4,
    2472,
    LoadCycles + 8 * IterationCycles,
    LoadCycles + 15 * IterationCycles,
    LoadCycles + 15 * IterationCycles + IterationCycles / 2
};

localparam real NoiseBer = 5.0e-2;
localparam real MinSumBer = Z >= 512 ? 5.0e-3 : 1.0e-2;

// a page whose hard read reaches the min-sum core and fails there at the hard iteration limit
function automatic tvn_tb_request noise_request(int tag);
  tvn_tb_request request;
  tvn_tb_attempt attempt;
  int offsets[ReadLevelCount];
  foreach (offsets[i]) offsets[i] = 0;
  for (int tries = 0; tries < 20; tries++) begin
    request = make_request(tag, CellsNormal, NoiseBer, 0.0, 0);
    attempt = sb.evaluate(request, flash.read(request.page, request.page_type, offsets), 0, 0);
    if (attempt.ms_ran && attempt.kind == AttemptDecodeFail &&
        attempt.ms_iterations == cfg.iter_limit(DepthHard))
      return request;
  end
  sb.error($sformatf("no page at raw BER %0.1e runs the min-sum core to its limit", NoiseBer));
  return request;
endfunction

// The decode start is taken from the min-sum core's busy bits, because no port shows it. The
// netlist has no such interface, so at gate level the bits read as zero.
logic [31:0] min_sum_busy;
`ifndef TVN_GLS
assign min_sum_busy = dut.kill_ms.busy;
`else
assign min_sum_busy = '0;
`endif

task automatic wait_min_sum_start(tvn_tb_request request, output longint start);
  for (int waited = 0; waited < 40000 && !min_sum_busy[request.tag]; waited++) @(posedge clk);
  start = cycle;
  expect_that(min_sum_busy[request.tag], $sformatf("the min-sum core takes the decode of %s",
                                                   request.name()));
endtask

task automatic test_min_sum_reset();
  tvn_tb_request noisy;
  tvn_tb_request after[$];
  longint start;
  longint last_beat;
  int unsigned value;
  bit slave_error;
  bit ready;

  foreach (DecodeResetPoints[p]) begin
    noisy = noise_request(1);
    send(noisy);
    wait_min_sum_start(noisy, start);
    last_beat = noisy.reads.size() > 0 ? noisy.reads[0].last_cycle : -1;
    while (cycle - start < DecodeResetPoints[p]) @(posedge clk);
    expect_that(!noisy.done && min_sum_busy[noisy.tag], $sformatf(
                "the decode of %s runs %0d cycles after its start", noisy.name(),
                DecodeResetPoints[p]));
    $display("tb %s: reset in cycle %0d, %0d cycles into the min-sum decode, which started %0d cycles after the hard burst",
             test_name, cycle, DecodeResetPoints[p], start - last_beat);

    meet_reset(1, null, 0, RegId, 0, value, slave_error, ready);
    expect_that(ready && value == 32'h54564E01 && !slave_error, $sformatf(
                "ID reads 0x%08h in the first access after a one-cycle reset", value));

    // a min-sum success alone, then a decode to the limit beside an ordinary read
    after.delete();
    after.push_back(min_sum_request(2, MinSumBer));
    send(after[0]);
    wait_done(after[0]);
    after.push_back(noise_request(3));
    after.push_back(make_request(4, CellsNormal, 1.0e-3));
    send(after[1]);
    send(after[2]);
    wait_done(after[1]);
    wait_done(after[2]);
    expect_that(after[0].status == StatusOk && after[0].tier == TierHard, $sformatf(
                "%s decodes in the min-sum core after the reset (%s)", after[0].name(),
                sb.history(after[0])));
    expect_that(after[1].status == StatusUncorrectable, $sformatf(
                "%s fails at the iteration limit after the reset (%s)", after[1].name(),
                sb.history(after[1])));
    expect_idle($sformatf("a reset %0d cycles into a min-sum decode", DecodeResetPoints[p]));
  end
endtask

`TVN_TB_NAMED_TEST(min_sum_reset)
