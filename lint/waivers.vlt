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

// the soft slot and iteration count on these interfaces serve soft decoding, not built
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/tvn_ms_ctrl_if.sv" -match "*slot_free*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/tvn_decode_result_if.sv" -match "*iterations*"

// a write of any data clears a statistics counter
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/tvn_table_if.sv" -match "*wdata*"
