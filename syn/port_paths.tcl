# ============================================================================
# port_paths.tcl
# Unit logic on each port path at WC
# ============================================================================

# ----------------------------------------------------------------------------
# Port delay
# ----------------------------------------------------------------------------
# The SDC that the flow writes for later stages keeps no Tcl variables, so the
# maximum input delay is read as text from the SDC named by SDC_FILE.
proc sdc_port_delay_ps {} {
  if {![info exists ::env(SDC_FILE)] || $::env(SDC_FILE) eq {}} {
    error "port_paths: SDC_FILE is not set"
  }
  set sdc_file $::env(SDC_FILE)
  set handle [open $sdc_file r]
  set lines [split [read $handle] "\n"]
  close $handle

  set found [lsearch -all -inline -regexp $lines {^\s*set\s+input_delay_max(\s|$)}]
  if {[llength $found] != 1} {
    error "port_paths: $sdc_file has [llength $found] set input_delay_max lines, expected one"
  }
  if {![regexp {^\s*set\s+input_delay_max\s+([0-9]+(\.[0-9]+)?)\s*$} [lindex $found 0] -> delay_ps]} {
    error "port_paths: cannot read the value of '[string trim [lindex $found 0]]' in $sdc_file"
  }
  return $delay_ps
}

# ----------------------------------------------------------------------------
# Port parts
# ----------------------------------------------------------------------------
# A unit's part of a port path is the clock period less the partner's port
# delay less the slack, so it counts the clock-to-output and logic of an
# output, and the logic and setup of an input. The layout on the other side
# of the port assumes that this part is within the port delay.
proc port_bus_groups { ports } {
  set groups [dict create]
  foreach port $ports {
    set name [get_full_name $port]
    regsub {\[[0-9]+\]$} $name {} bus
    dict lappend groups $bus $port
  }
  return $groups
}

# An input bus that also feeds outputs straight through can have more port
# ends than the 200 worst, so the search then takes one more path than there
# are outputs and a flop or macro end is always among them.
proc worst_port_path { bus from to want_port_end } {
  set path_count 200
  if {$to eq {} && !$want_port_end} {
    set path_count [expr {max($path_count, [llength [all_outputs]] + 1)}]
  }
  set options [list -path_delay max -scenes WC -from $from \
    -group_path_count $path_count -endpoint_path_count 1]
  if {$to ne {}} {
    lappend options -to $to
  }
  set path_ends [find_timing_paths {*}$options]
  foreach path_end $path_ends {
    set end_name [get_full_name [$path_end pin]]
    set is_port [expr {[string first / $end_name] < 0}]
    if {$is_port == $want_port_end} {
      return [list [$path_end slack] $end_name]
    }
  }

  # Stop rather than drop a port whose worst paths all end on the other kind
  if {[llength $path_ends] >= $path_count} {
    error "port_paths: no path of the wanted kind among the $path_count worst of $bus"
  }
  return {}
}

# ----------------------------------------------------------------------------
# Paths through a unit
# ----------------------------------------------------------------------------
# The logic from an input bus to each output bus that it reaches, so that a
# path crossing two boundaries can be summed from the parts of every unit on
# it. Every output can end a path from the bus, so the search takes one path
# per output and misses none.
proc through_parts { ports period_ps partner_delay_ps } {
  set outputs [all_outputs]
  set parts   [dict create]
  set path_ends [find_timing_paths -path_delay max -scenes WC -from $ports -to $outputs \
    -group_path_count [expr {[llength $outputs] + 1}] -endpoint_path_count 1]
  foreach path_end $path_ends {
    regsub {\[[0-9]+\]$} [get_full_name [$path_end pin]] {} out_bus
    set logic [expr {$period_ps - 2 * $partner_delay_ps - [$path_end slack] * 1e12}]
    if {![dict exists $parts $out_bus] || $logic > [dict get $parts $out_bus]} {
      dict set parts $out_bus $logic
    }
  }
  return $parts
}

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
# Each input bus gives its own part and then its logic to every output bus it
# reaches, so a path through the unit is read from the same lines after
# synthesis and after layout.
proc report_port_parts { tag partner_delay_ps } {
  set period_ps [expr {[get_property [get_clocks core_clk] period]}]
  set budget_ps [expr {$period_ps - $partner_delay_ps}]
  set flop_clocks [all_registers -clock_pins]
  set worst [dict create in 0.0 out 0.0]

  dict for {bus ports} [port_bus_groups [all_inputs -no_clocks]] {
    set worst_path [worst_port_path $bus $ports {} 0]
    if {$worst_path ne {}} {
      set slack [lindex $worst_path 0]
      set part [expr {$budget_ps - $slack * 1e12}]
      puts [format "%s in %s %.1f" $tag $bus $part]
      dict set worst in [expr {max([dict get $worst in], $part)}]
    }
    dict for {out_bus logic} [through_parts $ports $period_ps $partner_delay_ps] {
      puts [format "%s through %s %s %.1f" $tag $bus $out_bus $logic]
    }
  }

  dict for {bus ports} [port_bus_groups [all_outputs]] {
    set worst_path [worst_port_path $bus $flop_clocks $ports 1]
    if {$worst_path ne {}} {
      set slack [lindex $worst_path 0]
      set part [expr {$budget_ps - $slack * 1e12}]
      puts [format "%s out %s %.1f" $tag $bus $part]
      dict set worst out [expr {max([dict get $worst out], $part)}]
    }
  }

  foreach side {in out} {
    puts [format "%s worst %s %.1f" $tag $side [dict get $worst $side]]
  }
}
