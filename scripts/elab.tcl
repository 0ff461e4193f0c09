# ============================================================================
# elab.tcl
# Yosys elaboration and structural checks
# ============================================================================

set flist [expr {[info exists ::env(ELAB_FLIST)] ? $::env(ELAB_FLIST) : "rtl/csh_nvme.f"}]
set top   [expr {[info exists ::env(ELAB_TOP)]   ? $::env(ELAB_TOP)   : "csh_nvme"}]
set macro_flist "rtl/csh_macros_sim.f"

foreach required [list $flist $macro_flist] {
  if {![file exists $required]} {
    error "elab: file list $required is missing"
  }
}

# ----------------------------------------------------------------------------
# Macro models as black boxes
# ----------------------------------------------------------------------------
set blackbox_args {}
set handle [open $macro_flist r]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  lappend blackbox_args --blackboxed-module [file rootname [file tail $line]]
}
close $handle

# ----------------------------------------------------------------------------
# Read and elaborate
# ----------------------------------------------------------------------------
yosys read_slang -f $flist -f $macro_flist --top $top {*}$blackbox_args
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# ----------------------------------------------------------------------------
# Structural checks
# ----------------------------------------------------------------------------
# Latches of any kind, before and after techmapping of the generic cells
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_SR_*

# Undriven and multiply driven nets, and combinational loops
yosys check -assert

yosys stat
