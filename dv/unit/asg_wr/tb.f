dv/unit/asg_wr/axi_wr_responder.sv
dv/unit/asg_wr/tb_asg_wr.sv
