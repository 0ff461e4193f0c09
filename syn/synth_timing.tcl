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
