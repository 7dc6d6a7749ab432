// rebuild slot reservation by the recovery sequencer
interface tvn_rbd_reserve_if;
  import tvn_pkg::*;

  logic valid;
  logic ready;
  tag_t tag;
  gen_t gen;
  logic [DieWidth-1:0] die;
  logic [PageAddrWidth-1:0] page_addr;
  logic [PageTypeWidth-1:0] page_type;
  stripe_t stripe_index;
  rebuild_slot_t grant;

  modport seq(
      output valid,
      output tag,
      output gen,
      output die,
      output page_addr,
      output page_type,
      output stripe_index,
      input ready,
      input grant
  );
  modport rbd(
      input valid,
      input tag,
      input gen,
      input die,
      input page_addr,
      input page_type,
      input stripe_index,
      output ready,
      output grant
  );
endinterface
