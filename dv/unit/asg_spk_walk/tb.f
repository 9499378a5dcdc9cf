dv/unit/asg_spk_walk/tb_asg_spk_walk.sv
