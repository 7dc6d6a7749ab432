// sweep slot reservation by the recovery sequencer, valley result, release
interface tvn_sweep_if;
  import tvn_pkg::*;

  logic reserve_valid;
  logic reserve_ready;
  tag_t reserve_tag;
  gen_t reserve_gen;
  logic [PageTypeWidth-1:0] reserve_page_type;
  page_offsets_t reserve_centre;
  sweep_slot_t reserve_grant;

  logic result_valid;
  logic result_ready;
  sweep_slot_t result_slot;
  tag_t result_tag;
  gen_t result_gen;
  page_offsets_t result_offsets;

  logic release_valid;
  sweep_slot_t release_slot;
  tag_t release_tag;
  gen_t release_gen;

  modport seq(
      output reserve_valid,
      output reserve_tag,
      output reserve_gen,
      output reserve_page_type,
      output reserve_centre,
      input reserve_ready,
      input reserve_grant,
      input result_valid,
      input result_slot,
      input result_tag,
      input result_gen,
      input result_offsets,
      output result_ready,
      output release_valid,
      output release_slot,
      output release_tag,
      output release_gen
  );
  modport tracker(
      input reserve_valid,
      input reserve_tag,
      input reserve_gen,
      input reserve_page_type,
      input reserve_centre,
      output reserve_ready,
      output reserve_grant,
      output result_valid,
      output result_slot,
      output result_tag,
      output result_gen,
      output result_offsets,
      input result_ready,
      input release_valid,
      input release_slot,
      input release_tag,
      input release_gen
  );
endinterface
