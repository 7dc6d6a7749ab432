// read-ID allocation and discard requests toward the read tracker
interface tvn_read_alloc_if;
  import tvn_pkg::*;

  logic valid;
  logic ready;
  tag_t tag;
  gen_t gen;
  read_kind_e kind;
  tier_e tier;
  read_aux_t aux;
  read_id_t read_id;

  logic discard_valid;
  read_id_t discard_id;

  logic discard_request_valid;
  tag_t discard_tag;
  gen_t discard_gen;

  modport seq(
      output valid,
      output tag,
      output gen,
      output kind,
      output tier,
      output aux,
      input ready,
      input read_id,
      output discard_valid,
      output discard_id,
      output discard_request_valid,
      output discard_tag,
      output discard_gen
  );
  modport ctx(
      input valid,
      input tag,
      input gen,
      input kind,
      input tier,
      input aux,
      output ready,
      output read_id,
      input discard_valid,
      input discard_id,
      input discard_request_valid,
      input discard_tag,
      input discard_gen
  );
endinterface
