set lfa_stage 6_final
source [file join [file dirname [info script]] .. slack.tcl]
