# The three RAMs of tic_capture stand in one column on the west core edge. All pins of
# fakeram7_256x256 are on its west side, so MY turns them east, toward the cells. The RAMs touch
# the core edge, which leaves no channel of rows beside them that the power grid cannot reach.
set core [[ord::get_db_block] getCoreArea]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set x [expr {double([$core xMin]) / $dbu}]
set y [expr {double([$core yMin]) / $dbu}]

# RAM PITCH
# 84 um of RAM and a gap of 11.04 um, which holds the 5 um halo of each RAM. The pitch of
# 95.04 um is a multiple of 2.16 um, so every RAM starts on a row (0.27 um) and its pins on
# the M4 tracks (0.048 um).
set pitch 95.04

set macros [lsort -dictionary [lmap inst [find_macros] {$inst getName}]]
if {[llength $macros] != 3} {
  error "capture_macros: [llength $macros] macros, expected 3"
}

foreach name $macros {
  place_macro -macro_name $name -location [list $x $y] -orientation MY
  set y [expr {$y + $pitch}]
}
