// read tracker lookup by TID and release at TLAST
interface tvn_read_lookup_if;
  import tvn_pkg::*;

  read_id_t id;
  read_entry_t entry;
  logic free_valid;
  read_id_t free_id;

  // id is the flash port's TID, wired at the top
  modport syn(input entry, output free_valid, output free_id);
  modport ctx(input id, output entry, input free_valid, input free_id);
endinterface
