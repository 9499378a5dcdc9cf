[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 32
multiclock off
timeout 1200

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D ASG_BEHAVIOURAL_RAM --top asg_spk -G MAX_WIDTH=16 -G SPK_ROWS=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_fifo.v asg_spk_walk.v asg_spk_rows.v asg_spk.v spk_order.sv
cover: read_slang -D ASG_BEHAVIOURAL_RAM -D SPK_FORMAL_COVER --top asg_spk -G MAX_WIDTH=16 -G SPK_ROWS=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_fifo.v asg_spk_walk.v asg_spk_rows.v asg_spk.v spk_order.sv
prep -top asg_spk
prove: chformal -cover -remove
cover: chformal -assert -remove
flatten
setundef -undriven -anyseq
opt_clean
select -set cone t:$check %ci*
delete @cone %n c:* %i
opt_clean

[files]
rtl/asg_defs.vh
rtl/asg_secded.vh
rtl/asg_secded_enc.v
rtl/asg_secded_dec.v
rtl/asg_ram_array.v
rtl/asg_ram_read.v
rtl/asg_ram_1p.v
rtl/asg_fifo.v
rtl/asg_spk_walk.v
rtl/asg_spk_rows.v
rtl/asg_spk.v
dv/formal/spk_order.sv
