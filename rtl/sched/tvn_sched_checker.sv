module tvn_sched_checker #(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,
    input logic idle,

    input logic [tvn_pkg::HardBufCount-1:0] is_free,
    input logic [tvn_pkg::HardBufCount-1:0] free_event,
    input logic alloc_fire,
    input tvn_pkg::hard_buf_t alloc_buf,
    input logic free_valid,
    input tvn_pkg::hard_buf_t free_buf,
    input logic write_valid,
    input tvn_pkg::hard_buf_t write_buf,
    input logic job_valid,
    input logic job_ready,
    input tvn_pkg::job_op_e job_op,
    input tvn_pkg::hard_buf_t job_buf,
    input logic [tvn_pkg::HardBufCount-1:0] held,

    input logic load_read_en,
    input tvn_pkg::hard_buf_t load_buf,
    input logic bypass_read_en,
    input tvn_pkg::hard_buf_t bypass_buf,

    input logic map_valid,
    input logic map_ready,
    input logic [$clog2(tvn_code_pkg::BaseCols)-1:0] map_col,
    input logic [Z*tvn_pkg::SoftCountWidth-1:0] map_cells,
    input logic slot_free_hard,
    input logic load_active,

    input logic start_valid,
    input logic start_ready,
    input tvn_pkg::tag_t start_tag,
    input tvn_pkg::gen_t start_gen,

    input logic result_valid,
    input logic result_ready,
    input tvn_pkg::tag_t result_tag,
    input tvn_pkg::gen_t result_gen,

    input logic header_valid,
    input logic header_ready,
    input tvn_pkg::source_header_t header,
    input logic data_valid,
    input logic data_ready,
    input logic [Z-1:0] data,
    input logic data_last,
    input logic [$clog2(tvn_code_pkg::InfoCols)-1:0] bypass_col,

    input logic kill_valid,
    input tvn_pkg::tag_t kill_tag,
    input tvn_pkg::gen_t kill_gen
);
  import tvn_pkg::*;

  logic header_killed;

  assign header_killed = kill_valid && kill_tag == header.tag && kill_gen == header.gen;

  // buffer ownership
  all_free_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> &is_free);

  never_allocated_twice :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> is_free[alloc_buf]);

  never_freed_twice :
  assert property (@(posedge clk) disable iff (!rst_n) (free_event & is_free) == '0);

  release_names_held_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> held[free_buf]);

  job_names_held_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready |-> held[job_buf]);

  write_names_held_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> held[write_buf]);

  no_soft_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job_op != JobSoft);

  // one access per buffer and cycle
  one_access_per_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(load_read_en && bypass_read_en && load_buf == bypass_buf) &&
      !(write_valid && load_read_en && write_buf == load_buf) &&
      !(write_valid && bypass_read_en && write_buf == bypass_buf));

  // handshakes
  map_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_valid && !map_ready |=> map_valid && $stable(
      map_col
  ) && $stable(
      map_cells
  ));

  load_waits_for_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      load_active
  ) |-> $past(
      slot_free_hard
  ));

  start_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && !start_ready |=> start_valid && $stable(
      start_tag
  ) && $stable(
      start_gen
  ));

  result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !result_ready |=> result_valid && $stable(
      result_tag
  ) && $stable(
      result_gen
  ));

  header_held_unless_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_valid && !header_ready |=> header_valid && $stable(
      header
  ) || header_killed);

  last_on_final_column :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid |-> data_last == (&bypass_col));

  data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_valid && !data_ready |=> data_valid && $stable(
      data
  ) && $stable(
      data_last
  ));

endmodule
