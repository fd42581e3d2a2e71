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
