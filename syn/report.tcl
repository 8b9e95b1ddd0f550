# Synthesis timing and size report

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Skip recovery and removal checks, because the reset nets are not buffered
# before placement and their delay means nothing yet
sta::set_recovery_removal_checks_enabled 0

set report_dir $::env(REPORTS_DIR)
set scene WC

# Print one summary line per figure
proc summary { name value } {
  puts [format "syn: %-26s %s" $name $value]
}

proc path_ends { path_end } {
  return [list \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]] \
    [format %.1f [get_property $path_end slack]]]
}

# Count cells and area
set block [ord::get_db_block]
set cell_count 0
set macro_count 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight]}]
  if { [$master isBlock] } {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cell_count
    set cell_area [expr {$cell_area + $area}]
  }
}
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set scale [expr {1.0 / ($dbu * $dbu)}]
summary "cells" $cell_count
summary "cell area (um2)" [format %.1f [expr {$cell_area * $scale}]]
summary "macros" $macro_count
summary "macro area (um2)" [format %.1f [expr {$macro_area * $scale}]]

# Time setup at the slow corner
summary "worst setup slack (ps)" [format %.1f [sta::time_sta_ui [sta::worst_slack_scene [sta::find_scene $scene] max]]]
summary "total negative slack (ps)" [format %.1f [sta::time_sta_ui [sta::total_negative_slack_scene_cmd [sta::find_scene $scene] max]]]

set worst [find_timing_paths -path_delay max -scenes $scene -group_path_count 1]
if { [llength $worst] != 1 } {
  error "no constrained setup path"
}
lassign [path_ends [lindex $worst 0]] start end slack
summary "worst path start" $start
summary "worst path end" $end

# Split the worst paths by where they start and end
set registers_in [all_registers -data_pins]
set registers_out [all_registers -clock_pins]
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
foreach {kind from to} [list \
  "register to register" $registers_out $registers_in \
  "input to register" $inputs $registers_in \
  "register to output" $registers_out $outputs \
  "input to output" $inputs $outputs] {
  set paths [find_timing_paths -path_delay max -scenes $scene -group_path_count 1 \
    -from $from -to $to]
  if { [llength $paths] == 1 } {
    lassign [path_ends [lindex $paths 0]] start end slack
    summary "$kind (ps)" "$slack $start -> $end"
  } else {
    summary "$kind (ps)" "none"
  }
}

# Count the failing endpoints without listing them, since a full listing of
# the whole engine took more memory than the machine has
summary "failing endpoints" [sta::endpoint_violation_count max]

# Group the failing endpoints by top-level instance
set unit_count [dict create]
set unit_worst [dict create]
set unit_pin [dict create]
set sub_count [dict create]
set sub_worst [dict create]
foreach pin [sta::endpoints] {
  set slack [get_property $pin slack_max]
  if { ![string is double -strict $slack] || $slack >= 0.0 } {
    continue
  }
  set name [get_full_name $pin]
  set parts [split $name "/"]
  if { [llength $parts] == 1 } {
    set unit "(output ports)"
  } elseif { [llength $parts] == 2 } {
    set unit "(top level)"
  } else {
    set unit [lindex $parts 0]
  }
  dict incr unit_count $unit
  if { [llength $parts] >= 3 } {
    set sub [join [lrange $parts 0 [expr {min([llength $parts] - 3, 1)}]] "/"]
    dict incr sub_count $sub
    if { ![dict exists $sub_worst $sub] || $slack < [dict get $sub_worst $sub] } {
      dict set sub_worst $sub $slack
    }
  }
  if { ![dict exists $unit_worst $unit] || $slack < [dict get $unit_worst $unit] } {
    dict set unit_worst $unit $slack
    dict set unit_pin $unit $pin
  }
}
set unit_file [open $report_dir/syn_units.rpt w]
foreach unit [lsort [dict keys $unit_count]] {
  set line [format "%-28s %8d failing, worst %10.1f ps at %s" $unit \
    [dict get $unit_count $unit] [dict get $unit_worst $unit] \
    [get_full_name [dict get $unit_pin $unit]]]
  puts $unit_file $line
  summary "unit" $line
}
foreach sub [lsort [dict keys $sub_count]] {
  puts $unit_file [format "  %-40s %8d failing, worst %10.1f ps" $sub \
    [dict get $sub_count $sub] [dict get $sub_worst $sub]]
}
close $unit_file

# Write the worst path of each unit in full, with fanout, for reading
set path_file $report_dir/syn_unit_paths.rpt
file delete -force $path_file
foreach unit [lsort [dict keys $unit_pin]] {
  report_checks -path_delay max -scenes $scene -to [dict get $unit_pin $unit] \
    -fields {slew capacitance fanout} -digits 1 >> $path_file
}

# Write the worst endpoints and paths
report_checks -path_delay max -scenes $scene -group_path_count 2000 -endpoint_path_count 1 \
  -slack_max 0 -format end > $report_dir/syn_failing.rpt
report_checks -path_delay max -scenes $scene -group_path_count 5 \
  -fields {slew capacitance fanout} -digits 1 > $report_dir/syn_paths.rpt
summary "report" "complete"
