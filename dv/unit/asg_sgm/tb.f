dv/unit/asg_sgm/tb_asg_sgm.sv
