module tvn_bf_checker #(
    parameter int unsigned Z = 512
) (
    input logic clk,
    input logic rst_n,
    input logic start_valid,
    input logic start_ready,
    input tvn_pkg::tag_t start_tag,
    input tvn_pkg::gen_t start_gen,
    input logic kill_valid,
    input logic result_valid,
    input logic result_ready,
    input logic result_success,
    input logic result_killed,
    input logic result_solved,
    input logic [3:0] result_passes,
    input logic [tvn_pkg::CorrCountWidth-1:0] result_corrected,
    input logic release_valid,
    input logic release_set,
    input logic mask_read_en,
    input logic mask_read_set,
    input logic [$clog2(tvn_code_pkg::BaseCols)-1:0] mask_read_col,
    input logic [1:0] held,
    input logic job_set,
    input logic busy,
    input logic advance,
    input logic running,
    input logic decode_read_en,
    input logic decode_write_en,
    input logic [$clog2(tvn_code_pkg::BaseCols)-1:0] decode_write_col,
    input logic [$clog2(tvn_code_pkg::BaseCols+1)-1:0] decode_written_count,
    input logic syndrome_read_en
);

  localparam int unsigned PassCap = 8;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // start handshake
  start_stable :
  assert property (start_valid && !start_ready |=> start_valid && $stable({start_tag, start_gen}));

  start_idle :
  assert property (start_valid && start_ready |-> !busy);

  // result handshake, a kill may still withdraw a waiting success
  result_stable :
  assert property (result_valid && !result_ready && !kill_valid |=> result_valid && $stable(
      {result_success, result_killed, result_solved, result_passes, result_corrected}
  ));

  result_pass_cap :
  assert property (result_valid |-> result_passes <= 4'(PassCap));

  result_solve_success :
  assert property (result_valid && result_solved |-> result_success || result_killed);

  result_killed_fails :
  assert property (result_valid && result_killed |-> !result_success);

  // mask sets
  release_held :
  assert property (release_valid |-> held[release_set]);

  readout_held :
  assert property (mask_read_en |-> held[mask_read_set]);

  readout_not_decoding :
  assert property (mask_read_en && busy |-> mask_read_set != job_set);

  readout_column :
  assert property (mask_read_en |-> mask_read_col < 7'(tvn_code_pkg::BaseCols));

  decode_set_free :
  assert property (busy |-> !held[job_set]);

  // the written count of a set stands for a flag per column only while writes stay in its prefix
  decode_write_prefix :
  assert property (decode_write_en |-> 8'(decode_write_col) <= 8'(decode_written_count));

  // pipeline moves only while decoding
  advance_running :
  assert property (advance |-> running);

  one_reader :
  assert property (!(decode_read_en && syndrome_read_en));

endmodule
