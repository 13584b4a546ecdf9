# =============================================================================
# timer_mgr.tcl : macro placement of the timer manager
# =============================================================================

# The two register-file tiles of the link RAM sit back to back in the middle
# of the core, pins facing out. Placed by the macro placer, one tile's pins
# faced the back of the other and the other's the die edge, and every router
# DRC violation of that layout lay on those two pin edges.
set tile_name {u_wheel.u_links.u_data_ram.g_macro.g_row\[%d\].g_col\[0\].g_128x64.u_tile}

place_macro -macro_name [format $tile_name 0] -location {85.0 80.0} -orientation R0
place_macro -macro_name [format $tile_name 1] -location {93.63 80.0} -orientation MY
