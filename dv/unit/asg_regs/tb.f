dv/unit/asg_regs/tb_asg_regs.sv
