# ============================================================================
# reset_release.tcl
# Times reset release from clock tree synthesis on
# ============================================================================

# The false path from rst_n holds only until placement has buffered the reset
# net. It is removed before clock tree synthesis, so 4_cts.sdc and the SDC of
# every later stage time recovery and removal of every reset flop.
if {!$::sta_recovery_removal_checks_enabled} {
  error "reset_release: recovery and removal checks are disabled"
}

unset_path_exceptions -from [get_ports rst_n]

# Stop if the exception did not match and rst_n is still untimed
set reset_ends [find_timing_paths -path_delay max -from [get_ports rst_n] \
  -to [all_registers -async_pins] -group_path_count 1 -endpoint_path_count 1]
if {[llength $reset_ends] == 0} {
  error "reset_release: no path from rst_n to a reset pin is timed"
}
