set lfa_stage 4_cts
source [file join [file dirname [info script]] .. slack.tcl]
