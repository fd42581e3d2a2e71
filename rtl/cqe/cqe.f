-f common/common.f
cqe/cps_cqe.sv
