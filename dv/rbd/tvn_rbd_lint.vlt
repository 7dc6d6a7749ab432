`verilator_config

// aux_member leaves the slot bit of the aux field to its callers
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/tvn_pkg.sv" -match "*aux*"

// member words are 29 bits wide and the other writes narrower still
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/tvn_rbd_regs_if.sv" -match "*wdata*"
