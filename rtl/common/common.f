pkg/cps_pkg.sv
common/cps_rst_sync.sv
common/cps_skid.sv
common/cps_fifo.sv
common/cps_shift_q.sv
common/cps_rr_arb.sv
common/cps_ram_sp_tile.sv
common/cps_ram_sp.sv
common/cps_ram_1r1w_tile.sv
common/cps_ram_1r1w.sv
common/cps_crc32_512.sv
common/cps_psn_cmp.sv
