[gold]
read_slang {gold:rqc/rqc.f} --top cps_rqc
prep -top cps_rqc

[gate]
read_slang {gate:rqc/rqc.f} --top cps_rqc
prep -top cps_rqc

[strategy sat]
use sat
depth 5
