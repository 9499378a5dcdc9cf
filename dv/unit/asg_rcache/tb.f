dv/unit/asg_rcache/tb_asg_rcache.sv
