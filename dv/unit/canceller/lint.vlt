// ============================================================================
// lint.vlt : canceller unit lint waivers
// ============================================================================
`verilator_config
// the unit uses only some of the shared package constants
lint_off -rule UNUSEDPARAM -file "*/cwk_vce_pkg.sv"
// the slot field abort is no C++ name in the generated model
lint_off -rule SYMRSVDWORD -file "*/cwk_vce_pkg.sv"
// the checkers take whole records and read only some of their fields
lint_off -rule UNUSEDSIGNAL -file "*/cwk_vce_canceller_chk.sv" -match "*feq_canc_meta*"
lint_off -rule UNUSEDSIGNAL -file "*/cwk_vce_canceller_chk.sv" -match "*canc_all_res*"
// the testbench reset is driven from the bench and sampled by assertions
lint_off -rule SYNCASYNCNET -file "*/tb_canceller.sv"
// the reference works in integers and indexes with their low bits
lint_off -rule UNUSEDSIGNAL -file "*/canc_ref_pkg.sv"
