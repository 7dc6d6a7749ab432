module tvn_top
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 512,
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

    // host write data
    input  logic                   wr_tvalid,
    output logic                   wr_tready,
    input  logic [StreamWidth-1:0] wr_tdata,
    input  logic                   wr_tlast,

    // program data
    output logic                        prog_tvalid,
    input  logic                        prog_tready,
    output logic [     StreamWidth-1:0] prog_tdata,
    output logic                        prog_tlast,
    output logic [ProgramUserWidth-1:0] prog_tuser,

    // write completions
    output logic                            wcpl_tvalid,
    input  logic                            wcpl_tready,
    output logic [WriteCompletionWidth-1:0] wcpl_tdata,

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
  tvn_committed_if committed ();
  tvn_crc_result_if crc_result ();
  tvn_config_if config_bus ();
  tvn_table_if #(.AddrWidth(6)) retry_table ();
  tvn_table_if #(.AddrWidth(8)) llr_table ();
  tvn_table_if #(.AddrWidth(7)) stats_table ();
  tvn_soft_reserve_if soft_reserve ();
  tvn_soft_write_if #(.Z(Z)) soft_write ();
  tvn_soft_read_if #(.Z(Z)) soft_read ();
  tvn_sweep_if sweep ();
  tvn_sweep_figures_if sweep_figures ();
  tvn_history_if history ();
  tvn_stats_if stats ();
  tvn_write_report_if write_report ();
  tvn_rbd_reserve_if rbd_reserve ();
  tvn_peer_if peer ();
  tvn_accumulate_if accumulate ();
  tvn_source_if #(.Z(Z)) rebuilt ();
  tvn_rbd_regs_if rbd_regs ();
  tvn_accept_if accept ();

  tvn_kill_if kill_seq ();
  tvn_kill_if kill_syn ();
  tvn_kill_if kill_sched ();
  tvn_kill_if kill_ms ();
  tvn_kill_if kill_out ();
  tvn_kill_if kill_asm ();
  tvn_kill_if kill_trk ();
  tvn_kill_if kill_rbd ();

  tvn_event_if ctx_events ();
  tvn_event_if syn_events ();
  tvn_event_if out_events ();
  tvn_event_if rbd_events ();
  tvn_event_if all_events ();

  // The tracker takes the lookup ID straight from the port, so the syndrome unit's
  // share of the lookup cycle goes to the returned entry.
  assign read_lookup.id = fdata_tid;

  // event merge
  assign all_events.events = ctx_events.events | syn_events.events
      | out_events.events | rbd_events.events;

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
      .committed(committed),
      .kill_seq(kill_seq),
      .kill_syn(kill_syn),
      .kill_sched(kill_sched),
      .kill_ms(kill_ms),
      .kill_out(kill_out),
      .kill_asm(kill_asm),
      .kill_trk(kill_trk),
      .kill_rbd(kill_rbd),
      .accept(accept),
      .config_bus(config_bus),
      .stats(stats),
      .events(ctx_events)
  );

  tvn_seq #(
      .Z(Z),
      .EnableTracker(EnableTracker)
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
      .soft_reserve(soft_reserve),
      .sweep(sweep),
      .rbd_reserve(rbd_reserve),
      .peer(peer),
      .history(history),
      .committed(committed),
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
      .soft_write(soft_write),
      .sweep_figures(sweep_figures),
      .kill(kill_syn),
      .config_bus(config_bus),
      .events(syn_events)
  );

  tvn_asm #(
      .Z(Z)
  ) u_asm (
      .clk(clk),
      .rst_n(rst_n),
      .reserve(soft_reserve),
      .write(soft_write),
      .read(soft_read),
      .kill(kill_asm)
  );

  // the tracker and its tier, or a tracker that never grants a slot and a zero history
  if (EnableTracker) begin : g_tracker
    tvn_trk u_trk (
        .clk(clk),
        .rst_n(rst_n),
        .sweep(sweep),
        .figures(sweep_figures),
        .history(history),
        .kill(kill_trk),
        .config_bus(config_bus)
    );
  end else begin : g_no_tracker
    assign sweep.reserve_ready = 1'b0;
    assign sweep.reserve_grant = '0;
    assign sweep.result_valid = 1'b0;
    assign sweep.result_slot = '0;
    assign sweep.result_tag = '0;
    assign sweep.result_gen = '0;
    assign sweep.result_offsets = '0;
    assign history.lookup_offsets = '0;
    assign kill_trk.busy = '0;

    // verilator lint_off UNUSEDSIGNAL
    logic unused_tracker;
    assign unused_tracker = ^{
      sweep.reserve_valid,
      sweep.reserve_tag,
      sweep.reserve_gen,
      sweep.reserve_page_type,
      sweep.reserve_centre,
      sweep.result_ready,
      sweep.release_valid,
      sweep.release_slot,
      sweep.release_tag,
      sweep.release_gen,
      history.lookup_die,
      history.write_valid,
      history.write_die,
      history.write_page_type,
      history.write_offsets,
      sweep_figures.valid,
      sweep_figures.tag,
      sweep_figures.gen,
      sweep_figures.aux,
      sweep_figures.ones_count,
      sweep_figures.syndrome_weight
    };
    // verilator lint_on UNUSEDSIGNAL
  end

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
      .soft_read(soft_read),
      .stats(stats),
      .config_bus(config_bus),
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
      .rebuilt(rebuilt),
      .commit(commit),
      .crc_result(crc_result),
      .accumulate(accumulate),
      .kill(kill_out),
      .events(out_events),
      .out_tvalid(out_tvalid),
      .out_tready(out_tready),
      .out_tdata(out_tdata),
      .out_tid(out_tid),
      .out_tlast(out_tlast)
  );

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
      .report(write_report)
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
      .stats_table(stats_table),
      .events(all_events),
      .write_report(write_report),
      .rbd(rbd_regs)
  );

  tvn_rbd #(
      .Z(Z)
  ) u_rbd (
      .clk(clk),
      .rst_n(rst_n),
      .reserve(rbd_reserve),
      .peer(peer),
      .accumulate(accumulate),
      .rebuilt(rebuilt),
      .regs(rbd_regs),
      .accept(accept),
      .kill(kill_rbd),
      .config_bus(config_bus),
      .events(rbd_events)
  );

  // statistics counters, or a window that reads zero
  if (EnableStats) begin : g_stats
    tvn_stats u_stats (
        .clk(clk),
        .rst_n(rst_n),
        .events(stats),
        .access(stats_table)
    );
  end else begin : g_no_stats
    assign stats_table.rdata = '0;

    // verilator lint_off UNUSEDSIGNAL
    logic unused_stats;
    assign unused_stats = ^{
      stats_table.read,
      stats_table.write,
      stats_table.addr,
      stats_table.wdata,
      stats.done_valid,
      stats.done_die,
      stats.done_status,
      stats.done_tier,
      stats.bf_valid,
      stats.bf_passes,
      stats.ms_valid,
      stats.ms_iterations
    };
    // verilator lint_on UNUSEDSIGNAL
  end

endmodule
