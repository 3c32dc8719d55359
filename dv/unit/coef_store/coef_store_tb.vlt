`verilator_config

// The testbench drives at the falling edge with blocking assignments and
// samples the reset in its monitor.
lint_off -rule BLKSEQ -file "*dv/unit/coef_store/*"
lint_off -rule SYNCASYNCNET -file "*dv/unit/coef_store/*"

// Data helpers pack integers into narrower fields.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/coef_store/*"

// Package constants and field names serve other units.
lint_off -rule UNUSEDPARAM -file "*rtl/cwk_vce_pkg.sv"
lint_off -rule SYMRSVDWORD -file "*rtl/cwk_vce_pkg.sv"
