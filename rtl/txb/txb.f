-f common/common.f
txb/cps_txb_pkg.sv
txb/cps_txb_jobq.sv
txb/cps_txb_ackq.sv
txb/cps_txb_sel.sv
txb/cps_txb_kill.sv
txb/cps_txb_hdr.sv
txb/cps_txb_fmt.sv
txb/cps_txb_out.sv
txb/cps_txb.sv
