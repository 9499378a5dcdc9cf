[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 15
multiclock off
timeout 600

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_wr -G MAX_WIDTH=16 asg_fifo.v asg_wr_pack.v asg_wr.v wr_once.sv
prep -top asg_wr
flatten
techmap
opt -fast
setundef -anyseq
opt_clean
select -set cone t:$check %ci*
delete @cone %n c:* %i
opt_clean

[files]
rtl/asg_defs.vh rtl/asg_defs.vh
rtl/asg_fifo.v
rtl/asg_wr_pack.v
rtl/asg_wr.v
dv/formal/wr_once.sv
