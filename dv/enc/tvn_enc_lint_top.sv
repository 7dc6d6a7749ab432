module tvn_enc_lint_top
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,

    input  logic                   wr_tvalid,
    output logic                   wr_tready,
    input  logic [StreamWidth-1:0] wr_tdata,
    input  logic                   wr_tlast,

    output logic                        prog_tvalid,
    input  logic                        prog_tready,
    output logic [     StreamWidth-1:0] prog_tdata,
    output logic                        prog_tlast,
    output logic [ProgramUserWidth-1:0] prog_tuser,

    output logic                            wcpl_tvalid,
    input  logic                            wcpl_tready,
    output logic [WriteCompletionWidth-1:0] wcpl_tdata,

    output logic                       report_sent,
    output logic                       report_length_error,
    output logic                       report_idle,
    output logic [WriteQueueWidth-1:0] report_waiting
);

  tvn_write_report_if report ();

  assign report_sent = report.sent;
  assign report_length_error = report.length_error;
  assign report_idle = report.idle;
  assign report_waiting = report.waiting;

  tvn_enc #(
      .Z(Z)
  ) u_enc (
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

endmodule
