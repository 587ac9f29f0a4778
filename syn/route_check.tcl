source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] report.tcl]
load_design 5_route.odb 5_route.sdc

set_propagated_clock [all_clocks]
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)

dkd_report_timing $::env(WORK_HOME)/timing_route.txt
dkd_write_summary $::env(WORK_HOME)/summary_route.txt

# router violations and open nets
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set drc_count 0
if { [file exists $drc_file] } {
  set channel [open $drc_file r]
  set drc_count [regexp -all -line {^\s*violation type} [read $channel]]
  close $channel
}
set summary [open $::env(WORK_HOME)/summary_route.txt a]
puts $summary "drc $drc_count"
puts $summary "routed [design_is_routed]"
close $summary
