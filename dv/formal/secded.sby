[tasks]
word32

[options]
mode prove
depth 1
timeout 1200

[engines]
smtbmc yices

[script]
word32: read_slang -I rtl --top asg_secded_formal -G DATA_W=32 asg_secded_enc.v asg_secded_dec.v secded.sv
prep -top asg_secded_formal

[files]
rtl/asg_secded.vh rtl/asg_secded.vh
rtl/asg_secded_enc.v
rtl/asg_secded_dec.v
dv/formal/secded.sv
