typedef enum int {
  CountBusyTag,
  CountBadOpcode,
  CountIdleCancel,
  CountUnknownId,
  CountBadLength,
  CountReadFault,
  CountMiscorrection,
  CountTimeout,
  CountKinds
} count_e;

class tvn_tb_scoreboard;
  tvn_tb_config cfg;
  tvn_tb_nand flash;
  bit tracker_built;
  bit bit_flip_built;
  bit counts_exact = 1;
  bit release_memory;
  int errors;
  int max_errors = 20;

  tvn_tb_request busy[int];
  tvn_tb_request by_page[longint];
  tvn_tb_request all[$];
  tvn_tb_read owner[int];
  int serial;

  // expected counter values as a range, because a kill racing a burst may or may not count it
  int count_low[CountKinds];
  int count_high[CountKinds];
  int event_seen[7];

  int completions[8];
  int tier_ok[6];
  int attempts[AttemptCrcFail+1];
  int max_iterations;
  int bit_flip_ok;
  int bit_flip_solved;
  int bit_flip_failed;
  longint raw_errors;
  longint raw_bits;
  longint data_beats;

  function new(tvn_tb_config cfg, tvn_tb_nand flash, bit tracker_built, bit bit_flip_built = 0);
    this.cfg = cfg;
    this.flash = flash;
    this.tracker_built = tracker_built;
    this.bit_flip_built = bit_flip_built;
    clear_counts();
  endfunction

  function void clear_counts();
    foreach (count_low[i]) begin
      count_low[i]  = 0;
      count_high[i] = 0;
    end
  endfunction

  function void error(string text);
    errors++;
    if (errors <= max_errors) $display("ERROR %0t: %s", $time, text);
    if (max_errors > 0 && errors == max_errors + 1) $display("ERROR further errors not shown");
  endfunction

  function void bump(count_e kind, bit certain);
    if (certain) count_low[kind]++;
    count_high[kind]++;
  endfunction

  function int tier_of(int index);
    return index == 0 ? 0 : 1;
  endfunction

  function int reads_allowed(tvn_tb_request request);
    int retries;
    retries = cfg.retry_count(request.page_type);
    return 1 + (request.retry_budget < retries ? request.retry_budget : retries);
  endfunction

  // reset ends every request without a completion
  function void on_reset();
    busy.delete();
    owner.delete();
    foreach (all[i])
    if (!all[i].done) begin
      all[i].done   = 1;
      all[i].loose  = 1;
      all[i].status = -1;
    end
    clear_counts();
  endfunction

  function void on_accept(tvn_tb_request request, longint cycle, longint stalls);
    request.serial = serial++;
    request.accept_cycle = cycle;
    request.stall_at_accept = stalls;
    request.data = new[cfg.k];
    busy[request.tag] = request;
    by_page[page_key(request.die, request.page_addr, request.cw_index)] = request;
    all.push_back(request);
  endfunction

  function void on_cancel(int tag, longint cycle);
    if (!busy.exists(tag)) begin
      bump(CountIdleCancel, 1);
      return;
    end
    if (busy[tag].cancel_cycle < 0) begin
      busy[tag].cancel_cycle = cycle;
      busy[tag].beats_at_cancel = busy[tag].beats;
    end
  endfunction

  function void on_flash_command(tvn_tb_read read);
    tvn_tb_request request;
    tvn_tb_read previous;
    int expected[ReadLevelCount];
    longint key;

    key = page_key(read.die, read.page_addr, read.cw_index);
    if (owner.exists(read.read_id))
      error($sformatf("read ID %0d sent again before its burst returned", read.read_id));
    owner[read.read_id] = read;
    if (!by_page.exists(key)) begin
      error($sformatf(
            "flash command for die %0d page 0x%0h cw %0d, which no request names",
            read.die,
            read.page_addr,
            read.cw_index
            ));
      return;
    end
    request = by_page[key];
    read.request = request;
    read.index = request.reads.size();
    request.reads.push_back(read);
    if (request.loose) return;

    if (read.page_type != request.page_type)
      error($sformatf("%s read with page type %0d", request.name(), read.page_type));
    if (read.index >= reads_allowed(request))
      error($sformatf(
            "%s sent read %0d, only %0d allowed",
            request.name(),
            read.index + 1,
            reads_allowed(
                request
            )
            ));
    if (request.done && request.status inside {StatusOk, StatusErased, StatusUncorrectable})
      error($sformatf("%s sent a read after it completed", request.name()));
    if (read.index > 0) begin
      previous = request.reads[read.index-1];
      if (previous.attempt == null)
        error(
            $sformatf(
            "%s sent read %0d before read %0d returned", request.name(), read.index + 1, read.index
            ));
      else if (previous.attempt.terminal())
        error($sformatf(
              "%s sent read %0d after attempt %0d ended the request",
              request.name(),
              read.index + 1,
              read.index
              ));
    end

    if (read.index == 0) foreach (expected[i]) expected[i] = 0;
    else if (read.index <= 8) cfg.retry_offsets(request.page_type, read.index - 1, expected);
    if (read.index > 0 || !tracker_built)
      foreach (expected[i])
      if (expected[i] != read.offsets[i])
        error($sformatf(
              "%s read %0d level %0d offset %0d, expected %0d",
              request.name(),
              read.index + 1,
              i + 1,
              read.offsets[i],
              expected[i]
              ));
  endfunction

  function tvn_tb_attempt evaluate(tvn_tb_request request, bits_t bits, bit fault, bit bad_length);
    tvn_tb_attempt attempt;
    bits_t llr;
    bits_t decision;
    int iterations;
    int corrected;
    int success;

    attempt = new();
    if (fault) begin
      attempt.kind = AttemptFault;
      return attempt;
    end
    if (bad_length) begin
      attempt.kind = AttemptBadLength;
      return attempt;
    end

    attempt.zero_count = model_zero_count(bits);
    if (attempt.zero_count != count_zeros(bits))
      error($sformatf("model zero count %0d differs from %0d", attempt.zero_count, count_zeros(bits)
            ));
    if (request.page != null) attempt.raw_errors = flash.errors(request.page, bits);
    if (attempt.zero_count <= int'(cfg.erased_threshold)) begin
      attempt.kind = AttemptErased;
      return attempt;
    end

    attempt.syndrome_weight = model_syndrome_weight(bits);
    if (attempt.syndrome_weight == 0) begin
      attempt.data = information(bits, request);
      attempt.kind = crc_passes(attempt.data) ? AttemptBypass : AttemptCrcFail;
      return attempt;
    end

    // a bit-flipping success is final for this read, and a CRC failure on it moves the ladder on
    if (bit_flip_built) begin
      int passes;
      bit solved;
      success = model_bf_decode(bits, decision, passes, solved);
      if (success != 0) begin
        attempt.bit_flip = 1;
        attempt.solved = solved;
        attempt.iterations = passes;
        attempt.corrected = 0;
        foreach (bits[i]) if (decision[i] != bits[i]) attempt.corrected++;
        attempt.data = information(decision, request);
        attempt.kind = crc_passes(attempt.data) ? AttemptDecoded : AttemptCrcFail;
        return attempt;
      end
      bit_flip_failed++;
    end

    llr = new[cfg.n];
    foreach (bits[i])
    llr[i] = byte'(cfg.llr(request.page_type, request.wl_group, DepthHard, int'(bits[i])));
    success = model_ms_decode(llr, cfg.beta(), cfg.iter_limit(DepthHard), decision, iterations,
                              corrected);
    attempt.iterations = iterations;
    attempt.corrected = corrected;
    if (success == 0) begin
      attempt.kind = AttemptDecodeFail;
      return attempt;
    end
    attempt.data = information(decision, request);
    attempt.kind = crc_passes(attempt.data) ? AttemptDecoded : AttemptCrcFail;
    return attempt;
  endfunction

  function bits_t information(bits_t codeword, tvn_tb_request request);
    bits_t data;
    data = new[cfg.k];
    foreach (data[i]) data[i] = codeword[i];
    scramble(seed_of(request.die, request.page_addr, request.cw_index), data);
    return data;
  endfunction

  // the burst is charged to whichever read held its ID when the burst started
  function void on_burst(int read_id, tvn_tb_read sent, bits_t bits, bit fault, int length_delta,
                         longint cycle);
    tvn_tb_read read;
    tvn_tb_request request;
    bit active;

    if (!owner.exists(read_id)) begin
      bump(CountUnknownId, counts_exact);
      return;
    end
    read = owner[read_id];
    owner.delete(read_id);
    read.last_cycle = cycle;
    request = read.request;
    if (request == null) return;
    if (sent != read) request.loose = 1;
    active = counts_exact && !request.done && request.cancel_cycle < 0 &&
        cycle < request.accept_cycle + cfg.fire_delay(request.budget_code);

    read.attempt = evaluate(request, bits, fault, length_delta != 0);
    attempts[read.attempt.kind]++;
    if (!fault && length_delta == 0 && request.page != null && request.page.cells == CellsNormal)
    begin
      raw_errors += read.attempt.raw_errors;
      raw_bits += cfg.n;
    end
    if (length_delta != 0) bump(CountBadLength, active);
    if (fault) bump(CountReadFault, active);
    if (read.attempt.kind == AttemptCrcFail) bump(CountMiscorrection, active);
  endfunction

  function void on_output(int tag, bit [127:0] data, bit last, longint cycle);
    tvn_tb_request request;
    if (!busy.exists(tag)) begin
      error($sformatf("output beat for idle tag %0d", tag));
      return;
    end
    request = busy[tag];
    if (request.first_beat_cycle < 0) request.first_beat_cycle = cycle;
    if (request.beats >= cfg.k / 128) begin
      error($sformatf("%s sent more than %0d output beats", request.name(), cfg.k / 128));
      return;
    end
    for (int i = 0; i < 128; i++) request.data[128*request.beats+i] = byte'(data[i]);
    request.beats++;
    data_beats++;
    if (last != (request.beats == cfg.k / 128))
      error($sformatf("%s TLAST %0d on output beat %0d", request.name(), last, request.beats - 1));
  endfunction

  function void on_completion(bit [63:0] word, longint presented, longint cycle, longint stalls);
    tvn_tb_request request;
    request = check_completion(word, presented, cycle, stalls);
    if (release_memory && request != null && request.status <= StatusErased) free_request(request);
  endfunction

  // long runs drop the cells and data of finished requests
  function void free_request(tvn_tb_request request);
    if (request.page != null) begin
      request.page.threshold.delete();
      request.page.codeword.delete();
      request.page.info.delete();
      flash.pages.delete(page_key(request.die, request.page_addr, request.cw_index));
    end
    request.data.delete();
    foreach (request.reads[i])
    if (request.reads[i].attempt != null) request.reads[i].attempt.data.delete();
  endfunction

  function tvn_tb_request check_completion(bit [63:0] word, longint presented, longint cycle,
                                           longint stalls);
    tvn_tb_request request;
    tvn_tb_read last;
    int tag;
    longint limit;
    longint fire;
    int cap;

    tag = int'(word[4:0]);
    if (word[7:5] != 0 || word[11] || word[15] || word[23:22] != 0 || word[31] || word[63:48] != 0)
      error($sformatf("completion 0x%016h has reserved bits set", word));
    if (!busy.exists(tag)) begin
      error($sformatf("completion 0x%016h for tag %0d, which has no request", word, tag));
      return null;
    end
    request = busy[tag];
    busy.delete(tag);
    request.done = 1;
    request.status = int'(word[10:8]);
    request.tier = int'(word[14:12]);
    request.iterations = int'(word[21:16]);
    request.reads_used = int'(word[30:24]);
    request.corrected = int'(word[47:32]);
    request.complete_cycle = presented;
    if (request.status < 8) completions[request.status]++;

    limit = cfg.budget_cycles(request.budget_code) + (stalls - request.stall_at_accept);
    if (presented - request.accept_cycle > limit)
      error($sformatf(
            "%s completed %0d cycles after acceptance, budget %0d",
            request.name(),
            presented - request.accept_cycle,
            limit
            ));
    cap = cfg.iter_limit(DepthHard);
    if (request.reads.size() > 0 && request.reads[$].attempt != null &&
        request.reads[$].attempt.bit_flip)
      cap = BitFlipPassCap;
    if (request.iterations > cap)
      error($sformatf("%s reports %0d iterations, cap %0d", request.name(), request.iterations, cap
            ));
    if (request.iterations > max_iterations) max_iterations = request.iterations;
    if (request.status != StatusOk && (request.iterations != 0 || request.corrected != 0))
      error($sformatf(
            "%s status %0d with iterations %0d corrected %0d",
            request.name(),
            request.status,
            request.iterations,
            request.corrected
            ));
    if (request.status != StatusOk && request.beats != 0)
      error($sformatf(
            "%s status %0d after %0d data beats", request.name(), request.status, request.beats));
    if (request.reads_used < request.reads.size())
      error($sformatf(
            "%s reports %0d reads, %0d were sent",
            request.name(),
            request.reads_used,
            request.reads.size()
            ));
    if (request.reads_used > reads_allowed(request) && !request.loose)
      error($sformatf(
            "%s reports %0d reads, %0d allowed",
            request.name(),
            request.reads_used,
            reads_allowed(
                request
            )
            ));
    if (request.status == StatusTimeout) bump(CountTimeout, 1);

    if (request.status == StatusOk) begin
      if (request.beats != cfg.k / 128)
        error($sformatf("%s OK after %0d data beats", request.name(), request.beats));
      else if (request.page != null && !same_bits(request.data, request.page.info))
        error($sformatf("%s delivered data that differs from what was written", request.name()));
      else if (!crc_passes(request.data))
        error($sformatf("%s delivered data with a failing CRC", request.name()));
      else if (!reencodes(request))
        error($sformatf("%s delivered data that does not encode to a codeword", request.name()));
    end
    if (request.loose) return request;

    fire = request.accept_cycle + cfg.fire_delay(request.budget_code);
    last = request.reads.size() > 0 ? request.reads[$] : null;
    if (request.status inside {StatusOk, StatusErased, StatusUncorrectable}) begin
      if (request.reads_used != request.reads.size())
        error($sformatf(
              "%s reports %0d reads, %0d were sent",
              request.name(),
              request.reads_used,
              request.reads.size()
              ));
      if (last == null || last.attempt == null) begin
        error(
            $sformatf(
            "%s completed with status %0d before its read returned", request.name(), request.status
            ));
        return request;
      end
      for (int i = 0; i + 1 < request.reads.size(); i++)
      if (request.reads[i].attempt == null || request.reads[i].attempt.terminal())
        error($sformatf("%s went on after attempt %0d", request.name(), i + 1));
      if (request.cancel_cycle >= 0 && request.cancel_cycle <= last.last_cycle)
        error($sformatf(
              "%s status %0d although cancelled before its last burst ended",
              request.name(),
              request.status
              ));
      if (last.last_cycle >= fire)
        error($sformatf(
              "%s status %0d although its watchdog fired before its last burst ended",
              request.name(),
              request.status
              ));
    end

    case (request.status)
      StatusOk: begin
        tier_ok[tier_of(last.index)]++;
        if (last.attempt != null && last.attempt.bit_flip) begin
          bit_flip_ok++;
          if (last.attempt.solved) bit_flip_solved++;
        end
        if (!last.attempt.success())
          error($sformatf("%s OK, model attempt kind %s", request.name(), last.attempt.kind.name()
                ));
        else begin
          if (request.tier != tier_of(last.index))
            error($sformatf(
                  "%s tier %0d, expected %0d", request.name(), request.tier, tier_of(last.index)));
          if (request.iterations != last.attempt.iterations ||
              request.corrected != last.attempt.corrected)
            error($sformatf(
                  "%s iterations %0d corrected %0d, model %0d and %0d",
                  request.name(),
                  request.iterations,
                  request.corrected,
                  last.attempt.iterations,
                  last.attempt.corrected
                  ));
          if (request.beats == cfg.k / 128 && !same_bits(request.data, last.attempt.data))
            error($sformatf("%s data differs from the model decode", request.name()));
        end
      end
      StatusErased: begin
        if (last.attempt.kind != AttemptErased)
          error($sformatf(
                "%s erased, model attempt kind %s", request.name(), last.attempt.kind.name()));
        if (request.tier != tier_of(last.index))
          error($sformatf(
                "%s erased at tier %0d, expected %0d",
                request.name(),
                request.tier,
                tier_of(
                    last.index
                )
                ));
      end
      StatusUncorrectable: begin
        if (last.attempt.terminal())
          error($sformatf(
                "%s uncorrectable, model attempt kind %s", request.name(), last.attempt.kind.name()
                ));
        if (request.reads.size() != reads_allowed(request))
          error($sformatf(
                "%s uncorrectable after %0d reads, expected %0d",
                request.name(),
                request.reads.size(),
                reads_allowed(
                    request
                )
                ));
        if (request.tier != TierFail)
          error($sformatf("%s uncorrectable at tier %0d", request.name(), request.tier));
      end
      StatusTimeout, StatusCancelled: begin
        if (request.status == StatusTimeout && presented < fire)
          error($sformatf(
                "%s timed out %0d cycles after acceptance, watchdog at %0d",
                request.name(),
                presented - request.accept_cycle,
                fire - request.accept_cycle
                ));
        if (request.status == StatusCancelled && request.cancel_cycle < 0)
          error($sformatf("%s cancelled without a cancel", request.name()));
        if (request.status == StatusCancelled && request.cancel_cycle > fire + 8)
          error($sformatf(
                "%s cancelled %0d cycles after its watchdog fired",
                request.name(),
                request.cancel_cycle - fire
                ));
        if (request.status == StatusCancelled && request.beats_at_cancel > 0)
          error($sformatf("%s cancelled after a data beat was taken", request.name()));
        // a ladder that has moved on but not yet sent the next read may report the next tier
        if (!(request.tier == (request.reads_used > 1 ? 1 : 0) ||
              (request.tier == TierRetry && request.reads_used == 1 &&
               reads_allowed(
                request
            ) > 1) || (request.tier == TierFail && request.reads_used == reads_allowed(
                request
            ))))
          error($sformatf(
                "%s tier %0d with %0d reads", request.name(), request.tier, request.reads_used));
      end
      default: error($sformatf("%s unknown status %0d", request.name(), request.status));
    endcase
    return request;
  endfunction

  function bit reencodes(tvn_tb_request request);
    bits_t scrambled;
    bits_t codeword;
    scrambled = new[cfg.k];
    foreach (scrambled[i]) scrambled[i] = request.data[i];
    scramble(seed_of(request.die, request.page_addr, request.cw_index), scrambled);
    model_encode(scrambled, cfg.n, codeword);
    return model_syndrome_weight(
        codeword
    ) == 0 && (request.page == null || same_bits(
        codeword, request.page.codeword
    ));
  endfunction

  function string history(tvn_tb_request request);
    string text;
    text = $sformatf("accepted at %0d", request.accept_cycle);
    if (request.cancel_cycle >= 0)
      text = {text, $sformatf(", cancelled at %0d", request.cancel_cycle)};
    foreach (request.reads[i])
    text = {
      text,
      $sformatf(
          ", read %0d ID %0d burst end %0d %s",
          i + 1,
          request.reads[i].read_id,
          request.reads[i].last_cycle,
          request.reads[i].attempt == null ? "pending" : request.reads[i].attempt.kind.name()
      )
    };
    return text;
  endfunction

  function void final_check();
    foreach (busy[tag])
    error($sformatf("%s never completed, %s", busy[tag].name(), history(busy[tag])));
    foreach (all[i]) begin
      if (all[i].loose || !all[i].done || all[i].status < 0) continue;
      // a cancelled or timed-out request reports the reads sent up to its completion
      if (all[i].status inside {StatusTimeout, StatusCancelled}) continue;
      if (all[i].reads.size() != all[i].reads_used)
        error($sformatf(
              "%s reported %0d reads, %0d were sent",
              all[i].name(),
              all[i].reads_used,
              all[i].reads.size()
              ));
    end
  endfunction

  function void check_count(count_e kind, int value);
    if (value < count_low[kind] || value > count_high[kind])
      error($sformatf(
            "counter %s reads %0d, expected %0d to %0d",
            kind.name(),
            value,
            count_low[kind],
            count_high[kind]
            ));
  endfunction

  function string summary();
    return $sformatf(
        {
          "%0d requests: %0d ok, %0d uncorrectable, %0d erased, %0d timeout, ",
          "%0d cancelled, ok at tier 0/1 %0d/%0d, max iterations %0d, raw BER %0.2e, ",
          "attempts fault/length/erased/bypass/decoded/failed/crc %0d/%0d/%0d/%0d/%0d/%0d/%0d, ",
          "bit-flip ok/solved/failed %0d/%0d/%0d"
        },
        all.size(),
        completions[0],
        completions[1],
        completions[2],
        completions[3],
        completions[4],
        tier_ok[0],
        tier_ok[1],
        max_iterations,
        raw_bits > 0 ? real'(raw_errors) / real'(raw_bits) : 0.0,
        attempts[0],
        attempts[1],
        attempts[2],
        attempts[3],
        attempts[4],
        attempts[5],
        attempts[6],
        bit_flip_ok,
        bit_flip_solved,
        bit_flip_failed
    );
  endfunction
endclass
