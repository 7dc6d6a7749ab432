// figures of one sweep burst from the syndrome unit, at most one a cycle, no backpressure
interface tvn_sweep_figures_if;
  import tvn_pkg::*;

  logic valid;
  tag_t tag;
  gen_t gen;
  read_aux_t aux;
  logic [CountWidth-1:0] ones_count;
  logic [CountWidth-1:0] syndrome_weight;

  modport syn(output valid, output tag, output gen, output aux, output ones_count, output syndrome_weight);
  modport tracker(input valid, input tag, input gen, input aux, input ones_count, input syndrome_weight);
endinterface
