set lfa_stage 3_place
source [file join [file dirname [info script]] .. slack.tcl]
