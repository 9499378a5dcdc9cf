[tasks]
word32
word7
word8
word16
word48
word14
word26
word11
word5
word4

[options]
mode prove
depth 1
timeout 1200

[engines]
abc pdr

[script]
word32: read_slang -I rtl --top asg_secded_formal -G DATA_W=32 asg_secded_enc.v asg_secded_dec.v secded.sv
word7: read_slang -I rtl --top asg_secded_formal -G DATA_W=7 asg_secded_enc.v asg_secded_dec.v secded.sv
word8: read_slang -I rtl --top asg_secded_formal -G DATA_W=8 asg_secded_enc.v asg_secded_dec.v secded.sv
word16: read_slang -I rtl --top asg_secded_formal -G DATA_W=16 asg_secded_enc.v asg_secded_dec.v secded.sv
word48: read_slang -I rtl --top asg_secded_formal -G DATA_W=48 asg_secded_enc.v asg_secded_dec.v secded.sv
word14: read_slang -I rtl --top asg_secded_formal -G DATA_W=14 asg_secded_enc.v asg_secded_dec.v secded.sv
word26: read_slang -I rtl --top asg_secded_formal -G DATA_W=26 asg_secded_enc.v asg_secded_dec.v secded.sv
word11: read_slang -I rtl --top asg_secded_formal -G DATA_W=11 asg_secded_enc.v asg_secded_dec.v secded.sv
word5: read_slang -I rtl --top asg_secded_formal -G DATA_W=5 asg_secded_enc.v asg_secded_dec.v secded.sv
word4: read_slang -I rtl --top asg_secded_formal -G DATA_W=4 asg_secded_enc.v asg_secded_dec.v secded.sv
prep -top asg_secded_formal

[files]
rtl/asg_secded.vh rtl/asg_secded.vh
rtl/asg_secded_enc.v
rtl/asg_secded_dec.v
dv/formal/secded.sv
