# Timing modes by corner, then the register file pin strips
set pnr_dir [file dirname [info script]]
source [file join $pnr_dir corner_modes.tcl]
source [file join $pnr_dir regfile_access.tcl]
