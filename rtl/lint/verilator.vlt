`verilator_config

// Packages hold constants shared by all units, and each unit uses a subset
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// Package helpers take whole structs and read only some of their fields
lint_off -rule UNUSEDSIGNAL -file "*_pkg.sv" -match "*function variable*"

// The miss unit's idle flag is used by its own unit testbench and has no reader at the top level
lint_off -rule UNUSEDSIGNAL -file "*gv_top.sv" -match "*Signal is not used: 'mem_idle'*"

// Events are keyed by gv_ctx_order's acceptance sequence, so the timebase's cycle sequence has no reader
lint_off -rule UNUSEDSIGNAL -file "*gv_top.sv" -match "*Signal is not used: 'cycle_seq'*"
