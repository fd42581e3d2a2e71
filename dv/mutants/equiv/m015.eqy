[gold]
read_slang {gold:ctx/ctx.f} {wrapper} --top cps_ctx_tags_masked
prep -top cps_ctx_tags_masked

[gate]
read_slang {gate:ctx/ctx.f} {wrapper} --top cps_ctx_tags_masked
prep -top cps_ctx_tags_masked

# The mutated nets differ by construction and stay unmatched; the masked
# outputs are compared, in one partition with the nets their mask reads
[match *]
gold-nomatch res_o_raw
gate-nomatch res_o_raw
gold-nomatch u_dut.res_o
gate-nomatch u_dut.res_o

[partition *]
merge res_line_o,res_rest_o

[strategy sat]
use sat
depth 5
