`verilator_config

// shared package constants, each used by some build or unit only
lint_off -rule UNUSEDPARAM -file "*rtl/common/tvn_code_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/common/tvn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/ms/tvn_ms_schedule_pkg.sv"

// checkers take whole buses and look at the fields they need
lint_off -rule UNUSEDSIGNAL -file "*_checker.sv"
lint_off -rule UNUSEDPARAM -file "*_checker.sv"
lint_off -rule CMPCONST -file "*rtl/common/tvn_fifo_checker.sv"

// the job interface carries a member named like its instance in the top level
lint_off -rule VARHIDDEN -file "*rtl/common/tvn_job_if.sv"


// a write of any data clears a statistics counter
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/tvn_table_if.sv" -match "*wdata*"

// the retry and LLR tables answer from the address every cycle, so only the
// statistics counters use the read strobe
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/tvn_table_if.sv" -match "*read*"

// the completion takes its iteration count from the output unit, so the
// sequencer has no use for the one of the decode result
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/tvn_decode_result_if.sv" -match "*iterations*"
