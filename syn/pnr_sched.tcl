# MACRO PLACEMENT
# The two pending queue macros sit against the left edge, one at the bottom and one at the top, with
# their pins turned towards the channel between them, where the scheduler logic is placed.
place_macro -macro_name {u_pending.g_bank\[0\].u_sram.g_1024x64.u_macro} -location {40.26 42.68} -orientation R180
place_macro -macro_name {u_pending.g_bank\[1\].u_sram.g_1024x64.u_macro} -location {40.26 1268.94} -orientation MY
