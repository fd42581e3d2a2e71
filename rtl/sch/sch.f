-f common/common.f
sch/cps_sch_pkg.sv
sch/cps_sch_store.sv
sch/cps_sch_list.sv
sch/cps_sch_recov.sv
sch/cps_sch_residency.sv
sch/cps_sch_table.sv
sch/cps_sch_fetch.sv
sch/cps_sch_seg.sv
sch/cps_sch_lane.sv
sch/cps_sch_txq.sv
sch/cps_sch_issue.sv
sch/cps_sch_walk.sv
sch/cps_sch_wake.sv
sch/cps_sch_adm.sv
sch/cps_sch.sv
