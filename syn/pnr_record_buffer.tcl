# MACRO PLACEMENT
# The macro pins sit on one long edge, so the macros face each other in pairs across two channels
# with their backs to the core edges and to each other. The even macros hold the low half of every
# row and stay around the lower channel, the odd ones around the upper, so that a half's write data,
# read mux and ports never leave their channel.
foreach {m x y orient} {
  0 60.00  30.24   MX
  2 895.68 30.24   MX
  4 60.00  529.20  R0
  6 895.68 529.20  R0
  1 60.00  876.96  MX
  3 895.68 876.96  MX
  5 60.00  1375.92 R0
  7 895.68 1375.92 R0
} {
  place_macro -macro_name [format {g_macro\[%d\].u_sram.g_1024x64.u_macro} $m] \
    -location [list $x $y] -orientation $orient
}
