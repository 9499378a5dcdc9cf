[tasks]
row_bank

[options]
mode prove
depth 2
multiclock off
timeout 1200

[engines]
smtbmc yices

[script]
row_bank: read_slang -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_ram_1p -G DEPTH=16 -G WIDTH=32 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v ram_code.sv
prep -top asg_ram_1p

[files]
rtl/asg_secded.vh rtl/asg_secded.vh
rtl/asg_secded_enc.v
rtl/asg_secded_dec.v
rtl/asg_ram_array.v
rtl/asg_ram_read.v
rtl/asg_ram_1p.v
dv/formal/ram_code.sv
