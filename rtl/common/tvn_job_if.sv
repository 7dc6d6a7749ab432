interface tvn_job_if;
  import tvn_pkg::*;

  logic valid;
  logic ready;
  job_t job;

  modport seq(output valid, output job, input ready);
  modport sched(input valid, input job, output ready);
endinterface
