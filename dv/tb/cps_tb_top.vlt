`verilator_config
// cocotb reaches only the testbench ports, so only they are public
public_flat_rw -module "cps_tb_top" -var "*"
