`verilator_config

// Package constants serve every size set, and each build reads only some of them
lint_off -rule UNUSEDPARAM -file "*/pkg/gob_pkg.sv"

// An interface carries every signal of its boundary, and a unit that is not yet built or a build
// that leaves a feature out reads only part of it
lint_off -rule UNUSEDSIGNAL -file "*/if/gob_*_if.sv"

// The RAM wrapper's reset and second-port inputs are read only by some of its forms and by its
// bound checker
lint_off -rule UNUSEDSIGNAL -file "*/common/gob_ram_1r1w.sv" -match "*rst_n*"
lint_off -rule UNUSEDSIGNAL -file "*/common/gob_ram_1r1w.sv" -match "*re2*"
lint_off -rule UNUSEDSIGNAL -file "*/common/gob_ram_1r1w.sv" -match "*raddr2*"

// The far sweeper and the recentering engines drive these lookups, and the no-far build has
// neither. The snapshot unit still answers them, which its own testbench checks.
lint_off -rule UNDRIVEN -file "*/if/gob_bookst_if.sv" -match "*far_sweep_book*"
lint_off -rule UNDRIVEN -file "*/if/gob_bookst_if.sv" -match "*rc_book*"

// Only the recentering engines write whole level rows. The no-far build has none, and its
// CLEAR rows are zero rows that never take this data.
lint_off -rule UNDRIVEN -file "*/if/gob_lvleng_if.sv" -match "*wdata*"

// The far store's helpers take whole entries, writes and indices and read only the fields they
// compare
lint_off -rule UNUSEDSIGNAL -file "*/far/gob_far_pkg.sv"
