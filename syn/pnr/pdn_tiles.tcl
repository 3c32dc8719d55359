# ============================================================================
# pdn_tiles.tcl : power grid of a unit with register file tiles
# ============================================================================

add_global_connection -net VDD -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net VSS -inst_pattern {.*} -pin_pattern {^VSS$} -ground
set_voltage_domain -name CORE -power VDD -ground VSS

# ----------------------------------------------------------------------------
# Standard cell rows, ring and straps
# ----------------------------------------------------------------------------
define_pdn_grid -name core -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid core -layer M1 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid core -layer M2 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_ring   -grid core -layers {M5 M6} -widths {0.504 0.544} -spacings {0.096} \
  -core_offset {0.504}
add_pdn_stripe -grid core -layer M5 -width 0.12  -spacing 0.072 -pitch 2.16 -offset 1.50 \
  -extend_to_core_ring
add_pdn_stripe -grid core -layer M6 -width 0.288 -spacing 0.096 -pitch 4.32 -offset 1.504 \
  -extend_to_core_ring
add_pdn_connect -grid core -layers {M1 M2}
add_pdn_connect -grid core -layers {M2 M5}
add_pdn_connect -grid core -layers {M5 M6}

# ----------------------------------------------------------------------------
# Tiles
# ----------------------------------------------------------------------------
# The tile rails run on M4 and its signal pins sit on M4 at its left edge.
# The core grid keeps out of a halo around each tile, and straps of the
# tile's own grid drop onto its rails from M5 clear of that edge.
set tile_halo [list $::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y) \
                    $::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y)]

define_pdn_grid -name tiles -macro -cells {fakeregfile_128x64} -halo $tile_halo \
  -voltage_domains {CORE}
add_pdn_stripe  -grid tiles -layer M5 -width 0.12 -spacing 0.072 -pitch 2.16 -offset 1.50
add_pdn_connect -grid tiles -layers {M4 M5}
add_pdn_connect -grid tiles -layers {M5 M6}
