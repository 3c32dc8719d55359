// ============================================================================
// cwk_vce_cover.f : test plan cover points, bound into the block
// ============================================================================
dv/coverage/cwk_vce_cover.sv
