chk/cps_axi4_chk.sv
chk/cps_axil_chk.sv
chk/cps_axis_chk.sv
chk/cps_cqe_chk.sv
chk/cps_ctx_chk.sv
chk/cps_ctx_lock_chk.sv
chk/cps_dbc_chk.sv
chk/cps_dma_chk.sv
chk/cps_dma_rd_front_chk.sv
chk/cps_fifo_chk.sv
chk/cps_mtt_chk.sv
chk/cps_psn_cmp_chk.sv
chk/cps_ram_1r1w_chk.sv
chk/cps_ram_sp_chk.sv
chk/cps_rdr_chk.sv
chk/cps_rqc_chk.sv
chk/cps_rsp_chk.sv
chk/cps_rsp_place_chk.sv
chk/cps_rsp_hold_chk.sv
chk/cps_rxp_chk.sv
chk/cps_sch_chk.sv
chk/cps_shift_q_chk.sv
chk/cps_txb_chk.sv
