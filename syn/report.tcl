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

# Write the failing endpoints and the worst paths in full
report_checks -path_delay max -scenes $scene -group_path_count 100000 -endpoint_path_count 1 \
  -slack_max 0 -format end > $report_dir/syn_failing.rpt
report_checks -path_delay max -scenes $scene -group_path_count 5 \
  -fields {slew capacitance fanout} -digits 1 > $report_dir/syn_paths.rpt
set failing [open $report_dir/syn_failing.rpt]
summary "failing endpoints" [regexp -all {VIOLATED} [read $failing]]
close $failing
summary "report" "complete"
