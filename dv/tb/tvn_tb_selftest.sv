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

  // drives the scoreboard as a block that follows the ladder exactly, and returns the request
  int ideal_cycle = 1000;
  function automatic tvn_tb_request ideal_run(tvn_tb_page page, int retry_budget, int tag = 1);
    tvn_tb_request request;
    tvn_tb_read read;
    tvn_tb_attempt outcome;
    int page_offsets[PageLevelsMax];
    int tier;
    bit [63:0] word;
    bit [127:0] beat;
    request = new();
    request.tag = tag;
    request.die = page.die;
    request.page_addr = page.page_addr;
    request.cw_index = page.cw_index;
    request.page_type = page.page_type;
    request.retry_budget = retry_budget;
    request.budget_code = 16'hFFFF;
    request.page = page;
    sb.on_accept(request, ideal_cycle, 0);
    tier = TierHard;
    forever begin
      ideal_cycle += 10;
      read = new();
      if (request.reads.size() == 0)
        sb.page_offsets_of(page.page_type, sb.offset_history[page.die][$].offsets, page_offsets);
      else if (request.outcome != null) break;
      else if (!request.tier_failed && request.tier_index < request.tier_size)
        sb.planned_offsets(request, request.tier_now, request.tier_index, page_offsets);
      else begin
        tier = sb.next_tier(request, request.tier_now);
        if (tier == RebuildTier) break;
        if (request.valley_valid) request.soft_centre = request.valley;
        else request.soft_centre = request.centre;
        sb.planned_offsets(request, tier, 0, page_offsets);
      end
      read.read_id = request.reads.size() % 32;
      read.die = page.die;
      read.page_addr = page.page_addr;
      read.cw_index = page.cw_index;
      read.page_type = page.page_type;
      read.present_cycle = ideal_cycle;
      sb.level_offsets(page.page_type, page_offsets, read.offsets);
      sb.on_flash_command(read);
      sb.on_burst(read.read_id, read, flash.read(page, page.page_type, read.offsets), 0, 0,
                  ideal_cycle + 5);
    end
    outcome = request.outcome;
    word = '0;
    word[4:0] = 5'(tag);
    word[30:24] = 7'(request.reads.size());
    if (outcome == null) begin
      word[10:8]  = StatusUncorrectable;
      word[14:12] = UncorrectableTier;
    end else begin
      word[10:8]  = outcome.kind == AttemptErased ? StatusErased : StatusOk;
      word[14:12] = 3'(request.outcome_tier);
      if (outcome.kind != AttemptErased) begin
        word[21:16] = 6'(outcome.iterations);
        word[47:32] = 16'(outcome.corrected);
        for (int b = 0; b < K / 128; b++) begin
          for (int i = 0; i < 128; i++) beat[i] = outcome.data[128*b+i][0];
          sb.on_output(tag, beat, b == K / 128 - 1, ideal_cycle + b);
        end
      end
    end
    ideal_cycle += 100;
    sb.on_completion(word, ideal_cycle, ideal_cycle, 0);
    ideal_cycle += 10;
    return request;
  endfunction

  function automatic string outcome_text(tvn_tb_request request);
    return $sformatf("status %0d tier %0d reads %0d", request.status, request.tier, request.reads_used);
  endfunction

  // A stripe of clean pages on dies 0 to count - 1, the first member holding the parity, and
  // a request for one member whose every read faults, replayed as a block would run it.
  // The mode breaks one thing: 1 uncorrectable, 2 wrong data, 3 reads_used short, 4 peers
  // out of order, 5 request outside the stripe, 6 the same reported OK, 7 an erased peer.
  int rebuild_cycle = 100000;
  int rebuild_tag = 0;
  function automatic int rebuild_replay(int count, int lost, int mode);
    tvn_tb_rng rng;
    tvn_tb_request request;
    tvn_tb_read read;
    bits_t info[$];
    bits_t user;
    bits_t scrambled;
    bits_t codeword;
    int order[$];
    int offsets[ReadLevelCount];
    int errors_before;
    int reads;
    bit [31:0] crc;
    bit [63:0] word;
    bit [127:0] beat;
    bit ok;

    errors_before = sb.errors;
    rng = new(count * 131 + mode);
    cfg.apb_written('h068, 32'h401, rebuild_cycle);
    cfg.apb_written('h06C, 8, rebuild_cycle);
    user = new[K];
    foreach (user[i]) user[i] = 0;
    for (int m = 0; m < count; m++) begin
      bits_t bits;
      bits = new[K];
      for (int i = 0; i < K - 32; i++) begin
        bits[i] = m == 0 ? 0 : byte'(rng.below(2));
        user[i] ^= bits[i];
      end
      info.push_back(bits);
    end
    for (int i = 0; i < K - 32; i++) info[0][i] = user[i];
    for (int m = 0; m < count; m++) begin
      int page_addr;
      crc = crc32(info[m], K - 32);
      for (int i = 0; i < 32; i++) info[m][K-32+i] = byte'(crc[31-i]);
      page_addr = (('h3000 + m) << 8) | 'h42;
      scrambled = info[m];
      scramble(seed_of(m, page_addr, 1), scrambled);
      model_encode(scrambled, N, codeword);
      if (mode == 7 && m == (lost + 1) % count)
        void'(flash.write_page(m, page_addr, 1, 2, CellsErased, 1.0e-3));
      else void'(flash.program_page(m, page_addr, 1, 2, codeword, info[m], CellsClean));
      cfg.apb_written('h1000 + 'h80 * 5 + 4 * m, {3'd0, 5'(m), 24'((('h3000 + m) << 8) | m)},
                      rebuild_cycle);
    end
    cfg.apb_written('h0C0 + 4 * 5, count, rebuild_cycle);

    request = new();
    request.tag = rebuild_tag;
    rebuild_tag = (rebuild_tag + 1) % 32;
    request.die = mode inside {5, 6} ? 31 : lost;
    request.page_addr = (('h3000 + lost) << 8) | 'h42;
    request.cw_index = 1;
    request.page_type = 2;
    request.budget_code = 16'hFFFF;
    request.stripe_enable = 1;
    request.stripe_index = 5;
    if (mode inside {5, 6}) begin
      scrambled = info[lost];
      scramble(seed_of(31, request.page_addr, 1), scrambled);
      model_encode(scrambled, N, codeword);
      request.page = flash.program_page(31, request.page_addr, 1, 2, codeword, info[lost],
                                        CellsClean);
    end else request.page = flash.lookup(lost, request.page_addr, 1);
    rebuild_cycle += 10;
    sb.on_accept(request, rebuild_cycle, 0);

    foreach (offsets[i]) offsets[i] = 0;
    reads = 0;
    read = new();
    read.read_id = 0;
    read.die = request.die;
    read.page_addr = request.page_addr;
    read.cw_index = 1;
    read.page_type = 2;
    read.offsets = offsets;
    read.present_cycle = rebuild_cycle;
    sb.on_flash_command(read);
    sb.on_burst(0, read, flash.read(request.page, 2, offsets), 1, 0, rebuild_cycle + 5);
    reads++;

    for (int m = 0; m < count; m++) if (m != lost || mode inside {5, 6}) order.push_back(m);
    if (mode == 4 && order.size() > 1) begin
      order[0] = order[1];
      order[1] = order[0] == 0 ? 1 : 0;
      if (order[1] == lost) order[1] = order[0] == 0 ? 2 : 0;
    end
    foreach (order[i]) begin
      rebuild_cycle += 10;
      read = new();
      read.read_id = 1 + i % 8;
      read.die = order[i];
      read.page_addr = (('h3000 + order[i]) << 8) | 'h42;
      read.cw_index = 1;
      read.page_type = 2;
      read.offsets = offsets;
      read.present_cycle = rebuild_cycle;
      sb.on_flash_command(read);
      sb.on_burst(read.read_id, read, flash.read(flash.lookup(order[i], read.page_addr, 1), 2,
                                                 offsets), 0, 0, rebuild_cycle + 5);
      reads++;
      if (mode == 7 && order[i] == (lost + 1) % count) break;
    end

    ok = mode inside {0, 2, 3, 4, 6};
    word = '0;
    word[4:0] = 5'(request.tag);
    word[10:8] = ok ? StatusOk : StatusUncorrectable;
    word[14:12] = ok ? RebuildTier : UncorrectableTier;
    word[30:24] = 7'(mode == 3 ? reads - 1 : reads);
    if (ok)
      for (int b = 0; b < K / 128; b++) begin
        for (int i = 0; i < 128; i++) beat[i] = info[lost][128*b+i][0];
        if (mode == 2 && b == 3) beat[17] = ~beat[17];
        sb.on_output(request.tag, beat, b == K / 128 - 1, rebuild_cycle + 20 + b);
      end
    rebuild_cycle += 100;
    sb.on_completion(word, rebuild_cycle, rebuild_cycle, 0);
    rebuild_cycle += 10;
    return sb.errors - errors_before;
  endfunction

  function automatic bit rebuild_counts(int start, int done, int failed, int mismatch);
    int values[RebuildCountKinds] = '{start, done, failed, mismatch, 0};
    int errors_before;
    errors_before = sb.errors;
    foreach (values[i]) sb.check_rebuild_count(rebuild_count_e'(i), values[i]);
    sb.clear_rebuild_counts();
    return sb.errors == errors_before;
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

    // whole ladders, each page on a die of its own so the history starts at zero
    sb.tracker_built = 1;
    sb.errors = 0;
    sb.max_errors = 10;
    sb.bit_flip_built = 1;
    for (int t = 0; t < 3; t++)
      for (real r = 24.0; r <= 48.0 && !$test$plusargs("valley_only"); r += 8.0)
        for (int i = 0; i < 4; i++) begin
          page = flash.write_page(i + 4 * t, 'hA000 + 16 * t + i + int'(r) * 256, 0, t == 2 ? 3 : t, CellsNormal, 1.0e-3, r);
          request = ideal_run(page, 8);
          sb.clear_history();
          $display("calibrate: history page type %0d retention %0.0f: %s", page.page_type, r,
                   outcome_text(request));
        end
    cfg.retry_entries = 32'h8888888;
    if (!$value$plusargs("sweep_config=%h", cfg.sweep_config)) cfg.sweep_config = 32'h0008_050F;
    for (int t = 0; t < 3; t++)
      for (real r = 30.0; r <= 48.0; r += 6.0)
        for (int i = 0; i < 3; i++) begin
          page = flash.write_page(12 + i + 3 * t, 'hB000 + 16 * t + i + int'(r) * 256, 0, t, CellsNormal, 1.0e-3, r,
                                  t == 2 ? 10.0 : 0.0);
          request = ideal_run(page, 63);
          sb.clear_history();
          $display("calibrate: valley page type %0d retention %0.0f: %s, valley %0d %0d %0d", t, r,
                   outcome_text(request), request.valley[0], request.valley[1], request.valley[2]);
        end
    for (int i = 0; i < 6; i++) begin
      page = flash.write_page(24 + i, 'hC000 + i, 0, i % 7, CellsNormal, i < 3 ? 1.0e-2 : 1.5e-2);
      request = ideal_run(page, 15);
      $display("calibrate: soft page %0d: %s", i, outcome_text(request));
    end
    check(sb.errors == 0, "the scoreboard accepts the ladder it predicts");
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

    // ladders the scoreboard predicts, replayed as a block would run them
    sb.tracker_built = 1;
    sb.bit_flip_built = 1;
    sb.errors = 0;
    sb.max_errors = 10;
    begin
      int counts[8] = '{60, 10, 60, 10, 60, 60, 60, 60};
      page = flash.write_page(30, 'hD000, 0, 0, CellsClean, 1.0e-3);
      flash.strong_errors(page, 140);
      request = ideal_run(page, 63);
      $display("selftest: flat page: %s, valley %0d %0d", outcome_text(request), request.valley[0],
               request.valley[1]);
      check(request.valley[0] == 0 && request.valley[1] == 0 && request.status == StatusUncorrectable,
            "a flat sweep gives the centre and the ladder goes on");
      page = flash.write_page(31, 'hD001, 0, 0, CellsClean, 1.0e-3);
      flash.strong_errors(page, 140);
      foreach (counts[i])
        flash.place_cells(page, 7, flash.level_position(7) + real'((i - 4) * 4) + 2.0, counts[i]);
      request = ideal_run(page, 63);
      $display("selftest: minima page: %s, valley %0d %0d", outcome_text(request), request.valley[0],
               request.valley[1]);
      check(request.valley[1] == -10 && request.valley[0] == 0, "two minima give the lower one");
    end
    check(sb.errors == 0, "the scoreboard accepts the ladders it predicts");
    sb.errors = 0;

    // rebuilds the scoreboard predicts, and wrong outcomes it catches
    sb.clear_history();
    sb.clear_rebuild_counts();
    begin
      int counts[4] = '{2, 3, 16, 32};
      foreach (counts[i]) begin
        check(rebuild_replay(counts[i], counts[i] - 1, 0) == 0, $sformatf(
              "a rebuild of %0d members passes", counts[i]));
        check(rebuild_counts(1, 1, 0, 0), $sformatf(
              "a rebuild of %0d members counts a start and a done", counts[i]));
      end
    end
    sb.max_errors = 0;
    check(rebuild_replay(5, 2, 1) > 0, "an uncorrectable rebuild of a clean stripe is caught");
    sb.clear_rebuild_counts();
    check(rebuild_replay(5, 2, 2) > 0, "rebuilt data with a flipped bit is caught");
    sb.clear_rebuild_counts();
    check(rebuild_replay(5, 2, 3) > 0, "reads_used without a peer read is caught");
    sb.clear_rebuild_counts();
    check(rebuild_replay(5, 2, 4) > 0, "peer reads out of member order are caught");
    sb.clear_rebuild_counts();
    check(rebuild_replay(5, 2, 5) == 0, "a request outside its stripe ends in a mismatch");
    check(rebuild_counts(1, 0, 1, 1), "a mismatch counts a start, a failure and a mismatch");
    check(rebuild_replay(5, 2, 6) > 0, "a request outside its stripe reported OK is caught");
    sb.clear_rebuild_counts();
    check(rebuild_replay(6, 3, 7) == 0, "an erased peer ends the rebuild uncorrectable");
    check(rebuild_counts(1, 0, 1, 0), "an erased peer counts a start and a failure");
    sb.errors = 0;
    sb.max_errors = 10;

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
