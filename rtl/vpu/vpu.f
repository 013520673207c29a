rtl/vpu/jnp_vpu_pkg.sv
rtl/vpu/jnp_vpu_lane.sv
rtl/vpu/jnp_vpu_param.sv
rtl/vpu/jnp_vpu_bias.sv
rtl/vpu/jnp_vpu_datapath.sv
rtl/vpu/jnp_vpu_pool.sv
rtl/vpu/jnp_vpu_write.sv
rtl/vpu/jnp_vpu_operand.sv
rtl/vpu/jnp_vpu_read.sv
rtl/vpu/jnp_vpu_eltwise.sv
rtl/vpu/jnp_vpu.sv
