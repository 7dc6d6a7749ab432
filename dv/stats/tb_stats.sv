`include "tvn_tb_rng.svh"

module tb_stats;
  import tvn_pkg::*;

  parameter int unsigned CounterWidth = 32;
  parameter int unsigned Cycles = 200000;

  localparam int Words = 128;
  localparam longint CounterMax = (64'd1 << CounterWidth) - 1;

  // counter words of the window: tier, status, passes, iterations, die
  localparam int GroupBase[5] = '{0, 8, 16, 32, 64};
  localparam int GroupSize[5] = '{7, 5, 9, 21, 32};

  typedef struct {
    bit done;
    int die;
    int status;
    int tier;
    bit bf;
    int passes;
    bit ms;
    int iterations;
    bit read;
    bit write;
    int word;
  } stimulus_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  tvn_stats_if stats_bus ();
  tvn_table_if #(.AddrWidth(7)) table_bus ();

  always #5 clk = ~clk;

  tvn_stats #(
      .CounterWidth(CounterWidth)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .events(stats_bus),
      .access(table_bus)
  );

  tvn_tb_rng rng;
  longint cycle;
  int errors;

  // model: value after each cycle, and the words that had an event in it
  longint value[Words];
  bit bumped[Words];
  bit listed[Words];
  stimulus_t now;
  longint read_expected;

  // knobs
  real p_done;
  real p_bf;
  real p_ms;
  real p_read;
  real p_write;
  int hot_word;
  real p_hot;
  bit out_of_range;

  // coverage
  int n_reads;
  int n_unlisted_reads;
  int n_unlisted_writes;
  int n_clear_meets_event;
  int n_saturated_reads;
  int n_reads_after_event;
  int n_reads_after_wrap;
  int n_resets;
  int n_events;

  function automatic void fail(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
    $display("stats_unit: FAIL (stopped at the first error)");
    $finish;
  endfunction

  function automatic void need(string name, int count, int minimum);
    if (count < minimum) fail($sformatf("only %0d %s, at least %0d needed", count, name, minimum));
  endfunction

  function automatic void bump(int word);
    if (value[word] < CounterMax) value[word]++;
    bumped[word] = 1'b1;
    n_events++;
  endfunction

  function automatic void model_reset();
    for (int w = 0; w < Words; w++) begin
      value[w]  = 0;
      bumped[w] = 1'b0;
    end
  endfunction

  // the model takes the cycle's clear first and then the cycle's events
  task automatic model_cycle();
    bit cleared_here[Words];

    // a read sees the clears and events up to the cycle before its strobe
    if (now.read) begin
      read_expected = listed[now.word] ? value[now.word] : 0;
      if (listed[now.word] && bumped[now.word]) begin
        n_reads_after_event++;
        if (value[now.word] % 1024 == 0 && value[now.word] != 0) n_reads_after_wrap++;
      end
    end

    for (int w = 0; w < Words; w++) begin
      cleared_here[w] = 1'b0;
      bumped[w] = 1'b0;
    end
    if (now.write && listed[now.word]) begin
      value[now.word] = 0;
      cleared_here[now.word] = 1'b1;
    end
    if (now.done) begin
      bump(GroupBase[0] + now.tier);
      bump(GroupBase[1] + now.status);
      bump(GroupBase[4] + now.die);
      if (cleared_here[GroupBase[0]+now.tier] || cleared_here[GroupBase[1]+now.status] ||
          cleared_here[GroupBase[4]+now.die])
        n_clear_meets_event++;
    end
    if (now.bf && now.passes < GroupSize[2]) begin
      bump(GroupBase[2] + now.passes);
      if (cleared_here[GroupBase[2]+now.passes]) n_clear_meets_event++;
    end
    if (now.ms && now.iterations < GroupSize[3]) begin
      bump(GroupBase[3] + now.iterations);
      if (cleared_here[GroupBase[3]+now.iterations]) n_clear_meets_event++;
    end
  endtask

  function automatic int pick_word();
    if (rng.chance(p_hot)) return hot_word;
    if (rng.chance(0.15)) return rng.range(0, Words - 1);
    begin
      int g = rng.range(0, 4);
      return GroupBase[g] + rng.range(0, GroupSize[g] - 1);
    end
  endfunction

  function automatic void draw();
    now = '{default: 0};
    now.done = rng.chance(p_done);
    now.die = rng.chance(p_hot) ? hot_word - GroupBase[4] : rng.range(0, 31);
    if (now.die < 0 || now.die > 31) now.die = rng.range(0, 31);
    now.status = rng.range(0, 4);
    now.tier = rng.range(0, 6);
    now.bf = rng.chance(p_bf);
    now.passes = rng.range(0, 8);
    now.ms = rng.chance(p_ms);
    now.iterations = rng.range(0, 20);
    if (out_of_range) begin
      now.done = 1'b0;
      now.passes = rng.range(9, 15);
      now.iterations = rng.range(21, 63);
    end
    if (rng.chance(p_read)) begin
      now.read = 1'b1;
      now.word = pick_word();
    end else if (rng.chance(p_write)) begin
      now.write = 1'b1;
      now.word  = pick_word();
    end
  endfunction

  // an event on the counter of one listed word
  function automatic void aim(int word);
    if (word < GroupBase[1]) begin
      now.done = 1'b1;
      now.tier = word - GroupBase[0];
    end else if (word < GroupBase[2]) begin
      now.done   = 1'b1;
      now.status = word - GroupBase[1];
    end else if (word < GroupBase[3]) begin
      now.bf = 1'b1;
      now.passes = word - GroupBase[2];
    end else if (word < GroupBase[4]) begin
      now.ms = 1'b1;
      now.iterations = word - GroupBase[3];
    end else begin
      now.done = 1'b1;
      now.die  = word - GroupBase[4];
    end
  endfunction

  task automatic drive();
    stats_bus.done_valid <= now.done;
    stats_bus.done_die <= DieWidth'(now.die);
    stats_bus.done_status <= status_e'(now.status);
    stats_bus.done_tier <= tier_e'(now.tier);
    stats_bus.bf_valid <= now.bf;
    stats_bus.bf_passes <= BfPassWidth'(now.passes);
    stats_bus.ms_valid <= now.ms;
    stats_bus.ms_iterations <= IterWidth'(now.iterations);
    table_bus.read <= now.read;
    table_bus.write <= now.write;
    table_bus.addr <= 7'(now.word);
    table_bus.wdata <= 32'(rng.next());
  endtask

  task automatic quiet();
    now = '{default: 0};
    drive();
  endtask

  // one cycle: the design takes the stimulus at the edge, the read data is
  // checked just after it, and the next stimulus is driven
  task automatic advance(int read_word = -1, int event_word = -1);
    bit in_reset;
    in_reset = !rst_n;
    @(posedge clk);
    #1;
    if (in_reset) begin
      model_reset();
    end else begin
      model_cycle();
      if (now.read) begin
        n_reads++;
        if (64'(table_bus.rdata) != read_expected)
          fail($sformatf(
               "word %0d read 0x%0h, model 0x%0h", now.word, table_bus.rdata, read_expected));
        if (!listed[now.word]) n_unlisted_reads++;
        if (read_expected == CounterMax) n_saturated_reads++;
      end
      if (now.write && !listed[now.word]) n_unlisted_writes++;
    end
    cycle++;
    draw();
    if (read_word >= 0) begin
      now.read  = 1'b1;
      now.write = 1'b0;
      now.word  = read_word;
    end
    if (event_word >= 0) aim(event_word);
    drive();
  endtask

  // An event on one counter every cycle, and a read of it whenever the event
  // of the cycle before leaves the count even. Every read meets an event in
  // the cycle before its strobe and another in its own, and the reads see
  // every wrap of the low part. The model holds the count up to the cycle
  // before the one being set up, so odd there means even at the read.
  task automatic read_behind_events(int word, int events);
    int errors_at_start = errors;
    for (int n = 0; n < events; n++) advance(value[word] % 2 == 1 ? word : -1, word);
    advance();
    if (errors != errors_at_start)
      $display("reads behind events on word %0d: %0d mismatches", word, errors - errors_at_start);
  endtask

  // every word of the window, read back to back with events still running
  task automatic read_all(string phase);
    int errors_at_start = errors;
    for (int w = 0; w < Words; w++) advance(w);
    advance();
    if (errors != errors_at_start) $display("%s: %0d mismatches", phase, errors - errors_at_start);
  endtask

  // cycle watchdog
  always @(posedge clk) begin
    if (cycle > 64'(Cycles) * 4 + 100000) begin
      $display("stats_unit: FAIL (cycle watchdog at cycle %0d)", cycle);
      $finish;
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(longint'(seed));
    for (int w = 0; w < Words; w++) begin
      listed[w] = 1'b0;
      for (int g = 0; g < 5; g++)
      if (w >= GroupBase[g] && w < GroupBase[g] + GroupSize[g]) listed[w] = 1'b1;
    end
    model_reset();
    quiet();

    // reset, then traffic from the first cycle
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    p_done = 0.5;
    p_bf = 0.5;
    p_ms = 0.5;
    p_read = 0.3;
    p_write = 0.1;
    p_hot = 0.0;
    hot_word = 64;
    draw();
    drive();
    repeat (Cycles / 4) advance();
    read_all("random traffic");

    // clears aimed at busy counters, so that clears meet increments
    p_done = 0.9;
    p_bf = 0.9;
    p_ms = 0.9;
    p_read = 0.3;
    p_write = 0.5;
    p_hot = 0.5;
    for (int round = 0; round < 20; round++) begin
      hot_word = GroupBase[rng.range(0, 4)];
      repeat (Cycles / 80) advance();
    end
    read_all("clears against events");

    // hammer one die and one tier counter toward saturation
    p_done = 1.0;
    p_bf = 0.2;
    p_ms = 0.2;
    p_read = 0.05;
    p_write = 0.0;
    p_hot = 0.95;
    hot_word = GroupBase[4] + 7;
    repeat (Cycles / 2) advance();
    read_all("hammered counters");

    // reset in traffic, then the first cycles after it
    p_write = 0.1;
    p_read  = 0.3;
    p_hot   = 0.0;
    for (int round = 0; round < 5; round++) begin
      repeat (rng.range(50, 500)) advance();
      rst_n = 1'b0;
      n_resets++;
      repeat (rng.range(1, 3)) advance();
      rst_n = 1'b1;
      repeat (rng.range(0, 5)) advance();
      read_all("after reset");
    end

    // reads behind events, one counter of each group
    p_done  = 0.1;
    p_bf    = 0.1;
    p_ms    = 0.1;
    p_read  = 0.0;
    p_write = 0.0;
    for (int g = 0; g < 5; g++) read_behind_events(GroupBase[g] + GroupSize[g] - 1, 2100);
    if (CounterMax < 64'(Cycles)) read_behind_events(GroupBase[4], int'(CounterMax) + 4);
    read_all("reads behind events");
    p_read  = 0.3;
    p_write = 0.1;

    // Decode counts past their groups, which the checker rules out at the
    // ports, are dropped rather than counted into a neighbouring word.
    $assertoff(0, u_dut.u_checker.bf_passes_known);
    $assertoff(0, u_dut.u_checker.ms_iterations_known);
    out_of_range = 1'b1;
    p_bf = 0.5;
    p_ms = 0.5;
    repeat (300) advance();
    out_of_range = 1'b0;
    read_all("counts past their groups");
    $asserton(0, u_dut.u_checker.bf_passes_known);
    $asserton(0, u_dut.u_checker.ms_iterations_known);

    $display("stats_unit: CounterWidth %0d, %0d events, %0d reads (%0d unlisted, %0d saturated)",
             CounterWidth, n_events, n_reads, n_unlisted_reads, n_saturated_reads);
    $display("unlisted writes %0d, clears meeting an event %0d, resets %0d", n_unlisted_writes,
             n_clear_meets_event, n_resets);
    $display("reads right after an event on their counter %0d, of them after a wrap %0d",
             n_reads_after_event, n_reads_after_wrap);
    need("reads", n_reads, 1000);
    need("unlisted reads", n_unlisted_reads, 100);
    need("unlisted writes", n_unlisted_writes, 20);
    need("clears meeting an event", n_clear_meets_event, 50);
    need("resets in traffic", n_resets, 5);
    need("reads right after an event", n_reads_after_event, 5000);
    need("reads right after a wrap", n_reads_after_wrap, 10);
    if (CounterMax < 64'(Cycles)) need("saturated reads", n_saturated_reads, 20);
    if (errors == 0) $display("stats_unit: PASS");
    else $display("stats_unit: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
