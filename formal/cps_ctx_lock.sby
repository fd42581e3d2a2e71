# Context line lock, 4 clients and 4 lines, unbounded proof by PDR

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top cps_ctx_lock_prove cps_ctx_lock.sv cps_ctx_lock_prove.sv
prep -top cps_ctx_lock_prove

[files]
../rtl/ctx/cps_ctx_lock.sv
cps_ctx_lock_prove.sv
