# The pins go on the top and bottom edges (PLACE_PINS_ARGS), so the macros are fenced
# into the band between them. The band keeps a channel of a tenth of the core height,
# at least 60 um, free of macros along both pin edges for the pin nets to reach the logic.
set core [ord::get_db_core]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]
set channel [expr {max(60.0, 0.1 * ($core_uy - $core_ly))}]

set ::env(RTLMP_FENCE_LX) $core_lx
set ::env(RTLMP_FENCE_UX) $core_ux
set ::env(RTLMP_FENCE_LY) [expr {$core_ly + $channel}]
set ::env(RTLMP_FENCE_UY) [expr {$core_uy - $channel}]
puts "macro fence y from $::env(RTLMP_FENCE_LY) to $::env(RTLMP_FENCE_UY) um"
