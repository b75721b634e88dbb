# Macro placement of gd_ibuf

# The macros have their signal pins on M4 along the left edge (R0). The M5 straps of the grid
# run over the macros in pairs every 5.4 um, and a pin edge within a micron of a pair leaves the
# router too few M5 tracks to reach the pins. Every pin edge is therefore placed half way between
# two pairs, at 4.122 um past a multiple of 5.4 um, which holds for the core that
# CORE_UTILIZATION 20 gives this unit.
set strap_pitch 5.4
set pin_phase 4.122
set gd_macros {}

# Data banks, one row of four at the top and one at the bottom, 15 um channels on the pin side
set bank_y {302.0 4.0}
foreach bank {0 1} {
  foreach column {0 1 2 3} {
    set name "u_store.g_bank\\\[$bank\\\].u_data.g_macro.u_tiles.g_row\\\[0\\\].g_col\\\[$column\\\].g_256x256.u_macro"
    lappend gd_macros $name [format %.3f [expr {$pin_phase + $strap_pitch * (19 + 9 * $column)}]] [lindex $bank_y $bank]
  }
}

# Link table, in the middle between the banks
foreach row {0 1 2 3} {
  set name "u_store.u_link.g_macro.u_tiles.g_row\\\[$row\\\].g_col\\\[0\\\].g_128x64.u_macro"
  lappend gd_macros $name [format %.3f [expr {$pin_phase + $strap_pitch * (25 + 5 * $row)}]] 178.0
}

# Placed and locked, so the macro placer that runs next leaves them
foreach {name x y} $gd_macros {
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  [[ord::get_db_block] findInst $name] setPlacementStatus FIRM
}
