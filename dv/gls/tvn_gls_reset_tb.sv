`timescale 1ns / 1ps

module tvn_gls_reset_tb;

  localparam int unsigned Z = 64;
  localparam real HalfPeriod = 2.0;
  // outputs are checked this long before the rising edge, once the zero-delay gates have settled
  localparam real CheckLead = 0.5;
  localparam int ApbWaitLimit = 16;

  // register offsets and reset values of the interface specification
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegBuild = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegIrqStatus = 12'h010;
  localparam logic [31:0] IdValue = 32'h54564E01;
  localparam logic [31:0] BuildValue = {16'(Z), 16'h0007};
  localparam logic [31:0] StatusValue = 32'h1;
  localparam logic [31:0] IrqStatusValue = 32'h0;

  logic clk;
  logic rst_n;
  logic cmd_tvalid;
  logic cmd_tready;
  logic [127:0] cmd_tdata;
  logic fcmd_valid;
  logic fcmd_ready;
  logic [4:0] fcmd_read_id;
  logic [4:0] fcmd_die;
  logic [23:0] fcmd_page_addr;
  logic [1:0] fcmd_cw_index;
  logic [2:0] fcmd_page_type;
  logic [119:0] fcmd_offsets;
  logic fdata_tvalid;
  logic fdata_tready;
  logic [127:0] fdata_tdata;
  logic [4:0] fdata_tid;
  logic fdata_tlast;
  logic fdata_tuser;
  logic out_tvalid;
  logic out_tready;
  logic [127:0] out_tdata;
  logic [4:0] out_tid;
  logic out_tlast;
  logic cpl_tvalid;
  logic cpl_tready;
  logic [63:0] cpl_tdata;
  logic wr_tvalid;
  logic wr_tready;
  logic [127:0] wr_tdata;
  logic wr_tlast;
  logic prog_tvalid;
  logic prog_tready;
  logic [127:0] prog_tdata;
  logic prog_tlast;
  logic [1:0] prog_tuser;
  logic wcpl_tvalid;
  logic wcpl_tready;
  logic [15:0] wcpl_tdata;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  int reset_cycles;
  int idle_cycles;
  int errors;
  int checked_cycles;
  int unknown_control_cycles;
  int payload_unknown_cycles;
  int tlast_unknown_cycles;
  int pslverr_unknown_cycles;
  bit in_reset;
  bit past_first_edge;

  tvn_top #(
      .Z(Z)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_tvalid(cmd_tvalid),
      .cmd_tready(cmd_tready),
      .cmd_tdata(cmd_tdata),
      .fcmd_valid(fcmd_valid),
      .fcmd_ready(fcmd_ready),
      .fcmd_read_id(fcmd_read_id),
      .fcmd_die(fcmd_die),
      .fcmd_page_addr(fcmd_page_addr),
      .fcmd_cw_index(fcmd_cw_index),
      .fcmd_page_type(fcmd_page_type),
      .fcmd_offsets(fcmd_offsets),
      .fdata_tvalid(fdata_tvalid),
      .fdata_tready(fdata_tready),
      .fdata_tdata(fdata_tdata),
      .fdata_tid(fdata_tid),
      .fdata_tlast(fdata_tlast),
      .fdata_tuser(fdata_tuser),
      .out_tvalid(out_tvalid),
      .out_tready(out_tready),
      .out_tdata(out_tdata),
      .out_tid(out_tid),
      .out_tlast(out_tlast),
      .cpl_tvalid(cpl_tvalid),
      .cpl_tready(cpl_tready),
      .cpl_tdata(cpl_tdata),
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
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq)
  );

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  task automatic error(input string message);
    errors++;
    if (errors <= 20) $display("gls reset: ERROR at %0t: %s", $realtime, message);
  endtask

  // the valid, ready and interrupt outputs in every cycle, a sideband only where its valid or
  // the APB access phase qualifies it
  task automatic check_controls();
    logic [9:0] controls;
    controls = {
      cmd_tready, fcmd_valid, fdata_tready, out_tvalid, cpl_tvalid, wr_tready, prog_tvalid, wcpl_tvalid, pready, irq
    };
    if (in_reset) begin
      if (past_first_edge && controls !== '0)
        error($sformatf("a ready, valid or irq is not low during reset (%b)", controls));
      return;
    end
    checked_cycles++;
    if ($isunknown(controls)) unknown_control_cycles++;
    if ($isunknown(controls))
      error($sformatf(
            "control output unknown: cmd_tready %b fcmd_valid %b fdata_tready %b out_tvalid %b cpl_tvalid %b wr_tready %b prog_tvalid %b wcpl_tvalid %b pready %b irq %b",
            cmd_tready,
            fcmd_valid,
            fdata_tready,
            out_tvalid,
            cpl_tvalid,
            wr_tready,
            prog_tvalid,
            wcpl_tvalid,
            pready,
            irq
            ));
    if (out_tvalid === 1'b1 && $isunknown(out_tlast)) error("out_tlast unknown with out_tvalid");
    if (psel && penable && pready === 1'b1 && $isunknown(pslverr))
      error("pslverr unknown in the access phase");

    if (cmd_tready !== 1'b1) error($sformatf("cmd_tready is %b out of reset", cmd_tready));
    if (fcmd_valid !== 1'b0) error($sformatf("fcmd_valid is %b with no command", fcmd_valid));
    if (out_tvalid !== 1'b0) error($sformatf("out_tvalid is %b with no command", out_tvalid));
    if (cpl_tvalid !== 1'b0) error($sformatf("cpl_tvalid is %b with no command", cpl_tvalid));
    if (wr_tready !== 1'b1) error($sformatf("wr_tready is %b out of reset", wr_tready));
    if (prog_tvalid !== 1'b0) error($sformatf("prog_tvalid is %b with no write", prog_tvalid));
    if (wcpl_tvalid !== 1'b0) error($sformatf("wcpl_tvalid is %b with no write", wcpl_tvalid));
    if (irq !== 1'b0) error($sformatf("irq is %b with every interrupt disabled", irq));

    // unqualified sidebands and payloads are counted, not checked
    if ($isunknown(out_tlast)) tlast_unknown_cycles++;
    if ($isunknown(pslverr)) pslverr_unknown_cycles++;
    if ($isunknown(
            {
              fcmd_read_id,
              fcmd_die,
              fcmd_page_addr,
              fcmd_cw_index,
              fcmd_page_type,
              fcmd_offsets,
              out_tdata,
              out_tid,
              cpl_tdata,
              prog_tdata,
              prog_tlast,
              prog_tuser,
              wcpl_tdata,
              prdata
            }
        ))
      payload_unknown_cycles++;
  endtask

  // each step starts where inputs change (time zero or a falling edge), checks the outputs
  // just before the rising edge, and ends at the next falling edge
  task automatic finish_cycle();
    #(HalfPeriod - CheckLead);
    check_controls();
    @(posedge clk);
    past_first_edge = 1'b1;
    @(negedge clk);
  endtask

  task automatic step();
    psel = 1'b0;
    penable = 1'b0;
    finish_cycle();
  endtask

  task automatic apb_read(input logic [11:0] address, input logic [31:0] expected,
                          input bit first_after_reset);
    int waited;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = address;
    if (first_after_reset) begin
      rst_n = 1'b1;
      in_reset = 1'b0;
    end
    #(HalfPeriod - CheckLead);
    check_controls();
    if (first_after_reset && pready !== 1'b1)
      error($sformatf("pready is %b in the first cycle after reset", pready));
    @(posedge clk);
    @(negedge clk);

    penable = 1'b1;
    waited  = 0;
    forever begin
      #(HalfPeriod - CheckLead);
      check_controls();
      if (pready === 1'b1 || waited == ApbWaitLimit) break;
      @(posedge clk);
      @(negedge clk);
      waited++;
    end
    if (pready !== 1'b1) error($sformatf("read of 0x%03h never completed", address));
    else if (prdata !== expected || pslverr !== 1'b0)
      error($sformatf(
            "read of 0x%03h gave 0x%08h pslverr %b, expected 0x%08h",
            address,
            prdata,
            pslverr,
            expected
            ));
    @(posedge clk);
    @(negedge clk);
  endtask

  initial begin
    // idle inputs from time zero, while every flop, macro word and net starts unknown
    rst_n = 1'b0;
    cmd_tvalid = 1'b0;
    cmd_tdata = '0;
    fcmd_ready = 1'b0;
    fdata_tvalid = 1'b0;
    fdata_tdata = '0;
    fdata_tid = '0;
    fdata_tlast = 1'b0;
    fdata_tuser = 1'b0;
    out_tready = 1'b0;
    cpl_tready = 1'b0;
    wr_tvalid = 1'b0;
    wr_tdata = '0;
    wr_tlast = 1'b0;
    prog_tready = 1'b0;
    wcpl_tready = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    errors = 0;
    checked_cycles = 0;
    unknown_control_cycles = 0;
    payload_unknown_cycles = 0;
    tlast_unknown_cycles = 0;
    pslverr_unknown_cycles = 0;
    in_reset = 1'b1;
    past_first_edge = 1'b0;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;
    if (!$value$plusargs("idle_cycles=%d", idle_cycles)) idle_cycles = 500;

    repeat (reset_cycles) step();

    // the register access starts in the first cycle with rst_n high
    apb_read(RegId, IdValue, 1'b1);
    apb_read(RegBuild, BuildValue, 1'b0);
    apb_read(RegStatus, StatusValue, 1'b0);
    apb_read(RegIrqStatus, IrqStatusValue, 1'b0);

    // idle ports, ready inputs low and then high
    repeat (idle_cycles / 2) step();
    fcmd_ready = 1'b1;
    out_tready = 1'b1;
    cpl_tready = 1'b1;
    prog_tready = 1'b1;
    wcpl_tready = 1'b1;
    repeat (idle_cycles - idle_cycles / 2) step();

    $display(
        "gls reset: %0d reset cycles, %0d cycles checked after reset, %0d with a control unknown",
        reset_cycles, checked_cycles, unknown_control_cycles);
    $display(
        "gls reset: unknown while idle: out_tlast in %0d cycles, pslverr in %0d, a payload bit in %0d",
        tlast_unknown_cycles, pslverr_unknown_cycles, payload_unknown_cycles);
    if (errors == 0) $display("gls reset: PASS");
    else $display("gls reset: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
