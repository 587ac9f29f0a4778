source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] report.tcl]
load_design 5_route.odb 5_route.sdc

set_propagated_clock [all_clocks]
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
# The extraction fills the database only. The timer sees the extracted wires
# once they are read back from the SPEF; without that it times every net with
# its pin loads alone.
set spef_file $::env(RESULTS_DIR)/5_route.spef
write_spef $spef_file
read_spef $spef_file

# Every driver that drives a load must have its wires in the timer. Only
# drivers without a load may go without them: the clock tree's dummy loads
# (clkload*), unused macro outputs and unused inputs.
with_output_to_variable annotation { report_parasitic_annotation -report_unannotated }
if { ![regexp {Found (\d+) unannotated drivers} $annotation -> unannotated]
     || ![regexp {Found (\d+) partially unannotated drivers} $annotation -> partial] } {
  error "route_check.tcl: no parasitic annotation report"
}
set listed 0
foreach line [split $annotation "\n"] {
  if { [regexp {^\s+(\S+)$} $line -> name] } {
    incr listed
    # an input port drives the net of its own name
    set pin [get_pins -quiet $name]
    if { [llength $pin] == 1 } {
      set net [get_nets -quiet -of_objects $pin]
      set own_pins 1
      set own_ports 0
    } elseif { [llength [get_ports -quiet $name]] == 1 } {
      set net [get_nets -quiet $name]
      set own_pins 0
      set own_ports 1
    } else {
      error "route_check.tcl: unannotated driver $name not found"
    }
    if { [llength $net] > 0
         && ([llength [get_pins -quiet -of_objects $net]] > $own_pins
             || [llength [get_ports -quiet -of_objects $net]] > $own_ports) } {
      error "route_check.tcl: driver $name has loads and no extracted wires"
    }
  }
}
if { $partial != 0 || $listed != $unannotated } {
  error "route_check.tcl: $unannotated unannotated drivers, $listed listed, $partial partly annotated"
}
puts "route_check: extracted wires on every driver with a load, $unannotated drivers without a load"

dkd_report_timing $::env(WORK_HOME)/timing_route.txt
dkd_write_summary $::env(WORK_HOME)/summary_route.txt

# router violations and open nets
# The router writes its report even without violations. Without the report the
# drc line is left out, so the summary check fails instead of counting zero.
set summary [open $::env(WORK_HOME)/summary_route.txt a]
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if { [file exists $drc_file] } {
  set channel [open $drc_file r]
  puts $summary "drc [regexp -all -line {^\s*violation type} [read $channel]]"
  close $channel
}
puts $summary "routed [design_is_routed]"
close $summary
