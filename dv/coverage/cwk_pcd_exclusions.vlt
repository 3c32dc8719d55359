`verilator_config
// ============================================================================
// cwk_pcd_exclusions.vlt : coverage exclusions of the precoder
// ============================================================================
// Each exclusion carries its reason in the comment above it and a "text:"
// line with the start of the first excluded line, as in the block's own
// exclusions file.
