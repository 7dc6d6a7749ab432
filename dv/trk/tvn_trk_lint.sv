module tvn_trk_lint
  import tvn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic reserve_valid,
    input tag_t reserve_tag,
    input gen_t reserve_gen,
    input logic [PageTypeWidth-1:0] reserve_page_type,
    input page_offsets_t reserve_centre,
    output logic reserve_ready,
    output sweep_slot_t reserve_grant,
    output logic result_valid,
    output sweep_slot_t result_slot,
    output tag_t result_tag,
    output gen_t result_gen,
    output page_offsets_t result_offsets,
    input logic result_ready,
    input logic release_valid,
    input sweep_slot_t release_slot,
    input tag_t release_tag,
    input gen_t release_gen,
    input logic figure_valid,
    input tag_t figure_tag,
    input gen_t figure_gen,
    input read_aux_t figure_aux,
    input logic [CountWidth-1:0] figure_ones,
    input logic [CountWidth-1:0] figure_weight,
    input logic [DieWidth-1:0] lookup_die,
    output level_offsets_t lookup_offsets,
    input logic write_valid,
    input logic [DieWidth-1:0] write_die,
    input logic [PageTypeWidth-1:0] write_page_type,
    input page_offsets_t write_offsets,
    input logic kill_valid,
    input tag_t kill_tag,
    input gen_t kill_gen,
    output logic [TagCount-1:0] busy,
    input config_t cfg,
    input logic idle,
    input logic [TagWidth:0] busy_count,
    output logic regs_idle,
    output logic [TagWidth:0] regs_busy_count
);

  tvn_sweep_if sweep_bus ();
  tvn_sweep_figures_if figures_bus ();
  tvn_history_if history_bus ();
  tvn_kill_if kill_bus ();
  tvn_config_if config_bus ();

  assign sweep_bus.reserve_valid = reserve_valid;
  assign sweep_bus.reserve_tag = reserve_tag;
  assign sweep_bus.reserve_gen = reserve_gen;
  assign sweep_bus.reserve_page_type = reserve_page_type;
  assign sweep_bus.reserve_centre = reserve_centre;
  assign reserve_ready = sweep_bus.reserve_ready;
  assign reserve_grant = sweep_bus.reserve_grant;
  assign result_valid = sweep_bus.result_valid;
  assign result_slot = sweep_bus.result_slot;
  assign result_tag = sweep_bus.result_tag;
  assign result_gen = sweep_bus.result_gen;
  assign result_offsets = sweep_bus.result_offsets;
  assign sweep_bus.result_ready = result_ready;
  assign sweep_bus.release_valid = release_valid;
  assign sweep_bus.release_slot = release_slot;
  assign sweep_bus.release_tag = release_tag;
  assign sweep_bus.release_gen = release_gen;
  assign figures_bus.valid = figure_valid;
  assign figures_bus.tag = figure_tag;
  assign figures_bus.gen = figure_gen;
  assign figures_bus.aux = figure_aux;
  assign figures_bus.ones_count = figure_ones;
  assign figures_bus.syndrome_weight = figure_weight;
  assign history_bus.lookup_die = lookup_die;
  assign lookup_offsets = history_bus.lookup_offsets;
  assign history_bus.write_valid = write_valid;
  assign history_bus.write_die = write_die;
  assign history_bus.write_page_type = write_page_type;
  assign history_bus.write_offsets = write_offsets;
  assign kill_bus.valid = kill_valid;
  assign kill_bus.tag = kill_tag;
  assign kill_bus.gen = kill_gen;
  assign busy = kill_bus.busy;
  assign config_bus.cfg = cfg;
  assign config_bus.idle = idle;
  assign config_bus.busy_count = busy_count;
  assign regs_idle = config_bus.idle;
  assign regs_busy_count = config_bus.busy_count;

  tvn_trk u_trk (
      .clk(clk),
      .rst_n(rst_n),
      .sweep(sweep_bus),
      .figures(figures_bus),
      .history(history_bus),
      .kill(kill_bus),
      .config_bus(config_bus)
  );

endmodule
