[tasks]
frame4x3 bmc
frame3x4 bmc
cover
cover3x4

[options]
bmc: mode bmc
frame4x3: depth 80
frame4x3: skip 79
frame3x4: depth 100
frame3x4: skip 99
cover: mode cover
cover: depth 80
cover: skip 79
cover3x4: mode cover
cover3x4: depth 100
cover3x4: skip 99
multiclock off
vcd_sim on
timeout 1200
frame4x3: timeout 2700
frame3x4: timeout 2700
cover3x4: timeout 2700

[engines]
smtbmc bitwuzla

[script]
read_verilog -sv -D ASG_BEHAVIOURAL_RAM -I rtl asg_spk_label_look.v
chparam -set CW 4 -set SW 7 -set EW 4 asg_spk_label_look
frame4x3: read_slang -Wno-error=undefined-param-override -D ASG_BEHAVIOURAL_RAM -D SPK_LABEL_COVERS=0 -D SPK_LABEL_POOL=9 -D SPK_LABEL_WIDTH=4 -D SPK_LABEL_HEIGHT=3 -D SPK_LABEL_LAST=79 -I rtl --top asg_spk_label -G MAX_WIDTH=16 -G SPK_ROWS=4 -G POOL=9 -G POOL_LOW=5 asg_ram_read.v asg_ram_1p.v asg_ram_2p.v asg_fifo.v asg_spk_label_exec.v asg_spk_label_fix.v asg_spk_label_out.v asg_spk_label_pool.v asg_spk_label.v spk_label.sv
frame3x4: read_slang -Wno-error=undefined-param-override -D ASG_BEHAVIOURAL_RAM -D SPK_LABEL_COVERS=0 -D SPK_LABEL_POOL=9 -D SPK_LABEL_WIDTH=3 -D SPK_LABEL_HEIGHT=4 -D SPK_LABEL_LAST=99 -I rtl --top asg_spk_label -G MAX_WIDTH=16 -G SPK_ROWS=4 -G POOL=9 -G POOL_LOW=5 asg_ram_read.v asg_ram_1p.v asg_ram_2p.v asg_fifo.v asg_spk_label_exec.v asg_spk_label_fix.v asg_spk_label_out.v asg_spk_label_pool.v asg_spk_label.v spk_label.sv
cover: read_slang -Wno-error=undefined-param-override -D ASG_BEHAVIOURAL_RAM -D SPK_LABEL_COVERS=191 -D SPK_LABEL_POOL=9 -D SPK_LABEL_WIDTH=4 -D SPK_LABEL_HEIGHT=3 -D SPK_LABEL_LAST=79 -I rtl --top asg_spk_label -G MAX_WIDTH=16 -G SPK_ROWS=4 -G POOL=9 -G POOL_LOW=5 asg_ram_read.v asg_ram_1p.v asg_ram_2p.v asg_fifo.v asg_spk_label_exec.v asg_spk_label_fix.v asg_spk_label_out.v asg_spk_label_pool.v asg_spk_label.v spk_label.sv
cover3x4: read_slang -Wno-error=undefined-param-override -D ASG_BEHAVIOURAL_RAM -D SPK_LABEL_COVERS=251 -D SPK_LABEL_POOL=9 -D SPK_LABEL_WIDTH=3 -D SPK_LABEL_HEIGHT=4 -D SPK_LABEL_LAST=99 -I rtl --top asg_spk_label -G MAX_WIDTH=16 -G SPK_ROWS=4 -G POOL=9 -G POOL_LOW=5 asg_ram_read.v asg_ram_1p.v asg_ram_2p.v asg_fifo.v asg_spk_label_exec.v asg_spk_label_fix.v asg_spk_label_out.v asg_spk_label_pool.v asg_spk_label.v spk_label.sv
prep -top asg_spk_label
flatten
# memories as flops, so that a cover trace is written in seconds, not minutes
memory_map
delete -port asg_spk_label/par_width asg_spk_label/par_height
cd asg_spk_label
frame4x3: connect -set par_width 16'd4
frame4x3: connect -set par_height 16'd3
frame3x4: connect -set par_width 16'd3
frame3x4: connect -set par_height 16'd4
cover: connect -set par_width 16'd4
cover: connect -set par_height 16'd3
cover3x4: connect -set par_width 16'd3
cover3x4: connect -set par_height 16'd4
cd ..
opt_clean
select -set cone t:$check %ci*
delete @cone %n c:* %i
opt_clean

[files]
rtl/asg_defs.vh rtl/asg_defs.vh
rtl/asg_secded.vh rtl/asg_secded.vh
rtl/asg_spk_label.vh rtl/asg_spk_label.vh
rtl/asg_spk_label_fields.vh rtl/asg_spk_label_fields.vh
rtl/asg_ram_read.v
rtl/asg_ram_1p.v
rtl/asg_ram_2p.v
rtl/asg_fifo.v
rtl/asg_spk_label_look.v
rtl/asg_spk_label_exec.v
rtl/asg_spk_label_fix.v
rtl/asg_spk_label_out.v
rtl/asg_spk_label_pool.v
rtl/asg_spk_label.v
dv/formal/spk_label.sv
