// terminal outcome reported by the recovery sequencer (uncorrectable or erased)
interface tvn_outcome_if;
  import tvn_pkg::*;

  logic valid;
  logic ready;
  tag_t tag;
  gen_t gen;
  status_e status;
  tier_e tier;
  logic rebuild_failed;

  modport seq(
      output valid,
      output tag,
      output gen,
      output status,
      output tier,
      output rebuild_failed,
      input ready
  );
  modport ctx(
      input valid,
      input tag,
      input gen,
      input status,
      input tier,
      input rebuild_failed,
      output ready
  );
endinterface
