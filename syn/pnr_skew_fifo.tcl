# MACRO PLACEMENT
# The two macros sit against the left edge, one at the bottom and one at the top, with their pins
# turned towards the channel between them, where the FIFO logic is placed.
place_macro -macro_name {u_sram_even.g_512x64.u_macro} -location {40.26 42.68} -orientation R180
place_macro -macro_name {u_sram_odd.g_512x64.u_macro} -location {40.26 1111.66} -orientation MY
