dv/unit/asg_warp/tb_asg_warp.sv
