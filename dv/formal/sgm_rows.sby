[tasks]
up_top prove
up_state0 prove
up_state1 prove
up_state2 prove
up_state3 prove
up_update prove
upleft_top prove
upleft_state0 prove
upleft_state1 prove
upleft_state2 prove
upleft_state3 prove
upleft_update prove
upright_top prove
upright_state0 prove
upright_state1 prove
upright_state2 prove
upright_state3 prove
upright_update prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 48
multiclock off
timeout 1200

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
up_top: read_slang -D ASG_ROWS_PATH_INDEX=0 -D ASG_ROWS_LAYER=0 -D ASG_ROWS_PART=0 -D ASG_ROWS_PARTS=1 -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv sgm_rows.sv
up_state0: read_slang -D ASG_ROWS_PATH_INDEX=0 -D ASG_ROWS_LAYER=1 -D ASG_ROWS_PART=0 -D ASG_ROWS_PARTS=4 -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv sgm_rows.sv
up_state1: read_slang -D ASG_ROWS_PATH_INDEX=0 -D ASG_ROWS_LAYER=1 -D ASG_ROWS_PART=1 -D ASG_ROWS_PARTS=4 -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv sgm_rows.sv
up_state2: read_slang -D ASG_ROWS_PATH_INDEX=0 -D ASG_ROWS_LAYER=1 -D ASG_ROWS_PART=2 -D ASG_ROWS_PARTS=4 -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv sgm_rows.sv
up_state3: read_slang -D ASG_ROWS_PATH_INDEX=0 -D ASG_ROWS_LAYER=1 -D ASG_ROWS_PART=3 -D ASG_ROWS_PARTS=4 -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv sgm_rows.sv
up_update: read_slang -D ASG_ROWS_PATH_INDEX=0 -D ASG_ROWS_LAYER=2 -D ASG_ROWS_PART=0 -D ASG_ROWS_PARTS=1 -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv sgm_rows.sv
upleft_top: read_slang -D ASG_ROWS_PATH_INDEX=1 -D ASG_ROWS_LAYER=0 -D ASG_ROWS_PART=0 -D ASG_ROWS_PARTS=1 -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv sgm_rows.sv
upleft_state0: read_slang -D ASG_ROWS_PATH_INDEX=1 -D ASG_ROWS_LAYER=1 -D ASG_ROWS_PART=0 -D ASG_ROWS_PARTS=4 -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv sgm_rows.sv
upleft_state1: read_slang -D ASG_ROWS_PATH_INDEX=1 -D ASG_ROWS_LAYER=1 -D ASG_ROWS_PART=1 -D ASG_ROWS_PARTS=4 -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv sgm_rows.sv
upleft_state2: read_slang -D ASG_ROWS_PATH_INDEX=1 -D ASG_ROWS_LAYER=1 -D ASG_ROWS_PART=2 -D ASG_ROWS_PARTS=4 -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv sgm_rows.sv
upleft_state3: read_slang -D ASG_ROWS_PATH_INDEX=1 -D ASG_ROWS_LAYER=1 -D ASG_ROWS_PART=3 -D ASG_ROWS_PARTS=4 -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv sgm_rows.sv
upleft_update: read_slang -D ASG_ROWS_PATH_INDEX=1 -D ASG_ROWS_LAYER=2 -D ASG_ROWS_PART=0 -D ASG_ROWS_PARTS=1 -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv sgm_rows.sv
upright_top: read_slang -D ASG_ROWS_PATH_INDEX=2 -D ASG_ROWS_LAYER=0 -D ASG_ROWS_PART=0 -D ASG_ROWS_PARTS=1 -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv sgm_rows.sv
upright_state0: read_slang -D ASG_ROWS_PATH_INDEX=2 -D ASG_ROWS_LAYER=1 -D ASG_ROWS_PART=0 -D ASG_ROWS_PARTS=4 -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv sgm_rows.sv
upright_state1: read_slang -D ASG_ROWS_PATH_INDEX=2 -D ASG_ROWS_LAYER=1 -D ASG_ROWS_PART=1 -D ASG_ROWS_PARTS=4 -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv sgm_rows.sv
upright_state2: read_slang -D ASG_ROWS_PATH_INDEX=2 -D ASG_ROWS_LAYER=1 -D ASG_ROWS_PART=2 -D ASG_ROWS_PARTS=4 -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv sgm_rows.sv
upright_state3: read_slang -D ASG_ROWS_PATH_INDEX=2 -D ASG_ROWS_LAYER=1 -D ASG_ROWS_PART=3 -D ASG_ROWS_PARTS=4 -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv sgm_rows.sv
upright_update: read_slang -D ASG_ROWS_PATH_INDEX=2 -D ASG_ROWS_LAYER=2 -D ASG_ROWS_PART=0 -D ASG_ROWS_PARTS=1 -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv sgm_rows.sv
cover: read_slang -D ASG_ROWS_COVER -D ASG_ROWS_PATH_INDEX=0 -D ASG_ROWS_LAYER=0 -D ASG_ROWS_PART=0 -D ASG_ROWS_PARTS=1 -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_sgm -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_secded_enc.v asg_secded_dec.v asg_ram_array.v asg_ram_read.v asg_ram_1p.v asg_sgm_pick.v asg_sgm_min.v asg_sgm_lr.v asg_sgm_p2.v asg_sgm_hpath.v asg_sgm_rpath.v asg_sgm.v sgm_bound.sv sgm_rows.sv
prep -top asg_sgm
prove: chformal -cover -remove
cover: chformal -cover -remove a:src=*sgm_bound*
# The quotients of the adaptive P2 become free values below 128, which keeps
# the multipliers out of the proof. Every check holds for any P2 up to 127.
cutpoint w:u_p2_up.quotient_reg w:u_p2_upleft.quotient_reg w:u_p2_upright.quotient_reg
# The decoders of the row store are replaced by the lemma of the secded run
# (sgm_rows.sv, DECODER LEMMA).
cutpoint w:u_*.g_bank[*].u_ram.u_read.rdata w:u_*.g_bank[*].u_ram.u_read.code_corr w:u_*.g_bank[*].u_ram.u_read.code_uncorr
# Logic outside the cone of the checks (the other paths and the horizontal path) is removed.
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
dv/formal/sgm_rows.sv
