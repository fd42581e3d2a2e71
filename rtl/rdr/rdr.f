-f common/common.f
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
