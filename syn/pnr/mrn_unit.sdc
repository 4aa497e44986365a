# ==============================================================================
# mrn_unit.sdc
# Layout constraints of one unit at 80 MHz
# ==============================================================================

# The flow copies this file before it reads it, so the top's constraints are
# found from SDC_FILE, which still names this file.
source [file join [file dirname $::env(SDC_FILE)] .. mrn_top.sdc]

# The reset input is untimed up to clock tree synthesis, where reset_timing.tcl
# restores its delays. Until placement buffers it, the reset net drives every
# register's reset gate alone, and its delay would steer the early repairs.
unset_input_delay -clock clk [get_ports rst_ni]
