// soft buffer reservation by the recovery sequencer, and its release when a tier fails
interface tvn_soft_reserve_if;
  import tvn_pkg::*;

  logic valid;
  logic ready;
  tag_t tag;
  gen_t gen;
  tier_e tier;
  soft_buf_t grant;

  logic release_valid;
  soft_buf_t release_buf;
  tag_t release_tag;
  gen_t release_gen;

  modport seq(
      output valid,
      output tag,
      output gen,
      output tier,
      input ready,
      input grant,
      output release_valid,
      output release_buf,
      output release_tag,
      output release_gen
  );
  modport assembler(
      input valid,
      input tag,
      input gen,
      input tier,
      output ready,
      output grant,
      input release_valid,
      input release_buf,
      input release_tag,
      input release_gen
  );
endinterface
