# ============================================================================
# constraint.sdc
# Clock, port delays and exceptions for csh_nvme
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
# The flow takes the abc target period from a line of exactly this form
set clk_period 3125

create_clock -name core_clk -period $clk_period [get_ports clk]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# Every partner (PCIe user side, back end, buffer SRAM fabric, management core)
# is registered at its boundary on the same clock. A third of the period is
# left to its clock-to-output or setup time and the route between the blocks.
# The minimum input delay is the fast-corner clock-to-output of that flop with
# no wire credit. The minimum output delay is minus the hold time of the
# receiving flop, so hold is met at its pin without any wire delay.
# The timing scripts and the layout report read the input_delay_max line as
# text for the port budget of a unit, so it must keep exactly this form.
set input_delay_max   1000
set input_delay_min   20
set output_delay_max  1000
set output_delay_min  -20

set clock_object [get_clocks core_clk]
set data_inputs  [all_inputs -no_clocks]

# Every partner sits on the same clock tree, so port delays count from the
# clock as it reaches a flop of this design, not from the ideal edge at clk.
# Without this, the tree's insertion delay appears as a hold violation on
# every input after clock tree synthesis. Before the tree exists the
# reference flop sees the ideal clock, and nothing changes.
set reference_flops [get_cells -quiet -filter "ref_name =~ DFF*" *]
if {[llength $reference_flops] > 0} {
  set reference_pin [get_pins [get_full_name [lindex $reference_flops 0]]/CLK]
  set delay_options [list -clock $clock_object -reference_pin $reference_pin]
} else {
  set delay_options [list -clock $clock_object]
}

set_input_delay  -max $input_delay_max  {*}$delay_options $data_inputs
set_input_delay  -min $input_delay_min  {*}$delay_options $data_inputs
set_output_delay -max $output_delay_max {*}$delay_options [all_outputs]
set_output_delay -min $output_delay_min {*}$delay_options [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------
# rst_n drives only asynchronous reset pins, on one unbuffered net until
# placement buffers the port and repair_design builds its buffer tree, so
# recovery and removal are not timed before then. syn/reset_release.tcl
# removes this exception ahead of clock tree synthesis, and every later stage
# times both checks at both corners.
set_false_path -from [get_ports rst_n] -to [all_registers -async_pins]
