dv/unit/asg_spk_label_pool/tb_pool_bench.sv
dv/unit/asg_spk_label_pool/tb_asg_spk_label_pool.sv
