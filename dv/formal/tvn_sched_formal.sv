module tvn_sched_formal
  import tvn_pkg::*;
#(
    parameter int unsigned Z = 64
) (
    input logic clk,
    input logic rst_n,

    input logic alloc_valid,
    input logic write_valid,
    input hard_buf_t write_buf,
    input logic [$clog2(tvn_code_pkg::BaseCols)-1:0] write_col,
    input logic syndrome_valid,
    input hard_buf_t syndrome_buf,
    input logic [$clog2(tvn_code_pkg::BaseRows)-1:0] syndrome_row,
    input logic free_valid,
    input hard_buf_t free_buf,

    input logic job_valid,
    input job_t job_fields,

    input logic decode_ready,
    input logic map_ready,
    input logic [1:0] slot_free,
    input logic start_ready,
    input logic result_valid,
    input logic result_slot,
    input tag_t result_tag,
    input gen_t result_gen,
    input logic result_success,
    input logic [IterWidth-1:0] result_iterations,
    input logic header_ready,
    input logic data_ready,

    input logic kill_valid,
    input tag_t kill_tag,
    input gen_t kill_gen
);

  tvn_hard_buf_if #(.Z(Z)) hard_buf ();
  tvn_job_if job ();
  tvn_decode_result_if decode_result ();
  tvn_map_if #(.Z(Z)) map ();
  tvn_ms_ctrl_if ms_ctrl ();
  tvn_source_if #(.Z(Z)) bypass ();
  tvn_soft_read_if #(.Z(Z)) soft_read ();
  tvn_stats_if stats ();
  tvn_config_if config_bus ();
  tvn_kill_if kill ();

  tvn_sched #(
      .Z(Z)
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
      .kill(kill)
  );

  // environment side of each interface
  assign hard_buf.alloc_valid = alloc_valid;
  assign hard_buf.write_valid = write_valid;
  assign hard_buf.write_buf = write_buf;
  assign hard_buf.write_col = write_col;
  assign hard_buf.write_data = '0;
  assign hard_buf.syndrome_valid = syndrome_valid;
  assign hard_buf.syndrome_buf = syndrome_buf;
  assign hard_buf.syndrome_row = syndrome_row;
  assign hard_buf.syndrome_data = '0;
  assign hard_buf.free_valid = free_valid;
  assign hard_buf.free_buf = free_buf;

  assign job.valid = job_valid;
  assign job.job = job_fields;

  assign decode_result.ready = decode_ready;
  assign map.ready = map_ready;

  assign ms_ctrl.slot_free = slot_free;
  assign ms_ctrl.start_ready = start_ready;
  assign ms_ctrl.result_valid = result_valid;
  assign ms_ctrl.result_slot = result_slot;
  assign ms_ctrl.result_tag = result_tag;
  assign ms_ctrl.result_gen = result_gen;
  assign ms_ctrl.result_success = result_success;
  assign ms_ctrl.result_iterations = result_iterations;

  assign bypass.header_ready = header_ready;
  assign bypass.data_ready = data_ready;

  // no soft job is offered here, so the assembler side stays quiet
  assign soft_read.req_ready = 1'b1;
  assign soft_read.rsp_valid = 1'b0;
  assign soft_read.rsp_cells = '0;
  assign config_bus.cfg = '0;
  assign config_bus.idle = 1'b0;

  assign kill.valid = kill_valid;
  assign kill.tag = kill_tag;
  assign kill.gen = kill_gen;

  logic started = 1'b1;

  // Only the solver sees the initial value of started. It forces a reset in
  // the first cycle, and rst_n stays free after that to reset mid-traffic.
  always_ff @(posedge clk) started <= 1'b0;

  always_comb begin
    if (started) assume (!rst_n);
  end

  bind tvn_sched tvn_sched_props #(
      .StateWidth($bits(buf_state_e))
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(hard_buf.alloc_valid),
      .alloc_ready(hard_buf.alloc_ready),
      .alloc_buf(hard_buf.alloc_buf),
      .write_valid(hard_buf.write_valid),
      .write_buf(hard_buf.write_buf),
      .syndrome_valid(hard_buf.syndrome_valid),
      .syndrome_buf(hard_buf.syndrome_buf),
      .free_valid(hard_buf.free_valid),
      .free_buf(hard_buf.free_buf),
      .job_valid(job.valid),
      .job_ready(job.ready),
      .job(job.job),
      .kill_valid(kill.valid),
      .kill_tag(kill.tag),
      .kill_gen(kill.gen),
      .map_ready(map.ready),
      .data_ready(bypass.data_ready),
      .is_free(is_free),
      .held(held),
      .free_event(free_event),
      .state({<<$bits(buf_state_e) {state}}),
      .code_loading(BufLoading),
      .code_bypassing(BufBypassing),
      .load_busy(load_active && !load_soft),
      .load_streaming(load_streaming && !load_soft),
      .soft_idle(soft_queued == '0 && !(load_active && load_soft)),
      .load_buf(load_buf),
      .bypass_busy(!bypass_idle),
      .bypass_streaming(u_bypass.bypass_streaming),
      .bypass_buf(bypass_buf),
      .load_issuing(u_load.u_load_reader.issuing),
      .load_read_col(u_load.u_load_reader.read_col),
      .load_in_flight(u_load.u_load_reader.in_flight),
      .load_out_col(u_load.u_load_reader.out_col),
      .load_skid_count(u_load.u_load_reader.skid_count),
      .bypass_issuing(u_bypass.u_bypass_reader.issuing),
      .bypass_read_col(u_bypass.u_bypass_reader.read_col),
      .bypass_in_flight(u_bypass.u_bypass_reader.in_flight),
      .bypass_out_col(u_bypass.u_bypass_reader.out_col),
      .bypass_skid_count(u_bypass.u_bypass_reader.skid_count)
  );

endmodule
