dv/unit/asg_spk/tb_asg_spk.sv
