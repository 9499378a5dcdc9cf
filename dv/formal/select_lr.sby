[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30
multiclock off
timeout 1200

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_select -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_fifo.v asg_select_min.v asg_select_div.v asg_select_wta.v asg_select_right.v asg_select.v select_lr.sv
prep -top asg_select
flatten
techmap
opt -fast
setundef -anyseq

[files]
rtl/asg_defs.vh rtl/asg_defs.vh
rtl/asg_fifo.v
rtl/asg_select_min.v
rtl/asg_select_div.v
rtl/asg_select_wta.v
rtl/asg_select_right.v
rtl/asg_select.v
dv/formal/select_lr.sv
