[tasks]
prove
order
cover

[options]
prove: mode prove
order: mode prove
order: depth 4
cover: mode cover
cover: depth 28
multiclock off
timeout 1200

[engines]
prove: abc pdr
order: smtbmc yices
cover: smtbmc bitwuzla

[script]
prove: read_slang -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_regs -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_regs_queue.v asg_regs_check.v asg_regs_count.v asg_regs_job.v asg_regs_pass.v asg_regs.v regs_jobs.sv
order: read_slang -D ASG_BEHAVIOURAL_RAM -D ASG_FORMAL_ORDER -I rtl --top asg_regs -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_regs_queue.v asg_regs_check.v asg_regs_count.v asg_regs_job.v asg_regs_pass.v asg_regs.v regs_jobs.sv
cover: read_slang -D ASG_BEHAVIOURAL_RAM -I rtl --top asg_regs -G MAX_WIDTH=16 -G MAX_DISP=8 -G LANES=4 asg_regs_queue.v asg_regs_check.v asg_regs_count.v asg_regs_job.v asg_regs_pass.v asg_regs.v regs_jobs.sv
prep -top asg_regs
cover: opt_clean
cover: select -set cone t:$check %ci*
cover: delete @cone %n c:* %i
cover: opt_clean

[files]
rtl/asg_defs.vh rtl/asg_defs.vh
rtl/asg_regs_queue.v
rtl/asg_regs_count.v
rtl/asg_regs_check.v
rtl/asg_regs_job.v
rtl/asg_regs_pass.v
rtl/asg_regs.v
dv/formal/regs_jobs.sv
