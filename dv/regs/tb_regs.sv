module tb_regs;
  import tvn_pkg::*;

  localparam int unsigned Z = 64;
  localparam bit EnableBitFlip = 1'b1;
  localparam bit EnableTracker = 1'b0;
  localparam bit EnableStats = 1'b1;
  localparam int unsigned Period = 10;
  localparam int unsigned SampleDelay = 4;

  // expected values from the register table of the interface specification
  localparam logic [31:0] IdValue = 32'h54564E01;
  localparam logic [31:0] BuildValue = 32'h0040_0005;

  logic clk;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  tvn_config_if config_bus ();
  tvn_table_if #(.AddrWidth(6)) retry_table ();
  tvn_table_if #(.AddrWidth(8)) llr_table ();
  tvn_table_if #(.AddrWidth(7)) stats_table ();
  tvn_event_if events ();
  tvn_write_report_if write_report ();

  tvn_regs #(
      .Z(Z),
      .EnableBitFlip(EnableBitFlip),
      .EnableTracker(EnableTracker),
      .EnableStats(EnableStats)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq),
      .config_bus(config_bus),
      .retry_table(retry_table),
      .llr_table(llr_table),
      .stats_table(stats_table),
      .events(events),
      .write_report(write_report)
  );

  initial begin
    clk = 1'b0;
    forever #(Period / 2) clk = !clk;
  end

  // table models with registered read data
  logic [31:0] retry_memory[64];
  logic [31:0] llr_memory[256];
  logic [31:0] stats_memory[128];
  int retry_writes;
  int llr_writes;
  int stats_reads;

  always @(posedge clk) begin
    if (retry_table.write) begin
      retry_memory[retry_table.addr] <= retry_table.wdata;
      retry_writes <= retry_writes + 1;
    end
    if (llr_table.write) begin
      llr_memory[llr_table.addr] <= llr_table.wdata;
      llr_writes <= llr_writes + 1;
    end
    retry_table.rdata <= retry_memory[retry_table.addr];
    llr_table.rdata   <= llr_memory[llr_table.addr];

    // the statistics model answers only a read strobe, and a write clears
    stats_table.rdata <= 32'hBAD0BAD0;
    if (stats_table.read) begin
      stats_table.rdata <= stats_memory[stats_table.addr];
      stats_reads <= stats_reads + 1;
    end
    if (stats_table.write) stats_memory[stats_table.addr] <= '0;
  end

  // read-path events and the write-path pulses of one cycle
  typedef struct packed {
    logic length_error;
    logic sent;
    events_t read_events;
  } stimulus_t;

  localparam stimulus_t NoEvent = '0;
  localparam stimulus_t ReadEvents = '{length_error: 1'b0, sent: 1'b0, read_events: '1};
  localparam stimulus_t SentEvent = '{length_error: 1'b0, sent: 1'b1, read_events: '0};
  localparam stimulus_t LengthEvent = '{length_error: 1'b1, sent: 1'b0, read_events: '0};

  task automatic drive(stimulus_t value);
    events.events = value.read_events;
    write_report.sent = value.sent;
    write_report.length_error = value.length_error;
  endtask

  int errors;

  function automatic void error(string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
    $display("regs_unit: FAIL (stopped at the first error)");
    $finish;
  endfunction

  // apb master, inputs change on the falling edge
  int last_waits;
  stimulus_t event_in_access;

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output bit err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    if (event_in_access != NoEvent) drive(event_in_access);
    last_waits = 0;
    forever begin
      #(SampleDelay);
      if (pready) break;
      @(negedge clk);
      drive(NoEvent);
      last_waits++;
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    drive(NoEvent);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    if ($urandom_range(0, 2) == 0) repeat ($urandom_range(1, 3)) @(negedge clk);
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] value, string name);
    logic [31:0] data;
    bit err;
    apb(1'b0, addr, '0, data, err);
    if (err) error($sformatf("%s read at %03x gave PSLVERR", name, addr));
    if (data !== value) error($sformatf("%s read %08x, expected %08x", name, data, value));
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] value, bit expect_error, string name);
    logic [31:0] data;
    bit err;
    apb(1'b1, addr, value, data, err);
    if (err != expect_error) error($sformatf("%s write at %03x PSLVERR %0d", name, addr, err));
  endtask

  task automatic pulse_event(stimulus_t value);
    @(negedge clk);
    drive(value);
    @(negedge clk);
    drive(NoEvent);
  endtask

  typedef struct {
    logic [11:0] addr;
    logic [31:0] reset;
    logic [31:0] mask;
    string name;
  } config_reg_t;

  localparam logic [11:0] unmapped[12] = '{
      12'h018,
      12'h01C,
      12'h03C,
      12'h068,
      12'h0FC,
      12'h1FC,
      12'h2E0,
      12'h3FC,
      12'h6A0,
      12'h7FC,
      12'hA00,
      12'hFFC
  };

  config_reg_t config_regs[7];
  logic [11:0] counter_addr[10];
  stimulus_t counter_event[10];
  stimulus_t irq_event[8];

  initial begin
    logic [31:0] data;
    bit err;
    logic [31:0] value;
    int i;

    errors = 0;
    retry_writes = 0;
    llr_writes = 0;
    stats_reads = 0;
    foreach (stats_memory[w]) stats_memory[w] = $urandom;
    event_in_access = NoEvent;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    drive(NoEvent);
    config_bus.idle = 1'b1;
    config_bus.busy_count = '0;
    write_report.idle = 1'b1;
    write_report.waiting = '0;

    for (int p = 0; p < 7; p++) begin
      for (int e = 0; e < 8; e++) begin
        logic signed [7:0] offset;
        offset = 8'(((e % 2) == 1 ? 1 : -1) * 4 * (e / 2 + 1));
        retry_memory[8*p+e] = {4{offset}};
      end
    end
    for (int w = 0; w < 168; w++) begin
      llr_memory[w] = w % 3 == 0 ? 32'h000000C4 : w % 3 == 1 ? 32'h0000AE26 : 32'hADEF1236;
    end

    config_regs[0] = '{12'h020, 32'h00000100, 32'h0000FFFF, "ERASED_THRESHOLD"};
    config_regs[1] = '{12'h024, 32'h00000003, 32'h00000003, "MS_CONFIG"};
    config_regs[2] = '{12'h028, 32'h00141410, 32'h003F3F3F, "ITER_LIMITS"};
    config_regs[3] = '{12'h02C, 32'h04444444, 32'h0FFFFFFF, "RETRY_ENTRIES"};
    config_regs[4] = '{12'h030, 32'h00000404, 32'h00000F0F, "SOFT_STEPS"};
    config_regs[5] = '{12'h034, 32'h00200409, 32'hFFFF0F0F, "SWEEP_CONFIG"};
    config_regs[6] = '{12'h038, 32'h00000008, 32'h0000000F, "BF_CONFIG"};

    for (int c = 0; c < 10; c++) counter_addr[c] = 12'(12'h040 + 4 * c);
    foreach (counter_event[c]) counter_event[c] = NoEvent;
    counter_event[0].read_events.busy_tag = 1'b1;
    counter_event[1].read_events.bad_opcode = 1'b1;
    counter_event[2].read_events.idle_cancel = 1'b1;
    counter_event[3].read_events.unknown_id = 1'b1;
    counter_event[4].read_events.bad_length = 1'b1;
    counter_event[5].read_events.read_fault = 1'b1;
    counter_event[6].read_events.miscorrection = 1'b1;
    counter_event[7].read_events.timeout = 1'b1;
    counter_event[8] = SentEvent;
    counter_event[9] = LengthEvent;
    irq_event[0] = counter_event[0];
    irq_event[1] = counter_event[1];
    irq_event[2] = counter_event[3];
    irq_event[3] = counter_event[4];
    irq_event[4] = counter_event[5];
    irq_event[5] = counter_event[6];
    irq_event[6] = counter_event[7];
    irq_event[7] = counter_event[9];

    // reset, then an access in the first cycle after it
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    #(SampleDelay);
    if (pready || irq) error("pready or irq high in reset");
    @(negedge clk);
    rst_n  = 1'b1;
    psel   = 1'b1;
    paddr  = 12'h000;
    pwrite = 1'b0;
    #(SampleDelay);
    if (!pready) error("pready low in the first cycle after reset");
    @(negedge clk);
    penable = 1'b1;
    #(SampleDelay);
    if (!pready || prdata !== IdValue) error("first read after reset");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    $display("reset and first access checked");

    // reset values
    expect_read(12'h000, IdValue, "ID");
    expect_read(12'h004, BuildValue, "BUILD");
    expect_read(12'h008, 32'h00000001, "STATUS");
    expect_read(12'h00C, 32'h00000001, "WRITE_STATUS");
    expect_read(12'h010, 32'h0, "IRQ_STATUS");
    expect_read(12'h014, 32'h0, "IRQ_ENABLE");
    foreach (config_regs[r])
    expect_read(config_regs[r].addr, config_regs[r].reset, config_regs[r].name);
    foreach (counter_addr[c]) expect_read(counter_addr[c], 32'h0, "counter");
    if (config_bus.cfg.erased_threshold != 16'h100 || config_bus.cfg.ms_offset != 2'd3 ||
        config_bus.cfg.iter_hard != 6'd16 || config_bus.cfg.iter_soft2 != 6'd20 ||
        config_bus.cfg.iter_soft3 != 6'd20 || config_bus.cfg.retry_entries != {7{4'd4}} ||
        config_bus.cfg.soft2_step != 4'd4 || config_bus.cfg.soft3_step != 4'd4 ||
        config_bus.cfg.sweep_steps != 4'd9 || config_bus.cfg.sweep_step != 4'd4 ||
        config_bus.cfg.sweep_margin != 16'd32 || config_bus.cfg.bf_pass_cap != 4'd8)
      error("configuration outputs differ from the reset values");
    $display("reset values checked");

    // read-only registers ignore writes
    write_reg(12'h000, 32'hFFFFFFFF, 1'b0, "ID");
    write_reg(12'h004, 32'hFFFFFFFF, 1'b0, "BUILD");
    write_reg(12'h00C, 32'hFFFFFFFF, 1'b0, "WRITE_STATUS");
    expect_read(12'h000, IdValue, "ID after write");
    expect_read(12'h004, BuildValue, "BUILD after write");
    expect_read(12'h00C, 32'h00000001, "WRITE_STATUS after write");

    // status follows the context manager
    config_bus.idle = 1'b0;
    config_bus.busy_count = 6'd32;
    expect_read(12'h008, 32'h00002000, "STATUS busy");
    config_bus.busy_count = 6'd7;
    expect_read(12'h008, 32'h00000700, "STATUS busy");
    config_bus.idle = 1'b1;
    config_bus.busy_count = 6'd0;

    // write status follows the encoder
    for (int waiting = 4; waiting >= 0; waiting--) begin
      write_report.idle = 1'b0;
      write_report.waiting = WriteQueueWidth'(waiting);
      expect_read(12'h00C, 32'(waiting) << 8, "WRITE_STATUS busy");
    end
    write_report.idle = 1'b1;
    expect_read(12'h00C, 32'h00000001, "WRITE_STATUS idle");
    write_report.idle = 1'b0;
    write_report.waiting = 3'd2;
    expect_read(12'h008, 32'h00000001, "STATUS while writes are busy");
    config_bus.idle = 1'b0;
    config_bus.busy_count = 6'd5;
    expect_read(12'h00C, 32'h00000200, "WRITE_STATUS while reads are busy");
    config_bus.idle = 1'b1;
    config_bus.busy_count = 6'd0;
    write_report.idle = 1'b1;
    write_report.waiting = '0;

    // read-write fields
    foreach (config_regs[r]) begin
      value = $urandom;
      write_reg(config_regs[r].addr, value, 1'b0, config_regs[r].name);
      expect_read(config_regs[r].addr, value & config_regs[r].mask, config_regs[r].name);
    end
    write_reg(12'h020, 32'h12345, 1'b0, "ERASED_THRESHOLD");
    write_reg(12'h024, 32'h2, 1'b0, "MS_CONFIG");
    write_reg(12'h028, 32'h000A0B0C, 1'b0, "ITER_LIMITS");
    write_reg(12'h02C, 32'h08765432, 1'b0, "RETRY_ENTRIES");
    write_reg(12'h030, 32'hFFFF0A03, 1'b0, "SOFT_STEPS");
    write_reg(12'h034, 32'h1234050B, 1'b0, "SWEEP_CONFIG");
    write_reg(12'h038, 32'hFFFFFFF3, 1'b0, "BF_CONFIG");
    if (config_bus.cfg.erased_threshold != 16'h2345 || config_bus.cfg.ms_offset != 2'd2 ||
        config_bus.cfg.iter_hard != 6'h0C || config_bus.cfg.iter_soft2 != 6'h0B ||
        config_bus.cfg.iter_soft3 != 6'h0A || config_bus.cfg.retry_entries != 28'h8765432 ||
        config_bus.cfg.soft2_step != 4'h3 || config_bus.cfg.soft3_step != 4'hA ||
        config_bus.cfg.sweep_steps != 4'hB || config_bus.cfg.sweep_step != 4'h5 ||
        config_bus.cfg.sweep_margin != 16'h1234 || config_bus.cfg.bf_pass_cap != 4'h3)
      error("configuration outputs do not follow the registers");
    $display("read-write registers checked");

    // idle rule
    config_bus.idle = 1'b0;
    foreach (config_regs[r]) begin
      apb(1'b0, config_regs[r].addr, '0, data, err);
      write_reg(config_regs[r].addr, ~data, 1'b1, {config_regs[r].name, " busy"});
      expect_read(config_regs[r].addr, data, {config_regs[r].name, " after busy write"});
    end
    i = retry_writes;
    write_reg(12'h200, 32'hDEADBEEF, 1'b1, "RETRY_TABLE busy");
    write_reg(12'h400, 32'hDEADBEEF, 1'b1, "LLR_TABLE busy");
    @(negedge clk);
    if (retry_writes != i || llr_writes != 0) error("table written while busy");
    expect_read(12'h200, retry_memory[0], "RETRY_TABLE read while busy");
    write_reg(12'h804, 32'h0, 1'b0, "STATS clear while busy");
    expect_read(12'h804, 32'h0, "STATS after a clear while busy");
    write_reg(12'h014, 32'h1, 1'b0, "IRQ_ENABLE while busy");
    write_reg(12'h014, 32'h0, 1'b0, "IRQ_ENABLE while busy");
    config_bus.idle = 1'b1;
    $display("idle rule checked");

    // tables and statistics, two wait states on reads
    expect_read(12'h200 + 4 * 9, retry_memory[9], "RETRY_TABLE reset entry");
    if (last_waits != 2) error($sformatf("table read took %0d wait states", last_waits));
    for (int n = 0; n < 16; n++) begin
      int word;
      word = n == 0 ? 0 : n == 1 ? 127 : $urandom_range(0, 127);
      i = stats_reads;
      expect_read(12'h800 + 12'(4 * word), stats_memory[word], "STATS word");
      if (last_waits != 2) error($sformatf("statistics read took %0d wait states", last_waits));
      if (stats_reads != i + 1) error("statistics read strobed other than once");
      write_reg(12'h800 + 12'(4 * word), $urandom, 1'b0, "STATS clear");
      expect_read(12'h800 + 12'(4 * word), 32'h0, "STATS word after clear");
    end
    expect_read(12'h69C, 32'hADEF1236, "LLR_TABLE last word");
    for (int n = 0; n < 20; n++) begin
      int word;
      bit llr;
      llr   = $urandom_range(0, 1);
      word  = llr ? $urandom_range(0, 167) : $urandom_range(0, 55);
      value = $urandom;
      write_reg(12'(llr ? 12'h400 : 12'h200) + 12'(4 * word), value, 1'b0, "table");
      expect_read(12'(llr ? 12'h400 : 12'h200) + 12'(4 * word), value, "table readback");
      if ((llr ? llr_memory[word] : retry_memory[word]) != value)
        error("table word not written at its address");
    end
    expect_read(12'h008, 32'h00000001, "STATUS");
    if (last_waits != 0) error("register read took a wait state");
    $display("tables checked");

    // unmapped addresses
    foreach (unmapped[a]) begin
      apb(1'b0, unmapped[a], '0, data, err);
      if (!err || data != 0) error($sformatf("unmapped read at %03x", unmapped[a]));
      apb(1'b1, unmapped[a], 32'hFFFFFFFF, data, err);
      if (!err) error($sformatf("unmapped write at %03x", unmapped[a]));
    end
    expect_read(12'h003, IdValue, "ID with low address bits");
    $display("unmapped addresses checked");

    // counters
    foreach (counter_addr[c]) begin
      int count;
      count = $urandom_range(1, 12);
      repeat (count) pulse_event(counter_event[c]);
      expect_read(counter_addr[c], count, "counter");
      write_reg(counter_addr[c], 32'h0, 1'b0, "counter clear");
      expect_read(counter_addr[c], 0, "counter after clear");
      pulse_event(counter_event[c]);
      event_in_access = counter_event[c];
      write_reg(counter_addr[c], 32'h0, 1'b0, "counter clear with event");
      event_in_access = NoEvent;
      expect_read(counter_addr[c], 1, "counter cleared with an event");
      write_reg(counter_addr[c], 32'h0, 1'b0, "counter clear");
    end
    pulse_event(ReadEvents | SentEvent);
    pulse_event(ReadEvents | LengthEvent);
    foreach (counter_addr[c])
    expect_read(counter_addr[c], c < 8 ? 2 : 1, "counter of combined events");

    // The counters are preset near the top, because 2^32 events take too long.
    // The checker's own count model is off over the edge that sees the preset.
    foreach (counter_addr[c]) begin
      @(negedge clk);
      $assertoff;
      dut.counter[c] = 32'hFFFFFFFE;
      @(negedge clk);
      $asserton;
      pulse_event(counter_event[c]);
      expect_read(counter_addr[c], 32'hFFFFFFFF, "counter at the top");
      pulse_event(counter_event[c]);
      expect_read(counter_addr[c], 32'h0, "counter after its wrap");
      pulse_event(counter_event[c]);
      expect_read(counter_addr[c], 32'h1, "counter after its wrap");
    end
    foreach (counter_addr[c]) write_reg(counter_addr[c], 32'h0, 1'b0, "counter clear");

    // The encoder pulses a cycle after the program packet's last beat, so a write
    // counter must be readable in the cycle after the pulse to meet the two cycles.
    for (int c = 8; c < 10; c++) begin
      @(negedge clk);
      drive(counter_event[c]);
      psel   = 1'b1;
      paddr  = counter_addr[c];
      pwrite = 1'b0;
      @(negedge clk);
      drive(NoEvent);
      penable = 1'b1;
      #(SampleDelay);
      if (!pready || prdata !== 32'h1)
        error($sformatf("counter %03x read %08x after one cycle", counter_addr[c], prdata));
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
    end
    $display("counters checked");

    // interrupt
    write_reg(12'h010, 32'hFF, 1'b0, "IRQ_STATUS clear");
    expect_read(12'h010, 0, "IRQ_STATUS cleared");
    foreach (irq_event[b]) begin
      pulse_event(irq_event[b]);
      @(negedge clk);
      if (irq) error("irq high with the event disabled");
      expect_read(12'h010, 32'(1) << b, "IRQ_STATUS event");
      write_reg(12'h014, 32'(1) << b, 1'b0, "IRQ_ENABLE");
      #(SampleDelay);
      if (!irq) error($sformatf("irq low with event %0d enabled", b));
      event_in_access = irq_event[b];
      write_reg(12'h010, 32'(1) << b, 1'b0, "IRQ_STATUS clear with event");
      event_in_access = NoEvent;
      expect_read(12'h010, 32'(1) << b, "IRQ_STATUS event wins");
      write_reg(12'h010, 32'(1) << b, 1'b0, "IRQ_STATUS clear");
      #(SampleDelay);
      if (irq) error("irq high after its clear");
      expect_read(12'h010, 0, "IRQ_STATUS after clear");
      write_reg(12'h014, 0, 1'b0, "IRQ_ENABLE");
    end
    pulse_event(counter_event[2]);
    expect_read(12'h010, 0, "idle cancel raises no interrupt");
    pulse_event(SentEvent);
    expect_read(12'h010, 0, "a sent write raises no interrupt");

    // write length event: irq in the cycle after the pulse, then bits 7:0 together
    write_reg(12'h014, 32'hFF, 1'b0, "IRQ_ENABLE");
    expect_read(12'h014, 32'hFF, "IRQ_ENABLE all");
    @(negedge clk);
    drive(LengthEvent);
    @(negedge clk);
    drive(NoEvent);
    #(SampleDelay);
    if (!irq) error("irq low in the cycle after a write length error");
    expect_read(12'h010, 32'h80, "IRQ_STATUS after a write length error");
    pulse_event(ReadEvents | LengthEvent);
    expect_read(12'h010, 32'hFF, "IRQ_STATUS of combined events");
    write_reg(12'h014, 32'h7F, 1'b0, "IRQ_ENABLE");
    write_reg(12'h010, 32'h7F, 1'b0, "IRQ_STATUS clear of the read events");
    #(SampleDelay);
    if (irq) error("irq high with only a disabled event pending");
    expect_read(12'h010, 32'h80, "IRQ_STATUS keeps bit 7");
    write_reg(12'h010, 32'hFFFFFF80, 1'b0, "IRQ_STATUS clear of bit 7");
    expect_read(12'h010, 0, "IRQ_STATUS after clear");
    write_reg(12'h014, 32'h0, 1'b0, "IRQ_ENABLE");
    $display("interrupt checked");

    // reset in mid-traffic
    write_reg(12'h020, 32'h55, 1'b0, "ERASED_THRESHOLD");
    write_reg(12'h014, 32'hFF, 1'b0, "IRQ_ENABLE");
    pulse_event(ReadEvents | LengthEvent);
    pulse_event(SentEvent);
    @(negedge clk);
    psel   = 1'b1;
    paddr  = 12'h020;
    pwrite = 1'b1;
    pwdata = 32'h77;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    #(SampleDelay);
    if (pready || irq) error("pready or irq high in reset");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    rst_n = 1'b1;
    expect_read(12'h020, 32'h100, "ERASED_THRESHOLD after reset");
    expect_read(12'h010, 0, "IRQ_STATUS after reset");
    expect_read(12'h014, 0, "IRQ_ENABLE after reset");
    foreach (counter_addr[c]) expect_read(counter_addr[c], 0, "counter after reset");
    if (irq) error("irq high after reset");
    $display("reset in mid-traffic checked");

    if (errors == 0) $display("regs_unit: PASS");
    else $display("regs_unit: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
