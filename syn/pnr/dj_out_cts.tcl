source [file join [file dirname [info script]] reset.tcl]
source [file join [file dirname [info script]] dj_out_hold.tcl]
