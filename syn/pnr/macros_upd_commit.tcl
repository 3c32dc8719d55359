# ============================================================================
# macros_upd_commit.tcl : tile places of the updater's commit unit
# ============================================================================

# Both tiles stand upright with their pin edges to the left, each with some
# 9 um of free rows in front of its pins. Left to the macro placer, the first
# tile's pins faced the core edge at the 4 um halo, and the router left shorts
# and spacing faults on M4 at those pins. The second tile sits a whole number
# of M6 strap pitches (4.32 um) from the first, so both meet the power grid
# alike, because at another offset the same faults came back at its pins.
set tile_x {16.2 33.48}
set tile_y 17.28

set tiles {}
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getName] eq "fakeregfile_128x64"} {
    lappend tiles [$inst getName]
  }
}
set tiles [lsort $tiles]
if {[llength $tiles] != [llength $tile_x]} {
  error "expected [llength $tile_x] register file tiles, found [llength $tiles]"
}

foreach tile $tiles x $tile_x {
  place_macro -macro_name $tile -location [list $x $tile_y] -orientation R0
}
