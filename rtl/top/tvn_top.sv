module tvn_top
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512,
    parameter bit EnableBitFlip = 1'b1,
    parameter bit EnableTracker = 1'b0,
    parameter bit EnableStats = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // firmware commands
    input  logic         cmd_tvalid,
    output logic         cmd_tready,
    input  logic [127:0] cmd_tdata,

    // channel sequencer commands
    output logic                     fcmd_valid,
    input  logic                     fcmd_ready,
    output logic [  ReadIdWidth-1:0] fcmd_read_id,
    output logic [     DieWidth-1:0] fcmd_die,
    output logic [PageAddrWidth-1:0] fcmd_page_addr,
    output logic [ CwIndexWidth-1:0] fcmd_cw_index,
    output logic [PageTypeWidth-1:0] fcmd_page_type,
    output logic [            119:0] fcmd_offsets,

    // flash data
    input  logic                   fdata_tvalid,
    output logic                   fdata_tready,
    input  logic [StreamWidth-1:0] fdata_tdata,
    input  logic [ReadIdWidth-1:0] fdata_tid,
    input  logic                   fdata_tlast,
    input  logic                   fdata_tuser,

    // corrected data
    output logic                   out_tvalid,
    input  logic                   out_tready,
    output logic [StreamWidth-1:0] out_tdata,
    output logic [   TagWidth-1:0] out_tid,
    output logic                   out_tlast,

    // completions
    output logic                       cpl_tvalid,
    input  logic                       cpl_tready,
    output logic [CompletionWidth-1:0] cpl_tdata,

    // registers
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbAddrWidth-1:0] paddr,
    input  logic [ApbDataWidth-1:0] pwdata,
    output logic                    pready,
    output logic [ApbDataWidth-1:0] prdata,
    output logic                    pslverr,
    output logic                    irq
);

  // units of these options are not in this release
  if (EnableTracker || EnableStats) begin : g_option_check
    $error("tvn_top: EnableTracker and EnableStats must be 0 in this release");
  end

  flash_cmd_t fcmd;

  tvn_start_if start ();
  tvn_outcome_if outcome ();
  tvn_read_alloc_if read_alloc ();
  tvn_read_lookup_if read_lookup ();
  tvn_read_done_if read_done ();
  tvn_hard_buf_if #(.Z(Z)) hard_buf ();
  tvn_job_if job ();
  tvn_decode_result_if decode_result ();
  tvn_map_if #(.Z(Z)) map ();
  tvn_llr_load_if #(.Z(Z)) load ();
  tvn_ms_ctrl_if ms_ctrl ();
  tvn_source_if #(.Z(Z)) bypass ();
  tvn_source_if #(.Z(Z)) ms_hard ();
  tvn_source_if #(.Z(Z)) ms_soft ();
  tvn_commit_if commit ();
  tvn_crc_result_if crc_result ();
  tvn_config_if config_bus ();
  tvn_table_if #(.AddrWidth(6)) retry_table ();
  tvn_table_if #(.AddrWidth(8)) llr_table ();

  tvn_kill_if kill_seq ();
  tvn_kill_if kill_syn ();
  tvn_kill_if kill_sched ();
  tvn_kill_if kill_ms ();
  tvn_kill_if kill_out ();

  tvn_event_if ctx_events ();
  tvn_event_if syn_events ();
  tvn_event_if out_events ();
  tvn_event_if all_events ();

  // event merge
  assign all_events.events = ctx_events.events | syn_events.events | out_events.events;

  tvn_ctx #(
      .Z(Z)
  ) u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_tvalid(cmd_tvalid),
      .cmd_tready(cmd_tready),
      .cmd_tdata(cmd_tdata),
      .cpl_tvalid(cpl_tvalid),
      .cpl_tready(cpl_tready),
      .cpl_tdata(cpl_tdata),
      .start(start),
      .outcome(outcome),
      .read_alloc(read_alloc),
      .read_lookup(read_lookup),
      .commit(commit),
      .kill_seq(kill_seq),
      .kill_syn(kill_syn),
      .kill_sched(kill_sched),
      .kill_ms(kill_ms),
      .kill_out(kill_out),
      .config_bus(config_bus),
      .events(ctx_events)
  );

  tvn_seq #(
      .Z(Z)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .outcome(outcome),
      .read_alloc(read_alloc),
      .read_done(read_done),
      .job(job),
      .decode_result(decode_result),
      .crc_result(crc_result),
      .kill(kill_seq),
      .config_bus(config_bus),
      .retry_table(retry_table),
      .fcmd_valid(fcmd_valid),
      .fcmd_ready(fcmd_ready),
      .fcmd(fcmd)
  );

  // flash command fields
  assign fcmd_read_id = fcmd.read_id;
  assign fcmd_die = fcmd.die;
  assign fcmd_page_addr = fcmd.page_addr;
  assign fcmd_cw_index = fcmd.cw_index;
  assign fcmd_page_type = fcmd.page_type;
  assign fcmd_offsets = fcmd.offsets;

  tvn_syn #(
      .Z(Z)
  ) u_syn (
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
      .kill(kill_syn),
      .config_bus(config_bus),
      .events(syn_events)
  );

  tvn_sched #(
      .Z(Z),
      .EnableBitFlip(EnableBitFlip)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .hard_buf(hard_buf),
      .job(job),
      .decode_result(decode_result),
      .map(map),
      .ms_ctrl(ms_ctrl),
      .bypass(bypass),
      .kill(kill_sched)
  );

  tvn_llr #(
      .Z(Z)
  ) u_llr (
      .clk(clk),
      .rst_n(rst_n),
      .map(map),
      .load(load),
      .llr_table(llr_table)
  );

  tvn_ms #(
      .Z(Z)
  ) u_ms (
      .clk(clk),
      .rst_n(rst_n),
      .load(load),
      .ctrl(ms_ctrl),
      .hard_out(ms_hard),
      .soft_out(ms_soft),
      .kill(kill_ms),
      .config_bus(config_bus)
  );

  tvn_out #(
      .Z(Z)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .bypass(bypass),
      .ms_hard(ms_hard),
      .ms_soft(ms_soft),
      .commit(commit),
      .crc_result(crc_result),
      .kill(kill_out),
      .events(out_events),
      .out_tvalid(out_tvalid),
      .out_tready(out_tready),
      .out_tdata(out_tdata),
      .out_tid(out_tid),
      .out_tlast(out_tlast)
  );

  tvn_regs #(
      .Z(Z),
      .EnableBitFlip(EnableBitFlip),
      .EnableTracker(EnableTracker),
      .EnableStats(EnableStats)
  ) u_regs (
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
      .events(all_events)
  );

endmodule
