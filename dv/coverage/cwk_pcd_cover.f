// ============================================================================
// cwk_pcd_cover.f : precoder test plan cover points, bound into the block
// ============================================================================
dv/coverage/cwk_pcd_cover.sv
