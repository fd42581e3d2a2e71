-f common/common.f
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
