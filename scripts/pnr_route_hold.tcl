# ============================================================================
# pnr_route_hold.tcl
# Hold repair on extracted parasitics after detailed route
# ============================================================================
#
# Sourced by the flow's detailed-route step (POST_DETAIL_ROUTE_TCL). The
# earlier hold repairs see placement and global-route parasitics, and a few
# paths into register files move by several ps once the wires are extracted.
# A unit whose hold is met after extraction is left as it is.

if { ![env_var_exists_and_non_empty RCX_RULES] } {
  error "pnr_route_hold: no RCX_RULES, hold after route cannot be checked"
}

set hold_margin [expr { [env_var_exists_and_non_empty GLJ_ROUTE_HOLD_MARGIN] ? $::env(GLJ_ROUTE_HOLD_MARGIN) : 2 }]
set hold_passes [expr { [env_var_exists_and_non_empty GLJ_ROUTE_HOLD_PASSES] ? $::env(GLJ_ROUTE_HOLD_PASSES) : 3 }]
set hold_spef $::env(RESULTS_DIR)/5_2_route_hold.spef

proc route_hold_extract { spef } {
  log_cmd extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $spef
  read_spef $spef
}

proc route_hold_slack { } {
  set path_ends [find_timing_paths -path_delay min -group_path_count 1]
  if { [llength $path_ends] == 0 } {
    error "pnr_route_hold: no hold path"
  }
  return [sta::time_sta_ui [[lindex $path_ends 0] slack]]
}

# Extraction
define_process_corner -ext_model_index 0 X
route_hold_extract $hold_spef
set hold_slack [route_hold_slack]
puts [format "Hold after detailed route: worst slack %.2f ps" $hold_slack]

# Repair, legalise and reroute the touched nets
set hold_pass 0
while { $hold_slack < 0 && $hold_pass < $hold_passes } {
  incr hold_pass
  if { [env_var_exists_and_non_empty DONT_USE_CELLS] } {
    set_dont_use $::env(DONT_USE_CELLS)
  }
  log_cmd repair_timing -hold -hold_margin $hold_margin -verbose

  log_cmd global_route -start_incremental
  log_cmd detailed_placement
  check_placement -verbose
  log_cmd global_route -end_incremental

  log_cmd detailed_route {*}$::all_args

  route_hold_extract $hold_spef
  set hold_slack [route_hold_slack]
  puts [format "Hold after repair pass %d: worst slack %.2f ps" $hold_pass $hold_slack]
}

file delete $hold_spef
