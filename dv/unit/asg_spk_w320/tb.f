dv/unit/asg_spk/tb_asg_spk.sv
dv/unit/asg_spk_w320/tb_asg_spk_w320.sv
