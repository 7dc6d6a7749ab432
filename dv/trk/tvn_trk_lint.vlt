`verilator_config

// the unit reads only the page-level table of the sequencer package
lint_off -rule UNUSEDPARAM -file "*rtl/seq/tvn_seq_pkg.sv"
