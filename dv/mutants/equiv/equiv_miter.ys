# ============================================================================
# equiv_miter.ys : miter of the stashed gold and gate designs
# ============================================================================

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
