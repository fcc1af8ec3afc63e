# ============================================================================
# synth_report.tcl
# Per-unit slack, cell and macro counts after floorplan
# ============================================================================
#
# Run by the flow's run target, so RESULTS_DIR and the library settings are
# in the environment. GLJ_REPORT names the report file.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_floorplan.odb 2_floorplan.sdc

set report_file $::env(GLJ_REPORT)
set reset_port i_rst_n
set top_level "(top)"

# ============================================================================
# Units
# ============================================================================

# A unit is the first level of the flattened instance names.
proc unit_of { name } {
  set separator [string first . $name]
  set slash [string first / $name]
  if { $separator < 0 || ($slash >= 0 && $slash < $separator) } {
    set separator $slash
  }
  if { $separator < 0 } {
    return $::top_level
  }
  return [string range $name 0 [expr { $separator - 1 }]]
}

set block [ord::get_db_block]
array set cell_count {}
array set flop_count {}
array set macro_count {}
array set cell_area {}
set total_cells 0
set total_flops 0
set total_macros 0

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  # Tap and filler cells carry no logic.
  if { [string match CORE_WELLTAP* [$master getType]] || [$master isFiller] } {
    continue
  }
  set unit [unit_of [$inst getName]]
  if { ![info exists cell_count($unit)] } {
    set cell_count($unit) 0
    set flop_count($unit) 0
    set macro_count($unit) 0
    set cell_area($unit) 0.0
  }
  if { [$master isBlock] } {
    incr macro_count($unit)
    incr total_macros
  } else {
    incr cell_count($unit)
    incr total_cells
    if { [$master isSequential] } {
      incr flop_count($unit)
      incr total_flops
    }
  }
  set area [expr { [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]] }]
  set cell_area($unit) [expr { $cell_area($unit) + $area }]
}

# ============================================================================
# Slack
# ============================================================================

# The reset is unbuffered before placement, so its paths are left out.
if { [llength [get_ports -quiet $reset_port]] } {
  set_false_path -from [get_ports $reset_port]
}

proc worst_slack { direction cells } {
  if { [llength $cells] == 0 } {
    return "-"
  }
  set path_ends [find_timing_paths $direction $cells -path_delay max -group_path_count 1]
  if { [llength $path_ends] == 0 } {
    return "-"
  }
  set slack [[lindex $path_ends 0] slack]
  return [format "%.0f" [sta::time_sta_ui $slack]]
}

# ============================================================================
# Report
# ============================================================================

set channel [open $report_file w]
puts $channel "Design $::env(DESIGN_NAME), corner $::env(CORNER), after floorplan"
puts $channel "Slack in ps at setup, paths from $reset_port excluded"
puts $channel ""
puts $channel [format "%-24s %10s %8s %8s %12s %12s %12s" \
  Unit Cells Flops Macros "Area um2" "Slack to" "Slack from"]

foreach unit [lsort [array names cell_count]] {
  if { $unit eq $top_level } {
    set cells [get_cells -quiet *]
    set unit_cells {}
    foreach cell $cells {
      if { [unit_of [get_full_name $cell]] eq $top_level } {
        lappend unit_cells $cell
      }
    }
  } else {
    set unit_cells [get_cells -quiet "$unit.*"]
    if { [llength $unit_cells] == 0 } {
      set unit_cells [get_cells -quiet "$unit/*"]
    }
  }
  puts $channel [format "%-24s %10d %8d %8d %12.1f %12s %12s" $unit \
    $cell_count($unit) $flop_count($unit) $macro_count($unit) $cell_area($unit) \
    [worst_slack -to $unit_cells] [worst_slack -from $unit_cells]]
}

# ============================================================================
# Worst path into each unit
# ============================================================================

puts $channel ""
puts $channel [format "%-24s %9s  %s" Unit "Slack" "Start point -> end point"]
foreach unit [lsort [array names cell_count]] {
  if { $unit eq $top_level } {
    continue
  }
  set unit_cells [get_cells -quiet "$unit.*"]
  if { [llength $unit_cells] == 0 } {
    set unit_cells [get_cells -quiet "$unit/*"]
  }
  if { [llength $unit_cells] == 0 } {
    continue
  }
  set path_ends [find_timing_paths -to $unit_cells -path_delay max -group_path_count 1]
  if { [llength $path_ends] == 0 } {
    continue
  }
  set path_end [lindex $path_ends 0]
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  puts $channel [format "%-24s %9.0f  %s -> %s" $unit \
    [sta::time_sta_ui [$path_end slack]] $start $end]
}

set worst [sta::worst_slack_cmd max]
puts $channel ""
puts $channel [format "Total cells %d, flops %d, macros %d, worst slack %.0f ps" \
  $total_cells $total_flops $total_macros [sta::time_sta_ui $worst]]

# ============================================================================
# Sign-off slack
# ============================================================================

# Setup and hold at both corners, with the clock still ideal before clock
# tree synthesis and without hold repair. Hold is signed off on the layout
# after the clock tree and hold repair, so only a negative setup slack fails
# the report, after it is written.
puts $channel ""
set misses {}
foreach corner { WC BC } {
  foreach { min_max check } { max setup min hold } {
    set path_ends [find_timing_paths -path_delay $min_max -corner $corner -group_path_count 1]
    if { [llength $path_ends] == 0 } {
      close $channel
      error "synth_report: no $check path at corner $corner"
    }
    set slack [sta::time_sta_ui [[lindex $path_ends 0] slack]]
    if { $check == "hold" } {
      puts $channel [format "Worst %s slack at %s %.2f ps (ideal clock, before repair, not gated)" \
        $check $corner $slack]
      continue
    }
    puts $channel [format "Worst %s slack at %s %.2f ps (ideal clock)" $check $corner $slack]
    if { $slack < 0 } {
      lappend misses [format "%s %.2f ps at %s" $check $slack $corner]
    }
  }
}
close $channel

if { [llength $misses] } {
  error "synth_report: negative slack, [join $misses {, }]"
}
