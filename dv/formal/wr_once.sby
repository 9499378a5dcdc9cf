[tasks]
share0 prove
share1 prove
share2 prove
share3 prove
share4 prove
share5 prove
share6 prove
share7 prove
share8 prove
share9 prove
share10 prove
share11 prove
share12 prove
cover
pass_pack pass
pass_order pass
pass_bus pass
pass_cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 150
cover: skip 125
cover: vcd_sim on
pass: mode prove
pass: depth 1
pass_cover: mode cover
pass_cover: depth 30
pass_cover: vcd_sim on
multiclock off
timeout 1200
pass_bus: timeout 2700

[engines]
prove: smtbmc --nopresat bitwuzla
cover: smtbmc boolector
pass: smtbmc --nopresat bitwuzla
pass_cover: smtbmc boolector

[script]
share0: read_slang -D ASG_BEHAVIOURAL_RAM -D WR_FORMAL_SHARE=0 -I rtl --top asg_wr -G MAX_WIDTH=16 asg_fifo.v asg_wr_pack.v asg_wr.v wr_once.sv
share1: read_slang -D ASG_BEHAVIOURAL_RAM -D WR_FORMAL_SHARE=1 -I rtl --top asg_wr -G MAX_WIDTH=16 asg_fifo.v asg_wr_pack.v asg_wr.v wr_once.sv
share2: read_slang -D ASG_BEHAVIOURAL_RAM -D WR_FORMAL_SHARE=2 -I rtl --top asg_wr -G MAX_WIDTH=16 asg_fifo.v asg_wr_pack.v asg_wr.v wr_once.sv
share3: read_slang -D ASG_BEHAVIOURAL_RAM -D WR_FORMAL_SHARE=3 -I rtl --top asg_wr -G MAX_WIDTH=16 asg_fifo.v asg_wr_pack.v asg_wr.v wr_once.sv
share4: read_slang -D ASG_BEHAVIOURAL_RAM -D WR_FORMAL_SHARE=4 -I rtl --top asg_wr -G MAX_WIDTH=16 asg_fifo.v asg_wr_pack.v asg_wr.v wr_once.sv
share5: read_slang -D ASG_BEHAVIOURAL_RAM -D WR_FORMAL_SHARE=5 -I rtl --top asg_wr -G MAX_WIDTH=16 asg_fifo.v asg_wr_pack.v asg_wr.v wr_once.sv
share6: read_slang -D ASG_BEHAVIOURAL_RAM -D WR_FORMAL_SHARE=6 -I rtl --top asg_wr -G MAX_WIDTH=16 asg_fifo.v asg_wr_pack.v asg_wr.v wr_once.sv
share7: read_slang -D ASG_BEHAVIOURAL_RAM -D WR_FORMAL_SHARE=7 -I rtl --top asg_wr -G MAX_WIDTH=16 asg_fifo.v asg_wr_pack.v asg_wr.v wr_once.sv
share8: read_slang -D ASG_BEHAVIOURAL_RAM -D WR_FORMAL_SHARE=8 -I rtl --top asg_wr -G MAX_WIDTH=16 asg_fifo.v asg_wr_pack.v asg_wr.v wr_once.sv
share9: read_slang -D ASG_BEHAVIOURAL_RAM -D WR_FORMAL_SHARE=9 -I rtl --top asg_wr -G MAX_WIDTH=16 asg_fifo.v asg_wr_pack.v asg_wr.v wr_once.sv
share10: read_slang -D ASG_BEHAVIOURAL_RAM -D WR_FORMAL_SHARE=10 -I rtl --top asg_wr -G MAX_WIDTH=16 asg_fifo.v asg_wr_pack.v asg_wr.v wr_once.sv
share11: read_slang -D ASG_BEHAVIOURAL_RAM -D WR_FORMAL_SHARE=11 -I rtl --top asg_wr -G MAX_WIDTH=16 asg_fifo.v asg_wr_pack.v asg_wr.v wr_once.sv
share12: read_slang -D ASG_BEHAVIOURAL_RAM -D WR_FORMAL_SHARE=12 -I rtl --top asg_wr -G MAX_WIDTH=16 asg_fifo.v asg_wr_pack.v asg_wr.v wr_once.sv
cover: read_slang -D ASG_BEHAVIOURAL_RAM -D WR_FORMAL_JOB -I rtl --top asg_wr -G MAX_WIDTH=16 asg_fifo.v asg_wr_pack.v asg_wr.v wr_once.sv
pass_pack: read_slang -D ASG_BEHAVIOURAL_RAM -D WR_PASS_PACK -I rtl --top asg_wr -G MAX_WIDTH=16 asg_fifo.v asg_wr_pack.v asg_wr.v wr_pass.sv
pass_order: read_slang -D ASG_BEHAVIOURAL_RAM -D WR_PASS_ORDER -I rtl --top asg_wr -G MAX_WIDTH=16 asg_fifo.v asg_wr_pack.v asg_wr.v wr_pass.sv
pass_bus: read_slang -D ASG_BEHAVIOURAL_RAM -D WR_PASS_BUS -I rtl --top asg_wr -G MAX_WIDTH=16 asg_fifo.v asg_wr_pack.v asg_wr.v wr_pass.sv
pass_cover: read_slang -D ASG_BEHAVIOURAL_RAM -D WR_PASS_COVER -I rtl --top asg_wr -G MAX_WIDTH=16 asg_fifo.v asg_wr_pack.v asg_wr.v wr_pass.sv
prep -top asg_wr
flatten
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
dv/formal/wr_pass.sv
