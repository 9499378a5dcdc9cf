dv/unit/asg_select/tb_asg_select.sv
