-f common/common.f
cqe/cps_cqe_pkg.sv
cqe/cps_cqe_wr.sv
cqe/cps_cqe_flush.sv
cqe/cps_cqe.sv
