-f common/common.f
ctx/cps_ctx_pkg.sv
ctx/cps_ctx_lock.sv
ctx/cps_ctx_port.sv
ctx/cps_ctx_tags.sv
ctx/cps_ctx_fill.sv
ctx/cps_ctx_wb.sv
ctx/cps_ctx_bank.sv
ctx/cps_ctx_ah.sv
ctx/cps_ctx.sv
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
txb/cps_txb_pkg.sv
txb/cps_txb_jobq.sv
txb/cps_txb_ackq.sv
txb/cps_txb_sel.sv
txb/cps_txb_kill.sv
txb/cps_txb_hdr.sv
txb/cps_txb_fmt.sv
txb/cps_txb_out.sv
txb/cps_txb.sv
rxp/cps_rxp_pkg.sv
rxp/cps_rxp_in.sv
rxp/cps_rxp_icrc.sv
rxp/cps_rxp_parse.sv
rxp/cps_rxp_check.sv
rxp/cps_rxp_disp.sv
rxp/cps_rxp_buf.sv
rxp/cps_rxp.sv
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
rdr/cps_rdr_pkg.sv
rdr/cps_rdr_replay.sv
rdr/cps_rdr_atomic.sv
rdr/cps_rdr_hdr.sv
rdr/cps_rdr_win.sv
rdr/cps_rdr_ring.sv
rdr/cps_rdr_out.sv
rdr/cps_rdr_defer.sv
rdr/cps_rdr_spill.sv
rdr/cps_rdr_sort.sv
rdr/cps_rdr_arb.sv
rdr/cps_rdr.sv
rqc/cps_rqc_pkg.sv
rqc/cps_rqc_intake.sv
rqc/cps_rqc_lane.sv
rqc/cps_rqc_decide.sv
rqc/cps_rqc_stop.sv
rqc/cps_rqc_exec.sv
rqc/cps_rqc_wheel.sv
rqc/cps_rqc.sv
mtt/cps_mtt_int_pkg.sv
mtt/cps_mtt_keys.sv
mtt/cps_mtt_xlate.sv
mtt/cps_mtt_port.sv
mtt/cps_mtt_pipe.sv
mtt/cps_mtt_inv.sv
mtt/cps_mtt.sv
dma/cps_dma_int_pkg.sv
dma/cps_dma_rd_order.sv
dma/cps_dma_rd_front.sv
dma/cps_dma_rd_issue.sv
dma/cps_dma_rd_route.sv
dma/cps_dma_land.sv
dma/cps_dma_wr_track.sv
dma/cps_dma_wr.sv
dma/cps_dma_fence.sv
dma/cps_dma.sv
cqe/cps_cqe_pkg.sv
cqe/cps_cqe_wr.sv
cqe/cps_cqe_flush.sv
cqe/cps_cqe.sv
top/cps_engine.sv
