dv/unit/asg_cost/tb_asg_cost.sv
