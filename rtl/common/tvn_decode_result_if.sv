// result of a decode job, one per job that was not killed
interface tvn_decode_result_if;
  import tvn_pkg::*;

  logic valid;
  logic ready;
  tag_t tag;
  gen_t gen;
  logic soft_job;
  logic success;
  logic [IterWidth-1:0] iterations;
  peer_mark_t peer;

  modport sched(
      output valid,
      output tag,
      output gen,
      output soft_job,
      output success,
      output iterations,
      output peer,
      input ready
  );
  modport seq(
      input valid,
      input tag,
      input gen,
      input soft_job,
      input success,
      input iterations,
      input peer,
      output ready
  );
endinterface
