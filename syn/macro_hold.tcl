# Hook of the clock tree and global route steps of the two caches and the two
# TCMs (PRE_CTS_TCL and PRE_GLOBAL_ROUTE_TCL in config.mk).
#
# The macro pins are repaired to DKD_MACRO_HOLD_MARGIN, which config.mk sets to
# 80 ps for the caches and the I-TCM and to 8 ps for the D-TCM. The D-TCM's
# margin equals HOLD_SLACK_MARGIN, so for it the hook only raises the buffer
# limit. The caches also hold several hundred valid and way flops whose
# register paths are short, and a repair of every path to 80 ps stopped the
# I-cache's clock tree step at the resizer's buffer limit with 8,735 hold
# buffers and paths still 41 ps short of it. The I-TCM's registers stopped
# its step the same way after 3,191 (config.mk). So the register paths
# keep the configuration's HOLD_SLACK_MARGIN and only the macro pins get the
# larger one.
#
# The flow's repair call is wrapped. For the call only, the hold uncertainty at
# the clock pins of the macros is raised by the difference of the two margins
# above the clock's uncertainty in constraint.sdc. A pin's uncertainty replaces the
# clock's in the check, so it is the sum of both. It is removed after the call,
# and the SDC that the step writes and the routed check keep the constraints
# of the SDC. The resizer's limit on inserted buffers (20% of the instances by
# default) is raised to 50%, because every data and tag input of a cache's six
# macros needs hold buffers.

set ::dkd_sdc_file [file join [file dirname [file normalize [info script]]] constraint.sdc]

proc ::dkd_sdc_clock_uncertainty { } {
  set channel [open $::dkd_sdc_file r]
  set text [read $channel]
  close $channel
  if { ![regexp -line {^\s*set_clock_uncertainty\s+([0-9.]+)\s} $text -> value] } {
    error "macro_hold.tcl: no clock uncertainty in $::dkd_sdc_file"
  }
  return $value
}

rename ::repair_timing_helper ::dkd_repair_timing_flow
proc ::repair_timing_helper { args } {
  set extra [expr { $::env(DKD_MACRO_HOLD_MARGIN) - $::env(HOLD_SLACK_MARGIN) }]
  set pin_uncertainty [expr { [dkd_sdc_clock_uncertainty] + $extra }]
  set clock_pins {}
  foreach macro [get_cells -hierarchical -filter "ref_name =~ fakeram7*"] {
    lappend clock_pins [get_pins -of_objects $macro -filter "name == clk"]
  }
  if { [llength $clock_pins] == 0 } {
    error "macro_hold.tcl: no fakeram7 clock pin in the design"
  }
  puts "macro_hold: hold uncertainty $pin_uncertainty at [llength $clock_pins] macro clock pins for the repair"
  set_clock_uncertainty -hold $pin_uncertainty $clock_pins
  dkd_repair_timing_flow {*}$args -max_buffer_percent 50
  unset_clock_uncertainty -hold $clock_pins
}
