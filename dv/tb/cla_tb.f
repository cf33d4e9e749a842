+incdir+dv/tb
dv/tb/cla_tb_pkg.sv
dv/tb/cla_tb_env.sv
dv/tb/cla_tb_parser.sv
dv/tb/cla_tb_consumer.sv
dv/tb/cla_tb_csr.sv
dv/tb/cla_tb_axi_mem.sv
dv/tb/cla_tb.sv
dv/tb/cla_tb_cover.sv
dv/tb/cla_tb_watch.sv
