`verilator_config
// ============================================================================
// exclusions.vlt : coverage exclusions of the design
// ============================================================================
// Each exclusion carries its reason in the comment above it. The "text:"
// line gives the start of the first excluded line, and the coverage report
// fails when the source no longer matches it, so that an exclusion never
// drifts onto other code.

// The register map is built by a constant function that only the localparams
// LOW_MAPPED and LOW_READ_ONLY call, so it runs at elaboration and never in
// simulation.
// text: function automatic logic [LOW_WORDS-1:0] low_map
coverage_off -file "*rtl/cwk_vce_regs.sv" -lines 287-331

// Ops above UNMASK are refused with PSLVERR by the register unit and never
// reach the line controller (checker assertion a_cmd_op_known), so the
// default item of the command check cannot be reached.
// text: default:              return 1'b1;
coverage_off -file "*rtl/cwk_vce_line_ctrl.sv" -lines 263

// Same reason for the default item of the pending-operation update.
// text: default: begin
coverage_off -file "*rtl/cwk_vce_line_ctrl.sv" -lines 334-335

// The host access state is reset to IDLE and only loaded with its three
// named states, so the default item of its update cannot be reached.
// text: default:   state_q <= HOST_IDLE;
coverage_off -file "*rtl/cwk_vce_store_host.sv" -lines 305
