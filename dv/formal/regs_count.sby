[tasks]
inc1
inc2
inc5

[options]
mode prove
multiclock off

[engines]
abc pdr

[script]
inc1: read_slang --top asg_regs_count_formal -G INC_W=1 asg_regs_count.v regs_count.sv
inc2: read_slang --top asg_regs_count_formal -G INC_W=2 asg_regs_count.v regs_count.sv
inc5: read_slang --top asg_regs_count_formal -G INC_W=5 asg_regs_count.v regs_count.sv
prep -top asg_regs_count_formal

[files]
rtl/asg_regs_count.v
dv/formal/regs_count.sv
