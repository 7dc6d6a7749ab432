// one-cycle statistics events: completions from the context manager, decodes from the scheduler
interface tvn_stats_if;
  import tvn_pkg::*;

  logic done_valid;
  logic [DieWidth-1:0] done_die;
  status_e done_status;
  tier_e done_tier;

  logic bf_valid;
  logic [BfPassWidth-1:0] bf_passes;

  logic ms_valid;
  logic [IterWidth-1:0] ms_iterations;

  modport ctx(output done_valid, output done_die, output done_status, output done_tier);
  modport sched(output bf_valid, output bf_passes, output ms_valid, output ms_iterations);
  modport stats(
      input done_valid,
      input done_die,
      input done_status,
      input done_tier,
      input bf_valid,
      input bf_passes,
      input ms_valid,
      input ms_iterations
  );
endinterface
