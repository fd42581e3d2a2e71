# The fault sits in the top-level glue, so the unchanged submodules stay black
# boxes: their outputs are shared inputs of the proof and their inputs are compared
[gold]
read_slang {gold:common/macros.f} {gold:rsp/rsp.f} {wrapper} --blackboxed-module cps_rsp_prefetch --blackboxed-module cps_rsp_ctl --blackboxed-module cps_rsp_place --blackboxed-module cps_rsp_ack --blackboxed-module cps_fifo --top cps_rsp_masked
prep -top cps_rsp_masked

[gate]
read_slang {gate:common/macros.f} {gate:rsp/rsp.f} {wrapper} --blackboxed-module cps_rsp_prefetch --blackboxed-module cps_rsp_ctl --blackboxed-module cps_rsp_place --blackboxed-module cps_rsp_ack --blackboxed-module cps_fifo --top cps_rsp_masked
prep -top cps_rsp_masked

# The mutated nets differ by construction and stay unmatched; the masked
# outputs are compared, in one partition with the nets their mask reads
[match *]
gold-nomatch rsp_ctx_req_o_raw
gate-nomatch rsp_ctx_req_o_raw
gold-nomatch u_dut.rsp_ctx_req_o
gate-nomatch u_dut.rsp_ctx_req_o
gold-nomatch u_dut.peek_req
gate-nomatch u_dut.peek_req

[partition *]
merge rsp_ctx_req_name_o,rsp_ctx_req_data_o

[strategy sat]
use sat
depth 5
