dv/unit/asg_ram/tb_asg_ram_bench.sv
dv/unit/asg_ram/tb_asg_ram_flops_bench.sv
dv/unit/asg_ram/tb_asg_ram.sv
