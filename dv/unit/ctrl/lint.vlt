`verilator_config
// A unit uses only some of the shared package constants
lint_off -rule UNUSEDPARAM -file "*/cwk_vce_pkg.sv"
// The slot field abort is no C++ name in the generated model
lint_off -rule SYMRSVDWORD -file "*/cwk_vce_pkg.sv"
// Assertions are disabled by the reset that the flops take asynchronously
lint_off -rule SYNCASYNCNET
