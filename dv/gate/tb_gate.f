dv/tb/tb_pkg.sv
dv/tb/tb_axil_host.sv
dv/gate/tb_control_check.sv
dv/gate/tb_gate.sv
