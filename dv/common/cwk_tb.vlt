`verilator_config
// ============================================================================
// cwk_tb.vlt : lint waivers of the shared testbench parts
// ============================================================================

// Agents keep their own bookkeeping with blocking assignments in clocked
// processes, because tests read it through task calls in the same cycle.
lint_off -rule BLKSEQ -file "*dv/common/*"

// Declaration initializers set agent defaults before time zero, so that a
// test configuring an agent at time zero is not undone by an initial block.
lint_off -rule PROCASSINIT -file "*dv/common/*"

// Each block uses only some options of the shared agents, such as the random
// generator of a source in back-to-back mode, the wait-state count of the APB
// master or the high address bits of a small RAM.
lint_off -rule UNUSEDSIGNAL -file "*dv/common/*"
lint_off -rule UNUSEDPARAM -file "*dv/common/*"
