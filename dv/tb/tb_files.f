+incdir+dv/tests
dv/tb/tb_pkg.sv
dv/tb/tb_mem_pkg.sv
dv/tb/tb_layer_pkg.sv
dv/tb/tb_axi_port.sv
dv/tb/tb_axil_host.sv
dv/tb/tb_top.sv
