# ============================================================================
# pnr_align.tcl : port clock and module settings of the layout
# ============================================================================
align_virtual_clocks -follow clk_port

# Copies of a kept module are sized and buffered alike and written once, so
# each module of the routed netlist is proved once
if {[info exists ::env(OPENROAD_HIERARCHICAL)] && $::env(OPENROAD_HIERARCHICAL)} {
  set_opt_config -keep_module_ports 1 -share_modules 1
}
