source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] report.tcl]
load_design 1_synth.odb 1_synth.sdc

# The reset net is not buffered until the floorplan, so its paths are timed in
# the layout runs only. Timing it here would report the slew of one
# unbuffered net of several thousand loads.
set_false_path -from [get_ports rst_n]

dkd_report_timing $::env(WORK_HOME)/timing.txt
dkd_write_summary $::env(WORK_HOME)/summary.txt
