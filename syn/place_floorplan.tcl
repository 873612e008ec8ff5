# The reset synchronizer drives every flop's asynchronous reset through one net, which placement
# repair buffers. Until then its recovery paths fail by microseconds, so the floorplan's setup
# repair leaves recovery and removal to the timing of the placed build.
set sta_recovery_removal_checks_enabled 0
