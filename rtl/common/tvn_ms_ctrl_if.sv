// min-sum core job control: slot state, start ahead of the load, result
interface tvn_ms_ctrl_if;
  import tvn_pkg::*;

  logic [1:0] slot_free;

  logic start_valid;
  logic start_ready;
  logic start_slot;
  tag_t start_tag;
  gen_t start_gen;
  logic [31:0] start_seed;
  logic [IterWidth-1:0] start_limit;
  peer_mark_t start_peer;

  logic result_valid;
  logic result_ready;
  logic result_slot;
  tag_t result_tag;
  gen_t result_gen;
  logic result_success;
  logic [IterWidth-1:0] result_iterations;
  peer_mark_t result_peer;

  modport sched(
      input slot_free,
      output start_valid,
      input start_ready,
      output start_slot,
      output start_tag,
      output start_gen,
      output start_seed,
      output start_limit,
      output start_peer,
      input result_valid,
      output result_ready,
      input result_slot,
      input result_tag,
      input result_gen,
      input result_success,
      input result_iterations,
      input result_peer
  );
  modport core(
      output slot_free,
      input start_valid,
      output start_ready,
      input start_slot,
      input start_tag,
      input start_gen,
      input start_seed,
      input start_limit,
      input start_peer,
      output result_valid,
      input result_ready,
      output result_slot,
      output result_tag,
      output result_gen,
      output result_success,
      output result_iterations,
      output result_peer
  );
endinterface
