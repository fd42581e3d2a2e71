# Context line lock, 3 clients (one with three holder slots) and 4 lines, unbounded proof by PDR.
# With 4 clients the proof ran past its 20-minute limit.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top cps_ctx_lock_prove cps_ctx_lock.sv cps_ctx_lock_prove.sv
prep -top cps_ctx_lock_prove

[files]
../rtl/ctx/cps_ctx_lock.sv
cps_ctx_lock_prove.sv
