dv/unit/asg_post/tb_asg_post.sv
