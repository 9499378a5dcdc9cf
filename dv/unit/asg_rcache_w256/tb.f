dv/unit/asg_rcache/tb_asg_rcache.sv
dv/unit/asg_rcache_w256/tb_asg_rcache_w256.sv
