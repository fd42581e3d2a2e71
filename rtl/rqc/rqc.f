-f common/common.f
sch/cps_sch_pkg.sv
rsp/cps_rsp_pkg.sv
rsp/cps_rsp_wrfail.sv
rsp/cps_rsp_cqeq.sv
rsp/cps_rsp_place.sv
rqc/cps_rqc_pkg.sv
rqc/cps_rqc_intake.sv
rqc/cps_rqc_lane.sv
rqc/cps_rqc_decide.sv
rqc/cps_rqc_stop.sv
rqc/cps_rqc_exec.sv
rqc/cps_rqc_wheel.sv
rqc/cps_rqc.sv
