# ============================================================================
# equiv_gold.ys : cut the read design's registers and stash it as gold
# ============================================================================

# Memories become registers. Every register without a reset, and every one
# with a reset outside the selection kept, is turned into an input for its
# output and outputs for its inputs. The miter then feeds both copies the
# same register contents and compares what each would store, which starts
# them from equal contents and hides no difference. The kept registers stay
# whole and leave the reset that the first cycle assumes.
proc
flatten
memory -nomap
memory_map
opt_dff -nodffe -nosdff
expose -evert-dff t:$dff t:$adff %u @kept %d c:*equiv_reset* %d
opt_clean
rename -top gold
design -stash gold
