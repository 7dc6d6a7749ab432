module tb_out;
  import tvn_pkg::*;

  parameter int unsigned Z = 64;
  parameter int unsigned Seed = 1;
  parameter int unsigned RandomCount = 120;

  localparam int unsigned K = 64 * Z;
  localparam int unsigned Beats = K / StreamWidth;
  localparam int unsigned Period = 10;

  // the drivers change inputs on the falling edge and sample just before the rising edge
  localparam int unsigned SampleDelay = 4;

  logic clk;
  logic rst_n;

  tvn_source_if #(.Z(Z)) bypass ();
  tvn_source_if #(.Z(Z)) ms_hard ();
  tvn_source_if #(.Z(Z)) ms_soft ();
  tvn_source_if #(.Z(Z)) rebuilt ();
  tvn_commit_if commit ();
  tvn_crc_result_if crc_result ();
  tvn_accumulate_if accumulate ();
  tvn_kill_if kill ();
  tvn_event_if out_events ();

  logic out_tvalid;
  logic out_tready;
  logic [StreamWidth-1:0] out_tdata;
  logic [TagWidth-1:0] out_tid;
  logic out_tlast;

  tvn_out #(
      .Z(Z)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .bypass(bypass),
      .ms_hard(ms_hard),
      .ms_soft(ms_soft),
      .rebuilt(rebuilt),
      .commit(commit),
      .crc_result(crc_result),
      .accumulate(accumulate),
      .kill(kill),
      .events(out_events),
      .out_tvalid(out_tvalid),
      .out_tready(out_tready),
      .out_tdata(out_tdata),
      .out_tid(out_tid),
      .out_tlast(out_tlast)
  );

  initial begin
    clk = 1'b0;
    forever #(Period / 2) clk = !clk;
  end

  // reference from the decoding specification, bit by bit
  function automatic logic [31:0] reference_crc(input bit [K-1:0] info, input int count);
    logic [31:0] c;
    bit f;
    c = 32'hFFFFFFFF;
    for (int n = 0; n < count; n++) begin
      f = c[31] ^ info[n];
      c = {c[30:0], 1'b0};
      if (f) c = c ^ 32'h04C11DB7;
    end
    return c ^ 32'hFFFFFFFF;
  endfunction

  function automatic bit [K-1:0] reference_scramble(input bit [K-1:0] info,
                                                    input logic [31:0] seed);
    logic [ 31:0] s;
    bit   [K-1:0] result;
    s = seed;
    result = info;
    for (int n = 0; n < K; n++) begin
      result[n] = info[n] ^ s[31];
      s = {s[30:0], s[31] ^ s[21] ^ s[1] ^ s[0]};
    end
    return result;
  endfunction

  // register contents after the bits of value, most significant first
  function automatic logic [31:0] register_run(input logic [31:0] start, input logic [31:0] value);
    logic [31:0] c;
    bit f;
    c = start;
    for (int i = 31; i >= 0; i--) begin
      f = c[31] ^ value[i];
      c = {c[30:0], 1'b0};
      if (f) c = c ^ 32'h04C11DB7;
    end
    return c;
  endfunction

  // flips of the stored crc that leave exactly the given residue bits wrong
  function automatic logic [31:0] crc_flip_for(input logic [31:0] target);
    logic [31:0] image[32];
    logic [31:0] combo[32];
    logic [31:0] swap;
    logic [31:0] result;
    int row;
    for (int j = 0; j < 32; j++) begin
      image[j] = register_run('0, 32'(1) << j);
      combo[j] = 32'(1) << j;
    end
    row = 0;
    for (int m = 31; m >= 0; m--) begin
      for (int r = row; r < 32; r++) begin
        if (image[r][m]) begin
          swap = image[r];
          image[r] = image[row];
          image[row] = swap;
          swap = combo[r];
          combo[r] = combo[row];
          combo[row] = swap;
          for (int q = 0; q < 32; q++) begin
            if (q != row && image[q][m]) begin
              image[q] ^= image[row];
              combo[q] ^= combo[row];
            end
          end
          row++;
          break;
        end
      end
    end
    result = '0;
    for (int q = 0; q < 32; q++) begin
      for (int m = 0; m < 32; m++) begin
        if (image[q] == 32'(1) << m && target[m]) result ^= combo[q];
      end
    end
    return result;
  endfunction

  function automatic bit reference_pass(input bit [K-1:0] info);
    logic [31:0] crc;
    crc = reference_crc(info, K - 32);
    for (int i = 0; i < 32; i++) begin
      if (info[K-32+i] != crc[31-i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [31:0] check_string_crc();
    string text;
    logic [31:0] c;
    bit f;
    text = "123456789";
    c = 32'hFFFFFFFF;
    for (int i = 0; i < text.len(); i++) begin
      for (int j = 7; j >= 0; j--) begin
        f = c[31] ^ text[i][j];
        c = {c[30:0], 1'b0};
        if (f) c = c ^ 32'h04C11DB7;
      end
    end
    return c ^ 32'hFFFFFFFF;
  endfunction

  class codeword;
    int id;
    int source;
    tag_t tag;
    gen_t gen;
    logic [31:0] seed;
    logic [IterWidth-1:0] iterations;
    logic [CorrCountWidth-1:0] corrected;
    peer_mark_t peer;
    bit unscrambled;
    bit [K-1:0] plain;
    bit [K-1:0] sent;
    bit expect_pass;
    bit refuse;
    int gap_percent;

    // observed
    bit taken;
    bit withdrawn;
    bit killed;
    longint kill_cycle;
    longint taken_cycle;
    int verdicts;
    bit verdict_pass;
    peer_mark_t verdict_peer;
    int requests;
    longint request_cycle;
    bit granted;
    int beats;
    bit data_ok;
    int done_count;
    longint kill_seen_cycle;
    int kill_at_beat;
    int transfers;
    int transfer_beats;
    longint first_beat_cycle;
    bit transfer_ok;
  endclass

  localparam int unsigned SourceBypass = 0;
  localparam int unsigned SourceHard = 1;
  localparam int unsigned SourceSoft = 2;
  localparam int unsigned SourceRebuilt = 3;
  localparam int unsigned Sources = 4;

  // a transfer's first beat follows its start by this many cycles
  localparam int unsigned TransferLatency = 3;

  int errors;
  longint cycle;
  int next_id;
  codeword by_key[int];
  codeword all_words[$];
  codeword pending[Sources][$];
  int taken_order[$];
  int miscorrections;
  int fail_verdicts;
  int rebuild_crc_events;
  int plain_fail_verdicts;
  int peer_transfers;
  int kills_in_transfer;
  int hard_contended;
  int sweep_dropped;
  int sweep_moved;
  int out_ready_percent;
  bit hold_output;
  int crc_ready_percent;
  int refuse_percent;
  int response_delay_max;
  bit [Sources-1:0] driver_busy;

  function automatic int key_of(tag_t tag, gen_t gen);
    return int'(tag) * 16 + int'(gen);
  endfunction

  function automatic void error(string message);
    errors++;
    $display("ERROR %0d: %s", cycle, message);
    $display("out_unit Z=%0d: FAIL (stopped at the first error)", Z);
    $finish;
  endfunction

  // A rebuilt word is sent unscrambled. Some of them carry a nonzero seed, which the
  // plain flag must override.
  function automatic codeword make_word(int source, bit corrupt, bit refuse,
                                        logic [31:0] crc_flip = '0, bit peer = 1'b0);
    codeword w;
    logic [31:0] crc;
    bit [K-1:0] received;
    w = new;
    w.id = next_id++;
    w.source = source;
    w.tag = tag_t'(w.id % 32);
    w.gen = gen_t'((w.id / 32) % 16);
    w.unscrambled = source == SourceRebuilt;
    w.seed = scrambler_seed(5'($urandom), 24'($urandom), 2'($urandom));
    if (w.unscrambled && $urandom_range(0, 1) == 0) w.seed = '0;
    w.iterations = w.unscrambled ? '0 : IterWidth'($urandom_range(0, 20));
    w.corrected = w.unscrambled ? '0 : CorrCountWidth'($urandom);
    w.peer = '0;
    if (peer) begin
      w.peer.valid  = 1'b1;
      w.peer.slot   = rebuild_slot_t'($urandom);
      w.peer.member = member_t'($urandom);
    end
    for (int i = 0; i < K / 32; i++) w.plain[i*32+:32] = $urandom;
    crc = reference_crc(w.plain, K - 32);
    crc ^= crc_flip;
    for (int i = 0; i < 32; i++) w.plain[K-32+i] = crc[31-i];
    w.sent = w.unscrambled ? w.plain : reference_scramble(w.plain, w.seed);
    if (corrupt) begin
      int position;
      position = $urandom_range(0, K - 1);
      w.sent[position] = !w.sent[position];
    end
    received = w.unscrambled ? w.sent : reference_scramble(w.sent, w.seed);
    w.expect_pass = reference_pass(received);
    w.plain = received;
    w.refuse = refuse;
    w.gap_percent = 0;
    w.kill_at_beat = -1;
    by_key[key_of(w.tag, w.gen)] = w;
    all_words.push_back(w);
    return w;
  endfunction

  task automatic send(codeword w);
    pending[w.source].push_back(w);
  endtask

  task automatic sample ();
    @(negedge clk);
    #(SampleDelay);
  endtask

  // source driver
  task automatic drive_source(int source);
    codeword w;
    bit fire;
    forever begin
      @(negedge clk);
      if (pending[source].size() == 0) continue;
      w = pending[source].pop_front();
      if (w.killed) begin
        w.withdrawn = 1'b1;
        continue;
      end
      driver_busy[source] = 1'b1;
      set_header(source, 1'b1, w);
      forever begin
        #(SampleDelay);
        fire = header_valid_of(source) && header_ready_of(source);
        if (!fire && kill.valid && kill.tag == w.tag && kill.gen == w.gen) begin
          w.withdrawn = 1'b1;
          @(negedge clk);
          break;
        end
        @(negedge clk);
        if (fire) break;
      end
      set_header(source, 1'b0, w);
      if (!w.withdrawn) begin
        for (int c = 0; c < 64; c++) begin
          while ($urandom_range(
              0, 99
          ) < w.gap_percent) begin
            set_column(source, 1'b0, 0, w);
            @(negedge clk);
          end
          set_column(source, 1'b1, c, w);
          forever begin
            #(SampleDelay);
            fire = data_ready_of(source);
            @(negedge clk);
            if (fire) break;
          end
        end
        set_column(source, 1'b0, 0, w);
      end
      driver_busy[source] = 1'b0;
    end
  endtask

  function automatic bit header_valid_of(int source);
    case (source)
      SourceBypass: return bypass.header_valid;
      SourceHard: return ms_hard.header_valid;
      SourceSoft: return ms_soft.header_valid;
      default: return rebuilt.header_valid;
    endcase
  endfunction

  function automatic bit header_ready_of(int source);
    case (source)
      SourceBypass: return bypass.header_ready;
      SourceHard: return ms_hard.header_ready;
      SourceSoft: return ms_soft.header_ready;
      default: return rebuilt.header_ready;
    endcase
  endfunction

  function automatic source_header_t header_of(int source);
    case (source)
      SourceBypass: return bypass.header;
      SourceHard: return ms_hard.header;
      SourceSoft: return ms_soft.header;
      default: return rebuilt.header;
    endcase
  endfunction

  function automatic bit data_ready_of(int source);
    case (source)
      SourceBypass: return bypass.data_ready;
      SourceHard: return ms_hard.data_ready;
      SourceSoft: return ms_soft.data_ready;
      default: return rebuilt.data_ready;
    endcase
  endfunction

  function automatic void set_header(int source, bit valid, codeword w);
    source_header_t h;
    h.tag = w.tag;
    h.gen = w.gen;
    h.soft_job = source == SourceSoft;
    h.plain = w.unscrambled;
    h.seed = w.seed;
    h.iterations = w.iterations;
    h.peer = w.peer;
    case (source)
      SourceBypass: begin
        bypass.header_valid = valid;
        bypass.header = h;
      end
      SourceHard: begin
        ms_hard.header_valid = valid;
        ms_hard.header = h;
      end
      SourceSoft: begin
        ms_soft.header_valid = valid;
        ms_soft.header = h;
      end
      default: begin
        rebuilt.header_valid = valid;
        rebuilt.header = h;
      end
    endcase
  endfunction

  function automatic void set_column(int source, bit valid, int c, codeword w);
    logic [Z-1:0] data;
    logic last;
    data = valid ? w.sent[c*Z+:Z] : 'x;
    last = valid && c == 63;
    case (source)
      SourceBypass: begin
        bypass.data_valid = valid;
        bypass.data = data;
        bypass.data_last = last;
        bypass.corrected = w.corrected;
      end
      SourceHard: begin
        ms_hard.data_valid = valid;
        ms_hard.data = data;
        ms_hard.data_last = last;
        ms_hard.corrected = w.corrected;
      end
      SourceSoft: begin
        ms_soft.data_valid = valid;
        ms_soft.data = data;
        ms_soft.data_last = last;
        ms_soft.corrected = w.corrected;
      end
      default: begin
        rebuilt.data_valid = valid;
        rebuilt.data = data;
        rebuilt.data_last = last;
        rebuilt.corrected = w.corrected;
      end
    endcase
  endfunction

  // kill pulse
  task automatic kill_word(codeword w);
    @(negedge clk);
    kill.valid = 1'b1;
    kill.tag = w.tag;
    kill.gen = w.gen;
    w.killed = 1'b1;
    w.kill_cycle = cycle + 1;
    @(negedge clk);
    kill.valid = 1'b0;
  endtask

  // scheduled kills
  codeword kill_queue[$];
  longint  kill_due  [$];

  initial begin
    codeword victim;
    forever begin
      sample ();
      foreach (kill_queue[i]) begin
        if (kill_due[i] <= cycle) begin
          victim = kill_queue[i];
          kill_queue.delete(i);
          kill_due.delete(i);
          kill_word(victim);
          break;
        end
      end
    end
  end

  // random ready levels
  always @(negedge clk) begin
    out_tready <= !hold_output && $urandom_range(0, 99) < out_ready_percent;
    crc_result.ready <= $urandom_range(0, 99) < crc_ready_percent;
    commit.req_ready <= $urandom_range(0, 99) < 70;
  end

  // context model answering commit requests one cycle or more after they are taken
  initial begin
    codeword w;
    bit grant;
    commit.rsp_valid = 1'b0;
    commit.rsp_grant = 1'b0;
    forever begin
      sample ();
      if (commit.req_valid && commit.req_ready) begin
        if (!by_key.exists(key_of(commit.req_tag, commit.req_gen))) begin
          error($sformatf(
                "commit request for unknown tag %0d gen %0d", commit.req_tag, commit.req_gen));
          continue;
        end
        w = by_key[key_of(commit.req_tag, commit.req_gen)];
        w.requests++;
        if (w.peer.valid) error($sformatf("peer word %0d asked for a commit", w.id));
        if (commit.req_corrected != w.corrected || commit.req_iterations != w.iterations)
          error($sformatf(
                "word %0d commit fields %0d %0d, expected %0d %0d",
                w.id,
                commit.req_corrected,
                commit.req_iterations,
                w.corrected,
                w.iterations
                ));
        grant = !w.refuse && !w.killed;
        repeat ($urandom_range(1, response_delay_max)) @(negedge clk);
        commit.rsp_valid = 1'b1;
        commit.rsp_grant = grant;
        w.granted = grant;
        @(negedge clk);
        commit.rsp_valid = 1'b0;
        commit.rsp_grant = 1'b0;
      end
    end
  end

  // monitors
  bit [K-1:0] stream_data;
  int stream_beats;
  codeword header_seen[$];
  bit request_seen;
  bit request_open;
  bit grant_open;
  longint wait_since[Sources];
  longint last_admit[Sources];
  bit [K-1:0] transfer_data;
  int transfer_beats;
  codeword transfer_word;
  bit transfer_gap;

  function automatic bit is_hard(int source);
    return source != SourceSoft;
  endfunction

  initial begin
    codeword w;
    int admitted;
    foreach (wait_since[s]) wait_since[s] = 0;
    foreach (last_admit[s]) last_admit[s] = -1;
    forever begin
      sample ();
      cycle++;

      // header handshakes
      foreach (header_seen[i]) begin
        if (!kill.busy[header_seen[i].tag])
          error($sformatf("tag %0d not busy after its header was taken", header_seen[i].tag));
      end
      header_seen.delete();
      admitted = -1;
      for (int s = 0; s < Sources; s++) begin
        if (header_valid_of(s) && header_ready_of(s)) begin
          source_header_t h;
          h = header_of(s);
          w = by_key[key_of(h.tag, h.gen)];
          w.taken = 1'b1;
          w.taken_cycle = cycle;
          taken_order.push_back(w.id);
          header_seen.push_back(w);
          admitted = s;
        end
      end

      // No hard source is admitted twice while another hard header waits through both.
      if (admitted >= 0 && is_hard(admitted)) begin
        for (int s = 0; s < Sources; s++) begin
          if (s != admitted && is_hard(s) && header_valid_of(s)) hard_contended++;
          if (s != admitted && is_hard(
                  s
              ) && header_valid_of(
                  s
              ) && last_admit[admitted] >= 0 && wait_since[s] <= last_admit[admitted])
            error($sformatf(
                  "hard source %0d waited through two admissions of source %0d", s, admitted));
        end
        last_admit[admitted] = cycle;
      end
      for (int s = 0; s < Sources; s++) begin
        if (!header_valid_of(s) || (header_ready_of(s) && s == admitted)) wait_since[s] = cycle + 1;
      end

      // commit requests, timed from the rise of req_valid
      if (commit.req_valid && !request_seen) begin
        by_key[key_of(commit.req_tag, commit.req_gen)].request_cycle = cycle;
      end
      request_seen = commit.req_valid;

      // crc verdicts
      if (crc_result.valid && crc_result.ready) begin
        w = by_key[key_of(crc_result.tag, crc_result.gen)];
        w.verdicts++;
        w.verdict_pass = crc_result.pass;
        w.verdict_peer = crc_result.peer;
        if (!crc_result.pass && w.unscrambled) plain_fail_verdicts++;
        else if (!crc_result.pass) fail_verdicts++;
      end

      if (out_events.events.miscorrection) miscorrections++;
      if (out_events.events.rebuild_crc) rebuild_crc_events++;
      begin
        events_t others;
        others = out_events.events;
        others.miscorrection = 1'b0;
        others.rebuild_crc = 1'b0;
        if (others != '0) error("unexpected event from the output unit");
      end

      // kills as the unit sees them
      if (kill.valid && by_key.exists(key_of(kill.tag, kill.gen)))
        by_key[key_of(kill.tag, kill.gen)].kill_seen_cycle = cycle;

      // accumulate beats, back to back and never beside host traffic
      if (transfer_beats != 0 && !accumulate.valid) transfer_gap = 1'b1;
      if (accumulate.valid) begin
        if (!kill.busy[accumulate.tag]) error("tag not busy during its transfer");
        if (out_tvalid) error("accumulate beat beside an output beat");
        if (grant_open) error("accumulate beat while a host word is granted");
        if (!accumulate.last && (request_open || commit.req_valid))
          error("accumulate beat while a commit request is open");
        if (transfer_beats == 0) begin
          transfer_gap  = 1'b0;
          transfer_word = null;
          if (!by_key.exists(key_of(accumulate.tag, accumulate.gen))) begin
            error($sformatf("transfer of unknown tag %0d gen %0d", accumulate.tag, accumulate.gen));
          end else begin
            transfer_word = by_key[key_of(accumulate.tag, accumulate.gen)];
            transfer_word.first_beat_cycle = cycle;
            if (transfer_word.killed && cycle >= transfer_word.kill_seen_cycle + TransferLatency)
              error($sformatf("word %0d began its transfer after its kill", transfer_word.id));
          end
        end
        if (transfer_word != null) begin
          if (accumulate.slot != transfer_word.peer.slot ||
              accumulate.member != transfer_word.peer.member ||
              accumulate.tag != transfer_word.tag || accumulate.gen != transfer_word.gen)
            error($sformatf("transfer of word %0d changed its fields", transfer_word.id));
          if (transfer_word.kill_at_beat == transfer_beats) begin
            kill_queue.push_back(transfer_word);
            kill_due.push_back(cycle);
            kills_in_transfer++;
          end
        end
        transfer_data[transfer_beats*StreamWidth+:StreamWidth] = accumulate.data;
        transfer_beats++;
        if (accumulate.last) begin
          if (transfer_word != null) begin
            transfer_word.transfers++;
            transfer_word.transfer_beats = transfer_beats;
            transfer_word.transfer_ok = transfer_data == transfer_word.plain && !transfer_gap;
            peer_transfers++;
          end
          transfer_beats = 0;
        end
      end

      // host port as the context model sees it
      if (commit.rsp_valid) request_open = 1'b0;
      else if (commit.req_valid && commit.req_ready) request_open = 1'b1;
      if (commit.rsp_valid && commit.rsp_grant) grant_open = 1'b1;

      // output beats
      if (out_tvalid && out_tready) begin
        stream_data[stream_beats*StreamWidth+:StreamWidth] = out_tdata;
        stream_beats++;
        if (out_tlast) begin
          grant_open = 1'b0;
          w = null;
          foreach (all_words[i]) begin
            if (all_words[i].tag == out_tid && all_words[i].granted && all_words[i].beats == 0)
              w = all_words[i];
          end
          if (w == null) begin
            error($sformatf("stream of tag %0d without a granted word", out_tid));
          end else begin
            w.beats   = stream_beats;
            w.data_ok = stream_data == w.plain;
          end
          stream_beats = 0;
        end
      end

      if (commit.done_valid) begin
        foreach (all_words[i]) begin
          if (all_words[i].tag == commit.done_tag && all_words[i].beats != 0 &&
              all_words[i].done_count == 0) begin
            all_words[i].done_count++;
            break;
          end
        end
      end
    end
  end

  // wait until every word has left the unit
  task automatic drain(string phase);
    int quiet;
    int waited;
    quiet = 0;
    waited = 0;
    hold_output = 1'b0;
    while (quiet < 30) begin
      sample ();
      waited++;
      if (pending[0].size() + pending[1].size() + pending[2].size() + pending[3].size() == 0 &&
          driver_busy == '0 && kill_queue.size() == 0 && kill.busy == '0 && !crc_result.valid &&
          !out_tvalid && !commit.req_valid && !accumulate.valid)
        quiet++;
      else quiet = 0;
      if (waited > 20000 * Z / 64) begin
        error($sformatf("%s did not drain", phase));
        break;
      end
    end
  endtask

  // end of phase checks
  task automatic check_words(string phase, int first, int last);
    codeword w;
    int streamed;
    int refused;
    int failed;
    int killed;
    int moved;
    streamed = 0;
    refused  = 0;
    failed   = 0;
    killed   = 0;
    moved    = 0;
    for (int i = first; i < last; i++) begin
      w = all_words[i];
      if (w.verdicts == 1 && w.verdict_peer != w.peer)
        error($sformatf("word %0d verdict peer %p, expected %p", w.id, w.verdict_peer, w.peer));
      if (w.transfers > 1 || (w.transfers == 1 && (w.transfer_beats != Beats || !w.transfer_ok)))
        error($sformatf(
              "word %0d: %0d transfers, %0d beats, data and timing match %0d",
              w.id,
              w.transfers,
              w.transfer_beats,
              w.transfer_ok
              ));
      if (w.transfers != 0 && (!w.peer.valid || !w.expect_pass))
        error($sformatf("word %0d moved to the accumulate port", w.id));
      if (w.killed) begin
        killed++;
        if (w.verdicts > 1 || w.requests > 1) error($sformatf("killed word %0d doubled", w.id));
        if (w.verdicts == 1 && w.verdict_pass != w.expect_pass)
          error($sformatf("killed word %0d wrong verdict", w.id));
        if (w.requests == 1 && w.request_cycle > w.kill_cycle)
          error($sformatf("killed word %0d requested a commit after its kill", w.id));
        if (w.beats != 0 && (!w.data_ok || w.beats != Beats))
          error($sformatf("killed word %0d streamed bad data", w.id));
        if (w.kill_at_beat >= 0 && w.transfers != 1)
          error($sformatf("word %0d killed during its transfer was cut", w.id));
        continue;
      end
      if (!w.taken) begin
        error($sformatf("word %0d never taken", w.id));
        continue;
      end
      if (w.verdicts != 1 || w.verdict_pass != w.expect_pass) begin
        error($sformatf(
              "word %0d verdicts %0d pass %0d, expected one with pass %0d",
              w.id,
              w.verdicts,
              w.verdict_pass,
              w.expect_pass
              ));
        continue;
      end
      if (!w.expect_pass) begin
        failed++;
        if (w.requests != 0 || w.beats != 0)
          error($sformatf("word %0d failed its crc but was offered", w.id));
        continue;
      end
      if (w.peer.valid) begin
        moved++;
        if (w.transfers != 1) error($sformatf("peer word %0d was not moved", w.id));
        if (w.requests != 0 || w.beats != 0)
          error($sformatf("peer word %0d reached the host port", w.id));
        continue;
      end
      if (w.requests != 1) begin
        error($sformatf("word %0d requested %0d commits", w.id, w.requests));
        continue;
      end
      if (w.refuse) begin
        refused++;
        if (w.beats != 0) error($sformatf("refused word %0d streamed", w.id));
        continue;
      end
      streamed++;
      if (w.beats != Beats || !w.data_ok)
        error($sformatf("word %0d streamed %0d beats, data match %0d", w.id, w.beats, w.data_ok));
      if (w.done_count != 1) error($sformatf("word %0d done count %0d", w.id, w.done_count));
    end
    $display("%s: %0d words, %0d streamed, %0d moved, %0d refused, %0d crc failures, %0d killed",
             phase, last - first, streamed, moved, refused, failed, killed);
  endtask

  function automatic int order_index(codeword w);
    foreach (taken_order[i]) if (taken_order[i] == w.id) return i;
    return -1;
  endfunction

  task automatic expect_order(string name, codeword first, codeword second);
    if (order_index(
            first
        ) < 0 || order_index(
            second
        ) < 0 || order_index(
            first
        ) > order_index(
            second
        ))
      error($sformatf("%s: word %0d should be taken before word %0d", name, first.id, second.id));
  endtask

  task automatic wait_taken(codeword w);
    int waited;
    waited = 0;
    while (!w.taken && waited < 5000) begin
      sample ();
      waited++;
    end
    if (!w.taken) error($sformatf("word %0d was not taken", w.id));
  endtask

  task automatic idle_cycles(int count);
    repeat (count) sample ();
  endtask

  initial begin
    codeword h1;
    codeword h2;
    codeword h3;
    codeword s1;
    codeword p1;
    codeword w;
    int first;
    int source;
    void'($urandom(Seed));

    errors = 0;
    cycle = 0;
    next_id = 0;
    miscorrections = 0;
    fail_verdicts = 0;
    rebuild_crc_events = 0;
    plain_fail_verdicts = 0;
    peer_transfers = 0;
    kills_in_transfer = 0;
    hard_contended = 0;
    out_ready_percent = 100;
    crc_ready_percent = 100;
    refuse_percent = 0;
    response_delay_max = 2;
    hold_output = 1'b0;
    driver_busy = '0;
    kill.valid = 1'b0;
    kill.tag = '0;
    kill.gen = '0;
    bypass.header_valid = 1'b0;
    ms_hard.header_valid = 1'b0;
    ms_soft.header_valid = 1'b0;
    rebuilt.header_valid = 1'b0;
    bypass.data_valid = 1'b0;
    ms_hard.data_valid = 1'b0;
    ms_soft.data_valid = 1'b0;
    rebuilt.data_valid = 1'b0;

    // reference sanity
    if (check_string_crc() != 32'hFC891918)
      error($sformatf("reference crc of 123456789 is %08x", check_string_crc()));
    else $display("reference crc of 123456789 is fc891918");

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    if (out_tvalid || crc_result.valid || commit.req_valid) error("valid asserted in reset");
    rst_n = 1'b1;

    fork
      drive_source(SourceBypass);
      drive_source(SourceHard);
      drive_source(SourceSoft);
      drive_source(SourceRebuilt);
    join_none

    // clean and corrupted words from every source
    first = all_words.size();
    for (int i = 0; i < 12; i++) send(make_word(i % 3, i % 4 == 3, 1'b0));
    drain("basic");
    check_words("basic", first, all_words.size());

    // stored crc off by one residue bit at a time
    first = all_words.size();
    for (int m = 0; m < 32; m++) begin
      logic [31:0] flip;
      flip = crc_flip_for(32'(1) << m);
      if (register_run('0, flip) != 32'(1) << m) error("crc flip solver failed");
      send(make_word(m % 3, 1'b0, 1'b0, flip));
    end
    drain("residue bits");
    check_words("residue bits", first, all_words.size());

    // the sequencer holds off two verdicts, so a third word must wait
    first = all_words.size();
    crc_ready_percent = 0;
    for (int i = 0; i < 3; i++) send(make_word(i % 2, i == 1, 1'b0));
    idle_cycles(400);
    if (all_words[first+2].taken) error("word taken with both verdict slots held");
    crc_ready_percent = 100;
    drain("verdict hold");
    check_words("verdict hold", first, all_words.size());

    // a hard and a soft word offered together
    first = all_words.size();
    taken_order.delete();
    s1 = make_word(SourceSoft, 1'b0, 1'b0);
    h1 = make_word(SourceHard, 1'b0, 1'b0);
    sample ();
    send(s1);
    send(h1);
    drain("hard before soft");
    expect_order("hard before soft", h1, s1);
    check_words("hard before soft", first, all_words.size());

    // the soft word waits for an empty buffer, then is not starved by steady hard traffic
    first = all_words.size();
    taken_order.delete();
    hold_output = 1'b1;
    h1 = make_word(SourceBypass, 1'b0, 1'b0);
    send(h1);
    wait_taken(h1);
    s1 = make_word(SourceSoft, 1'b0, 1'b0);
    send(s1);
    idle_cycles(200);
    if (s1.taken) error("soft word taken while the other buffer held a codeword");
    h2 = make_word(SourceHard, 1'b0, 1'b0);
    send(h2);
    wait_taken(h2);
    h3 = make_word(SourceBypass, 1'b0, 1'b0);
    send(h3);
    idle_cycles(150);
    if (s1.taken || h3.taken) error("a word was taken with no free buffer");
    hold_output = 1'b0;
    drain("soft fairness");
    expect_order("soft fairness", h1, h2);
    expect_order("soft fairness", h2, s1);
    expect_order("soft fairness", s1, h3);
    check_words("soft fairness", first, all_words.size());

    // a soft word alone takes a buffer when both are empty
    first = all_words.size();
    s1 = make_word(SourceSoft, 1'b0, 1'b0);
    send(s1);
    drain("soft alone");
    check_words("soft alone", first, all_words.size());

    // refusals free the buffer without a beat
    first = all_words.size();
    for (int i = 0; i < 6; i++) send(make_word(i % 2, 1'b0, i % 2 == 0));
    drain("refusal");
    check_words("refusal", first, all_words.size());

    // kill of a word waiting for the port
    first = all_words.size();
    hold_output = 1'b1;
    h1 = make_word(SourceBypass, 1'b0, 1'b0);
    h2 = make_word(SourceHard, 1'b0, 1'b0);
    send(h1);
    wait_taken(h1);
    send(h2);
    wait_taken(h2);
    idle_cycles(80);
    if (h2.verdicts != 1) error("second word has no verdict before its kill");
    kill_word(h2);
    idle_cycles(3);
    if (kill.busy[h2.tag]) error("killed word still busy");
    // a stream in progress is never cut
    kill_word(h1);
    hold_output = 1'b0;
    drain("kill waiting");
    if (h1.beats != Beats || !h1.data_ok) error("stream cut by a kill");
    if (h2.requests != 0) error("killed word requested a commit");
    check_words("kill waiting", first, all_words.size());

    // kill while filling and kill of a waiting header
    first = all_words.size();
    h1 = make_word(SourceHard, 1'b0, 1'b0);
    h1.gap_percent = 60;
    send(h1);
    wait_taken(h1);
    idle_cycles(20);
    kill_word(h1);
    hold_output = 1'b1;
    h2 = make_word(SourceBypass, 1'b0, 1'b0);
    send(h2);
    wait_taken(h2);
    s1 = make_word(SourceSoft, 1'b0, 1'b0);
    send(s1);
    idle_cycles(100);
    kill_word(s1);
    hold_output = 1'b0;
    drain("kill filling");
    if (h1.verdicts != 0 || h1.requests != 0) error("word killed while filling was reported");
    if (s1.taken || !s1.withdrawn) error("killed header was taken");
    check_words("kill filling", first, all_words.size());

    // rebuilt words skip the descrambler, and their crc failures are no miscorrections
    first = all_words.size();
    for (int i = 0; i < 8; i++) send(make_word(SourceRebuilt, i % 3 == 1, i == 4));
    drain("plain source");
    check_words("plain source", first, all_words.size());
    if (plain_fail_verdicts == 0 || rebuild_crc_events != plain_fail_verdicts)
      error($sformatf(
            "%0d rebuilt-word crc events for %0d failed plain verdicts",
            rebuild_crc_events,
            plain_fail_verdicts
            ));

    // clean and failing peer words from both decoder sources, beside host words
    first = all_words.size();
    for (int i = 0; i < 12; i++) begin
      send(make_word(i % 2, i % 5 == 2, 1'b0, '0, i % 3 != 0));
    end
    drain("peer words");
    check_words("peer words", first, all_words.size());

    // a peer word held behind a host stream is dropped by its kill
    first = all_words.size();
    hold_output = 1'b1;
    h1 = make_word(SourceBypass, 1'b0, 1'b0);
    p1 = make_word(SourceHard, 1'b0, 1'b0, '0, 1'b1);
    send(h1);
    wait_taken(h1);
    send(p1);
    idle_cycles(150);
    if (!h1.granted || p1.verdicts != 1 || !p1.verdict_pass)
      error("peer word not waiting behind the held stream");
    if (p1.transfers != 0 || accumulate.valid) error("peer word moved while a host word streams");
    kill_word(p1);
    idle_cycles(3);
    if (kill.busy[p1.tag]) error("killed peer word still busy");
    hold_output = 1'b0;
    drain("peer kill waiting");
    if (p1.transfers != 0) error("killed peer word was moved");
    check_words("peer kill waiting", first, all_words.size());

    // a kill during a transfer lets it finish, with a host word behind it in the other buffer
    first = all_words.size();
    for (int i = 0; i < 4; i++) begin
      p1 = make_word(i % 2, 1'b0, 1'b0, '0, 1'b1);
      p1.kill_at_beat = i == 0 ? 0 : $urandom_range(1, Beats - 8);
      send(p1);
      send(make_word(i % 2 == 0 ? SourceHard : SourceRebuilt, 1'b0, 1'b0));
      drain("peer kill moving");
    end
    check_words("peer kill moving", first, all_words.size());

    // kills swept across the cycle in which the port frees for a waiting peer word
    first = all_words.size();
    sweep_dropped = 0;
    sweep_moved = 0;
    for (int delay = Beats - 6; delay <= Beats + 6; delay++) begin
      int waited;
      hold_output = 1'b1;
      h1 = make_word(SourceBypass, 1'b0, 1'b0);
      p1 = make_word(SourceHard, 1'b0, 1'b0, '0, 1'b1);
      send(h1);
      wait_taken(h1);
      send(p1);
      waited = 0;
      while (!(h1.granted && p1.verdicts == 1) && waited < 1000) begin
        sample ();
        waited++;
      end
      idle_cycles(10);
      @(negedge clk);
      hold_output = 1'b0;
      repeat (delay) @(negedge clk);
      kill_word(p1);
      drain("kill sweep");
      if (p1.transfers == 0) sweep_dropped++;
      else sweep_moved++;
    end
    check_words("kill sweep", first, all_words.size());
    if (sweep_dropped == 0 || sweep_moved == 0)
      error($sformatf(
            "kill sweep missed the port release, %0d dropped and %0d moved",
            sweep_dropped,
            sweep_moved
            ));

    // commit requests racing peer words for the port, with slow answers so that peer
    // verdicts land while a request is open
    first = all_words.size();
    response_delay_max = 150;
    for (int i = 0; i < RandomCount / 6; i++) begin
      h1 = make_word($urandom_range(0, 1) == 0 ? SourceBypass : SourceRebuilt, 1'b0,
                     $urandom_range(0, 99) < 20);
      p1 = make_word(SourceHard, $urandom_range(0, 99) < 10, 1'b0, '0, 1'b1);
      if ($urandom_range(0, 1) == 0) begin
        send(h1);
        idle_cycles($urandom_range(0, 80));
        send(p1);
      end else begin
        send(p1);
        idle_cycles($urandom_range(0, 80));
        send(h1);
      end
      idle_cycles($urandom_range(0, 120));
    end
    drain("commit race");
    response_delay_max = 2;
    check_words("commit race", first, all_words.size());

    // the three hard sources take turns
    first = all_words.size();
    hard_contended = 0;
    for (int i = 0; i < 12; i++) begin
      int hard_source;
      hard_source = i % 3 == 0 ? SourceBypass : i % 3 == 1 ? SourceHard : SourceRebuilt;
      send(make_word(hard_source, 1'b0, 1'b0, '0, hard_source != SourceRebuilt && i % 2 == 0));
    end
    drain("hard turns");
    check_words("hard turns", first, all_words.size());
    if (hard_contended < 6) error($sformatf("only %0d contended hard admissions", hard_contended));

    // random traffic with backpressure, failures, refusals and kills
    first = all_words.size();
    out_ready_percent = 60;
    crc_ready_percent = 50;
    for (int i = 0; i < RandomCount; i++) begin
      bit peer;
      source = $urandom_range(0, 9);
      source = source < 3 ? SourceBypass : source < 6 ? SourceHard : source < 8 ? SourceSoft :
          SourceRebuilt;
      peer = source <= SourceHard && $urandom_range(0, 99) < 35;
      w = make_word(source, $urandom_range(0, 99) < 15, $urandom_range(0, 99) < 10, '0, peer);
      w.gap_percent = $urandom_range(0, 3) == 0 ? 30 : 0;
      send(w);
      if ($urandom_range(0, 99) < 10) begin
        kill_queue.push_back(w);
        kill_due.push_back(cycle + longint'($urandom_range(1, 150)));
      end
      if ($urandom_range(0, 3) == 0) idle_cycles($urandom_range(0, 100));
    end
    drain("random");
    check_words("random", first, all_words.size());

    if (miscorrections != fail_verdicts)
      error($sformatf(
            "%0d miscorrection events for %0d failed verdicts", miscorrections, fail_verdicts));
    if (rebuild_crc_events != plain_fail_verdicts)
      error($sformatf(
            "%0d rebuilt-word crc events for %0d failed plain verdicts",
            rebuild_crc_events,
            plain_fail_verdicts
            ));
    if (kills_in_transfer < 4) error("kills during a transfer not covered");
    $display("%0d peer transfers, %0d kills during a transfer, %0d rebuilt-word crc failures",
             peer_transfers, kills_in_transfer, rebuild_crc_events);
    $display("kill sweep: %0d peer words dropped, %0d moved", sweep_dropped, sweep_moved);

    if (errors == 0) $display("out_unit Z=%0d: PASS", Z);
    else $display("out_unit Z=%0d: FAIL (%0d errors)", Z, errors);
    $finish;
  end

endmodule
