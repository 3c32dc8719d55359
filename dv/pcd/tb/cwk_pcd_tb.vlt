`verilator_config
// ============================================================================
// cwk_pcd_tb.vlt : lint waivers of the precoder testbench
// ============================================================================

// The top module is named tb, the name every simulator run selects.
lint_off -rule DECLFILENAME -file "*dv/pcd/tb/cwk_pcd_tb.sv"

// Agents keep their own bookkeeping with blocking assignments in clocked
// processes, because tests read it through task calls in the same cycle.
lint_off -rule BLKSEQ -file "*dv/pcd/tb/*"

// Declaration initializers set agent defaults before time zero, so that a
// test configuring an agent at time zero is not undone by an initial block.
lint_off -rule PROCASSINIT -file "*dv/pcd/tb/*"

// The APB master drives its outputs from the access task and clears them in
// its reset process.
lint_off -rule MULTIDRIVEN -file "*dv/pcd/tb/cwk_pcd_tb.sv" -match "*'tb.psel'*"
lint_off -rule MULTIDRIVEN -file "*dv/pcd/tb/cwk_pcd_tb.sv" -match "*'tb.penable'*"

// Register reads are checked inside the register helpers, so many read
// values are left unused by the tests, and records and register constants
// are kept whole even where a check uses some fields only.
lint_off -rule UNUSEDSIGNAL -file "*dv/pcd/tb/*"
lint_off -rule UNUSEDPARAM -file "*dv/pcd/tb/*"
