`verilator_config
// A unit uses only some of the shared package constants
lint_off -rule UNUSEDPARAM -file "*/cwk_vce_pkg.sv"
// The slot field abort is no C++ name in the generated model
lint_off -rule SYMRSVDWORD -file "*/cwk_vce_pkg.sv"
// Assertions are disabled by the reset that the flops take asynchronously
lint_off -rule SYNCASYNCNET
// The testbench mixes int and longint arithmetic on purpose
lint_off -rule WIDTHEXPAND -file "*tb_ef.sv"
lint_off -rule WIDTHTRUNC -file "*tb_ef.sv"
// The reference model updates its state with blocking writes in the clock process
lint_off -rule BLKSEQ -file "*tb_ef.sv"
// Line numbers are ints, and only their low bits index the line sets
lint_off -rule UNUSEDSIGNAL -file "*tb_ef_directed.svh"
// The directed cases share the testbench's mixed int and longint arithmetic
lint_off -rule WIDTHEXPAND -file "*tb_ef_directed.svh"
lint_off -rule WIDTHTRUNC -file "*tb_ef_directed.svh"
