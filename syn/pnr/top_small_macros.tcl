# ============================================================================
# top_small_macros.tcl : places the small top's three blocks
# ============================================================================
# The blocks are placed and fixed before the macro placer runs, which then
# places the RAM macros in the band above them.
set block_row {
  u_gcm_tx    1.08
  u_key_store 405.08
  u_gcm_rx    637.08
}

foreach {instance x} $block_row {
  place_macro -macro_name $instance -location [list $x 1.08] -orientation R0
  [[ord::get_db_block] findInst $instance] setPlacementStatus FIRM
}
