`verilator_config
// cocotb reaches only the testbench ports, so only they are public
public_flat_rw -module "cps_tb_top" -var "*"
// The reset synchronizers are set high before the first reset so that it makes a falling edge
public_flat_rw -module "cps_rst_sync" -var "rst_sync_q"
