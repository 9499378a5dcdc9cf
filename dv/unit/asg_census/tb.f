dv/unit/asg_census/tb_census_bench.sv
dv/unit/asg_census/tb_asg_census.sv
