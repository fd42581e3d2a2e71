-f common/common.f
mtt/cps_mtt_int_pkg.sv
mtt/cps_mtt_keys.sv
mtt/cps_mtt_xlate.sv
mtt/cps_mtt_port.sv
mtt/cps_mtt_pipe.sv
mtt/cps_mtt_inv.sv
mtt/cps_mtt.sv
