`verilator_config
// the testbench drives and reads the top-level ports, and presets the reset synchroniser at time zero
public_flat_rw -module "cpt_top" -var "*"
public_flat_rw -module "cpt_rst_sync" -var "sync_q"
