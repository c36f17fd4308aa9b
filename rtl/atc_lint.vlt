`verilator_config
// Package constants serve units and software views that not every build uses
lint_off -rule UNUSEDPARAM -file "*rtl/atc_pkg.sv"
// Unit parameters carry the package constant names by design and hide them
lint_off -rule VARHIDDEN -file "*rtl/*" -match "*hides declaration in upper scope*"
