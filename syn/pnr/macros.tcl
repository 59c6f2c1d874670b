# The macros are fenced away from every edge, so that the pins keep a channel of standard
# cells and routing between them and the nearest macro. The channel is a twentieth of the
# core side and at least 60 um.
set core [ord::get_db_core]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]
set channel_x [expr {max(60.0, 0.05 * ($core_ux - $core_lx))}]
set channel_y [expr {max(60.0, 0.05 * ($core_uy - $core_ly))}]

set ::env(RTLMP_FENCE_LX) [expr {$core_lx + $channel_x}]
set ::env(RTLMP_FENCE_UX) [expr {$core_ux - $channel_x}]
set ::env(RTLMP_FENCE_LY) [expr {$core_ly + $channel_y}]
set ::env(RTLMP_FENCE_UY) [expr {$core_uy - $channel_y}]
puts "macro fence $::env(RTLMP_FENCE_LX) $::env(RTLMP_FENCE_LY) $::env(RTLMP_FENCE_UX) $::env(RTLMP_FENCE_UY) um"
