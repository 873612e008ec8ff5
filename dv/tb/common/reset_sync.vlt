`verilator_config
// Bench access to the reset synchronizer flops, see dv/tb/common/reset_sync.h
public_flat_rw -module "sgt_rst_sync" -var "release_q*"
