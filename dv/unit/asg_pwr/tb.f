dv/unit/asg_pwr/tb_asg_pwr.sv
