// per-die offset history: lookup with registered answer, write of a committed success above tier 0
interface tvn_history_if;
  import tvn_pkg::*;

  logic [DieWidth-1:0] lookup_die;
  level_offsets_t lookup_offsets;

  logic write_valid;
  logic [DieWidth-1:0] write_die;
  logic [PageTypeWidth-1:0] write_page_type;
  page_offsets_t write_offsets;

  modport seq(
      output lookup_die,
      input lookup_offsets,
      output write_valid,
      output write_die,
      output write_page_type,
      output write_offsets
  );
  modport tracker(
      input lookup_die,
      output lookup_offsets,
      input write_valid,
      input write_die,
      input write_page_type,
      input write_offsets
  );
endinterface
