# insertion delay of the unit's tree per corner, which the port budgets take as clock latency
source [file join [file dirname [info script]] clock_latency.tcl]
write_clock_latency 4_clock_latency.rpt
