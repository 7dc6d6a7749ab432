module tb_asm;
  import tvn_pkg::*;

  parameter int unsigned Z = 64;
  parameter int unsigned Rounds = Z > 128 ? 20 : 60;

  localparam int unsigned Cols = tvn_code_pkg::BaseCols;
  localparam int unsigned N = Cols * Z;
  localparam int unsigned BeatCount = N / StreamWidth;
  localparam int unsigned BeatWidth = $clog2(BeatCount);
  localparam int unsigned ColWidth = $clog2(Cols);
  localparam int unsigned ColumnBits = Z * SoftCountWidth;
  localparam int unsigned CountMax = (1 << SoftCountWidth) - 1;
  localparam int unsigned PipelineDepth = 3;
  localparam int unsigned WatchdogCycles = Z > 128 ? 400000 : 300000;

  typedef logic [ColumnBits-1:0] column_t;

  typedef struct {
    bit valid;
    bit last;
    soft_buf_t buffer;
    int beat;
    logic [StreamWidth-1:0] data;
  } write_item_t;

  typedef struct {
    soft_buf_t buffer;
    int col;
    int gap;
  } read_item_t;

  typedef struct {
    soft_buf_t buffer;
    tag_t tag;
    gen_t gen;
  } release_item_t;

  typedef struct {
    int    id;
    tag_t  tag;
    gen_t  gen;
    tier_e tier;
  } reserve_item_t;

  typedef struct {
    int due;
    soft_buf_t buffer;
    int col;
    column_t cells;
  } response_t;

  typedef enum {
    OrderForward,
    OrderReverse,
    OrderShuffled
  } order_e;

  typedef enum {
    LengthRight,
    LengthShort,
    LengthLong
  } length_e;

  typedef enum {
    ReleaseBySched,
    ReleaseBySeq,
    ReleaseByKill
  } release_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  tvn_soft_reserve_if reserve ();
  tvn_soft_write_if #(.Z(Z)) write ();
  tvn_soft_read_if #(.Z(Z)) read ();
  tvn_kill_if kill ();

  tvn_asm #(
      .Z(Z)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .reserve(reserve),
      .write(write),
      .read(read),
      .kill(kill)
  );

  always #1.5625 clk = !clk;

  // reference model
  bit [SoftCountWidth-1:0] model_count[SoftBufCount][N];
  bit model_owned[SoftBufCount];
  tag_t model_tag[SoftBufCount];
  gen_t model_gen[SoftBufCount];
  tier_e model_tier[SoftBufCount];
  bit model_open[SoftBufCount];
  bit model_pending[SoftBufCount];
  int last_take[SoftBufCount];
  response_t expected[$];

  // stimulus queues
  write_item_t write_queue[$];
  read_item_t read_queue[$];
  release_item_t sched_release_queue[$];
  release_item_t seq_release_queue[$];
  release_item_t kill_queue[$];
  reserve_item_t reserve_queue[$];
  int grant_of[int];
  write_item_t grant_writes[$];
  int grant_writes_id = -1;
  int write_pushed = 0;
  int write_sent = 0;
  int read_pushed = 0;
  int read_accepted = 0;
  int next_request = 0;
  bit request_waiting = 1'b0;
  int gap_left = 0;

  int cycle = 0;
  int errors = 0;
  int responses_checked = 0;
  int stall_cycles = 0;
  int deferred_releases = 0;
  int immediate_releases = 0;
  int ignored_releases = 0;
  int owner_kills = 0;
  int saturated_cells = 0;
  int repeated_beats = 0;
  int short_bursts = 0;
  int long_bursts = 0;
  int bursts_sent = 0;
  int stale_regrants = 0;
  int resets_mid_burst = 0;
  int waits_for_buffer = 0;
  int load_cycles = 0;
  int out_of_reset = 0;
  int first_cycle_accesses = 0;
  int stale_beats = 0;
  int reserves_killed = 0;

  function automatic void fail(string what);
    errors++;
    $display("ERROR %0t cycle %0d: %s", $time, cycle, what);
    $display("asm_unit Z=%0d: FAIL (stopped at the first error)", Z);
    $finish;
  endfunction

  function automatic column_t model_column(int buffer, int col);
    column_t cells;
    for (int i = 0; i < Z; i++) begin
      cells[i*SoftCountWidth+:SoftCountWidth] = model_count[buffer][col*Z+i];
    end
    return cells;
  endfunction

  function automatic void model_reset();
    for (int b = 0; b < SoftBufCount; b++) begin
      model_owned[b] = 1'b0;
      model_open[b] = 1'b0;
      model_pending[b] = 1'b0;
      last_take[b] = -100;
      for (int i = 0; i < N; i++) model_count[b][i] = '0;
    end
    expected.delete();
  endfunction

  function automatic int lowest_free();
    for (int b = 0; b < SoftBufCount; b++) begin
      if (!model_owned[b]) return b;
    end
    return -1;
  endfunction

  function automatic bit owner_match(int buffer, tag_t tag, gen_t gen);
    return model_owned[buffer] && model_tag[buffer] == tag && model_gen[buffer] == gen;
  endfunction

  // checks at the clock edge, before any register moves
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      request_waiting <= 1'b0;
      out_of_reset = 0;
    end else begin
      bit hit[SoftBufCount];
      bit match[SoftBufCount];
      bit reserve_killed;
      bit ends[SoftBufCount];
      bit starts[SoftBufCount];
      logic [TagCount-1:0] busy;
      int free;

      cycle++;
      out_of_reset++;
      if (out_of_reset == 1) begin
        first_cycle_accesses += int'(reserve.valid && reserve.ready)
            + int'(read.req_valid && read.req_ready);
      end

      // ownership
      free = lowest_free();
      reserve_killed = kill.valid && kill.tag == reserve.tag && kill.gen == reserve.gen;
      if (reserve_killed && reserve.valid) reserves_killed++;
      if (reserve.ready !== (free >= 0 && !reserve_killed))
        fail($sformatf("reserve ready %b with lowest free %0d", reserve.ready, free));
      if (free >= 0 && reserve.grant !== soft_buf_t'(free)) begin
        fail($sformatf("grant %0d, lowest free buffer is %0d", reserve.grant, free));
      end
      busy = '0;
      for (int b = 0; b < SoftBufCount; b++) if (model_owned[b]) busy[model_tag[b]] = 1'b1;
      if (kill.busy !== busy) fail($sformatf("busy %h, owners give %h", kill.busy, busy));

      // responses
      if (expected.size() != 0 && expected[0].due < cycle) begin
        fail($sformatf(
             "no response for column %0d of buffer %0d", expected[0].col, expected[0].buffer));
        void'(expected.pop_front());
      end
      if (read.rsp_valid) begin
        if (expected.size() == 0 || expected[0].due != cycle) begin
          fail("response without a request two cycles before");
        end else begin
          if (read.rsp_cells !== expected[0].cells) begin
            fail($sformatf(
                 "column %0d of buffer %0d differs from the model",
                 expected[0].col,
                 expected[0].buffer
                 ));
          end
          for (int i = 0; i < Z; i++) begin
            if (expected[0].cells[i*SoftCountWidth+:SoftCountWidth] == SoftCountWidth'(CountMax))
              saturated_cells++;
          end
          responses_checked++;
          void'(expected.pop_front());
        end
      end

      // column requests
      if (read.req_valid) begin
        if (read.req_ready) begin
          expected.push_back('{due: cycle + SoftReadLatency, buffer: read.req_buf,
                             col: int'(read.req_col),
                             cells: model_column(read.req_buf, read.req_col)});
          read_accepted++;
          request_waiting <= 1'b0;
        end else begin
          stall_cycles++;
          if (cycle - last_take[read.req_buf] > PipelineDepth) begin
            fail($sformatf("column read of buffer %0d stalled with no beat in flight", read.req_buf
                 ));
          end
        end
      end

      // releases
      for (int b = 0; b < SoftBufCount; b++) begin
        hit[b] = (read.release_valid && read.release_buf == soft_buf_t'(b) &&
                  owner_match(b, read.release_tag, read.release_gen)) ||
            (reserve.release_valid && reserve.release_buf == soft_buf_t'(b) &&
             owner_match(b, reserve.release_tag, reserve.release_gen)) ||
            (kill.valid && owner_match(b, kill.tag, kill.gen));
        match[b] = model_owned[b] && write.buffer == soft_buf_t'(b) && write.tag == model_tag[b] &&
            write.gen == model_gen[b] && write.tier == model_tier[b];
        ends[b] = match[b] && write.last;
        starts[b] = match[b] && write.valid && !write.last;
      end
      for (int b = 0; b < SoftBufCount; b++) begin
        if (kill.valid && owner_match(b, kill.tag, kill.gen)) owner_kills++;
      end
      if (read.release_valid && !owner_match(read.release_buf, read.release_tag, read.release_gen))
        ignored_releases++;
      if (reserve.release_valid && !owner_match(
              reserve.release_buf, reserve.release_tag, reserve.release_gen
          ))
        ignored_releases++;

      // merge
      if (write.valid && !match[write.buffer]) begin
        stale_beats++;
      end else if (write.valid) begin
        if (write.beat >= BeatCount) begin
          fail($sformatf("testbench wrote beat %0d", write.beat));
        end else begin
          for (int i = 0; i < StreamWidth; i++) begin
            automatic int index = int'(write.beat) * StreamWidth + i;
            if (write.data[i] && model_count[write.buffer][index] != SoftCountWidth'(CountMax)) begin
              model_count[write.buffer][index]++;
            end
          end
          last_take[write.buffer] = cycle;
        end
      end

      for (int b = 0; b < SoftBufCount; b++) begin
        if ((hit[b] || model_pending[b]) && (ends[b] || !(model_open[b] || starts[b]))) begin
          if (model_pending[b]) deferred_releases++;
          else immediate_releases++;
          model_owned[b]   = 1'b0;
          model_pending[b] = 1'b0;
        end else if (hit[b]) begin
          model_pending[b] = 1'b1;
        end
        if (ends[b]) model_open[b] = 1'b0;
        else if (starts[b]) model_open[b] = 1'b1;
      end

      // grant
      if (reserve.valid && reserve.ready && free >= 0 && !reserve_killed) begin
        model_owned[free] = 1'b1;
        model_tag[free] = reserve.tag;
        model_gen[free] = reserve.gen;
        model_tier[free] = reserve.tier;
        model_open[free] = 1'b0;
        model_pending[free] = 1'b0;
        for (int i = 0; i < N; i++) model_count[free][i] = '0;
        grant_of[reserve_queue[0].id] = free;
        if (reserve_queue[0].id == grant_writes_id) begin
          foreach (grant_writes[i]) begin
            automatic write_item_t item = grant_writes[i];
            item.buffer = soft_buf_t'(free);
            write_queue.push_back(item);
          end
          write_pushed += grant_writes.size();
          grant_writes.delete();
          grant_writes_id = -1;
        end
        void'(reserve_queue.pop_front());
      end
    end
  end

  // write port
  always @(negedge clk) begin
    write.valid = 1'b0;
    write.last  = 1'b0;
    if (write_queue.size() != 0) begin
      automatic write_item_t item = write_queue.pop_front();
      write.valid  = item.valid;
      write.last   = item.last;
      write.buffer = item.buffer;
      write.beat   = BeatWidth'(item.beat);
      write.data   = item.data;
      write.tag    = model_tag[item.buffer];
      write.gen    = model_gen[item.buffer];
      write.tier   = model_tier[item.buffer];
      write_sent++;
    end

    // A beat of a reservation that no longer owns its buffer, sent in idle
    // slots, must change nothing.
    if (!write.valid && !write.last && rst_n && $urandom_range(0, 19) == 0) begin
      write.valid  = 1'b1;
      write.last   = $urandom_range(0, 3) == 0;
      write.buffer = soft_buf_t'($urandom_range(0, SoftBufCount - 1));
      write.beat   = BeatWidth'($urandom_range(0, BeatCount - 1));
      write.data   = '1;
      write.tag    = model_tag[write.buffer];
      write.gen    = model_gen[write.buffer];
      write.tier   = model_tier[write.buffer] == TierSoft2 ? TierSoft3 : TierSoft2;
      if ($urandom_range(0, 1) == 0) write.gen = model_gen[write.buffer] + 1'b1;
    end
  end

  // column request port
  always @(negedge clk) begin
    if (!request_waiting) begin
      read.req_valid = 1'b0;
      if (gap_left > 0) begin
        gap_left--;
      end else if (read_queue.size() != 0) begin
        if (read_queue[0].gap > 0) begin
          gap_left = read_queue[0].gap - 1;
          read_queue[0].gap = 0;
        end else begin
          automatic read_item_t item = read_queue.pop_front();
          read.req_valid = 1'b1;
          read.req_buf = item.buffer;
          read.req_col = ColWidth'(item.col);
          request_waiting = 1'b1;
        end
      end
    end
  end

  // reservations, releases and kills
  always @(negedge clk) begin
    reserve.valid = reserve_queue.size() != 0;
    if (reserve_queue.size() != 0) begin
      reserve.tag  = reserve_queue[0].tag;
      reserve.gen  = reserve_queue[0].gen;
      reserve.tier = reserve_queue[0].tier;
    end

    read.release_valid = sched_release_queue.size() != 0;
    if (sched_release_queue.size() != 0) begin
      automatic release_item_t item = sched_release_queue.pop_front();
      read.release_buf = item.buffer;
      read.release_tag = item.tag;
      read.release_gen = item.gen;
    end

    reserve.release_valid = seq_release_queue.size() != 0;
    if (seq_release_queue.size() != 0) begin
      automatic release_item_t item = seq_release_queue.pop_front();
      reserve.release_buf = item.buffer;
      reserve.release_tag = item.tag;
      reserve.release_gen = item.gen;
    end

    kill.valid = kill_queue.size() != 0;
    if (kill_queue.size() != 0) begin
      automatic release_item_t item = kill_queue.pop_front();
      kill.tag = item.tag;
      kill.gen = item.gen;
    end else if (reserve.valid && out_of_reset > 2 && $urandom_range(0, 7) == 0) begin
      kill.valid = 1'b1;
      kill.tag   = reserve.tag;
      kill.gen   = reserve.gen;
    end
  end

  // stimulus helpers
  function automatic logic [StreamWidth-1:0] random_data(int density);
    logic [StreamWidth-1:0] data;
    for (int i = 0; i < StreamWidth; i++) data[i] = $urandom_range(0, 99) < density;
    return data;
  endfunction

  function automatic void build_burst(
      ref write_item_t items[$], input int buffer, input order_e order, input length_e length,
      input int gap_percent, input int repeat_percent, input int density);
    int beats [$];
    int count;
    count = length == LengthShort ? $urandom_range(1, BeatCount - 1) : BeatCount;
    for (int i = 0; i < count; i++) beats.push_back(i);
    if (order == OrderReverse) beats.reverse();
    else if (order == OrderShuffled) beats.shuffle();
    for (int i = 0; i < beats.size(); i++) begin
      int copies = 1;
      if ($urandom_range(0, 99) < repeat_percent) begin
        copies = 2;
        repeated_beats++;
      end
      for (int c = 0; c < copies; c++) begin
        while ($urandom_range(
            0, 99
        ) < gap_percent) begin
          items.push_back('{valid: 1'b0, last: 1'b0, buffer: soft_buf_t'(buffer), beat: 0,
                          data: '0});
        end
        items.push_back('{valid: 1'b1, last: 1'b0, buffer: soft_buf_t'(buffer), beat: beats[i],
                        data: random_data(density)});
      end
    end

    // long burst tail
    if (length == LengthLong) begin
      int extra = $urandom_range(1, 6);
      for (int i = 1; i < extra; i++) begin
        items.push_back('{valid: 1'b0, last: 1'b0, buffer: soft_buf_t'(buffer), beat: 0,
                        data: '0});
      end
      items.push_back('{valid: 1'b0, last: 1'b1, buffer: soft_buf_t'(buffer), beat: 0, data: '0
                      });
      long_bursts++;
    end else begin
      items[items.size()-1].last = 1'b1;
      if (length == LengthShort) short_bursts++;
    end
    bursts_sent++;
  endfunction

  function automatic int push_writes(write_item_t items[$]);
    foreach (items[i]) write_queue.push_back(items[i]);
    write_pushed += items.size();
    return write_pushed;
  endfunction

  task automatic wait_sent(int mark);
    while (write_sent < mark) @(posedge clk);
  endtask

  task automatic send_burst(int buffer, order_e order, length_e length, int gap_percent,
                            int repeat_percent, int density);
    write_item_t items[$];
    build_burst(items, buffer, order, length, gap_percent, repeat_percent, density);
    wait_sent(push_writes(items));
  endtask

  task automatic reserve_buffer(tag_t tag, gen_t gen, output int buffer);
    int id = next_request++;
    reserve_queue.push_back('{id: id, tag: tag, gen: gen, tier: $urandom_range(0, 1) ? TierSoft3 : TierSoft2});
    if (lowest_free() < 0) waits_for_buffer++;
    while (!grant_of.exists(id)) @(posedge clk);
    buffer = grant_of[id];
    grant_of.delete(id);
  endtask

  // load in column order
  task automatic load_buffer(int buffer, int gap_percent);
    for (int col = 0; col < Cols; col++) begin
      int gap = 0;
      while ($urandom_range(0, 99) < gap_percent) gap++;
      read_queue.push_back('{buffer: soft_buf_t'(buffer), col: col, gap: gap});
    end
    read_pushed += Cols;
    wait_read(read_pushed);
  endtask

  task automatic read_random_columns(int buffer, int count, int gap_percent);
    for (int i = 0; i < count; i++) begin
      read_queue.push_back('{buffer: soft_buf_t'(buffer), col: $urandom_range(0, Cols - 1),
                           gap: $urandom_range(0, 99) < gap_percent ? $urandom_range(1, 4) : 0});
    end
    read_pushed += count;
    wait_read(read_pushed);
  endtask

  task automatic wait_read(int mark);
    while (read_accepted < mark) @(posedge clk);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic release_buffer(release_e how, int buffer, tag_t tag, gen_t gen);
    case (how)
      ReleaseBySched:
      sched_release_queue.push_back('{buffer: soft_buf_t'(buffer), tag: tag, gen: gen});
      ReleaseBySeq:
      seq_release_queue.push_back('{buffer: soft_buf_t'(buffer), tag: tag, gen: gen});
      default: kill_queue.push_back('{buffer: soft_buf_t'(buffer), tag: tag, gen: gen});
    endcase
    idle(2);
  endtask

  task automatic drain();
    while (write_queue.size() != 0 || read_queue.size() != 0 || request_waiting
           || expected.size() != 0 || reserve_queue.size() != 0
           || sched_release_queue.size() != 0 || seq_release_queue.size() != 0
           || kill_queue.size() != 0) begin
      @(posedge clk);
    end
    idle(PipelineDepth + 2);
  endtask

  task automatic expect_owned(int buffer, tag_t tag, gen_t gen, bit owned, string what);
    if (owner_match(buffer, tag, gen) != owned) begin
      fail($sformatf("%s: model has buffer %0d %s", what, buffer, owned ? "free" : "owned"));
    end
  endtask

  // One request through a soft tier: reserve, merge the reads, load, release.
  // Some requests give up in mid-burst, as a tier does after a read fault.
  task automatic soft_request(tag_t tag, gen_t gen, int reads, bit wrong_lengths);
    int buffer;
    int give_up = $urandom_range(0, 5) == 0 ? $urandom_range(0, reads - 1) : -1;
    release_e how;
    reserve_buffer(tag, gen, buffer);
    for (int r = 0; r < reads; r++) begin
      length_e length = LengthRight;
      write_item_t items[$];
      int mark;
      if (wrong_lengths && $urandom_range(0, 3) == 0) begin
        length = $urandom_range(0, 1) ? LengthShort : LengthLong;
      end
      build_burst(items, buffer, order_e'($urandom_range(0, 2)), length, $urandom_range(0, 20),
                  $urandom_range(0, 5), $urandom_range(10, 90));
      mark = push_writes(items);
      if (r == give_up) begin
        wait_sent(mark - items.size() / 2);
        release_buffer($urandom_range(0, 1) ? ReleaseBySeq : ReleaseByKill, buffer, tag, gen);
        wait_sent(mark);
        return;
      end
      wait_sent(mark);
      idle($urandom_range(0, 8));
    end
    load_buffer(buffer, $urandom_range(0, 30));
    case ($urandom_range(
        0, 5
    ))
      0: how = ReleaseBySeq;
      1: how = ReleaseByKill;
      default: how = ReleaseBySched;
    endcase
    release_buffer(how, buffer, tag, gen);
  endtask

  // directed cases
  task automatic merge_in_order(int reads, int gap_percent);
    int   buffer;
    int   start;
    tag_t tag = tag_t'($urandom);
    gen_t gen = gen_t'($urandom);
    reserve_buffer(tag, gen, buffer);
    for (int r = 0; r < reads; r++)
      send_burst(buffer, order_e'(r % 3), LengthRight, gap_percent, 0, 50);
    start = cycle;
    load_buffer(buffer, gap_percent);

    // one column a cycle once the last beat has left the pipeline
    if (gap_percent == 0) begin
      load_cycles = cycle - start;
      if (load_cycles > Cols + PipelineDepth + 2) begin
        fail($sformatf("load of %0d columns took %0d cycles", Cols, load_cycles));
      end
    end
    release_buffer(ReleaseBySched, buffer, tag, gen);
    drain();
  endtask

  task automatic repeats_and_saturation();
    int   buffer;
    tag_t tag = tag_t'($urandom);
    gen_t gen = gen_t'($urandom);
    reserve_buffer(tag, gen, buffer);
    for (int r = 0; r < 10; r++) send_burst(buffer, OrderShuffled, LengthRight, 0, 25, 85);
    load_buffer(buffer, 0);
    release_buffer(ReleaseBySeq, buffer, tag, gen);
    drain();
  endtask

  task automatic wrong_lengths();
    int   buffer;
    tag_t tag = tag_t'($urandom);
    gen_t gen = gen_t'($urandom);
    reserve_buffer(tag, gen, buffer);
    send_burst(buffer, OrderForward, LengthShort, 10, 0, 60);
    send_burst(buffer, OrderForward, LengthLong, 0, 0, 60);
    send_burst(buffer, OrderShuffled, LengthShort, 0, 10, 60);
    send_burst(buffer, OrderReverse, LengthLong, 20, 0, 60);
    load_buffer(buffer, 10);
    release_buffer(ReleaseBySched, buffer, tag, gen);
    drain();
  endtask

  // releases of the wrong owner
  task automatic wrong_owner_releases();
    int   first;
    int   second;
    tag_t tag = 5'd3;
    gen_t gen = 4'd9;
    tag_t other_tag = 5'd17;
    gen_t other_gen = 4'd2;
    reserve_buffer(tag, gen, first);
    reserve_buffer(other_tag, other_gen, second);
    send_burst(first, OrderShuffled, LengthRight, 0, 0, 50);
    send_burst(second, OrderShuffled, LengthRight, 0, 0, 50);

    release_buffer(ReleaseBySched, first, tag, gen + 1'b1);
    release_buffer(ReleaseBySched, first, tag + 1'b1, gen);
    release_buffer(ReleaseBySched, first, other_tag, other_gen);
    release_buffer(ReleaseBySeq, first, tag, gen - 1'b1);
    release_buffer(ReleaseBySeq, second, tag, gen);
    release_buffer(ReleaseByKill, first, tag, gen + 4'd3);
    release_buffer(ReleaseByKill, first, tag_t'(tag + 5'd8), gen);
    expect_owned(first, tag, gen, 1'b1, "after releases of the wrong owner");
    expect_owned(second, other_tag, other_gen, 1'b1, "after releases of the wrong owner");

    load_buffer(first, 0);
    load_buffer(second, 0);
    release_buffer(ReleaseBySched, first, tag, gen);
    release_buffer(ReleaseBySeq, second, other_tag, other_gen);
    expect_owned(first, tag, gen, 1'b0, "after the owner's release");
    expect_owned(second, other_tag, other_gen, 1'b0, "after the owner's release");
    drain();
  endtask

  // A release in mid-burst lands at the last beat. The waiting reservation then
  // takes the buffer at once, and its first beats reach the tail beats of the
  // old burst in the pipeline.
  task automatic release_mid_burst(release_e how);
    int blocker;
    int buffer;
    int again;
    int mark;
    write_item_t items[$];
    tag_t blocker_tag = tag_t'($urandom);
    tag_t tag = blocker_tag + 5'd1;
    gen_t gen = gen_t'($urandom);
    tag_t next_tag = blocker_tag + 5'd2;
    gen_t next_gen = gen_t'($urandom);
    reserve_buffer(blocker_tag, gen, blocker);
    reserve_buffer(tag, gen, buffer);
    send_burst(buffer, OrderShuffled, LengthRight, 0, 0, 50);
    build_burst(items, buffer, OrderReverse, LengthRight, 0, 0, 50);
    mark = push_writes(items);
    wait_sent(mark - items.size() / 2);
    release_buffer(how, buffer, tag, gen);
    expect_owned(buffer, tag, gen, 1'b1, "release in mid-burst");

    items.delete();
    build_burst(items, buffer, OrderForward, LengthRight, 0, 0, 50);
    grant_writes = items;
    grant_writes_id = next_request;
    reserve_buffer(next_tag, next_gen, again);
    if (write_sent < mark) fail("buffer granted before the last beat of its burst");
    if (again != buffer) fail($sformatf("granted buffer %0d, expected %0d", again, buffer));
    stale_regrants++;
    mark = write_pushed;
    read_random_columns(again, 4, 0);
    wait_sent(mark);
    send_burst(again, OrderShuffled, LengthRight, 0, 30, 50);
    load_buffer(again, 0);
    release_buffer(ReleaseBySched, again, next_tag, next_gen);
    release_buffer(ReleaseBySeq, blocker, blocker_tag, gen);
    drain();
  endtask

  // A release in the cycle of a first beat waits for the last, and a release in
  // the cycle of a last beat lands with it.
  task automatic release_at_burst_edges();
    int blocker;
    int buffer;
    int again;
    int mark;
    write_item_t items[$];
    tag_t blocker_tag = tag_t'($urandom);
    tag_t tag = blocker_tag + 5'd1;
    gen_t gen = gen_t'($urandom);
    reserve_buffer(blocker_tag, gen, blocker);
    reserve_buffer(tag, gen, buffer);
    build_burst(items, buffer, OrderShuffled, LengthRight, 0, 0, 50);
    mark = push_writes(items);
    seq_release_queue.push_back('{buffer: soft_buf_t'(buffer), tag: tag, gen: gen});
    idle(3);
    expect_owned(buffer, tag, gen, 1'b1, "release with the first beat");
    reserve_buffer(tag, gen + 1'b1, again);
    if (write_sent < mark) fail("buffer granted before the last beat of its burst");

    items.delete();
    build_burst(items, again, OrderReverse, LengthRight, 0, 0, 50);
    mark = push_writes(items);
    while (write_sent < mark - 1) @(posedge clk);
    sched_release_queue.push_back('{buffer: soft_buf_t'(again), tag: tag, gen: gen + 1'b1});
    idle(2);
    expect_owned(again, tag, gen + 1'b1, 1'b0, "release with the last beat");
    release_buffer(ReleaseByKill, blocker, blocker_tag, gen);
    drain();
  endtask

  // column reads during a merge
  task automatic reads_during_merge();
    int buffer;
    tag_t tag = tag_t'($urandom);
    gen_t gen = gen_t'($urandom);
    write_item_t items[$];
    int mark;
    reserve_buffer(tag, gen, buffer);
    for (int r = 0; r < 3; r++) begin
      items.delete();
      build_burst(items, buffer, OrderShuffled, LengthRight, 30, 10, 50);
      mark = push_writes(items);
      read_random_columns(buffer, 3 * Cols, 40);
      wait_sent(mark);
    end
    load_buffer(buffer, 0);
    release_buffer(ReleaseBySched, buffer, tag, gen);
    drain();
  endtask

  // beats of two bursts mixed
  task automatic interleaved_beats();
    int first;
    int second;
    write_item_t a[$];
    write_item_t b[$];
    write_item_t mixed[$];
    tag_t tag = 5'd30;
    gen_t gen = 4'd1;
    reserve_buffer(tag, gen, first);
    reserve_buffer(tag - 1'b1, gen, second);
    for (int r = 0; r < 3; r++) begin
      a.delete();
      b.delete();
      mixed.delete();
      build_burst(a, first, OrderShuffled, LengthRight, 0, 5, 40);
      build_burst(b, second, OrderShuffled, LengthRight, 0, 5, 40);
      while (a.size() != 0 || b.size() != 0) begin
        if (b.size() == 0 || (a.size() != 0 && $urandom_range(0, 1)))
          mixed.push_back(a.pop_front());
        else mixed.push_back(b.pop_front());
      end
      wait_sent(push_writes(mixed));
    end
    fork
      load_buffer(first, 0);
      load_buffer(second, 0);
    join
    release_buffer(ReleaseBySched, first, tag, gen);
    release_buffer(ReleaseBySched, second, tag - 1'b1, gen);
    drain();
  endtask

  // kill of an owner
  task automatic kill_owner();
    int   first;
    int   second;
    tag_t tag = 5'd12;
    gen_t gen = 4'd4;
    reserve_buffer(tag, gen, first);
    reserve_buffer(tag + 1'b1, gen, second);
    send_burst(first, OrderForward, LengthRight, 0, 0, 50);
    release_buffer(ReleaseByKill, first, tag, gen);
    expect_owned(first, tag, gen, 1'b0, "after the owner's kill");
    expect_owned(second, tag + 1'b1, gen, 1'b1, "after a kill of another tag");
    send_burst(second, OrderReverse, LengthRight, 0, 0, 50);
    load_buffer(second, 20);
    release_buffer(ReleaseByKill, second, tag + 1'b1, gen);
    drain();
  endtask

  // reset in mid-burst, first cycle after
  task automatic reset_mid_burst();
    int buffer;
    write_item_t items[$];
    int mark;
    tag_t tag = tag_t'($urandom);
    gen_t gen = gen_t'($urandom);
    reserve_buffer(tag, gen, buffer);
    send_burst(buffer, OrderShuffled, LengthRight, 0, 0, 50);
    build_burst(items, buffer, OrderShuffled, LengthRight, 0, 0, 50);
    mark = push_writes(items);
    wait_sent(mark - items.size() / 3);
    write_queue.delete();
    write_sent = write_pushed;
    @(negedge clk);
    rst_n = 1'b0;
    resets_mid_burst++;
    idle(3);
    reserve_queue.push_back('{id: next_request, tag: tag, gen: gen + 1'b1, tier: TierSoft3});
    read_queue.push_back('{buffer: soft_buf_t'(1), col: Cols - 1, gap: 0});
    read_pushed++;
    @(negedge clk);
    rst_n = 1'b1;
    while (!grant_of.exists(next_request)) @(posedge clk);
    buffer = grant_of[next_request];
    grant_of.delete(next_request);
    next_request++;
    if (buffer != 0) fail($sformatf("first grant after reset went to buffer %0d", buffer));
    wait_read(read_pushed);
    send_burst(buffer, OrderShuffled, LengthRight, 0, 0, 50);
    load_buffer(buffer, 0);
    release_buffer(ReleaseBySched, buffer, tag, gen + 1'b1);
    drain();
  endtask

  // random concurrent requests
  task automatic random_round();
    int   requests = $urandom_range(2, 3);
    tag_t base = tag_t'($urandom);
    fork
      begin
        soft_request(base, gen_t'($urandom), $urandom_range(0, 1) ? Soft3Reads : Soft2Reads, 1'b1);
      end
      begin
        idle($urandom_range(0, 300));
        soft_request(base + 5'd1, gen_t'($urandom), $urandom_range(0, 1) ? Soft3Reads : Soft2Reads,
                     1'b1);
      end
      begin
        if (requests == 3) begin
          idle($urandom_range(0, 100));
          soft_request(base + 5'd2, gen_t'($urandom), Soft2Reads, 1'b0);
        end
      end
    join
    drain();
  endtask

  initial begin
    write.valid = 1'b0;
    write.last = 1'b0;
    write.buffer = '0;
    write.beat = '0;
    write.data = '0;
    read.req_valid = 1'b0;
    read.req_buf = '0;
    read.req_col = '0;
    read.release_valid = 1'b0;
    reserve.valid = 1'b0;
    reserve.release_valid = 1'b0;
    kill.valid = 1'b0;
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    merge_in_order(Soft2Reads, 0);
    merge_in_order(Soft3Reads, 15);
    repeats_and_saturation();
    wrong_lengths();
    wrong_owner_releases();
    release_mid_burst(ReleaseBySched);
    release_mid_burst(ReleaseBySeq);
    release_mid_burst(ReleaseByKill);
    release_at_burst_edges();
    reads_during_merge();
    interleaved_beats();
    kill_owner();
    reset_mid_burst();
    for (int round = 0; round < Rounds; round++) random_round();
    drain();

    $display("asm_unit Z=%0d: %0d bursts (%0d short, %0d long), %0d repeated beats", Z,
             bursts_sent, short_bursts, long_bursts, repeated_beats);
    $display("asm_unit Z=%0d: %0d columns checked, %0d saturated cells, %0d stall cycles", Z,
             responses_checked, saturated_cells, stall_cycles);
    $display("asm_unit Z=%0d: releases %0d at once, %0d at the last beat, %0d ignored", Z,
             immediate_releases, deferred_releases, ignored_releases);
    $display("asm_unit Z=%0d: %0d owner kills, %0d grants behind a tail, %0d waits, %0d resets", Z,
             owner_kills, stale_regrants, waits_for_buffer, resets_mid_burst);
    $display("asm_unit Z=%0d: load of %0d columns in %0d cycles", Z, Cols, load_cycles);
    $display("asm_unit Z=%0d: %0d beats of a non-owning reservation, %0d reservations met their kill",
             Z, stale_beats, reserves_killed);
    if (stale_beats < 10 || reserves_killed == 0) fail("stale beats or killed reservations not exercised");
    if (responses_checked < Cols * 10) fail("too few columns checked");
    if (saturated_cells == 0) fail("no cell reached saturation");
    if (stall_cycles == 0) fail("no column read stalled");
    if (deferred_releases < 3) fail("fewer than three releases waited for a last beat");
    if (ignored_releases < 5) fail("fewer than five releases were ignored");
    if (repeated_beats == 0 || short_bursts == 0 || long_bursts == 0) begin
      fail("burst shapes not all exercised");
    end
    if (first_cycle_accesses != 2) begin
      fail($sformatf(
           "%0d accesses taken in the first cycle after reset, expected 2", first_cycle_accesses));
    end
    if (owner_kills == 0 || stale_regrants == 0 || waits_for_buffer == 0) begin
      fail("kills, grants behind a tail or waits for a buffer not exercised");
    end
    if (errors == 0) $display("asm_unit Z=%0d: PASS", Z);
    else $display("asm_unit Z=%0d: FAIL (%0d errors)", Z, errors);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("asm_unit Z=%0d: FAIL (watchdog after %0d cycles)", Z, WatchdogCycles);
    $finish;
  end

endmodule
