-f rtl/common/common.f
-f rtl/common/macros_sim.f
-f rtl/cmd/cmd.f
rtl/sva/jnp_common_sva.sv
rtl/sva/jnp_cmd_sva.sv
rtl/sva/jnp_cover_sva.sv
dv/unit/cmd/tb_jnp_cmd.sv
