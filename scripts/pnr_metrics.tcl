# ============================================================================
# pnr_metrics.tcl
# Area, macros, slack, routing and power of one unit
# ============================================================================
#
# Run by the flow's run target after detailed route, so RESULTS_DIR and the
# library settings are in the environment. GLJ_REPORT names the output. The
# file has one section per figure; scripts/pnr_report.py reads it together
# with the flow's own detailed-route reports.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc

set_propagated_clock [all_clocks]

# ============================================================================
# Parasitics
# ============================================================================

# Extracted from the routed wires where the platform has extraction rules,
# as the flow's final report does.
if { [env_var_exists_and_non_empty RCX_RULES] } {
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  set spef_file $::env(RESULTS_DIR)/5_route_metrics.spef
  write_spef $spef_file
  read_spef $spef_file
  set parasitics "extracted"
} else {
  estimate_parasitics -placement
  set parasitics "estimated from placement"
}

# ============================================================================
# Figures
# ============================================================================

set block [ord::get_db_block]
set core [$block getCoreArea]
set core_area [expr { [ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]] }]
set die [$block getDieArea]
set die_area [expr { [ord::dbu_to_microns [$die dx]] * [ord::dbu_to_microns [$die dy]] }]

set cell_area 0.0
set macro_area 0.0
set macros 0
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [string match CORE_WELLTAP* [$master getType]] } {
    continue
  }
  set area [expr { [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]] }]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + $area }]
  } else {
    incr cells
    set cell_area [expr { $cell_area + $area }]
  }
}
set utilisation [expr { 100.0 * ($cell_area + $macro_area) / $core_area }]

proc corner_slack { corner min_max } {
  set path_ends [find_timing_paths -path_delay $min_max -corner $corner -group_path_count 1]
  if { [llength $path_ends] == 0 } {
    error "no $min_max path at corner $corner"
  }
  return [sta::time_sta_ui [[lindex $path_ends 0] slack]]
}

proc corner_tns { corner } {
  return [sta::total_negative_slack -corner $corner -max]
}

# A signal net with two or more pins and no wire is unrouted.
proc unrouted_nets { block } {
  set count 0
  foreach net [$block getNets] {
    if { [$net isSpecial] } {
      continue
    }
    set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
    if { $pins >= 2 && [$net getWire] eq "NULL" } {
      incr count
    }
  }
  return $count
}

set channel [open $::env(GLJ_REPORT) w]
puts $channel "design $::env(DESIGN_NAME)"
puts $channel "parasitics $parasitics"
puts $channel ""
puts $channel "\[area\]"
puts $channel [format "die_um2 %.1f" $die_area]
puts $channel [format "core_um2 %.1f" $core_area]
puts $channel [format "cell_um2 %.1f" $cell_area]
puts $channel [format "macro_um2 %.1f" $macro_area]
puts $channel [format "utilisation_pct %.1f" $utilisation]
puts $channel [format "cells %d" $cells]
puts $channel ""
puts $channel "\[macros\]"
puts $channel [format "count %d" $macros]
puts $channel ""
foreach corner { WC BC } {
  puts $channel "\[setup $corner\]"
  puts $channel [format "wns_ps %.3f" [corner_slack $corner max]]
  puts $channel [format "tns_ps %.3f" [corner_tns $corner]]
  puts $channel ""
}
foreach corner { WC BC } {
  puts $channel "\[hold $corner\]"
  puts $channel [format "whs_ps %.3f" [corner_slack $corner min]]
  puts $channel ""
}
puts $channel "\[route\]"
puts $channel [format "unrouted_nets %d" [unrouted_nets $block]]
puts $channel ""

# Power at the slow corner, with the tool's default switching activity
sta::redirect_string_begin
report_power -corner WC
set power_text [sta::redirect_string_end]
puts $channel "\[power WC\]"
puts -nonewline $channel $power_text
puts $channel ""
puts $channel "\[end\]"
close $channel
