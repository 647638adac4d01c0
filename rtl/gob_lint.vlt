`verilator_config

// Package constants serve every size set, and each build reads only some of them
lint_off -rule UNUSEDPARAM -file "*/pkg/gob_pkg.sv"
