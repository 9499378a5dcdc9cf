[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 45
multiclock off

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv
prep -top asg_sgm

[files]
rtl/asg_defs.vh rtl/asg_defs.vh
rtl/asg_secded.vh rtl/asg_secded.vh
rtl/asg_secded_enc.v
rtl/asg_secded_dec.v
rtl/asg_ram_array.v
rtl/asg_ram_read.v
rtl/asg_ram_1p.v
rtl/asg_sgm_min.v
rtl/asg_sgm_lr.v
rtl/asg_sgm_p2.v
rtl/asg_sgm_hpath.v
rtl/asg_sgm_rpath.v
rtl/asg_sgm.v
dv/formal/sgm_bound.sv
