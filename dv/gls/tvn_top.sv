module tvn_top #(
    parameter int unsigned Z = 64,
    parameter bit EnableBitFlip = 1'b1,
    parameter bit EnableTracker = 1'b1,
    parameter bit EnableStats = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // firmware commands
    input  logic         cmd_tvalid,
    output logic         cmd_tready,
    input  logic [127:0] cmd_tdata,

    // channel sequencer commands
    output logic         fcmd_valid,
    input  logic         fcmd_ready,
    output logic [  4:0] fcmd_read_id,
    output logic [  4:0] fcmd_die,
    output logic [ 23:0] fcmd_page_addr,
    output logic [  1:0] fcmd_cw_index,
    output logic [  2:0] fcmd_page_type,
    output logic [119:0] fcmd_offsets,

    // flash data
    input  logic         fdata_tvalid,
    output logic         fdata_tready,
    input  logic [127:0] fdata_tdata,
    input  logic [  4:0] fdata_tid,
    input  logic         fdata_tlast,
    input  logic         fdata_tuser,

    // corrected data
    output logic         out_tvalid,
    input  logic         out_tready,
    output logic [127:0] out_tdata,
    output logic [  4:0] out_tid,
    output logic         out_tlast,

    // completions
    output logic        cpl_tvalid,
    input  logic        cpl_tready,
    output logic [63:0] cpl_tdata,

    // host write data
    input  logic         wr_tvalid,
    output logic         wr_tready,
    input  logic [127:0] wr_tdata,
    input  logic         wr_tlast,

    // program data
    output logic         prog_tvalid,
    input  logic         prog_tready,
    output logic [127:0] prog_tdata,
    output logic         prog_tlast,
    output logic [  1:0] prog_tuser,

    // write completions
    output logic        wcpl_tvalid,
    input  logic        wcpl_tready,
    output logic [15:0] wcpl_tdata,

    // registers
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [12:0] paddr,
    input  logic [31:0] pwdata,
    output logic        pready,
    output logic [31:0] prdata,
    output logic        pslverr,
    output logic        irq
);

  localparam int unsigned NetlistZ = 64;

  if (Z != NetlistZ || !EnableBitFlip || !EnableTracker || !EnableStats) begin : g_mismatch
    $error(
        "the netlist is the Z = 64 build with every option, not Z = %0d options %b%b%b",
        Z,
        EnableBitFlip,
        EnableTracker,
        EnableStats
    );
  end

  // the netlist's own top, renamed by make gls, has no parameters to take
  tvn_top_netlist u_netlist (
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

endmodule
