module tb_enc #(
    parameter int unsigned Z = 64
);
  import tvn_pkg::*;
  import tvn_model_dpi_pkg::*;

  localparam int unsigned N = tvn_code_pkg::BaseCols * Z;
  localparam int unsigned K = tvn_code_pkg::InfoCols * Z;
  localparam int unsigned BeatBits = StreamWidth;
  localparam int unsigned DataBeats = K / BeatBits;
  localparam int unsigned ProgramBeats = 1 + N / BeatBits;
  localparam int unsigned UserBytes = (K - CrcWidth) / 8;
  localparam real ClockHz = 320.0e6;
  localparam real MinRate = 4.0;
  localparam int unsigned RateMeasurePackets = 10;
  localparam int unsigned CaseCount = 11;
  localparam int unsigned MixedBatches = 8;
  localparam int unsigned MixedBatchPackets = 5;
  localparam int unsigned PulseLatency = 2;
  localparam int unsigned IdleLatency = 2;
  localparam int unsigned MessageLimit = 40;
  localparam longint WatchdogCycles = 3_000_000;
  localparam int unsigned PacketTimeout = 20 * ProgramBeats + 4000;

  typedef enum int {
    FillRandom,
    FillZero,
    FillOne
  } fill_e;

  typedef struct packed {
    logic [BeatBits-1:0] data;
    logic last;
    logic [ProgramUserWidth-1:0] user;
  } program_beat_t;

  // xorshift64*, one stream per process
  class tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned below(int unsigned bound);
      if (bound == 0) return 0;
      return int'(next() % longint'(bound));
    endfunction

    function bit percent(int unsigned chance);
      return below(100) < chance;
    endfunction

    function logic [BeatBits-1:0] beat();
      return {next(), next()};
    endfunction
  endclass

  class write_packet;
    logic [BeatBits-1:0] header;
    logic [BeatBits-1:0] data[$];
    int unsigned gap_percent;
  endclass

  class program_packet;
    logic [BeatBits-1:0] header;
    logic [BeatBits-1:0] beat[ProgramBeats];
    logic [ProgramUserWidth-1:0] user[ProgramBeats];
    logic [WriteCompletionWidth-1:0] completion;
  endclass

  function automatic logic [BeatBits-1:0] header_field_mask();
    write_header_t header;
    header = '0;
    header.tag = '1;
    header.die = '1;
    header.page_type = '1;
    header.page_addr = '1;
    header.cw_index = '1;
    return header;
  endfunction

  localparam logic [BeatBits-1:0] HeaderFieldMask = header_field_mask();

  logic clk = 1'b0;
  logic rst_n;

  logic wr_tvalid;
  logic wr_tready;
  logic [BeatBits-1:0] wr_tdata;
  logic wr_tlast;

  logic prog_tvalid;
  logic prog_tready;
  logic [BeatBits-1:0] prog_tdata;
  logic prog_tlast;
  logic [ProgramUserWidth-1:0] prog_tuser;

  logic wcpl_tvalid;
  logic wcpl_tready;
  logic [WriteCompletionWidth-1:0] wcpl_tdata;

  tvn_write_report_if report ();

  always #1 clk = ~clk;

  tvn_enc #(
      .Z(Z)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .wr_tvalid(wr_tvalid),
      .wr_tready(wr_tready),
      .wr_tdata(wr_tdata),
      .wr_tlast(wr_tlast),
      .prog_tvalid(prog_tvalid),
      .prog_tready(prog_tready),
      .prog_tdata(prog_tdata),
      .prog_tlast(prog_tlast),
      .prog_tuser(prog_tuser),
      .wcpl_tvalid(wcpl_tvalid),
      .wcpl_tready(wcpl_tready),
      .wcpl_tdata(wcpl_tdata),
      .report(report)
  );

  // run state
  longint unsigned seed;
  longint cycle = 0;
  int errors = 0;
  int cases_run = 0;
  string case_name = "reset";

  function automatic void fail(string what);
    errors++;
    if (errors <= MessageLimit)
      $display("ERROR cycle %0d, case %s, seed %0d: %s", cycle, case_name, seed, what);
    if (errors == MessageLimit) $display("further errors are counted but not printed");
  endfunction

  // stimulus
  write_packet stimulus[$];
  int unsigned reset_request = 0;
  bit reset_valid_junk = 1'b0;
  bit driver_busy = 1'b0;
  int unsigned prog_ready_percent = 100;
  int unsigned wcpl_ready_percent = 100;
  bit wcpl_hold = 1'b0;

  // scoreboard
  program_packet expected[$];
  program_beat_t program_pending[$];
  logic [WriteCompletionWidth-1:0] completion_expected[$];
  int pulse_status[$];
  longint pulse_deadline[$];

  bit write_open;
  bit write_dropping;
  int write_beats;
  logic [BeatBits-1:0] write_header;
  int headers_taken;
  int completions_taken;
  int program_packets_done;
  int program_taken_in_packet;
  int program_index;
  int quiet_cycles;
  bit after_reset;
  bit reset_header_taken;

  bit prog_waiting;
  program_beat_t prog_held;
  bit wcpl_waiting;
  logic [WriteCompletionWidth-1:0] wcpl_held;

  byte header_bytes[BeatBits];
  byte data_bytes[K];
  byte program_bytes[BeatBits*ProgramBeats];
  byte user_bytes[ProgramUserWidth*ProgramBeats];

  // totals
  int packets_offered = 0;
  int completions_total = 0;
  int length_errors_total = 0;
  int packets_compared = 0;
  longint beats_compared = 0;
  int short_packets = 0;
  int long_packets = 0;
  int dropped_beats = 0;
  int stall_cycles = 0;
  int resets = 0;
  longint start_cycles[$];

  // model result of one write packet as the port took it
  function automatic void finalize(int beats);
    program_packet packet;
    int word;

    for (int i = 0; i < BeatBits; i++) header_bytes[i] = byte'(write_header[i]);
    word = tvn_model_write_packet(header_bytes, data_bytes, beats, program_bytes, user_bytes);
    if (word < 0) fail($sformatf("model rejected a packet of %0d data beats", beats));

    packet = new;
    packet.header = write_header;
    packet.completion = WriteCompletionWidth'(word);
    for (int b = 0; b < ProgramBeats; b++) begin
      for (int i = 0; i < BeatBits; i++) packet.beat[b][i] = program_bytes[b*BeatBits+i][0];
      for (int u = 0; u < ProgramUserWidth; u++)
      packet.user[b][u] = user_bytes[b*ProgramUserWidth+u][0];
    end
    expected.push_back(packet);

    if (beats < DataBeats) short_packets++;
    if (beats > DataBeats) long_packets++;
  endfunction

  function automatic void write_take(logic [BeatBits-1:0] data, logic last);
    if (!write_open) begin
      if (headers_taken - completions_taken >= WriteQueueDepth)
        fail($sformatf(
             "header taken with %0d packets outstanding", headers_taken - completions_taken));
      headers_taken++;
      write_open = 1'b1;
      write_dropping = 1'b0;
      write_beats = 0;
      write_header = data;
      if (last) begin
        finalize(0);
        write_open = 1'b0;
      end
      return;
    end

    if (write_dropping) begin
      dropped_beats++;
      if (last) write_open = 1'b0;
      return;
    end

    // at Z = 512 no data beat may enter while an earlier program packet is unfinished
    if (Z == 512 && program_packets_done != headers_taken - 1)
      fail("data beat taken before the previous program packet ended");

    for (int i = 0; i < BeatBits; i++) data_bytes[write_beats*BeatBits+i] = byte'(data[i]);
    write_beats++;
    if (last) begin
      finalize(write_beats);
      write_open = 1'b0;
    end else if (write_beats == DataBeats) begin
      finalize(DataBeats + 1);
      write_dropping = 1'b1;
    end
  endfunction

  function automatic void drain();
    program_beat_t beat;
    program_packet packet;
    write_completion_t completion;

    while (program_pending.size() != 0 && expected.size() != 0) begin
      beat   = program_pending.pop_front();
      packet = expected[0];
      if (beat.data !== packet.beat[program_index])
        fail($sformatf(
             "program beat %0d of packet %0d: tdata %h, expected %h",
             program_index,
             packets_compared,
             beat.data,
             packet.beat[program_index]
             ));
      if (beat.last !== (program_index == ProgramBeats - 1))
        fail($sformatf(
             "program beat %0d of packet %0d: tlast %b", program_index, packets_compared, beat.last
             ));
      if (beat.user !== packet.user[program_index])
        fail($sformatf(
             "program beat %0d of packet %0d: tuser %b, expected %b",
             program_index,
             packets_compared,
             beat.user,
             packet.user[program_index]
             ));
      if (program_index == 0 && beat.data !== (packet.header & HeaderFieldMask))
        fail($sformatf("program header %h, write header %h", beat.data, packet.header));
      beats_compared++;
      program_index++;

      if (program_index == ProgramBeats) begin
        program_index = 0;
        void'(expected.pop_front());
        packets_compared++;
        completion_expected.push_back(packet.completion);
        completion = packet.completion;
        pulse_status.push_back(int'(completion.status));
        pulse_deadline.push_back(cycle + PulseLatency);
      end
    end
  endfunction

  function automatic void program_take(program_beat_t beat);
    program_taken_in_packet++;
    if (program_taken_in_packet == 1) begin
      if (headers_taken == program_packets_done) fail("program packet begins with no write packet");
      start_cycles.push_back(cycle);
    end
    program_pending.push_back(beat);
    drain();

    if (program_taken_in_packet == ProgramBeats) begin
      if (program_index != 0 || program_pending.size() != 0)
        fail("program packet ended before its write packet's length was known");
      program_taken_in_packet = 0;
      program_packets_done++;
    end
  endfunction

  function automatic void completion_take(logic [WriteCompletionWidth-1:0] word);
    logic [WriteCompletionWidth-1:0] wanted;
    write_completion_t completion;
    completions_taken++;
    completions_total++;
    completion = word;
    if (completion.status == WriteLengthError) length_errors_total++;
    if (completion_expected.size() == 0) begin
      fail($sformatf("completion %h with none queued", word));
      return;
    end
    wanted = completion_expected.pop_front();
    if (word !== wanted) fail($sformatf("completion %h, expected %h", word, wanted));
  endfunction

  function automatic void pulse_take(bit sent, bit length_error);
    int status;
    if (sent && length_error) fail("sent and length error pulses together");
    if (pulse_status.size() == 0) begin
      fail("report pulse with no program packet ended");
      return;
    end
    status = pulse_status.pop_front();
    void'(pulse_deadline.pop_front());
    if (length_error != (status == WriteLengthError))
      fail($sformatf("report pulse sent %b length error %b, status %0d", sent, length_error, status
           ));
  endfunction

  function automatic void flush();
    if (write_open || expected.size() != 0 || program_taken_in_packet != 0 ||
        completion_expected.size() != 0)
      resets++;
    expected.delete();
    program_pending.delete();
    completion_expected.delete();
    pulse_status.delete();
    pulse_deadline.delete();
    write_open = 1'b0;
    write_dropping = 1'b0;
    write_beats = 0;
    headers_taken = 0;
    completions_taken = 0;
    program_packets_done = 0;
    program_taken_in_packet = 0;
    program_index = 0;
    quiet_cycles = 0;
    prog_waiting = 1'b0;
    wcpl_waiting = 1'b0;
    after_reset = 1'b1;
  endfunction

  // monitor and scoreboard, every port sampled at the clock edge
  always @(posedge clk) begin
    int outstanding;
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("enc_unit Z=%0d: FAIL (cycle watchdog in case %s)", Z, case_name);
      $fatal(1, "watchdog");
    end

    if (!rst_n) begin
      if (wr_tready) fail("wr_tready during reset");
      if (prog_tvalid) fail("prog_tvalid during reset");
      if (wcpl_tvalid) fail("wcpl_tvalid during reset");
      flush();
    end else begin
      if (after_reset) begin
        if (!wr_tready) fail("wr_tready low in the first cycle after reset");
        if (!report.idle) fail("write path not idle in the first cycle after reset");
        reset_header_taken = wr_tvalid && wr_tready;
        after_reset = 1'b0;
      end

      // payload held while not ready
      if (prog_waiting && !(prog_tvalid && prog_tdata === prog_held.data &&
                            prog_tlast === prog_held.last && prog_tuser === prog_held.user))
        fail("program beat changed or withdrawn while not ready");
      if (wcpl_waiting && !(wcpl_tvalid && wcpl_tdata === wcpl_held))
        fail("write completion changed or withdrawn while not ready");

      // completion port and status
      if (wcpl_tvalid != (completion_expected.size() != 0))
        fail($sformatf(
             "wcpl_tvalid %b with %0d completions queued", wcpl_tvalid, completion_expected.size()
             ));
      if (int'(report.waiting) != completion_expected.size())
        fail($sformatf(
             "waiting %0d with %0d completions queued", report.waiting, completion_expected.size()
             ));
      outstanding = headers_taken - completions_taken;
      if (report.idle && outstanding != 0)
        fail($sformatf("idle with %0d packets outstanding", outstanding));
      quiet_cycles = outstanding == 0 && !write_open ? quiet_cycles + 1 : 0;
      if (quiet_cycles > IdleLatency && !report.idle) fail("not idle with no packet outstanding");
      if (wr_tvalid && !wr_tready && !write_open && outstanding >= WriteQueueDepth) stall_cycles++;

      // transfers in port order
      if (wr_tvalid && wr_tready) write_take(wr_tdata, wr_tlast);
      if (prog_tvalid && prog_tready) program_take({prog_tdata, prog_tlast, prog_tuser});
      if (wcpl_tvalid && wcpl_tready) completion_take(wcpl_tdata);
      if (report.sent || report.length_error) pulse_take(report.sent, report.length_error);
      if (pulse_deadline.size() != 0 && pulse_deadline[0] < cycle) begin
        fail($sformatf("no report pulse within %0d cycles of a program packet's end", PulseLatency
             ));
        void'(pulse_status.pop_front());
        void'(pulse_deadline.pop_front());
      end

      prog_waiting = prog_tvalid && !prog_tready;
      prog_held = {prog_tdata, prog_tlast, prog_tuser};
      wcpl_waiting = wcpl_tvalid && !wcpl_tready;
      wcpl_held = wcpl_tdata;
    end
  end

  // sinks
  tb_rng sink_rng;
  always @(posedge clk) begin
    prog_tready <= sink_rng.percent(prog_ready_percent);
    wcpl_tready <= !wcpl_hold && sink_rng.percent(wcpl_ready_percent);
  end

  // write port source and reset, which releases in the cycle a waiting packet is offered
  tb_rng driver_rng;
  initial begin : driver
    write_packet packet;
    int beat_index;
    int beat_count;
    bit taken;

    rst_n = 1'b0;
    wr_tvalid = 1'b0;
    wr_tdata = '0;
    wr_tlast = 1'b0;
    forever begin
      @(posedge clk);
      taken = rst_n && wr_tvalid && wr_tready;
      if (taken) begin
        beat_index++;
        if (beat_index == beat_count) driver_busy = 1'b0;
      end

      if (reset_request != 0) begin
        reset_request--;
        rst_n <= 1'b0;
        driver_busy = 1'b0;
        wr_tvalid <= reset_valid_junk;
        wr_tdata  <= driver_rng.beat();
        wr_tlast  <= 1'(driver_rng.below(2));
        continue;
      end
      rst_n <= 1'b1;

      if (!driver_busy && stimulus.size() != 0) begin
        packet = stimulus.pop_front();
        beat_index = 0;
        beat_count = 1 + packet.data.size();
        driver_busy = 1'b1;
      end else if (rst_n && wr_tvalid && !taken) begin
        continue;
      end

      if (!driver_busy || driver_rng.percent(packet.gap_percent)) begin
        wr_tvalid <= 1'b0;
        wr_tdata  <= driver_rng.beat();
        wr_tlast  <= 1'(driver_rng.below(2));
        continue;
      end
      wr_tvalid <= 1'b1;
      wr_tdata  <= beat_index == 0 ? packet.header : packet.data[beat_index-1];
      wr_tlast  <= beat_index == beat_count - 1;
    end
  end

  // sequence helpers
  tb_rng rng;

  function automatic logic [BeatBits-1:0] make_header(int tag, int die, int page_type,
                                                      int page_addr, int cw_index);
    write_header_t header;
    header = rng.beat();
    header.tag = tag_t'(tag);
    header.die = DieWidth'(die);
    header.page_type = PageTypeWidth'(page_type);
    header.page_addr = PageAddrWidth'(page_addr);
    header.cw_index = CwIndexWidth'(cw_index);
    return header;
  endfunction

  function automatic logic [BeatBits-1:0] random_header();
    int tag = int'(rng.below(TagCount));
    int die = int'(rng.below(DieCount));
    int page_type = int'(rng.below(1 << PageTypeWidth));
    int page_addr = int'(rng.below(1 << PageAddrWidth));
    int cw_index = int'(rng.below(1 << CwIndexWidth));
    return make_header(tag, die, page_type, page_addr, cw_index);
  endfunction

  function automatic write_packet make_packet(logic [BeatBits-1:0] header, int beats, fill_e fill,
                                              int unsigned gap_percent);
    write_packet packet = new;
    packet.header = header;
    packet.gap_percent = gap_percent;
    for (int b = 0; b < beats; b++) begin
      case (fill)
        FillZero: packet.data.push_back('0);
        FillOne:  packet.data.push_back('1);
        default:  packet.data.push_back(rng.beat());
      endcase
    end
    return packet;
  endfunction

  task automatic offer(write_packet packet);
    stimulus.push_back(packet);
    packets_offered++;
  endtask

  function automatic bit drained();
    return stimulus.size() == 0 && !driver_busy && reset_request == 0 && rst_n && !write_open &&
        expected.size() == 0 && program_pending.size() == 0 && program_taken_in_packet == 0 &&
        completion_expected.size() == 0 && pulse_status.size() == 0;
  endfunction

  task automatic wait_drained(int packets);
    longint start = cycle;
    longint limit = longint'(packets + 1) * PacketTimeout;
    while (!drained() && cycle - start < limit) @(posedge clk);
    if (!drained()) fail($sformatf("not drained after %0d cycles", limit));
    repeat (8) @(posedge clk);
  endtask

  int case_completions;
  int case_length_errors;

  task automatic case_begin(string name);
    case_name = name;
    case_completions = completions_total;
    case_length_errors = length_errors_total;
  endtask

  task automatic case_end(int completions, int length_errors);
    int seen = completions_total - case_completions;
    int seen_errors = length_errors_total - case_length_errors;
    if (seen != completions) fail($sformatf("%0d completions, expected %0d", seen, completions));
    if (seen_errors != length_errors)
      fail($sformatf("%0d length-error completions, expected %0d", seen_errors, length_errors));
    cases_run++;
    $display("case %s: %0d completions, %0d length errors, errors so far %0d", case_name, seen,
             seen_errors, errors);
  endtask

  task automatic reset_with(write_packet packet, int unsigned cycles);
    stimulus.delete();
    reset_request = cycles;
    offer(packet);
    while (reset_request != 0 || !rst_n) @(posedge clk);
    repeat (3) @(posedge clk);
    if (!reset_header_taken) fail("header offered in the first cycle after reset was not taken");
  endtask

  // cases
  task automatic case_back_to_back();
    real cycles_per_codeword;
    real rate;
    int  count;
    case_begin("back_to_back");
    prog_ready_percent = 100;
    wcpl_ready_percent = 100;
    start_cycles.delete();
    for (int p = 0; p < RateMeasurePackets; p++)
      offer(make_packet(random_header(), DataBeats, FillRandom, 0));
    wait_drained(RateMeasurePackets);
    count = start_cycles.size();
    if (count != RateMeasurePackets) begin
      fail($sformatf("%0d program packets started, expected %0d", count, RateMeasurePackets));
    end else begin
      cycles_per_codeword = real'(start_cycles[count-1] - start_cycles[0]) / real'(count - 1);
      rate = real'(UserBytes) * ClockHz / cycles_per_codeword / 1.0e9;
      $display(
          "Z=%0d: %0.1f cycles a codeword over %0d back-to-back packets, %0.2f GB/s of user data at 320 MHz",
          Z, cycles_per_codeword, count, rate);
      if (Z == 512 && rate < MinRate)
        fail($sformatf("user-data rate %0.2f GB/s below %0.1f GB/s", rate, MinRate));
    end
    case_end(RateMeasurePackets, 0);
  endtask

  task automatic case_backpressure();
    case_begin("backpressure");
    prog_ready_percent = 60;
    wcpl_ready_percent = 40;
    for (int p = 0; p < 8; p++) offer(make_packet(random_header(), DataBeats, FillRandom, 25));
    wait_drained(8);
    prog_ready_percent = 100;
    wcpl_ready_percent = 100;
    case_end(8, 0);
  endtask

  task automatic case_queue_full();
    longint start;
    int stalls;
    case_begin("queue_full");
    wcpl_hold = 1'b1;
    for (int p = 0; p < WriteQueueDepth + 2; p++)
      offer(make_packet(random_header(), DataBeats, FillRandom, 0));
    start = cycle;
    while (completion_expected.size() < WriteQueueDepth && cycle - start < 8 * PacketTimeout)
      @(posedge clk);
    if (completion_expected.size() != WriteQueueDepth)
      fail($sformatf(
           "%0d completions queued, expected %0d", completion_expected.size(), WriteQueueDepth));
    stalls = stall_cycles;
    repeat (2 * ProgramBeats + 200) @(posedge clk);
    if (stall_cycles - stalls < 2 * ProgramBeats)
      fail($sformatf("write port stalled %0d cycles with the queue full", stall_cycles - stalls));
    if (headers_taken - completions_taken != WriteQueueDepth)
      fail(
          $sformatf(
          "%0d packets outstanding with the completion port held", headers_taken - completions_taken
          ));
    $display("queue_full: write port stalled %0d cycles with %0d completions waiting",
             stall_cycles - stalls, completion_expected.size());
    wcpl_hold = 1'b0;
    wait_drained(WriteQueueDepth + 2);
    case_end(WriteQueueDepth + 2, 0);
  endtask

  task automatic case_short();
    int beats[4];
    beats[0] = 0;
    beats[1] = 1;
    beats[2] = DataBeats / 2;
    beats[3] = DataBeats - 1;
    case_begin("short");
    prog_ready_percent = 85;
    wcpl_ready_percent = 85;
    foreach (beats[c]) begin
      offer(make_packet(random_header(), beats[c], FillRandom, 10));
      offer(make_packet(random_header(), DataBeats, FillRandom, 10));
    end
    wait_drained(8);
    prog_ready_percent = 100;
    wcpl_ready_percent = 100;
    case_end(8, 4);
  endtask

  task automatic case_long();
    int beats[2];
    beats[0] = DataBeats + 1;
    beats[1] = DataBeats + 5;
    case_begin("long");
    prog_ready_percent = 85;
    wcpl_ready_percent = 85;
    foreach (beats[c]) begin
      offer(make_packet(random_header(), beats[c], FillRandom, 10));
      offer(make_packet(random_header(), DataBeats, FillRandom, 10));
    end
    wait_drained(4);
    prog_ready_percent = 100;
    wcpl_ready_percent = 100;
    case_end(4, 2);
  endtask

  task automatic case_patterns();
    case_begin("patterns");
    offer(make_packet(random_header(), DataBeats, FillZero, 0));
    offer(make_packet(random_header(), DataBeats, FillOne, 0));
    offer(make_packet(make_header(0, 0, 0, 0, 0), DataBeats, FillZero, 0));
    offer(make_packet(make_header(31, 31, 7, (1 << PageAddrWidth) - 1, 3), DataBeats, FillOne, 0));
    wait_drained(4);
    case_end(4, 0);
  endtask

  task automatic case_fields();
    int page_addr;
    case_begin("fields");
    prog_ready_percent = 90;
    wcpl_ready_percent = 70;
    for (int i = 0; i < TagCount; i++) begin
      case (i % 4)
        0: page_addr = 0;
        1: page_addr = (1 << PageAddrWidth) - 1;
        2: page_addr = 1 << (i % PageAddrWidth);
        default: page_addr = int'(rng.below(1 << PageAddrWidth));
      endcase
      offer(make_packet(
            make_header(i, DieCount - 1 - i, i % 8, page_addr, i % 4), DataBeats, FillRandom, 5));
    end
    wait_drained(TagCount);
    prog_ready_percent = 100;
    wcpl_ready_percent = 100;
    case_end(TagCount, 0);
  endtask

  // random lengths, gaps and backpressure, the sink rates changing between batches
  task automatic case_mixed();
    int bad = 0;
    int beats;
    int kind;
    longint start;
    case_begin("mixed");
    for (int batch = 0; batch < MixedBatches; batch++) begin
      prog_ready_percent = 30 + rng.below(71);
      wcpl_ready_percent = 10 + rng.below(91);
      for (int p = 0; p < MixedBatchPackets; p++) begin
        kind = int'(rng.below(10));
        case (kind)
          0, 1: beats = int'(rng.below(DataBeats));
          2: beats = DataBeats + 1 + int'(rng.below(6));
          default: beats = DataBeats;
        endcase
        bad += int'(beats != DataBeats);
        offer(make_packet(random_header(), beats, FillRandom, rng.below(40)));
      end
      start = cycle;
      while (stimulus.size() != 0 && cycle - start < MixedBatchPackets * PacketTimeout) begin
        @(posedge clk);
      end
    end
    wait_drained(MixedBatchPackets);
    prog_ready_percent = 100;
    wcpl_ready_percent = 100;
    case_end(MixedBatches * MixedBatchPackets, bad);
  endtask

  // reset once the cut packet's program beats reach first_beat, then a new packet at once
  task automatic case_reset(string name, int first_beat, int last_beat, bit hold_completions,
                            int packets_before);
    longint start;
    int base;
    case_begin(name);
    base = program_packets_done;
    wcpl_hold = hold_completions;
    reset_valid_junk = 1'b1;
    for (int p = 0; p < packets_before + 1; p++)
      offer(make_packet(random_header(), DataBeats, FillRandom, 0));
    start = cycle;
    while (!(program_packets_done == base + packets_before && program_taken_in_packet >= first_beat &&
             program_taken_in_packet <= last_beat) &&
           cycle - start < longint'(packets_before + 2) * PacketTimeout)
      @(posedge clk);
    if (program_packets_done != base + packets_before || program_taken_in_packet < first_beat ||
        program_taken_in_packet > last_beat) begin
      fail($sformatf(
           "reset point not reached, %0d program beats of packet %0d",
           program_taken_in_packet,
           program_packets_done - base
           ));
    end else begin
      $display("%s: reset after %0d program beats, %0d data beats taken, %0d completions waiting",
               name, program_taken_in_packet, write_beats, completion_expected.size());
    end
    if (first_beat <= DataBeats && !write_open) fail("reset point not within the write packet");
    reset_with(make_packet(random_header(), DataBeats, FillRandom, 0), 3);
    reset_valid_junk = 1'b0;
    wcpl_hold = 1'b0;
    wait_drained(1);
    case_end(1, 0);
  endtask

  initial begin : run_cases
    longint unsigned plus_seed;
    if ($value$plusargs("seed=%d", plus_seed)) seed = plus_seed;
    else seed = Z == 512 ? 512_052 : 64_051;
    rng = new(seed);
    sink_rng = new(seed + 1);
    driver_rng = new(seed + 2);
    $display("enc_unit Z=%0d: seed %0d, %0d data beats, %0d program beats", Z, seed, DataBeats,
             ProgramBeats);

    tvn_model_init(Z);
    if (tvn_model_n() != N || tvn_model_k() != K) fail("model geometry differs from the testbench");

    reset_request = 4;
    repeat (8) @(posedge clk);

    case_back_to_back();
    case_backpressure();
    case_queue_full();
    case_short();
    case_long();
    case_patterns();
    case_fields();
    case_mixed();
    case_reset("reset_info", 3, DataBeats / 2, 1'b0, 0);
    case_reset("reset_parity", DataBeats + 2, ProgramBeats - 2, 1'b0, 0);
    case_reset("reset_queue", 3, DataBeats / 2, 1'b1, 2);

    $display(
        "enc_unit Z=%0d: %0d cases, %0d packets offered, %0d compared (%0d short, %0d long, %0d beats dropped), %0d program beats, %0d completions, %0d resets with work in flight",
        Z, cases_run, packets_offered, packets_compared, short_packets, long_packets,
        dropped_beats, beats_compared, completions_total, resets);
    if (cases_run != CaseCount) fail($sformatf("%0d of %0d cases ran", cases_run, CaseCount));
    if (errors == 0) begin
      $display("enc_unit Z=%0d: PASS", Z);
      $finish;
    end else begin
      $display("enc_unit Z=%0d: FAIL (%0d errors)", Z, errors);
      $fatal(1, "enc_unit failed");
    end
  end

endmodule
