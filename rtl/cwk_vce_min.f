// ============================================================================
// cwk_vce_min.f : minimal build without joining and FEQ tracking
// ============================================================================
+define+CWK_VCE_JOIN_EN=0
+define+CWK_VCE_FEQ_TRACK_EN=0
-f rtl/cwk_vce.f
