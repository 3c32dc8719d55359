`verilator_config
// the units use only some of the shared package constants
lint_off -rule UNUSEDPARAM -file "*/cwk_vce_pkg.sv"
// the slot field abort is no C++ name in the generated model
lint_off -rule SYMRSVDWORD -file "*/cwk_vce_pkg.sv"
// the bound checkers sample the reset in their assertions
lint_off -rule SYNCASYNCNET -file "*/cwk_vce_ingress.sv" -match "*rst_n*"
lint_off -rule SYNCASYNCNET -file "*/cwk_vce_feq.sv" -match "*rst_n*"
lint_off -rule SYNCASYNCNET -file "*/cwk_vce_egress.sv" -match "*rst_n*"
lint_off -rule SYNCASYNCNET -file "*/cwk_fifo_sync.sv" -match "*rst_n*"
// the testbench reset is driven from the bench and sampled by assertions
lint_off -rule SYNCASYNCNET -file "*/tb_front.sv"
// the bench clock and cycle counter start from their declared values
lint_off -rule PROCASSINIT -file "*/tb_front.sv"
// the canceller stand-in reads only the fields of the slot it models
lint_off -rule UNUSEDSIGNAL -file "*/tb_front.sv" -match "*'m'*"
