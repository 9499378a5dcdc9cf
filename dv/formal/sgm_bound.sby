[tasks]
left0 left
left1 left
left2 left
left3 left
left4 left
left5 left
left6 left
rows
cover

[options]
left: mode prove
left: depth 1
rows: mode bmc
rows: depth 30
cover: mode cover
cover: depth 41
multiclock off
timeout 1200

[engines]
left: smtbmc bitwuzla
rows: abc bmc3
cover: smtbmc yices

[script]
left0: read_slang -D ASG_FORMAL_LAYER=0 -D ASG_FORMAL_PART=0 -D ASG_FORMAL_PARTS=4 -D ASG_BEHAVIOURAL_RAM -D ASG_FORMAL_LEFT -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv
left1: read_slang -D ASG_FORMAL_LAYER=0 -D ASG_FORMAL_PART=1 -D ASG_FORMAL_PARTS=4 -D ASG_BEHAVIOURAL_RAM -D ASG_FORMAL_LEFT -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv
left2: read_slang -D ASG_FORMAL_LAYER=0 -D ASG_FORMAL_PART=2 -D ASG_FORMAL_PARTS=4 -D ASG_BEHAVIOURAL_RAM -D ASG_FORMAL_LEFT -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv
left3: read_slang -D ASG_FORMAL_LAYER=0 -D ASG_FORMAL_PART=3 -D ASG_FORMAL_PARTS=4 -D ASG_BEHAVIOURAL_RAM -D ASG_FORMAL_LEFT -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv
left4: read_slang -D ASG_FORMAL_LAYER=1 -D ASG_FORMAL_PART=0 -D ASG_FORMAL_PARTS=1 -D ASG_BEHAVIOURAL_RAM -D ASG_FORMAL_LEFT -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv
left5: read_slang -D ASG_FORMAL_LAYER=2 -D ASG_FORMAL_PART=0 -D ASG_FORMAL_PARTS=1 -D ASG_BEHAVIOURAL_RAM -D ASG_FORMAL_LEFT -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv
left6: read_slang -D ASG_FORMAL_LAYER=3 -D ASG_FORMAL_PART=0 -D ASG_FORMAL_PARTS=1 -D ASG_BEHAVIOURAL_RAM -D ASG_FORMAL_LEFT -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv
rows: read_slang -D ASG_BEHAVIOURAL_RAM -D ASG_FORMAL_ROWS -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv
cover: read_slang -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv
prep -top asg_sgm
# Logic outside the cone of the checks (the row paths in the left runs) is removed.
opt_clean
select -set cone t:$check %ci*
delete @cone %n c:* %i
opt_clean

[files]
rtl/asg_defs.vh rtl/asg_defs.vh
rtl/asg_secded.vh rtl/asg_secded.vh
rtl/asg_secded_enc.v
rtl/asg_secded_dec.v
rtl/asg_ram_array.v
rtl/asg_ram_read.v
rtl/asg_ram_1p.v
rtl/asg_sgm_pick.v
rtl/asg_sgm_min.v
rtl/asg_sgm_lr.v
rtl/asg_sgm_p2.v
rtl/asg_sgm_hpath.v
rtl/asg_sgm_rpath.v
rtl/asg_sgm.v
dv/formal/sgm_bound.sv
