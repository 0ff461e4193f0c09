# ============================================================================
# synth_timing.tcl
# Post-synthesis timing at both corners
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_file $::env(REPORTS_DIR)/synth_timing.rpt
set path_count  10

# ----------------------------------------------------------------------------
# Summary lines
# ----------------------------------------------------------------------------
# Clocks are ideal and nets have no wire load before placement, so these
# figures measure logic depth only. The slack comes back in seconds.
proc scene_slack_ps { scene min_max } {
  return [format %.1f [expr {[sta::worst_slack_scene [sta::find_scene $scene] $min_max] * 1e12}]]
}

puts "synth_timing setup WC [scene_slack_ps WC max]"
puts "synth_timing hold BC [scene_slack_ps BC min]"

# ----------------------------------------------------------------------------
# Paths between units
# ----------------------------------------------------------------------------
# Units are laid out one by one, and each assumes that the partner across any
# of its ports takes at most the maximum input delay of constraint.sdc. A path
# from a flop of one unit to a flop or macro of another is timed in full by
# the layouts only when it is within that budget, or when at each boundary it
# crosses one side is, which port_paths.tcl measures per unit. The length is
# the clock period less the slack, so it counts clock-to-output and setup.
# Flops keep their unit prefix in the flattened netlist, and cells without
# one count as top level.
source [file join [file dirname [info script]] port_paths.tcl]

set cross_budget_ps [sdc_port_delay_ps]
set period_ps       [get_property [get_clocks core_clk] period]
set cross_limit_ps  [expr {$period_ps - $cross_budget_ps}]

proc unit_of_pin { pin } {
  if {[regexp {^\\?(u_[a-z]+)\.} [get_full_name $pin] -> unit]} {
    return $unit
  }
  return top
}

set unit_clock_pins [dict create]
foreach pin [all_registers -clock_pins] {
  dict lappend unit_clock_pins [unit_of_pin $pin] $pin
}

set cross_worst [dict create]
dict for {unit pins} $unit_clock_pins {
  if {$unit eq "top"} {
    continue
  }
  set path_ends [find_timing_paths -path_delay max -scenes WC -from $pins \
    -slack_max $cross_limit_ps -group_path_count 100000 -endpoint_path_count 1]
  foreach path_end $path_ends {
    set end_unit [unit_of_pin [$path_end pin]]
    if {$end_unit eq $unit || $end_unit eq "top"} {
      continue
    }
    set length_ps [expr {$period_ps - [$path_end slack] * 1e12}]
    set pair "$unit $end_unit"
    if {![dict exists $cross_worst $pair] || $length_ps > [lindex [dict get $cross_worst $pair] 0]} {
      dict set cross_worst $pair [list $length_ps [get_full_name [$path_end pin]]]
    }
  }
}

puts "synth_timing cross_pairs [dict size $cross_worst] over $cross_budget_ps"
dict for {pair worst} $cross_worst {
  puts [format "synth_timing cross %s %.1f %s" $pair {*}$worst]
}

# ----------------------------------------------------------------------------
# Path reports
# ----------------------------------------------------------------------------
report_checks -path_delay max -scenes WC -group_path_count $path_count \
  -endpoint_path_count 1 -format summary > $report_file
report_checks -path_delay max -scenes WC -from [all_registers -clock_pins] \
  -group_path_count $path_count -endpoint_path_count 1 -format summary >> $report_file
report_checks -path_delay max -scenes WC -from [all_registers -clock_pins] \
  -fields {fanout} >> $report_file
report_checks -path_delay min -scenes BC -group_path_count $path_count \
  -endpoint_path_count 1 -format summary >> $report_file
