# ============================================================================
# unit_parts.tcl
# Port parts of one synthesized unit
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

source [file join [file dirname [info script]] port_paths.tcl]
report_port_parts "unit_parts port" [sdc_port_delay_ps]
