# ============================================================================
# pnr_timing.tcl
# Routed timing at both corners
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set report_file $::env(REPORTS_DIR)/pnr_timing.rpt
set path_count  10

# ----------------------------------------------------------------------------
# Parasitics
# ----------------------------------------------------------------------------
# Parasitics come from the global-route estimate, not from an extraction of
# the detailed routes, so the slack figures are estimates of the routed design.
estimate_parasitics -global_routing

# ----------------------------------------------------------------------------
# Summary lines
# ----------------------------------------------------------------------------
proc scene_slack_ps { scene min_max } {
  return [format %.1f [expr {[sta::worst_slack_scene [sta::find_scene $scene] $min_max] * 1e12}]]
}

# Recovery and removal are the checks on the asynchronous reset pins, so the
# worst of each is the worst path that ends on one of those pins. A corner
# with no such path prints none, which the layout report does not accept.
if {!$::sta_recovery_removal_checks_enabled} {
  error "pnr_timing: recovery and removal checks are disabled"
}
set reset_pins [all_registers -async_pins]

proc reset_slack_ps { scene min_max role } {
  set worst {}
  set path_ends [find_timing_paths -path_delay $min_max -scenes $scene -to $::reset_pins \
    -group_path_count 1 -endpoint_path_count 1]
  foreach path_end $path_ends {
    if {[$path_end check_role] eq $role && ($worst eq {} || [$path_end slack] < $worst)} {
      set worst [$path_end slack]
    }
  }
  if {$worst eq {}} {
    return none
  }
  return [format %.1f [expr {$worst * 1e12}]]
}

foreach scene {WC BC} {
  puts "pnr_timing setup $scene [scene_slack_ps $scene max]"
  puts "pnr_timing hold $scene [scene_slack_ps $scene min]"
  puts "pnr_timing recovery $scene [reset_slack_ps $scene max recovery]"
  puts "pnr_timing removal $scene [reset_slack_ps $scene min removal]"
}

# ----------------------------------------------------------------------------
# Port paths
# ----------------------------------------------------------------------------
# Each unit must keep its part of a path between units within the port delay
# that the partner unit was laid out with.
source [file join [file dirname [info script]] port_paths.tcl]
report_port_parts "pnr_timing port" [sdc_port_delay_ps]

# ----------------------------------------------------------------------------
# Path reports
# ----------------------------------------------------------------------------
foreach scene {WC BC} {
  report_checks -path_delay max -scenes $scene -group_path_count $path_count \
    -endpoint_path_count 1 -format summary >> $report_file
  report_checks -path_delay min -scenes $scene -group_path_count $path_count \
    -endpoint_path_count 1 -format summary >> $report_file
}
report_checks -path_delay max -scenes WC -fields {fanout} >> $report_file
foreach scene {WC BC} {
  report_checks -path_delay max -scenes $scene -to $reset_pins >> $report_file
  report_checks -path_delay min -scenes $scene -to $reset_pins >> $report_file
}

# ----------------------------------------------------------------------------
# Unrouted signal nets
# ----------------------------------------------------------------------------
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial]} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts "pnr_timing unrouted $unrouted"
