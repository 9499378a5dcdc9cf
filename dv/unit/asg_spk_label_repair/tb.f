dv/unit/asg_spk_label/tb_spk_label_bench.sv
dv/unit/asg_spk_label_repair/tb_asg_spk_label_repair.sv
