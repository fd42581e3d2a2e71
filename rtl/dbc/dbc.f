-f common/common.f
dbc/cps_dbc_pkg.sv
dbc/cps_dbc_axil.sv
dbc/cps_dbc_cfg_reg.sv
dbc/cps_dbc_regs.sv
dbc/cps_dbc_cnt.sv
dbc/cps_dbc_edit.sv
dbc/cps_dbc_load.sv
dbc/cps_dbc_port.sv
dbc/cps_dbc_take.sv
dbc/cps_dbc_start.sv
dbc/cps_dbc_seq.sv
dbc/cps_dbc_host.sv
dbc/cps_dbc.sv
