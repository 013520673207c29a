dv/tb/tb_pkg.sv
dv/tb/tb_mem_pkg.sv
dv/tb/tb_layer_pkg.sv
dv/tb/tb_axi_port.sv
dv/tb/tb_axil_host.sv
dv/gate/tb_control_check.sv
dv/gate/tb_ports.sv
dv/model/jnp_model.c
dv/model/jnp_model_dpi.c
dv/gate/tb_wall_clock.c
