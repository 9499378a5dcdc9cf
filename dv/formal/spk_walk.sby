[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20
multiclock off
timeout 1200

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top asg_spk_walk -G MAX_WIDTH=16 -G SPK_ROWS=4 asg_spk_walk.v spk_walk.sv
prep -top asg_spk_walk
flatten
setundef -undriven -anyseq
opt_clean

[files]
rtl/asg_spk_walk.v
dv/formal/spk_walk.sv
