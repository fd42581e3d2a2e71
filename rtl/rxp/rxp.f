-f common/common.f
rxp/cps_rxp_pkg.sv
rxp/cps_rxp_in.sv
rxp/cps_rxp_icrc.sv
rxp/cps_rxp_parse.sv
rxp/cps_rxp_check.sv
rxp/cps_rxp_disp.sv
rxp/cps_rxp_buf.sv
rxp/cps_rxp.sv
