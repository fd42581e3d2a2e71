-f common/common.f
rsp/cps_rsp_pkg.sv
rsp/cps_rsp_rwqe_cache.sv
rsp/cps_rsp_prefetch.sv
rsp/cps_rsp_decide.sv
rsp/cps_rsp_keychk.sv
rsp/cps_rsp_ctl.sv
rsp/cps_rsp_wrfail.sv
rsp/cps_rsp_cqeq.sv
rsp/cps_rsp_place.sv
rsp/cps_rsp_ack.sv
rsp/cps_rsp_hold.sv
rsp/cps_rsp_inv.sv
rsp/cps_rsp.sv
