`verilator_config
// Package constants serve units and software views that not every build uses
lint_off -rule UNUSEDPARAM -file "*/rtl/atc_pkg.sv"
