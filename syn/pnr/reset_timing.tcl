# ==============================================================================
# reset_timing.tcl
# Reset input delays once the reset net is buffered
# ==============================================================================

# Read the top's constraints again, now with the delays of rst_ni. The clock
# is still ideal here, so redefining it changes nothing else.
source [file join [file dirname [file normalize [info script]]] .. mrn_top.sdc]
