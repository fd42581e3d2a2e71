-f common/common.f
sch/cps_sch_pkg.sv
rqc/cps_rqc.sv
