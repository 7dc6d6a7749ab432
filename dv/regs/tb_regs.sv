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
  logic [12:0] paddr;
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
  tvn_rbd_regs_if rbd_bus ();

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
      .write_report(write_report),
      .rbd(rbd_bus)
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

  // Rebuild unit model: descriptor words behind a registered read port, member counts, write
  // counts and page bits as the interface specification states them. Read data carries
  // noise above bit 28 and outside a read strobe, which the register block must not show.
  logic [28:0] member_memory[512];
  logic [5:0] member_count_model[16];
  logic [23:0] write_count_model[16];
  logic [4:0] page_bits_model;
  int member_reads;
  int member_writes;
  int count_writes;
  int page_bits_writes;
  longint cycle_count;
  longint last_rbd_strobe;

  always @(posedge clk) cycle_count <= cycle_count + 1;

  always @(posedge clk) begin
    rbd_bus.member_rdata <= 32'hBAD0BAD0;
    if (rbd_bus.member_read) begin
      rbd_bus.member_rdata <= {3'b101, member_memory[rbd_bus.member_addr]};
      member_reads <= member_reads + 1;
    end
    if (!rst_n) begin
      for (int d = 0; d < 16; d++) begin
        member_count_model[d] <= '0;
        write_count_model[d]  <= '0;
      end
      page_bits_model <= '0;
    end else begin
      if (rbd_bus.member_write) begin
        member_memory[rbd_bus.member_addr] <= rbd_bus.wdata[28:0];
        write_count_model[rbd_bus.member_addr[8:5]] <=
            write_count_model[rbd_bus.member_addr[8:5]] + 1;
        member_writes <= member_writes + 1;
      end
      if (rbd_bus.count_write) begin
        member_count_model[rbd_bus.count_index] <= rbd_bus.wdata[5:0];
        write_count_model[rbd_bus.count_index] <= write_count_model[rbd_bus.count_index] + 1;
        count_writes <= count_writes + 1;
      end
      if (rbd_bus.page_bits_write) begin
        page_bits_model <= rbd_bus.wdata[4:0];
        for (int d = 0; d < 16; d++) write_count_model[d] <= write_count_model[d] + 1;
        page_bits_writes <= page_bits_writes + 1;
      end
    end
    if (rbd_bus.member_write || rbd_bus.count_write || rbd_bus.page_bits_write) begin
      last_rbd_strobe <= cycle_count;
    end
  end

  always_comb begin
    for (int d = 0; d < 16; d++) begin
      rbd_bus.member_count[d] = member_count_model[d];
      rbd_bus.write_count[d]  = write_count_model[d];
    end
    rbd_bus.page_bits = page_bits_model;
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
  longint last_access_cycle;
  stimulus_t event_in_access;

  task automatic apb(input bit write, input logic [12:0] addr, input logic [31:0] data,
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
    err = pslverr;
    last_access_cycle = cycle_count;
    @(negedge clk);
    drive(NoEvent);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    if ($urandom_range(0, 2) == 0) repeat ($urandom_range(1, 3)) @(negedge clk);
  endtask

  task automatic expect_read(logic [12:0] addr, logic [31:0] value, string name);
    logic [31:0] data;
    bit err;
    apb(1'b0, addr, '0, data, err);
    if (err) error($sformatf("%s read at %04x gave PSLVERR", name, addr));
    if (data !== value) error($sformatf("%s read %08x, expected %08x", name, data, value));
  endtask

  task automatic write_reg(logic [12:0] addr, logic [31:0] value, bit expect_error, string name);
    logic [31:0] data;
    bit err;
    apb(1'b1, addr, value, data, err);
    if (err != expect_error) error($sformatf("%s write at %04x PSLVERR %0d", name, addr, err));
  endtask

  task automatic pulse_event(stimulus_t value);
    @(negedge clk);
    drive(value);
    @(negedge clk);
    drive(NoEvent);
  endtask

  // descriptor state that the accepted writes leave, as the interface specification gives it
  logic [28:0] member_expected[512];
  logic [5:0] count_expected[16];
  logic [23:0] write_count_expected[16];
  logic [4:0] page_bits_expected;

  function automatic logic [12:0] members_addr(int d);
    return 13'(13'h0C0 + 4 * d);
  endfunction

  function automatic logic [12:0] member_addr(int d, int m);
    return 13'(13'h1000 + 13'h80 * d + 4 * m);
  endfunction

  task automatic expect_members(int d, string name);
    expect_read(members_addr(d), {write_count_expected[d], 2'b00, count_expected[d]}, name);
  endtask

  task automatic expect_member(int d, int m, string name);
    int reads_before = member_reads;
    expect_read(member_addr(d, m), 32'(member_expected[32*d+m]), name);
    if (last_waits != 2) error($sformatf("%s read took %0d wait states", name, last_waits));
    if (member_reads != reads_before + 1) error($sformatf("%s read strobed other than once", name));
  endtask

  // a write toward the rebuild unit: one strobe in the cycle after its access, or none
  task automatic rebuild_write(logic [12:0] addr, logic [31:0] value, bit expect_error,
                               string name);
    int strobes_before = member_writes + count_writes + page_bits_writes;
    write_reg(addr, value, expect_error, name);
    @(negedge clk);
    if (expect_error && member_writes + count_writes + page_bits_writes != strobes_before)
      error($sformatf("refused %s write reached the rebuild unit", name));
    if (!expect_error && (member_writes + count_writes + page_bits_writes != strobes_before + 1 ||
                          last_rbd_strobe != last_access_cycle + 1))
      error($sformatf("%s write did not strobe the rebuild unit once after its access", name));
  endtask

  task automatic write_page_bits(logic [31:0] value, bit expect_error);
    rebuild_write(13'h06C, value, expect_error, "REBUILD_PAGE_BITS");
    if (!expect_error) begin
      page_bits_expected = value[4:0];
      for (int d = 0; d < 16; d++) write_count_expected[d]++;
    end
  endtask

  task automatic write_members(int d, logic [31:0] value, bit expect_error);
    rebuild_write(members_addr(d), value, expect_error, "STRIPE_MEMBERS");
    if (!expect_error) begin
      count_expected[d] = value[5:0];
      write_count_expected[d]++;
    end
  endtask

  task automatic write_member(int d, int m, logic [31:0] value, bit expect_error);
    rebuild_write(member_addr(d, m), value, expect_error, "STRIPE_MEMBER");
    if (!expect_error) begin
      member_expected[32*d+m] = value[28:0];
      write_count_expected[d]++;
    end
    if (member_memory[32*d+m] !== member_expected[32*d+m])
      error($sformatf(
            "descriptor word (%0d, %0d) holds %07x, expected %07x",
            d,
            m,
            member_memory[32*d+m],
            member_expected[32*d+m]
            ));
  endtask

  task automatic rebuild_registers();
    int i;

    // counts start anywhere, so that every bit of the write-count field is seen
    @(negedge clk);
    for (int d = 0; d < 16; d++) begin
      write_count_model[d] = 24'($urandom);
      write_count_expected[d] = write_count_model[d];
      count_expected[d] = member_count_model[d];
    end
    page_bits_expected = page_bits_model;
    foreach (member_expected[w]) member_expected[w] = member_memory[w];

    // page bits, writable while requests are busy
    config_bus.idle = 1'b0;
    write_page_bits(32'hFFFFFFF7, 1'b0);
    expect_read(13'h06C, 32'(page_bits_expected), "REBUILD_PAGE_BITS");
    write_page_bits(32'h00000018, 1'b0);
    expect_read(13'h06C, 32'h18, "REBUILD_PAGE_BITS");
    for (int d = 0; d < 16; d++) expect_members(d, "STRIPE_MEMBERS after page bits");
    config_bus.idle = 1'b1;

    // slots in use
    for (int b = 0; b < 4; b++) begin
      rbd_bus.slot_busy = 2'(b);
      expect_read(13'h070, 32'(b), "REBUILD_STATUS");
      i = member_writes + count_writes + page_bits_writes;
      write_reg(13'h070, 32'hFFFFFFFF, 1'b0, "REBUILD_STATUS");
      @(negedge clk);
      if (member_writes + count_writes + page_bits_writes != i)
        error("REBUILD_STATUS write strobed the rebuild unit");
      expect_read(13'h070, 32'(b), "REBUILD_STATUS after a write");
      if (b != 0) write_page_bits(32'h3, 1'b1);
    end
    rbd_bus.slot_busy = '0;
    expect_read(13'h06C, 32'h18, "REBUILD_PAGE_BITS after refused writes");

    // member counts
    for (int d = 0; d < 16; d++) write_members(d, $urandom, 1'b0);
    config_bus.idle = 1'b0;
    write_members(5, 32'h00000020, 1'b0);
    config_bus.idle = 1'b1;
    for (int d = 0; d < 16; d++) expect_members(d, "STRIPE_MEMBERS");

    // member words, with reads after writes and reads of words never written
    write_member(0, 0, $urandom, 1'b0);
    write_member(15, 31, $urandom, 1'b0);
    expect_member(0, 0, "STRIPE_MEMBER");
    expect_member(15, 31, "STRIPE_MEMBER");
    for (int n = 0; n < 64; n++) begin
      int d = $urandom_range(0, 15);
      int m = $urandom_range(0, 31);
      if ($urandom_range(0, 1)) write_member(d, m, $urandom, 1'b0);
      expect_member(d, m, "STRIPE_MEMBER");
      d = $urandom_range(0, 15);
      expect_members(d, "STRIPE_MEMBERS after member writes");
    end

    // descriptors held by a slot refuse writes and still read
    for (int n = 0; n < 6; n++) begin
      rbd_bus.stripe_busy = 16'($urandom);
      rbd_bus.slot_busy   = 2'($urandom_range(1, 3));
      for (int d = 0; d < 16; d++) begin
        int m = $urandom_range(0, 31);
        write_members(d, $urandom, rbd_bus.stripe_busy[d]);
        write_member(d, m, $urandom, rbd_bus.stripe_busy[d]);
        expect_member(d, m, "STRIPE_MEMBER while held");
        expect_members(d, "STRIPE_MEMBERS while held");
      end
      write_page_bits($urandom, 1'b1);
    end
    rbd_bus.stripe_busy = '0;
    rbd_bus.slot_busy   = '0;
    expect_read(13'h06C, 32'h18, "REBUILD_PAGE_BITS after held slots");
    $display("rebuild registers checked, %0d member reads, %0d member writes, %0d count writes",
             member_reads, member_writes, count_writes);
  endtask

  typedef struct {
    logic [12:0] addr;
    logic [31:0] reset;
    logic [31:0] mask;
    string name;
  } config_reg_t;

  localparam logic [12:0] unmapped[18] = '{
      13'h018,
      13'h01C,
      13'h03C,
      13'h088,
      13'h0BC,
      13'h100,
      13'h1FC,
      13'h2E0,
      13'h3FC,
      13'h6A0,
      13'h7FC,
      13'hA00,
      13'hFFC,
      13'h1800,
      13'h1804,
      13'h1A00,
      13'h1F80,
      13'h1FFC
  };

  config_reg_t config_regs[8];
  logic [12:0] counter_addr[15];
  stimulus_t counter_event[15];
  stimulus_t irq_event[10];

  initial begin
    logic [31:0] data;
    bit err;
    logic [31:0] value;
    int i;

    errors = 0;
    retry_writes = 0;
    llr_writes = 0;
    stats_reads = 0;
    member_reads = 0;
    member_writes = 0;
    count_writes = 0;
    page_bits_writes = 0;
    cycle_count = 0;
    last_rbd_strobe = -1;
    rbd_bus.stripe_busy = '0;
    rbd_bus.slot_busy = '0;
    foreach (member_memory[w]) member_memory[w] = 29'($urandom);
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

    config_regs[0] = '{13'h020, 32'h00000100, 32'h0000FFFF, "ERASED_THRESHOLD"};
    config_regs[1] = '{13'h024, 32'h00000003, 32'h00000003, "MS_CONFIG"};
    config_regs[2] = '{13'h028, 32'h00141410, 32'h003F3F3F, "ITER_LIMITS"};
    config_regs[3] = '{13'h02C, 32'h04444444, 32'h0FFFFFFF, "RETRY_ENTRIES"};
    config_regs[4] = '{13'h030, 32'h00000404, 32'h00000F0F, "SOFT_STEPS"};
    config_regs[5] = '{13'h034, 32'h00200409, 32'hFFFF0F0F, "SWEEP_CONFIG"};
    config_regs[6] = '{13'h038, 32'h00000008, 32'h0000000F, "BF_CONFIG"};
    config_regs[7] = '{13'h068, 32'h00000400, 32'h00000F01, "REBUILD_CONFIG"};

    for (int c = 0; c < 10; c++) counter_addr[c] = 13'(13'h040 + 4 * c);
    for (int c = 10; c < 15; c++) counter_addr[c] = 13'(13'h074 + 4 * (c - 10));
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
    counter_event[10].read_events.rebuild_start = 1'b1;
    counter_event[11].read_events.rebuild_done = 1'b1;
    counter_event[12].read_events.rebuild_fail = 1'b1;
    counter_event[13].read_events.stripe_mismatch = 1'b1;
    counter_event[14].read_events.rebuild_crc = 1'b1;
    irq_event[0] = counter_event[0];
    irq_event[1] = counter_event[1];
    irq_event[2] = counter_event[3];
    irq_event[3] = counter_event[4];
    irq_event[4] = counter_event[5];
    irq_event[5] = counter_event[6];
    irq_event[6] = counter_event[7];
    irq_event[7] = counter_event[9];
    irq_event[8] = counter_event[13];
    irq_event[9] = counter_event[14];

    // reset, then an access in the first cycle after it
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    #(SampleDelay);
    if (pready || irq) error("pready or irq high in reset");
    @(negedge clk);
    rst_n  = 1'b1;
    psel   = 1'b1;
    paddr  = 13'h000;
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
    expect_read(13'h000, IdValue, "ID");
    expect_read(13'h004, BuildValue, "BUILD");
    expect_read(13'h008, 32'h00000001, "STATUS");
    expect_read(13'h00C, 32'h00000001, "WRITE_STATUS");
    expect_read(13'h010, 32'h0, "IRQ_STATUS");
    expect_read(13'h014, 32'h0, "IRQ_ENABLE");
    foreach (config_regs[r])
    expect_read(config_regs[r].addr, config_regs[r].reset, config_regs[r].name);
    foreach (counter_addr[c]) expect_read(counter_addr[c], 32'h0, "counter");
    if (config_bus.cfg.erased_threshold != 16'h100 || config_bus.cfg.ms_offset != 2'd3 ||
        config_bus.cfg.iter_hard != 6'd16 || config_bus.cfg.iter_soft2 != 6'd20 ||
        config_bus.cfg.iter_soft3 != 6'd20 || config_bus.cfg.retry_entries != {7{4'd4}} ||
        config_bus.cfg.soft2_step != 4'd4 || config_bus.cfg.soft3_step != 4'd4 ||
        config_bus.cfg.sweep_steps != 4'd9 || config_bus.cfg.sweep_step != 4'd4 ||
        config_bus.cfg.sweep_margin != 16'd32 || config_bus.cfg.bf_pass_cap != 4'd8 ||
        config_bus.cfg.rebuild_enable != 1'b0 || config_bus.cfg.peer_retries != 4'd4)
      error("configuration outputs differ from the reset values");
    expect_read(13'h06C, 32'h0, "REBUILD_PAGE_BITS");
    expect_read(13'h070, 32'h0, "REBUILD_STATUS");
    for (int d = 0; d < 16; d++) expect_read(13'(13'h0C0 + 4 * d), 32'h0, "STRIPE_MEMBERS");
    $display("reset values checked");

    // read-only registers ignore writes
    write_reg(13'h000, 32'hFFFFFFFF, 1'b0, "ID");
    write_reg(13'h004, 32'hFFFFFFFF, 1'b0, "BUILD");
    write_reg(13'h00C, 32'hFFFFFFFF, 1'b0, "WRITE_STATUS");
    expect_read(13'h000, IdValue, "ID after write");
    expect_read(13'h004, BuildValue, "BUILD after write");
    expect_read(13'h00C, 32'h00000001, "WRITE_STATUS after write");

    // status follows the context manager
    config_bus.idle = 1'b0;
    config_bus.busy_count = 6'd32;
    expect_read(13'h008, 32'h00002000, "STATUS busy");
    config_bus.busy_count = 6'd7;
    expect_read(13'h008, 32'h00000700, "STATUS busy");
    config_bus.idle = 1'b1;
    config_bus.busy_count = 6'd0;

    // write status follows the encoder
    for (int waiting = 4; waiting >= 0; waiting--) begin
      write_report.idle = 1'b0;
      write_report.waiting = WriteQueueWidth'(waiting);
      expect_read(13'h00C, 32'(waiting) << 8, "WRITE_STATUS busy");
    end
    write_report.idle = 1'b1;
    expect_read(13'h00C, 32'h00000001, "WRITE_STATUS idle");
    write_report.idle = 1'b0;
    write_report.waiting = 3'd2;
    expect_read(13'h008, 32'h00000001, "STATUS while writes are busy");
    config_bus.idle = 1'b0;
    config_bus.busy_count = 6'd5;
    expect_read(13'h00C, 32'h00000200, "WRITE_STATUS while reads are busy");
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
    write_reg(13'h020, 32'h12345, 1'b0, "ERASED_THRESHOLD");
    write_reg(13'h024, 32'h2, 1'b0, "MS_CONFIG");
    write_reg(13'h028, 32'h000A0B0C, 1'b0, "ITER_LIMITS");
    write_reg(13'h02C, 32'h08765432, 1'b0, "RETRY_ENTRIES");
    write_reg(13'h030, 32'hFFFF0A03, 1'b0, "SOFT_STEPS");
    write_reg(13'h034, 32'h1234050B, 1'b0, "SWEEP_CONFIG");
    write_reg(13'h038, 32'hFFFFFFF3, 1'b0, "BF_CONFIG");
    write_reg(13'h068, 32'hFFFFF9FE, 1'b0, "REBUILD_CONFIG");
    if (config_bus.cfg.rebuild_enable != 1'b0 || config_bus.cfg.peer_retries != 4'h9)
      error("rebuild configuration does not follow REBUILD_CONFIG");
    write_reg(13'h068, 32'h00000301, 1'b0, "REBUILD_CONFIG");
    if (config_bus.cfg.rebuild_enable != 1'b1 || config_bus.cfg.peer_retries != 4'h3)
      error("rebuild configuration does not follow REBUILD_CONFIG");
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
    write_reg(13'h200, 32'hDEADBEEF, 1'b1, "RETRY_TABLE busy");
    write_reg(13'h400, 32'hDEADBEEF, 1'b1, "LLR_TABLE busy");
    @(negedge clk);
    if (retry_writes != i || llr_writes != 0) error("table written while busy");
    expect_read(13'h200, retry_memory[0], "RETRY_TABLE read while busy");
    write_reg(13'h804, 32'h0, 1'b0, "STATS clear while busy");
    expect_read(13'h804, 32'h0, "STATS after a clear while busy");
    write_reg(13'h014, 32'h1, 1'b0, "IRQ_ENABLE while busy");
    write_reg(13'h014, 32'h0, 1'b0, "IRQ_ENABLE while busy");
    config_bus.idle = 1'b1;
    $display("idle rule checked");

    // tables and statistics, two wait states on reads
    expect_read(13'h200 + 4 * 9, retry_memory[9], "RETRY_TABLE reset entry");
    if (last_waits != 2) error($sformatf("table read took %0d wait states", last_waits));
    for (int n = 0; n < 16; n++) begin
      int word;
      word = n == 0 ? 0 : n == 1 ? 127 : $urandom_range(0, 127);
      i = stats_reads;
      expect_read(13'h800 + 13'(4 * word), stats_memory[word], "STATS word");
      if (last_waits != 2) error($sformatf("statistics read took %0d wait states", last_waits));
      if (stats_reads != i + 1) error("statistics read strobed other than once");
      write_reg(13'h800 + 13'(4 * word), $urandom, 1'b0, "STATS clear");
      expect_read(13'h800 + 13'(4 * word), 32'h0, "STATS word after clear");
    end
    expect_read(13'h69C, 32'hADEF1236, "LLR_TABLE last word");
    for (int n = 0; n < 20; n++) begin
      int word;
      bit llr;
      llr   = $urandom_range(0, 1);
      word  = llr ? $urandom_range(0, 167) : $urandom_range(0, 55);
      value = $urandom;
      write_reg(13'(llr ? 13'h400 : 13'h200) + 13'(4 * word), value, 1'b0, "table");
      expect_read(13'(llr ? 13'h400 : 13'h200) + 13'(4 * word), value, "table readback");
      if ((llr ? llr_memory[word] : retry_memory[word]) != value)
        error("table word not written at its address");
    end
    expect_read(13'h008, 32'h00000001, "STATUS");
    if (last_waits != 0) error("register read took a wait state");
    $display("tables checked");

    rebuild_registers();

    // unmapped addresses
    foreach (unmapped[a]) begin
      apb(1'b0, unmapped[a], '0, data, err);
      if (!err || data != 0) error($sformatf("unmapped read at %04x", unmapped[a]));
      apb(1'b1, unmapped[a], 32'hFFFFFFFF, data, err);
      if (!err) error($sformatf("unmapped write at %04x", unmapped[a]));
    end
    expect_read(13'h003, IdValue, "ID with low address bits");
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
    expect_read(counter_addr[c], c == 8 || c == 9 ? 1 : 2, "counter of combined events");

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
        error($sformatf("counter %04x read %08x after one cycle", counter_addr[c], prdata));
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
    end
    $display("counters checked");

    // interrupt
    write_reg(13'h010, 32'h3FF, 1'b0, "IRQ_STATUS clear");
    expect_read(13'h010, 0, "IRQ_STATUS cleared");
    foreach (irq_event[b]) begin
      pulse_event(irq_event[b]);
      @(negedge clk);
      if (irq) error("irq high with the event disabled");
      expect_read(13'h010, 32'(1) << b, "IRQ_STATUS event");
      write_reg(13'h014, 32'(1) << b, 1'b0, "IRQ_ENABLE");
      #(SampleDelay);
      if (!irq) error($sformatf("irq low with event %0d enabled", b));
      event_in_access = irq_event[b];
      write_reg(13'h010, 32'(1) << b, 1'b0, "IRQ_STATUS clear with event");
      event_in_access = NoEvent;
      expect_read(13'h010, 32'(1) << b, "IRQ_STATUS event wins");
      write_reg(13'h010, 32'(1) << b, 1'b0, "IRQ_STATUS clear");
      #(SampleDelay);
      if (irq) error("irq high after its clear");
      expect_read(13'h010, 0, "IRQ_STATUS after clear");
      write_reg(13'h014, 0, 1'b0, "IRQ_ENABLE");
    end
    pulse_event(counter_event[2]);
    expect_read(13'h010, 0, "idle cancel raises no interrupt");
    pulse_event(SentEvent);
    expect_read(13'h010, 0, "a sent write raises no interrupt");
    for (int c = 10; c < 13; c++) begin
      pulse_event(counter_event[c]);
      expect_read(13'h010, 0, "a rebuild start, done or failure raises no interrupt");
    end

    // write length event: irq in the cycle after the pulse, then bits 9:0 together
    write_reg(13'h014, 32'hFFFFFFFF, 1'b0, "IRQ_ENABLE");
    expect_read(13'h014, 32'h3FF, "IRQ_ENABLE all");
    @(negedge clk);
    drive(LengthEvent);
    @(negedge clk);
    drive(NoEvent);
    #(SampleDelay);
    if (!irq) error("irq low in the cycle after a write length error");
    expect_read(13'h010, 32'h80, "IRQ_STATUS after a write length error");
    pulse_event(ReadEvents | LengthEvent);
    expect_read(13'h010, 32'h3FF, "IRQ_STATUS of combined events");
    write_reg(13'h014, 32'h37F, 1'b0, "IRQ_ENABLE");
    write_reg(13'h010, 32'h37F, 1'b0, "IRQ_STATUS clear of the read and rebuild events");
    #(SampleDelay);
    if (irq) error("irq high with only a disabled event pending");
    expect_read(13'h010, 32'h80, "IRQ_STATUS keeps bit 7");
    write_reg(13'h010, 32'hFFFFFF80, 1'b0, "IRQ_STATUS clear of bit 7");
    expect_read(13'h010, 0, "IRQ_STATUS after clear");
    write_reg(13'h014, 32'h0, 1'b0, "IRQ_ENABLE");
    $display("interrupt checked");

    // reset in mid-traffic
    write_reg(13'h020, 32'h55, 1'b0, "ERASED_THRESHOLD");
    write_reg(13'h014, 32'h3FF, 1'b0, "IRQ_ENABLE");
    write_reg(13'h068, 32'h00000701, 1'b0, "REBUILD_CONFIG");
    pulse_event(ReadEvents | LengthEvent);
    pulse_event(SentEvent);
    @(negedge clk);
    psel   = 1'b1;
    paddr  = 13'h020;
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
    expect_read(13'h020, 32'h100, "ERASED_THRESHOLD after reset");
    expect_read(13'h068, 32'h400, "REBUILD_CONFIG after reset");
    expect_read(13'h010, 0, "IRQ_STATUS after reset");
    expect_read(13'h014, 0, "IRQ_ENABLE after reset");
    foreach (counter_addr[c]) expect_read(counter_addr[c], 0, "counter after reset");
    if (irq) error("irq high after reset");
    $display("reset in mid-traffic checked");

    if (errors == 0) $display("regs_unit: PASS");
    else $display("regs_unit: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
