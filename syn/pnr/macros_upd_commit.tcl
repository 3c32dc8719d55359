# ============================================================================
# macros_upd_commit.tcl : tile places of the updater's commit unit
# ============================================================================

# The tiles stand back to back with their pin edges facing out, the first to
# the left and the second, mirrored, to the right, each with some 14 um of
# free rows in front of its pins. Left to the macro placer, the first tile's
# pins faced the core edge at the 4 um halo. With both pin edges to the left,
# the second tile's nets crossed over the first, and either way the router
# left shorts and spacing faults on M4 at those pins. The second tile sits a
# whole number of M6 strap pitches (4.32 um) from the first.
set tile_x      {16.2 42.12}
set tile_orient {R0 MY}
set tile_y      17.28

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

foreach tile $tiles x $tile_x orient $tile_orient {
  place_macro -macro_name $tile -location [list $x $tile_y] -orientation $orient
}
