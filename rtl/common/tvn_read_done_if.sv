// end of one flash burst with the syndrome unit's figures
interface tvn_read_done_if;
  import tvn_pkg::*;

  logic valid;
  logic ready;
  tag_t tag;
  gen_t gen;
  read_id_t read_id;
  read_kind_e kind;
  read_aux_t aux;
  read_result_e result;
  hard_buf_t hard_buf;
  logic [CountWidth-1:0] zero_count;
  logic [CountWidth-1:0] syndrome_weight;

  modport syn(
      output valid,
      output tag,
      output gen,
      output read_id,
      output kind,
      output aux,
      output result,
      output hard_buf,
      output zero_count,
      output syndrome_weight,
      input ready
  );
  modport seq(
      input valid,
      input tag,
      input gen,
      input read_id,
      input kind,
      input aux,
      input result,
      input hard_buf,
      input zero_count,
      input syndrome_weight,
      output ready
  );
endinterface
