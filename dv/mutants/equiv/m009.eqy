[gold]
read_slang {gold:dbc/dbc.f} {wrapper} --top cps_dbc_edit_masked
prep -top cps_dbc_edit_masked

[gate]
read_slang {gate:dbc/dbc.f} {wrapper} --top cps_dbc_edit_masked
prep -top cps_dbc_edit_masked

# The mutated nets differ by construction and stay unmatched; the masked
# outputs are compared, in one partition with the nets their mask reads
[match *]
gold-nomatch line_o_raw
gate-nomatch line_o_raw
gold-nomatch u_dut.line_o
gate-nomatch u_dut.line_o
gold-nomatch reachable
gate-nomatch reachable
gold-nomatch u_dut.banks_o
gate-nomatch u_dut.banks_o

[partition *]
merge line_o,banks_o

[strategy sat]
use sat
depth 5
