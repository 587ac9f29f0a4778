# in the library time unit (ps)
proc dkd_worst_slack { scene min_max } {
  return [sta::format_time [sta::worst_slack_scene [sta::find_scene $scene] $min_max] 1]
}

proc dkd_report_timing { file_name } {
  set report [open $file_name w]
  foreach {scene min_max} {WC max BC min WC min BC max} {
    puts $report "$scene $min_max [dkd_worst_slack $scene $min_max]"
  }
  close $report

  foreach {scene min_max} {WC max BC min} {
    report_checks -path_delay $min_max -scenes $scene -group_path_count 10 \
      -endpoint_path_count 1 -fields {fanout slew capacitance} -digits 1 \
      -format end >> $file_name
    report_checks -path_delay $min_max -scenes $scene -group_path_count 3 \
      -fields {fanout slew capacitance} -digits 1 >> $file_name
  }
}

# logic cells only, taps and fillers left out
proc dkd_write_summary { file_name } {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set cells 0
  set macros 0
  set cell_area 0.0
  set macro_area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set type [$master getType]
    set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
    if { [$master isBlock] } {
      incr macros
      set macro_area [expr {$macro_area + $area}]
    } elseif { ![string match CORE_SPACER* $type] && ![string match CORE_WELLTAP* $type] && ![string match ENDCAP* $type] } {
      incr cells
      set cell_area [expr {$cell_area + $area}]
    }
  }

  set core [$block getCoreArea]
  set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]

  set summary [open $file_name w]
  puts $summary "setup_wc [dkd_worst_slack WC max]"
  puts $summary "hold_wc [dkd_worst_slack WC min]"
  puts $summary "setup_bc [dkd_worst_slack BC max]"
  puts $summary "hold_bc [dkd_worst_slack BC min]"
  puts $summary "cells $cells"
  puts $summary "macros $macros"
  puts $summary "area [format %.1f [expr {$cell_area + $macro_area}]]"
  puts $summary "cell_area [format %.1f $cell_area]"
  # no core before the floorplan
  if { $core_area > 0 } {
    puts $summary "utilization [format %.1f [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]"
  }
  close $summary
}
