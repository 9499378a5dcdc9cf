dv/unit/asg_rd/axi_rd_responder.sv
dv/unit/asg_rd/rd_client.sv
dv/unit/asg_rd/tb_asg_rd.sv
