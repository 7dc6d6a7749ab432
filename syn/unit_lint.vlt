`verilator_config

// the flat-port top is written into the unit's layout folder as top.sv
lint_off -rule DECLFILENAME -file "*/top.sv"

// the configuration bus carries fields for every unit, and the context manager
// drives its idle flag and busy count
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/tvn_config_if.sv"

// the sequencer constants, which a unit alone reads only in part
lint_off -rule UNUSEDPARAM -file "*rtl/seq/tvn_seq_pkg.sv"
