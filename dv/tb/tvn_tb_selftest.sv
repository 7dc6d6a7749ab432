module tvn_tb_selftest;
  import tvn_pkg::*;
  import tvn_model_dpi_pkg::*;
  import tvn_tb_pkg::*;

  parameter int unsigned Z = 64;

  localparam int N = 72 * Z;
  localparam int K = 64 * Z;

  tvn_tb_config cfg;
  tvn_tb_nand flash;
  tvn_tb_scoreboard sb;
  int failures;
  int checks;
  byte user[K-32];

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) begin
      failures++;
      $display("ERROR selftest: %s", text);
    end
  endfunction

  function automatic real measured_ber(tvn_tb_page page, int offset, int pages = 1);
    int offsets[ReadLevelCount];
    foreach (offsets[i]) offsets[i] = offset;
    return real'(flash.errors(page, flash.read(page, page.page_type, offsets))) / real'(N);
  endfunction

  // feed the scoreboard one request as a block would, with a chosen completion
  function automatic int replay(tvn_tb_page page, int tag, bit [63:0] completion, bit send_data,
                                bit duplicate);
    tvn_tb_request request;
    tvn_tb_read read;
    bits_t bits;
    int offsets[ReadLevelCount];
    int errors_before;
    bit [127:0] beat;

    errors_before = sb.errors;
    request = new();
    request.tag = tag;
    request.die = page.die;
    request.page_addr = page.page_addr;
    request.cw_index = page.cw_index;
    request.page_type = page.page_type;
    request.retry_budget = 0;
    request.budget_code = 16'hFFFF;
    request.page = page;
    sb.on_accept(request, 10, 0);

    read = new();
    read.read_id = tag;
    read.die = page.die;
    read.page_addr = page.page_addr;
    read.cw_index = page.cw_index;
    read.page_type = page.page_type;
    foreach (offsets[i]) offsets[i] = 0;
    read.offsets = offsets;
    sb.on_flash_command(read);
    bits = flash.read(page, page.page_type, offsets);
    sb.on_burst(tag, read, bits, 0, 0, 200);
    if (send_data)
      for (int b = 0; b < K / 128; b++) begin
        for (int i = 0; i < 128; i++) beat[i] = page.info[128*b+i][0];
        sb.on_output(tag, beat, b == K / 128 - 1, 300 + b);
      end
    sb.on_completion(completion, 400, 400, 0);
    if (duplicate) sb.on_completion(completion, 401, 401, 0);
    return sb.errors - errors_before;
  endfunction

  // soft-read outcome of a page: counts of the tier's reads around the centre, then the decode
  function automatic tvn_tb_attempt soft_outcome(tvn_tb_page page, tvn_tb_request request,
                                                 int depth);
    int offsets[ReadLevelCount];
    int reads;
    int step;
    bits_t bits;
    reads = depth == DepthSoft2 ? 3 : 7;
    step  = cfg.soft_step(depth);
    request.counts = new[N];
    foreach (request.counts[i]) request.counts[i] = 0;
    for (int r = 0; r < reads; r++) begin
      foreach (offsets[i]) offsets[i] = (r - reads / 2) * step;
      bits = flash.read(page, page.page_type, offsets);
      foreach (bits[i]) request.counts[i] += bits[i];
    end
    return sb.evaluate_soft(request, depth);
  endfunction

  task automatic calibrate();
    real points[$] = '{6.0e-3, 8.0e-3, 1.0e-2, 1.2e-2, 1.4e-2, 1.6e-2, 1.8e-2};
    tvn_tb_page page;
    tvn_tb_request request;
    tvn_tb_attempt attempt;
    int offsets[ReadLevelCount];
    int hard_ok;
    int soft2_ok;
    int soft3_ok;
    int iterations2;
    foreach (offsets[i]) offsets[i] = 0;
    foreach (points[p]) begin
      hard_ok = 0;
      soft2_ok = 0;
      soft3_ok = 0;
      iterations2 = 0;
      for (int i = 0; i < 20; i++) begin
        page = flash.write_page(i, 'h9000 + 64 * p + i, 0, i % PageTypeCount, CellsNormal, points[p]);
        request = new();
        request.die = page.die;
        request.page_addr = page.page_addr;
        request.page_type = page.page_type;
        request.page = page;
        attempt = sb.evaluate(request, flash.read(page, page.page_type, offsets), 0, 0);
        if (attempt.success()) hard_ok++;
        attempt = soft_outcome(page, request, DepthSoft2);
        if (attempt.success()) begin
          soft2_ok++;
          iterations2 += attempt.iterations;
        end
        attempt = soft_outcome(page, request, DepthSoft3);
        if (attempt.success()) soft3_ok++;
      end
      $display("calibrate: raw BER %0.1e hard %0d soft2 %0d (mean %0d iterations) soft3 %0d of 20",
               points[p], hard_ok, soft2_ok, soft2_ok > 0 ? iterations2 / soft2_ok : 0, soft3_ok);
    end
  endtask

  initial begin
    tvn_tb_page page;
    tvn_tb_attempt attempt;
    tvn_tb_request request;
    bits_t bits;
    bits_t scrambled;
    int offsets[ReadLevelCount];
    int entries_tried;
    int recovered;
    int iterations_ok;
    real ber;
    real ber_zero;
    real ber_best;
    bit [63:0] completion;

    tvn_model_init(Z);
    cfg = new(Z);
    flash = new(Z, 77);
    sb = new(cfg, flash, 0);
    sb.max_errors = 0;
    foreach (offsets[i]) offsets[i] = 0;

    // gray code covers every state once
    for (int p = 0; p < PageTypeCount; p++) begin
      int seen[int];
      int code;
      int changed;
      seen.delete();
      for (int s = 0; s < state_count(p); s++) begin
        code = 0;
        for (int q = (p < 3 ? 0 : 3); q < (p < 3 ? 3 : 7); q++)
        code = code * 2 + bit_of_state(q, s);
        seen[code] = 1;
        if (s > 0) begin
          changed = 0;
          for (int q = (p < 3 ? 0 : 3); q < (p < 3 ? 3 : 7); q++)
          changed += bit_of_state(q, s) != bit_of_state(q, s - 1);
          check(changed == 1, $sformatf(
                "page type %0d states %0d and %0d differ in one bit", p, s - 1, s));
        end
      end
      if (p < 3)
        check(seen.size() == state_count(p), $sformatf("page type %0d codes are distinct", p));
      else
        $display(
            "selftest: QLC states carry %0d distinct codes of %0d", seen.size(), state_count(p)
        );
    end

    // scrambler and crc against the model
    page = flash.write_page(3, 'h1234, 1, 0, CellsClean, 1.0e-3);
    scrambled = new[K];
    foreach (scrambled[i]) scrambled[i] = page.info[i];
    scramble(seed_of(3, 'h1234, 1), scrambled);
    for (int i = 0; i < K; i++)
    if (scrambled[i] != page.codeword[i]) begin
      check(0, "scrambled information matches the codeword columns");
      break;
    end
    check(seed_of(3, 'h1234, 1) == tvn_model_seed(3, 'h1234, 1), "seed matches the model");
    check(crc_passes(page.info), "written information passes the crc");
    foreach (user[i]) user[i] = page.info[i];
    check(crc32(page.info, K - 32) == tvn_model_crc32(user), "crc matches the model");
    check(model_syndrome_weight(page.codeword) == 0, "written codeword has zero syndrome");

    // zero noise reads return the codeword, erased pages read all ones
    for (int p = 0; p < PageTypeCount; p++) begin
      page = flash.write_page(p, 'h2000 + p, 0, p, CellsClean, 1.0e-3);
      check(flash.errors(page, flash.read(page, p, offsets)) == 0, $sformatf(
            "clean page type %0d reads back exactly", p));
      page = flash.write_page(p, 'h3000 + p, 0, p, CellsErased, 1.0e-3);
      check(count_zeros(flash.read(page, p, offsets)) == 0, $sformatf(
            "erased page type %0d reads all ones", p));
    end

    // raw error rate at nominal levels
    for (int p = 0; p < PageTypeCount; p++) begin
      ber = 0.0;
      for (int i = 0; i < 40; i++) begin
        page = flash.write_page(p, 'h4000 + 64 * p + i, 0, p, CellsNormal, 1.0e-3);
        ber += measured_ber(page, 0) / 40.0;
      end
      $display("selftest: page type %0d raw BER %0.2e at a 1e-3 setting", p, ber);
      check(ber > 0.7e-3 && ber < 1.4e-3, $sformatf("page type %0d raw BER near 1e-3", p));
    end

    // retention is recovered by the retry table
    entries_tried = 0;
    recovered = 0;
    for (int i = 0; i < 8; i++) begin
      page = flash.write_page(i, 'h5000 + i, 0, i % PageTypeCount, CellsNormal, 1.0e-3, 24.0);
      ber_zero = measured_ber(page, 0);
      ber_best = measured_ber(page, -12);
      check(ber_best < ber_zero, "a negative offset lowers the error rate of a shifted page");
      request = new();
      request.die = page.die;
      request.page_addr = page.page_addr;
      request.cw_index = 0;
      request.page_type = page.page_type;
      request.page = page;
      attempt = sb.evaluate(request, flash.read(page, page.page_type, offsets), 0, 0);
      if (attempt.success()) continue;
      entries_tried++;
      for (int e = 0; e < 4; e++) begin
        int retry[ReadLevelCount];
        cfg.retry_offsets(page.page_type, e, retry);
        attempt = sb.evaluate(request, flash.read(page, page.page_type, retry), 0, 0);
        if (attempt.success()) begin
          recovered++;
          check(same_bits(attempt.data, page.info), "retry decode returns the written data");
          break;
        end
      end
    end
    $display("selftest: %0d of 8 shifted pages fail at tier 0, %0d recover in table retry",
             entries_tried, recovered);
    check(entries_tried > 0 && recovered > 0, "table retry is exercised by shifted pages");

    // attempts at several error rates
    iterations_ok = 0;
    for (int i = 0; i < 8; i++) begin
      page = flash.write_page(i, 'h6000 + i, 0, i % PageTypeCount, CellsNormal, 1.0e-3);
      request = new();
      request.die = page.die;
      request.page_addr = page.page_addr;
      request.cw_index = 0;
      request.page_type = page.page_type;
      request.page = page;
      attempt = sb.evaluate(request, flash.read(page, page.page_type, offsets), 0, 0);
      if (attempt.kind == AttemptDecoded && same_bits(
              attempt.data, page.info
          ) && attempt.iterations >= 1 && attempt.iterations <= cfg.iter_limit(
              DepthHard
          ))
        iterations_ok++;
    end
    check(iterations_ok >= 7, $sformatf("%0d of 8 pages at 1e-3 decode", iterations_ok));
    page = flash.write_page(9, 'h7000, 0, 0, CellsNormal, 3.0e-2);
    request.die = 9;
    request.page_addr = 'h7000;
    request.page = page;
    attempt = sb.evaluate(request, flash.read(page, 0, offsets), 0, 0);
    check(attempt.kind == AttemptDecodeFail, "a page at 3e-2 fails to decode");
    page = flash.write_page(9, 'h7001, 0, 0, CellsErased, 1.0e-3);
    request.page_addr = 'h7001;
    request.page = page;
    attempt = sb.evaluate(request, flash.read(page, 0, offsets), 0, 0);
    check(attempt.kind == AttemptErased, "an erased page is classified erased");

    // the scoreboard accepts a right completion and rejects wrong ones
    page = flash.write_page(1, 'h8000, 0, 2, CellsClean, 1.0e-3);
    completion = 64'h0000_0000_0100_0001;
    check(replay(page, 1, completion, 1, 0) == 0, "a correct bypass completion passes");
    page = flash.write_page(1, 'h8001, 0, 2, CellsClean, 1.0e-3);
    completion = 64'h0000_0000_0102_0002;
    check(replay(page, 2, completion, 1, 0) > 0, "a wrong iteration count is caught");
    page = flash.write_page(1, 'h8002, 0, 2, CellsClean, 1.0e-3);
    completion = 64'h0000_0000_0100_0003;
    check(replay(page, 3, completion, 0, 0) > 0, "OK without data is caught");
    page = flash.write_page(1, 'h8003, 0, 2, CellsClean, 1.0e-3);
    completion = 64'h0000_0000_0100_0004;
    check(replay(page, 4, completion, 1, 1) > 0, "a duplicate completion is caught");
    page = flash.write_page(1, 'h8004, 0, 2, CellsClean, 1.0e-3);
    completion = 64'h0000_0000_0100_0105;
    check(replay(page, 5, completion, 0, 0) > 0, "uncorrectable for a clean page is caught");

    if ($test$plusargs("calibrate")) calibrate();
    $display("selftest: Z=%0d, %0d checks, %0d failed", Z, checks, failures);
    if (failures == 0) begin
      $display("selftest: PASS");
      $finish;
    end else begin
      $display("selftest: FAIL");
      $fatal(1, "selftest failed");
    end
  end
endmodule
