# Wrapped PSN comparison, full proof over all input pairs

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 1

[engines]
smtbmc yices

[script]
read_slang --top cps_psn_cmp_prove cps_pkg.sv cps_psn_cmp.sv cps_psn_cmp_prove.sv
prep -top cps_psn_cmp_prove

[files]
../rtl/pkg/cps_pkg.sv
../rtl/common/cps_psn_cmp.sv
cps_psn_cmp_prove.sv
