dv/unit/asg_regs/tb_asg_regs.sv
dv/unit/asg_regs_w256/tb_asg_regs_w256.sv
