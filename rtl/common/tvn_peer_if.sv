// peer reads and the end of a failed rebuild from tvn_rbd, peer outcomes and
// member lookups from the recovery sequencer
interface tvn_peer_if;
  import tvn_pkg::*;

  logic req_valid;
  logic req_ready;
  logic req_fail;
  tag_t req_tag;
  gen_t req_gen;
  rebuild_slot_t req_slot;
  member_t req_member;
  logic [DieWidth-1:0] req_die;
  logic [PageAddrWidth-1:0] req_page_addr;
  logic [RetryEntryWidth-1:0] req_attempt;

  logic outcome_valid;
  tag_t outcome_tag;
  gen_t outcome_gen;
  rebuild_slot_t outcome_slot;
  member_t outcome_member;
  logic outcome_erased;

  rebuild_slot_t lookup_slot;
  member_t lookup_member;
  logic [DieWidth-1:0] lookup_die;
  logic [PageAddrWidth-1:0] lookup_page_addr;

  modport rbd(
      output req_valid,
      output req_fail,
      output req_tag,
      output req_gen,
      output req_slot,
      output req_member,
      output req_die,
      output req_page_addr,
      output req_attempt,
      input req_ready,
      input outcome_valid,
      input outcome_tag,
      input outcome_gen,
      input outcome_slot,
      input outcome_member,
      input outcome_erased,
      input lookup_slot,
      input lookup_member,
      output lookup_die,
      output lookup_page_addr
  );
  modport seq(
      input req_valid,
      input req_fail,
      input req_tag,
      input req_gen,
      input req_slot,
      input req_member,
      input req_die,
      input req_page_addr,
      input req_attempt,
      output req_ready,
      output outcome_valid,
      output outcome_tag,
      output outcome_gen,
      output outcome_slot,
      output outcome_member,
      output outcome_erased,
      output lookup_slot,
      output lookup_member,
      input lookup_die,
      input lookup_page_addr
  );
endinterface
