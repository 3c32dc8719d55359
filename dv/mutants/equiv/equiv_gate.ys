# ============================================================================
# equiv_gate.ys : cut the mutated design's registers and stash it as gate
# ============================================================================

# The same steps as equiv_gold.ys
proc
flatten
memory -nomap
memory_map
opt_dff -nodffe -nosdff
expose -evert-dff t:$dff t:$adff %u @kept %d c:*equiv_reset* %d
opt_clean
rename -top gate
design -stash gate
