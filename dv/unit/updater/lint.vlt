`verilator_config
// The updater uses only some of the shared package constants
lint_off -rule UNUSEDPARAM -file "*/cwk_vce_pkg.sv"
// The slot field abort is no C++ name in the generated model
lint_off -rule SYMRSVDWORD -file "*/cwk_vce_pkg.sv"
// Testbench loop indices are wider than the memories of the small builds
lint_off -rule UNUSEDSIGNAL -file "*tb_updater.sv"
