module tb_syn;
  import tvn_pkg::*;

  parameter int unsigned Z = 64;
  parameter int unsigned RandomBursts = Z > 128 ? 240 : 1500;
  parameter int unsigned LineRateBursts = 16;

  localparam int unsigned Rows = tvn_code_pkg::BaseRows;
  localparam int unsigned Cols = tvn_code_pkg::BaseCols;
  localparam int unsigned InfoCols = tvn_code_pkg::InfoCols;
  localparam int unsigned N = Cols * Z;
  localparam int unsigned Beats = N / StreamWidth;
  localparam int unsigned Threshold = 256;
  localparam int StreamedCases = 16;

  typedef logic [N-1:0] codeword_t;
  typedef logic [Rows*Z-1:0] syndrome_t;

  typedef enum {
    PayloadClean,
    PayloadErrors,
    PayloadRandom,
    PayloadErased,
    PayloadAtThreshold,
    PayloadAboveThreshold,
    PayloadZeros
  } payload_e;

  typedef enum {
    LengthRight,
    LengthShort,
    LengthLong
  } length_e;

  typedef enum {
    BufferFree,
    BufferSyn,
    BufferDecoder
  } buffer_state_e;

  class burst_c;
    int serial;
    read_id_t read_id;
    tag_t tag;
    gen_t gen;
    read_kind_e kind = ReadKindHard;
    read_aux_t aux;
    tier_e tier;
    bit known;
    bit discard;
    payload_e payload;
    length_e length;
    bit fault;
    codeword_t data;
    syndrome_t syndrome;
    int zero_count;
    int weight;
    logic [StreamWidth-1:0] beats[$];
    bit lasts[$];
    bit users[$];
    int kill_beat = -1;
    bit wrong_gen_kill;
    int late_kill_delay = -1;
    int discard_beat = -1;
    int forced_id = -1;
    int ones_count;

    // observed
    bit started;
    int start_cycle;
    int end_cycle;
    bit ended;
    bit dropped_at_start;
    bit has_buffer;
    int buffer;
    bit killed;
    bit late_killed;
    bit got_done;
    bit got_free;
    bit dropped_by_unit;
    bit got_handover;
    int id_frees;
    read_result_e expected_result;
    bit routed;
    bit discarded_mid;
    int beats_taken;
    int soft_writes;
    bit soft_last_seen;
    bit got_figures;
    bit counted;

    function bit bad_length();
      return length != LengthRight;
    endfunction

    // a fault or wrong length counts when the request was still live at the last beat
    function bit error_counted();
      return got_done || (late_killed && !discarded_mid);
    endfunction

    function bit streamed();
      return kind != ReadKindHard;
    endfunction

    // figures are owed only for a whole, clean sweep burst that nothing discarded or killed
    function bit figures_due();
      return kind == ReadKindSweep && routed && !bad_length() && !fault && !discarded_mid
          && !killed && !late_killed;
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic fdata_tvalid;
  logic fdata_tready;
  logic [StreamWidth-1:0] fdata_tdata;
  logic [ReadIdWidth-1:0] fdata_tid;
  logic fdata_tlast;
  logic fdata_tuser;

  tvn_read_lookup_if read_lookup ();
  tvn_read_done_if read_done ();
  tvn_hard_buf_if #(.Z(Z)) hard_buf ();
  tvn_soft_write_if #(.Z(Z)) soft_write ();
  tvn_sweep_figures_if sweep_figures ();
  tvn_kill_if kill ();
  tvn_config_if config_bus ();
  tvn_event_if events ();

  tvn_syn #(
      .Z(Z)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fdata_tvalid(fdata_tvalid),
      .fdata_tready(fdata_tready),
      .fdata_tdata(fdata_tdata),
      .fdata_tid(fdata_tid),
      .fdata_tlast(fdata_tlast),
      .fdata_tuser(fdata_tuser),
      .read_lookup(read_lookup),
      .read_done(read_done),
      .hard_buf(hard_buf),
      .soft_write(soft_write),
      .sweep_figures(sweep_figures),
      .kill(kill),
      .config_bus(config_bus),
      .events(events)
  );

  always #1.5625 clk = !clk;

  // read tracker of the context manager
  read_entry_t entries[ReadIdCount];
  assign read_lookup.entry = entries[fdata_tid];

  // buffer pool of the scheduler
  buffer_state_e buffer_state[HardBufCount];
  burst_c buffer_owner[HardBufCount];
  int buffer_release_at[HardBufCount];
  codeword_t buffer_data[HardBufCount];
  logic [Cols-1:0] buffer_cols[HardBufCount];
  syndrome_t buffer_syndrome[HardBufCount];
  logic [Rows-1:0] buffer_rows[HardBufCount];

  burst_c active;
  burst_c waiting[$];
  burst_c all_bursts[$];
  bit id_taken[ReadIdCount];
  int cycle = 0;
  int errors = 0;
  int serial = 0;
  bit fire_q = 1'b0;
  bit gaps = 1'b1;
  bit alloc_random = 1'b1;
  bit done_random = 1'b1;
  int release_delay_max = 40;
  int stall_cycles = 0;
  int first_fire_cycle = -1;
  int last_fire_cycle = -1;
  int event_unknown = 0;
  int event_bad_length = 0;
  int event_read_fault = 0;
  int results[8];
  int kills_mid = 0;
  int unrelated_kills = 0;
  int kills_late_taken = 0;
  int kills_late_dropped = 0;
  int kind_counts[3];
  int streamed_dropped_at_start = 0;
  int streamed_discarded_mid = 0;
  int streamed_killed_mid = 0;
  int soft_beats = 0;
  int soft_lasts_alone = 0;
  int figures_seen = 0;
  int figures_due_count = 0;

  // soft beat the unit must put on the assembler port in the next cycle
  bit soft_expect_valid = 1'b0;
  bit soft_expect_last = 1'b0;
  int soft_expect_buffer;
  int soft_expect_beat;
  logic [StreamWidth-1:0] soft_expect_data;
  burst_c soft_expect_burst;

  typedef struct {
    tag_t tag;
    gen_t gen;
    int   due;
  } kill_request_t;
  kill_request_t kill_requests[$];

  function automatic void fail(string what);
    errors++;
    $display("ERROR %0t: %s", $time, what);
    $display("syn_unit: FAIL (stopped at the first error)");
    $finish;
  endfunction

  // syndrome straight from the code definition, one check bit at a time
  function automatic syndrome_t reference_syndrome(codeword_t word);
    // kept out of line, because inlined at every burst it makes the build too large
    /* verilator no_inline_task */
    syndrome_t checks = '0;
    int shift;
    for (int row = 0; row < Rows; row++) begin
      for (int col = 0; col < Cols; col++) begin
        shift = tvn_code_pkg::BaseShift[row][col];
        if (shift < 0) continue;
        shift = shift % Z;
        for (int i = 0; i < Z; i++) begin
          checks[row*Z+i] ^= word[col*Z+(i+shift)%Z];
        end
      end
    end
    return checks;
  endfunction

  // lane i of the result takes lane (i + shift) mod Z
  function automatic logic [Z-1:0] lane_rotate(logic [Z-1:0] column, int shift);
    logic [Z-1:0] result;
    for (int i = 0; i < Z; i++) result[i] = column[(i+shift)%Z];
    return result;
  endfunction

  // systematic encoding as the decoding specification derives it
  function automatic codeword_t encode(logic [InfoCols*Z-1:0] info);
    /* verilator no_inline_task */
    codeword_t word = '0;
    syndrome_t lambda;
    logic [Z-1:0] p64 = '0;
    logic [Z-1:0] parity;
    int shift;
    word[InfoCols*Z-1:0] = info;
    lambda = reference_syndrome(word);
    for (int row = 0; row < Rows; row++) p64 ^= lambda[row*Z+:Z];
    word[64*Z+:Z] = p64;
    parity = lambda[0+:Z] ^ lane_rotate(p64, tvn_code_pkg::BaseShift[0][64] % Z);
    word[65*Z+:Z] = parity;
    for (int row = 1; row < Rows - 1; row++) begin
      parity = lambda[row*Z+:Z] ^ word[(64+row)*Z+:Z];
      shift  = tvn_code_pkg::BaseShift[row][64];
      if (shift >= 0) parity ^= lane_rotate(p64, shift % Z);
      word[(65+row)*Z+:Z] = parity;
    end
    if (reference_syndrome(word) != '0) $fatal(1, "testbench encoder gives a nonzero syndrome");
    return word;
  endfunction

  function automatic logic [InfoCols*Z-1:0] random_info();
    codeword_t word = random_word();
    return word[InfoCols*Z-1:0];
  endfunction

  function automatic codeword_t random_word();
    codeword_t word;
    for (int i = 0; i < N; i += 32) word[i+:32] = $urandom();
    return word;
  endfunction

  function automatic codeword_t ones_with_zeros(int zeros);
    codeword_t word = '1;
    int placed = 0;
    int position;
    while (placed < zeros) begin
      position = $urandom_range(0, N - 1);
      if (word[position]) begin
        word[position] = 1'b0;
        placed++;
      end
    end
    return word;
  endfunction

  function automatic read_result_e expected_result(burst_c b);
    if (b.fault) return ReadFault;
    if (b.bad_length()) return ReadBadLength;
    if (b.zero_count <= Threshold) return ReadErased;
    if (b.weight == 0) return ReadClean;
    return ReadErrors;
  endfunction

  function automatic bit handover(read_result_e result);
    return result == ReadClean || result == ReadErrors;
  endfunction

  function automatic burst_c make_burst(payload_e payload, length_e length, bit fault, bit known,
                                        bit discard, read_kind_e kind = ReadKindHard);
    burst_c b = new();
    codeword_t word;
    int count;
    int flips;
    b.serial = serial++;
    b.kind = kind;
    b.aux = read_aux_t'($urandom());
    b.tier = kind == ReadKindSoft ? ($urandom_range(0, 1) ? TierSoft3 : TierSoft2) :
        kind == ReadKindSweep ? TierValley : TierHard;
    b.payload = payload;
    b.length = length;
    b.fault = fault;
    b.known = known;
    b.discard = discard;
    b.tag = pick_tag();
    b.gen = gen_t'($urandom());
    case (payload)
      PayloadClean: b.data = encode(random_info());
      PayloadErrors: begin
        word  = encode(random_info());
        flips = $urandom_range(1, 40);
        for (int i = 0; i < flips; i++) word[$urandom_range(0, N-1)] ^= 1'b1;
        b.data = word;
      end
      PayloadErased: b.data = ones_with_zeros($urandom_range(0, Threshold));
      PayloadAtThreshold: b.data = ones_with_zeros(Threshold);
      PayloadAboveThreshold: b.data = ones_with_zeros(Threshold + 1);
      PayloadZeros: b.data = '0;
      default: b.data = random_word();
    endcase
    b.syndrome = reference_syndrome(b.data);
    b.weight = $countones(b.syndrome);
    b.zero_count = N - $countones(b.data);
    b.ones_count = $countones(b.data);

    case (length)
      LengthShort: count = $urandom_range(1, Beats - 1);
      LengthLong: count = Beats + $urandom_range(1, 6);
      default: count = Beats;
    endcase
    word = random_word();
    for (int beat = 0; beat < count; beat++) begin
      b.beats.push_back(beat < Beats ? b.data[beat*StreamWidth+:StreamWidth] : word[127:0]);
      b.lasts.push_back(beat == count - 1);
      b.users.push_back(1'b0);
    end
    if (fault) b.users[$urandom_range(0, count-1)] = 1'b1;
    b.expected_result = expected_result(b);
    return b;
  endfunction

  function automatic burst_c one_beat_burst();
    burst_c b = make_burst(PayloadRandom, LengthShort, 1'b0, 1'b1, 1'b0);
    while (b.beats.size() > 1) begin
      void'(b.beats.pop_back());
      void'(b.lasts.pop_back());
      void'(b.users.pop_back());
    end
    b.lasts[0] = 1'b1;
    return b;
  endfunction

  // a tag no burst in hand uses, so events can be matched by tag
  function automatic tag_t pick_tag();
    bit used[TagCount];
    int free_tags[$];
    foreach (waiting[i]) used[waiting[i].tag] = 1'b1;
    if (active != null && !active.ended) used[active.tag] = 1'b1;
    for (int tag = 0; tag < TagCount; tag++) if (!used[tag]) free_tags.push_back(tag);
    if (free_tags.size() == 0) return tag_t'($urandom_range(0, TagCount - 1));
    return tag_t'(free_tags[$urandom_range(0, free_tags.size()-1)]);
  endfunction

  function automatic int pick_read_id();
    int id;
    do id = $urandom_range(0, ReadIdCount - 1); while (id_taken[id]);
    return id;
  endfunction

  task automatic request_kill(tag_t tag, gen_t gen, int delay);
    kill_request_t request;
    request.tag = tag;
    request.gen = gen;
    request.due = cycle + delay;
    kill_requests.push_back(request);
  endtask

  // flash data driver, one burst at a time, each beat held until taken
  task automatic send_burst(burst_c b);
    b.read_id = read_id_t'(b.forced_id >= 0 ? b.forced_id : pick_read_id());
    id_taken[b.read_id] = 1'b1;
    if (b.known) begin
      entries[b.read_id] = '{
          valid: 1'b1,
          discard: b.discard,
          tag: b.tag,
          gen: b.gen,
          kind: b.kind,
          tier: b.tier,
          aux: b.aux
      };
    end
    all_bursts.push_back(b);
    for (int beat = 0; beat < b.beats.size(); beat++) begin
      while (gaps && $urandom_range(
          0, 5
      ) == 0) begin
        fdata_tvalid = 1'b0;
        @(negedge clk);
      end
      if (beat == 0) active = b;
      fdata_tvalid = 1'b1;
      fdata_tdata = b.beats[beat];
      fdata_tid = b.read_id;
      fdata_tlast = b.lasts[beat];
      fdata_tuser = b.users[beat];
      if (beat == b.kill_beat) request_kill(b.tag, b.wrong_gen_kill ? b.gen + 1'b1 : b.gen, 0);
      // the sequencer gave up the tier while this burst was on its way
      if (beat == b.discard_beat && b.known) begin
        entries[b.read_id].discard = 1'b1;
        b.discarded_mid = 1'b1;
      end
      do @(negedge clk); while (!fire_q);
    end
    fdata_tvalid = 1'b0;
    if (!b.known) id_taken[b.read_id] = 1'b0;
    if (b.late_kill_delay >= 0) request_kill(b.tag, b.gen, b.late_kill_delay);
  endtask

  // kill pulses, and the discard bits the context manager sets with them
  always @(negedge clk) begin
    kill.valid = 1'b0;
    if (rst_n && kill_requests.size() != 0 && kill_requests[0].due <= cycle) begin
      kill.valid = 1'b1;
      kill.tag   = kill_requests[0].tag;
      kill.gen   = kill_requests[0].gen;
      for (int id = 0; id < ReadIdCount; id++) begin
        if (entries[id].valid && entries[id].tag == kill.tag && entries[id].gen == kill.gen) begin
          entries[id].discard = 1'b1;
        end
      end
      void'(kill_requests.pop_front());
    end else if (rst_n && $urandom_range(0, 7) == 0) begin
      // kills of other requests land on first beats and must leave every burst alone
      for (int tag = 0; tag < TagCount; tag++) begin
        bit used = 1'b0;
        foreach (waiting[i]) if (waiting[i].tag == tag_t'(tag)) used = 1'b1;
        for (int id = 0; id < ReadIdCount; id++) begin
          if (entries[id].valid && entries[id].tag == tag_t'(tag)) used = 1'b1;
        end
        if (!used) begin
          kill.valid = 1'b1;
          kill.tag   = tag_t'(tag);
          kill.gen   = gen_t'($urandom);
          unrelated_kills++;
          break;
        end
      end
    end
  end

  // scheduler side: grants, decoder releases, read_done backpressure
  function automatic void drive_scheduler();
    int candidates[$];
    for (int buffer = 0; buffer < HardBufCount; buffer++) begin
      if (buffer_state[buffer] == BufferDecoder && buffer_release_at[buffer] <= cycle) begin
        buffer_state[buffer] = BufferFree;
      end
      if (buffer_state[buffer] == BufferFree) candidates.push_back(buffer);
    end
    hard_buf.alloc_ready = candidates.size() != 0 && (!alloc_random || $urandom_range(0, 3) != 0);
    if (candidates.size() != 0) begin
      hard_buf.alloc_buf = hard_buf_t'(candidates[$urandom_range(0, candidates.size()-1)]);
    end else begin
      hard_buf.alloc_buf = hard_buf_t'($urandom());
    end
    read_done.ready = !done_random || $urandom_range(0, 2) != 0;
    if (done_random && cycle % 2000 < 150) read_done.ready = 1'b0;
  endfunction

  always @(negedge clk) drive_scheduler();

  function automatic bit resolved(burst_c b);
    if (b.streamed() && b.known && b.routed) begin
      if (!b.ended) return 1'b0;
      if (b.got_done) return 1'b1;
      // a dropped burst leaves no trace but its tag going idle
      if (b.killed || b.late_killed || b.discarded_mid) return !kill.busy[b.tag];
      return 1'b0;
    end
    if (!b.known || !b.has_buffer) return b.ended;
    return b.got_done || (b.got_free && b.dropped_by_unit);
  endfunction

  // the oldest ended burst of this read ID still owed a read_done
  function automatic burst_c find_waiting(read_id_t read_id);
    foreach (waiting[i]) begin
      if (waiting[i].read_id == read_id && waiting[i].ended
          && (waiting[i].has_buffer || waiting[i].routed)
          && !waiting[i].got_done && !(waiting[i].got_free && waiting[i].dropped_by_unit)) begin
        return waiting[i];
      end
    end
    return null;
  endfunction

  function automatic void note_free();
    int buffer = hard_buf.free_buf;
    burst_c b;
    if (buffer_state[buffer] != BufferSyn) begin
      fail($sformatf("free of buffer %0d not held by the unit", buffer));
      return;
    end
    b = buffer_owner[buffer];
    if (b.got_free) fail("buffer freed twice");
    if (!b.ended) fail($sformatf("burst %0d: buffer freed before its last beat", b.serial));
    b.got_free = 1'b1;
    // the verdict that freed the buffer raised read_done in the same cycle, or dropped it
    b.dropped_by_unit = !(read_done.valid && read_done.read_id == b.read_id);
    if (b.dropped_by_unit && !b.killed && !b.late_killed) begin
      fail($sformatf("burst %0d dropped with no kill", b.serial));
    end
    buffer_state[buffer] = BufferFree;
  endfunction

  function automatic void note_write();
    int buffer = hard_buf.write_buf;
    if (buffer_state[buffer] != BufferSyn) fail("column write to a buffer not held");
    buffer_data[buffer][hard_buf.write_col*Z+:Z] = hard_buf.write_data;
    buffer_cols[buffer][hard_buf.write_col] = 1'b1;
  endfunction

  function automatic void note_syndrome();
    int buffer = hard_buf.syndrome_buf;
    if (buffer_state[buffer] != BufferSyn) fail("syndrome write to a buffer not held");
    buffer_syndrome[buffer][hard_buf.syndrome_row*Z+:Z] = hard_buf.syndrome_data;
    buffer_rows[buffer][hard_buf.syndrome_row] = 1'b1;
  endfunction

  function automatic void note_id_free();
    burst_c owner = null;
    foreach (all_bursts[i]) begin
      if (owner == null && all_bursts[i].known && all_bursts[i].read_id == read_lookup.free_id
          && all_bursts[i].ended && all_bursts[i].id_frees == 0) begin
        owner = all_bursts[i];
      end
    end
    if (owner == null)
      fail($sformatf("read ID %0d freed with no ended burst", read_lookup.free_id));
    else owner.id_frees++;
    id_taken[read_lookup.free_id] = 1'b0;
  endfunction

  function automatic void note_first_beat();
    int buffer;
    active.started = 1'b1;
    active.start_cycle = cycle;
    active.dropped_at_start = entries[active.read_id].discard;
    kind_counts[int'(active.kind)]++;
    if (active.streamed() && active.known) begin
      active.routed = !active.dropped_at_start;
      if (active.dropped_at_start) streamed_dropped_at_start++;
    end
    if (hard_buf.alloc_valid && hard_buf.alloc_ready) begin
      buffer = hard_buf.alloc_buf;
      if (buffer_state[buffer] != BufferFree) fail("allocated buffer is not free");
      buffer_state[buffer] = BufferSyn;
      buffer_owner[buffer] = active;
      buffer_cols[buffer] = '0;
      buffer_rows[buffer] = '0;
      active.has_buffer = 1'b1;
      active.buffer = buffer;
      // a kill caught the first beat while it waited for a buffer
      if (active.dropped_at_start) active.killed = 1'b1;
    end
    waiting.push_back(active);
  endfunction

  function automatic void note_kill();
    foreach (waiting[i]) begin
      if (waiting[i].tag == kill.tag && waiting[i].gen == kill.gen) begin
        if (!waiting[i].ended) waiting[i].killed = 1'b1;
        else waiting[i].late_killed = 1'b1;
      end
    end
  endfunction

  function automatic void check_busy();
    burst_c kept[$];
    foreach (waiting[i]) begin
      burst_c b = waiting[i];
      if (resolved(b)) continue;
      kept.push_back(b);
      if (b.known && cycle > b.start_cycle && (b.has_buffer || b.routed || !b.ended)
          && !kill.busy[b.tag]) begin
        fail($sformatf("tag %0d not busy with burst %0d in hand", b.tag, b.serial));
      end
    end
    waiting = kept;
  endfunction

  // checks at the clock edge, before any register moves
  always @(posedge clk) begin
    fire_q <= fdata_tvalid && fdata_tready;
    if (rst_n) begin
      cycle <= cycle + 1;
      check_soft_write();
      if (sweep_figures.valid) check_figures();
      if (hard_buf.free_valid) note_free();
      if (hard_buf.write_valid) note_write();
      if (hard_buf.syndrome_valid) note_syndrome();
      if (read_done.valid && read_done.ready) check_done();
      if (read_lookup.free_valid) begin
        note_id_free();
        entries[read_lookup.free_id].valid <= 1'b0;
      end
      soft_expect_valid = 1'b0;
      soft_expect_last  = 1'b0;
      if (fdata_tvalid && fdata_tready) begin
        if (!active.started) note_first_beat();
        expect_soft_write();
        if (first_fire_cycle < 0) first_fire_cycle = cycle;
        last_fire_cycle = cycle;
      end else if (fdata_tvalid) begin
        stall_cycles++;
      end
      if (kill.valid) note_kill();
      if (fdata_tvalid && fdata_tready && fdata_tlast) begin
        active.ended = 1'b1;
        active.end_cycle = cycle;
      end
      check_busy();
      if (events.events.unknown_id) event_unknown++;
      if (events.events.bad_length) event_bad_length++;
      if (events.events.read_fault) event_read_fault++;
    end
  end

  function automatic void check_done();
    burst_c b = find_waiting(read_done.read_id);
    read_result_e result = read_result_e'(read_done.result);
    if (b == null) begin
      fail($sformatf("read_done for read ID %0d with no ended hard burst", read_done.read_id));
      return;
    end
    b.got_done = 1'b1;
    if (b.killed) fail($sformatf("read_done for burst %0d killed in progress", b.serial));
    if (read_done.tag != b.tag || read_done.gen != b.gen) fail("read_done tag or generation");
    if (read_done.kind != b.kind) fail($sformatf("burst %0d: read_done kind", b.serial));
    if (b.streamed()) begin
      check_streamed_done(b, result);
      return;
    end
    if (read_done.hard_buf != hard_buf_t'(b.buffer)) fail("read_done names the wrong buffer");
    if (result != b.expected_result) begin
      fail($sformatf(
           "burst %0d: result %s, expected %s (zeros %0d weight %0d)",
           b.serial,
           result.name(),
           b.expected_result.name(),
           b.zero_count,
           b.weight
           ));
    end
    if (result == ReadClean || result == ReadErrors || result == ReadErased) begin
      if (read_done.zero_count != CountWidth'(b.zero_count)) begin
        fail($sformatf(
             "burst %0d: zero count %0d, expected %0d", b.serial, read_done.zero_count, b.zero_count
             ));
      end
    end
    if (result == ReadClean || result == ReadErrors) begin
      if (read_done.syndrome_weight != CountWidth'(b.weight)) begin
        fail($sformatf(
             "burst %0d: syndrome weight %0d, expected %0d",
             b.serial,
             read_done.syndrome_weight,
             b.weight
             ));
      end
    end
    results[int'(result)]++;
    if (handover(result)) begin
      if (b.got_free || buffer_state[b.buffer] != BufferSyn || buffer_owner[b.buffer] !== b) begin
        fail("handover of a buffer the burst does not hold");
      end else begin
        if (buffer_cols[b.buffer] != '1) fail("buffer handed over with columns missing");
        else if (buffer_data[b.buffer] != b.data)
          fail($sformatf("burst %0d: buffer data", b.serial));
        if (buffer_rows[b.buffer] != '1) fail("buffer handed over with syndrome rows missing");
        else if (buffer_syndrome[b.buffer] != b.syndrome) begin
          fail($sformatf("burst %0d: stored syndrome differs", b.serial));
        end
        b.got_handover = 1'b1;
        buffer_state[b.buffer] = BufferDecoder;
        buffer_release_at[b.buffer] = cycle + $urandom_range(0, release_delay_max);
      end
    end else if (!b.got_free) begin
      fail($sformatf("burst %0d: %s reported before its buffer was freed", b.serial, result.name()
           ));
    end
  endfunction

  // soft and sweep bursts carry aux and end merged, swept or failed
  function automatic void check_streamed_done(burst_c b, read_result_e result);
    read_result_e expected;
    if (b.fault) expected = ReadFault;
    else if (b.bad_length()) expected = ReadBadLength;
    else if (b.kind == ReadKindSoft) expected = ReadMerged;
    else expected = ReadSwept;
    if (b.discarded_mid) fail($sformatf("read_done for burst %0d discarded in progress", b.serial));
    if (read_done.aux != b.aux) fail($sformatf("burst %0d: read_done aux", b.serial));
    if (result != expected) begin
      fail($sformatf("burst %0d: result %s, expected %s", b.serial, result.name(), expected.name()
           ));
    end
    results[int'(result)]++;
  endfunction

  // the beat taken in the previous cycle, as the assembler must see it
  function automatic void check_soft_write();
    if (soft_write.valid !== soft_expect_valid || soft_write.last !== soft_expect_last) begin
      fail($sformatf(
           "soft write valid %0d last %0d, expected %0d %0d",
           soft_write.valid,
           soft_write.last,
           soft_expect_valid,
           soft_expect_last
           ));
      return;
    end
    if ((soft_write.valid || soft_write.last) && int'(soft_write.buffer) != soft_expect_buffer) begin
      fail($sformatf("soft write to buffer %0d, expected %0d", soft_write.buffer, soft_expect_buffer
           ));
    end
    if ((soft_write.valid || soft_write.last) && (soft_write.tag != soft_expect_burst.tag ||
        soft_write.gen != soft_expect_burst.gen || soft_write.tier != soft_expect_burst.tier)) begin
      fail($sformatf("soft write names tag %0d gen %0d tier %0d, burst %0d has %0d %0d %0d",
                     soft_write.tag, soft_write.gen, soft_write.tier, soft_expect_burst.serial,
                     soft_expect_burst.tag, soft_expect_burst.gen, soft_expect_burst.tier));
    end
    if (soft_write.valid) begin
      if (int'(soft_write.beat) != soft_expect_beat || soft_write.data != soft_expect_data) begin
        fail($sformatf(
             "soft write beat %0d, expected beat %0d or other data",
             soft_write.beat,
             soft_expect_beat
             ));
      end
      soft_expect_burst.soft_writes++;
      soft_beats++;
    end
    if (soft_write.last) begin
      soft_expect_burst.soft_last_seen = 1'b1;
      if (!soft_write.valid) soft_lasts_alone++;
    end
  endfunction

  function automatic void expect_soft_write();
    if (!(active.known && active.routed && active.kind == ReadKindSoft)) begin
      active.beats_taken++;
      return;
    end
    soft_expect_valid  = active.beats_taken < Beats;
    soft_expect_last   = fdata_tlast;
    soft_expect_buffer = int'(active.aux.unit);
    soft_expect_beat   = active.beats_taken;
    soft_expect_data   = fdata_tdata;
    soft_expect_burst  = active;
    active.beats_taken++;
  endfunction

  // figures against an independent count of ones and of the syndrome weight
  function automatic void check_figures();
    burst_c b = null;
    foreach (waiting[i]) begin
      if (b == null && waiting[i].kind == ReadKindSweep && waiting[i].ended
          && !waiting[i].got_figures && waiting[i].tag == sweep_figures.tag
          && waiting[i].gen == sweep_figures.gen && waiting[i].aux == sweep_figures.aux) begin
        b = waiting[i];
      end
    end
    if (b == null) begin
      fail($sformatf(
           "sweep figures for tag %0d gen %0d with no ended sweep burst",
           sweep_figures.tag,
           sweep_figures.gen
           ));
      return;
    end
    b.got_figures = 1'b1;
    figures_seen++;
    if (!b.figures_due() && !(b.late_killed && b.routed && !b.bad_length() && !b.fault
                              && !b.discarded_mid && !b.killed)) begin
      fail($sformatf("burst %0d: figures for a burst that owes none", b.serial));
    end
    if (int'(sweep_figures.ones_count) != b.ones_count
        || int'(sweep_figures.syndrome_weight) != b.weight) begin
      fail($sformatf(
           "burst %0d: figures ones %0d weight %0d, expected %0d %0d",
           b.serial,
           sweep_figures.ones_count,
           sweep_figures.syndrome_weight,
           b.ones_count,
           b.weight
           ));
    end
  endfunction

  function automatic bit pool_idle();
    foreach (buffer_state[i]) if (buffer_state[i] == BufferSyn) return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_idle(int limit);
    int guard = 0;
    while (guard < limit && (waiting.size() != 0 || kill_requests.size() != 0 || !pool_idle())) begin
      @(negedge clk);
      guard++;
    end
    repeat (4) @(negedge clk);
    if (guard >= limit) fail($sformatf("unit did not go idle, %0d bursts in hand", waiting.size()));
  endtask

  function automatic void final_streamed(burst_c b);
    int writes = b.beats.size() < Beats ? b.beats.size() : Beats;
    if (b.has_buffer) fail($sformatf("burst %0d: streamed burst took a hard buffer", b.serial));
    if (!b.counted) begin
      if (b.routed && b.killed) streamed_killed_mid++;
      if (b.routed && b.discarded_mid && !b.killed) streamed_discarded_mid++;
      if (b.figures_due()) figures_due_count++;
    end
    b.counted = 1'b1;
    if (!b.routed) begin
      if (b.got_done || b.soft_writes != 0 || b.soft_last_seen || b.got_figures) begin
        fail($sformatf("burst %0d dropped at its first beat left a trace", b.serial));
      end
      return;
    end
    if (b.kind == ReadKindSoft && (b.soft_writes != writes || !b.soft_last_seen)) begin
      fail($sformatf(
           "burst %0d: %0d soft beats and last %0d, expected %0d and last",
           b.serial,
           b.soft_writes,
           b.soft_last_seen,
           writes
           ));
    end
    if (!b.killed && !b.late_killed && !b.discarded_mid && !b.got_done) begin
      fail($sformatf("burst %0d never reported", b.serial));
    end
    if (b.figures_due() && !b.got_figures) fail($sformatf("burst %0d: no figures", b.serial));
  endfunction

  // every burst resolved the way the specification says
  function automatic void final_checks();
    int unknown = 0;
    int bad_length = 0;
    int read_fault = 0;
    foreach (all_bursts[i]) begin
      burst_c b = all_bursts[i];
      if (!b.started) continue;
      if (!b.known) begin
        unknown++;
        if (b.has_buffer || b.id_frees != 0) fail("unknown burst took a buffer or freed an ID");
        continue;
      end
      if (b.id_frees != 1)
        fail($sformatf("burst %0d read ID freed %0d times", b.serial, b.id_frees));
      if (b.streamed()) begin
        final_streamed(b);
        if (b.error_counted() && b.bad_length()) bad_length++;
        if (b.error_counted() && b.fault) read_fault++;
        continue;
      end
      if (!b.has_buffer) begin
        if (!b.dropped_at_start) fail($sformatf("burst %0d got no buffer", b.serial));
        continue;
      end
      if (b.got_handover && b.got_free) fail("buffer freed and handed over");
      if (!b.got_handover && !b.got_free) fail($sformatf("burst %0d kept its buffer", b.serial));
      if (b.killed) kills_mid++;
      if (b.killed && b.got_done) fail($sformatf("killed burst %0d reported", b.serial));
      if (!b.killed && !b.late_killed && !b.got_done) begin
        fail($sformatf("burst %0d never reported", b.serial));
      end
      if (b.late_killed && b.got_done) kills_late_taken++;
      if (b.late_killed && !b.got_done) kills_late_dropped++;
      if (b.error_counted() && b.bad_length()) bad_length++;
      if (b.error_counted() && b.fault) read_fault++;
    end
    if (event_unknown != unknown) begin
      fail($sformatf("%0d unknown_id events for %0d bursts", event_unknown, unknown));
    end
    if (event_bad_length != bad_length) begin
      fail($sformatf("%0d bad_length events, expected %0d", event_bad_length, bad_length));
    end
    if (event_read_fault != read_fault) begin
      fail($sformatf("%0d read_fault events, expected %0d", event_read_fault, read_fault));
    end
    if (kill.busy != '0) fail("busy tags left with the unit idle");
  endfunction

  task automatic random_burst();
    burst_c b;
    int pick = $urandom_range(0, 99);
    payload_e payload = payload_e'($urandom_range(0, 6));
    read_kind_e kind = read_kind_e'($urandom_range(0, 3) == 0 ? 0 : $urandom_range(0, 2));
    length_e length = LengthRight;
    bit fault = 1'b0;
    bit known = 1'b1;
    bit discard = 1'b0;
    if (pick < 6) length = LengthShort;
    else if (pick < 10) length = LengthLong;
    else if (pick < 15) fault = 1'b1;
    else if (pick < 19) known = 1'b0;
    else if (pick < 24) discard = 1'b1;
    b = make_burst(payload, length, fault, known, discard, kind);
    pick = $urandom_range(0, 99);
    if (pick < 8) begin
      b.kill_beat = $urandom_range(0, b.beats.size() - 1);
    end else if (pick < 14) begin
      b.late_kill_delay = $urandom_range(0, 24);
    end else if (pick < 18) begin
      b.kill_beat = $urandom_range(0, b.beats.size() - 1);
      b.wrong_gen_kill = 1'b1;
    end else if (pick < 26 && b.streamed() && b.beats.size() > 1) begin
      b.discard_beat = $urandom_range(1, b.beats.size() - 1);
    end
    send_burst(b);
  endtask

  // case c of the soft and sweep directed list
  function automatic burst_c streamed_case(read_kind_e kind, int c);
    burst_c b;
    payload_e payload = PayloadRandom;
    length_e length = LengthRight;
    bit fault = 1'b0;
    bit known = 1'b1;
    bit discard = 1'b0;
    case (c)
      1: payload = PayloadClean;
      2: payload = PayloadErrors;
      3: payload = PayloadZeros;
      4, 11, 13: length = LengthLong;
      5, 16: length = LengthShort;
      6: fault = 1'b1;
      7: begin
        length = LengthLong;
        fault  = 1'b1;
      end
      8: discard = 1'b1;
      9: known = 1'b0;
      default: ;
    endcase
    b = make_burst(payload, length, fault, known, discard, kind);
    case (c)
      10: b.discard_beat = Beats / 2;
      11: b.discard_beat = Beats - 1;
      12: b.kill_beat = Beats / 3;
      13: b.kill_beat = Beats + 1;
      14: begin
        b.kill_beat = 2;
        b.wrong_gen_kill = 1'b1;
      end
      15: b.late_kill_delay = 1;
      16: begin
        while (b.beats.size() > 1) begin
          void'(b.beats.pop_back());
          void'(b.lasts.pop_back());
          void'(b.users.pop_back());
        end
        b.lasts[0] = 1'b1;
      end
      default: ;
    endcase
    return b;
  endfunction

  // soft and sweep bursts of every length and ending, then mixed with hard ones
  task automatic directed_streamed();
    burst_c b;
    for (int k = 1; k <= 2; k++) begin
      for (int c = 0; c <= StreamedCases; c++) begin
        b = streamed_case(read_kind_e'(k), c);
        send_burst(b);
      end
    end
    for (int i = 0; i < 30; i++) begin
      b = make_burst(
          i % 4 == 0 ? PayloadClean : PayloadRandom,
          LengthRight,
          1'b0,
          1'b1,
          1'b0,
          read_kind_e'(i % 3)
      );
      send_burst(b);
    end
    wait_idle(20000);
  endtask

  task automatic directed_bursts();
    burst_c b;
    send_burst(make_burst(PayloadClean, LengthRight, 1'b0, 1'b1, 1'b0));
    send_burst(make_burst(PayloadZeros, LengthRight, 1'b0, 1'b1, 1'b0));
    send_burst(make_burst(PayloadErrors, LengthRight, 1'b0, 1'b1, 1'b0));
    send_burst(make_burst(PayloadRandom, LengthRight, 1'b0, 1'b1, 1'b0));
    send_burst(make_burst(PayloadErased, LengthRight, 1'b0, 1'b1, 1'b0));
    send_burst(make_burst(PayloadAtThreshold, LengthRight, 1'b0, 1'b1, 1'b0));
    send_burst(make_burst(PayloadAboveThreshold, LengthRight, 1'b0, 1'b1, 1'b0));
    send_burst(make_burst(PayloadClean, LengthRight, 1'b1, 1'b1, 1'b0));
    send_burst(make_burst(PayloadClean, LengthShort, 1'b0, 1'b1, 1'b0));
    send_burst(make_burst(PayloadClean, LengthLong, 1'b0, 1'b1, 1'b0));
    send_burst(make_burst(PayloadClean, LengthShort, 1'b1, 1'b1, 1'b0));
    send_burst(make_burst(PayloadClean, LengthRight, 1'b0, 1'b0, 1'b0));
    send_burst(make_burst(PayloadClean, LengthRight, 1'b0, 1'b1, 1'b1));
    send_burst(one_beat_burst());
    send_burst(one_beat_burst());
    send_burst(one_beat_burst());

    // kills in the middle, on the last beat and after it
    b = make_burst(PayloadErrors, LengthRight, 1'b0, 1'b1, 1'b0);
    b.kill_beat = Beats / 2;
    send_burst(b);
    b = make_burst(PayloadClean, LengthRight, 1'b0, 1'b1, 1'b0);
    b.kill_beat = Beats - 1;
    send_burst(b);
    b = make_burst(PayloadClean, LengthRight, 1'b0, 1'b1, 1'b0);
    b.late_kill_delay = 2;
    send_burst(b);
    b = make_burst(PayloadClean, LengthRight, 1'b0, 1'b1, 1'b0);
    b.kill_beat = 1;
    b.wrong_gen_kill = 1'b1;
    send_burst(b);
    wait_idle(20000);
  endtask

  // a stale burst on the read ID of the burst before it, in the cycle that ID is freed
  task automatic stale_after_free();
    burst_c b;
    burst_c stale;
    gaps = 1'b0;
    alloc_random = 1'b0;
    for (int kind = 0; kind < 3; kind++) begin
      b = make_burst(PayloadClean, LengthRight, 1'b0, 1'b1, 1'b0, read_kind_e'(kind));
      stale = make_burst(PayloadRandom, LengthRight, 1'b0, 1'b0, 1'b0, read_kind_e'(kind));
      send_burst(b);
      stale.forced_id = int'(b.read_id);
      send_burst(stale);
      if (stale.start_cycle != b.end_cycle + 1)
        fail($sformatf("stale burst %0d did not follow at once", stale.serial));
    end
    gaps = 1'b1;
    alloc_random = 1'b1;
    wait_idle(20000);
  endtask

  // back to back with no backpressure, hard, sweep and soft in turn, one beat a cycle expected at 512
  task automatic line_rate();
    int cycles;
    int stalls_before;
    gaps = 1'b0;
    alloc_random = 1'b0;
    done_random = 1'b0;
    release_delay_max = 4;
    repeat (4) @(negedge clk);
    first_fire_cycle = -1;
    stalls_before = stall_cycles;
    for (int i = 0; i < LineRateBursts; i++) begin
      send_burst(make_burst(
                 i % 3 == 0 ? PayloadClean : PayloadErrors,
                 LengthRight,
                 1'b0,
                 1'b1,
                 1'b0,
                 read_kind_e'(i % 3)
                 ));
    end
    cycles = last_fire_cycle - first_fire_cycle + 1;
    $display("syn_unit: line rate, %0d bursts of %0d beats in %0d cycles, %0d stall cycles",
             LineRateBursts, Beats, cycles, stall_cycles - stalls_before);
    if (Z == 512 && cycles != LineRateBursts * Beats) begin
      fail($sformatf(
           "line rate missed at Z = 512, %0d cycles for %0d beats", cycles, LineRateBursts * Beats
           ));
    end
    wait_idle(20000);
    gaps = 1'b1;
    alloc_random = 1'b1;
    done_random = 1'b1;
    release_delay_max = 40;
  endtask

  // reset with a burst half sent, then a first beat in the first cycle after it
  task automatic reset_mid_burst();
    burst_c b = make_burst(PayloadErrors, LengthRight, 1'b0, 1'b1, 1'b0);
    burst_c after = make_burst(PayloadClean, LengthRight, 1'b0, 1'b1, 1'b0);
    fork
      send_burst(b);
      begin
        while (!b.started) @(negedge clk);
        repeat (Beats / 2) @(negedge clk);
      end
    join_any
    disable fork;
    rst_n = 1'b0;
    fdata_tvalid = 1'b1;
    repeat (3) begin
      @(negedge clk);
      if (fdata_tready) fail("fdata_tready high in reset");
    end
    clear_models();
    gaps = 1'b0;
    alloc_random = 1'b0;
    fork
      send_burst(after);
      begin
        rst_n = 1'b1;
        @(negedge clk);
        if (!after.started) fail("first beat not taken in the first cycle after reset");
      end
    join
    gaps = 1'b1;
    alloc_random = 1'b1;
    wait_idle(20000);
    $display("syn_unit: reset in mid-burst, first beat taken in the first cycle after reset");
  endtask

  function automatic void clear_models();
    foreach (entries[i]) entries[i] = '0;
    foreach (id_taken[i]) id_taken[i] = 1'b0;
    foreach (buffer_state[i]) buffer_state[i] = BufferFree;
    soft_expect_valid = 1'b0;
    soft_expect_last  = 1'b0;
    kill_requests.delete();
    waiting.delete();
    all_bursts.delete();
    event_unknown = 0;
    event_bad_length = 0;
    event_read_fault = 0;
  endfunction

  initial begin
    config_bus.cfg = '0;
    config_bus.cfg.erased_threshold = CountWidth'(Threshold);
    fdata_tvalid = 1'b0;
    fdata_tdata = '0;
    fdata_tid = '0;
    fdata_tlast = 1'b0;
    fdata_tuser = 1'b0;
    active = new();
    active.started = 1'b1;
    clear_models();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    directed_bursts();
    final_checks();
    $display("syn_unit: Z = %0d, directed cases checked, %0d errors so far", Z, errors);

    directed_streamed();
    final_checks();
    $display("syn_unit: soft and sweep cases checked, %0d errors so far", errors);

    stale_after_free();
    final_checks();
    $display("syn_unit: bursts on a read ID freed a cycle before checked, %0d errors so far",
             errors);

    reset_mid_burst();
    final_checks();
    clear_models();

    line_rate();
    final_checks();
    clear_models();

    for (int i = 0; i < RandomBursts; i++) random_burst();
    wait_idle(100000);
    final_checks();
    $display("syn_unit: %0d random bursts with backpressure, %0d input stall cycles", RandomBursts,
             stall_cycles);
    $display("syn_unit: results clean %0d, errors %0d, erased %0d, fault %0d, bad length %0d",
             results[ReadClean], results[ReadErrors], results[ReadErased], results[ReadFault],
             results[ReadBadLength]);
    $display("syn_unit: kills in progress %0d, late kills reported %0d, late kills dropped %0d",
             kills_mid, kills_late_taken, kills_late_dropped);
    $display("syn_unit: kills of other requests %0d", unrelated_kills);
    $display("syn_unit: bursts hard %0d, sweep %0d, soft %0d", kind_counts[ReadKindHard],
             kind_counts[ReadKindSweep], kind_counts[ReadKindSoft]);
    $display("syn_unit: soft beats %0d, lasts alone %0d, merged %0d, swept %0d, figures %0d of %0d",
             soft_beats, soft_lasts_alone, results[ReadMerged], results[ReadSwept], figures_seen,
             figures_due_count);
    $display("syn_unit: soft or sweep dropped at start %0d, discarded %0d, killed %0d",
             streamed_dropped_at_start, streamed_discarded_mid, streamed_killed_mid);
    if (kind_counts[ReadKindSoft] < 20 || kind_counts[ReadKindSweep] < 20) begin
      fail("too few soft or sweep bursts");
    end
    if (soft_lasts_alone < 2 || figures_seen < 10 || streamed_dropped_at_start < 4
        || streamed_discarded_mid < 4 || streamed_killed_mid < 4) begin
      fail("a soft or sweep case was not reached");
    end
    if (unrelated_kills == 0) fail("no kill of another request was sent");
    $display("syn_unit: events unknown_id %0d, bad_length %0d, read_fault %0d", event_unknown,
             event_bad_length, event_read_fault);
    if (errors == 0) $display("syn_unit: PASS");
    else $display("syn_unit: FAIL (%0d errors)", errors);
    $finish;
  end

  initial begin
    #100ms;
    $display("syn_unit: FAIL (timeout)");
    $finish;
  end

endmodule

