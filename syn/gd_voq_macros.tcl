# Macro placement of gd_voq

# Every macro is turned R0, with its signal pins on M4 along the left edge, and every pin edge
# lies half way between two pairs of M5 straps, at 2.718 um past a multiple of 5.4 um for the
# core that starts at 5 um.
# The M5 tracks (48 nm) fall on the 24 nm pins with a phase that repeats every 10.8 um, not
# every 5.4 um. Where a track ran over the pin, the router left hundreds of M4 shorts and
# spacing faults at that pin edge, and where the tracks passed either side of it, next to none.
# The columns therefore go an even number of strap pitches apart (32.4 um), so that every pin
# edge sits 18 nm right of an M5 track. The rows are at multiples of 48 nm, so that the M4
# pins lie on M4 tracks.
set strap_pitch 5.4
set pin_phase 2.718
set gd_macros {}

# Descriptor macros in one row, link macros in another
foreach {ram y} {desc 41.04 link 110.16} {
  foreach row {0 1 2 3} {
    set name "u_${ram}_ram.g_macro.u_tiles.g_row\\\[$row\\\].g_col\\\[0\\\].g_128x64.u_macro"
    lappend gd_macros $name [format %.3f [expr {$pin_phase + $strap_pitch * (22 + 6 * $row)}]] $y
  }
}

# Placed and locked, so the macro placer that runs next leaves them
foreach {name x y} $gd_macros {
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  [[ord::get_db_block] findInst $name] setPlacementStatus FIRM
}
