// read-ID allocation and discard requests toward the read tracker
interface tvn_read_alloc_if;
  import tvn_pkg::*;

  logic valid;
  logic ready;
  tag_t tag;
  gen_t gen;
  read_kind_e kind;
  tier_e tier;
  read_id_t read_id;

  logic discard_valid;
  read_id_t discard_id;

  modport seq(
      output valid,
      output tag,
      output gen,
      output kind,
      output tier,
      input ready,
      input read_id,
      output discard_valid,
      output discard_id
  );
  modport ctx(
      input valid,
      input tag,
      input gen,
      input kind,
      input tier,
      output ready,
      output read_id,
      input discard_valid,
      input discard_id
  );
endinterface
