# Layout check

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# Print one summary line per figure
proc summary { name value } {
  puts [format "pnr: %-22s %s" $name $value]
}

# Order path ends by slack
proc compare_slack { a b } {
  return [expr {[get_property $a slack] < [get_property $b slack] ? -1 : 1}]
}

# Count cells and macros
set block [ord::get_db_block]
set cell_count 0
set macro_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macro_count
  } elseif { ![$master isFiller] && [$master getType] != "CORE_WELLTAP" } {
    incr cell_count
  }
}
summary "cells" $cell_count
summary "macros" $macro_count
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
summary "die (um)" [format "%.1f x %.1f" [expr {double([$die dx]) / $dbu}] \
  [expr {double([$die dy]) / $dbu}]]

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
summary "unrouted nets" $unrouted

# Count the detailed router's violations in its last report
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if { ![file exists $drc_file] } {
  error "no DRC report $drc_file"
}
set stream [open $drc_file r]
set drc_count 0
while { [gets $stream line] >= 0 } {
  if { [string match "*violation type:*" $line] } {
    incr drc_count
  }
}
close $stream
summary "drc violations" $drc_count

# Time setup and hold at both corners with the extracted parasitics
foreach scene {WC BC} {
  foreach {kind mode} {setup max hold min} {
    set slack [sta::worst_slack_scene [sta::find_scene $scene] $mode]
    summary "$kind slack $scene" [format "%.1f" [sta::time_sta_ui $slack]]
    set paths [find_timing_paths -path_delay $mode -scenes $scene -group_path_count 1]
    if { [llength $paths] >= 1 } {
      set path [lindex [lsort -command compare_slack $paths] 0]
      summary "$kind path $scene" "[get_full_name [get_property $path startpoint]] ->\
        [get_full_name [get_property $path endpoint]]"
    }
    summary "$kind failing $scene" [sta::endpoint_violation_count $mode]
  }
}

# Write the worst paths for reading
foreach scene {WC BC} {
  foreach mode {max min} {
    report_checks -path_delay $mode -scenes $scene -group_path_count 5 \
      -fields {slew capacitance fanout} -digits 1 > $::env(REPORTS_DIR)/pnr_${scene}_${mode}.rpt
  }
}
summary "report" "complete"
